// Proof harness of the pending-line CAM: one owner per line and no lost wake-up.
module ihn_hazard_formal
  import ihn_pkg::*;
  import ihn_trk_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic       arb_haz_alloc_valid,
    input trk_idx_t   arb_haz_alloc_idx,
    input line_addr_t arb_haz_alloc_line,
    input pipe_op_t   other_op_s1,  // s1 operation when no allocation precedes it
    input logic       dec_haz_victim_valid_s4,
    input trk_idx_t   dec_haz_victim_idx_s4,
    input line_addr_t dec_haz_victim_line_s4,
    input logic       trk_haz_release_valid,
    input trk_idx_t   trk_haz_release_idx,
    input logic       trk_haz_victim_done_valid,
    input trk_idx_t   trk_haz_victim_done_idx,

    input line_addr_t track_line  // free choice of the tracked line
);

  localparam int unsigned VIEW_W = 2;  // one set bit and one tag bit

  typedef enum logic [1:0] {
    TRK_FREE     = 2'd0,
    TRK_LOOKUP   = 2'd1,
    TRK_SLEEPING = 2'd2,
    TRK_OWNER    = 2'd3
  } trk_state_e;

  pipe_op_t sf_op_s1;
  logic     haz_dec_sleep_s1;
  trk_vec_t haz_trk_wake;

  // The comp-ack table is left out of this proof: no tracker moves to it, so
  // every release is a line release as before the table.
  slc_cfg_t                    regs_haz_cfg;
  logic                        haz_trk_ack_room;
  cport_vec_t                  haz_trk_ack_hit;
  trk_vec_t                    haz_trk_ack_held;
  cport_vec_t                  haz_trk_busy;
  ack_vec_t                    haz_trk_ack_lock;
  set_t       [NUM_ACK-1:0]    haz_trk_ack_lock_set;
  way_t       [NUM_ACK-1:0]    haz_trk_ack_lock_way;
  logic                        haz_trk_ack_rel_valid;
  logic                        haz_trk_ack_rel_lock;
  set_t                        haz_trk_ack_rel_set;
  tag_t                        haz_trk_ack_rel_tag;
  way_t                        haz_trk_ack_rel_way;

  always_comb begin
    regs_haz_cfg = '0;
    regs_haz_cfg.link_up = '1;
  end

  ihn_hazard u_dut (
      .clk                      (clk),
      .rst_n                    (rst_n),
      .regs_haz_cfg             (regs_haz_cfg),
      .arb_haz_alloc_valid      (arb_haz_alloc_valid),
      .arb_haz_alloc_idx        (arb_haz_alloc_idx),
      .arb_haz_alloc_line       (arb_haz_alloc_line),
      .sf_op_s1                 (sf_op_s1),
      .haz_dec_sleep_s1         (haz_dec_sleep_s1),
      .dec_haz_victim_valid_s4  (dec_haz_victim_valid_s4),
      .dec_haz_victim_idx_s4    (dec_haz_victim_idx_s4),
      .dec_haz_victim_line_s4   (dec_haz_victim_line_s4),
      .trk_haz_release_valid    (trk_haz_release_valid),
      .trk_haz_release_idx      (trk_haz_release_idx),
      .trk_haz_release_ack      (1'b0),
      .trk_haz_release_port     ('0),
      .trk_haz_release_lock     (1'b0),
      .trk_haz_release_way      ('0),
      .trk_haz_release_acked    (1'b0),
      .trk_haz_victim_done_valid(trk_haz_victim_done_valid),
      .trk_haz_victim_done_idx  (trk_haz_victim_done_idx),
      .haz_trk_ack_room         (haz_trk_ack_room),
      .trk_haz_ack_valid        ('0),
      .trk_haz_ack_trk          ('0),
      .haz_trk_ack_hit          (haz_trk_ack_hit),
      .haz_trk_ack_held         (haz_trk_ack_held),
      .haz_trk_busy             (haz_trk_busy),
      .haz_trk_ack_lock         (haz_trk_ack_lock),
      .haz_trk_ack_lock_set     (haz_trk_ack_lock_set),
      .haz_trk_ack_lock_way     (haz_trk_ack_lock_way),
      .haz_trk_ack_rel_valid    (haz_trk_ack_rel_valid),
      .haz_trk_ack_rel_lock     (haz_trk_ack_rel_lock),
      .haz_trk_ack_rel_set      (haz_trk_ack_rel_set),
      .haz_trk_ack_rel_tag      (haz_trk_ack_rel_tag),
      .haz_trk_ack_rel_way      (haz_trk_ack_rel_way),
      .haz_trk_wake             (haz_trk_wake)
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

  // LINES
  // Lines differ only in one set bit and one tag bit, enough for two lines
  // of one set and two sets.
  function automatic logic [VIEW_W-1:0] view(line_addr_t line);
    return {tag_of(line)[0], set_of(line)[0]};
  endfunction

  function automatic logic narrow(line_addr_t line);
    return line == line_from(slice_idx_t'(0), set_t'(set_of(line)[0]), tag_t'(tag_of(line)[0]));
  endfunction

  // S1 OPERATION
  // A new request reaches s1 in the cycle after its allocation with its own
  // tracker and line. Any other cycle carries some other kind of operation.
  logic       alloc_q;
  trk_idx_t   alloc_idx_q;
  line_addr_t alloc_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_q      <= 1'b0;
      alloc_idx_q  <= '0;
      alloc_line_q <= '0;
    end else begin
      alloc_q      <= arb_haz_alloc_valid;
      alloc_idx_q  <= arb_haz_alloc_idx;
      alloc_line_q <= arb_haz_alloc_line;
    end
  end

  always_comb begin
    sf_op_s1 = other_op_s1;
    if (alloc_q) begin
      sf_op_s1.valid    = 1'b1;
      sf_op_s1.kind     = PK_NEW;
      sf_op_s1.trk      = alloc_idx_q;
      sf_op_s1.req.addr = {alloc_line_q, LINE_OFFSET_W'(0)};
    end else if (other_op_s1.kind == PK_NEW) begin
      sf_op_s1.valid = 1'b0;
    end
  end

  // TRACKERS
  trk_state_e [NUM_TRK-1:0]             state_q;
  logic       [NUM_TRK-1:0][VIEW_W-1:0] line_q;
  logic       [NUM_TRK-1:0]             victim_q;
  logic       [NUM_TRK-1:0][VIEW_W-1:0] victim_line_q;

  // A victim is never a line or victim of an allocated tracker, by the way
  // locks and the set interlock, and shares its requester's set
  logic victim_locked;

  always_comb begin
    victim_locked = 1'b0;
    for (int unsigned trk = 0; trk < NUM_TRK; trk++) begin
      if ((state_q[trk] != TRK_FREE) && (line_q[trk] == view(dec_haz_victim_line_s4))) begin
        victim_locked = 1'b1;
      end
      if (victim_q[trk] && (victim_line_q[trk] == view(dec_haz_victim_line_s4))) begin
        victim_locked = 1'b1;
      end
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (int'(arb_haz_alloc_idx) < NUM_TRK);
      assume (int'(dec_haz_victim_idx_s4) < NUM_TRK);
      assume (int'(trk_haz_release_idx) < NUM_TRK);
      assume (int'(trk_haz_victim_done_idx) < NUM_TRK);
      assume (narrow(arb_haz_alloc_line) && narrow(dec_haz_victim_line_s4) && narrow(track_line));
      assume (!arb_haz_alloc_valid || ((state_q[trk_slot(arb_haz_alloc_idx)] == TRK_FREE)
                                       && !victim_q[trk_slot(arb_haz_alloc_idx)]));
      assume (!dec_haz_victim_valid_s4
              || ((state_q[trk_slot(dec_haz_victim_idx_s4)] == TRK_OWNER)
                  && !victim_q[trk_slot(dec_haz_victim_idx_s4)] && !victim_locked
                  && (set_of(dec_haz_victim_line_s4)[0] == line_q[trk_slot(dec_haz_victim_idx_s4)][0])));
      assume (!trk_haz_release_valid || (state_q[trk_slot(trk_haz_release_idx)] == TRK_OWNER));
      assume (!trk_haz_victim_done_valid || victim_q[trk_slot(trk_haz_victim_done_idx)]);
    end
  end

  line_addr_t track_q;

  always_ff @(posedge clk) begin
    track_q <= track_line;
  end

  always_comb begin
    if (started_q) begin
      assume (track_line == track_q);
    end
  end

  logic [NUM_TRK-1:0] owns;
  logic [NUM_TRK-1:0] waits;

  for (genvar trk = 0; trk < NUM_TRK; trk++) begin : g_trk
    logic alloc_here;
    logic lookup_here;
    logic release_here;
    logic victim_here;
    logic victim_done_here;

    assign alloc_here = arb_haz_alloc_valid && (trk_slot(arb_haz_alloc_idx) == trk_slot_t'(trk));
    assign lookup_here = alloc_q && (trk_slot(alloc_idx_q) == trk_slot_t'(trk));
    assign release_here = trk_haz_release_valid && (trk_slot(trk_haz_release_idx) == trk_slot_t'(trk));
    assign victim_here = dec_haz_victim_valid_s4 && (trk_slot(dec_haz_victim_idx_s4) == trk_slot_t'(trk));
    assign victim_done_here = trk_haz_victim_done_valid
        && (trk_slot(trk_haz_victim_done_idx) == trk_slot_t'(trk));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[trk] <= TRK_FREE;
        line_q[trk]  <= '0;
      end else if (alloc_here) begin
        state_q[trk] <= TRK_LOOKUP;
        line_q[trk]  <= view(arb_haz_alloc_line);
      end else if (lookup_here) begin
        state_q[trk] <= haz_dec_sleep_s1 ? TRK_SLEEPING : TRK_OWNER;
      end else if ((state_q[trk] == TRK_SLEEPING) && haz_trk_wake[trk]) begin
        state_q[trk] <= TRK_OWNER;
      end else if (release_here) begin
        state_q[trk] <= TRK_FREE;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        victim_q[trk]      <= 1'b0;
        victim_line_q[trk] <= '0;
      end else if (victim_here) begin
        victim_q[trk]      <= 1'b1;
        victim_line_q[trk] <= view(dec_haz_victim_line_s4);
      end else if (victim_done_here) begin
        victim_q[trk] <= 1'b0;
      end
    end

    assign owns[trk] = ((state_q[trk] == TRK_OWNER) && (line_q[trk] == view(track_line)))
        || (victim_q[trk] && (victim_line_q[trk] == view(track_line)));
    assign waits[trk] = (state_q[trk] == TRK_SLEEPING) && (line_q[trk] == view(track_line));

    // Only a sleeping request is woken
    a_wake_sleeper :
    assert property (@(posedge clk) !rst_n || !haz_trk_wake[trk] || (state_q[trk] == TRK_SLEEPING));
  end

  // One owner of the tracked line at a time
  a_one_owner :
  assert property (@(posedge clk) !rst_n || ((owns & (owns - NUM_TRK'(1))) == '0));

  // A line without an owner hands itself to a waiting request within two cycles
  logic [1:0] orphan_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      orphan_q <= '0;
    end else if ((waits == '0) || (owns != '0)) begin
      orphan_q <= '0;
    end else if (orphan_q != 2'd3) begin
      orphan_q <= orphan_q + 2'd1;
    end
  end

  a_no_lost_wake :
  assert property (@(posedge clk) !rst_n || (orphan_q <= 2'd2));

  // ---------------------------------------------------------------------------
  // INVARIANTS
  // The chains of the CAM as the harness sees them. Entry e below NUM_TRK is
  // the main entry of tracker e, the others are victim entries. An entry
  // counts from its lookup or its record in s4, never during the lookup's own
  // cycle, in which no compare can hit it. With these, the two properties
  // above close by induction.
  localparam int unsigned NUM_ENTRY = 2 * NUM_TRK;

  logic      [NUM_ENTRY-1:0]             entry_valid;
  logic      [NUM_ENTRY-1:0]             entry_linked;
  logic      [NUM_ENTRY-1:0][VIEW_W-1:0] entry_line;
  trk_slot_t [NUM_ENTRY-1:0]             entry_next;
  logic      [  NUM_TRK-1:0]             sleeper_named;
  logic      [  NUM_TRK-1:0]             chain_ends;

  always_comb begin
    for (int unsigned trk = 0; trk < NUM_TRK; trk++) begin
      entry_valid[trk] = (state_q[trk] == TRK_SLEEPING) || (state_q[trk] == TRK_OWNER);
      entry_linked[trk] = u_dut.main_linked_q[trk];
      entry_line[trk] = line_q[trk];
      entry_next[trk] = u_dut.main_next_q[trk];
      entry_valid[NUM_TRK+trk] = victim_q[trk];
      entry_linked[NUM_TRK+trk] = u_dut.victim_linked_q[trk];
      entry_line[NUM_TRK+trk] = victim_line_q[trk];
      entry_next[NUM_TRK+trk] = u_dut.victim_next_q[trk];
    end
  end

  // Every sleeper is named by exactly one linked entry or is being woken
  always_comb begin
    sleeper_named = '0;
    for (int unsigned entry = 0; entry < NUM_ENTRY; entry++) begin
      if (entry_linked[entry]) begin
        sleeper_named[entry_next[entry]] = 1'b1;
      end
    end
  end

  // Following the links from a main entry ends at an unlinked entry
  always_comb begin
    for (int unsigned trk = 0; trk < NUM_TRK; trk++) begin
      trk_slot_t node;
      logic ends;
      node = trk_slot_t'(trk);
      ends = 1'b0;
      for (int unsigned step = 0; step < NUM_TRK; step++) begin
        if (!ends) begin
          if (u_dut.main_linked_q[node]) begin
            node = u_dut.main_next_q[node];
          end else begin
            ends = 1'b1;
          end
        end
      end
      chain_ends[trk] = ends;
    end
  end

  // Nothing moves to the comp-ack table here, so it stays empty
  a_table_empty :
  assert property (@(posedge clk) !rst_n || (u_dut.ack_valid_q == '0));

  for (genvar trk = 0; trk < NUM_TRK; trk++) begin : g_inv_trk
    a_main_valid :
    assert property (@(posedge clk) !rst_n || (u_dut.main_valid_q[trk] == (state_q[trk] != TRK_FREE)));

    a_main_line :
    assert property (@(posedge clk) !rst_n || (state_q[trk] == TRK_FREE)
                     || ((u_dut.main_set_q[trk] == set_t'(line_q[trk][0]))
                         && (u_dut.main_tag_q[trk] == tag_t'(line_q[trk][1]))));

    a_victim_valid :
    assert property (@(posedge clk) !rst_n || (u_dut.victim_valid_q[trk] == victim_q[trk]));

    a_victim_line :
    assert property (@(posedge clk) !rst_n || !victim_q[trk]
                     || ((u_dut.victim_tag_q[trk] == tag_t'(victim_line_q[trk][1]))
                         && (u_dut.main_set_q[trk] == set_t'(victim_line_q[trk][0]))
                         && (victim_line_q[trk][0] == line_q[trk][0])));

    a_lookup :
    assert property (@(posedge clk) !rst_n || ((state_q[trk] == TRK_LOOKUP)
                     == (alloc_q && (trk_slot(alloc_idx_q) == trk_slot_t'(trk)))));

    a_main_linked :
    assert property (@(posedge clk) !rst_n || !u_dut.main_linked_q[trk] || entry_valid[trk]);

    a_victim_linked :
    assert property (@(posedge clk) !rst_n || !u_dut.victim_linked_q[trk] || victim_q[trk]);

    a_sleeper_named :
    assert property (@(posedge clk) !rst_n || (state_q[trk] != TRK_SLEEPING)
                     || (sleeper_named[trk] != haz_trk_wake[trk]));

    a_chain_ends :
    assert property (@(posedge clk) !rst_n || chain_ends[trk]);
  end

  a_lookup_line :
  assert property (@(posedge clk) !rst_n || !alloc_q
                   || ((int'(alloc_idx_q) < NUM_TRK) && narrow(alloc_line_q)
                       && (view(alloc_line_q) == line_q[trk_slot(alloc_idx_q)])));

  for (genvar entry = 0; entry < NUM_ENTRY; entry++) begin : g_inv_entry
    // A link names a sleeper on the same line that is not being woken
    a_link_target :
    assert property (@(posedge clk) !rst_n || !entry_linked[entry]
                     || ((state_q[entry_next[entry]] == TRK_SLEEPING)
                         && (line_q[entry_next[entry]] == entry_line[entry])
                         && !haz_trk_wake[entry_next[entry]]));

    // No two links name the same sleeper
    for (genvar other = entry + 1; other < NUM_ENTRY; other++) begin : g_other
      a_link_unique :
      assert property (@(posedge clk) !rst_n || !entry_linked[entry] || !entry_linked[other]
                       || (entry_next[entry] != entry_next[other]));
    end
  end

  // An orphan wakes its sleeper in the cycle it is seen
  a_orphan_brief :
  assert property (@(posedge clk) !rst_n || (orphan_q == 2'd0) || (owns != '0));

  // A line has one tail at most
  for (genvar line = 0; line < 2 ** VIEW_W; line++) begin : g_inv_line
    logic [NUM_ENTRY-1:0] tail;

    always_comb begin
      for (int unsigned entry = 0; entry < NUM_ENTRY; entry++) begin
        tail[entry] = entry_valid[entry] && !entry_linked[entry]
            && (entry_line[entry] == VIEW_W'(line));
      end
    end

    a_one_tail :
    assert property (@(posedge clk) !rst_n || ((tail & (tail - NUM_ENTRY'(1))) == '0));
  end

  c_chain :
  cover property (@(posedge clk) rst_n && (owns != '0) && ((waits & (waits - NUM_TRK'(1))) != '0));

endmodule
