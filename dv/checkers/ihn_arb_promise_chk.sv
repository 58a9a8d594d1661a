// Assertions of the trackers promised to credit grants.
module ihn_arb_promise_chk
  import ihn_pkg::*;
#(
    localparam int unsigned PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
    localparam int unsigned CLASS_W = QOS_W
) (
    input logic clk,
    input logic rst_n,

    input trk_vec_t  trk_free,
    input trk_vec_t  trk_ack_only,
    input port_vec_t port_drop,

    input logic               candidate,
    input trk_slot_t          pick,
    input logic               credit_fire,
    input logic [ PORT_W-1:0] credit_port,
    input logic [CLASS_W-1:0] credit_class,

    input logic      [NUM_PORTS-1:0][CLASS_W-1:0] port_class,
    input port_vec_t                              port_has_credit,
    input port_vec_t                              port_credit_free,
    input port_vec_t                              use_onehot,
    input logic                                   use_valid,
    input trk_slot_t                              use_idx,

    // Internal state
    input trk_vec_t                        promised_q,
    input logic     [NUM_TRK-1:0][ PORT_W-1:0] owner_port_q,
    input logic     [NUM_TRK-1:0][CLASS_W-1:0] owner_class_q
);

  int unsigned failures = 0;  // read by testbenches

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // PROMISE
  a_fire_known :
  assert property (!$isunknown({credit_fire, use_valid}))
  else begin
    failures++;
    $error;
  end

  // A credit grant promises an open tracker that is free or waits only for its ack
  a_fire_has_tracker :
  assert property (credit_fire |-> candidate && !promised_q[pick]
                   && (trk_free[pick] || trk_ack_only[pick]))
  else begin
    failures++;
    $error;
  end
  a_fire_sets :
  assert property (credit_fire && !port_drop[credit_port] |=> promised_q[$past(
      pick
  )] && owner_port_q[$past(
      pick
  )] == $past(
      credit_port
  ) && owner_class_q[$past(
      pick
  )] == $past(
      credit_class
  ))
  else begin
    failures++;
    $error;
  end

  // The re-send takes a free tracker promised to its own port and class
  a_use_matches :
  assert property (use_valid |-> $onehot(use_onehot) && promised_q[use_idx] && trk_free[use_idx]
                   && use_onehot[owner_port_q[use_idx]]
                   && owner_class_q[use_idx] == port_class[owner_port_q[use_idx]])
  else begin
    failures++;
    $error;
  end

  // A promise ends only when its re-send takes the tracker or its port's link falls
  for (genvar trk = 0; trk < NUM_TRK; trk++) begin : g_trk
    a_promise_kept :
    assert property ($fell(
        promised_q[trk]
    ) |-> $past(
        (use_valid && use_idx == trk_slot_t'(trk)) || port_drop[owner_port_q[trk]]
    ))
    else begin
      failures++;
      $error;
    end

    // A promised tracker never becomes busy with anything but its re-send
    a_promise_holds_tracker :
    assert property (promised_q[trk] && $fell(
        trk_free[trk]
    ) |-> $past(
        use_valid && use_idx == trk_slot_t'(trk)
    ))
    else begin
      failures++;
      $error;
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    a_credit_free_has_credit :
    assert property (port_credit_free[port] |-> port_has_credit[port])
    else begin
      failures++;
      $error;
    end
  end

endmodule

bind ihn_arb_promise ihn_arb_promise_chk u_chk (.*);
