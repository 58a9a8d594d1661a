// Trackers promised to credit grants, and the tracker each granted re-send takes.
module ihn_arb_promise
  import ihn_pkg::*;
#(
    localparam int unsigned PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
    localparam int unsigned CLASS_W = QOS_W
) (
    input logic clk,
    input logic rst_n,

    input trk_vec_t  trk_free,
    input trk_vec_t  trk_ack_only,
    input port_vec_t port_drop,  // link down: its promises go back to the pool

    // Tracker for a credit grant of this cycle
    output logic      candidate,  // some open tracker can be promised
    output logic      from_free,  // the pick is free, no tracker waits only for its ack
    output trk_slot_t pick,
    input  logic      credit_fire,
    input  logic [ PORT_W-1:0] credit_port,
    input  logic [CLASS_W-1:0] credit_class,

    // Granted re-sends at the slice input
    input  logic      [NUM_PORTS-1:0][CLASS_W-1:0] port_class,
    output port_vec_t                              port_has_credit,  // a tracker is promised to it
    output port_vec_t                              port_credit_free,  // and one of them is free
    input  port_vec_t                              use_onehot,  // port whose re-send is taken
    input  logic                                   use_valid,
    output trk_slot_t                              use_idx,

    output trk_vec_t promised
);

  // ---------------------------------------------------------------------------
  // PICK
  // A tracker that waits only for its comp-ack first, so that the grant's round
  // trip overlaps the ack
  trk_vec_t ack_open;
  trk_vec_t free_open;
  trk_vec_t ack_onehot;
  trk_vec_t free_onehot;
  trk_slot_t ack_idx;
  trk_slot_t free_idx;
  logic ack_found;
  logic free_found;
  trk_vec_t promised_q;

  assign ack_open  = trk_ack_only & ~promised_q;
  assign free_open = trk_free & ~promised_q;

  ihn_first_set #(
      .N(NUM_TRK)
  ) u_ack_first (
      .vec   (ack_open),
      .found (ack_found),
      .idx   (ack_idx),
      .onehot(ack_onehot)
  );

  ihn_first_set #(
      .N(NUM_TRK)
  ) u_free_first (
      .vec   (free_open),
      .found (free_found),
      .idx   (free_idx),
      .onehot(free_onehot)
  );

  assign candidate = ack_found || free_found;
  assign from_free = !ack_found;
  assign pick = ack_found ? ack_idx : free_idx;

  // ---------------------------------------------------------------------------
  // PROMISES
  logic [NUM_TRK-1:0][PORT_W-1:0] owner_port_q;
  logic [NUM_TRK-1:0][CLASS_W-1:0] owner_class_q;
  trk_vec_t pick_onehot;
  trk_vec_t use_onehot_trk;
  trk_vec_t dropped;

  assign pick_onehot = ack_found ? ack_onehot : free_onehot;
  assign promised = promised_q;

  always_comb begin
    for (int unsigned trk = 0; trk < NUM_TRK; trk++) begin
      dropped[trk] = port_drop[owner_port_q[trk]];
    end
  end

  for (genvar trk = 0; trk < NUM_TRK; trk++) begin : g_trk
    logic set_now;
    logic clear_now;

    assign set_now   = credit_fire && pick_onehot[trk];
    assign clear_now = (use_valid && use_onehot_trk[trk]) || dropped[trk];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        promised_q[trk] <= 1'b0;
      end else if (set_now || clear_now) begin
        promised_q[trk] <= set_now;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        owner_port_q[trk]  <= '0;
        owner_class_q[trk] <= '0;
      end else if (set_now) begin
        owner_port_q[trk]  <= credit_port;
        owner_class_q[trk] <= credit_class;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // GRANTED RE-SENDS
  // Every tracker promised to a port and class serves any re-send of that type
  trk_vec_t [NUM_PORTS-1:0] port_match;
  trk_vec_t use_match;
  logic unused_use_found;

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned trk = 0; trk < NUM_TRK; trk++) begin
        port_match[port][trk] = promised_q[trk] && owner_port_q[trk] == PORT_W'(port)
            && owner_class_q[trk] == port_class[port];
      end
      port_has_credit[port]  = port_match[port] != '0;
      port_credit_free[port] = (port_match[port] & trk_free) != '0;
    end
  end

  always_comb begin
    use_match = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (use_onehot[port]) begin
        use_match = use_match | (port_match[port] & trk_free);
      end
    end
  end

  ihn_first_set #(
      .N(NUM_TRK)
  ) u_use_first (
      .vec   (use_match),
      .found (unused_use_found),
      .idx   (use_idx),
      .onehot(use_onehot_trk)
  );

endmodule
