// Assertions of the send side of an outbound credit link.
module ihn_cport_tx_chk #(
    parameter int unsigned N = 1,
    parameter int unsigned CREDIT_W = 8
) (
    input logic                clk,
    input logic                rst_n,
    input logic                link_req,
    input logic                link_up,
    input logic                link_stay,
    input logic                credit_in,
    input logic [       N-1:0] in_valid,
    input logic [       N-1:0] in_ready,
    input logic                send,
    input logic                out_valid,
    input logic [CREDIT_W-1:0] credit_q
);

  localparam logic [CREDIT_W-1:0] CREDIT_MAX = '1;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // RESET AGE
  logic [2:0] reset_age;

  ihn_reset_age u_reset_age (
      .clk  (clk),
      .rst_n(rst_n),
      .age  (reset_age)
  );

  // CREDITS
  a_send_with_credit :
  assert property (send |-> credit_q != '0);
  a_no_overflow :
  assert property (link_req && credit_in |-> credit_q != CREDIT_MAX);
  a_start_from_zero :
  assert property (!link_req |=> credit_q == '0);
  a_out_from_send :
  assert property (out_valid |-> reset_age >= 1 && $past(send));

  // LINK RULES
  a_send_only_up :
  assert property (send |-> link_stay);
  a_out_only_up :
  assert property (out_valid |-> link_up);
  a_ready_onehot :
  assert property ($onehot0(in_ready));
  a_ready_needs_valid :
  assert property ((in_ready & ~in_valid) == '0);

endmodule

bind ihn_cport_tx ihn_cport_tx_chk #(
    .N       (N),
    .CREDIT_W(CREDIT_W)
) u_chk (.*);
