// A cluster drops a clean line without telling the home and then writes, atomically updates or
// invalidates it: each request is recorded as a HELD protocol error and completes.
module tb_top_held;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam int unsigned REG_PERR_INFO = 16'h40;
  localparam int unsigned PERR_HELD = 12;
  localparam int unsigned CHANNEL_REQ = 0;
  localparam int unsigned HOLDER = 0;  // a MESI port that evicts clean lines loudly
  localparam int unsigned FIRST_LINE = 400;  // outside the hot lines

  // Runs when +test names this module
  bit selected = test_selected("tb_top_held");

  // Take a line clean, drop it silently and send the request for it. A copy left at the holder
  // by the random traffic is evicted first, so that the READ_SHARED starts from I and is over
  // before the request is looked for.
  task automatic break_rule(directed_e op, int index, output int txn);
    longint limit;
    limit = longint'(cycle) + 20000;
    directed[HOLDER].push_back('{op: D_EVICT, index: index});
    directed[HOLDER].push_back('{op: D_READ_SHARED, index: index});
    while (directed[HOLDER].size() != 0 && longint'(cycle) < limit) @(posedge u_tb.clk);
    while (!(line_state[HOLDER][index] inside {LS_S, LS_E}) && longint'(cycle) < limit) begin
      @(posedge u_tb.clk);
    end
    while (outstanding[HOLDER] != 0 && longint'(cycle) < limit) @(posedge u_tb.clk);
    if (!(line_state[HOLDER][index] inside {LS_S, LS_E})) begin
      fail($sformatf("setup: port %0d holds line 0x%0h in %s", HOLDER, pool_line[index],
                     line_state[HOLDER][index].name()));
    end

    // Sent once the queue has run dry, so it is the only request of its line
    directed[HOLDER].push_back('{op: D_SILENT_DROP, index: index});
    directed[HOLDER].push_back('{op: op, index: index});
    while (directed[HOLDER].size() != 0 && longint'(cycle) < limit) @(posedge u_tb.clk);
    txn = -1;
    for (int t = 0; t < 256; t++) begin
      if (u_tb.g_cluster[HOLDER].u_cluster.reqs[t].valid
          && u_tb.g_cluster[HOLDER].u_cluster.reqs[t].index == index) begin
        txn = t;
      end
    end
    while (outstanding[HOLDER] != 0 && longint'(cycle) < limit) @(posedge u_tb.clk);
    if (txn < 0 || outstanding[HOLDER] != 0) begin
      fail($sformatf("port %0d: request %s to line 0x%0h not sent or not completed", HOLDER,
                     op.name(), pool_line[index]));
    end
  endtask

  initial if (selected) begin
    logic [31:0] info;
    logic [31:0] message;
    logic [31:0] count;
    bit          slverr;
    int          txn;
    int          first_txn;
    directed_e   ops [$] = '{D_WRITE_FULL, D_WRITE_PARTIAL, D_ATOMIC, D_CLEAN_INVALID,
                             D_MAKE_INVALID};

    pool_random(512, 0);
    cfg_issue_percent = 30;
    for (int p = 0; p < NUM_CPORTS; p++) cfg_max_outstanding[p] = 8;
    u_tb.set_timeout(INIT_CYCLES + 200000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);
    for (int p = 0; p < NUM_CPORTS; p++) cfg_traffic[p] = 1'b1;
    u_tb.wait_cycles(1500);
    // The other clusters stay quiet, so that no snoop takes the line in between
    for (int p = 0; p < NUM_CPORTS; p++) cfg_traffic[p] = 1'b0;
    u_tb.quiesce(300, 40000);
    u_tb.apb_write(16'(16'h1000 + 16'h100 * HOLDER + REG_PERR_INFO), 32'h1, slverr);

    // A clean copy may stay for CLEAN_SHARED, so that request is no error
    break_rule(D_CLEAN_SHARED, FIRST_LINE + ops.size(), txn);
    u_tb.apb_read(16'(16'h1000 + 16'h100 * HOLDER + REG_PERR_INFO), info, slverr);
    if (info[0] !== 1'b0) begin
      fail($sformatf("port %0d: CLEAN_SHARED after a silent drop recorded, PERR_INFO 0x%08h",
                     HOLDER, info));
    end

    first_txn = -1;
    foreach (ops[i]) begin
      break_rule(ops[i], FIRST_LINE + i, txn);
      if (first_txn < 0) first_txn = txn;
    end

    // One HELD error per request, the first with its txn and canonical request
    u_tb.apb_read(16'(16'h1000 + 16'h100 * HOLDER + REG_PERR_INFO), info, slverr);
    u_tb.apb_read(16'(16'h1000 + 16'h100 * HOLDER + REG_PERR_INFO + 4), message, slverr);
    u_tb.apb_read(16'(16'h1000 + 16'h100 * HOLDER + REG_PERR_INFO + 8), count, slverr);
    if (info[0] !== 1'b1 || info[7:4] !== 4'(PERR_HELD) || message[14:12] !== 3'(CHANNEL_REQ)
        || message[11:8] !== 4'(OP_WRITE_FULL) || int'(message[7:0]) != first_txn
        || count !== 32'(ops.size())) begin
      fail($sformatf("port %0d PERR_INFO 0x%08h PERR_MSG 0x%08h PERR_COUNT %0d, expected %0d HELD errors, the first on REQ for WRITE_FULL txn %0d",
                     HOLDER, info, message, count, ops.size(), first_txn));
    end
    u_tb.apb_write(16'(16'h1000 + 16'h100 * HOLDER + REG_PERR_INFO), 32'h1, slverr);

    for (int p = 0; p < NUM_CPORTS; p++) cfg_traffic[p] = 1'b1;
    u_tb.wait_cycles(2000);
    u_tb.quiesce(300, 40000);
    u_tb.check_filter(24);
    u_tb.check_protocol_errors();
    u_tb.exit_all(40000);
    u_tb.quiesce(300, 40000);
    u_tb.check_final_memory();
    u_tb.report_figures("tb_top_held");
    u_tb.finish_test("tb_top_held");
  end

endmodule
