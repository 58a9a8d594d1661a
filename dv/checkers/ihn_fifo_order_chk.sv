// Order and completeness assertions of the flop FIFO.
module ihn_fifo_order_chk #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 2,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               in_valid,
    input logic               in_ready,
    input logic [  WIDTH-1:0] in_data,
    input logic               out_valid,
    input logic               out_ready,
    input logic [  WIDTH-1:0] out_data,
    input logic [COUNT_W-1:0] count
);

  localparam int unsigned TICKET_W = 32;

  logic                push;
  logic                pop;
  logic [TICKET_W-1:0] push_ticket_q;
  logic [TICKET_W-1:0] pop_ticket_q;

  assign push = in_valid && in_ready;
  assign pop  = out_valid && out_ready;

  // TICKETS
  // Every entry is numbered as it is written, and entries must leave in
  // number order.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      push_ticket_q <= '0;
    end else if (push) begin
      push_ticket_q <= push_ticket_q + TICKET_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_ticket_q <= '0;
    end else if (pop) begin
      pop_ticket_q <= pop_ticket_q + TICKET_W'(1);
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ORDER, NOTHING LOST OR DUPLICATED
  property p_entry_leaves_in_turn;
    logic [WIDTH-1:0] value;
    logic [TICKET_W-1:0] ticket;
    (push, value = in_data, ticket = push_ticket_q)
        ##1 (pop && (pop_ticket_q == ticket))[->1] |-> (out_data == value);
  endproperty

  a_entry_leaves_in_turn :
  assert property (p_entry_leaves_in_turn);
  a_count_is_tickets :
  assert property (int'(count) == int'(push_ticket_q - pop_ticket_q));
  a_head_shown :
  assert property ((push_ticket_q != pop_ticket_q) |-> out_valid);

endmodule

bind ihn_fifo ihn_fifo_order_chk #(
    .WIDTH(WIDTH),
    .DEPTH(DEPTH)
) u_ihn_fifo_order_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_ready (in_ready),
    .in_data  (in_data),
    .out_valid(out_valid),
    .out_ready(out_ready),
    .out_data (out_data),
    .count    (count)
);
