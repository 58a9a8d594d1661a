// Retried requests and credit reservations per port and class, and the next credit grant.
module ihn_arb_credit #(
    parameter int unsigned NUM_PORTS = 8,
    parameter int unsigned NUM_CLASSES = 4,
    parameter int unsigned RETRY_W = 9,
    parameter int unsigned CREDIT_W = 7,
    parameter int unsigned TOTAL_W = 7,
    parameter int unsigned AGE_W = 8,
    localparam int unsigned PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
    localparam int unsigned CLASS_W = (NUM_CLASSES > 1) ? $clog2(NUM_CLASSES) : 1
) (
    input logic clk,
    input logic rst_n,

    // Credit grant of this cycle
    input logic enable,
    input logic [AGE_W-1:0] age_limit,  // 0 turns aging off
    output logic [NUM_CLASSES-1:0] class_aged,  // some port's retried requests of the class are old
    output logic aged_waiting,  // the oldest aged port and class waits for trackers to free
    input logic [NUM_CLASSES-1:0] class_admit,  // the pool has a tracker for the class
    input logic [NUM_PORTS-1:0] rsp_ready,
    input logic [NUM_PORTS-1:0] port_drop,  // link down: retried requests and reservations go
    output logic [NUM_PORTS-1:0] cancel_left,  // dropped ports whose reservations wait their turn
    output logic credit_fire,
    output logic [PORT_W-1:0] credit_port,
    output logic [CLASS_W-1:0] credit_class,

    // Port grant of the previous cycle
    input logic               last_retry,
    input logic               last_use,    // a reservation was used
    input logic [ PORT_W-1:0] last_port,
    input logic [CLASS_W-1:0] last_class,
    input logic [  AGE_W-1:0] last_wait,   // cycles the request waited at the slice input

    // Reservation used in this cycle
    input logic               use_valid,
    input logic [ PORT_W-1:0] use_port,
    input logic [CLASS_W-1:0] use_class,

    output logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] credit_nz,    // reservations held
    output logic [  TOTAL_W-1:0]                  credit_total
);

  typedef logic [RETRY_W-1:0] retry_cnt_t;
  typedef logic [CREDIT_W-1:0] credit_cnt_t;

  // ---------------------------------------------------------------------------
  // CREDIT CHOICE
  // The top class first, then the oldest aged port and class, then the highest
  // class with round robin between the ports of a class. While the pool does
  // not yet admit the oldest aged port and class, the other classes below the
  // top get no grant, so that the trackers that free build up to its floor. A
  // full response path of its port blocks nobody else. An oldest aged port and
  // class that has aged twice the limit goes ahead of the top class, so that a
  // port that keeps a top-class request retried cannot hold it back for ever.
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] retry_nz_q;  // retried requests left
  logic [NUM_CLASSES-1:0][NUM_PORTS-1:0] credit_req;
  logic [NUM_CLASSES-1:0][NUM_PORTS-1:0] credit_rr_grant;
  logic [NUM_CLASSES-1:0][PORT_W-1:0] credit_rr_idx;
  logic [NUM_CLASSES-1:0] credit_rr_valid;
  logic [NUM_CLASSES-1:0] credit_rr_advance;
  logic oldest_valid_q;
  logic [PORT_W-1:0] oldest_port_q;
  logic [CLASS_W-1:0] oldest_class_q;
  logic oldest_req;
  logic oldest_go;
  logic oldest_overdue_q;
  logic [NUM_CLASSES-1:0] class_open;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        credit_req[c][port] = enable && retry_nz_q[port][c] && rsp_ready[port] && class_admit[c]
            && !port_drop[port];
      end
    end
  end

  for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_credit_rr
    ihn_rr_arb #(
        .N(NUM_PORTS)
    ) u_rr (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (credit_req[c]),
        .advance    (credit_rr_advance[c]),
        .grant      (credit_rr_grant[c]),
        .grant_idx  (credit_rr_idx[c]),
        .grant_valid(credit_rr_valid[c])
    );
  end

  assign oldest_req = oldest_valid_q && credit_req[oldest_class_q][oldest_port_q];
  assign oldest_go = oldest_req && (oldest_overdue_q || !credit_rr_valid[NUM_CLASSES-1]);
  assign aged_waiting = enable && oldest_valid_q && retry_nz_q[oldest_port_q][oldest_class_q]
      && !class_admit[oldest_class_q] && !port_drop[oldest_port_q];

  always_comb begin
    class_open = credit_rr_valid;
    if (aged_waiting || oldest_go) begin
      class_open[NUM_CLASSES-2:0] = '0;
    end
  end

  assign credit_fire = (class_open != '0) || oldest_go;

  always_comb begin
    credit_class = '0;
    credit_port  = '0;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      if (class_open[c]) begin
        credit_class = CLASS_W'(c);
        credit_port  = credit_rr_idx[c];
      end
    end
    if (oldest_go) begin
      credit_class = oldest_class_q;
      credit_port  = oldest_port_q;
    end
  end

  // A grant to the oldest leaves the round robin of its class where it was
  always_comb begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      credit_rr_advance[c] = credit_fire && !oldest_go && credit_class == CLASS_W'(c);
    end
  end

  // The grant is used in its one-hot form only by the round robin
  logic unused_grant;

  assign unused_grant = ^credit_rr_grant;

  // ---------------------------------------------------------------------------
  // COUNTS
  // Every event reaches the counters one cycle late, so that they sit behind
  // registers only. A retry counted late only delays a credit grant, and the
  // non-zero flags take the credit grants and reservations of the current cycle
  // at once, so that no count is ever used twice.
  retry_cnt_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] retry_cnt_q;
  credit_cnt_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] credit_cnt_q;
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] credit_nz_q;
  logic credit_event_q;
  logic [PORT_W-1:0] credit_event_port_q;
  logic [CLASS_W-1:0] credit_event_class_q;

  assign credit_nz = credit_nz_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_event_q <= 1'b0;
    end else begin
      credit_event_q <= credit_fire;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_event_port_q  <= '0;
      credit_event_class_q <= '0;
    end else if (credit_fire) begin
      credit_event_port_q  <= credit_port;
      credit_event_class_q <= credit_class;
    end
  end

  // Reservations of one dropped port are given back per cycle
  logic [NUM_PORTS-1:0] cancel_want;
  logic [NUM_PORTS-1:0] cancel_onehot;
  logic [PORT_W-1:0] unused_cancel_idx;
  logic cancel_any;
  credit_cnt_t [NUM_PORTS-1:0][NUM_CLASSES-1:0] credit_next;
  logic [TOTAL_W-1:0] cancel_total;

  always_comb begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      cancel_want[port] = port_drop[port] && (credit_nz_q[port] != '0);
    end
  end

  ihn_first_set #(
      .N(NUM_PORTS)
  ) u_cancel_first (
      .vec   (cancel_want),
      .found (cancel_any),
      .idx   (unused_cancel_idx),
      .onehot(cancel_onehot)
  );

  assign cancel_left = cancel_want & ~cancel_onehot;

  always_comb begin
    cancel_total = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        if (cancel_onehot[port]) begin
          cancel_total = cancel_total + TOTAL_W'(credit_next[port][c]);
        end
      end
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      logic last_here;
      logic credit_event_here;
      logic credit_now;
      logic use_now;
      logic retry_add;
      logic retry_sub;
      logic retry_en;
      retry_cnt_t retry_left;
      logic retry_nz_en;
      logic credit_add;
      logic credit_sub;
      logic credit_en;
      credit_cnt_t credit_left;
      logic credit_nz_en;

      assign last_here = last_port == PORT_W'(port) && last_class == CLASS_W'(c);
      assign credit_event_here = credit_event_port_q == PORT_W'(port)
          && credit_event_class_q == CLASS_W'(c);
      assign credit_now = credit_fire && credit_port == PORT_W'(port)
          && credit_class == CLASS_W'(c);
      assign use_now = use_valid && use_port == PORT_W'(port) && use_class == CLASS_W'(c);

      // Retried requests waiting for a credit grant
      // A dropped port's retried requests are forgotten
      assign retry_add = last_retry && last_here;
      assign retry_sub = credit_event_q && credit_event_here;
      assign retry_en = (retry_add != retry_sub) || port_drop[port];
      assign retry_left = port_drop[port] ? '0
          : retry_cnt_q[port][c] + RETRY_W'(retry_add) - RETRY_W'(retry_sub);
      assign retry_nz_en = retry_en || credit_now;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          retry_cnt_q[port][c] <= '0;
        end else if (retry_en) begin
          retry_cnt_q[port][c] <= retry_left;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          retry_nz_q[port][c] <= 1'b0;
        end else if (retry_nz_en) begin
          retry_nz_q[port][c] <= credit_now ? retry_left > RETRY_W'(1) : retry_left != '0;
        end
      end

      // Trackers reserved by credit grants
      // A cancelled reservation leaves the count and the total together
      assign credit_add = retry_sub;
      assign credit_sub = last_use && last_here;
      assign credit_next[port][c] = credit_cnt_q[port][c] + CREDIT_W'(credit_add)
          - CREDIT_W'(credit_sub);
      assign credit_left = cancel_onehot[port] ? '0 : credit_next[port][c];
      assign credit_en = (credit_add != credit_sub) || cancel_onehot[port];
      assign credit_nz_en = credit_en || credit_now || use_now;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          credit_cnt_q[port][c] <= '0;
        end else if (credit_en) begin
          credit_cnt_q[port][c] <= credit_left;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          credit_nz_q[port][c] <= 1'b0;
        end else if (credit_nz_en) begin
          if (cancel_onehot[port]) begin
            credit_nz_q[port][c] <= 1'b0;
          end else if (credit_now == use_now) begin
            credit_nz_q[port][c] <= credit_left != '0;
          end else if (credit_now) begin
            credit_nz_q[port][c] <= 1'b1;
          end else begin
            credit_nz_q[port][c] <= credit_left > CREDIT_W'(1);
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // AGING
  // The age of a port and class starts with the input wait of the retried request
  // that opened it, and restarts only when every retried request of it has a
  // credit grant, so it never understates the wait of its oldest request.
  localparam int unsigned TYPE_W = CLASS_W + PORT_W;
  localparam int unsigned NUM_TYPES = 2 ** TYPE_W;  // tree leaves, some unused

  typedef logic [AGE_W-1:0] age_t;

  typedef struct packed {
    logic              valid;
    logic              overdue;  // aged twice the limit
    age_t              age;
    logic [TYPE_W-1:0] index;    // {class, port}
  } oldest_t;

  age_t    [  NUM_PORTS-1:0][NUM_CLASSES-1:0] age_q;
  logic    [  NUM_PORTS-1:0][NUM_CLASSES-1:0] age_over_q;  // aging on and age_q at the limit
  logic    [  NUM_PORTS-1:0][NUM_CLASSES-1:0] age_overdue_q;  // the same at twice the limit
  logic    [NUM_CLASSES-1:0]                  class_aged_d;
  logic    [NUM_CLASSES-1:0]                  class_aged_q;
  oldest_t [  NUM_TYPES-1:0]                  leaf;
  logic                                       aging_on;
  age_t                                       age_seed;
  age_t                                       overdue_limit;

  assign aging_on = age_limit != '0;
  assign overdue_limit = age_limit[AGE_W-1] ? '1 : {age_limit[AGE_W-2:0], 1'b0};
  assign age_seed = (last_wait == '1) ? last_wait : last_wait + AGE_W'(1);
  assign class_aged = class_aged_q;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_age_port
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_age_class
      logic opens;
      logic age_en;
      age_t age_d;
      age_t age_next;

      assign opens = last_retry && !retry_nz_q[port][c] && last_port == PORT_W'(port)
          && last_class == CLASS_W'(c);
      assign age_en = opens || (retry_nz_q[port][c] ? age_q[port][c] != '1 : age_q[port][c] != '0);

      always_comb begin
        if (opens) begin
          age_d = age_seed;
        end else if (retry_nz_q[port][c]) begin
          age_d = age_q[port][c] + AGE_W'(1);
        end else begin
          age_d = '0;
        end
      end

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          age_q[port][c] <= '0;
        end else if (age_en) begin
          age_q[port][c] <= age_d;
        end
      end

      // The compares with the limits are made on the next age, to keep them off the tree
      assign age_next = age_en ? age_d : age_q[port][c];

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          age_over_q[port][c]    <= 1'b0;
          age_overdue_q[port][c] <= 1'b0;
        end else begin
          age_over_q[port][c]    <= aging_on && age_next >= age_limit;
          age_overdue_q[port][c] <= aging_on && age_next >= overdue_limit;
        end
      end
    end
  end

  // Aged ports and classes, the tree's leaves
  always_comb begin
    class_aged_d = '0;
    leaf = '0;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        leaf[c*(2**PORT_W)+port] = '{
            valid: retry_nz_q[port][c] && age_over_q[port][c] && c < NUM_CLASSES - 1,
            overdue: age_overdue_q[port][c],
            age: age_q[port][c],
            index: TYPE_W'(c * (2 ** PORT_W) + port)
        };
        class_aged_d[c] = class_aged_d[c] | leaf[c*(2**PORT_W)+port].valid;
      end
    end
  end

  // Oldest aged port and class, a tree of pairwise compares cut by a register
  // after SPLIT levels. The choice is two cycles old when it is used, and the
  // grant checks again that it still has retried requests and admission.
  localparam int unsigned SPLIT = TYPE_W / 2;
  localparam int unsigned NUM_MID = NUM_TYPES >> SPLIT;

  function automatic oldest_t older(oldest_t left, oldest_t right);
    return (right.valid && (!left.valid || right.age > left.age)) ? right : left;
  endfunction

  oldest_t [SPLIT:0][NUM_TYPES-1:0] low;
  oldest_t [TYPE_W-SPLIT:0][NUM_MID-1:0] high;
  oldest_t [NUM_MID-1:0] mid_q;
  oldest_t oldest;

  always_comb begin
    low = '0;
    low[0] = leaf;
    for (int unsigned l = 1; l <= SPLIT; l++) begin
      for (int unsigned n = 0; n < (NUM_TYPES >> l); n++) begin
        low[l][n] = older(low[l-1][2*n], low[l-1][2*n+1]);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_q <= '0;
    end else begin
      mid_q <= low[SPLIT][NUM_MID-1:0];
    end
  end

  always_comb begin
    high = '0;
    high[0] = mid_q;
    for (int unsigned l = 1; l <= TYPE_W - SPLIT; l++) begin
      for (int unsigned n = 0; n < (NUM_MID >> l); n++) begin
        high[l][n] = older(high[l-1][2*n], high[l-1][2*n+1]);
      end
    end
    oldest = high[TYPE_W-SPLIT][0];
  end

  // The root's age has served its purpose in the compares
  logic unused_oldest_age;

  assign unused_oldest_age = ^oldest.age;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      class_aged_q <= '0;
      oldest_valid_q <= 1'b0;
      oldest_overdue_q <= 1'b0;
      oldest_port_q <= '0;
      oldest_class_q <= '0;
    end else begin
      class_aged_q <= class_aged_d;
      oldest_valid_q <= oldest.valid;
      oldest_overdue_q <= oldest.valid && oldest.overdue;
      oldest_port_q <= oldest.index[PORT_W-1:0];
      oldest_class_q <= oldest.index[TYPE_W-1:PORT_W];
    end
  end

  // ---------------------------------------------------------------------------
  // TOTAL
  // A credit grant counts at once and a used reservation one cycle late, so the
  // total never understates the trackers held back.
  logic [TOTAL_W-1:0] credit_total_q;
  logic credit_total_en;

  assign credit_total = credit_total_q;
  assign credit_total_en = (credit_fire != last_use) || cancel_any;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_total_q <= '0;
    end else if (credit_total_en) begin
      credit_total_q <= credit_total_q + TOTAL_W'(credit_fire) - TOTAL_W'(last_use) - cancel_total;
    end
  end

endmodule
