// A port outside the domain drops its link while its only requests are retried, or just sent.
module tb_top_link_pending;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam int unsigned REG_PERR_INFO = 16'h40;
  localparam int unsigned PERR_LINK = 9;
  localparam int unsigned CHANNEL_LINK = 3;
  localparam int unsigned DROPPER = NUM_CPORTS - 1;
  localparam int unsigned ROUNDS = 400;

  localparam int unsigned ACK_ROUNDS = 24;

  // Runs when +test names this module
  bit selected = test_selected("tb_top_link_pending");
  // +link_pending_ack: the link falls the cycle after the last COMP_ACK, a clean leave
  bit ack_case = $test$plusargs("link_pending_ack");
  bit drop_after_ack = 1'b0;
  longint ack_cycle = -1;
  longint drop_at = -1;
  // +ack_gap=N drops N cycles later instead, a control run of the check
  int unsigned ack_gap = 0;
  initial void'($value$plusargs("ack_gap=%d", ack_gap));

  // Every request of the dropper waits for a credit grant, and none has a tracker
  function automatic bit only_retried();
    int waiting;
    waiting = 0;
    for (int t = 0; t < 256; t++) begin
      if (u_tb.g_cluster[DROPPER].u_cluster.reqs[t].valid) begin
        if (!u_tb.g_cluster[DROPPER].u_cluster.reqs[t].retried) return 1'b0;
        waiting++;
      end
    end
    return waiting != 0;
  endfunction

  function automatic bit any_sent();
    for (int t = 0; t < 256; t++) begin
      if (u_tb.g_cluster[DROPPER].u_cluster.reqs[t].valid
          && u_tb.g_cluster[DROPPER].u_cluster.reqs[t].sent) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic expect_link_error(string what);
    logic [31:0] info;
    logic [31:0] message;
    logic [31:0] count;
    bit          slverr;
    u_tb.apb_read(16'(16'h1000 + 16'h100 * DROPPER + REG_PERR_INFO), info, slverr);
    u_tb.apb_read(16'(16'h1000 + 16'h100 * DROPPER + REG_PERR_INFO + 4), message, slverr);
    u_tb.apb_read(16'(16'h1000 + 16'h100 * DROPPER + REG_PERR_INFO + 8), count, slverr);
    if (info[0] !== 1'b1 || info[7:4] !== 4'(PERR_LINK) || message[14:12] !== 3'(CHANNEL_LINK)
        || count !== 32'd1) begin
      fail($sformatf("%s: port %0d PERR_INFO 0x%08h PERR_MSG 0x%08h PERR_COUNT %0d, expected one LINK error",
                     what, DROPPER, info, message, count));
    end
    u_tb.apb_write(16'(16'h1000 + 16'h100 * DROPPER + REG_PERR_INFO), 32'h1, slverr);
  endtask

  task automatic relink(longint unsigned timeout);
    longint limit;
    limit = longint'(cycle) + longint'(timeout);
    while (link_up_cycle[DROPPER] <= link_drop_cycle[DROPPER] && longint'(cycle) < limit) begin
      @(posedge u_tb.clk);
    end
    if (link_up_cycle[DROPPER] <= link_drop_cycle[DROPPER]) begin
      fail($sformatf("port %0d did not relink after its drop", DROPPER));
    end
  endtask

  // The cluster drives a message for the whole cycle before the edge that takes it, so a drop
  // requested here happens at that same edge and the acknowledge is low from the next cycle
  always @(negedge u_tb.clk) if (selected && ack_case && drop_after_ack) begin
    if (u_tb.g_cluster[DROPPER].u_cluster.cl_hn_rsp_valid === 1'b1
        && u_tb.g_cluster[DROPPER].u_cluster.cl_hn_rsp.kind == RSPI_COMP_ACK
        && outstanding[DROPPER] == 0 && directed[DROPPER].size() == 0
        && u_tb.g_cluster[DROPPER].u_cluster.out_rsp.size() == 0) begin
      if (ack_gap == 0) cfg_drop_link[DROPPER] = 1'b1;
      else drop_at = longint'(cycle) + longint'(ack_gap);
      drop_after_ack = 1'b0;
      ack_cycle = longint'(cycle);
    end
  end

  always @(negedge u_tb.clk) if (selected && ack_case && drop_at >= 0 && longint'(cycle) >= drop_at) begin
    cfg_drop_link[DROPPER] = 1'b1;
    drop_at = -1;
  end

  task automatic expect_no_link_error(string what);
    logic [31:0] info;
    logic [31:0] message;
    logic [31:0] count;
    bit          slverr;
    u_tb.apb_read(16'(16'h1000 + 16'h100 * DROPPER + REG_PERR_INFO), info, slverr);
    if (info[0] !== 1'b0) begin
      u_tb.apb_read(16'(16'h1000 + 16'h100 * DROPPER + REG_PERR_INFO + 4), message, slverr);
      u_tb.apb_read(16'(16'h1000 + 16'h100 * DROPPER + REG_PERR_INFO + 8), count, slverr);
      fail($sformatf("%s: port %0d PERR_INFO 0x%08h PERR_MSG 0x%08h PERR_COUNT %0d, expected no protocol error",
                     what, DROPPER, info, message, count));
      u_tb.apb_write(16'(16'h1000 + 16'h100 * DROPPER + REG_PERR_INFO), 32'h1, slverr);
    end
  endtask

  // CLEAN LEAVE AFTER THE LAST COMP_ACK
  initial if (selected && ack_case) begin
    longint limit;

    pool_random(512, 0);
    cfg_issue_percent = 40;
    for (int p = 0; p < NUM_CPORTS; p++) cfg_max_outstanding[p] = 16;
    cfg_want_coh[DROPPER] = 1'b0;
    u_tb.set_timeout(INIT_CYCLES + 400000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);
    while (!link_up[DROPPER]) @(posedge u_tb.clk);

    // The other ports load the crossbar, so the COMP_ACK is still on its way when the link falls
    for (int p = 0; p < NUM_CPORTS; p++) cfg_traffic[p] = (p != DROPPER);
    u_tb.wait_cycles(1000);
    for (int round = 0; round < ACK_ROUNDS; round++) begin
      directed[DROPPER].push_back('{op: D_READ_ONCE, index: $urandom_range(pool_line.size() - 1)});
      drop_after_ack = 1'b1;
      limit = longint'(cycle) + 4000;
      while (drop_after_ack && longint'(cycle) < limit) @(posedge u_tb.clk);
      if (drop_after_ack) begin
        drop_after_ack = 1'b0;
        fail($sformatf("round %0d: port %0d sent no COMP_ACK for its read", round, DROPPER));
        break;
      end
      $display("cycle %0d: port %0d drops its link %0d cycles after its last COMP_ACK",
               ack_cycle + 1 + ack_gap, DROPPER, ack_gap + 1);
      while (link_drop_cycle[DROPPER] <= ack_cycle) @(posedge u_tb.clk);
      relink(20000);
      expect_no_link_error($sformatf("round %0d, COMP_ACK in cycle %0d", round, ack_cycle));
      u_tb.wait_cycles($urandom_range(200));
    end

    u_tb.quiesce(300, 60000);
    cfg_want_coh[DROPPER] = 1'b1;
    for (int p = 0; p < NUM_CPORTS; p++) cfg_traffic[p] = 1'b1;
    u_tb.wait_links(20000);
    u_tb.wait_cycles(2000);
    u_tb.quiesce(300, 60000);
    u_tb.check_filter(24);
    u_tb.check_protocol_errors();
    u_tb.exit_all(40000);
    u_tb.quiesce(300, 40000);
    u_tb.check_final_memory();
    u_tb.report_figures("tb_top_link_pending");
    u_tb.finish_test("tb_top_link_pending");
  end

  // RETRIED AND JUST-SENT REQUESTS
  initial if (selected && !ack_case) begin
    longint limit;
    bit     dropped;

    pool_random(512, 0);
    cfg_issue_percent = 60;
    cfg_qos_percent = '{100, 0, 0, 0};
    for (int p = 0; p < NUM_CPORTS; p++) cfg_max_outstanding[p] = 48;
    cfg_want_coh[DROPPER] = 1'b0;
    u_tb.set_timeout(INIT_CYCLES + 400000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);
    while (!link_up[DROPPER]) @(posedge u_tb.clk);

    // Retried requests only: the other ports keep every slice full, and the
    // dropper, outside the domain, sends one read at a time until one waits for
    // a credit grant
    for (int p = 0; p < NUM_CPORTS; p++) cfg_traffic[p] = (p != DROPPER);
    u_tb.wait_cycles(2000);
    dropped = 1'b0;
    for (int round = 0; round < ROUNDS && !dropped; round++) begin
      directed[DROPPER].push_back('{op: D_READ_ONCE, index: $urandom_range(pool_line.size() - 1)});
      limit = longint'(cycle) + 2000;
      while (!dropped && (outstanding[DROPPER] != 0 || directed[DROPPER].size() != 0)
             && longint'(cycle) < limit) begin
        @(posedge u_tb.clk);
        if (directed[DROPPER].size() == 0 && only_retried()) begin
          $display("cycle %0d: port %0d drops its link with %0d requests, all retried", cycle,
                   DROPPER, outstanding[DROPPER]);
          cfg_drop_link[DROPPER] = 1'b1;
          dropped = 1'b1;
        end
      end
    end
    if (!dropped) fail($sformatf("port %0d never had only retried requests", DROPPER));
    u_tb.quiesce(300, 60000);
    foreach (dropped_lines[i]) restart_dropped_line(dropped_lines[i]);
    relink(20000);
    expect_link_error("retried requests");

    // A read that has just left the cluster, still in the adapter or crossbar
    directed[DROPPER].push_back('{op: D_READ_ONCE, index: $urandom_range(pool_line.size() - 1)});
    limit = longint'(cycle) + 2000;
    while (!any_sent() && longint'(cycle) < limit) @(posedge u_tb.clk);
    if (!any_sent()) fail($sformatf("port %0d sent no read", DROPPER));
    $display("cycle %0d: port %0d drops its link with a read just sent", cycle, DROPPER);
    cfg_drop_link[DROPPER] = 1'b1;
    u_tb.quiesce(300, 60000);
    relink(20000);
    expect_link_error("request just sent");

    // The dropper enters the domain and works with the others
    cfg_want_coh[DROPPER] = 1'b1;
    for (int p = 0; p < NUM_CPORTS; p++) begin
      cfg_traffic[p] = 1'b1;
      cfg_max_outstanding[p] = 12;
    end
    u_tb.wait_links(20000);
    u_tb.wait_cycles(3000);
    u_tb.quiesce(300, 60000);
    u_tb.check_filter(24);
    u_tb.check_protocol_errors();
    u_tb.exit_all(40000);
    u_tb.quiesce(300, 40000);
    u_tb.check_final_memory();
    u_tb.report_figures("tb_top_link_pending");
    u_tb.finish_test("tb_top_link_pending");
  end

endmodule
