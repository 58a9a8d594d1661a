// Write-backs in a lost set: the only dirty copy reaches memory, and a cancelled one never overwrites a newer value.
module tb_top_lost_writeback;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam int unsigned ROUNDS = 2 * NUM_CPORTS;
  localparam longint unsigned WAIT_LIMIT = 6000;

  // Runs when +test names this module
  bit selected = test_selected("tb_top_lost_writeback");

  task automatic settle();
    u_tb.quiesce(60, 8000);
  endtask

  // Waits for a condition the caller polls; returns 0 on timeout
  task automatic wait_state(int port, int index, line_state_e state, output bit ok);
    longint limit;
    limit = longint'(cycle) + longint'(WAIT_LIMIT);
    while (line_state[port][index] != state && longint'(cycle) < limit) @(posedge u_tb.clk);
    ok = (line_state[port][index] == state);
  endtask

  task automatic wait_directed(int port);
    longint limit;
    limit = longint'(cycle) + longint'(WAIT_LIMIT);
    while (directed[port].size() != 0 && longint'(cycle) < limit) @(posedge u_tb.clk);
    if (directed[port].size() != 0) fail($sformatf("port %0d never ran its directed operation", port));
  endtask

  // A port takes the line unique and writes it; returns the value written
  task automatic make_dirty(int port, int index, output int unsigned id);
    directed[port].push_back('{op: D_READ_UNIQUE, index: index});
    settle();
    directed[port].push_back('{op: D_STORE, index: index});
    settle();
    id = line_id[port][index];
  endtask

  task automatic expect_memory(int index, int unsigned expected, string what);
    bit ok;
    int unsigned id;
    id = mem_line_value(pool_line[index], ok);
    if (!ok || id != expected) begin
      fail($sformatf("%s: memory holds %s%0d for line 0x%0h, expected %0d", what, ok ? "" : "corrupt ",
                     id, pool_line[index], expected));
    end
  endtask

  // A third port reads the line unique and must see the expected value
  task automatic read_back(int port, int index, int unsigned expected, string what);
    directed[port].push_back('{op: D_READ_UNIQUE, index: index});
    settle();
    if (line_state[port][index] == LS_I || line_id[port][index] != expected) begin
      fail($sformatf("%s: port %0d read value %0d of line 0x%0h in %s, expected %0d", what, port,
                     line_id[port][index], pool_line[index], line_state[port][index].name(),
                     expected));
    end
    directed[port].push_back('{op: D_EVICT, index: index});
    settle();
  endtask

  initial if (selected) begin
    int unsigned kept_writes;
    int unsigned cancelled_before_newer;
    int unsigned cancelled_after_newer;

    pool_random(4 * ROUNDS, 0);
    cfg_eager_first = 1'b0;
    cfg_snoop_delay_max = 3;
    cfg_check_read_order = 1'b1;
    u_tb.set_timeout(INIT_CYCLES + ROUNDS * 12000 + 30000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);

    kept_writes = 0;
    cancelled_before_newer = 0;
    cancelled_after_newer = 0;
    for (int round = 0; round < ROUNDS; round++) begin
      int          owner;
      int          reader;
      int          third;
      int          line_a;
      int          line_b;
      int          way;
      int unsigned owner_id;
      int unsigned reader_id;
      int unsigned reads_before;
      int unsigned cancels_before;
      bit          ok;
      string       where;

      owner  = round % NUM_CPORTS;
      reader = (owner + 1 + (round / NUM_CPORTS) % (NUM_CPORTS - 1)) % NUM_CPORTS;
      third  = (reader + 1) % NUM_CPORTS;
      if (third == owner) third = (third + 1) % NUM_CPORTS;
      line_a = 2 * round;
      line_b = 2 * round + 1;

      // THE ONLY DIRTY COPY
      // The owner's write-back misses in the lost set and must be written
      where = $sformatf("round %0d, write-back of port %0d in a lost set", round, owner);
      make_dirty(owner, line_a, owner_id);
      u_tb.lose_line(line_a, way);
      directed[owner].push_back('{op: D_WRITE_BACK, index: line_a});
      settle();
      expect_memory(line_a, owner_id, where);
      kept_writes++;
      reads_before = u_tb.reads_of(pool_line[line_a]);
      read_back(third, line_a, owner_id, where);
      if (u_tb.reads_of(pool_line[line_a]) != reads_before + 1) begin
        fail($sformatf("%s: %0d memory reads for a broadcast that found no data, expected 1", where,
                       u_tb.reads_of(pool_line[line_a]) - reads_before));
      end

      // THE RACE
      // The owner's write-back waits in the cluster while the reader's read unique
      // broadcasts in the lost set and takes the dirty data from the write-back buffer
      where = $sformatf("round %0d, write-back of port %0d overtaken by port %0d", round, owner,
                        reader);
      make_dirty(owner, line_b, owner_id);
      u_tb.lose_line(line_b, way);
      hold_requests[owner] = 1'b1;
      directed[owner].push_back('{op: D_WRITE_BACK, index: line_b});
      wait_directed(owner);
      cancels_before = stat_cancels;
      reads_before = u_tb.reads_of(pool_line[line_b]);
      directed[reader].push_back('{op: D_READ_UNIQUE, index: line_b});
      wait_state(reader, line_b, LS_E, ok);
      if (!ok) fail($sformatf("%s: the read unique was not granted", where));
      if (line_state[owner][line_b] != LS_I || stat_cancels == cancels_before) begin
        fail($sformatf("%s: the broadcast did not take the line from the write-back buffer (%s)",
                       where, line_state[owner][line_b].name()));
      end
      if (line_id[reader][line_b] != owner_id) begin
        fail($sformatf("%s: reader got value %0d, the write-back buffer held %0d", where,
                       line_id[reader][line_b], owner_id));
      end
      if (u_tb.reads_of(pool_line[line_b]) != reads_before) begin
        fail($sformatf("%s: memory read although the snoop returned dirty data", where));
      end

      if (round % 2 == 0) begin
        // The newer value reaches memory first, then the cancelled write-back misses
        directed[reader].push_back('{op: D_STORE, index: line_b});
        directed[reader].push_back('{op: D_WRITE_BACK, index: line_b});
        u_tb.wait_port_idle(reader, 40, WAIT_LIMIT);
        reader_id = line_id[reader][line_b];
        expect_memory(line_b, reader_id, {where, ", before the cancelled data"});
        hold_requests[owner] = 1'b0;
        settle();
        cancelled_after_newer++;
      end else begin
        // The cancelled write-back hits the reader's entry, and the newer value follows
        hold_requests[owner] = 1'b0;
        u_tb.wait_port_idle(owner, 40, WAIT_LIMIT);
        directed[reader].push_back('{op: D_STORE, index: line_b});
        directed[reader].push_back('{op: D_WRITE_BACK, index: line_b});
        settle();
        reader_id = line_id[reader][line_b];
        cancelled_before_newer++;
      end
      expect_memory(line_b, reader_id, where);
      read_back(third, line_b, reader_id, where);
    end
    $display("tb_top_lost_writeback: %0d rounds, %0d uncancelled write-backs written in a lost set, %0d cancelled write-backs after the newer write-back, %0d before it",
             ROUNDS, kept_writes, cancelled_after_newer, cancelled_before_newer);

    u_tb.check_protocol_errors();
    u_tb.exit_all(20000);
    settle();
    u_tb.check_final_memory();
    u_tb.report_figures("tb_top_lost_writeback");
    u_tb.finish_test("tb_top_lost_writeback");
  end

endmodule
