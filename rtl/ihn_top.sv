// Isonoe-HN home node top level.
module ihn_top
  import ihn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // CACHING PORTS
    output cport_vec_t                        hn_cl_link_req,
    input  cport_vec_t                        cl_hn_link_ack,
    input  cport_vec_t                        cl_hn_coh_req,
    output cport_vec_t                        hn_cl_coh_ack,
    input  cport_vec_t                        cl_hn_req_valid,
    input  native_req_t     [NUM_CPORTS-1:0] cl_hn_req,
    output cport_vec_t                        hn_cl_req_credit,
    input  cport_vec_t                        cl_hn_rsp_valid,
    input  rsp_in_t         [NUM_CPORTS-1:0] cl_hn_rsp,
    output cport_vec_t                        hn_cl_rsp_credit,
    input  cport_vec_t                        cl_hn_dat_valid,
    input  dat_in_t         [NUM_CPORTS-1:0] cl_hn_dat,
    output cport_vec_t                        hn_cl_dat_credit,
    output cport_vec_t                        hn_cl_snp_valid,
    output native_snp_msg_t [NUM_CPORTS-1:0] hn_cl_snp,
    input  cport_vec_t                        cl_hn_snp_credit,
    output cport_vec_t                        hn_cl_rsp_valid,
    output native_rsp_msg_t [NUM_CPORTS-1:0] hn_cl_rsp,
    input  cport_vec_t                        cl_hn_rsp_credit,
    output cport_vec_t                        hn_cl_dat_valid,
    output native_dat_msg_t [NUM_CPORTS-1:0] hn_cl_dat,
    input  cport_vec_t                        cl_hn_dat_credit,

    // I/O PORTS
    input  logic   [NUM_IOPORTS-1:0] io_hn_aw_valid,
    input  io_ax_t [NUM_IOPORTS-1:0] io_hn_aw,
    output logic   [NUM_IOPORTS-1:0] hn_io_aw_ready,
    input  logic   [NUM_IOPORTS-1:0] io_hn_w_valid,
    input  io_w_t  [NUM_IOPORTS-1:0] io_hn_w,
    output logic   [NUM_IOPORTS-1:0] hn_io_w_ready,
    output logic   [NUM_IOPORTS-1:0] hn_io_b_valid,
    output io_b_t  [NUM_IOPORTS-1:0] hn_io_b,
    input  logic   [NUM_IOPORTS-1:0] io_hn_b_ready,
    input  logic   [NUM_IOPORTS-1:0] io_hn_ar_valid,
    input  io_ax_t [NUM_IOPORTS-1:0] io_hn_ar,
    output logic   [NUM_IOPORTS-1:0] hn_io_ar_ready,
    output logic   [NUM_IOPORTS-1:0] hn_io_r_valid,
    output io_r_t  [NUM_IOPORTS-1:0] hn_io_r,
    input  logic   [NUM_IOPORTS-1:0] io_hn_r_ready,

    // MEMORY PORTS
    output logic    [NUM_SLICES-1:0] hn_mem_aw_valid,
    output mem_ax_t [NUM_SLICES-1:0] hn_mem_aw,
    input  logic    [NUM_SLICES-1:0] mem_hn_aw_ready,
    output logic    [NUM_SLICES-1:0] hn_mem_w_valid,
    output mem_w_t  [NUM_SLICES-1:0] hn_mem_w,
    input  logic    [NUM_SLICES-1:0] mem_hn_w_ready,
    input  logic    [NUM_SLICES-1:0] mem_hn_b_valid,
    input  mem_b_t  [NUM_SLICES-1:0] mem_hn_b,
    output logic    [NUM_SLICES-1:0] hn_mem_b_ready,
    output logic    [NUM_SLICES-1:0] hn_mem_ar_valid,
    output mem_ax_t [NUM_SLICES-1:0] hn_mem_ar,
    input  logic    [NUM_SLICES-1:0] mem_hn_ar_ready,
    input  logic    [NUM_SLICES-1:0] mem_hn_r_valid,
    input  mem_r_t  [NUM_SLICES-1:0] mem_hn_r,
    output logic    [NUM_SLICES-1:0] hn_mem_r_ready,

    // APB AND INTERRUPT
    input  logic        apb_hn_psel,
    input  logic        apb_hn_penable,
    input  logic        apb_hn_pwrite,
    input  logic [15:0] apb_hn_paddr,
    input  logic [31:0] apb_hn_pwdata,
    input  logic [ 3:0] apb_hn_pstrb,
    input  logic [ 2:0] apb_hn_pprot,
    output logic        hn_apb_pready,
    output logic [31:0] hn_apb_prdata,
    output logic        hn_apb_pslverr,
    output logic        hn_irq
);

  logic rst_n_sync;

  // PORT SIDE
  logic      [ NUM_PORTS-1:0] port_xbar_req_valid;
  creq_t     [ NUM_PORTS-1:0] port_xbar_req;
  logic      [ NUM_PORTS-1:0] xbar_port_req_ready;
  logic      [NUM_CPORTS-1:0] cp_xbar_rsp_valid;
  rsp_in_t   [NUM_CPORTS-1:0] cp_xbar_rsp;
  logic      [ NUM_PORTS-1:0] port_xbar_dat_valid;
  dat_in_t   [ NUM_PORTS-1:0] port_xbar_dat;
  logic      [ NUM_PORTS-1:0] xbar_port_dat_ready;
  logic      [NUM_CPORTS-1:0] xbar_cp_snp_valid;
  csnp_t     [NUM_CPORTS-1:0] xbar_cp_snp;
  logic      [NUM_CPORTS-1:0] cp_xbar_snp_ready;
  logic      [ NUM_PORTS-1:0] xbar_port_rsp_valid;
  crsp_t     [ NUM_PORTS-1:0] xbar_port_rsp;
  logic      [ NUM_PORTS-1:0] port_xbar_rsp_ready;
  logic      [ NUM_PORTS-1:0] xbar_port_dat_valid;
  cdat_t     [ NUM_PORTS-1:0] xbar_port_dat;
  logic      [ NUM_PORTS-1:0] port_xbar_dat_ready;

  // REGISTER BLOCK
  logic                         regs_cp_init_done;
  table_t       [NUM_CPORTS-1:0] regs_cp_table;
  cport_vec_t                   regs_cp_in_domain;
  cport_vec_t                   cp_regs_link_up;
  cport_vec_t                   cp_regs_err;
  prot_err_e    [NUM_CPORTS-1:0] cp_regs_err_kind;
  txn_t         [NUM_CPORTS-1:0] cp_regs_err_info;
  logic [NUM_CPORTS-1:0][3:0]   cp_regs_err_opcode;
  logic [NUM_CPORTS-1:0][2:0]   cp_regs_err_channel;
  cport_vec_t                   cp_regs_acks;
  cport_vec_t                   xbar_regs_acks;
  cport_vec_t                   port_regs_acks;
  cport_vec_t                   cp_regs_req;
  cport_vec_t                   cp_regs_pending;
  cport_vec_t                   xbar_regs_req_pending;
  cport_vec_t                   port_regs_pending;
  cport_vec_t                   regs_cp_link_hold;
  logic                         regs_io_init_done;
  io_status_t   [NUM_IOPORTS-1:0] io_regs_status;
  slc_cfg_t                     regs_slc_cfg;
  slc_dbg_req_t [NUM_SLICES-1:0] regs_slc_dbg_req;
  logic         [NUM_SLICES-1:0] slc_regs_dbg_ack;
  slc_dbg_rsp_t [NUM_SLICES-1:0] slc_regs_dbg_rsp;
  slc_dbg_req_t [NUM_SLICES-1:0] regs_slc_lost_clr_req;
  logic         [NUM_SLICES-1:0] slc_regs_lost_clr_ack;
  slc_status_t  [NUM_SLICES-1:0] slc_regs_status;

  // SLICE SIDE
  logic    [NUM_SLICES-1:0][ NUM_PORTS-1:0] xbar_slc_req_valid;
  creq_t   [NUM_SLICES-1:0][ NUM_PORTS-1:0] xbar_slc_req;
  logic    [NUM_SLICES-1:0][ NUM_PORTS-1:0] slc_xbar_req_ready;
  logic    [NUM_SLICES-1:0][NUM_CPORTS-1:0] xbar_slc_rsp_valid;
  rsp_in_t [NUM_SLICES-1:0][NUM_CPORTS-1:0] xbar_slc_rsp;
  logic    [NUM_SLICES-1:0]                 xbar_slc_dat_valid;
  slc_dat_t [NUM_SLICES-1:0]                xbar_slc_dat;
  logic    [NUM_SLICES-1:0][NUM_CPORTS-1:0] slc_xbar_snp_valid;
  csnp_t   [NUM_SLICES-1:0][NUM_CPORTS-1:0] slc_xbar_snp;
  logic    [NUM_SLICES-1:0][NUM_CPORTS-1:0] xbar_slc_snp_ready;
  logic    [NUM_SLICES-1:0][ NUM_PORTS-1:0] slc_xbar_rsp_valid;
  crsp_t   [NUM_SLICES-1:0][ NUM_PORTS-1:0] slc_xbar_rsp;
  logic    [NUM_SLICES-1:0][ NUM_PORTS-1:0] xbar_slc_rsp_ready;
  logic    [NUM_SLICES-1:0][ NUM_PORTS-1:0] slc_xbar_dat_valid;
  cdat_t   [NUM_SLICES-1:0][ NUM_PORTS-1:0] slc_xbar_dat;
  logic    [NUM_SLICES-1:0][ NUM_PORTS-1:0] xbar_slc_dat_ready;

  ihn_reset_sync u_reset_sync (
      .clk        (clk),
      .rst_n_async(rst_n),
      .rst_n_sync (rst_n_sync)
  );

  // CACHING-PORT ADAPTERS
  for (genvar port = 0; port < NUM_CPORTS; port++) begin : g_cport
    ihn_cport #(
        .PORT_ID(port)
    ) u_cport (
        .clk              (clk),
        .rst_n            (rst_n_sync),
        .hn_cl_link_req   (hn_cl_link_req[port]),
        .cl_hn_link_ack   (cl_hn_link_ack[port]),
        .cl_hn_req_valid  (cl_hn_req_valid[port]),
        .cl_hn_req        (cl_hn_req[port]),
        .hn_cl_req_credit (hn_cl_req_credit[port]),
        .cl_hn_rsp_valid  (cl_hn_rsp_valid[port]),
        .cl_hn_rsp        (cl_hn_rsp[port]),
        .hn_cl_rsp_credit (hn_cl_rsp_credit[port]),
        .cl_hn_dat_valid  (cl_hn_dat_valid[port]),
        .cl_hn_dat        (cl_hn_dat[port]),
        .hn_cl_dat_credit (hn_cl_dat_credit[port]),
        .hn_cl_snp_valid  (hn_cl_snp_valid[port]),
        .hn_cl_snp        (hn_cl_snp[port]),
        .cl_hn_snp_credit (cl_hn_snp_credit[port]),
        .hn_cl_rsp_valid  (hn_cl_rsp_valid[port]),
        .hn_cl_rsp        (hn_cl_rsp[port]),
        .cl_hn_rsp_credit (cl_hn_rsp_credit[port]),
        .hn_cl_dat_valid  (hn_cl_dat_valid[port]),
        .hn_cl_dat        (hn_cl_dat[port]),
        .cl_hn_dat_credit (cl_hn_dat_credit[port]),
        .regs_cp_init_done(regs_cp_init_done),
        .regs_cp_table    (regs_cp_table[port]),
        .regs_cp_in_domain(regs_cp_in_domain[port]),
        .cp_regs_link_up  (cp_regs_link_up[port]),
        .cp_regs_err      (cp_regs_err[port]),
        .cp_regs_err_kind (cp_regs_err_kind[port]),
        .cp_regs_err_info (cp_regs_err_info[port]),
        .cp_regs_err_opcode(cp_regs_err_opcode[port]),
        .cp_regs_err_channel(cp_regs_err_channel[port]),
        .cp_regs_acks     (cp_regs_acks[port]),
        .cp_regs_req      (cp_regs_req[port]),
        .cp_regs_pending  (cp_regs_pending[port]),
        .regs_cp_link_hold(regs_cp_link_hold[port]),
        .cp_xbar_req_valid(port_xbar_req_valid[port]),
        .cp_xbar_req      (port_xbar_req[port]),
        .xbar_cp_req_ready(xbar_port_req_ready[port]),
        .cp_xbar_rsp_valid(cp_xbar_rsp_valid[port]),
        .cp_xbar_rsp      (cp_xbar_rsp[port]),
        .cp_xbar_dat_valid(port_xbar_dat_valid[port]),
        .cp_xbar_dat      (port_xbar_dat[port]),
        .xbar_cp_dat_ready(xbar_port_dat_ready[port]),
        .xbar_cp_snp_valid(xbar_cp_snp_valid[port]),
        .xbar_cp_snp      (xbar_cp_snp[port]),
        .cp_xbar_snp_ready(cp_xbar_snp_ready[port]),
        .xbar_cp_rsp_valid(xbar_port_rsp_valid[port]),
        .xbar_cp_rsp      (xbar_port_rsp[port]),
        .cp_xbar_rsp_ready(port_xbar_rsp_ready[port]),
        .xbar_cp_dat_valid(xbar_port_dat_valid[port]),
        .xbar_cp_dat      (xbar_port_dat[port]),
        .cp_xbar_dat_ready(port_xbar_dat_ready[port])
    );
  end

  // I/O BRIDGES
  for (genvar io = 0; io < NUM_IOPORTS; io++) begin : g_iobridge
    localparam int unsigned Port = NUM_CPORTS + io;

    ihn_iobridge #(
        .PORT_ID(Port)
    ) u_iobridge (
        .clk              (clk),
        .rst_n            (rst_n_sync),
        .regs_io_init_done(regs_io_init_done),
        .io_regs_status   (io_regs_status[io]),
        .io_hn_aw_valid   (io_hn_aw_valid[io]),
        .io_hn_aw         (io_hn_aw[io]),
        .hn_io_aw_ready   (hn_io_aw_ready[io]),
        .io_hn_w_valid    (io_hn_w_valid[io]),
        .io_hn_w          (io_hn_w[io]),
        .hn_io_w_ready    (hn_io_w_ready[io]),
        .hn_io_b_valid    (hn_io_b_valid[io]),
        .hn_io_b          (hn_io_b[io]),
        .io_hn_b_ready    (io_hn_b_ready[io]),
        .io_hn_ar_valid   (io_hn_ar_valid[io]),
        .io_hn_ar         (io_hn_ar[io]),
        .hn_io_ar_ready   (hn_io_ar_ready[io]),
        .hn_io_r_valid    (hn_io_r_valid[io]),
        .hn_io_r          (hn_io_r[io]),
        .io_hn_r_ready    (io_hn_r_ready[io]),
        .io_xbar_req_valid(port_xbar_req_valid[Port]),
        .io_xbar_req      (port_xbar_req[Port]),
        .xbar_io_req_ready(xbar_port_req_ready[Port]),
        .io_xbar_dat_valid(port_xbar_dat_valid[Port]),
        .io_xbar_dat      (port_xbar_dat[Port]),
        .xbar_io_dat_ready(xbar_port_dat_ready[Port]),
        .xbar_io_rsp_valid(xbar_port_rsp_valid[Port]),
        .xbar_io_rsp      (xbar_port_rsp[Port]),
        .io_xbar_rsp_ready(port_xbar_rsp_ready[Port]),
        .xbar_io_dat_valid(xbar_port_dat_valid[Port]),
        .xbar_io_dat      (xbar_port_dat[Port]),
        .io_xbar_dat_ready(port_xbar_dat_ready[Port])
    );
  end

  // Requests of a port that are in the adapter, retried or still queued in the
  // crossbar
  assign port_regs_pending = cp_regs_pending | xbar_regs_req_pending;
  assign port_regs_acks = cp_regs_acks | xbar_regs_acks;

  ihn_xbar u_xbar (
      .clk                (clk),
      .rst_n              (rst_n_sync),
      .port_xbar_req_valid(port_xbar_req_valid),
      .port_xbar_req      (port_xbar_req),
      .xbar_port_req_ready(xbar_port_req_ready),
      .cp_xbar_link_up    (cp_regs_link_up),
      .xbar_regs_req_pending(xbar_regs_req_pending),
      .xbar_regs_acks     (xbar_regs_acks),
      .cp_xbar_rsp_valid  (cp_xbar_rsp_valid),
      .cp_xbar_rsp        (cp_xbar_rsp),
      .port_xbar_dat_valid(port_xbar_dat_valid),
      .port_xbar_dat      (port_xbar_dat),
      .xbar_port_dat_ready(xbar_port_dat_ready),
      .xbar_cp_snp_valid  (xbar_cp_snp_valid),
      .xbar_cp_snp        (xbar_cp_snp),
      .cp_xbar_snp_ready  (cp_xbar_snp_ready),
      .xbar_port_rsp_valid(xbar_port_rsp_valid),
      .xbar_port_rsp      (xbar_port_rsp),
      .port_xbar_rsp_ready(port_xbar_rsp_ready),
      .xbar_port_dat_valid(xbar_port_dat_valid),
      .xbar_port_dat      (xbar_port_dat),
      .port_xbar_dat_ready(port_xbar_dat_ready),
      .xbar_slc_req_valid (xbar_slc_req_valid),
      .xbar_slc_req       (xbar_slc_req),
      .slc_xbar_req_ready (slc_xbar_req_ready),
      .xbar_slc_rsp_valid (xbar_slc_rsp_valid),
      .xbar_slc_rsp       (xbar_slc_rsp),
      .xbar_slc_dat_valid (xbar_slc_dat_valid),
      .xbar_slc_dat       (xbar_slc_dat),
      .slc_xbar_snp_valid (slc_xbar_snp_valid),
      .slc_xbar_snp       (slc_xbar_snp),
      .xbar_slc_snp_ready (xbar_slc_snp_ready),
      .slc_xbar_rsp_valid (slc_xbar_rsp_valid),
      .slc_xbar_rsp       (slc_xbar_rsp),
      .xbar_slc_rsp_ready (xbar_slc_rsp_ready),
      .slc_xbar_dat_valid (slc_xbar_dat_valid),
      .slc_xbar_dat       (slc_xbar_dat),
      .xbar_slc_dat_ready (xbar_slc_dat_ready)
  );

  // SLICES
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    ihn_slice #(
        .SLICE_ID(slice)
    ) u_slice (
        .clk                  (clk),
        .rst_n                (rst_n_sync),
        .xbar_slc_req_valid   (xbar_slc_req_valid[slice]),
        .xbar_slc_req         (xbar_slc_req[slice]),
        .slc_xbar_req_ready   (slc_xbar_req_ready[slice]),
        .xbar_slc_rsp_valid   (xbar_slc_rsp_valid[slice]),
        .xbar_slc_rsp         (xbar_slc_rsp[slice]),
        .xbar_slc_dat_valid   (xbar_slc_dat_valid[slice]),
        .xbar_slc_dat         (xbar_slc_dat[slice]),
        .slc_xbar_snp_valid   (slc_xbar_snp_valid[slice]),
        .slc_xbar_snp         (slc_xbar_snp[slice]),
        .xbar_slc_snp_ready   (xbar_slc_snp_ready[slice]),
        .slc_xbar_rsp_valid   (slc_xbar_rsp_valid[slice]),
        .slc_xbar_rsp         (slc_xbar_rsp[slice]),
        .xbar_slc_rsp_ready   (xbar_slc_rsp_ready[slice]),
        .slc_xbar_dat_valid   (slc_xbar_dat_valid[slice]),
        .slc_xbar_dat         (slc_xbar_dat[slice]),
        .xbar_slc_dat_ready   (xbar_slc_dat_ready[slice]),
        .hn_mem_aw_valid      (hn_mem_aw_valid[slice]),
        .hn_mem_aw            (hn_mem_aw[slice]),
        .mem_hn_aw_ready      (mem_hn_aw_ready[slice]),
        .hn_mem_w_valid       (hn_mem_w_valid[slice]),
        .hn_mem_w             (hn_mem_w[slice]),
        .mem_hn_w_ready       (mem_hn_w_ready[slice]),
        .mem_hn_b_valid       (mem_hn_b_valid[slice]),
        .mem_hn_b             (mem_hn_b[slice]),
        .hn_mem_b_ready       (hn_mem_b_ready[slice]),
        .hn_mem_ar_valid      (hn_mem_ar_valid[slice]),
        .hn_mem_ar            (hn_mem_ar[slice]),
        .mem_hn_ar_ready      (mem_hn_ar_ready[slice]),
        .mem_hn_r_valid       (mem_hn_r_valid[slice]),
        .mem_hn_r             (mem_hn_r[slice]),
        .hn_mem_r_ready       (hn_mem_r_ready[slice]),
        .regs_slc_cfg         (regs_slc_cfg),
        .regs_slc_dbg_req     (regs_slc_dbg_req[slice]),
        .slc_regs_dbg_ack     (slc_regs_dbg_ack[slice]),
        .slc_regs_dbg_rsp     (slc_regs_dbg_rsp[slice]),
        .regs_slc_lost_clr_req(regs_slc_lost_clr_req[slice]),
        .slc_regs_lost_clr_ack(slc_regs_lost_clr_ack[slice]),
        .slc_regs_status      (slc_regs_status[slice])
    );
  end

  ihn_regs u_regs (
      .clk                  (clk),
      .rst_n                (rst_n_sync),
      .apb_hn_psel          (apb_hn_psel),
      .apb_hn_penable       (apb_hn_penable),
      .apb_hn_pwrite        (apb_hn_pwrite),
      .apb_hn_paddr         (apb_hn_paddr),
      .apb_hn_pwdata        (apb_hn_pwdata),
      .apb_hn_pstrb         (apb_hn_pstrb),
      .apb_hn_pprot         (apb_hn_pprot),
      .hn_apb_pready        (hn_apb_pready),
      .hn_apb_prdata        (hn_apb_prdata),
      .hn_apb_pslverr       (hn_apb_pslverr),
      .hn_irq               (hn_irq),
      .cl_hn_coh_req        (cl_hn_coh_req),
      .hn_cl_coh_ack        (hn_cl_coh_ack),
      .hn_cl_link_req       (hn_cl_link_req),
      .cl_hn_link_ack       (cl_hn_link_ack),
      .regs_cp_init_done    (regs_cp_init_done),
      .regs_cp_table        (regs_cp_table),
      .regs_cp_in_domain    (regs_cp_in_domain),
      .cp_regs_link_up      (cp_regs_link_up),
      .cp_regs_err          (cp_regs_err),
      .cp_regs_err_kind     (cp_regs_err_kind),
      .cp_regs_err_info     (cp_regs_err_info),
      .cp_regs_err_opcode   (cp_regs_err_opcode),
      .cp_regs_err_channel  (cp_regs_err_channel),
      .port_regs_acks       (port_regs_acks),
      .cp_regs_req          (cp_regs_req),
      .port_regs_pending    (port_regs_pending),
      .regs_cp_link_hold    (regs_cp_link_hold),
      .regs_io_init_done    (regs_io_init_done),
      .io_regs_status       (io_regs_status),
      .regs_slc_cfg         (regs_slc_cfg),
      .regs_slc_dbg_req     (regs_slc_dbg_req),
      .slc_regs_dbg_ack     (slc_regs_dbg_ack),
      .slc_regs_dbg_rsp     (slc_regs_dbg_rsp),
      .regs_slc_lost_clr_req(regs_slc_lost_clr_req),
      .slc_regs_lost_clr_ack(slc_regs_lost_clr_ack),
      .slc_regs_status      (slc_regs_status)
  );

endmodule
