// Assertion of the write bridge's burst slots: a free slot counts no line requests.
module ihn_iobridge_wr_burst_chk
  import ihn_io_pkg::*;
#(
    parameter int unsigned LINE_COUNT_W = 1
) (
    input logic clk,
    input logic rst_n,

    input logic [WR_BURSTS-1:0]                   burst_valid_q,
    input logic [WR_BURSTS-1:0][LINE_COUNT_W-1:0] burst_lines_q
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // FREE SLOTS
  for (genvar b = 0; b < WR_BURSTS; b++) begin : g_burst
    a_free_slot_empty :
    assert property (!burst_valid_q[b] |-> burst_lines_q[b] == '0);
  end

endmodule

bind ihn_iobridge_wr ihn_iobridge_wr_burst_chk #(
    .LINE_COUNT_W(LINE_COUNT_W)
) u_ihn_iobridge_wr_burst_chk (
    .*
);
