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
    input  pipe_op_t sf_op_s5,

    output logic       arb_regs_retry,
    output logic       arb_regs_resend_err,   // a granted re-send with no credit grant retried
    output port_idx_t  arb_regs_resend_port,
    output txn_t       arb_regs_resend_txn,
    output op_e        arb_regs_resend_op,
    output cport_vec_t arb_regs_sweep_done
);

  localparam int unsigned NUM_STAGES = 5;  // s1 to s5 behind the interlock
  localparam int unsigned PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;
  localparam int unsigned CLASS_W = QOS_W;
  localparam int unsigned RETRY_W = TXN_W + 1;  // retried requests of one port and class
  localparam int unsigned CREDIT_W = TRK_IDX_W + 1;  // reservations of one port and class
  localparam int unsigned FREE_W = $clog2(NUM_TRK + 1);
  localparam int unsigned WAIT_W = 8;  // same width as the age limit
  localparam int unsigned REG_WAIT_W = 2;
  localparam logic [REG_WAIT_W-1:0] REG_WAIT_MAX = '1;  // port or rerun grants a register op waits
  localparam int unsigned SWEEP_WINDOW = NUM_STAGES;  // sets ahead of the sweep closed to other ops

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
  // A caching port whose link falls is dropped until its link is up again and
  // its reservations have gone back to the pool. Its retried requests are
  // forgotten and its requests are not taken. Reservations go back one port per
  // cycle and a link can be down for only three cycles, so requests of a new
  // link may wait at the input for the port's turn.
  cport_vec_t link_up_q;
  cport_vec_t link_lost_q;
  cport_vec_t link_lost;
  port_vec_t  port_drop;
  port_vec_t  cancel_left;
  cport_vec_t cancel_wait;

  assign link_lost = link_lost_q | (link_up_q & ~regs_arb_cfg.link_up);
  assign cancel_wait = cancel_left[NUM_CPORTS-1:0];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_up_q   <= '0;
      link_lost_q <= '0;
    end else begin
      link_up_q   <= regs_arb_cfg.link_up;
      link_lost_q <= link_lost & (~regs_arb_cfg.link_up | cancel_wait);
    end
  end

  assign port_drop = port_vec_t'(link_lost);

  // ---------------------------------------------------------------------------
  // INTERLOCK
  // The filter's pipeline moves every cycle and passes each op's valid bit and
  // set on unchanged, so s1 to s5 hold the s0 ops of the five cycles before.
  // The interlock keeps its own copy of them, shifted from the op it sends,
  // and reads none of the filter's stages: its compares then start from flops
  // of this unit, not from the filter's.
  logic [NUM_STAGES-1:0] stage_valid;  // bit k: s(k+1)
  set_t [NUM_STAGES-1:0] stage_set;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid <= '0;
    end else begin
      stage_valid <= {stage_valid[NUM_STAGES-2:0], arb_sf_op_s0.valid};
    end
  end

  always_ff @(posedge clk) begin
    stage_set <= {stage_set[NUM_STAGES-2:0], arb_sf_op_s0.set};
  end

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
  logic                    sweep_pending;
  set_t [SWEEP_WINDOW-1:0] sweep_window;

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
          && !set_ahead_of_sweep(port_set[port], sweep_pending, sweep_window);
    end
  end

  // Reruns and register operations
  set_t rerun_set;
  tag_t rerun_tag;
  logic rerun_clear;
  logic dbg_clear;
  logic clr_clear;

  // The offered rerun comes late in the cycle from the tracker unit. Its set
  // is the set of its tracker's request at allocation, so the set and the
  // interlock of every tracker are taken from registers here and the offered
  // index only selects them.
  trk_slot_t            rerun_slot;
  set_t [NUM_TRK-1:0]   trk_set_q;  // set of each tracker's request
  logic [NUM_TRK-1:0]   trk_clear;
  logic [NUM_TRK-1:0]   trk_in_s1;
  logic [NUM_TRK-1:0]   trk_alloc_here;
  logic [NUM_TRK-1:0][NUM_STAGES-2:0] trk_seen_q;  // bit k: the set is in s(k+2)

  // The pipeline moves every cycle, so s2 to s5 hold the ops that were in s1
  // in the four cycles before, and each tracker keeps its s1 compares of those
  // cycles. Only s1 and the sweep's window are compared in the cycle of the
  // offer. An allocated tracker reads busy in all four until its own op has
  // passed them, which blocks it in those cycles anyway.
  always_comb begin
    for (int unsigned trk = 0; trk < NUM_TRK; trk++) begin
      trk_in_s1[trk] = stage_valid[0] && (stage_set[0] == trk_set_q[trk]);
      trk_clear[trk] = !trk_in_s1[trk] && (trk_seen_q[trk] == '0)
          && !set_ahead_of_sweep(trk_set_q[trk], sweep_pending, sweep_window);
    end
  end

  for (genvar trk = 0; trk < NUM_TRK; trk++) begin : g_trk_seen
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        trk_seen_q[trk] <= '0;
      end else if (trk_alloc_here[trk]) begin
        trk_seen_q[trk] <= '1;
      end else begin
        trk_seen_q[trk] <= {trk_seen_q[trk][NUM_STAGES-3:0], trk_in_s1[trk]};
      end
    end
  end

  assign rerun_slot  = trk_slot(trk_arb_rerun_idx);
  assign rerun_set   = trk_set_q[rerun_slot];
  assign rerun_tag   = tag_of(line_of(trk_arb_rerun_req.addr));
  assign rerun_clear = trk_clear[rerun_slot];
  assign dbg_clear   = !set_in_flight(regs_arb_dbg_req.set, stage_valid, stage_set);
  assign clr_clear   = !set_in_flight(regs_arb_lost_clr_req.set, stage_valid, stage_set);

  // ---------------------------------------------------------------------------
  // TRACKER POOL
  trk_slot_t alloc_pick;
  logic alloc_free;
  class_vec_t class_admit;
  class_vec_t class_admit_past_credit;
  class_vec_t credit_admit;
  class_vec_t class_aged;
  logic aged_waiting;
  logic [NUM_PORTS-1:0][NUM_QOS-1:0] credit_nz;  // reservations held
  logic [FREE_W-1:0] credit_total;  // trackers reserved for credit grants, or just used
  logic credit_fire;
  class_t credit_class;
  logic [PORT_W-1:0] credit_port;
  logic granted_alloc_go;
  logic give_back_use;
  logic credit_use;  // a reservation is used up
  logic retry_event_q;  // port grants of the previous cycle
  logic use_event_q;
  logic [PORT_W-1:0] event_port_q;
  class_t event_class_q;
  logic [WAIT_W-1:0] event_wait_q;
  logic port_alloc_go;
  port_vec_t port_win_onehot;

  ihn_arb_pool u_pool (
      .clk                    (clk),
      .rst_n                  (rst_n),
      .trk_free               (trk_arb_free),
      .credit_total           (credit_total),
      .reserve                (regs_arb_cfg.reserve),
      .class_aged             (class_aged),
      .alloc_valid            (port_alloc_go),
      .granted_valid          (granted_alloc_go),
      .alloc_idx              (alloc_pick),
      .credit_fire            (credit_fire),
      .alloc_pick             (alloc_pick),
      .alloc_free             (alloc_free),
      .class_admit            (class_admit),
      .class_admit_past_credit(class_admit_past_credit),
      .credit_admit           (credit_admit)
  );

  // ---------------------------------------------------------------------------
  // PORT ADMISSION
  // Eligibility ignores this cycle's credit grant to keep it off the grant path.
  // A granted re-send with a reservation always finds a free tracker, because
  // grants and new requests are admitted from the same pool. Without a
  // reservation it is a protocol error and is retried like an ordinary request.
  // While an aged port and class waits for a grant, new requests below the top
  // class are retried, so that the trackers that free go to the aged one.
  //
  // A give-back only returns a reservation. It takes no tracker, no response
  // and no interlock, so its flag joins the response leg of eligibility and
  // stays off the interlock compare. Only a give-back whose port and class
  // hold a reservation takes the granted path. One without competes as a new
  // request of its class, so that a stream of them cannot hold the port slot
  // from the other ports.
  //
  // A credit grant takes the response path, and its reservation may leave a new
  // request's class below its floor. A winner that needs either is blocked for
  // a cycle and keeps its round-robin turn.
  port_vec_t port_has_credit;
  port_vec_t port_resend;  // granted flag of the request
  port_vec_t port_give_back;
  port_vec_t port_returns;  // give-back with a reservation to use up
  port_vec_t port_takes_trk;
  port_vec_t port_needs_rsp;  // answered with RETRY
  port_vec_t port_eligible;
  port_vec_t port_granted;
  port_vec_t port_blocked;  // waits for this cycle's credit grant

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      port_has_credit[port] = credit_nz[port][port_class[port]];
      port_resend[port] = xbar_arb_req[port].granted;
      port_give_back[port] = xbar_arb_req[port].give_back;
      port_returns[port] = port_give_back[port] && port_has_credit[port];
      port_granted[port] = port_resend[port] && port_has_credit[port];
      port_takes_trk[port] = !port_give_back[port] && (port_resend[port]
          ? port_has_credit[port]
          : class_admit[port_class[port]]
          && (!aged_waiting || port_class[port] == CLASS_W'(NUM_QOS - 1)));
      port_needs_rsp[port] = !port_takes_trk[port] && !port_give_back[port];
      port_eligible[port] = port_valid[port] && (port_takes_trk[port]
          ? port_clear[port] && (!port_resend[port] || alloc_free)
          : trk_arb_rsp_ready[port] || port_give_back[port]);
      port_blocked[port] = credit_fire && (port_needs_rsp[port] || (!port_resend[port]
          && !class_admit_past_credit[port_class[port]]));
    end
  end

  // ---------------------------------------------------------------------------
  // PORT ARBITRATION
  logic port_win_valid;
  class_t port_win_class;
  logic [PORT_W-1:0] port_win;
  logic [WAIT_W-1:0] port_win_wait;
  logic port_go;

  ihn_arb_port #(
      .WAIT_W(WAIT_W)
  ) u_port (
      .clk        (clk),
      .rst_n      (rst_n),
      .age_limit  (regs_arb_cfg.age_limit),
      .req_valid  (xbar_arb_req_valid),
      .req_ready  (arb_xbar_req_ready),
      .valid      (port_valid),
      .eligible   (port_eligible),
      .granted    (port_granted),
      .req_class  (port_class),
      .go         (port_go),
      .win_valid  (port_win_valid),
      .win_class  (port_win_class),
      .win        (port_win),
      .win_onehot (port_win_onehot),
      .win_wait   (port_win_wait)
  );

  // ---------------------------------------------------------------------------
  // SLOT SELECTION
  // Reruns come first, then the register operations, then the ports, and the
  // sweep takes the slots that are left. A register operation or sweep step that
  // has watched REG_WAIT_MAX grants go by stops every other op until it issues,
  // which may take until its set leaves the pipeline. A sweep step and a register
  // operation that are both overdue issue in that order. A register operation
  // waits while its set is one of the sweep's next two, so that it never holds
  // a sweep step back more than four cycles, and the sweep may take a slot that
  // an overdue register operation cannot use.
  logic [REG_WAIT_W-1:0] dbg_wait_q;
  logic [REG_WAIT_W-1:0] clr_wait_q;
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
  logic sweep_fill;  // a sweep step in a slot that no port takes
  logic reg_free;  // a register operation goes unless a rerun does
  logic port_free;  // the ports have the slot unless a rerun takes it
  port_vec_t port_free_take;  // one-hot
  logic port_free_alloc;
  port_vec_t port_take;
  logic port_retry_go;
  logic resend_err;
  creq_t port_win_req;

  assign dbg_pending = init_done_q && regs_arb_dbg_req.valid;
  assign clr_pending = init_done_q && regs_arb_lost_clr_req.valid;
  assign dbg_urgent  = dbg_pending && dbg_wait_q == REG_WAIT_MAX;
  assign clr_urgent  = clr_pending && clr_wait_q == REG_WAIT_MAX;
  assign reg_urgent  = dbg_urgent || clr_urgent;
  assign dbg_ready   = dbg_pending && dbg_clear && !(sweep_pending
      && (regs_arb_dbg_req.set == sweep_window[0] || regs_arb_dbg_req.set == sweep_window[1]));
  assign clr_ready   = clr_pending && clr_clear && !(sweep_pending
      && (regs_arb_lost_clr_req.set == sweep_window[0]
          || regs_arb_lost_clr_req.set == sweep_window[1]));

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

  assign sweep_clear = !set_in_flight(sweep_window[0], stage_valid, stage_set);
  assign sweep_ready = sweep_pending && sweep_clear;
  assign sweep_first = sweep_urgent && sweep_ready;

  assign rerun_go = init_done_q && trk_arb_rerun_valid && rerun_clear && !reg_urgent
      && !sweep_urgent;
  assign reg_free = (dbg_ready || clr_ready) && !sweep_first;
  assign reg_go = reg_free && !rerun_go;
  assign dbg_go = reg_go && !pick_clr;
  assign clr_go = reg_go && pick_clr;
  assign port_free = !reg_urgent && !sweep_urgent && !reg_free;
  assign sweep_fill = sweep_ready && !sweep_urgent && !rerun_go && !reg_free;
  assign sweep_go = sweep_first || (sweep_fill && !port_alloc_go);

  // The winner's own terms are selected by its one-hot flag, each worked out
  // for every port beforehand. The rerun, which is offered late, comes in last.
  assign port_free_take = (port_free && port_win_valid) ? port_win_onehot & ~port_blocked : '0;
  assign port_free_alloc = (port_free_take & port_takes_trk) != '0;
  assign port_take = rerun_go ? '0 : port_free_take;
  assign port_go = port_take != '0;
  assign port_alloc_go = port_free_alloc && !rerun_go;
  assign port_retry_go = (port_take & port_needs_rsp) != '0;
  assign granted_alloc_go = (port_take & port_takes_trk & port_resend) != '0;

  // A give-back without a reservation is dropped here
  assign give_back_use = (port_take & port_returns) != '0;
  assign credit_use = granted_alloc_go || give_back_use;
  assign resend_err = (port_take & port_resend
      & (port_needs_rsp | (port_give_back & ~port_returns))) != '0;

  always_comb begin
    port_win_req = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      port_win_req = port_win_req | (port_win_onehot[port] ? xbar_arb_req[port] : '0);
    end
  end

  // ---------------------------------------------------------------------------
  // CREDIT GRANTS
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
      .aged_waiting(aged_waiting),
      .class_admit (credit_admit),
      .rsp_ready   (trk_arb_rsp_ready),
      .port_drop   (port_drop),
      .cancel_left (cancel_left),
      .credit_fire (credit_fire),
      .credit_port (credit_port),
      .credit_class(credit_class),
      .last_retry  (retry_event_q),
      .last_port   (event_port_q),
      .last_class  (event_class_q),
      .last_wait   (event_wait_q),
      .last_use    (use_event_q),
      .use_valid   (credit_use),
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
    sweep_op.set = sweep_window[0];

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

  // The four go signals are exclusive. The late selects come last: the port
  // grant between its own op and that of the register operation or sweep
  // step, then the rerun.
  pipe_op_t free_op;
  pipe_op_t slot_op;

  always_comb begin
    if (reg_free) begin
      free_op = reg_op;
    end else begin
      free_op = sweep_op;
      free_op.valid = sweep_first || (sweep_ready && !sweep_urgent);
    end
  end

  assign slot_op = port_free_alloc ? port_op : free_op;
  assign arb_sf_op_s0 = rerun_go ? rerun_op : slot_op;

  assign arb_xbar_req_ready = port_take;
  assign arb_trk_rerun_ready = rerun_go;
  assign arb_regs_dbg_ack = dbg_go;
  assign arb_regs_lost_clr_ack = clr_go;

  for (genvar trk = 0; trk < NUM_TRK; trk++) begin : g_trk_set
    assign trk_alloc_here[trk] = port_alloc_go && (alloc_pick == trk_slot_t'(trk));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        trk_set_q[trk] <= '0;
      end else if (trk_alloc_here[trk]) begin
        trk_set_q[trk] <= port_op.set;
      end
    end
  end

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

  // Fields the arbiter has no use for. The filter's stages are read only by
  // the bound checks, which compare the interlock's copy with them.
  logic unused_fields;

  assign unused_fields = ^{
    sf_op_s1,
    sf_op_s2,
    sf_op_s3,
    sf_op_s4,
    sf_op_s5,
    regs_arb_cfg.policy,
    regs_arb_lost_clr_req.way,
    cancel_left[NUM_PORTS-1:NUM_CPORTS]
  };

  // ---------------------------------------------------------------------------
  // PORT EVENTS
  // Port grant of the previous cycle
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retry_event_q <= 1'b0;
      use_event_q   <= 1'b0;
    end else begin
      retry_event_q <= port_retry_go;
      use_event_q   <= credit_use;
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
      event_wait_q  <= port_win_wait;
    end
  end

  // RESEND ERROR
  // A winner retried with granted set, or a give-back dropped, holds no credit
  // grant for its port and class
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_regs_resend_err <= 1'b0;
    end else begin
      arb_regs_resend_err <= resend_err;
    end
  end

  always_ff @(posedge clk) begin
    if (resend_err) begin
      arb_regs_resend_port <= port_idx_t'(port_win);
      arb_regs_resend_txn  <= port_win_req.txn;
      arb_regs_resend_op   <= port_win_req.op;
    end
  end

  // REGISTER OPERATION WAITS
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
  ihn_arb_sweep #(
      .NUM_STAGES(NUM_STAGES),
      .WINDOW    (SWEEP_WINDOW),
      .WAIT_W    (REG_WAIT_W)
  ) u_sweep (
      .clk       (clk),
      .rst_n     (rst_n),
      .enable    (init_done_q),
      .cfg_sweep (regs_arb_cfg.sweep),
      .cfg_domain(regs_arb_cfg.domain),
      .go        (sweep_go),
      .other_go  (rerun_go || reg_go || port_alloc_go),
      .pending   (sweep_pending),
      .urgent    (sweep_urgent),
      .window    (sweep_window),
      .sweep_done(arb_regs_sweep_done)
  );

endmodule
