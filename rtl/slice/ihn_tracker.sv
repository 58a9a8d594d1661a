// Transaction trackers of one slice, with the outbound response queues.
module ihn_tracker
  import ihn_pkg::*;
  import ihn_trk_pkg::*;
#(
    parameter int unsigned SLICE_ID = 0
) (
    input logic clk,
    input logic rst_n,

    input slc_cfg_t regs_trk_cfg,

    // Allocation and reruns
    output trk_vec_t trk_arb_free,
    input  logic     arb_trk_alloc_valid,
    input  trk_idx_t arb_trk_alloc_idx,
    input  creq_t    arb_trk_alloc_req,
    output logic     trk_arb_rerun_valid,
    output trk_idx_t trk_arb_rerun_idx,
    output creq_t    trk_arb_rerun_req,
    input  logic     arb_trk_rerun_ready,

    // Retry and credit-grant responses from the arbiter
    input  logic      arb_trk_rsp_valid,
    input  port_idx_t arb_trk_rsp_port,
    input  crsp_t     arb_trk_rsp,
    output port_vec_t trk_arb_rsp_ready,

    // Locked ways for the set in s1
    input  pipe_op_t sf_op_s1,
    output way_vec_t trk_sf_locked_ways_s1,

    // Flow start in s4
    input trk_start_t dec_trk_start_s4,

    // Hazard unit
    input  trk_vec_t haz_trk_wake,
    output logic     trk_haz_release_valid,
    output trk_idx_t trk_haz_release_idx,
    output logic     trk_haz_victim_done_valid,
    output trk_idx_t trk_haz_victim_done_idx,

    // Snoop engine
    output logic         trk_snp_req_valid,
    output snp_req_t     trk_snp_req,
    input  logic         snp_trk_req_ready,
    input  logic         snp_trk_done_valid,
    input  trk_idx_t     snp_trk_done_idx,
    input  snp_summary_t snp_trk_done,

    // Memory interface
    output logic      trk_mem_rd_valid,
    output mem_req_t  trk_mem_rd,
    input  logic      mem_trk_rd_done_valid,
    input  mem_done_t mem_trk_rd_done,
    output logic      trk_mem_wr_valid,
    output mem_req_t  trk_mem_wr,
    input  logic      mem_trk_wr_ready,
    input  logic      mem_trk_wr_done_valid,
    input  mem_done_t mem_trk_wr_done,

    // Data path
    input  logic          dp_trk_dat_valid,
    input  dp_dat_event_t dp_trk_dat,
    output logic          trk_dp_send_valid,
    output dp_send_t      trk_dp_send,
    input  port_vec_t     dp_trk_send_ready,
    input  logic          dp_trk_send_done_valid,
    input  trk_idx_t      dp_trk_send_done_idx,

    // Completion acknowledges from the caching ports
    input logic    [NUM_CPORTS-1:0] xbar_trk_rsp_valid,
    input rsp_in_t [NUM_CPORTS-1:0] xbar_trk_rsp,

    // Outbound responses
    output logic  [NUM_PORTS-1:0] slc_xbar_rsp_valid,
    output crsp_t [NUM_PORTS-1:0] slc_xbar_rsp,
    input  logic  [NUM_PORTS-1:0] xbar_slc_rsp_ready,

    output cport_vec_t trk_regs_busy,
    output logic       trk_regs_tag_err,
    output port_idx_t  trk_regs_tag_err_port
);

  assign trk_arb_free = '0;
  assign trk_arb_rerun_valid = 1'b0;
  assign trk_arb_rerun_idx = '0;
  assign trk_arb_rerun_req = '0;
  assign trk_arb_rsp_ready = '0;
  assign trk_sf_locked_ways_s1 = '0;
  assign trk_haz_release_valid = 1'b0;
  assign trk_haz_release_idx = '0;
  assign trk_haz_victim_done_valid = 1'b0;
  assign trk_haz_victim_done_idx = '0;
  assign trk_snp_req_valid = 1'b0;
  assign trk_snp_req = '0;
  assign trk_mem_rd_valid = 1'b0;
  assign trk_mem_rd = '0;
  assign trk_mem_wr_valid = 1'b0;
  assign trk_mem_wr = '0;
  assign trk_dp_send_valid = 1'b0;
  assign trk_dp_send = '0;
  assign slc_xbar_rsp_valid = '0;
  assign slc_xbar_rsp = '0;
  assign trk_regs_busy = '0;
  assign trk_regs_tag_err = 1'b0;
  assign trk_regs_tag_err_port = '0;

endmodule
