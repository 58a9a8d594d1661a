// Smoke test of the snoop filter pipeline: init, allocation, hits, victims and errors.
module tb_sf_smoke;
  import ihn_pkg::*;

  localparam int unsigned MAX_REPORTS = 20;
  localparam int unsigned INIT_TIMEOUT = 2 * NUM_SETS + 16;
  localparam cport_vec_t ALL_PORTS = '1;

  typedef logic [ENTRY_CODE_W-1:0] entry_code_t;
  typedef logic [SETSTATE_CODE_W-1:0] state_code_t;
  typedef logic [PLRU_W-1:0] plru_t;

  // DUT
  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  pipe_op_t     op_s0 = '0;
  pipe_op_t     op_s1;
  pipe_op_t     op_s2;
  pipe_op_t     op_s3;
  pipe_op_t     op_s4;
  pipe_op_t     op_s5;
  way_vec_t     locked_ways = '0;
  cport_vec_t   domain = ALL_PORTS;
  sf_lookup_t   lookup_s4;
  sf_write_t    write_s5 = '0;
  logic         init_done;
  slc_dbg_rsp_t dbg_rsp;
  logic         ce;
  logic         ue;
  set_t         ue_set;
  way_t         ue_way;
  logic         ue_set_state;

  ihn_sf u_sf (
      .clk                  (clk),
      .rst_n                (rst_n),
      .arb_sf_op_s0         (op_s0),
      .sf_op_s1             (op_s1),
      .sf_op_s2             (op_s2),
      .sf_op_s3             (op_s3),
      .sf_op_s4             (op_s4),
      .sf_op_s5             (op_s5),
      .trk_sf_locked_ways_s2(locked_ways),
      .regs_sf_domain       (domain),
      .sf_dec_lookup_s4     (lookup_s4),
      .dec_sf_write_s5      (write_s5),
      .sf_arb_init_done     (init_done),
      .sf_regs_dbg_rsp      (dbg_rsp),
      .sf_regs_ce           (ce),
      .sf_regs_ue           (ue),
      .sf_regs_ue_set       (ue_set),
      .sf_regs_ue_way       (ue_way),
      .sf_regs_ue_set_state (ue_set_state),
      .regs_sf_sweep        ('0),
      .regs_sf_silent       ('0),
      .sf_regs_ce_ways      (),
      .sf_regs_ue_more      (),
      .sf_regs_exerr        (),
      .sf_regs_exerr_count  (),
      .sf_regs_exerr_line   ()
  );

  always #5 clk = ~clk;

  // CHECKS
  int unsigned errors = 0;

  function automatic void report(string message);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $error("%s", message);
    end
  endfunction

  // ERROR REPORT MONITOR
  int unsigned                       ce_count = 0;
  int unsigned                       ue_count = 0;
  int unsigned                       dbg_count = 0;
  set_t                              last_ue_set;
  way_t                              last_ue_way;
  logic                              last_ue_set_state;
  logic        [   ENTRY_CODE_W-1:0] last_dbg_entry;
  logic        [SETSTATE_CODE_W-1:0] last_dbg_state;

  always @(posedge clk) begin
    if (rst_n) begin
      if (ce) begin
        ce_count++;
      end
      if (ue) begin
        ue_count++;
        last_ue_set = ue_set;
        last_ue_way = ue_way;
        last_ue_set_state = ue_set_state;
      end
      if (dbg_rsp.valid) begin
        dbg_count++;
        last_dbg_entry = dbg_rsp.entry_code;
        last_dbg_state = dbg_rsp.state_code;
      end
    end
  end

  // BACKDOOR
  // Words are read straight from the flop arrays of the RAM wrappers and written by
  // forcing a wrapper's write port for one idle cycle.
  set_t        peek_set = '0;
  entry_code_t peek_code       [NUM_WAYS];
  state_code_t peek_state_code;
  set_t        poke_state_set;
  state_code_t poke_state_code;

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_backdoor
    set_t        poke_set;
    entry_code_t poke_code;

    assign peek_code[w] = u_sf.g_way[w].u_bank.g_flop.word_q[peek_set];

    task automatic poke(set_t set, entry_code_t code);
      @(negedge clk);
      poke_set  = set;
      poke_code = code;
      force u_sf.g_way[w].u_bank.wr_en = 1'b1;
      force u_sf.g_way[w].u_bank.wr_addr = poke_set;
      force u_sf.g_way[w].u_bank.wr_data = poke_code;
      @(negedge clk);
      release u_sf.g_way[w].u_bank.wr_en;
      release u_sf.g_way[w].u_bank.wr_addr;
      release u_sf.g_way[w].u_bank.wr_data;
      // The wrapper writes one cycle after its write port
      @(negedge clk);
    endtask
  end

  assign peek_state_code = u_sf.u_state_ram.g_flop.word_q[peek_set];

  task automatic poke_state(set_t set, state_code_t code);
    @(negedge clk);
    poke_state_set  = set;
    poke_state_code = code;
    force u_sf.u_state_ram.wr_en = 1'b1;
    force u_sf.u_state_ram.wr_addr = poke_state_set;
    force u_sf.u_state_ram.wr_data = poke_state_code;
    @(negedge clk);
    release u_sf.u_state_ram.wr_en;
    release u_sf.u_state_ram.wr_addr;
    release u_sf.u_state_ram.wr_data;
    // The wrapper writes one cycle after its write port
    @(negedge clk);
  endtask

  task automatic peek(set_t set, output entry_code_t codes[NUM_WAYS], output state_code_t state);
    peek_set = set;
    #1;
    codes = peek_code;
    state = peek_state_code;
  endtask

  // Flip bits of one stored way, then of the set-state word
  task automatic flip_way(set_t set, way_t way, entry_code_t mask);
    entry_code_t codes [NUM_WAYS];
    state_code_t state;
    peek(set, codes, state);
    case (way)
      4'd2: g_backdoor[2].poke(set, codes[2] ^ mask);
      4'd3: g_backdoor[3].poke(set, codes[3] ^ mask);
      4'd4: g_backdoor[4].poke(set, codes[4] ^ mask);
      4'd6: g_backdoor[6].poke(set, codes[6] ^ mask);
      4'd9: g_backdoor[9].poke(set, codes[9] ^ mask);
      default: report($sformatf("no backdoor for way %0d", way));
    endcase
  endtask

  task automatic flip_state(set_t set, state_code_t mask);
    entry_code_t codes [NUM_WAYS];
    state_code_t state;
    peek(set, codes, state);
    poke_state(set, state ^ mask);
  endtask

  // REFERENCE MODEL
  sf_entry_t model_entry[NUM_SETS] [NUM_WAYS];
  plru_t     model_plru [NUM_SETS];
  logic      model_lost [NUM_SETS];

  function automatic way_t model_plru_way(plru_t plru, way_vec_t locked);
    int unsigned low = 0;
    int unsigned size = NUM_WAYS;
    int unsigned node = 0;
    while (size > 1) begin
      int unsigned half = size / 2;
      logic left_open = 1'b0;
      logic right_open = 1'b0;
      logic right;
      for (int unsigned w = low; w < low + half; w++) left_open |= !locked[w];
      for (int unsigned w = low + half; w < low + size; w++) right_open |= !locked[w];
      right = plru[node];
      if (right && !right_open) right = 1'b0;
      if (!right && !left_open) right = 1'b1;
      if (right) begin
        low += half;
        node = 2 * node + 2;
      end else begin
        node = 2 * node + 1;
      end
      size = half;
    end
    return way_t'(low);
  endfunction

  function automatic void model_touch(set_t set, way_t way);
    int unsigned low = 0;
    int unsigned size = NUM_WAYS;
    int unsigned node = 0;
    while (size > 1) begin
      int unsigned half = size / 2;
      if (int'(way) < low + half) begin
        model_plru[set][node] = 1'b1;
        node = 2 * node + 1;
      end else begin
        model_plru[set][node] = 1'b0;
        low += half;
        node = 2 * node + 2;
      end
      size = half;
    end
  endfunction

  function automatic sf_lookup_t model_lookup(set_t set, tag_t tag, way_vec_t locked,
                                              cport_vec_t dom);
    sf_lookup_t result = '0;
    logic chosen = 1'b0;
    result.lost = model_lost[set];
    for (int unsigned w = 0; w < NUM_WAYS; w++) begin
      if (model_entry[set][w].state != ST_I && model_entry[set][w].tag == tag) begin
        result.hit   = 1'b1;
        result.way   = way_t'(w);
        result.entry = model_entry[set][w];
      end
    end
    result.victim_ok = (locked != '1);
    for (int unsigned w = 0; w < NUM_WAYS && !chosen; w++) begin
      if (!locked[w] && model_entry[set][w].state == ST_I) begin
        result.victim_way = way_t'(w);
        chosen = 1'b1;
      end
    end
    for (int unsigned w = 0; w < NUM_WAYS && !chosen; w++) begin
      if (!locked[w] && (model_entry[set][w].presence & dom) == '0) begin
        result.victim_way = way_t'(w);
        result.victim_entry = model_entry[set][w];
        chosen = 1'b1;
      end
    end
    if (!chosen) begin
      result.victim_way   = model_plru_way(model_plru[set], locked);
      result.victim_entry = model_entry[set][result.victim_way];
    end
    return result;
  endfunction

  // OP DRIVER
  // One op at a time: s0 in the cycle after the call, lookup sampled in s4, and
  // the write of decide, when asked for, applied in s5.
  typedef enum logic [1:0] {
    WR_NONE,
    WR_HIT,
    WR_VICTIM
  } write_kind_e;

  task automatic run_op(pipe_kind_e kind, set_t set, tag_t tag, way_t way, trk_idx_t trk,
                        write_kind_e write_kind, sf_entry_t entry, logic touch,
                        output sf_lookup_t result);
    pipe_op_t op;
    op       = '0;
    op.valid = 1'b1;
    op.kind  = kind;
    op.trk   = trk;
    op.set   = set;
    op.tag   = tag;
    op.way   = way;

    @(negedge clk);
    op_s0 = op;
    @(negedge clk);
    op_s0 = '0;
    if (op_s1 !== op) report($sformatf("s1 holds %p, expected %p", op_s1, op));
    @(negedge clk);
    if (op_s2 !== op) report($sformatf("s2 holds %p, expected %p", op_s2, op));
    @(negedge clk);
    if (op_s3 !== op) report($sformatf("s3 holds %p, expected %p", op_s3, op));
    @(negedge clk);
    if (op_s4 !== op) report($sformatf("s4 holds %p, expected %p", op_s4, op));
    result = lookup_s4;
    @(negedge clk);
    if (op_s5 !== op) report($sformatf("s5 holds %p, expected %p", op_s5, op));
    if (write_kind != WR_NONE) begin
      write_s5.valid = 1'b1;
      write_s5.way = (write_kind == WR_HIT) ? result.way : result.victim_way;
      write_s5.entry = entry;
      write_s5.touch = touch;
      model_entry[set][write_s5.way] = entry;
      if (touch) model_touch(set, write_s5.way);
    end
    @(negedge clk);
    // Decide holds the rest of its last write, as its flops do
    write_s5.valid = 1'b0;
    if (op_s1.valid || op_s2.valid || op_s3.valid || op_s4.valid || op_s5.valid) begin
      report("pipeline not empty after one op");
    end
    // The RAM write lands one cycle after s5
    @(negedge clk);
  endtask

  function automatic void compare(string what, sf_lookup_t got, sf_lookup_t expected);
    logic bad = 1'b0;
    bad |= (got.hit !== expected.hit) || (got.lost !== expected.lost);
    bad |= (got.victim_ok !== expected.victim_ok);
    if (expected.hit) bad |= (got.way !== expected.way) || (got.entry !== expected.entry);
    if (expected.victim_ok) begin
      bad |= (got.victim_way !== expected.victim_way);
      bad |= (got.victim_entry !== expected.victim_entry);
    end
    if (bad) report($sformatf("%s: lookup %p, expected %p", what, got, expected));
  endfunction

  // Lookup with an optional write, checked against the model and a hand-derived victim
  task automatic lookup(string what, set_t set, tag_t tag, write_kind_e write_kind,
                        sf_entry_t entry, logic touch, int expected_victim,
                        output sf_lookup_t result);
    sf_lookup_t expected;
    expected = model_lookup(set, tag, locked_ways, domain);
    run_op(PK_NEW, set, tag, '0, trk_idx_t'(set), write_kind, entry, touch, result);
    compare(what, result, expected);
    if (expected_victim >= 0 && result.victim_way !== way_t'(expected_victim)) begin
      report($sformatf("%s: victim way %0d, expected %0d", what, result.victim_way, expected_victim
             ));
    end
  endtask

  function automatic sf_entry_t make_entry(tag_t tag, state_e state, cport_vec_t presence);
    return '{tag: tag, state: state, presence: presence};
  endfunction

  function automatic void expect_counts(string what, int unsigned ce_expected,
                                        int unsigned ue_expected);
    if (ce_count != ce_expected || ue_count != ue_expected) begin
      report($sformatf(
             "%s: %0d corrected and %0d uncorrectable reports, expected %0d and %0d",
             what,
             ce_count,
             ue_count,
             ce_expected,
             ue_expected
             ));
    end
  endfunction

  // TEST
  localparam set_t SET_A = set_t'(5);
  localparam set_t SET_B = set_t'(9);
  localparam tag_t TAG_BASE = tag_t'('h100);
  localparam cport_vec_t SHARERS = cport_vec_t'(3);

  initial begin
    sf_lookup_t result;
    sf_entry_t entry;
    entry_code_t codes[NUM_WAYS];
    entry_code_t codes_after[NUM_WAYS];
    state_code_t state;
    state_code_t state_after;
    int unsigned cycles;
    int unsigned ce_expected;
    int unsigned ue_expected;

    ce_expected = 0;
    ue_expected = 0;
    for (int unsigned s = 0; s < NUM_SETS; s++) begin
      model_plru[s] = '0;
      model_lost[s] = 1'b0;
      for (int unsigned w = 0; w < NUM_WAYS; w++) model_entry[s][w] = '0;
    end

    // INIT
    repeat (3) @(negedge clk);
    rst_n  = 1'b1;
    cycles = 0;
    while (!init_done && cycles < INIT_TIMEOUT) begin
      @(posedge clk);
      #1;
      cycles++;
    end
    if (cycles != NUM_SETS)
      report($sformatf("init took %0d cycles, expected %0d", cycles, NUM_SETS));
    for (int unsigned s = 0; s < NUM_SETS; s++) begin
      peek(set_t'(s), codes, state);
      if (state !== '0) report($sformatf("set %0d: set state %h after init", s, state));
      for (int unsigned w = 0; w < NUM_WAYS; w++) begin
        if (codes[w] !== '0) report($sformatf("set %0d way %0d: %h after init", s, w, codes[w]));
      end
    end

    // ALLOCATION INTO INVALID WAYS, LOWEST FIRST
    for (int unsigned i = 0; i < NUM_WAYS; i++) begin
      entry = make_entry(TAG_BASE + tag_t'(i), ST_S, SHARERS);
      lookup("allocate", SET_A, entry.tag, WR_VICTIM, entry, 1'b1, i, result);
      if (result.hit || result.victim_entry !== '0) report("allocation into a used way");
    end

    // HITS
    for (int unsigned i = 0; i < NUM_WAYS; i++) begin
      lookup("hit", SET_A, TAG_BASE + tag_t'(i), WR_NONE, '0, 1'b0, -1, result);
      if (!result.hit || result.way !== way_t'(i)) report($sformatf("tag %0d missed", i));
    end

    // PSEUDO-LRU
    // After touching ways 0 to 15 in order the tree points at way 0, and after a
    // further touch of way 0 at way 8.
    lookup("plru after fill", SET_A, tag_t'('h200), WR_NONE, '0, 1'b0, 0, result);
    entry = make_entry(TAG_BASE, ST_S, SHARERS);
    lookup("touch way 0", SET_A, TAG_BASE, WR_HIT, entry, 1'b1, 0, result);
    lookup("plru after touch", SET_A, tag_t'('h200), WR_NONE, '0, 1'b0, 8, result);

    // LOCKED WAYS
    locked_ways = way_vec_t'(1) << 8;
    lookup("way 8 locked", SET_A, tag_t'('h200), WR_NONE, '0, 1'b0, 9, result);
    locked_ways = 16'h0f00;
    lookup("ways 8 to 11 locked", SET_A, tag_t'('h200), WR_NONE, '0, 1'b0, 12, result);
    locked_ways = ~(way_vec_t'(1) << 3);
    lookup("only way 3 free", SET_A, tag_t'('h200), WR_NONE, '0, 1'b0, 3, result);
    locked_ways = '1;
    lookup("all locked", SET_A, tag_t'('h200), WR_NONE, '0, 1'b0, -1, result);
    if (result.victim_ok) report("victim offered with every way locked");
    locked_ways = '0;

    // WAYS WITHOUT SHARERS IN THE DOMAIN
    entry = make_entry(TAG_BASE + tag_t'(12), ST_UD, cport_vec_t'(1) << (NUM_CPORTS - 1));
    lookup("owner outside", SET_A, entry.tag, WR_HIT, entry, 1'b0, -1, result);
    domain = ALL_PORTS >> 1;
    lookup("shareless way", SET_A, tag_t'('h200), WR_NONE, '0, 1'b0, 12, result);
    domain = ALL_PORTS;
    lookup("shareless way back in domain", SET_A, tag_t'('h200), WR_NONE, '0, 1'b0, 8, result);

    // BACK-TO-BACK OPS
    // Four misses in four sets, one per cycle, each checked in its own s4 cycle.
    fork
      begin
        for (int unsigned i = 0; i < 4; i++) begin
          @(negedge clk);
          op_s0 = '0;
          op_s0.valid = 1'b1;
          op_s0.kind = PK_NEW;
          op_s0.set = set_t'(20 + i);
          op_s0.tag = tag_t'('h300 + i);
        end
        @(negedge clk);
        op_s0 = '0;
      end
      begin
        @(negedge clk);
        repeat (4) @(negedge clk);
        for (int unsigned i = 0; i < 4; i++) begin
          if (!op_s4.valid || op_s4.set !== set_t'(20 + i) || op_s4.tag !== tag_t'('h300 + i)) begin
            report($sformatf("back-to-back op %0d not in s4 four cycles after s0", i));
          end
          compare("back-to-back", lookup_s4, model_lookup(
                  set_t'(20 + i), tag_t'('h300 + i), '0, ALL_PORTS));
          @(negedge clk);
        end
      end
    join
    repeat (2) @(negedge clk);

    // CORRECTABLE ERRORS
    // A data bit of a hit way, a check bit of another way and a bit of the set-state
    // word, each corrected in the lookup and written back in s5.
    peek(SET_A, codes, state);
    flip_way(SET_A, 4'd3, entry_code_t'(1) << 7);
    lookup("corrected hit", SET_A, TAG_BASE + tag_t'(3), WR_NONE, '0, 1'b0, -1, result);
    ce_expected++;
    expect_counts("corrected hit", ce_expected, ue_expected);
    flip_way(SET_A, 4'd9, entry_code_t'(1) << 35);
    lookup("corrected check bit", SET_A, tag_t'('h200), WR_NONE, '0, 1'b0, 8, result);
    ce_expected++;
    expect_counts("corrected check bit", ce_expected, ue_expected);
    flip_state(SET_A, state_code_t'(1) << 2);
    lookup("corrected set state", SET_A, tag_t'('h200), WR_NONE, '0, 1'b0, 8, result);
    ce_expected++;
    expect_counts("corrected set state", ce_expected, ue_expected);
    peek(SET_A, codes_after, state_after);
    if (codes_after != codes || state_after != state) report("corrections not written back");

    // UNCORRECTABLE ERROR IN A WAY
    // The way reads as invalid, is the first free victim, and is written invalid.
    flip_way(SET_A, 4'd4, entry_code_t'(3));
    model_entry[SET_A][4] = '0;
    model_lost[SET_A] = 1'b1;
    lookup("lost way", SET_A, TAG_BASE + tag_t'(4), WR_NONE, '0, 1'b0, 4, result);
    ue_expected++;
    expect_counts("lost way", ce_expected, ue_expected);
    if (last_ue_set !== SET_A || last_ue_way !== 4'd4 || last_ue_set_state !== 1'b0) begin
      report(
          $sformatf(
          "error report set %0d way %0d set state %b", last_ue_set, last_ue_way, last_ue_set_state
          ));
    end
    peek(SET_A, codes_after, state_after);
    if (codes_after[4] !== '0) report("lost way not written invalid");
    if (state_after[SETSTATE_DATA_W-1] !== 1'b1) report("lost flag not stored");
    lookup("sticky flag", SET_A, TAG_BASE + tag_t'(5), WR_NONE, '0, 1'b0, -1, result);
    if (!result.lost || !result.hit) report("lost flag not sticky");

    // Decide's write to a way with an uncorrectable error wins over its invalidation
    entry = make_entry(tag_t'('h400), ST_UD, SHARERS);
    lookup("refill way 4", SET_A, entry.tag, WR_VICTIM, entry, 1'b1, 4, result);
    flip_way(SET_A, 4'd6, entry_code_t'(5) << 20);
    model_entry[SET_A][6] = '0;
    entry = make_entry(tag_t'('h401), ST_UC, SHARERS);
    lookup("write over lost way", SET_A, entry.tag, WR_VICTIM, entry, 1'b1, 6, result);
    ue_expected++;
    expect_counts("write over lost way", ce_expected, ue_expected);
    lookup("written lost way", SET_A, entry.tag, WR_NONE, '0, 1'b0, -1, result);
    if (!result.hit || result.way !== 4'd6) report("write to a lost way was dropped");

    // UNCORRECTABLE SET STATE
    for (int unsigned i = 0; i < 2; i++) begin
      entry = make_entry(tag_t'('h500 + i), ST_S, SHARERS);
      lookup("allocate second set", SET_B, entry.tag, WR_VICTIM, entry, 1'b1, i, result);
    end
    entry = make_entry(tag_t'('h501), ST_UD, cport_vec_t'(1) << (NUM_CPORTS - 1));
    lookup("owner outside in second set", SET_B, entry.tag, WR_HIT, entry, 1'b0, -1, result);
    domain = ALL_PORTS >> 1;
    lookup("free way before shareless", SET_B, tag_t'('h600), WR_NONE, '0, 1'b0, 2, result);
    domain = ALL_PORTS;
    flip_state(SET_B, state_code_t'(3) << 8);
    model_lost[SET_B] = 1'b1;
    model_plru[SET_B] = '0;
    lookup("lost set state", SET_B, tag_t'('h600), WR_NONE, '0, 1'b0, 2, result);
    ue_expected++;
    expect_counts("lost set state", ce_expected, ue_expected);
    if (last_ue_set !== SET_B || last_ue_set_state !== 1'b1) report("set-state error not reported");
    peek(SET_B, codes_after, state_after);
    if (state_after[SETSTATE_DATA_W-1:0] !== 16'h8000) begin
      report($sformatf("set state %h after its error", state_after));
    end

    // CLEAR OF THE LOST FLAG
    run_op(PK_CLEAR_LOST, SET_A, '0, '0, '0, WR_NONE, '0, 1'b0, result);
    model_lost[SET_A] = 1'b0;
    lookup("cleared flag", SET_A, TAG_BASE + tag_t'(5), WR_NONE, '0, 1'b0, -1, result);
    expect_counts("cleared flag", ce_expected, ue_expected);

    // DEBUG READ
    // Raw code words, no correction and no write-back.
    flip_way(SET_A, 4'd2, entry_code_t'(1) << 11);
    peek(SET_A, codes, state);
    run_op(PK_DEBUG, SET_A, '0, 4'd2, '0, WR_NONE, '0, 1'b0, result);
    if (dbg_count != 1 || last_dbg_entry !== codes[2] || last_dbg_state !== state) begin
      report($sformatf(
             "debug read %0d: %h %h, expected %h %h",
             dbg_count,
             last_dbg_entry,
             last_dbg_state,
             codes[2],
             state
             ));
    end
    expect_counts("debug read", ce_expected, ue_expected);

    // SWEEP
    // With no port swept, a sweep repairs the set like a lookup and writes nothing else.
    run_op(PK_SWEEP, SET_A, '0, '0, '0, WR_NONE, '0, 1'b0, result);
    ce_expected++;
    expect_counts("sweep", ce_expected, ue_expected);
    peek(SET_A, codes_after, state_after);
    for (int w = 0; w < NUM_WAYS; w++) begin
      if ((w == 2) == (codes_after[w] == codes[w])) begin
        report($sformatf("sweep: way %0d %s", w, (w == 2) ? "not repaired" : "written"));
      end
    end
    if (state_after != state) report("sweep wrote the set-state word");
    lookup("clean after the sweep", SET_A, TAG_BASE + tag_t'(2), WR_NONE, '0, 1'b0, -1, result);
    expect_counts("clean after the sweep", ce_expected, ue_expected);

    if (dbg_count != 1) report($sformatf("%0d debug responses, expected 1", dbg_count));

    repeat (4) @(negedge clk);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
