// Upgrades in a lost set: each runs as a broadcast read unique with data, never as a dataless grant.
module tb_top_lost_upgrade;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam int unsigned ROUNDS = 8;
  localparam int unsigned LINES_PER_ROUND = 3;
  localparam longint unsigned WAIT_LIMIT = 6000;

  // Runs when +test names this module
  bit selected = test_selected("tb_top_lost_upgrade");

  int mesi[$];
  int mei[$];
  int unsigned last_value[int];  // last value written per line index

  task automatic settle();
    u_tb.quiesce(60, 8000);
  endtask

  function automatic int unsigned dataless_grants();
    int unsigned sum;
    sum = 0;
    for (int p = 0; p < NUM_CPORTS; p++) sum += stat_dataless[p];
    return sum;
  endfunction

  function automatic int unsigned data_upgrades();
    int unsigned sum;
    sum = 0;
    for (int p = 0; p < NUM_CPORTS; p++) sum += stat_upgrade_data[p];
    return sum;
  endfunction

  function automatic int owner_of(int index);
    for (int p = 0; p < NUM_CPORTS; p++) begin
      if (line_state[p][index] inside {LS_E, LS_M}) return p;
    end
    return -1;
  endfunction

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

  // Both MESI ports hold the line in S
  task automatic share(int a, int b, int index, string where);
    directed[a].push_back('{op: D_READ_SHARED, index: index});
    settle();
    directed[b].push_back('{op: D_READ_SHARED, index: index});
    settle();
    if (line_state[a][index] != LS_S || line_state[b][index] != LS_S) begin
      fail($sformatf("%s: sharers of line 0x%0h in %s and %s", where, pool_line[index],
                     line_state[a][index].name(), line_state[b][index].name()));
    end
  endtask

  task automatic store(int port, int index);
    directed[port].push_back('{op: D_STORE, index: index});
    settle();
    last_value[index] = line_id[port][index];
  endtask

  task automatic expect_counts(int unsigned dataless_before, int unsigned data_before,
                               int unsigned dataless_expected, int unsigned data_expected,
                               string where);
    if (dataless_grants() - dataless_before != dataless_expected ||
        data_upgrades() - data_before != data_expected) begin
      fail($sformatf("%s: %0d dataless grants and %0d upgrades answered with data, expected %0d and %0d",
                     where, dataless_grants() - dataless_before, data_upgrades() - data_before,
                     dataless_expected, data_expected));
    end
  endtask

  // A MEI port reads the line unique and must see the last value written
  task automatic read_back(int port, int index, string where);
    directed[port].push_back('{op: D_READ_UNIQUE, index: index});
    settle();
    if (line_state[port][index] == LS_I || line_id[port][index] != last_value[index]) begin
      fail($sformatf("%s: port %0d read value %0d of line 0x%0h, the last writer wrote %0d", where,
                     port, line_id[port][index], pool_line[index], last_value[index]));
    end
    directed[port].push_back('{op: D_EVICT, index: index});
    settle();
  endtask

  initial if (selected) begin
    line_addr_t lines[$];
    slice_idx_t round_slice[ROUNDS];
    set_t       round_set[ROUNDS];
    int         a;
    int         b;
    int         c;

    for (int p = 0; p < NUM_CPORTS; p++) begin
      if (CPORT_IS_MEI[p]) mei.push_back(p);
      else mesi.push_back(p);
    end
    for (int round = 0; round < ROUNDS; round++) begin
      round_slice[round] = slice_idx_t'(round % NUM_SLICES);
      round_set[round] = set_t'(37 * round + $urandom_range(30));
      for (int i = 0; i < LINES_PER_ROUND; i++) begin
        lines.push_back(line_from(round_slice[round], round_set[round], tag_t'(i + 1)));
      end
    end
    pool_build(lines);
    foreach (pool_line[i]) last_value[i] = 0;
    cfg_eager_first = 1'b0;
    cfg_snoop_delay_max = 5;
    cfg_check_read_order = 1'b1;
    u_tb.set_timeout(INIT_CYCLES + ROUNDS * 16000 + 60000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);
    if (mesi.size() < 2 || mei.size() < 1) begin
      fail($sformatf("this build has %0d MESI ports, two upgraders need two", mesi.size()));
      u_tb.finish_test("tb_top_lost_upgrade");
    end
    a = mesi[0];
    b = mesi[1];
    c = mei[0];

    for (int round = 0; round < ROUNDS; round++) begin
      int          lost_line;
      int          hit_shared;
      int          hit_alone;
      int          way;
      int          owner;
      int unsigned dataless_before;
      int unsigned data_before;
      bit          ok;
      string       where;

      lost_line  = LINES_PER_ROUND * round;
      hit_shared = lost_line + 1;
      hit_alone  = lost_line + 2;
      where = $sformatf("round %0d, slice %0d set %0d", round, round_slice[round], round_set[round]);

      // L and M shared by both MESI ports, K by one alone
      share(a, b, lost_line, where);
      share(a, b, hit_shared, where);
      share(a, b, hit_alone, where);
      directed[b].push_back('{op: D_EVICT, index: hit_alone});
      settle();

      // L's entry is lost, and the set with it
      u_tb.lose_line(lost_line, way);

      dataless_before = dataless_grants();
      data_before = data_upgrades();
      if (round % 2 == 0) begin
        // Both upgrade at once
        directed[a].push_back('{op: D_UPGRADE, index: lost_line});
        directed[b].push_back('{op: D_UPGRADE, index: lost_line});
        settle();
        expect_counts(dataless_before, data_before, 0, 2, {where, ", racing upgrades of the lost line"});
        owner = owner_of(lost_line);
        if (owner < 0) begin
          fail($sformatf("%s: no port owns the lost line after both upgrades", where));
        end else begin
          store(owner, lost_line);
        end
      end else begin
        // B's upgrade waits in its cluster until A has upgraded and written
        hold_requests[b] = 1'b1;
        directed[b].push_back('{op: D_UPGRADE, index: lost_line});
        wait_directed(b);
        directed[a].push_back('{op: D_UPGRADE, index: lost_line});
        wait_state(a, lost_line, LS_E, ok);
        if (!ok) fail($sformatf("%s: the first upgrade was not granted", where));
        directed[a].push_back('{op: D_STORE, index: lost_line});
        wait_directed(a);
        last_value[lost_line] = line_id[a][lost_line];
        if (line_state[b][lost_line] != LS_I) begin
          fail($sformatf("%s: the broadcast of the first upgrade left port %0d in %s", where, b,
                         line_state[b][lost_line].name()));
        end
        hold_requests[b] = 1'b0;
        settle();
        expect_counts(dataless_before, data_before, 0, 2, {where, ", upgrades of the lost line in turn"});
        if (line_state[b][lost_line] != LS_E || line_id[b][lost_line] != last_value[lost_line]) begin
          fail($sformatf("%s: the second upgrade holds value %0d in %s, the first writer wrote %0d",
                         where, line_id[b][lost_line], line_state[b][lost_line].name(),
                         last_value[lost_line]));
        end
        store(b, lost_line);
      end

      // An upgrade that hits a valid S entry of the lost set still gets data
      dataless_before = dataless_grants();
      data_before = data_upgrades();
      directed[a].push_back('{op: D_UPGRADE, index: hit_shared});
      settle();
      expect_counts(dataless_before, data_before, 0, 1, {where, ", upgrade hitting S with two sharers"});
      if (line_state[b][hit_shared] != LS_I) begin
        fail($sformatf("%s: the other sharer kept the line in %s", where,
                       line_state[b][hit_shared].name()));
      end
      if (line_state[a][hit_shared] == LS_E) store(a, hit_shared);

      dataless_before = dataless_grants();
      data_before = data_upgrades();
      directed[a].push_back('{op: D_UPGRADE, index: hit_alone});
      settle();
      expect_counts(dataless_before, data_before, 0, 1, {where, ", upgrade of the only sharer"});
      if (line_state[a][hit_alone] == LS_E) store(a, hit_alone);

      // Another port sees the last writer's value
      read_back(c, lost_line, where);
      read_back(c, hit_shared, where);
    end

    // Every cache cleans the lines, then software clears each lost flag
    for (int p = 0; p < NUM_CPORTS; p++) begin
      foreach (pool_line[i]) begin
        if (line_state[p][i] != LS_I) directed[p].push_back('{op: D_EVICT, index: i});
      end
    end
    settle();
    for (int round = 0; round < ROUNDS; round++) begin
      logic [31:0] value;
      bit          ok;
      u_tb.read_set_state(int'(round_slice[round]), int'(round_set[round]), value, ok);
      if (!ok || value[15] !== 1'b1) begin
        fail($sformatf("round %0d: DBG_SETSTATE 0x%08h, lost flag not set", round, value));
      end
      u_tb.clear_lost_flag(int'(round_slice[round]), int'(round_set[round]));
      u_tb.read_set_state(int'(round_slice[round]), int'(round_set[round]), value, ok);
      if (!ok || value[15] !== 1'b0) begin
        fail($sformatf("round %0d: DBG_SETSTATE 0x%08h after LOST_CLEAR", round, value));
      end
    end

    // With the flag clear a sharer's upgrade is granted without data again
    for (int round = 0; round < ROUNDS; round++) begin
      int unsigned dataless_before;
      int unsigned data_before;
      string       where;
      where = $sformatf("round %0d after the rebuild", round);
      share(a, b, LINES_PER_ROUND * round, where);
      dataless_before = dataless_grants();
      data_before = data_upgrades();
      directed[a].push_back('{op: D_UPGRADE, index: LINES_PER_ROUND * round});
      settle();
      expect_counts(dataless_before, data_before, 1, 0, where);
      if (line_state[a][LINES_PER_ROUND * round] == LS_E) store(a, LINES_PER_ROUND * round);
    end
    $display("tb_top_lost_upgrade: %0d rounds between ports %0d and %0d, %0d upgrades answered with data, %0d dataless grants",
             ROUNDS, a, b, data_upgrades(), dataless_grants());

    u_tb.check_protocol_errors();
    u_tb.exit_all(20000);
    settle();
    u_tb.check_final_memory();
    u_tb.report_figures("tb_top_lost_upgrade");
    u_tb.finish_test("tb_top_lost_upgrade");
  end

endmodule
