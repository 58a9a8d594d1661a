// Model counterexample F1: a lost-set read meets a write-back whose data was sent after an I/O write of its line.
module tb_top_f1;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam int unsigned ROUNDS = 12;
  localparam int unsigned HOLD_STEP = 40;
  localparam int unsigned OWNER = 2;  // MEI in both builds
  localparam int unsigned SHARER = 1;
  localparam int unsigned READER = 0;
  localparam longint unsigned WAIT_LIMIT = 4000;

  // Runs when +test names this module
  bit selected = test_selected("tb_top_f1");

  task automatic settle();
    u_tb.quiesce(20, 6000);
  endtask

  task automatic wait_line(int port, int index, bit held, string what);
    longint unsigned limit;
    limit = cycle + WAIT_LIMIT;
    while ((line_state[port][index] != LS_I) != held && cycle < limit) @(posedge u_tb.clk);
    if ((line_state[port][index] != LS_I) != held) begin
      fail($sformatf("port %0d line 0x%0h: %s within %0d cycles", port, pool_line[index], what,
                     WAIT_LIMIT));
    end
  endtask

  initial if (selected) begin
    line_addr_t lines[$];
    int unsigned met;

    // Two lines of one set per round, a new set each round
    for (int round = 0; round < ROUNDS; round++) begin
      slice_idx_t slice;
      set_t       set;
      slice = slice_idx_t'(round % NUM_SLICES);
      set = set_t'(5 + 11 * round);
      lines.push_back(line_from(slice, set, tag_t'(1)));
      lines.push_back(line_from(slice, set, tag_t'(2)));
    end
    pool_build(lines);
    cfg_eager_first = 1'b0;
    u_tb.set_timeout(INIT_CYCLES + ROUNDS * 20000 + 20000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);

    // The owner's COMP is held back longer each round, so the lost-set read reaches it before
    // the COMP in the later rounds and after it in the first ones
    met = 0;
    for (int round = 0; round < ROUNDS; round++) begin
      int          line_a;
      int          line_b;
      int          way;
      int unsigned owner_id;
      int unsigned io_id;
      int unsigned snoops_before;
      bit          ok;
      bit          raced;
      line_a = 2 * round;
      line_b = 2 * round + 1;

      // A dirty in the owner, B shared by another port in the same set
      directed[OWNER].push_back('{op: D_READ_UNIQUE, index: line_a});
      settle();
      directed[OWNER].push_back('{op: D_STORE, index: line_a});
      directed[SHARER].push_back('{op: D_READ_SHARED, index: line_b});
      settle();
      owner_id = line_id[OWNER][line_a];

      // The write-back data goes out and its COMP is held in the owner's receive buffer
      directed[OWNER].push_back('{op: D_WRITE_BACK, index: line_a});
      wait_line(OWNER, line_a, 1'b0, "write-back data not sent");
      rsp_hold[OWNER] = HOLD_STEP * round;

      // A full-line I/O write finds no entry, then an uncorrectable error loses the set
      io_push(0, 1'b1, 1, {pool_line[line_a], 6'h0}, 1, 5, IO_INCR);
      u_tb.wait_io_idle(WAIT_LIMIT);
      io_id = mem_line_value(pool_line[line_a], ok);
      if (!ok) fail($sformatf("round %0d: memory holds no intact value for line 0x%0h", round,
                              pool_line[line_a]));
      u_tb.lose_line(line_b, way);

      // The reader's lookup is lost and snoops the owner, which must answer as I
      snoops_before = snoops_seen[OWNER];
      directed[READER].push_back('{op: D_READ_SHARED, index: line_a});
      wait_line(READER, line_a, 1'b1, "read not answered");
      raced = outstanding[OWNER] != 0 && snoops_seen[OWNER] != snoops_before;
      if (raced) met++;
      rsp_hold[OWNER] = 0;
      if (line_id[READER][line_a] != io_id) begin
        fail($sformatf("round %0d: port %0d read value %0d of line 0x%0h, expected the I/O value %0d (the write-back held %0d)",
                       round, READER, line_id[READER][line_a], pool_line[line_a], io_id, owner_id));
      end
      settle();
      $display("tb_top_f1: round %0d, COMP held %0d cycles, %s", round, HOLD_STEP * round,
               raced ? "read met the write-back" : "write-back finished first");

      // Every cluster lets go of both lines
      for (int p = 0; p < NUM_CPORTS; p++) begin
        if (line_state[p][line_a] != LS_I) directed[p].push_back('{op: D_EVICT, index: line_a});
        if (line_state[p][line_b] != LS_I) directed[p].push_back('{op: D_EVICT, index: line_b});
      end
      settle();
    end

    $display("tb_top_f1: %0d of %0d rounds met the race", met, ROUNDS);
    if (met == 0) fail("no round had the lost-set read snoop the owner before its COMP");
    u_tb.check_inclusion_all();
    u_tb.check_protocol_errors();
    u_tb.exit_all(20000);
    u_tb.quiesce(100, 20000);
    u_tb.check_final_memory();
    u_tb.report_figures("tb_top_f1");
    u_tb.finish_test("tb_top_f1");
  end

endmodule
