// Transaction trackers of one slice, with the outbound response queues.
module ihn_tracker
  import ihn_pkg::*;
  import ihn_trk_pkg::*;
#(
    parameter int unsigned SLICE_ID = 0
) (
    input logic clk,
    input logic rst_n,

    // Only the link state is read
    // verilator lint_off UNUSEDSIGNAL
    input slc_cfg_t regs_trk_cfg,
    // verilator lint_on UNUSEDSIGNAL

    // Allocation and reruns
    output trk_vec_t trk_arb_free,
    input  logic     arb_trk_alloc_valid,
    input  trk_idx_t arb_trk_alloc_idx,
    input  creq_t    arb_trk_alloc_req,
    output logic     trk_arb_rerun_valid,
    output trk_idx_t trk_arb_rerun_idx,
    output creq_t    trk_arb_rerun_req,
    input  logic     arb_trk_rerun_ready,

    // Retry and credit-grant responses from the arbiter
    input  logic      arb_trk_rsp_valid,
    input  port_idx_t arb_trk_rsp_port,
    input  crsp_t     arb_trk_rsp,
    output port_vec_t trk_arb_rsp_ready,

    // Locked ways for the set in s1
    // verilator lint_off UNUSEDSIGNAL
    input pipe_op_t sf_op_s1,  // only the set is read
    // verilator lint_on UNUSEDSIGNAL
    output way_vec_t trk_sf_locked_ways_s1,

    // Flow start in s4
    input trk_start_t dec_trk_start_s4,

    // Hazard unit
    input  trk_vec_t  haz_trk_wake,
    output logic      trk_haz_release_valid,
    output trk_idx_t  trk_haz_release_idx,
    output logic      trk_haz_release_ack,    // moves its line to the comp-ack table
    output port_idx_t trk_haz_release_port,
    output logic      trk_haz_release_lock,
    output way_t      trk_haz_release_way,
    output logic      trk_haz_release_acked,
    output logic      trk_haz_victim_done_valid,
    output trk_idx_t  trk_haz_victim_done_idx,
    input  logic      haz_trk_ack_room,

    // Comp-ack table
    output cport_vec_t                  trk_haz_ack_valid,
    output trk_idx_t   [NUM_CPORTS-1:0] trk_haz_ack_trk,
    input  cport_vec_t                  haz_trk_ack_hit,
    input  trk_vec_t                    haz_trk_ack_held,
    input  cport_vec_t                  haz_trk_busy,
    input  ack_vec_t                    haz_trk_ack_lock,
    input  set_t       [NUM_ACK-1:0]    haz_trk_ack_lock_set,
    input  way_t       [NUM_ACK-1:0]    haz_trk_ack_lock_way,
    output trk_idx_t                    trk_haz_rerun_idx,
    input  line_addr_t                  haz_trk_rerun_line,
    output trk_idx_t                    trk_haz_rd_idx,
    input  line_addr_t                  haz_trk_rd_line,
    output trk_idx_t                    trk_haz_wr_idx,
    output logic                        trk_haz_wr_victim,
    input  line_addr_t                  haz_trk_wr_line,
    output trk_idx_t                    trk_haz_snp_idx,
    input  line_addr_t                  haz_trk_snp_line,
    input  line_addr_t                  haz_trk_release_line,
    output trk_idx_t                    trk_haz_recheck_idx,
    input  set_t                        haz_trk_recheck_set,
    output set_t                        trk_haz_mask_set,
    input  trk_vec_t                    haz_trk_mask_set_hit,
    input  trk_vec_t                    haz_trk_release_set_hit,
    input  trk_vec_t                    haz_trk_ack_rel_set_hit,
    output line_addr_t                  trk_haz_released_line,
    input  trk_vec_t                    haz_trk_released_hit,
    input  trk_vec_t                    haz_trk_ack_rel_line_hit,
    input  logic                        haz_trk_ack_rel_valid,
    input  logic                        haz_trk_ack_rel_lock,
    input  set_t                        haz_trk_ack_rel_set,
    input  way_t                        haz_trk_ack_rel_way,

    // Snoop engine
    output logic         trk_snp_req_valid,
    output snp_req_t     trk_snp_req,
    input  logic         snp_trk_req_ready,
    input  logic         snp_trk_done_valid,
    input  trk_idx_t     snp_trk_done_idx,
    input  snp_summary_t snp_trk_done,
    input  cport_vec_t   snp_trk_data_ports,
    input  cport_vec_t   [NUM_TRK-1:0] snp_trk_data_open,
    input  logic         snp_trk_dat_sink,  // the beat under check is taken and dropped

    // Memory interface
    output logic      trk_mem_rd_valid,
    output mem_req_t  trk_mem_rd,
    input  logic      mem_trk_rd_done_valid,
    input  mem_done_t mem_trk_rd_done,
    output logic      trk_mem_wr_valid,
    output mem_req_t  trk_mem_wr,
    input  logic      mem_trk_wr_ready,
    input  logic      mem_trk_wr_done_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  mem_done_t mem_trk_wr_done,        // write errors are reported by the memory interface
    // verilator lint_on UNUSEDSIGNAL

    // Data path
    input  logic          dp_trk_dat_check_valid,
    input  dp_dat_check_t dp_trk_dat_check,
    output logic          trk_dp_dat_ok,
    output logic          trk_dp_dat_spare,  // the beat goes to the spare line
    input  logic          dp_trk_dat_valid,
    input  dp_dat_event_t dp_trk_dat,
    input  trk_vec_t      dp_trk_dat_hit,        // the beat's tracker, one-hot
    input  logic          dp_trk_dat_spare,
    output logic          [NUM_TRK-1:0][1:0] trk_dp_lb_spare,  // kept beats in the spare line
    output logic          trk_dp_wr_cfg_valid,
    output dp_wr_cfg_t    trk_dp_wr_cfg,
    output logic          trk_dp_send_valid,
    output dp_send_t      trk_dp_send,
    input  port_vec_t     dp_trk_send_ready,
    input  logic          dp_trk_send_done_valid,
    input  trk_idx_t      dp_trk_send_done_idx,
    input  trk_idx_t      dp_trk_fwd_trk,
    output logic          trk_dp_fwd_ok,
    output dp_send_t      trk_dp_fwd,
    input  logic          dp_trk_fwd_done_valid,
    input  trk_idx_t      dp_trk_fwd_done_idx,
    input  logic          [NUM_IOPORTS-1:0] dp_trk_io_sent_valid,
    input  trk_idx_t      [NUM_IOPORTS-1:0] dp_trk_io_sent_idx,

    // Completion acknowledges from the caching ports
    input logic    [NUM_CPORTS-1:0] xbar_trk_rsp_valid,
    input rsp_in_t [NUM_CPORTS-1:0] xbar_trk_rsp,

    // Outbound responses
    output logic  [NUM_PORTS-1:0] slc_xbar_rsp_valid,
    output crsp_t [NUM_PORTS-1:0] slc_xbar_rsp,
    input  logic  [NUM_PORTS-1:0] xbar_slc_rsp_ready,

    output cport_vec_t       trk_regs_busy,
    output logic             trk_regs_dat_err,
    output port_idx_t        trk_regs_dat_err_port,
    output htag_t            trk_regs_dat_err_htag,
    output logic       [3:0] trk_regs_dat_err_kind,
    output cport_vec_t       trk_regs_ack_err_ports,
    output htag_t [NUM_CPORTS-1:0] trk_regs_ack_err_htag
);

  localparam int unsigned HISTORY = 5;  // cycles from the replay's s0 to its check


  localparam int unsigned PORT_SEL_W = $clog2(NUM_PORTS);

  function automatic logic port_in_range(port_idx_t port);
    return int'(port) < NUM_PORTS;
  endfunction

  // ENTRY OUTPUTS
  logic       [NUM_TRK-1:0]      entry_valid;
  trk_req_t   [NUM_TRK-1:0]      entry_req;
  logic       [NUM_TRK-1:0]      entry_rerun;
  way_vec_t   [NUM_TRK-1:0]      entry_locked;
  logic       [NUM_TRK-1:0]      entry_lock;
  way_t       [NUM_TRK-1:0]      entry_lock_way;
  logic       [NUM_TRK-1:0]      entry_snp;
  snp_req_t   [NUM_TRK-1:0]      entry_snp_req;
  logic       [NUM_TRK-1:0]      entry_rd;
  logic       [NUM_TRK-1:0]      entry_wr;
  logic       [NUM_TRK-1:0]      entry_wr_victim;
  logic       [NUM_TRK-1:0]      entry_lb_open_snoop;
  logic       [NUM_TRK-1:0]      entry_lb_open_write;
  cport_vec_t [NUM_TRK-1:0]      entry_snoop_due;
  logic       [NUM_TRK-1:0]      entry_write_due;
  logic       [NUM_TRK-1:0][1:0] entry_lb_closed;
  logic       [NUM_TRK-1:0]      entry_check_spare;
  dp_wr_cfg_t [NUM_TRK-1:0]      entry_wr_cfg;
  logic       [NUM_TRK-1:0]      entry_send;
  logic       [NUM_TRK-1:0]      entry_fwd_ok;
  dp_send_t   [NUM_TRK-1:0]      entry_send_req;
  logic       [NUM_TRK-1:0]      entry_rsp;
  crsp_t      [NUM_TRK-1:0]      entry_rsp_req;
  logic       [NUM_TRK-1:0]      entry_ack_wait;
  logic       [NUM_TRK-1:0]      entry_ack_only;
  logic       [NUM_TRK-1:0]      entry_release;
  logic       [NUM_TRK-1:0]      entry_vic_done;
  cport_vec_t [NUM_TRK-1:0]      entry_busy;

  // Read by the bound checker
  // verilator lint_off UNUSEDSIGNAL
  logic       [NUM_TRK-1:0]      entry_active;
  logic       [NUM_TRK-1:0]      entry_own_snp_wait;
  logic       [NUM_TRK-1:0]      entry_go_wait;
  logic       [NUM_TRK-1:0]      entry_write_open;
  logic       [NUM_TRK-1:0]      entry_send_open;
  logic       [NUM_TRK-1:0]      entry_wr_open;
  flow_e      [NUM_TRK-1:0]      entry_flow;
  logic       [NUM_TRK-1:0]      entry_own_xfer;
  logic       [NUM_TRK-1:0]      entry_vic_xfer;
  logic       [NUM_TRK-1:0]      entry_pending;
  state_e     [NUM_TRK-1:0]      entry_grant;
  // verilator lint_on UNUSEDSIGNAL

  assign trk_arb_free = trk_vec_t'(~entry_valid);

  // LINES
  // Each tracker's line is held in the pending-line CAM alone, which is read
  // at every pick and compares every tracker's set and line
  assign trk_haz_mask_set = sf_op_s1.set;

  // REQUESTERS WHOSE DESTINATION HAS ROOM
  // A tracker whose index an unacknowledged table line still names holds back
  // the messages that a COMP_ACK answers, so that one port never owes two
  // COMP_ACKs under one home tag.
  port_vec_t               rsp_room;
  port_vec_t               send_room;
  logic      [NUM_TRK-1:0] send_ready;
  logic      [NUM_TRK-1:0] rsp_ready;
  logic      [NUM_TRK-1:0] ack_hold;
  logic      [NUM_TRK-1:0] pick_hold;
  trk_vec_t                ack_held_q;

  // The send and response picks read the hold a cycle late, which keeps the
  // hazard unit's register off the paths to the send and write-mode outputs.
  // The hold rises two cycles after a move, long before a reused index can
  // have a send or a GRANT, and a late fall holds them for one more cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ack_held_q <= '0;
    end else begin
      ack_held_q <= haz_trk_ack_held;
    end
  end

  for (genvar trk = 0; trk < NUM_TRK; trk++) begin : g_room
    port_idx_t send_port;
    port_idx_t rsp_port;

    assign send_port = entry_send_req[trk].port;
    assign rsp_port = entry_req[trk].src;
    assign ack_hold[trk] = haz_trk_ack_held[trk] && (rsp_port < port_idx_t'(NUM_CPORTS));
    assign pick_hold[trk] = ack_held_q[trk] && (rsp_port < port_idx_t'(NUM_CPORTS));
    assign send_ready[trk] = entry_send[trk] && !pick_hold[trk] && port_in_range(
        send_port
    ) && send_room[PORT_SEL_W'(send_port)];
    assign rsp_ready[trk] = entry_rsp[trk] && port_in_range(
        rsp_port
    ) && rsp_room[PORT_SEL_W'(rsp_port)]
        && !(pick_hold[trk] && (entry_rsp_req[trk].kind == RSPO_GRANT));
  end

  // ARBITERS
  // verilator lint_off UNUSEDSIGNAL
  logic      [NUM_TRK-1:0] rerun_grant;  // the held offer takes precedence, so the index is used
  logic      [NUM_TRK-1:0] snp_grant;
  logic      [NUM_TRK-1:0] wr_grant;
  logic      [NUM_TRK-1:0] send_grant;  // the offer is held by its index
  // verilator lint_on UNUSEDSIGNAL
  trk_slot_t               rerun_pick;
  logic                    rerun_any;
  logic                    rerun_taken;
  trk_slot_t               snp_pick;
  logic                    snp_any;
  logic                    snp_taken;
  logic      [NUM_TRK-1:0] rd_grant;
  trk_slot_t               rd_pick;
  logic                    rd_any;
  trk_slot_t               wr_pick;
  logic                    wr_any;
  logic                    wr_taken;
  trk_slot_t               send_pick;
  logic                    send_any;
  logic      [NUM_TRK-1:0] rsp_grant;
  trk_slot_t               rsp_pick;
  logic                    rsp_any;
  logic      [NUM_TRK-1:0] release_grant;
  trk_slot_t               release_pick;
  logic                    release_any;
  logic      [NUM_TRK-1:0] release_or_move;
  logic                    line_release;
  logic      [NUM_TRK-1:0] vic_grant;
  trk_slot_t               vic_pick;
  logic                    vic_any;

  // The snoop offer is picked a cycle ahead from flops, leaving out the offer
  // in place, so no tracker logic sits in front of the snoop engine.
  logic     [NUM_TRK-1:0] snp_cand;
  logic     [NUM_TRK-1:0] snp_want_q;  // back-invalidation ready, seen a cycle late
  logic                   snp_offer_q;
  trk_slot_t              snp_offer_idx_q;
  snp_req_t               snp_offer_req_q;
  logic                   snp_load;

  always_comb begin
    snp_cand = snp_want_q;
    if (snp_offer_q) begin
      snp_cand[snp_offer_idx_q] = 1'b0;
    end
  end

  ihn_rr_arb #(
      .N(NUM_TRK)
  ) u_rerun_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (entry_rerun),
      .advance    (rerun_taken),
      .grant      (rerun_grant),
      .grant_idx  (rerun_pick),
      .grant_valid(rerun_any)
  );

  ihn_rr_arb #(
      .N(NUM_TRK)
  ) u_snp_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (snp_cand),
      .advance    (snp_load && snp_any),
      .grant      (snp_grant),
      .grant_idx  (snp_pick),
      .grant_valid(snp_any)
  );

  // The memory read is picked by the grouped search, because its index reads
  // the line out of the CAM on the way into the AR queue in the same cycle. The
  // order is the round robin of the other picks.
  logic [NUM_TRK-1:0] rd_above_q;  // trackers after the last read taken
  logic [NUM_TRK-1:0] rd_above_d;

  ihn_rr_pick #(
      .N(NUM_TRK)
  ) u_rd_pick (
      .req   (entry_rd),
      .above (rd_above_q),
      .found (rd_any),
      .idx   (rd_pick),
      .onehot(rd_grant)
  );

  assign rd_above_d = ~(rd_grant | (rd_grant - NUM_TRK'(1)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_above_q <= '1;
    end else if (rd_any) begin
      rd_above_q <= rd_above_d;
    end
  end

  ihn_rr_arb #(
      .N(NUM_TRK)
  ) u_wr_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (entry_wr),
      .advance    (wr_taken),
      .grant      (wr_grant),
      .grant_idx  (wr_pick),
      .grant_valid(wr_any)
  );

  ihn_rr_arb #(
      .N(NUM_TRK)
  ) u_send_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (send_ready),
      .advance    (send_any),
      .grant      (send_grant),
      .grant_idx  (send_pick),
      .grant_valid(send_any)
  );

  ihn_rr_arb #(
      .N(NUM_TRK)
  ) u_rsp_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (rsp_ready),
      .advance    (rsp_any),
      .grant      (rsp_grant),
      .grant_idx  (rsp_pick),
      .grant_valid(rsp_any)
  );

  // An ack-only tracker moves to the comp-ack table while it has room
  assign release_or_move = entry_release | (entry_ack_only & {NUM_TRK{haz_trk_ack_room}});

  ihn_rr_arb #(
      .N(NUM_TRK)
  ) u_release_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (release_or_move),
      .advance    (release_any),
      .grant      (release_grant),
      .grant_idx  (release_pick),
      .grant_valid(release_any)
  );

  ihn_rr_arb #(
      .N(NUM_TRK)
  ) u_vic_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (entry_vic_done),
      .advance    (vic_any),
      .grant      (vic_grant),
      .grant_idx  (vic_pick),
      .grant_valid(vic_any)
  );

  // CHANNELS OUT
  // An offer that is not taken stays the same until it is
  logic rerun_hold_q;
  trk_slot_t rerun_hold_idx_q;
  trk_slot_t rerun_idx;
  trk_slot_t snp_idx;
  logic wr_hold_q;
  trk_slot_t wr_hold_idx_q;
  trk_slot_t wr_idx;

  assign rerun_idx = rerun_hold_q ? rerun_hold_idx_q : rerun_pick;
  assign trk_arb_rerun_valid = rerun_hold_q || rerun_any;
  assign trk_arb_rerun_idx = trk_idx_t'(rerun_idx);
  assign trk_haz_rerun_idx = trk_idx_t'(rerun_idx);
  assign trk_arb_rerun_req = creq_of(entry_req[rerun_idx], haz_trk_rerun_line);
  assign rerun_taken = trk_arb_rerun_valid && arb_trk_rerun_ready;

  assign snp_idx = snp_offer_idx_q;
  assign trk_snp_req_valid = snp_offer_q;
  assign trk_snp_req = snp_offer_req_q;
  assign snp_taken = snp_offer_q && snp_trk_req_ready;
  assign snp_load = !snp_offer_q || snp_trk_req_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      snp_offer_q <= 1'b0;
      snp_want_q  <= '0;
    end else begin
      if (snp_load) begin
        snp_offer_q <= snp_any;
      end
      snp_want_q <= entry_snp & ~(snp_taken ? (NUM_TRK'(1) << snp_offer_idx_q) : '0);
    end
  end

  always_ff @(posedge clk) begin
    if (snp_load && snp_any) begin
      snp_offer_idx_q <= snp_pick;
      snp_offer_req_q <= '{
          trk: entry_snp_req[snp_pick].trk,
          op: entry_snp_req[snp_pick].op,
          targets: entry_snp_req[snp_pick].targets,
          line: haz_trk_snp_line
      };
    end
  end

  assign trk_mem_rd_valid = rd_any;
  assign trk_haz_snp_idx = trk_idx_t'(snp_pick);
  assign trk_haz_rd_idx = trk_idx_t'(rd_pick);
  assign trk_mem_rd = '{trk: trk_idx_t'(rd_pick), line: haz_trk_rd_line};

  assign wr_idx = wr_hold_q ? wr_hold_idx_q : wr_pick;
  assign trk_mem_wr_valid = wr_hold_q || wr_any;
  assign trk_haz_wr_idx = trk_idx_t'(wr_idx);
  assign trk_haz_wr_victim = entry_wr_victim[wr_idx];
  assign trk_mem_wr = '{trk: trk_idx_t'(wr_idx), line: haz_trk_wr_line};
  assign wr_taken = trk_mem_wr_valid && mem_trk_wr_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rerun_hold_q <= 1'b0;
      wr_hold_q    <= 1'b0;
    end else begin
      rerun_hold_q <= trk_arb_rerun_valid && !arb_trk_rerun_ready;
      wr_hold_q    <= trk_mem_wr_valid && !mem_trk_wr_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (trk_arb_rerun_valid) begin
      rerun_hold_idx_q <= rerun_idx;
    end
    if (trk_mem_wr_valid) begin
      wr_hold_idx_q <= wr_idx;
    end
  end

  // SEND OFFER
  // The send is picked a cycle ahead into flops, so the data path's ready
  // reaches only the pick. The pick leaves out the port of the send on offer,
  // whose queue may fill with it, so every offer finds room in its queue.
  logic                    send_offer_q;
  trk_slot_t               send_offer_idx_q;
  port_vec_t               send_offer_port;
  logic      [NUM_TRK-1:0] send_taken;

  assign trk_dp_send_valid = send_offer_q && entry_send[send_offer_idx_q];
  assign trk_dp_send = entry_send_req[send_offer_idx_q];

  always_comb begin
    send_offer_port = '0;
    if (send_offer_q && port_in_range(trk_dp_send.port)) begin
      send_offer_port[PORT_SEL_W'(trk_dp_send.port)] = 1'b1;
    end
  end

  assign send_room = dp_trk_send_ready & ~send_offer_port;

  for (genvar trk = 0; trk < NUM_TRK; trk++) begin : g_send_taken
    assign send_taken[trk] = send_offer_q && (send_offer_idx_q == trk_slot_t'(trk))
        && entry_send[trk];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_offer_q <= 1'b0;
    end else begin
      send_offer_q <= send_any;
    end
  end

  always_ff @(posedge clk) begin
    if (send_any) begin
      send_offer_idx_q <= send_pick;
    end
  end

  // Forward flag and send record of the tracker whose memory data is in r1
  assign trk_dp_fwd_ok = entry_fwd_ok[trk_slot(dp_trk_fwd_trk)]
      && !ack_hold[trk_slot(dp_trk_fwd_trk)];
  assign trk_dp_fwd = entry_send_req[trk_slot(dp_trk_fwd_trk)];

  assign line_release = release_any && !entry_ack_only[release_pick];
  assign trk_haz_release_valid = release_any;
  assign trk_haz_release_idx = trk_idx_t'(release_pick);
  assign trk_haz_release_ack = entry_ack_only[release_pick];
  assign trk_haz_release_port = entry_req[release_pick].src;
  assign trk_haz_release_lock = entry_lock[release_pick];
  assign trk_haz_release_way = entry_lock_way[release_pick];
  assign trk_haz_victim_done_valid = vic_any;
  assign trk_haz_victim_done_idx = trk_idx_t'(vic_pick);

  // RESPONSE QUEUES
  port_vec_t flow_push;
  crsp_t     flow_rsp;
  port_idx_t flow_port;

  assign flow_rsp = entry_rsp_req[rsp_pick];
  assign flow_port = entry_req[rsp_pick].src;

  // The write mode leaves with the GO
  assign trk_dp_wr_cfg_valid = rsp_any && (flow_rsp.kind == RSPO_GO);
  assign trk_dp_wr_cfg = entry_wr_cfg[rsp_pick];

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_rsp_queue
    assign flow_push[port] = rsp_any && (flow_port == port_idx_t'(port));

    ihn_rsp_queue u_rsp_queue (
        .clk       (clk),
        .rst_n     (rst_n),
        .flow_valid(flow_push[port]),
        .flow_rsp  (flow_rsp),
        .flow_ready(rsp_room[port]),
        .arb_valid (arb_trk_rsp_valid && (arb_trk_rsp_port == port_idx_t'(port))),
        .arb_rsp   (arb_trk_rsp),
        .arb_ready (trk_arb_rsp_ready[port]),
        .out_valid (slc_xbar_rsp_valid[port]),
        .out_rsp   (slc_xbar_rsp[port]),
        .out_ready (xbar_slc_rsp_ready[port])
    );
  end

  // COMPLETION ACKNOWLEDGES
  // The comp-ack table is searched first. Only a COMP_ACK that finds no line
  // there goes to the tracker its home tag names.
  logic [NUM_CPORTS-1:0] ack_seen;
  logic [NUM_CPORTS-1:0] ack_ok;
  logic [NUM_CPORTS-1:0] answer_data;  // snoop answers with data, for the beat claims
  logic [NUM_CPORTS-1:0] answer_nodata;
  trk_slot_t [NUM_CPORTS-1:0] rsp_slot;
  logic [NUM_TRK-1:0] entry_ack_here;

  for (genvar port = 0; port < NUM_CPORTS; port++) begin : g_ack
    logic in_range;

    assign ack_seen[port] = xbar_trk_rsp_valid[port] && (xbar_trk_rsp[port].kind == RSPI_COMP_ACK);
    assign rsp_slot[port] = trk_slot(xbar_trk_rsp[port].htag.trk);
    assign in_range = (int'(xbar_trk_rsp[port].htag.trk) < NUM_TRK)
        && (xbar_trk_rsp[port].htag.slice == slice_idx_t'(SLICE_ID));
    assign trk_haz_ack_valid[port] = ack_seen[port] && in_range;
    assign trk_haz_ack_trk[port] = xbar_trk_rsp[port].htag.trk;
    assign ack_ok[port] = ack_seen[port] && in_range && !haz_trk_ack_hit[port]
        && entry_ack_wait[rsp_slot[port]] && (entry_req[rsp_slot[port]].src == port_idx_t'(port));
    assign answer_data[port] = xbar_trk_rsp_valid[port]
        && (xbar_trk_rsp[port].kind == RSPI_SNP_RESP) && xbar_trk_rsp[port].data && in_range;
    assign answer_nodata[port] = xbar_trk_rsp_valid[port]
        && (xbar_trk_rsp[port].kind == RSPI_SNP_RESP) && !xbar_trk_rsp[port].data && in_range;
  end

  // Snoop answers without data reach the entries a cycle later, which keeps
  // their decode off the paths from the response inputs
  logic      [NUM_CPORTS-1:0] nodata_valid_q;
  trk_slot_t [NUM_CPORTS-1:0] nodata_slot_q;

  for (genvar port = 0; port < NUM_CPORTS; port++) begin : g_nodata
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        nodata_valid_q[port] <= 1'b0;
      end else begin
        nodata_valid_q[port] <= answer_nodata[port];
      end
    end

    always_ff @(posedge clk) begin
      if (answer_nodata[port]) begin
        nodata_slot_q[port] <= rsp_slot[port];
      end
    end
  end

  assign trk_haz_release_acked = entry_ack_here[release_pick];

  // LOST SESSIONS
  // A beat reaches the check four cycles after it enters the slice, and the
  // port adapter and the crossbar drop a port's beats from the first cycle its
  // link is down. A beat whose port's link was down in any of those cycles
  // was sent in the lost session. It is dropped without a tag error, because
  // the forced completion has already closed its transfer or is closing it.
  localparam int unsigned INBOUND_DELAY = 4;

  cport_vec_t [INBOUND_DELAY-1:0] link_down_q;
  cport_vec_t                     lost_ports;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_down_q <= '1;
    end else begin
      link_down_q <= {link_down_q[INBOUND_DELAY-2:0], ~regs_trk_cfg.link_up};
    end
  end

  always_comb begin
    lost_ports = ~regs_trk_cfg.link_up;
    for (int unsigned age = 0; age < INBOUND_DELAY; age++) begin
      lost_ports = lost_ports | link_down_q[age];
    end
  end

  // INBOUND BEAT CHECK
  // A beat is taken only from a port that still owes this tracker snoop data, or
  // from the requester after GO, and only for a beat index that is not closed.
  // A target that answered without data owes none. The data path drops every
  // other beat. A snoop beat that is still owed, for an index that already
  // holds the beat of a port that answered with data, is dropped without a
  // tag error.
  trk_slot_t  check_slot;
  logic       check_in_range;
  cport_vec_t check_src_vec;
  logic       check_lost;
  logic       check_due;
  logic       check_closed;
  logic       check_ok;
  logic       check_bad;

  assign check_slot = trk_slot(dp_trk_dat_check.trk);
  assign check_in_range = (int'(dp_trk_dat_check.trk) < NUM_TRK);
  assign check_src_vec = (dp_trk_dat_check.src < port_idx_t'(NUM_CPORTS)) ?
      (cport_vec_t'(1) << dp_trk_dat_check.src) : '0;
  assign check_lost = |(check_src_vec & lost_ports);
  assign check_due = dp_trk_dat_check_valid && check_in_range
      && ((dp_trk_dat_check.kind == DATI_SNOOP) ?
          |(entry_snoop_due[check_slot] & snp_trk_data_open[check_slot] & check_src_vec)
          : (entry_write_due[check_slot] && (entry_req[check_slot].src == dp_trk_dat_check.src)));
  assign check_closed = entry_lb_closed[check_slot][dp_trk_dat_check.beat];
  assign check_ok = check_due && !check_closed && !check_lost;
  assign check_bad = dp_trk_dat_check_valid && !check_ok && !check_lost
      && !(check_due && (dp_trk_dat_check.kind == DATI_SNOOP));
  assign trk_dp_dat_ok = check_ok;
  assign trk_dp_dat_spare = entry_check_spare[check_slot];

  // INBOUND DATA BEATS
  // Beats that passed the check are gated again when they land, because a link
  // loss may close their transfer in between. Each entry reads its own bit of
  // the data path's one-hot of the beat's tracker, because the index would fan
  // out to every entry on the path into its state.
  logic     dat_in_range;
  trk_vec_t dat_here;

  assign dat_in_range = (int'(dp_trk_dat.trk) < NUM_TRK);

  for (genvar trk = 0; trk < NUM_TRK; trk++) begin : g_dat
    assign dat_here[trk] = dp_trk_dat_valid && dat_in_range && dp_trk_dat_hit[trk]
        && ((dp_trk_dat.kind == DATI_SNOOP) ? entry_lb_open_snoop[trk]
                                            : entry_lb_open_write[trk]);
  end

  // TAG ERRORS
  // Beats and acknowledges are reported apart, so a port with both in one cycle
  // counts two errors. A beat that the snoop engine sinks is no tag error.
  assign trk_regs_dat_err = check_bad && !snp_trk_dat_sink;
  assign trk_regs_dat_err_port = dp_trk_dat_check.src;
  assign trk_regs_dat_err_htag = '{slice: slice_idx_t'(SLICE_ID), trk: dp_trk_dat_check.trk};
  assign trk_regs_dat_err_kind = 4'(dp_trk_dat_check.kind);

  for (genvar port = 0; port < NUM_CPORTS; port++) begin : g_ack_err
    assign trk_regs_ack_err_ports[port] = ack_seen[port] && !ack_ok[port] && !haz_trk_ack_hit[port];
    assign trk_regs_ack_err_htag[port] = xbar_trk_rsp[port].htag;
  end

  // REPLAY WINDOW
  // A tracker of the set may release between the locked-way read in s1 and the
  // start in s4, and a way released in the op's s0 cycle still reads locked in s1,
  // because a released way is held for one more cycle. The releases of the last
  // five cycles are kept, and a replay compares its set with them in the cycle
  // after its start, so it cannot wait for a release that already happened.
  // Releases from then on reach it directly.
  logic      [HISTORY-1:0] history_valid_q;
  set_t      [HISTORY-1:0] history_set_q;
  logic      [HISTORY-1:0] ack_history_valid_q;  // comp-ack table releases
  set_t      [HISTORY-1:0] ack_history_set_q;
  set_t                    release_set;
  logic                    recheck_q;
  trk_slot_t               recheck_slot_q;
  set_t                    recheck_set;
  logic                    recheck_hit;

  assign release_set = set_of(haz_trk_release_line);
  assign trk_haz_recheck_idx = trk_idx_t'(recheck_slot_q);
  assign recheck_set = haz_trk_recheck_set;

  always_comb begin
    recheck_hit = 1'b0;
    for (int unsigned age = 0; age < HISTORY; age++) begin
      if (history_valid_q[age] && (history_set_q[age] == recheck_set)) begin
        recheck_hit = recheck_q;
      end
      if (ack_history_valid_q[age] && (ack_history_set_q[age] == recheck_set)) begin
        recheck_hit = recheck_q;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_valid_q <= '0;
      ack_history_valid_q <= '0;
      recheck_q <= 1'b0;
    end else begin
      history_valid_q <= {history_valid_q[HISTORY-2:0], line_release};
      ack_history_valid_q <= {ack_history_valid_q[HISTORY-2:0], haz_trk_ack_rel_valid};
      recheck_q <= dec_trk_start_s4.valid && (dec_trk_start_s4.flow == FLOW_REPLAY);
    end
  end

  always_ff @(posedge clk) begin
    history_set_q <= {history_set_q[HISTORY-2:0], release_set};
    ack_history_set_q <= {ack_history_set_q[HISTORY-2:0], haz_trk_ack_rel_set};
  end

  always_ff @(posedge clk) begin
    if (dec_trk_start_s4.valid) begin
      recheck_slot_q <= trk_slot(dec_trk_start_s4.trk);
    end
  end

  // LOCK HAND-OVER
  // A request woken by a release reruns without a pending-line check, so the way
  // of its line stays locked until its rerun leaves s0. The releasing tracker's
  // lock is held here for the cycle of the wake-up and then moves to the woken
  // one. A comp-ack table release arrives registered in that same cycle.
  logic                     released_q;
  set_t                     released_set_q;
  way_t                     released_way_q;
  line_addr_t               released_line_q;
  logic       [NUM_TRK-1:0] inherit;
  logic       [NUM_TRK-1:0] inherit_table;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      released_q <= 1'b0;
    end else begin
      released_q <= line_release && entry_lock[release_pick];
    end
  end

  always_ff @(posedge clk) begin
    if (release_any) begin
      released_set_q  <= release_set;
      released_way_q  <= entry_lock_way[release_pick];
      released_line_q <= haz_trk_release_line;
    end
  end

  assign trk_haz_released_line = released_line_q;

  for (genvar trk = 0; trk < NUM_TRK; trk++) begin : g_inherit
    assign inherit_table[trk] = haz_trk_wake[trk] && haz_trk_ack_rel_lock
        && haz_trk_ack_rel_line_hit[trk];
    assign inherit[trk] = (haz_trk_wake[trk] && released_q && haz_trk_released_hit[trk])
        || inherit_table[trk];
  end

  // ENTRIES
  for (genvar trk = 0; trk < NUM_TRK; trk++) begin : g_entry
    logic ack_here;
    logic io_sent_here;
    cport_vec_t answer_data_here;
    cport_vec_t answer_nodata_here;

    assign entry_ack_here[trk] = ack_here;

    always_comb begin
      ack_here = 1'b0;
      answer_data_here = '0;
      for (int unsigned port = 0; port < NUM_CPORTS; port++) begin
        if (ack_ok[port] && (rsp_slot[port] == trk_slot_t'(trk))) begin
          ack_here = 1'b1;
        end
        answer_data_here[port] = answer_data[port] && (rsp_slot[port] == trk_slot_t'(trk));
        answer_nodata_here[port] = nodata_valid_q[port]
            && (nodata_slot_q[port] == trk_slot_t'(trk));
      end
      io_sent_here = 1'b0;
      for (int unsigned io = 0; io < NUM_IOPORTS; io++) begin
        if (dp_trk_io_sent_valid[io] && (trk_slot(dp_trk_io_sent_idx[io]) == trk_slot_t'(trk))) begin
          io_sent_here = 1'b1;
        end
      end
    end

    ihn_tracker_entry #(
        .SLICE_ID(SLICE_ID),
        .INDEX   (trk)
    ) u_entry (
        .clk            (clk),
        .rst_n          (rst_n),
        .alloc_valid    (arb_trk_alloc_valid && (arb_trk_alloc_idx == trk_idx_t'(trk))),
        .alloc_req      (arb_trk_alloc_req),
        .start_valid    (dec_trk_start_s4.valid && (dec_trk_start_s4.trk == trk_idx_t'(trk))),
        .start          (dec_trk_start_s4),
        .replay_recheck (recheck_hit && (recheck_slot_q == trk_slot_t'(trk))),
        .wake           (haz_trk_wake[trk]),
        .inherit_valid  (inherit[trk]),
        .inherit_way    (inherit_table[trk] ? haz_trk_ack_rel_way : released_way_q),
        .release_valid  (line_release),
        .release_set_hit(haz_trk_release_set_hit[trk]),
        .ack_rel_valid  (haz_trk_ack_rel_valid),
        .ack_rel_set_hit(haz_trk_ack_rel_set_hit[trk]),
        .rerun_taken    (rerun_taken && (rerun_idx == trk_slot_t'(trk))),
        .link_up        (regs_trk_cfg.link_up),
        .valid          (entry_valid[trk]),
        .req            (entry_req[trk]),
        .rerun_req      (entry_rerun[trk]),
        .s1_set_hit     (haz_trk_mask_set_hit[trk]),
        .locked_ways    (entry_locked[trk]),
        .lock           (entry_lock[trk]),
        .lock_way       (entry_lock_way[trk]),
        .snp_done_valid (snp_trk_done_valid && (snp_trk_done_idx == trk_idx_t'(trk))),
        .snp_done       (snp_trk_done),
        .snp_done_ports (snp_trk_data_ports),
        .snp_answer_data(answer_data_here),
        .snp_no_data    (answer_nodata_here),
        .snp_req_valid  (entry_snp[trk]),
        .snp_req        (entry_snp_req[trk]),
        .snp_req_taken  (snp_taken && (snp_idx == trk_slot_t'(trk))),
        .rd_req_valid   (entry_rd[trk]),
        .rd_taken       (rd_grant[trk]),
        .rd_done_valid  (mem_trk_rd_done_valid && (mem_trk_rd_done.trk == trk_idx_t'(trk))),
        .rd_done_err    (mem_trk_rd_done.err),
        .wr_req_valid   (entry_wr[trk]),
        .wr_victim      (entry_wr_victim[trk]),
        .wr_taken       (wr_taken && (wr_idx == trk_slot_t'(trk))),
        .wr_done_valid  (mem_trk_wr_done_valid && (mem_trk_wr_done.trk == trk_idx_t'(trk))),
        .dat_valid      (dat_here[trk]),
        .dat            (dp_trk_dat),
        .dat_spare      (dp_trk_dat_spare),
        .lb_open_snoop  (entry_lb_open_snoop[trk]),
        .lb_open_write  (entry_lb_open_write[trk]),
        .snoop_due      (entry_snoop_due[trk]),
        .write_due      (entry_write_due[trk]),
        .lb_closed      (entry_lb_closed[trk]),
        .dat_claim      (check_ok && (check_slot == trk_slot_t'(trk))),
        .dat_check      (dp_trk_dat_check),
        .check_spare    (entry_check_spare[trk]),
        .lb_spare       (trk_dp_lb_spare[trk]),
        .wr_cfg         (entry_wr_cfg[trk]),
        .send_req_valid (entry_send[trk]),
        .send_req       (entry_send_req[trk]),
        .send_taken     (send_taken[trk]),
        .send_done_valid(dp_trk_send_done_valid && (dp_trk_send_done_idx == trk_idx_t'(trk))),
        .fwd_ok         (entry_fwd_ok[trk]),
        .send_fwd_valid (dp_trk_fwd_done_valid && (dp_trk_fwd_done_idx == trk_idx_t'(trk))),
        .io_sent_valid  (io_sent_here),
        .rsp_req_valid  (entry_rsp[trk]),
        .rsp_req        (entry_rsp_req[trk]),
        .rsp_taken      (rsp_grant[trk]),
        .ack_wait       (entry_ack_wait[trk]),
        .ack_only       (entry_ack_only[trk]),
        .ack_valid      (ack_here),
        .release_req    (entry_release[trk]),
        .release_taken  (release_grant[trk]),
        .vic_done_req   (entry_vic_done[trk]),
        .vic_done_taken (vic_grant[trk]),
        .busy           (entry_busy[trk]),
        .flow_active    (entry_active[trk]),
        .own_snp_wait   (entry_own_snp_wait[trk]),
        .go_wait        (entry_go_wait[trk]),
        .write_open     (entry_write_open[trk]),
        .send_open      (entry_send_open[trk]),
        .wr_open        (entry_wr_open[trk]),
        .flow           (entry_flow[trk]),
        .own_xfer_open  (entry_own_xfer[trk]),
        .vic_xfer_open  (entry_vic_xfer[trk]),
        .event_pending  (entry_pending[trk]),
        .grant          (entry_grant[trk])
    );
  end

  // LOCKED WAYS AND BUSY PORTS
  always_comb begin
    trk_sf_locked_ways_s1 = '0;
    for (int unsigned entry = 0; entry < NUM_ACK; entry++) begin
      if (haz_trk_ack_lock[entry] && (haz_trk_ack_lock_set[entry] == sf_op_s1.set)) begin
        trk_sf_locked_ways_s1[haz_trk_ack_lock_way[entry]] = 1'b1;
      end
    end
    if (released_q && (released_set_q == sf_op_s1.set)) begin
      trk_sf_locked_ways_s1[released_way_q] = 1'b1;
    end
    if (haz_trk_ack_rel_lock && (haz_trk_ack_rel_set == sf_op_s1.set)) begin
      trk_sf_locked_ways_s1[haz_trk_ack_rel_way] = 1'b1;
    end
    trk_regs_busy = haz_trk_busy;
    for (int unsigned trk = 0; trk < NUM_TRK; trk++) begin
      trk_sf_locked_ways_s1 = trk_sf_locked_ways_s1 | entry_locked[trk];
      trk_regs_busy = trk_regs_busy | entry_busy[trk];
    end
  end

endmodule
