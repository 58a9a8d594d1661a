// Caching-port adapter: credit links, link handshake and translation table.
module ihn_cport
  import ihn_pkg::*;
#(
    parameter int unsigned PORT_ID = 0
) (
    input logic clk,
    input logic rst_n,

    // Link handshake
    output logic hn_cl_link_req,
    input  logic cl_hn_link_ack,

    // Inbound credit links
    input  logic            cl_hn_req_valid,
    input  native_req_t     cl_hn_req,
    output logic            hn_cl_req_credit,
    input  logic            cl_hn_rsp_valid,
    input  rsp_in_t         cl_hn_rsp,
    output logic            hn_cl_rsp_credit,
    input  logic            cl_hn_dat_valid,
    input  dat_in_t         cl_hn_dat,
    output logic            hn_cl_dat_credit,

    // Outbound credit links
    output logic            hn_cl_snp_valid,
    output native_snp_msg_t hn_cl_snp,
    input  logic            cl_hn_snp_credit,
    output logic            hn_cl_rsp_valid,
    output native_rsp_msg_t hn_cl_rsp,
    input  logic            cl_hn_rsp_credit,
    output logic            hn_cl_dat_valid,
    output native_dat_msg_t hn_cl_dat,
    input  logic            cl_hn_dat_credit,

    // Register block
    input  logic      regs_cp_init_done,
    input  table_t    regs_cp_table,
    input  logic      regs_cp_in_domain,
    output logic      cp_regs_link_up,
    output logic      cp_regs_err,
    output prot_err_e cp_regs_err_kind,
    output txn_t      cp_regs_err_info,
    output logic      cp_regs_req,

    // Crossbar, towards the slices
    output logic    cp_xbar_req_valid,
    output creq_t   cp_xbar_req,
    input  logic    xbar_cp_req_ready,
    output logic    cp_xbar_rsp_valid,
    output rsp_in_t cp_xbar_rsp,
    output logic    cp_xbar_dat_valid,
    output dat_in_t cp_xbar_dat,
    input  logic    xbar_cp_dat_ready,

    // Crossbar, from the slices
    input  logic  xbar_cp_snp_valid,
    input  csnp_t xbar_cp_snp,
    output logic  cp_xbar_snp_ready,
    input  logic  xbar_cp_rsp_valid,
    input  crsp_t xbar_cp_rsp,
    output logic  cp_xbar_rsp_ready,
    input  logic  xbar_cp_dat_valid,
    input  cdat_t xbar_cp_dat,
    output logic  cp_xbar_dat_ready
);

  assign hn_cl_link_req = 1'b0;
  assign hn_cl_req_credit = 1'b0;
  assign hn_cl_rsp_credit = 1'b0;
  assign hn_cl_dat_credit = 1'b0;
  assign hn_cl_snp_valid = 1'b0;
  assign hn_cl_snp = '0;
  assign hn_cl_rsp_valid = 1'b0;
  assign hn_cl_rsp = '0;
  assign hn_cl_dat_valid = 1'b0;
  assign hn_cl_dat = '0;
  assign cp_regs_link_up = 1'b0;
  assign cp_regs_err = 1'b0;
  assign cp_regs_err_kind = PERR_NONE;
  assign cp_regs_err_info = '0;
  assign cp_regs_req = 1'b0;
  assign cp_xbar_req_valid = 1'b0;
  assign cp_xbar_req = '0;
  assign cp_xbar_rsp_valid = 1'b0;
  assign cp_xbar_rsp = '0;
  assign cp_xbar_dat_valid = 1'b0;
  assign cp_xbar_dat = '0;
  assign cp_xbar_snp_ready = 1'b0;
  assign cp_xbar_rsp_ready = 1'b0;
  assign cp_xbar_dat_ready = 1'b0;

endmodule
