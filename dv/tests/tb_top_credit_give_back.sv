// Granted re-sends that the home drops for want of a REQ credit give their tracker reservations back.
module tb_top_credit_give_back;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam logic [15:0] REG_IRQ_STATUS = 16'h0010;
  localparam logic [15:0] REG_IRQ_ENABLE = 16'h0014;
  localparam logic [15:0] REG_QOS_RESERVE = 16'h0020;
  localparam logic [15:0] REG_QOS_AGING = 16'h0024;
  localparam int unsigned REG_PERR_INFO = 16'h40;
  localparam int unsigned PERR_CREDIT = 4;
  localparam int unsigned PERR_RESEND = 7;
  localparam int unsigned PERR_LINK = 9;
  localparam int unsigned CHANNEL_LINK = 3;
  localparam int unsigned IRQ_PERR = 2;
  localparam int unsigned FILLER = 0;  // in the domain, holds the slice's trackers
  localparam int unsigned GIVER = 1;  // driven by the test, in the domain with silent evictions
  localparam int unsigned OTHER = 2;  // competes with the filler for the slice input
  localparam int unsigned READ_ONCE_NATIVE = 2;  // RD_ONCE and RD_NC
  localparam int unsigned EVICT_NATIVE = CPORT_IS_MEI[GIVER] ? MEI_EVICT : MESI_EVICT;
  localparam int unsigned GIVER_TAG = 'h155;  // tag of the giver's lines, used by no cluster model
  localparam longint WAIT_LIMIT = 6000;
  // A freed tracker reaches the credit grant logic well within this many cycles of its read
  // data's release at the memory port. The specification gives no bound, so a grant that
  // has not come by then is taken to wait for a second free tracker.
  localparam longint CREDIT_WAIT = 400;
  // The specification bounds the adapter's report of an error (8 cycles) but not the way of
  // the give-back to its slice, so the records are read this long after the drop
  localparam longint RECORD_WAIT = 200;
  localparam longint ANSWER_WAIT = 300;  // an idle home answers long before this
  localparam longint LINK_WAIT = 100;
  localparam int unsigned BURST_LIMIT = 64;  // silent EVICTs to use up the REQ credits

  // Pool lines: a block of distinct sets in every slice, then the competitors' lines
  localparam int unsigned SLICE_LINES = NUM_TRK + 7;
  localparam int unsigned COMPETE_LINES = 64;  // per competing port
  localparam int unsigned COMPETE_SET = NUM_TRK + 16;
  localparam int unsigned COMPETE_BACKLOG = 4;  // requests each competitor keeps waiting
  localparam int unsigned PER_SLICE_INDEX = 5;  // above the fillers, admission after each slice
  localparam int unsigned LINK_INDEX = 6;  // same, before the link drop

  // Runs when +test names this module; +credit_give_back_rounds=N sets the number of dropped
  // re-sends on a credit grant, by default as many as the slice has trackers above the
  // class 0 floor
  bit selected = test_selected("tb_top_credit_give_back");
  int rounds = -1;
  initial void'($value$plusargs("credit_give_back_rounds=%d", rounds));

  // The three ways the re-send is dropped
  typedef enum {
    DROP_GRANTED,  // on a credit grant: CREDIT alone
    DROP_UNGRANTED,  // with no grant: CREDIT, then RESEND
    DROP_UNGRANTED_CLEARED  // with no grant, the record cleared after the CREDIT: RESEND
  } drop_e;

  // PORT DRIVEN BY THE TEST
  ihn_tb_driven_port #(
      .PORT(GIVER),
      .SLICE(0),
      .SNP_DEPTH(2),
      .RSP_DEPTH(2),
      .DAT_DEPTH(4)
  ) u_port (
      .enable(selected)
  );

  // FILLER AND ADMISSION
  ihn_tb_slice_filler #(
      .FILLER(FILLER),
      .OTHER(OTHER),
      .SLICE_STRIDE(SLICE_LINES),
      .WAIT_LIMIT(WAIT_LIMIT)
  ) u_filler ();

  int slice_under_test = 0;
  int main_slice = 0;

  // The giver holds no line
  always @(posedge u_tb.clk) if (selected) begin
    if (u_port.session && u_tb.hn_cl_snp_valid[GIVER] === 1'b1) begin
      fail($sformatf("port %0d holds no line and gets a snoop of line 0x%0h", GIVER,
                     line_of(u_tb.hn_cl_snp[GIVER].addr)));
    end
  end

  function automatic native_req_t read_once(logic [TXN_W-1:0] txn, bit granted);
    return u_port.line_request(READ_ONCE_NATIVE,
                               line_from(slice_idx_t'(slice_under_test), set_t'(NUM_TRK + 8),
                                         tag_t'(GIVER_TAG)), txn, granted);
  endfunction

  function automatic native_req_t evict(logic [TXN_W-1:0] txn);
    return u_port.line_request(EVICT_NATIVE,
                               line_from(slice_idx_t'(slice_under_test), set_t'(NUM_TRK + 9),
                                         tag_t'(GIVER_TAG + txn)), txn, 1'b0);
  endfunction

  // COMPETING CLASS 3 TRAFFIC
  // While compete is set, the filler and the other port each keep a few class 3 READ_ONCEs
  // of lines in distinct sets waiting for a REQ credit. With aging off, a class 0 request at
  // the slice input then waits as long as their requests keep coming.
  bit          compete = 1'b0;
  bit          watch_backlog = 1'b0;
  int unsigned compete_next [2];
  int unsigned compete_sent [2];
  int unsigned backlog_gaps [2];

  function automatic int unsigned competitor(int which);
    return which == 0 ? FILLER : OTHER;
  endfunction

  // Requests made and not yet sent, which wait only for a REQ credit
  function automatic int unsigned unsent(int which);
    return which == 0 ? u_tb.g_cluster[FILLER].u_cluster.send_q.size()
                      : u_tb.g_cluster[OTHER].u_cluster.send_q.size();
  endfunction

  function automatic int unsigned backlog(int which);
    return unsent(which) + directed[competitor(which)].size();
  endfunction

  always @(posedge u_tb.clk) if (selected) begin
    for (int which = 0; which < 2; which++) begin
      int unsigned port;
      port = competitor(which);
      if (watch_backlog && unsent(which) == 0) backlog_gaps[which]++;
      if (compete && backlog(which) < COMPETE_BACKLOG && compete_next[which] < COMPETE_LINES) begin
        directed[port].push_back('{
            op: D_READ_ONCE,
            index: NUM_SLICES * SLICE_LINES + which * COMPETE_LINES + compete_next[which]
        });
        compete_next[which]++;
      end
      if (u_tb.cl_hn_req_valid[port] === 1'b1) compete_sent[which]++;
    end
  end

  // Both competitors hold requests that they cannot send for want of a REQ credit
  task automatic start_competition(string what, output bit ok);
    longint limit;
    cfg_qos_percent = '{0, 0, 0, 100};
    compete_next = '{0, 0};
    compete_sent = '{0, 0};
    compete = 1'b1;
    limit = longint'(cycle) + WAIT_LIMIT;
    while (!(unsent(0) >= COMPETE_BACKLOG - 1 && unsent(1) >= COMPETE_BACKLOG - 1 &&
             compete_sent[0] > HOME_CREDITS && compete_sent[1] > HOME_CREDITS) &&
           longint'(cycle) < limit) begin
      @(posedge u_tb.clk);
    end
    ok = longint'(cycle) < limit;
    if (!ok) begin
      fail($sformatf("setup: %s: ports %0d and %0d hold no backlog of class 3 requests (%0d and %0d sent)",
                     what, FILLER, OTHER, compete_sent[0], compete_sent[1]));
    end
  endtask

  task automatic stop_competition(string what);
    longint limit;
    compete = 1'b0;
    limit = longint'(cycle) + WAIT_LIMIT;
    while ((backlog(0) != 0 || backlog(1) != 0) && longint'(cycle) < limit) @(posedge u_tb.clk);
    $display("cycle %0d: %s: ports %0d and %0d sent %0d and %0d class 3 READ_ONCEs", cycle, what,
             FILLER, OTHER, compete_sent[0], compete_sent[1]);
  endtask

  // DROPPED RE-SEND
  // The giver keeps its RSP credits back, so the adapter's silent EVICT answers cannot leave
  // and the EVICTs stay in its REQ buffer. Once the giver holds no REQ credit, and before a
  // new credit pulse counts, it sends the re-send. Returns whether the re-send was sent.
  task automatic drop_resend(string what, native_req_t resend, drop_e drop, output bit sent);
    native_req_t fillers [$];
    int          first;
    int          comps [int];
    int          answers;
    int unsigned beats_before;
    int unsigned snoops_before;
    int unsigned sent_evicts;
    longint      limit;
    longint      irq_cycle;
    longint      clear_cycle;
    bit          slverr;
    bit          ok;
    string       seen;

    u_port.expect_no_record($sformatf("%s: before the drop", what));
    for (int i = 1; i <= BURST_LIMIT; i++) fillers.push_back(evict(TXN_W'(i)));
    if (drop == DROP_UNGRANTED_CLEARED) begin
      u_tb.apb_write(REG_IRQ_ENABLE, 32'(1 << IRQ_PERR), slverr);
      start_competition(what, ok);
      backlog_gaps = '{0, 0};
      watch_backlog = 1'b1;
    end
    first = u_port.rsp_seen.size();
    beats_before = u_port.beats.exists(int'(resend.txn)) ? u_port.beats[int'(resend.txn)] : 0;
    snoops_before = u_port.snp_seen;
    u_port.hold_rsp_credits = 1'b1;
    u_port.start_burst(fillers, resend);

    // Only the CREDIT error can raise the interrupt, and the record is cleared at once. The
    // competitors keep the give-back, a class 0 request, from the slice until then.
    irq_cycle = -1;
    clear_cycle = -1;
    if (drop == DROP_UNGRANTED_CLEARED) begin
      limit = longint'(cycle) + WAIT_LIMIT;
      while (u_tb.hn_irq !== 1'b1 && longint'(cycle) < limit) @(negedge u_tb.clk);
      if (u_tb.hn_irq === 1'b1) begin
        irq_cycle = longint'(cycle);
        u_tb.apb_write(u_port.port_reg(REG_PERR_INFO), 32'h1, slverr);
        clear_cycle = longint'(cycle);
      end
      @(posedge u_tb.clk);
      watch_backlog = 1'b0;
      if (backlog_gaps[0] != 0 || backlog_gaps[1] != 0) begin
        fail($sformatf("setup: %s: ports %0d and %0d had no request waiting in %0d and %0d cycles before the clear",
                       what, FILLER, OTHER, backlog_gaps[0], backlog_gaps[1]));
      end
      stop_competition(what);
    end

    limit = longint'(cycle) + WAIT_LIMIT;
    while (u_port.burst_armed && longint'(cycle) < limit) @(posedge u_tb.clk);
    sent = !u_port.burst_armed;
    sent_evicts = u_port.burst_sent;
    if (!sent) begin
      fail($sformatf("setup: %s: port %0d still holds a REQ credit after %0d silent EVICTs", what,
                     GIVER, sent_evicts));
      u_port.burst_armed = 1'b0;
    end else begin
      $display("cycle %0d: %s: %0d silent EVICTs, then the re-send txn 0x%02h without a REQ credit in cycle %0d",
               cycle, what, sent_evicts, resend.txn, u_port.burst_last_cycle);
    end
    limit = u_port.burst_last_cycle + RECORD_WAIT;
    if (drop == DROP_UNGRANTED_CLEARED) limit = longint'(cycle) + RECORD_WAIT;
    while (longint'(cycle) < limit) @(posedge u_tb.clk);

    // Records
    if (sent) begin
      case (drop)
        DROP_GRANTED: begin
          u_port.expect_record($sformatf("%s: on a credit grant", what), PERR_CREDIT,
                               int'(resend.opcode), resend.txn, 1);
        end
        DROP_UNGRANTED: begin
          u_port.expect_record($sformatf("%s: with no credit grant", what), PERR_CREDIT,
                               int'(resend.opcode), resend.txn, 2);
        end
        default: begin
          $display("cycle %0d: %s: PERR interrupt in cycle %0d, record cleared in cycle %0d", cycle,
                   what, irq_cycle, clear_cycle);
          if (irq_cycle < 0) fail($sformatf("%s: no PERR interrupt after the re-send", what));
          u_port.expect_record(
              $sformatf("%s: with no credit grant, after the CREDIT record was cleared", what),
              PERR_RESEND, 0, 0, 1);
        end
      endcase
    end
    if (drop == DROP_UNGRANTED_CLEARED) u_tb.apb_write(REG_IRQ_ENABLE, 32'h0, slverr);

    // Every EVICT is answered once, and the re-send never
    u_port.hold_rsp_credits = 1'b0;
    limit = longint'(cycle) + WAIT_LIMIT;
    do begin
      @(posedge u_tb.clk);
      answers = 0;
      for (int i = first; i < u_port.rsp_seen.size(); i++) begin
        if (u_port.rsp_seen[i].msg.kind == RSPO_COMP) answers++;
      end
    end while (answers < int'(sent_evicts) && longint'(cycle) < limit);
    u_tb.wait_cycles(ANSWER_WAIT);
    seen = "";
    for (int i = first; i < u_port.rsp_seen.size(); i++) begin
      int txn;
      txn = int'(u_port.rsp_seen[i].msg.txn);
      if (u_port.rsp_seen[i].msg.kind == RSPO_COMP && txn >= 1 && txn <= int'(sent_evicts)) begin
        comps[txn] = comps.exists(txn) ? comps[txn] + 1 : 1;
      end else begin
        seen = {seen, $sformatf(" %s txn 0x%02h in cycle %0d", u_port.rsp_seen[i].msg.kind.name(),
                                txn, u_port.rsp_seen[i].cycle)};
      end
    end
    for (int txn = 1; txn <= int'(sent_evicts); txn++) begin
      if (!comps.exists(txn) || comps[txn] != 1) begin
        fail($sformatf("%s: port %0d silent EVICT txn 0x%02h answered with %0d COMP, expected 1", what,
                       GIVER, txn, comps.exists(txn) ? comps[txn] : 0));
      end
    end
    if (seen.len() != 0) begin
      fail($sformatf("%s: port %0d got%s, expected only the COMPs of its EVICTs", what, GIVER, seen));
    end
    if ((u_port.beats.exists(int'(resend.txn)) ? u_port.beats[int'(resend.txn)] : 0) != beats_before ||
        u_port.snp_seen != snoops_before) begin
      fail($sformatf("%s: port %0d got data beats for the dropped re-send txn 0x%02h or a snoop", what,
                     GIVER, resend.txn));
    end
    u_port.expect_no_record($sformatf("%s: after the answers", what));
  endtask

  // ONE ROUND
  // A retried READ_ONCE gets its credit grant and its re-send is dropped. Returns the
  // trackers freed before the credit grant came, or 0 when the round could not be run to
  // its end.
  task automatic dropped_round(string what, logic [TXN_W-1:0] txn, int fillers, output int freed);
    int          first;
    int          retry;
    int          credit;
    bit          ok;
    bit          sent;

    freed = 0;
    u_filler.fill(slice_under_test, fillers, what, ok);
    if (!ok) begin
      u_filler.drain(slice_under_test, what);
      return;
    end

    // The giver's class 0 READ_ONCE finds only the class 0 floor free
    first = u_port.rsp_seen.size();
    u_port.send(read_once(txn, 1'b0), what);
    u_port.wait_rsp(first, RSPO_RETRY, int'(txn), WAIT_LIMIT, retry);
    if (retry < 0) begin
      fail($sformatf("%s: port %0d's class 0 READ_ONCE txn 0x%02h was not retried with %0d of %0d trackers busy",
                     what, GIVER, txn, fillers, NUM_TRK));
      u_filler.drain(slice_under_test, what);
      u_tb.wait_cycles(ANSWER_WAIT);
      return;
    end
    if (u_port.rsp_seen[retry].msg.slice != slice_idx_t'(slice_under_test) ||
        u_port.rsp_seen[retry].msg.qos != 0) begin
      fail($sformatf("%s: RETRY of slice %0d class %0d, expected slice %0d class 0", what,
                     u_port.rsp_seen[retry].msg.slice, u_port.rsp_seen[retry].msg.qos,
                     slice_under_test));
    end

    // Trackers freed one at a time until the credit grant comes
    credit = -1;
    while (credit < 0 && freed < fillers) begin
      mem_read_release[slice_under_test]++;
      freed++;
      u_port.wait_rsp(retry + 1, RSPO_CREDIT, 0, CREDIT_WAIT, credit);
    end
    if (credit < 0) begin
      fail($sformatf("%s: no CREDIT for port %0d with every tracker of slice %0d free", what, GIVER,
                     slice_under_test));
      freed = 0;
      u_filler.drain(slice_under_test, what);
      return;
    end
    if (u_port.rsp_seen[credit].msg.slice != slice_idx_t'(slice_under_test) ||
        u_port.rsp_seen[credit].msg.qos != 0) begin
      fail($sformatf("%s: CREDIT of slice %0d class %0d, expected slice %0d class 0", what,
                     u_port.rsp_seen[credit].msg.slice, u_port.rsp_seen[credit].msg.qos,
                     slice_under_test));
    end

    drop_resend(what, read_once(txn, 1'b1), DROP_GRANTED, sent);
    if (!sent) freed = 0;
    u_filler.drain(slice_under_test, what);
  endtask

  task automatic round(int number, int fillers, output int freed);
    dropped_round($sformatf("round %0d", number), TXN_W'(8'h80 + number % 64), fillers, freed);
  endtask

  // ONE OWED GIVE-BACK PER SLICE
  // Each slice in turn grants the giver a credit whose re-send is dropped. The give-back
  // goes to the byte address 64 times the slice number, and only that slice holds the
  // reservation, so a give-back taken by another slice is a RESEND there and leaves the
  // reservation held.
  task automatic every_slice(int fillers);
    int    freed;
    bit    ok;
    string what;
    for (int slice = 0; slice < int'(NUM_SLICES); slice++) begin
      what = $sformatf("slice %0d", slice);
      slice_under_test = slice;
      mem_read_gate[slice] = 1'b1;
      mem_read_release[slice] = 0;
      dropped_round(what, TXN_W'(8'hC0 + slice), fillers, freed);
      if (freed > 1) fail($sformatf("%s: the CREDIT came after %0d trackers were freed, expected 1", what, freed));
      u_filler.admit_above_floor(slice_under_test, fillers - 1, fillers + PER_SLICE_INDEX, what);
      mem_read_gate[slice] = 1'b0;
    end
    slice_under_test = main_slice;
    mem_read_gate[slice_under_test] = 1'b1;
    mem_read_release[slice_under_test] = 0;
  endtask

  // LINK DROP AFTER AN OWED GIVE-BACK
  // The retried READ_ONCE of the dropped re-send stays outstanding, so a port in OUT that
  // drops its acknowledge with nothing else outstanding is one LINK error
  task automatic link_drop(int fillers);
    logic [TXN_W-1:0] txn;
    int          freed;
    int          first;
    bit          ok;
    longint      limit;
    longint      fall_cycle;
    string       what;
    string       seen;

    what = "link drop";
    dropped_round(what, TXN_W'(8'hD0), fillers, freed);
    if (freed > 1) fail($sformatf("%s: the CREDIT came after %0d trackers were freed, expected 1", what, freed));
    u_filler.admit_above_floor(slice_under_test, fillers - 1, fillers + LINK_INDEX, what);
    mem_read_gate[slice_under_test] = 1'b0;
    u_tb.quiesce(50, WAIT_LIMIT);

    // Out of the domain, then the acknowledge falls
    u_port.set_coherence(1'b0, 10 * NUM_SETS + 2000);
    u_port.expect_no_record($sformatf("%s: in OUT", what));
    u_port.drive_ack <= 1'b0;
    @(posedge u_tb.clk);
    fall_cycle = longint'(cycle);
    limit = longint'(cycle) + WAIT_LIMIT;
    while (u_tb.hn_cl_link_req[GIVER] !== 1'b0 && longint'(cycle) < limit) @(posedge u_tb.clk);
    if (u_tb.hn_cl_link_req[GIVER] !== 1'b0) begin
      fail($sformatf("%s: port %0d link request still high %0d cycles after the acknowledge fell",
                     what, GIVER, WAIT_LIMIT));
    end
    u_tb.wait_cycles(LINK_WAIT);
    $display("cycle %0d: %s: acknowledge low from cycle %0d", cycle, what, fall_cycle);
    u_port.expect_record(
        $sformatf("%s: acknowledge dropped with the re-send's request outstanding", what),
        PERR_LINK, 0, 0, 1, CHANNEL_LINK);

    // A request of the next link is served
    u_port.bring_link_up(WAIT_LIMIT);
    txn = TXN_W'(8'hD1);
    first = u_port.rsp_seen.size();
    u_port.send(read_once(txn, 1'b0), $sformatf("%s: after the relink", what));
    limit = longint'(cycle) + WAIT_LIMIT;
    while (!(u_port.beats.exists(int'(txn)) && u_port.beats[int'(txn)] >= 2) && longint'(cycle) < limit) begin
      @(posedge u_tb.clk);
    end
    u_tb.wait_cycles(ANSWER_WAIT);
    seen = "";
    for (int i = first; i < u_port.rsp_seen.size(); i++) begin
      seen = {seen, $sformatf(" %s txn 0x%02h in cycle %0d", u_port.rsp_seen[i].msg.kind.name(),
                              u_port.rsp_seen[i].msg.txn, u_port.rsp_seen[i].cycle)};
    end
    if (!u_port.beats.exists(int'(txn)) || u_port.beats[int'(txn)] != 2 || seen.len() != 0) begin
      fail($sformatf("%s: port %0d READ_ONCE txn 0x%02h after the relink got %0d data beats and%s, expected 2 beats and no response",
                     what, GIVER, txn, u_port.beats.exists(int'(txn)) ? u_port.beats[int'(txn)] : 0,
                     seen.len() != 0 ? seen : " no response"));
    end else begin
      $display("cycle %0d: %s: READ_ONCE txn 0x%02h after the relink served", cycle, what, txn);
    end
    u_port.expect_no_record($sformatf("%s: after the relink", what));
  endtask

  initial if (selected) begin
    logic [31:0] reserve;
    line_addr_t  lines[$];
    int          floor;
    int          fillers;
    int          freed;
    int          late;
    bit          slverr;
    bit          ok;
    bit          sent;

    // Lines of every slice in distinct sets, then the competitors' lines in the slice under
    // test
    main_slice = $urandom_range(NUM_SLICES - 1);
    slice_under_test = main_slice;
    for (int slice = 0; slice < int'(NUM_SLICES); slice++) begin
      for (int i = 0; i < int'(SLICE_LINES); i++) begin
        lines.push_back(line_from(slice_idx_t'(slice), set_t'(i), tag_t'($urandom_range(4095) + 1)));
      end
    end
    for (int i = 0; i < 2 * int'(COMPETE_LINES); i++) begin
      lines.push_back(line_from(slice_idx_t'(main_slice), set_t'(COMPETE_SET + i),
                                tag_t'($urandom_range(4095) + 1)));
    end
    pool_build(lines);
    cfg_eager_first = 1'b0;
    u_port.take_port();
    u_tb.set_timeout(INIT_CYCLES + 4000 * NUM_TRK + 6000 * NUM_SLICES + 20 * NUM_SETS + 80000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);
    u_port.bring_link_up(3000);
    u_tb.quiesce(20, 2000);
    u_port.clear_perr(32'h7F);

    // The giver evicts silently and joins the domain, so that its EVICTs are answered by
    // its adapter alone
    u_tb.set_policy(GIVER, CPORT_READ_NONALLOC[GIVER], 1'b1);
    u_port.set_coherence(1'b1, 2000);

    // Aging off and the reset class floors
    u_tb.apb_write(REG_QOS_AGING, 32'h0, slverr);
    u_tb.apb_read(REG_QOS_RESERVE, reserve, slverr);
    floor = int'(reserve[14:8]) + int'(reserve[22:16]) + int'(reserve[30:24]);
    fillers = NUM_TRK - floor;
    if (rounds < 0) rounds = fillers;
    mem_read_gate[slice_under_test] = 1'b1;
    mem_read_release[slice_under_test] = 0;
    $display("cycle %0d: slice %0d, %0d trackers, class 0 floor %0d, %0d rounds", cycle,
             slice_under_test, NUM_TRK, floor, rounds);

    // ONE DROPPED RE-SEND
    // Then with the class 0 floor and one more tracker free, a class 0 request is admitted
    round(0, fillers, freed);
    if (freed > 1) fail($sformatf("round 0: the CREDIT came after %0d trackers were freed, expected 1", freed));
    u_filler.admit_above_floor(slice_under_test, fillers - 1, fillers + 1, "after one dropped re-send");

    // RE-SENDS WITH NO CREDIT GRANT
    // The give-back finds no reservation, so the slice records RESEND and holds nothing.
    // The second one is dropped while every tracker is busy and two ports keep the slice
    // input full of class 3 requests.
    drop_resend("no credit grant", read_once(8'hE1, 1'b1), DROP_UNGRANTED, sent);
    u_filler.fill(slice_under_test, fillers, "no credit grant, record cleared", ok);
    drop_resend("no credit grant, record cleared", read_once(8'hE2, 1'b1), DROP_UNGRANTED_CLEARED, sent);
    u_filler.drain(slice_under_test, "no credit grant, record cleared");
    u_filler.admit_above_floor(slice_under_test, fillers - 1, fillers + 2, "after the re-sends with no credit grant");

    // MANY DROPPED RE-SENDS
    // Each round frees one tracker for its credit grant once the reservations are back
    late = 0;
    for (int number = 1; number < rounds; number++) begin
      round(number, fillers, freed);
      if (freed == 0) break;
      if (freed > 1) begin
        late++;
        if (late <= 4) begin
          fail($sformatf("round %0d: the CREDIT came after %0d trackers were freed, expected 1 (%0d reservations not given back)",
                         number, freed, freed - 1));
        end
      end
    end

    // The idle slice admits a class 0 request, and so does one with one tracker above the floor
    u_tb.quiesce(50, WAIT_LIMIT);
    u_filler.expect_admitted(slice_under_test, fillers + 3, "idle slice");
    u_filler.drain(slice_under_test, "idle slice");
    u_filler.admit_above_floor(slice_under_test, fillers - 1, fillers + 4, "after every round");

    every_slice(fillers);
    link_drop(fillers);

    mem_read_gate[slice_under_test] = 1'b0;
    u_tb.quiesce(50, WAIT_LIMIT);
    u_tb.check_protocol_errors();
    u_tb.check_tables();
    u_tb.exit_all(40000);
    u_tb.quiesce(100, 20000);
    u_tb.check_final_memory();
    u_tb.report_figures("tb_top_credit_give_back");
    u_tb.finish_test("tb_top_credit_give_back");
  end

endmodule
