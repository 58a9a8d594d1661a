// Every caching port reads one line in class 3 at once, against the wait limit of the class.
module tb_top_hot_line;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam int unsigned ROUNDS = 16;
  localparam int unsigned CLASS3_LIMIT = 32;  // first send to tracker allocation

  // Runs when +test names this module
  bit selected = test_selected("tb_top_hot_line");
  // +hot_line_behind: port 0 follows its hot read with a class 3 read of another slice
  bit behind_case = $test$plusargs("hot_line_behind");

  // WAIT FOR A TRACKER
  longint      first_send [NUM_CPORTS][2**TXN_W];
  longint      wait_cycle;
  int unsigned hot_max;
  int unsigned behind_max;
  int unsigned allocated;
  int          behind_port = -1;
  int          behind_txn = -1;
  line_addr_t  behind_line;

  always @(negedge u_tb.clk) if (selected) begin
    wait_cycle++;
  end

  always @(posedge u_tb.clk) if (selected) begin
    for (int p = 0; p < NUM_CPORTS; p++) begin
      if (u_tb.cl_hn_req_valid[p] === 1'b1 && u_tb.cl_hn_req[p].granted === 1'b0
          && first_send[p][u_tb.cl_hn_req[p].txn] < 0) begin
        first_send[p][u_tb.cl_hn_req[p].txn] = wait_cycle;
        if (behind_case && p == 0 && line_of(u_tb.cl_hn_req[p].addr) == behind_line) begin
          behind_port = p;
          behind_txn = int'(u_tb.cl_hn_req[p].txn);
        end
      end
    end
  end

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_alloc
    always @(posedge u_tb.clk) if (selected) begin
      automatic logic  alloc = u_tb.u_dut.g_slice[slice].u_slice.u_arb.arb_trk_alloc_valid;
      automatic creq_t req = u_tb.u_dut.g_slice[slice].u_slice.u_arb.arb_trk_alloc_req;
      if (alloc === 1'b1 && int'(req.src) < NUM_CPORTS && first_send[req.src][req.txn] >= 0) begin
        automatic int unsigned wait_cycles = int'(wait_cycle - first_send[req.src][req.txn]);
        if (int'(req.src) == behind_port && int'(req.txn) == behind_txn) begin
          if (wait_cycles > behind_max) behind_max = wait_cycles;
          if (wait_cycles > CLASS3_LIMIT) begin
            fail($sformatf("port %0d txn %0d: the class 3 read behind the hot line waited %0d cycles for a tracker, limit %0d",
                           req.src, req.txn, wait_cycles, CLASS3_LIMIT));
          end
        end else begin
          if (wait_cycles > hot_max) hot_max = wait_cycles;
          if (wait_cycles > CLASS3_LIMIT) begin
            fail($sformatf("port %0d txn %0d: the class 3 hot read waited %0d cycles for a tracker in slice %0d, limit %0d",
                           req.src, req.txn, wait_cycles, slice, CLASS3_LIMIT));
          end
        end
        allocated++;
        first_send[req.src][req.txn] = -1;
      end
    end
  end

  initial if (selected) begin
    int unsigned hot;
    int unsigned other;
    int unsigned expected;

    wait_cycle = 0;
    hot_max = 0;
    behind_max = 0;
    allocated = 0;
    foreach (first_send[p, t]) first_send[p][t] = -1;
    pool_random(512, 0);
    cfg_qos_percent = '{0, 0, 0, 100};
    cfg_credit_delay_max = 0;
    cfg_rx_delay_max = 0;
    cfg_snoop_delay_max = 0;
    u_tb.set_timeout(INIT_CYCLES + 200000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);
    u_tb.wait_cycles(200);

    // One fresh line a round, read by every caching port in the same cycle
    expected = 0;
    for (int round = 0; round < ROUNDS; round++) begin
      hot = round * 8;
      other = hot + 1;
      while (slice_of(pool_line[other]) == slice_of(pool_line[hot])) other++;
      for (int p = 0; p < NUM_CPORTS; p++) directed[p].push_back('{op: D_READ_SHARED, index: hot});
      expected += NUM_CPORTS;
      if (behind_case) begin
        behind_line = pool_line[other];
        directed[0].push_back('{op: D_READ_SHARED, index: other});
        expected++;
      end
      u_tb.quiesce(100, 20000);
    end
    // A request that sleeps behind the line can be seen allocated again when it reruns
    if (allocated < expected) begin
      fail($sformatf("%0d requests were seen allocated, %0d were sent", allocated, expected));
    end
    $display("tb_top_hot_line: %0d rounds of %0d class 3 reads of one line: longest wait for a tracker %0d cycles%s",
             ROUNDS, NUM_CPORTS, hot_max,
             behind_case ? $sformatf(", the read of another slice behind it %0d cycles", behind_max) : "");
    u_tb.check_filter(24);
    u_tb.check_protocol_errors();
    u_tb.exit_all(40000);
    u_tb.quiesce(300, 40000);
    u_tb.check_final_memory();
    u_tb.report_figures("tb_top_hot_line");
    u_tb.finish_test("tb_top_hot_line");
  end

endmodule
