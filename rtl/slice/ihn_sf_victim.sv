// Victim choice of a filter lookup among the unlocked ways of the set.
module ihn_sf_victim
  import ihn_pkg::*;
(
    input  way_vec_t              valid_ways,
    input  way_vec_t              shareless_ways,  // no presence bit within the domain
    input  way_vec_t              locked_ways,
    input  logic     [PLRU_W-1:0] plru,
    output logic                  victim_ok,
    output logic                  victim_free,
    output way_t                  victim_way,
    output way_vec_t              victim_onehot
);

  way_vec_t              free_ways;
  logic                  free_found;
  way_t                  free_way;
  way_vec_t              free_onehot;
  way_vec_t              open_ways;
  logic                  open_found;
  way_t                  open_way;
  way_vec_t              open_onehot;
  logic     [PLRU_W-1:0] go_right;  // per tree node, heap order
  way_t                  plru_way;
  way_vec_t              plru_onehot;

  // INVALID WAYS
  assign free_ways = ~valid_ways & ~locked_ways;

  ihn_first_set #(
      .N(NUM_WAYS)
  ) u_free_first (
      .vec   (free_ways),
      .found (free_found),
      .idx   (free_way),
      .onehot(free_onehot)
  );

  // WAYS WITHOUT SHARERS
  assign open_ways = valid_ways & shareless_ways & ~locked_ways;

  ihn_first_set #(
      .N(NUM_WAYS)
  ) u_open_first (
      .vec   (open_ways),
      .found (open_found),
      .idx   (open_way),
      .onehot(open_onehot)
  );

  // PSEUDO-LRU WALK
  // A node turns away from a child whose ways are all locked, so the walk ends on an
  // unlocked way whenever the set has one.
  for (genvar level = 0; level < WAY_W; level++) begin : g_level
    localparam int unsigned HALF = NUM_WAYS >> (level + 1);  // ways under each child

    for (genvar i = 0; i < (1 << level); i++) begin : g_node
      localparam int unsigned NODE = (1 << level) - 1 + i;
      localparam int unsigned LEFT_BASE = 2 * i * HALF;
      localparam int unsigned RIGHT_BASE = (2 * i + 1) * HALF;

      logic left_full;
      logic right_full;

      assign left_full = &locked_ways[LEFT_BASE+:HALF];
      assign right_full = &locked_ways[RIGHT_BASE+:HALF];
      assign go_right[NODE] = left_full || (!right_full && plru[NODE]);
    end
  end

  always_comb begin
    int unsigned node;
    node = 0;
    plru_way = '0;
    for (int unsigned level = 0; level < WAY_W; level++) begin
      plru_way[WAY_W-1-level] = go_right[node];
      node = 2 * node + 1 + int'(go_right[node]);
    end
  end

  assign plru_onehot = way_vec_t'(1) << plru_way;

  // CHOICE
  assign victim_ok = !(&locked_ways);
  assign victim_free = free_found;
  assign victim_way = free_found ? free_way : open_found ? open_way : plru_way;
  assign victim_onehot = free_found ? free_onehot : open_found ? open_onehot : plru_onehot;

endmodule
