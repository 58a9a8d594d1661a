// Port arbitration of one slice: urgent ports, granted re-sends, aged classes, highest class.
module ihn_arb_port
  import ihn_pkg::*;
#(
    parameter  int unsigned WAIT_W  = 8,
    localparam int unsigned PORT_W  = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
    localparam int unsigned CLASS_W = QOS_W
) (
    input logic clk,
    input logic rst_n,

    input logic [WAIT_W-1:0] age_limit,

    input port_vec_t                              req_valid,  // at the slice input
    input port_vec_t                              req_ready,
    input port_vec_t                              valid,      // port served at all
    input port_vec_t                              eligible,   // port can be taken now
    input port_vec_t                              granted,    // request is a granted re-send
    input logic      [NUM_PORTS-1:0][CLASS_W-1:0] req_class,
    input logic                                   go,         // the winner is taken

    output logic                    win_valid,
    output logic      [CLASS_W-1:0] win_class,
    output logic      [ PORT_W-1:0] win,
    output port_vec_t               win_onehot,
    output logic      [ WAIT_W-1:0] win_wait     // cycles the winner has waited
);

  // ---------------------------------------------------------------------------
  // WAIT COUNTERS
  logic [NUM_PORTS-1:0][WAIT_W-1:0] wait_q;

  logic [NUM_PORTS-1:0][WAIT_W-1:0] wait_more;  // the wait a cycle on, saturated
  logic [WAIT_W-1:0] urgent_limit_q;
  logic aging_on_q;
  port_vec_t near_urgent;  // urgent in the next cycle unless taken now
  port_vec_t urgent_q;

  // Twice the age limit, saturated. It is registered to keep the register
  // block's wires off the urgent choice, so a new limit takes effect a cycle
  // later.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aging_on_q     <= 1'b0;
      urgent_limit_q <= '1;
    end else begin
      aging_on_q     <= age_limit != '0;
      urgent_limit_q <= age_limit[WAIT_W-1] ? '1 : {age_limit[WAIT_W-2:0], 1'b0};
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_wait
    logic waiting;
    logic wait_en;

    assign waiting = req_valid[port] && !req_ready[port];
    assign wait_en = waiting ? wait_q[port] != '1 : wait_q[port] != '0;
    assign wait_more[port] = (wait_q[port] == '1) ? wait_q[port] : wait_q[port] + WAIT_W'(1);
    assign near_urgent[port] = aging_on_q && req_valid[port] && wait_more[port] >= urgent_limit_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q[port] <= '0;
      end else if (wait_en) begin
        wait_q[port] <= waiting ? wait_more[port] : '0;
      end
    end

    // The compare is made on the next wait, to keep it off the port choice
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        urgent_q[port] <= 1'b0;
      end else begin
        urgent_q[port] <= near_urgent[port] && !req_ready[port];
      end
    end
  end

  assign win_wait = wait_q[win];

  // ---------------------------------------------------------------------------
  // ORDER
  // Every port is ranked against every other before eligibility is known, so
  // that eligibility, which settles last, only removes ports from a fixed
  // order. Granted re-sends come first, in a round robin of their own, because
  // each holds a reserved tracker. Then come the promoted classes, then the
  // highest class, with a round robin among the ports of one class.
  port_vec_t port_aged;
  port_vec_t port_promoted;  // some port of the same class has aged
  port_vec_t granted_above_q;  // after the granted re-send last taken
  port_vec_t [NUM_QOS-1:0] class_above_q;  // after the port of the class last taken
  port_vec_t port_above;  // after the last port taken by its own round robin
  port_vec_t [NUM_PORTS-1:0] ahead;  // ahead[p][q]: port q goes before port p

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      port_aged[port] = valid[port] && wait_q[port] >= age_limit;
    end
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      port_promoted[port] = 1'b0;
      for (int unsigned other = 0; other < NUM_PORTS; other++) begin
        port_promoted[port] = port_promoted[port]
            | (port_aged[other] && req_class[other] == req_class[port]);
      end
      port_above[port] = granted[port] ? granted_above_q[port]
          : class_above_q[req_class[port]][port];
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned other = 0; other < NUM_PORTS; other++) begin
        if (other == port) begin
          ahead[port][other] = 1'b0;
        end else if (granted[other] != granted[port]) begin
          ahead[port][other] = granted[other];
        end else if (!granted[port] && port_promoted[other] != port_promoted[port]) begin
          ahead[port][other] = port_promoted[other];
        end else if (!granted[port] && req_class[other] != req_class[port]) begin
          ahead[port][other] = req_class[other] > req_class[port];
        end else if (port_above[other] != port_above[port]) begin
          ahead[port][other] = port_above[other];
        end else begin
          ahead[port][other] = other < port;
        end
      end
    end
  end

  // ROUND-ROBIN CHOICE
  port_vec_t rr_pick;  // one-hot
  logic rr_found;
  logic granted_found;
  logic [PORT_W-1:0] rr_idx;
  logic [CLASS_W-1:0] rr_class;

  always_comb begin
    rr_idx   = '0;
    rr_class = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      rr_pick[port] = eligible[port] && (eligible & ahead[port]) == '0;
      if (rr_pick[port]) begin
        rr_idx   = rr_idx | PORT_W'(port);
        rr_class = rr_class | req_class[port];
      end
    end
  end

  assign rr_found = eligible != '0;
  assign granted_found = (eligible & granted) != '0;

  // URGENT PORT
  // The urgent port is chosen a cycle ahead and held while it stays urgent. A
  // port taken in the cycle it is chosen is held one cycle more, with its
  // urgent flag already down, so that no late grant reaches the choice.
  port_vec_t urgent_rr_grant;
  logic [PORT_W-1:0] urgent_rr_idx;
  logic urgent_rr_valid;
  logic urgent_hold;
  port_vec_t urgent_pick_q;  // one-hot
  logic [PORT_W-1:0] urgent_idx_q;
  port_vec_t urgent_sel;
  logic urgent_active;

  assign urgent_hold = (urgent_pick_q & near_urgent) != '0;

  ihn_rr_arb #(
      .N(NUM_PORTS)
  ) u_urgent_rr (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (near_urgent),
      .advance    (!urgent_hold),
      .grant      (urgent_rr_grant),
      .grant_idx  (urgent_rr_idx),
      .grant_valid(urgent_rr_valid)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      urgent_pick_q <= '0;
      urgent_idx_q  <= '0;
    end else if (!urgent_hold) begin
      urgent_pick_q <= urgent_rr_valid ? urgent_rr_grant : '0;
      urgent_idx_q  <= urgent_rr_idx;
    end
  end

  // While the urgent port waits for its set, no other port is taken
  assign urgent_sel    = urgent_pick_q & urgent_q & valid;
  assign urgent_active = urgent_sel != '0;

  // WINNER
  assign win_valid     = urgent_active ? (urgent_sel & eligible) != '0 : rr_found;
  assign win_class     = urgent_active ? req_class[urgent_idx_q] : rr_class;
  assign win           = urgent_active ? urgent_idx_q : rr_idx;
  assign win_onehot    = urgent_active ? urgent_pick_q : rr_pick;

  // ROUND-ROBIN POINTERS
  // The winner keeps its turn when it is not taken
  logic rr_taken;
  port_vec_t rr_above_next;

  assign rr_taken = go && !urgent_active && rr_found;
  assign rr_above_next = ~(rr_pick | (rr_pick - NUM_PORTS'(1)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      granted_above_q <= '1;
    end else if (rr_taken && granted_found) begin
      granted_above_q <= rr_above_next;
    end
  end

  for (genvar c = 0; c < NUM_QOS; c++) begin : g_class_above
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        class_above_q[c] <= '1;
      end else if (rr_taken && !granted_found && rr_class == CLASS_W'(c)) begin
        class_above_q[c] <= rr_above_next;
      end
    end
  end

endmodule
