// Line buffers and read buffers of one slice, with their inbound and outbound sides.
module ihn_datapath
  import ihn_pkg::*;
#(
    parameter int unsigned SLICE_ID = 0
) (
    input logic clk,
    input logic rst_n,

    // Inbound data into the line buffer, one beat per cycle
    input  logic          xbar_slc_dat_valid,
    input  slc_dat_t      xbar_slc_dat,
    output logic          dp_trk_dat_check_valid,
    output dp_dat_check_t dp_trk_dat_check,
    input  logic          trk_dp_dat_ok,
    input  logic          trk_dp_dat_spare,
    output logic          dp_trk_dat_valid,
    output dp_dat_event_t dp_trk_dat,
    output trk_vec_t      dp_trk_dat_hit,
    output logic          dp_trk_dat_spare,

    // Kept snoop beats that sit in the spare line
    input logic [NUM_TRK*BEATS-1:0] trk_dp_lb_spare,

    // Write mode of each tracker's write data
    input logic       trk_dp_wr_cfg_valid,
    input dp_wr_cfg_t trk_dp_wr_cfg,

    // Memory read data, forwarded or into the read buffer
    input  logic     mem_dp_rd_valid,
    input  trk_idx_t mem_dp_rd_trk,
    input  logic     mem_dp_rd_beat,
    input  logic     mem_dp_rd_pair,
    input  data_t    mem_dp_rd_data,
    output trk_idx_t dp_trk_fwd_trk,
    input  logic     trk_dp_fwd_ok,
    input  dp_send_t trk_dp_fwd,
    output logic     dp_trk_fwd_done_valid,
    output trk_idx_t dp_trk_fwd_done_idx,

    // Memory write data out of the line buffer
    input  logic     mem_dp_wdata_req_valid,
    input  trk_idx_t mem_dp_wdata_req_trk,
    input  logic     mem_dp_wdata_req_beat,
    output logic     dp_mem_wdata_req_ready,
    output logic     dp_mem_wdata_valid,
    output data_t    dp_mem_wdata,
    output byte_en_t dp_mem_wdata_strb,

    // Line sends to the ports
    input  logic                        trk_dp_send_valid,
    input  dp_send_t                    trk_dp_send,
    output port_vec_t                   dp_trk_send_ready,
    output logic                        dp_trk_send_done_valid,
    output trk_idx_t                    dp_trk_send_done_idx,
    output logic      [NUM_IOPORTS-1:0] dp_trk_io_sent_valid,
    output trk_idx_t  [NUM_IOPORTS-1:0] dp_trk_io_sent_idx,

    // Outbound data queues
    output logic  [NUM_PORTS-1:0] slc_xbar_dat_valid,
    output cdat_t [NUM_PORTS-1:0] slc_xbar_dat,
    input  logic  [NUM_PORTS-1:0] xbar_slc_dat_ready
);

  localparam int unsigned BUF_DEPTH = NUM_TRK * BEATS;
  localparam int unsigned LBUF_DEPTH = 2 * BUF_DEPTH;  // a spare line per tracker
  localparam int unsigned LBUF_ADDR_W = $clog2(LBUF_DEPTH);

  typedef logic [TRK_W:0] buf_addr_t;
  typedef logic [LBUF_ADDR_W-1:0] lbuf_addr_t;

  function automatic buf_addr_t buf_addr(trk_idx_t trk, logic beat);
    return {trk_slot(trk), beat};
  endfunction

  // INBOUND BEATS
  logic       lbuf_in_read;
  logic       rbuf_in_read;
  buf_addr_t  in_addr_i0;
  logic       in_spare_i0;
  data_t      lbuf_rd_data;
  data_t      rbuf_rd_data;
  logic       lbuf_wr_en;
  lbuf_addr_t lbuf_wr_addr;
  data_t      lbuf_wr_data;
  buf_addr_t  wdata_addr;
  byte_en_t   wdata_strb;
  lbuf_addr_t           out_lbuf_rd_addr;
  logic [BUF_DEPTH-1:0] read_spare;

  ihn_dp_inbound u_inbound (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .xbar_slc_dat_valid    (xbar_slc_dat_valid),
      .xbar_slc_dat          (xbar_slc_dat),
      .dp_trk_dat_check_valid(dp_trk_dat_check_valid),
      .dp_trk_dat_check      (dp_trk_dat_check),
      .trk_dp_dat_ok         (trk_dp_dat_ok),
      .trk_dp_dat_spare      (trk_dp_dat_spare),
      .dp_trk_dat_valid      (dp_trk_dat_valid),
      .dp_trk_dat            (dp_trk_dat),
      .dp_trk_dat_hit        (dp_trk_dat_hit),
      .dp_trk_dat_spare      (dp_trk_dat_spare),
      .trk_dp_lb_spare       (trk_dp_lb_spare),
      .trk_dp_wr_cfg_valid   (trk_dp_wr_cfg_valid),
      .trk_dp_wr_cfg         (trk_dp_wr_cfg),
      .lbuf_in_read          (lbuf_in_read),
      .rbuf_in_read          (rbuf_in_read),
      .in_addr_i0            (in_addr_i0),
      .in_spare_i0           (in_spare_i0),
      .lbuf_rd_data          (lbuf_rd_data),
      .rbuf_rd_data          (rbuf_rd_data),
      .lbuf_wr_en            (lbuf_wr_en),
      .lbuf_wr_addr          (lbuf_wr_addr),
      .lbuf_wr_data          (lbuf_wr_data),
      .mask_rd_addr          (wdata_addr),
      .mask_rd_data          (wdata_strb),
      .read_spare            (read_spare)
  );

  // OUTBOUND DATA
  logic      out_lbuf_rd_en;
  logic      out_rbuf_rd_en;
  buf_addr_t out_rbuf_rd_addr;
  logic      fwd_rbuf_skip;

  ihn_dp_outbound #(
      .SLICE_ID(SLICE_ID)
  ) u_outbound (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .trk_dp_send_valid     (trk_dp_send_valid),
      .trk_dp_send           (trk_dp_send),
      .dp_trk_send_ready     (dp_trk_send_ready),
      .dp_trk_send_done_valid(dp_trk_send_done_valid),
      .dp_trk_send_done_idx  (dp_trk_send_done_idx),
      .mem_dp_rd_valid       (mem_dp_rd_valid),
      .mem_dp_rd_trk         (mem_dp_rd_trk),
      .mem_dp_rd_pair        (mem_dp_rd_pair),
      .mem_dp_rd_data        (mem_dp_rd_data),
      .dp_trk_fwd_trk        (dp_trk_fwd_trk),
      .trk_dp_fwd_ok         (trk_dp_fwd_ok),
      .trk_dp_fwd            (trk_dp_fwd),
      .dp_trk_fwd_done_valid (dp_trk_fwd_done_valid),
      .dp_trk_fwd_done_idx   (dp_trk_fwd_done_idx),
      .fwd_rbuf_skip         (fwd_rbuf_skip),
      .mem_dp_wdata_req_valid(mem_dp_wdata_req_valid),
      .mem_dp_wdata_req_trk  (mem_dp_wdata_req_trk),
      .mem_dp_wdata_req_beat (mem_dp_wdata_req_beat),
      .dp_mem_wdata_req_ready(dp_mem_wdata_req_ready),
      .dp_mem_wdata_valid    (dp_mem_wdata_valid),
      .wdata_addr            (wdata_addr),
      .dp_trk_io_sent_valid  (dp_trk_io_sent_valid),
      .dp_trk_io_sent_idx    (dp_trk_io_sent_idx),
      .lbuf_in_read          (lbuf_in_read),
      .rbuf_in_read          (rbuf_in_read),
      .read_spare            (read_spare),
      .out_lbuf_rd_en        (out_lbuf_rd_en),
      .out_lbuf_rd_addr      (out_lbuf_rd_addr),
      .lbuf_rd_data          (lbuf_rd_data),
      .out_rbuf_rd_en        (out_rbuf_rd_en),
      .out_rbuf_rd_addr      (out_rbuf_rd_addr),
      .rbuf_rd_data          (rbuf_rd_data),
      .slc_xbar_dat_valid    (slc_xbar_dat_valid),
      .slc_xbar_dat          (slc_xbar_dat),
      .xbar_slc_dat_ready    (xbar_slc_dat_ready)
  );

  // BUFFER RAMS
  // Inbound reads take the read ports first, and sends and memory writes wait.
  // A beat is read from its tracker's spare line where its kept copy sits.
  // A forwarded beat skips the read buffer.
  logic       lbuf_rd_en;
  lbuf_addr_t lbuf_rd_addr;
  logic       rbuf_rd_en;
  buf_addr_t  rbuf_rd_addr;
  logic       rbuf_wr_en;

  assign lbuf_rd_en = lbuf_in_read || out_lbuf_rd_en;

  assign lbuf_rd_addr = lbuf_in_read ? {in_spare_i0, in_addr_i0} : out_lbuf_rd_addr;

  assign rbuf_rd_en   = rbuf_in_read || out_rbuf_rd_en;
  assign rbuf_rd_addr = rbuf_in_read ? in_addr_i0 : out_rbuf_rd_addr;
  assign rbuf_wr_en   = mem_dp_rd_valid && !fwd_rbuf_skip;

  ihn_ram_1r1w #(
      .DEPTH(LBUF_DEPTH),
      .WIDTH(DATA_W)
  ) u_line_buffer (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (lbuf_rd_en),
      .rd_addr(lbuf_rd_addr),
      .rd_data(lbuf_rd_data),
      .wr_en  (lbuf_wr_en),
      .wr_addr(lbuf_wr_addr),
      .wr_data(lbuf_wr_data)
  );

  ihn_ram_1r1w #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(DATA_W)
  ) u_read_buffer (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (rbuf_rd_en),
      .rd_addr(rbuf_rd_addr),
      .rd_data(rbuf_rd_data),
      .wr_en  (rbuf_wr_en),
      .wr_addr(buf_addr(mem_dp_rd_trk, mem_dp_rd_beat)),
      .wr_data(mem_dp_rd_data)
  );

  // Memory write data, strobes from the byte masks
  // A byte without its strobe is driven zero rather than left as stale or never
  // written buffer contents.
  assign dp_mem_wdata_strb = wdata_strb;

  always_comb begin
    for (int unsigned i = 0; i < BYTE_EN_W; i++) begin
      dp_mem_wdata[8*i+:8] = wdata_strb[i] ? lbuf_rd_data[8*i+:8] : 8'h00;
    end
  end

endmodule
