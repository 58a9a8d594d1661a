// A refused re-send on a credit grant, answered with ERR while its slice is kept busy, and the link dropped after the answer.
module tb_top_giveback_link;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam logic [15:0] REG_QOS_AGING = 16'h0024;
  localparam int unsigned REG_REQ_MAP0 = 16'h20;
  localparam int unsigned PERR_OPCODE = 1;
  localparam int unsigned CHANNEL_REQ = 0;
  localparam int unsigned IRQ_PERR = 2;

  // The port that the test drives, outside the domain, and the cluster models beside it
  localparam int unsigned DRIVEN = NUM_CPORTS - 1;
  localparam int unsigned NUM_OTHERS = NUM_CPORTS - 1;
  localparam int unsigned SLICE = 1;
  localparam int unsigned READ_ONCE_OP = 2;  // RD_ONCE and RD_NC of the reset tables
  localparam int unsigned READ_ONCE_VALID_BIT = 8 * READ_ONCE_OP + 4;  // in REQ_MAP0
  localparam int unsigned RSP_DEPTH = 4;

  // Class 3 holds back half the trackers, so class 0 is retried once half are busy
  localparam int unsigned HELD_BACK = NUM_TRK / 2;
  // Requests that wait two cycles at the slice input turn urgent and go ahead of granted
  // re-sends, which keeps the slice's port slot from the give-back
  localparam int unsigned AGING_LIMIT = 1;

  // Lines of the slice: a hot set first, then one line per set for the fillers
  localparam int unsigned HOT_LINES = 8;
  localparam int unsigned HOT_SET = 3;
  localparam int unsigned FILL_LINES = HELD_BACK + 4;
  localparam int unsigned FILL_LATENCY = 600;
  localparam int unsigned HOT_LATENCY = 12;
  localparam int unsigned ADMIT_LATENCY = 400;  // well past the last admission
  localparam int unsigned HOT_CYCLES_AFTER = 60;  // after the answer, ahead of the quiet point
  localparam int unsigned LEAD_MIN = 2;  // cycles from the hot burst to the re-send
  localparam int unsigned LEAD_MAX = 10;
  localparam int unsigned DRIVEN_LINE_TAG = 'h155;  // a line that no cluster model uses

  // Runs when +test names this module; +giveback_first=N and +giveback_last=N bound the
  // offsets of the fall from the answer
  bit selected = test_selected("tb_top_giveback_link");
  int unsigned offset_first = 1;
  int unsigned offset_last = 8;

  initial begin
    void'($value$plusargs("giveback_first=%d", offset_first));
    void'($value$plusargs("giveback_last=%d", offset_last));
  end

  // PORT DRIVEN BY THE TEST
  // The test drives the acknowledge, the requests and the RSP credits
  ihn_tb_driven_port #(
      .SLICE(SLICE),
      .FILL_FIRST(HOT_LINES),
      .ADMIT_LATENCY(ADMIT_LATENCY),
      .RSP_DEPTH(RSP_DEPTH)
  ) u_port (
      .enable(selected)
  );

  bit          ack_wanted = 1'b0;  // the acknowledge follows at the next edge
  int unsigned late_messages = 0;

  // Fall of the acknowledge at a given offset from the ERR of the re-send
  bit          arm_fall = 1'b0;
  int unsigned fall_offset = 0;
  logic [TXN_W-1:0] resend_txn = '0;
  longint      err_cycle = -1;
  longint      fall_cycle = -1;  // first low cycle of the acknowledge
  longint      relink_cycle = -1;

  always @(posedge u_tb.clk) if (selected) begin
    longint now;
    bit     up;
    now = longint'(cycle);
    up = (u_port.drive_ack === 1'b1 && u_tb.hn_cl_link_req[DRIVEN] === 1'b1);

    // A message in the first low cycle still belongs to the link
    if (!up && fall_cycle >= 0 && now > fall_cycle &&
        (u_tb.hn_cl_rsp_valid[DRIVEN] === 1'b1 || u_tb.hn_cl_dat_valid[DRIVEN] === 1'b1 ||
         u_tb.hn_cl_snp_valid[DRIVEN] === 1'b1)) begin
      late_messages++;
      fail($sformatf("offset %0d: port %0d gets a message in cycle %0d while its link is down (acknowledge low from cycle %0d)",
                     fall_offset, DRIVEN, now, fall_cycle));
    end

    // Acknowledge low from cycle err_cycle + fall_offset
    if (arm_fall && err_cycle < 0 && u_tb.hn_cl_rsp_valid[DRIVEN] === 1'b1 &&
        u_tb.hn_cl_rsp[DRIVEN].kind == RSPO_ERR && u_tb.hn_cl_rsp[DRIVEN].txn == resend_txn) begin
      err_cycle = now;
    end
    if (arm_fall && err_cycle >= 0 && now == err_cycle + longint'(fall_offset) - 1) begin
      ack_wanted = 1'b0;
      fall_cycle = now + 1;
      arm_fall = 1'b0;
    end
    u_port.drive_ack <= ack_wanted;
  end

  function automatic native_req_t read_once(logic [TXN_W-1:0] txn, bit granted);
    return u_port.line_request(READ_ONCE_OP,
                               line_from(slice_idx_t'(SLICE), set_t'(HOT_SET + FILL_LINES + 1),
                                         tag_t'(DRIVEN_LINE_TAG)), txn, granted);
  endfunction

  task automatic bring_link_up(longint timeout, string what);
    longint limit;
    limit = longint'(cycle) + timeout;
    while (u_tb.hn_cl_link_req[DRIVEN] !== 1'b1 && longint'(cycle) < limit) @(posedge u_tb.clk);
    if (u_tb.hn_cl_link_req[DRIVEN] !== 1'b1) begin
      fail($sformatf("%s: port %0d link request not high within %0d cycles", what, DRIVEN, timeout));
      return;
    end
    ack_wanted = 1'b1;
    u_port.wait_session(limit);
    if (!u_port.session) begin
      fail($sformatf("%s: port %0d link not up within %0d cycles", what, DRIVEN, timeout));
    end
  endtask

  // GIVE-BACK AT THE SLICE INPUT
  // Shown only, since the ports show no give-back: the cycle in which the slice takes it,
  // and the cycles after the re-send in which a port request waits at the slice input
  localparam int unsigned BUSY_WINDOW = 12;

  bit          watch_slice = 1'b0;
  longint      resend_cycle = -1;
  longint      giveback_cycle = -1;
  int unsigned blocked_cycles = 0;

  always @(posedge u_tb.clk) if (selected && watch_slice) begin
    if (giveback_cycle < 0 && u_tb.u_dut.g_slice[SLICE].u_slice.xbar_slc_req_valid[DRIVEN] === 1'b1 &&
        u_tb.u_dut.g_slice[SLICE].u_slice.slc_xbar_req_ready[DRIVEN] === 1'b1 &&
        u_tb.u_dut.g_slice[SLICE].u_slice.xbar_slc_req[DRIVEN].give_back === 1'b1) begin
      giveback_cycle = longint'(cycle);
    end
    if (resend_cycle >= 0 && longint'(cycle) > resend_cycle &&
        longint'(cycle) <= resend_cycle + BUSY_WINDOW) begin
      bit blocked;
      blocked = 1'b0;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (u_tb.u_dut.g_slice[SLICE].u_slice.xbar_slc_req_valid[p] === 1'b1 &&
            u_tb.u_dut.g_slice[SLICE].u_slice.slc_xbar_req_ready[p] !== 1'b1) blocked = 1'b1;
      end
      if (blocked) blocked_cycles++;
    end
  end

  // HOT TRAFFIC
  // Every other port reads each line of the hot set, each starting at a line of its own,
  // so that the reads meet on lines and on the set
  task automatic start_hot_burst();
    cfg_mem_latency = HOT_LATENCY;
    cfg_qos_percent = '{0, 0, 0, 100};
    for (int p = 0; p < NUM_OTHERS; p++) begin
      for (int i = 0; i < HOT_LINES; i++) begin
        directed[p].push_back('{op: D_READ_ONCE, index: (p + i) % HOT_LINES});
      end
    end
  endtask

  // ONE ROUND
  typedef struct {
    int unsigned offset;
    longint      err_cycle;
    longint      fall_cycle;
    longint      giveback_cycle;
    bit          failed;
  } round_t;

  round_t rounds [$];

  task automatic run_round(int unsigned offset, logic [31:0] map_reset);
    logic [TXN_W-1:0] txn;
    int          first;
    int          retry;
    int          credit;
    int          answer;
    int unsigned lead;
    int unsigned errors_before;
    logic [31:0] info;
    logic [31:0] message;
    logic [31:0] count;
    logic [31:0] irq;
    logic [31:0] expected_message;
    string       what;

    errors_before = errors;
    what = $sformatf("offset %0d", offset);
    txn = TXN_W'(8'h40 + offset);
    u_port.rsp_seen.delete();
    u_port.dat_seen = 0;
    u_port.snp_seen = 0;
    err_cycle = -1;
    fall_cycle = -1;
    resend_cycle = -1;
    giveback_cycle = -1;
    blocked_cycles = 0;

    // A class 0 READ_ONCE retried by the full slice
    u_port.fill_slice(FILL_LINES, 3, FILL_LATENCY);
    first = u_port.rsp_seen.size();
    u_port.send(read_once(txn, 1'b0), what);
    u_port.wait_rsp(first, RSPO_RETRY, int'(txn), 400, retry);
    if (retry < 0 || u_port.rsp_seen[retry].msg.slice != slice_idx_t'(SLICE) ||
        u_port.rsp_seen[retry].msg.qos != 0) begin
      fail($sformatf("setup: %s: port %0d READ_ONCE txn 0x%02h to slice %0d not retried for slice %0d class 0 (%0d answers)",
                     what, DRIVEN, txn, SLICE, SLICE, u_port.rsp_seen.size() - first));
      return;
    end

    // Software unmaps the opcode
    u_tb.write_table(DRIVEN, REG_REQ_MAP0, map_reset & ~(32'h1 << READ_ONCE_VALID_BIT));
    u_port.wait_rsp(retry + 1, RSPO_CREDIT, 0, FILL_LATENCY + 4000, credit);
    if (credit < 0 || u_port.rsp_seen[credit].msg.slice != slice_idx_t'(SLICE) ||
        u_port.rsp_seen[credit].msg.qos != 0) begin
      fail($sformatf("setup: %s: port %0d got no CREDIT for slice %0d class 0", what, DRIVEN, SLICE));
      u_tb.quiesce(50, 20000);
      return;
    end

    // The other ports keep the slice busy. The re-send is refused by the adapter, and
    // the acknowledge falls after the ERR
    lead = $urandom_range(LEAD_MAX, LEAD_MIN);
    start_hot_burst();
    u_tb.wait_cycles(lead);
    resend_txn = txn;
    fall_offset = offset;
    arm_fall = 1'b1;
    watch_slice = 1'b1;
    u_port.send(read_once(txn, 1'b1), what);
    resend_cycle = longint'(cycle);
    u_port.wait_rsp(credit + 1, RSPO_ERR, int'(txn), 400, answer);
    u_tb.wait_cycles(offset + 2);
    if (answer < 0 || fall_cycle < 0) begin
      fail($sformatf("%s: port %0d re-send txn 0x%02h on its credit grant got no ERR (%0d answers after the CREDIT, the first of kind %0d)",
                     what, DRIVEN, txn, u_port.rsp_seen.size() - credit - 1,
                     u_port.rsp_seen.size() > credit + 1 ? int'(u_port.rsp_seen[credit+1].msg.kind)
                                                         : -1));
      arm_fall = 1'b0;
      ack_wanted = 1'b0;
      fall_cycle = longint'(cycle) + 1;
    end
    u_tb.wait_cycles(HOT_CYCLES_AFTER);
    watch_slice = 1'b0;
    u_tb.quiesce(50, 20000);

    // The link comes back on its own schedule
    bring_link_up(20000, what);
    relink_cycle = longint'(cycle);
    u_tb.wait_cycles(20);

    // Only RETRY and ERR for the txn, and no data
    for (int i = first; i < u_port.rsp_seen.size(); i++) begin
      if (u_port.rsp_seen[i].msg.kind != RSPO_CREDIT && i != retry && i != answer) begin
        fail($sformatf("%s: port %0d gets response kind %0d txn 0x%02h in cycle %0d, expected only RETRY, CREDIT and ERR",
                       what, DRIVEN, u_port.rsp_seen[i].msg.kind, u_port.rsp_seen[i].msg.txn,
                       u_port.rsp_seen[i].cycle));
      end
    end
    if (u_port.dat_seen != 0 || u_port.snp_seen != 0) begin
      fail($sformatf("%s: port %0d gets %0d data beats and %0d snoops", what, DRIVEN,
                     u_port.dat_seen, u_port.snp_seen));
    end

    // One OPCODE error and no LINK error
    u_port.read_perr(info, message, count, irq);
    expected_message = {17'b0, 3'(CHANNEL_REQ), 4'(READ_ONCE_OP), 8'(txn)};
    $display("cycle %0d: %s: hot burst %0d cycles ahead of the re-send in cycle %0d, ERR in %0d, acknowledge low from %0d, give-back at slice %0d %s, %0d of the %0d cycles after the re-send with a port request waiting at the slice, link up again by %0d: PERR_INFO 0x%08h PERR_MSG 0x%08h PERR_COUNT %0d",
             cycle, what, lead, resend_cycle, err_cycle, fall_cycle, SLICE,
             giveback_cycle < 0 ? "not seen" : $sformatf("taken in cycle %0d", giveback_cycle),
             blocked_cycles, BUSY_WINDOW, relink_cycle, info, message, count);
    if (info !== {24'b0, 4'(PERR_OPCODE), 4'b0001} || message !== expected_message ||
        count !== 32'd1 || irq[IRQ_PERR] !== 1'b1) begin
      fail($sformatf("%s: port %0d PERR_INFO 0x%08h PERR_MSG 0x%08h PERR_COUNT %0d IRQ_STATUS 0x%02h, expected 0x%08h, 0x%08h, 1 and the PERR interrupt",
                     what, DRIVEN, info, message, count, irq, {24'b0, 4'(PERR_OPCODE), 4'b0001},
                     expected_message));
    end
    u_port.clear_perr(32'h7F);
    u_tb.write_table(DRIVEN, REG_REQ_MAP0, map_reset);

    // The reservation is back, by the give-back or by the loss
    u_port.check_admission(what);
    rounds.push_back('{
        offset: offset,
        err_cycle: err_cycle,
        fall_cycle: fall_cycle,
        giveback_cycle: giveback_cycle,
        failed: errors != errors_before
    });
  endtask

  initial if (selected) begin
    line_addr_t  lines[$];
    logic [31:0] map_reset;
    bit          slverr;
    string       summary;

    for (int i = 0; i < HOT_LINES; i++) begin
      lines.push_back(line_from(slice_idx_t'(SLICE), set_t'(HOT_SET), tag_t'(i + 1)));
    end
    for (int i = 0; i < FILL_LINES; i++) begin
      lines.push_back(line_from(slice_idx_t'(SLICE), set_t'(HOT_SET + 1 + i), tag_t'(i + 1)));
    end
    pool_build(lines);
    u_port.start_home(INIT_CYCLES + 80000 + 12000 * (offset_last - offset_first + 1));
    u_tb.apb_write(REG_QOS_AGING, 32'(AGING_LIMIT), slverr);
    u_tb.apb_read(u_port.port_reg(REG_REQ_MAP0), map_reset, slverr);
    bring_link_up(3000, "first link");
    u_tb.quiesce(20, 2000);
    u_port.clear_perr(32'h7F);

    for (int unsigned offset = offset_first; offset <= offset_last; offset++) begin
      run_round(offset, map_reset);
    end
    summary = "";
    foreach (rounds[i]) begin
      string taken;
      if (rounds[i].giveback_cycle < 0) taken = "none";
      else if (rounds[i].giveback_cycle < rounds[i].fall_cycle) taken = "before";
      else taken = "after";
      summary = {summary, $sformatf(" %0d:%s", rounds[i].offset, taken)};
    end
    $display("cycle %0d: give-back taken at the slice against the fall, by offset:%s", cycle, summary);
    u_tb.check_protocol_errors();
    u_tb.exit_all(40000);
    u_tb.quiesce(100, 20000);
    u_tb.check_final_memory();
    u_tb.finish_test("tb_top_giveback_link");
  end

endmodule
