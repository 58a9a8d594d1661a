// Records the cycle in which each tracker of a slice becomes free.
module ihn_tb_tracker_mon
  import ihn_pkg::*;
  import ihn_tb_pkg::*;
#(
    parameter int unsigned SLICE = 0
) (
    input logic     clk,
    input logic     rst_n,
    input trk_vec_t trk_arb_free
);

  trk_vec_t free_prev;

  // The slice number comes from the bound instance's parameter, so two monitors must never share it
  initial begin
    if (monitor_bound[1][SLICE]) fail($sformatf("two tracker monitors are bound to slice %0d", SLICE));
    monitor_bound[1][SLICE] = 1'b1;
  end

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      free_prev = '1;
    end else begin
      for (int i = 0; i < NUM_TRK; i++) begin
        if (trk_arb_free[i] === 1'b1 && !free_prev[i]) tracker_free_cycle[SLICE][i] = longint'(cycle);
        free_prev[i] = (trk_arb_free[i] === 1'b1);
      end
    end
  end

endmodule

bind ihn_tracker ihn_tb_tracker_mon #(.SLICE(SLICE_ID)) u_tb_tracker_mon (.*);
