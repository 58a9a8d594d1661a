// Tracker pool of one slice: class admission and the next tracker to allocate.
module ihn_arb_pool
  import ihn_pkg::*;
#(
    localparam int unsigned FREE_W = $clog2(NUM_TRK + 1)
) (
    input logic clk,
    input logic rst_n,

    // Tracker state
    input trk_vec_t   trk_free,
    input logic [FREE_W-1:0] credit_total,  // reserved for credit grants, or just used

    // Configuration
    input trk_count_t [NUM_QOS-1:0] reserve,
    input logic       [NUM_QOS-1:0] class_aged,

    // Trackers taken and reserved in this cycle
    input logic      alloc_valid,  // new request or granted re-send
    input logic      granted_valid,  // the allocation is a granted re-send
    input trk_slot_t alloc_idx,
    input logic      credit_fire,

    output trk_slot_t               alloc_pick,
    output logic                    alloc_free,  // some tracker is free for a granted re-send
    output logic      [NUM_QOS-1:0] class_admit,  // new requests of the class get a tracker
    output logic      [NUM_QOS-1:0] class_admit_past_credit,  // even with this cycle's grant
    output logic      [NUM_QOS-1:0] credit_admit  // credit grants of the class get a reservation
);

  localparam int unsigned LIMIT_W = TRK_IDX_W + 4;  // sums of class reserves plus takes
  localparam int unsigned NUM_TAKE = 4;  // trackers taken since the pool was counted, 0 to 3
  localparam int unsigned TAKE_W = 2;

  typedef logic [LIMIT_W-1:0] limit_t;
  typedef logic [LIMIT_W:0] avail_t;  // signed

  // ---------------------------------------------------------------------------
  // COUNTS
  // The pool is seen through registers so that no population count sits in the
  // grant path. It is the free trackers less the reservations, two cycles old,
  // less the trackers taken since, so it is never overstated. New requests and
  // credit grants are admitted from the same pool, so the free trackers never
  // fall below the reservations held.
  logic [FREE_W-1:0] free_count;
  logic [FREE_W-1:0] free_count_q;
  trk_slot_t free_low;
  trk_slot_t free_high;
  trk_slot_t free_low_q;
  trk_slot_t free_high_q;

  always_comb begin
    free_count = '0;
    for (int unsigned trk = 0; trk < NUM_TRK; trk++) begin
      free_count = free_count + FREE_W'(trk_free[trk]);
    end
  end

  always_comb begin
    free_low = '0;
    for (int trk = NUM_TRK - 1; trk >= 0; trk--) begin
      if (trk_free[trk]) begin
        free_low = trk_slot_t'(trk);
      end
    end
  end

  always_comb begin
    free_high = '0;
    for (int unsigned trk = 0; trk < NUM_TRK; trk++) begin
      if (trk_free[trk]) begin
        free_high = trk_slot_t'(trk);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      free_count_q <= '0;
      free_low_q   <= '0;
      free_high_q  <= '0;
    end else begin
      free_count_q <= free_count;
      free_low_q   <= free_low;
      free_high_q  <= free_high;
    end
  end

  // ---------------------------------------------------------------------------
  // ALLOCATION INDEX
  // The lowest and highest free trackers of the previous cycle stay free unless
  // the previous cycle took one of them, and they differ whenever the pool lets
  // this cycle allocate.
  logic alloc_q;
  logic use_q;  // a reservation was used in the previous cycle
  trk_slot_t alloc_idx_q;

  assign alloc_pick = (alloc_q && alloc_idx_q == free_low_q) ? free_high_q : free_low_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_q <= 1'b0;
      use_q   <= 1'b0;
    end else begin
      alloc_q <= alloc_valid;
      use_q   <= alloc_valid && granted_valid;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alloc_idx_q <= '0;
    end else if (alloc_valid) begin
      alloc_idx_q <= alloc_idx;
    end
  end

  // ---------------------------------------------------------------------------
  // FLOORS
  // class_floor[c] is the number of trackers held back for the classes above c.
  // The sums are registered, because the reserves come from the register block
  // across the whole die, so a new reserve takes effect a cycle later.
  limit_t [NUM_QOS-1:0] class_floor;
  limit_t [NUM_QOS-1:0] class_floor_q;

  always_comb begin
    class_floor[NUM_QOS-1] = '0;
    for (int c = NUM_QOS - 2; c >= 0; c--) begin
      class_floor[c] = class_floor[c+1] + limit_t'(reserve[c+1]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_floor_q <= '0;
    end else begin
      class_floor_q <= class_floor;
    end
  end

  // ---------------------------------------------------------------------------
  // ADMISSION
  // admit_q[c][k] says that a pool, less k trackers taken or reserved since it
  // was counted, still exceeds the floor of class c. A used reservation leaves
  // credit_total one cycle late and is added back here, because alloc_q already
  // takes its tracker away. A granted re-send takes a tracker and a reservation
  // together, so it leaves the pools as they were.
  limit_t [NUM_QOS-1:0][NUM_TAKE-1:0] class_limit_q;
  logic [NUM_QOS-1:0][NUM_TAKE-1:0] class_admit_d;
  logic [NUM_QOS-1:0][NUM_TAKE-1:0] class_admit_q;
  logic [NUM_TAKE-1:0] free_left_d;
  logic [NUM_TAKE-1:0] free_left_q;
  avail_t open_avail;
  avail_t free_avail;
  logic [TAKE_W-1:0] take_q;  // trackers taken or reserved in the previous cycle
  logic [TAKE_W-1:0] alloc_take_q;  // trackers taken in the previous cycle

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_limit_q <= '0;
    end else begin
      for (int unsigned c = 0; c < NUM_QOS; c++) begin
        for (int unsigned take = 0; take < NUM_TAKE; take++) begin
          class_limit_q[c][take] <= class_floor_q[c] + limit_t'(take);
        end
      end
    end
  end

  assign free_avail = avail_t'(free_count_q) - avail_t'(alloc_q);
  assign open_avail = free_avail - avail_t'(credit_total) + avail_t'(use_q);

  always_comb begin
    for (int unsigned c = 0; c < NUM_QOS; c++) begin
      for (int unsigned take = 0; take < NUM_TAKE; take++) begin
        class_admit_d[c][take] = $signed(open_avail) > $signed({1'b0, class_limit_q[c][take]});
      end
    end
    for (int unsigned take = 0; take < NUM_TAKE; take++) begin
      free_left_d[take] = $signed(free_avail) > $signed(avail_t'(take));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_admit_q <= '0;
      free_left_q   <= '0;
      take_q        <= '0;
      alloc_take_q  <= '0;
    end else begin
      class_admit_q <= class_admit_d;
      free_left_q   <= free_left_d;
      take_q        <= TAKE_W'(alloc_valid && !granted_valid) + TAKE_W'(credit_fire);
      alloc_take_q  <= TAKE_W'(alloc_valid);
    end
  end

  assign alloc_free = free_left_q[alloc_take_q];

  // An aged class takes credit grants by the rule of the class above it, and
  // never by that of the top class, so the top class keeps its reservation
  localparam int unsigned PROMOTE_MAX = NUM_QOS - 2;

  always_comb begin
    for (int unsigned c = 0; c < NUM_QOS; c++) begin
      class_admit[c] = class_admit_q[c][take_q];
      class_admit_past_credit[c] = class_admit_q[c][take_q+TAKE_W'(1)];
      credit_admit[c] = class_admit_q[c][take_q];
      if (c < PROMOTE_MAX) begin
        credit_admit[c] = credit_admit[c] || (class_aged[c] && class_admit_q[c+1][take_q]);
      end
    end
  end

endmodule
