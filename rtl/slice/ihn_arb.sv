// Request arbiter of one slice: s0 of the pipeline.
module ihn_arb
  import ihn_pkg::*;
#(
    parameter int unsigned SLICE_ID = 0
) (
    input logic clk,
    input logic rst_n,

    // Port requests
    input  logic  [NUM_PORTS-1:0] xbar_arb_req_valid,
    input  creq_t [NUM_PORTS-1:0] xbar_arb_req,
    output logic  [NUM_PORTS-1:0] arb_xbar_req_ready,

    // Configuration and start-up
    input slc_cfg_t regs_arb_cfg,
    input logic     sf_arb_init_done,

    // Debug read and lost-flag clear from the registers
    input  slc_dbg_req_t regs_arb_dbg_req,
    output logic         arb_regs_dbg_ack,
    input  slc_dbg_req_t regs_arb_lost_clr_req,
    output logic         arb_regs_lost_clr_ack,

    // Tracker pool
    input  trk_vec_t trk_arb_free,
    output logic     arb_trk_alloc_valid,
    output trk_idx_t arb_trk_alloc_idx,
    output creq_t    arb_trk_alloc_req,

    // Woken and replayed requests
    input  logic     trk_arb_rerun_valid,
    input  trk_idx_t trk_arb_rerun_idx,
    input  creq_t    trk_arb_rerun_req,
    output logic     arb_trk_rerun_ready,

    // Retry and credit-grant responses
    output logic            arb_trk_rsp_valid,
    output port_idx_t       arb_trk_rsp_port,
    output crsp_t           arb_trk_rsp,
    input  port_vec_t       trk_arb_rsp_ready,

    // Pending-line record
    output logic       arb_haz_alloc_valid,
    output trk_idx_t   arb_haz_alloc_idx,
    output line_addr_t arb_haz_alloc_line,

    // Pipeline
    output pipe_op_t arb_sf_op_s0,
    input  pipe_op_t sf_op_s1,
    input  pipe_op_t sf_op_s2,
    input  pipe_op_t sf_op_s3,
    input  pipe_op_t sf_op_s4,

    output logic arb_regs_retry
);

  assign arb_xbar_req_ready = '0;
  assign arb_regs_dbg_ack = 1'b0;
  assign arb_regs_lost_clr_ack = 1'b0;
  assign arb_trk_alloc_valid = 1'b0;
  assign arb_trk_alloc_idx = '0;
  assign arb_trk_alloc_req = '0;
  assign arb_trk_rerun_ready = 1'b0;
  assign arb_trk_rsp_valid = 1'b0;
  assign arb_trk_rsp_port = '0;
  assign arb_trk_rsp = '0;
  assign arb_haz_alloc_valid = 1'b0;
  assign arb_haz_alloc_idx = '0;
  assign arb_haz_alloc_line = '0;
  assign arb_sf_op_s0 = '0;
  assign arb_regs_retry = 1'b0;

endmodule
