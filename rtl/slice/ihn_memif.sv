// AXI4 master of one slice: line reads into the read buffer, write-backs from the line buffer.
module ihn_memif
  import ihn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Reads, always accepted
    input logic     dec_mem_rd_valid_s3,
    input mem_req_t dec_mem_rd_s3,
    input logic     trk_mem_rd_valid,
    input mem_req_t trk_mem_rd,

    output logic      mem_trk_rd_done_valid,
    output mem_done_t mem_trk_rd_done,

    // Writes
    input  logic      trk_mem_wr_valid,
    input  mem_req_t  trk_mem_wr,
    output logic      mem_trk_wr_ready,
    output logic      mem_trk_wr_done_valid,
    output mem_done_t mem_trk_wr_done,

    // Read data into the read buffer
    output logic     mem_dp_rd_valid,
    output trk_idx_t mem_dp_rd_trk,
    output logic     mem_dp_rd_beat,
    output data_t    mem_dp_rd_data,

    // Write data out of the line buffer, one cycle after the request
    output logic     mem_dp_wdata_req_valid,
    output trk_idx_t mem_dp_wdata_req_trk,
    output logic     mem_dp_wdata_req_beat,
    input  logic     dp_mem_wdata_req_ready,
    input  logic     dp_mem_wdata_valid,
    input  data_t    dp_mem_wdata,
    input  byte_en_t dp_mem_wdata_strb,

    // AXI4 master
    output logic    hn_mem_aw_valid,
    output mem_ax_t hn_mem_aw,
    input  logic    mem_hn_aw_ready,
    output logic    hn_mem_w_valid,
    output mem_w_t  hn_mem_w,
    input  logic    mem_hn_w_ready,
    input  logic    mem_hn_b_valid,
    input  mem_b_t  mem_hn_b,
    output logic    hn_mem_b_ready,
    output logic    hn_mem_ar_valid,
    output mem_ax_t hn_mem_ar,
    input  logic    mem_hn_ar_ready,
    input  logic    mem_hn_r_valid,
    input  mem_r_t  mem_hn_r,
    output logic    hn_mem_r_ready,

    output logic      mem_regs_err,
    output axi_resp_e mem_regs_err_resp,
    output addr_t     mem_regs_err_addr,
    output logic      mem_regs_read,
    output logic      mem_regs_write
);

  assign mem_trk_rd_done_valid = 1'b0;
  assign mem_trk_rd_done = '0;
  assign mem_trk_wr_ready = 1'b0;
  assign mem_trk_wr_done_valid = 1'b0;
  assign mem_trk_wr_done = '0;
  assign mem_dp_rd_valid = 1'b0;
  assign mem_dp_rd_trk = '0;
  assign mem_dp_rd_beat = 1'b0;
  assign mem_dp_rd_data = '0;
  assign mem_dp_wdata_req_valid = 1'b0;
  assign mem_dp_wdata_req_trk = '0;
  assign mem_dp_wdata_req_beat = 1'b0;
  assign hn_mem_aw_valid = 1'b0;
  assign hn_mem_aw = '0;
  assign hn_mem_w_valid = 1'b0;
  assign hn_mem_w = '0;
  assign hn_mem_b_ready = 1'b0;
  assign hn_mem_ar_valid = 1'b0;
  assign hn_mem_ar = '0;
  assign hn_mem_r_ready = 1'b0;
  assign mem_regs_err = 1'b0;
  assign mem_regs_err_resp = AXI_OKAY;
  assign mem_regs_err_addr = '0;
  assign mem_regs_read = 1'b0;
  assign mem_regs_write = 1'b0;

endmodule
