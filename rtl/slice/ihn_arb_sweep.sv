// Exit sweep of one slice: the set pointer, each port's pass and its slot share.
module ihn_arb_sweep
  import ihn_pkg::*;
#(
    parameter int unsigned NUM_STAGES = 4,  // s1 to s4
    parameter int unsigned WINDOW = 4,  // sets ahead of the sweep closed to other ops
    parameter int unsigned WAIT_W = 2
) (
    input logic clk,
    input logic rst_n,

    input logic       enable,
    input cport_vec_t cfg_sweep,
    input cport_vec_t cfg_domain,

    input logic go,  // a sweep step leaves s0
    input logic other_go,  // another op that the sweep waited for leaves s0

    output logic                  pending,
    output logic                  urgent,
    output set_t     [WINDOW-1:0] window,
    output cport_vec_t            sweep_done
);

  localparam int unsigned LEFT_W = SET_W + 1;
  localparam logic [WAIT_W-1:0] WAIT_MAX = '1;

  // ---------------------------------------------------------------------------
  // PASSES
  // A port joins the sweep one cycle after the register block raises its sweep
  // bit with the port already out of the domain, so decide has the mask in s3
  // before the first step. Each joined port then counts NUM_SETS steps of the
  // shared set pointer, which is a full pass from wherever the pointer stands.
  cport_vec_t request;
  cport_vec_t request_q;
  cport_vec_t joined_q;
  cport_vec_t last;  // the step issued now is the last of these ports
  cport_vec_t [NUM_STAGES-1:0] last_q;  // last steps in s1 to s4
  cport_vec_t done_q;
  logic [NUM_CPORTS-1:0][LEFT_W-1:0] left_q;
  set_t [WINDOW-1:0] window_q;
  logic [WAIT_W-1:0] wait_q;
  logic wait_en;

  assign request = cfg_sweep & ~cfg_domain;
  assign window  = window_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      request_q <= '0;
    end else begin
      request_q <= request;
    end
  end

  always_comb begin
    pending = 1'b0;
    for (int unsigned port = 0; port < NUM_CPORTS; port++) begin
      pending = pending | (left_q[port] != '0);
      last[port] = go && left_q[port] == LEFT_W'(1);
    end
    pending = pending && enable;
  end

  for (genvar port = 0; port < NUM_CPORTS; port++) begin : g_port
    logic join_now;
    logic left_en;

    assign join_now = request_q[port] && !joined_q[port];
    assign left_en = !request_q[port] || join_now || (go && left_q[port] != '0);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        joined_q[port] <= 1'b0;
      end else begin
        joined_q[port] <= request_q[port];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        left_q[port] <= '0;
      end else if (left_en) begin
        if (!request_q[port]) begin
          left_q[port] <= '0;
        end else if (join_now) begin
          left_q[port] <= LEFT_W'(NUM_SETS);
        end else begin
          left_q[port] <= left_q[port] - LEFT_W'(1);
        end
      end
    end

    // Done once the last step has written its set in s4
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        done_q[port] <= 1'b0;
      end else if (!request_q[port] || last_q[NUM_STAGES-1][port]) begin
        done_q[port] <= request_q[port];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_q <= '0;
    end else begin
      last_q <= {last_q[NUM_STAGES-2:0], last};
    end
  end

  assign sweep_done = done_q & request_q;

  // ---------------------------------------------------------------------------
  // SET POINTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned k = 0; k < WINDOW; k++) begin
        window_q[k] <= set_t'(k);
      end
    end else if (go) begin
      for (int unsigned k = 0; k < WINDOW; k++) begin
        window_q[k] <= window_q[k] + set_t'(1);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // SLOT SHARE
  assign urgent  = pending && wait_q == WAIT_MAX;
  assign wait_en = go || (pending && other_go && wait_q != WAIT_MAX);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wait_q <= '0;
    end else if (wait_en) begin
      wait_q <= go ? '0 : wait_q + WAIT_W'(1);
    end
  end

endmodule
