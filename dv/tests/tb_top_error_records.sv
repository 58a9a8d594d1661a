// Protocol error records of AXI rule breaks in one cycle and of a granted request with no credit grant.
module tb_top_error_records;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam logic [15:0] REG_IRQ_STATUS = 16'h0010;
  localparam int unsigned REG_PERR_INFO = 16'h40;
  localparam int unsigned REG_PERR_MSG = 16'h44;
  localparam int unsigned REG_PERR_COUNT = 16'h48;
  localparam int unsigned PERR_RESEND = 7;
  localparam int unsigned PERR_AXI = 11;
  localparam int unsigned CHANNEL_REQ = 0;
  localparam int unsigned CHANNEL_AXI_READ = 5;
  localparam int unsigned IRQ_PERR = 2;
  localparam int unsigned ILLEGAL_SIZE = 6;
  // Offsets of the register read from the handshakes of a pair, around the one at which
  // the read's error is counted and the write's is not yet
  localparam int unsigned SCAN_OFFSETS = 12;

  localparam int unsigned READER_PORT = 0;  // a MESI port
  localparam int unsigned WRITER_PORT = NUM_CPORTS - 1;  // a MEI port

  // Runs when +test names this module; +error_case=NAME picks the case
  bit selected = test_selected("tb_top_error_records");
  string error_case = "";
  initial void'($value$plusargs("error_case=%s", error_case));

  function automatic logic [15:0] port_reg(int port, int unsigned offset);
    return 16'(16'h1000 + 16'h100 * port + offset);
  endfunction

  task automatic read_perr(int port, output logic [31:0] info, output logic [31:0] message,
                           output logic [31:0] count, output logic [31:0] irq);
    bit slverr;
    u_tb.apb_read(port_reg(port, REG_PERR_INFO), info, slverr);
    u_tb.apb_read(port_reg(port, REG_PERR_MSG), message, slverr);
    u_tb.apb_read(port_reg(port, REG_PERR_COUNT), count, slverr);
    u_tb.apb_read(REG_IRQ_STATUS, irq, slverr);
  endtask

  task automatic clear_perr(int port);
    bit slverr;
    u_tb.apb_write(port_reg(port, REG_PERR_INFO), 32'h1, slverr);
    u_tb.apb_write(REG_IRQ_STATUS, 32'(1 << IRQ_PERR), slverr);
  endtask

  // AXI HANDSHAKES
  // Bursts queued here start at the master model of their I/O port at the next falling
  // edge, all in one step, so that an AR and an AW can be presented in the same cycle
  io_burst_t start_queue [NUM_IOPORTS][$];

  typedef struct {
    int unsigned id;
    longint      cycle;
  } handshake_t;

  handshake_t ar_seen [NUM_IOPORTS][$];
  handshake_t aw_seen [NUM_IOPORTS][$];

  for (genvar i = 0; i < NUM_IOPORTS; i++) begin : g_io
    always @(negedge u_tb.clk) if (selected) begin
      while (start_queue[i].size() != 0) u_tb.g_io[i].u_io.start(start_queue[i].pop_front());
    end
  end

  always @(posedge u_tb.clk) if (selected) begin
    for (int i = 0; i < NUM_IOPORTS; i++) begin
      if (u_tb.io_hn_ar_valid[i] === 1'b1 && u_tb.hn_io_ar_ready[i] === 1'b1) begin
        ar_seen[i].push_back('{id: int'(u_tb.io_hn_ar[i].id), cycle: longint'(cycle)});
      end
      if (u_tb.io_hn_aw_valid[i] === 1'b1 && u_tb.hn_io_aw_ready[i] === 1'b1) begin
        aw_seen[i].push_back('{id: int'(u_tb.io_hn_aw[i].id), cycle: longint'(cycle)});
      end
    end
  end

  function automatic io_burst_t oversized(bit write, int unsigned id, int index);
    return '{
        write: write,
        id: id,
        addr: {pool_line[index], 6'h0},
        len: 0,
        size: ILLEGAL_SIZE,
        burst: IO_INCR,
        lock: 1'b0,
        qos: 0,
        strb_percent: 100
    };
  endfunction

  // Pairs of an oversized AR and AW, pair k handshaken k cycles after the first. Returns
  // the cycle of the first pair, or -1 when the handshakes did not come as planned.
  task automatic send_pairs(int ioport, int unsigned read_ids[$], int unsigned write_ids[$],
                            output longint first);
    longint limit;
    ar_seen[ioport].delete();
    aw_seen[ioport].delete();
    foreach (read_ids[k]) start_queue[ioport].push_back(oversized(1'b0, read_ids[k], 2 * k));
    foreach (write_ids[k]) start_queue[ioport].push_back(oversized(1'b1, write_ids[k], 2 * k + 1));
    @(negedge u_tb.clk);
    limit = longint'(cycle) + 100;
    while ((ar_seen[ioport].size() < read_ids.size() || aw_seen[ioport].size() < write_ids.size())
           && longint'(cycle) < limit) begin
      @(posedge u_tb.clk);
    end
    first = -1;
    if (ar_seen[ioport].size() != read_ids.size() || aw_seen[ioport].size() != write_ids.size()) begin
      fail($sformatf("setup: I/O port %0d took %0d of %0d ARs and %0d of %0d AWs", ioport,
                     ar_seen[ioport].size(), read_ids.size(), aw_seen[ioport].size(), write_ids.size()));
      return;
    end
    foreach (read_ids[k]) begin
      if (ar_seen[ioport][k].id != read_ids[k] || aw_seen[ioport][k].id != write_ids[k] ||
          ar_seen[ioport][k].cycle != ar_seen[ioport][0].cycle + k ||
          aw_seen[ioport][k].cycle != ar_seen[ioport][k].cycle) begin
        fail($sformatf("setup: I/O port %0d pair %0d: AR ID 0x%02h in cycle %0d, AW ID 0x%02h in cycle %0d, planned in cycle %0d",
                       ioport, k, ar_seen[ioport][k].id, ar_seen[ioport][k].cycle,
                       aw_seen[ioport][k].id, aw_seen[ioport][k].cycle, ar_seen[ioport][0].cycle + k));
        return;
      end
    end
    first = ar_seen[ioport][0].cycle;
  endtask

  task automatic expect_axi_record(int ioport, int unsigned read_id, int unsigned count,
                                   string what);
    logic [31:0] info;
    logic [31:0] message;
    logic [31:0] counted;
    logic [31:0] irq;
    read_perr(NUM_CPORTS + ioport, info, message, counted, irq);
    $display("cycle %0d: %s: I/O port %0d PERR_INFO 0x%08h PERR_MSG 0x%08h PERR_COUNT %0d IRQ_STATUS 0x%02h",
             cycle, what, ioport, info, message, counted, irq);
    if (info !== {24'b0, 4'(PERR_AXI), 4'b0001} || message !== {17'b0, 3'(CHANNEL_AXI_READ), 4'b0, 8'(read_id)} ||
        counted !== 32'(count) || irq[IRQ_PERR] !== 1'b1) begin
      fail($sformatf("%s: I/O port %0d PERR_INFO 0x%08h PERR_MSG 0x%08h PERR_COUNT %0d IRQ_STATUS 0x%02h, expected 0x%08h, 0x%08h, %0d and the PERR interrupt",
                     what, ioport, info, message, counted, irq, {24'b0, 4'(PERR_AXI), 4'b0001},
                     {17'b0, 3'(CHANNEL_AXI_READ), 4'b0, 8'(read_id)}, count));
    end
    clear_perr(NUM_CPORTS + ioport);
  endtask

  // PERR_COUNT read at one offset from the handshakes of one pair
  task automatic count_at(int ioport, int unsigned offset, output int offset_seen,
                          output logic [31:0] count);
    longint first;
    bit     slverr;
    start_queue[ioport].push_back(oversized(1'b0, 8'h3F, 0));
    start_queue[ioport].push_back(oversized(1'b1, 8'h52, 1));
    ar_seen[ioport].delete();
    aw_seen[ioport].delete();
    @(negedge u_tb.clk);
    // The master presents both at the next edge, and both are taken at the one after
    repeat (1 + offset) @(posedge u_tb.clk);
    u_tb.apb_read(port_reg(NUM_CPORTS + ioport, REG_PERR_COUNT), count, slverr);
    offset_seen = -1;
    if (ar_seen[ioport].size() == 1 && aw_seen[ioport].size() == 1 &&
        ar_seen[ioport][0].cycle == aw_seen[ioport][0].cycle) begin
      // The access phase was the cycle just ended, and the setup phase the one before it
      offset_seen = int'(longint'(cycle) - 1 - ar_seen[ioport][0].cycle);
    end
    u_tb.wait_io_idle(2000);
    clear_perr(NUM_CPORTS + ioport);
  endtask

  task automatic axi_case();
    longint      first;
    int          offset_seen;
    logic [31:0] count;
    int          counts [int];
    int          ones;
    int          last_zero;
    int          first_two;

    pool_random(64, 0);
    cfg_eager_first = 1'b0;
    cfg_issue_percent = 0;
    cfg_io_delay_max = 0;
    u_tb.set_timeout(INIT_CYCLES + 60000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);
    u_tb.quiesce(20, 2000);

    for (int ioport = 0; ioport < NUM_IOPORTS; ioport++) begin
      int unsigned read_ids[$];
      int unsigned write_ids[$];

      // One read and one write break the rules in the same cycle
      read_ids = '{8'h3F};
      write_ids = '{8'h52};
      send_pairs(ioport, read_ids, write_ids, first);
      u_tb.wait_io_idle(2000);
      u_tb.wait_cycles(8);
      expect_axi_record(ioport, 8'h3F, 2, $sformatf("AR 0x3F and AW 0x52 in cycle %0d", first));

      // Such a pair in two cycles in a row
      read_ids = '{8'h3F, 8'h40};
      write_ids = '{8'h52, 8'h53};
      send_pairs(ioport, read_ids, write_ids, first);
      u_tb.wait_io_idle(2000);
      u_tb.wait_cycles(8);
      expect_axi_record(ioport, 8'h3F, 4, $sformatf("pairs in cycles %0d and %0d", first, first + 1));
    end

    // The read's and the write's errors are counted in the same cycle: the count goes
    // from 0 to 2 between two neighbouring offsets of the read from the handshake
    for (int unsigned offset = 0; offset < SCAN_OFFSETS; offset++) begin
      count_at(0, offset, offset_seen, count);
      if (offset_seen < 0) begin
        fail($sformatf("setup: the pair of offset %0d was not handshaken in one cycle", offset));
      end else begin
        counts[offset_seen] = int'(count);
      end
    end
    ones = 0;
    last_zero = -1;
    first_two = -1;
    foreach (counts[offset]) begin
      if (counts[offset] == 1) ones++;
      if (counts[offset] == 0) last_zero = offset;
      if (counts[offset] == 2 && first_two < 0) first_two = offset;
    end
    begin
      string trace;
      trace = "";
      foreach (counts[offset]) trace = {trace, $sformatf(" %0d:%0d", offset, counts[offset])};
      $display("cycle %0d: PERR_COUNT by offset of the read from the handshakes:%s", cycle, trace);
    end
    if (last_zero < 0 || first_two < 0) begin
      fail("setup: the offsets read do not span the counts before and after the pair's errors");
    end else if (ones != 0 || first_two != last_zero + 1) begin
      fail($sformatf("the read and the write error of one cycle are counted %0d cycles apart, expected both in one cycle",
                     first_two - last_zero - 1));
    end

    u_tb.quiesce(50, 10000);
    u_tb.check_io_counters();
    u_tb.check_protocol_errors();
    for (int ioport = 0; ioport < NUM_IOPORTS; ioport++) u_tb.check_io_perr(ioport, 1'b0, 0, 0, 1'b0);
  endtask

  // GRANTED REQUEST WITH NO CREDIT GRANT
  // The next request that a port's cluster model sends goes out with granted set. The
  // model itself sent it as a new request and takes the RETRY as one.
  bit              arm_granted [NUM_CPORTS] = '{default: 1'b0};
  bit              forcing [NUM_CPORTS] = '{default: 1'b0};
  native_req_t     granted_req [NUM_CPORTS];
  longint          granted_cycle [NUM_CPORTS] = '{default: -1};
  native_rsp_msg_t answers [NUM_CPORTS][$];

  for (genvar p = 0; p < NUM_CPORTS; p++) begin : g_port
    always @(negedge u_tb.clk) if (selected) begin
      if (forcing[p]) begin
        release u_tb.g_cluster[p].u_cluster.cl_hn_req;
        forcing[p] = 1'b0;
      end else if (arm_granted[p] && u_tb.g_cluster[p].u_cluster.cl_hn_req_valid === 1'b1) begin
        granted_req[p] = u_tb.g_cluster[p].u_cluster.cl_hn_req;
        granted_req[p].granted = 1'b1;
        force u_tb.g_cluster[p].u_cluster.cl_hn_req = granted_req[p];
        forcing[p] = 1'b1;
        arm_granted[p] = 1'b0;
        granted_cycle[p] = longint'(cycle);
      end
    end
  end

  always @(posedge u_tb.clk) if (selected) begin
    for (int p = 0; p < NUM_CPORTS; p++) begin
      if (granted_cycle[p] >= 0 && u_tb.hn_cl_rsp_valid[p] === 1'b1 &&
          u_tb.hn_cl_rsp[p].txn == granted_req[p].txn && u_tb.hn_cl_rsp[p].kind != RSPO_CREDIT) begin
        answers[p].push_back(u_tb.hn_cl_rsp[p]);
      end
    end
  end

  // One request sent with granted set, and its record
  task automatic resend_one(int port, directed_t request, op_e canonical, string what);
    logic [31:0] info;
    logic [31:0] message;
    logic [31:0] count;
    logic [31:0] irq;
    longint      limit;
    int unsigned retries_before;

    retries_before = stat_retries[port];
    answers[port].delete();
    granted_cycle[port] = -1;
    arm_granted[port] = 1'b1;
    directed[port].push_back(request);
    limit = longint'(cycle) + 2000;
    while (arm_granted[port] && longint'(cycle) < limit) @(posedge u_tb.clk);
    if (arm_granted[port]) begin
      arm_granted[port] = 1'b0;
      fail($sformatf("setup: port %0d sent no request", port));
      return;
    end
    u_tb.wait_port_idle(port, 20, 10000);
    $display("cycle %0d: %s: port %0d txn 0x%02h native opcode %0d sent with granted set in cycle %0d, answers %0d, retries %0d",
             cycle, what, port, granted_req[port].txn, granted_req[port].opcode, granted_cycle[port],
             answers[port].size(), stat_retries[port] - retries_before);
    if (answers[port].size() == 0 || answers[port][0].kind != RSPO_RETRY) begin
      fail($sformatf("%s: port %0d txn 0x%02h answered first with kind %0d, expected RETRY", what,
                     port, granted_req[port].txn,
                     answers[port].size() != 0 ? int'(answers[port][0].kind) : -1));
    end

    read_perr(port, info, message, count, irq);
    $display("cycle %0d: %s: port %0d PERR_INFO 0x%08h PERR_MSG 0x%08h PERR_COUNT %0d IRQ_STATUS 0x%02h",
             cycle, what, port, info, message, count, irq);
    if (info !== {24'b0, 4'(PERR_RESEND), 4'b0001} ||
        message !== {17'b0, 3'(CHANNEL_REQ), 4'(canonical), 8'(granted_req[port].txn)} ||
        count !== 32'd1 || irq[IRQ_PERR] !== 1'b1) begin
      fail($sformatf("%s: port %0d PERR_INFO 0x%08h PERR_MSG 0x%08h PERR_COUNT %0d IRQ_STATUS 0x%02h, expected 0x%08h, 0x%08h, 1 and the PERR interrupt",
                     what, port, info, message, count, irq, {24'b0, 4'(PERR_RESEND), 4'b0001},
                     {17'b0, 3'(CHANNEL_REQ), 4'(canonical), 8'(granted_req[port].txn)}));
    end
    clear_perr(port);
  endtask

  task automatic resend_case();
    int   dirty_line;
    bit   slverr;

    pool_random(64, 0);
    cfg_eager_first = 1'b0;
    cfg_issue_percent = 0;
    u_tb.set_timeout(INIT_CYCLES + 40000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);
    u_tb.quiesce(20, 2000);
    u_tb.apb_write(REG_IRQ_STATUS, 32'h7F, slverr);

    // A few reads first, so that the request's txn is not zero
    for (int i = 0; i < 3; i++) directed[READER_PORT].push_back('{op: D_READ_ONCE, index: 10 + i});
    u_tb.wait_port_idle(READER_PORT, 20, 5000);
    resend_one(READER_PORT, '{op: D_READ_SHARED, index: 20}, OP_READ_SHARED, "READ_SHARED");

    // A write-back, whose native opcode differs from its canonical one on a MEI port, so
    // that OPCODE shows the canonical request
    dirty_line = 30;
    directed[WRITER_PORT].push_back('{op: D_READ_UNIQUE, index: dirty_line});
    directed[WRITER_PORT].push_back('{op: D_STORE, index: dirty_line});
    u_tb.wait_port_idle(WRITER_PORT, 20, 5000);
    if (line_state[WRITER_PORT][dirty_line] != LS_M) begin
      fail($sformatf("setup: port %0d holds line 0x%0h in %s", WRITER_PORT, pool_line[dirty_line],
                     line_state[WRITER_PORT][dirty_line].name()));
    end
    resend_one(WRITER_PORT, '{op: D_WRITE_BACK, index: dirty_line}, OP_WRITE_BACK, "write-back");

    u_tb.quiesce(50, 10000);
    u_tb.check_filter(8);
    u_tb.check_protocol_errors();
    u_tb.exit_all(40000);
    u_tb.quiesce(100, 20000);
    u_tb.check_final_memory();
  endtask

  initial if (selected) begin
    case (error_case)
      "axi": axi_case();
      "resend": resend_case();
      default: fail($sformatf("+error_case=%s names no case", error_case));
    endcase
    u_tb.finish_test("tb_top_error_records");
  end

endmodule
