// Progress assertion of the round-robin arbiter: a held request is passed over at most N-1 times.
module ihn_rr_arb_progress_chk #(
    parameter  int unsigned N      = 4,
    localparam int unsigned IDX_W  = (N > 1) ? $clog2(N) : 1,
    localparam int unsigned WAIT_W = $clog2(N + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic [    N-1:0] req,
    input logic             advance,
    input logic [    N-1:0] grant,
    input logic [IDX_W-1:0] grant_idx,
    input logic             grant_valid
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // GRANTS TO OTHERS WHILE A REQUEST IS HELD
  for (genvar i = 0; i < N; i++) begin : g_req
    logic [WAIT_W-1:0] passed_q;
    logic              served;
    logic              passed;

    assign served = advance && grant[i];
    assign passed = advance && grant_valid && !grant[i] && req[i];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        passed_q <= '0;
      end else if (!req[i] || served) begin
        passed_q <= '0;
      end else if (passed && (int'(passed_q) < N)) begin
        passed_q <= passed_q + WAIT_W'(1);
      end
    end

    a_progress :
    assert property (req[i] && (int'(passed_q) == N - 1) |-> !passed);
    a_progress_count :
    assert property (int'(passed_q) < N);
  end

endmodule

bind ihn_rr_arb ihn_rr_arb_progress_chk #(
    .N(N)
) u_ihn_rr_arb_progress_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (req),
    .advance    (advance),
    .grant      (grant),
    .grant_idx  (grant_idx),
    .grant_valid(grant_valid)
);
