// Line-request issue of one bridge side: same-key order per slot, and a pick among the ready slots.
module ihn_iobridge_issue #(
    parameter int unsigned N = 64,
    parameter int unsigned KEY_W = 34,
    localparam int unsigned IDX_W = $clog2(N)
) (
    input logic clk,
    input logic rst_n,

    // Slot taken by a new line request, and the key of every slot
    input logic                        new_valid,
    input logic [   IDX_W-1:0]         new_idx,
    input logic [   KEY_W-1:0]         new_key,
    input logic [       N-1:0][KEY_W-1:0] slot_key,

    // Slots in use, and slots whose line request no longer holds back a later one
    input logic [N-1:0] slot_live,
    input logic [N-1:0] slot_done,

    // Next line request to send
    output logic             issue_valid,
    output logic [IDX_W-1:0] issue_idx,
    input  logic             issue_ready
);

  typedef logic [IDX_W-1:0] idx_t;

  // SLOT STATE
  logic [N-1:0] tail_q;  // latest slot of its key
  logic [N-1:0] checked_q;  // compared with the older slots
  logic [N-1:0] wait_q;
  idx_t [N-1:0] blocker_q;  // older slot of the same key that this one waits for
  logic [N-1:0] issued_q;

  // KEY COMPARE
  // A new slot is compared one cycle after it is taken. Slots are compared in
  // the order they are taken, so each compare sees the tail that the previous
  // one left.
  logic         compare_valid_q;
  idx_t         compare_idx_q;
  logic [KEY_W-1:0] compare_key_q;
  logic [N-1:0] tail_match;
  logic         blocked;
  idx_t         tail_idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      compare_valid_q <= 1'b0;
    end else begin
      compare_valid_q <= new_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (new_valid) begin
      compare_idx_q <= new_idx;
      compare_key_q <= new_key;
    end
  end

  always_comb begin
    for (int unsigned slot = 0; slot < N; slot++) begin
      tail_match[slot] = slot_live[slot] && tail_q[slot] && (slot_key[slot] == compare_key_q)
          && (compare_idx_q != idx_t'(slot));
    end
  end

  // At most one tail per key, so the match is one-hot and is encoded by an OR
  always_comb begin
    tail_idx = '0;
    for (int unsigned slot = 0; slot < N; slot++) begin
      if (tail_match[slot]) begin
        tail_idx = tail_idx | idx_t'(slot);
      end
    end
  end

  assign blocked = |(tail_match & ~slot_done);

  // RELEASE
  // A waiting slot is released in the cycle after its blocker is seen done. The
  // blocker cannot be freed and taken again before that, because a slot is
  // freed at the earliest in the cycle that its done flag is first seen.
  logic [N-1:0] holding;
  logic [N-1:0] release_slot;

  always_comb begin
    for (int unsigned slot = 0; slot < N; slot++) begin
      release_slot[slot] = wait_q[slot] && slot_done[blocker_q[slot]];
    end
  end

  assign holding = wait_q;

  // PICK
  // Round robin over the ready slots. The pointer follows the slot in the
  // issue stage, a cycle after its pick, so it needs no arithmetic on the grant.
  logic [N-1:0] ready;
  logic [N-1:0] ready_q;
  logic [N-1:0] above_q;  // slots after the last one picked
  logic         above_found;
  idx_t         above_idx;
  logic [N-1:0] above_onehot;
  logic         any_found;
  idx_t         any_idx;
  logic [N-1:0] any_onehot;
  logic         pick_valid;
  idx_t         pick_idx;
  logic [N-1:0] pick_onehot;
  logic         pick_take;
  logic         stage_load;
  logic         issue_valid_q;
  idx_t         issue_idx_q;

  // The pick reads the ready slots of the cycle before, less the one picked
  // then. A slot stays ready until it is picked, so a late view only delays it.
  assign ready = slot_live & checked_q & ~issued_q & ~holding;
  assign stage_load = !issue_valid_q || issue_ready;
  assign pick_take = stage_load && pick_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ready_q <= '0;
    end else begin
      ready_q <= ready & ~(pick_take ? pick_onehot : '0);
    end
  end

  // Each search runs over groups of GROUP_W slots and then over the groups, so
  // no carry chain spans all the slots.
  localparam int unsigned GROUP_W = (N > 16) ? 16 : N;
  localparam int unsigned GROUPS = N / GROUP_W;
  localparam int unsigned GROUP_IDX_W = (GROUP_W > 1) ? $clog2(GROUP_W) : 1;
  localparam int unsigned GROUP_SEL_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  logic [1:0][N-1:0] search_vec;
  logic [1:0]        search_found;
  idx_t [1:0]        search_idx;
  logic [1:0][N-1:0] search_onehot;

  assign search_vec[0] = ready_q & above_q;
  assign search_vec[1] = ready_q;

  for (genvar search = 0; search < 2; search++) begin : g_search
    logic [GROUPS-1:0]                  group_found;
    logic [GROUPS-1:0][GROUP_IDX_W-1:0] group_idx;
    logic [GROUPS-1:0][    GROUP_W-1:0] group_onehot;
    logic [GROUP_SEL_W-1:0]             group_sel;
    logic [GROUPS-1:0]                  group_sel_onehot;

    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      ihn_first_set #(
          .N(GROUP_W)
      ) u_group_first (
          .vec   (search_vec[search][group*GROUP_W+:GROUP_W]),
          .found (group_found[group]),
          .idx   (group_idx[group]),
          .onehot(group_onehot[group])
      );

      assign search_onehot[search][group*GROUP_W+:GROUP_W] =
          group_sel_onehot[group] ? group_onehot[group] : '0;
    end

    ihn_first_set #(
        .N(GROUPS)
    ) u_group_pick (
        .vec   (group_found),
        .found (search_found[search]),
        .idx   (group_sel),
        .onehot(group_sel_onehot)
    );

    if (GROUPS > 1) begin : g_grouped
      assign search_idx[search] = idx_t'({group_sel, group_idx[group_sel]});
    end else begin : g_single
      // verilator lint_off UNUSEDSIGNAL
      logic unused_group_sel;
      // verilator lint_on UNUSEDSIGNAL
      assign unused_group_sel = ^group_sel;
      assign search_idx[search] = idx_t'(group_idx[0]);
    end
  end

  assign above_found  = search_found[0];
  assign above_idx    = search_idx[0];
  assign above_onehot = search_onehot[0];
  assign any_found    = search_found[1];
  assign any_idx      = search_idx[1];
  assign any_onehot   = search_onehot[1];

  assign pick_valid  = any_found;
  assign pick_idx    = above_found ? above_idx : any_idx;
  assign pick_onehot = above_found ? above_onehot : any_onehot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      above_q <= '1;
    end else if (issue_valid_q) begin
      for (int unsigned slot = 0; slot < N; slot++) begin
        above_q[slot] <= (idx_t'(slot) > issue_idx_q);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_valid_q <= 1'b0;
    end else if (stage_load) begin
      issue_valid_q <= pick_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (pick_take) begin
      issue_idx_q <= pick_idx;
    end
  end

  assign issue_valid = issue_valid_q;
  assign issue_idx   = issue_idx_q;

  // SLOT UPDATE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_q    <= '0;
      checked_q <= '0;
      wait_q    <= '0;
      issued_q  <= '0;
    end else begin
      for (int unsigned slot = 0; slot < N; slot++) begin
        if (new_valid && new_idx == idx_t'(slot)) begin
          tail_q[slot]    <= 1'b0;
          checked_q[slot] <= 1'b0;
          wait_q[slot]    <= 1'b0;
          issued_q[slot]  <= 1'b0;
        end else if (compare_valid_q && compare_idx_q == idx_t'(slot)) begin
          tail_q[slot]    <= 1'b1;
          checked_q[slot] <= 1'b1;
          wait_q[slot]    <= blocked;
        end else begin
          if (tail_match[slot] && compare_valid_q) begin
            tail_q[slot] <= 1'b0;
          end
          if (release_slot[slot]) begin
            wait_q[slot] <= 1'b0;
          end
          if (pick_take && pick_onehot[slot]) begin
            issued_q[slot] <= 1'b1;
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (compare_valid_q) begin
      blocker_q[compare_idx_q] <= tail_idx;
    end
  end

endmodule
