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

  typedef logic [NUM_QOS-1:0] class_vec_t;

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
  // CLASSES
  port_vec_t port_aged;
  port_vec_t [NUM_QOS-1:0] class_req;
  port_vec_t [NUM_QOS-1:0] class_rr_grant;
  logic [NUM_QOS-1:0][PORT_W-1:0] class_rr_idx;
  class_vec_t class_rr_valid;
  class_vec_t class_rr_advance;
  class_vec_t class_promoted;
  class_vec_t class_top;

  always_comb begin
    class_promoted = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      port_aged[port] = valid[port] && wait_q[port] >= age_limit;
    end
    for (int unsigned c = 0; c < NUM_QOS; c++) begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        class_req[c][port] = eligible[port] && req_class[port] == CLASS_W'(c);
        class_promoted[c] = class_promoted[c] | (port_aged[port] && req_class[port] == CLASS_W'(c));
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
  assign urgent_sel = urgent_pick_q & urgent_q & valid;
  assign urgent_active = urgent_sel != '0;

  // GRANTED RE-SENDS
  // A granted re-send holds a reserved tracker, so it goes ahead of every new
  // request to keep the reservation's idle time short
  port_vec_t granted_req;
  port_vec_t granted_rr_grant;
  logic [PORT_W-1:0] granted_rr_idx;
  logic granted_rr_valid;

  assign granted_req = eligible & granted;

  ihn_rr_arb #(
      .N(NUM_PORTS)
  ) u_granted_rr (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (granted_req),
      .advance    (go && !urgent_active && granted_rr_valid),
      .grant      (granted_rr_grant),
      .grant_idx  (granted_rr_idx),
      .grant_valid(granted_rr_valid)
  );

  // Promoted classes first, then the highest class
  assign class_top = ((class_rr_valid & class_promoted) != '0) ? (class_rr_valid & class_promoted)
      : class_rr_valid;

  always_comb begin
    win_valid  = 1'b0;
    win_class  = '0;
    win        = '0;
    win_onehot = '0;
    for (int unsigned c = 0; c < NUM_QOS; c++) begin
      if (class_top[c]) begin
        win_valid  = 1'b1;
        win_class  = CLASS_W'(c);
        win        = class_rr_idx[c];
        win_onehot = class_rr_grant[c];
      end
    end
    if (granted_rr_valid) begin
      win_class  = req_class[granted_rr_idx];
      win        = granted_rr_idx;
      win_onehot = granted_rr_grant;
    end
    if (urgent_active) begin
      win_valid  = (urgent_sel & eligible) != '0;
      win_class  = req_class[urgent_idx_q];
      win        = urgent_idx_q;
      win_onehot = urgent_pick_q;
    end
  end

  // The winner keeps its turn when it is not taken
  always_comb begin
    for (int unsigned c = 0; c < NUM_QOS; c++) begin
      class_rr_advance[c] = go && !urgent_active && !granted_rr_valid && win_class == CLASS_W'(c);
    end
  end

endmodule
