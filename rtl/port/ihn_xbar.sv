// Slice interleave and response crossbar.
module ihn_xbar
  import ihn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports towards the slices
    input  logic    [ NUM_PORTS-1:0] port_xbar_req_valid,
    input  creq_t   [ NUM_PORTS-1:0] port_xbar_req,
    output logic    [ NUM_PORTS-1:0] xbar_port_req_ready,
    input  logic    [NUM_CPORTS-1:0] cp_xbar_rsp_valid,
    input  rsp_in_t [NUM_CPORTS-1:0] cp_xbar_rsp,
    input  logic    [ NUM_PORTS-1:0] port_xbar_dat_valid,
    input  dat_in_t [ NUM_PORTS-1:0] port_xbar_dat,
    output logic    [ NUM_PORTS-1:0] xbar_port_dat_ready,

    // Slices towards the ports
    output logic  [NUM_CPORTS-1:0] xbar_cp_snp_valid,
    output csnp_t [NUM_CPORTS-1:0] xbar_cp_snp,
    input  logic  [NUM_CPORTS-1:0] cp_xbar_snp_ready,
    output logic  [ NUM_PORTS-1:0] xbar_port_rsp_valid,
    output crsp_t [ NUM_PORTS-1:0] xbar_port_rsp,
    input  logic  [ NUM_PORTS-1:0] port_xbar_rsp_ready,
    output logic  [ NUM_PORTS-1:0] xbar_port_dat_valid,
    output cdat_t [ NUM_PORTS-1:0] xbar_port_dat,
    input  logic  [ NUM_PORTS-1:0] port_xbar_dat_ready,

    // Slice side
    output logic    [NUM_SLICES-1:0][ NUM_PORTS-1:0] xbar_slc_req_valid,
    output creq_t   [NUM_SLICES-1:0][ NUM_PORTS-1:0] xbar_slc_req,
    input  logic    [NUM_SLICES-1:0][ NUM_PORTS-1:0] slc_xbar_req_ready,
    output logic    [NUM_SLICES-1:0][NUM_CPORTS-1:0] xbar_slc_rsp_valid,
    output rsp_in_t [NUM_SLICES-1:0][NUM_CPORTS-1:0] xbar_slc_rsp,
    output logic    [NUM_SLICES-1:0]                 xbar_slc_dat_valid,
    output dat_in_t [NUM_SLICES-1:0]                 xbar_slc_dat,
    input  logic    [NUM_SLICES-1:0][NUM_CPORTS-1:0] slc_xbar_snp_valid,
    input  csnp_t   [NUM_SLICES-1:0][NUM_CPORTS-1:0] slc_xbar_snp,
    output logic    [NUM_SLICES-1:0][NUM_CPORTS-1:0] xbar_slc_snp_ready,
    input  logic    [NUM_SLICES-1:0][ NUM_PORTS-1:0] slc_xbar_rsp_valid,
    input  crsp_t   [NUM_SLICES-1:0][ NUM_PORTS-1:0] slc_xbar_rsp,
    output logic    [NUM_SLICES-1:0][ NUM_PORTS-1:0] xbar_slc_rsp_ready,
    input  logic    [NUM_SLICES-1:0][ NUM_PORTS-1:0] slc_xbar_dat_valid,
    input  cdat_t   [NUM_SLICES-1:0][ NUM_PORTS-1:0] slc_xbar_dat,
    output logic    [NUM_SLICES-1:0][ NUM_PORTS-1:0] xbar_slc_dat_ready
);

  assign xbar_port_req_ready = '0;
  assign xbar_port_dat_ready = '0;
  assign xbar_cp_snp_valid = '0;
  assign xbar_cp_snp = '0;
  assign xbar_port_rsp_valid = '0;
  assign xbar_port_rsp = '0;
  assign xbar_port_dat_valid = '0;
  assign xbar_port_dat = '0;
  assign xbar_slc_req_valid = '0;
  assign xbar_slc_req = '0;
  assign xbar_slc_rsp_valid = '0;
  assign xbar_slc_rsp = '0;
  assign xbar_slc_dat_valid = '0;
  assign xbar_slc_dat = '0;
  assign xbar_slc_snp_ready = '0;
  assign xbar_slc_rsp_ready = '0;
  assign xbar_slc_dat_ready = '0;

endmodule
