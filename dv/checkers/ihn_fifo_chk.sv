// Assertions of the flop FIFO.
module ihn_fifo_chk #(
    parameter  int unsigned DEPTH   = 2,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic               out_valid,
    input logic               out_ready,
    input logic [COUNT_W-1:0] count
);

  logic push;
  logic pop;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // HANDSHAKE INPUTS
  a_in_valid_known :
  assert property (!$isunknown(in_valid));
  a_out_ready_known :
  assert property (!$isunknown(out_ready));

  // FULL AND EMPTY
  a_no_push_when_full :
  assert property (push |-> count < COUNT_W'(DEPTH));
  a_no_pop_when_empty :
  assert property (pop |-> count != '0);
  a_ready_when_not_full :
  assert property (in_ready == (count != COUNT_W'(DEPTH)));
  a_valid_when_not_empty :
  assert property (out_valid == (count != '0));

  // COUNT
  a_count_range :
  assert property (int'(count) <= DEPTH);
  a_count_step :
  assert property (##1 int'(count) == int'($past(count)) + int'($past(push)) - int'($past(pop)));

endmodule

bind ihn_fifo ihn_fifo_chk #(
    .DEPTH(DEPTH)
) u_ihn_fifo_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .count    (count)
);
