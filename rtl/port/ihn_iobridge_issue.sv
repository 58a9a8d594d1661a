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

  ihn_rr_pick #(
      .N(N)
  ) u_pick (
      .req   (ready_q),
      .above (above_q),
      .found (pick_valid),
      .idx   (pick_idx),
      .onehot(pick_onehot)
  );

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
