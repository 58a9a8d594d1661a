// Proof harness of the crossbar: requests, inbound responses and data, and the
// outbound snoop, response and data links.
module ihn_xbar_formal
  import ihn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic    [ NUM_PORTS-1:0] port_xbar_req_valid,
    input creq_t   [ NUM_PORTS-1:0] port_xbar_req,
    input logic    [NUM_CPORTS-1:0] cp_xbar_link_up,
    input logic    [NUM_CPORTS-1:0] cp_xbar_rsp_valid,
    input rsp_in_t [NUM_CPORTS-1:0] cp_xbar_rsp,
    input logic    [ NUM_PORTS-1:0] port_xbar_dat_valid,
    input dat_in_t [ NUM_PORTS-1:0] port_xbar_dat,
    input logic    [NUM_CPORTS-1:0] cp_xbar_snp_ready,
    input logic    [ NUM_PORTS-1:0] port_xbar_rsp_ready,
    input logic    [ NUM_PORTS-1:0] port_xbar_dat_ready,

    input logic  [NUM_SLICES-1:0][ NUM_PORTS-1:0] slc_xbar_req_ready,
    input logic  [NUM_SLICES-1:0][NUM_CPORTS-1:0] slc_xbar_snp_valid,
    input csnp_t [NUM_SLICES-1:0][NUM_CPORTS-1:0] slc_xbar_snp,
    input logic  [NUM_SLICES-1:0][ NUM_PORTS-1:0] slc_xbar_rsp_valid,
    input crsp_t [NUM_SLICES-1:0][ NUM_PORTS-1:0] slc_xbar_rsp,
    input logic  [NUM_SLICES-1:0][ NUM_PORTS-1:0] slc_xbar_dat_valid,
    input cdat_t [NUM_SLICES-1:0][ NUM_PORTS-1:0] slc_xbar_dat,

    input logic [NUM_SLICES-1:0][NUM_PORTS-1:0] track_pick  // free choice of tracked requests
);

  localparam int unsigned AHEAD_W = 2;
  localparam int unsigned VIEW_W = 8;

  // Data beats are compared on every control field and the low data bits. The
  // crossbar never looks at the data, so the other bits take the same path.
  function automatic logic [VIEW_W+$bits(cdat_t)-DATA_W-1:0] dat_view(cdat_t beat);
    return {beat.txn, beat.htag, beat.beat, beat.state, beat.err, beat.data[VIEW_W-1:0]};
  endfunction

  function automatic logic [VIEW_W+$bits(dat_in_t)-DATA_W-BYTE_EN_W-1:0] dat_in_view(dat_in_t beat);
    return {beat.kind, beat.htag, beat.beat, beat.dirty, beat.cancel, beat.data[VIEW_W-1:0]};
  endfunction

  logic     [ NUM_PORTS-1:0]                 xbar_port_req_ready;
  logic     [ NUM_PORTS-1:0]                 xbar_port_dat_ready;
  logic     [NUM_CPORTS-1:0]                 xbar_cp_snp_valid;
  csnp_t    [NUM_CPORTS-1:0]                 xbar_cp_snp;
  logic     [ NUM_PORTS-1:0]                 xbar_port_rsp_valid;
  crsp_t    [ NUM_PORTS-1:0]                 xbar_port_rsp;
  logic     [ NUM_PORTS-1:0]                 xbar_port_dat_valid;
  cdat_t    [ NUM_PORTS-1:0]                 xbar_port_dat;
  logic     [NUM_SLICES-1:0][ NUM_PORTS-1:0] xbar_slc_req_valid;
  creq_t    [NUM_SLICES-1:0][ NUM_PORTS-1:0] xbar_slc_req;
  logic     [NUM_SLICES-1:0][NUM_CPORTS-1:0] xbar_slc_rsp_valid;
  rsp_in_t  [NUM_SLICES-1:0][NUM_CPORTS-1:0] xbar_slc_rsp;
  logic     [NUM_SLICES-1:0]                 xbar_slc_dat_valid;
  slc_dat_t [NUM_SLICES-1:0]                 xbar_slc_dat;
  logic     [NUM_SLICES-1:0][NUM_CPORTS-1:0] xbar_slc_snp_ready;
  logic     [NUM_SLICES-1:0][ NUM_PORTS-1:0] xbar_slc_rsp_ready;
  logic     [NUM_SLICES-1:0][ NUM_PORTS-1:0] xbar_slc_dat_ready;
  logic     [NUM_CPORTS-1:0]                 unused_req_pending;
  logic     [NUM_CPORTS-1:0]                 unused_acks;

  ihn_xbar u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .port_xbar_req_valid(port_xbar_req_valid),
      .port_xbar_req      (port_xbar_req),
      .xbar_port_req_ready(xbar_port_req_ready),
      .cp_xbar_link_up    (cp_xbar_link_up),
      .xbar_regs_req_pending(unused_req_pending),
      .xbar_regs_acks     (unused_acks),
      .cp_xbar_rsp_valid  (cp_xbar_rsp_valid),
      .cp_xbar_rsp        (cp_xbar_rsp),
      .port_xbar_dat_valid(port_xbar_dat_valid),
      .port_xbar_dat      (port_xbar_dat),
      .xbar_port_dat_ready(xbar_port_dat_ready),
      .xbar_cp_snp_valid  (xbar_cp_snp_valid),
      .xbar_cp_snp        (xbar_cp_snp),
      .cp_xbar_snp_ready  (cp_xbar_snp_ready),
      .xbar_port_rsp_valid(xbar_port_rsp_valid),
      .xbar_port_rsp      (xbar_port_rsp),
      .port_xbar_rsp_ready(port_xbar_rsp_ready),
      .xbar_port_dat_valid(xbar_port_dat_valid),
      .xbar_port_dat      (xbar_port_dat),
      .port_xbar_dat_ready(port_xbar_dat_ready),
      .xbar_slc_req_valid (xbar_slc_req_valid),
      .xbar_slc_req       (xbar_slc_req),
      .slc_xbar_req_ready (slc_xbar_req_ready),
      .xbar_slc_rsp_valid (xbar_slc_rsp_valid),
      .xbar_slc_rsp       (xbar_slc_rsp),
      .xbar_slc_dat_valid (xbar_slc_dat_valid),
      .xbar_slc_dat       (xbar_slc_dat),
      .slc_xbar_snp_valid (slc_xbar_snp_valid),
      .slc_xbar_snp       (slc_xbar_snp),
      .xbar_slc_snp_ready (xbar_slc_snp_ready),
      .slc_xbar_rsp_valid (slc_xbar_rsp_valid),
      .slc_xbar_rsp       (slc_xbar_rsp),
      .xbar_slc_rsp_ready (xbar_slc_rsp_ready),
      .slc_xbar_dat_valid (slc_xbar_dat_valid),
      .slc_xbar_dat       (slc_xbar_dat),
      .xbar_slc_dat_ready (xbar_slc_dat_ready)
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

  // ENVIRONMENT
  // A lost link stays down for at least two cycles, and a port holds a data
  // beat until it is taken.
  logic [NUM_CPORTS-1:0] link_prev_q;
  logic [NUM_CPORTS-1:0] link_prev2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_prev_q  <= '0;
      link_prev2_q <= '0;
    end else begin
      link_prev_q  <= cp_xbar_link_up;
      link_prev2_q <= link_prev_q;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume ((cp_xbar_link_up & ~link_prev_q & link_prev2_q) == '0);
    end
  end

`ifdef IHN_FORMAL_REQ
  // REQUESTS
  // Each port and slice pair has its own count of requests in flight and one
  // tracked request with the count ahead of it. A lost link empties both.
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_req
    logic live;

    if (port < NUM_CPORTS) begin : g_link
      assign live = cp_xbar_link_up[port];
    end else begin : g_io
      assign live = 1'b1;
    end

    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
      logic               accept;
      logic               take;
      logic [AHEAD_W-1:0] flight_q;
      logic               tracked_q;
      logic [AHEAD_W-1:0] ahead_q;
      creq_t              value_q;
      logic               track_start;
      logic               track_take;

      assign accept = port_xbar_req_valid[port] && xbar_port_req_ready[port] && live
          && (slice_of(line_of(port_xbar_req[port].addr)) == slice_idx_t'(slice));
      assign take = xbar_slc_req_valid[slice][port] && slc_xbar_req_ready[slice][port];
      assign track_start = accept && track_pick[slice][port] && !tracked_q;
      assign track_take = tracked_q && take && (ahead_q == '0);

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          flight_q <= '0;
        end else if (!live) begin
          flight_q <= '0;
        end else begin
          flight_q <= flight_q + AHEAD_W'(accept) - AHEAD_W'(take);
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tracked_q <= 1'b0;
          ahead_q   <= '0;
          value_q   <= '0;
        end else if (!live) begin
          tracked_q <= 1'b0;
        end else if (track_start) begin
          tracked_q <= 1'b1;
          ahead_q   <= flight_q - AHEAD_W'(take);
          value_q   <= port_xbar_req[port];
        end else if (track_take) begin
          tracked_q <= 1'b0;
        end else if (tracked_q && take) begin
          ahead_q <= ahead_q - AHEAD_W'(1);
        end
      end

      // Nothing reaches a slice that its port did not send in the current session
      a_req_sent :
      assert property (@(posedge clk) !rst_n || !xbar_slc_req_valid[slice][port]
                       || (live && (flight_q != '0)));
      a_req_room :
      assert property (@(posedge clk) !rst_n || (int'(flight_q) <= 2));

      // The tracked request is offered in turn with its own value
      a_req_inside :
      assert property (@(posedge clk) !rst_n || !tracked_q || (ahead_q < flight_q));
      a_req_order :
      assert property (@(posedge clk) !rst_n || !tracked_q || !live || (ahead_q != '0)
                       || (xbar_slc_req_valid[slice][port] && (xbar_slc_req[slice][port] == value_q)));
    end
  end

`endif

`ifdef IHN_FORMAL_IN
  // INBOUND RESPONSES
  // Every response reaches the slice of its home tag in the next cycle, once.
  for (genvar port = 0; port < NUM_CPORTS; port++) begin : g_rsp_in
    logic    valid_q;
    rsp_in_t rsp_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= 1'b0;
        rsp_q   <= '0;
      end else begin
        valid_q <= cp_xbar_rsp_valid[port];
        rsp_q   <= cp_xbar_rsp[port];
      end
    end

    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
      a_rsp_in_routed :
      assert property (@(posedge clk) !rst_n || !started_q
                       || (xbar_slc_rsp_valid[slice][port]
                           == (valid_q && (rsp_q.htag.slice == slice_idx_t'(slice)))));
      a_rsp_in_value :
      assert property (@(posedge clk) !rst_n || !xbar_slc_rsp_valid[slice][port]
                       || (xbar_slc_rsp[slice][port] == rsp_q));
    end
  end

  // INBOUND DATA
  // Each port and slice pair has its own count of beats in flight (queued or
  // in the slice's merge register) and one tracked beat with the count ahead of
  // it, as for requests. A lost link empties both. A queued beat keeps its
  // slice's input busy in the next cycle, and a pair with beats in flight is
  // never passed over for more than one round of the ports.
  localparam int unsigned DAT_FLIGHT_W = 3;
  localparam int unsigned DAT_WAIT_W = 4;

  logic [NUM_SLICES-1:0][NUM_PORTS-1:0] dat_queued;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_dat_in
    logic live;

    if (port < NUM_CPORTS) begin : g_link
      assign live = cp_xbar_link_up[port];
    end else begin : g_io
      assign live = 1'b1;
    end

    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
      logic                    accept;
      logic                    take;
      logic [DAT_FLIGHT_W-1:0] flight_q;
      logic                    tracked_q;
      logic [DAT_FLIGHT_W-1:0] ahead_q;
      dat_in_t                 value_q;
      logic                    track_start;
      logic                    track_take;
      logic [  DAT_WAIT_W-1:0] wait_q;

      assign accept = port_xbar_dat_valid[port] && xbar_port_dat_ready[port] && live
          && (port_xbar_dat[port].htag.slice == slice_idx_t'(slice));
      assign take = xbar_slc_dat_valid[slice] && (xbar_slc_dat[slice].src == port_idx_t'(port));
      assign track_start = accept && track_pick[slice][port] && !tracked_q;
      assign track_take = tracked_q && take && (ahead_q == '0);
      assign dat_queued[slice][port] = live && (flight_q != DAT_FLIGHT_W'(take));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          flight_q <= '0;
        end else if (!live) begin
          flight_q <= '0;
        end else begin
          flight_q <= flight_q + DAT_FLIGHT_W'(accept) - DAT_FLIGHT_W'(take);
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          tracked_q <= 1'b0;
          ahead_q   <= '0;
          value_q   <= '0;
        end else if (!live) begin
          tracked_q <= 1'b0;
        end else if (track_start) begin
          tracked_q <= 1'b1;
          ahead_q   <= flight_q - DAT_FLIGHT_W'(take);
          value_q   <= port_xbar_dat[port];
        end else if (track_take) begin
          tracked_q <= 1'b0;
        end else if (tracked_q && take) begin
          ahead_q <= ahead_q - DAT_FLIGHT_W'(1);
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wait_q <= '0;
        end else if (!live || take || (flight_q == '0)) begin
          wait_q <= '0;
        end else if (wait_q != '1) begin
          wait_q <= wait_q + DAT_WAIT_W'(1);
        end
      end

      // Nothing reaches a slice that its port did not send
      a_dat_in_sent :
      assert property (@(posedge clk) !rst_n || !take || (flight_q != '0));
      a_dat_in_room :
      assert property (@(posedge clk) !rst_n || (int'(flight_q) <= 3));

      // The tracked beat reaches its slice in turn with its own value
      a_dat_in_inside :
      assert property (@(posedge clk) !rst_n || !tracked_q || (ahead_q < flight_q));
      a_dat_in_order :
      assert property (@(posedge clk) !rst_n || !track_take
                       || (dat_in_view(xbar_slc_dat[slice].msg) == dat_in_view(value_q)));
      a_dat_in_progress :
      assert property (@(posedge clk) !rst_n || (int'(wait_q) <= NUM_PORTS));
    end
  end

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_dat_slice
    logic queued_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        queued_q <= 1'b0;
      end else begin
        queued_q <= dat_queued[slice] != '0;
      end
    end

    a_dat_in_busy :
    assert property (@(posedge clk) !rst_n || !queued_q || xbar_slc_dat_valid[slice]);
  end

`endif

`ifdef IHN_FORMAL_OUT
  // OUTBOUND LINKS
  // A message taken from a slice is the next one on the port's link, and the
  // link shows nothing else. Beat 1 follows its beat 0 without a gap whenever
  // the slice offers it.
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_out
    logic [NUM_SLICES-1:0] rsp_take;
    logic [NUM_SLICES-1:0] dat_take;
    crsp_t                 rsp_d;
    cdat_t                 dat_d;
    logic                  rsp_load_q;
    crsp_t                 rsp_q;
    logic                  dat_load_q;
    cdat_t                 dat_q;
    logic                  rsp_hold_q;
    logic                  dat_hold_q;
    logic [NUM_SLICES-1:0] first_beat_q;

    always_comb begin
      rsp_d = '0;
      dat_d = '0;
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
        rsp_take[slice] = slc_xbar_rsp_valid[slice][port] && xbar_slc_rsp_ready[slice][port];
        dat_take[slice] = slc_xbar_dat_valid[slice][port] && xbar_slc_dat_ready[slice][port];
        if (rsp_take[slice]) begin
          rsp_d = slc_xbar_rsp[slice][port];
        end
        if (dat_take[slice]) begin
          dat_d = slc_xbar_dat[slice][port];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        rsp_load_q   <= 1'b0;
        rsp_q        <= '0;
        rsp_hold_q   <= 1'b0;
        dat_load_q   <= 1'b0;
        dat_q        <= '0;
        dat_hold_q   <= 1'b0;
        first_beat_q <= '0;
      end else begin
        rsp_load_q   <= rsp_take != '0;
        rsp_q        <= (rsp_take != '0) ? rsp_d : xbar_port_rsp[port];
        rsp_hold_q   <= xbar_port_rsp_valid[port] && !port_xbar_rsp_ready[port];
        dat_load_q   <= dat_take != '0;
        dat_q        <= (dat_take != '0) ? dat_d : xbar_port_dat[port];
        dat_hold_q   <= xbar_port_dat_valid[port] && !port_xbar_dat_ready[port];
        for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
          first_beat_q[slice] <= dat_take[slice] && !slc_xbar_dat[slice][port].beat;
        end
      end
    end

    a_rsp_out_one :
    assert property (@(posedge clk) !rst_n || ((rsp_take & (rsp_take - NUM_SLICES'(1))) == '0));
    a_rsp_out_no_overwrite :
    assert property (@(posedge clk) !rst_n || (rsp_take == '0) || !xbar_port_rsp_valid[port]
                     || port_xbar_rsp_ready[port]);
    a_rsp_out_valid :
    assert property (@(posedge clk) !rst_n || !started_q
                     || (xbar_port_rsp_valid[port] == (rsp_load_q || rsp_hold_q)));
    a_rsp_out_value :
    assert property (@(posedge clk) !rst_n || !xbar_port_rsp_valid[port] || (xbar_port_rsp[port] == rsp_q));

    a_dat_out_one :
    assert property (@(posedge clk) !rst_n || ((dat_take & (dat_take - NUM_SLICES'(1))) == '0));
    a_dat_out_no_overwrite :
    assert property (@(posedge clk) !rst_n || (dat_take == '0) || !xbar_port_dat_valid[port]
                     || port_xbar_dat_ready[port]);
    a_dat_out_valid :
    assert property (@(posedge clk) !rst_n || !started_q
                     || (xbar_port_dat_valid[port] == (dat_load_q || dat_hold_q)));
    a_dat_out_value :
    assert property (@(posedge clk) !rst_n || !xbar_port_dat_valid[port]
                     || (dat_view(xbar_port_dat[port]) == dat_view(dat_q)));

`ifdef IHN_FORMAL_BACK_TO_BACK
    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
      logic second_offered;

      assign second_offered = first_beat_q[slice] && slc_xbar_dat_valid[slice][port]
          && slc_xbar_dat[slice][port].beat;

      a_dat_out_back_to_back :
      assert property (@(posedge clk) !rst_n || !second_offered
                       || ((dat_take & ~(NUM_SLICES'(1) << slice)) == '0));
    end
`endif
  end

  // OUTBOUND SNOOPS
  // Snoops pass the crossbar in the cycle they are taken, and one offered but not
  // taken stays on the output unchanged. That needs the slices to hold a snoop
  // until it is taken, as their snoop queues do.
  for (genvar port = 0; port < NUM_CPORTS; port++) begin : g_snp
    logic [NUM_SLICES-1:0] snp_take;
    logic [NUM_SLICES-1:0] snp_offer;
    csnp_t                 snp_d;
    logic                  snp_hold_q;
    csnp_t                 snp_q;
    logic [NUM_SLICES-1:0] offer_wait_q;
    csnp_t [NUM_SLICES-1:0] offer_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        offer_wait_q <= '0;
        offer_q      <= '0;
      end else begin
        for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
          offer_wait_q[slice] <= slc_xbar_snp_valid[slice][port] && !xbar_slc_snp_ready[slice][port];
          offer_q[slice]      <= slc_xbar_snp[slice][port];
        end
      end
    end

    always_comb begin
      if (rst_n) begin
        for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
          if (offer_wait_q[slice]) begin
            assume (slc_xbar_snp_valid[slice][port] && (slc_xbar_snp[slice][port] == offer_q[slice]));
          end
        end
      end
    end

    always_comb begin
      snp_d = '0;
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
        snp_offer[slice] = slc_xbar_snp_valid[slice][port];
        snp_take[slice] = slc_xbar_snp_valid[slice][port] && xbar_slc_snp_ready[slice][port];
        if (snp_take[slice]) begin
          snp_d = slc_xbar_snp[slice][port];
        end
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        snp_hold_q <= 1'b0;
        snp_q      <= '0;
      end else begin
        snp_hold_q <= xbar_cp_snp_valid[port] && !cp_xbar_snp_ready[port];
        snp_q      <= xbar_cp_snp[port];
      end
    end

    a_snp_out_one :
    assert property (@(posedge clk) !rst_n || ((snp_take & (snp_take - NUM_SLICES'(1))) == '0));
    a_snp_out_taken_by_port :
    assert property (@(posedge clk) !rst_n || (snp_take == '0)
                     || (xbar_cp_snp_valid[port] && cp_xbar_snp_ready[port]));
    a_snp_out_valid :
    assert property (@(posedge clk) !rst_n || (xbar_cp_snp_valid[port] == (snp_offer != '0)));
    a_snp_out_taken :
    assert property (@(posedge clk) !rst_n || !xbar_cp_snp_valid[port] || !cp_xbar_snp_ready[port]
                     || (snp_take != '0));
    a_snp_out_value :
    assert property (@(posedge clk) !rst_n || (snp_take == '0) || (xbar_cp_snp[port] == snp_d));
    a_snp_out_held :
    assert property (@(posedge clk) !rst_n || !snp_hold_q
                     || (xbar_cp_snp_valid[port] && (xbar_cp_snp[port] == snp_q)));
  end
`endif

endmodule
