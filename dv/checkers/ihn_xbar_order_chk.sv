// Order, completeness and link assertions of the crossbar, at its ports.
module ihn_xbar_order_chk
  import ihn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic    [ NUM_PORTS-1:0] port_xbar_req_valid,
    input creq_t   [ NUM_PORTS-1:0] port_xbar_req,
    input logic    [ NUM_PORTS-1:0] xbar_port_req_ready,
    input logic    [NUM_CPORTS-1:0] cp_xbar_link_up,
    input logic    [NUM_CPORTS-1:0] cp_xbar_rsp_valid,
    input rsp_in_t [NUM_CPORTS-1:0] cp_xbar_rsp,
    input logic    [ NUM_PORTS-1:0] port_xbar_dat_valid,
    input dat_in_t [ NUM_PORTS-1:0] port_xbar_dat,
    input logic    [ NUM_PORTS-1:0] xbar_port_dat_ready,

    input logic  [NUM_CPORTS-1:0] xbar_cp_snp_valid,
    input csnp_t [NUM_CPORTS-1:0] xbar_cp_snp,
    input logic  [NUM_CPORTS-1:0] cp_xbar_snp_ready,
    input logic  [ NUM_PORTS-1:0] xbar_port_rsp_valid,
    input crsp_t [ NUM_PORTS-1:0] xbar_port_rsp,
    input logic  [ NUM_PORTS-1:0] port_xbar_rsp_ready,
    input logic  [ NUM_PORTS-1:0] xbar_port_dat_valid,
    input cdat_t [ NUM_PORTS-1:0] xbar_port_dat,
    input logic  [ NUM_PORTS-1:0] port_xbar_dat_ready,

    input logic     [NUM_SLICES-1:0][ NUM_PORTS-1:0] xbar_slc_req_valid,
    input creq_t    [NUM_SLICES-1:0][ NUM_PORTS-1:0] xbar_slc_req,
    input logic     [NUM_SLICES-1:0][ NUM_PORTS-1:0] slc_xbar_req_ready,
    input logic     [NUM_SLICES-1:0][NUM_CPORTS-1:0] xbar_slc_rsp_valid,
    input rsp_in_t  [NUM_SLICES-1:0][NUM_CPORTS-1:0] xbar_slc_rsp,
    input logic     [NUM_SLICES-1:0]                 xbar_slc_dat_valid,
    input slc_dat_t [NUM_SLICES-1:0]                 xbar_slc_dat,
    input logic     [NUM_SLICES-1:0][NUM_CPORTS-1:0] slc_xbar_snp_valid,
    input csnp_t    [NUM_SLICES-1:0][NUM_CPORTS-1:0] slc_xbar_snp,
    input logic     [NUM_SLICES-1:0][NUM_CPORTS-1:0] xbar_slc_snp_ready,
    input logic     [NUM_SLICES-1:0][ NUM_PORTS-1:0] slc_xbar_rsp_valid,
    input crsp_t    [NUM_SLICES-1:0][ NUM_PORTS-1:0] slc_xbar_rsp,
    input logic     [NUM_SLICES-1:0][ NUM_PORTS-1:0] xbar_slc_rsp_ready,
    input logic     [NUM_SLICES-1:0][ NUM_PORTS-1:0] slc_xbar_dat_valid,
    input cdat_t    [NUM_SLICES-1:0][ NUM_PORTS-1:0] slc_xbar_dat,
    input logic     [NUM_SLICES-1:0][ NUM_PORTS-1:0] xbar_slc_dat_ready
);

  localparam int unsigned TICKET_W = 32;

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

  // Signals that a $past or |=> reads are declared here, outside the generate
  // blocks, because Verilator 5.052 gives every iteration of a generate loop the
  // history of iteration 0 for a signal declared inside the loop.
  logic [NUM_SLICES-1:0][ NUM_PORTS-1:0] dat_in_queued;
  logic [ NUM_PORTS-1:0][NUM_SLICES-1:0] rsp_out_take;
  logic [ NUM_PORTS-1:0][NUM_SLICES-1:0] dat_out_take;
  logic [NUM_CPORTS-1:0][NUM_SLICES-1:0] snp_out_take;
  logic [NUM_CPORTS-1:0][NUM_SLICES-1:0] snp_out_offer;

  // REQUESTS
  // Requests of one port to one slice are numbered as they are accepted and
  // must reach the slice in number order. A lost link drops every number
  // still queued.
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_req
    logic live;

    if (port < NUM_CPORTS) begin : g_link
      assign live = cp_xbar_link_up[port];
    end else begin : g_io
      assign live = 1'b1;
    end

    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
      logic                accept;
      logic                take;
      logic [TICKET_W-1:0] accept_ticket_q;
      logic [TICKET_W-1:0] take_ticket_q;

      assign accept = port_xbar_req_valid[port] && xbar_port_req_ready[port] && live
          && (slice_of(line_of(port_xbar_req[port].addr)) == slice_idx_t'(slice));
      assign take = xbar_slc_req_valid[slice][port] && slc_xbar_req_ready[slice][port];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          accept_ticket_q <= '0;
        end else if (accept) begin
          accept_ticket_q <= accept_ticket_q + TICKET_W'(1);
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          take_ticket_q <= '0;
        end else if (!live) begin
          take_ticket_q <= accept_ticket_q;
        end else if (take) begin
          take_ticket_q <= take_ticket_q + TICKET_W'(1);
        end
      end

      property p_req_in_turn;
        creq_t value;
        logic [TICKET_W-1:0] ticket;
        (accept, value = port_xbar_req[port], ticket = accept_ticket_q)
            ##1 (take && (take_ticket_q == ticket))[->1] |-> (xbar_slc_req[slice][port] == value);
      endproperty

      a_req_in_turn :
      assert property (p_req_in_turn);
      a_req_sent :
      assert property (xbar_slc_req_valid[slice][port] |-> live && (accept_ticket_q != take_ticket_q));
    end
  end

  // INBOUND RESPONSES AND DATA
  for (genvar port = 0; port < NUM_CPORTS; port++) begin : g_rsp_in
    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
      a_rsp_in_routed :
      assert property (cp_xbar_rsp_valid[port] && (cp_xbar_rsp[port].htag.slice == slice_idx_t'(slice))
                       |=> xbar_slc_rsp_valid[slice][port] && (xbar_slc_rsp[slice][port] == $past(cp_xbar_rsp[port])));
      a_rsp_in_sent :
      assert property (xbar_slc_rsp_valid[slice][port]
                       |-> reset_age >= 1 && $past(cp_xbar_rsp_valid[port]
                       && (cp_xbar_rsp[port].htag.slice == slice_idx_t'(slice))));
    end
  end

  // Beats of one port to one slice are numbered as they are accepted and
  // must reach the slice in number order, each within two turns of the ports.
  // A beat still queued keeps its slice's input busy in the next cycle, and a
  // lost link drops every number still queued.
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_dat_in
    logic live;

    if (port < NUM_CPORTS) begin : g_link
      assign live = cp_xbar_link_up[port];
    end else begin : g_io
      assign live = 1'b1;
    end

    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
      logic                accept;
      logic                take;
      logic [TICKET_W-1:0] accept_ticket_q;
      logic [TICKET_W-1:0] take_ticket_q;

      assign accept = port_xbar_dat_valid[port] && xbar_port_dat_ready[port] && live
          && (port_xbar_dat[port].htag.slice == slice_idx_t'(slice));
      assign take = xbar_slc_dat_valid[slice] && (xbar_slc_dat[slice].src == port_idx_t'(port));
      assign dat_in_queued[slice][port] = live
          && (accept_ticket_q != take_ticket_q + TICKET_W'(take));

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          accept_ticket_q <= '0;
        end else if (accept) begin
          accept_ticket_q <= accept_ticket_q + TICKET_W'(1);
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          take_ticket_q <= '0;
        end else if (!live) begin
          take_ticket_q <= accept_ticket_q;
        end else if (take) begin
          take_ticket_q <= take_ticket_q + TICKET_W'(1);
        end
      end

      property p_dat_in_turn;
        dat_in_t value;
        logic [TICKET_W-1:0] ticket;
        (accept, value = port_xbar_dat[port], ticket = accept_ticket_q)
            ##1 (take && (take_ticket_q == ticket))[->1] |-> (xbar_slc_dat[slice].msg == value);
      endproperty

      a_dat_in_turn :
      assert property (p_dat_in_turn);
      a_dat_in_sent :
      assert property (take |-> accept_ticket_q != take_ticket_q);
      a_dat_in_progress :
      assert property (dat_in_queued[slice][port] |-> ##[1:2*NUM_PORTS] (take || !live));
    end
  end

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_dat_slice
    a_dat_in_busy :
    assert property ((dat_in_queued[slice] != '0) |=> xbar_slc_dat_valid[slice]);
  end

  // OUTBOUND LINKS
  // A message taken from a slice is the next one on its port's link, and the
  // link repeats a message only while it is not taken.
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_out
    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
      assign rsp_out_take[port][slice] = slc_xbar_rsp_valid[slice][port] && xbar_slc_rsp_ready[slice][port];
      assign dat_out_take[port][slice] = slc_xbar_dat_valid[slice][port] && xbar_slc_dat_ready[slice][port];

      a_rsp_out_next :
      assert property (rsp_out_take[port][slice] |=> xbar_port_rsp_valid[port]
                       && (xbar_port_rsp[port] == $past(slc_xbar_rsp[slice][port])));
      a_dat_out_next :
      assert property (dat_out_take[port][slice] |=> xbar_port_dat_valid[port]
                       && (xbar_port_dat[port] == $past(slc_xbar_dat[slice][port])));
      a_dat_out_back_to_back :
      assert property (dat_out_take[port][slice] && !slc_xbar_dat[slice][port].beat
                       ##1 slc_xbar_dat_valid[slice][port] && slc_xbar_dat[slice][port].beat
                       |-> (dat_out_take[port] & ~(NUM_SLICES'(1) << slice)) == '0);
    end

    a_rsp_out_one :
    assert property ($onehot0(rsp_out_take[port]));
    a_rsp_out_no_overwrite :
    assert property ((rsp_out_take[port] != '0) |-> !xbar_port_rsp_valid[port] || port_xbar_rsp_ready[port]);
    a_rsp_out_sent :
    assert property (xbar_port_rsp_valid[port]
                     |-> reset_age >= 1 && ($past(rsp_out_take[port] != '0)
                         || $past(xbar_port_rsp_valid[port] && !port_xbar_rsp_ready[port])));
    a_rsp_out_held :
    assert property (xbar_port_rsp_valid[port] && !port_xbar_rsp_ready[port]
                     |=> xbar_port_rsp_valid[port] && $stable(xbar_port_rsp[port]));

    a_dat_out_one :
    assert property ($onehot0(dat_out_take[port]));
    a_dat_out_no_overwrite :
    assert property ((dat_out_take[port] != '0) |-> !xbar_port_dat_valid[port] || port_xbar_dat_ready[port]);
    a_dat_out_sent :
    assert property (xbar_port_dat_valid[port]
                     |-> reset_age >= 1 && ($past(dat_out_take[port] != '0)
                         || $past(xbar_port_dat_valid[port] && !port_xbar_dat_ready[port])));
    a_dat_out_held :
    assert property (xbar_port_dat_valid[port] && !port_xbar_dat_ready[port]
                     |=> xbar_port_dat_valid[port] && $stable(xbar_port_dat[port]));
  end

  for (genvar port = 0; port < NUM_CPORTS; port++) begin : g_snp
    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
      assign snp_out_take[port][slice] = slc_xbar_snp_valid[slice][port] && xbar_slc_snp_ready[slice][port];
      assign snp_out_offer[port][slice] = slc_xbar_snp_valid[slice][port];

      // Snoops have no register in the crossbar and pass in the cycle they are taken
      a_snp_out_through :
      assert property (snp_out_take[port][slice] |-> xbar_cp_snp_valid[port]
                       && (xbar_cp_snp[port] == slc_xbar_snp[slice][port]));
    end

    a_snp_out_one :
    assert property ($onehot0(snp_out_take[port]));
    a_snp_out_taken_by_port :
    assert property ((snp_out_take[port] != '0) |-> cp_xbar_snp_ready[port]);
    a_snp_out_sent :
    assert property (xbar_cp_snp_valid[port] |-> snp_out_offer[port] != '0);
    a_snp_out_taken_when_ready :
    assert property (xbar_cp_snp_valid[port] && cp_xbar_snp_ready[port] |-> snp_out_take[port] != '0);
    a_snp_out_held :
    assert property (xbar_cp_snp_valid[port] && !cp_xbar_snp_ready[port]
                     |=> xbar_cp_snp_valid[port] && $stable(xbar_cp_snp[port]));
  end

endmodule

bind ihn_xbar ihn_xbar_order_chk u_ihn_xbar_order_chk (.*);
