// Assertions of the pending-line CAM and its wait chains.
module ihn_hazard_chk
  import ihn_pkg::*;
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
    input trk_vec_t                          victim_tail
);

  localparam int unsigned NUM_ENTRIES = 2 * NUM_TRK;  // main entries, then victim entries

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
  assert property (haz_dec_sleep_s1 |-> $onehot({main_tail, victim_tail}))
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

endmodule

bind ihn_hazard ihn_hazard_chk u_chk (.*);
