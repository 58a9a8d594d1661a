// Assertions of the request arbiter.
module ihn_arb_chk
  import ihn_pkg::*;
#(
    localparam int unsigned FREE_W = $clog2(NUM_TRK + 1),
    localparam int unsigned PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic  [NUM_PORTS-1:0] xbar_arb_req_valid,
    input creq_t [NUM_PORTS-1:0] xbar_arb_req,
    input logic  [NUM_PORTS-1:0] arb_xbar_req_ready,

    input logic         sf_arb_init_done,
    input slc_dbg_req_t regs_arb_dbg_req,
    input logic         arb_regs_dbg_ack,
    input slc_dbg_req_t regs_arb_lost_clr_req,
    input logic         arb_regs_lost_clr_ack,

    input trk_vec_t trk_arb_free,
    input logic     arb_trk_alloc_valid,
    input trk_idx_t arb_trk_alloc_idx,
    input creq_t    arb_trk_alloc_req,

    input logic     trk_arb_rerun_valid,
    input trk_idx_t trk_arb_rerun_idx,
    input creq_t    trk_arb_rerun_req,
    input logic     arb_trk_rerun_ready,

    input logic      arb_trk_rsp_valid,
    input port_idx_t arb_trk_rsp_port,
    input crsp_t     arb_trk_rsp,
    input port_vec_t trk_arb_rsp_ready,

    input logic       arb_haz_alloc_valid,
    input trk_idx_t   arb_haz_alloc_idx,
    input line_addr_t arb_haz_alloc_line,

    input pipe_op_t arb_sf_op_s0,
    input pipe_op_t sf_op_s1,
    input pipe_op_t sf_op_s2,
    input pipe_op_t sf_op_s3,
    input pipe_op_t sf_op_s4,
    input pipe_op_t sf_op_s5,

    input logic      arb_regs_retry,
    input logic      arb_regs_resend_err,
    input port_idx_t arb_regs_resend_port,
    input txn_t      arb_regs_resend_txn,
    input op_e       arb_regs_resend_op,

    // Internal state
    input logic                                   init_done_q,
    input logic      [NUM_PORTS-1:0][NUM_QOS-1:0] credit_nz,
    input logic      [   FREE_W-1:0]              credit_total,
    input logic                                   use_event_q,
    input port_vec_t                              port_has_credit,
    input port_vec_t                              port_granted,
    input port_vec_t                              port_takes_trk,
    input port_vec_t                              port_needs_rsp,
    input port_vec_t                              port_eligible,
    input logic                                   credit_fire,
    input logic                                   sweep_go,
    input logic                                   sweep_pending,
    input logic                                   sweep_urgent,
    input logic                                   sweep_clear,
    input set_t      [          4:0]              sweep_window,
    input port_vec_t                              port_drop,
    input slc_cfg_t                               regs_arb_cfg,
    input logic      [  NUM_QOS-1:0]              credit_admit,
    input port_vec_t                              port_valid,
    input logic                                   alloc_free,
    input set_t                                   rerun_set,
    input logic                                   rerun_clear,
    input logic      [PORT_W-1:0]                 event_port_q,
    input qos_t                                   event_class_q,
    input logic      [          4:0]              stage_valid,
    input set_t      [          4:0]              stage_set
);

  int unsigned failures = 0;  // read by testbenches

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // RESET AGE
  logic [2:0] reset_age;

  ihn_reset_age u_reset_age (
      .clk  (clk),
      .rst_n(rst_n),
      .age  (reset_age)
  );

  // ---------------------------------------------------------------------------
  // INPUTS
  a_inputs_known :
  assert property (!$isunknown(
      {
        xbar_arb_req_valid,
        sf_arb_init_done,
        regs_arb_dbg_req.valid,
        regs_arb_lost_clr_req.valid,
        trk_arb_free,
        trk_arb_rerun_valid,
        trk_arb_rsp_ready
      }
  ))
  else begin
    failures++;
    $error;
  end

  // Port requests hold until taken. Only a dropped port's request may leave
  // untaken, withdrawn by the crossbar as the port's link is lost.
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    a_req_stable :
    assert property (xbar_arb_req_valid[port] && !arb_xbar_req_ready[port]
                     |=> xbar_arb_req_valid[port] ? $stable(
        xbar_arb_req[port]
    ) : port_drop[port])
    else begin
      failures++;
      $error;
    end
    a_req_known :
    assert property (xbar_arb_req_valid[port] |-> !$isunknown(xbar_arb_req[port]))
    else begin
      failures++;
      $error;
    end
  end

  // The set kept for the offered tracker since its allocation is the set of
  // the offered request, which the arbiter's rerun interlock relies on
  a_rerun_set_kept :
  assert property (trk_arb_rerun_valid |-> rerun_set == set_of(line_of(trk_arb_rerun_req.addr)))
  else begin
    failures++;
    $error;
  end

  a_rerun_stable :
  assert property (trk_arb_rerun_valid && !arb_trk_rerun_ready |=> trk_arb_rerun_valid && $stable(
      trk_arb_rerun_idx
  ) && $stable(
      trk_arb_rerun_req
  ))
  else begin
    failures++;
    $error;
  end
  a_dbg_stable :
  assert property (regs_arb_dbg_req.valid && !arb_regs_dbg_ack
                   |=> regs_arb_dbg_req.valid && $stable(
      regs_arb_dbg_req
  ))
  else begin
    failures++;
    $error;
  end
  a_clr_stable :
  assert property (regs_arb_lost_clr_req.valid && !arb_regs_lost_clr_ack
                   |=> regs_arb_lost_clr_req.valid && $stable(
      regs_arb_lost_clr_req
  ))
  else begin
    failures++;
    $error;
  end

  // A tracker leaves the free pool only when the arbiter allocates it
  for (genvar trk = 0; trk < NUM_TRK; trk++) begin : g_trk
    a_free_falls_on_alloc :
    assert property (reset_age >= 1 && $fell(
        trk_arb_free[trk]
    ) |-> $past(
        arb_trk_alloc_valid && arb_trk_alloc_idx == trk_idx_t'(trk)
    ))
    else begin
      failures++;
      $error;
    end
  end

  // ---------------------------------------------------------------------------
  // HANDSHAKES
  a_ready_with_valid :
  assert property ((arb_xbar_req_ready & ~xbar_arb_req_valid) == '0)
  else begin
    failures++;
    $error;
  end
  a_one_port :
  assert property ($onehot0(arb_xbar_req_ready))
  else begin
    failures++;
    $error;
  end
  a_rerun_with_valid :
  assert property (arb_trk_rerun_ready |-> trk_arb_rerun_valid)
  else begin
    failures++;
    $error;
  end
  a_dbg_ack_with_valid :
  assert property (arb_regs_dbg_ack |-> regs_arb_dbg_req.valid)
  else begin
    failures++;
    $error;
  end
  a_clr_ack_with_valid :
  assert property (arb_regs_lost_clr_ack |-> regs_arb_lost_clr_req.valid)
  else begin
    failures++;
    $error;
  end
  a_rsp_ready :
  assert property (arb_trk_rsp_valid |-> trk_arb_rsp_ready[arb_trk_rsp_port])
  else begin
    failures++;
    $error;
  end
  a_rsp_kind :
  assert property (arb_trk_rsp_valid |-> arb_trk_rsp.kind inside {RSPO_RETRY, RSPO_CREDIT})
  else begin
    failures++;
    $error;
  end
  a_retry_event :
  assert property (arb_regs_retry == (arb_trk_rsp_valid && arb_trk_rsp.kind == RSPO_RETRY))
  else begin
    failures++;
    $error;
  end
  a_retry_leaves :
  assert property (arb_trk_rsp_valid && arb_trk_rsp.kind == RSPO_RETRY
                   |-> arb_xbar_req_ready[arb_trk_rsp_port] && !arb_trk_alloc_valid)
  else begin
    failures++;
    $error;
  end

  a_idle_in_init :
  assert property (!init_done_q |-> arb_xbar_req_ready == '0 && !arb_trk_rerun_ready
                   && !arb_regs_dbg_ack && !arb_regs_lost_clr_ack && !arb_trk_rsp_valid
                   && !arb_sf_op_s0.valid)
  else begin
    failures++;
    $error;
  end

  // ---------------------------------------------------------------------------
  // PIPE OPS
  a_one_op :
  assert property ($onehot0(
      {arb_trk_alloc_valid, arb_trk_rerun_ready, arb_regs_dbg_ack, arb_regs_lost_clr_ack, sweep_go}
  ))
  else begin
    failures++;
    $error;
  end
  a_op_valid :
  assert property (arb_sf_op_s0.valid == (arb_trk_alloc_valid || arb_trk_rerun_ready
                   || arb_regs_dbg_ack || arb_regs_lost_clr_ack || sweep_go))
  else begin
    failures++;
    $error;
  end

  // The offered tracker's interlock, with s2 to s5 taken from its earlier s1
  // compares, is the interlock against every stage and the sweep's window
  a_rerun_clear :
  assert property (trk_arb_rerun_valid && init_done_q
                   |-> rerun_clear == !((sf_op_s1.valid && sf_op_s1.set == rerun_set)
                   || (sf_op_s2.valid && sf_op_s2.set == rerun_set)
                   || (sf_op_s3.valid && sf_op_s3.set == rerun_set)
                   || (sf_op_s4.valid && sf_op_s4.set == rerun_set)
                   || (sf_op_s5.valid && sf_op_s5.set == rerun_set)
                   || (sweep_pending && (rerun_set == sweep_window[0]
                   || rerun_set == sweep_window[1] || rerun_set == sweep_window[2]
                   || rerun_set == sweep_window[3] || rerun_set == sweep_window[4]))))
  else begin
    failures++;
    $error;
  end

  // The interlock's own copy of s1 to s5 is the filter's pipeline
  a_stage_copy :
  assert property (stage_valid == {sf_op_s5.valid, sf_op_s4.valid, sf_op_s3.valid,
                                   sf_op_s2.valid, sf_op_s1.valid}
                   && (!sf_op_s1.valid || stage_set[0] == sf_op_s1.set)
                   && (!sf_op_s2.valid || stage_set[1] == sf_op_s2.set)
                   && (!sf_op_s3.valid || stage_set[2] == sf_op_s3.set)
                   && (!sf_op_s4.valid || stage_set[3] == sf_op_s4.set)
                   && (!sf_op_s5.valid || stage_set[4] == sf_op_s5.set))
  else begin
    failures++;
    $error;
  end

  a_interlock :
  assert property (arb_sf_op_s0.valid |-> !(sf_op_s1.valid && sf_op_s1.set == arb_sf_op_s0.set)
                   && !(sf_op_s2.valid && sf_op_s2.set == arb_sf_op_s0.set)
                   && !(sf_op_s3.valid && sf_op_s3.set == arb_sf_op_s0.set)
                   && !(sf_op_s4.valid && sf_op_s4.set == arb_sf_op_s0.set)
                   && !(sf_op_s5.valid && sf_op_s5.set == arb_sf_op_s0.set))
  else begin
    failures++;
    $error;
  end

  a_alloc_free :
  assert property (arb_trk_alloc_valid |-> trk_arb_free[arb_trk_alloc_idx])
  else begin
    failures++;
    $error;
  end
  a_alloc_to_hazard :
  assert property (arb_haz_alloc_valid == arb_trk_alloc_valid)
  else begin
    failures++;
    $error;
  end
  a_alloc_line :
  assert property (arb_trk_alloc_valid |-> arb_haz_alloc_idx == arb_trk_alloc_idx
                   && arb_haz_alloc_line == line_of(
      arb_trk_alloc_req.addr
  ))
  else begin
    failures++;
    $error;
  end
  a_alloc_op :
  assert property (arb_trk_alloc_valid |-> arb_sf_op_s0.kind == PK_NEW
                   && arb_sf_op_s0.trk == arb_trk_alloc_idx && arb_sf_op_s0.req == arb_trk_alloc_req
                   && arb_sf_op_s0.set == set_of(
      line_of(arb_trk_alloc_req.addr)
  ) && arb_sf_op_s0.tag == tag_of(
      line_of(arb_trk_alloc_req.addr)
  ))
  else begin
    failures++;
    $error;
  end
  a_alloc_from_port :
  assert property (arb_trk_alloc_valid |-> $onehot(arb_xbar_req_ready))
  else begin
    failures++;
    $error;
  end
  a_rerun_op :
  assert property (arb_trk_rerun_ready |-> arb_sf_op_s0.kind == PK_RERUN
                   && arb_sf_op_s0.trk == trk_arb_rerun_idx && arb_sf_op_s0.req == trk_arb_rerun_req
                   && arb_sf_op_s0.set == set_of(
      line_of(trk_arb_rerun_req.addr)
  ))
  else begin
    failures++;
    $error;
  end
  a_dbg_op :
  assert property (arb_regs_dbg_ack |-> arb_sf_op_s0.kind == PK_DEBUG
                   && arb_sf_op_s0.set == regs_arb_dbg_req.set
                   && arb_sf_op_s0.way == regs_arb_dbg_req.way)
  else begin
    failures++;
    $error;
  end
  a_clr_op :
  assert property (arb_regs_lost_clr_ack |-> arb_sf_op_s0.kind == PK_CLEAR_LOST
                   && arb_sf_op_s0.set == regs_arb_lost_clr_req.set)
  else begin
    failures++;
    $error;
  end

  // ---------------------------------------------------------------------------
  // EXIT SWEEP
  a_sweep_op :
  assert property (sweep_go |-> arb_sf_op_s0.kind == PK_SWEEP
                   && arb_sf_op_s0.set == sweep_window[0] && sweep_pending)
  else begin
    failures++;
    $error;
  end

  // An overdue sweep step whose set is free takes the slot
  a_sweep_share :
  assert property (sweep_urgent && sweep_clear |-> sweep_go)
  else begin
    failures++;
    $error;
  end

  // Requests and reruns keep out of the sets just ahead of the sweep
  a_sweep_window :
  assert property ((arb_trk_alloc_valid || arb_trk_rerun_ready) && sweep_pending
                   |-> arb_sf_op_s0.set != sweep_window[0] && arb_sf_op_s0.set != sweep_window[1]
                   && arb_sf_op_s0.set != sweep_window[2] && arb_sf_op_s0.set != sweep_window[3]
                   && arb_sf_op_s0.set != sweep_window[4])
  else begin
    failures++;
    $error;
  end

  // Register operations keep out of the sweep's next two sets
  a_reg_sweep_window :
  assert property ((arb_regs_dbg_ack || arb_regs_lost_clr_ack) && sweep_pending
                   |-> arb_sf_op_s0.set != sweep_window[0] && arb_sf_op_s0.set != sweep_window[1])
  else begin
    failures++;
    $error;
  end

  // ---------------------------------------------------------------------------
  // RESERVATIONS
  // Grants and new requests are admitted from the free trackers alone, so every
  // reservation has a free tracker. A reservation used in the previous cycle
  // leaves the total one cycle late.
  int unsigned free_sum;

  always_comb begin
    free_sum = 0;
    for (int unsigned trk = 0; trk < NUM_TRK; trk++) begin
      free_sum = free_sum + int'(trk_arb_free[trk]);
    end
  end

  // Every reservation has a free tracker
  a_reserved_backed :
  assert property (free_sum + int'(use_event_q) >= int'(credit_total))
  else begin
    failures++;
    $error;
  end

  // A granted re-send finds a free tracker on arrival, so the slice input never
  // holds a request that waits for a tracker
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_granted_free
    a_granted_finds_tracker :
    assert property (port_valid[port] && xbar_arb_req[port].granted && port_has_credit[port]
                     |-> alloc_free)
    else begin
      failures++;
      $error;
    end
  end

  // A new request leaves a free tracker for every reservation
  a_plain_leaves_reserved :
  assert property (arb_trk_alloc_valid && !arb_trk_alloc_req.granted
                   |-> free_sum + int'(use_event_q) > int'(credit_total))
  else begin
    failures++;
    $error;
  end

  // A new request leaves its class floor free beyond every reservation, after
  // a credit grant of the same cycle, so the pool never overstates the free
  // trackers. The floors follow a reserve write two cycles late.
  int unsigned floor_of[NUM_QOS];
  logic        reserve_settled;
  trk_count_t  [NUM_QOS-1:0] reserve_q1;
  trk_count_t  [NUM_QOS-1:0] reserve_q2;
  logic        [        2:0] reserve_same_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_q1     <= '0;
      reserve_q2     <= '0;
      reserve_same_q <= '0;
    end else begin
      reserve_q1     <= regs_arb_cfg.reserve;
      reserve_q2     <= reserve_q1;
      reserve_same_q <= {reserve_same_q[1:0], regs_arb_cfg.reserve == reserve_q1};
    end
  end

  always_comb begin
    floor_of[NUM_QOS-1] = 0;
    for (int c = NUM_QOS - 2; c >= 0; c--) begin
      floor_of[c] = floor_of[c+1] + int'(regs_arb_cfg.reserve[c+1]);
    end
  end

  assign reserve_settled = (regs_arb_cfg.reserve == reserve_q1) && (reserve_q1 == reserve_q2)
      && (reserve_same_q[1:0] == 2'b11);

  a_plain_above_floor :
  assert property (arb_trk_alloc_valid && !arb_trk_alloc_req.granted && reserve_settled
                   |-> free_sum + int'(use_event_q) > int'(credit_total) + int'(credit_fire)
                   + floor_of[arb_trk_alloc_req.qos])
  else begin
    failures++;
    $error;
  end

  // A granted re-send with a reservation is never retried
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_granted
    a_granted_not_retried :
    assert property (arb_trk_rsp_valid && arb_trk_rsp.kind == RSPO_RETRY
                     && arb_trk_rsp_port == port_idx_t'(port) && xbar_arb_req[port].granted
                     |-> !port_has_credit[port])
    else begin
      failures++;
      $error;
    end
  end

  // A granted re-send answered RETRY is recorded in the next cycle, and
  // nothing else is
  creq_t retry_req;
  logic  retry_granted;
  port_vec_t give_back_drops;
  logic  give_back_dropped;

  assign give_back_dropped = |give_back_drops;

  assign retry_req = xbar_arb_req[arb_trk_rsp_port];
  assign retry_granted = arb_trk_rsp_valid && arb_trk_rsp.kind == RSPO_RETRY && retry_req.granted;

  a_resend_err :
  assert property (retry_granted |=> arb_regs_resend_err && arb_regs_resend_port == $past(
      arb_trk_rsp_port
  ) && arb_regs_resend_txn == $past(
      retry_req.txn
  ) && arb_regs_resend_op == $past(
      retry_req.op
  ))
  else begin
    failures++;
    $error;
  end
  a_resend_err_cause :
  assert property (arb_regs_resend_err
                   |-> reset_age >= 1 && $past(retry_granted || give_back_dropped))
  else begin
    failures++;
    $error;
  end

  // ---------------------------------------------------------------------------
  // GIVE-BACKS
  // A give-back takes no tracker, reaches no stage of the pipeline and gets no
  // answer. With a reservation held for its port and class it uses one up in
  // the next cycle's count, and without one it is dropped and recorded.
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_give_back
    logic taken;
    logic offered;

    assign taken = arb_xbar_req_ready[port] && xbar_arb_req[port].give_back;
    assign offered = port_valid[port] && xbar_arb_req[port].give_back;
    assign give_back_drops[port] = taken && !port_has_credit[port];

    // A give-back is a refused granted re-send, which its RESEND record needs
    a_give_back_granted :
    assert property (offered |-> xbar_arb_req[port].granted)
    else begin
      failures++;
      $error;
    end

    // Only a give-back with a reservation competes as a granted re-send. One
    // without competes as a new request of its class.
    a_give_back_path :
    assert property (offered |-> port_granted[port] == port_has_credit[port])
    else begin
      failures++;
      $error;
    end

    // Neither admission, the response path nor the interlock holds a give-back
    // back, and it is never given a tracker or a RETRY
    a_give_back_never_retried :
    assert property (offered |-> port_eligible[port] && !port_takes_trk[port]
                     && !port_needs_rsp[port])
    else begin
      failures++;
      $error;
    end

    a_give_back_silent :
    assert property (taken |-> !arb_trk_alloc_valid && !arb_haz_alloc_valid
                     && !(arb_sf_op_s0.valid && arb_sf_op_s0.kind == PK_NEW)
                     && !(arb_trk_rsp_valid && arb_trk_rsp.kind == RSPO_RETRY))
    else begin
      failures++;
      $error;
    end
    // The give-back's reservation flag and class, kept for the next cycle
    logic   taken_q;
    logic   had_credit_q;
    qos_t   class_q;

    always @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        taken_q <= 1'b0;
      end else begin
        taken_q <= taken;
      end
    end

    always @(posedge clk) begin
      had_credit_q <= port_has_credit[port];
      class_q      <= xbar_arb_req[port].qos;
    end

    a_give_back_recorded :
    assert property (taken_q |-> arb_regs_resend_err == !had_credit_q)
    else begin
      failures++;
      $error;
    end
    a_give_back_uses :
    assert property (taken_q |-> use_event_q == had_credit_q
                     && (!use_event_q || (int'(event_port_q) == port && event_class_q == class_q)))
    else begin
      failures++;
      $error;
    end
  end

  a_credit_rsp :
  assert property (credit_fire == (arb_trk_rsp_valid && arb_trk_rsp.kind == RSPO_CREDIT))
  else begin
    failures++;
    $error;
  end

  // ---------------------------------------------------------------------------
  // PROGRESS
  // A wait is counted only in the cycles in which the environment of the
  // arbiter's progress proof holds: no register operation or sweep pending,
  // every link up, every response path ready, no port with more than one
  // retried request or unused credit grant, no tracker rerun twice in one
  // allocation, and aging on. A granted re-send counts only while some
  // tracker is free, and a retried port and class only while its class admits
  // a credit grant. A new age limit starts every count again.
  //
  // A request is urgent after twice the age limit. It then waits at most for
  // one turn of each other urgent port, the interlock and a credit grant in
  // each, and for its own set to clear. Reruns still go first, as often as
  // they come, so each one after the request became urgent adds the
  // interlock to the bound. A retried port and class is overdue after twice
  // the age limit, and then waits for the overdue ports and classes older
  // than itself, one grant each.
  localparam int unsigned INTERLOCK = 6;  // cycles a taken op closes its set to the next
  localparam int unsigned WAIT_PER_PORT = INTERLOCK + 4;

  int unsigned urgent_wait;
  int unsigned wait_max;

  assign urgent_wait = (2 * int'(regs_arb_cfg.age_limit) > 255) ? 255
      : 2 * int'(regs_arb_cfg.age_limit);
  assign wait_max = urgent_wait + WAIT_PER_PORT * NUM_PORTS;

  logic [7:0] age_limit_q;
  logic age_changed;
  logic quiet;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      age_limit_q <= '0;
    end else begin
      age_limit_q <= regs_arb_cfg.age_limit;
    end
  end

  // Retried requests and unused credit grants of each port, from below
  port_vec_t   one_open;

  // Cycles each port's request has waited at the slice input, as the arbiter
  // counts them for promotion
  int unsigned port_wait_q[NUM_PORTS];

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_wait
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        port_wait_q[port] <= 0;
      end else if (!xbar_arb_req_valid[port] || arb_xbar_req_ready[port]) begin
        port_wait_q[port] <= 0;
      end else begin
        port_wait_q[port] <= port_wait_q[port] + 1;
      end
    end
  end

  // Trackers that have taken more than one rerun since their allocation
  trk_vec_t rerun_once_q;
  trk_vec_t rerun_again_q;

  for (genvar trk = 0; trk < NUM_TRK; trk++) begin : g_rerun_count
    logic alloc_here;
    logic rerun_here;

    assign alloc_here = arb_trk_alloc_valid && arb_trk_alloc_idx == trk_idx_t'(trk);
    assign rerun_here = arb_trk_rerun_ready && trk_arb_rerun_idx == trk_idx_t'(trk);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rerun_once_q[trk]  <= 1'b0;
        rerun_again_q[trk] <= 1'b0;
      end else if (alloc_here) begin
        rerun_once_q[trk]  <= 1'b0;
        rerun_again_q[trk] <= 1'b0;
      end else if (rerun_here) begin
        rerun_once_q[trk]  <= 1'b1;
        rerun_again_q[trk] <= rerun_once_q[trk];
      end
    end
  end

  assign age_changed = regs_arb_cfg.age_limit != age_limit_q;
  assign quiet = init_done_q && !sweep_pending && !regs_arb_dbg_req.valid
      && !regs_arb_lost_clr_req.valid && trk_arb_rsp_ready == '1 && port_drop == '0
      && one_open == '1 && rerun_again_q == '0 && regs_arb_cfg.age_limit != '0;

  // ---------------------------------------------------------------------------
  // ANSWERS AS THE PORTS SEE THEM
  // Retried requests and unused credit grants of each port and class, counted
  // from the responses. A dropped port forgets both.
  logic rsp_retry;
  logic rsp_credit;

  assign rsp_retry  = arb_trk_rsp_valid && arb_trk_rsp.kind == RSPO_RETRY;
  assign rsp_credit = arb_trk_rsp_valid && arb_trk_rsp.kind == RSPO_CREDIT;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_answer
    int unsigned retried_q[NUM_QOS];
    int unsigned credits_q[NUM_QOS];
    logic used;

    assign used = arb_xbar_req_ready[port] && xbar_arb_req[port].granted
        && credits_q[xbar_arb_req[port].qos] != 0;

    always_comb begin
      int unsigned open_sum;
      open_sum = 0;
      for (int unsigned c = 0; c < NUM_QOS; c++) begin
        open_sum = open_sum + retried_q[c] + credits_q[c];
      end
      one_open[port] = open_sum <= 1;
    end

    for (genvar c = 0; c < NUM_QOS; c++) begin : g_class
      logic retry_here;
      logic credit_here;

      assign retry_here = rsp_retry && arb_trk_rsp_port == port_idx_t'(port)
          && arb_trk_rsp.qos == qos_t'(c);
      assign credit_here = rsp_credit && arb_trk_rsp_port == port_idx_t'(port)
          && arb_trk_rsp.qos == qos_t'(c);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          retried_q[c] <= 0;
          credits_q[c] <= 0;
        end else if (port_drop[port]) begin
          retried_q[c] <= 0;
          credits_q[c] <= 0;
        end else begin
          retried_q[c] <= retried_q[c] + int'(retry_here) - int'(credit_here);
          credits_q[c] <= credits_q[c] + int'(credit_here)
              - int'(used && xbar_arb_req[port].qos == qos_t'(c));
        end
      end

      // A credit grant answers a retried request of its port and class
      a_credit_answers :
      assert property (credit_here |-> retried_q[c] != 0)
      else begin
        failures++;
        $error;
      end
    end

    // Waits counted in quiet cycles, see PROGRESS below
    int unsigned admit_wait_q;
    int unsigned credit_wait_q[NUM_QOS];
    logic admit_counts;

    assign admit_counts = quiet && xbar_arb_req_valid[port] && !arb_xbar_req_ready[port]
        && !(xbar_arb_req[port].granted && trk_arb_free == '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        admit_wait_q <= 0;
      end else if (!xbar_arb_req_valid[port] || arb_xbar_req_ready[port] || age_changed) begin
        admit_wait_q <= 0;
      end else if (admit_counts) begin
        admit_wait_q <= admit_wait_q + 1;
      end
    end

    // Reruns that pass the urgent request
    int unsigned extra_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        extra_q <= 0;
      end else if (!xbar_arb_req_valid[port] || arb_xbar_req_ready[port] || age_changed) begin
        extra_q <= 0;
      end else if (admit_counts && port_wait_q[port] >= urgent_wait && arb_trk_rerun_ready) begin
        extra_q <= extra_q + INTERLOCK;
      end
    end

    // Every request is taken within the bound
    a_admit_in_time :
    assert property (admit_wait_q <= wait_max + extra_q)
    else begin
      failures++;
      $error;
    end

    for (genvar c = 0; c < NUM_QOS; c++) begin : g_credit_wait
      logic credit_here;

      assign credit_here = rsp_credit && arb_trk_rsp_port == port_idx_t'(port)
          && arb_trk_rsp.qos == qos_t'(c);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          credit_wait_q[c] <= 0;
        end else if (retried_q[c] == 0 || credit_here || port_drop[port] || age_changed) begin
          credit_wait_q[c] <= 0;
        end else if (quiet && credit_admit[c]) begin
          credit_wait_q[c] <= credit_wait_q[c] + 1;
        end
      end

      // Every retried type gets a credit grant within the bound
      a_credit_in_time :
      assert property (credit_wait_q[c] <= wait_max)
      else begin
        failures++;
        $error;
      end
    end

    // A request taken from the input gets a tracker or a RETRY in that cycle,
    // unless it is a give-back
    a_taken_answered :
    assert property (arb_xbar_req_ready[port] && !xbar_arb_req[port].give_back
                     |-> arb_trk_alloc_valid || (rsp_retry && arb_trk_rsp_port == port_idx_t'(port)))
    else begin
      failures++;
      $error;
    end

    // A re-send that uses a credit grant gets its tracker
    a_granted_taken :
    assert property (used && !xbar_arb_req[port].give_back |-> arb_trk_alloc_valid)
    else begin
      failures++;
      $error;
    end
  end

endmodule

bind ihn_arb ihn_arb_chk u_chk (.*);
