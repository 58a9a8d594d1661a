// Assertions of the retry and credit counts of the arbiter.
module ihn_arb_credit_chk #(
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

    input logic                   enable,
    input logic [NUM_CLASSES-1:0] class_admit,
    input logic [  NUM_PORTS-1:0] rsp_ready,
    input logic                   credit_fire,
    input logic [     PORT_W-1:0] credit_port,
    input logic [    CLASS_W-1:0] credit_class,
    input logic                   last_retry,
    input logic                   last_use,
    input logic [     PORT_W-1:0] last_port,
    input logic [    CLASS_W-1:0] last_class,
    input logic                   use_valid,
    input logic [     PORT_W-1:0] use_port,
    input logic [    CLASS_W-1:0] use_class,
    input logic [    TOTAL_W-1:0] credit_total,
    input logic                   aged_waiting,

    // Internal state
    input logic [  NUM_PORTS-1:0][NUM_CLASSES-1:0][ RETRY_W-1:0] retry_cnt_q,
    input logic [  NUM_PORTS-1:0][NUM_CLASSES-1:0][CREDIT_W-1:0] credit_cnt_q,
    input logic [  NUM_PORTS-1:0][NUM_CLASSES-1:0]               retry_nz_q,
    input logic [  NUM_PORTS-1:0][NUM_CLASSES-1:0]               credit_nz_q,
    input logic                                                  credit_event_q,
    input logic [     PORT_W-1:0]                                credit_event_port_q,
    input logic [    CLASS_W-1:0]                                credit_event_class_q,
    input logic [NUM_CLASSES-1:0]                                credit_rr_valid,
    input logic                                                  oldest_valid_q,
    input logic [     PORT_W-1:0]                                oldest_port_q,
    input logic [    CLASS_W-1:0]                                oldest_class_q,
    input logic                                                  oldest_req,
    input logic                                                  oldest_overdue_q,
    input logic [  NUM_PORTS-1:0]                                cancel_onehot
);

  int unsigned failures = 0;  // read by testbenches

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ---------------------------------------------------------------------------
  // CREDIT GRANTS
  // The top class is granted first, unless the oldest aged port and class is
  // overdue
  a_top_first :
  assert property (credit_rr_valid[NUM_CLASSES-1] && !(oldest_overdue_q && oldest_req)
                   |-> credit_fire && credit_class == CLASS_W'(NUM_CLASSES - 1))
  else begin
    failures++;
    $error;
  end

  // An overdue oldest aged port and class goes ahead of every other
  a_overdue_first :
  assert property (oldest_overdue_q && oldest_req |-> credit_fire && credit_port == oldest_port_q
                   && credit_class == oldest_class_q)
  else begin
    failures++;
    $error;
  end

  // While the pool does not admit the oldest aged port and class, only the top
  // class is granted
  a_aged_first :
  assert property (aged_waiting && credit_fire |-> credit_class == CLASS_W'(NUM_CLASSES - 1))
  else begin
    failures++;
    $error;
  end

  // An aged port and class is never of the top class
  a_aged_below_top :
  assert property (oldest_valid_q |-> oldest_class_q != CLASS_W'(NUM_CLASSES - 1))
  else begin
    failures++;
    $error;
  end

  a_credit_known :
  assert property (!$isunknown({credit_fire, last_retry, last_use, use_valid}))
  else begin
    failures++;
    $error;
  end
  a_credit_enabled :
  assert property (credit_fire |-> enable && rsp_ready[credit_port] && class_admit[credit_class])
  else begin
    failures++;
    $error;
  end
  a_credit_has_retry :
  assert property (credit_fire |-> retry_nz_q[credit_port][credit_class])
  else begin
    failures++;
    $error;
  end
  a_use_has_credit :
  assert property (use_valid |-> credit_nz_q[use_port][use_class])
  else begin
    failures++;
    $error;
  end

  // ---------------------------------------------------------------------------
  // COUNTS
  int unsigned reserved_sum;

  always_comb begin
    reserved_sum = 0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned c = 0; c < NUM_CLASSES; c++) begin
        reserved_sum = reserved_sum + int'(credit_cnt_q[port][c]);
      end
    end
  end

  a_total_matches :
  assert property (int'(credit_total) == reserved_sum + int'(credit_event_q))
  else begin
    failures++;
    $error;
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    for (genvar c = 0; c < NUM_CLASSES; c++) begin : g_class
      logic last_here;
      logic credit_event_here;
      int   retry_left;
      int   credit_left;

      assign last_here = last_port == PORT_W'(port) && last_class == CLASS_W'(c);
      assign credit_event_here = credit_event_q && credit_event_port_q == PORT_W'(port)
          && credit_event_class_q == CLASS_W'(c);
      assign retry_left = int'(retry_cnt_q[port][c]) - int'(credit_event_here);
      assign credit_left = int'(credit_cnt_q[port][c]) + int'(credit_event_here)
          - int'(last_use && last_here);

      a_retry_no_underflow :
      assert property (retry_left >= 0)
      else begin
        failures++;
        $error;
      end
      a_retry_no_overflow :
      assert property (last_retry && last_here |-> retry_cnt_q[port][c] != '1)
      else begin
        failures++;
        $error;
      end
      a_retry_flag :
      assert property (retry_nz_q[port][c] == (retry_left != 0))
      else begin
        failures++;
        $error;
      end
      a_credit_no_underflow :
      assert property (credit_left >= 0)
      else begin
        failures++;
        $error;
      end
      a_credit_no_overflow :
      assert property (credit_event_here |-> credit_cnt_q[port][c] != '1)
      else begin
        failures++;
        $error;
      end
      a_credit_flag :
      assert property (credit_nz_q[port][c] == (credit_left != 0))
      else begin
        failures++;
        $error;
      end

      // A used reservation, a granted re-send's or a give-back's, leaves its
      // count one cycle after the use. The expected count is kept in a
      // register of its own rather than taken with $past, and clears in reset
      // as the count does.
      int credit_due_q;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          credit_due_q <= 0;
        end else begin
          credit_due_q <= cancel_onehot[port] ? 0 : credit_left;
        end
      end

      a_credit_step :
      assert property (int'(credit_cnt_q[port][c]) == credit_due_q)
      else begin
        failures++;
        $error;
      end
    end
  end

endmodule

bind ihn_arb_credit ihn_arb_credit_chk #(
    .NUM_PORTS  (NUM_PORTS),
    .NUM_CLASSES(NUM_CLASSES),
    .RETRY_W    (RETRY_W),
    .CREDIT_W   (CREDIT_W),
    .TOTAL_W    (TOTAL_W)
) u_chk (.*);
