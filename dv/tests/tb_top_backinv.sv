// Back-invalidation of lines dirty in a MEI cluster while new requests to them wait, in one full set.
module tb_top_backinv;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam int unsigned SET_LINES = 24;  // more than the 16 ways
  localparam int unsigned ROUNDS = 12;

  // Runs when +test names this module
  bit selected = test_selected("tb_top_backinv");

  task automatic settle();
    u_tb.quiesce(80, 10000);
  endtask

  function automatic int first_mei();
    for (int p = 0; p < NUM_CPORTS; p++) if (CPORT_IS_MEI[p]) return p;
    return 0;
  endfunction

  initial if (selected) begin
    int owner;
    int victims;
    int waited;

    pool_one_set(SET_LINES, slice_idx_t'(NUM_SLICES - 1), set_t'(NUM_SETS / 3));
    cfg_eager_first = 1'b0;
    cfg_mem_backpressure = 1'b1;
    owner = first_mei();
    u_tb.set_timeout(INIT_CYCLES + ROUNDS * 6000 + 40000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);

    victims = 0;
    waited = 0;
    for (int round = 0; round < ROUNDS; round++) begin
      int reader;
      int chaser;
      int fresh;
      int unsigned snoops_before;
      longint limit;
      reader = (owner + 1 + round) % NUM_CPORTS;
      if (reader == owner) reader = (reader + 1) % NUM_CPORTS;
      chaser = (reader + 1) % NUM_CPORTS;
      if (chaser == owner) chaser = (chaser + 1) % NUM_CPORTS;

      // The MEI owner holds 16 lines of the set dirty
      for (int i = 0; i < 16; i++) begin
        int index;
        index = (round + i) % SET_LINES;
        if (line_state[owner][index] == LS_I) directed[owner].push_back('{op: D_READ_UNIQUE, index: index});
      end
      settle();
      for (int i = 0; i < SET_LINES; i++) begin
        if (line_state[owner][i] inside {LS_E, LS_M}) directed[owner].push_back('{op: D_STORE, index: i});
      end
      settle();

      // A read of a line outside the owner's lines needs a way; the owner answers slowly
      fresh = (round + 16) % SET_LINES;
      snoop_hold[owner] = 200;
      snoops_before = snoops_seen[owner];
      directed[reader].push_back('{op: D_READ_SHARED, index: fresh});
      limit = longint'(cycle) + 3000;
      while (snoops_seen[owner] == snoops_before && longint'(cycle) < limit) @(posedge u_tb.clk);
      if (snoops_seen[owner] != snoops_before) begin
        // While the victim's snoop is unanswered, a new request to the victim line must wait
        victims++;
        if (last_snoop_index[owner] >= 0 && last_snoop_index[owner] != fresh) begin
          directed[chaser].push_back('{op: D_READ_SHARED, index: last_snoop_index[owner]});
          waited++;
        end
      end
      snoop_hold[owner] = 0;
      settle();
    end
    $display("tb_top_backinv: %0d rounds, %0d back-invalidations seen at the MEI owner, %0d with a waiting request",
             ROUNDS, victims, waited);
    if (victims == 0) fail("no back-invalidation reached the owner");

    u_tb.check_filter(SET_LINES);
    u_tb.check_protocol_errors();
    u_tb.exit_all(20000);
    settle();
    u_tb.check_final_memory();
    u_tb.finish_test("tb_top_backinv");
  end

endmodule
