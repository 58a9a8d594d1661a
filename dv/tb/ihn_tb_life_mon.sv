// Measures how long each tracker of a slice is held, from allocation to release.
module ihn_tb_life_mon
  import ihn_pkg::*;
  import ihn_tb_pkg::*;
#(
    parameter int unsigned SLICE = 0
) (
    input logic     clk,
    input logic     rst_n,
    input logic     arb_trk_alloc_valid,
    input trk_idx_t arb_trk_alloc_idx,
    input logic     trk_haz_release_valid,
    input trk_idx_t trk_haz_release_idx
);

  longint      alloc_cycle   [NUM_TRK];
  bit          alloc_counted [NUM_TRK];
  longint      life_sum = 0;
  int unsigned life_max = 0;
  int unsigned life_count = 0;
  bit          measure_prev = 1'b0;

  // Only trackers allocated inside the measure window count
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      alloc_counted = '{default: 1'b0};
    end else begin
      if (trk_haz_release_valid === 1'b1 && alloc_counted[trk_haz_release_idx]) begin
        int unsigned life;
        life = int'(longint'(cycle) - alloc_cycle[trk_haz_release_idx]);
        life_sum += life;
        life_count++;
        if (life > life_max) life_max = life;
        alloc_counted[trk_haz_release_idx] = 1'b0;
      end
      if (arb_trk_alloc_valid === 1'b1) begin
        alloc_cycle[arb_trk_alloc_idx]   = longint'(cycle);
        alloc_counted[arb_trk_alloc_idx] = measure;
      end
    end
    if (measure_prev && !measure && life_count != 0) begin
      $display("tracker lifetime: slice %0d: %0d trackers, mean %0.1f, max %0d cycles", SLICE,
               life_count, real'(life_sum) / real'(life_count), life_max);
    end
    measure_prev = measure;
  end

endmodule

bind ihn_tracker ihn_tb_life_mon #(.SLICE(SLICE_ID)) u_tb_life_mon (.*);
