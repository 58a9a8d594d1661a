// Unit test of the snoop filter pipeline against the C reference model.

// RAM BACKDOOR
// Every RAM wrapper registers its scope with the model, which then reads and flips
// its stored words, so errors are injected without the instance names of the filter.
module tb_sf_ram_backdoor #(
    parameter int unsigned DEPTH = 2,
    parameter int unsigned WIDTH = 1
) ();

  import "DPI-C" context function void sfm_ram_register(
    input int depth,
    input int width,
    input string path
  );

  export "DPI-C" function tb_sf_ram_peek;
  export "DPI-C" function tb_sf_ram_poke;

  function longint tb_sf_ram_peek(input int address);
    return longint'(ihn_ram_1r1w.g_flop.word_q[address]);
  endfunction

  function void tb_sf_ram_poke(input int address, input longint value);
    ihn_ram_1r1w.g_flop.word_q[address] = value[WIDTH-1:0];
  endfunction

  initial begin
    sfm_ram_register(DEPTH, WIDTH, $sformatf("%m"));
  end

endmodule

bind ihn_ram_1r1w tb_sf_ram_backdoor #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_tb_backdoor ();

module tb_sf;
  import ihn_pkg::*;

  // REFERENCE MODEL
  import "DPI-C" function void sfm_config(
    input int sets,
    input int cports,
    input int tag_w
  );
  import "DPI-C" function void sfm_reset();
  import "DPI-C" function int sfm_weight(
    input int set,
    input int way
  );
  import "DPI-C" function void sfm_inject(
    input int set,
    input int way,
    input longint mask
  );
  import "DPI-C" function int sfm_entry(
    input int set,
    input int way
  );
  import "DPI-C" function int sfm_lost(input int set);
  import "DPI-C" function int sfm_valid_ways(input int set);
  import "DPI-C" function int sfm_lookup(
    input  int set,
    input  int tag,
    input  int locked,
    input  int domain,
    input  int dut_hit,
    input  int dut_way,
    input  int dut_entry,
    input  int dut_lost,
    input  int dut_victim_ok,
    input  int dut_victim_way,
    input  int dut_victim_entry,
    output int exp_hit,
    output int exp_way,
    output int exp_lost,
    output int exp_victim_ok,
    output int exp_victim_way,
    output int ce_count,
    output int ue_ways,
    output int state_ue
  );
  import "DPI-C" function void sfm_commit(
    input int set,
    input int write_valid,
    input int write_way,
    input int write_entry,
    input int touch
  );
  import "DPI-C" function void sfm_errors(
    input  int set,
    output int ce_ways,
    output int state_ce,
    output int ue_ways,
    output int state_ue
  );
  import "DPI-C" function void sfm_clear_lost(
    input int set,
    input int repairs
  );
  import "DPI-C" function int sfm_debug(
    input int set,
    input int way,
    input longint entry_code,
    input int state_code
  );
  import "DPI-C" function int sfm_sweep(
    input  int set,
    input  int mask,
    input  int silent,
    output int first_way
  );
  import "DPI-C" function string sfm_message();
  import "DPI-C" function string sfm_summary();
  import "DPI-C" function int sfm_ram_count();
  import "DPI-C" function int sfm_ram_depth(input int ram);
  import "DPI-C" function int sfm_ram_width(input int ram);
  import "DPI-C" function string sfm_ram_path(input int ram);
  import "DPI-C" context function longint sfm_ram_peek(
    input int ram,
    input int address
  );
  import "DPI-C" context function void sfm_ram_poke(
    input int ram,
    input int address,
    input longint value
  );

  // TEST CONSTANTS
  localparam int unsigned RANDOM_OPS = 20000;
  localparam int unsigned RANDOM_SETS = 4;
  localparam int unsigned TAGS_PER_SET = 24;
  localparam int unsigned MAX_REPORTS = 20;
  localparam int unsigned INIT_SLACK = 8;
  localparam int unsigned ERROR_FIRST = 2;  // report window, cycles after s0
  localparam int unsigned ERROR_LAST = 6;
  localparam int unsigned DEBUG_FIRST = 1;  // debug response window, cycles after s0
  localparam int unsigned DEBUG_LAST = 8;
  localparam int unsigned STATE_WORD = NUM_WAYS;  // backdoor word index of the set state
  localparam int unsigned WATCHDOG_CYCLES = 2_000_000;

  localparam int unsigned DISCOVERY_SET = 1;
  localparam int unsigned PLRU_SET = 2;
  localparam int unsigned BITS_SET = 3;
  localparam int unsigned LOST_SET = 5;
  localparam int unsigned STATE_LOST_SET = 6;
  localparam int unsigned TIER_SET = 7;
  localparam int unsigned PAIRS_SET = 9;
  localparam int unsigned SWEEP_SET = 11;
  localparam int unsigned SWEEP_LOST_SET = 12;
  localparam int unsigned SWEEP_FIRST = 16;  // sets swept in a row with a mask change
  localparam int unsigned SWEEP_COUNT = 24;

  // DUT
  logic         clk;
  logic         rst_n;
  pipe_op_t     arb_sf_op_s0;
  pipe_op_t     sf_op_s1;
  pipe_op_t     sf_op_s2;
  pipe_op_t     sf_op_s3;
  pipe_op_t     sf_op_s4;
  pipe_op_t     sf_op_s5;
  way_vec_t     trk_sf_locked_ways_s2;
  cport_vec_t   regs_sf_domain;
  sf_lookup_t   sf_dec_lookup_s4;
  sf_write_t    dec_sf_write_s5;
  logic         sf_arb_init_done;
  slc_dbg_rsp_t sf_regs_dbg_rsp;
  logic         sf_regs_ce;
  logic         sf_regs_ue;
  set_t         sf_regs_ue_set;
  way_t         sf_regs_ue_way;
  logic         sf_regs_ue_set_state;
  cport_vec_t   regs_sf_sweep;
  cport_vec_t   regs_sf_silent;
  logic [WAY_W:0] sf_regs_ce_ways;
  logic         sf_regs_ue_more;
  logic         sf_regs_exerr;
  logic [NUM_CPORTS-1:0][WAY_W:0] sf_regs_exerr_count;
  line_addr_t   sf_regs_exerr_line;

  ihn_sf u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .arb_sf_op_s0         (arb_sf_op_s0),
      .sf_op_s1             (sf_op_s1),
      .sf_op_s2             (sf_op_s2),
      .sf_op_s3             (sf_op_s3),
      .sf_op_s4             (sf_op_s4),
      .sf_op_s5             (sf_op_s5),
      .trk_sf_locked_ways_s2(trk_sf_locked_ways_s2),
      .regs_sf_domain       (regs_sf_domain),
      .sf_dec_lookup_s4     (sf_dec_lookup_s4),
      .dec_sf_write_s5      (dec_sf_write_s5),
      .sf_arb_init_done     (sf_arb_init_done),
      .sf_regs_dbg_rsp      (sf_regs_dbg_rsp),
      .sf_regs_ce           (sf_regs_ce),
      .sf_regs_ue           (sf_regs_ue),
      .sf_regs_ue_set       (sf_regs_ue_set),
      .sf_regs_ue_way       (sf_regs_ue_way),
      .sf_regs_ue_set_state (sf_regs_ue_set_state),
      .regs_sf_sweep        (regs_sf_sweep),
      .regs_sf_silent       (regs_sf_silent),
      .sf_regs_ce_ways      (sf_regs_ce_ways),
      .sf_regs_ue_more      (sf_regs_ue_more),
      .sf_regs_exerr        (sf_regs_exerr),
      .sf_regs_exerr_count  (sf_regs_exerr_count),
      .sf_regs_exerr_line   (sf_regs_exerr_line)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // ACTIONS
  typedef enum int {
    ACT_LOOKUP,
    ACT_DEBUG,
    ACT_CLEAR,
    ACT_INJECT,
    ACT_DOMAIN,
    ACT_SWEEP,
    ACT_SWEEP_PORTS,
    ACT_DRAIN,
    ACT_PHASE,
    ACT_RANDOM
  } action_e;

  typedef enum int {
    DECIDE_NONE,
    DECIDE_RANDOM,
    DECIDE_ALLOCATE,
    DECIDE_TOUCH_HIT,
    DECIDE_INVALIDATE_HIT
  } decide_e;

  typedef struct {
    action_e    kind;
    int         set;
    tag_t       tag;
    int         way;            // debug way, injected word (STATE_WORD for the set state)
    int         tag_of_way;     // look up the line held in this way, else -1
    bit         inject_by_tag;  // inject into the way that holds tag
    way_vec_t   locked;
    decide_e    decide;
    state_e     state;          // entry written by an allocation
    cport_vec_t presence;
    bit         touch;
    longint     mask;
    cport_vec_t domain;
    pipe_kind_e pipe_kind;
    int         expect_victim;  // exact victim required, else -1
    int         expect_hit;     // 0 or 1 required, else -1
    int         expect_lost;
    bit         discover;
    int         count;          // random operations
    string      text;
  } action_t;

  typedef struct {
    bit          valid;
    action_t     act;
    pipe_op_t    op;
    longint      issued;
    cport_vec_t  domain;
    logic [63:0] stored_before[NUM_WAYS+1];  // stored words at issue, by word
    logic [63:0] raw_before[NUM_WAYS];       // entry RAMs at issue, by RAM
    bit          snapshot;
    cport_vec_t  sweep_mask;  // swept ports seen in s3
    cport_vec_t  sweep_silent;  // silent ports seen in s3
    way_vec_t    swept;       // ways whose entries named a swept port
    int          ce_ways;
    int          state_ce;
    int          ue_ways;
    int          state_ue;
    int          lost_before;
    sf_write_t   write;
  } stage_t;

  typedef struct {
    action_e kind;
    longint  issued;
    int      set;
    bit      required;
    int      ce_total;
    int      ce_seen;
    int      ue_ways;
    int      state_ue;
    int      ue_total;
    int      ue_seen;
    string   text;
  } window_t;

  typedef struct {
    longint      issued;
    int          set;
    int          way;
    bit          known;
    logic [63:0] entry_code;
    logic [63:0] state_code;
    string       text;
  } debug_t;

  action_t actions[$];
  stage_t stage[8];  // stage[k] is the operation in sk, stage[7] the one just written
  stage_t issued_now;
  window_t windows[$];
  debug_t debug_expected[$];
  int report_latency[action_e];

  longint cycle = 0;
  int unsigned errors = 0;
  string phase = "reset";
  cport_vec_t domain_now;
  int unsigned sweeps_checked = 0;
  int unsigned exit_errors_seen = 0;
  int random_left = 0;
  int random_sets[RANDOM_SETS];
  tag_t random_tags[RANDOM_SETS][TAGS_PER_SET];
  int unsigned ops_issued = 0;
  int unsigned lookups_checked = 0;
  int unsigned ce_pulses = 0;
  int unsigned ue_pulses = 0;
  int unsigned injected_single = 0;
  int unsigned injected_double = 0;
  int unsigned victims_unavailable = 0;
  int unsigned resets = 0;
  int unsigned debug_reports = 0;
  int unsigned clear_reports = 0;
  int debug_latency_min = 0;
  int debug_latency_max = 0;

  bit trace = 1'b0;
  bit clear_may_repair = 1'b1;  // a lost-flag clear repairs ways like a lookup
  bit trk_open[NUM_TRK];  // started by PK_NEW, no filter write yet

  int entry_rams[$];  // backdoor indices
  int state_ram = -1;
  int way_ram[NUM_WAYS];
  bit way_found[NUM_WAYS];
  bit mapped = 1'b0;
  logic [63:0] clean_code[longint];

  // REPORTS
  function automatic void fail(string what);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $error("cycle %0d, phase %s: %s", cycle, phase, what);
    end
  endfunction

  function automatic string describe_entry(sf_entry_t entry);
    return
        $sformatf("{tag 0x%0x, %s, presence 0x%0x}", entry.tag, entry.state.name(), entry.presence);
  endfunction

  function automatic string describe_op(stage_t s);
    case (s.act.kind)
      ACT_LOOKUP:
      return $sformatf(
          "%s lookup set %0d tag 0x%0x issued cycle %0d, locked 0x%04x, domain 0x%0x",
          s.op.kind.name(),
          s.op.set,
          s.op.tag,
          s.issued,
          s.act.locked,
          s.domain
      );
      ACT_DEBUG:
      return $sformatf("debug read set %0d way %0d issued cycle %0d", s.op.set, s.op.way, s.issued);
      ACT_SWEEP: return $sformatf("sweep of set %0d issued cycle %0d", s.op.set, s.issued);
      default: return $sformatf("lost-flag clear set %0d issued cycle %0d", s.op.set, s.issued);
    endcase
  endfunction

  // BACKDOOR ACCESS
  function automatic logic [63:0] stored(int set, int word);
    if (word == STATE_WORD) begin
      return sfm_ram_peek(state_ram, set);
    end
    return sfm_ram_peek(entry_rams[way_ram[word]], set);
  endfunction

  function automatic void flip(int set, int word, longint mask);
    int ram = (word == STATE_WORD) ? state_ram : entry_rams[way_ram[word]];
    sfm_ram_poke(ram, set, sfm_ram_peek(ram, set) ^ mask);
  endfunction

  function automatic void sort_rams();
    entry_rams.delete();
    state_ram = -1;
    for (int ram = 0; ram < sfm_ram_count(); ram++) begin
      $display("RAM %s: %0d x %0d", sfm_ram_path(ram), sfm_ram_depth(ram), sfm_ram_width(ram));
      if (sfm_ram_depth(ram) == NUM_SETS && sfm_ram_width(ram) == ENTRY_CODE_W) begin
        entry_rams.push_back(ram);
      end else if (sfm_ram_depth(ram) == NUM_SETS && sfm_ram_width(ram) == SETSTATE_CODE_W) begin
        if (state_ram >= 0) begin
          $fatal(1, "more than one set-state RAM of %0d x %0d", NUM_SETS, SETSTATE_CODE_W);
        end
        state_ram = ram;
      end
    end
    if (entry_rams.size() != NUM_WAYS || state_ram < 0) begin
      $fatal(
          1,
          "expected %0d way RAMs of %0d x %0d and one set-state RAM of %0d x %0d, found %0d and %0d",
          NUM_WAYS, NUM_SETS, ENTRY_CODE_W, NUM_SETS, SETSTATE_CODE_W, entry_rams.size(),
          state_ram >= 0);
    end
  endfunction

  function automatic void scramble_rams();
    for (int ram = 0; ram < sfm_ram_count(); ram++) begin
      for (int address = 0; address < sfm_ram_depth(ram); address++) begin
        sfm_ram_poke(ram, address, {$urandom(), $urandom()});
      end
    end
  endfunction

  // ACTION BUILDERS
  function automatic action_t blank(action_e kind, int set);
    action_t a;
    a.kind = kind;
    a.set = set;
    a.tag = '0;
    a.way = 0;
    a.tag_of_way = -1;
    a.inject_by_tag = 1'b0;
    a.locked = '0;
    a.decide = DECIDE_NONE;
    a.state = ST_UD;
    a.presence = '0;
    a.touch = 1'b1;
    a.mask = 0;
    a.domain = '1;
    a.pipe_kind = PK_NEW;
    a.expect_victim = -1;
    a.expect_hit = -1;
    a.expect_lost = -1;
    a.discover = 1'b0;
    a.count = 0;
    a.text = "";
    return a;
  endfunction

  function automatic void add_lookup(int set, tag_t tag, decide_e decide, state_e state = ST_UD,
                                     cport_vec_t presence = '1, int expect_hit = -1,
                                     int expect_lost = -1, way_vec_t locked = '0);
    action_t a = blank(ACT_LOOKUP, set);
    a.tag = tag;
    a.decide = decide;
    a.state = state;
    a.presence = presence;
    a.expect_hit = expect_hit;
    a.expect_lost = expect_lost;
    a.locked = locked;
    actions.push_back(a);
  endfunction

  function automatic void add_lookup_of_way(int set, int way, decide_e decide,
                                            int expect_lost = -1);
    action_t a = blank(ACT_LOOKUP, set);
    a.tag_of_way = way;
    a.decide = decide;
    a.expect_hit = 1;
    a.expect_lost = expect_lost;
    actions.push_back(a);
  endfunction

  function automatic void add_inject(int set, int word, longint mask);
    action_t a = blank(ACT_INJECT, set);
    a.way  = word;
    a.mask = mask;
    actions.push_back(a);
  endfunction

  function automatic void add_inject_tag(int set, tag_t tag, longint mask);
    action_t a = blank(ACT_INJECT, set);
    a.inject_by_tag = 1'b1;
    a.tag = tag;
    a.mask = mask;
    actions.push_back(a);
  endfunction

  function automatic void add_debug(int set, int way);
    action_t a = blank(ACT_DEBUG, set);
    a.way = way;
    actions.push_back(a);
  endfunction

  function automatic void add_clear(int set);
    actions.push_back(blank(ACT_CLEAR, set));
  endfunction

  function automatic void add_domain(cport_vec_t domain);
    action_t a = blank(ACT_DOMAIN, 0);
    a.domain = domain;
    actions.push_back(a);
  endfunction

  function automatic void add_sweep(int set);
    actions.push_back(blank(ACT_SWEEP, set));
  endfunction

  // Swept and silent ports change in the cycle the action is taken, with no drain
  function automatic void add_sweep_ports(cport_vec_t sweep, cport_vec_t silent);
    action_t a = blank(ACT_SWEEP_PORTS, 0);
    a.presence = sweep;
    a.domain = silent;
    actions.push_back(a);
  endfunction

  function automatic void add_drain();
    actions.push_back(blank(ACT_DRAIN, 0));
  endfunction

  function automatic void add_phase(string text);
    action_t a = blank(ACT_PHASE, 0);
    a.text = text;
    actions.push_back(a);
  endfunction

  function automatic int find_tag(int set, tag_t tag);
    int valid = sfm_valid_ways(set);
    for (int way = 0; way < NUM_WAYS; way++) begin
      sf_entry_t entry = sf_entry_t'(sfm_entry(set, way));
      if (valid[way] && entry.tag == tag) begin
        return way;
      end
    end
    return -1;
  endfunction

  function automatic longint bit_mask(int unsigned width, int count);
    longint mask = 0;
    while ($countones(
        mask
    ) < count) begin
      mask |= longint'(1) << $urandom_range(width - 1, 0);
    end
    return mask;
  endfunction

  function automatic cport_vec_t random_presence();
    if ($urandom_range(99) < 15) begin
      return '0;
    end
    return cport_vec_t'($urandom());
  endfunction

  function automatic state_e random_state();
    case ($urandom_range(
        2
    ))
      0: return ST_S;
      1: return ST_UC;
      default: return ST_UD;
    endcase
  endfunction

  function automatic way_vec_t random_locked();
    int pick = $urandom_range(99);
    way_vec_t mask = '0;
    if (pick < 35) begin
      return '0;
    end else if (pick < 70) begin
      for (int way = 0; way < NUM_WAYS; way++) begin
        mask[way] = ($urandom_range(99) < 20);
      end
      return mask;
    end else if (pick < 85) begin
      return way_vec_t'($urandom());
    end else if (pick < 95) begin
      mask = '1;
      mask[$urandom_range(NUM_WAYS-1)] = 1'b0;
      return mask;
    end
    return '1;
  endfunction

  // SET INTERLOCK
  function automatic bit set_busy(int set);
    for (int k = 1; k <= 5; k++) begin
      if (stage[k].valid && stage[k].op.set == set_t'(set)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int in_flight();
    return issued_now.valid + stage[1].valid + stage[2].valid + stage[3].valid + stage[4].valid
        + stage[5].valid;
  endfunction

  // An op in s6 still has its RAM write to do
  function automatic bit pipe_empty();
    for (int k = 1; k <= 6; k++) begin
      if (stage[k].valid) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  // RANDOM OPERATIONS
  // One operation to a set that the interlock lets through, or nothing this cycle.
  function automatic bit random_action(output action_t a);
    int free  [$];
    int index;
    int set;
    int pick;
    foreach (random_sets[i]) begin
      if (!set_busy(random_sets[i])) begin
        free.push_back(i);
      end
    end
    if (free.size() == 0 || $urandom_range(99) < 10) begin
      return 1'b0;
    end
    index = free[$urandom_range(free.size()-1)];
    set   = random_sets[index];
    pick  = $urandom_range(999);

    if (pick < 5) begin
      a = blank(ACT_DOMAIN, set);
      a.domain = ($urandom_range(99) < 60) ? '1 : cport_vec_t'($urandom());
      return 1'b1;
    end

    if (pick < 135) begin
      int word = ($urandom_range(99) < 80) ? $urandom_range(NUM_WAYS - 1) : STATE_WORD;
      int width = (word == STATE_WORD) ? SETSTATE_CODE_W : ENTRY_CODE_W;
      int bad = sfm_weight(set, (word == STATE_WORD) ? -1 : word);
      if (bad < 2) begin
        a = blank(ACT_INJECT, set);
        a.way = word;
        a.mask = bit_mask(width, (bad == 0 && $urandom_range(99) < 30) ? 2 : 1);
        return 1'b1;
      end
    end

    if (pick < 200) begin
      a = blank(ACT_DEBUG, set);
      a.way = $urandom_range(NUM_WAYS - 1);
      return 1'b1;
    end

    if (pick < 225) begin
      a = blank(ACT_CLEAR, set);
      return 1'b1;
    end

    if (pick < 255) begin
      a = blank(ACT_SWEEP, set);
      return 1'b1;
    end

    if (pick < 260) begin
      a = blank(ACT_SWEEP_PORTS, set);
      a.presence = ($urandom_range(99) < 50) ? '0 : cport_vec_t'($urandom());
      a.domain = cport_vec_t'($urandom());
      return 1'b1;
    end

    a = blank(ACT_LOOKUP, set);
    a.pipe_kind = ($urandom_range(99) < 60) ? PK_NEW : PK_RERUN;
    a.decide = DECIDE_RANDOM;
    a.locked = random_locked();
    a.tag = random_tags[index][$urandom_range(TAGS_PER_SET-1)];
    return 1'b1;
  endfunction

  // RANDOM FILLS
  function automatic pipe_op_t random_op();
    logic [159:0] bits = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom()};
    pipe_op_t op = pipe_op_t'(bits[$bits(pipe_op_t)-1:0]);
    op.valid = 1'b0;
    return op;
  endfunction

  function automatic sf_write_t random_write();
    logic [63:0] bits = {$urandom(), $urandom()};
    sf_write_t write = sf_write_t'(bits[$bits(sf_write_t)-1:0]);
    write.valid = 1'b0;
    return write;
  endfunction

  function automatic sf_entry_t random_entry();
    logic [63:0] bits = {$urandom(), $urandom()};
    return sf_entry_t'(bits[$bits(sf_entry_t)-1:0]);
  endfunction

  // TRACKER INDICES
  // A transaction starts with PK_NEW and writes the filter at most once, and an index
  // is never reused while one of its operations is in the pipeline.
  function automatic bit tracker_in_pipe(int trk);
    for (int k = 1; k <= 5; k++) begin
      if (stage[k].valid && int'(trk_slot(stage[k].op.trk)) == trk) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic int pick_tracker(pipe_kind_e kind);
    int candidates[$];
    for (int trk = 0; trk < NUM_TRK; trk++) begin
      if (!tracker_in_pipe(trk) && (kind != PK_RERUN || trk_open[trk])) begin
        candidates.push_back(trk);
      end
    end
    if (candidates.size() == 0) begin
      for (int trk = 0; trk < NUM_TRK; trk++) begin
        if (!tracker_in_pipe(trk)) begin
          candidates.push_back(trk);
        end
      end
    end
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  // ISSUE
  function automatic pipe_op_t make_op(action_t a);
    pipe_op_t   op;
    slice_idx_t slice;
    op = random_op();
    op.valid = 1'b1;
    op.set = set_t'(a.set);
    op.tag = a.tag;
    op.way = way_t'(a.way);
    case (a.kind)
      ACT_LOOKUP: op.kind = a.pipe_kind;
      ACT_DEBUG: op.kind = PK_DEBUG;
      ACT_SWEEP: op.kind = PK_SWEEP;
      default: op.kind = PK_CLEAR_LOST;
    endcase
    op.trk = trk_idx_t'(pick_tracker(op.kind));
    if (op.kind == PK_RERUN && !trk_open[op.trk]) begin
      op.kind = PK_NEW;
    end
    if (op.kind == PK_NEW) begin
      trk_open[op.trk] = 1'b1;
    end
    slice = slice_idx_t'($urandom_range(NUM_SLICES - 1));
    op.req.addr = addr_t'({line_from(slice, op.set, op.tag), 6'($urandom())});
    if (op.req.op > OP_MAKE_INVALID) begin
      op.req.op = OP_READ_SHARED;
    end
    return op;
  endfunction

  function automatic void snapshot(inout stage_t s);
    s.snapshot = mapped;
    foreach (entry_rams[i]) begin
      s.raw_before[i] = sfm_ram_peek(entry_rams[i], s.act.set);
    end
    if (mapped) begin
      for (int word = 0; word <= NUM_WAYS; word++) begin
        s.stored_before[word] = stored(s.act.set, word);
      end
    end
  endfunction

  function automatic void open_window(stage_t s, bit required);
    window_t w;
    int ce_count = $countones(s.ce_ways) + s.state_ce;
    int ue_count = $countones(s.ue_ways) + s.state_ue;
    if (ce_count == 0 && ue_count == 0) begin
      return;
    end
    w.kind = s.act.kind;
    w.issued = s.issued;
    w.set = s.act.set;
    w.required = required;
    w.ce_total = ce_count;
    w.ce_seen = 0;
    w.ue_ways = s.ue_ways;
    w.state_ue = s.state_ue;
    w.ue_total = ue_count;
    w.ue_seen = 0;
    w.text = describe_op(s);
    windows.push_back(w);
  endfunction

  function automatic void issue(action_t a);
    stage_t s;
    if (a.tag_of_way >= 0) begin
      sf_entry_t entry = sf_entry_t'(sfm_entry(a.set, a.tag_of_way));
      int valid = sfm_valid_ways(a.set);
      if (!valid[a.tag_of_way]) begin
        $fatal(1, "test sequence: way %0d of set %0d is not valid", a.tag_of_way, a.set);
      end
      a.tag = entry.tag;
    end
    s.valid = 1'b1;
    s.act = a;
    s.op = make_op(a);
    s.issued = cycle;
    s.domain = domain_now;
    s.write = '0;
    s.lost_before = sfm_lost(a.set);
    sfm_errors(a.set, s.ce_ways, s.state_ce, s.ue_ways, s.state_ue);
    open_window(s, a.kind inside {ACT_LOOKUP, ACT_SWEEP});

    arb_sf_op_s0 = s.op;
    issued_now   = s;
    if (trace) begin
      $display(
          "cycle %0d: s0 %s, errors: CE ways 0x%04x set-state %0d, UE ways 0x%04x set-state %0d, lost %0d",
          cycle, describe_op(s), s.ce_ways, s.state_ce, s.ue_ways, s.state_ue, s.lost_before);
    end
    ops_issued++;
  endfunction

  // The RAMs are read at the end of s1, after the write of an op of the set that
  // has just left s5, so the stored words are taken in s1.
  function automatic void read_back(inout stage_t s);
    snapshot(s);
    if (s.act.kind == ACT_DEBUG) begin
      debug_t d;
      d.issued = s.issued;
      d.set = s.act.set;
      d.way = s.act.way;
      d.known = mapped;
      d.entry_code = mapped ? s.stored_before[s.act.way] : '0;
      d.state_code = mapped ? s.stored_before[STATE_WORD] : '0;
      d.text = describe_op(s);
      debug_expected.push_back(d);
      if (mapped && sfm_debug(s.act.set, s.act.way, longint'(d.entry_code), int'(d.state_code))
          != 0) begin
        fail($sformatf("%s: stored words differ from the model: %s", d.text, sfm_message()));
      end
    end
  endfunction

  function automatic void inject(action_t a);
    int way = a.way;
    int width;
    int key;
    if (!mapped) begin
      $fatal(1, "test sequence: injection before the way RAMs are mapped");
    end
    if (a.inject_by_tag) begin
      way = find_tag(a.set, a.tag);
      if (way < 0) begin
        $fatal(1, "test sequence: tag 0x%0x is not valid in set %0d", a.tag, a.set);
      end
    end
    width = (way == STATE_WORD) ? SETSTATE_CODE_W : ENTRY_CODE_W;
    key   = a.set * (NUM_WAYS + 1) + way;
    if (sfm_weight(a.set, (way == STATE_WORD) ? -1 : way) == 0) begin
      clean_code[key] = stored(a.set, way);
    end
    flip(a.set, way, a.mask & ((longint'(1) << width) - 1));
    if (trace) begin
      $display("cycle %0d: flip set %0d %s bits 0x%0x", cycle, a.set,
               (way == STATE_WORD) ? "set-state" : $sformatf("way %0d", way), a.mask);
    end
    sfm_inject(a.set, (way == STATE_WORD) ? -1 : way, a.mask & ((longint'(1) << width) - 1));
    if ($countones(a.mask) == 1) begin
      injected_single++;
    end else begin
      injected_double++;
    end
  endfunction

  // Takes actions off the queue until one is issued or one has to wait
  function automatic void drive_s0();
    action_t a;
    arb_sf_op_s0 = random_op();
    issued_now.valid = 1'b0;
    forever begin
      if (actions.size() == 0) begin
        if (random_left == 0 || !random_action(a)) begin
          return;
        end
        if (a.kind inside {ACT_LOOKUP, ACT_DEBUG, ACT_CLEAR, ACT_SWEEP}) begin
          random_left--;
        end
        actions.push_front(a);
      end
      a = actions[0];
      case (a.kind)
        ACT_PHASE: begin
          phase = a.text;
          $display("cycle %0d: %s", cycle, phase);
          void'(actions.pop_front());
        end
        ACT_RANDOM: begin
          random_left = a.count;
          void'(actions.pop_front());
        end
        ACT_DRAIN: begin
          if (!pipe_empty()) begin
            return;
          end
          void'(actions.pop_front());
        end
        ACT_DOMAIN: begin
          if (!pipe_empty()) begin
            return;
          end
          domain_now = a.domain;
          regs_sf_domain = a.domain;
          void'(actions.pop_front());
        end
        ACT_SWEEP_PORTS: begin
          regs_sf_sweep  = a.presence;
          regs_sf_silent = a.domain;
          void'(actions.pop_front());
        end
        ACT_INJECT: begin
          // The write of an op in s6 has not reached the RAM yet
          if (set_busy(a.set) || (stage[6].valid && stage[6].op.set == set_t'(a.set))) begin
            return;
          end
          inject(a);
          void'(actions.pop_front());
        end
        default: begin
          if (set_busy(a.set)) begin
            return;
          end
          issue(a);
          void'(actions.pop_front());
          return;
        end
      endcase
    end
  endfunction

  // DECIDE STAND-IN
  // The s5 write follows the checked lookup; the model's answer is used after a mismatch
  // so that one fault is not reported again in every later lookup.
  function automatic sf_write_t decide(stage_t s, int hit, int way, int victim_ok, int victim_way);
    sf_write_t w;
    sf_entry_t entry;
    int pick = $urandom_range(99);
    w = '0;
    w.way = way_t'($urandom());
    entry = sf_entry_t'(sfm_entry(s.act.set, way));
    case (s.act.decide)
      DECIDE_ALLOCATE: begin
        w.entry = '{tag: s.op.tag, state: s.act.state, presence: s.act.presence};
        w.touch = s.act.touch;
        if (hit) begin
          w.valid = 1'b1;
          w.way   = way_t'(way);
        end else if (victim_ok) begin
          w.valid = 1'b1;
          w.way   = way_t'(victim_way);
        end
      end
      DECIDE_TOUCH_HIT: begin
        if (hit) begin
          w.valid = 1'b1;
          w.way   = way_t'(way);
          w.entry = entry;
          w.touch = 1'b1;
        end
      end
      DECIDE_INVALIDATE_HIT: begin
        if (hit) begin
          w.valid = 1'b1;
          w.way   = way_t'(way);
          w.entry = '{tag: entry.tag, state: ST_I, presence: '0};
        end
      end
      DECIDE_RANDOM: begin
        if (hit && pick >= 30) begin
          w.valid = 1'b1;
          w.way   = way_t'(way);
          if (pick < 80) begin
            w.entry = '{tag: s.op.tag, state: random_state(), presence: random_presence()};
            w.touch = ($urandom_range(99) < 80);
          end else begin
            w.entry = '{tag: s.op.tag, state: ST_I, presence: random_presence()};
          end
        end else if (!hit && victim_ok && pick < 85) begin
          w.valid = 1'b1;
          w.way   = way_t'(victim_way);
          w.entry = '{tag: s.op.tag, state: random_state(), presence: random_presence()};
          w.touch = ($urandom_range(99) < 90);
        end
      end
      default: ;
    endcase
    if (!w.valid) begin
      w.entry = random_entry();
    end
    return w;
  endfunction

  // CHECKS
  function automatic void check_stages();
    pipe_op_t seen[1:5];
    seen[1] = sf_op_s1;
    seen[2] = sf_op_s2;
    seen[3] = sf_op_s3;
    seen[4] = sf_op_s4;
    seen[5] = sf_op_s5;
    for (int k = 1; k <= 5; k++) begin
      if (seen[k].valid !== stage[k].valid) begin
        fail($sformatf("sf_op_s%0d.valid: expected %0d, seen %b", k, stage[k].valid, seen[k].valid
             ));
      end else if (stage[k].valid && seen[k] !== stage[k].op) begin
        fail($sformatf("sf_op_s%0d: expected %p, seen %p", k, stage[k].op, seen[k]));
      end
    end
  endfunction

  function automatic sf_write_t check_lookup(stage_t s);
    sf_lookup_t l = sf_dec_lookup_s4;
    int exp_hit, exp_way, exp_lost, exp_victim_ok, exp_victim_way, ce_count, ue_ways, state_ue;
    int mismatches;
    if ($isunknown(l)) begin
      fail($sformatf("%s: lookup result has unknown bits: %p", describe_op(s), l));
    end
    mismatches = sfm_lookup(
        s.act.set,
        int'(s.op.tag),
        int'(s.act.locked),
        int'(s.domain),
        int'(l.hit),
        int'(l.way),
        int'(l.entry),
        int'(l.lost),
        int'(l.victim_ok),
        int'(l.victim_way),
        int'(l.victim_entry),
        exp_hit,
        exp_way,
        exp_lost,
        exp_victim_ok,
        exp_victim_way,
        ce_count,
        ue_ways,
        state_ue
    );
    lookups_checked++;
    if (!exp_victim_ok) begin
      victims_unavailable++;
    end
    if (mismatches != 0) begin
      fail($sformatf("%s: %s", describe_op(s), sfm_message()));
    end
    if (s.act.expect_hit >= 0 && exp_hit != s.act.expect_hit) begin
      fail($sformatf(
           "%s: test sequence expects hit %0d, the model says %0d",
           describe_op(
               s
           ),
           s.act.expect_hit,
           exp_hit
           ));
    end
    if (s.act.expect_lost >= 0 && int'(l.lost) != s.act.expect_lost) begin
      fail($sformatf("%s: lost: expected %0d, seen %0d", describe_op(s), s.act.expect_lost, l.lost
           ));
    end
    if (s.act.expect_victim >= 0 && (!l.victim_ok || int'(l.victim_way) != s.act.expect_victim))
        begin
      fail($sformatf(
           "%s: pseudo-LRU order: expected victim way %0d, seen way %0d (victim_ok %0d)",
           describe_op(
               s
           ),
           s.act.expect_victim,
           l.victim_way,
           l.victim_ok
           ));
    end
    s.write = decide(s, exp_hit, exp_way, exp_victim_ok, exp_victim_way);
    if (s.write.valid) begin
      trk_open[trk_slot(s.op.trk)] = 1'b0;
    end
    if (trace) begin
      $display(
          "cycle %0d: s4 %s: hit %0d way %0d entry %s lost %0d victim_ok %0d way %0d entry %s; write %0d way %0d entry %s touch %0d",
          cycle, describe_op(s), l.hit, l.way, describe_entry(l.entry), l.lost, l.victim_ok,
          l.victim_way, describe_entry(l.victim_entry), s.write.valid, s.write.way, describe_entry(
          s.write.entry), s.write.touch);
    end
    return s.write;
  endfunction

  // Words the s5 write may change are the written way, repaired ways and the set state
  function automatic void check_written(stage_t s);
    bit may_change[NUM_WAYS+1];
    logic [63:0] now;
    if (!s.valid) begin
      return;
    end
    if (s.act.discover) begin
      int changed[$];
      foreach (entry_rams[i]) begin
        if (sfm_ram_peek(entry_rams[i], s.act.set) !== s.raw_before[i]) begin
          changed.push_back(i);
        end
      end
      if (!s.write.valid || changed.size() != 1) begin
        $fatal(1, "way discovery: write %p changed %0d way RAMs", s.write, changed.size());
      end
      way_ram[s.write.way]   = changed[0];
      way_found[s.write.way] = 1'b1;
      return;
    end
    if (!s.snapshot) begin
      return;
    end
    for (int word = 0; word <= NUM_WAYS; word++) begin
      may_change[word] = 1'b0;
    end
    case (s.act.kind)
      ACT_LOOKUP: begin
        for (int way = 0; way < NUM_WAYS; way++) begin
          may_change[way] = s.ue_ways[way] || (s.write.valid && s.write.way == way_t'(way));
        end
        may_change[STATE_WORD] = s.state_ce || s.state_ue || (s.write.valid && s.write.touch)
            || (s.ue_ways != 0 && !s.lost_before);
      end
      ACT_SWEEP: begin
        for (int way = 0; way < NUM_WAYS; way++) begin
          may_change[way] = s.ue_ways[way] || s.swept[way];
        end
        may_change[STATE_WORD] = s.state_ce || s.state_ue || (s.ue_ways != 0 && !s.lost_before);
      end
      ACT_CLEAR: begin
        may_change[STATE_WORD] = 1'b1;
        for (int way = 0; way < NUM_WAYS; way++) begin
          may_change[way] = clear_may_repair && s.ue_ways[way];
        end
      end
      default: ;
    endcase
    for (int word = 0; word <= NUM_WAYS; word++) begin
      now = stored(s.act.set, word);
      if (word < NUM_WAYS && s.ce_ways[word] && !may_change[word]
          && (s.act.kind inside {ACT_LOOKUP, ACT_SWEEP} || s.act.kind == ACT_CLEAR && clear_may_repair)) begin
        longint key = s.act.set * (NUM_WAYS + 1) + word;
        if (!clean_code.exists(key) || now !== clean_code[key]) begin
          fail($sformatf(
               "%s: way %0d not repaired after a correctable error: stored 0x%0x, before the flip 0x%0x",
               describe_op(
                   s
               ),
               word,
               now,
               clean_code.exists(
                   key
               ) ? clean_code[key] : 'x
               ));
        end
      end else if (word == STATE_WORD && s.act.kind inside {ACT_LOOKUP, ACT_SWEEP} && s.state_ce
                   && !(s.write.valid && s.write.touch) && !(s.ue_ways != 0 && !s.lost_before))
          begin
        longint key = s.act.set * (NUM_WAYS + 1) + word;
        if (clean_code.exists(key) && now !== clean_code[key]) begin
          fail($sformatf(
               "%s: set-state word not repaired after a correctable error: stored 0x%0x, before the flip 0x%0x",
               describe_op(
                   s
               ),
               now,
               clean_code[key]
               ));
        end
      end else if (!may_change[word] && now !== s.stored_before[word]) begin
        fail($sformatf(
             "%s: %s changed from 0x%0x to 0x%0x, which the operation may not write",
             describe_op(
                 s
             ),
             word == STATE_WORD ? "set-state word" : $sformatf(
                 "way %0d", word
             ),
             s.stored_before[word],
             now
             ));
      end
    end
  endfunction

  // CE pulses carry no set. A pulse goes to the open window that explains it: first
  // one whose kind reports at a known latency, then one of a kind not yet seen, then
  // any with words left. The report latency of each operation kind is free but assumed
  // fixed, so it is learnt from the first pulse that one window alone can explain.
  function automatic int ce_owner(longint at);
    int found[$];
    int pass;
    for (pass = 0; pass < 3 && found.size() == 0; pass++) begin
      foreach (windows[i]) begin
        int latency = report_latency[windows[i].kind];
        if (windows[i].ce_seen < windows[i].ce_total && at >= windows[i].issued + ERROR_FIRST
            && at <= windows[i].issued + ERROR_LAST
            && (pass == 0 && latency >= 0 && windows[i].issued + latency == at
                || pass == 1 && latency < 0 || pass == 2)) begin
          found.push_back(i);
        end
      end
    end
    if (found.size() == 0) begin
      return -1;
    end
    if (pass == 2 && found.size() == 1 && report_latency[windows[found[0]].kind] < 0) begin
      report_latency[windows[found[0]].kind] = int'(at - windows[found[0]].issued);
      $display("cycle %0d: %s reports its errors %0d cycles after s0", cycle,
               windows[found[0]].kind.name(), report_latency[windows[found[0]].kind]);
    end
    return found[0];
  endfunction

  function automatic void count_report(action_e kind);
    if (kind == ACT_DEBUG) begin
      debug_reports++;
    end else if (kind == ACT_CLEAR) begin
      clear_reports++;
    end
  endfunction

  function automatic void check_pulses();
    if (trace && (sf_regs_ce || sf_regs_ue)) begin
      $display("cycle %0d: ce %b ue %b set %0d way %0d set-state %b", cycle, sf_regs_ce,
               sf_regs_ue, sf_regs_ue_set, sf_regs_ue_way, sf_regs_ue_set_state);
    end
    if (sf_regs_ce === 1'b1) begin
      int owner = ce_owner(cycle);
      ce_pulses++;
      if (owner < 0) begin
        fail("sf_regs_ce pulsed with no correctable error left to report");
      end else begin
        windows[owner].ce_seen++;
        count_report(windows[owner].kind);
      end
    end else if (sf_regs_ce !== 1'b0) begin
      fail($sformatf("sf_regs_ce is %b", sf_regs_ce));
    end

    if (sf_regs_ue === 1'b1) begin
      int found = -1;
      ue_pulses++;
      foreach (windows[i]) begin
        if (found < 0 && windows[i].set == int'(sf_regs_ue_set)
            && cycle >= windows[i].issued + ERROR_FIRST) begin
          found = i;
        end
      end
      if (found < 0) begin
        fail($sformatf(
             "sf_regs_ue pulsed for set %0d way %0d set-state %0d, no uncorrectable error expected there",
             sf_regs_ue_set,
             sf_regs_ue_way,
             sf_regs_ue_set_state
             ));
      end else if (windows[found].ue_seen >= windows[found].ue_total) begin
        fail($sformatf(
             "%s: more sf_regs_ue pulses than uncorrectable words (%0d)",
             windows[found].text,
             windows[found].ue_total
             ));
      end else if (sf_regs_ue_set_state ? !windows[found].state_ue :
                   !windows[found].ue_ways[sf_regs_ue_way]) begin
        fail($sformatf(
             "%s: sf_regs_ue names way %0d set-state %0d, expected ways 0x%04x set-state %0d",
             windows[found].text,
             sf_regs_ue_way,
             sf_regs_ue_set_state,
             windows[found].ue_ways,
             windows[found].state_ue
             ));
      end else begin
        windows[found].ue_seen++;
        count_report(windows[found].kind);
      end
    end else if (sf_regs_ue !== 1'b0) begin
      fail($sformatf("sf_regs_ue is %b", sf_regs_ue));
    end

    for (int i = windows.size() - 1; i >= 0; i--) begin
      if (cycle >= windows[i].issued + ERROR_LAST) begin
        if (windows[i].required && windows[i].ce_total > 0 && windows[i].ce_seen == 0) begin
          fail($sformatf(
               "%s: no sf_regs_ce pulse for %0d correctable words",
               windows[i].text,
               windows[i].ce_total
               ));
        end
        if (windows[i].required && windows[i].ue_total > 0 && windows[i].ue_seen == 0) begin
          fail($sformatf(
               "%s: no sf_regs_ue pulse (ways 0x%04x, set-state %0d)",
               windows[i].text,
               windows[i].ue_ways,
               windows[i].state_ue
               ));
        end
        windows.delete(i);
      end
    end
  endfunction

  function automatic void check_debug();
    if (sf_regs_dbg_rsp.valid === 1'b1) begin
      debug_t d;
      if (debug_expected.size() == 0) begin
        fail("sf_regs_dbg_rsp.valid with no debug read in flight");
        return;
      end
      d = debug_expected.pop_front();
      if (debug_latency_max == 0 || cycle - d.issued < debug_latency_min) begin
        debug_latency_min = int'(cycle - d.issued);
      end
      if (cycle - d.issued > debug_latency_max) begin
        debug_latency_max = int'(cycle - d.issued);
      end
      if (cycle < d.issued + DEBUG_FIRST) begin
        fail($sformatf("%s: response too early", d.text));
      end
      if (d.known) begin
        if (sf_regs_dbg_rsp.entry_code !== d.entry_code[ENTRY_CODE_W-1:0]) begin
          fail($sformatf(
               "%s: entry_code expected 0x%0x (stored), seen 0x%0x",
               d.text,
               d.entry_code,
               sf_regs_dbg_rsp.entry_code
               ));
        end
        if (sf_regs_dbg_rsp.state_code !== d.state_code[SETSTATE_CODE_W-1:0]) begin
          fail($sformatf(
               "%s: state_code expected 0x%0x (stored), seen 0x%0x",
               d.text,
               d.state_code,
               sf_regs_dbg_rsp.state_code
               ));
        end
      end else if (sfm_debug(
              d.set, d.way, longint'(sf_regs_dbg_rsp.entry_code), int'(sf_regs_dbg_rsp.state_code)
          ) != 0) begin
        fail($sformatf("%s: %s", d.text, sfm_message()));
      end
    end else if (sf_regs_dbg_rsp.valid !== 1'b0) begin
      fail($sformatf("sf_regs_dbg_rsp.valid is %b", sf_regs_dbg_rsp.valid));
    end
    if (debug_expected.size() != 0 && cycle > debug_expected[0].issued + DEBUG_LAST) begin
      fail($sformatf("%s: no response within %0d cycles", debug_expected[0].text, DEBUG_LAST));
      void'(debug_expected.pop_front());
    end
  endfunction

  // SWEEP CHECKS
  // The model applies the sweep in s5, where the report of the same op is due.
  logic [NUM_CPORTS-1:0][WAY_W:0] sweep_expected_count;
  int sweep_expected_way;
  int sweep_expected_set;
  bit sweep_expected_valid = 1'b0;

  function automatic void sweep_model(inout stage_t s);
    int counts;
    int first;
    sf_entry_t entry[NUM_WAYS];
    int valid = sfm_valid_ways(s.act.set);
    s.swept = '0;
    for (int way = 0; way < NUM_WAYS; way++) begin
      entry[way] = sf_entry_t'(sfm_entry(s.act.set, way));
      s.swept[way] = valid[way] && ((entry[way].presence & s.sweep_mask) != '0);
    end
    counts = sfm_sweep(s.act.set, int'(s.sweep_mask), int'(s.sweep_silent), first);
    for (int port = 0; port < NUM_CPORTS; port++) begin
      sweep_expected_count[port] = (WAY_W + 1)'(counts >> (5 * port));
    end
    sweep_expected_way = first;
    sweep_expected_set = s.act.set;
    sweep_expected_valid = 1'b1;
    sweeps_checked++;
    if (first >= 0) begin
      sweep_first_tag = entry[first].tag;
    end
  endfunction

  tag_t sweep_first_tag;

  function automatic void check_sweep_report();
    logic [NUM_CPORTS-1:0][WAY_W:0] none;
    none = '0;
    if (!(stage[5].valid && stage[5].act.kind == ACT_SWEEP)) begin
      if (sf_regs_exerr !== 1'b0 || sf_regs_exerr_count !== none) begin
        fail($sformatf("exit error reported with no sweep in s5: exerr %b, counts %p",
                       sf_regs_exerr, sf_regs_exerr_count));
      end
    end
  endfunction

  // Checked after sweep_model has run for the sweep in s5
  function automatic void check_sweep_result();
    line_addr_t line;
    if (!sweep_expected_valid) begin
      return;
    end
    sweep_expected_valid = 1'b0;
    if (sf_regs_exerr !== (sweep_expected_way >= 0)) begin
      fail($sformatf("sweep of set %0d: exerr expected %0d, seen %b", sweep_expected_set,
                     sweep_expected_way >= 0, sf_regs_exerr));
    end
    if (sf_regs_exerr_count !== sweep_expected_count) begin
      fail($sformatf("sweep of set %0d: exit errors per port expected %p, seen %p",
                     sweep_expected_set, sweep_expected_count, sf_regs_exerr_count));
    end
    if (sweep_expected_way >= 0) begin
      exit_errors_seen++;
      if (stage[5].snapshot) begin
        line = line_from('0, set_t'(sweep_expected_set), sweep_first_tag);
        if (sf_regs_exerr_line !== line) begin
          fail($sformatf("sweep of set %0d: first line expected 0x%0x (way %0d), seen 0x%0x",
                         sweep_expected_set, line, sweep_expected_way, sf_regs_exerr_line));
        end
      end
    end
  endfunction

  // The corrected words and the second uncorrectable word of the op in s5
  function automatic void check_error_counts();
    int ce_count;
    int ue_count;
    if (!(stage[5].valid && stage[5].act.kind inside {ACT_LOOKUP, ACT_SWEEP, ACT_CLEAR})) begin
      return;
    end
    if (stage[5].act.kind == ACT_CLEAR && !clear_may_repair) begin
      return;
    end
    ce_count = $countones(stage[5].ce_ways) + stage[5].state_ce;
    ue_count = $countones(stage[5].ue_ways) + stage[5].state_ue;
    if (sf_regs_ce === 1'b1 && int'(sf_regs_ce_ways) != ce_count) begin
      fail($sformatf("%s: sf_regs_ce_ways expected %0d, seen %0d", describe_op(stage[5]),
                     ce_count, sf_regs_ce_ways));
    end
    if (sf_regs_ue === 1'b1 && sf_regs_ue_more !== (ue_count > 1)) begin
      fail($sformatf("%s: sf_regs_ue_more expected %0d, seen %b", describe_op(stage[5]),
                     ue_count > 1, sf_regs_ue_more));
    end
  endfunction

  // CYCLE
  // Inputs change at the falling edge and outputs are sampled one step later.
  task automatic step();
    @(negedge clk);
    cycle++;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: %0d cycles, %0d actions left", cycle, actions.size());
    end
    stage[7] = stage[6];
    stage[6] = stage[5];
    stage[5] = stage[4];
    stage[4] = stage[3];
    stage[3] = stage[2];
    stage[2] = stage[1];
    stage[1] = issued_now;
    check_written(stage[7]);
    if (stage[1].valid) begin
      read_back(stage[1]);
    end

    trk_sf_locked_ways_s2 = stage[2].valid ? stage[2].act.locked : way_vec_t'($urandom());
    if (stage[5].valid && stage[5].act.kind == ACT_LOOKUP) begin
      dec_sf_write_s5 = stage[5].write;
    end else begin
      dec_sf_write_s5 = random_write();
    end
    drive_s0();

    #1;
    check_stages();
    if (stage[4].valid && stage[4].act.kind == ACT_LOOKUP) begin
      stage[4].write = check_lookup(stage[4]);
    end
    // The filter registers the sweep masks, so a sweep in s4 next cycle uses
    // the configuration driven now
    if (stage[3].valid && stage[3].act.kind == ACT_SWEEP) begin
      stage[3].sweep_mask = regs_sf_sweep & ~regs_sf_domain;
      stage[3].sweep_silent = regs_sf_silent;
    end
    check_error_counts();
    check_sweep_report();
    if (stage[5].valid) begin
      if (stage[5].act.kind == ACT_SWEEP) begin
        sweep_model(stage[5]);
      end else if (stage[5].act.kind == ACT_LOOKUP) begin
        sfm_commit(stage[5].act.set, stage[5].write.valid, int'(stage[5].write.way),
                   int'(stage[5].write.entry), stage[5].write.touch);
      end else if (stage[5].act.kind == ACT_CLEAR) begin
        sfm_clear_lost(stage[5].act.set, clear_may_repair);
      end
    end
    check_sweep_result();
    check_pulses();
    check_debug();
    if (sf_arb_init_done !== 1'b1) begin
      fail($sformatf("sf_arb_init_done fell to %b without a reset", sf_arb_init_done));
    end
  endtask

  function automatic void flush();
    for (int k = 0; k <= 6; k++) begin
      stage[k].valid = 1'b0;
    end
    issued_now.valid = 1'b0;
    windows.delete();
    debug_expected.delete();
    clean_code.delete();
  endfunction

  // RESET AND INIT
  // The first operation goes out in the first cycle that sf_arb_init_done is high.
  task automatic reset_and_init(int unsigned cycles);
    int unsigned count = 0;
    @(negedge clk);
    cycle++;
    rst_n = 1'b0;
    arb_sf_op_s0 = random_op();
    dec_sf_write_s5 = random_write();
    #1;
    if (sf_op_s1.valid !== 1'b0 || sf_op_s2.valid !== 1'b0 || sf_op_s3.valid !== 1'b0
        || sf_op_s4.valid !== 1'b0 || sf_op_s5.valid !== 1'b0 || sf_arb_init_done !== 1'b0) begin
      fail("operation stages or sf_arb_init_done not cleared as reset is asserted");
    end
    flush();
    repeat (cycles) begin
      @(negedge clk);
      cycle++;
      arb_sf_op_s0 = random_op();
      trk_sf_locked_ways_s2 = way_vec_t'($urandom());
      dec_sf_write_s5 = random_write();
      #1;
      if (sf_op_s1.valid !== 1'b0 || sf_op_s2.valid !== 1'b0 || sf_op_s3.valid !== 1'b0
          || sf_op_s4.valid !== 1'b0 || sf_op_s5.valid !== 1'b0) begin
        fail("an operation stage is valid in reset");
      end
      if (sf_arb_init_done !== 1'b0 || sf_regs_ce !== 1'b0 || sf_regs_ue !== 1'b0
          || sf_regs_dbg_rsp.valid !== 1'b0) begin
        fail($sformatf(
             "in reset: init_done %b, ce %b, ue %b, dbg_rsp.valid %b",
             sf_arb_init_done,
             sf_regs_ce,
             sf_regs_ue,
             sf_regs_dbg_rsp.valid
             ));
      end
    end
    if (resets == 0) begin
      scramble_rams();
    end
    resets++;

    @(negedge clk);
    rst_n = 1'b1;
    forever begin
      @(posedge clk);
      count++;
      cycle++;
      #1;
      if (sf_op_s1.valid !== 1'b0 || sf_op_s2.valid !== 1'b0 || sf_op_s3.valid !== 1'b0
          || sf_op_s4.valid !== 1'b0 || sf_op_s5.valid !== 1'b0 || sf_regs_dbg_rsp.valid !== 1'b0) begin
        fail("an operation stage or the debug response is valid during init");
      end
      if (sf_regs_ce !== 1'b0 || sf_regs_ue !== 1'b0) begin
        fail("an error is reported during init");
      end
      if (sf_arb_init_done === 1'b1) begin
        break;
      end
      if (count > NUM_SETS + INIT_SLACK) begin
        fail($sformatf("sf_arb_init_done not high %0d cycles after reset", count));
        $fatal(1, "init did not finish");
      end
    end
    $display("cycle %0d: init done %0d cycles after reset for %0d sets", cycle, count, NUM_SETS);
    if (count < NUM_SETS) begin
      fail($sformatf(
           "init done after %0d cycles, %0d sets cannot be written in that time", count, NUM_SETS));
    end
    sfm_reset();
  endtask

  // TEST SEQUENCES
  function automatic void plan_init_sweep(int first, int last);
    add_phase("init: every set empty");
    for (int set = first; set <= last; set++) begin
      add_lookup(set, tag_t'($urandom()), DECIDE_NONE, ST_UD, '1, 0, 0);
    end
    for (int set = first; set <= last; set++) begin
      add_debug(set, $urandom_range(NUM_WAYS - 1));
    end
    add_drain();
  endfunction

  function automatic void plan_discovery();
    add_phase("way RAM discovery");
    for (int way = 0; way < NUM_WAYS; way++) begin
      action_t a = blank(ACT_LOOKUP, DISCOVERY_SET);
      a.tag = tag_t'(16'h100 + way);
      a.decide = DECIDE_ALLOCATE;
      a.presence = cport_vec_t'(1 << (way % NUM_CPORTS));
      a.discover = 1'b1;
      actions.push_back(a);
    end
    add_drain();
  endfunction

  // A set full of lines held inside the domain, all ways touched in order, then
  // sixteen allocations. Tree pseudo-LRU then takes the ways in bit-reversed order.
  function automatic void plan_plru_order();
    int order[NUM_WAYS];
    add_phase("pseudo-LRU order");
    add_domain('1);
    for (int way = 0; way < NUM_WAYS; way++) begin
      add_lookup(PLRU_SET, tag_t'(16'h200 + way), DECIDE_ALLOCATE, ST_S, cport_vec_t'(3), 0);
    end
    for (int way = 0; way < NUM_WAYS; way++) begin
      add_lookup_of_way(PLRU_SET, way, DECIDE_TOUCH_HIT);
    end
    for (int i = 0; i < NUM_WAYS; i++) begin
      order[i] = {i[0], i[1], i[2], i[3]};
    end
    for (int i = 0; i < NUM_WAYS; i++) begin
      action_t a = blank(ACT_LOOKUP, PLRU_SET);
      a.tag = tag_t'(16'h300 + i);
      a.decide = DECIDE_ALLOCATE;
      a.state = ST_UD;
      a.presence = cport_vec_t'(1 << (i % NUM_CPORTS));
      a.expect_victim = order[i];
      a.expect_hit = 0;
      actions.push_back(a);
    end
    // hits without a touch leave the order alone, touches of ways move it
    add_lookup_of_way(PLRU_SET, 0, DECIDE_NONE);
    add_lookup_of_way(PLRU_SET, 5, DECIDE_TOUCH_HIT);
    add_lookup_of_way(PLRU_SET, 9, DECIDE_TOUCH_HIT);
    for (int i = 0; i < 8; i++) begin
      add_lookup(PLRU_SET, tag_t'(16'h400 + i), DECIDE_ALLOCATE, ST_UC, cport_vec_t'(1), 0);
    end
    add_drain();
  endfunction

  // Every bit of an entry and of a set-state word, one at a time, then pairs
  function automatic void plan_secded();
    tag_t line = tag_t'(16'h500);
    add_phase("SECDED: single errors in every entry bit");
    add_domain('1);
    for (int way = 0; way < 5; way++) begin
      add_lookup(BITS_SET, tag_t'(16'h500 + way), DECIDE_ALLOCATE, ST_UD, cport_vec_t'(way + 1), 0);
    end
    for (int position = 0; position < ENTRY_CODE_W; position++) begin
      add_inject_tag(BITS_SET, line, longint'(1) << position);
      add_lookup(BITS_SET, line, DECIDE_NONE, ST_UD, '1, 1, 0);
    end
    // errors in ways the lookup does not hit are repaired too
    for (int position = 0; position < ENTRY_CODE_W; position += 3) begin
      add_inject_tag(BITS_SET, tag_t'(16'h502), longint'(1) << position);
      add_inject_tag(BITS_SET, tag_t'(16'h503), longint'(1) << ((position + 7) % ENTRY_CODE_W));
      add_lookup(BITS_SET, tag_t'(16'h5ff), DECIDE_NONE, ST_UD, '1, 0, 0);
    end

    add_phase("SECDED: single errors in every set-state bit, flag clear and set");
    for (int position = 0; position < SETSTATE_CODE_W; position++) begin
      add_inject(PLRU_SET, STATE_WORD, longint'(1) << position);
      add_lookup(PLRU_SET, tag_t'(16'h600 + position), DECIDE_NONE, ST_UD, '1, 0, 0);
    end
    add_inject(PLRU_SET, 4, bit_mask(ENTRY_CODE_W, 2));
    add_lookup(PLRU_SET, tag_t'(16'h6ff), DECIDE_ALLOCATE, ST_UD, '1, 0, 1);
    for (int position = 0; position < SETSTATE_CODE_W; position++) begin
      add_inject(PLRU_SET, STATE_WORD, longint'(1) << position);
      add_lookup(PLRU_SET, tag_t'(16'h600 + position), DECIDE_NONE, ST_UD, '1, 0, 1);
    end
    add_clear(PLRU_SET);
    add_lookup(PLRU_SET, tag_t'(16'h6fe), DECIDE_NONE, ST_UD, '1, 0, 0);

    add_phase("SECDED: double errors in every pair of entry bits");
    for (int way = 0; way < 3; way++) begin
      add_lookup(PAIRS_SET, tag_t'(16'h700 + way), DECIDE_ALLOCATE, ST_S, cport_vec_t'(1), 0);
    end
    for (int first = 0; first < ENTRY_CODE_W; first++) begin
      for (int second = first + 1; second < ENTRY_CODE_W; second++) begin
        add_inject_tag(PAIRS_SET, tag_t'(16'h701),
                       (longint'(1) << first) | (longint'(1) << second));
        add_lookup(PAIRS_SET, tag_t'(16'h701), DECIDE_ALLOCATE, ST_S, cport_vec_t'(1), 0, 1);
        add_clear(PAIRS_SET);
      end
    end

    add_phase("SECDED: double errors in every pair of set-state bits");
    for (int first = 0; first < SETSTATE_CODE_W; first++) begin
      for (int second = first + 1; second < SETSTATE_CODE_W; second++) begin
        add_inject(PAIRS_SET, STATE_WORD, (longint'(1) << first) | (longint'(1) << second));
        add_lookup(PAIRS_SET, tag_t'(16'h700), DECIDE_NONE, ST_S, '1, 1, 1);
        add_lookup(PAIRS_SET, tag_t'(16'h701), DECIDE_NONE, ST_S, '1, 1, 1);
        add_clear(PAIRS_SET);
      end
    end
    add_drain();
  endfunction

  // Design review finding 3: an uncorrectable error in a way with a dirty owner and
  // in the set-state word, lookups of the lost line and of others, then the clear.
  function automatic void plan_lost_flag();
    tag_t lost_line = tag_t'(16'h800);
    tag_t shared_line = tag_t'(16'h801);
    tag_t owned_line = tag_t'(16'h802);
    tag_t absent_line = tag_t'(16'h8ff);
    cport_vec_t owner = cport_vec_t'(1 << (2 % NUM_CPORTS));
    add_phase("lost flag: uncorrectable error in a way with a dirty owner");
    add_domain('1);
    add_lookup(LOST_SET, lost_line, DECIDE_ALLOCATE, ST_UD, owner, 0, 0);
    add_lookup(LOST_SET, shared_line, DECIDE_ALLOCATE, ST_S, cport_vec_t'(3), 0, 0);
    add_lookup(LOST_SET, owned_line, DECIDE_ALLOCATE, ST_UC, cport_vec_t'(1), 0, 0);
    add_debug(LOST_SET, 0);
    add_inject_tag(LOST_SET, lost_line, bit_mask(ENTRY_CODE_W, 2));
    add_lookup(LOST_SET, lost_line, DECIDE_NONE, ST_UD, '1, 0, 1);
    add_lookup(LOST_SET, lost_line, DECIDE_NONE, ST_UD, '1, 0, 1);
    add_lookup(LOST_SET, shared_line, DECIDE_NONE, ST_UD, '1, 1, 1);
    add_lookup(LOST_SET, owned_line, DECIDE_TOUCH_HIT, ST_UD, '1, 1, 1);
    add_lookup(LOST_SET, absent_line, DECIDE_NONE, ST_UD, '1, 0, 1);
    for (int way = 0; way < NUM_WAYS; way++) begin
      add_debug(LOST_SET, way);
    end
    // an allocation in the lost set names every port of the domain
    add_lookup(LOST_SET, lost_line, DECIDE_ALLOCATE, ST_UD, '1, 0, 1);
    add_lookup(LOST_SET, lost_line, DECIDE_ALLOCATE, ST_UD, '1, 1, 1);
    add_lookup(LOST_SET, shared_line, DECIDE_INVALIDATE_HIT, ST_UD, '1, 1, 1);
    add_lookup(LOST_SET, shared_line, DECIDE_NONE, ST_UD, '1, 0, 1);

    add_phase("lost flag: uncorrectable set-state word in a lost set");
    add_inject(LOST_SET, STATE_WORD, bit_mask(SETSTATE_CODE_W, 2));
    add_lookup(LOST_SET, owned_line, DECIDE_NONE, ST_UD, '1, 1, 1);
    add_lookup(LOST_SET, lost_line, DECIDE_NONE, ST_UD, '1, 1, 1);
    add_debug(LOST_SET, 1);
    add_clear(LOST_SET);
    add_lookup(LOST_SET, owned_line, DECIDE_NONE, ST_UD, '1, 1, 0);
    add_lookup(LOST_SET, lost_line, DECIDE_NONE, ST_UD, '1, 1, 0);
    add_lookup(LOST_SET, absent_line, DECIDE_NONE, ST_UD, '1, 0, 0);
    add_debug(LOST_SET, 2);

    add_phase("lost flag: uncorrectable set-state word in a clean set");
    add_lookup(STATE_LOST_SET, lost_line, DECIDE_ALLOCATE, ST_UD, owner, 0, 0);
    add_inject(STATE_LOST_SET, STATE_WORD, bit_mask(SETSTATE_CODE_W, 2));
    add_lookup(STATE_LOST_SET, absent_line, DECIDE_NONE, ST_UD, '1, 0, 1);
    for (int i = 0; i < 20; i++) begin
      add_lookup(STATE_LOST_SET, tag_t'(16'h900 + i), DECIDE_ALLOCATE, random_state(),
                 cport_vec_t'(i + 1), 0, 1);
    end
    add_lookup(STATE_LOST_SET, lost_line, DECIDE_NONE, ST_UD, '1, -1, 1);
    add_debug(STATE_LOST_SET, 3);
    add_clear(STATE_LOST_SET);
    add_clear(STATE_LOST_SET);
    add_lookup(STATE_LOST_SET, absent_line, DECIDE_NONE, ST_UD, '1, 0, 0);
    add_debug(STATE_LOST_SET, 3);

    // the clear rewrites the set-state word and leaves errors in the ways to lookups
    add_phase("lost flag: clear with errors in the ways");
    add_inject_tag(STATE_LOST_SET, tag_t'(16'h913), longint'(1) << 5);
    add_clear(STATE_LOST_SET);
    add_lookup(STATE_LOST_SET, tag_t'(16'h913), DECIDE_NONE, ST_UD, '1, 1, 0);
    add_inject_tag(STATE_LOST_SET, tag_t'(16'h912), bit_mask(ENTRY_CODE_W, 2));
    add_clear(STATE_LOST_SET);
    add_lookup(STATE_LOST_SET, tag_t'(16'h912), DECIDE_NONE, ST_UD, '1, 0, 1);
    add_clear(STATE_LOST_SET);
    add_drain();
  endfunction

  // Victim classes with chosen domains and locked ways
  function automatic void plan_victim_classes();
    add_phase("victim classes");
    add_domain(cport_vec_t'(1));
    for (int way = 0; way < NUM_WAYS; way++) begin
      add_lookup(TIER_SET, tag_t'(16'ha00 + way), DECIDE_ALLOCATE, ST_S,
                 (way % 4 == 1) ? cport_vec_t'(2) : cport_vec_t'(1), 0);
    end
    // every fourth line has no holder in the domain
    add_lookup(TIER_SET, tag_t'(16'haff), DECIDE_NONE, ST_S, '1, 0, 0);
    add_lookup(TIER_SET, tag_t'(16'haff), DECIDE_NONE, ST_S, '1, 0, 0, way_vec_t'(16'h0001));
    add_lookup(TIER_SET, tag_t'(16'haff), DECIDE_NONE, ST_S, '1, 0, 0, way_vec_t'(16'h1111));
    add_lookup(TIER_SET, tag_t'(16'haff), DECIDE_NONE, ST_S, '1, 0, 0, way_vec_t'(16'hffff));
    add_lookup(TIER_SET, tag_t'(16'haff), DECIDE_NONE, ST_S, '1, 0, 0, way_vec_t'(16'hfffe));
    add_lookup(TIER_SET, tag_t'(16'haff), DECIDE_NONE, ST_S, '1, 0, 0, way_vec_t'(16'h7fff));
    add_domain(cport_vec_t'(3));
    add_lookup(TIER_SET, tag_t'(16'haff), DECIDE_NONE, ST_S, '1, 0, 0);
    add_domain('0);
    add_lookup(TIER_SET, tag_t'(16'haff), DECIDE_NONE, ST_S, '1, 0, 0, way_vec_t'(16'h00ff));
    add_domain('1);
    add_lookup_of_way(TIER_SET, 6, DECIDE_INVALIDATE_HIT);
    add_lookup(TIER_SET, tag_t'(16'haff), DECIDE_NONE, ST_S, '1, 0, 0);
    add_lookup(TIER_SET, tag_t'(16'haff), DECIDE_NONE, ST_S, '1, 0, 0, way_vec_t'(16'h0040));
    add_inject(TIER_SET, 11, bit_mask(ENTRY_CODE_W, 2));
    add_lookup(TIER_SET, tag_t'(16'haff), DECIDE_NONE, ST_S, '1, 0, 1, way_vec_t'(16'h0040));
    add_clear(TIER_SET);
    add_drain();
  endfunction

  // Exit sweep: owner and sharer entries of swept ports, a silent port, errors in
  // the swept set, a lost set, a port added in the middle of a run of sweeps, and
  // lookups to the swept set on both sides of its sweep.
  function automatic void plan_sweep();
    cport_vec_t a = cport_vec_t'(1 << 1);
    cport_vec_t b = cport_vec_t'(1 << (NUM_CPORTS - 1));
    cport_vec_t other = cport_vec_t'(1);
    add_phase("sweep: owner and sharer entries of swept ports");
    add_domain('1);
    add_sweep_ports('0, '0);
    add_lookup(SWEEP_SET, tag_t'(16'hb00), DECIDE_ALLOCATE, ST_UD, a, 0, 0);
    add_lookup(SWEEP_SET, tag_t'(16'hb01), DECIDE_ALLOCATE, ST_UC, other, 0, 0);
    add_lookup(SWEEP_SET, tag_t'(16'hb02), DECIDE_ALLOCATE, ST_S, a | other, 0, 0);
    add_lookup(SWEEP_SET, tag_t'(16'hb03), DECIDE_ALLOCATE, ST_S, a, 0, 0);
    add_lookup(SWEEP_SET, tag_t'(16'hb04), DECIDE_ALLOCATE, ST_UD, b, 0, 0);
    add_lookup(SWEEP_SET, tag_t'(16'hb05), DECIDE_ALLOCATE, ST_S, a | b, 0, 0);
    add_lookup(SWEEP_SET, tag_t'(16'hb06), DECIDE_ALLOCATE, ST_UC, a, 0, 0);
    add_domain(~(a | b));
    add_sweep_ports(a | b, b);
    add_sweep(SWEEP_SET);
    for (int way = 0; way < NUM_WAYS; way++) begin
      add_debug(SWEEP_SET, way);
    end
    // a second pass finds nothing
    add_sweep(SWEEP_SET);
    add_lookup(SWEEP_SET, tag_t'(16'hb00), DECIDE_NONE, ST_UD, '1, 0, 0);
    add_lookup(SWEEP_SET, tag_t'(16'hb02), DECIDE_NONE, ST_UD, '1, 1, 0);

    add_phase("sweep: errors in the swept set");
    add_domain('1);
    add_sweep_ports('0, '0);
    add_lookup(SWEEP_SET, tag_t'(16'hb10), DECIDE_ALLOCATE, ST_UD, a, 0, 0);
    add_lookup(SWEEP_SET, tag_t'(16'hb11), DECIDE_ALLOCATE, ST_S, a | other, 0, 0);
    add_lookup(SWEEP_SET, tag_t'(16'hb12), DECIDE_ALLOCATE, ST_S, other, 0, 0);
    add_lookup(SWEEP_SET, tag_t'(16'hb13), DECIDE_ALLOCATE, ST_UD, a, 0, 0);
    add_inject_tag(SWEEP_SET, tag_t'(16'hb10), longint'(1) << 3);
    add_inject_tag(SWEEP_SET, tag_t'(16'hb12), longint'(1) << 20);
    add_inject_tag(SWEEP_SET, tag_t'(16'hb13), bit_mask(ENTRY_CODE_W, 2));
    add_inject(SWEEP_SET, STATE_WORD, longint'(1) << 2);
    add_domain(~a);
    add_sweep_ports(a, '0);
    add_sweep(SWEEP_SET);
    for (int way = 0; way < NUM_WAYS; way++) begin
      add_debug(SWEEP_SET, way);
    end
    add_clear(SWEEP_SET);

    add_phase("sweep: a lost set reports no exit error");
    add_domain('1);
    add_sweep_ports('0, '0);
    add_lookup(SWEEP_LOST_SET, tag_t'(16'hc00), DECIDE_ALLOCATE, ST_UD, a, 0, 0);
    add_lookup(SWEEP_LOST_SET, tag_t'(16'hc01), DECIDE_ALLOCATE, ST_S, a | other, 0, 0);
    add_lookup(SWEEP_LOST_SET, tag_t'(16'hc02), DECIDE_ALLOCATE, ST_UD, other, 0, 0);
    add_inject_tag(SWEEP_LOST_SET, tag_t'(16'hc02), bit_mask(ENTRY_CODE_W, 2));
    add_lookup(SWEEP_LOST_SET, tag_t'(16'hc02), DECIDE_NONE, ST_UD, '1, 0, 1);
    add_domain(~a);
    add_sweep_ports(a, '0);
    add_sweep(SWEEP_LOST_SET);
    add_debug(SWEEP_LOST_SET, 0);
    add_debug(SWEEP_LOST_SET, 1);
    add_clear(SWEEP_LOST_SET);

    // sweeps of a run of sets go back to back while a second port joins
    add_phase("sweep: a second port joins a run of sweeps");
    add_domain('1);
    add_sweep_ports('0, '0);
    for (int set = SWEEP_FIRST; set < SWEEP_FIRST + SWEEP_COUNT; set++) begin
      add_lookup(set, tag_t'(16'hd00 + set), DECIDE_ALLOCATE, ST_S, a | b | other, 0, 0);
      add_lookup(set, tag_t'(16'he00 + set), DECIDE_ALLOCATE, ST_UD, b, 0, 0);
    end
    add_domain(~(a | b));
    add_sweep_ports(a, '0);
    for (int set = SWEEP_FIRST; set < SWEEP_FIRST + SWEEP_COUNT; set++) begin
      if (set == SWEEP_FIRST + SWEEP_COUNT / 2) begin
        add_sweep_ports(a | b, '0);
      end
      add_sweep(set);
    end
    for (int set = SWEEP_FIRST; set < SWEEP_FIRST + SWEEP_COUNT; set++) begin
      add_debug(set, $urandom_range(NUM_WAYS - 1));
    end

    add_phase("sweep: lookups before and after the sweep of their set");
    add_domain('1);
    add_sweep_ports('0, '0);
    add_lookup(SWEEP_SET, tag_t'(16'hb20), DECIDE_ALLOCATE, ST_UD, a, 0, 0);
    add_domain(~a);
    add_sweep_ports(a, '0);
    add_lookup(SWEEP_SET, tag_t'(16'hb20), DECIDE_TOUCH_HIT, ST_UD, '1, 1, 0);
    add_sweep(SWEEP_SET);
    add_lookup(SWEEP_SET, tag_t'(16'hb20), DECIDE_NONE, ST_UD, '1, 0, 0);
    add_lookup(SWEEP_SET, tag_t'(16'hb21), DECIDE_ALLOCATE, ST_S, a | other, 0, 0);
    add_sweep(SWEEP_SET);
    add_lookup(SWEEP_SET, tag_t'(16'hb21), DECIDE_NONE, ST_UD, '1, 1, 0);
    add_debug(SWEEP_SET, 0);
    add_sweep_ports('0, '0);
    add_domain('1);
    add_drain();
  endfunction

  function automatic void plan_random(int unsigned count);
    action_t a = blank(ACT_RANDOM, 0);
    a.count = count;
    add_phase($sformatf(
              "random: %0d operations over sets %0d %0d %0d %0d",
              count,
              random_sets[0],
              random_sets[1],
              random_sets[2],
              random_sets[3]
              ));
    actions.push_back(a);
  endfunction

  task automatic run_until_empty();
    while (actions.size() != 0 || random_left != 0 || !pipe_empty() || stage[7].valid
           || issued_now.valid || windows.size() != 0 || debug_expected.size() != 0) begin
      step();
    end
  endtask

  // MAIN
  initial begin
    int unsigned random_ops;
    random_ops = RANDOM_OPS;
    void'($value$plusargs("sf_ops=%d", random_ops));
    trace = $test$plusargs("sf_trace");
    clear_may_repair = !$test$plusargs("sf_clear_keeps_ways");
    rst_n = 1'b0;
    regs_sf_domain = '1;
    domain_now = '1;
    arb_sf_op_s0 = '0;
    trk_sf_locked_ways_s2 = '0;
    dec_sf_write_s5 = '0;
    for (int k = 0; k <= 6; k++) begin
      stage[k].valid = 1'b0;
    end
    issued_now.valid = 1'b0;
    foreach (trk_open[trk]) begin
      trk_open[trk] = 1'b0;
    end
    report_latency[ACT_LOOKUP] = -1;
    report_latency[ACT_DEBUG]  = -1;
    report_latency[ACT_CLEAR]  = -1;
    report_latency[ACT_SWEEP]  = -1;
    regs_sf_sweep = '0;
    regs_sf_silent = '0;
    sfm_config(NUM_SETS, NUM_CPORTS, TAG_W);
    $display(
        "snoop filter unit test: %0d sets, %0d caching ports, %0d tag bits, %0d random operations",
        NUM_SETS, NUM_CPORTS, TAG_W, random_ops);

    #1;
    sort_rams();
    reset_and_init(4);

    // init, then mapping of the way RAMs for the backdoor
    plan_init_sweep(0, NUM_SETS - 1);
    plan_discovery();
    run_until_empty();
    foreach (way_found[way]) begin
      if (!way_found[way]) begin
        $fatal(1, "way discovery: way %0d was never written", way);
      end
    end
    mapped = 1'b1;

    plan_plru_order();
    plan_victim_classes();
    plan_lost_flag();
    plan_secded();
    plan_sweep();
    run_until_empty();

    // random traffic, a reset in the middle of it, then more random traffic
    random_sets[0] = 0;
    random_sets[1] = NUM_SETS - 1;
    random_sets[2] = $urandom_range(NUM_SETS / 2 - 1, 16);
    random_sets[3] = $urandom_range(NUM_SETS - 2, NUM_SETS / 2);
    foreach (random_tags[i, j]) begin
      random_tags[i][j] = (j == 0) ? '0 : (j == 1) ? '1 : tag_t'($urandom());
    end
    plan_random(random_ops / 2);
    run_until_empty();

    begin
      phase = "random traffic before a reset";
      random_left = 200 + $urandom_range(50);
      while (random_left != 0 || actions.size() != 0 || in_flight() < 3) begin
        if (random_left == 0 && actions.size() == 0) begin
          random_left = 1;
        end
        step();
      end
      phase = "reset in mid-traffic";
      $display("cycle %0d: %s, %0d operations in s0 to s5", cycle, phase, in_flight());
      reset_and_init(3);
    end
    plan_init_sweep(0, NUM_SETS - 1);
    add_domain('1);
    plan_random(random_ops / 2);
    run_until_empty();

    $display(
        "%0d operations, %0d lookups checked, %0d single and %0d double errors injected, %0d CE and %0d UE pulses, %0d lookups with every way locked, %0d resets",
        ops_issued, lookups_checked, injected_single, injected_double, ce_pulses, ue_pulses,
        victims_unavailable, resets);
    $display("%0d sweeps checked, %0d with exit errors", sweeps_checked, exit_errors_seen);
    $display(
        "debug responses %0d to %0d cycles after s0, error reports by %0d debug reads and %0d lost-flag clears",
        debug_latency_min, debug_latency_max, debug_reports, clear_reports);
    $display("%s", sfm_summary());
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
