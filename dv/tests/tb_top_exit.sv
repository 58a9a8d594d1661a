// Coherence exit: the sweep clears presence, exit errors of ports that leave lines behind, and the exit time.
module tb_top_exit;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam int unsigned REG_IRQ_STATUS = 16'h0010;
  localparam int unsigned REG_EXERR_INFO = 16'h50;
  localparam int unsigned IRQ_EXERR = 4;
  // The exit request reaches the home one cycle after it falls at the port, and the cluster
  // sees the acknowledge fall one cycle after the home drives it
  localparam int unsigned PORT_CYCLES = 2;
  localparam longint EXIT_LIMIT = 8 * NUM_SETS + 16 + PORT_CYCLES;
  localparam longint ACK_LIMIT = 16;

  localparam int unsigned SILENT_PORT = 0;
  localparam int unsigned LEAVER = 1;
  localparam int unsigned READER = NUM_CPORTS - 1;
  localparam int unsigned SPREAD_LINES = 64;

  // Runs when +test names this module
  bit selected = test_selected("tb_top_exit");

  int last_set_line;
  int first_set_line;

  task automatic settle();
    u_tb.quiesce(40, 10000);
  endtask

  // Random lines, then one line in the last set and one in the first set of slice 0
  task automatic build_pool();
    line_addr_t lines[$];
    bit         seen[line_addr_t];
    while (lines.size() < SPREAD_LINES) begin
      line_addr_t line;
      line = line_addr_t'({$urandom(), $urandom()}) & line_addr_t'(34'h0_00FF_FFFF);
      if (!seen.exists(line) && set_of(line) != set_t'(NUM_SETS - 1) && set_of(line) != '0) begin
        seen[line] = 1'b1;
        lines.push_back(line);
      end
    end
    last_set_line = lines.size();
    lines.push_back(line_from('0, set_t'(NUM_SETS - 1), tag_t'($urandom_range(4095) + 1)));
    first_set_line = lines.size();
    lines.push_back(line_from('0, '0, tag_t'($urandom_range(4095) + 1)));
    pool_build(lines);
  endtask

  task automatic read_exerr(int port, output logic [31:0] info, output line_addr_t line);
    logic [31:0] low;
    logic [31:0] high;
    bit slverr;
    u_tb.apb_read(16'(16'h1000 + 16'h100 * port + REG_EXERR_INFO), info, slverr);
    u_tb.apb_read(16'(16'h1000 + 16'h100 * port + REG_EXERR_INFO + 4), low, slverr);
    u_tb.apb_read(16'(16'h1000 + 16'h100 * port + REG_EXERR_INFO + 8), high, slverr);
    line = line_addr_t'({high[7:0], low[31:6]});
  endtask

  // One port leaves the domain. No tracker expects a message from it, so the acknowledge must
  // fall at most 16 cycles after the sweep's end, and the whole exit within the bound
  task automatic leave(int port);
    longint limit;
    longint sweep_end;
    // A test that started the exit itself keeps the request's cycle
    if (coh_state[port] == CS_IN) begin
      cfg_want_coh[port] = 1'b0;
      coh_req_fall_cycle[port] = -1;
      coh_ack_fall_cycle[port] = -1;
    end
    limit = longint'(cycle) + 4 * EXIT_LIMIT + 20000;
    while (coh_state[port] != CS_OUT && longint'(cycle) < limit) @(posedge u_tb.clk);
    if (coh_state[port] != CS_OUT) begin
      fail($sformatf("port %0d did not leave the domain", port));
    end else if (coh_ack_fall_cycle[port] - coh_req_fall_cycle[port] > EXIT_LIMIT) begin
      fail($sformatf("port %0d: exit took %0d cycles from the request to the acknowledge, the bound is %0d",
                     port, coh_ack_fall_cycle[port] - coh_req_fall_cycle[port], EXIT_LIMIT));
    end else begin
      $display("cycle %0d: port %0d left the domain in %0d cycles (bound %0d)", cycle, port,
               coh_ack_fall_cycle[port] - coh_req_fall_cycle[port], EXIT_LIMIT);
    end
    if (coh_state[port] == CS_OUT) begin
      sweep_end = exit_sweep_end(port, coh_req_fall_cycle[port], $sformatf("port %0d exit", port));
      if (sweep_end >= 0 && (coh_ack_fall_cycle[port] <= sweep_end ||
                             coh_ack_fall_cycle[port] - sweep_end > ACK_LIMIT)) begin
        fail($sformatf("port %0d: the acknowledge fell in cycle %0d, the sweep ended in cycle %0d, the bound is %0d after it",
                       port, coh_ack_fall_cycle[port], sweep_end, ACK_LIMIT));
      end else if (sweep_end >= 0) begin
        $display("cycle %0d: port %0d acknowledge fell %0d cycles after the sweep's end (bound %0d)",
                 cycle, port, coh_ack_fall_cycle[port] - sweep_end, ACK_LIMIT);
      end
    end
  endtask

  task automatic enter(int port);
    cfg_want_coh[port] = 1'b1;
    u_tb.wait_links(5000);
  endtask

  // The port's exit-error record holds count errors, the first at one of the lines given
  task automatic expect_exerr(int port, int unsigned count, int candidates[$]);
    logic [31:0] info;
    logic [31:0] irq;
    line_addr_t  line;
    bit          slverr;
    bit          named;
    read_exerr(port, info, line);
    u_tb.apb_read(REG_IRQ_STATUS, irq, slverr);
    named = (count == 0);
    foreach (candidates[i]) if (line == pool_line[candidates[i]]) named = 1'b1;
    if (info[0] !== (count != 0) || int'(info[31:16]) != count || !named) begin
      fail($sformatf("port %0d EXERR_INFO 0x%08h first line 0x%0h, expected %0d errors%s", port,
                     info, line, count, count != 0 ? $sformatf(" first at line 0x%0h", pool_line[candidates[0]]) : ""));
    end
    if (irq[IRQ_EXERR] !== (count != 0)) begin
      fail($sformatf("IRQ_STATUS 0x%02h after port %0d left with %0d exit errors", irq, port, count));
    end
    u_tb.apb_write(16'(16'h1000 + 16'h100 * port + REG_EXERR_INFO), 32'h1, slverr);
    u_tb.apb_write(REG_IRQ_STATUS, 32'(1 << IRQ_EXERR), slverr);
    read_exerr(port, info, line);
    if (info[0] !== 1'b0 || info[31:16] !== '0) begin
      fail($sformatf("port %0d EXERR_INFO 0x%08h after its clear", port, info));
    end
  endtask

  initial if (selected) begin
    int          silent_lines[$];
    int          checked[$];
    int unsigned snoops_before;

    build_pool();
    cfg_eager_first = 1'b0;
    cfg_silent_percent = 100;
    for (int p = 0; p < NUM_CPORTS; p++) cfg_want_coh[p] = 1'b0;
    u_tb.set_timeout(INIT_CYCLES + 12 * EXIT_LIMIT + 100000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);
    u_tb.set_policy(SILENT_PORT, CPORT_READ_NONALLOC[SILENT_PORT], 1'b1);
    u_tb.enter_all(5000);

    // A silent port leaves conservative entries behind: cleared with no exit error
    for (int i = 0; i < 8; i++) begin
      directed[SILENT_PORT].push_back('{op: D_READ_SHARED, index: i});
      silent_lines.push_back(i);
    end
    settle();
    directed[SILENT_PORT].push_back('{op: D_STORE, index: 0});
    for (int i = 1; i < 8; i++) directed[SILENT_PORT].push_back('{op: D_SILENT_DROP, index: i});
    settle();
    leave(SILENT_PORT);
    settle();
    expect_exerr(SILENT_PORT, 0, '{});
    u_tb.check_filter_lines(silent_lines);

    // A port whose clean evictions reach the filter drops a line without EVICT and leaves
    directed[LEAVER].push_back('{op: D_READ_SHARED, index: 16});
    directed[LEAVER].push_back('{op: D_READ_SHARED, index: 17});
    settle();
    directed[LEAVER].push_back('{op: D_SILENT_DROP, index: 16});
    settle();
    leave(LEAVER);
    settle();
    expect_exerr(LEAVER, 1, '{16});
    checked = '{16, 17};
    u_tb.check_filter_lines(checked);
    enter(LEAVER);

    // Two lines left behind, in the first and last set of slice 0, and both read by another port
    // as soon as the exit starts: whatever the sweep order, one read meets its line before the
    // sweep does, and each line is counted once
    directed[LEAVER].push_back('{op: D_READ_SHARED, index: last_set_line});
    directed[LEAVER].push_back('{op: D_READ_SHARED, index: first_set_line});
    settle();
    directed[LEAVER].push_back('{op: D_SILENT_DROP, index: last_set_line});
    directed[LEAVER].push_back('{op: D_SILENT_DROP, index: first_set_line});
    settle();
    coh_req_fall_cycle[LEAVER] = -1;
    coh_ack_fall_cycle[LEAVER] = -1;
    cfg_want_coh[LEAVER] = 1'b0;
    wait (coh_state[LEAVER] == CS_EXITING);
    snoops_before = snoops_seen[LEAVER];
    directed[READER].push_back('{op: D_READ_SHARED, index: last_set_line});
    directed[READER].push_back('{op: D_READ_SHARED, index: first_set_line});
    leave(LEAVER);
    settle();
    if (snoops_seen[LEAVER] != snoops_before) begin
      fail($sformatf("port %0d snooped %0d times after its exit request", LEAVER,
                     snoops_seen[LEAVER] - snoops_before));
    end
`ifndef IHN_TB_REFHOME
    // The behavioural home sweeps at once and has no slice to watch
    if (!slice_accept_cycle.exists(pool_line[last_set_line]) ||
        slice_accept_cycle[pool_line[last_set_line]] - coh_req_fall_cycle[LEAVER] > NUM_SETS / 2) begin
      fail("the reads after the exit request came too late to meet the lines before the sweep");
    end
`endif
    expect_exerr(LEAVER, 2, '{last_set_line, first_set_line});
    checked = '{last_set_line, first_set_line};
    u_tb.check_filter_lines(checked);
    enter(LEAVER);

    // The silent port comes back and works
    enter(SILENT_PORT);
    directed[SILENT_PORT].push_back('{op: D_READ_UNIQUE, index: 1});
    directed[READER].push_back('{op: D_READ_SHARED, index: 1});
    settle();

    u_tb.check_protocol_errors();
    u_tb.exit_all(8 * EXIT_LIMIT);
    u_tb.quiesce(100, 20000);
    for (int p = 0; p < NUM_CPORTS; p++) expect_exerr(p, 0, '{});
    u_tb.check_final_memory();
    u_tb.finish_test("tb_top_exit");
  end

endmodule
