// Assertions of a slice's tracker pool: the admission limits stay within their sums.
module ihn_arb_pool_chk
  import ihn_pkg::*;
#(
    parameter int unsigned LIMIT_W  = TRK_IDX_W + 4,
    parameter int unsigned NUM_TAKE = 4
) (
    input logic clk,
    input logic rst_n,

    input logic [NUM_QOS-1:0][NUM_TAKE-1:0][LIMIT_W-1:0] class_limit_q
);

  // A floor sums the reserves of the classes above, each at most the largest
  // count, and a limit adds at most NUM_TAKE-1 to it
  localparam int unsigned RESERVE_MAX = (1 << $bits(trk_count_t)) - 1;
  localparam int unsigned LIMIT_MAX = (NUM_QOS - 1) * RESERVE_MAX + NUM_TAKE - 1;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // LIMITS
  for (genvar c = 0; c < NUM_QOS; c++) begin : g_class
    for (genvar take = 0; take < NUM_TAKE; take++) begin : g_take
      a_limit_in_range :
      assert property (int'(class_limit_q[c][take]) <= LIMIT_MAX);
    end
  end

endmodule

bind ihn_arb_pool ihn_arb_pool_chk #(
    .LIMIT_W (LIMIT_W),
    .NUM_TAKE(NUM_TAKE)
) u_ihn_arb_pool_chk (
    .*
);
