// Assertions of the caching-port adapter: link handshake, link rules and translation.
module ihn_cport_chk
  import ihn_pkg::*;
#(
    parameter  int unsigned PORT_ID      = 0,
    localparam int unsigned NUM_OWED     = NUM_SLICES * NUM_QOS,
    localparam int unsigned OWED_COUNT_W = $clog2(NUM_TRK + 1),
    localparam int unsigned OWED_TYPE_W  = SLICE_W + QOS_W
) (
    input logic                                                clk,
    input logic                                                rst_n,
    input logic                                                hn_cl_link_req,
    input logic                                                cl_hn_link_ack,
    input logic                                                hn_cl_req_credit,
    input logic                                                hn_cl_rsp_credit,
    input logic                                                hn_cl_dat_credit,
    input logic                                                hn_cl_snp_valid,
    input native_snp_msg_t                                     hn_cl_snp,
    input logic                                                hn_cl_rsp_valid,
    input logic                                                hn_cl_dat_valid,
    input logic                                                regs_cp_init_done,
    input table_t                                              regs_cp_table,
    input logic                                                regs_cp_in_domain,
    input logic                                                cp_regs_link_up,
    input logic                                                cp_regs_err,
    input prot_err_e                                           cp_regs_err_kind,
    input logic                                                cp_xbar_req_valid,
    input creq_t                                               cp_xbar_req,
    input logic                                                xbar_cp_req_ready,
    input logic                                                cp_xbar_rsp_valid,
    input rsp_in_t                                             cp_xbar_rsp,
    input logic                                                cp_xbar_dat_valid,
    input dat_in_t                                             cp_xbar_dat,
    input logic                                                xbar_cp_dat_ready,
    input logic                                                xbar_cp_snp_valid,
    input logic                                                xbar_cp_rsp_valid,
    input logic                                                xbar_cp_dat_valid,
    input logic                                                regs_cp_link_hold,
    input logic                                                cp_regs_req,
    input logic                                                cl_hn_req_valid,
    input logic                                                cl_hn_rsp_valid,
    input logic                                                cl_hn_dat_valid,
    input logic                                                req_credit_err,
    input logic                                                rsp_credit_err,
    input logic                                                dat_credit_err,
    input logic                                                local_push,
    input native_req_t                                         req_rx,
    input logic            [            1:0]                   link_state,
    input native_req_t                                         cl_hn_req,
    input logic                                                req_rx_ready,
    input logic            [   NUM_OWED-1:0][OWED_COUNT_W-1:0] owed_count,
    input logic            [   NUM_OWED-1:0][OWED_COUNT_W-1:0] owed_count_q,
    input logic                                                owed_valid,
    input logic            [OWED_TYPE_W-1:0]                   owed_type
);

  localparam logic [1:0] STATE_DOWN = 2'b00;
  localparam logic [1:0] STATE_ARMED = 2'b10;
  localparam logic [1:0] STATE_UP = 2'b11;

  logic dat_waiting;

  assign dat_waiting = cp_xbar_dat_valid && !xbar_cp_dat_ready;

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

  // LINK HANDSHAKE
  a_state_legal :
  assert property (link_state inside {STATE_DOWN, STATE_ARMED, STATE_UP});
  a_req_rise :
  assert property (reset_age >= 1 && $rose(hn_cl_link_req)
                   |-> $past(regs_cp_init_done && !cl_hn_link_ack));
  a_up_rise :
  assert property (reset_age >= 1 && $rose(cp_regs_link_up)
                   |-> $past(hn_cl_link_req && cl_hn_link_ack));
  a_up_needs_req :
  assert property (cp_regs_link_up |-> hn_cl_link_req);
  a_ack_loss :
  assert property (cp_regs_link_up && !cl_hn_link_ack |=> !hn_cl_link_req && !cp_regs_link_up);
  // No outbound message of the old session is left when the request rises
  a_req_rise_drained :
  assert property (reset_age >= 1 && $rose(hn_cl_link_req)
                   |-> $past(!regs_cp_link_hold && !xbar_cp_snp_valid
                   && !xbar_cp_rsp_valid && !xbar_cp_dat_valid));
  a_no_init_no_req :
  assert property (!regs_cp_init_done && !hn_cl_link_req |=> !hn_cl_link_req);

  // INBOUND CREDIT CHECK
  // The link is up from the cycle in which the home samples both handshake
  // signals high, and both sides start with no credit, so a message in that
  // cycle is dropped as a credit error. Outside the link nothing is checked.
  logic link_first;
  logic link_live;

  assign link_first = hn_cl_link_req && cl_hn_link_ack && !cp_regs_link_up;
  assign link_live  = link_first || cp_regs_link_up;

  a_first_cycle_credit :
  assert property (link_first |-> req_credit_err == cl_hn_req_valid
                   && rsp_credit_err == cl_hn_rsp_valid && dat_credit_err == cl_hn_dat_valid);
  a_credit_err_on_link :
  assert property (!link_live |-> !req_credit_err && !rsp_credit_err && !dat_credit_err);

  // NOTHING MOVES WHILE THE LINK IS DOWN
  a_quiet_credits :
  assert property (!cp_regs_link_up |-> !hn_cl_req_credit && !hn_cl_rsp_credit && !hn_cl_dat_credit);
  a_quiet_sends :
  assert property (!cp_regs_link_up |-> !hn_cl_snp_valid && !hn_cl_rsp_valid && !hn_cl_dat_valid);
  a_quiet_xbar :
  assert property (!cp_regs_link_up |-> !cp_xbar_req_valid && !cp_xbar_rsp_valid && !cp_xbar_dat_valid);

  // TRANSLATION
  a_req_source :
  assert property (cp_xbar_req_valid |-> cp_xbar_req.src == port_idx_t'(PORT_ID));
  a_req_domain :
  assert property (cp_xbar_req_valid && !cp_xbar_req.give_back && !regs_cp_in_domain
                   |-> !(cp_xbar_req.op inside {OP_READ_SHARED, OP_READ_UNIQUE, OP_CLEAN_UNIQUE,
                                                OP_WRITE_BACK, OP_EVICT}));
  a_req_silent :
  assert property (cp_xbar_req_valid && !cp_xbar_req.give_back && regs_cp_table.policy.silent_evict
                   |-> cp_xbar_req.op != OP_EVICT);
  // GIVE-BACKS
  // A request answered here goes to the crossbar as a give-back in the same
  // cycle exactly when it has granted set
  a_give_back_with_answer :
  assert property (local_push && !owed_valid
                   |-> req_rx.granted == (cp_xbar_req_valid && xbar_cp_req_ready));
  a_give_back_answered :
  assert property (cp_xbar_req_valid && xbar_cp_req_ready && cp_xbar_req.give_back && !owed_valid
                   |-> local_push && req_rx.granted);
  a_give_back_granted :
  assert property (cp_xbar_req_valid && cp_xbar_req.give_back |-> cp_xbar_req.granted);

  // An owed give-back is neither answered nor counted as a request
  a_req_counted :
  assert property (cp_xbar_req_valid && xbar_cp_req_ready |-> cp_regs_req == !owed_valid);

  a_snp_aligned :
  assert property (hn_cl_snp_valid |-> hn_cl_snp.addr[LINE_OFFSET_W-1:0] == '0);
  a_rsp_tag_range :
  assert property (cp_xbar_rsp_valid |-> int'(cp_xbar_rsp.htag.slice) < NUM_SLICES);
  a_dat_tag_range :
  assert property (cp_xbar_dat_valid |-> int'(cp_xbar_dat.htag.slice) < NUM_SLICES);
  a_dat_stable :
  assert property (dat_waiting |=> !cp_regs_link_up || (cp_xbar_dat_valid && $stable(cp_xbar_dat)));
  a_err_kind :
  assert property (cp_regs_err |-> cp_regs_err_kind != PERR_NONE);

  // OWED GIVE-BACKS
  // The expected counts step on what is seen at the link and the crossbar: a
  // granted request dropped without a credit while the link is up and its
  // acknowledge high adds one to its slice and class, an owed give-back taken
  // by the crossbar takes one away, and everything clears at the end of the
  // first cycle with the acknowledge low.
  function automatic int unsigned owed_index(addr_t addr, qos_t qos);
    return int'(slice_of(line_of(addr))) * NUM_QOS + int'(qos);
  endfunction

  logic [NUM_OWED-1:0][OWED_COUNT_W-1:0] owed_model_q;
  logic owed_drop_seen;
  logic owed_take_seen;
  int unsigned owed_drop_index;
  int unsigned owed_take_index;
  int owed_lowest;
  logic owed_valid_last_q;  // the offer of the previous cycle
  logic owed_take_last_q;
  logic [OWED_TYPE_W-1:0] owed_type_last_q;

  assign owed_drop_seen  = cp_regs_link_up && req_credit_err && cl_hn_req.granted;
  assign owed_take_seen  = owed_valid && cp_xbar_req_valid && xbar_cp_req_ready;
  assign owed_drop_index = owed_index(cl_hn_req.addr, cl_hn_req.qos);
  assign owed_take_index = owed_index(cp_xbar_req.addr, cp_xbar_req.qos);

  always_comb begin
    owed_lowest = -1;
    for (int index = NUM_OWED - 1; index >= 0; index--) begin
      if (owed_count[index] != '0) begin
        owed_lowest = index;
      end
    end
  end

  // First nonzero count after a type, in round robin
  function automatic int owed_next(logic [NUM_OWED-1:0][OWED_COUNT_W-1:0] counts, int after);
    for (int step = 1; step <= int'(NUM_OWED); step++) begin
      if (counts[(after + step) % NUM_OWED] != '0) return (after + step) % NUM_OWED;
    end
    return -1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_valid_last_q <= 1'b0;
      owed_take_last_q  <= 1'b0;
      owed_type_last_q  <= '0;
    end else begin
      owed_valid_last_q <= owed_valid;
      owed_take_last_q  <= owed_take_seen;
      owed_type_last_q  <= owed_type;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_model_q <= '0;
    end else begin
      for (int unsigned index = 0; index < NUM_OWED; index++) begin
        int count;
        count = int'(owed_model_q[index]);
        if (owed_drop_seen && owed_drop_index == index) count++;
        if (owed_take_seen && owed_take_index == index) count--;
        if (count > int'(NUM_TRK)) count = int'(NUM_TRK);
        if (!(cp_regs_link_up && cl_hn_link_ack)) count = 0;
        owed_model_q[index] <= OWED_COUNT_W'(count);
      end
    end
  end

  a_owed_step :
  assert property (owed_count == owed_model_q);
  a_owed_link_down :
  assert property (!cp_regs_link_up |-> owed_count == '0 && !owed_valid);

  // The count flops are read through the LINK_UP flop and clear a cycle after
  // it falls, so a stale flop would show only at the next link. They are
  // checked directly from the second cycle with the flop clear. Reset clears
  // them too, so the register starts set.
  logic owed_down_last_q;  // LINK_UP flop clear in the previous cycle

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      owed_down_last_q <= 1'b1;
    end else begin
      owed_down_last_q <= !cp_regs_link_up;
    end
  end

  a_owed_flops_clear :
  assert property (owed_down_last_q && !cp_regs_link_up |-> owed_count_q == '0);

  a_owed_offer_link :
  assert property (owed_valid |-> cp_regs_link_up);
  // An offer stands while any count is nonzero, and never for an empty count
  a_owed_register :
  assert property (owed_valid == (owed_lowest >= 0)
                   && (!owed_valid || owed_count[owed_type] != '0));
  // An offer stays until the crossbar takes it, and the next one is the first
  // nonzero count after it in round robin
  a_owed_kept :
  assert property (owed_valid && owed_valid_last_q && !owed_take_last_q
                   |-> owed_type == owed_type_last_q);
  a_owed_round_robin :
  assert property (owed_valid && owed_take_last_q
                   |-> int'(owed_type) == owed_next(owed_count, int'(owed_type_last_q)));
  a_owed_fields :
  assert property (owed_valid |-> cp_xbar_req_valid && cp_xbar_req.give_back && cp_xbar_req.granted
                   && cp_xbar_req.txn == '0 && cp_xbar_req.op == OP_READ_SHARED
                   && cp_xbar_req.src == port_idx_t'(PORT_ID)
                   && cp_xbar_req.addr == {LINE_ADDR_W'(owed_type[QOS_W+:SLICE_W]), LINE_OFFSET_W'(0)}
                   && cp_xbar_req.qos == owed_type[QOS_W-1:0]
                   && cp_xbar_req.size == '0 && cp_xbar_req.amo == AMO_SWAP);
  // The buffer head stays in the buffer while an owed give-back is offered
  a_owed_head_waits :
  assert property (owed_valid |-> !req_rx_ready && !local_push && !cp_regs_req);

endmodule

bind ihn_cport ihn_cport_chk #(
    .PORT_ID(PORT_ID)
) u_chk (
    .*,
    .link_state(link_state_q[1:0]),
    .owed_count  (u_owed.count),
    .owed_count_q(u_owed.count_q),
    .owed_type   (u_owed.offer_type_q)
);
