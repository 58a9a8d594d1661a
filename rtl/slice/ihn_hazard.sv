// Pending-line CAM and wait chains of one slice.
module ihn_hazard
  import ihn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Line recorded at allocation in s0
    input logic       arb_haz_alloc_valid,
    input trk_idx_t   arb_haz_alloc_idx,
    input line_addr_t arb_haz_alloc_line,

    // CAM compare in s1
    input  pipe_op_t sf_op_s1,
    output logic     haz_dec_sleep_s1,

    // Victim recorded in s4
    input logic       dec_haz_victim_valid_s4,
    input trk_idx_t   dec_haz_victim_idx_s4,
    input line_addr_t dec_haz_victim_line_s4,

    // Line and victim releases
    input logic     trk_haz_release_valid,
    input trk_idx_t trk_haz_release_idx,
    input logic     trk_haz_victim_done_valid,
    input trk_idx_t trk_haz_victim_done_idx,

    // Requests handed their line
    output trk_vec_t haz_trk_wake
);

  assign haz_dec_sleep_s1 = 1'b0;
  assign haz_trk_wake = '0;

endmodule
