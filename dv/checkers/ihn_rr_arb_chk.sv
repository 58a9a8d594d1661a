// Assertions of the round-robin arbiter.
module ihn_rr_arb_chk #(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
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

  // GRANT
  a_inputs_known :
  assert property (!$isunknown({req, advance}));
  a_grant_onehot :
  assert property ($onehot0(grant));
  a_grant_requested :
  assert property ((grant & ~req) == '0);
  a_grant_valid :
  assert property (grant_valid == (req != '0));
  a_grant_idx :
  assert property (grant_valid |-> grant[grant_idx]);

endmodule

bind ihn_rr_arb ihn_rr_arb_chk #(
    .N(N)
) u_ihn_rr_arb_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .req        (req),
    .advance    (advance),
    .grant      (grant),
    .grant_idx  (grant_idx),
    .grant_valid(grant_valid)
);
