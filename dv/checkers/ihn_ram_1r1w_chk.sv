// Assertions of the RAM wrapper.
module ihn_ram_1r1w_chk #(
    parameter  int unsigned DEPTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input logic              clk,
    input logic              rd_en,
    input logic [ADDR_W-1:0] rd_addr,
    input logic              wr_en,
    input logic [ADDR_W-1:0] wr_addr
);

  default clocking @(posedge clk);
  endclocking

  // The wrapper has no reset, so an unknown enable is not checked
  a_rd_addr_range :
  assert property (rd_en |-> !$isunknown(rd_addr) && (int'(rd_addr) < DEPTH));
  a_wr_addr_range :
  assert property (wr_en |-> !$isunknown(wr_addr) && (int'(wr_addr) < DEPTH));

endmodule

bind ihn_ram_1r1w ihn_ram_1r1w_chk #(
    .DEPTH(DEPTH)
) u_ihn_ram_1r1w_chk (
    .clk    (clk),
    .rd_en  (rd_en),
    .rd_addr(rd_addr),
    .wr_en  (wr_en),
    .wr_addr(wr_addr)
);
