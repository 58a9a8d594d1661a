// Reset of the home alone: held credits, a dirty line and memory reads in flight must not outlive it.
module tb_top_home_reset;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  // Runs when +test names this module
  bit selected = test_selected("tb_top_home_reset");

  task automatic settle();
    u_tb.quiesce(60, 8000);
  endtask

  initial if (selected) begin
    int a;
    int b;
    int line_y;
    int unsigned before_id;
    int unsigned ar_before;
    bit ok;

    pool_random(256, 0);
    cfg_eager_first = 1'b0;
    cfg_mem_backpressure = 1'b0;
    a = 0;
    b = NUM_CPORTS - 1;
    line_y = 3;
    u_tb.set_timeout(3 * INIT_CYCLES + 30000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);

    // A holds Y dirty and keeps every request credit unused
    before_id = mem_line_value(pool_line[line_y], ok);
    directed[a].push_back('{op: D_READ_UNIQUE, index: line_y});
    settle();
    directed[a].push_back('{op: D_STORE, index: line_y});
    settle();
    hold_requests[a] = 1'b1;
    for (int i = 0; i < 4; i++) directed[a].push_back('{op: D_READ_SHARED, index: 10 + i});
    u_tb.wait_cycles(40);

    // Misses of other ports have their memory reads in flight when the home resets
    ar_before = 0;
    for (int s = 0; s < NUM_SLICES; s++) ar_before += stat_ar[s];
    for (int p = 1; p < NUM_CPORTS; p++) directed[p].push_back('{op: D_READ_SHARED, index: 20 + p});
    begin
      longint limit;
      int unsigned ar_now;
      limit = longint'(cycle) + 200;
      do begin
        @(posedge u_tb.clk);
        ar_now = 0;
        for (int s = 0; s < NUM_SLICES; s++) ar_now += stat_ar[s];
      end while (ar_now == ar_before && longint'(cycle) < limit);
      if (ar_now == ar_before) fail("no memory read was in flight at the reset");
    end
    u_tb.reset_home(4);
    hold_requests[a] = 1'b0;
    for (int p = 0; p < NUM_CPORTS; p++) directed[p].delete();

    // After init the links come back from zero credits and the clusters come back empty
    u_tb.wait_links(INIT_CYCLES + 3000);
    for (int p = 0; p < NUM_CPORTS; p++) begin
      if (valid_lines[p] != 0) fail($sformatf("port %0d re-entered holding %0d lines", p, valid_lines[p]));
    end

    // B reads Y: the dirty copy died with the link, so memory's value comes back, unique
    directed[b].push_back('{op: D_READ_SHARED, index: line_y});
    for (int p = 1; p < NUM_CPORTS; p++) directed[p].push_back('{op: D_READ_SHARED, index: 20 + p});
    settle();
    if (line_state[a][line_y] != LS_I) fail("port A holds Y after the home reset");
    if (line_id[b][line_y] != before_id) begin
      fail($sformatf("B read value %0d of Y, memory held %0d", line_id[b][line_y], before_id));
    end

    u_tb.check_protocol_errors();
    u_tb.exit_all(10000);
    settle();
    u_tb.check_final_memory();
    u_tb.finish_test("tb_top_home_reset");
  end

endmodule
