// Snoop filter pipeline of one slice: way banks, set state, s1 to s4.
module ihn_sf
  import ihn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input  pipe_op_t arb_sf_op_s0,
    output pipe_op_t sf_op_s1,
    output pipe_op_t sf_op_s2,
    output pipe_op_t sf_op_s3,
    output pipe_op_t sf_op_s4,

    // Ways held by active trackers, for the set in s1
    input way_vec_t trk_sf_locked_ways_s1,

    // Ports in the coherence domain, for the victim choice
    input cport_vec_t regs_sf_domain,

    output sf_lookup_t sf_dec_lookup_s3,
    input  sf_write_t  dec_sf_write_s4,

    output logic sf_arb_init_done,

    output slc_dbg_rsp_t sf_regs_dbg_rsp,
    output logic         sf_regs_ce,
    output logic         sf_regs_ue,
    output set_t         sf_regs_ue_set,
    output way_t         sf_regs_ue_way,
    output logic         sf_regs_ue_set_state
);

  assign sf_op_s1 = '0;
  assign sf_op_s2 = '0;
  assign sf_op_s3 = '0;
  assign sf_op_s4 = '0;
  assign sf_dec_lookup_s3 = '0;
  assign sf_arb_init_done = 1'b0;
  assign sf_regs_dbg_rsp = '0;
  assign sf_regs_ce = 1'b0;
  assign sf_regs_ue = 1'b0;
  assign sf_regs_ue_set = '0;
  assign sf_regs_ue_way = '0;
  assign sf_regs_ue_set_state = 1'b0;

endmodule
