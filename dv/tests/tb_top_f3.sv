// Model counterexample F3: a victim chosen in the cycle a line's head finishes and wakes a sleeping evict.
module tb_top_f3;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam int unsigned OFFSET_FIRST = 95;
  localparam int unsigned OFFSET_LAST = 125;
  localparam int unsigned LINE_X = 0;
  localparam int unsigned LINE_Z = NUM_WAYS;

  // Runs when +test names this module
  bit selected = test_selected("tb_top_f3");

  initial if (selected) begin
    int all_lines[$];
    int owner;
    int reader;
    int newcomer;
    int near_rounds = 0;

    pool_one_set(NUM_WAYS + 1, '0, set_t'($urandom_range(NUM_SETS - 1)));
    for (int i = 0; i <= NUM_WAYS; i++) all_lines.push_back(i);
    owner = 0;
    reader = 1;
    newcomer = NUM_CPORTS - 1;
    cfg_eager_first = 1'b0;
    cfg_rx_delay_max = 0;
    cfg_credit_delay_max = 0;
    cfg_snoop_delay_max = 0;
    cfg_mem_backpressure = 1'b0;
    u_tb.set_timeout(INIT_CYCLES + (OFFSET_LAST - OFFSET_FIRST + 1) * 5000 + 20000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);

    // Every way holds an idle line. A read A of line X runs, an EVICT B of X from its holder
    // sleeps behind it, and a read D of a new line of the set is timed so that its lookup
    // meets A's finish and B's wake-up. D must take another way as its victim, and B must
    // find X still in the filter.
    for (int offset = OFFSET_FIRST; offset <= OFFSET_LAST; offset++) begin
      for (int i = 0; i < NUM_WAYS; i++) directed[i == LINE_X ? owner : i % NUM_CPORTS].push_back('{op: D_READ_SHARED, index: i});
      u_tb.quiesce(20, 3000);
      if (line_state[owner][LINE_X] == LS_E) begin
        // X must be shared, so that the read of A goes to memory and runs for its latency
        directed[reader].push_back('{op: D_READ_SHARED, index: LINE_X});
        u_tb.quiesce(20, 3000);
        directed[reader].push_back('{op: D_EVICT, index: LINE_X});
        u_tb.quiesce(20, 3000);
      end
      @(negedge u_tb.clk);
      directed[reader].push_back('{op: D_READ_SHARED, index: LINE_X});
      repeat (2) @(negedge u_tb.clk);
      directed[owner].push_back('{op: D_EVICT, index: LINE_X});
      repeat (offset) @(negedge u_tb.clk);
      directed[newcomer].push_back('{op: D_READ_SHARED, index: LINE_Z});
      u_tb.quiesce(20, 3000);
      // The new line's acceptance against the data of A
      if (slice_accept_cycle.exists(pool_line[LINE_Z]) && line_grant_cycle.exists(LINE_X)) begin
        longint gap;
        gap = slice_accept_cycle[pool_line[LINE_Z]] - line_grant_cycle[LINE_X];
        if (gap >= -6 && gap <= 6) near_rounds++;
      end
      if (offset % 5 == 0) u_tb.check_filter_lines(all_lines);

      for (int p = 0; p < NUM_CPORTS; p++) begin
        for (int i = 0; i <= NUM_WAYS; i++) begin
          if (line_state[p][i] != LS_I) directed[p].push_back('{op: D_EVICT, index: i});
        end
      end
      u_tb.quiesce(20, 3000);
    end

    $display("tb_top_f3: %0d rounds with the new line accepted within 6 cycles of A's data", near_rounds);
    if (near_rounds == 0) fail("no round met the finish of A");
    u_tb.check_inclusion_all();
    u_tb.check_protocol_errors();
    u_tb.exit_all(20000);
    u_tb.quiesce(100, 20000);
    u_tb.check_final_memory();
    u_tb.finish_test("tb_top_f3");
  end

endmodule
