// Multicast and answer-collection assertions of the snoop engine, at its ports.
module ihn_snoop_collect_chk
  import ihn_pkg::*;
#(
    parameter int unsigned SLICE_ID = 0
) (
    input logic clk,
    input logic rst_n,

    input cport_vec_t regs_snp_domain,
    input cport_vec_t regs_snp_link_up,

    input logic     dec_snp_valid_s4,
    input snp_req_t dec_snp_s4,
    input logic     trk_snp_req_valid,
    input snp_req_t trk_snp_req,
    input logic     snp_trk_req_ready,

    input logic  [NUM_CPORTS-1:0] slc_xbar_snp_valid,
    input csnp_t [NUM_CPORTS-1:0] slc_xbar_snp,
    input logic  [NUM_CPORTS-1:0] xbar_slc_snp_ready,

    input logic    [NUM_CPORTS-1:0] xbar_snp_rsp_valid,
    input rsp_in_t [NUM_CPORTS-1:0] xbar_snp_rsp,

    input logic       snp_trk_done_valid,
    input trk_idx_t   snp_trk_done_idx,
    input cport_vec_t snp_trk_data_ports,
    input logic       snp_regs_tag_err,
    input cport_vec_t snp_regs_err_ports
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  logic [NUM_CPORTS-1:0] snp_take;
  logic [NUM_CPORTS-1:0] rsp_answer;

  // Copies of the slot signals that a |=> or a delay reads, declared outside the
  // generate loop, because Verilator 5.052 gives every iteration of a loop the
  // history of iteration 0 for a signal declared inside it
  logic [NUM_TRK-1:0][NUM_CPORTS-1:0] slot_answer_now;
  logic [NUM_TRK-1:0][NUM_CPORTS-1:0] slot_legal_now;
  logic [NUM_TRK-1:0][NUM_CPORTS-1:0] slot_answered;
  logic [NUM_TRK-1:0][NUM_CPORTS-1:0] slot_sent;
  logic [NUM_TRK-1:0]                 slot_outstanding;
  logic [NUM_TRK-1:0]                 slot_moved;
  logic [NUM_TRK-1:0]                 slot_answered_all;
  logic [NUM_TRK-1:0]                 slot_done;

  for (genvar port = 0; port < NUM_CPORTS; port++) begin : g_port
    assign snp_take[port] = slc_xbar_snp_valid[port] && xbar_slc_snp_ready[port];
    assign rsp_answer[port] = xbar_snp_rsp_valid[port] && (xbar_snp_rsp[port].kind == RSPI_SNP_RESP);

    a_snoop_tag :
    assert property (slc_xbar_snp_valid[port] |-> (slc_xbar_snp[port].htag.slice == slice_idx_t'(SLICE_ID))
                     && (int'(slc_xbar_snp[port].htag.trk) < NUM_TRK));
  end

  cport_vec_t domain_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      domain_q <= '0;
    end else begin
      domain_q <= regs_snp_domain;
    end
  end

  a_done_tag :
  assert property (snp_trk_done_valid |-> int'(snp_trk_done_idx) < NUM_TRK);

  // SNOOPS OF ONE TRACKER
  // A snoop is expected at the ports named when it was accepted. A domain
  // change or a lost link while it runs leaves the affected checks out.
  for (genvar slot = 0; slot < NUM_TRK; slot++) begin : g_slot
    logic       start;
    snp_req_t   req;
    logic       done;
    logic       outstanding_q;
    logic       moved_q;
    cport_vec_t expect_q;
    cport_vec_t sent_q;
    cport_vec_t answered_q;
    cport_vec_t lost_q;
    cport_vec_t data_q;
    snp_e       op_q;
    line_addr_t line_q;
    cport_vec_t sent_now;
    cport_vec_t answer_now;
    cport_vec_t legal_now;
    cport_vec_t data_now;
    logic       complete;
    logic       answered_all;

    assign start = snp_trk_req_ready
        && ((dec_snp_valid_s4 && (int'(dec_snp_s4.trk) == slot))
            || (trk_snp_req_valid && (int'(trk_snp_req.trk) == slot)));
    assign req = (dec_snp_valid_s4 && (int'(dec_snp_s4.trk) == slot)) ? dec_snp_s4 : trk_snp_req;
    assign done = snp_trk_done_valid && (int'(snp_trk_done_idx) == slot);

    for (genvar port = 0; port < NUM_CPORTS; port++) begin : g_answer
      assign sent_now[port] = snp_take[port] && (int'(slc_xbar_snp[port].htag.trk) == slot);
      assign answer_now[port] = rsp_answer[port]
          && (xbar_snp_rsp[port].htag.slice == slice_idx_t'(SLICE_ID))
          && (int'(xbar_snp_rsp[port].htag.trk) == slot);
      assign legal_now[port] = answer_now[port] && outstanding_q && expect_q[port]
          && !answered_q[port] && !lost_q[port] && regs_snp_link_up[port];
      assign data_now[port] = legal_now[port] && xbar_snp_rsp[port].data && (op_q != SNP_INVALID);

      // One message per expected port, with the snoop's operation and line
      a_snoop_once :
      assert property (sent_now[port] && regs_snp_link_up[port] && !lost_q[port] && !moved_q
                       |-> outstanding_q && expect_q[port] && !sent_q[port]);
      a_snoop_value :
      assert property (sent_now[port] && regs_snp_link_up[port] && !lost_q[port] && outstanding_q
                       |-> (slc_xbar_snp[port].op == op_q)
                           && (slc_xbar_snp[port].addr == {line_q, LINE_OFFSET_W'(0)}));

      // An answer that is not awaited is reported and counts for nothing, an
      // awaited one is not reported
      a_stray_reported :
      assert property (slot_answer_now[slot][port]
                       && (!slot_outstanding[slot] || slot_answered[slot][port])
                       |=> snp_regs_tag_err && snp_regs_err_ports[port]);
      a_legal_quiet :
      assert property (slot_legal_now[slot][port] && slot_sent[slot][port] && !slot_moved[slot]
                       |=> !snp_regs_err_ports[port]);
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        outstanding_q <= 1'b0;
      end else if (start) begin
        outstanding_q <= 1'b1;
      end else if (done) begin
        outstanding_q <= 1'b0;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        moved_q    <= 1'b0;
        expect_q   <= '0;
        sent_q     <= '0;
        answered_q <= '0;
        lost_q     <= '0;
        data_q     <= '0;
        op_q       <= SNP_SHARED;
        line_q     <= '0;
      end else if (start) begin
        moved_q    <= 1'b0;
        expect_q   <= req.targets & regs_snp_domain;
        sent_q     <= '0;
        answered_q <= '0;
        lost_q     <= ~regs_snp_link_up;
        data_q     <= '0;
        op_q       <= req.op;
        line_q     <= req.line;
      end else begin
        moved_q    <= moved_q || (outstanding_q && (regs_snp_domain != domain_q));
        sent_q     <= sent_q | sent_now;
        answered_q <= answered_q | legal_now;
        lost_q     <= lost_q | ~regs_snp_link_up;
        data_q     <= data_q | data_now;
      end
    end

    assign complete = outstanding_q && ((expect_q & ~answered_q & ~lost_q & regs_snp_link_up) == '0);
    assign answered_all = outstanding_q && !moved_q && (expect_q != '0)
        && ((expect_q & ~answered_q) == '0);

    // Done once per snoop, after every answer, with the ports that sent data
    a_done_once :
    assert property (done |-> outstanding_q);
    a_done_complete :
    assert property (done && !moved_q |-> complete);
    a_done_all_sent :
    assert property (done && !moved_q |-> (expect_q & ~lost_q & regs_snp_link_up & ~sent_q) == '0);
    a_done_data_ports :
    assert property (done && !moved_q && (lost_q == '0) |-> snp_trk_data_ports == data_q);

    assign slot_answer_now[slot] = answer_now;
    assign slot_legal_now[slot] = legal_now;
    assign slot_answered[slot] = answered_q;
    assign slot_sent[slot] = sent_q;
    assign slot_outstanding[slot] = outstanding_q;
    assign slot_moved[slot] = moved_q;
    assign slot_answered_all[slot] = answered_all;
    assign slot_done[slot] = done;

    // Done follows the last awaited answer within one round of the slots
    a_done_progress :
    assert property (slot_answered_all[slot] |-> ##[0:NUM_TRK] slot_done[slot]);
  end

endmodule

bind ihn_snoop ihn_snoop_collect_chk #(
    .SLICE_ID(SLICE_ID)
) u_ihn_snoop_collect_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .regs_snp_domain   (regs_snp_domain),
    .regs_snp_link_up  (regs_snp_link_up),
    .dec_snp_valid_s4  (dec_snp_valid_s4),
    .dec_snp_s4        (dec_snp_s4),
    .trk_snp_req_valid (trk_snp_req_valid),
    .trk_snp_req       (trk_snp_req),
    .snp_trk_req_ready (snp_trk_req_ready),
    .slc_xbar_snp_valid(slc_xbar_snp_valid),
    .slc_xbar_snp      (slc_xbar_snp),
    .xbar_slc_snp_ready(xbar_slc_snp_ready),
    .xbar_snp_rsp_valid(xbar_snp_rsp_valid),
    .xbar_snp_rsp      (xbar_snp_rsp),
    .snp_trk_done_valid(snp_trk_done_valid),
    .snp_trk_done_idx  (snp_trk_done_idx),
    .snp_trk_data_ports(snp_trk_data_ports),
    .snp_regs_tag_err  (snp_regs_tag_err),
    .snp_regs_err_ports(snp_regs_err_ports)
);
