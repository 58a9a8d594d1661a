// Retried requests and credit reservations per port and class, and the next credit grant.
module ihn_arb_credit #(
    parameter int unsigned NUM_PORTS = 8,
    parameter int unsigned NUM_CLASSES = 4,
    parameter int unsigned RETRY_W = 9,
    parameter int unsigned CREDIT_W = 7,
    parameter int unsigned TOTAL_W = 7,
    localparam int unsigned PORT_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1,
    localparam int unsigned CLASS_W = (NUM_CLASSES > 1) ? $clog2(NUM_CLASSES) : 1
) (
    input logic clk,
    input logic rst_n,

    // Credit grant of this cycle
    input  logic                   enable,
    input  logic [NUM_CLASSES-1:0] class_admit,  // the pool has a tracker for the class
    input  logic [  NUM_PORTS-1:0] rsp_ready,
    output logic                   credit_fire,
    output logic [     PORT_W-1:0] credit_port,
    output logic [    CLASS_W-1:0] credit_class,

    // Port grant of the previous cycle
    input logic               last_retry,
    input logic               last_use,    // a reservation was used
    input logic [ PORT_W-1:0] last_port,
    input logic [CLASS_W-1:0] last_class,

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
  // Highest class first, round robin between the ports of a class
  logic [NUM_PORTS-1:0][NUM_CLASSES-1:0] retry_nz_q;  // retried requests left
  logic [NUM_CLASSES-1:0][NUM_PORTS-1:0] credit_req;
  logic [NUM_CLASSES-1:0][NUM_PORTS-1:0] credit_rr_grant;
  logic [NUM_CLASSES-1:0][PORT_W-1:0] credit_rr_idx;
  logic [NUM_CLASSES-1:0] credit_rr_valid;
  logic [NUM_CLASSES-1:0] credit_rr_advance;

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        credit_req[c][port] = enable && retry_nz_q[port][c] && rsp_ready[port] && class_admit[c];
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

  always_comb begin
    credit_fire  = 1'b0;
    credit_class = '0;
    credit_port  = '0;
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      if (credit_rr_valid[c]) begin
        credit_fire  = 1'b1;
        credit_class = CLASS_W'(c);
        credit_port  = credit_rr_idx[c];
      end
    end
  end

  always_comb begin
    for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
      credit_rr_advance[c] = credit_fire && credit_class == CLASS_W'(c);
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
      assign retry_add = last_retry && last_here;
      assign retry_sub = credit_event_q && credit_event_here;
      assign retry_en = retry_add != retry_sub;
      assign retry_left = retry_cnt_q[port][c] + RETRY_W'(retry_add) - RETRY_W'(retry_sub);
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
      assign credit_add = retry_sub;
      assign credit_sub = last_use && last_here;
      assign credit_en = credit_add != credit_sub;
      assign credit_left = credit_cnt_q[port][c] + CREDIT_W'(credit_add) - CREDIT_W'(credit_sub);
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
          if (credit_now == use_now) begin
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
  // TOTAL
  // A credit grant counts at once and a used reservation one cycle late, so the
  // total never understates the trackers held back.
  logic [TOTAL_W-1:0] credit_total_q;
  logic credit_total_en;

  assign credit_total = credit_total_q;
  assign credit_total_en = credit_fire != last_use;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_total_q <= '0;
    end else if (credit_total_en) begin
      credit_total_q <= credit_fire ? credit_total_q + TOTAL_W'(1) : credit_total_q - TOTAL_W'(1);
    end
  end

endmodule
