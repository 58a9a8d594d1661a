// Proof harness of the round-robin arbiter.
module ihn_rr_arb_formal #(
    parameter  int unsigned N      = 4,
    localparam int unsigned IDX_W  = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned WAIT_W = $clog2(N + 1)
) (
    input logic         clk,
    input logic         rst_n,
    input logic [N-1:0] req,
    input logic         advance
);

  logic [    N-1:0] grant;
  logic [IDX_W-1:0] grant_idx;
  logic             grant_valid;

  ihn_rr_arb #(
      .N(N)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (req),
      .advance    (advance),
      .grant      (grant),
      .grant_idx  (grant_idx),
      .grant_valid(grant_valid)
  );

  // RESET IN THE FIRST CYCLE
  logic started_q = 1'b0;

  always_ff @(posedge clk) begin
    started_q <= 1'b1;
  end

  always_comb begin
    if (!started_q) begin
      assume (!rst_n);
    end
  end

  // GRANTS TO OTHERS WHILE A REQUEST IS HELD
  logic [N-1:0][WAIT_W-1:0] passed_q;

  for (genvar i = 0; i < N; i++) begin : g_wait
    logic served;
    logic passed;

    assign served = advance && grant[i];
    assign passed = advance && grant_valid && !grant[i] && req[i];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed_q[i] <= '0;
      end else if (!req[i] || served) begin
        passed_q[i] <= '0;
      end else if (passed && (int'(passed_q[i]) < N)) begin
        passed_q[i] <= passed_q[i] + WAIT_W'(1);
      end
    end

    // A held request is passed over by at most N-1 grants
    a_progress :
    assert property (@(posedge clk) !rst_n || (int'(passed_q[i]) < N));
  end

  // GRANT
  a_grant_onehot :
  assert property (@(posedge clk) !rst_n || ((grant & (grant - N'(1))) == '0));
  a_grant_requested :
  assert property (@(posedge clk) !rst_n || ((grant & ~req) == '0));
  a_grant_valid :
  assert property (@(posedge clk) !rst_n || (grant_valid == (req != '0)));
  a_grant_idx :
  assert property (@(posedge clk) !rst_n || !grant_valid || grant[grant_idx]);

  c_last_waits :
  cover property (@(posedge clk) rst_n && (int'(passed_q[N-1]) == N - 1) && advance && grant[N-1]);

endmodule
