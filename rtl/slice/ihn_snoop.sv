// Snoop engine of one slice: multicast and response collection.
module ihn_snoop
  import ihn_pkg::*;
#(
    parameter int unsigned SLICE_ID = 0
) (
    input logic clk,
    input logic rst_n,

    input cport_vec_t regs_snp_domain,
    input cport_vec_t regs_snp_link_up, // a port whose link is down answers nothing
    input cport_vec_t regs_snp_can_hold_s,

    // Snoops from the decide stage and from running flows
    input  logic     dec_snp_valid_s4,
    input  snp_req_t dec_snp_s4,
    input  logic     trk_snp_req_valid,
    input  snp_req_t trk_snp_req,
    output logic     snp_trk_req_ready,

    // Outbound snoops
    output logic  [NUM_CPORTS-1:0] slc_xbar_snp_valid,
    output csnp_t [NUM_CPORTS-1:0] slc_xbar_snp,
    input  logic  [NUM_CPORTS-1:0] xbar_slc_snp_ready,

    // Snoop responses
    input logic    [NUM_CPORTS-1:0] xbar_snp_rsp_valid,
    input rsp_in_t [NUM_CPORTS-1:0] xbar_snp_rsp,

    output logic         snp_trk_done_valid,
    output trk_idx_t     snp_trk_done_idx,
    output snp_summary_t snp_trk_done,
    output cport_vec_t   snp_trk_data_ports,  // ports that answered with data
    output cport_vec_t [NUM_TRK-1:0] snp_trk_data_open,  // ports that may still send snoop data

    // Beat check of the data path
    input  logic          dp_snp_dat_check_valid,
    input  dp_dat_check_t dp_snp_dat_check,
    output logic          snp_trk_dat_sink,  // a beat of data out of rule, taken and dropped

    output cport_vec_t snp_regs_busy,
    output logic       snp_regs_tag_err,
    output cport_vec_t snp_regs_err_ports,
    output cport_vec_t snp_regs_rule_ports,  // answers whose flags are out of rule
    output htag_t [NUM_CPORTS-1:0] snp_regs_err_htags,  // home tag of each port's error
    output logic       snp_regs_snoop
);

  localparam int unsigned QUEUE_DEPTH = 4;
  localparam int unsigned QUEUE_COUNT_W = $clog2(QUEUE_DEPTH + 1);


  // SLOT STATE
  logic [NUM_TRK-1:0] pend_q;  // waiting for room in every target queue
  snp_req_t [NUM_TRK-1:0] pend_req_q;
  logic [NUM_TRK-1:0] coll_q;  // issued, collecting answers
  cport_vec_t [NUM_TRK-1:0] expect_q;
  cport_vec_t [NUM_TRK-1:0] answered_q;
  snp_summary_t [NUM_TRK-1:0] summary_q;
  cport_vec_t [NUM_TRK-1:0] data_ports_q;
  cport_vec_t [NUM_TRK-1:0] sink_q;  // answered with data after SNP_INVALID, beats still due
  snp_e [NUM_TRK-1:0] op_q;

  // QUEUE ROOM
  cport_vec_t room;
  cport_vec_t push;
  csnp_t push_msg;

  // verilator lint_off UNUSEDSIGNAL
  logic [NUM_CPORTS-1:0][QUEUE_COUNT_W-1:0] queue_count;  // room is taken from in_ready
  // verilator lint_on UNUSEDSIGNAL

  for (genvar port = 0; port < NUM_CPORTS; port++) begin : g_queue

    ihn_fifo #(
        .WIDTH($bits(csnp_t)),
        .DEPTH(QUEUE_DEPTH)
    ) u_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (push[port]),
        .in_ready (room[port]),
        .in_data  (push_msg),
        .out_valid(slc_xbar_snp_valid[port]),
        .out_ready(xbar_slc_snp_ready[port]),
        .out_data (slc_xbar_snp[port]),
        .count    (queue_count[port])
    );
  end

  // ISSUE
  // A snoop from the decide stage goes out in its own cycle when its queues have
  // room, which keeps the owned-read latency. Otherwise it waits in its slot and
  // competes round robin with the other waiting snoops. When a waiting snoop and a
  // new one could both go, they take turns, so a stream of new snoops cannot hold
  // back a waiting one.
  cport_vec_t               dec_targets;
  logic                     dec_fits;
  logic                     dec_direct;
  logic                     pend_turn_q;
  logic                     dec_park;
  logic       [NUM_TRK-1:0] pend_fits;
  // verilator lint_off UNUSEDSIGNAL
  logic       [NUM_TRK-1:0] pend_grant;  // the slot index is used instead
  snp_req_t                 issue_req;  // its tracker field is replaced by the slot index
  // verilator lint_on UNUSEDSIGNAL
  trk_slot_t                pend_pick;
  logic                     pend_any;
  logic                     pend_issue;
  logic                     issue_valid;
  trk_slot_t                issue_slot;
  cport_vec_t               issue_targets;

  // A snoop waits while one of its targets still owes this slot the beats of an
  // earlier answer, so no late beat can pass for the new snoop's data.
  assign dec_targets = dec_snp_s4.targets & regs_snp_domain;
  assign dec_fits = dec_snp_valid_s4
      && ((dec_targets & (~room | sink_q[trk_slot(dec_snp_s4.trk)])) == '0);
  assign dec_direct = dec_fits && !(pend_any && pend_turn_q);
  assign dec_park = dec_snp_valid_s4 && !dec_direct;

  for (genvar slot = 0; slot < NUM_TRK; slot++) begin : g_fits
    assign pend_fits[slot] = pend_q[slot]
        && ((pend_req_q[slot].targets & regs_snp_domain & (~room | sink_q[slot])) == '0);
  end

  ihn_rr_arb #(
      .N(NUM_TRK)
  ) u_issue_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (pend_fits),
      .advance    (pend_issue),
      .grant      (pend_grant),
      .grant_idx  (pend_pick),
      .grant_valid(pend_any)
  );

  assign pend_issue = pend_any && !dec_direct;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_turn_q <= 1'b0;
    end else if (dec_fits && pend_any) begin
      pend_turn_q <= !pend_turn_q;
    end
  end
  assign issue_valid = dec_direct || pend_issue;
  assign issue_slot = dec_direct ? trk_slot(dec_snp_s4.trk) : pend_pick;
  assign issue_req = dec_direct ? dec_snp_s4 : pend_req_q[pend_pick];
  assign issue_targets = issue_req.targets & regs_snp_domain;

  assign push = issue_valid ? issue_targets : '0;
  assign push_msg = '{
          op: issue_req.op,
          addr: {issue_req.line, LINE_OFFSET_W'(0)},
          htag: '{slice: slice_idx_t'(SLICE_ID), trk: trk_idx_t'(issue_slot)}
      };


  // Every tracker has its own slot and at most one snoop at a time
  assign snp_trk_req_ready = 1'b1;

  // RESPONSES
  logic [NUM_CPORTS-1:0] rsp_snoop;
  trk_slot_t [NUM_CPORTS-1:0] rsp_slot;
  logic [NUM_CPORTS-1:0] rsp_expected;
  logic [NUM_CPORTS-1:0] rsp_bad;
  logic [NUM_CPORTS-1:0] rsp_rule_bad;

  for (genvar port = 0; port < NUM_CPORTS; port++) begin : g_rsp
    logic slot_in_range;
    snp_e op;
    logic keep_ok;

    assign rsp_snoop[port] = xbar_snp_rsp_valid[port] && (xbar_snp_rsp[port].kind == RSPI_SNP_RESP);
    assign rsp_slot[port] = trk_slot(xbar_snp_rsp[port].htag.trk);
    assign slot_in_range = (int'(xbar_snp_rsp[port].htag.trk) < NUM_TRK)
        && (xbar_snp_rsp[port].htag.slice == slice_idx_t'(SLICE_ID));
    assign rsp_expected[port] = slot_in_range && coll_q[rsp_slot[port]]
        && expect_q[rsp_slot[port]][port] && !answered_q[rsp_slot[port]][port];
    assign rsp_bad[port] = rsp_snoop[port] && !rsp_expected[port];

    // Flags out of rule: data without the line, dirty without data, keep where no
    // copy may stay, and data after SNP_INVALID
    assign op = op_q[rsp_slot[port]];
    assign keep_ok = (op == SNP_CLEAN) || ((op == SNP_SHARED) && regs_snp_can_hold_s[port]);
    assign rsp_rule_bad[port] = rsp_snoop[port] && rsp_expected[port]
        && ((xbar_snp_rsp[port].data && !xbar_snp_rsp[port].had_line)
            || (xbar_snp_rsp[port].dirty && !xbar_snp_rsp[port].data)
            || (xbar_snp_rsp[port].keep && !keep_ok)
            || (xbar_snp_rsp[port].data && (op == SNP_INVALID)));
  end

  // Unexpected answers are reported and dropped
  logic bad_any;

  assign bad_any = |rsp_bad;

  // STATUS
  // Reports leave through registers, a cycle after their event.
  logic snoop_q;
  logic bad_q;
  cport_vec_t bad_ports_q;
  cport_vec_t rule_ports_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snoop_q <= 1'b0;
      bad_q <= 1'b0;
      bad_ports_q <= '0;
      rule_ports_q <= '0;
    end else begin
      snoop_q <= issue_valid && |issue_targets;
      bad_q <= bad_any;
      bad_ports_q <= rsp_bad;
      rule_ports_q <= rsp_rule_bad;
    end
  end

  assign snp_regs_snoop = snoop_q;
  assign snp_regs_tag_err = bad_q;
  assign snp_regs_err_ports = bad_ports_q;
  assign snp_regs_rule_ports = rule_ports_q;

  for (genvar port = 0; port < NUM_CPORTS; port++) begin : g_err_htag
    htag_t err_htag_q;

    always_ff @(posedge clk) begin
      if (rsp_bad[port] || rsp_rule_bad[port]) begin
        err_htag_q <= xbar_snp_rsp[port].htag;
      end
    end

    assign snp_regs_err_htags[port] = err_htag_q;
  end

  // DATA OUT OF RULE
  // Beats of data after SNP_INVALID are taken from a target that has not answered
  // or that answered with data, and dropped. A port that answered with data stays
  // in the sink until both of its beats are in, across the end of the snoop and
  // the reuse of the tracker, so late beats count as tag errors of no snoop.
  trk_slot_t  sink_slot;
  cport_vec_t sink_src;
  logic       sink_beat;

  assign sink_slot = trk_slot(dp_snp_dat_check.trk);
  assign sink_src = (dp_snp_dat_check.src < port_idx_t'(NUM_CPORTS)) ?
      (cport_vec_t'(1) << dp_snp_dat_check.src) : '0;
  assign sink_beat = dp_snp_dat_check_valid && (dp_snp_dat_check.kind == DATI_SNOOP)
      && (int'(dp_snp_dat_check.trk) < NUM_TRK);
  assign snp_trk_dat_sink = sink_beat
      && |(sink_src & (sink_q[sink_slot]
                       | ((coll_q[sink_slot] && (op_q[sink_slot] == SNP_INVALID)) ?
                          (expect_q[sink_slot] & ~answered_q[sink_slot]) : '0)));

  // COMPLETION
  logic      [NUM_TRK-1:0] complete;
  logic      [NUM_TRK-1:0] done_grant;
  trk_slot_t               done_pick;
  logic                    done_any;

  for (genvar slot = 0; slot < NUM_TRK; slot++) begin : g_complete
    assign complete[slot] = coll_q[slot] && ((expect_q[slot] & ~answered_q[slot]) == '0);
  end

  ihn_rr_arb #(
      .N(NUM_TRK)
  ) u_done_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (complete),
      .advance    (done_any),
      .grant      (done_grant),
      .grant_idx  (done_pick),
      .grant_valid(done_any)
  );

  assign snp_trk_done_valid = done_any;
  assign snp_trk_done_idx = trk_idx_t'(done_pick);
  assign snp_trk_done = summary_q[done_pick];
  assign snp_trk_data_ports = data_ports_q[done_pick];

  // SLOT UPDATE
  for (genvar slot = 0; slot < NUM_TRK; slot++) begin : g_slot
    logic       dec_here;
    logic       trk_here;
    logic       issue_here;
    logic       park;
    cport_vec_t answer;
    cport_vec_t forced;
    cport_vec_t answer_data_ports;
    cport_vec_t answer_had;
    cport_vec_t answer_kept;
    logic       answer_data;
    logic       answer_dirty;
    logic       pend_en;
    logic       coll_en;
    logic       answer_en;
    cport_vec_t answer_nodata;

    assign dec_here = dec_snp_valid_s4 && (trk_slot(dec_snp_s4.trk) == trk_slot_t'(slot));
    assign trk_here = trk_snp_req_valid && (trk_slot(trk_snp_req.trk) == trk_slot_t'(slot));
    assign issue_here = issue_valid && (issue_slot == trk_slot_t'(slot));
    assign park = (dec_here && dec_park) || trk_here;

    // Flags out of rule are dropped. Data after SNP_INVALID is sunk, dirty
    // counts only with data, and keep only where a copy may stay.
    logic data_allowed;
    logic keep_allowed_op;
    cport_vec_t answer_sink;

    assign data_allowed = (op_q[slot] != SNP_INVALID);
    assign keep_allowed_op = (op_q[slot] == SNP_CLEAN) || (op_q[slot] == SNP_SHARED);

    always_comb begin
      answer = '0;
      answer_sink = '0;
      answer_data_ports = '0;
      answer_had = '0;
      answer_kept = '0;
      answer_data = 1'b0;
      answer_dirty = 1'b0;
      for (int unsigned port = 0; port < NUM_CPORTS; port++) begin
        if (rsp_snoop[port] && rsp_expected[port] && (rsp_slot[port] == trk_slot_t'(slot))) begin
          answer[port] = 1'b1;
          answer_sink[port] = xbar_snp_rsp[port].data && !data_allowed;
          answer_data_ports[port] = xbar_snp_rsp[port].data && data_allowed;
          answer_had[port] = xbar_snp_rsp[port].had_line;
          answer_kept[port] = xbar_snp_rsp[port].keep && keep_allowed_op
              && ((op_q[slot] == SNP_CLEAN) || regs_snp_can_hold_s[port]);
          answer_data = answer_data | (xbar_snp_rsp[port].data && data_allowed);
          answer_dirty = answer_dirty
              | (xbar_snp_rsp[port].dirty && xbar_snp_rsp[port].data && data_allowed);
        end
      end
    end

    // A port whose link went down counts as answered without data
    assign forced = coll_q[slot] ? (expect_q[slot] & ~answered_q[slot] & ~regs_snp_link_up) : '0;
    assign answer_nodata = (answer & ~answer_data_ports) | forced;

    // Snoop data is taken from a target that has not answered yet or answered
    // with data, and not from one that answers without data in this cycle.
    // Outside a collection the tracker's own state decides. A port in the sink
    // is never open, so its late beats are dropped and not taken by the
    // tracker's next transfer.
    assign snp_trk_data_open[slot] = (coll_q[slot] ?
        (expect_q[slot] & ((~answered_q[slot] & ~answer_nodata) | data_ports_q[slot])) : '1)
        & ~sink_q[slot];

    // Beats sunk per port since its last snoop from this slot. The sink of a port
    // ends with its second beat, and a port that leaves the domain or loses its
    // link sends no more.
    for (genvar port = 0; port < NUM_CPORTS; port++) begin : g_sink
      logic       beat_in;
      logic       drop;
      logic [1:0] count_q;
      logic [1:0] count_next;
      logic       sink_next;

      assign beat_in = snp_trk_dat_sink && (sink_slot == trk_slot_t'(slot)) && sink_src[port];
      assign drop = !regs_snp_link_up[port] || !regs_snp_domain[port]
          || (issue_here && !sink_q[slot][port]);

      always_comb begin
        count_next = count_q;
        if (drop) begin
          count_next = '0;
        end else if (beat_in && (count_q != 2'd2)) begin
          count_next = count_q + 2'd1;
        end
      end

      assign sink_next = !drop && (sink_q[slot][port] || answer_sink[port])
          && (count_next != 2'd2);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          count_q <= '0;
          sink_q[slot][port] <= 1'b0;
        end else begin
          count_q <= count_next;
          sink_q[slot][port] <= sink_next;
        end
      end
    end

    assign pend_en = park || issue_here;
    assign coll_en = issue_here || done_grant[slot];
    assign answer_en = issue_here || |answer || |forced;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        pend_q[slot] <= 1'b0;
      end else if (pend_en) begin
        pend_q[slot] <= park && !issue_here;
      end
    end

    always_ff @(posedge clk) begin
      if (park) begin
        pend_req_q[slot] <= trk_here ? trk_snp_req : dec_snp_s4;
      end
    end

    always_ff @(posedge clk) begin
      if (issue_here) begin
        op_q[slot] <= issue_req.op;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        coll_q[slot] <= 1'b0;
      end else if (coll_en) begin
        coll_q[slot] <= issue_here;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        expect_q[slot]     <= '0;
        answered_q[slot]   <= '0;
        summary_q[slot]    <= '0;
        data_ports_q[slot] <= '0;
      end else if (answer_en) begin
        if (issue_here) begin
          expect_q[slot]     <= issue_targets;
          answered_q[slot]   <= '0;
          summary_q[slot]    <= '0;
          data_ports_q[slot] <= '0;
        end else begin
          answered_q[slot]         <= answered_q[slot] | answer | forced;
          data_ports_q[slot]       <= data_ports_q[slot] | answer_data_ports;
          summary_q[slot].had_line <= summary_q[slot].had_line | answer_had;
          summary_q[slot].kept     <= summary_q[slot].kept | answer_kept;
          summary_q[slot].data     <= summary_q[slot].data | answer_data;
          summary_q[slot].dirty    <= summary_q[slot].dirty | answer_dirty;
        end
      end
    end
  end

  // PORTS AWAITED
  always_comb begin
    snp_regs_busy = '0;
    for (int unsigned slot = 0; slot < NUM_TRK; slot++) begin
      if (coll_q[slot]) begin
        // A port that answered with data stays busy until the tracker takes over
        snp_regs_busy = snp_regs_busy | (expect_q[slot] & ~answered_q[slot]) | data_ports_q[slot];
      end
    end
  end

endmodule
