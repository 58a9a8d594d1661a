// Line buffers, read buffers and outbound data queues of one slice.
module ihn_datapath
  import ihn_pkg::*;
#(
    parameter int unsigned SLICE_ID = 0
) (
    input logic clk,
    input logic rst_n,

    // Inbound data into the line buffer, one beat per cycle
    input  logic          xbar_slc_dat_valid,
    input  dat_in_t       xbar_slc_dat,
    output logic          dp_trk_dat_valid,
    output dp_dat_event_t dp_trk_dat,

    // Memory read data into the read buffer
    input logic     mem_dp_rd_valid,
    input trk_idx_t mem_dp_rd_trk,
    input logic     mem_dp_rd_beat,
    input data_t    mem_dp_rd_data,

    // Memory write data out of the line buffer
    input  logic     mem_dp_wdata_req_valid,
    input  trk_idx_t mem_dp_wdata_req_trk,
    input  logic     mem_dp_wdata_req_beat,
    output logic     dp_mem_wdata_req_ready,
    output logic     dp_mem_wdata_valid,
    output data_t    dp_mem_wdata,
    output byte_en_t dp_mem_wdata_strb,

    // Line sends to the ports
    input  logic      trk_dp_send_valid,
    input  dp_send_t  trk_dp_send,
    output port_vec_t dp_trk_send_ready,
    output logic      dp_trk_send_done_valid,
    output trk_idx_t  dp_trk_send_done_idx,

    // Outbound data queues
    output logic  [NUM_PORTS-1:0] slc_xbar_dat_valid,
    output cdat_t [NUM_PORTS-1:0] slc_xbar_dat,
    input  logic  [NUM_PORTS-1:0] xbar_slc_dat_ready
);

  assign dp_trk_dat_valid = 1'b0;
  assign dp_trk_dat = '0;
  assign dp_mem_wdata_req_ready = 1'b0;
  assign dp_mem_wdata_valid = 1'b0;
  assign dp_mem_wdata = '0;
  assign dp_mem_wdata_strb = '0;
  assign dp_trk_send_ready = '0;
  assign dp_trk_send_done_valid = 1'b0;
  assign dp_trk_send_done_idx = '0;
  assign slc_xbar_dat_valid = '0;
  assign slc_xbar_dat = '0;

endmodule
