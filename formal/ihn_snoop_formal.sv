// Proof harness of the snoop engine: multicast, answer collection and completion.
module ihn_snoop_formal
  import ihn_pkg::*;
#(
    parameter int unsigned SLICE_ID = 1
) (
    input logic clk,
    input logic rst_n,

    input cport_vec_t regs_snp_domain,
    input cport_vec_t regs_snp_link_up,
    input cport_vec_t regs_snp_can_hold_s,
    input logic          dp_snp_dat_check_valid,
    input dp_dat_check_t dp_snp_dat_check,

    input logic     dec_snp_valid_s4,
    input snp_req_t dec_snp_s4,
    input logic     trk_snp_req_valid,
    input snp_req_t trk_snp_req,

    input logic    [NUM_CPORTS-1:0] xbar_slc_snp_ready,
    input logic    [NUM_CPORTS-1:0] xbar_snp_rsp_valid,
    input rsp_in_t [NUM_CPORTS-1:0] xbar_snp_rsp,

    input trk_slot_t track_slot  // free choice of the tracked slot
);

  localparam int unsigned WAIT_W = $clog2(NUM_TRK + 2);
  localparam int unsigned VIEW_W = 2;

  logic                            snp_trk_req_ready;
  logic         [NUM_CPORTS-1:0]   slc_xbar_snp_valid;
  csnp_t        [NUM_CPORTS-1:0]   slc_xbar_snp;
  logic                            snp_trk_done_valid;
  trk_idx_t                        snp_trk_done_idx;
  snp_summary_t                    snp_trk_done;
  cport_vec_t                      snp_trk_data_ports;
  cport_vec_t   [   NUM_TRK-1:0]   snp_trk_data_open;
  cport_vec_t                      snp_regs_busy;
  logic                            snp_regs_tag_err;
  cport_vec_t                      snp_regs_err_ports;
  cport_vec_t                      snp_regs_rule_ports;
  logic                            snp_trk_dat_sink;
  logic                            snp_regs_snoop;

  ihn_snoop #(
      .SLICE_ID(SLICE_ID)
  ) u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .regs_snp_domain      (regs_snp_domain),
      .regs_snp_link_up     (regs_snp_link_up),
      .regs_snp_can_hold_s  (regs_snp_can_hold_s),
      .dec_snp_valid_s4     (dec_snp_valid_s4),
      .dec_snp_s4           (dec_snp_s4),
      .trk_snp_req_valid    (trk_snp_req_valid),
      .trk_snp_req          (trk_snp_req),
      .snp_trk_req_ready    (snp_trk_req_ready),
      .slc_xbar_snp_valid   (slc_xbar_snp_valid),
      .slc_xbar_snp         (slc_xbar_snp),
      .xbar_slc_snp_ready   (xbar_slc_snp_ready),
      .xbar_snp_rsp_valid   (xbar_snp_rsp_valid),
      .xbar_snp_rsp         (xbar_snp_rsp),
      .snp_trk_done_valid   (snp_trk_done_valid),
      .snp_trk_done_idx     (snp_trk_done_idx),
      .snp_trk_done         (snp_trk_done),
      .snp_trk_data_ports   (snp_trk_data_ports),
      .snp_trk_data_open    (snp_trk_data_open),
      .dp_snp_dat_check_valid(dp_snp_dat_check_valid),
      .dp_snp_dat_check     (dp_snp_dat_check),
      .snp_trk_dat_sink     (snp_trk_dat_sink),
      .snp_regs_busy        (snp_regs_busy),
      .snp_regs_tag_err     (snp_regs_tag_err),
      .snp_regs_err_ports   (snp_regs_err_ports),
      .snp_regs_rule_ports  (snp_regs_rule_ports),
      .snp_regs_snoop       (snp_regs_snoop)
  );

  // RESET IN THE FIRST CYCLE
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // ENVIRONMENT
  // The domain is fixed, a lost link does not come back, and trackers snoop
  // one at a time each. A port answers only a snoop it has received, and only
  // while its link is up.
  cport_vec_t domain_q;
  cport_vec_t link_q;

  always_ff @(posedge clk) begin
    domain_q <= regs_snp_domain;
    link_q   <= regs_snp_link_up;
  end

  always_comb begin
    if (started_q) begin
      assume (regs_snp_domain == domain_q);
      assume ((regs_snp_link_up & ~link_q) == '0);
    end
  end

  logic [NUM_TRK-1:0] outstanding_q;

  always_comb begin
    if (rst_n) begin
      assume (!dec_snp_valid_s4 || (int'(dec_snp_s4.trk) < NUM_TRK));
      assume (!trk_snp_req_valid || (int'(trk_snp_req.trk) < NUM_TRK));
      assume (!dec_snp_valid_s4 || !outstanding_q[trk_slot(dec_snp_s4.trk)]);
      assume (!trk_snp_req_valid || !outstanding_q[trk_slot(trk_snp_req.trk)]);
      assume (!dec_snp_valid_s4 || !trk_snp_req_valid || (dec_snp_s4.trk != trk_snp_req.trk));
    end
  end

  // MESSAGES TO THE PORTS
  logic [NUM_CPORTS-1:0] snp_take;
  logic [NUM_CPORTS-1:0] rsp_answer;

  for (genvar port = 0; port < NUM_CPORTS; port++) begin : g_port
    assign snp_take[port] = slc_xbar_snp_valid[port] && xbar_slc_snp_ready[port];
    assign rsp_answer[port] = xbar_snp_rsp_valid[port] && (xbar_snp_rsp[port].kind == RSPI_SNP_RESP);

    a_snoop_tag :
    assert property (@(posedge clk) !rst_n || !slc_xbar_snp_valid[port]
                     || ((slc_xbar_snp[port].htag.slice == slice_idx_t'(SLICE_ID))
                         && (int'(slc_xbar_snp[port].htag.trk) < NUM_TRK)));
  end

  // SNOOPS IN FLIGHT
  logic [NUM_TRK-1:0] dec_start;
  logic [NUM_TRK-1:0] trk_start;
  logic [NUM_TRK-1:0] done_slot;

  for (genvar slot = 0; slot < NUM_TRK; slot++) begin : g_slot
    assign dec_start[slot] = dec_snp_valid_s4 && (trk_slot(dec_snp_s4.trk) == trk_slot_t'(slot));
    assign trk_start[slot] = trk_snp_req_valid && (trk_slot(trk_snp_req.trk) == trk_slot_t'(slot));
    assign done_slot[slot] = snp_trk_done_valid && (trk_slot(snp_trk_done_idx) == trk_slot_t'(slot));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        outstanding_q[slot] <= 1'b0;
      end else if (dec_start[slot] || trk_start[slot]) begin
        outstanding_q[slot] <= 1'b1;
      end else if (done_slot[slot]) begin
        outstanding_q[slot] <= 1'b0;
      end
    end
  end

  // TRACKED SLOT
  // One slot, picked freely, is followed in full. Lines are compared on their
  // low bits, because the engine only carries them.
  trk_slot_t track_q;

  always_ff @(posedge clk) begin
    track_q <= track_slot;
  end

  always_comb begin
    if (started_q) begin
      assume (track_slot == track_q);
    end
  end

  logic                  start;
  snp_req_t              req;
  logic                  done;
  logic                  tracked_out;
  cport_vec_t            expect_q;
  cport_vec_t            sent_q;
  cport_vec_t            received_q;
  cport_vec_t            answered_q;
  cport_vec_t            data_q;
  snp_e                  op_q;
  logic     [VIEW_W-1:0] line_q;
  cport_vec_t            sent_now;
  cport_vec_t            answer_now;
  cport_vec_t            legal_now;
  cport_vec_t            data_now;
  logic                  complete;
  logic                  answered_all;
  logic     [WAIT_W-1:0] wait_q;
  cport_vec_t            stray_q;
  cport_vec_t            legal_q;

  assign start = dec_start[track_slot] || trk_start[track_slot];
  assign req = dec_start[track_slot] ? dec_snp_s4 : trk_snp_req;
  assign done = done_slot[track_slot];
  assign tracked_out = outstanding_q[track_slot];

  for (genvar port = 0; port < NUM_CPORTS; port++) begin : g_track_port
    logic for_slot;

    assign for_slot = (xbar_snp_rsp[port].htag.slice == slice_idx_t'(SLICE_ID))
        && (xbar_snp_rsp[port].htag.trk == trk_idx_t'(track_slot));
    assign sent_now[port] = snp_take[port] && (slc_xbar_snp[port].htag.trk == trk_idx_t'(track_slot));
    assign answer_now[port] = rsp_answer[port] && for_slot;
    assign legal_now[port] = answer_now[port] && tracked_out && expect_q[port] && !answered_q[port];
    assign data_now[port] = legal_now[port] && xbar_snp_rsp[port].data && (op_q != SNP_INVALID);

    always_comb begin
      if (rst_n) begin
        assume (!answer_now[port] || (received_q[port] && regs_snp_link_up[port]));
      end
    end

    // One message per expected port, with the snoop's own operation and line
    a_snoop_once :
    assert property (@(posedge clk) !rst_n || !sent_now[port] || !regs_snp_link_up[port]
                     || (tracked_out && expect_q[port] && !sent_q[port]));
    a_snoop_value :
    assert property (@(posedge clk) !rst_n || !sent_now[port] || !regs_snp_link_up[port]
                     || ((slc_xbar_snp[port].op == op_q)
                         && (slc_xbar_snp[port].addr[LINE_OFFSET_W+:VIEW_W] == line_q)));

    // An answer that is not awaited is reported in the next cycle and counts
    // for nothing, an awaited one is not reported
    a_stray_reported :
    assert property (@(posedge clk) !rst_n || !started_q || !stray_q[port]
                     || (snp_regs_tag_err && snp_regs_err_ports[port]));
    a_legal_quiet :
    assert property (@(posedge clk) !rst_n || !started_q || !legal_q[port]
                     || !snp_regs_err_ports[port]);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expect_q   <= '0;
      sent_q     <= '0;
      received_q <= '0;
      answered_q <= '0;
      data_q     <= '0;
      op_q       <= SNP_SHARED;
      line_q     <= '0;
      stray_q    <= '0;
      legal_q    <= '0;
    end else begin
      stray_q <= answer_now & ~legal_now;
      legal_q <= legal_now;
      if (start) begin
        expect_q   <= req.targets & regs_snp_domain;
        sent_q     <= '0;
        received_q <= '0;
        answered_q <= '0;
        data_q     <= '0;
        op_q       <= req.op;
        line_q     <= req.line[VIEW_W-1:0];
      end else begin
        sent_q     <= sent_q | sent_now;
        received_q <= received_q | sent_now;
        answered_q <= answered_q | legal_now;
        data_q     <= data_q | data_now;
      end
    end
  end

  // Complete once every expected port has answered or lost its link
  assign complete = tracked_out && ((expect_q & ~answered_q & regs_snp_link_up) == '0);

  // Done follows the last awaited answer within one round of the slots
  assign answered_all = tracked_out && (expect_q != '0) && ((expect_q & ~answered_q) == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (!answered_all || done) begin
      wait_q <= '0;
    end else if (int'(wait_q) <= NUM_TRK) begin
      wait_q <= wait_q + WAIT_W'(1);
    end
  end

  // Done once per snoop, after every answer, with the ports that sent data
  a_done_once :
  assert property (@(posedge clk) !rst_n || !done || complete);
  a_done_all_sent :
  assert property (@(posedge clk) !rst_n || !done || ((expect_q & regs_snp_link_up & ~sent_q) == '0));
  a_done_data_ports :
  assert property (@(posedge clk) !rst_n || !done || (snp_trk_data_ports == data_q));
  a_done_progress :
  assert property (@(posedge clk) !rst_n || (int'(wait_q) <= NUM_TRK));

  a_done_tag :
  assert property (@(posedge clk) !rst_n || !snp_trk_done_valid || (int'(snp_trk_done_idx) < NUM_TRK));

  c_two_ports_done :
  cover property (@(posedge clk) rst_n && snp_trk_done_valid && (snp_trk_data_ports == '1));

endmodule
