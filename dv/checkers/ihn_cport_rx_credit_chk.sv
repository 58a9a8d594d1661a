// Credit assertions of an inbound credit link: credits and buffered messages within the depth.
module ihn_cport_rx_credit_chk #(
    parameter int unsigned DEPTH = 8
) (
    input logic clk,
    input logic rst_n,
    input logic link_up,
    input logic link_stay,
    input logic in_valid,
    input logic credit,
    input logic out_valid,
    input logic out_ready,
    input logic credit_err
);

  // CREDITS HELD BY THE SENDER AND MESSAGES BUFFERED
  int   held_q;
  int   buffered_q;
  logic legal;

  assign legal = link_up && in_valid && (held_q > 0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q     <= 0;
      buffered_q <= 0;
    end else if (!link_up) begin
      held_q     <= 0;
      buffered_q <= 0;
    end else begin
      held_q     <= held_q + int'(credit) - int'(legal);
      buffered_q <= buffered_q + int'(legal) - int'(out_valid && out_ready);
    end
  end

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

  a_credit_limit :
  assert property (held_q + buffered_q <= DEPTH);
  a_credit_on_link :
  assert property (credit |-> reset_age >= 1 && $past(link_stay));
  a_credit_err :
  assert property (credit_err == (link_up && in_valid && (held_q == 0)));
  a_delivered :
  assert property (out_valid |-> buffered_q > 0);

endmodule

bind ihn_cport_rx ihn_cport_rx_credit_chk #(
    .DEPTH(DEPTH)
) u_ihn_cport_rx_credit_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .link_up   (link_up),
    .link_stay (link_stay),
    .in_valid  (in_valid),
    .credit    (credit),
    .out_valid (out_valid),
    .out_ready (out_ready),
    .credit_err(credit_err)
);
