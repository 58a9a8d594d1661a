// Snoop engine of one slice: multicast and response collection.
module ihn_snoop
  import ihn_pkg::*;
#(
    parameter int unsigned SLICE_ID = 0
) (
    input logic clk,
    input logic rst_n,

    input cport_vec_t regs_snp_domain,

    // Snoops from the decide stage and from running flows
    input  logic     dec_snp_valid_s3,
    input  snp_req_t dec_snp_s3,
    input  logic     trk_snp_req_valid,
    input  snp_req_t trk_snp_req,
    output logic     snp_trk_req_ready,

    // Outbound snoops
    output logic  [NUM_CPORTS-1:0] slc_xbar_snp_valid,
    output csnp_t [NUM_CPORTS-1:0] slc_xbar_snp,
    input  logic  [NUM_CPORTS-1:0] xbar_slc_snp_ready,

    // Snoop responses
    input logic    [NUM_CPORTS-1:0] xbar_snp_rsp_valid,
    input rsp_in_t [NUM_CPORTS-1:0] xbar_snp_rsp,

    output logic         snp_trk_done_valid,
    output trk_idx_t     snp_trk_done_idx,
    output snp_summary_t snp_trk_done,

    output cport_vec_t snp_regs_busy,
    output logic       snp_regs_tag_err,
    output port_idx_t  snp_regs_tag_err_port,
    output logic       snp_regs_snoop
);

  assign snp_trk_req_ready = 1'b0;
  assign slc_xbar_snp_valid = '0;
  assign slc_xbar_snp = '0;
  assign snp_trk_done_valid = 1'b0;
  assign snp_trk_done_idx = '0;
  assign snp_trk_done = '0;
  assign snp_regs_busy = '0;
  assign snp_regs_tag_err = 1'b0;
  assign snp_regs_tag_err_port = '0;
  assign snp_regs_snoop = 1'b0;

endmodule
