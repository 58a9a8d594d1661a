// One address slice: arbiter, pipeline, trackers, snoop engine, data path and memory port.
module ihn_slice
  import ihn_pkg::*;
  import ihn_trk_pkg::*;
#(
    parameter int unsigned SLICE_ID = 0
) (
    input logic clk,
    input logic rst_n,

    // Requests
    input  logic  [NUM_PORTS-1:0] xbar_slc_req_valid,
    input  creq_t [NUM_PORTS-1:0] xbar_slc_req,
    output logic  [NUM_PORTS-1:0] slc_xbar_req_ready,

    // Inbound responses and data, always sunk
    input logic     [NUM_CPORTS-1:0] xbar_slc_rsp_valid,
    input rsp_in_t  [NUM_CPORTS-1:0] xbar_slc_rsp,
    input logic                      xbar_slc_dat_valid,
    input slc_dat_t                  xbar_slc_dat,

    // Outbound snoops, responses and data
    output logic  [NUM_CPORTS-1:0] slc_xbar_snp_valid,
    output csnp_t [NUM_CPORTS-1:0] slc_xbar_snp,
    input  logic  [NUM_CPORTS-1:0] xbar_slc_snp_ready,
    output logic  [ NUM_PORTS-1:0] slc_xbar_rsp_valid,
    output crsp_t [ NUM_PORTS-1:0] slc_xbar_rsp,
    input  logic  [ NUM_PORTS-1:0] xbar_slc_rsp_ready,
    output logic  [ NUM_PORTS-1:0] slc_xbar_dat_valid,
    output cdat_t [ NUM_PORTS-1:0] slc_xbar_dat,
    input  logic  [ NUM_PORTS-1:0] xbar_slc_dat_ready,

    // Memory port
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

    // Register block
    input  slc_cfg_t     regs_slc_cfg,
    input  slc_dbg_req_t regs_slc_dbg_req,
    output logic         slc_regs_dbg_ack,
    output slc_dbg_rsp_t slc_regs_dbg_rsp,
    input  slc_dbg_req_t regs_slc_lost_clr_req,
    output logic         slc_regs_lost_clr_ack,
    output slc_status_t  slc_regs_status
);

  typedef logic [3:0] tag_opcode_t;
  typedef logic [NUM_CPORTS-1:0][WAY_W:0] exerr_count_t;

  // PIPELINE STAGES
  pipe_op_t      arb_sf_op_s0;
  pipe_op_t      sf_op_s1;
  pipe_op_t      sf_op_s2;
  pipe_op_t      sf_op_s3;
  pipe_op_t      sf_op_s4;
  pipe_op_t      sf_op_s5;

  // ARBITER AND TRACKERS
  trk_vec_t      trk_arb_free;
  logic          arb_trk_alloc_valid;
  trk_idx_t      arb_trk_alloc_idx;
  creq_t         arb_trk_alloc_req;
  logic          trk_arb_rerun_valid;
  trk_idx_t      trk_arb_rerun_idx;
  creq_t         trk_arb_rerun_req;
  logic          arb_trk_rerun_ready;
  logic          arb_trk_rsp_valid;
  port_idx_t     arb_trk_rsp_port;
  crsp_t         arb_trk_rsp;
  port_vec_t     trk_arb_rsp_ready;
  logic          sf_arb_init_done;
  logic          arb_regs_retry;
  logic          arb_regs_resend_err;
  port_idx_t     arb_regs_resend_port;
  txn_t          arb_regs_resend_txn;
  op_e           arb_regs_resend_op;
  cport_vec_t    arb_regs_sweep_done;

  // HAZARD UNIT
  logic          arb_haz_alloc_valid;
  trk_idx_t      arb_haz_alloc_idx;
  line_addr_t    arb_haz_alloc_line;
  logic          haz_dec_sleep_s1;
  logic          dec_haz_victim_valid_s5;
  trk_idx_t      dec_haz_victim_idx_s5;
  line_addr_t    dec_haz_victim_line_s5;
  logic          trk_haz_release_valid;
  trk_idx_t      trk_haz_release_idx;
  logic          trk_haz_victim_done_valid;
  trk_idx_t      trk_haz_victim_done_idx;
  trk_vec_t      haz_trk_wake;
  trk_idx_t      trk_haz_rerun_idx;
  line_addr_t    haz_trk_rerun_line;
  trk_idx_t      trk_haz_rd_idx;
  line_addr_t    haz_trk_rd_line;
  trk_idx_t      trk_haz_wr_idx;
  logic          trk_haz_wr_victim;
  line_addr_t    haz_trk_wr_line;
  trk_idx_t      trk_haz_snp_idx;
  line_addr_t    haz_trk_snp_line;
  line_addr_t    haz_trk_release_line;
  trk_idx_t      trk_haz_recheck_idx;
  set_t          haz_trk_recheck_set;
  set_t          trk_haz_mask_set;
  trk_vec_t      haz_trk_mask_set_hit;
  trk_vec_t      haz_trk_release_set_hit;
  trk_vec_t      haz_trk_ack_rel_set_hit;
  line_addr_t    trk_haz_released_line;
  trk_vec_t      haz_trk_released_hit;
  trk_vec_t      haz_trk_ack_rel_line_hit;
  logic          trk_haz_release_ack;
  port_idx_t     trk_haz_release_port;
  logic          trk_haz_release_lock;
  way_t          trk_haz_release_way;
  logic          trk_haz_release_acked;
  logic          haz_trk_ack_room;
  cport_vec_t    trk_haz_ack_valid;
  trk_idx_t      [NUM_CPORTS-1:0] trk_haz_ack_trk;
  cport_vec_t    haz_trk_ack_hit;
  trk_vec_t      haz_trk_ack_held;
  cport_vec_t    haz_trk_busy;
  ack_vec_t      haz_trk_ack_lock;
  set_t          [NUM_ACK-1:0] haz_trk_ack_lock_set;
  way_t          [NUM_ACK-1:0] haz_trk_ack_lock_way;
  logic          haz_trk_ack_rel_valid;
  logic          haz_trk_ack_rel_lock;
  set_t          haz_trk_ack_rel_set;
  way_t          haz_trk_ack_rel_way;

  // FILTER AND DECIDE
  way_vec_t      trk_sf_locked_ways_s2;
  sf_lookup_t    sf_dec_lookup_s4;
  sf_write_t     dec_sf_write_s5;
  trk_start_t    dec_trk_start_s5;
  logic          dec_mem_rd_valid_s4;
  mem_req_t      dec_mem_rd_s4;
  logic          dec_snp_valid_s4;
  snp_req_t      dec_snp_s4;
  logic          sf_regs_ce;
  logic          sf_regs_ue;
  set_t          sf_regs_ue_set;
  way_t          sf_regs_ue_way;
  logic          sf_regs_ue_set_state;
  logic [WAY_W:0] sf_regs_ce_ways;
  logic          sf_regs_ue_more;
  logic          sf_regs_exerr;
  logic [NUM_CPORTS-1:0][WAY_W:0] sf_regs_exerr_count;
  line_addr_t    sf_regs_exerr_line;
  cport_vec_t    regs_sf_silent;

  // SNOOP ENGINE
  logic          trk_snp_req_valid;
  snp_req_t      trk_snp_req;
  logic          snp_trk_req_ready;
  logic          snp_trk_done_valid;
  trk_idx_t      snp_trk_done_idx;
  snp_summary_t  snp_trk_done;
  cport_vec_t    snp_regs_busy;
  // verilator lint_off UNUSEDSIGNAL
  logic          snp_regs_tag_err;  // the port vectors and home tags carry every error
  // verilator lint_on UNUSEDSIGNAL
  cport_vec_t    snp_regs_rule_ports;
  logic          snp_trk_dat_sink;
  cport_vec_t    can_hold_s;
  logic          snp_regs_snoop;

  // MEMORY AND DATA PATH
  logic          trk_mem_rd_valid;
  mem_req_t      trk_mem_rd;
  logic          mem_trk_rd_done_valid;
  mem_done_t     mem_trk_rd_done;
  logic          trk_mem_wr_valid;
  mem_req_t      trk_mem_wr;
  logic          mem_trk_wr_ready;
  logic          mem_trk_wr_done_valid;
  mem_done_t     mem_trk_wr_done;
  logic          mem_dp_rd_valid;
  trk_idx_t      mem_dp_rd_trk;
  logic          mem_dp_rd_beat;
  logic          mem_dp_rd_pair;
  data_t         mem_dp_rd_data;
  logic          mem_dp_wdata_req_valid;
  trk_idx_t      mem_dp_wdata_req_trk;
  logic          mem_dp_wdata_req_beat;
  logic          dp_mem_wdata_req_ready;
  logic          dp_mem_wdata_valid;
  data_t         dp_mem_wdata;
  byte_en_t      dp_mem_wdata_strb;
  logic          dp_trk_dat_valid;
  dp_dat_event_t dp_trk_dat;
  trk_vec_t      dp_trk_dat_hit;
  logic          dp_trk_dat_check_valid;
  dp_dat_check_t dp_trk_dat_check;
  logic          trk_dp_dat_ok;
  logic          trk_dp_dat_spare;
  logic          dp_trk_dat_spare;
  logic          [NUM_TRK-1:0][1:0] trk_dp_lb_spare;
  logic          trk_dp_wr_cfg_valid;
  dp_wr_cfg_t    trk_dp_wr_cfg;
  logic          trk_dp_send_valid;
  dp_send_t      trk_dp_send;
  port_vec_t     dp_trk_send_ready;
  logic          dp_trk_send_done_valid;
  trk_idx_t      dp_trk_send_done_idx;
  trk_idx_t      dp_trk_fwd_trk;
  logic          trk_dp_fwd_ok;
  dp_send_t      trk_dp_fwd;
  logic          dp_trk_fwd_done_valid;
  trk_idx_t      dp_trk_fwd_done_idx;
  logic          [NUM_IOPORTS-1:0] dp_trk_io_sent_valid;
  trk_idx_t      [NUM_IOPORTS-1:0] dp_trk_io_sent_idx;
  logic          mem_regs_err;
  axi_resp_e     mem_regs_err_resp;
  addr_t         mem_regs_err_addr;
  logic          mem_regs_read;
  logic          mem_regs_write;
  logic          mem_regs_err_write;
  logic          mem_regs_err_both;

  // STATUS
  cport_vec_t    trk_regs_busy;
  logic          trk_regs_dat_err;
  port_idx_t     trk_regs_dat_err_port;
  htag_t         trk_regs_dat_err_htag;
  tag_opcode_t   trk_regs_dat_err_kind;
  cport_vec_t    trk_regs_ack_err_ports;
  htag_t         [NUM_CPORTS-1:0] trk_regs_ack_err_htag;
  htag_t         [NUM_CPORTS-1:0] snp_regs_err_htags;
  cport_vec_t    snp_regs_err_ports;
  cport_vec_t    snp_trk_data_ports;
  cport_vec_t    [NUM_TRK-1:0] snp_trk_data_open;

  // EXIT ERRORS
  logic          dec_regs_exerr;
  line_addr_t    dec_regs_exerr_line;
  logic          dec_regs_held_err;
  port_idx_t     dec_regs_held_port;
  txn_t          dec_regs_held_txn;
  op_e           dec_regs_held_op;
  exerr_count_t  dec_regs_exerr_count;

  ihn_arb #(
      .SLICE_ID(SLICE_ID)
  ) u_arb (
      .clk                  (clk),
      .rst_n                (rst_n),
      .xbar_arb_req_valid   (xbar_slc_req_valid),
      .xbar_arb_req         (xbar_slc_req),
      .arb_xbar_req_ready   (slc_xbar_req_ready),
      .regs_arb_cfg         (regs_slc_cfg),
      .sf_arb_init_done     (sf_arb_init_done),
      .regs_arb_dbg_req     (regs_slc_dbg_req),
      .arb_regs_dbg_ack     (slc_regs_dbg_ack),
      .regs_arb_lost_clr_req(regs_slc_lost_clr_req),
      .arb_regs_lost_clr_ack(slc_regs_lost_clr_ack),
      .trk_arb_free         (trk_arb_free),
      .arb_trk_alloc_valid  (arb_trk_alloc_valid),
      .arb_trk_alloc_idx    (arb_trk_alloc_idx),
      .arb_trk_alloc_req    (arb_trk_alloc_req),
      .trk_arb_rerun_valid  (trk_arb_rerun_valid),
      .trk_arb_rerun_idx    (trk_arb_rerun_idx),
      .trk_arb_rerun_req    (trk_arb_rerun_req),
      .arb_trk_rerun_ready  (arb_trk_rerun_ready),
      .arb_trk_rsp_valid    (arb_trk_rsp_valid),
      .arb_trk_rsp_port     (arb_trk_rsp_port),
      .arb_trk_rsp          (arb_trk_rsp),
      .trk_arb_rsp_ready    (trk_arb_rsp_ready),
      .arb_haz_alloc_valid  (arb_haz_alloc_valid),
      .arb_haz_alloc_idx    (arb_haz_alloc_idx),
      .arb_haz_alloc_line   (arb_haz_alloc_line),
      .arb_sf_op_s0         (arb_sf_op_s0),
      .sf_op_s1             (sf_op_s1),
      .sf_op_s2             (sf_op_s2),
      .sf_op_s3             (sf_op_s3),
      .sf_op_s4             (sf_op_s4),
      .sf_op_s5             (sf_op_s5),
      .arb_regs_retry       (arb_regs_retry),
      .arb_regs_resend_err  (arb_regs_resend_err),
      .arb_regs_resend_port (arb_regs_resend_port),
      .arb_regs_resend_txn  (arb_regs_resend_txn),
      .arb_regs_resend_op   (arb_regs_resend_op),
      .arb_regs_sweep_done  (arb_regs_sweep_done)
  );

  ihn_hazard #(
      .SLICE_ID(SLICE_ID)
  ) u_hazard (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_haz_cfg             (regs_slc_cfg),
      .arb_haz_alloc_valid      (arb_haz_alloc_valid),
      .arb_haz_alloc_idx        (arb_haz_alloc_idx),
      .arb_haz_alloc_line       (arb_haz_alloc_line),
      .sf_op_s1                 (sf_op_s1),
      .haz_dec_sleep_s1         (haz_dec_sleep_s1),
      .dec_haz_victim_valid_s4  (dec_haz_victim_valid_s5),
      .dec_haz_victim_idx_s4    (dec_haz_victim_idx_s5),
      .dec_haz_victim_line_s4   (dec_haz_victim_line_s5),
      .trk_haz_release_valid    (trk_haz_release_valid),
      .trk_haz_release_idx      (trk_haz_release_idx),
      .trk_haz_release_ack      (trk_haz_release_ack),
      .trk_haz_release_port     (trk_haz_release_port),
      .trk_haz_release_lock     (trk_haz_release_lock),
      .trk_haz_release_way      (trk_haz_release_way),
      .trk_haz_release_acked    (trk_haz_release_acked),
      .trk_haz_victim_done_valid(trk_haz_victim_done_valid),
      .trk_haz_victim_done_idx  (trk_haz_victim_done_idx),
      .haz_trk_ack_room         (haz_trk_ack_room),
      .trk_haz_ack_valid        (trk_haz_ack_valid),
      .trk_haz_ack_trk          (trk_haz_ack_trk),
      .haz_trk_ack_hit          (haz_trk_ack_hit),
      .haz_trk_ack_held         (haz_trk_ack_held),
      .haz_trk_busy             (haz_trk_busy),
      .haz_trk_ack_lock         (haz_trk_ack_lock),
      .haz_trk_ack_lock_set     (haz_trk_ack_lock_set),
      .haz_trk_ack_lock_way     (haz_trk_ack_lock_way),
      .haz_trk_ack_rel_valid    (haz_trk_ack_rel_valid),
      .haz_trk_ack_rel_lock     (haz_trk_ack_rel_lock),
      .haz_trk_ack_rel_set      (haz_trk_ack_rel_set),
      .haz_trk_ack_rel_tag      (),
      .haz_trk_ack_rel_way      (haz_trk_ack_rel_way),
      .haz_trk_wake             (haz_trk_wake),
      .trk_haz_rerun_idx        (trk_haz_rerun_idx),
      .haz_trk_rerun_line       (haz_trk_rerun_line),
      .trk_haz_rd_idx           (trk_haz_rd_idx),
      .haz_trk_rd_line          (haz_trk_rd_line),
      .trk_haz_wr_idx           (trk_haz_wr_idx),
      .trk_haz_wr_victim        (trk_haz_wr_victim),
      .haz_trk_wr_line          (haz_trk_wr_line),
      .trk_haz_snp_idx          (trk_haz_snp_idx),
      .haz_trk_snp_line         (haz_trk_snp_line),
      .haz_trk_release_line     (haz_trk_release_line),
      .trk_haz_recheck_idx      (trk_haz_recheck_idx),
      .haz_trk_recheck_set      (haz_trk_recheck_set),
      .trk_haz_mask_set         (trk_haz_mask_set),
      .haz_trk_mask_set_hit     (haz_trk_mask_set_hit),
      .haz_trk_release_set_hit  (haz_trk_release_set_hit),
      .haz_trk_ack_rel_set_hit  (haz_trk_ack_rel_set_hit),
      .trk_haz_released_line    (trk_haz_released_line),
      .haz_trk_released_hit     (haz_trk_released_hit),
      .haz_trk_ack_rel_line_hit (haz_trk_ack_rel_line_hit)
  );

  always_comb begin
    for (int unsigned port = 0; port < NUM_CPORTS; port++) begin
      regs_sf_silent[port] = regs_slc_cfg.policy[port].silent_evict;
    end
  end

  ihn_sf #(
      .SLICE_ID(SLICE_ID)
  ) u_sf (
      .clk                  (clk),
      .rst_n                (rst_n),
      .arb_sf_op_s0         (arb_sf_op_s0),
      .sf_op_s1             (sf_op_s1),
      .sf_op_s2             (sf_op_s2),
      .sf_op_s3             (sf_op_s3),
      .sf_op_s4             (sf_op_s4),
      .sf_op_s5             (sf_op_s5),
      .trk_sf_locked_ways_s2(trk_sf_locked_ways_s2),
      .regs_sf_domain       (regs_slc_cfg.domain),
      .regs_sf_sweep        (regs_slc_cfg.sweep),
      .regs_sf_silent       (regs_sf_silent),
      .sf_dec_lookup_s4     (sf_dec_lookup_s4),
      .dec_sf_write_s5      (dec_sf_write_s5),
      .sf_arb_init_done     (sf_arb_init_done),
      .sf_regs_dbg_rsp      (slc_regs_dbg_rsp),
      .sf_regs_ce           (sf_regs_ce),
      .sf_regs_ue           (sf_regs_ue),
      .sf_regs_ue_set       (sf_regs_ue_set),
      .sf_regs_ue_way       (sf_regs_ue_way),
      .sf_regs_ue_set_state (sf_regs_ue_set_state),
      .sf_regs_ce_ways      (sf_regs_ce_ways),
      .sf_regs_ue_more      (sf_regs_ue_more),
      .sf_regs_exerr        (sf_regs_exerr),
      .sf_regs_exerr_count  (sf_regs_exerr_count),
      .sf_regs_exerr_line   (sf_regs_exerr_line)
  );

  ihn_decide #(
      .SLICE_ID(SLICE_ID)
  ) u_decide (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .regs_dec_cfg           (regs_slc_cfg),
      .dec_regs_exerr         (dec_regs_exerr),
      .dec_regs_exerr_count   (dec_regs_exerr_count),
      .dec_regs_exerr_line    (dec_regs_exerr_line),
      .dec_regs_held_err      (dec_regs_held_err),
      .dec_regs_held_port     (dec_regs_held_port),
      .dec_regs_held_txn      (dec_regs_held_txn),
      .dec_regs_held_op       (dec_regs_held_op),
      .haz_dec_sleep_s1       (haz_dec_sleep_s1),
      .sf_op_s4               (sf_op_s4),
      .sf_dec_lookup_s4       (sf_dec_lookup_s4),
      .dec_mem_rd_valid_s4    (dec_mem_rd_valid_s4),
      .dec_mem_rd_s4          (dec_mem_rd_s4),
      .dec_snp_valid_s4       (dec_snp_valid_s4),
      .dec_snp_s4             (dec_snp_s4),
      .dec_sf_write_s5        (dec_sf_write_s5),
      .dec_haz_victim_valid_s5(dec_haz_victim_valid_s5),
      .dec_haz_victim_idx_s5  (dec_haz_victim_idx_s5),
      .dec_haz_victim_line_s5 (dec_haz_victim_line_s5),
      .dec_trk_start_s5       (dec_trk_start_s5)
  );

  // The tracker's stage suffixes are one behind the pipeline: it reads the
  // locked ways for the op in s2 and starts in s5. So are those of the hazard
  // unit's victim input and the memory interface's read input.
  ihn_tracker #(
      .SLICE_ID(SLICE_ID)
  ) u_tracker (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_trk_cfg             (regs_slc_cfg),
      .trk_arb_free             (trk_arb_free),
      .arb_trk_alloc_valid      (arb_trk_alloc_valid),
      .arb_trk_alloc_idx        (arb_trk_alloc_idx),
      .arb_trk_alloc_req        (arb_trk_alloc_req),
      .trk_arb_rerun_valid      (trk_arb_rerun_valid),
      .trk_arb_rerun_idx        (trk_arb_rerun_idx),
      .trk_arb_rerun_req        (trk_arb_rerun_req),
      .arb_trk_rerun_ready      (arb_trk_rerun_ready),
      .arb_trk_rsp_valid        (arb_trk_rsp_valid),
      .arb_trk_rsp_port         (arb_trk_rsp_port),
      .arb_trk_rsp              (arb_trk_rsp),
      .trk_arb_rsp_ready        (trk_arb_rsp_ready),
      .sf_op_s1                 (sf_op_s2),
      .trk_sf_locked_ways_s1    (trk_sf_locked_ways_s2),
      .dec_trk_start_s4         (dec_trk_start_s5),
      .haz_trk_wake             (haz_trk_wake),
      .trk_haz_rerun_idx        (trk_haz_rerun_idx),
      .haz_trk_rerun_line       (haz_trk_rerun_line),
      .trk_haz_rd_idx           (trk_haz_rd_idx),
      .haz_trk_rd_line          (haz_trk_rd_line),
      .trk_haz_wr_idx           (trk_haz_wr_idx),
      .trk_haz_wr_victim        (trk_haz_wr_victim),
      .haz_trk_wr_line          (haz_trk_wr_line),
      .trk_haz_snp_idx          (trk_haz_snp_idx),
      .haz_trk_snp_line         (haz_trk_snp_line),
      .haz_trk_release_line     (haz_trk_release_line),
      .trk_haz_recheck_idx      (trk_haz_recheck_idx),
      .haz_trk_recheck_set      (haz_trk_recheck_set),
      .trk_haz_mask_set         (trk_haz_mask_set),
      .haz_trk_mask_set_hit     (haz_trk_mask_set_hit),
      .haz_trk_release_set_hit  (haz_trk_release_set_hit),
      .haz_trk_ack_rel_set_hit  (haz_trk_ack_rel_set_hit),
      .trk_haz_released_line    (trk_haz_released_line),
      .haz_trk_released_hit     (haz_trk_released_hit),
      .haz_trk_ack_rel_line_hit (haz_trk_ack_rel_line_hit),
      .trk_haz_release_valid    (trk_haz_release_valid),
      .trk_haz_release_idx      (trk_haz_release_idx),
      .trk_haz_release_ack      (trk_haz_release_ack),
      .trk_haz_release_port     (trk_haz_release_port),
      .trk_haz_release_lock     (trk_haz_release_lock),
      .trk_haz_release_way      (trk_haz_release_way),
      .trk_haz_release_acked    (trk_haz_release_acked),
      .trk_haz_victim_done_valid(trk_haz_victim_done_valid),
      .trk_haz_victim_done_idx  (trk_haz_victim_done_idx),
      .haz_trk_ack_room         (haz_trk_ack_room),
      .trk_haz_ack_valid        (trk_haz_ack_valid),
      .trk_haz_ack_trk          (trk_haz_ack_trk),
      .haz_trk_ack_hit          (haz_trk_ack_hit),
      .haz_trk_ack_held         (haz_trk_ack_held),
      .haz_trk_busy             (haz_trk_busy),
      .haz_trk_ack_lock         (haz_trk_ack_lock),
      .haz_trk_ack_lock_set     (haz_trk_ack_lock_set),
      .haz_trk_ack_lock_way     (haz_trk_ack_lock_way),
      .haz_trk_ack_rel_valid    (haz_trk_ack_rel_valid),
      .haz_trk_ack_rel_lock     (haz_trk_ack_rel_lock),
      .haz_trk_ack_rel_set      (haz_trk_ack_rel_set),
      .haz_trk_ack_rel_way      (haz_trk_ack_rel_way),
      .trk_snp_req_valid        (trk_snp_req_valid),
      .trk_snp_req              (trk_snp_req),
      .snp_trk_req_ready        (snp_trk_req_ready),
      .snp_trk_done_valid       (snp_trk_done_valid),
      .snp_trk_done_idx         (snp_trk_done_idx),
      .snp_trk_done             (snp_trk_done),
      .snp_trk_data_ports       (snp_trk_data_ports),
      .snp_trk_data_open        (snp_trk_data_open),
      .snp_trk_dat_sink         (snp_trk_dat_sink),
      .trk_mem_rd_valid         (trk_mem_rd_valid),
      .trk_mem_rd               (trk_mem_rd),
      .mem_trk_rd_done_valid    (mem_trk_rd_done_valid),
      .mem_trk_rd_done          (mem_trk_rd_done),
      .trk_mem_wr_valid         (trk_mem_wr_valid),
      .trk_mem_wr               (trk_mem_wr),
      .mem_trk_wr_ready         (mem_trk_wr_ready),
      .mem_trk_wr_done_valid    (mem_trk_wr_done_valid),
      .mem_trk_wr_done          (mem_trk_wr_done),
      .dp_trk_dat_check_valid   (dp_trk_dat_check_valid),
      .dp_trk_dat_check         (dp_trk_dat_check),
      .trk_dp_dat_ok            (trk_dp_dat_ok),
      .trk_dp_dat_spare         (trk_dp_dat_spare),
      .dp_trk_dat_valid         (dp_trk_dat_valid),
      .dp_trk_dat               (dp_trk_dat),
      .dp_trk_dat_hit           (dp_trk_dat_hit),
      .dp_trk_dat_spare         (dp_trk_dat_spare),
      .trk_dp_lb_spare          (trk_dp_lb_spare),
      .trk_dp_wr_cfg_valid      (trk_dp_wr_cfg_valid),
      .trk_dp_wr_cfg            (trk_dp_wr_cfg),
      .trk_dp_send_valid        (trk_dp_send_valid),
      .trk_dp_send              (trk_dp_send),
      .dp_trk_send_ready        (dp_trk_send_ready),
      .dp_trk_send_done_valid   (dp_trk_send_done_valid),
      .dp_trk_send_done_idx     (dp_trk_send_done_idx),
      .dp_trk_fwd_trk           (dp_trk_fwd_trk),
      .trk_dp_fwd_ok            (trk_dp_fwd_ok),
      .trk_dp_fwd               (trk_dp_fwd),
      .dp_trk_fwd_done_valid    (dp_trk_fwd_done_valid),
      .dp_trk_fwd_done_idx      (dp_trk_fwd_done_idx),
      .dp_trk_io_sent_valid     (dp_trk_io_sent_valid),
      .dp_trk_io_sent_idx       (dp_trk_io_sent_idx),
      .xbar_trk_rsp_valid       (xbar_slc_rsp_valid),
      .xbar_trk_rsp             (xbar_slc_rsp),
      .slc_xbar_rsp_valid       (slc_xbar_rsp_valid),
      .slc_xbar_rsp             (slc_xbar_rsp),
      .xbar_slc_rsp_ready       (xbar_slc_rsp_ready),
      .trk_regs_busy            (trk_regs_busy),
      .trk_regs_dat_err         (trk_regs_dat_err),
      .trk_regs_dat_err_port    (trk_regs_dat_err_port),
      .trk_regs_dat_err_htag    (trk_regs_dat_err_htag),
      .trk_regs_dat_err_kind    (trk_regs_dat_err_kind),
      .trk_regs_ack_err_ports   (trk_regs_ack_err_ports),
      .trk_regs_ack_err_htag    (trk_regs_ack_err_htag)
  );

  always_comb begin
    for (int unsigned port = 0; port < NUM_CPORTS; port++) begin
      can_hold_s[port] = regs_slc_cfg.policy[port].can_hold_s;
    end
  end

  ihn_snoop #(
      .SLICE_ID(SLICE_ID)
  ) u_snoop (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_snp_domain      (regs_slc_cfg.domain),
      .regs_snp_link_up     (regs_slc_cfg.link_up),
      .regs_snp_can_hold_s  (can_hold_s),
      .dec_snp_valid_s4     (dec_snp_valid_s4),
      .dec_snp_s4           (dec_snp_s4),
      .trk_snp_req_valid    (trk_snp_req_valid),
      .trk_snp_req          (trk_snp_req),
      .snp_trk_req_ready    (snp_trk_req_ready),
      .slc_xbar_snp_valid   (slc_xbar_snp_valid),
      .slc_xbar_snp         (slc_xbar_snp),
      .xbar_slc_snp_ready   (xbar_slc_snp_ready),
      .xbar_snp_rsp_valid   (xbar_slc_rsp_valid),
      .xbar_snp_rsp         (xbar_slc_rsp),
      .snp_trk_done_valid   (snp_trk_done_valid),
      .snp_trk_done_idx     (snp_trk_done_idx),
      .snp_trk_done         (snp_trk_done),
      .snp_trk_data_ports   (snp_trk_data_ports),
      .snp_trk_data_open    (snp_trk_data_open),
      .dp_snp_dat_check_valid(dp_trk_dat_check_valid),
      .dp_snp_dat_check     (dp_trk_dat_check),
      .snp_trk_dat_sink     (snp_trk_dat_sink),
      .snp_regs_busy        (snp_regs_busy),
      .snp_regs_tag_err     (snp_regs_tag_err),
      .snp_regs_err_ports   (snp_regs_err_ports),
      .snp_regs_rule_ports  (snp_regs_rule_ports),
      .snp_regs_err_htags   (snp_regs_err_htags),
      .snp_regs_snoop       (snp_regs_snoop)
  );

  ihn_datapath #(
      .SLICE_ID(SLICE_ID)
  ) u_datapath (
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
      .mem_dp_rd_valid       (mem_dp_rd_valid),
      .mem_dp_rd_trk         (mem_dp_rd_trk),
      .mem_dp_rd_beat        (mem_dp_rd_beat),
      .mem_dp_rd_pair        (mem_dp_rd_pair),
      .dp_trk_fwd_trk        (dp_trk_fwd_trk),
      .trk_dp_fwd_ok         (trk_dp_fwd_ok),
      .trk_dp_fwd            (trk_dp_fwd),
      .dp_trk_fwd_done_valid (dp_trk_fwd_done_valid),
      .dp_trk_fwd_done_idx   (dp_trk_fwd_done_idx),
      .mem_dp_rd_data        (mem_dp_rd_data),
      .mem_dp_wdata_req_valid(mem_dp_wdata_req_valid),
      .mem_dp_wdata_req_trk  (mem_dp_wdata_req_trk),
      .mem_dp_wdata_req_beat (mem_dp_wdata_req_beat),
      .dp_mem_wdata_req_ready(dp_mem_wdata_req_ready),
      .dp_mem_wdata_valid    (dp_mem_wdata_valid),
      .dp_mem_wdata          (dp_mem_wdata),
      .dp_mem_wdata_strb     (dp_mem_wdata_strb),
      .trk_dp_send_valid     (trk_dp_send_valid),
      .trk_dp_send           (trk_dp_send),
      .dp_trk_send_ready     (dp_trk_send_ready),
      .dp_trk_send_done_valid(dp_trk_send_done_valid),
      .dp_trk_send_done_idx  (dp_trk_send_done_idx),
      .dp_trk_io_sent_valid  (dp_trk_io_sent_valid),
      .dp_trk_io_sent_idx    (dp_trk_io_sent_idx),
      .slc_xbar_dat_valid    (slc_xbar_dat_valid),
      .slc_xbar_dat          (slc_xbar_dat),
      .xbar_slc_dat_ready    (xbar_slc_dat_ready)
  );

  ihn_memif u_memif (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .dec_mem_rd_valid_s3   (dec_mem_rd_valid_s4),
      .dec_mem_rd_s3         (dec_mem_rd_s4),
      .trk_mem_rd_valid      (trk_mem_rd_valid),
      .trk_mem_rd            (trk_mem_rd),
      .mem_trk_rd_done_valid (mem_trk_rd_done_valid),
      .mem_trk_rd_done       (mem_trk_rd_done),
      .trk_mem_wr_valid      (trk_mem_wr_valid),
      .trk_mem_wr            (trk_mem_wr),
      .mem_trk_wr_ready      (mem_trk_wr_ready),
      .mem_trk_wr_done_valid (mem_trk_wr_done_valid),
      .mem_trk_wr_done       (mem_trk_wr_done),
      .mem_dp_rd_valid       (mem_dp_rd_valid),
      .mem_dp_rd_trk         (mem_dp_rd_trk),
      .mem_dp_rd_beat        (mem_dp_rd_beat),
      .mem_dp_rd_pair        (mem_dp_rd_pair),
      .mem_dp_rd_data        (mem_dp_rd_data),
      .mem_dp_wdata_req_valid(mem_dp_wdata_req_valid),
      .mem_dp_wdata_req_trk  (mem_dp_wdata_req_trk),
      .mem_dp_wdata_req_beat (mem_dp_wdata_req_beat),
      .dp_mem_wdata_req_ready(dp_mem_wdata_req_ready),
      .dp_mem_wdata_valid    (dp_mem_wdata_valid),
      .dp_mem_wdata          (dp_mem_wdata),
      .dp_mem_wdata_strb     (dp_mem_wdata_strb),
      .hn_mem_aw_valid       (hn_mem_aw_valid),
      .hn_mem_aw             (hn_mem_aw),
      .mem_hn_aw_ready       (mem_hn_aw_ready),
      .hn_mem_w_valid        (hn_mem_w_valid),
      .hn_mem_w              (hn_mem_w),
      .mem_hn_w_ready        (mem_hn_w_ready),
      .mem_hn_b_valid        (mem_hn_b_valid),
      .mem_hn_b              (mem_hn_b),
      .hn_mem_b_ready        (hn_mem_b_ready),
      .hn_mem_ar_valid       (hn_mem_ar_valid),
      .hn_mem_ar             (hn_mem_ar),
      .mem_hn_ar_ready       (mem_hn_ar_ready),
      .mem_hn_r_valid        (mem_hn_r_valid),
      .mem_hn_r              (mem_hn_r),
      .hn_mem_r_ready        (hn_mem_r_ready),
      .mem_regs_err          (mem_regs_err),
      .mem_regs_err_resp     (mem_regs_err_resp),
      .mem_regs_err_addr     (mem_regs_err_addr),
      .mem_regs_read         (mem_regs_read),
      .mem_regs_write        (mem_regs_write),
      .mem_regs_err_write    (mem_regs_err_write),
      .mem_regs_err_both     (mem_regs_err_both)
  );


  // STATUS TO THE REGISTER BLOCK
  always_comb begin
    slc_regs_status = '0;
    slc_regs_status.init_done = sf_arb_init_done;
    // Messages still queued for a port keep its link down as well
    slc_regs_status.busy = trk_regs_busy | snp_regs_busy | slc_xbar_snp_valid
        | slc_xbar_rsp_valid[NUM_CPORTS-1:0] | slc_xbar_dat_valid[NUM_CPORTS-1:0];
    slc_regs_status.events.lookup = sf_op_s4.valid && (sf_op_s4.kind inside {PK_NEW, PK_RERUN});
    slc_regs_status.events.hit = slc_regs_status.events.lookup && sf_dec_lookup_s4.hit;
    slc_regs_status.events.snoop = snp_regs_snoop;
    slc_regs_status.events.retry = arb_regs_retry;
    slc_regs_status.events.mem_read = mem_regs_read;
    slc_regs_status.events.mem_write = mem_regs_write;
    slc_regs_status.ce = sf_regs_ce;
    slc_regs_status.ue = sf_regs_ue;
    slc_regs_status.ue_set = sf_regs_ue_set;
    slc_regs_status.ue_way = sf_regs_ue_way;
    slc_regs_status.ue_set_state = sf_regs_ue_set_state;
    slc_regs_status.ce_ways = sf_regs_ce_ways;
    slc_regs_status.ue_more = sf_regs_ue_more;
    slc_regs_status.sweep_done = arb_regs_sweep_done;
    slc_regs_status.mem_err = mem_regs_err;
    slc_regs_status.mem_err_resp = mem_regs_err_resp;
    slc_regs_status.mem_err_addr = mem_regs_err_addr;
    slc_regs_status.mem_err_write = mem_regs_err_write;
    slc_regs_status.mem_err_both = mem_regs_err_both;
    slc_regs_status.ack_err_ports = trk_regs_ack_err_ports;
    slc_regs_status.ack_err_htag = trk_regs_ack_err_htag;
    slc_regs_status.snp_err_ports = snp_regs_err_ports | snp_regs_rule_ports;
    slc_regs_status.snp_err_rule = snp_regs_rule_ports;
    slc_regs_status.snp_err_htag = snp_regs_err_htags;
    slc_regs_status.dat_err = trk_regs_dat_err;
    slc_regs_status.dat_err_port = trk_regs_dat_err_port;
    slc_regs_status.dat_err_htag = trk_regs_dat_err_htag;
    slc_regs_status.dat_err_kind = trk_regs_dat_err_kind;
    slc_regs_status.held_err = dec_regs_held_err;
    slc_regs_status.held_err_port = dec_regs_held_port;
    slc_regs_status.held_err_txn = dec_regs_held_txn;
    slc_regs_status.held_err_op = dec_regs_held_op;
    slc_regs_status.resend_err = arb_regs_resend_err;
    slc_regs_status.resend_err_port = arb_regs_resend_port;
    slc_regs_status.resend_err_txn = arb_regs_resend_txn;
    slc_regs_status.resend_err_op = arb_regs_resend_op;
    // A sweep in s4 and a lookup in s3 can both find exit errors in one cycle
    slc_regs_status.exerr = sf_regs_exerr || dec_regs_exerr;
    for (int unsigned port = 0; port < NUM_CPORTS; port++) begin
      slc_regs_status.exerr_count[port] = sf_regs_exerr_count[port] + dec_regs_exerr_count[port];
    end
    slc_regs_status.exerr_line = sf_regs_exerr ? sf_regs_exerr_line : dec_regs_exerr_line;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      slc_regs_status.retry_port[port] = arb_trk_rsp_valid && (arb_trk_rsp.kind == RSPO_RETRY)
          && (arb_trk_rsp_port == port_idx_t'(port));
    end
  end

endmodule
