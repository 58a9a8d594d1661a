// Re-sends with granted set that the home answers without a slice: their answers, records and the reservations they leave.
module tb_top_resend_refused;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam logic [15:0] REG_IRQ_STATUS = 16'h0010;
  localparam logic [15:0] REG_QOS_RESERVE = 16'h0020;
  localparam int unsigned REG_PERR_INFO = 16'h40;
  localparam int unsigned REG_PERR_MSG = 16'h44;
  localparam int unsigned REG_PERR_COUNT = 16'h48;
  localparam int unsigned PERR_OPCODE = 1;
  localparam int unsigned PERR_DOMAIN = 2;
  localparam int unsigned PERR_RESEND = 7;
  localparam int unsigned CHANNEL_REQ = 0;
  localparam int unsigned IRQ_PERR = 2;

  // A MEI port driven by the test, and the cluster models beside it
  localparam int unsigned DRIVEN = NUM_CPORTS - 1;
  localparam int unsigned NUM_OTHERS = NUM_CPORTS - 1;
  localparam int unsigned SLICE = 1;
  localparam int unsigned UNMAPPED_OP = 13;
  localparam int unsigned SNP_DEPTH = 2;
  localparam int unsigned RSP_DEPTH = 4;
  localparam int unsigned DAT_DEPTH = 4;
  localparam int unsigned ANSWER_CYCLES = 300;  // an idle home answers long before this

  // Class 3 holds back half the trackers, so class 0 is retried once half are busy
  localparam int unsigned HELD_BACK = NUM_TRK / 2;
  localparam logic [31:0] QOS_RESERVE_VALUE = 32'(HELD_BACK) << 24;
  localparam int unsigned FILL_LINES = HELD_BACK + 4;
  localparam int unsigned FILL_LATENCY = 600;
  localparam int unsigned ADMIT_LATENCY = 2000;
  localparam int unsigned SHORT_LATENCY = 20;
  localparam int unsigned FIRST_SET = 3;
  localparam int unsigned DRIVEN_TAG = 'h155;  // lines of the driven port, used by no cluster model

  // Runs when +test names this module; +refused_held=0 leaves out the case with a held
  // credit grant
  bit selected = test_selected("tb_top_resend_refused");
  int unsigned run_held = 1;

  initial void'($value$plusargs("refused_held=%d", run_held));

  function automatic logic [15:0] port_reg(int port, int unsigned offset);
    return 16'(16'h1000 + 16'h100 * port + offset);
  endfunction

  function automatic int unsigned native_of(kind_e kind);
    case (kind)
      K_READ_ONCE: return CPORT_IS_MEI[DRIVEN] ? MEI_RD_NC : MESI_RD_ONCE;
      K_EVICT: return CPORT_IS_MEI[DRIVEN] ? MEI_EVICT : MESI_EVICT;
      default: return UNMAPPED_OP;
    endcase
  endfunction

  // PORT DRIVEN BY THE TEST
  // Its cluster model keeps its own link down and is told that the home may send to the
  // port. The test drives the link and coherence levels, requests, COMP_ACKs and credits.
  logic        drive_ack = 1'b0;
  logic        drive_coh = 1'b0;
  logic        drive_req_valid = 1'b0;
  native_req_t drive_req = '0;
  logic        drive_rsp_valid = 1'b0;
  rsp_in_t     drive_rsp = '0;
  logic        drive_snp_credit = 1'b0;
  logic        drive_rsp_credit = 1'b0;
  logic        drive_dat_credit = 1'b0;

  bit          session = 1'b0;  // both link levels were high at the last edge
  int unsigned req_credits = 0;
  int unsigned rsp_out_credits = 0;  // inbound RSP credits granted by the home
  int unsigned grants [3] = '{default: 0};  // SNP, RSP and DAT credits still to grant
  int          acks [$];  // home tags owed a COMP_ACK

  typedef struct {
    native_rsp_msg_t msg;
    longint          cycle;
  } seen_rsp_t;

  seen_rsp_t   rsp_seen [$];
  int unsigned beats [int];  // data beats per txn
  int unsigned snp_seen = 0;

  task automatic take_port();
    force u_tb.g_cluster[DRIVEN].u_cluster.cl_hn_link_ack = drive_ack;
    force u_tb.g_cluster[DRIVEN].u_cluster.cl_hn_coh_req = drive_coh;
    force u_tb.g_cluster[DRIVEN].u_cluster.cl_hn_req_valid = drive_req_valid;
    force u_tb.g_cluster[DRIVEN].u_cluster.cl_hn_req = drive_req;
    force u_tb.g_cluster[DRIVEN].u_cluster.cl_hn_rsp_valid = drive_rsp_valid;
    force u_tb.g_cluster[DRIVEN].u_cluster.cl_hn_rsp = drive_rsp;
    force u_tb.g_cluster[DRIVEN].u_cluster.cl_hn_snp_credit = drive_snp_credit;
    force u_tb.g_cluster[DRIVEN].u_cluster.cl_hn_rsp_credit = drive_rsp_credit;
    force u_tb.g_cluster[DRIVEN].u_cluster.cl_hn_dat_credit = drive_dat_credit;
    link_drop_cycle[DRIVEN] = 64'h7FFF_FFFF_FFFF_FFFF;
  endtask

  always @(posedge u_tb.clk) if (selected) begin
    bit up;
    up = (drive_ack === 1'b1 && u_tb.hn_cl_link_req[DRIVEN] === 1'b1);
    drive_snp_credit <= 1'b0;
    drive_rsp_credit <= 1'b0;
    drive_dat_credit <= 1'b0;
    drive_rsp_valid <= 1'b0;

    if (up && !session) grants = '{SNP_DEPTH, RSP_DEPTH, DAT_DEPTH};
    if (!up) begin
      req_credits = 0;
      rsp_out_credits = 0;
      grants = '{default: 0};
      acks.delete();
    end
    session = up;

    if (up) begin
      if (u_tb.hn_cl_req_credit[DRIVEN] === 1'b1) req_credits++;
      if (u_tb.hn_cl_rsp_credit[DRIVEN] === 1'b1) rsp_out_credits++;
      if (u_tb.hn_cl_snp_valid[DRIVEN] === 1'b1) begin
        snp_seen++;
        fail($sformatf("port %0d holds no line and gets a snoop of line 0x%0h", DRIVEN,
                       line_of(u_tb.hn_cl_snp[DRIVEN].addr)));
      end
      if (u_tb.hn_cl_rsp_valid[DRIVEN] === 1'b1) begin
        rsp_seen.push_back('{msg: u_tb.hn_cl_rsp[DRIVEN], cycle: longint'(cycle)});
        grants[1]++;
      end
      if (u_tb.hn_cl_dat_valid[DRIVEN] === 1'b1) begin
        int txn;
        txn = int'(u_tb.hn_cl_dat[DRIVEN].txn);
        beats[txn] = beats.exists(txn) ? beats[txn] + 1 : 1;
        if (beats[txn] == 2) acks.push_back(int'(u_tb.hn_cl_dat[DRIVEN].htag));
        grants[2]++;
      end

      // One credit per channel and cycle, and the COMP_ACKs owed
      if (grants[0] != 0) begin
        drive_snp_credit <= 1'b1;
        grants[0]--;
      end
      if (grants[1] != 0) begin
        drive_rsp_credit <= 1'b1;
        grants[1]--;
      end
      if (grants[2] != 0) begin
        drive_dat_credit <= 1'b1;
        grants[2]--;
      end
      if (acks.size() != 0 && rsp_out_credits != 0) begin
        drive_rsp_valid <= 1'b1;
        drive_rsp <= '{
            kind: RSPI_COMP_ACK,
            htag: htag_t'(acks.pop_front()),
            had_line: 1'b0,
            data: 1'b0,
            dirty: 1'b0,
            keep: 1'b0
        };
        rsp_out_credits--;
      end
    end
  end

  function automatic native_req_t request_of(int unsigned native_op, logic [TXN_W-1:0] txn,
                                             bit granted);
    return '{
        opcode: native_op_t'(native_op),
        addr: addr_t'({line_from(slice_idx_t'(SLICE), set_t'(FIRST_SET + FILL_LINES + 1),
                                 tag_t'(DRIVEN_TAG + txn)), 6'b0}),
        txn: txn_t'(txn),
        qos: qos_t'(0),
        granted: granted,
        size: 3'd6,
        amo: AMO_SWAP
    };
  endfunction

  task automatic send(native_req_t request, string what);
    longint limit;
    limit = longint'(cycle) + 200;
    while (!(session && req_credits != 0) && longint'(cycle) < limit) @(posedge u_tb.clk);
    if (!(session && req_credits != 0)) begin
      fail($sformatf("setup: %s: port %0d holds no REQ credit", what, DRIVEN));
      return;
    end
    req_credits--;
    drive_req_valid <= 1'b1;
    drive_req <= request;
    @(posedge u_tb.clk);
    drive_req_valid <= 1'b0;
  endtask

  // Answers of one txn from index from of rsp_seen, CREDITs left out
  function automatic string answers_of(int from, logic [TXN_W-1:0] txn, output int kinds[$]);
    string text;
    text = "";
    kinds.delete();
    for (int i = from; i < rsp_seen.size(); i++) begin
      if (rsp_seen[i].msg.kind != RSPO_CREDIT && rsp_seen[i].msg.txn == txn) begin
        kinds.push_back(int'(rsp_seen[i].msg.kind));
        text = {text, $sformatf(" %s in cycle %0d", rsp_seen[i].msg.kind.name(), rsp_seen[i].cycle)};
      end
    end
    return text.len() == 0 ? " none" : text;
  endfunction

  task automatic wait_kind(int from, rsp_out_e kind, logic [TXN_W-1:0] txn, longint timeout,
                           output int found);
    longint limit;
    limit = longint'(cycle) + timeout;
    found = -1;
    while (found < 0) begin
      for (int i = from; i < rsp_seen.size(); i++) begin
        if (rsp_seen[i].msg.kind == kind && (kind == RSPO_CREDIT || rsp_seen[i].msg.txn == txn)) begin
          found = i;
          break;
        end
      end
      if (found >= 0 || longint'(cycle) >= limit) break;
      @(posedge u_tb.clk);
    end
  endtask

  task automatic bring_link_up(longint timeout);
    longint limit;
    limit = longint'(cycle) + timeout;
    while (u_tb.hn_cl_link_req[DRIVEN] !== 1'b1 && longint'(cycle) < limit) @(posedge u_tb.clk);
    drive_ack <= 1'b1;
    while (!(session && req_credits == HOME_CREDITS) && longint'(cycle) < limit) @(posedge u_tb.clk);
    if (!session) fail($sformatf("setup: port %0d link not up within %0d cycles", DRIVEN, timeout));
  endtask

  task automatic set_coherence(bit enter, longint timeout);
    longint limit;
    limit = longint'(cycle) + timeout;
    drive_coh <= enter;
    do @(posedge u_tb.clk); while (u_tb.hn_cl_coh_ack[DRIVEN] !== enter && longint'(cycle) < limit);
    if (u_tb.hn_cl_coh_ack[DRIVEN] !== enter) begin
      fail($sformatf("setup: port %0d coherence acknowledge not %b within %0d cycles", DRIVEN,
                     enter, timeout));
    end
  endtask

  // RECORDS
  // The first error's record and the count; the interrupt is cleared with the record
  task automatic expect_record(string what, int unsigned kind, int unsigned opcode,
                               logic [TXN_W-1:0] txn, int unsigned count);
    logic [31:0] info;
    logic [31:0] message;
    logic [31:0] counted;
    logic [31:0] irq;
    logic [31:0] expected_message;
    bit          slverr;
    u_tb.apb_read(port_reg(DRIVEN, REG_PERR_INFO), info, slverr);
    u_tb.apb_read(port_reg(DRIVEN, REG_PERR_MSG), message, slverr);
    u_tb.apb_read(port_reg(DRIVEN, REG_PERR_COUNT), counted, slverr);
    u_tb.apb_read(REG_IRQ_STATUS, irq, slverr);
    expected_message = {17'b0, 3'(CHANNEL_REQ), 4'(opcode), 8'(txn)};
    $display("cycle %0d: %s: PERR_INFO 0x%08h PERR_MSG 0x%08h PERR_COUNT %0d", cycle, what, info,
             message, counted);
    if (info !== {24'b0, 4'(kind), 4'b0001} || message !== expected_message ||
        counted !== 32'(count) || irq[IRQ_PERR] !== 1'b1) begin
      fail($sformatf("%s: port %0d PERR_INFO 0x%08h PERR_MSG 0x%08h PERR_COUNT %0d IRQ_STATUS 0x%02h, expected 0x%08h, 0x%08h, %0d and the PERR interrupt",
                     what, DRIVEN, info, message, counted, irq, {24'b0, 4'(kind), 4'b0001},
                     expected_message, count));
    end
    u_tb.apb_write(port_reg(DRIVEN, REG_PERR_INFO), 32'h1, slverr);
    u_tb.apb_write(REG_IRQ_STATUS, 32'(1 << IRQ_PERR), slverr);
  endtask

  task automatic expect_no_record(string what);
    logic [31:0] info;
    logic [31:0] counted;
    bit          slverr;
    u_tb.apb_read(port_reg(DRIVEN, REG_PERR_INFO), info, slverr);
    u_tb.apb_read(port_reg(DRIVEN, REG_PERR_COUNT), counted, slverr);
    if (info[0] !== 1'b0 || counted !== 32'd0) begin
      fail($sformatf("%s: port %0d PERR_INFO 0x%08h PERR_COUNT %0d, expected no protocol error",
                     what, DRIVEN, info, counted));
      u_tb.apb_write(port_reg(DRIVEN, REG_PERR_INFO), 32'h1, slverr);
    end
  endtask

  // One request and its only answer
  task automatic one_answer(string what, native_req_t request, rsp_out_e expected);
    int first;
    int found;
    int kinds[$];
    string seen;
    first = rsp_seen.size();
    send(request, what);
    wait_kind(first, expected, request.txn, ANSWER_CYCLES, found);
    u_tb.wait_cycles(ANSWER_CYCLES);
    seen = answers_of(first, request.txn, kinds);
    $display("cycle %0d: %s: txn 0x%02h answered with%s", cycle, what, request.txn, seen);
    if (kinds.size() != 1 || kinds[0] != int'(expected)) begin
      fail($sformatf("%s: port %0d txn 0x%02h answered with%s, expected %s alone", what, DRIVEN,
                     request.txn, seen, expected.name()));
    end
  endtask

  // FILLERS
  task automatic fill_slice(int unsigned count, int unsigned qos, int unsigned latency);
    longint limit;
    bit     pending;
    cfg_mem_latency = latency;
    cfg_qos_percent = '{default: 0};
    cfg_qos_percent[qos] = 100;
    for (int i = 0; i < count; i++) directed[i % NUM_OTHERS].push_back('{op: D_READ_ONCE, index: i});
    limit = longint'(cycle) + 2000;
    do begin
      @(posedge u_tb.clk);
      pending = 1'b0;
      for (int p = 0; p < NUM_OTHERS; p++) if (directed[p].size() != 0) pending = 1'b1;
    end while (pending && longint'(cycle) < limit);
    if (pending) fail("setup: the fillers were not sent within 2000 cycles");
    u_tb.wait_cycles(40);
  endtask

  // Half the trackers are held back from class 0, so exactly that many class 0 requests are
  // taken while no reservation is held, and the one after them is retried
  task automatic check_admission(string what);
    int unsigned retries_before;
    int unsigned retries;
    retries_before = 0;
    for (int p = 0; p < NUM_OTHERS; p++) retries_before += stat_retries[p];
    fill_slice(HELD_BACK + 1, 0, ADMIT_LATENCY);
    u_tb.wait_cycles(100);
    retries = 0;
    for (int p = 0; p < NUM_OTHERS; p++) retries += stat_retries[p];
    retries -= retries_before;
    $display("cycle %0d: %s: %0d class 0 READ_ONCEs to idle slice %0d, %0d retried", cycle, what,
             HELD_BACK + 1, SLICE, retries);
    if (retries != 1) begin
      fail($sformatf("%s: %0d of %0d class 0 READ_ONCEs to idle slice %0d retried, expected exactly 1 with %0d of %0d trackers held back and no reservation held",
                     what, retries, HELD_BACK + 1, SLICE, HELD_BACK, NUM_TRK));
    end
    u_tb.quiesce(50, 20000);
  endtask

  // CASES
  // A silent EVICT on the credit grant of a retried READ_ONCE of the same type uses it up,
  // so the READ_ONCE's re-send finds none
  task automatic held_case();
    int first;
    int retry;
    int credit;
    int found;
    int kinds[$];
    string seen;
    logic [TXN_W-1:0] read_txn;
    logic [TXN_W-1:0] evict_txn;

    read_txn = 8'hD1;
    evict_txn = 8'hD2;
    fill_slice(FILL_LINES, 3, FILL_LATENCY);
    first = rsp_seen.size();
    send(request_of(native_of(K_READ_ONCE), read_txn, 1'b0), "held grant: READ_ONCE");
    wait_kind(first, RSPO_RETRY, read_txn, ANSWER_CYCLES, retry);
    if (retry < 0) begin
      fail($sformatf("setup: held grant: port %0d READ_ONCE txn 0x%02h not retried by the full slice %0d",
                     DRIVEN, read_txn, SLICE));
      u_tb.quiesce(50, 20000);
      return;
    end
    wait_kind(retry + 1, RSPO_CREDIT, 0, FILL_LATENCY + 4000, credit);
    if (credit < 0 || rsp_seen[credit].msg.slice != slice_idx_t'(SLICE) || rsp_seen[credit].msg.qos != 0) begin
      fail($sformatf("setup: held grant: port %0d got no CREDIT for slice %0d class 0", DRIVEN, SLICE));
      return;
    end
    cfg_mem_latency = SHORT_LATENCY;

    one_answer("held grant: silent EVICT on the READ_ONCE's credit grant",
               request_of(native_of(K_EVICT), evict_txn, 1'b1), RSPO_COMP);
    expect_no_record("held grant: silent EVICT on the READ_ONCE's credit grant");

    // The READ_ONCE's re-send is retried and recorded, and is served on its next grant
    first = rsp_seen.size();
    send(request_of(native_of(K_READ_ONCE), read_txn, 1'b1), "held grant: READ_ONCE re-send");
    wait_kind(first, RSPO_RETRY, read_txn, ANSWER_CYCLES, found);
    u_tb.wait_cycles(50);
    seen = answers_of(first, read_txn, kinds);
    $display("cycle %0d: held grant: READ_ONCE re-send txn 0x%02h answered with%s", cycle, read_txn, seen);
    if (found < 0 || beats.exists(int'(read_txn))) begin
      fail($sformatf("held grant: port %0d READ_ONCE re-send txn 0x%02h with its grant used up answered with%s and %0d data beats, expected RETRY",
                     DRIVEN, read_txn, seen, beats.exists(int'(read_txn)) ? beats[int'(read_txn)] : 0));
    end
    expect_record("held grant: READ_ONCE re-send", PERR_RESEND, OP_READ_ONCE, read_txn, 1);
    if (found < 0) return;

    wait_kind(found + 1, RSPO_CREDIT, 0, FILL_LATENCY + 4000, credit);
    if (credit < 0) begin
      fail($sformatf("held grant: port %0d got no CREDIT for its READ_ONCE retried again", DRIVEN));
      return;
    end
    send(request_of(native_of(K_READ_ONCE), read_txn, 1'b1), "held grant: READ_ONCE second re-send");
    u_tb.wait_cycles(ANSWER_CYCLES);
    seen = answers_of(credit + 1, read_txn, kinds);
    if (kinds.size() != 0 || !beats.exists(int'(read_txn)) || beats[int'(read_txn)] != 2) begin
      fail($sformatf("held grant: port %0d READ_ONCE txn 0x%02h on its new grant answered with%s and %0d data beats, expected the two beats of its data alone",
                     DRIVEN, read_txn, seen, beats.exists(int'(read_txn)) ? beats[int'(read_txn)] : 0));
    end
    expect_no_record("held grant: READ_ONCE served on its new grant");
    u_tb.quiesce(50, 20000);
  endtask

  initial if (selected) begin
    line_addr_t lines[$];
    bit         slverr;

    for (int i = 0; i < FILL_LINES; i++) begin
      lines.push_back(line_from(slice_idx_t'(SLICE), set_t'(FIRST_SET + i), tag_t'(i + 1)));
    end
    pool_build(lines);
    cfg_eager_first = 1'b0;
    cfg_issue_percent = 0;
    cfg_rx_delay_max = 0;
    cfg_want_link[DRIVEN] = 1'b0;
    cfg_want_coh[DRIVEN] = 1'b0;
    take_port();
    u_tb.set_timeout(INIT_CYCLES + 16 * NUM_SETS + 60000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);
    u_tb.apb_write(REG_QOS_RESERVE, QOS_RESERVE_VALUE, slverr);
    if (slverr) fail("setup: QOS_RESERVE write refused");
    bring_link_up(3000);
    u_tb.quiesce(20, 2000);
    u_tb.apb_write(REG_IRQ_STATUS, 32'h7F, slverr);

    // Outside the domain: an unmapped opcode, then EVICT of a silent port
    one_answer("unmapped opcode with granted set", request_of(UNMAPPED_OP, 8'hA1, 1'b1), RSPO_ERR);
    expect_record("unmapped opcode with granted set", PERR_OPCODE, UNMAPPED_OP, 8'hA1, 2);
    u_tb.set_policy(DRIVEN, CPORT_READ_NONALLOC[DRIVEN], 1'b1);
    one_answer("EVICT of a silent port outside the domain",
               request_of(native_of(K_EVICT), 8'hB1, 1'b0), RSPO_ERR);
    expect_record("EVICT of a silent port outside the domain", PERR_DOMAIN, native_of(K_EVICT), 8'hB1, 1);
    one_answer("EVICT of a silent port outside the domain with granted set",
               request_of(native_of(K_EVICT), 8'hB2, 1'b1), RSPO_ERR);
    expect_record("EVICT of a silent port outside the domain with granted set", PERR_DOMAIN,
                  native_of(K_EVICT), 8'hB2, 2);

    // In the domain: a silent EVICT with granted set and no credit grant
    set_coherence(1'b1, 2000);
    one_answer("silent EVICT with granted set", request_of(native_of(K_EVICT), 8'hC1, 1'b1), RSPO_COMP);
    expect_record("silent EVICT with granted set", PERR_RESEND, OP_EVICT, 8'hC1, 1);
    if (run_held != 0) held_case();
    set_coherence(1'b0, 10 * NUM_SETS + 2000);

    // No reservation was taken or given back twice
    u_tb.quiesce(50, 20000);
    check_admission("after the re-sends");
    if (snp_seen != 0) fail($sformatf("port %0d got %0d snoops", DRIVEN, snp_seen));
    u_tb.check_protocol_errors();
    u_tb.exit_all(40000);
    u_tb.quiesce(100, 20000);
    u_tb.check_final_memory();
    u_tb.finish_test("tb_top_resend_refused");
  end

endmodule
