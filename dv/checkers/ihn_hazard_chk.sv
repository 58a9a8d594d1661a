// Assertions of the pending-line CAM and its wait chains.
module ihn_hazard_chk
  import ihn_pkg::*;
  import ihn_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       arb_haz_alloc_valid,
    input trk_idx_t   arb_haz_alloc_idx,
    input line_addr_t arb_haz_alloc_line,
    input pipe_op_t   sf_op_s1,
    input logic       haz_dec_sleep_s1,
    input logic       dec_haz_victim_valid_s4,
    input trk_idx_t   dec_haz_victim_idx_s4,
    input line_addr_t dec_haz_victim_line_s4,
    input logic       trk_haz_release_valid,
    input trk_idx_t   trk_haz_release_idx,
    input logic       trk_haz_victim_done_valid,
    input trk_idx_t   trk_haz_victim_done_idx,
    input trk_vec_t   haz_trk_wake,
    input logic       trk_haz_release_ack,
    input logic       haz_trk_ack_room,
    input cport_vec_t trk_haz_ack_valid,
    input cport_vec_t haz_trk_ack_hit,
    input cport_vec_t haz_trk_busy,
    input slc_cfg_t   regs_haz_cfg,

    // Internal state
    input trk_vec_t                          main_valid_q,
    input trk_vec_t                          main_linked_q,
    input set_t     [NUM_TRK-1:0]            main_set_q,
    input tag_t     [NUM_TRK-1:0]            main_tag_q,
    input logic     [NUM_TRK-1:0][TRK_W-1:0] main_next_q,
    input trk_vec_t                          victim_valid_q,
    input trk_vec_t                          victim_linked_q,
    input tag_t     [NUM_TRK-1:0]            victim_tag_q,
    input logic     [NUM_TRK-1:0][TRK_W-1:0] victim_next_q,
    input logic                              op_new,
    input logic     [  TRK_W-1:0]            op_trk,
    input trk_vec_t                          main_tail,
    input trk_vec_t                          victim_tail,
    input ack_vec_t                          ack_valid_q,
    input ack_vec_t                          ack_acked_q,
    input ack_vec_t                          ack_linked_q,
    input port_idx_t [NUM_ACK-1:0]           ack_port_q,
    input logic     [NUM_ACK-1:0][TRK_W-1:0] ack_trk_q,
    input set_t     [NUM_ACK-1:0]            ack_set_q,
    input tag_t     [NUM_ACK-1:0]            ack_tag_q,
    input logic     [NUM_ACK-1:0][TRK_W-1:0] ack_next_q,
    input ack_vec_t                          ack_tail,
    input ack_vec_t                          ack_release_onehot,
    input logic [NUM_CPORTS-1:0][NUM_ACK-1:0] port_hit
);

  // Main entries, then victim entries, then comp-ack table entries
  localparam int unsigned NUM_ENTRIES = 2 * NUM_TRK + NUM_ACK;

  int unsigned failures = 0;  // read by testbenches

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // The victim's line already in the CAM
  set_t victim_set;
  tag_t victim_tag;
  logic victim_line_pending;

  assign victim_set = set_of(dec_haz_victim_line_s4);
  assign victim_tag = tag_of(dec_haz_victim_line_s4);

  always_comb begin
    victim_line_pending = 1'b0;
    for (int unsigned trk = 0; trk < NUM_TRK; trk++) begin
      if (main_valid_q[trk] && main_set_q[trk] == victim_set && (main_tag_q[trk] == victim_tag
          || (victim_valid_q[trk] && victim_tag_q[trk] == victim_tag))) begin
        victim_line_pending = 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // INPUTS
  a_inputs_known :
  assert property (!$isunknown(
      {
        arb_haz_alloc_valid,
        sf_op_s1.valid,
        dec_haz_victim_valid_s4,
        trk_haz_release_valid,
        trk_haz_victim_done_valid
      }
  ))
  else begin
    failures++;
    $error;
  end

  a_alloc_in_range :
  assert property (arb_haz_alloc_valid |-> int'(arb_haz_alloc_idx) < NUM_TRK)
  else begin
    failures++;
    $error;
  end
  a_victim_in_range :
  assert property (dec_haz_victim_valid_s4 |-> int'(dec_haz_victim_idx_s4) < NUM_TRK)
  else begin
    failures++;
    $error;
  end
  a_release_in_range :
  assert property (trk_haz_release_valid |-> int'(trk_haz_release_idx) < NUM_TRK)
  else begin
    failures++;
    $error;
  end
  a_victim_done_in_range :
  assert property (trk_haz_victim_done_valid |-> int'(trk_haz_victim_done_idx) < NUM_TRK)
  else begin
    failures++;
    $error;
  end
  a_s1_in_range :
  assert property (sf_op_s1.valid |-> int'(sf_op_s1.trk) < NUM_TRK)
  else begin
    failures++;
    $error;
  end

  // Allocation of a free tracker only, release of an allocated one only
  a_alloc_free :
  assert property (arb_haz_alloc_valid |-> !main_valid_q[arb_haz_alloc_idx]
                   && !victim_valid_q[arb_haz_alloc_idx])
  else begin
    failures++;
    $error;
  end
  a_release_allocated :
  assert property (trk_haz_release_valid |-> main_valid_q[trk_haz_release_idx])
  else begin
    failures++;
    $error;
  end
  a_victim_done_recorded :
  assert property (trk_haz_victim_done_valid |-> victim_valid_q[trk_haz_victim_done_idx])
  else begin
    failures++;
    $error;
  end
  a_victim_before_release :
  assert property (trk_haz_release_valid && victim_valid_q[trk_haz_release_idx]
                   |-> trk_haz_victim_done_valid
                       && trk_haz_victim_done_idx == trk_haz_release_idx)
  else begin
    failures++;
    $error;
  end
  a_no_alloc_and_release :
  assert property (arb_haz_alloc_valid && trk_haz_release_valid
                   |-> arb_haz_alloc_idx != trk_haz_release_idx)
  else begin
    failures++;
    $error;
  end

  // A victim belongs to a running tracker, shares its set and starts a chain
  a_victim_owner :
  assert property (dec_haz_victim_valid_s4 |-> main_valid_q[dec_haz_victim_idx_s4]
                   && !victim_valid_q[dec_haz_victim_idx_s4]
                   && set_of(
      dec_haz_victim_line_s4
  ) == main_set_q[dec_haz_victim_idx_s4])
  else begin
    failures++;
    $error;
  end
  a_victim_new_line :
  assert property (dec_haz_victim_valid_s4 |-> !victim_line_pending)
  else begin
    failures++;
    $error;
  end

  // ---------------------------------------------------------------------------
  // OUTPUTS
  a_sleep_new_only :
  assert property (haz_dec_sleep_s1 |-> sf_op_s1.valid && sf_op_s1.kind == PK_NEW)
  else begin
    failures++;
    $error;
  end
  a_one_tail_at_link :
  assert property (haz_dec_sleep_s1 |-> $onehot({main_tail, victim_tail, ack_tail}))
  else begin
    failures++;
    $error;
  end
  a_wake_allocated :
  assert property ((haz_trk_wake & ~main_valid_q) == '0)
  else begin
    failures++;
    $error;
  end

  // ---------------------------------------------------------------------------
  // CHAINS
  // Every settled entry is in a chain; the new request in s1 is not linked yet.
  logic [NUM_ENTRIES-1:0] entry_valid;
  logic [NUM_ENTRIES-1:0] entry_linked;
  logic [NUM_ENTRIES-1:0][TRK_W-1:0] entry_next;
  logic [NUM_ENTRIES-1:0][SET_W+TAG_W-1:0] entry_line;
  logic chains_have_one_tail;
  logic chains_point_to_entries;
  logic chains_single_parent;

  always_comb begin
    for (int unsigned trk = 0; trk < NUM_TRK; trk++) begin
      entry_valid[trk] = main_valid_q[trk] && !(op_new && op_trk == TRK_W'(trk));
      entry_linked[trk] = main_linked_q[trk];
      entry_next[trk] = main_next_q[trk];
      entry_line[trk] = {main_set_q[trk], main_tag_q[trk]};
      entry_valid[NUM_TRK+trk] = victim_valid_q[trk];
      entry_linked[NUM_TRK+trk] = victim_linked_q[trk];
      entry_next[NUM_TRK+trk] = victim_next_q[trk];
      entry_line[NUM_TRK+trk] = {main_set_q[trk], victim_tag_q[trk]};
    end
    for (int unsigned entry = 0; entry < NUM_ACK; entry++) begin
      entry_valid[2*NUM_TRK+entry] = ack_valid_q[entry];
      entry_linked[2*NUM_TRK+entry] = ack_linked_q[entry];
      entry_next[2*NUM_TRK+entry] = ack_next_q[entry];
      entry_line[2*NUM_TRK+entry] = {ack_set_q[entry], ack_tag_q[entry]};
    end
  end

  always_comb begin
    int unsigned tails;
    tails = 0;
    chains_have_one_tail = 1'b1;
    chains_point_to_entries = 1'b1;
    chains_single_parent = 1'b1;
    for (int unsigned entry = 0; entry < NUM_ENTRIES; entry++) begin
      if (entry_valid[entry]) begin
        tails = 0;
        for (int unsigned other = 0; other < NUM_ENTRIES; other++) begin
          if (entry_valid[other] && !entry_linked[other]
              && entry_line[other] == entry_line[entry]) begin
            tails++;
          end
          if (other != entry && entry_valid[other] && entry_linked[other] && entry_linked[entry]
              && entry_next[other] == entry_next[entry]) begin
            chains_single_parent = 1'b0;
          end
        end
        if (tails != 1) begin
          chains_have_one_tail = 1'b0;
        end
        if (entry_linked[entry] && (!main_valid_q[entry_next[entry]]
            || entry_line[entry_next[entry]] != entry_line[entry])) begin
          chains_point_to_entries = 1'b0;
        end
      end
    end
  end

  a_one_tail_per_line :
  assert property (chains_have_one_tail)
  else begin
    failures++;
    $error;
  end
  a_next_is_waiting_entry :
  assert property (chains_point_to_entries)
  else begin
    failures++;
    $error;
  end
  a_one_waiter_per_entry :
  assert property (chains_single_parent)
  else begin
    failures++;
    $error;
  end

  // ---------------------------------------------------------------------------
  // COMP-ACK TABLE
  logic move;
  logic [TRK_W-1:0] move_trk;
  logic table_line_owned;
  logic table_tag_shared;
  logic acked_dropped;

  assign move = trk_haz_release_valid && trk_haz_release_ack;
  assign move_trk = TRK_W'(trk_haz_release_idx);

  // A line in the table is owned by its entry alone: every main entry of that
  // line is a sleeper that some entry points to, or the new request in s1.
  always_comb begin
    table_line_owned = 1'b1;
    table_tag_shared = 1'b0;
    for (int unsigned entry = 0; entry < NUM_ACK; entry++) begin
      if (ack_valid_q[entry]) begin
        for (int unsigned trk = 0; trk < NUM_TRK; trk++) begin
          if (entry_valid[trk] && entry_line[trk] == {ack_set_q[entry], ack_tag_q[entry]}) begin
            logic pointed;
            pointed = 1'b0;
            for (int unsigned other = 0; other < NUM_ENTRIES; other++) begin
              if (entry_valid[other] && entry_linked[other] && entry_next[other] == TRK_W'(trk)
                  && entry_line[other] == entry_line[trk]) begin
                pointed = 1'b1;
              end
            end
            if (!pointed) begin
              table_line_owned = 1'b0;
            end
          end
        end
        for (int unsigned other = 0; other < NUM_ACK; other++) begin
          if (other != entry && ack_valid_q[other] && !ack_acked_q[other] && !ack_acked_q[entry]
              && ack_trk_q[other] == ack_trk_q[entry]) begin
            table_tag_shared = 1'b1;
          end
        end
      end
    end
  end

  // An entry is acknowledged only by its COMP_ACK or a lost link
  always_comb begin
    acked_dropped = 1'b0;
    for (int unsigned entry = 0; entry < NUM_ACK; entry++) begin
      if (ack_valid_q[entry] && !ack_acked_q[entry] && ack_release_onehot[entry]) begin
        acked_dropped = 1'b1;
      end
    end
  end

  a_move_has_room :
  assert property (move |-> haz_trk_ack_room && ack_valid_q != '1)
  else begin
    failures++;
    $error;
  end
  a_move_owns_line :
  assert property (move |-> main_valid_q[move_trk] && !victim_valid_q[move_trk])
  else begin
    failures++;
    $error;
  end
  a_table_line_alone :
  assert property (table_line_owned)
  else begin
    failures++;
    $error;
  end
  a_one_wait_per_tag :
  assert property (!table_tag_shared)
  else begin
    failures++;
    $error;
  end
  a_release_acknowledged :
  assert property (!acked_dropped)
  else begin
    failures++;
    $error;
  end

  for (genvar port = 0; port < NUM_CPORTS; port++) begin : g_port
    logic owes;

    always_comb begin
      owes = 1'b0;
      for (int unsigned entry = 0; entry < NUM_ACK; entry++) begin
        if (ack_valid_q[entry] && !ack_acked_q[entry] && ack_port_q[entry] == port_idx_t'(port)) begin
          owes = 1'b1;
        end
      end
    end

    a_ack_one_entry :
    assert property ($onehot0(port_hit[port]))
    else begin
      failures++;
      $error;
    end
    a_ack_hit_valid :
    assert property (haz_trk_ack_hit[port] |-> trk_haz_ack_valid[port])
    else begin
      failures++;
      $error;
    end
    a_busy_while_owed :
    assert property (haz_trk_busy[port] == owes)
    else begin
      failures++;
      $error;
    end
  end

  // A lost link acknowledges the port's entries in the next cycle
  for (genvar entry = 0; entry < NUM_ACK; entry++) begin : g_entry
    a_link_loss_acks :
    assert property (ack_valid_q[entry] && !ack_acked_q[entry]
                     && !regs_haz_cfg.link_up[ack_port_q[entry][$clog2(NUM_CPORTS)-1:0]]
                     |=> ack_acked_q[entry])
    else begin
      failures++;
      $error;
    end
  end

endmodule

bind ihn_hazard ihn_hazard_chk u_chk (.*);
