// Unit testbench of the request arbiter and the hazard unit of one slice.
module tb_arb_hazard;
  import ihn_pkg::*;
  import ihn_trk_pkg::*;

  localparam int unsigned SLICE = 1;
  localparam int unsigned NUM_TEST_SETS = 8;
  localparam int unsigned TAGS_PER_SET = 4;
  localparam int unsigned NUM_LINES = NUM_TEST_SETS * TAGS_PER_SET;
  localparam int unsigned WAKE_LATENCY_MAX = 2;  // cycles from a hand-over to its wake-up
  localparam int unsigned REG_WAIT_MAX = 3;  // port grants a register operation may wait
  localparam int unsigned STALL_LIMIT = 20000;
  localparam int unsigned DRAIN_LIMIT = 100000;
  localparam int unsigned NO_TRK = NUM_TRK;  // victim entries are numbered after the trackers
  localparam int unsigned ACK_BASE = 2 * NUM_TRK;  // then the comp-ack table lines
  localparam int unsigned ACK_DELAY_MAX = 40;  // cycles from a move to its COMP_ACK

  // ---------------------------------------------------------------------------
  // CLOCK AND RESET
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // ---------------------------------------------------------------------------
  // DEVICES UNDER TEST
  logic         [NUM_PORTS-1:0] xbar_arb_req_valid;
  creq_t        [NUM_PORTS-1:0] xbar_arb_req;
  logic         [NUM_PORTS-1:0] arb_xbar_req_ready;
  slc_cfg_t                     regs_arb_cfg;
  logic                         sf_arb_init_done;
  slc_dbg_req_t                 regs_arb_dbg_req;
  logic                         arb_regs_dbg_ack;
  slc_dbg_req_t                 regs_arb_lost_clr_req;
  logic                         arb_regs_lost_clr_ack;
  trk_vec_t                     trk_arb_free;
  logic                         arb_trk_alloc_valid;
  trk_idx_t                     arb_trk_alloc_idx;
  creq_t                        arb_trk_alloc_req;
  logic                         trk_arb_rerun_valid;
  trk_idx_t                     trk_arb_rerun_idx;
  creq_t                        trk_arb_rerun_req;
  logic                         arb_trk_rerun_ready;
  logic                         arb_trk_rsp_valid;
  port_idx_t                    arb_trk_rsp_port;
  crsp_t                        arb_trk_rsp;
  port_vec_t                    trk_arb_rsp_ready;
  logic                         arb_haz_alloc_valid;
  trk_idx_t                     arb_haz_alloc_idx;
  line_addr_t                   arb_haz_alloc_line;
  pipe_op_t                     arb_sf_op_s0;
  pipe_op_t                     sf_op_s1;
  pipe_op_t                     sf_op_s2;
  pipe_op_t                     sf_op_s3;
  pipe_op_t                     sf_op_s4;
  pipe_op_t                     sf_op_s5;
  logic                         arb_regs_retry;
  logic                         arb_regs_resend_err;
  port_idx_t                    arb_regs_resend_port;
  txn_t                         arb_regs_resend_txn;
  op_e                          arb_regs_resend_op;
  cport_vec_t                   arb_regs_sweep_done;
  logic                         haz_dec_sleep_s1;
  logic                         dec_haz_victim_valid_s4;
  trk_idx_t                     dec_haz_victim_idx_s4;
  line_addr_t                   dec_haz_victim_line_s4;
  logic                         trk_haz_release_valid;
  trk_idx_t                     trk_haz_release_idx;
  logic                         trk_haz_victim_done_valid;
  trk_idx_t                     trk_haz_victim_done_idx;
  trk_vec_t                     haz_trk_wake;
  logic                         trk_haz_release_ack;
  port_idx_t                    trk_haz_release_port;
  logic                         trk_haz_release_lock;
  way_t                         trk_haz_release_way;
  logic                         trk_haz_release_acked;
  logic                         haz_trk_ack_room;
  cport_vec_t                   trk_haz_ack_valid;
  trk_idx_t    [NUM_CPORTS-1:0] trk_haz_ack_trk;
  cport_vec_t                   haz_trk_ack_hit;
  trk_vec_t                     haz_trk_ack_held;
  cport_vec_t                   haz_trk_busy;
  ack_vec_t                     haz_trk_ack_lock;
  set_t        [NUM_ACK-1:0]    haz_trk_ack_lock_set;
  way_t        [NUM_ACK-1:0]    haz_trk_ack_lock_way;
  logic                         haz_trk_ack_rel_valid;
  logic                         haz_trk_ack_rel_lock;
  set_t                         haz_trk_ack_rel_set;
  tag_t                         haz_trk_ack_rel_tag;
  way_t                         haz_trk_ack_rel_way;

  ihn_arb #(
      .SLICE_ID(SLICE)
  ) u_arb (
      .clk                  (clk),
      .rst_n                (rst_n),
      .xbar_arb_req_valid   (xbar_arb_req_valid),
      .xbar_arb_req         (xbar_arb_req),
      .arb_xbar_req_ready   (arb_xbar_req_ready),
      .regs_arb_cfg         (regs_arb_cfg),
      .sf_arb_init_done     (sf_arb_init_done),
      .regs_arb_dbg_req     (regs_arb_dbg_req),
      .arb_regs_dbg_ack     (arb_regs_dbg_ack),
      .regs_arb_lost_clr_req(regs_arb_lost_clr_req),
      .arb_regs_lost_clr_ack(arb_regs_lost_clr_ack),
      .trk_arb_free         (trk_arb_free),
      .arb_trk_alloc_valid  (arb_trk_alloc_valid),
      .arb_trk_alloc_idx    (arb_trk_alloc_idx),
      .arb_trk_alloc_req    (arb_trk_alloc_req),
      .trk_arb_rerun_valid  (trk_arb_rerun_valid),
      .trk_arb_rerun_idx    (trk_arb_rerun_idx),
      .trk_arb_rerun_req    (trk_arb_rerun_req),
      .arb_trk_rerun_ready  (arb_trk_rerun_ready),
      .arb_trk_rsp_valid    (arb_trk_rsp_valid),
      .arb_trk_rsp_port     (arb_trk_rsp_port),
      .arb_trk_rsp          (arb_trk_rsp),
      .trk_arb_rsp_ready    (trk_arb_rsp_ready),
      .arb_haz_alloc_valid  (arb_haz_alloc_valid),
      .arb_haz_alloc_idx    (arb_haz_alloc_idx),
      .arb_haz_alloc_line   (arb_haz_alloc_line),
      .arb_sf_op_s0         (arb_sf_op_s0),
      .sf_op_s1             (sf_op_s1),
      .sf_op_s2             (sf_op_s2),
      .sf_op_s3             (sf_op_s3),
      .sf_op_s4             (sf_op_s4),
      .sf_op_s5             (sf_op_s5),
      .arb_regs_retry       (arb_regs_retry),
      .arb_regs_resend_err  (arb_regs_resend_err),
      .arb_regs_resend_port (arb_regs_resend_port),
      .arb_regs_resend_txn  (arb_regs_resend_txn),
      .arb_regs_resend_op   (arb_regs_resend_op),
      .arb_regs_sweep_done  (arb_regs_sweep_done)
  );

  ihn_hazard u_hazard (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_haz_cfg             (regs_arb_cfg),
      .arb_haz_alloc_valid      (arb_haz_alloc_valid),
      .arb_haz_alloc_idx        (arb_haz_alloc_idx),
      .arb_haz_alloc_line       (arb_haz_alloc_line),
      .sf_op_s1                 (sf_op_s1),
      .haz_dec_sleep_s1         (haz_dec_sleep_s1),
      .dec_haz_victim_valid_s4  (dec_haz_victim_valid_s4),
      .dec_haz_victim_idx_s4    (dec_haz_victim_idx_s4),
      .dec_haz_victim_line_s4   (dec_haz_victim_line_s4),
      .trk_haz_release_valid    (trk_haz_release_valid),
      .trk_haz_release_idx      (trk_haz_release_idx),
      .trk_haz_release_ack      (trk_haz_release_ack),
      .trk_haz_release_port     (trk_haz_release_port),
      .trk_haz_release_lock     (trk_haz_release_lock),
      .trk_haz_release_way      (trk_haz_release_way),
      .trk_haz_release_acked    (trk_haz_release_acked),
      .trk_haz_victim_done_valid(trk_haz_victim_done_valid),
      .trk_haz_victim_done_idx  (trk_haz_victim_done_idx),
      .haz_trk_ack_room         (haz_trk_ack_room),
      .trk_haz_ack_valid        (trk_haz_ack_valid),
      .trk_haz_ack_trk          (trk_haz_ack_trk),
      .haz_trk_ack_hit          (haz_trk_ack_hit),
      .haz_trk_ack_held         (haz_trk_ack_held),
      .haz_trk_busy             (haz_trk_busy),
      .haz_trk_ack_lock         (haz_trk_ack_lock),
      .haz_trk_ack_lock_set     (haz_trk_ack_lock_set),
      .haz_trk_ack_lock_way     (haz_trk_ack_lock_way),
      .haz_trk_ack_rel_valid    (haz_trk_ack_rel_valid),
      .haz_trk_ack_rel_lock     (haz_trk_ack_rel_lock),
      .haz_trk_ack_rel_set      (haz_trk_ack_rel_set),
      .haz_trk_ack_rel_tag      (haz_trk_ack_rel_tag),
      .haz_trk_ack_rel_way      (haz_trk_ack_rel_way),
      .haz_trk_wake             (haz_trk_wake)
  );

  // ---------------------------------------------------------------------------
  // CHECK RESULTS
  int unsigned errors;
  int unsigned cycle;

  function automatic void fail(string msg);
    errors++;
    $error("cycle %0d: %s", cycle, msg);
  endfunction

  // ---------------------------------------------------------------------------
  // TEST LINES
  // A few sets and tags of this slice, so that requests meet on lines and sets.
  line_addr_t lines[NUM_LINES];
  int unsigned test_set[NUM_TEST_SETS];

  function automatic int line_index(line_addr_t line);
    for (int unsigned i = 0; i < NUM_LINES; i++) begin
      if (lines[i] == line) begin
        return int'(i);
      end
    end
    return -1;
  endfunction

  function automatic int line_in_set(int unsigned set_idx, int unsigned tag_idx);
    return int'(set_idx * TAGS_PER_SET + tag_idx);
  endfunction

  initial begin
    for (int unsigned s = 0; s < NUM_TEST_SETS; s++) begin
      test_set[s] = (s * 37 + 5) % NUM_SETS;
      for (int unsigned t = 0; t < TAGS_PER_SET; t++) begin
        lines[s*TAGS_PER_SET+t] =
            line_from(slice_idx_t'(SLICE), set_t'(test_set[s]), tag_t'(t * 3 + s + 1));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // MODEL STATE
  // Tracker model
  typedef enum int {
    T_FREE,
    T_NEW,    // first op in the pipeline
    T_SLEEP,
    T_WOKEN,  // waiting to rerun
    T_RERUN,  // rerun op in the pipeline
    T_RUN,
    T_REPLAY  // all ways locked, replays later
  } trk_state_e;

  trk_state_e tstate[NUM_TRK];
  creq_t tsreq[NUM_TRK];
  int tline[NUM_TRK];
  bit twake_early[NUM_TRK];  // woken while its sleeping op was still in the pipeline
  int ttimer[NUM_TRK];
  bit thold[NUM_TRK];
  bit tvictim[NUM_TRK];
  int tvictim_line[NUM_TRK];
  int tvictim_at[NUM_TRK];  // timer value at which the victim is done
  bit toffered[NUM_TRK];
  int tslept_at_s1[NUM_TRK];  // 1 slept, 0 did not, -1 not seen
  int twakes[NUM_TRK];
  int tsleep_since[NUM_TRK];

  // Reference wait chains: per line, entries in the order they reached the CAM
  int line_q[NUM_LINES][$];
  bit waiting[NUM_TRK];
  int wake_due[NUM_TRK];
  int wake_log[$];

  // Comp-ack table model: lines moved from trackers until their release
  typedef struct {
    int id;
    int port;
    int trk;
    int li;
    line_addr_t line;
    bit lock;
    way_t way;
    bit acked;
    int due;     // cycle of its COMP_ACK
    int since;   // first cycle in the table
  } ack_item_t;

  ack_item_t ack_q[$];
  int ack_next_id;
  int move_pct;  // chance that a release of a caching request moves to the table
  bit ack_mute[NUM_CPORTS];  // the port sends no COMP_ACK
  bit ack_sent[NUM_CPORTS];  // a COMP_ACK was driven in this cycle
  int ack_sent_id[NUM_CPORTS];
  bit stray_sent[NUM_CPORTS];
  int unsigned n_move;
  int unsigned n_ack_release;
  int unsigned n_ack_wake;
  int unsigned n_stray;

  // Pipeline sideband
  logic slept_s2;
  logic slept_s3;
  logic slept_s4;
  logic replay_s4;

  // Ports
  typedef enum int {
    K_NEW,
    K_RESEND,        // granted re-send on a credit
    K_BAD_RESEND,    // granted flag without a credit
    K_GIVE_BACK,     // re-send refused by the adapter, returning its credit
    K_BAD_GIVE_BACK  // give-back with no credit held
  } req_kind_e;

  typedef struct {
    creq_t     req;
    req_kind_e kind;
  } port_item_t;

  bit cur_valid[NUM_PORTS];
  port_item_t cur_item[NUM_PORTS];
  int cur_since[NUM_PORTS];
  port_item_t pend_q[NUM_PORTS][$];
  creq_t retried_q[NUM_PORTS][NUM_QOS][$];
  int uncredited[NUM_PORTS][NUM_QOS];
  int retried_last[NUM_PORTS][NUM_QOS];  // retries of the previous cycle, not counted yet
  int retried_now[NUM_PORTS][NUM_QOS];
  int credits[NUM_PORTS][NUM_QOS];
  int txn_next[NUM_PORTS];
  int trk_of_txn[NUM_PORTS][256];
  int reserved;  // credit grants not yet used
  int give_back_at[$];  // cycles of the give-backs that used a reservation

  // Credit aging. For each port and class, the input cycle of the request that
  // opened it, and the retries that the arbiter counts in this cycle and counted in
  // the one before, when its aging registers were loaded.
  int type_start[NUM_PORTS][NUM_QOS];  // -1 while nothing waits
  int counted_cur[NUM_PORTS][NUM_QOS];
  int start_cur[NUM_PORTS][NUM_QOS];
  int counted_prev[NUM_PORTS][NUM_QOS];
  int start_prev[NUM_PORTS][NUM_QOS];
  int counted_prev2[NUM_PORTS][NUM_QOS];  // one cycle further back, for the oldest choice
  int start_prev2[NUM_PORTS][NUM_QOS];
  int unsigned n_aged_credit;
  bit aged_waiting_model;

  // Register operations
  int dbg_grants;
  int clr_grants;

  // Tracker pool history for the admission rule
  trk_vec_t free_past1;
  trk_vec_t free_past2;
  trk_vec_t credit_past1;  // free
  trk_vec_t credit_past2;

  // Trackers that wait only for their comp-ack. A tracker enters the state in
  // the last ack_tail cycles of its run and leaves it when it is free again.

  // Knobs
  bit random_on;
  int gen_pm;  // chance per port and cycle of a new request, per mille
  int hot_pct;
  int hot_lines;
  int run_min;
  int run_max;
  int victim_pct;
  int replay_pct;
  int rsp_ready_pct;
  port_vec_t rsp_ready_mask;
  int reg_pct;
  int resend_pct;
  int give_back_pct;  // chance that a re-send is a give-back
  bit hold_new;

  // Directed triggers: when a request to trig_line is allocated, its tracker's
  // s1 cycle also carries the release (or victim done) of trig_trk.
  bit trig_armed;
  int trig_line;
  int trig_trk;
  bit trig_victim;
  int trig_s1_trk;
  bit force_release;
  int force_release_trk;
  bit force_victim_done;
  int force_victim_done_trk;
  bit force_victim;
  int force_victim_line;

  // Statistics
  int unsigned n_alloc;
  int unsigned n_retry;
  int unsigned n_credit;
  int unsigned n_resend;
  int unsigned n_sleep;
  int unsigned n_wake;
  int unsigned n_direct_wake;
  int unsigned n_rerun;
  int unsigned n_victim;
  int unsigned n_dbg;
  int unsigned n_clr;
  int unsigned n_bad;
  int unsigned n_resend_err;
  int unsigned n_give_back;
  int unsigned n_give_back_drop;

  // RESEND error due in this cycle, from a granted request retried in the one before
  bit resend_due;
  creq_t resend_due_req;
  int resend_due_port;

  // ---------------------------------------------------------------------------
  // HELPERS
  function automatic int popcount(trk_vec_t vec);
    int n;
    n = 0;
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      n += int'(vec[i]);
    end
    return n;
  endfunction

  // Trackers held back for the classes above c
  function automatic int class_floor(int c);
    int floor;
    floor = 0;
    for (int k = c + 1; k < NUM_QOS; k++) begin
      floor += int'(regs_arb_cfg.reserve[k]);
    end
    return floor;
  endfunction

  // Age of a port and class in the previous cycle, which the aging registers hold in
  // this one. The count starts in the second cycle after the retry, with the wait at
  // the input plus one.
  function automatic int age_prev(int p, int c);
    int age;
    if (counted_prev[p][c] <= 0 || start_prev[p][c] < 0) begin
      return -1;
    end
    age = int'(cycle) - 2 - start_prev[p][c];
    return (age > 255) ? 255 : age;
  endfunction

  // Aging registers only below the top class
  function automatic bit type_aged(int p, int c);
    return regs_arb_cfg.age_limit != '0 && c < NUM_QOS - 1
        && age_prev(p, c) >= int'(regs_arb_cfg.age_limit);
  endfunction

  // The same two cycles back, as the oldest choice sees it behind its two registers
  function automatic int age_prev2(int p, int c);
    int age;
    if (counted_prev2[p][c] <= 0 || start_prev2[p][c] < 0) begin
      return -1;
    end
    age = int'(cycle) - 3 - start_prev2[p][c];
    return (age > 255) ? 255 : age;
  endfunction

  function automatic bit type_aged2(int p, int c);
    return regs_arb_cfg.age_limit != '0 && c < NUM_QOS - 1
        && age_prev2(p, c) >= int'(regs_arb_cfg.age_limit);
  endfunction

  function automatic bit class_aged(int c);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (type_aged(p, c)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // An aged class takes credit grants by the rule of the class above it, and at
  // most by that of the class below the top
  function automatic int credit_floor(int c);
    if (class_aged(c) && c < NUM_QOS - 2) begin
      return class_floor(c + 1);
    end
    return class_floor(c);
  endfunction

  // The oldest aged port and class, lowest class and port on a tie; -1 if none
  function automatic int oldest_type();
    int best;
    int best_age;
    best = -1;
    best_age = -1;
    for (int c = 0; c < NUM_QOS; c++) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (type_aged2(p, c) && age_prev2(p, c) > best_age) begin
          best = c * NUM_PORTS + p;
          best_age = age_prev2(p, c);
        end
      end
    end
    return best;
  endfunction

  // The oldest aged port and class has aged twice the limit and goes ahead of
  // the top class
  function automatic bit oldest_overdue();
    int oldest;
    int limit;
    oldest = oldest_type();
    limit = 2 * int'(regs_arb_cfg.age_limit);
    if (limit > 255) begin
      limit = 255;
    end
    return oldest >= 0 && age_prev2(oldest % NUM_PORTS, oldest / NUM_PORTS) >= limit;
  endfunction

  function automatic creq_t make_req(int port, int line_idx, int qos);
    creq_t req;
    req = '0;
    req.op = op_e'($urandom_range(11, 0));
    req.addr = {lines[line_idx], LINE_OFFSET_W'($urandom_range(63, 0))};
    req.src = port_idx_t'(port);
    req.txn = txn_t'(txn_next[port]);
    req.qos = qos_t'(qos);
    req.size = 3'($urandom_range(6, 0));
    req.amo = AMO_SWAP;
    txn_next[port] = (txn_next[port] + 1) % 256;
    return req;
  endfunction

  function automatic int random_line();
    if (int'($urandom_range(99, 0)) < hot_pct) begin
      return int'($urandom_range(hot_lines - 1, 0));
    end
    return int'($urandom_range(NUM_LINES - 1, 0));
  endfunction

  // A new head that sleeps is owed a wake-up
  function automatic void head_changed(int li);
    int head;
    if (line_q[li].size() == 0) begin
      return;
    end
    head = line_q[li][0];
    if (head < NO_TRK && waiting[head]) begin
      waiting[head]  = 1'b0;
      wake_due[head] = int'(cycle) + WAKE_LATENCY_MAX;
    end
  endfunction

  function automatic int ack_find(int id);
    foreach (ack_q[i]) begin
      if (ack_q[i].id == id) begin
        return i;
      end
    end
    return -1;
  endfunction

  // A port and tracker index that an unacknowledged line still waits on
  function automatic bit ack_owed(int port, int trk);
    foreach (ack_q[i]) begin
      if (!ack_q[i].acked && ack_q[i].port == port && ack_q[i].trk == trk) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Table release seen one cycle late, ahead of the wake-ups it causes
  function automatic void ack_release_seen();
    int k;
    int li;
    k = -1;
    foreach (ack_q[i]) begin
      if (k < 0 && set_of(ack_q[i].line) == haz_trk_ack_rel_set
          && tag_of(ack_q[i].line) == haz_trk_ack_rel_tag) begin
        k = i;
      end
    end
    if (k < 0) begin
      fail("comp-ack table released a line it does not hold");
      return;
    end
    if (!ack_q[k].acked) begin
      fail($sformatf("table line of tracker %0d released before its COMP_ACK", ack_q[k].trk));
    end
    if (haz_trk_ack_rel_lock !== ack_q[k].lock
        || (ack_q[k].lock && haz_trk_ack_rel_way !== ack_q[k].way)) begin
      fail("table release with the wrong way lock");
    end
    li = ack_q[k].li;
    if (line_q[li].size() == 0 || line_q[li][0] != ACK_BASE + ack_q[k].id) begin
      fail("table line released while not the head of its line");
    end else begin
      void'(line_q[li].pop_front());
      if (line_q[li].size() != 0 && line_q[li][0] < NO_TRK) begin
        n_ack_wake++;
      end
      head_changed(li);
    end
    ack_q.delete(k);
    n_ack_release++;
  endfunction

  // ---------------------------------------------------------------------------
  // CYCLE MODEL
  // Samples every output of the cycle that ends at this edge, checks it against
  // the rules and drives the inputs of the next cycle.
  trk_vec_t free_next;
  logic next_release_valid;
  int next_release_trk;
  logic next_victim_done_valid;
  int next_victim_done_trk;

  always @(posedge clk) begin
    if (!rst_n) begin
      cycle <= 0;
    end else begin
      model_cycle();
      cycle <= cycle + 1;
    end
  end

  task automatic model_cycle();
    bit credit_now;
    int reserved_before;
    int reserved_seen;  // as the arbiter's admission sees it
    int contfree;
    int free_now;
    int contcredit;
    int credit_now_pool;
    bit rsp_used;

    // COMP-ACK TABLE
    // Outputs first, from the table as it stands after the cycles before
    if (haz_trk_ack_rel_valid) begin
      ack_release_seen();
    end
    for (int unsigned p = 0; p < NUM_CPORTS; p++) begin
      bit owes;
      owes = 1'b0;
      foreach (ack_q[i]) begin
        if (ack_q[i].port == int'(p) && !ack_q[i].acked && ack_q[i].since <= int'(cycle)) begin
          owes = 1'b1;
        end
      end
      if (haz_trk_busy[p] !== owes) begin
        fail($sformatf("port %0d busy %b in the table, expected %b", p, haz_trk_busy[p], owes));
      end
      if (ack_sent[p]) begin
        int k;
        k = ack_find(ack_sent_id[p]);
        if (haz_trk_ack_hit[p] !== 1'b1) begin
          fail($sformatf("COMP_ACK of port %0d found no table line", p));
        end
        if (k >= 0) begin
          ack_q[k].acked = 1'b1;
        end
      end else if (stray_sent[p] && haz_trk_ack_hit[p] !== 1'b0) begin
        fail($sformatf("stray COMP_ACK of port %0d hit the table", p));
      end
      if (!regs_arb_cfg.link_up[p]) begin
        foreach (ack_q[i]) begin
          if (ack_q[i].port == int'(p)) begin
            ack_q[i].acked = 1'b1;
          end
        end
      end
    end
    foreach (ack_q[i]) begin
      if (!ack_q[i].acked && ack_q[i].since < int'(cycle) && !haz_trk_ack_held[ack_q[i].trk]) begin
        fail($sformatf("tracker %0d not held while the table waits under its tag", ack_q[i].trk));
      end
    end
    if (sf_op_s1.valid) begin
      way_vec_t locked;
      way_vec_t table_locked;
      table_locked = '0;
      for (int unsigned e = 0; e < NUM_ACK; e++) begin
        if (haz_trk_ack_lock[e] && haz_trk_ack_lock_set[e] == sf_op_s1.set) begin
          table_locked[haz_trk_ack_lock_way[e]] = 1'b1;
        end
      end
      locked = '0;
      foreach (ack_q[i]) begin
        if (ack_q[i].lock && ack_q[i].since <= int'(cycle)
            && set_of(ack_q[i].line) == sf_op_s1.set) begin
          locked[ack_q[i].way] = 1'b1;
        end
      end
      if (table_locked !== locked) begin
        fail($sformatf("table locks ways %h in s1, expected %h", table_locked, locked));
      end
    end

    // WAKE-UPS
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      if (haz_trk_wake[i]) begin
        n_wake++;
        twakes[i]++;
        wake_log.push_back(int'(i));
        if (wake_due[i] < 0) begin
          fail($sformatf("tracker %0d woken but not the head of its line", i));
        end
        wake_due[i] = -1;
        case (tstate[i])
          T_SLEEP: tstate[i] = T_WOKEN;
          T_NEW:   twake_early[i] = 1'b1;
          default: fail($sformatf("tracker %0d woken in state %s", i, tstate[i].name()));
        endcase
      end
    end
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      if (wake_due[i] >= 0 && int'(cycle) >= wake_due[i]) begin
        fail($sformatf("tracker %0d owns its line but was not woken", i));
        wake_due[i] = -1;
      end
      if (waiting[i] && int'(cycle) - tsleep_since[i] == STALL_LIMIT) begin
        fail($sformatf("tracker %0d sleeps for %0d cycles", i, STALL_LIMIT));
      end
    end

    // S1 COMPARE
    if (sf_op_s1.valid && sf_op_s1.kind == PK_NEW) begin
      int li;
      int t;
      bit expect_sleep;
      li = line_index(line_of(sf_op_s1.req.addr));
      t = int'(sf_op_s1.trk);
      expect_sleep = line_q[li].size() != 0;
      if (haz_dec_sleep_s1 !== expect_sleep) begin
        fail($sformatf(
             "tracker %0d line %0d: sleep %b, %0d requests ahead",
             t,
             li,
             haz_dec_sleep_s1,
             line_q[li].size()
             ));
      end
      tslept_at_s1[t] = int'(haz_dec_sleep_s1);
      line_q[li].push_back(t);
      if (expect_sleep) begin
        waiting[t] = 1'b1;
        tsleep_since[t] = int'(cycle);
        n_sleep++;
      end
    end else if (haz_dec_sleep_s1 !== 1'b0) begin
      fail("sleep raised for an op that is not a new request");
    end

    // HAND-OVERS
    if (trk_haz_victim_done_valid) begin
      int v;
      int li;
      v  = int'(trk_haz_victim_done_idx);
      li = tvictim_line[v];
      if (line_q[li].size() == 0 || line_q[li][0] != NO_TRK + v) begin
        fail($sformatf("victim of tracker %0d done while not the head of its line", v));
      end else begin
        void'(line_q[li].pop_front());
        if (line_q[li].size() != 0 && line_q[li][0] == int'(sf_op_s1.trk) && sf_op_s1.valid
            && haz_dec_sleep_s1) begin
          n_direct_wake++;
        end
        head_changed(li);
      end
      tvictim[v] = 1'b0;
    end
    if (trk_haz_release_valid) begin
      int r;
      int li;
      r  = int'(trk_haz_release_idx);
      li = tline[r];
      if (line_q[li].size() == 0 || line_q[li][0] != r) begin
        fail($sformatf("tracker %0d released while not the head of its line", r));
      end else if (trk_haz_release_ack) begin
        ack_item_t item;
        if (!haz_trk_ack_room) begin
          fail("move to the comp-ack table without room");
        end
        item.id = ack_next_id++;
        item.port = int'(trk_haz_release_port);
        item.trk = r;
        item.li = li;
        item.line = line_of(tsreq[r].addr);
        item.lock = trk_haz_release_lock;
        item.way = trk_haz_release_way;
        item.acked = trk_haz_release_acked;
        item.due = int'(cycle) + int'($urandom_range(ACK_DELAY_MAX, 1));
        item.since = int'(cycle) + 1;
        ack_q.push_back(item);
        line_q[li][0] = ACK_BASE + item.id;
        n_move++;
      end else begin
        void'(line_q[li].pop_front());
        if (line_q[li].size() != 0 && line_q[li][0] == int'(sf_op_s1.trk) && sf_op_s1.valid
            && haz_dec_sleep_s1) begin
          n_direct_wake++;
        end
        head_changed(li);
      end
      tstate[r] = T_FREE;
    end

    // VICTIM RECORD
    if (dec_haz_victim_valid_s4) begin
      int v;
      int li;
      v  = int'(dec_haz_victim_idx_s4);
      li = line_index(dec_haz_victim_line_s4);
      if (line_q[li].size() != 0) begin
        fail("testbench chose a pending line as victim");
      end
      line_q[li].push_back(NO_TRK + v);
      tvictim[v] = 1'b1;
      tvictim_line[v] = li;
      n_victim++;
    end

    // S4: FLOW START
    if (sf_op_s4.valid && sf_op_s4.kind inside {PK_NEW, PK_RERUN}) begin
      int t;
      t = int'(sf_op_s4.trk);
      if (sf_op_s4.kind == PK_NEW && slept_s4) begin
        if (tstate[t] != T_NEW) begin
          fail($sformatf("tracker %0d sleeps in state %s", t, tstate[t].name()));
        end
        tstate[t] = twake_early[t] ? T_WOKEN : T_SLEEP;
        twake_early[t] = 1'b0;
      end else begin
        if (twake_early[t]) begin
          fail($sformatf("tracker %0d woken although it did not sleep", t));
          twake_early[t] = 1'b0;
        end
        if (line_q[tline[t]].size() == 0 || line_q[tline[t]][0] != t) begin
          fail($sformatf("tracker %0d runs while not the head of line %0d", t, tline[t]));
        end
        if (replay_s4) begin
          tstate[t] = T_REPLAY;
          ttimer[t] = int'($urandom_range(12, 1));
        end else begin
          tstate[t] = T_RUN;
          ttimer[t] = int'($urandom_range(run_max, run_min));
          if (tvictim[t]) begin
            tvictim_at[t] = int'($urandom_range(ttimer[t], 0));
          end
        end
      end
    end

    // ARBITER OUTPUTS
    free_now = popcount(trk_arb_free);
    contfree = popcount(trk_arb_free & free_past1 & free_past2);
    credit_now_pool = free_now;
    contcredit = contfree;
    reserved_before = reserved;

    // A give-back's reservation reaches the pool through the reservation
    // total, so admission sees it for two more cycles
    while (give_back_at.size() != 0 && int'(cycle) - give_back_at[0] > 2) begin
      void'(give_back_at.pop_front());
    end
    reserved_seen = reserved_before;
    foreach (give_back_at[i]) begin
      if (int'(cycle) - give_back_at[i] >= 1) begin
        reserved_seen++;
      end
    end
    credit_now = 1'b0;
    rsp_used = 1'b0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned c = 0; c < NUM_QOS; c++) begin
        counted_prev2[p][c] = counted_prev[p][c];
        start_prev2[p][c]   = start_prev[p][c];
        counted_prev[p][c]  = counted_cur[p][c];
        start_prev[p][c]    = start_cur[p][c];
        counted_cur[p][c]  = uncredited[p][c] - retried_last[p][c];
        start_cur[p][c]    = type_start[p][c];
      end
    end

    if (arb_sf_op_s0.valid) begin
      if ((sf_op_s1.valid && sf_op_s1.set == arb_sf_op_s0.set)
          || (sf_op_s2.valid && sf_op_s2.set == arb_sf_op_s0.set)
          || (sf_op_s3.valid && sf_op_s3.set == arb_sf_op_s0.set)
          || (sf_op_s4.valid && sf_op_s4.set == arb_sf_op_s0.set)
          || (sf_op_s5.valid && sf_op_s5.set == arb_sf_op_s0.set)) begin
        fail($sformatf("op of set %0d leaves s0 while its set is in flight", arb_sf_op_s0.set));
      end
    end

    // Credit grants
    if (arb_trk_rsp_valid && arb_trk_rsp.kind == RSPO_CREDIT) begin
      int p;
      int c;
      p = int'(arb_trk_rsp_port);
      c = int'(arb_trk_rsp.qos);
      rsp_used = 1'b1;
      credit_now = 1'b1;
      n_credit++;
      if (arb_trk_rsp.slice != slice_idx_t'(SLICE)) begin
        fail("credit grant with the wrong slice");
      end
      if (uncredited[p][c] == 0) begin
        fail($sformatf("credit grant to port %0d class %0d with no retried request", p, c));
      end else begin
        uncredited[p][c]--;
        credits[p][c]++;
        if (uncredited[p][c] == 0) begin
          type_start[p][c] = -1;
        end
      end
      if (credit_now_pool - reserved_before <= credit_floor(c)) begin
        fail($sformatf(
             "credit grant of class %0d with %0d free unreserved trackers",
             c,
             credit_now_pool - reserved_before
             ));
      end
      if (contcredit - reserved_before <= credit_floor(c)) begin
        fail($sformatf("credit grant of class %0d beyond the settled pool", c));
      end
      if (credit_floor(c) != class_floor(c)) begin
        n_aged_credit++;
      end
      // The top class goes first, unless the oldest aged port and class is
      // overdue. Below it, a lower class goes first only as the oldest aged port
      // and class, and while one is aged only it is granted.
      for (int q = 0; q < NUM_PORTS; q++) begin
        for (int k = c + 1; k < NUM_QOS; k++) begin
          if (uncredited[q][k] - retried_last[q][k] > 0 && trk_arb_rsp_ready[q]
              && contcredit - reserved_seen > class_floor(
                  k
              ) && (oldest_type() != c * NUM_PORTS + p
                    || (k == NUM_QOS - 1 && !oldest_overdue()))) begin
            fail($sformatf("credit grant of class %0d while port %0d class %0d waits", c, q, k));
          end
        end
      end
      // Below the top, a grant to another than the oldest aged port and class is
      // made only while that one's response path is full
      if (c < NUM_QOS - 1 && oldest_type() >= 0 && oldest_type() != c * NUM_PORTS + p
          && trk_arb_rsp_ready[oldest_type()%NUM_PORTS]
          && counted_cur[oldest_type()%NUM_PORTS][oldest_type()/NUM_PORTS] > 0) begin
        fail($sformatf("credit grant of port %0d class %0d while another is the oldest aged", p, c));
      end
      reserved++;
    end

    // The oldest aged port and class takes the credit grant whenever it surely can,
    // with a margin for the arbiter's late view of the pool
    begin
      int oldest;
      int q;
      int k;
      bit admitted;
      bit granted;
      bit top_waits;
      oldest = oldest_type();
      top_waits = credit_now && int'(arb_trk_rsp.qos) == NUM_QOS - 1;
      for (int r = 0; r < NUM_PORTS; r++) begin
        top_waits |= uncredited[r][NUM_QOS-1] > 0 && trk_arb_rsp_ready[r];
      end
      q = (oldest < 0) ? 0 : oldest % NUM_PORTS;
      k = (oldest < 0) ? 0 : oldest / NUM_PORTS;
      admitted = oldest >= 0 && contcredit - reserved_seen > credit_floor(k) + 4;
      granted = credit_now && int'(arb_trk_rsp_port) == q && int'(arb_trk_rsp.qos) == k;
      if (admitted && (!top_waits || oldest_overdue()) && counted_cur[q][k] > 0
          && trk_arb_rsp_ready[q] && !granted) begin
        fail($sformatf("port %0d class %0d aged %0d cycles and passed over", q, k, age_prev(q, k)));
      end
    end

    // A granted request retried in the previous cycle is a RESEND error, and
    // nothing else is
    if (arb_regs_resend_err !== resend_due) begin
      fail($sformatf("RESEND error %b, expected %b", arb_regs_resend_err, resend_due));
    end else if (resend_due && (int'(arb_regs_resend_port) != resend_due_port
        || arb_regs_resend_txn != resend_due_req.txn || arb_regs_resend_op != resend_due_req.op)) begin
      fail($sformatf(
           "RESEND error of port %0d txn %0d op %s, expected port %0d txn %0d op %s",
           arb_regs_resend_port,
           arb_regs_resend_txn,
           arb_regs_resend_op.name(),
           resend_due_port,
           resend_due_req.txn,
           resend_due_req.op.name()
           ));
    end
    if (arb_regs_resend_err) begin
      n_resend_err++;
    end
    resend_due = 1'b0;

    // Port requests. While an aged port and class waits, new requests below the
    // top class are retried.
    aged_waiting_model = oldest_type() >= 0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (arb_xbar_req_ready[p]) begin
        creq_t req;
        int c;
        bit retried;
        req = cur_item[p].req;
        c   = int'(req.qos);
        if (!cur_valid[p]) begin
          fail($sformatf("port %0d taken with no request", p));
        end
        if (regs_arb_dbg_req.valid && !arb_regs_dbg_ack) begin
          dbg_grants++;
        end
        if (regs_arb_lost_clr_req.valid && !arb_regs_lost_clr_ack) begin
          clr_grants++;
        end

        // A give-back takes no tracker and gets no answer. With a credit it
        // uses up the reservation, without one it is dropped and recorded.
        if (cur_item[p].kind inside {K_GIVE_BACK, K_BAD_GIVE_BACK}) begin
          if (arb_trk_alloc_valid || arb_haz_alloc_valid
              || (arb_sf_op_s0.valid && arb_sf_op_s0.kind == PK_NEW)) begin
            fail($sformatf("port %0d: give-back allocated a tracker", p));
          end
          if (arb_trk_rsp_valid && arb_trk_rsp.kind == RSPO_RETRY) begin
            fail($sformatf("port %0d: give-back answered with RETRY", p));
          end
          if (cur_item[p].kind == K_GIVE_BACK) begin
            n_give_back++;
            reserved--;
            give_back_at.push_back(int'(cycle));
          end else begin
            n_give_back_drop++;
            resend_due = 1'b1;
            resend_due_req = req;
            resend_due_port = int'(p);
          end
          cur_valid[p] = 1'b0;
          continue;
        end

        retried = arb_trk_rsp_valid && arb_trk_rsp.kind == RSPO_RETRY
            && int'(arb_trk_rsp_port) == int'(p);
        if (retried) begin
          rsp_used = 1'b1;
          n_retry++;
          if (arb_trk_rsp.txn != req.txn || int'(arb_trk_rsp.qos) != c
              || arb_trk_rsp.slice != slice_idx_t'(SLICE)) begin
            fail($sformatf("port %0d: retry response does not match its request", p));
          end
          if (!arb_regs_retry) begin
            fail("retry not counted");
          end
          if (cur_item[p].kind == K_RESEND) begin
            fail($sformatf("port %0d: granted re-send retried", p));
          end
          if (req.granted) begin
            resend_due = 1'b1;
            resend_due_req = req;
            resend_due_port = int'(p);
          end
          if (cur_item[p].kind == K_NEW && contfree - reserved_seen > class_floor(c)
              && !(c < NUM_QOS - 1 && aged_waiting_model)) begin
            fail($sformatf(
                 "port %0d class %0d retried with %0d settled unreserved trackers",
                 p,
                 c,
                 contfree - reserved_seen
                 ));
          end
          req.granted = 1'b0;
          retried_q[p][c].push_back(req);
          if (uncredited[p][c] == 0) begin
            type_start[p][c] = cur_since[p];
          end
          uncredited[p][c]++;
          retried_now[p][c]++;
        end else if (!(arb_trk_alloc_valid && arb_trk_alloc_req == req)) begin
          fail($sformatf("port %0d taken with neither a tracker nor a retry", p));
        end else begin
          int t;
          t = int'(arb_trk_alloc_idx);
          n_alloc++;
          if (cur_item[p].kind == K_BAD_RESEND) begin
            fail($sformatf("port %0d: granted re-send without a credit accepted", p));
          end else if (cur_item[p].kind == K_RESEND) begin
            n_resend++;
            reserved--;
          end else begin
            if (free_now - reserved_before - int'(credit_now) <= class_floor(c)) begin
              fail($sformatf("class %0d takes a tracker held back for higher classes", c));
            end
            if (contfree - reserved_before - int'(credit_now) <= class_floor(c)) begin
              fail($sformatf("class %0d takes a tracker beyond the settled pool", c));
            end
          end
          if (tstate[t] != T_FREE || !trk_arb_free[t]) begin
            fail($sformatf("tracker %0d allocated while busy", t));
          end
          if (arb_sf_op_s0.kind != PK_NEW || int'(arb_sf_op_s0.trk) != t
              || arb_sf_op_s0.set != set_of(
                  line_of(req.addr)
              ) || arb_sf_op_s0.tag != tag_of(
                  line_of(req.addr)
              ) || !arb_haz_alloc_valid || arb_haz_alloc_idx != arb_trk_alloc_idx ||
                  arb_haz_alloc_line != line_of(
                  req.addr
              )) begin
            fail("new op does not carry its request");
          end
          tstate[t] = T_NEW;
          tsreq[t] = req;
          tline[t] = line_index(line_of(req.addr));
          tslept_at_s1[t] = -1;
          twakes[t] = 0;
          thold[t] = hold_new;
          twake_early[t] = 1'b0;
          trk_of_txn[p][int'(req.txn)] = t;
          if (trig_armed && tline[t] == trig_line) begin
            trig_armed  = 1'b0;
            trig_s1_trk = t;
            if (trig_victim) begin
              force_victim_done = 1'b1;
              force_victim_done_trk = trig_trk;
            end else begin
              force_release = 1'b1;
              force_release_trk = trig_trk;
            end
          end
        end
        cur_valid[p] = 1'b0;
      end
    end

    if (arb_trk_rsp_valid && !rsp_used) begin
      fail("response that belongs to no port request");
    end
    if (arb_trk_rsp_valid && !trk_arb_rsp_ready[arb_trk_rsp_port]) begin
      fail("response while the port's queue is full");
    end
    if (arb_regs_retry && !(arb_trk_rsp_valid && arb_trk_rsp.kind == RSPO_RETRY)) begin
      fail("retry counted without a retry response");
    end
    if (arb_trk_alloc_valid && arb_xbar_req_ready == '0) begin
      fail("tracker allocated with no port request taken");
    end
    if (!sf_arb_init_done && (arb_xbar_req_ready != '0 || arb_trk_rerun_ready
        || arb_regs_dbg_ack || arb_regs_lost_clr_ack || arb_sf_op_s0.valid)) begin
      fail("something accepted before the filter is initialized");
    end

    // Reruns
    if (arb_trk_rerun_ready) begin
      int t;
      t = int'(trk_arb_rerun_idx);
      n_rerun++;
      if (!trk_arb_rerun_valid || tstate[t] != T_WOKEN) begin
        fail($sformatf("rerun of tracker %0d taken in state %s", t, tstate[t].name()));
      end
      if (arb_sf_op_s0.kind != PK_RERUN || int'(arb_sf_op_s0.trk) != t
          || arb_sf_op_s0.req != tsreq[t]) begin
        fail("rerun op does not carry its request");
      end
      tstate[t]   = T_RERUN;
      toffered[t] = 1'b0;
    end

    // Register operations
    if (arb_regs_dbg_ack) begin
      n_dbg++;
      if (arb_sf_op_s0.kind != PK_DEBUG || arb_sf_op_s0.set != regs_arb_dbg_req.set
          || arb_sf_op_s0.way != regs_arb_dbg_req.way) begin
        fail("debug op does not carry its request");
      end
      dbg_grants = 0;
    end
    if (arb_regs_lost_clr_ack) begin
      n_clr++;
      if (arb_sf_op_s0.kind != PK_CLEAR_LOST || arb_sf_op_s0.set != regs_arb_lost_clr_req.set) begin
        fail("lost-flag clear op does not carry its request");
      end
      clr_grants = 0;
    end
    if (dbg_grants > REG_WAIT_MAX || clr_grants > REG_WAIT_MAX) begin
      fail("register operation waits for more than three port grants");
      dbg_grants = 0;
      clr_grants = 0;
    end

    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned c = 0; c < NUM_QOS; c++) begin
        retried_last[p][c] = retried_now[p][c];
        retried_now[p][c]  = 0;
      end
    end

    drive_next_cycle();
  endtask

  // ---------------------------------------------------------------------------
  // NEXT CYCLE
  task automatic drive_next_cycle();
    pipe_op_t s3;
    logic victim_valid;
    int victim_trk;
    line_addr_t victim_line;
    logic replay;
    int rel;
    int vd;
    int start;

    // Tracker pool
    free_next = trk_arb_free;
    if (arb_trk_alloc_valid) begin
      free_next[arb_trk_alloc_idx] = 1'b0;
    end
    if (trk_haz_release_valid) begin
      free_next[trk_haz_release_idx] = 1'b1;
    end
    free_past2   <= free_past1;
    free_past1   <= trk_arb_free;
    trk_arb_free <= free_next;
    credit_past2     <= credit_past1;
    credit_past1     <= trk_arb_free;

    // Pipeline
    s3 = sf_op_s3;
    sf_op_s1 <= arb_sf_op_s0;
    sf_op_s2 <= sf_op_s1;
    sf_op_s3 <= sf_op_s2;
    sf_op_s4 <= sf_op_s3;
    sf_op_s5 <= sf_op_s4;
    slept_s2 <= haz_dec_sleep_s1;
    slept_s3 <= slept_s2;
    slept_s4 <= slept_s3;

    // Decide for the op entering s4: a victim, a replay or neither
    victim_valid = 1'b0;
    victim_trk = 0;
    victim_line = '0;
    replay = 1'b0;
    if (s3.valid && s3.kind inside {PK_NEW, PK_RERUN} && !(s3.kind == PK_NEW && slept_s3)) begin
      int t;
      t = int'(s3.trk);
      if (force_victim && s3.kind == PK_NEW) begin
        victim_valid = 1'b1;
        victim_line  = lines[force_victim_line];
        force_victim = 1'b0;
      end else if (!tvictim[t] && int'($urandom_range(99, 0)) < victim_pct) begin
        int set_idx;
        int li;
        set_idx = tline[t] / TAGS_PER_SET;
        li = line_in_set(set_idx, $urandom_range(TAGS_PER_SET - 1, 0));
        if (li != tline[t] && line_q[li].size() == 0) begin
          victim_valid = 1'b1;
          victim_line  = lines[li];
        end
      end else if (int'($urandom_range(99, 0)) < replay_pct) begin
        replay = 1'b1;
      end
      victim_trk = t;
    end
    dec_haz_victim_valid_s4 <= victim_valid;
    dec_haz_victim_idx_s4 <= trk_idx_t'(victim_trk);
    dec_haz_victim_line_s4 <= victim_line;
    replay_s4 <= replay;

    // Tracker timers
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      if (tstate[i] inside {T_RUN, T_REPLAY} && ttimer[i] > 0 && !thold[i]) begin
        ttimer[i]--;
      end
      if (tstate[i] == T_REPLAY && ttimer[i] == 0) begin
        tstate[i] = T_WOKEN;
      end
    end

    // Hand-overs: at most one release and one victim done per cycle
    rel = -1;
    vd  = -1;
    if (force_victim_done) begin
      vd = force_victim_done_trk;
      force_victim_done = 1'b0;
    end
    if (force_release) begin
      rel = force_release_trk;
      force_release = 1'b0;
    end
    start = int'($urandom_range(NUM_TRK - 1, 0));
    for (int unsigned n = 0; n < NUM_TRK; n++) begin
      int i;
      i = (start + int'(n)) % NUM_TRK;
      if (vd < 0 && tstate[i] == T_RUN && tvictim[i] && !thold[i] && ttimer[i] <= tvictim_at[i]
          && i != rel) begin
        vd = i;
      end
    end
    for (int unsigned n = 0; n < NUM_TRK; n++) begin
      int i;
      i = (start + int'(n)) % NUM_TRK;
      if (rel < 0 && tstate[i] == T_RUN && ttimer[i] == 0 && !thold[i]
          && (!tvictim[i] || vd == i)) begin
        rel = i;
      end
    end
    trk_haz_release_valid <= rel >= 0;
    trk_haz_release_idx <= trk_idx_t'(rel >= 0 ? rel : 0);

    // A release of a caching request may move its line to the comp-ack table,
    // unless an unacknowledged table line still names the tracker
    begin
      bit mv;
      // A tracker moves only after its victim was handed back
      mv = rel >= 0 && vd != rel && int'(tsreq[rel].src) < NUM_CPORTS && ack_q.size() < NUM_ACK
          && int'($urandom_range(99, 0)) < move_pct;
      if (mv) begin
        foreach (ack_q[i]) begin
          if (!ack_q[i].acked && ack_q[i].trk == rel) begin
            mv = 1'b0;
          end
        end
      end
      trk_haz_release_ack <= mv;
      trk_haz_release_port <= mv ? tsreq[rel].src : '0;
      trk_haz_release_lock <= mv && $urandom_range(3, 0) != 0;
      trk_haz_release_way <= way_t'($urandom_range(NUM_WAYS - 1, 0));
      trk_haz_release_acked <= mv && $urandom_range(15, 0) == 0;
    end

    // COMP_ACKs that are due, and now and then a stray one
    for (int unsigned p = 0; p < NUM_CPORTS; p++) begin
      int k;
      k = -1;
      foreach (ack_q[i]) begin
        if (k < 0 && ack_q[i].port == int'(p) && !ack_q[i].acked && ack_q[i].since <= int'(cycle)
            && ack_q[i].due <= int'(cycle) && regs_arb_cfg.link_up[p] && !ack_mute[p]) begin
          k = i;
        end
      end
      ack_sent[p] = k >= 0;
      ack_sent_id[p] = k >= 0 ? ack_q[k].id : -1;
      stray_sent[p] = 1'b0;
      trk_haz_ack_valid[p] <= k >= 0;
      trk_haz_ack_trk[p] <= trk_idx_t'(k >= 0 ? ack_q[k].trk : 0);
      if (k < 0 && move_pct != 0 && $urandom_range(199, 0) == 0) begin
        int t;
        t = int'($urandom_range(NUM_TRK - 1, 0));
        if (!ack_owed(int'(p), t)) begin
          stray_sent[p] = 1'b1;
          trk_haz_ack_valid[p] <= 1'b1;
          trk_haz_ack_trk[p] <= trk_idx_t'(t);
          n_stray++;
        end
      end
    end
    trk_haz_victim_done_valid <= vd >= 0;
    trk_haz_victim_done_idx <= trk_idx_t'(vd >= 0 ? vd : 0);

    // Rerun offer, held until taken
    if (!(trk_arb_rerun_valid && !arb_trk_rerun_ready)) begin
      int pick;
      pick  = -1;
      start = int'($urandom_range(NUM_TRK - 1, 0));
      for (int unsigned n = 0; n < NUM_TRK; n++) begin
        int i;
        i = (start + int'(n)) % NUM_TRK;
        if (pick < 0 && tstate[i] == T_WOKEN && !toffered[i]) begin
          pick = i;
        end
      end
      if (pick >= 0) begin
        toffered[pick] = 1'b1;
        trk_arb_rerun_valid <= 1'b1;
        trk_arb_rerun_idx   <= trk_idx_t'(pick);
        trk_arb_rerun_req   <= tsreq[pick];
      end else begin
        trk_arb_rerun_valid <= 1'b0;
      end
    end

    // Response queues of the tracker
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      trk_arb_rsp_ready[p] <= rsp_ready_mask[p] && int'($urandom_range(99, 0)) < rsp_ready_pct;
    end

    // Ports
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (!cur_valid[p]) begin
        bit sent;
        sent = 1'b0;
        for (int c = NUM_QOS - 1; c >= 0; c--) begin
          if (!sent && credits[p][c] > 0 && retried_q[p][c].size() != 0 && int'($urandom_range(
                  99, 0
              )) < resend_pct) begin
            cur_item[p].req = retried_q[p][c].pop_front();
            cur_item[p].req.granted = 1'b1;
            cur_item[p].kind = K_RESEND;
            if (give_back_pct != 0 && int'($urandom_range(99, 0)) < give_back_pct) begin
              cur_item[p].req.give_back = 1'b1;
              cur_item[p].kind = K_GIVE_BACK;
            end
            credits[p][c]--;
            sent = 1'b1;
          end
        end
        if (!sent && pend_q[p].size() != 0) begin
          cur_item[p] = pend_q[p].pop_front();
          sent = 1'b1;
        end
        if (!sent && random_on && int'($urandom_range(999, 0)) < gen_pm) begin
          cur_item[p].req = make_req(p, random_line(), int'($urandom_range(NUM_QOS - 1, 0)));
          cur_item[p].kind = K_NEW;
          sent = 1'b1;
        end
        if (sent) begin
          cur_valid[p] = 1'b1;
          cur_since[p] = int'(cycle) + 1;
        end
      end else if (int'(cycle) - cur_since[p] == STALL_LIMIT) begin
        fail($sformatf("port %0d request waits for %0d cycles", p, STALL_LIMIT));
      end
      xbar_arb_req_valid[p] <= cur_valid[p];
      xbar_arb_req[p] <= cur_item[p].req;
    end

    // Register operations
    if (arb_regs_dbg_ack || (!regs_arb_dbg_req.valid && random_on && int'($urandom_range(
            999, 0
        )) < reg_pct)) begin
      slc_dbg_req_t dbg;
      dbg.valid = !arb_regs_dbg_ack && 1'b1;
      dbg.set   = set_t'(test_set[$urandom_range(NUM_TEST_SETS-1, 0)]);
      dbg.way   = way_t'($urandom_range(NUM_WAYS - 1, 0));
      regs_arb_dbg_req <= dbg;
      dbg_grants = 0;
    end
    if (arb_regs_lost_clr_ack || (!regs_arb_lost_clr_req.valid && random_on && int'($urandom_range(
            999, 0
        )) < reg_pct)) begin
      slc_dbg_req_t clr;
      clr.valid = !arb_regs_lost_clr_ack;
      clr.set   = set_t'(test_set[$urandom_range(NUM_TEST_SETS-1, 0)]);
      clr.way   = '0;
      regs_arb_lost_clr_req <= clr;
      clr_grants = 0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // EXIT SWEEP MONITOR
  // A port's pass covers the sets whose sweep op left s0 after the port was seen
  // swept and out of the domain. Its done flag may rise only once every set of
  // the pass has been written in s5, and consecutive sweep ops of a running pass
  // are at most SWEEP_SET_MAX cycles apart.
  localparam int unsigned SWEEP_SET_MAX = 8;  // the specification's bound per set
  localparam int unsigned SWEEP_DONE_AFTER = 6;  // cycles from the last op in s0 to done
  int sweep_join[NUM_CPORTS];
  bit sweep_cover[NUM_CPORTS][NUM_SETS];
  int sweep_covered[NUM_CPORTS];
  int sweep_last_cover[NUM_CPORTS];
  int sweep_next_set;
  int sweep_last_op;
  int sweep_max_gap;
  int n_sweep_ops;
  int n_sweep_passes;
  cport_vec_t sweep_done_prev;
  bit sweep_asked_q;  // some port was swept in the previous cycle

  function automatic bit sweep_running();
    for (int unsigned p = 0; p < NUM_CPORTS; p++) begin
      if (sweep_join[p] >= 0 && sweep_covered[p] < NUM_SETS) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  function automatic void reset_sweep_monitor();
    for (int unsigned p = 0; p < NUM_CPORTS; p++) begin
      sweep_join[p] = -1;
      sweep_covered[p] = 0;
      sweep_last_cover[p] = 0;
    end
    sweep_next_set = 0;
    sweep_last_op = -1;
    sweep_done_prev = '0;
    sweep_asked_q = 1'b0;
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      bit running;
      running = sweep_running() || sweep_asked_q;
      sweep_asked_q = (regs_arb_cfg.sweep & ~regs_arb_cfg.domain) != '0;
      if (arb_sf_op_s0.valid && arb_sf_op_s0.kind == PK_SWEEP) begin
        int set;
        set = int'(arb_sf_op_s0.set);
        n_sweep_ops++;
        if (!running) begin
          fail($sformatf("sweep op of set %0d with no pass running", set));
        end
        if (set != sweep_next_set) begin
          fail($sformatf("sweep op of set %0d, expected set %0d", set, sweep_next_set));
        end
        sweep_next_set = (set + 1) % NUM_SETS;
        if (running && sweep_last_op >= 0) begin
          if (int'(cycle) - sweep_last_op > sweep_max_gap) begin
            sweep_max_gap = int'(cycle) - sweep_last_op;
          end
          if (int'(cycle) - sweep_last_op > SWEEP_SET_MAX) begin
            fail($sformatf("sweep op of set %0d came %0d cycles after the last, limit %0d", set,
                           int'(cycle) - sweep_last_op, SWEEP_SET_MAX));
          end
        end
        sweep_last_op = int'(cycle);
        for (int unsigned p = 0; p < NUM_CPORTS; p++) begin
          if (sweep_join[p] >= 0 && sweep_join[p] < int'(cycle) && !sweep_cover[p][set]) begin
            sweep_cover[p][set] = 1'b1;
            sweep_covered[p]++;
            sweep_last_cover[p] = int'(cycle);
          end
        end
      end else if (!running) begin
        sweep_last_op = -1;
      end
      for (int unsigned p = 0; p < NUM_CPORTS; p++) begin
        if (arb_regs_sweep_done[p] && !sweep_done_prev[p]) begin
          n_sweep_passes++;
          if (sweep_join[p] < 0 || sweep_covered[p] != NUM_SETS) begin
            fail($sformatf("port %0d sweep done with %0d of %0d sets swept", p,
                           sweep_join[p] < 0 ? 0 : sweep_covered[p], NUM_SETS));
          end else if (int'(cycle) - sweep_last_cover[p] < SWEEP_DONE_AFTER) begin
            fail($sformatf("port %0d sweep done before its last set was written", p));
          end
        end
        if (regs_arb_cfg.sweep[p] && !regs_arb_cfg.domain[p]) begin
          if (sweep_join[p] < 0) begin
            sweep_join[p] = int'(cycle);
            sweep_covered[p] = 0;
            for (int set = 0; set < NUM_SETS; set++) begin
              sweep_cover[p][set] = 1'b0;
            end
          end
        end else begin
          sweep_join[p] = -1;
        end
      end
      sweep_done_prev = arb_regs_sweep_done;
    end
  end

  // ---------------------------------------------------------------------------
  // DIRECTED STEPS
  task automatic wait_cycles(int n);
    repeat (n) @(negedge clk);
  endtask

  function automatic void inject(int port, int line_idx, int qos, req_kind_e kind = K_NEW);
    port_item_t item;
    item.req = make_req(port, line_idx, qos);
    item.req.granted = kind != K_NEW;
    item.req.give_back = kind inside {K_GIVE_BACK, K_BAD_GIVE_BACK};
    item.kind = kind;
    trk_of_txn[port][int'(item.req.txn)] = -1;
    pend_q[port].push_back(item);
  endfunction

  // Nothing of the port left queued or waiting at the input
  task automatic wait_sent(int port, int limit);
    for (int n = 0; n < limit && (pend_q[port].size() != 0 || cur_valid[port]); n++) begin
      @(negedge clk);
    end
  endtask

  // Requests of one class over the lines of the test sets, set by set, all of them sent
  task automatic send_spread(int port, int count, int qos);
    for (int n = 0; n < count; n++) begin
      inject(port, line_in_set(n % NUM_TEST_SETS, (n / NUM_TEST_SETS) % TAGS_PER_SET), qos);
    end
    wait_sent(port, 20000);
    wait_cycles(4);
  endtask

  // Tracker of the last request injected on a port, once allocated
  task automatic wait_tracker(input int port, output int trk);
    int txn;
    txn = (txn_next[port] + 255) % 256;
    for (int n = 0; n < 2000; n++) begin
      if (trk_of_txn[port][txn] >= 0) begin
        trk = trk_of_txn[port][txn];
        return;
      end
      @(negedge clk);
    end
    fail($sformatf("port %0d request never got a tracker", port));
    trk = 0;
  endtask

  task automatic wait_state(int trk, trk_state_e state);
    for (int n = 0; n < 2000; n++) begin
      if (tstate[trk] == state) begin
        return;
      end
      @(negedge clk);
    end
    fail($sformatf("tracker %0d never reached state %s", trk, state.name()));
  endtask

  function automatic void finish_tracker(int trk);
    thold[trk] = 1'b0;
    ttimer[trk] = 0;
    tvictim_at[trk] = 0;
  endfunction

  function automatic bit quiet();
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (cur_valid[p] || pend_q[p].size() != 0) begin
        return 1'b0;
      end
      for (int unsigned c = 0; c < NUM_QOS; c++) begin
        if (retried_q[p][c].size() != 0) begin
          return 1'b0;
        end
      end
    end
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      if (tstate[i] != T_FREE) begin
        return 1'b0;
      end
    end
    for (int unsigned li = 0; li < NUM_LINES; li++) begin
      if (line_q[li].size() != 0) begin
        return 1'b0;
      end
    end
    if (ack_q.size() != 0) begin
      return 1'b0;
    end
    return !regs_arb_dbg_req.valid && !regs_arb_lost_clr_req.valid;
  endfunction

  task automatic drain(string phase);
    random_on = 1'b0;
    hold_new  = 1'b0;
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      thold[i] = 1'b0;
    end
    for (int n = 0; n < DRAIN_LIMIT; n++) begin
      if (quiet()) begin
        wait_cycles(4);
        if (reserved != 0) begin
          fail($sformatf("%s: %0d credit reservations left", phase, reserved));
        end
        $display("%s: drained at cycle %0d", phase, cycle);
        return;
      end
      @(negedge clk);
    end
    dump_state();
    fail($sformatf("%s: did not drain", phase));
  endtask

  function automatic void dump_state();
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned c = 0; c < NUM_QOS; c++) begin
        if (retried_q[p][c].size() != 0 || credits[p][c] != 0 || uncredited[p][c] != 0) begin
          $display("port %0d class %0d: %0d retried, %0d uncredited, %0d credits", p, c,
                   retried_q[p][c].size(), uncredited[p][c], credits[p][c]);
        end
      end
      if (cur_valid[p]) begin
        $display("port %0d: request of class %0d waiting, kind %s", p, cur_item[p].req.qos,
                 cur_item[p].kind.name());
      end
    end
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      if (tstate[i] != T_FREE) begin
        $display("tracker %0d: %s line %0d timer %0d victim %b", i, tstate[i].name(), tline[i],
                 ttimer[i], tvictim[i]);
      end
    end
    for (int unsigned li = 0; li < NUM_LINES; li++) begin
      if (line_q[li].size() != 0) begin
        $display("line %0d: %p", li, line_q[li]);
      end
    end
    $display("reserved %0d, free %0d, dbg %b clr %b, reserves %p", reserved, popcount(trk_arb_free
             ), regs_arb_dbg_req.valid, regs_arb_lost_clr_req.valid, regs_arb_cfg.reserve);
  endfunction

  function automatic void set_reserves(int r0, int r1, int r2, int r3);
    regs_arb_cfg.reserve[0] = trk_count_t'(r0);
    regs_arb_cfg.reserve[1] = trk_count_t'(r1);
    regs_arb_cfg.reserve[2] = trk_count_t'(r2);
    regs_arb_cfg.reserve[3] = trk_count_t'(r3);
  endfunction

  function automatic int count_state(trk_state_e state);
    int n;
    n = 0;
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      n += int'(tstate[i] == state);
    end
    return n;
  endfunction

  // ---------------------------------------------------------------------------
  // PHASES
  // Three requests on one line sleep in order; the woken one reruns without
  // matching its own chain, and a later request joins the tail.
  task automatic test_three_chain();
    int a;
    int b;
    int c;
    int d;
    int li;
    li = line_in_set(1, 2);
    hold_new = 1'b1;
    wake_log.delete();
    inject(0, li, 1);
    wait_tracker(0, a);
    wait_state(a, T_RUN);
    inject(1, li, 2);
    wait_tracker(1, b);
    wait_state(b, T_SLEEP);
    inject(2, li, 0);
    wait_tracker(2, c);
    wait_state(c, T_SLEEP);
    finish_tracker(a);
    wait_state(b, T_RUN);
    if (tstate[c] != T_SLEEP) begin
      fail("third requester left its sleep with the first hand-over");
    end
    inject(3, li, 3);
    wait_tracker(3, d);
    wait_state(d, T_SLEEP);
    finish_tracker(b);
    wait_state(c, T_RUN);
    finish_tracker(c);
    wait_state(d, T_RUN);
    finish_tracker(d);
    wait_cycles(10);
    if (wake_log.size() != 3 || wake_log[0] != b || wake_log[1] != c || wake_log[2] != d) begin
      fail("three-requester chain: wake-ups out of order");
    end
    if (tslept_at_s1[b] != 1 || tslept_at_s1[c] != 1 || tslept_at_s1[d] != 1) begin
      fail("three-requester chain: a waiter did not sleep");
    end
    hold_new = 1'b0;
    drain("three-requester chain");
  endtask

  // The head leaves in the very cycle a new request links behind it
  task automatic test_link_cycle(bit on_victim);
    int v;
    int b;
    int c;
    int li;
    int own;
    int wakes_before;
    li = line_in_set(2, 1);
    own = line_in_set(2, 3);
    hold_new = 1'b1;
    if (on_victim) begin
      force_victim = 1'b1;
      force_victim_line = li;
      inject(0, own, 0);
    end else begin
      inject(0, li, 0);
    end
    wait_tracker(0, v);
    wait_state(v, T_RUN);
    if (on_victim && !tvictim[v]) begin
      wait_cycles(2);
      if (!tvictim[v]) begin
        fail("victim was not recorded");
      end
    end
    trig_armed = 1'b1;
    trig_line = li;
    trig_trk = v;
    trig_victim = on_victim;
    thold[v] = 1'b0;
    ttimer[v] = 1000000;
    inject(1, li, 1);
    wait_tracker(1, b);
    wake_log.delete();
    wait_state(b, T_RUN);
    if (tslept_at_s1[b] != 1) begin
      fail("link-cycle case: the new request did not sleep");
    end
    if (wake_log.size() != 1 || wake_log[0] != b) begin
      fail("link-cycle case: the new request was not woken exactly once");
    end
    wakes_before = int'(n_wake);
    inject(2, li, 2);
    wait_tracker(2, c);
    wait_state(c, T_SLEEP);
    finish_tracker(b);
    wait_state(c, T_RUN);
    finish_tracker(c);
    finish_tracker(v);
    wait_cycles(10);
    if (int'(n_wake) != wakes_before + 1) begin
      fail("link-cycle case: wrong number of wake-ups after the hand-over");
    end
    drain(on_victim ? "link cycle on a victim chain" : "link cycle on a line chain");
  endtask

  // A victim chain of three: requests wait for the back-invalidation
  task automatic test_victim_chain();
    int v;
    int b;
    int c;
    int li;
    li = line_in_set(3, 0);
    hold_new = 1'b1;
    force_victim = 1'b1;
    force_victim_line = li;
    inject(0, line_in_set(3, 2), 3);
    wait_tracker(0, v);
    wait_state(v, T_RUN);
    wait_cycles(2);
    inject(1, li, 0);
    wait_tracker(1, b);
    wait_state(b, T_SLEEP);
    inject(2, li, 0);
    wait_tracker(2, c);
    wait_state(c, T_SLEEP);
    wake_log.delete();
    thold[v] = 1'b0;
    ttimer[v] = 50;
    tvictim_at[v] = 40;
    wait_state(b, T_RUN);
    if (tstate[v] != T_RUN || tstate[c] != T_SLEEP) begin
      fail("victim chain: hand-over at the wrong time");
    end
    finish_tracker(b);
    wait_state(c, T_RUN);
    finish_tracker(c);
    drain("victim chain");
    if (wake_log.size() != 2 || wake_log[0] != b || wake_log[1] != c) begin
      fail("victim chain: wake-ups out of order");
    end
  endtask

  // Before init nothing is taken
  task automatic test_init();
    sf_arb_init_done = 1'b0;
    inject(0, 0, 1);
    inject(1, 5, 3);
    regs_arb_dbg_req.valid = 1'b1;
    regs_arb_dbg_req.set   = set_t'(test_set[0]);
    regs_arb_dbg_req.way   = 4'd3;
    wait_cycles(40);
    sf_arb_init_done = 1'b1;
    drain("init");
  endtask

  // Highest class first, round robin within a class
  task automatic test_priority();
    int order[$];
    int top_waits;
    int sent[4];
    sent = '{0, 0, 0, 0};
    hold_new = 1'b0;
    run_min = 1;
    run_max = 2;
    set_reserves(0, 0, 0, 0);
    regs_arb_cfg.age_limit = 8'hff;
    wait_cycles(4);
    top_waits = 0;
    for (int n = 0; n < 120; n++) begin
      @(negedge clk);
      for (int p = 0; p < 3; p++) begin
        if (arb_xbar_req_ready[p]) begin
          order.push_back(p);
        end
      end
      if (xbar_arb_req_valid[3] && !arb_xbar_req_ready[3]) begin
        top_waits++;
      end
      for (int p = 0; p < 3; p++) begin
        if (pend_q[p].size() == 0) begin
          inject(p, line_in_set(2 * p + (sent[p] % 2), (sent[p] / 2) % TAGS_PER_SET), 1);
          sent[p]++;
        end
      end
      if (n % 7 == 0 && n < 110 && !cur_valid[3] && pend_q[3].size() == 0) begin
        inject(3, line_in_set(6 + (sent[3] % 2), (sent[3] / 2) % TAGS_PER_SET), 2);
        sent[3]++;
      end
    end
    for (int i = 2; i < order.size(); i++) begin
      if (order[i] == order[i-1] || order[i] == order[i-2]) begin
        string text;
        text = "";
        foreach (order[k]) text = $sformatf("%s %0d", text, order[k]);
        fail($sformatf("class 1 ports not served round robin:%s", text));
        break;
      end
    end
    if (order.size() < 60) begin
      fail("class 1 ports starved");
    end
    if (top_waits != 0) begin
      fail("class 2 request waited behind class 1");
    end
    drain("priority");
  endtask

  // A class that has waited the age limit goes first
  task automatic test_aging(int limit);
    int longest;
    int since;
    int grants;
    int sent[4];
    sent = '{0, 0, 0, 0};
    run_min = 1;
    run_max = 2;
    set_reserves(0, 0, 0, 0);
    regs_arb_cfg.age_limit = 8'(limit);
    wait_cycles(4);
    longest = 0;
    since   = -1;
    grants  = 0;
    for (int n = 0; n < 200; n++) begin
      @(negedge clk);
      if (xbar_arb_req_valid[0]) begin
        if (since < 0) begin
          since = n;
        end
        if (arb_xbar_req_ready[0]) begin
          longest = (n - since > longest) ? n - since : longest;
          since   = -1;
          grants++;
        end
      end
      for (int p = 1; p < 4; p++) begin
        if (pend_q[p].size() == 0) begin
          inject(p, line_in_set(2 * p + (sent[p] % 2), (sent[p] / 2) % TAGS_PER_SET), 3);
          sent[p]++;
        end
      end
      if (pend_q[0].size() == 0 && n < 190) begin
        inject(0, line_in_set(sent[0] % 2, (sent[0] / 2) % TAGS_PER_SET), 0);
        sent[0]++;
      end
    end
    if (limit < 255 && (longest > limit || grants == 0)) begin
      fail($sformatf("class 0 waited %0d cycles with an age limit of %0d", longest, limit));
    end
    if (limit == 255 && grants > 1) begin
      fail("class 0 served ahead of class 3 without aging");
    end
    drain($sformatf("aging %0d", limit));
  endtask

  // Class reservations, retries, credit grants in class order, protocol error
  task automatic test_reservations();
    int per_class[NUM_QOS];
    int inject_n [NUM_QOS];
    int allocs;
    int bad_port;
    int unsigned bad_errors;
    int unsigned bad_resends;
    bad_port = NUM_PORTS - 1;
    inject_n[0] = NUM_TRK - 8 + 3;
    inject_n[1] = 4;
    inject_n[2] = 4;
    inject_n[3] = 7;
    hold_new = 1'b1;
    set_reserves(0, 2, 2, 4);
    regs_arb_cfg.age_limit = '0;
    wait_cycles(4);
    for (int c = 0; c < NUM_QOS; c++) begin
      allocs = int'(n_alloc);
      send_spread(c, inject_n[c], c);
      per_class[c] = int'(n_alloc) - allocs;
    end
    if (per_class[0] != NUM_TRK - 8 || per_class[1] != 2 || per_class[2] != 2
        || per_class[3] != 4) begin
      fail($sformatf(
           "class reservations: %0d %0d %0d %0d trackers by class",
           per_class[0],
           per_class[1],
           per_class[2],
           per_class[3]
           ));
    end
    if (count_state(T_FREE) != 0) begin
      fail("class reservations: pool not used up");
    end

    // Protocol error: a granted flag with no credit is retried and recorded as
    // a RESEND error, and its proper re-send after the credit grant is not
    bad_errors  = n_resend_err;
    bad_resends = n_resend;
    inject(bad_port, 0, 2, K_BAD_RESEND);
    n_bad++;
    wait_sent(bad_port, 200);
    wait_cycles(2);
    if (uncredited[bad_port][2] != 1) begin
      fail("granted re-send without a credit was not retried");
    end
    if (n_resend_err - bad_errors != 1) begin
      fail($sformatf(
           "granted re-send without a credit: %0d RESEND errors, expected 1",
           n_resend_err - bad_errors
           ));
    end

    // Credit grants follow class order as trackers come back, first a batch at once
    resend_pct = 0;
    for (int n = 0, freed = 0; n < NUM_TRK && freed < 12; n++) begin
      if (tstate[n] == T_RUN && thold[n]) begin
        finish_tracker(n);
        freed++;
      end
    end
    wait_cycles(30);
    for (int n = 0; n < NUM_TRK; n++) begin
      int pick;
      pick = -1;
      for (int unsigned i = 0; i < NUM_TRK; i++) begin
        if (pick < 0 && tstate[i] == T_RUN && thold[i]) begin
          pick = int'(i);
        end
      end
      if (pick < 0) begin
        break;
      end
      finish_tracker(pick);
      wait_cycles(6);
      for (int c = NUM_QOS - 1; c > 0; c--) begin
        for (int k = 0; k < c; k++) begin
          for (int p = 0; p < NUM_PORTS; p++) begin
            for (int q = 0; q < NUM_PORTS; q++) begin
              if (credits[p][k] > 0 && uncredited[q][c] > 0) begin
                fail($sformatf("credit grant of class %0d ahead of class %0d", k, c));
              end
            end
          end
        end
      end
    end
    resend_pct = 100;
    drain("reservations");
    if (n_resend_err - bad_errors != 1 || n_resend == bad_resends
        || uncredited[bad_port][2] != 0) begin
      fail($sformatf(
           "reservations: %0d RESEND errors over %0d proper re-sends, expected 1 and the bad one re-sent",
           n_resend_err - bad_errors,
           n_resend - bad_resends
           ));
    end
  endtask

  // Retried requests age into the credit grants. Class 0 is retried before class 1
  // while the pool is down to the top class's reservation. Once both are aged,
  // class 0, the older, takes the first grant as soon as class 1's rule admits it,
  // and class 1 waits for it although its own promoted rule admits it earlier.
  // Without aging class 1 goes first, by the same count of freed trackers. Last, a
  // class 0 request retried with one tracker above class 1's floor is promoted at
  // its age limit, neither earlier nor much later.
  function automatic int free_one_held();
    for (int n = 0; n < NUM_TRK; n++) begin
      if (tstate[n] == T_RUN && thold[n]) begin
        finish_tracker(n);
        return n;
      end
    end
    fail("credit aging: no held tracker left to free");
    return -1;
  endfunction

  task automatic free_held(int count);
    for (int n = 0; n < count; n++) begin
      void'(free_one_held());
      wait_cycles(8);
    end
  endtask

  task automatic credit_wait(input int cycles, output int port, output int qos, output int at);
    port = -1;
    qos  = -1;
    at   = -1;
    for (int k = 0; k < cycles && port < 0; k++) begin
      @(negedge clk);
      if (arb_trk_rsp_valid && arb_trk_rsp.kind == RSPO_CREDIT) begin
        port = int'(arb_trk_rsp_port);
        qos  = int'(arb_trk_rsp.qos);
        at   = int'(cycle);
      end
    end
  endtask

  task automatic retry_one(input int port, input int qos, output int start);
    inject(port, line_in_set(port, 0), qos);
    for (int n = 0; n < 200 && uncredited[port][qos] == 0; n++) begin
      @(negedge clk);
    end
    if (uncredited[port][qos] != 1) begin
      fail($sformatf("credit aging: class %0d request was not retried", qos));
    end
    start = type_start[port][qos];
  endtask

  task automatic test_credit_aging(int limit);
    int start0;
    int start1;
    int port;
    int qos;
    int at;
    int freed;
    int unaged_freed;  // trackers that class 1 needs without aging
    hold_new = 1'b1;
    set_reserves(0, 4, 4, 8);
    unaged_freed = class_floor(1) - class_floor(NUM_QOS - 2) + 1;  // also class 0 aged
    regs_arb_cfg.age_limit = 8'(limit);
    wait_cycles(4);
    send_spread(2, NUM_TRK - class_floor(NUM_QOS - 2), NUM_QOS - 1);
    retry_one(0, 0, start0);
    wait_cycles(20);
    retry_one(1, 1, start1);
    credit_wait((limit == 0) ? 300 : limit + 30, port, qos, at);
    if (port >= 0) begin
      fail("credit aging: credit grant while only the top class's reservation is free");
    end

    // Free held trackers one at a time until a credit grant answers
    freed = 0;
    while (port < 0 && freed < NUM_TRK) begin
      void'(free_one_held());
      freed++;
      credit_wait(12, port, qos, at);
    end
    if (limit != 0 && !(port == 0 && qos == 0 && freed == unaged_freed)) begin
      fail($sformatf(
           "credit aging: first grant to port %0d class %0d after %0d trackers freed",
           port,
           qos,
           freed
           ));
    end
    if (limit == 0 && !(port == 1 && qos == 1 && freed == unaged_freed)) begin
      fail($sformatf(
           "no credit aging: first grant to port %0d class %0d after %0d trackers freed",
           port,
           qos,
           freed
           ));
    end
    if (limit != 0) begin
      void'(free_one_held());
      credit_wait(12, port, qos, at);
      if (!(port == 1 && qos == 1)) begin
        fail($sformatf("credit aging: second grant to port %0d class %0d", port, qos));
      end

      // Promotion time, with one tracker above the reservation free
      void'(free_one_held());
      wait_cycles(10);
      retry_one(0, 0, start0);
      credit_wait(limit + 20, port, qos, at);
      if (!(port == 0 && qos == 0) || at < start0 + limit + 1 || at > start0 + limit + 6) begin
        fail($sformatf(
             "credit aging: class 0 retried at %0d for limit %0d, grant at %0d", start0, limit, at
             ));
      end
    end
    drain($sformatf("credit aging %0d", limit));
  endtask

  // A request that needs a retry waits while its response queue is full
  task automatic test_rsp_full();
    hold_new = 1'b1;
    set_reserves(0, 0, 0, 0);
    wait_cycles(4);
    send_spread(NUM_PORTS - 1, NUM_TRK, 1);
    rsp_ready_mask[0] = 1'b0;
    inject(0, 0, 3);
    wait_cycles(50);
    if (!cur_valid[0] || uncredited[0][3] != 0) begin
      fail("request retried into a full response queue");
    end
    inject(1, 1, 3);
    wait_cycles(20);
    if (uncredited[1][3] != 1) begin
      fail("other port not retried while one response queue is full");
    end
    rsp_ready_mask[0] = 1'b1;
    wait_cycles(20);
    if (uncredited[0][3] != 1) begin
      fail("request not retried after its response queue drained");
    end
    drain("full response queue");
  endtask

  // Reset in mid-traffic, with requests waiting from the first cycle after it
  task automatic test_reset();
    random_on = 1'b1;
    hold_new = 1'b0;
    run_min = 5;
    run_max = 80;
    gen_pm = 300 / NUM_PORTS;
    victim_pct = 25;
    replay_pct = 5;
    reg_pct = 20;
    set_reserves(0, 1, 1, 2);
    wait_cycles(3000);
    rst_n = 1'b0;
    reset_model();
    set_reserves(0, 1, 1, 2);
    for (int p = 0; p < NUM_PORTS; p++) begin
      inject(p, line_in_set(p % NUM_TEST_SETS, 0), p % NUM_QOS);
      cur_item[p] = pend_q[p].pop_front();
      cur_valid[p] = 1'b1;
      cur_since[p] = 0;
      xbar_arb_req_valid[p] = 1'b1;
      xbar_arb_req[p] = cur_item[p].req;
    end
    regs_arb_dbg_req = '{valid: 1'b1, set: set_t'(test_set[1]), way: way_t'(5)};
    wait_cycles(3);
    rst_n = 1'b1;
    wait_cycles(30);
    for (int p = 0; p < NUM_PORTS; p++) begin
      if (!cur_valid[p]) begin
        fail("request taken before the filter is initialized");
      end
    end
    sf_arb_init_done = 1'b1;
    random_on = 1'b1;
    gen_pm = 300 / NUM_PORTS;
    run_min = 5;
    run_max = 80;
    wait_cycles(2000);
    drain("reset in mid-traffic");
  endtask

  // Every tracker taken by class 0 requests of the filler port, with no class reserved
  task automatic hold_pool(int filler);
    hold_new = 1'b1;
    resend_pct = 0;
    set_reserves(0, 0, 0, 0);
    regs_arb_cfg.age_limit = '0;
    wait_cycles(4);
    send_spread(filler, NUM_TRK, 0);
  endtask

  // The cluster forgets its retried requests and credit grants as its link falls
  function automatic void forget_port(int port);
    for (int c = 0; c < NUM_QOS; c++) begin
      reserved -= credits[port][c];
      credits[port][c] = 0;
      uncredited[port][c] = 0;
      retried_q[port][c].delete();
      type_start[port][c] = -1;
    end
  endfunction

  // A caching port whose link falls loses its retried requests and the trackers
  // reserved by its credit grants, and none of its requests is taken until the
  // link is up again.
  task automatic test_link_loss();
    int port;
    int filler;
    int held;
    port = 0;
    filler = NUM_PORTS - 1;
    regs_arb_cfg.link_up = '1;
    hold_pool(filler);
    for (int n = 0; n < 6; n++) begin
      inject(port, line_in_set(n % NUM_TEST_SETS, 3), 1);
    end
    wait_sent(port, 2000);
    if (uncredited[port][1] != 6) begin
      fail($sformatf("link loss: %0d requests retried, expected 6", uncredited[port][1]));
    end
    free_held(3);
    wait_cycles(20);
    if (credits[port][1] != 3 || reserved != 3) begin
      fail($sformatf("link loss: %0d credit grants held, %0d reserved, expected 3", credits[port][1],
                     reserved));
    end

    // A new request of the port waits at the input, because the pool is held for
    // the credit grants and its response path is full. The crossbar withdraws
    // it in the cycle the link falls, and the cluster forgets everything.
    rsp_ready_mask[port] = 1'b0;
    inject(port, line_in_set(1, 2), 1);
    wait_cycles(20);
    if (!cur_valid[port] || !xbar_arb_req_valid[port]) begin
      fail("link loss: no request waits at the input as the link falls");
    end
    regs_arb_cfg.link_up[port] = 1'b0;
    cur_valid[port] = 1'b0;
    xbar_arb_req_valid[port] = 1'b0;
    rsp_ready_mask[port] = 1'b1;
    forget_port(port);
    wait_cycles(10);
    if (u_arb.u_credit.credit_total != 0) begin
      fail($sformatf("link loss: %0d trackers still reserved", u_arb.u_credit.credit_total));
    end
    held = count_state(T_FREE);
    inject(port, line_in_set(0, 2), 3);
    wait_cycles(40);
    if (!cur_valid[port]) begin
      fail("link loss: a request taken while the link is down");
    end
    regs_arb_cfg.link_up[port] = 1'b1;
    wait_cycles(10);
    if (cur_valid[port] || count_state(T_FREE) != held - 1) begin
      fail("link loss: request not taken after the link came up");
    end
    resend_pct = 100;
    drain("link loss");
  endtask

  // Every caching port holds a credit grant when all their links fall in one
  // cycle and come back as soon as the handshake allows, three cycles later.
  // Every reservation must still return to the pool.
  task automatic test_link_loss_all();
    int filler;
    filler = NUM_PORTS - 1;
    hold_pool(filler);
    for (int p = 0; p < NUM_CPORTS; p++) begin
      inject(p, line_in_set(p % NUM_TEST_SETS, 3), 0);
    end
    wait_cycles(40);
    free_held(NUM_CPORTS);
    wait_cycles(10);
    if (reserved != NUM_CPORTS || int'(u_arb.u_credit.credit_total) != NUM_CPORTS) begin
      fail($sformatf("link loss of all ports: %0d reserved, %0d in the arbiter, expected %0d",
                     reserved, u_arb.u_credit.credit_total, NUM_CPORTS));
    end
    for (int p = 0; p < NUM_CPORTS; p++) begin
      regs_arb_cfg.link_up[p] = 1'b0;
      forget_port(p);
    end
    wait_cycles(3);
    regs_arb_cfg.link_up = '1;
    wait_cycles(20);
    if (u_arb.u_credit.credit_total != 0) begin
      fail($sformatf("link loss of all ports: %0d trackers still reserved",
                     u_arb.u_credit.credit_total));
    end
    resend_pct = 100;
    drain("link loss of all ports");
  endtask

  // A re-send that the adapter refused comes back as a give-back. It returns
  // its reservation and takes no tracker, so the tracker that the credit grant
  // kept free goes to a new request of the lowest class, after one give-back
  // and after many in a row. A give-back with no credit held is dropped, with
  // no RETRY, and recorded as a RESEND error.
  task automatic give_back_one(int port, int qos);
    port_item_t item;
    item.req = retried_q[port][qos].pop_front();
    item.req.granted = 1'b1;
    item.req.give_back = 1'b1;
    item.kind = K_GIVE_BACK;
    credits[port][qos]--;
    pend_q[port].push_back(item);
  endtask

  task automatic give_back_round(int port, int other, int count);
    int retried;
    int taken;
    int unsigned returned;
    for (int n = 0; n < count; n++) begin
      inject(port, line_in_set(n % NUM_TEST_SETS, 3), 0);
    end
    wait_sent(port, 2000);
    wait_cycles(4);
    retried = uncredited[port][0];
    if (retried != count) begin
      fail($sformatf("give-back %0d: %0d requests retried", count, retried));
    end
    free_held(count);
    wait_cycles(10);
    if (credits[port][0] != count || int'(u_arb.u_credit.credit_total) != count) begin
      fail($sformatf("give-back %0d: %0d credit grants, %0d reserved", count, credits[port][0],
                     u_arb.u_credit.credit_total));
    end

    // The re-sends are refused in the adapter, and every one comes back
    returned = n_give_back;
    for (int n = 0; n < count; n++) begin
      give_back_one(port, 0);
    end
    wait_sent(port, 200);
    wait_cycles(4);
    if (n_give_back - returned != count || u_arb.u_credit.credit_total != '0
        || u_arb.u_credit.credit_cnt_q[port][0] != '0) begin
      fail($sformatf("give-back %0d: %0d taken, %0d still reserved", count,
                     n_give_back - returned, u_arb.u_credit.credit_total));
    end

    // The trackers they leave take new requests of the lowest class
    taken = count_state(T_FREE);
    for (int n = 0; n < count; n++) begin
      inject(other, line_in_set(n % NUM_TEST_SETS, 2), 0);
    end
    wait_sent(other, 200);
    wait_cycles(4);
    if (taken - count_state(T_FREE) != count || uncredited[other][0] != 0) begin
      fail($sformatf("give-back %0d: %0d new requests admitted, %0d retried", count,
                     taken - count_state(T_FREE), uncredited[other][0]));
    end
  endtask

  task automatic test_give_back();
    int port;
    int other;
    int filler;
    int unsigned errors_before;
    int unsigned dropped;
    port = 0;
    other = 1;
    filler = NUM_PORTS - 1;
    hold_pool(filler);
    give_back_round(port, other, 1);
    give_back_round(port, other, 8);

    // No credit held: dropped and recorded
    errors_before = n_resend_err;
    dropped = n_give_back_drop;
    inject(port, line_in_set(0, 3), 0, K_BAD_GIVE_BACK);
    wait_sent(port, 200);
    wait_cycles(4);
    if (n_give_back_drop - dropped != 1 || n_resend_err - errors_before != 1
        || uncredited[port][0] != 0) begin
      fail($sformatf("give-back without a credit: %0d dropped, %0d RESEND errors, %0d retried",
                     n_give_back_drop - dropped, n_resend_err - errors_before, uncredited[port][0]));
    end
    resend_pct = 100;
    drain("give-back");
  endtask

  // Give-backs without a reservation compete as new requests of their class.
  // Port 0 keeps one at the input in every cycle, of every class in turn,
  // while port 1 keeps a top-class request there. Port 1 must wait no longer
  // than the top class's bound, and each give-back is dropped with one RESEND.
  localparam int unsigned GIVE_BACK_LOAD_CYCLES = 300;
  localparam int unsigned TOP_CLASS_WAIT_MAX = 32;  // the specification's bound for the top class

  task automatic test_give_back_load();
    int port;
    int other;
    int sent;
    int requests;
    int since;
    int longest;
    int unsigned errors_before;
    int unsigned dropped;
    port = 0;
    other = 1;
    run_min = 1;
    run_max = 4;
    hold_new = 1'b0;
    resend_pct = 100;
    set_reserves(0, 2, 2, 4);
    regs_arb_cfg.age_limit = 8'd48;
    wait_cycles(4);
    errors_before = n_resend_err;
    dropped = n_give_back_drop;
    sent = 0;
    requests = 0;
    since = -1;
    longest = 0;
    for (int n = 0; n < int'(GIVE_BACK_LOAD_CYCLES); n++) begin
      @(negedge clk);
      if (xbar_arb_req_valid[other]) begin
        if (since < 0) begin
          since = n;
        end
        if (arb_xbar_req_ready[other]) begin
          longest = (n - since > longest) ? n - since : longest;
          since   = -1;
        end
      end
      if (pend_q[port].size() == 0) begin
        inject(port, line_in_set(0, 0), sent % NUM_QOS, K_BAD_GIVE_BACK);
        sent++;
      end
      if (pend_q[other].size() == 0) begin
        inject(other, line_in_set(requests % NUM_TEST_SETS,
                                  (requests / NUM_TEST_SETS) % TAGS_PER_SET), NUM_QOS - 1);
        requests++;
      end
    end
    if (since >= 0 && int'(GIVE_BACK_LOAD_CYCLES) - since > longest) begin
      longest = int'(GIVE_BACK_LOAD_CYCLES) - since;
    end
    wait_sent(port, 2000);
    wait_sent(other, 2000);
    wait_cycles(4);
    $display("give-backs under load: %0d sent, port 1 waited at most %0d cycles over %0d requests",
             sent, longest, requests);
    if (longest > int'(TOP_CLASS_WAIT_MAX)) begin
      fail($sformatf("top class of port %0d waited %0d cycles behind give-backs without a credit",
                     other, longest));
    end
    if (n_give_back_drop - dropped != sent || n_resend_err - errors_before != sent) begin
      fail($sformatf("give-backs without a credit: %0d sent, %0d dropped, %0d RESEND errors", sent,
                     n_give_back_drop - dropped, n_resend_err - errors_before));
    end
    drain("give-backs under load");
  endtask

  // A port that sends no COMP_ACK holds its table lines and the requests that
  // sleep behind them until its link falls, which takes the COMP_ACKs as received
  function automatic bit owes_ack(int port);
    foreach (ack_q[i]) begin
      if (ack_q[i].port == port && !ack_q[i].acked) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic test_ack_link_loss();
    int port;
    int owed;
    int extra;
    bit busy;
    port = 1;
    set_reserves(0, 0, 0, 0);
    regs_arb_cfg.age_limit = 8'hff;
    regs_arb_cfg.link_up = '1;
    wait_cycles(4);
    ack_mute[port] = 1'b1;
    random_on = 1'b1;
    run_min = 1;
    run_max = 8;
    hot_pct = 50;
    hot_lines = 4;
    gen_pm = 100 / NUM_PORTS;
    move_pct = 100;
    wait_cycles(150);

    // At this rate a seed can leave the muted port without a caching request
    // for 150 cycles, so the traffic runs on until the port owes a COMP_ACK
    extra = 0;
    while (extra < 3000 && !owes_ack(port)) begin
      wait_cycles(1);
      extra++;
    end
    if (extra != 0) begin
      $display("comp-ack link loss: %0d more cycles of traffic", extra);
    end
    random_on = 1'b0;
    busy = 1'b1;
    for (int n = 0; n < 5000 && busy; n++) begin
      busy = 1'b0;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (cur_valid[p] || pend_q[p].size() != 0) begin
          busy = 1'b1;
        end
        for (int unsigned c = 0; c < NUM_QOS; c++) begin
          if (retried_q[p][c].size() != 0) begin
            busy = 1'b1;
          end
        end
      end
      @(negedge clk);
    end
    wait_cycles(ACK_DELAY_MAX + 20);
    owed = 0;
    foreach (ack_q[i]) begin
      owed += int'(ack_q[i].port == port && !ack_q[i].acked);
    end
    if (owed == 0) begin
      fail("comp-ack link loss: no table line waits for the muted port");
    end
    if (haz_trk_busy[port] !== 1'b1) begin
      fail("comp-ack link loss: the muted port is not busy");
    end
    regs_arb_cfg.link_up[port] = 1'b0;
    wait_cycles(20);
    foreach (ack_q[i]) begin
      if (ack_q[i].port == port) begin
        fail("comp-ack link loss: a table line of the lost port is still held");
      end
    end
    if (haz_trk_busy[port] !== 1'b0) begin
      fail("comp-ack link loss: the lost port is still busy");
    end
    regs_arb_cfg.link_up[port] = 1'b1;
    ack_mute[port] = 1'b0;
    $display("comp-ack link loss: %0d table lines taken as acknowledged", owed);
    drain("comp-ack link loss");
    move_pct = 0;
  endtask

  // Exit sweeps under random traffic and register operations: a second port
  // joins in the middle of the first one's pass, and a third pass runs alone.
  task automatic test_sweep();
    int first;
    int second;
    int start;
    first = $urandom_range(NUM_CPORTS - 1);
    second = (first + 1 + $urandom_range(NUM_CPORTS - 2)) % NUM_CPORTS;
    set_reserves(0, 1, 1, 2);
    regs_arb_cfg.age_limit = 8'd20;
    regs_arb_cfg.domain = '1;
    wait_cycles(4);
    random_on = 1'b1;
    run_min = 1;
    run_max = 30;
    hot_pct = 30;
    hot_lines = 4;
    gen_pm = 900 / NUM_PORTS;
    victim_pct = 25;
    replay_pct = 5;
    rsp_ready_pct = 90;
    reg_pct = 40;
    wait_cycles(200);

    // The domain bit falls first, the sweep bit one cycle later
    regs_arb_cfg.domain[first] = 1'b0;
    wait_cycles(1);
    regs_arb_cfg.sweep[first] = 1'b1;
    start = int'(cycle);
    wait_cycles(NUM_SETS);
    regs_arb_cfg.domain[second] = 1'b0;
    wait_cycles(1);
    regs_arb_cfg.sweep[second] = 1'b1;
    for (int n = 0; n < SWEEP_SET_MAX * NUM_SETS * 2 && !arb_regs_sweep_done[first]; n++) begin
      @(negedge clk);
    end
    if (!arb_regs_sweep_done[first]) begin
      fail("first sweep never done");
    end
    $display("first sweep done %0d cycles after its start, %0d sets", int'(cycle) - start, NUM_SETS);
    if (int'(cycle) - start > SWEEP_SET_MAX * NUM_SETS + 16) begin
      fail($sformatf("first sweep took %0d cycles", int'(cycle) - start));
    end
    if (arb_regs_sweep_done[second]) begin
      fail("second sweep done with the first");
    end
    regs_arb_cfg.sweep[first] = 1'b0;
    regs_arb_cfg.domain[first] = 1'b1;
    for (int n = 0; n < SWEEP_SET_MAX * NUM_SETS * 2 && !arb_regs_sweep_done[second]; n++) begin
      @(negedge clk);
    end
    if (!arb_regs_sweep_done[second]) begin
      fail("second sweep never done");
    end
    wait_cycles(3);
    if (arb_regs_sweep_done[first]) begin
      fail("sweep done still high after the sweep bit fell");
    end
    regs_arb_cfg.sweep[second] = 1'b0;
    regs_arb_cfg.domain[second] = 1'b1;

    // A pass of its own, started at the set where the pointer stands
    wait_cycles(50);
    regs_arb_cfg.domain[first] = 1'b0;
    wait_cycles(1);
    regs_arb_cfg.sweep[first] = 1'b1;
    for (int n = 0; n < SWEEP_SET_MAX * NUM_SETS * 2 && !arb_regs_sweep_done[first]; n++) begin
      @(negedge clk);
    end
    if (!arb_regs_sweep_done[first]) begin
      fail("third sweep never done");
    end
    regs_arb_cfg.sweep[first] = 1'b0;
    regs_arb_cfg.domain[first] = 1'b1;
    rsp_ready_pct = 100;
    drain("exit sweep");
    $display("exit sweep: %0d ops, %0d passes, longest gap %0d cycles", n_sweep_ops,
             n_sweep_passes, sweep_max_gap);
    if (n_sweep_passes != 3) begin
      fail($sformatf("%0d sweep passes done, expected 3", n_sweep_passes));
    end
  endtask

  // Random traffic
  // The offered load is given in requests per 1000 cycles over all ports
  task automatic test_random(string phase, int cycles, int min_run, int max_run, int hot, int hot_n,
                             int load);
    set_reserves($urandom_range(2, 0), $urandom_range(3, 0), $urandom_range(3, 0), $urandom_range(
                 4, 0));
    regs_arb_cfg.age_limit = 8'($urandom_range(40, 4));
    wait_cycles(4);
    random_on = 1'b1;
    hold_new = 1'b0;
    run_min = min_run;
    run_max = max_run;
    hot_pct = hot;
    hot_lines = hot_n;
    gen_pm = load / NUM_PORTS;
    victim_pct = 25;
    replay_pct = 5;
    rsp_ready_pct = 90;
    reg_pct = 20;
    move_pct = 50;
    wait_cycles(cycles);
    rsp_ready_pct = 100;
    drain(phase);
    move_pct = 0;
  endtask

  // Model state and inputs as after a reset of the units
  task automatic reset_model();
    regs_arb_cfg = '0;
    regs_arb_cfg.age_limit = 8'hff;
    sf_arb_init_done = 1'b0;
    regs_arb_dbg_req = '0;
    regs_arb_lost_clr_req = '0;
    xbar_arb_req_valid = '0;
    xbar_arb_req = '0;
    trk_arb_free = '1;
    free_past1 = '1;
    free_past2 = '1;
    credit_past1 = '1;
    credit_past2 = '1;
    trk_arb_rerun_valid = 1'b0;
    trk_arb_rerun_idx = '0;
    trk_arb_rerun_req = '0;
    trk_arb_rsp_ready = '1;
    sf_op_s1 = '0;
    sf_op_s2 = '0;
    sf_op_s3 = '0;
    sf_op_s4 = '0;
    sf_op_s5 = '0;
    slept_s2 = 1'b0;
    slept_s3 = 1'b0;
    slept_s4 = 1'b0;
    replay_s4 = 1'b0;
    dec_haz_victim_valid_s4 = 1'b0;
    dec_haz_victim_idx_s4 = '0;
    dec_haz_victim_line_s4 = '0;
    trk_haz_release_valid = 1'b0;
    trk_haz_release_ack = 1'b0;
    trk_haz_release_port = '0;
    trk_haz_release_lock = 1'b0;
    trk_haz_release_way = '0;
    trk_haz_release_acked = 1'b0;
    trk_haz_ack_valid = '0;
    trk_haz_ack_trk = '0;
    ack_q.delete();
    ack_next_id = 0;
    move_pct = 0;
    for (int unsigned p = 0; p < NUM_CPORTS; p++) begin
      ack_mute[p] = 1'b0;
      ack_sent[p] = 1'b0;
      stray_sent[p] = 1'b0;
    end
    trk_haz_release_idx = '0;
    trk_haz_victim_done_valid = 1'b0;
    trk_haz_victim_done_idx = '0;
    for (int unsigned i = 0; i < NUM_TRK; i++) begin
      tstate[i] = T_FREE;
      thold[i] = 1'b0;
      tvictim[i] = 1'b0;
      toffered[i] = 1'b0;
      waiting[i] = 1'b0;
      wake_due[i] = -1;
      twake_early[i] = 1'b0;
      tslept_at_s1[i] = -1;
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      cur_valid[p] = 1'b0;
      txn_next[p]  = 0;
      for (int unsigned c = 0; c < NUM_QOS; c++) begin
        uncredited[p][c] = 0;
        credits[p][c] = 0;
        retried_last[p][c] = 0;
        retried_now[p][c] = 0;
        type_start[p][c] = -1;
        counted_cur[p][c] = 0;
        start_cur[p][c] = -1;
        counted_prev[p][c] = 0;
        start_prev[p][c] = -1;
        counted_prev2[p][c] = 0;
        start_prev2[p][c] = -1;
      end
      for (int unsigned t = 0; t < 256; t++) begin
        trk_of_txn[p][t] = -1;
      end
    end
    reserved = 0;
    give_back_at.delete();
    resend_due = 1'b0;
    random_on = 1'b0;
    hold_new = 1'b0;
    gen_pm = 0;
    hot_pct = 0;
    hot_lines = 1;
    run_min = 1;
    run_max = 8;
    victim_pct = 0;
    replay_pct = 0;
    rsp_ready_pct = 100;
    rsp_ready_mask = '1;
    reg_pct = 0;
    resend_pct = 100;
    give_back_pct = 0;
    trig_armed = 1'b0;
    force_release = 1'b0;
    force_victim_done = 1'b0;
    force_victim = 1'b0;
    dbg_grants = 0;
    clr_grants = 0;
    reset_sweep_monitor();

    for (int unsigned li = 0; li < NUM_LINES; li++) begin
      line_q[li].delete();
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      pend_q[p].delete();
      for (int unsigned c = 0; c < NUM_QOS; c++) begin
        retried_q[p][c].delete();
      end
    end
    wake_log.delete();
  endtask

  // ---------------------------------------------------------------------------
  // SEQUENCE
  initial begin
    errors = 0;
    rst_n  = 1'b0;
    n_sweep_ops = 0;
    n_sweep_passes = 0;
    sweep_max_gap = 0;
    reset_model();

    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    test_init();
    test_three_chain();
    test_link_cycle(1'b0);
    test_link_cycle(1'b1);
    test_victim_chain();
    test_priority();
    test_aging(255);
    test_aging(6);
    test_reservations();
    test_credit_aging(0);
    test_credit_aging(40);
    test_rsp_full();
    test_link_loss();
    test_give_back();
    test_give_back_load();
    test_link_loss_all();
    test_ack_link_loss();
    test_sweep();
    test_random("random, long flows", 15000, 40, 160, 0, 1, 340);
    test_random("random, hot lines", 15000, 1, 20, 70, 3, 300);
    test_random("random, short flows", 10000, 1, 6, 20, 8, 2400);
    give_back_pct = 30;
    test_random("random, give-backs", 8000, 40, 160, 20, 8, 400);
    give_back_pct = 0;
    test_reset();

    $display(
        "allocations %0d, retries %0d, credits %0d, re-sends %0d, protocol errors %0d recorded %0d times",
        n_alloc, n_retry, n_credit, n_resend, n_bad + n_give_back_drop, n_resend_err);
    if (n_resend_err != n_bad + n_give_back_drop) begin
      fail($sformatf("%0d RESEND errors recorded for %0d sent", n_resend_err,
                     n_bad + n_give_back_drop));
    end
    $display("sleeps %0d, wake-ups %0d, link-cycle wake-ups %0d, reruns %0d, victims %0d", n_sleep,
             n_wake, n_direct_wake, n_rerun, n_victim);
    $display("debug reads %0d, lost-flag clears %0d, credit grants by aging %0d", n_dbg, n_clr,
             n_aged_credit);
    $display("give-backs %0d, dropped %0d", n_give_back, n_give_back_drop);
    $display("comp-ack table: moves %0d, releases %0d, wake-ups %0d, stray COMP_ACKs %0d", n_move,
             n_ack_release, n_ack_wake, n_stray);
    if (n_move == 0 || n_ack_release == 0 || n_ack_wake == 0 || n_stray == 0) begin
      fail("a case of interest of the comp-ack table never happened");
    end
    if (n_direct_wake == 0 || n_credit == 0 || n_retry == 0 || n_dbg == 0 || n_clr == 0
        || n_aged_credit == 0 || n_give_back == 0 || n_give_back_drop == 0) begin
      fail("a case of interest never happened");
    end
    errors += u_arb.u_chk.failures + u_arb.u_credit.u_chk.failures + u_hazard.u_chk.failures;
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "TEST FAILED with %0d errors", errors);
    end
    $finish;
  end

endmodule
