// Proof harness of the request arbiter: every request answered and every retried type granted within a bound.
module ihn_arb_formal
  import ihn_pkg::*;
#(
    parameter int unsigned HOLD_MAX = 3,  // cycles a tracker stays allocated at most
    parameter int unsigned OUT_MAX = 1,  // retried and granted requests a port keeps open
    parameter logic [NUM_QOS-1:0] CLASSES = 4'b1001  // classes the ports use
) (
    input logic clk,
    input logic rst_n,

    input logic  [NUM_PORTS-1:0] xbar_arb_req_valid,
    input creq_t [NUM_PORTS-1:0] xbar_arb_req,

    input trk_count_t [NUM_QOS-1:0] cfg_reserve,
    input logic       [        7:0] cfg_age_limit,

    input trk_vec_t trk_release,

    input logic     trk_arb_rerun_valid,
    input trk_idx_t trk_arb_rerun_idx,
    input creq_t    trk_arb_rerun_req
);

  // BOUNDS
  // A request that has waited twice the age limit is urgent and goes ahead of
  // every other port request. It then loses at most one turn of the other
  // urgent port, the interlock behind the last op of its set and the reruns,
  // which the hold bound keeps short. A retried type that has aged twice the
  // age limit goes ahead of the top class, and its credit wait counts
  // admitted cycles only, which never exceed its age. It then loses the count
  // and age latency and one grant to the other port. We allow 4 cycles per
  // port past twice the age limit for both waits. The age limit stays above
  // the other port's interlock, so that promotion alone serves most waits.
  localparam int unsigned INTERLOCK = 6;  // cycles a taken op closes its set to the next
  localparam int unsigned AGE_LIMIT = INTERLOCK * (NUM_PORTS - 1) + 1;
  localparam int unsigned ADMIT_SLACK = 4 * NUM_PORTS;
  localparam int unsigned CREDIT_SLACK = 4 * NUM_PORTS;

  localparam int unsigned CNT_W = 4;
  localparam int unsigned WAIT_W = 8;

  typedef logic [CNT_W-1:0] cnt_t;
  typedef logic [WAIT_W-1:0] wait_t;

  logic [NUM_PORTS-1:0] arb_xbar_req_ready;
  slc_cfg_t regs_arb_cfg;
  trk_vec_t trk_arb_free;
  logic arb_trk_alloc_valid;
  trk_idx_t arb_trk_alloc_idx;
  creq_t arb_trk_alloc_req;
  logic arb_trk_rerun_ready;
  logic arb_trk_rsp_valid;
  port_idx_t arb_trk_rsp_port;
  crsp_t arb_trk_rsp;
  logic arb_haz_alloc_valid;
  trk_idx_t arb_haz_alloc_idx;
  line_addr_t arb_haz_alloc_line;
  pipe_op_t arb_sf_op_s0;
  pipe_op_t sf_op_s1;
  pipe_op_t sf_op_s2;
  pipe_op_t sf_op_s3;
  pipe_op_t sf_op_s4;
  pipe_op_t sf_op_s5;
  logic arb_regs_retry;
  cport_vec_t arb_regs_sweep_done;
  logic arb_regs_dbg_ack;
  logic arb_regs_lost_clr_ack;

  always_comb begin
    regs_arb_cfg = '0;
    regs_arb_cfg.domain = '1;
    regs_arb_cfg.link_up = '1;
    regs_arb_cfg.reserve = cfg_reserve;
    regs_arb_cfg.age_limit = cfg_age_limit;
  end

  ihn_arb u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .xbar_arb_req_valid   (xbar_arb_req_valid),
      .xbar_arb_req         (xbar_arb_req),
      .arb_xbar_req_ready   (arb_xbar_req_ready),
      .regs_arb_cfg         (regs_arb_cfg),
      .sf_arb_init_done     (1'b1),
      .regs_arb_dbg_req     ('0),
      .arb_regs_dbg_ack     (arb_regs_dbg_ack),
      .regs_arb_lost_clr_req('0),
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
      .trk_arb_rsp_ready    ('1),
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
      .arb_regs_sweep_done  (arb_regs_sweep_done)
  );

  // RESET IN THE FIRST CYCLE
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // CONFIGURATION
  // The reservations keep to the register's limit and hold for the whole
  // proof. The age limit is fixed at AGE_LIMIT.
  trk_count_t  [NUM_QOS-1:0] reserve_q;
  logic        [        7:0] age_limit_q;
  int unsigned               reserve_sum;

  always_ff @(posedge clk) begin
    reserve_q   <= cfg_reserve;
    age_limit_q <= cfg_age_limit;
  end

  always_comb begin
    reserve_sum = 0;
    for (int unsigned c = 0; c < NUM_QOS; c++) begin
      reserve_sum = reserve_sum + int'(cfg_reserve[c]);
    end
  end

  always_comb begin
    assume (reserve_sum <= NUM_TRK / 2);
    assume (int'(cfg_age_limit) == AGE_LIMIT);
    if (started_q) begin
      assume ((cfg_reserve == reserve_q) && (cfg_age_limit == age_limit_q));
    end
  end

  // PIPELINE
  // Only the valid bit and the set of each stage reach the interlock
  pipe_op_t stage_d;

  always_comb begin
    stage_d = '0;
    stage_d.valid = arb_sf_op_s0.valid;
    stage_d.set = arb_sf_op_s0.set;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sf_op_s1 <= '0;
      sf_op_s2 <= '0;
      sf_op_s3 <= '0;
      sf_op_s4 <= '0;
      sf_op_s5 <= '0;
    end else begin
      sf_op_s1 <= stage_d;
      sf_op_s2 <= sf_op_s1;
      sf_op_s3 <= sf_op_s2;
      sf_op_s4 <= sf_op_s3;
      sf_op_s5 <= sf_op_s4;
    end
  end

  // TRACKERS
  // A tracker is busy from its allocation until the environment releases it,
  // within HOLD_MAX cycles.
  trk_vec_t busy_q;
  trk_vec_t rerun_done_q;  // the one rerun of this allocation has been taken
  set_t [NUM_TRK-1:0] trk_set_q;  // set of the request that holds the tracker
  cnt_t [NUM_TRK-1:0] hold_q;
  trk_slot_t alloc_slot;
  trk_slot_t rerun_slot;

  assign trk_arb_free = ~busy_q;
  assign alloc_slot   = trk_slot(arb_trk_alloc_idx);
  assign rerun_slot   = trk_slot(trk_arb_rerun_idx);

  for (genvar trk = 0; trk < NUM_TRK; trk++) begin : g_trk
    logic alloc_here;
    logic rerun_here;

    assign alloc_here = arb_trk_alloc_valid && (alloc_slot == trk_slot_t'(trk));
    assign rerun_here = arb_trk_rerun_ready && (rerun_slot == trk_slot_t'(trk));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        busy_q[trk]       <= 1'b0;
        rerun_done_q[trk] <= 1'b0;
        trk_set_q[trk]    <= '0;
        hold_q[trk]       <= '0;
      end else begin
        if (alloc_here) begin
          trk_set_q[trk]    <= set_of(line_of(arb_trk_alloc_req.addr));
          busy_q[trk]       <= 1'b1;
          rerun_done_q[trk] <= 1'b0;
          hold_q[trk]       <= '0;
        end else begin
          if (trk_release[trk]) begin
            busy_q[trk] <= 1'b0;
          end
          if (rerun_here) begin
            rerun_done_q[trk] <= 1'b1;
          end
          if (busy_q[trk] && (hold_q[trk] != '1)) begin
            hold_q[trk] <= hold_q[trk] + cnt_t'(1);
          end
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        assume (!trk_release[trk] || busy_q[trk]);
        assume (!busy_q[trk] || trk_release[trk] || (int'(hold_q[trk]) < HOLD_MAX));
        assume (!trk_release[trk] || !trk_arb_rerun_valid || (rerun_slot != trk_slot_t'(trk)));
      end
    end
  end

  // RERUNS
  // A busy tracker offers at most one rerun per allocation, held until taken
  logic     rerun_wait_q;
  trk_idx_t rerun_idx_q;
  set_t     rerun_set_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rerun_wait_q <= 1'b0;
      rerun_idx_q  <= '0;
      rerun_set_q  <= '0;
    end else begin
      rerun_wait_q <= trk_arb_rerun_valid && !arb_trk_rerun_ready;
      rerun_idx_q  <= trk_arb_rerun_idx;
      rerun_set_q  <= set_of(line_of(trk_arb_rerun_req.addr));
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (int'(trk_arb_rerun_idx) < NUM_TRK);
      assume (!trk_arb_rerun_valid || (busy_q[rerun_slot] && !rerun_done_q[rerun_slot] && (set_of(
          line_of(trk_arb_rerun_req.addr)
      ) == trk_set_q[rerun_slot])));
      if (rerun_wait_q) begin
        assume (trk_arb_rerun_valid && (trk_arb_rerun_idx == rerun_idx_q) &&
                (set_of(line_of(trk_arb_rerun_req.addr)) == rerun_set_q));
      end
    end
  end

  // PORTS
  // A port holds its request until it is taken. It keeps at most OUT_MAX
  // retried and granted requests open, and while it holds a credit grant its
  // next request is a granted re-send of a type it holds, or the give-back of
  // one that its adapter refused. A give-back with no credit grant held may
  // come at any time.
  logic [NUM_PORTS-1:0] hold_req_q;
  creq_t [NUM_PORTS-1:0] req_q;
  cnt_t [NUM_PORTS-1:0][NUM_QOS-1:0] retried_q;  // RETRY answers without a CREDIT yet
  cnt_t [NUM_PORTS-1:0][NUM_QOS-1:0] credits_q;  // CREDIT answers not yet used
  wait_t [NUM_PORTS-1:0] wait_q;
  wait_t [NUM_PORTS-1:0][NUM_QOS-1:0] credit_wait_q;

  logic rsp_retry;
  logic rsp_credit;

  assign rsp_retry  = arb_trk_rsp_valid && (arb_trk_rsp.kind == RSPO_RETRY);
  assign rsp_credit = arb_trk_rsp_valid && (arb_trk_rsp.kind == RSPO_CREDIT);

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    int unsigned open_sum;
    logic holds_credit;
    logic used_here;

    always_comb begin
      open_sum = 0;
      holds_credit = 1'b0;
      for (int unsigned c = 0; c < NUM_QOS; c++) begin
        open_sum = open_sum + int'(retried_q[port][c]) + int'(credits_q[port][c]);
        holds_credit = holds_credit || (credits_q[port][c] != '0);
      end
    end

    assign used_here = arb_xbar_req_ready[port] && xbar_arb_req[port].granted
        && (credits_q[port][xbar_arb_req[port].qos] != '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_req_q[port] <= 1'b0;
        req_q[port]      <= '0;
        wait_q[port]     <= '0;
      end else begin
        hold_req_q[port] <= xbar_arb_req_valid[port] && !arb_xbar_req_ready[port];
        req_q[port]      <= xbar_arb_req[port];
        if (!xbar_arb_req_valid[port] || arb_xbar_req_ready[port]) begin
          wait_q[port] <= '0;
        end else if (!(xbar_arb_req[port].granted && (trk_arb_free == '0))
                     && (wait_q[port] != '1)) begin
          wait_q[port] <= wait_q[port] + wait_t'(1);
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        if (hold_req_q[port]) begin
          assume (xbar_arb_req_valid[port]);
          assume (xbar_arb_req[port].qos == req_q[port].qos);
          assume (xbar_arb_req[port].granted == req_q[port].granted);
          assume (xbar_arb_req[port].give_back == req_q[port].give_back);
          assume (xbar_arb_req[port].addr == req_q[port].addr);
        end else if (holds_credit) begin
          assume (xbar_arb_req_valid[port] && xbar_arb_req[port].granted
                  && (credits_q[port][xbar_arb_req[port].qos] != '0));
        end else if (xbar_arb_req_valid[port]) begin
          assume (open_sum < OUT_MAX);
        end
        assume (CLASSES[xbar_arb_req[port].qos]);
        assume (!xbar_arb_req[port].give_back || xbar_arb_req[port].granted);
      end
    end

    for (genvar c = 0; c < NUM_QOS; c++) begin : g_class
      logic retry_here;
      logic credit_here;
      logic use_here;

      assign retry_here = rsp_retry && (arb_trk_rsp_port == port_idx_t'(port))
          && (arb_trk_rsp.qos == qos_t'(c));
      assign credit_here = rsp_credit && (arb_trk_rsp_port == port_idx_t'(port))
          && (arb_trk_rsp.qos == qos_t'(c));
      assign use_here = used_here && (xbar_arb_req[port].qos == qos_t'(c));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          retried_q[port][c]     <= '0;
          credits_q[port][c]     <= '0;
          credit_wait_q[port][c] <= '0;
        end else begin
          retried_q[port][c] <= retried_q[port][c] + cnt_t'(retry_here) - cnt_t'(credit_here);
          credits_q[port][c] <= credits_q[port][c] + cnt_t'(credit_here) - cnt_t'(use_here);
          if ((retried_q[port][c] == '0) || credit_here) begin
            credit_wait_q[port][c] <= '0;
          end else if (u_dut.credit_admit[c] && (credit_wait_q[port][c] != '1)) begin
            credit_wait_q[port][c] <= credit_wait_q[port][c] + wait_t'(1);
          end
        end
      end

      // A credit grant answers a retried request of its type
      a_credit_answers :
      assert property (@(posedge clk) !rst_n || !credit_here || (retried_q[port][c] != '0));

      // Every retried type gets a credit grant within the bound
      a_credit_in_time :
      assert property (@(posedge clk) !rst_n
                       || (int'(credit_wait_q[port][c]) <= 2 * int'(age_limit_q) + CREDIT_SLACK));
    end

    // A request taken from the input gets a tracker or a RETRY in that cycle,
    // and a give-back gets neither and launches no op
    a_taken_answered :
    assert property (@(posedge clk) !rst_n || !arb_xbar_req_ready[port]
                     || xbar_arb_req[port].give_back || arb_trk_alloc_valid
                     || (rsp_retry && (arb_trk_rsp_port == port_idx_t'(port))));

    a_give_back_silent :
    assert property (@(posedge clk) !rst_n || !arb_xbar_req_ready[port]
                     || !xbar_arb_req[port].give_back || (!arb_trk_alloc_valid && !rsp_retry
                     && !(arb_sf_op_s0.valid && (arb_sf_op_s0.kind == PK_NEW))));

    // A granted re-send with a credit grant is never retried
    a_granted_taken :
    assert property (@(posedge clk) !rst_n || !used_here || xbar_arb_req[port].give_back
                     || arb_trk_alloc_valid);

    // Every request is taken within the bound
    a_admit_in_time :
    assert property (@(posedge clk) !rst_n
                     || (int'(wait_q[port]) <= 2 * int'(age_limit_q) + ADMIT_SLACK));
  end

  // A tracker is allocated only when free
  a_alloc_free :
  assert property (@(posedge clk) !rst_n || !arb_trk_alloc_valid || !busy_q[alloc_slot]);

  // Ops that the harness never offers
  a_no_register_op :
  assert property (@(posedge clk) !rst_n || (!arb_regs_dbg_ack && !arb_regs_lost_clr_ack));

  // INVARIANTS
  // The credit unit counts each RETRY, credit grant and used reservation one
  // cycle after its response, so its counts equal the harness's less the
  // event still on its way. With these, every property but the two bounds
  // closes by k-induction.
  logic retry_event;
  logic use_event;
  logic credit_event;
  int unsigned free_sum;
  int unsigned reserved_sum;

  assign retry_event  = u_dut.retry_event_q;
  assign use_event    = u_dut.use_event_q;
  assign credit_event = u_dut.u_credit.credit_event_q;

  always_comb begin
    free_sum = 0;
    reserved_sum = 0;
    for (int unsigned trk = 0; trk < NUM_TRK; trk++) begin
      free_sum = free_sum + int'(!busy_q[trk]);
    end
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned c = 0; c < NUM_QOS; c++) begin
        reserved_sum = reserved_sum + int'(u_dut.u_credit.credit_cnt_q[port][c]);
      end
    end
  end

  // Reservations and their total
  a_total :
  assert property (@(posedge clk) !rst_n
                   || (int'(u_dut.u_credit.credit_total_q) == reserved_sum + int'(credit_event)));

  a_reserved_backed :
  assert property (@(posedge clk) !rst_n
                   || (free_sum + int'(use_event) >= int'(u_dut.u_credit.credit_total_q)));

  // The urgent port is one-hot and matches its index
  a_urgent_pick :
  assert property (@(posedge clk) !rst_n || (u_dut.u_port.urgent_pick_q == '0)
                   || (u_dut.u_port.urgent_pick_q == (port_vec_t'(1) << u_dut.u_port.urgent_idx_q)));

  // The arbiter's tracker sets
  a_trk_set :
  assert property (@(posedge clk) !rst_n || (u_dut.trk_set_q == trk_set_q));

  // The interlock's own copy of the pipeline
  a_stage_copy :
  assert property (@(posedge clk) !rst_n || (u_dut.stage_valid == {sf_op_s5.valid,
      sf_op_s4.valid, sf_op_s3.valid, sf_op_s2.valid, sf_op_s1.valid}));
  for (genvar k = 0; k < 5; k++) begin : g_stage_inv
    pipe_op_t stage;

    assign stage = (k == 0) ? sf_op_s1 : (k == 1) ? sf_op_s2 : (k == 2) ? sf_op_s3
        : (k == 3) ? sf_op_s4 : sf_op_s5;

    a_stage_set :
    assert property (@(posedge clk) !rst_n || !stage.valid
                     || (u_dut.stage_set[k] == stage.set));
  end

  for (genvar trk = 0; trk < NUM_TRK; trk++) begin : g_trk_inv
    a_hold_bound :
    assert property (@(posedge clk) !rst_n || !busy_q[trk] || (int'(hold_q[trk]) <= HOLD_MAX));
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_inv
    int unsigned open_sum;

    always_comb begin
      open_sum = 0;
      for (int unsigned c = 0; c < NUM_QOS; c++) begin
        open_sum = open_sum + int'(retried_q[port][c]) + int'(credits_q[port][c]);
      end
    end

    a_open_bound :
    assert property (@(posedge clk) !rst_n || (open_sum <= OUT_MAX));

    // A held request was offered with nothing open, or as a granted re-send
    a_held_open :
    assert property (@(posedge clk) !rst_n || !hold_req_q[port] || (open_sum == 0)
                     || (req_q[port].granted && (credits_q[port][req_q[port].qos] != '0)));

    // Input waits
    a_wait_held :
    assert property (@(posedge clk) !rst_n
                     || ((u_dut.u_port.wait_q[port] != '0) == hold_req_q[port]));

    a_wait_below :
    assert property (@(posedge clk) !rst_n || (wait_q[port] <= u_dut.u_port.wait_q[port]));

    a_wait_plain :
    assert property (@(posedge clk) !rst_n || !hold_req_q[port] || req_q[port].granted
                     || (wait_q[port] == u_dut.u_port.wait_q[port]));

    for (genvar c = 0; c < NUM_QOS; c++) begin : g_class_inv
      logic here;
      logic retry_pending;
      logic credit_pending;
      logic use_pending;

      assign here = (int'(u_dut.event_port_q) == port) && (u_dut.event_class_q == qos_t'(c));
      assign retry_pending = retry_event && here;
      assign use_pending = use_event && here;
      assign credit_pending = credit_event && (int'(u_dut.u_credit.credit_event_port_q) == port)
          && (u_dut.u_credit.credit_event_class_q == qos_t'(c));

      a_retry_count :
      assert property (@(posedge clk) !rst_n || (int'(retried_q[port][c])
          == int'(u_dut.u_credit.retry_cnt_q[port][c]) + int'(retry_pending) - int'(credit_pending)));

      a_retry_nz :
      assert property (@(posedge clk) !rst_n || (u_dut.u_credit.retry_nz_q[port][c]
          == (int'(retried_q[port][c]) != int'(retry_pending))));

      a_credit_count :
      assert property (@(posedge clk) !rst_n || (int'(credits_q[port][c])
          == int'(u_dut.u_credit.credit_cnt_q[port][c]) + int'(credit_pending) - int'(use_pending)));

      a_credit_nz :
      assert property (@(posedge clk) !rst_n
                       || (u_dut.u_credit.credit_nz_q[port][c] == (credits_q[port][c] != '0)));

      // Classes the ports never use
      if (!CLASSES[c]) begin : g_unused
        a_class_unused :
        assert property (@(posedge clk) !rst_n
                         || ((retried_q[port][c] == '0) && (credits_q[port][c] == '0)));
      end

      // Credit waits
      a_credit_wait_open :
      assert property (@(posedge clk) !rst_n || (retried_q[port][c] != '0)
                       || (credit_wait_q[port][c] == '0));

      a_credit_wait_age :
      assert property (@(posedge clk) !rst_n
                       || (credit_wait_q[port][c] <= u_dut.u_credit.age_q[port][c]));
    end
  end

  // Outputs the properties do not use
  logic unused_outputs;

  assign unused_outputs = ^{
    arb_haz_alloc_valid,
    arb_haz_alloc_idx,
    arb_haz_alloc_line,
    arb_regs_retry,
    arb_regs_sweep_done
  };

endmodule
