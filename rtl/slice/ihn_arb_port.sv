// Port arbitration of one slice: granted re-sends, then aged classes, then the highest class.
module ihn_arb_port
  import ihn_pkg::*;
#(
    parameter int unsigned WAIT_W = 8,
    localparam int unsigned PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
    localparam int unsigned CLASS_W = QOS_W
) (
    input logic clk,
    input logic rst_n,

    input logic [WAIT_W-1:0] age_limit,

    input port_vec_t                              req_valid,  // at the slice input
    input port_vec_t                              req_ready,
    input port_vec_t                              valid,  // port served at all
    input port_vec_t                              eligible,  // port can be taken now
    input port_vec_t                              granted,  // request is a granted re-send
    input logic      [NUM_PORTS-1:0][CLASS_W-1:0] req_class,
    input logic                                   go,  // the winner is taken

    output logic                   win_valid,
    output logic     [CLASS_W-1:0] win_class,
    output logic     [ PORT_W-1:0] win,
    output port_vec_t              win_onehot,
    output logic     [ WAIT_W-1:0] win_wait  // cycles the winner has waited
);

  typedef logic [NUM_QOS-1:0] class_vec_t;

  // ---------------------------------------------------------------------------
  // WAIT COUNTERS
  logic [NUM_PORTS-1:0][WAIT_W-1:0] wait_q;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_wait
    logic waiting;
    logic wait_en;

    assign waiting = req_valid[port] && !req_ready[port];
    assign wait_en = waiting ? wait_q[port] != '1 : wait_q[port] != '0;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wait_q[port] <= '0;
      end else if (wait_en) begin
        wait_q[port] <= waiting ? wait_q[port] + WAIT_W'(1) : '0;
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
      .advance    (go && granted_rr_valid),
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
  end

  // The winner keeps its turn when it is not taken
  always_comb begin
    for (int unsigned c = 0; c < NUM_QOS; c++) begin
      class_rr_advance[c] = go && !granted_rr_valid && win_class == CLASS_W'(c);
    end
  end

endmodule
