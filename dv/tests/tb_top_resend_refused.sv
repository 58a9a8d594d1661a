// Re-sends with granted set that the home answers without a slice: their answers, records and the reservations they leave.
module tb_top_resend_refused;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam logic [15:0] REG_IRQ_STATUS = 16'h0010;
  localparam int unsigned PERR_OPCODE = 1;
  localparam int unsigned PERR_DOMAIN = 2;
  localparam int unsigned PERR_RESEND = 7;
  localparam int unsigned CHANNEL_REQ = 0;
  localparam int unsigned IRQ_PERR = 2;
  localparam logic [31:0] IRQ_CLEAR = 32'(1 << IRQ_PERR);  // the PERR interrupt alone

  // A MEI port driven by the test, and the cluster models beside it
  localparam int unsigned DRIVEN = NUM_CPORTS - 1;
  localparam int unsigned SLICE = 1;
  localparam int unsigned UNMAPPED_OP = 13;
  localparam int unsigned SNP_DEPTH = 2;
  localparam int unsigned RSP_DEPTH = 4;
  localparam int unsigned DAT_DEPTH = 4;
  localparam int unsigned ANSWER_CYCLES = 300;  // an idle home answers long before this

  // Class 3 holds back half the trackers, so class 0 is retried once half are busy
  localparam int unsigned HELD_BACK = NUM_TRK / 2;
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

  function automatic int unsigned native_of(kind_e kind);
    case (kind)
      K_READ_ONCE: return CPORT_IS_MEI[DRIVEN] ? MEI_RD_NC : MESI_RD_ONCE;
      K_EVICT: return CPORT_IS_MEI[DRIVEN] ? MEI_EVICT : MESI_EVICT;
      default: return UNMAPPED_OP;
    endcase
  endfunction

  // PORT DRIVEN BY THE TEST
  // The test drives the link and coherence levels, requests, COMP_ACKs and credits
  ihn_tb_driven_port #(
      .SLICE(SLICE),
      .ADMIT_LATENCY(ADMIT_LATENCY),
      .SNP_DEPTH(SNP_DEPTH),
      .RSP_DEPTH(RSP_DEPTH),
      .DAT_DEPTH(DAT_DEPTH)
  ) u_port (
      .enable(selected)
  );

  // The port holds no line
  always @(posedge u_tb.clk) if (selected) begin
    if (u_port.drive_ack === 1'b1 && u_tb.hn_cl_link_req[DRIVEN] === 1'b1 &&
        u_tb.hn_cl_snp_valid[DRIVEN] === 1'b1) begin
      fail($sformatf("port %0d holds no line and gets a snoop of line 0x%0h", DRIVEN,
                     line_of(u_tb.hn_cl_snp[DRIVEN].addr)));
    end
  end

  function automatic native_req_t request_of(int unsigned native_op, logic [TXN_W-1:0] txn,
                                             bit granted);
    return u_port.line_request(native_op,
                               line_from(slice_idx_t'(SLICE), set_t'(FIRST_SET + FILL_LINES + 1),
                                         tag_t'(DRIVEN_TAG + txn)), txn, granted);
  endfunction

  // Answers of one txn from index from of rsp_seen, CREDITs left out
  function automatic string answers_of(int from, logic [TXN_W-1:0] txn, output int kinds[$]);
    string text;
    text = "";
    kinds.delete();
    for (int i = from; i < u_port.rsp_seen.size(); i++) begin
      if (u_port.rsp_seen[i].msg.kind != RSPO_CREDIT && u_port.rsp_seen[i].msg.txn == txn) begin
        kinds.push_back(int'(u_port.rsp_seen[i].msg.kind));
        text = {text, $sformatf(" %s in cycle %0d", u_port.rsp_seen[i].msg.kind.name(),
                                u_port.rsp_seen[i].cycle)};
      end
    end
    return text.len() == 0 ? " none" : text;
  endfunction

  // One request and its only answer
  task automatic one_answer(string what, native_req_t request, rsp_out_e expected);
    int first;
    int found;
    int kinds[$];
    string seen;
    first = u_port.rsp_seen.size();
    u_port.send(request, what);
    u_port.wait_rsp(first, expected, request.txn, ANSWER_CYCLES, found);
    u_tb.wait_cycles(ANSWER_CYCLES);
    seen = answers_of(first, request.txn, kinds);
    $display("cycle %0d: %s: txn 0x%02h answered with%s", cycle, what, request.txn, seen);
    if (kinds.size() != 1 || kinds[0] != int'(expected)) begin
      fail($sformatf("%s: port %0d txn 0x%02h answered with%s, expected %s alone", what, DRIVEN,
                     request.txn, seen, expected.name()));
    end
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
    u_port.fill_slice(FILL_LINES, 3, FILL_LATENCY);
    first = u_port.rsp_seen.size();
    u_port.send(request_of(native_of(K_READ_ONCE), read_txn, 1'b0), "held grant: READ_ONCE");
    u_port.wait_rsp(first, RSPO_RETRY, read_txn, ANSWER_CYCLES, retry);
    if (retry < 0) begin
      fail($sformatf("setup: held grant: port %0d READ_ONCE txn 0x%02h not retried by the full slice %0d",
                     DRIVEN, read_txn, SLICE));
      u_tb.quiesce(50, 20000);
      return;
    end
    u_port.wait_rsp(retry + 1, RSPO_CREDIT, 0, FILL_LATENCY + 4000, credit);
    if (credit < 0 || u_port.rsp_seen[credit].msg.slice != slice_idx_t'(SLICE) ||
        u_port.rsp_seen[credit].msg.qos != 0) begin
      fail($sformatf("setup: held grant: port %0d got no CREDIT for slice %0d class 0", DRIVEN, SLICE));
      return;
    end
    cfg_mem_latency = SHORT_LATENCY;

    one_answer("held grant: silent EVICT on the READ_ONCE's credit grant",
               request_of(native_of(K_EVICT), evict_txn, 1'b1), RSPO_COMP);
    u_port.expect_no_record("held grant: silent EVICT on the READ_ONCE's credit grant", 1'b1);

    // The READ_ONCE's re-send is retried and recorded, and is served on its next grant
    first = u_port.rsp_seen.size();
    u_port.send(request_of(native_of(K_READ_ONCE), read_txn, 1'b1),
                "held grant: READ_ONCE re-send");
    u_port.wait_rsp(first, RSPO_RETRY, read_txn, ANSWER_CYCLES, found);
    u_tb.wait_cycles(50);
    seen = answers_of(first, read_txn, kinds);
    $display("cycle %0d: held grant: READ_ONCE re-send txn 0x%02h answered with%s", cycle, read_txn, seen);
    if (found < 0 || u_port.beats.exists(int'(read_txn))) begin
      fail($sformatf("held grant: port %0d READ_ONCE re-send txn 0x%02h with its grant used up answered with%s and %0d data beats, expected RETRY",
                     DRIVEN, read_txn, seen,
                     u_port.beats.exists(int'(read_txn)) ? u_port.beats[int'(read_txn)] : 0));
    end
    u_port.expect_record("held grant: READ_ONCE re-send", PERR_RESEND, OP_READ_ONCE, read_txn, 1,
                         CHANNEL_REQ, IRQ_CLEAR);
    if (found < 0) return;

    u_port.wait_rsp(found + 1, RSPO_CREDIT, 0, FILL_LATENCY + 4000, credit);
    if (credit < 0) begin
      fail($sformatf("held grant: port %0d got no CREDIT for its READ_ONCE retried again", DRIVEN));
      return;
    end
    u_port.send(request_of(native_of(K_READ_ONCE), read_txn, 1'b1),
                "held grant: READ_ONCE second re-send");
    u_tb.wait_cycles(ANSWER_CYCLES);
    seen = answers_of(credit + 1, read_txn, kinds);
    if (kinds.size() != 0 || !u_port.beats.exists(int'(read_txn)) ||
        u_port.beats[int'(read_txn)] != 2) begin
      fail($sformatf("held grant: port %0d READ_ONCE txn 0x%02h on its new grant answered with%s and %0d data beats, expected the two beats of its data alone",
                     DRIVEN, read_txn, seen,
                     u_port.beats.exists(int'(read_txn)) ? u_port.beats[int'(read_txn)] : 0));
    end
    u_port.expect_no_record("held grant: READ_ONCE served on its new grant", 1'b1);
    u_tb.quiesce(50, 20000);
  endtask

  initial if (selected) begin
    line_addr_t lines[$];
    bit         slverr;

    for (int i = 0; i < FILL_LINES; i++) begin
      lines.push_back(line_from(slice_idx_t'(SLICE), set_t'(FIRST_SET + i), tag_t'(i + 1)));
    end
    pool_build(lines);
    u_port.start_home(INIT_CYCLES + 16 * NUM_SETS + 60000);
    u_port.bring_link_up(3000);
    u_tb.quiesce(20, 2000);
    u_tb.apb_write(REG_IRQ_STATUS, 32'h7F, slverr);

    // Outside the domain: an unmapped opcode, then EVICT of a silent port
    one_answer("unmapped opcode with granted set", request_of(UNMAPPED_OP, 8'hA1, 1'b1), RSPO_ERR);
    u_port.expect_record("unmapped opcode with granted set", PERR_OPCODE, UNMAPPED_OP, 8'hA1, 2,
                         CHANNEL_REQ, IRQ_CLEAR);
    u_tb.set_policy(DRIVEN, CPORT_READ_NONALLOC[DRIVEN], 1'b1);
    one_answer("EVICT of a silent port outside the domain",
               request_of(native_of(K_EVICT), 8'hB1, 1'b0), RSPO_ERR);
    u_port.expect_record("EVICT of a silent port outside the domain", PERR_DOMAIN,
                         native_of(K_EVICT), 8'hB1, 1, CHANNEL_REQ, IRQ_CLEAR);
    one_answer("EVICT of a silent port outside the domain with granted set",
               request_of(native_of(K_EVICT), 8'hB2, 1'b1), RSPO_ERR);
    u_port.expect_record("EVICT of a silent port outside the domain with granted set", PERR_DOMAIN,
                         native_of(K_EVICT), 8'hB2, 2, CHANNEL_REQ, IRQ_CLEAR);

    // In the domain: a silent EVICT with granted set and no credit grant
    u_port.set_coherence(1'b1, 2000);
    one_answer("silent EVICT with granted set", request_of(native_of(K_EVICT), 8'hC1, 1'b1), RSPO_COMP);
    u_port.expect_record("silent EVICT with granted set", PERR_RESEND, OP_EVICT, 8'hC1, 1,
                         CHANNEL_REQ, IRQ_CLEAR);
    if (run_held != 0) held_case();
    u_port.set_coherence(1'b0, 10 * NUM_SETS + 2000);

    // No reservation was taken or given back twice
    u_tb.quiesce(50, 20000);
    u_port.check_admission("after the re-sends");
    if (u_port.snp_seen != 0) fail($sformatf("port %0d got %0d snoops", DRIVEN, u_port.snp_seen));
    u_tb.check_protocol_errors();
    u_tb.exit_all(40000);
    u_tb.quiesce(100, 20000);
    u_tb.check_final_memory();
    u_tb.finish_test("tb_top_resend_refused");
  end

endmodule
