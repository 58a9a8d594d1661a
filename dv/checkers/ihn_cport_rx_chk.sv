// Assertions of the receive side of an inbound credit link.
module ihn_cport_rx_chk #(
    parameter  int unsigned DEPTH   = 8,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic               clk,
    input logic               rst_n,
    input logic               link_up,
    input logic               link_stay,
    input logic               in_valid,
    input logic               credit,
    input logic               push,
    input logic               pop,
    input logic               credit_err,
    input logic [COUNT_W-1:0] fifo_count,
    input logic [COUNT_W-1:0] held_q,
    input logic [COUNT_W-1:0] ungranted_q,
    input logic               credit_q
);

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

  // CREDIT ACCOUNT
  // Every buffer slot is in exactly one place: ungranted, on the wire, held by the
  // sender or filled, so no count can go negative or above the depth.
  a_held_range :
  assert property (int'(held_q) <= DEPTH);
  a_ungranted_range :
  assert property (int'(ungranted_q) <= DEPTH);
  a_account :
  assert property (link_up |-> int'(held_q) + int'(credit_q) + int'(fifo_count) + int'(ungranted_q) == DEPTH);
  a_push_has_room :
  assert property (push |-> int'(fifo_count) < DEPTH);
  a_push_has_credit :
  assert property (push |-> held_q != '0);

  // LINK RULES
  a_credit_only_up :
  assert property (credit |-> link_up);
  a_credit_from_stay :
  assert property (credit |-> reset_age >= 1 && $past(link_stay));
  // The link is up from the cycle in which both handshake signals are high, and
  // the sender holds no credit in that cycle
  a_no_push_down :
  assert property (!link_up |-> !push && !credit_err);
  a_first_cycle_checked :
  assert property (reset_age >= 1 && $rose(link_up) && in_valid |-> credit_err);
  a_down_clears_held :
  assert property (!link_up |=> held_q == '0);
  a_error_is_drop :
  assert property (credit_err |-> in_valid && !push);

endmodule

bind ihn_cport_rx ihn_cport_rx_chk #(.DEPTH(DEPTH)) u_chk (.*);
