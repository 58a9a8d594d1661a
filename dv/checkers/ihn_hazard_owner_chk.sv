// Line ownership assertions of the pending-line CAM, at its ports.
module ihn_hazard_owner_chk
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

    // Comp-ack table lines, owners until their release
    input ack_vec_t             ack_valid_q,
    input set_t [NUM_ACK-1:0]   ack_set_q,
    input tag_t [NUM_ACK-1:0]   ack_tag_q,
    input ack_vec_t             ack_release_onehot,
    input logic                 ack_release,
    input logic [ACK_W-1:0]     ack_release_idx
);

  typedef enum logic [1:0] {
    TRK_FREE     = 2'd0,
    TRK_LOOKUP   = 2'd1,
    TRK_SLEEPING = 2'd2,
    TRK_OWNER    = 2'd3
  } trk_state_e;

  // TRACKER VIEW
  // A tracker owns its line from a lookup that does not sleep, or from its
  // wake-up, until its release, and owns its victim from s4 until the victim
  // is done. A tracker that moves to the comp-ack table hands its line to the
  // table entry, which owns it until the entry's release. The set and tag of
  // a line name it, as in the CAM.
  trk_state_e [NUM_TRK-1:0] state_q;
  line_addr_t [NUM_TRK-1:0] line_q;
  logic       [NUM_TRK-1:0] victim_q;
  line_addr_t [NUM_TRK-1:0] victim_line_q;

  logic       lookup;
  trk_slot_t  lookup_trk;
  line_addr_t lookup_line;
  trk_slot_t  release_trk;
  logic       line_release;
  line_addr_t table_line;
  trk_slot_t  victim_done_trk;

  assign lookup          = sf_op_s1.valid && (sf_op_s1.kind == PK_NEW);
  assign lookup_trk      = trk_slot(sf_op_s1.trk);
  assign lookup_line     = line_of(sf_op_s1.req.addr);
  assign release_trk     = trk_slot(trk_haz_release_idx);
  assign line_release    = trk_haz_release_valid && !trk_haz_release_ack;
  assign table_line      = line_from_parts(ack_set_q[ack_release_idx], ack_tag_q[ack_release_idx]);
  assign victim_done_trk = trk_slot(trk_haz_victim_done_idx);

  function automatic logic same_line(line_addr_t a, line_addr_t b);
    return (set_of(a) == set_of(b)) && (tag_of(a) == tag_of(b));
  endfunction

  // A line of the table's set and tag, with the slice bits left zero
  function automatic line_addr_t line_from_parts(set_t set, tag_t tag);
    return line_from('0, set, tag);
  endfunction

  // Trackers other than skip that own the line after this cycle's releases
  function automatic trk_vec_t owners_of(line_addr_t line, trk_slot_t skip, logic skip_valid = 1'b1);
    trk_vec_t owners;
    owners = '0;
    for (int unsigned trk = 0; trk < NUM_TRK; trk++) begin
      if (!skip_valid || trk_slot_t'(trk) != skip) begin
        if ((state_q[trk] == TRK_OWNER) && same_line(line_q[trk], line)
            && !(line_release && (release_trk == trk_slot_t'(trk)))) begin
          owners[trk] = 1'b1;
        end
        if (victim_q[trk] && same_line(victim_line_q[trk], line)
            && !(trk_haz_victim_done_valid && (victim_done_trk == trk_slot_t'(trk)))) begin
          owners[trk] = 1'b1;
        end
      end
    end
    return owners;
  endfunction

  // Table entries that own the line after this cycle's table release
  function automatic ack_vec_t table_owners_of(line_addr_t line);
    ack_vec_t owners;
    for (int unsigned entry = 0; entry < NUM_ACK; entry++) begin
      owners[entry] = ack_valid_q[entry] && !ack_release_onehot[entry]
          && (ack_set_q[entry] == set_of(line)) && (ack_tag_q[entry] == tag_of(line));
    end
    return owners;
  endfunction

  function automatic trk_vec_t sleepers_of(line_addr_t line);
    trk_vec_t sleepers;
    sleepers = '0;
    for (int unsigned trk = 0; trk < NUM_TRK; trk++) begin
      sleepers[trk] = (state_q[trk] == TRK_SLEEPING) && same_line(line_q[trk], line);
    end
    return sleepers;
  endfunction

  for (genvar trk = 0; trk < NUM_TRK; trk++) begin : g_trk
    logic alloc_here;
    logic lookup_here;
    logic release_here;
    logic victim_here;
    logic victim_done_here;

    assign alloc_here = arb_haz_alloc_valid && (trk_slot(arb_haz_alloc_idx) == trk_slot_t'(trk));
    assign lookup_here = lookup && (lookup_trk == trk_slot_t'(trk));
    assign release_here = trk_haz_release_valid && (release_trk == trk_slot_t'(trk));
    assign victim_here = dec_haz_victim_valid_s4 && (trk_slot(dec_haz_victim_idx_s4) == trk_slot_t'(trk));
    assign victim_done_here = trk_haz_victim_done_valid && (victim_done_trk == trk_slot_t'(trk));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        state_q[trk] <= TRK_FREE;
        line_q[trk]  <= '0;
      end else if (alloc_here) begin
        state_q[trk] <= TRK_LOOKUP;
        line_q[trk]  <= arb_haz_alloc_line;
      end else if (lookup_here && (state_q[trk] == TRK_LOOKUP)) begin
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
        victim_line_q[trk] <= dec_haz_victim_line_s4;
      end else if (victim_done_here) begin
        victim_q[trk] <= 1'b0;
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ONE OWNER PER LINE
  // Ownership starts only at a lookup that does not sleep, a wake-up or a
  // victim, so each start is checked against every other owner.
  a_lookup_owner_alone :
  assert property (lookup && !haz_dec_sleep_s1 && (state_q[lookup_trk] == TRK_LOOKUP)
                   |-> owners_of(lookup_line, lookup_trk) == '0
                       && table_owners_of(lookup_line) == '0);
  a_victim_owner_alone :
  assert property (dec_haz_victim_valid_s4
                   |-> owners_of(dec_haz_victim_line_s4, trk_slot(dec_haz_victim_idx_s4)) == '0
                       && table_owners_of(dec_haz_victim_line_s4) == '0);

  for (genvar trk = 0; trk < NUM_TRK; trk++) begin : g_wake
    a_wake_sleeper :
    assert property (haz_trk_wake[trk] |-> state_q[trk] == TRK_SLEEPING);
    a_wake_owner_alone :
    assert property (haz_trk_wake[trk] |-> owners_of(line_q[trk], trk_slot_t'(trk)) == '0
                     && table_owners_of(line_q[trk]) == '0);
  end

  // NO LOST WAKE-UP
  // When the last owner of a line leaves while requests sleep on it, or a
  // request links behind a leaving owner, one of them is woken within two
  // cycles. The sleepers due a wake-up are held in registers for two cycles.
  logic     release_leaves;
  logic     table_leaves;
  logic     victim_leaves;
  logic     link_leaves;
  trk_vec_t release_due_d;
  trk_vec_t victim_due_d;
  trk_vec_t link_due_d;
  trk_vec_t release_due_q;
  trk_vec_t victim_due_q;
  trk_vec_t link_due_q;
  trk_vec_t release_late_q;
  trk_vec_t victim_late_q;
  trk_vec_t link_late_q;

  assign release_leaves = line_release && (state_q[release_trk] == TRK_OWNER)
      && (owners_of(line_q[release_trk], release_trk) == '0)
      && (table_owners_of(line_q[release_trk]) == '0);
  assign table_leaves = ack_release && (owners_of(table_line, '0, 1'b0) == '0)
      && (table_owners_of(table_line) == '0);
  assign victim_leaves = trk_haz_victim_done_valid
      && (owners_of(victim_line_q[victim_done_trk], victim_done_trk) == '0);
  assign link_leaves = lookup && haz_dec_sleep_s1 && (state_q[lookup_trk] == TRK_LOOKUP)
      && (owners_of(lookup_line, lookup_trk) == '0) && (table_owners_of(lookup_line) == '0)
      && ((sleepers_of(lookup_line) & ~(trk_vec_t'(1) << lookup_trk)) == '0);

  assign release_due_d = (release_leaves ? sleepers_of(line_q[release_trk]) : '0)
      | (table_leaves ? sleepers_of(table_line) : '0);
  assign victim_due_d = victim_leaves ? sleepers_of(victim_line_q[victim_done_trk]) : '0;
  assign link_due_d = link_leaves ? (trk_vec_t'(1) << lookup_trk) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      release_due_q  <= '0;
      victim_due_q   <= '0;
      link_due_q     <= '0;
      release_late_q <= '0;
      victim_late_q  <= '0;
      link_late_q    <= '0;
    end else begin
      release_due_q  <= release_due_d;
      victim_due_q   <= victim_due_d;
      link_due_q     <= link_due_d;
      release_late_q <= ((haz_trk_wake & release_due_q) == '0) ? release_due_q : '0;
      victim_late_q  <= ((haz_trk_wake & victim_due_q) == '0) ? victim_due_q : '0;
      link_late_q    <= ((haz_trk_wake & link_due_q) == '0) ? link_due_q : '0;
    end
  end

  a_release_wakes :
  assert property ((release_late_q != '0) |-> (haz_trk_wake & release_late_q) != '0);
  a_victim_done_wakes :
  assert property ((victim_late_q != '0) |-> (haz_trk_wake & victim_late_q) != '0);
  a_link_to_leaving_wakes :
  assert property ((link_late_q != '0) |-> (haz_trk_wake & link_late_q) != '0);

endmodule

bind ihn_hazard ihn_hazard_owner_chk u_ihn_hazard_owner_chk (.*);
