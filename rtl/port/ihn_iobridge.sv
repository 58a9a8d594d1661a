// AXI4 I/O-coherent bridge: bursts split into read-once and write-unique line requests.
module ihn_iobridge
  import ihn_pkg::*;
#(
    parameter int unsigned PORT_ID = 0
) (
    input logic clk,
    input logic rst_n,

    input logic regs_io_init_done,

    // AXI4 slave
    input  logic   io_hn_aw_valid,
    input  io_ax_t io_hn_aw,
    output logic   hn_io_aw_ready,
    input  logic   io_hn_w_valid,
    input  io_w_t  io_hn_w,
    output logic   hn_io_w_ready,
    output logic   hn_io_b_valid,
    output io_b_t  hn_io_b,
    input  logic   io_hn_b_ready,
    input  logic   io_hn_ar_valid,
    input  io_ax_t io_hn_ar,
    output logic   hn_io_ar_ready,
    output logic   hn_io_r_valid,
    output io_r_t  hn_io_r,
    input  logic   io_hn_r_ready,

    // Crossbar
    output logic    io_xbar_req_valid,
    output creq_t   io_xbar_req,
    input  logic    xbar_io_req_ready,
    output logic    io_xbar_dat_valid,
    output dat_in_t io_xbar_dat,
    input  logic    xbar_io_dat_ready,
    input  logic    xbar_io_rsp_valid,
    input  crsp_t   xbar_io_rsp,
    output logic    io_xbar_rsp_ready,
    input  logic    xbar_io_dat_valid,
    input  cdat_t   xbar_io_dat,
    output logic    io_xbar_dat_ready
);

  // Not built yet: every channel holds ready low and nothing is issued
  assign hn_io_aw_ready = 1'b0;
  assign hn_io_w_ready = 1'b0;
  assign hn_io_b_valid = 1'b0;
  assign hn_io_b = '0;
  assign hn_io_ar_ready = 1'b0;
  assign hn_io_r_valid = 1'b0;
  assign hn_io_r = '0;
  assign io_xbar_req_valid = 1'b0;
  assign io_xbar_req = '0;
  assign io_xbar_dat_valid = 1'b0;
  assign io_xbar_dat = '0;
  assign io_xbar_rsp_ready = 1'b1;
  assign io_xbar_dat_ready = 1'b1;

endmodule
