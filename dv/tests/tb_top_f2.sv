// Model counterexamples F2 and F5: a request that finds every way of its set locked, timed around the releases.
module tb_top_f2;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam int unsigned OFFSET_FIRST = 90;
  localparam int unsigned OFFSET_LAST = 130;
  localparam int unsigned MEMORY_CYCLES = 100;

  // Runs when +test names this module
  bit selected = test_selected("tb_top_f2");

  initial if (selected) begin
    int          all_lines[$];
    int unsigned running_rounds [NUM_WAYS+1];

    // One set: a line per way and one more
    pool_one_set(NUM_WAYS + 1, '0, set_t'($urandom_range(NUM_SETS - 1)));
    for (int i = 0; i <= NUM_WAYS; i++) all_lines.push_back(i);
    cfg_eager_first = 1'b0;
    cfg_rx_delay_max = 0;
    cfg_credit_delay_max = 0;
    cfg_snoop_delay_max = 0;
    cfg_mem_backpressure = 1'b0;
    cfg_mem_latency = MEMORY_CYCLES;
    u_tb.set_timeout(INIT_CYCLES + (OFFSET_LAST - OFFSET_FIRST + 1) * 4000 + 20000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);

    // Sixteen reads fill and lock the set. The last line's read reaches the slice at an offset
    // that walks its lookup across the cycles in which the first reads finish, so a way is
    // released in each of its s0 to s4 cycles in turn (F5 in s0, F2 in s3 and s4).
    for (int offset = OFFSET_FIRST; offset <= OFFSET_LAST; offset++) begin
      int late_port;
      @(negedge u_tb.clk);
      for (int i = 0; i < NUM_WAYS; i++) begin
        directed[i % NUM_CPORTS].push_back('{op: D_READ_SHARED, index: i});
      end
      late_port = offset % NUM_CPORTS;
      repeat (offset) @(negedge u_tb.clk);
      directed[late_port].push_back('{op: D_READ_UNIQUE, index: NUM_WAYS});
      u_tb.quiesce(20, 3000);

      // Reads of the set still waiting for their data when the late read was accepted
      if (slice_accept_cycle.exists(pool_line[NUM_WAYS])) begin
        int running;
        running = 0;
        for (int i = 0; i < NUM_WAYS; i++) begin
          if (line_grant_cycle.exists(i) &&
              line_grant_cycle[i] >= slice_accept_cycle[pool_line[NUM_WAYS]]) running++;
        end
        running_rounds[running]++;
      end

      // Every cluster lets go of the set again
      for (int p = 0; p < NUM_CPORTS; p++) begin
        for (int i = 0; i <= NUM_WAYS; i++) begin
          if (line_state[p][i] != LS_I) directed[p].push_back('{op: D_EVICT, index: i});
        end
      end
      u_tb.quiesce(20, 3000);
      if (offset % 10 == 0) u_tb.check_filter_lines(all_lines);
    end

    for (int k = 0; k <= NUM_WAYS; k++) begin
      if (running_rounds[k] != 0) $display("tb_top_f2: %0d rounds with %0d reads of the set running", running_rounds[k], k);
    end
    if (running_rounds[NUM_WAYS] == 0 || running_rounds[NUM_WAYS-1] == 0) begin
      fail("no round met a full set of running reads, or one with a single read finished");
    end
    u_tb.check_inclusion_all();
    u_tb.check_protocol_errors();
    u_tb.exit_all(20000);
    u_tb.quiesce(100, 20000);
    u_tb.check_final_memory();
    u_tb.finish_test("tb_top_f2");
  end

endmodule
