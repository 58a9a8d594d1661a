// Pending-line CAM, comp-ack table and wait chains of one slice.
module ihn_hazard
  import ihn_pkg::*;
  import ihn_trk_pkg::*;
#(
    parameter int unsigned SLICE_ID = 0
) (
    input logic clk,
    input logic rst_n,

    // Only the link state is read
    // verilator lint_off UNUSEDSIGNAL
    input slc_cfg_t regs_haz_cfg,
    // verilator lint_on UNUSEDSIGNAL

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

    // Line and victim releases, and moves into the comp-ack table
    input logic      trk_haz_release_valid,
    input trk_idx_t  trk_haz_release_idx,
    input logic      trk_haz_release_ack,    // the line moves to the table
    input port_idx_t trk_haz_release_port,
    input logic      trk_haz_release_lock,
    input way_t      trk_haz_release_way,
    input logic      trk_haz_release_acked,  // its COMP_ACK arrived in this cycle
    input logic      trk_haz_victim_done_valid,
    input trk_idx_t  trk_haz_victim_done_idx,
    output logic     haz_trk_ack_room,

    // COMP_ACKs with this slice's home tag
    input  cport_vec_t                  trk_haz_ack_valid,
    input  trk_idx_t   [NUM_CPORTS-1:0] trk_haz_ack_trk,
    output cport_vec_t                  haz_trk_ack_hit,
    output trk_vec_t                    haz_trk_ack_held,
    output cport_vec_t                  haz_trk_busy,

    // Way locks of the table's lines
    output ack_vec_t                haz_trk_ack_lock,
    output set_t     [NUM_ACK-1:0]  haz_trk_ack_lock_set,
    output way_t     [NUM_ACK-1:0]  haz_trk_ack_lock_way,

    // Table release, one cycle late
    output logic haz_trk_ack_rel_valid,
    output logic haz_trk_ack_rel_lock,
    output set_t haz_trk_ack_rel_set,
    output tag_t haz_trk_ack_rel_tag,
    output way_t haz_trk_ack_rel_way,

    // Requests handed their line
    output trk_vec_t haz_trk_wake,

    // Lines read by index for the tracker unit's picks
    input  trk_idx_t   trk_haz_rerun_idx,
    output line_addr_t haz_trk_rerun_line,
    input  trk_idx_t   trk_haz_rd_idx,
    output line_addr_t haz_trk_rd_line,
    input  trk_idx_t   trk_haz_wr_idx,
    input  logic       trk_haz_wr_victim,
    output line_addr_t haz_trk_wr_line,
    input  trk_idx_t   trk_haz_snp_idx,
    output line_addr_t haz_trk_snp_line,
    output line_addr_t haz_trk_release_line,
    input  trk_idx_t   trk_haz_recheck_idx,
    output set_t       haz_trk_recheck_set,

    // Compares every tracker makes with its own line
    input  set_t       trk_haz_mask_set,
    output trk_vec_t   haz_trk_mask_set_hit,
    output trk_vec_t   haz_trk_release_set_hit,
    output trk_vec_t   haz_trk_ack_rel_set_hit,
    input  line_addr_t trk_haz_released_line,
    output trk_vec_t   haz_trk_released_hit,
    output trk_vec_t   haz_trk_ack_rel_line_hit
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

  // Comp-ack table
  ack_vec_t ack_valid_q;
  ack_vec_t ack_acked_q;
  ack_vec_t ack_linked_q;
  ack_vec_t ack_lock_q;
  port_idx_t [NUM_ACK-1:0] ack_port_q;
  trk_slot_t [NUM_ACK-1:0] ack_trk_q;
  set_t [NUM_ACK-1:0] ack_set_q;
  tag_t [NUM_ACK-1:0] ack_tag_q;
  way_t [NUM_ACK-1:0] ack_way_q;
  trk_slot_t [NUM_ACK-1:0] ack_next_q;

  trk_slot_t alloc_idx;
  trk_slot_t victim_idx;
  trk_slot_t release_idx;
  trk_slot_t victim_done_idx;
  trk_vec_t alloc_onehot;
  trk_vec_t victim_onehot;
  trk_vec_t release_onehot;
  trk_vec_t victim_done_onehot;
  logic move;
  logic line_release;

  assign alloc_idx = trk_slot(arb_haz_alloc_idx);
  assign victim_idx = trk_slot(dec_haz_victim_idx_s4);
  assign release_idx = trk_slot(trk_haz_release_idx);
  assign victim_done_idx = trk_slot(trk_haz_victim_done_idx);
  assign move = trk_haz_release_valid && trk_haz_release_ack;
  assign line_release = trk_haz_release_valid && !trk_haz_release_ack;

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
  // A new request compares its line with every other main entry, every victim
  // entry and every table entry. A rerun already owns its line and never
  // sleeps. A table entry never holds the request's own line, even when it
  // names the same tracker index.
  logic op_new;
  line_addr_t op_line;
  set_t op_set;
  tag_t op_tag;
  trk_slot_t op_trk;
  trk_vec_t main_hit;
  trk_vec_t victim_hit;
  ack_vec_t ack_hit;
  trk_vec_t main_tail;
  trk_vec_t victim_tail;
  ack_vec_t ack_tail;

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
    for (int unsigned entry = 0; entry < NUM_ACK; entry++) begin
      ack_hit[entry] = op_new && ack_valid_q[entry] && ack_set_q[entry] == op_set
          && ack_tag_q[entry] == op_tag;
    end
  end

  assign main_tail = main_hit & ~main_linked_q;
  assign victim_tail = victim_hit & ~victim_linked_q;
  assign ack_tail = ack_hit & ~ack_linked_q;
  assign haz_dec_sleep_s1 = (main_hit | victim_hit) != '0 || ack_hit != '0;

  // The tracker unit masks the table's ways with its own, for the op whose
  // mask it reads
  assign haz_trk_ack_lock = ack_valid_q & ack_lock_q;
  assign haz_trk_ack_lock_set = ack_set_q;

  // A word stays in place after its release, and its index is handed out
  // again only after the tracker has freed
  function automatic line_addr_t main_line(trk_idx_t trk);
    return line_from(slice_idx_t'(SLICE_ID), main_set_q[trk_slot(trk)], main_tag_q[trk_slot(trk)]);
  endfunction

  function automatic line_addr_t victim_line(trk_idx_t trk);
    return line_from(slice_idx_t'(SLICE_ID), main_set_q[trk_slot(trk)],
                     victim_tag_q[trk_slot(trk)]);
  endfunction

  // The functions read the words themselves, so the reads sit in an always_comb
  // block, which follows them as a continuous assignment would not
  always_comb begin
    haz_trk_rerun_line = main_line(trk_haz_rerun_idx);
    haz_trk_rd_line = main_line(trk_haz_rd_idx);
    haz_trk_wr_line = trk_haz_wr_victim ? victim_line(trk_haz_wr_idx) : main_line(trk_haz_wr_idx);
    haz_trk_snp_line = victim_line(trk_haz_snp_idx);
    haz_trk_release_line = main_line(trk_haz_release_idx);
  end
  assign haz_trk_recheck_set = main_set_q[trk_slot(trk_haz_recheck_idx)];

  always_comb begin
    for (int unsigned trk = 0; trk < NUM_TRK; trk++) begin
      haz_trk_mask_set_hit[trk] = main_set_q[trk] == trk_haz_mask_set;
      haz_trk_release_set_hit[trk] = main_set_q[trk] == main_set_q[release_idx];
      haz_trk_ack_rel_set_hit[trk] = main_set_q[trk] == haz_trk_ack_rel_set;
      haz_trk_released_hit[trk] = main_set_q[trk] == set_of(trk_haz_released_line)
          && main_tag_q[trk] == tag_of(trk_haz_released_line);
      haz_trk_ack_rel_line_hit[trk] = main_set_q[trk] == haz_trk_ack_rel_set
          && main_tag_q[trk] == haz_trk_ack_rel_tag;
    end
  end
  assign haz_trk_ack_lock_way = ack_way_q;

  // ---------------------------------------------------------------------------
  // COMP_ACK SEARCH
  // An entry awaits one COMP_ACK from one port under the home tag of its old
  // tracker. At most one unacknowledged entry names a tracker index, so a
  // COMP_ACK hits at most one entry.
  logic [NUM_CPORTS-1:0][NUM_ACK-1:0] port_hit;
  ack_vec_t ack_in;
  ack_vec_t link_lost;

  always_comb begin
    ack_in = '0;
    link_lost = '0;
    for (int unsigned port = 0; port < NUM_CPORTS; port++) begin
      for (int unsigned entry = 0; entry < NUM_ACK; entry++) begin
        port_hit[port][entry] = trk_haz_ack_valid[port] && ack_valid_q[entry]
            && !ack_acked_q[entry] && ack_port_q[entry] == port_idx_t'(port)
            && ack_trk_q[entry] == trk_slot(trk_haz_ack_trk[port]);
      end
      haz_trk_ack_hit[port] = port_hit[port] != '0;
      ack_in = ack_in | port_hit[port];
    end
    for (int unsigned entry = 0; entry < NUM_ACK; entry++) begin
      for (int unsigned port = 0; port < NUM_CPORTS; port++) begin
        if (ack_port_q[entry] == port_idx_t'(port) && !regs_haz_cfg.link_up[port]) begin
          link_lost[entry] = ack_valid_q[entry];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // TABLE RELEASE AND FREE ENTRY
  ack_vec_t  ack_ready;
  ack_vec_t  ack_release_onehot;
  ack_slot_t ack_release_idx;
  logic      ack_release;
  ack_vec_t  ack_free_onehot;
  ack_slot_t ack_free_idx;
  logic      ack_free_any;
  ack_vec_t  ack_write_onehot;

  assign ack_ready = ack_valid_q & ack_acked_q;

  ihn_rr_arb #(
      .N(NUM_ACK)
  ) u_ack_release_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (ack_ready),
      .advance    (ack_release),
      .grant      (ack_release_onehot),
      .grant_idx  (ack_release_idx),
      .grant_valid(ack_release)
  );

  ihn_first_set #(
      .N(NUM_ACK)
  ) u_ack_free (
      .vec   (~ack_valid_q),
      .found (ack_free_any),
      .idx   (ack_free_idx),
      .onehot(ack_free_onehot)
  );

  assign ack_write_onehot = move ? ack_free_onehot : '0;

  // ---------------------------------------------------------------------------
  // LINKS AND WAKE-UPS
  // When the tail leaves in the cycle a new request would link behind it, the
  // request is woken at once instead, because no later release would name it.
  // A tracker that moves to the table does not leave: its link moves with it.
  logic link_to_leaving;
  trk_vec_t wake_d;

  assign link_to_leaving = ((main_tail & release_onehot) != '0 && line_release)
      || (victim_tail & victim_done_onehot) != '0 || (ack_tail & ack_release_onehot) != '0;

  always_comb begin
    wake_d = '0;
    if (line_release && main_linked_q[release_idx]) begin
      wake_d[main_next_q[release_idx]] = 1'b1;
    end
    if (trk_haz_victim_done_valid && victim_linked_q[victim_done_idx]) begin
      wake_d[victim_next_q[victim_done_idx]] = 1'b1;
    end
    if (ack_release && ack_linked_q[ack_release_idx]) begin
      wake_d[ack_next_q[ack_release_idx]] = 1'b1;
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

  // Released table line, for the tracker's lock hand-over and replays
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      haz_trk_ack_rel_valid <= 1'b0;
      haz_trk_ack_rel_lock  <= 1'b0;
    end else begin
      haz_trk_ack_rel_valid <= ack_release;
      haz_trk_ack_rel_lock  <= ack_release && ack_lock_q[ack_release_idx];
    end
  end

  always_ff @(posedge clk) begin
    if (ack_release) begin
      haz_trk_ack_rel_set <= ack_set_q[ack_release_idx];
      haz_trk_ack_rel_tag <= ack_tag_q[ack_release_idx];
      haz_trk_ack_rel_way <= ack_way_q[ack_release_idx];
    end
  end

  // ---------------------------------------------------------------------------
  // MAIN AND VICTIM ENTRY UPDATES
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

  // ---------------------------------------------------------------------------
  // TABLE ENTRY UPDATES
  // A move copies the tracker's main entry, with a link made in the same cycle.
  logic      move_linked;
  trk_slot_t move_next;

  assign move_linked = main_linked_q[release_idx] || main_tail[release_idx];
  assign move_next = main_tail[release_idx] ? op_trk : main_next_q[release_idx];

  for (genvar entry = 0; entry < NUM_ACK; entry++) begin : g_ack
    logic valid_en;
    logic acked_en;
    logic linked_en;

    assign valid_en  = ack_write_onehot[entry] || ack_release_onehot[entry];
    assign acked_en  = ack_write_onehot[entry] || ack_in[entry] || link_lost[entry];
    assign linked_en = ack_write_onehot[entry] || ack_tail[entry];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ack_valid_q[entry] <= 1'b0;
      end else if (valid_en) begin
        ack_valid_q[entry] <= ack_write_onehot[entry];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ack_acked_q[entry] <= 1'b0;
      end else if (acked_en) begin
        ack_acked_q[entry] <= ack_write_onehot[entry] ? trk_haz_release_acked : 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ack_linked_q[entry] <= 1'b0;
      end else if (linked_en) begin
        ack_linked_q[entry] <= ack_write_onehot[entry] ? move_linked : 1'b1;
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ack_lock_q[entry] <= 1'b0;
      end else if (ack_write_onehot[entry]) begin
        ack_lock_q[entry] <= trk_haz_release_lock;
      end
    end

    always_ff @(posedge clk) begin
      if (ack_write_onehot[entry]) begin
        ack_port_q[entry] <= trk_haz_release_port;
        ack_trk_q[entry]  <= release_idx;
        ack_set_q[entry]  <= main_set_q[release_idx];
        ack_tag_q[entry]  <= main_tag_q[release_idx];
        ack_way_q[entry]  <= trk_haz_release_way;
      end
    end

    always_ff @(posedge clk) begin
      if (ack_write_onehot[entry] ? move_linked : ack_tail[entry]) begin
        ack_next_q[entry] <= ack_write_onehot[entry] ? move_next : op_trk;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // ROOM, HELD TAGS AND BUSY PORTS
  // Room means a free entry after this cycle's move and release, so the move
  // of the next cycle always finds one.
  ack_vec_t ack_valid_d;
  trk_vec_t held_d;

  assign ack_valid_d = (ack_valid_q | ack_write_onehot) & ~ack_release_onehot;

  always_comb begin
    held_d = '0;
    for (int unsigned trk = 0; trk < NUM_TRK; trk++) begin
      for (int unsigned entry = 0; entry < NUM_ACK; entry++) begin
        if (ack_valid_q[entry] && !ack_acked_q[entry] && ack_trk_q[entry] == trk_slot_t'(trk)) begin
          held_d[trk] = 1'b1;
        end
      end
    end
    haz_trk_busy = '0;
    for (int unsigned entry = 0; entry < NUM_ACK; entry++) begin
      for (int unsigned port = 0; port < NUM_CPORTS; port++) begin
        if (ack_valid_q[entry] && !ack_acked_q[entry] && ack_port_q[entry] == port_idx_t'(port)) begin
          haz_trk_busy[port] = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      haz_trk_ack_room <= 1'b0;
      haz_trk_ack_held <= '0;
    end else begin
      haz_trk_ack_room <= ack_valid_d != '1;
      haz_trk_ack_held <= held_d;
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
    trk_haz_victim_done_idx,
    trk_haz_ack_trk,
    ack_free_any,
    ack_free_idx
  };

endmodule
