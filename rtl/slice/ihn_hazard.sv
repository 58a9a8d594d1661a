// Pending-line CAM and wait chains of one slice.
module ihn_hazard
  import ihn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Line recorded at allocation in s0
    input logic       arb_haz_alloc_valid,
    input trk_idx_t   arb_haz_alloc_idx,
    input line_addr_t arb_haz_alloc_line,

    // CAM compare in s1
    input  pipe_op_t sf_op_s1,
    output logic     haz_dec_sleep_s1,

    // Victim recorded in s4
    input logic       dec_haz_victim_valid_s4,
    input trk_idx_t   dec_haz_victim_idx_s4,
    input line_addr_t dec_haz_victim_line_s4,

    // Line and victim releases
    input logic     trk_haz_release_valid,
    input trk_idx_t trk_haz_release_idx,
    input logic     trk_haz_victim_done_valid,
    input trk_idx_t trk_haz_victim_done_idx,

    // Requests handed their line
    output trk_vec_t haz_trk_wake
);

  // ---------------------------------------------------------------------------
  // ENTRIES
  // Every tracker has a main entry for its own line and a victim entry. A
  // victim shares its requester's set, so the victim entry keeps only the tag.
  // The next pointer of an entry names the main entry that sleeps behind it.
  trk_vec_t main_valid_q;
  trk_vec_t main_linked_q;
  set_t [NUM_TRK-1:0] main_set_q;
  tag_t [NUM_TRK-1:0] main_tag_q;
  trk_slot_t [NUM_TRK-1:0] main_next_q;
  trk_vec_t victim_valid_q;
  trk_vec_t victim_linked_q;
  tag_t [NUM_TRK-1:0] victim_tag_q;
  trk_slot_t [NUM_TRK-1:0] victim_next_q;

  trk_slot_t alloc_idx;
  trk_slot_t victim_idx;
  trk_slot_t release_idx;
  trk_slot_t victim_done_idx;
  trk_vec_t alloc_onehot;
  trk_vec_t victim_onehot;
  trk_vec_t release_onehot;
  trk_vec_t victim_done_onehot;

  assign alloc_idx = trk_slot(arb_haz_alloc_idx);
  assign victim_idx = trk_slot(dec_haz_victim_idx_s4);
  assign release_idx = trk_slot(trk_haz_release_idx);
  assign victim_done_idx = trk_slot(trk_haz_victim_done_idx);

  always_comb begin
    for (int unsigned trk = 0; trk < NUM_TRK; trk++) begin
      alloc_onehot[trk] = arb_haz_alloc_valid && alloc_idx == trk_slot_t'(trk);
      victim_onehot[trk] = dec_haz_victim_valid_s4 && victim_idx == trk_slot_t'(trk);
      release_onehot[trk] = trk_haz_release_valid && release_idx == trk_slot_t'(trk);
      victim_done_onehot[trk] = trk_haz_victim_done_valid && victim_done_idx == trk_slot_t'(trk);
    end
  end

  // ---------------------------------------------------------------------------
  // S1 COMPARE
  // A new request compares its line with every other main entry and every
  // victim entry. A rerun already owns its line and never sleeps.
  logic op_new;
  line_addr_t op_line;
  set_t op_set;
  tag_t op_tag;
  trk_slot_t op_trk;
  trk_vec_t main_hit;
  trk_vec_t victim_hit;
  trk_vec_t main_tail;
  trk_vec_t victim_tail;

  assign op_new  = sf_op_s1.valid && sf_op_s1.kind == PK_NEW;
  assign op_line = line_of(sf_op_s1.req.addr);
  assign op_set  = set_of(op_line);
  assign op_tag  = tag_of(op_line);
  assign op_trk  = trk_slot(sf_op_s1.trk);

  always_comb begin
    for (int unsigned trk = 0; trk < NUM_TRK; trk++) begin
      logic set_match;
      set_match = main_set_q[trk] == op_set;
      main_hit[trk] = op_new && main_valid_q[trk] && set_match && main_tag_q[trk] == op_tag
          && op_trk != trk_slot_t'(trk);
      victim_hit[trk] = op_new && victim_valid_q[trk] && set_match && victim_tag_q[trk] == op_tag;
    end
  end

  assign main_tail = main_hit & ~main_linked_q;
  assign victim_tail = victim_hit & ~victim_linked_q;
  assign haz_dec_sleep_s1 = (main_hit | victim_hit) != '0;

  // ---------------------------------------------------------------------------
  // LINKS AND WAKE-UPS
  // When the tail leaves in the cycle a new request would link behind it, the
  // request is woken at once instead, because no later release would name it.
  logic link_to_leaving;
  trk_vec_t wake_d;

  assign link_to_leaving = ((main_tail & release_onehot) | (victim_tail & victim_done_onehot))
      != '0;

  always_comb begin
    wake_d = '0;
    if (trk_haz_release_valid && main_linked_q[release_idx]) begin
      wake_d[main_next_q[release_idx]] = 1'b1;
    end
    if (trk_haz_victim_done_valid && victim_linked_q[victim_done_idx]) begin
      wake_d[victim_next_q[victim_done_idx]] = 1'b1;
    end
    if (link_to_leaving) begin
      wake_d[op_trk] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      haz_trk_wake <= '0;
    end else begin
      haz_trk_wake <= wake_d;
    end
  end

  // ---------------------------------------------------------------------------
  // ENTRY UPDATES
  for (genvar trk = 0; trk < NUM_TRK; trk++) begin : g_entry
    logic main_valid_en;
    logic main_linked_en;
    logic victim_valid_en;
    logic victim_linked_en;

    // Main entry
    assign main_valid_en  = alloc_onehot[trk] || release_onehot[trk];
    assign main_linked_en = main_valid_en || main_tail[trk];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        main_valid_q[trk] <= 1'b0;
      end else if (main_valid_en) begin
        main_valid_q[trk] <= alloc_onehot[trk];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        main_linked_q[trk] <= 1'b0;
      end else if (main_linked_en) begin
        main_linked_q[trk] <= !main_valid_en;
      end
    end

    always_ff @(posedge clk) begin
      if (alloc_onehot[trk]) begin
        main_set_q[trk] <= set_of(arb_haz_alloc_line);
        main_tag_q[trk] <= tag_of(arb_haz_alloc_line);
      end
    end

    always_ff @(posedge clk) begin
      if (main_tail[trk]) begin
        main_next_q[trk] <= op_trk;
      end
    end

    // Victim entry
    assign victim_valid_en  = victim_onehot[trk] || victim_done_onehot[trk];
    assign victim_linked_en = victim_valid_en || victim_tail[trk];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        victim_valid_q[trk] <= 1'b0;
      end else if (victim_valid_en) begin
        victim_valid_q[trk] <= victim_onehot[trk];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        victim_linked_q[trk] <= 1'b0;
      end else if (victim_linked_en) begin
        victim_linked_q[trk] <= !victim_valid_en;
      end
    end

    always_ff @(posedge clk) begin
      if (victim_onehot[trk]) begin
        victim_tag_q[trk] <= tag_of(dec_haz_victim_line_s4);
      end
    end

    always_ff @(posedge clk) begin
      if (victim_tail[trk]) begin
        victim_next_q[trk] <= op_trk;
      end
    end
  end

  // Fields the CAM has no use for: the slice bits of every line, the victim's
  // set (the requester's own) and the op's other fields
  logic unused_fields;

  assign unused_fields = ^{
    sf_op_s1,
    arb_haz_alloc_idx,
    arb_haz_alloc_line,
    dec_haz_victim_idx_s4,
    dec_haz_victim_line_s4,
    trk_haz_release_idx,
    trk_haz_victim_done_idx
  };

endmodule
