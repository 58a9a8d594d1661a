// Uncorrectable errors in a full set with dirty owners, broadcast misses with dirty victims, then the software rebuild.
module tb_top_lost_owner;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam int unsigned SET_LINES = NUM_WAYS + 2;  // two more lines than ways
  localparam int unsigned OTHER_LINES = 32;
  localparam int unsigned LOST_MISSES = 6;
  localparam int unsigned RANDOM_CYCLES = 4000;
  localparam int unsigned REG_IRQ_STATUS = 16'h0010;

  // Runs when +test names this module
  bit selected = test_selected("tb_top_lost_owner");

  int          mei[$];
  int unsigned last_value[int];
  slice_idx_t  the_slice;
  set_t        the_set;

  // Snoops to lines other than the one requested, during a broadcast miss
  bit          watch = 1'b0;
  line_addr_t  watch_line;
  line_addr_t  other_snooped[$];

  always @(posedge u_tb.clk) if (selected) begin
    if (watch) begin
      for (int p = 0; p < NUM_CPORTS; p++) begin
        if (u_tb.hn_cl_snp_valid[p] === 1'b1 && line_of(u_tb.hn_cl_snp[p].addr) != watch_line) begin
          line_addr_t line;
          line = line_of(u_tb.hn_cl_snp[p].addr);
          if (!(line inside {other_snooped})) other_snooped.push_back(line);
        end
      end
    end
  end

  task automatic settle();
    u_tb.quiesce(60, 10000);
  endtask

  task automatic store(int port, int index);
    directed[port].push_back('{op: D_STORE, index: index});
    settle();
    last_value[index] = line_id[port][index];
  endtask

  // A reader that holds the line afterwards must hold the last value written
  task automatic expect_value(int port, int index, string where);
    if (line_state[port][index] != LS_I && line_id[port][index] != last_value[index]) begin
      fail($sformatf("%s: port %0d holds value %0d of line 0x%0h, the last write was %0d", where,
                     port, line_id[port][index], pool_line[index], last_value[index]));
    end
  endtask

  function automatic int holder_in(int index, line_state_e state);
    for (int p = 0; p < NUM_CPORTS; p++) begin
      if (line_state[p][index] == state) return p;
    end
    return -1;
  endfunction

  // The preferred port, or the next one that does not hold the line
  function automatic int not_holding(int index, int preferred);
    for (int k = 0; k < NUM_CPORTS; k++) begin
      int p;
      p = (preferred + k) % NUM_CPORTS;
      if (line_state[p][index] == LS_I) return p;
    end
    return -1;
  endfunction

  task automatic read_ue_info(output logic [31:0] value);
    bit slverr;
    u_tb.apb_read(16'(16'h2000 + 16'h100 * the_slice + 16'h14), value, slverr);
    if (slverr) fail("UE_INFO read refused");
  endtask

  task automatic expect_ue_info(bit set_state, int way, bit overflow, string where);
    logic [31:0] value;
    read_ue_info(value);
    if (value[0] !== 1'b1 || value[1] !== overflow || value[2] !== set_state ||
        (!set_state && value[7:4] !== 4'(way)) || value[16+:SET_W] !== the_set) begin
      fail($sformatf("%s: UE_INFO 0x%08h, expected VALID, OVERFLOW %0d, SET_STATE %0d%s, set %0d",
                     where, value, overflow, set_state,
                     set_state ? "" : $sformatf(", way %0d", way), the_set));
    end
  endtask

  task automatic clear_ue_info();
    logic [31:0] value;
    bit slverr;
    u_tb.apb_write(16'(16'h2000 + 16'h100 * the_slice + 16'h14), 32'h1, slverr);
    read_ue_info(value);
    if (value[0] !== 1'b0) fail($sformatf("UE_INFO 0x%08h after the clearing write", value));
  endtask

  task automatic expect_lost_flag(bit expected, string where);
    logic [31:0] value;
    bit ok;
    u_tb.read_set_state(int'(the_slice), int'(the_set), value, ok);
    if (!ok || value[15] !== expected) begin
      fail($sformatf("%s: DBG_SETSTATE 0x%08h, lost flag expected %0d", where, value, expected));
    end
  endtask

  task automatic expect_full_set(string where);
    int count;
    u_tb.valid_ways(int'(the_slice), int'(the_set), count);
    if (count != NUM_WAYS) fail($sformatf("%s: %0d of %0d ways valid", where, count, NUM_WAYS));
  endtask

  initial if (selected) begin
    line_addr_t  lines[$];
    int          owner_mei;
    int          reader_mei;
    int          nonalloc_mei;
    int          way_mei;
    int          way_mesi;
    int          dirty_victims;
    int          victims;
    int unsigned reads_before;
    logic [31:0] value;
    bit          slverr;

    for (int p = 0; p < NUM_CPORTS; p++) if (CPORT_IS_MEI[p]) mei.push_back(p);
    owner_mei = mei[0];
    reader_mei = -1;
    nonalloc_mei = -1;
    foreach (mei[i]) begin
      if (!CPORT_READ_NONALLOC[mei[i]] && (reader_mei < 0 || reader_mei == owner_mei)) begin
        reader_mei = mei[i];
      end
      if (CPORT_READ_NONALLOC[mei[i]] && nonalloc_mei < 0) nonalloc_mei = mei[i];
    end

    // One set of one slice, and other lines for the traffic after the rebuild
    the_slice = slice_idx_t'($urandom_range(NUM_SLICES - 1));
    the_set = set_t'($urandom());
    for (int i = 0; i < SET_LINES; i++) lines.push_back(line_from(the_slice, the_set, tag_t'(i + 1)));
    while (lines.size() < SET_LINES + OTHER_LINES) begin
      line_addr_t line;
      line = line_addr_t'({$urandom(), $urandom()}) & line_addr_t'(34'h0_00FF_FFFF);
      if (!(slice_of(line) == the_slice && set_of(line) == the_set) && !(line inside {lines})) begin
        lines.push_back(line);
      end
    end
    pool_build(lines);
    foreach (pool_line[i]) last_value[i] = 0;
    cfg_eager_first = 1'b0;
    cfg_snoop_delay_max = 4;
    cfg_check_read_order = 1'b1;
    u_tb.set_timeout(INIT_CYCLES + RANDOM_CYCLES + 200000);
    u_tb.reset_home(5);

    // LOST_CLEAR is refused during init and for a slice or set the build does not have
    u_tb.apb_write(16'h0050, {6'b0, 2'(the_slice), 14'b0, 10'(the_set)}, slverr);
    if (!slverr) fail("LOST_CLEAR accepted before INIT_DONE");
    u_tb.wait_links(INIT_CYCLES + 3000);
    if (NUM_SLICES < 4) begin
      u_tb.apb_write(16'h0050, {6'b0, 2'(NUM_SLICES), 14'b0, 10'(the_set)}, slverr);
      if (!slverr) fail($sformatf("LOST_CLEAR of slice %0d accepted", NUM_SLICES));
    end
    if (NUM_SETS < 1024) begin
      u_tb.apb_write(16'h0050, {6'b0, 2'(the_slice), 14'b0, 10'(NUM_SETS)}, slverr);
      if (!slverr) fail($sformatf("LOST_CLEAR of set %0d accepted", NUM_SETS));
    end
    $display("tb_top_lost_owner: slice %0d set %0d, MEI owner %0d, MEI reader %0d", the_slice,
             the_set, owner_mei, reader_mei);

    // FULL SET
    // Line 0 dirty in a MEI port, lines 1 to 11 dirty, 12 and 13 clean unique, 14 and 15 shared
    directed[owner_mei].push_back('{op: D_READ_UNIQUE, index: 0});
    directed[0].push_back('{op: D_READ_UNIQUE, index: 1});
    for (int i = 2; i < 14; i++) directed[i % NUM_CPORTS].push_back('{op: D_READ_UNIQUE, index: i});
    settle();
    store(owner_mei, 0);
    for (int i = 1; i < 12; i++) store(holder_in(i, LS_E), i);
    for (int i = 14; i < 16; i++) directed[0].push_back('{op: D_READ_SHARED, index: i});
    settle();
    for (int i = 14; i < 16; i++) directed[1].push_back('{op: D_READ_SHARED, index: i});
    settle();
    expect_full_set("set filled");
    u_tb.check_filter_lines('{0, 1, 2, 3, 12, 14, 15});

    // UNCORRECTABLE SET STATE
    // The next lookup in the set finds it, sets the lost flag and records the error
    u_tb.inject_state_error(int'(the_slice), int'(the_set), 2);
    ihn_model_set_lost(int'(the_slice), int'(the_set), 1);
    directed[(holder_in(5, LS_M) + 1) % NUM_CPORTS].push_back('{op: D_READ_ONCE, index: 5});
    settle();
    expect_ue_info(1'b1, 0, 1'b0, "set-state error");
    expect_lost_flag(1'b1, "set-state error");
    u_tb.apb_read(REG_IRQ_STATUS, value, slverr);
    if (value[1] !== 1'b1) fail($sformatf("IRQ_STATUS 0x%08h, UE not set", value));
    clear_ue_info();

    // UNCORRECTABLE ENTRY OF A LINE DIRTY IN A MEI PORT
    // A MESI read broadcasts SNP_SHARED and must get the MEI owner's dirty data
    u_tb.lose_line(0, way_mei);
    reads_before = u_tb.reads_of(pool_line[0]);
    directed[0].push_back('{op: D_READ_SHARED, index: 0});
    settle();
    expect_ue_info(1'b0, way_mei, 1'b0, "entry error, MEI owner");
    if (line_state[0][0] != LS_S || line_state[owner_mei][0] != LS_I) begin
      fail($sformatf("lost line 0: reader in %s, MEI owner in %s, expected S and I",
                     line_state[0][0].name(), line_state[owner_mei][0].name()));
    end
    expect_value(0, 0, "lost line read from its MEI owner");
    if (u_tb.reads_of(pool_line[0]) != reads_before) fail("lost line 0 read from memory although its owner returned dirty data");

    // UNCORRECTABLE ENTRY OF A LINE DIRTY IN A MESI PORT
    // A MEI read broadcasts SNP_UNIQUE; the record keeps the first error and overflows
    u_tb.lose_line(1, way_mesi);
    reads_before = u_tb.reads_of(pool_line[1]);
    directed[reader_mei].push_back('{op: D_READ_SHARED, index: 1});
    settle();
    expect_ue_info(1'b0, way_mei, 1'b1, "second entry error");
    clear_ue_info();
    if (line_state[reader_mei][1] != LS_E || line_state[0][1] != LS_I) begin
      fail($sformatf("lost line 1: MEI reader in %s, MESI owner in %s, expected E and I",
                     line_state[reader_mei][1].name(), line_state[0][1].name()));
    end
    expect_value(reader_mei, 1, "lost line read from its MESI owner");
    if (u_tb.reads_of(pool_line[1]) != reads_before) fail("lost line 1 read from memory although its owner returned dirty data");
    expect_full_set("lost lines allocated again");

    // READS OF THE OTHER LINES OF THE LOST SET
    for (int i = 2; i < 8; i++) begin
      directed[(holder_in(i, LS_M) + 1) % NUM_CPORTS].push_back('{op: D_READ_SHARED, index: i});
    end
    directed[not_holding(12, holder_in(12, LS_E) + 2)].push_back('{op: D_READ_UNIQUE, index: 12});
    if (nonalloc_mei >= 0) begin
      for (int i = 8; i < 12; i++) begin
        if (line_state[nonalloc_mei][i] == LS_I) begin
          directed[nonalloc_mei].push_back('{op: D_READ_SHARED, index: i});
          break;
        end
      end
    end
    directed[not_holding(14, reader_mei)].push_back('{op: D_READ_UNIQUE, index: 14});
    settle();
    for (int p = 0; p < NUM_CPORTS; p++) begin
      for (int i = 0; i < NUM_WAYS; i++) expect_value(p, i, "read in the lost set");
    end
    expect_full_set("reads in the lost set");

    // BROADCAST MISSES IN THE FULL LOST SET, EACH WITH A VICTIM
    // Unique holders write their lines first, so that most victims are dirty
    for (int i = 0; i < SET_LINES; i++) begin
      int owner;
      owner = holder_in(i, LS_E);
      if (owner >= 0) store(owner, i);
    end
    dirty_victims = 0;
    victims = 0;
    for (int k = 0; k < LOST_MISSES; k++) begin
      int   index;
      int   requester;
      int   state;
      int   presence;
      bit   dirty_before[line_addr_t];
      index = -1;
      for (int i = SET_LINES - 1; i >= 0 && index < 0; i--) begin
        bit held;
        void'(ihn_model_dir(i, state, presence));
        held = 1'b0;
        for (int p = 0; p < NUM_CPORTS; p++) if (line_state[p][i] != LS_I) held = 1'b1;
        if (state == 0 && !held) index = i;
      end
      if (index < 0) begin
        fail($sformatf("lost miss %0d: every line of the set has an entry", k));
        break;
      end
      foreach (pool_line[i]) begin
        for (int p = 0; p < NUM_CPORTS; p++) begin
          if (line_state[p][i] inside {LS_M, LS_WB}) dirty_before[pool_line[i]] = 1'b1;
        end
      end
      requester = (k + 1) % NUM_CPORTS;
      reads_before = u_tb.reads_of(pool_line[index]);
      other_snooped.delete();
      watch_line = pool_line[index];
      watch = 1'b1;
      directed[requester].push_back('{op: D_READ_UNIQUE, index: index});
      settle();
      watch = 1'b0;
      expect_value(requester, index, $sformatf("lost miss %0d", k));
      if (line_state[requester][index] != LS_E) begin
        fail($sformatf("lost miss %0d: requester holds line 0x%0h in %s", k, pool_line[index],
                       line_state[requester][index].name()));
      end
      if (u_tb.reads_of(pool_line[index]) != reads_before + 1) begin
        fail($sformatf("lost miss %0d: %0d memory reads of a line no cache held, expected 1", k,
                       u_tb.reads_of(pool_line[index]) - reads_before));
      end
      if (other_snooped.size() != 1) begin
        fail($sformatf("lost miss %0d in a full set back-invalidated %0d lines, expected one", k,
                       other_snooped.size()));
      end
      foreach (other_snooped[i]) begin
        victims++;
        if (dirty_before.exists(other_snooped[i])) dirty_victims++;
        $display("lost miss %0d: line 0x%0h by port %0d, victim 0x%0h %s", k, pool_line[index],
                 requester, other_snooped[i], dirty_before.exists(other_snooped[i]) ? "dirty" : "clean");
      end
      expect_full_set($sformatf("lost miss %0d", k));
    end
    if (dirty_victims == 0) fail("no dirty victim was back-invalidated by a broadcast miss");

    // REBUILD
    // Every cluster writes back and evicts every line of the set, then software clears the flag
    for (int p = 0; p < NUM_CPORTS; p++) begin
      for (int i = 0; i < SET_LINES; i++) begin
        if (line_state[p][i] != LS_I) directed[p].push_back('{op: D_EVICT, index: i});
      end
    end
    settle();
    for (int p = 0; p < NUM_CPORTS; p++) begin
      for (int i = 0; i < SET_LINES; i++) begin
        if (line_state[p][i] != LS_I) fail($sformatf("port %0d still holds line %0d after cleaning", p, i));
      end
    end
    expect_lost_flag(1'b1, "before the rebuild");
    u_tb.clear_lost_flag(int'(the_slice), int'(the_set));
    expect_lost_flag(1'b0, "after LOST_CLEAR");
    read_ue_info(value);
    if (value[0] !== 1'b0) fail($sformatf("UE_INFO 0x%08h after the rebuild", value));

    // TRAFFIC AFTER THE REBUILD
    // Every line of the set written by one port and read by the next, with victims
    for (int i = 0; i < SET_LINES; i++) begin
      directed[i % NUM_CPORTS].push_back('{op: D_READ_UNIQUE, index: i});
      settle();
      if (line_state[i % NUM_CPORTS][i] != LS_E) begin
        fail($sformatf("line %0d after the rebuild: read unique left port %0d in %s", i,
                       i % NUM_CPORTS, line_state[i % NUM_CPORTS][i].name()));
      end else begin
        expect_value(i % NUM_CPORTS, i, "read unique after the rebuild");
        store(i % NUM_CPORTS, i);
      end
    end
    for (int i = 0; i < SET_LINES; i++) begin
      int reader;
      reader = not_holding(i, i + 1);
      if (reader >= 0) directed[reader].push_back('{op: D_READ_SHARED, index: i});
    end
    settle();
    for (int p = 0; p < NUM_CPORTS; p++) begin
      for (int i = 0; i < SET_LINES; i++) expect_value(p, i, "read after the rebuild");
    end
    begin
      int all_lines[$];
      for (int i = 0; i < SET_LINES; i++) all_lines.push_back(i);
      u_tb.check_filter_lines(all_lines);
    end

    // CORRECTABLE AND UNCORRECTABLE ERRORS MET BY ONE LOOKUP
    // One way gets a single flip and another a double flip, and one read in the set meets both
    begin
      int          found[$];
      int          ways[$];
      int          reader;
      int          lost_way;
      logic [31:0] ce_before;
      logic [31:0] ce_after;
      logic [31:0] irq;
      for (int i = 0; i < SET_LINES && found.size() < 3; i++) begin
        int way;
        u_tb.find_way(pool_line[i], way);
        if (way >= 0 && (found.size() < 2 || not_holding(i, 1) >= 0)) begin
          found.push_back(i);
          ways.push_back(way);
        end
      end
      reader = (found.size() == 3) ? not_holding(found[2], 1) : -1;
      if (reader < 0) begin
        fail("no three tracked lines and a reader for the combined error lookup");
      end else begin
        u_tb.apb_write(REG_IRQ_STATUS, 32'h3, slverr);
        u_tb.apb_read(16'(16'h2000 + 16'h100 * the_slice + 16'h10), ce_before, slverr);
        u_tb.inject_entry_error(int'(the_slice), int'(the_set), ways[0], 1);
        u_tb.lose_line(found[1], lost_way);
        directed[reader].push_back('{op: D_READ_SHARED, index: found[2]});
        settle();
        u_tb.apb_read(16'(16'h2000 + 16'h100 * the_slice + 16'h10), ce_after, slverr);
        u_tb.apb_read(REG_IRQ_STATUS, irq, slverr);
        if (ce_after != ce_before + 1) begin
          fail($sformatf("combined errors: CE_COUNT went from %0d to %0d, expected one correction",
                         ce_before, ce_after));
        end
        expect_ue_info(1'b0, ways[1], 1'b0, "combined errors");
        if (irq[1:0] !== 2'b11) begin
          fail($sformatf("combined errors: IRQ_STATUS 0x%02h, expected CE and UE", irq));
        end
        expect_lost_flag(1'b1, "combined errors");
        clear_ue_info();
      end

      // Rebuilt again, as before
      for (int p = 0; p < NUM_CPORTS; p++) begin
        for (int i = 0; i < SET_LINES; i++) begin
          if (line_state[p][i] != LS_I) directed[p].push_back('{op: D_EVICT, index: i});
        end
      end
      settle();
      u_tb.clear_lost_flag(int'(the_slice), int'(the_set));
    end

    // Random traffic over the set and other lines
    cfg_hot_lines = SET_LINES;
    cfg_hot_percent = 50;
    cfg_issue_percent = 10;
    for (int p = 0; p < NUM_CPORTS; p++) begin
      cfg_max_outstanding[p] = 4;
      cfg_traffic[p] = 1'b1;
    end
    u_tb.wait_cycles(RANDOM_CYCLES);
    settle();
    u_tb.check_filter(16);
    $display("tb_top_lost_owner: %0d broadcast misses with victims, %0d of them dirty", victims,
             dirty_victims);

    u_tb.check_protocol_errors();
    u_tb.exit_all(20000);
    settle();
    u_tb.check_final_memory();
    u_tb.report_figures("tb_top_lost_owner");
    u_tb.finish_test("tb_top_lost_owner");
  end

endmodule
