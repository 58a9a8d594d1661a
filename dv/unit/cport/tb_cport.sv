// Unit test of the caching-port adapter: link handshake, credits, translation and errors.
module tb_cport;
  import ihn_pkg::*;

  localparam int unsigned PORT_ID = 1;
  localparam int unsigned REQ_DEPTH = 8;
  localparam int unsigned RSP_DEPTH = 8;
  localparam int unsigned DAT_DEPTH = 8;
  localparam int unsigned LOCAL_RSP_DEPTH = 2;
  localparam int unsigned NUM_OWED = NUM_SLICES * NUM_QOS;  // owed give-back types
  localparam int unsigned RANDOM_CYCLES = 20000;
  localparam int unsigned DRAIN_LIMIT = 2000;
  localparam int unsigned MAX_REPORTS = 20;
  localparam int unsigned WATCHDOG_CYCLES = 200000;

  typedef struct {
    prot_err_e  kind;
    txn_t       info;
    logic [3:0] opcode;
    logic [2:0] channel;
  } err_t;

  // DUT SIGNALS
  logic            clk = 1'b0;
  logic            rst_n;
  logic            hn_cl_link_req;
  logic            regs_cp_link_hold = 1'b0;
  logic            cl_hn_link_ack;
  logic            cl_hn_req_valid;
  native_req_t     cl_hn_req;
  logic            hn_cl_req_credit;
  logic            cl_hn_rsp_valid;
  rsp_in_t         cl_hn_rsp;
  logic            hn_cl_rsp_credit;
  logic            cl_hn_dat_valid;
  dat_in_t         cl_hn_dat;
  logic            hn_cl_dat_credit;
  logic            hn_cl_snp_valid;
  native_snp_msg_t hn_cl_snp;
  logic            cl_hn_snp_credit;
  logic            hn_cl_rsp_valid;
  native_rsp_msg_t hn_cl_rsp;
  logic            cl_hn_rsp_credit;
  logic            hn_cl_dat_valid;
  native_dat_msg_t hn_cl_dat;
  logic            cl_hn_dat_credit;
  logic            regs_cp_init_done;
  table_t          regs_cp_table;
  logic            regs_cp_in_domain;
  logic            cp_regs_link_up;
  logic            cp_regs_err;
  prot_err_e       cp_regs_err_kind;
  txn_t            cp_regs_err_info;
  logic [3:0]      cp_regs_err_opcode;
  logic [2:0]      cp_regs_err_channel;
  logic            cp_regs_acks;
  logic            cp_regs_req;
  logic            cp_xbar_req_valid;
  creq_t           cp_xbar_req;
  logic            xbar_cp_req_ready;
  logic            cp_xbar_rsp_valid;
  rsp_in_t         cp_xbar_rsp;
  logic            cp_xbar_dat_valid;
  dat_in_t         cp_xbar_dat;
  logic            xbar_cp_dat_ready;
  logic            xbar_cp_snp_valid;
  csnp_t           xbar_cp_snp;
  logic            cp_xbar_snp_ready;
  logic            xbar_cp_rsp_valid;
  crsp_t           xbar_cp_rsp;
  logic            cp_xbar_rsp_ready;
  logic            xbar_cp_dat_valid;
  cdat_t           xbar_cp_dat;
  logic            cp_xbar_dat_ready;

  ihn_cport #(
      .PORT_ID(PORT_ID)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .hn_cl_link_req   (hn_cl_link_req),
      .cl_hn_link_ack   (cl_hn_link_ack),
      .cl_hn_req_valid  (cl_hn_req_valid),
      .cl_hn_req        (cl_hn_req),
      .hn_cl_req_credit (hn_cl_req_credit),
      .cl_hn_rsp_valid  (cl_hn_rsp_valid),
      .cl_hn_rsp        (cl_hn_rsp),
      .hn_cl_rsp_credit (hn_cl_rsp_credit),
      .cl_hn_dat_valid  (cl_hn_dat_valid),
      .cl_hn_dat        (cl_hn_dat),
      .hn_cl_dat_credit (hn_cl_dat_credit),
      .hn_cl_snp_valid  (hn_cl_snp_valid),
      .hn_cl_snp        (hn_cl_snp),
      .cl_hn_snp_credit (cl_hn_snp_credit),
      .hn_cl_rsp_valid  (hn_cl_rsp_valid),
      .hn_cl_rsp        (hn_cl_rsp),
      .cl_hn_rsp_credit (cl_hn_rsp_credit),
      .hn_cl_dat_valid  (hn_cl_dat_valid),
      .hn_cl_dat        (hn_cl_dat),
      .cl_hn_dat_credit (cl_hn_dat_credit),
      .regs_cp_init_done(regs_cp_init_done),
      .regs_cp_table    (regs_cp_table),
      .regs_cp_in_domain(regs_cp_in_domain),
      .cp_regs_link_up  (cp_regs_link_up),
      .cp_regs_err      (cp_regs_err),
      .cp_regs_err_kind (cp_regs_err_kind),
      .cp_regs_err_info (cp_regs_err_info),
      .cp_regs_err_opcode(cp_regs_err_opcode),
      .cp_regs_err_channel(cp_regs_err_channel),
      .cp_regs_acks     (cp_regs_acks),
      .cp_regs_req      (cp_regs_req),
      .regs_cp_link_hold(regs_cp_link_hold),
      .cp_xbar_req_valid(cp_xbar_req_valid),
      .cp_xbar_req      (cp_xbar_req),
      .xbar_cp_req_ready(xbar_cp_req_ready),
      .cp_xbar_rsp_valid(cp_xbar_rsp_valid),
      .cp_xbar_rsp      (cp_xbar_rsp),
      .cp_xbar_dat_valid(cp_xbar_dat_valid),
      .cp_xbar_dat      (cp_xbar_dat),
      .xbar_cp_dat_ready(xbar_cp_dat_ready),
      .xbar_cp_snp_valid(xbar_cp_snp_valid),
      .xbar_cp_snp      (xbar_cp_snp),
      .cp_xbar_snp_ready(cp_xbar_snp_ready),
      .xbar_cp_rsp_valid(xbar_cp_rsp_valid),
      .xbar_cp_rsp      (xbar_cp_rsp),
      .cp_xbar_rsp_ready(cp_xbar_rsp_ready),
      .xbar_cp_dat_valid(xbar_cp_dat_valid),
      .xbar_cp_dat      (xbar_cp_dat),
      .cp_xbar_dat_ready(cp_xbar_dat_ready)
  );

  always #5 clk = ~clk;

  // REPORTING
  int unsigned errors = 0;

  function automatic void report(string message);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $error("%0t: %s", $time, message);
    end
  endfunction

  // CLUSTER MODEL
  // Credits the cluster holds for its own sends, and credits it granted the home.
  int              cl_req_credits = 0;
  int              cl_rsp_credits = 0;
  int              cl_dat_credits = 0;
  int              snp_granted = 0;
  int              rsp_granted = 0;
  int              dat_granted = 0;
  int              snp_received = 0;
  int              rsp_received = 0;
  int              dat_received = 0;
  int              req_credit_pulses = 0;
  int              rsp_credit_pulses = 0;
  int              dat_credit_pulses = 0;

  native_req_t     req_tx_q                                                                     [$];
  rsp_in_t         rsp_tx_q                                                                     [$];
  dat_in_t         dat_tx_q                                                                     [$];
  logic            force_req = 1'b0;  // next request ignores the credit count
  logic            force_req_all = 1'b0;  // every request ignores it, one per cycle
  logic            force_rsp = 1'b0;
  logic            force_dat = 1'b0;

  int unsigned     send_pct = 100;
  int unsigned     grant_pct = 0;  // chance per cycle of an outbound credit grant, per channel
  int unsigned     grant_limit = 4;  // outstanding outbound credits the cluster allows
  logic            demand_grant = 1'b0;  // grant exactly the credits that waiting messages need
  logic            ignore_errors = 1'b0;  // error reports of dropped traffic may still come

  // Scoreboards
  creq_t           exp_req_q                                                                    [$];
  rsp_in_t         exp_rsp_in_q                                                                 [$];
  dat_in_t         exp_dat_in_q                                                                 [$];
  native_snp_msg_t exp_snp_q                                                                    [$];
  native_rsp_msg_t exp_local_q                                                                  [$];
  native_rsp_msg_t exp_xrsp_q                                                                   [$];
  native_dat_msg_t exp_dat_q                                                                    [$];
  err_t            exp_err_q                                                                    [$];
  int unsigned     req_taken = 0;
  int unsigned     req_counted = 0;
  int unsigned     give_backs_due = 0;
  int unsigned     give_backs_seen = 0;
  int unsigned     owed_due[NUM_SLICES][NUM_QOS];
  bit              owed_passed[NUM_OWED][NUM_OWED];  // give-backs of a type while another waited
  int              owed_log[$];  // types of the owed give-backs taken, in order
  logic            quiet_xbar = 1'b0;  // no request may reach the crossbar  // give-backs owed for dropped re-sends
  logic            req_forced = 1'b0;  // the request on the link ignores the credit count

  // Canonical messages offered by the crossbar
  csnp_t           snp_src_q                                                                    [$];
  crsp_t           rsp_src_q                                                                    [$];
  cdat_t           dat_src_q                                                                    [$];
  int unsigned     req_ready_pct = 100;
  int unsigned     dat_ready_pct = 100;
  logic [NUM_SLICES-1:0] slice_full = '0;  // the crossbar queue of the slice is full

  logic            link_ok;  // the cluster sees the link up

  assign link_ok = hn_cl_link_req && cl_hn_link_ack;

  function automatic logic roll(int unsigned percent);
    return $urandom_range(99) < percent;
  endfunction

  function automatic logic is_caching(op_e op);
    return op inside {OP_READ_SHARED, OP_READ_UNIQUE, OP_CLEAN_UNIQUE, OP_WRITE_BACK, OP_EVICT};
  endfunction

  function automatic logic atomic_ok(native_req_t req);
    int unsigned bytes;
    if (req.size != 3'd2 && req.size != 3'd3) return 1'b0;
    bytes = 1 << req.size;
    return (req.addr % bytes == 0) && (int'(req.amo) <= 8);
  endfunction

  // Expected outcome of a request under the table and domain now in force
  function automatic void expect_request(native_req_t req);
    reqmap_entry_t   entry;
    native_rsp_msg_t rsp;
    creq_t           creq;
    entry        = regs_cp_table.reqmap[req.opcode];
    rsp          = '0;
    rsp.txn      = req.txn;
    req_taken    = req_taken + 1;
    creq.op      = entry.op;
    creq.addr    = req.addr;
    creq.src     = port_idx_t'(PORT_ID);
    creq.txn     = req.txn;
    creq.qos     = req.qos;
    creq.granted = req.granted;
    creq.size    = req.size;
    creq.amo     = req.amo;
    if (!entry.valid) begin
      rsp.kind = RSPO_ERR;
      exp_local_q.push_back(rsp);
      exp_err_q.push_back('{kind: PERR_OPCODE, info: req.txn, opcode: req.opcode, channel: 3'd0});
    end else if (is_caching(entry.op) && !regs_cp_in_domain) begin
      rsp.kind = RSPO_ERR;
      exp_local_q.push_back(rsp);
      exp_err_q.push_back('{kind: PERR_DOMAIN, info: req.txn, opcode: req.opcode, channel: 3'd0});
    end else if (entry.op == OP_ATOMIC && !atomic_ok(req)) begin
      rsp.kind = RSPO_ERR;
      exp_local_q.push_back(rsp);
      exp_err_q.push_back('{kind: prot_err_e'(3'd6), info: req.txn, opcode: req.opcode, channel: 3'd0});
    end else if (entry.op == OP_EVICT && regs_cp_table.policy.silent_evict) begin
      rsp.kind = RSPO_COMP;
      exp_local_q.push_back(rsp);
    end else begin
      creq.give_back = 1'b0;
      exp_req_q.push_back(creq);
      return;
    end

    // A re-send answered here returns its credit grant to the slice
    if (req.granted) begin
      creq.give_back = 1'b1;
      exp_req_q.push_back(creq);
      give_backs_due++;
    end
  endfunction

  function automatic native_state_t map_state(state_e state, output logic bad);
    bad = !regs_cp_table.grantmap[state].holdable;
    return regs_cp_table.grantmap[state].state;
  endfunction

  // Inbound drivers
  function automatic logic may_send(int unsigned queued, int credits, logic forced);
    return link_ok && queued != 0 && (forced || (credits > 0 && roll(send_pct)));
  endfunction

  always @(negedge clk) begin
    cl_hn_req_valid <= 1'b0;
    cl_hn_rsp_valid <= 1'b0;
    cl_hn_dat_valid <= 1'b0;
    req_forced      <= 1'b0;
    if (may_send(req_tx_q.size(), cl_req_credits, force_req || force_req_all)) begin
      cl_hn_req_valid <= 1'b1;
      cl_hn_req       <= req_tx_q[0];
      req_forced      <= force_req || force_req_all;
      if (force_req || force_req_all) begin
        force_req = 1'b0;
        exp_err_q.push_back('{kind: PERR_CREDIT, info: req_tx_q[0].txn, opcode: req_tx_q[0].opcode, channel: 3'd0});
      end else begin
        cl_req_credits = cl_req_credits - 1;
        expect_request(req_tx_q[0]);
      end
      void'(req_tx_q.pop_front());
    end
    if (may_send(rsp_tx_q.size(), cl_rsp_credits, force_rsp)) begin
      cl_hn_rsp_valid <= 1'b1;
      cl_hn_rsp       <= rsp_tx_q[0];
      if (force_rsp) begin
        force_rsp = 1'b0;
        exp_err_q.push_back('{kind: PERR_CREDIT, info: rsp_tx_q[0].htag, opcode: 4'(rsp_tx_q[0].kind), channel: 3'd1});
      end else begin
        cl_rsp_credits = cl_rsp_credits - 1;
        exp_rsp_in_q.push_back(rsp_tx_q[0]);
      end
      void'(rsp_tx_q.pop_front());
    end
    if (may_send(dat_tx_q.size(), cl_dat_credits, force_dat)) begin
      cl_hn_dat_valid <= 1'b1;
      cl_hn_dat       <= dat_tx_q[0];
      if (force_dat) begin
        force_dat = 1'b0;
        exp_err_q.push_back('{kind: PERR_CREDIT, info: dat_tx_q[0].htag, opcode: 4'(dat_tx_q[0].kind), channel: 3'd2});
      end else begin
        cl_dat_credits = cl_dat_credits - 1;
        exp_dat_in_q.push_back(dat_tx_q[0]);
      end
      void'(dat_tx_q.pop_front());
    end
  end

  // Outbound credit grants: the ones asked for explicitly, the early ones of a link
  // that is being acknowledged, and then random or on-demand grants
  int unsigned extra_snp = 0;
  int unsigned extra_rsp = 0;
  int unsigned extra_dat = 0;
  logic        early_grant_now = 1'b0;

  always @(negedge clk) begin
    cl_hn_snp_credit <= 1'b0;
    cl_hn_rsp_credit <= 1'b0;
    cl_hn_dat_credit <= 1'b0;
    if (early_grant_now) begin
      early_grant_now = 1'b0;
      cl_hn_snp_credit <= 1'b1;
      cl_hn_rsp_credit <= 1'b1;
      cl_hn_dat_credit <= 1'b1;
      snp_granted = snp_received + 1;
      rsp_granted = rsp_received + 1;
      dat_granted = dat_received + 1;
    end else if (link_ok && (extra_snp != 0 || extra_rsp != 0 || extra_dat != 0)) begin
      if (extra_snp != 0) begin
        cl_hn_snp_credit <= 1'b1;
        snp_granted = snp_granted + 1;
        extra_snp--;
      end
      if (extra_rsp != 0) begin
        cl_hn_rsp_credit <= 1'b1;
        rsp_granted = rsp_granted + 1;
        extra_rsp--;
      end
      if (extra_dat != 0) begin
        cl_hn_dat_credit <= 1'b1;
        dat_granted = dat_granted + 1;
        extra_dat--;
      end
    end else begin
      grant_random();
    end
  end

  // Random grants keep at most grant_limit credits outstanding. Grants on demand
  // cover exactly the messages that wait or are on their way.
  function automatic logic wants_grant(int granted, int received, int unsigned waiting);
    if (demand_grant) return granted - received < int'(waiting);
    return granted - received < int'(grant_limit) && roll(grant_pct);
  endfunction

  task automatic grant_random();
    int unsigned snp_waiting;
    int unsigned rsp_waiting;
    int unsigned dat_waiting;
    snp_waiting = exp_snp_q.size() + snp_src_q.size();
    rsp_waiting = exp_local_q.size() + exp_xrsp_q.size() + rsp_src_q.size();
    dat_waiting = exp_dat_q.size() + dat_src_q.size();
    if (link_ok && wants_grant(snp_granted, snp_received, snp_waiting)) begin
      cl_hn_snp_credit <= 1'b1;
      snp_granted = snp_granted + 1;
    end
    if (link_ok && wants_grant(rsp_granted, rsp_received, rsp_waiting)) begin
      cl_hn_rsp_credit <= 1'b1;
      rsp_granted = rsp_granted + 1;
    end
    if (link_ok && wants_grant(dat_granted, dat_received, dat_waiting)) begin
      cl_hn_dat_credit <= 1'b1;
      dat_granted = dat_granted + 1;
    end
  endtask

  task automatic grant_credits(int unsigned snp, int unsigned rsp, int unsigned dat);
    extra_snp = snp;
    extra_rsp = rsp;
    extra_dat = dat;
    while (extra_snp != 0 || extra_rsp != 0 || extra_dat != 0) @(negedge clk);
  endtask

  // Cluster side of the link: credits and outstanding work go when the request drops
  always @(posedge clk) begin
    if (!hn_cl_link_req) begin
      cl_req_credits = 0;
      cl_rsp_credits = 0;
      cl_dat_credits = 0;
      snp_granted    = snp_received;
      rsp_granted    = rsp_received;
      dat_granted    = dat_received;
    end else begin
      cl_req_credits = cl_req_credits + int'(hn_cl_req_credit);
      cl_rsp_credits = cl_rsp_credits + int'(hn_cl_rsp_credit);
      cl_dat_credits = cl_dat_credits + int'(hn_cl_dat_credit);
    end
    req_credit_pulses = req_credit_pulses + int'(hn_cl_req_credit);
    rsp_credit_pulses = rsp_credit_pulses + int'(hn_cl_rsp_credit);
    dat_credit_pulses = dat_credit_pulses + int'(hn_cl_dat_credit);
    if (cl_req_credits > int'(REQ_DEPTH) || cl_rsp_credits > int'(RSP_DEPTH)
        || cl_dat_credits > int'(DAT_DEPTH)) begin
      report($sformatf(
             "cluster holds too many credits: %0d %0d %0d",
             cl_req_credits,
             cl_rsp_credits,
             cl_dat_credits
             ));
    end
  end

  // Outbound receivers
  always @(posedge clk) begin
    if (hn_cl_snp_valid) begin
      snp_received = snp_received + 1;
      if (snp_received > snp_granted) begin
        report("snoop sent without a credit");
      end
      if (exp_snp_q.size() == 0) begin
        report($sformatf("unexpected snoop %p", hn_cl_snp));
      end else begin
        if (hn_cl_snp !== exp_snp_q[0]) begin
          report($sformatf("snoop %p, expected %p", hn_cl_snp, exp_snp_q[0]));
        end
        void'(exp_snp_q.pop_front());
      end
    end
    if (hn_cl_rsp_valid) begin
      rsp_received = rsp_received + 1;
      if (rsp_received > rsp_granted) begin
        report("response sent without a credit");
      end
      if (exp_local_q.size() != 0 && hn_cl_rsp === exp_local_q[0]) begin
        void'(exp_local_q.pop_front());
      end else if (exp_xrsp_q.size() != 0 && hn_cl_rsp === exp_xrsp_q[0]) begin
        void'(exp_xrsp_q.pop_front());
      end else begin
        report($sformatf(
               "response %p matches neither head: local %p, crossbar %p",
               hn_cl_rsp,
               exp_local_q.size() != 0 ? exp_local_q[0] : native_rsp_msg_t'('1),
               exp_xrsp_q.size() != 0 ? exp_xrsp_q[0] : native_rsp_msg_t'('1)
               ));
      end
    end
    if (hn_cl_dat_valid) begin
      dat_received = dat_received + 1;
      if (dat_received > dat_granted) begin
        report("data sent without a credit");
      end
      if (exp_dat_q.size() == 0) begin
        report("unexpected data beat");
      end else begin
        if (hn_cl_dat !== exp_dat_q[0]) begin
          report($sformatf(
                 "data txn %0d beat %0d state %0d, expected txn %0d beat %0d state %0d",
                 hn_cl_dat.txn,
                 hn_cl_dat.beat,
                 hn_cl_dat.state,
                 exp_dat_q[0].txn,
                 exp_dat_q[0].beat,
                 exp_dat_q[0].state
                 ));
        end
        void'(exp_dat_q.pop_front());
      end
    end
  end

  // Errors, in any order between sources
  always @(posedge clk) begin
    if (rst_n && cp_regs_err && !ignore_errors) begin
      int found;
      found = -1;
      foreach (exp_err_q[i]) begin
        if (found < 0 && exp_err_q[i].kind == cp_regs_err_kind
            && exp_err_q[i].info == cp_regs_err_info && exp_err_q[i].opcode == cp_regs_err_opcode
            && exp_err_q[i].channel == cp_regs_err_channel) begin
          found = i;
        end
      end
      if (found < 0) begin
        report($sformatf("unexpected error %s info %0h opcode %0h channel %0d",
                         cp_regs_err_kind.name(), cp_regs_err_info, cp_regs_err_opcode,
                         cp_regs_err_channel));
      end else begin
        exp_err_q.delete(found);
      end
    end
  end

  // COMP_ACKS HELD FOR THE PORT
  // The count must cover every COMP_ACK taken from the link until it leaves the
  // receive buffer, so the register block can tell a clean leave from a loss.
  int unsigned ack_model = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      if (cp_regs_acks !== (cp_regs_link_up && ack_model != 0)) begin
        report($sformatf("COMP_ACKs held %0b, expected %0d held with the link up %0b", cp_regs_acks,
                         ack_model, cp_regs_link_up));
      end
      if (!cp_regs_link_up) begin
        ack_model = 0;
      end else begin
        if (cl_hn_rsp_valid && cl_hn_rsp.kind == RSPI_COMP_ACK && !u_dut.rsp_credit_err) begin
          ack_model++;
        end
        if (u_dut.rsp_rx_valid && u_dut.rsp_rx.kind == RSPI_COMP_ACK) begin
          ack_model--;
        end
      end
    end
  end

  // CROSSBAR MODEL
  // Like the crossbar, data is taken only when it is offered.
  // A request waits while the queue of its slice is full.
  logic dat_ready_roll;
  logic req_ready_roll;

  assign xbar_cp_dat_ready = dat_ready_roll && cp_xbar_dat_valid;
  assign xbar_cp_req_ready = req_ready_roll && !slice_full[slice_of(line_of(cp_xbar_req.addr))];

  always @(negedge clk) begin
    req_ready_roll    <= roll(req_ready_pct);
    dat_ready_roll    <= roll(dat_ready_pct);
    xbar_cp_snp_valid <= snp_src_q.size() != 0;
    xbar_cp_rsp_valid <= rsp_src_q.size() != 0;
    xbar_cp_dat_valid <= dat_src_q.size() != 0;
    if (snp_src_q.size() != 0) xbar_cp_snp <= snp_src_q[0];
    if (rsp_src_q.size() != 0) xbar_cp_rsp <= rsp_src_q[0];
    if (dat_src_q.size() != 0) xbar_cp_dat <= dat_src_q[0];
  end

  always @(posedge clk) begin
    logic sending;
    logic bad;
    native_snp_msg_t snp;
    native_rsp_msg_t rsp;
    native_dat_msg_t dat;
    sending = cp_regs_link_up && cl_hn_link_ack;
    if (rst_n && xbar_cp_snp_valid && cp_xbar_snp_ready) begin
      if (sending) begin
        snp.opcode = regs_cp_table.snpmap[xbar_cp_snp.op];
        snp.addr   = {xbar_cp_snp.addr[ADDR_W-1:LINE_OFFSET_W], LINE_OFFSET_W'(0)};
        snp.htag   = xbar_cp_snp.htag;
        exp_snp_q.push_back(snp);
      end
      void'(snp_src_q.pop_front());
    end
    if (rst_n && xbar_cp_rsp_valid && cp_xbar_rsp_ready) begin
      if (sending) begin
        // Fields a kind does not use are zero
        rsp = '0;
        rsp.kind = xbar_cp_rsp.kind;
        if (xbar_cp_rsp.kind != RSPO_CREDIT) rsp.txn = xbar_cp_rsp.txn;
        if (xbar_cp_rsp.kind inside {RSPO_GRANT, RSPO_GO}) rsp.htag = xbar_cp_rsp.htag;
        if (xbar_cp_rsp.kind inside {RSPO_RETRY, RSPO_CREDIT}) begin
          rsp.slice = xbar_cp_rsp.slice;
          rsp.qos   = xbar_cp_rsp.qos;
        end
        if (xbar_cp_rsp.kind == RSPO_GRANT) begin
          rsp.state = map_state(xbar_cp_rsp.state, bad);
          if (bad) begin
            exp_err_q.push_back('{kind: PERR_GRANT, info: xbar_cp_rsp.txn, opcode: 4'(RSPO_GRANT), channel: 3'd1});
          end
        end
        exp_xrsp_q.push_back(rsp);
      end
      void'(rsp_src_q.pop_front());
    end
    if (rst_n && xbar_cp_dat_valid && cp_xbar_dat_ready) begin
      if (sending) begin
        dat.txn   = xbar_cp_dat.txn;
        dat.htag  = xbar_cp_dat.htag;
        dat.beat  = xbar_cp_dat.beat;
        dat.err   = xbar_cp_dat.err;
        dat.data  = xbar_cp_dat.data;
        dat.state = map_state(xbar_cp_dat.state, bad);
        if (bad && !xbar_cp_dat.beat) begin
          exp_err_q.push_back('{kind: PERR_GRANT, info: xbar_cp_dat.txn, opcode: '0, channel: 3'd2});
        end
        exp_dat_q.push_back(dat);
      end
      void'(dat_src_q.pop_front());
    end
  end

  // Requests, responses and data towards the slices. An owed give-back goes
  // ahead of the buffer head from the cycle after its drop, and no type is
  // given back twice while another waits. The counts step at the clock edge in
  // this order: take, drop, then the clear when the link falls.
  always @(posedge clk) begin
    int unsigned owed_before;
    owed_before = owed_total();
    if (rst_n && quiet_xbar && cp_xbar_req_valid) begin
      report($sformatf("request %p offered after the link fell", cp_xbar_req));
    end
    if (rst_n && cp_xbar_req_valid && xbar_cp_req_ready) begin
      if (cp_xbar_req.give_back) begin
        give_backs_seen++;
      end
      if (owed_before != 0 && is_owed_form(cp_xbar_req)) begin
        int unsigned slice;
        int unsigned kind;
        slice = int'(cp_xbar_req.addr[LINE_OFFSET_W+:SLICE_W]);
        kind  = slice * NUM_QOS + int'(cp_xbar_req.qos);
        if (owed_due[slice][cp_xbar_req.qos] == 0) begin
          report($sformatf("owed give-back of slice %0d class %0d, which is owed none", slice,
                           cp_xbar_req.qos));
        end else begin
          owed_due[slice][cp_xbar_req.qos]--;
        end
        foreach (owed_due[other_slice, other_qos]) begin
          automatic int unsigned other = other_slice * NUM_QOS + other_qos;
          if (other != kind && owed_due[other_slice][other_qos] != 0) begin
            if (owed_passed[other][kind]) begin
              report($sformatf("slice %0d class %0d given back twice while slice %0d class %0d waited",
                               slice, cp_xbar_req.qos, other_slice, other_qos));
            end
            owed_passed[other][kind] = 1'b1;
          end
        end
        foreach (owed_passed[kind][other]) owed_passed[kind][other] = 1'b0;
        owed_log.push_back(int'(kind));
      end else if (owed_before != 0) begin
        report($sformatf("request %p taken ahead of an owed give-back", cp_xbar_req));
        if (exp_req_q.size() != 0) void'(exp_req_q.pop_front());
      end else if (exp_req_q.size() == 0) begin
        report($sformatf("unexpected request %p", cp_xbar_req));
      end else begin
        if (cp_xbar_req !== exp_req_q[0]) begin
          report($sformatf("request %p, expected %p", cp_xbar_req, exp_req_q[0]));
        end
        void'(exp_req_q.pop_front());
      end
    end
    if (rst_n && cp_xbar_rsp_valid) begin
      if (exp_rsp_in_q.size() == 0) begin
        report("unexpected response to the slices");
      end else begin
        if (cp_xbar_rsp !== exp_rsp_in_q[0]) begin
          report($sformatf("response %p, expected %p", cp_xbar_rsp, exp_rsp_in_q[0]));
        end
        void'(exp_rsp_in_q.pop_front());
      end
    end
    if (rst_n && cp_xbar_dat_valid && xbar_cp_dat_ready) begin
      if (exp_dat_in_q.size() == 0) begin
        report("unexpected data to the slices");
      end else begin
        if (cp_xbar_dat !== exp_dat_in_q[0]) begin
          report("data to the slices differs");
        end
        void'(exp_dat_in_q.pop_front());
      end
    end
    if (rst_n && cp_regs_req) begin
      req_counted++;
    end

    // A granted request dropped without a credit while the link is up owes one give-back
    if (rst_n && cl_hn_req_valid && req_forced && cl_hn_req.granted && cp_regs_link_up) begin
      automatic int unsigned slice = int'(slice_of(line_of(cl_hn_req.addr)));
      if (owed_due[slice][cl_hn_req.qos] == 0) begin
        foreach (owed_passed[slice*NUM_QOS+cl_hn_req.qos][other]) begin
          owed_passed[slice*NUM_QOS+cl_hn_req.qos][other] = 1'b0;
        end
      end
      if (owed_due[slice][cl_hn_req.qos] < NUM_TRK) begin
        owed_due[slice][cl_hn_req.qos]++;
      end
    end
    if (!(cp_regs_link_up && cl_hn_link_ack)) begin
      clear_owed();
    end
  end

  // OWED GIVE-BACKS
  function automatic int unsigned owed_total();
    int unsigned total;
    total = 0;
    foreach (owed_due[slice, qos]) total += owed_due[slice][qos];
    return total;
  endfunction

  function automatic void clear_owed();
    foreach (owed_due[slice, qos]) owed_due[slice][qos] = 0;
    foreach (owed_passed[waiting, other]) owed_passed[waiting][other] = 1'b0;
  endfunction

  // READ_SHARED with txn 0 to the line whose address is the slice number
  function automatic logic is_owed_form(creq_t req);
    return req.give_back && req.granted && req.op == OP_READ_SHARED && req.txn == '0
        && req.src == port_idx_t'(PORT_ID) && req.size == '0 && req.amo == AMO_SWAP
        && req.addr[ADDR_W-1:LINE_OFFSET_W] < LINE_ADDR_W'(NUM_SLICES)
        && req.addr[LINE_OFFSET_W-1:0] == '0;
  endfunction

  // STIMULUS HELPERS
  function automatic native_req_t random_req(int unsigned opcode, logic well_formed = 1'b0);
    native_req_t req;
    req              = '0;
    req.opcode       = native_op_t'(opcode);
    req.addr         = {$urandom(), $urandom()};
    req.txn          = txn_t'($urandom());
    req.qos          = qos_t'($urandom());
    req.granted      = $urandom_range(1);
    req.size         = 3'($urandom());
    req.amo          = amo_e'($urandom_range(9));
    // Responses the adapter makes stay apart from those of the crossbar
    req.txn[TXN_W-1] = 1'b0;
    // Half the atomics are well formed, unless all must be
    if (well_formed || $urandom_range(1)) begin
      req.size = $urandom_range(1) ? 3'd2 : 3'd3;
      req.addr = req.addr & ~addr_t'(7);
      req.amo  = amo_e'($urandom_range(8));
    end
    return req;
  endfunction

  function automatic addr_t addr_in_slice(int unsigned slice);
    addr_t addr;
    do begin
      addr = {$urandom(), $urandom()};
    end while (slice_of(line_of(addr)) != slice_idx_t'(slice));
    return addr;
  endfunction

  function automatic htag_t random_htag();
    htag_t htag;
    htag.slice = slice_idx_t'($urandom_range(NUM_SLICES - 1));
    htag.trk   = trk_idx_t'($urandom_range(NUM_TRK - 1));
    return htag;
  endfunction

  function automatic rsp_in_t random_rsp_in();
    rsp_in_t rsp;
    rsp      = rsp_in_t'({$urandom(), $urandom()});
    rsp.kind = $urandom_range(1) ? RSPI_SNP_RESP : RSPI_COMP_ACK;
    rsp.htag = random_htag();
    return rsp;
  endfunction

  function automatic dat_in_t random_dat_in();
    dat_in_t dat;
    for (int unsigned i = 0; i < $bits(dat_in_t) / 32 + 1; i++) begin
      dat = {dat, $urandom()};
    end
    dat.htag = random_htag();
    return dat;
  endfunction

  function automatic csnp_t random_snp();
    csnp_t snp;
    snp.op   = snp_e'($urandom_range(3));
    snp.addr = {$urandom(), $urandom()};
    snp.htag = random_htag();
    return snp;
  endfunction

  function automatic crsp_t random_rsp(rsp_out_e kind);
    crsp_t rsp;
    rsp              = crsp_t'({$urandom(), $urandom()});
    rsp.kind         = kind;
    rsp.state        = state_e'($urandom_range(3));
    rsp.txn[TXN_W-1] = 1'b1;
    return rsp;
  endfunction

  function automatic cdat_t random_dat(txn_t txn, logic beat, state_e state);
    cdat_t dat;
    for (int unsigned i = 0; i < $bits(cdat_t) / 32 + 1; i++) begin
      dat = {dat, $urandom()};
    end
    dat.txn   = txn;
    dat.beat  = beat;
    dat.state = state;
    return dat;
  endfunction

  function automatic int unsigned outstanding();
    return owed_total() + exp_req_q.size() + exp_rsp_in_q.size() + exp_dat_in_q.size()
           + exp_snp_q.size() + exp_local_q.size() + exp_xrsp_q.size() + exp_dat_q.size() + exp_err_q.size()
           + req_tx_q.size() + rsp_tx_q.size() + dat_tx_q.size()
           + snp_src_q.size() + rsp_src_q.size() + dat_src_q.size();
  endfunction

  task automatic drain(string phase);
    int unsigned waited;
    waited = 0;
    while (outstanding() != 0 && waited < DRAIN_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    repeat (4) @(posedge clk);
    if (outstanding() != 0) begin
      report($sformatf(
             "%s: work left: owed %0d req %0d rsp_in %0d dat_in %0d snp %0d local %0d rsp %0d dat %0d err %0d",
             phase,
             owed_total(),
             exp_req_q.size(),
             exp_rsp_in_q.size(),
             exp_dat_in_q.size(),
             exp_snp_q.size(),
             exp_local_q.size(),
             exp_xrsp_q.size(),
             exp_dat_q.size(),
             exp_err_q.size()
             ));
    end
    if (req_counted != req_taken) begin
      report($sformatf("%s: %0d requests counted, %0d taken", phase, req_counted, req_taken));
    end
  endtask

  // Forget everything in flight, for a link that dropped it on purpose
  task automatic forget();
    exp_req_q.delete();
    exp_rsp_in_q.delete();
    exp_dat_in_q.delete();
    exp_snp_q.delete();
    exp_local_q.delete();
    exp_xrsp_q.delete();
    exp_dat_q.delete();
    exp_err_q.delete();
    req_tx_q.delete();
    rsp_tx_q.delete();
    dat_tx_q.delete();
    snp_src_q.delete();
    rsp_src_q.delete();
    dat_src_q.delete();
    clear_owed();
    req_taken   = 0;
    req_counted = 0;
  endtask

  task automatic expect_level(string what, logic actual, logic expected);
    if (actual !== expected) begin
      report($sformatf("%s is %b, expected %b", what, actual, expected));
    end
  endtask

  // Raise the acknowledge after the request, and check credits arrive one per cycle
  task automatic bring_up(string phase, logic early_grant = 1'b0);
    int unsigned waited;
    int          req_before;
    int          rsp_before;
    int          dat_before;
    waited = 0;
    while (!hn_cl_link_req && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    if (!hn_cl_link_req) begin
      report($sformatf("%s: link request never rose", phase));
    end
    repeat ($urandom_range(3)) @(negedge clk);
    // A cluster may grant its credits from the cycle it acknowledges
    if (early_grant) begin
      @(posedge clk);
      early_grant_now = 1'b1;
      @(negedge clk);
    end
    #1;
    cl_hn_link_ack = 1'b1;
    req_before = req_credit_pulses;
    rsp_before = rsp_credit_pulses;
    dat_before = dat_credit_pulses;
    @(negedge clk);
    expect_level({phase, ": link up"}, cp_regs_link_up, 1'b1);
    repeat (REQ_DEPTH + 3) @(negedge clk);
    if (req_credit_pulses - req_before != int'(REQ_DEPTH) || rsp_credit_pulses - rsp_before != int'(RSP_DEPTH)
        || dat_credit_pulses - dat_before != int'(DAT_DEPTH)) begin
      report($sformatf(
             "%s: credits after link up %0d %0d %0d",
             phase,
             req_credit_pulses - req_before,
             rsp_credit_pulses - rsp_before,
             dat_credit_pulses - dat_before
             ));
    end
  endtask

  // TESTS
  // Reset with a stale acknowledge: the link must wait for it to be seen low
  task automatic test_reset_stale_ack();
    expect_level("link_req in reset", hn_cl_link_req, 1'b0);
    repeat (20) @(negedge clk);
    expect_level("link_req before init", hn_cl_link_req, 1'b0);
    regs_cp_init_done = 1'b1;
    repeat (30) @(negedge clk);
    expect_level("link_req with stale ack", hn_cl_link_req, 1'b0);
    expect_level("link_up with stale ack", cp_regs_link_up, 1'b0);
    cl_hn_link_ack = 1'b0;
    repeat (3) @(negedge clk);
    expect_level("link_req after ack low", hn_cl_link_req, 1'b1);
    expect_level("link_up before ack", cp_regs_link_up, 1'b0);
    bring_up("first link");
  endtask

  // Outbound credits and the snoop map
  task automatic test_outbound_credits();
    for (int unsigned op = 0; op < 4; op++) begin
      csnp_t snp;
      snp    = random_snp();
      snp.op = snp_e'(op);
      snp_src_q.push_back(snp);
    end
    repeat (20) @(negedge clk);
    if (snp_received != 0) begin
      report("snoops sent before any credit");
    end
    grant_credits(2, 0, 0);
    repeat (10) @(negedge clk);
    if (snp_received != 2) begin
      report($sformatf("%0d snoops sent on 2 credits", snp_received));
    end
    grant_credits(2, 0, 0);
    drain("outbound credits");
  endtask

  // Every opcode in and out of the domain, with and without silent eviction
  task automatic test_translation(logic in_domain, logic silent, logic mei);
    regs_cp_table = reset_table(mei, 1'b0);
    regs_cp_table.policy.silent_evict = silent;
    regs_cp_table.reqmap[15] = '{valid: 1'b0, op: OP_EVICT};
    regs_cp_in_domain = in_domain;
    @(negedge clk);
    for (int unsigned opcode = 0; opcode < NUM_NATIVE_OPS; opcode++) begin
      req_tx_q.push_back(random_req(opcode));
    end
    demand_grant = 1'b1;
    drain($sformatf("translation domain %0d silent %0d mei %0d", in_domain, silent, mei));
  endtask

  // Grants of every state through the grant map, as responses and then as data, so
  // that the two error sources never wait on each other
  task automatic test_grant_map(logic mei);
    regs_cp_table = reset_table(mei, 1'b0);
    demand_grant  = 1'b1;
    @(negedge clk);
    for (int unsigned state = 0; state < 4; state++) begin
      crsp_t rsp;
      rsp       = random_rsp(RSPO_GRANT);
      rsp.state = state_e'(state);
      rsp_src_q.push_back(rsp);
      rsp       = random_rsp(RSPO_COMP);
      rsp.state = state_e'(state);
      rsp_src_q.push_back(rsp);
    end
    drain($sformatf("grant map responses mei %0d", mei));
    for (int unsigned state = 0; state < 4; state++) begin
      txn_t txn;
      txn = txn_t'($urandom());
      dat_src_q.push_back(random_dat(txn, 1'b0, state_e'(state)));
      dat_src_q.push_back(random_dat(txn, 1'b1, state_e'(state)));
    end
    drain($sformatf("grant map data mei %0d", mei));
  endtask

  // Tags naming no slice or tracker of the build, and unknown response kinds, are
  // dropped and recorded
  task automatic test_tag_errors();
    rsp_in_t rsp;
    dat_in_t dat;
    for (int unsigned kind = 2; kind < 4; kind++) begin
      rsp = random_rsp_in();
      rsp.kind = rsp_in_e'(kind);
      rsp_tx_q.push_back(rsp);
      exp_err_q.push_back('{kind: PERR_OPCODE, info: rsp.htag, opcode: 4'(rsp.kind), channel: 3'd1});
      while (rsp_tx_q.size() != 0) @(negedge clk);
      void'(exp_rsp_in_q.pop_back());
      repeat (2) @(negedge clk);
    end
    if (NUM_SLICES < 4 || NUM_TRK < 64) begin
      rsp = random_rsp_in();
      rsp.htag.slice = slice_idx_t'(3);
      rsp_tx_q.push_back(rsp);
      exp_err_q.push_back('{kind: PERR_TAG, info: rsp.htag, opcode: 4'(rsp.kind), channel: 3'd1});
      while (rsp_tx_q.size() != 0) @(negedge clk);
      void'(exp_rsp_in_q.pop_back());
      dat = random_dat_in();
      dat.htag.trk = trk_idx_t'(63);
      dat_tx_q.push_back(dat);
      exp_err_q.push_back('{kind: PERR_TAG, info: dat.htag, opcode: 4'(dat.kind), channel: 3'd2});
      while (dat_tx_q.size() != 0) @(negedge clk);
      void'(exp_dat_in_q.pop_back());
    end
    rsp_tx_q.push_back(random_rsp_in());
    dat_tx_q.push_back(random_dat_in());
    drain("tag errors");
  endtask

  // A message with no credit is dropped and recorded, on every inbound channel.
  // A dropped request without granted owes nothing, and a dropped re-send with
  // granted set owes one give-back of its slice and class.
  task automatic test_credit_errors();
    native_req_t req;
    int unsigned seen_before;
    regs_cp_table = reset_table(1'b0, 1'b0);
    regs_cp_in_domain = 1'b1;

    // Fill the request buffer, then send one more, twice
    for (int unsigned round = 0; round < 2; round++) begin
      req_ready_pct = 0;
      fill_request_buffer(-1);
      seen_before = give_backs_seen;
      req = random_req(round == 0 ? 1 : 15);
      req.granted = 1'(round);
      drop_request(req);
      repeat (4) @(negedge clk);
      req_ready_pct = 100;
      drain("request credit error");
      expect_give_backs($sformatf("request credit error granted %0d", round), seen_before, round);
    end
    req_ready_pct = 0;

    // Same for data with the crossbar stalled
    dat_ready_pct = 0;
    for (int unsigned i = 0; i < DAT_DEPTH; i++) begin
      dat_tx_q.push_back(random_dat_in());
    end
    while (dat_tx_q.size() != 0) @(negedge clk);
    repeat (4) @(negedge clk);
    force_dat = 1'b1;
    dat_tx_q.push_back(random_dat_in());
    repeat (4) @(negedge clk);
    req_ready_pct = 100;
    dat_ready_pct = 100;
    drain("credit errors");
  endtask

  // Fill the request buffer with requests to one slice, or to any slice, so
  // that the cluster is left with no REQ credit
  task automatic fill_request_buffer(int slice);
    native_req_t req;
    while (cl_req_credits != int'(REQ_DEPTH)) @(negedge clk);
    for (int unsigned i = 0; i < REQ_DEPTH; i++) begin
      req = random_req(0);
      if (slice >= 0) begin
        req.addr = addr_in_slice(slice);
      end
      req_tx_q.push_back(req);
    end
    while (req_tx_q.size() != 0) @(negedge clk);
    repeat (4) @(negedge clk);
  endtask

  // Send a request that the cluster holds no credit for
  task automatic drop_request(native_req_t req);
    force_req = 1'b1;
    req_tx_q.push_back(req);
    while (req_tx_q.size() != 0) @(negedge clk);
  endtask

  task automatic expect_give_backs(string phase, int unsigned seen_before, int unsigned count);
    if (give_backs_seen - seen_before != count) begin
      report($sformatf("%s: %0d give-backs, expected %0d", phase, give_backs_seen - seen_before,
                       count));
    end
  endtask

  // Refused requests wait while the local response queue is full, and keep their order
  task automatic test_local_queue_full();
    int unsigned taken_start;
    native_req_t req;
    demand_grant = 1'b0;
    regs_cp_table = reset_table(1'b0, 1'b0);
    regs_cp_in_domain = 1'b1;
    for (int unsigned i = 0; i < 4; i++) begin
      req = random_req(12 + i);
      req.granted = 1'b0;
      req_tx_q.push_back(req);
    end
    req_tx_q.push_back(random_req(2));
    taken_start = req_counted;
    repeat (30) @(negedge clk);
    if (req_counted - taken_start != 2) begin
      report($sformatf("%0d requests taken with the local queue full", req_counted - taken_start));
    end
    if (exp_req_q.size() != 1) begin
      report("request behind a waiting refusal was not held");
    end
    demand_grant = 1'b1;
    drain("local queue full");
  endtask

  // A re-send with granted set that is answered here also goes to the crossbar
  // as a give-back, for each kind of refusal and for a silent eviction, and a
  // refusal without granted set does not. The request leaves the buffer only
  // when the local queue and the crossbar both take it.
  task automatic test_give_back();
    native_req_t req;
    int unsigned seen_before;
    int unsigned counted_before;
    string       name;
    demand_grant = 1'b1;
    for (int unsigned kind = 0; kind < 4; kind++) begin
      for (int unsigned granted = 0; granted < 2; granted++) begin
        regs_cp_table = reset_table(1'b0, 1'b0);
        regs_cp_in_domain = 1'b1;
        case (kind)
          0: begin
            name = "OPCODE";
            req  = random_req(15);
          end
          1: begin
            name = "DOMAIN";
            regs_cp_in_domain = 1'b0;
            req = random_req(1);
          end
          2: begin
            name = "ATOMIC";
            req = random_req(8, 1'b1);
            req.size = 3'd1;
          end
          default: begin
            name = "silent EVICT";
            regs_cp_table.policy.silent_evict = 1'b1;
            req = random_req(5);
          end
        endcase
        req.granted = 1'(granted);
        seen_before = give_backs_seen;
        give_backs_due = 0;
        @(negedge clk);

        // With the crossbar stalled only a request without granted is answered
        req_ready_pct = 0;
        req_tx_q.push_back(req);
        counted_before = req_counted;
        repeat (12) @(negedge clk);
        if (granted) begin
          if (exp_local_q.size() != 1 || req_counted != counted_before) begin
            report($sformatf("%s give-back: answered before the crossbar took it", name));
          end
        end else if (exp_local_q.size() != 0 || req_counted != counted_before + 1) begin
          report($sformatf("%s refusal without granted waits for the crossbar", name));
        end
        req_ready_pct = 100;
        drain($sformatf("give-back %s granted %0d", name, granted));
        if (give_backs_seen - seen_before != granted || give_backs_due != granted) begin
          report($sformatf("%s granted %0d: %0d give-backs sent, %0d expected", name, granted,
                           give_backs_seen - seen_before, granted));
        end
      end
    end

    // With the local queue full the give-back waits as well
    regs_cp_table = reset_table(1'b0, 1'b0);
    regs_cp_in_domain = 1'b1;
    demand_grant = 1'b0;
    @(negedge clk);
    for (int unsigned i = 0; i < 2; i++) begin
      req = random_req(14);
      req.granted = 1'b0;
      req_tx_q.push_back(req);
    end
    req = random_req(15);
    req.granted = 1'b1;
    req_tx_q.push_back(req);
    seen_before = give_backs_seen;
    repeat (20) @(negedge clk);
    if (give_backs_seen != seen_before) begin
      report("give-back sent while the local queue was full");
    end
    demand_grant = 1'b1;
    drain("give-back behind a full local queue");
    if (give_backs_seen - seen_before != 1) begin
      report($sformatf("%0d give-backs behind a full local queue, expected 1",
                       give_backs_seen - seen_before));
    end
  endtask

  // Granted re-sends dropped for want of a REQ credit owe give-backs by slice and
  // class. Each goes to the crossbar ahead of the buffer head, the types take
  // turns, a count stops at NUM_TRK, and a link loss forgets them.
  task automatic test_owed_give_backs();
    native_req_t req;
    int unsigned seen_before;
    int unsigned blocked;
    int unsigned drops;
    int unsigned kinds[$];
    int          kind;
    int          other_kind;
    int unsigned kept;
    int unsigned lost;
    int          waited_for;
    regs_cp_table = reset_table(1'b0, 1'b0);
    regs_cp_in_domain = 1'b1;
    blocked = NUM_SLICES - 1;

    // Many drops of one slice and class behind a stalled crossbar
    req_ready_pct = 0;
    fill_request_buffer(-1);
    seen_before = give_backs_seen;
    req = random_req(0);
    req.granted = 1'b1;
    drops = $urandom_range(2, 8);
    for (int unsigned i = 0; i < drops; i++) begin
      req.addr = addr_in_slice(0);
      req.txn  = txn_t'($urandom());
      drop_request(req);
    end
    repeat (4) @(negedge clk);
    req_ready_pct = 100;
    drain("owed give-backs of one slice and class");
    expect_give_backs("owed give-backs of one slice and class", seen_before, drops);

    // Every slice and class once, in random order, then more at random, all
    // behind a stalled crossbar and then given back in turns
    req_ready_pct = 0;
    fill_request_buffer(-1);
    seen_before = give_backs_seen;
    for (int unsigned i = 0; i < NUM_OWED; i++) kinds.push_back(i);
    kinds.shuffle();
    for (int unsigned i = 0; i < 24; i++) kinds.push_back($urandom_range(NUM_OWED - 1));
    foreach (kinds[i]) begin
      drop_request(owed_req(kinds[i], $urandom_range(15)));
    end
    repeat (4) @(negedge clk);
    req_ready_pct = 50;
    drain("owed give-backs of every slice and class");
    expect_give_backs("owed give-backs of every slice and class", seen_before, kinds.size());
    req_ready_pct = 100;

    // The owed give-back waits for the full crossbar queue of its slice, and the
    // buffer head, whose own queue has room, waits behind it
    req_ready_pct = 0;
    fill_request_buffer(1);
    slice_full[0] = 1'b1;
    req = random_req(0);
    req.addr = addr_in_slice(0);
    req.granted = 1'b1;
    seen_before = give_backs_seen;
    drop_request(req);
    req_ready_pct = 100;
    repeat (20) @(negedge clk);
    if (give_backs_seen != seen_before || exp_req_q.size() != REQ_DEPTH) begin
      report($sformatf("%0d give-backs and %0d requests passed a full slice queue",
                       give_backs_seen - seen_before, REQ_DEPTH - exp_req_q.size()));
    end
    slice_full = '0;
    drain("owed give-back to a full slice queue");
    expect_give_backs("owed give-back to a full slice queue", seen_before, 1);

    // One type dropped in every cycle does not hold back another with one drop
    slice_full[blocked] = 1'b1;
    fill_request_buffer(blocked);
    seen_before = give_backs_seen;
    owed_log.delete();
    for (int unsigned i = 0; i < 32; i++) begin
      req = random_req(0);
      req.addr = addr_in_slice(0);
      req.qos = (i == 8) ? qos_t'(NUM_QOS - 1) : qos_t'(0);
      req.granted = 1'b1;
      req_tx_q.push_back(req);
    end
    force_req_all = 1'b1;
    while (req_tx_q.size() != 0) @(negedge clk);
    force_req_all = 1'b0;
    repeat (4) @(negedge clk);
    waited_for = -1;
    foreach (owed_log[i]) begin
      if (waited_for < 0 && owed_log[i] == NUM_QOS - 1) waited_for = i;
    end
    if (waited_for < 0 || waited_for > 8 + NUM_OWED) begin
      report($sformatf("slice 0 class %0d given back after %0d others, expected at most %0d",
                       NUM_QOS - 1, waited_for, 8 + NUM_OWED));
    end
    slice_full = '0;
    drain("owed give-backs of a type dropped in every cycle");
    expect_give_backs("owed give-backs of a type dropped in every cycle", seen_before, 32);

    // A drop in the cycle of a take goes next when it comes sooner after the
    // taken type than every other count: classes 0 and 3 wait, and class 1 is
    // dropped as class 0 is taken
    req_ready_pct = 0;
    fill_request_buffer(-1);
    seen_before = give_backs_seen;
    owed_log.delete();
    for (int unsigned qos = 0; qos < NUM_QOS; qos += NUM_QOS - 1) begin
      req = random_req(0);
      req.addr = addr_in_slice(0);
      req.qos = qos_t'(qos);
      req.granted = 1'b1;
      drop_request(req);
    end
    repeat (4) @(negedge clk);
    req.qos = qos_t'(1);
    #1;
    req_ready_pct  = 100;
    req_ready_roll = 1'b1;
    drive_request(req);
    drain("owed give-back dropped as another is taken");
    expect_give_backs("owed give-back dropped as another is taken", seen_before, 3);
    if (owed_log.size() != 3 || owed_log[0] != 0 || owed_log[1] != 1
        || owed_log[2] != int'(NUM_QOS - 1)) begin
      report($sformatf("owed give-backs of classes %p, expected 0, 1 and %0d", owed_log,
                       NUM_QOS - 1));
    end

    // Drops of random types in every cycle while the crossbar takes at random,
    // so that drops and takes meet in one cycle
    slice_full[blocked] = 1'b1;
    fill_request_buffer(blocked);
    seen_before = give_backs_seen;
    req_ready_pct = 50;
    for (int unsigned i = 0; i < 160; i++) begin
      req = random_req(0);
      req.addr = addr_in_slice($urandom_range(blocked - 1));
      req.granted = 1'b1;
      req_tx_q.push_back(req);
    end
    force_req_all = 1'b1;
    while (req_tx_q.size() != 0) @(negedge clk);
    force_req_all = 1'b0;
    repeat (4) @(negedge clk);
    req_ready_pct = 100;
    slice_full = '0;
    drain("owed give-backs dropped and taken at random");
    expect_give_backs("owed give-backs dropped and taken at random", seen_before, 160);

    // A count stops at NUM_TRK
    req_ready_pct = 0;
    fill_request_buffer(-1);
    seen_before = give_backs_seen;
    kind = $urandom_range(NUM_OWED - 1);
    for (int unsigned i = 0; i < NUM_TRK + 3; i++) drop_request(owed_req(kind));
    repeat (4) @(negedge clk);
    req_ready_pct = 100;
    drain("owed give-backs past the limit");
    expect_give_backs("owed give-backs past the limit", seen_before, NUM_TRK);

    // A drop at a full count is kept only when the crossbar takes a give-back of
    // its own type in that cycle. One give-back of another type is offered first
    // and the full type waits behind it. Drops with nothing taken and a drop as
    // the other type is taken are lost, and then drops as the full type is taken
    // are kept. The kept drops come last, so that no later drop can make up for
    // one that was lost.
    req_ready_pct = 0;
    fill_request_buffer(-1);
    seen_before = give_backs_seen;
    owed_log.delete();
    kind = $urandom_range(NUM_OWED - 1);
    other_kind = (kind + $urandom_range(1, NUM_OWED - 1)) % NUM_OWED;
    kept = $urandom_range(2, 5);
    lost = $urandom_range(1, 3);
    drop_request(owed_req(other_kind));
    for (int unsigned i = 0; i < NUM_TRK; i++) drop_request(owed_req(kind));
    @(negedge clk);
    expect_full_count("drops to a full count", kind, other_kind, 1);
    if (!(u_dut.owed_valid && int'(cp_xbar_req.addr[LINE_OFFSET_W+:SLICE_W]) * NUM_QOS
          + int'(cp_xbar_req.qos) == int'(other_kind))) begin
      report($sformatf("owed give-back of type %0d is not offered ahead of the full type %0d",
                       other_kind, kind));
    end

    for (int unsigned i = 0; i < lost; i++) drop_request(owed_req(kind));
    repeat (4) @(negedge clk);
    expect_full_count("drops at a full count without a take", kind, other_kind, 1);
    expect_give_backs("drops at a full count without a take", seen_before, 0);

    #1;
    req_ready_roll = 1'b1;
    drive_request(owed_req(kind));
    @(negedge clk);
    expect_full_count("drop at a full count with a take of another type", kind, other_kind, 0);
    expect_give_backs("drop at a full count with a take of another type", seen_before, 1);

    for (int unsigned i = 0; i < kept; i++) begin
      #1;
      req_ready_roll = 1'b1;
      drive_request(owed_req(kind));
      @(negedge clk);
    end
    expect_full_count("drops at a full count with takes of their type", kind, other_kind, 0);
    expect_give_backs("drops at a full count with takes of their type", seen_before, kept + 1);
    req_ready_pct = 100;
    drain("drops at a full count");
    expect_give_backs("drops at a full count", seen_before, NUM_TRK + kept + 1);
    foreach (owed_log[i]) begin
      if (owed_log[i] != ((i == 0) ? other_kind : kind)) begin
        report($sformatf("owed give-back %0d of type %0d, expected %0d and then %0d only", i,
                         owed_log[i], other_kind, kind));
        break;
      end
    end

    // A refusal answered here waits behind an owed give-back as well. With no
    // RSP credit the local queue fills and the buffer behind it, and once
    // credits come only the queue's own answers leave before the give-back.
    demand_grant = 1'b0;
    slice_full[blocked] = 1'b1;
    while (cl_req_credits != int'(REQ_DEPTH)) @(negedge clk);
    for (int i = 0; i < int'(REQ_DEPTH + LOCAL_RSP_DEPTH) + rsp_granted - rsp_received; i++) begin
      req = random_req(15);
      req.granted = 1'b0;
      req_tx_q.push_back(req);
    end
    while (req_tx_q.size() != 0) @(negedge clk);
    repeat (4) @(negedge clk);
    req = random_req(0);
    req.addr = addr_in_slice(blocked);
    req.granted = 1'b1;
    drop_request(req);
    demand_grant = 1'b1;
    repeat (20) @(negedge clk);
    if (exp_local_q.size() != REQ_DEPTH) begin
      report($sformatf("%0d refusals wait behind an owed give-back, expected %0d",
                       exp_local_q.size(), REQ_DEPTH));
    end
    slice_full = '0;
    drain("refusals behind an owed give-back");

    // Counts still owed when the link falls are dropped with it
    slice_full[blocked] = 1'b1;
    fill_request_buffer(blocked);
    for (int unsigned i = 0; i < 3; i++) begin
      req = random_req(0);
      req.addr = addr_in_slice(blocked);
      req.granted = 1'b1;
      drop_request(req);
    end
    repeat (4) @(negedge clk);
    seen_before = give_backs_seen;
    cl_hn_link_ack = 1'b0;
    ignore_errors  = 1'b1;
    @(negedge clk);
    forget();
    slice_full = '0;
    expect_level("link_up after a drop with give-backs owed", cp_regs_link_up, 1'b0);
    bring_up("owed give-backs after a link loss", 1'b1);
    forget();
    ignore_errors = 1'b0;
    for (int unsigned i = 0; i < 4; i++) begin
      req = random_req(0);
      req.addr = addr_in_slice(blocked);
      req_tx_q.push_back(req);
    end
    drain("owed give-backs after a link loss");
    expect_give_backs("owed give-backs after a link loss", seen_before, 0);

    // The first drop of the new link brings its own give-back and nothing older
    req_ready_pct = 0;
    fill_request_buffer(-1);
    req = random_req(0);
    req.granted = 1'b1;
    drop_request(req);
    repeat (4) @(negedge clk);
    req_ready_pct = 100;
    drain("owed give-back of a new link");
    expect_give_backs("owed give-back of a new link", seen_before, 1);
  endtask

  // A granted re-send of an owed give-back type, by its index
  function automatic native_req_t owed_req(int unsigned kind, int unsigned opcode = 0);
    native_req_t req;
    req         = random_req(opcode);
    req.addr    = addr_in_slice(kind / NUM_QOS);
    req.qos     = qos_t'(kind % NUM_QOS);
    req.granted = 1'b1;
    return req;
  endfunction

  // The scoreboard holds a full count of one type and the given count of another
  task automatic expect_full_count(string phase, int unsigned kind, int unsigned other_kind,
                                   int unsigned other_count);
    if (owed_due[kind / NUM_QOS][kind % NUM_QOS] != NUM_TRK
        || owed_due[other_kind / NUM_QOS][other_kind % NUM_QOS] != other_count
        || owed_total() != NUM_TRK + other_count) begin
      report($sformatf("%s: scoreboard owes %0d of type %0d and %0d in all, expected %0d and %0d",
                       phase, owed_due[kind / NUM_QOS][kind % NUM_QOS], kind, owed_total(), NUM_TRK,
                       NUM_TRK + other_count));
    end
  endtask

  // Put a request on the link in this cycle, bypassing the credit count
  task automatic drive_request(native_req_t req);
    cl_hn_req_valid = 1'b1;
    cl_hn_req       = req;
    req_forced      = 1'b1;
    exp_err_q.push_back('{kind: PERR_CREDIT, info: req.txn, opcode: req.opcode, channel: 3'd0});
  endtask

  // A granted re-send without a REQ credit in the last cycle before the
  // acknowledge falls, in the first cycle with it low and in the first cycle
  // of the next link, with the crossbar ready and not ready. Only the first
  // is counted, the crossbar may take its give-back while the LINK_UP flop is
  // still set, and from the next cycle on nothing is offered to it.
  task automatic test_owed_link_edges();
    native_req_t req;
    int unsigned seen_before;
    int unsigned blocked;
    blocked = NUM_SLICES - 1;
    regs_cp_table = reset_table(1'b0, 1'b0);
    regs_cp_in_domain = 1'b1;
    demand_grant = 1'b1;
    for (int unsigned edge_cycle = 0; edge_cycle < 3; edge_cycle++) begin
      for (int unsigned ready = 0; ready < 2; ready++) begin
        slice_full[blocked] = 1'b1;
        req_ready_pct = 100;
        fill_request_buffer(blocked);
        req_ready_pct = ready ? 100 : 0;
        req = random_req(0);
        req.addr = addr_in_slice(0);
        req.granted = 1'b1;
        seen_before = give_backs_seen;
        ignore_errors = 1'b1;
        @(negedge clk);
        #1;
        if (edge_cycle == 0) begin
          drive_request(req);
          @(negedge clk);
          #1;
        end
        cl_hn_link_ack = 1'b0;
        if (edge_cycle == 1) begin
          drive_request(req);
        end
        @(negedge clk);
        quiet_xbar = 1'b1;
        forget();
        slice_full = '0;
        while (!hn_cl_link_req) @(negedge clk);
        repeat ($urandom_range(3)) @(negedge clk);
        #1;
        cl_hn_link_ack = 1'b1;
        if (edge_cycle == 2) begin
          drive_request(req);
        end
        repeat (REQ_DEPTH + 20) @(negedge clk);
        quiet_xbar = 1'b0;
        forget();
        ignore_errors = 1'b0;
        expect_give_backs($sformatf("drop at link edge %0d ready %0d", edge_cycle, ready),
                          seen_before, (edge_cycle == 0 && ready) ? 1 : 0);
        check_held_credits($sformatf("drop at link edge %0d ready %0d", edge_cycle, ready));
      end
    end
    req_ready_pct = 100;
  endtask

  // The cluster resets alone: credits and buffers go both ways, then the link returns
  task automatic test_cluster_reset();
    int unsigned waited;
    int          snoops_start;
    demand_grant = 1'b0;
    regs_cp_table = reset_table(1'b0, 1'b0);
    regs_cp_in_domain = 1'b1;
    req_ready_pct = 0;
    grant_credits(5, 5, 5);
    for (int unsigned i = 0; i < 4; i++) begin
      req_tx_q.push_back(random_req(0));
    end
    while (req_tx_q.size() != 0) @(negedge clk);
    repeat (3) @(negedge clk);

    cl_hn_link_ack = 1'b0;
    regs_cp_link_hold = 1'b1;
    @(negedge clk);
    expect_level("link_req after ack loss", hn_cl_link_req, 1'b0);
    expect_level("link_up after ack loss", cp_regs_link_up, 1'b0);
    forget();
    req_ready_pct = 100;

    // The link request stays low while the register block holds it
    repeat (30) begin
      @(negedge clk);
      expect_level("link_req while held", hn_cl_link_req, 1'b0);
    end
    regs_cp_link_hold = 1'b0;
    waited = 0;
    while (!hn_cl_link_req && waited < 40) begin
      @(negedge clk);
      waited++;
      if (cp_xbar_req_valid) begin
        report("request forwarded while the link was down");
      end
    end
    bring_up("cluster reset");

    // No credit survives: snoops wait for new ones, old requests are gone
    snoops_start = snp_received;
    snp_src_q.push_back(random_snp());
    repeat (20) @(negedge clk);
    if (snp_src_q.size() != 1 || snp_received != snoops_start) begin
      report("snoop sent on a credit from before the cluster reset");
    end
    demand_grant = 1'b1;
    drain("cluster reset");
  endtask

  // The home resets in mid-traffic while the cluster keeps its acknowledge high
  task automatic test_home_reset();
    demand_grant = 1'b0;
    regs_cp_table = reset_table(1'b0, 1'b0);
    regs_cp_in_domain = 1'b1;
    grant_pct = 50;
    for (int unsigned i = 0; i < 40; i++) begin
      req_tx_q.push_back(random_req($urandom_range(11)));
      rsp_tx_q.push_back(random_rsp_in());
      snp_src_q.push_back(random_snp());
    end
    repeat (15) @(negedge clk);
    #2 rst_n = 1'b0;
    regs_cp_init_done = 1'b0;
    grant_pct = 0;
    @(negedge clk);
    forget();
    rst_n = 1'b1;
    repeat (10) @(negedge clk);
    regs_cp_init_done = 1'b1;
    repeat (40) @(negedge clk);
    expect_level("link_req with ack left high", hn_cl_link_req, 1'b0);
    expect_level("link_up with ack left high", cp_regs_link_up, 1'b0);
    cl_hn_link_ack = 1'b0;
    bring_up("home reset");

    // A request in the first cycle the credits allow
    req_tx_q.push_back(random_req(0));
    drain("home reset");
  endtask

  // A response in the first cycle of the link, before any credit
  task automatic test_early_response();
    cl_hn_link_ack = 1'b0;
    @(negedge clk);
    while (!hn_cl_link_req) @(negedge clk);
    cl_hn_link_ack = 1'b1;
    @(negedge clk);
    force_rsp = 1'b1;
    rsp_tx_q.push_back(random_rsp_in());
    repeat (REQ_DEPTH + 4) @(negedge clk);
    drain("early response");
  endtask

  // Messages in the first cycle of a link, before either side holds a credit,
  // are dropped and recorded as CREDIT on their channels, while the cluster's
  // credit pulses of that cycle count. The port holds no credit grant yet, so a
  // granted re-send dropped then owes no give-back.
  task automatic test_first_cycle_messages();
    native_req_t req;
    rsp_in_t     rsp;
    dat_in_t     dat;
    int          req_before;
    int          rsp_before;
    int          dat_before;
    regs_cp_table = reset_table(1'b0, 1'b0);
    regs_cp_in_domain = 1'b1;
    demand_grant = 1'b0;
    grant_pct = 0;
    cl_hn_link_ack = 1'b0;
    @(negedge clk);
    while (!hn_cl_link_req) @(negedge clk);
    repeat ($urandom_range(3)) @(negedge clk);
    req = random_req(0);
    req.granted = 1'b1;
    rsp = random_rsp_in();
    dat = random_dat_in();
    @(posedge clk);
    early_grant_now = 1'b1;
    @(negedge clk);
    #1;
    cl_hn_link_ack  = 1'b1;
    cl_hn_req_valid = 1'b1;
    cl_hn_req       = req;
    req_forced      = 1'b1;
    cl_hn_rsp_valid = 1'b1;
    cl_hn_rsp       = rsp;
    cl_hn_dat_valid = 1'b1;
    cl_hn_dat       = dat;
    exp_err_q.push_back('{kind: PERR_CREDIT, info: req.txn, opcode: req.opcode, channel: 3'd0});
    exp_err_q.push_back('{kind: PERR_CREDIT, info: rsp.htag, opcode: 4'(rsp.kind), channel: 3'd1});
    exp_err_q.push_back('{kind: PERR_CREDIT, info: dat.htag, opcode: 4'(dat.kind), channel: 3'd2});
    expect_level("link_req in the first cycle", hn_cl_link_req, 1'b1);
    expect_level("link_up flop in the first cycle", cp_regs_link_up, 1'b0);
    req_before = req_credit_pulses;
    rsp_before = rsp_credit_pulses;
    dat_before = dat_credit_pulses;
    @(negedge clk);
    expect_level("link_up after the first cycle", cp_regs_link_up, 1'b1);
    repeat (REQ_DEPTH + 3) @(negedge clk);
    if (req_credit_pulses - req_before != int'(REQ_DEPTH) || rsp_credit_pulses - rsp_before != int'(RSP_DEPTH)
        || dat_credit_pulses - dat_before != int'(DAT_DEPTH)) begin
      report($sformatf(
             "first cycle messages: credits after link up %0d %0d %0d",
             req_credit_pulses - req_before,
             rsp_credit_pulses - rsp_before,
             dat_credit_pulses - dat_before
             ));
    end
    check_held_credits("first cycle messages");
  endtask

  // One cycle of random traffic on every channel
  task automatic random_step(logic mei);
    @(negedge clk);
    if (req_tx_q.size() < 4 && roll(50)) begin
      req_tx_q.push_back(mei ? random_req($urandom_range(10), 1'b1) : random_req($urandom_range(15)
                         ));
    end
    if (rsp_tx_q.size() < 4 && roll(40)) begin
      rsp_tx_q.push_back(random_rsp_in());
    end
    if (dat_tx_q.size() < 4 && roll(40)) begin
      dat_tx_q.push_back(random_dat_in());
    end
    if (snp_src_q.size() < 2 && roll(30)) begin
      snp_src_q.push_back(random_snp());
    end
    if (rsp_src_q.size() < 2 && roll(30)) begin
      rsp_src_q.push_back(random_rsp(rsp_out_e'($urandom_range(5))));
    end
    if (dat_src_q.size() < 2 && roll(30)) begin
      state_e state;
      state = mei ? ST_UD : state_e'($urandom_range(3));
      dat_src_q.push_back(random_dat(txn_t'($urandom()), 1'($urandom()), state));
    end
  endtask

  task automatic random_traffic(logic mei, int unsigned cycles);
    regs_cp_table = reset_table(mei, 1'b0);
    regs_cp_table.policy.silent_evict = 1'b1;
    regs_cp_in_domain = 1'b1;
    demand_grant = 1'b0;
    grant_pct = 60;
    grant_limit = 3;
    send_pct = 70;
    req_ready_pct = 60;
    dat_ready_pct = 60;
    for (int unsigned cycle = 0; cycle < cycles; cycle++) begin
      random_step(mei);
    end
  endtask

  // Random traffic on every channel with random stalls. Only one error source is
  // active at a time, because a source that errs again before its first error is
  // reported loses the second one.
  task automatic test_random(logic mei);
    random_traffic(mei, RANDOM_CYCLES);
    drain($sformatf("random mei %0d", mei));
    grant_pct = 0;
    send_pct = 100;
    req_ready_pct = 100;
    dat_ready_pct = 100;
  endtask

  // Every credit the cluster granted can be used: offer exactly that many messages
  task automatic check_held_credits(string phase);
    demand_grant = 1'b0;
    grant_pct = 0;
    for (int i = 0; i < snp_granted - snp_received; i++) snp_src_q.push_back(random_snp());
    for (int i = 0; i < rsp_granted - rsp_received; i++) rsp_src_q.push_back(random_rsp(RSPO_COMP));
    for (int i = 0; i < dat_granted - dat_received; i++) begin
      dat_src_q.push_back(random_dat(txn_t'($urandom()), 1'b1, ST_UC));
    end
    repeat (20) @(negedge clk);
    if (snp_src_q.size() != 0 || rsp_src_q.size() != 0 || dat_src_q.size() != 0) begin
      report($sformatf(
             "%s: granted credits unused: %0d %0d %0d",
             phase,
             snp_src_q.size(),
             rsp_src_q.size(),
             dat_src_q.size()
             ));
    end
    drain(phase);
  endtask

  // The cluster drops its acknowledge in mid-traffic, again and again. What was in
  // flight is lost, and errors recorded before the drop may still be reported.
  task automatic test_link_drops();
    for (int unsigned drop = 0; drop < 12; drop++) begin
      random_traffic(drop[0], $urandom_range(20, 200));
      cl_hn_link_ack = 1'b0;
      ignore_errors  = 1'b1;
      @(negedge clk);
      forget();
      expect_level("link_up after a drop in traffic", cp_regs_link_up, 1'b0);
      grant_pct = 0;
      bring_up($sformatf("drop %0d", drop), 1'b1);
      forget();
      ignore_errors = 1'b0;
      check_held_credits($sformatf("drop %0d", drop));
    end
    test_random(1'b0);
  endtask

  // A wait that never ends fails the test
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    report("watchdog expired");
    $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    // A falling edge, so that a random start state is reset at once
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    cl_hn_link_ack = 1'b1;
    regs_cp_init_done = 1'b0;
    regs_cp_table = reset_table(1'b0, 1'b0);
    regs_cp_in_domain = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    test_reset_stale_ack();
    test_outbound_credits();
    test_translation(1'b1, 1'b0, 1'b0);
    test_translation(1'b0, 1'b0, 1'b0);
    test_translation(1'b1, 1'b1, 1'b0);
    test_translation(1'b1, 1'b0, 1'b1);
    test_translation(1'b0, 1'b1, 1'b1);
    test_grant_map(1'b0);
    test_grant_map(1'b1);
    test_tag_errors();
    test_credit_errors();
    test_local_queue_full();
    test_give_back();
    test_owed_give_backs();
    test_owed_link_edges();
    test_cluster_reset();
    test_home_reset();
    test_early_response();
    test_first_cycle_messages();
    test_random(1'b0);
    test_random(1'b1);
    test_link_drops();

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
