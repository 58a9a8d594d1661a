// Request arbiter of one slice: s0 of the pipeline.
module ihn_arb
  import ihn_pkg::*;
#(
    parameter int unsigned SLICE_ID = 0
) (
    input logic clk,
    input logic rst_n,

    // Port requests
    input  logic  [NUM_PORTS-1:0] xbar_arb_req_valid,
    input  creq_t [NUM_PORTS-1:0] xbar_arb_req,
    output logic  [NUM_PORTS-1:0] arb_xbar_req_ready,

    // Configuration and start-up
    input slc_cfg_t regs_arb_cfg,
    input logic     sf_arb_init_done,

    // Debug read and lost-flag clear from the registers
    input  slc_dbg_req_t regs_arb_dbg_req,
    output logic         arb_regs_dbg_ack,
    input  slc_dbg_req_t regs_arb_lost_clr_req,
    output logic         arb_regs_lost_clr_ack,

    // Tracker pool
    input  trk_vec_t trk_arb_free,
    output logic     arb_trk_alloc_valid,
    output trk_idx_t arb_trk_alloc_idx,
    output creq_t    arb_trk_alloc_req,

    // Woken and replayed requests
    input  logic     trk_arb_rerun_valid,
    input  trk_idx_t trk_arb_rerun_idx,
    input  creq_t    trk_arb_rerun_req,
    output logic     arb_trk_rerun_ready,

    // Retry and credit-grant responses
    output logic      arb_trk_rsp_valid,
    output port_idx_t arb_trk_rsp_port,
    output crsp_t     arb_trk_rsp,
    input  port_vec_t trk_arb_rsp_ready,

    // Pending-line record
    output logic       arb_haz_alloc_valid,
    output trk_idx_t   arb_haz_alloc_idx,
    output line_addr_t arb_haz_alloc_line,

    // Pipeline
    output pipe_op_t arb_sf_op_s0,
    input  pipe_op_t sf_op_s1,
    input  pipe_op_t sf_op_s2,
    input  pipe_op_t sf_op_s3,
    input  pipe_op_t sf_op_s4,

    output logic       arb_regs_retry,
    output cport_vec_t arb_regs_sweep_done
);

  localparam int unsigned NUM_STAGES = 4;  // s1 to s4 behind the interlock
  localparam int unsigned PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int unsigned CLASS_W = QOS_W;
  localparam int unsigned FREE_W = $clog2(NUM_TRK + 1);
  localparam int unsigned LIMIT_W = TRK_IDX_W + 4;  // sums of class reserves plus credits
  localparam int unsigned NUM_TAKE = 4;  // trackers taken since the pool was counted, 0 to 3
  localparam int unsigned TAKE_W = 2;
  localparam int unsigned RETRY_W = TXN_W + 1;  // retried requests of one port and class
  localparam int unsigned CREDIT_W = TRK_IDX_W + 1;
  localparam int unsigned WAIT_W = 8;  // same width as the age limit
  localparam int unsigned REG_WAIT_W = 2;
  localparam logic [REG_WAIT_W-1:0] REG_WAIT_MAX = '1;  // port or rerun grants a register op waits
  localparam int unsigned SWEEP_WINDOW = 4;  // sets ahead of the sweep closed to other ops
  localparam int unsigned SWEEP_LEFT_W = SET_W + 1;

  typedef logic [LIMIT_W-1:0] limit_t;
  typedef logic [CLASS_W-1:0] class_t;
  typedef logic [NUM_QOS-1:0] class_vec_t;

  // ---------------------------------------------------------------------------
  // START-UP
  logic init_done_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= sf_arb_init_done;
    end
  end

  // ---------------------------------------------------------------------------
  // LINK LOSS
  // A caching port whose link falls is dropped until its link is up again. Its
  // retried requests are forgotten, its reservations go back to the pool and its
  // requests are not taken.
  cport_vec_t link_up_q;
  cport_vec_t link_lost_q;
  cport_vec_t link_lost;
  port_vec_t  port_drop;

  assign link_lost = link_lost_q | (link_up_q & ~regs_arb_cfg.link_up);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_up_q   <= '0;
      link_lost_q <= '0;
    end else begin
      link_up_q   <= regs_arb_cfg.link_up;
      link_lost_q <= link_lost & ~regs_arb_cfg.link_up;
    end
  end

  assign port_drop = port_vec_t'(link_lost);

  // ---------------------------------------------------------------------------
  // INTERLOCK
  logic [NUM_STAGES-1:0] stage_valid;
  set_t [NUM_STAGES-1:0] stage_set;

  assign stage_valid = {sf_op_s4.valid, sf_op_s3.valid, sf_op_s2.valid, sf_op_s1.valid};
  assign stage_set   = {sf_op_s4.set, sf_op_s3.set, sf_op_s2.set, sf_op_s1.set};

  function automatic logic set_in_flight(set_t set, logic [NUM_STAGES-1:0] valid,
                                         set_t [NUM_STAGES-1:0] sets);
    logic busy;
    busy = 1'b0;
    for (int unsigned stage = 0; stage < NUM_STAGES; stage++) begin
      busy = busy | (valid[stage] && sets[stage] == set);
    end
    return busy;
  endfunction

  // Sets the sweep is about to visit
  logic                   sweep_pending;
  set_t [SWEEP_WINDOW-1:0] sweep_window_q;

  function automatic logic set_ahead_of_sweep(set_t set, logic pending,
                                              set_t [SWEEP_WINDOW-1:0] window);
    logic ahead;
    ahead = 1'b0;
    for (int unsigned k = 0; k < SWEEP_WINDOW; k++) begin
      ahead = ahead | (pending && window[k] == set);
    end
    return ahead;
  endfunction

  // Port requests
  set_t      [NUM_PORTS-1:0] port_set;
  class_t    [NUM_PORTS-1:0] port_class;
  port_vec_t                 port_valid;
  port_vec_t                 port_clear;

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      port_set[port]   = set_of(line_of(xbar_arb_req[port].addr));
      port_class[port] = xbar_arb_req[port].qos;
      port_valid[port] = xbar_arb_req_valid[port] && init_done_q && !port_drop[port];
      port_clear[port] = !set_in_flight(port_set[port], stage_valid, stage_set)
          && !set_ahead_of_sweep(port_set[port], sweep_pending, sweep_window_q);
    end
  end

  // Reruns and register operations
  set_t rerun_set;
  tag_t rerun_tag;
  logic rerun_clear;
  logic dbg_clear;
  logic clr_clear;

  assign rerun_set   = set_of(line_of(trk_arb_rerun_req.addr));
  assign rerun_tag   = tag_of(line_of(trk_arb_rerun_req.addr));
  assign rerun_clear = !set_in_flight(rerun_set, stage_valid, stage_set)
      && !set_ahead_of_sweep(rerun_set, sweep_pending, sweep_window_q);
  assign dbg_clear   = !set_in_flight(regs_arb_dbg_req.set, stage_valid, stage_set);
  assign clr_clear   = !set_in_flight(regs_arb_lost_clr_req.set, stage_valid, stage_set);

  // ---------------------------------------------------------------------------
  // TRACKER POOL
  // The pool is seen through registers so that no population count sits in the
  // grant path. A tracker counts toward the pool once its free bit has been high
  // for three cycles, which only ever understates the pool.
  logic [FREE_W-1:0] free_count;
  logic [FREE_W-1:0] free_count_q;
  trk_slot_t free_low;
  trk_slot_t free_high;
  trk_slot_t free_low_q;
  trk_slot_t free_high_q;

  always_comb begin
    free_count = '0;
    for (int unsigned trk = 0; trk < NUM_TRK; trk++) begin
      free_count = free_count + FREE_W'(trk_arb_free[trk]);
    end
  end

  always_comb begin
    free_low = '0;
    for (int trk = NUM_TRK - 1; trk >= 0; trk--) begin
      if (trk_arb_free[trk]) begin
        free_low = trk_slot_t'(trk);
      end
    end
  end

  always_comb begin
    free_high = '0;
    for (int unsigned trk = 0; trk < NUM_TRK; trk++) begin
      if (trk_arb_free[trk]) begin
        free_high = trk_slot_t'(trk);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count_q <= '0;
      free_low_q   <= '0;
      free_high_q  <= '0;
    end else begin
      free_count_q <= free_count;
      free_low_q   <= free_low;
      free_high_q  <= free_high;
    end
  end

  // Allocation index
  // The lowest and highest free trackers of the previous cycle stay free unless
  // the previous cycle allocated one of them, and they differ whenever the pool
  // lets this cycle allocate.
  logic alloc_q;  // some tracker allocated in the previous cycle
  logic retry_event_q;  // port grants of the previous cycle
  logic use_event_q;
  logic [PORT_W-1:0] event_port_q;
  class_t event_class_q;
  logic [WAIT_W-1:0] event_wait_q;
  trk_slot_t alloc_idx_q;
  trk_slot_t alloc_pick;

  assign alloc_pick = (alloc_q && alloc_idx_q == free_low_q) ? free_high_q : free_low_q;

  // ---------------------------------------------------------------------------
  // CLASS ADMISSION
  // floor[c] is the number of trackers held back for the classes above c.
  // admit_q[c][k] says that the free unreserved pool, less k trackers taken
  // since it was counted, still exceeds floor[c].
  limit_t [NUM_QOS-1:0] class_floor;
  limit_t [NUM_QOS-1:0][NUM_TAKE-1:0] admit_limit_q;
  logic [NUM_QOS-1:0][NUM_TAKE-1:0] admit_q;
  logic [NUM_QOS-1:0][NUM_TAKE-1:0] admit_d;
  logic [LIMIT_W:0] pool_avail;  // signed
  logic [TAKE_W-1:0] take_q;  // unreserved trackers taken in the previous cycle
  class_vec_t class_admit;
  class_vec_t class_admit_past_credit;
  logic [NUM_PORTS-1:0][NUM_QOS-1:0] credit_nz;  // reservations held
  logic [FREE_W-1:0] credit_total;  // trackers reserved for credit grants, or just used
  logic credit_fire;
  class_t credit_class;
  logic [PORT_W-1:0] credit_port;

  always_comb begin
    class_floor[NUM_QOS-1] = '0;
    for (int c = NUM_QOS - 2; c >= 0; c--) begin
      class_floor[c] = class_floor[c+1] + limit_t'(regs_arb_cfg.reserve[c+1]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_limit_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_QOS; c++) begin
        for (int unsigned take = 0; take < NUM_TAKE; take++) begin
          admit_limit_q[c][take] <= class_floor[c] + limit_t'(take);
        end
      end
    end
  end

  // A used reservation leaves credit_total one cycle late. It is added back
  // here, because alloc_q already takes its tracker away.
  assign pool_avail = (LIMIT_W + 1)'(free_count_q) - (LIMIT_W + 1)'(alloc_q)
      - (LIMIT_W + 1)'(credit_total) + (LIMIT_W + 1)'(use_event_q);

  always_comb begin
    for (int unsigned c = 0; c < NUM_QOS; c++) begin
      for (int unsigned take = 0; take < NUM_TAKE; take++) begin
        admit_d[c][take] = $signed(pool_avail) > $signed({1'b0, admit_limit_q[c][take]});
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      admit_q <= '0;
    end else begin
      admit_q <= admit_d;
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NUM_QOS; c++) begin
      class_admit[c] = admit_q[c][take_q];
      class_admit_past_credit[c] = admit_q[c][take_q+TAKE_W'(1)];
    end
  end

  // ---------------------------------------------------------------------------
  // PORT ADMISSION
  // Eligibility ignores this cycle's credit grant to keep it off the grant path.
  // A granted re-send without a reservation is a protocol error and is retried
  // like an ordinary request.
  port_vec_t port_has_credit;
  port_vec_t port_takes_trk;
  port_vec_t port_eligible;

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      port_has_credit[port] = credit_nz[port][port_class[port]];
      port_takes_trk[port] = xbar_arb_req[port].granted ? port_has_credit[port]
          : class_admit[port_class[port]];
      port_eligible[port] = port_valid[port] && (port_takes_trk[port] ? port_clear[port]
          : trk_arb_rsp_ready[port]);
    end
  end

  // ---------------------------------------------------------------------------
  // PORT ARBITRATION
  logic [NUM_PORTS-1:0][WAIT_W-1:0] port_wait_q;
  port_vec_t port_aged;
  port_vec_t [NUM_QOS-1:0] class_req;
  port_vec_t [NUM_QOS-1:0] class_rr_grant;
  logic [NUM_QOS-1:0][PORT_W-1:0] class_rr_idx;
  class_vec_t class_rr_valid;
  class_vec_t class_rr_advance;
  class_vec_t class_promoted;
  class_vec_t class_top;
  logic port_win_valid;
  class_t port_win_class;
  logic [PORT_W-1:0] port_win;
  port_vec_t port_win_onehot;

  always_comb begin
    class_promoted = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      port_aged[port] = port_valid[port] && port_wait_q[port] >= regs_arb_cfg.age_limit;
    end
    for (int unsigned c = 0; c < NUM_QOS; c++) begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        class_req[c][port] = port_eligible[port] && port_class[port] == class_t'(c);
        class_promoted[c] = class_promoted[c] | (port_aged[port] && port_class[port] == class_t'(c));
      end
    end
  end

  for (genvar c = 0; c < NUM_QOS; c++) begin : g_class_rr
    ihn_rr_arb #(
        .N(NUM_PORTS)
    ) u_rr (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (class_req[c]),
        .advance    (class_rr_advance[c]),
        .grant      (class_rr_grant[c]),
        .grant_idx  (class_rr_idx[c]),
        .grant_valid(class_rr_valid[c])
    );
  end

  // Promoted classes first, then the highest class
  assign class_top = ((class_rr_valid & class_promoted) != '0) ? (class_rr_valid & class_promoted)
      : class_rr_valid;

  always_comb begin
    port_win_valid  = 1'b0;
    port_win_class  = '0;
    port_win        = '0;
    port_win_onehot = '0;
    for (int unsigned c = 0; c < NUM_QOS; c++) begin
      if (class_top[c]) begin
        port_win_valid  = 1'b1;
        port_win_class  = class_t'(c);
        port_win        = class_rr_idx[c];
        port_win_onehot = class_rr_grant[c];
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SLOT SELECTION
  // Reruns come first, then the register operations, then the ports, and the
  // sweep takes the slots that are left. A register operation or sweep step that
  // has watched REG_WAIT_MAX grants go by stops every other op until it issues,
  // which may take until its set leaves the pipeline. A sweep step and a register
  // operation that are both overdue issue in that order. A register operation
  // waits while its set is the sweep's next one, so that it never holds the
  // sweep back, and the sweep may take a slot that an overdue register
  // operation cannot use.
  logic [REG_WAIT_W-1:0] dbg_wait_q;
  logic [REG_WAIT_W-1:0] clr_wait_q;
  logic [REG_WAIT_W-1:0] sweep_wait_q;
  logic clr_first_q;  // the lost-flag clear goes first when both are ready
  logic dbg_pending;
  logic clr_pending;
  logic dbg_urgent;
  logic clr_urgent;
  logic reg_urgent;
  logic dbg_ready;
  logic clr_ready;
  logic pick_clr;
  logic sweep_clear;
  logic sweep_ready;
  logic sweep_urgent;
  logic sweep_first;
  logic sweep_go;
  logic rerun_go;
  logic reg_go;
  logic dbg_go;
  logic clr_go;
  logic port_slot;
  logic port_go;
  logic port_go_takes_trk;
  logic port_go_granted;
  logic port_win_blocked;
  logic port_alloc_go;
  logic port_retry_go;
  logic granted_alloc_go;
  logic plain_alloc_go;
  creq_t port_win_req;

  assign dbg_pending = init_done_q && regs_arb_dbg_req.valid;
  assign clr_pending = init_done_q && regs_arb_lost_clr_req.valid;
  assign dbg_urgent  = dbg_pending && dbg_wait_q == REG_WAIT_MAX;
  assign clr_urgent  = clr_pending && clr_wait_q == REG_WAIT_MAX;
  assign reg_urgent  = dbg_urgent || clr_urgent;
  assign dbg_ready   = dbg_pending && dbg_clear
      && !(sweep_pending && regs_arb_dbg_req.set == sweep_window_q[0]);
  assign clr_ready   = clr_pending && clr_clear
      && !(sweep_pending && regs_arb_lost_clr_req.set == sweep_window_q[0]);

  always_comb begin
    if (dbg_ready && clr_ready) begin
      if (dbg_urgent != clr_urgent) begin
        pick_clr = clr_urgent;
      end else begin
        pick_clr = clr_first_q;
      end
    end else begin
      pick_clr = clr_ready;
    end
  end

  assign sweep_clear = !set_in_flight(sweep_window_q[0], stage_valid, stage_set);
  assign sweep_ready = sweep_pending && sweep_clear;
  assign sweep_urgent = sweep_pending && sweep_wait_q == REG_WAIT_MAX;
  assign sweep_first = sweep_urgent && sweep_ready;

  assign rerun_go = init_done_q && trk_arb_rerun_valid && rerun_clear && !reg_urgent
      && !sweep_urgent;
  assign reg_go = (dbg_ready || clr_ready) && !rerun_go && !sweep_first;
  assign dbg_go = reg_go && !pick_clr;
  assign clr_go = reg_go && pick_clr;
  assign port_slot = !reg_urgent && !sweep_urgent && !rerun_go && !reg_go;
  assign port_go = port_slot && port_win_valid && !port_win_blocked;
  assign sweep_go = sweep_first || (sweep_ready && !sweep_urgent && !rerun_go && !reg_go
      && !port_alloc_go);

  always_comb begin
    port_win_req = '0;
    port_go_takes_trk = 1'b0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (port_win_onehot[port]) begin
        port_win_req = xbar_arb_req[port];
        port_go_takes_trk = port_takes_trk[port];
      end
    end
  end

  assign port_go_granted = port_win_req.granted;

  // A credit grant takes the response path and one tracker of the pool. When the
  // winner needs either, it waits a cycle and keeps its round-robin turn.
  assign port_win_blocked = credit_fire && (!port_go_takes_trk
      || (!port_go_granted && !class_admit_past_credit[port_win_class]));
  assign port_alloc_go = port_go && port_go_takes_trk;
  assign port_retry_go = port_go && !port_go_takes_trk;
  assign granted_alloc_go = port_alloc_go && port_go_granted;
  assign plain_alloc_go = port_alloc_go && !port_go_granted;

  always_comb begin
    for (int unsigned c = 0; c < NUM_QOS; c++) begin
      class_rr_advance[c] = port_go && port_win_class == class_t'(c);
    end
  end

  // ---------------------------------------------------------------------------
  // CREDIT GRANTS
  // An aged class takes credit grants by the rule of the class below the top, so
  // the top class keeps its own reservation.
  class_vec_t class_aged;
  class_vec_t credit_admit;

  always_comb begin
    for (int unsigned c = 0; c < NUM_QOS; c++) begin
      credit_admit[c] = class_admit[c] || (class_aged[c] && class_admit[NUM_QOS-2]);
    end
  end

  ihn_arb_credit #(
      .NUM_PORTS  (NUM_PORTS),
      .NUM_CLASSES(NUM_QOS),
      .RETRY_W    (RETRY_W),
      .CREDIT_W   (CREDIT_W),
      .TOTAL_W    (FREE_W),
      .AGE_W      (WAIT_W)
  ) u_credit (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (init_done_q),
      .age_limit   (regs_arb_cfg.age_limit),
      .class_aged  (class_aged),
      .class_admit (credit_admit),
      .rsp_ready   (trk_arb_rsp_ready),
      .port_drop   (port_drop),
      .credit_fire (credit_fire),
      .credit_port (credit_port),
      .credit_class(credit_class),
      .last_retry  (retry_event_q),
      .last_use    (use_event_q),
      .last_port   (event_port_q),
      .last_class  (event_class_q),
      .last_wait   (event_wait_q),
      .use_valid   (granted_alloc_go),
      .use_port    (port_win),
      .use_class   (port_win_class),
      .credit_nz   (credit_nz),
      .credit_total(credit_total)
  );

  // ---------------------------------------------------------------------------
  // OUTPUTS
  pipe_op_t   port_op;
  pipe_op_t   rerun_op;
  pipe_op_t   reg_op;
  pipe_op_t   sweep_op;
  line_addr_t port_win_line;

  assign port_win_line = line_of(port_win_req.addr);

  always_comb begin
    port_op = '0;
    port_op.valid = 1'b1;
    port_op.kind = PK_NEW;
    port_op.trk = trk_idx_t'(alloc_pick);
    port_op.req = port_win_req;
    port_op.set = set_of(port_win_line);
    port_op.tag = tag_of(port_win_line);

    rerun_op = '0;
    rerun_op.valid = 1'b1;
    rerun_op.kind = PK_RERUN;
    rerun_op.trk = trk_arb_rerun_idx;
    rerun_op.req = trk_arb_rerun_req;
    rerun_op.set = rerun_set;
    rerun_op.tag = rerun_tag;

    sweep_op = '0;
    sweep_op.valid = 1'b1;
    sweep_op.kind = PK_SWEEP;
    sweep_op.set = sweep_window_q[0];

    reg_op = '0;
    reg_op.valid = 1'b1;
    if (pick_clr) begin
      reg_op.kind = PK_CLEAR_LOST;
      reg_op.set  = regs_arb_lost_clr_req.set;
    end else begin
      reg_op.kind = PK_DEBUG;
      reg_op.set  = regs_arb_dbg_req.set;
      reg_op.way  = regs_arb_dbg_req.way;
    end
  end

  always_comb begin
    if (sweep_go) begin
      arb_sf_op_s0 = sweep_op;
    end else if (rerun_go) begin
      arb_sf_op_s0 = rerun_op;
    end else if (reg_go) begin
      arb_sf_op_s0 = reg_op;
    end else if (port_alloc_go) begin
      arb_sf_op_s0 = port_op;
    end else begin
      arb_sf_op_s0 = '0;
    end
  end

  assign arb_xbar_req_ready = port_go ? port_win_onehot : '0;
  assign arb_trk_rerun_ready = rerun_go;
  assign arb_regs_dbg_ack = dbg_go;
  assign arb_regs_lost_clr_ack = clr_go;

  assign arb_trk_alloc_valid = port_alloc_go;
  assign arb_trk_alloc_idx = trk_idx_t'(alloc_pick);
  assign arb_trk_alloc_req = port_win_req;
  assign arb_haz_alloc_valid = port_alloc_go;
  assign arb_haz_alloc_idx = trk_idx_t'(alloc_pick);
  assign arb_haz_alloc_line = port_win_line;

  // One retry event per RETRY response, protocol-error retries included
  assign arb_regs_retry = port_retry_go;

  always_comb begin
    arb_trk_rsp = '0;
    arb_trk_rsp.slice = slice_idx_t'(SLICE_ID);
    if (credit_fire) begin
      arb_trk_rsp_valid = 1'b1;
      arb_trk_rsp_port  = port_idx_t'(credit_port);
      arb_trk_rsp.kind  = RSPO_CREDIT;
      arb_trk_rsp.qos   = credit_class;
    end else begin
      arb_trk_rsp_valid = port_retry_go;
      arb_trk_rsp_port  = port_idx_t'(port_win);
      arb_trk_rsp.kind  = RSPO_RETRY;
      arb_trk_rsp.txn   = port_win_req.txn;
      arb_trk_rsp.qos   = port_win_class;
    end
  end

  // Fields the arbiter has no use for
  logic unused_fields;

  assign unused_fields = ^{
    sf_op_s1,
    sf_op_s2,
    sf_op_s3,
    sf_op_s4,
    regs_arb_cfg.policy,
    regs_arb_lost_clr_req.way
  };

  // ---------------------------------------------------------------------------
  // POOL STATE
  logic [TAKE_W-1:0] take_d;

  assign take_d = TAKE_W'(plain_alloc_go) + TAKE_W'(credit_fire);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_q <= 1'b0;
      take_q  <= '0;
    end else begin
      alloc_q <= port_alloc_go;
      take_q  <= take_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_idx_q <= '0;
    end else if (port_alloc_go) begin
      alloc_idx_q <= alloc_pick;
    end
  end

  // Port grant of the previous cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_event_q <= 1'b0;
      use_event_q   <= 1'b0;
    end else begin
      retry_event_q <= port_retry_go;
      use_event_q   <= granted_alloc_go;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      event_port_q  <= '0;
      event_class_q <= '0;
      event_wait_q  <= '0;
    end else if (port_go) begin
      event_port_q  <= port_win;
      event_class_q <= port_win_class;
      event_wait_q  <= port_wait_q[port_win];
    end
  end

  // WAIT COUNTERS
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_wait
    logic waiting;
    logic wait_en;

    assign waiting = xbar_arb_req_valid[port] && !arb_xbar_req_ready[port];
    assign wait_en = waiting ? port_wait_q[port] != '1 : port_wait_q[port] != '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        port_wait_q[port] <= '0;
      end else if (wait_en) begin
        port_wait_q[port] <= waiting ? port_wait_q[port] + WAIT_W'(1) : '0;
      end
    end
  end

  logic other_go;
  logic dbg_wait_en;
  logic clr_wait_en;
  logic clr_first_en;

  assign other_go = rerun_go || port_go || sweep_go;
  assign dbg_wait_en = dbg_go || (dbg_pending && other_go && dbg_wait_q != REG_WAIT_MAX);
  assign clr_wait_en = clr_go || (clr_pending && other_go && clr_wait_q != REG_WAIT_MAX);
  assign clr_first_en = reg_go;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dbg_wait_q <= '0;
    end else if (dbg_wait_en) begin
      dbg_wait_q <= dbg_go ? '0 : dbg_wait_q + REG_WAIT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clr_wait_q <= '0;
    end else if (clr_wait_en) begin
      clr_wait_q <= clr_go ? '0 : clr_wait_q + REG_WAIT_W'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clr_first_q <= 1'b0;
    end else if (clr_first_en) begin
      clr_first_q <= dbg_go;
    end
  end

  // ---------------------------------------------------------------------------
  // EXIT SWEEP
  // A port joins the sweep one cycle after the register block raises its sweep
  // bit with the port already out of the domain, so decide has the mask in s3
  // before the first step. Each joined port then counts NUM_SETS steps of the
  // shared set pointer, which is a full pass from wherever the pointer stands.
  cport_vec_t sweep_request;
  cport_vec_t sweep_request_q;
  cport_vec_t sweep_joined_q;
  cport_vec_t sweep_last;  // the step issued now is the last of these ports
  cport_vec_t [NUM_STAGES-1:0] sweep_last_q;  // last steps in s1 to s4
  cport_vec_t sweep_done_q;
  logic [NUM_CPORTS-1:0][SWEEP_LEFT_W-1:0] sweep_left_q;
  logic sweep_wait_en;

  assign sweep_request = regs_arb_cfg.sweep & ~regs_arb_cfg.domain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_request_q <= '0;
    end else begin
      sweep_request_q <= sweep_request;
    end
  end

  always_comb begin
    sweep_pending = 1'b0;
    for (int unsigned port = 0; port < NUM_CPORTS; port++) begin
      sweep_pending = sweep_pending | (sweep_left_q[port] != '0);
      sweep_last[port] = sweep_go && sweep_left_q[port] == SWEEP_LEFT_W'(1);
    end
    sweep_pending = sweep_pending && init_done_q;
  end

  for (genvar port = 0; port < NUM_CPORTS; port++) begin : g_sweep_port
    logic join_now;
    logic left_en;

    assign join_now = sweep_request_q[port] && !sweep_joined_q[port];
    assign left_en = !sweep_request_q[port] || join_now
        || (sweep_go && sweep_left_q[port] != '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sweep_joined_q[port] <= 1'b0;
      end else begin
        sweep_joined_q[port] <= sweep_request_q[port];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sweep_left_q[port] <= '0;
      end else if (left_en) begin
        if (!sweep_request_q[port]) begin
          sweep_left_q[port] <= '0;
        end else if (join_now) begin
          sweep_left_q[port] <= SWEEP_LEFT_W'(NUM_SETS);
        end else begin
          sweep_left_q[port] <= sweep_left_q[port] - SWEEP_LEFT_W'(1);
        end
      end
    end

    // Done once the last step has written its set in s4
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        sweep_done_q[port] <= 1'b0;
      end else if (!sweep_request_q[port] || sweep_last_q[NUM_STAGES-1][port]) begin
        sweep_done_q[port] <= sweep_request_q[port];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_last_q <= '0;
    end else begin
      sweep_last_q <= {sweep_last_q[NUM_STAGES-2:0], sweep_last};
    end
  end

  assign arb_regs_sweep_done = sweep_done_q & sweep_request_q;

  // Set pointer and the window of sets ahead of it
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned k = 0; k < SWEEP_WINDOW; k++) begin
        sweep_window_q[k] <= set_t'(k);
      end
    end else if (sweep_go) begin
      for (int unsigned k = 0; k < SWEEP_WINDOW; k++) begin
        sweep_window_q[k] <= sweep_window_q[k] + set_t'(1);
      end
    end
  end

  // Slot share
  assign sweep_wait_en = sweep_go || (sweep_pending && (rerun_go || reg_go || port_alloc_go)
      && sweep_wait_q != REG_WAIT_MAX);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_wait_q <= '0;
    end else if (sweep_wait_en) begin
      sweep_wait_q <= sweep_go ? '0 : sweep_wait_q + REG_WAIT_W'(1);
    end
  end

endmodule
