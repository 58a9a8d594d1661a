// Credit assertions of an outbound credit link: no message without a credit.
module ihn_cport_tx_credit_chk #(
    parameter int unsigned N = 1,
    parameter int unsigned WIDTH = 8
) (
    input logic                    clk,
    input logic                    rst_n,
    input logic                    link_req,
    input logic                    credit_in,
    input logic [N-1:0]            in_valid,
    input logic [N-1:0][WIDTH-1:0] in_data,
    input logic [N-1:0]            in_ready,
    input logic                    out_valid,
    input logic [WIDTH-1:0]        out_data,
    input logic [N-1:0]            sent
);

  // CREDITS HELD
  // Pulses received while the request is high, less the messages on the link
  int held_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 0;
    end else if (!link_req) begin
      held_q <= 0;
    end else begin
      held_q <= held_q + int'(credit_in) - int'(out_valid);
    end
  end

  logic [WIDTH-1:0] sent_data;

  always_comb begin
    sent_data = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (sent[i]) begin
        sent_data = in_data[i];
      end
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

  a_credit_held :
  assert property (out_valid |-> held_q > 0);
  a_sent_one :
  assert property ($onehot0(sent));
  a_sent_taken :
  assert property ((sent & ~(in_valid & in_ready)) == '0);
  a_sent_on_link :
  assert property ((sent != '0) |=> out_valid && (out_data == $past(sent_data)));
  a_link_sent :
  assert property (out_valid |-> reset_age >= 1 && $past(sent != '0));

endmodule

bind ihn_cport_tx ihn_cport_tx_credit_chk #(
    .N    (N),
    .WIDTH(WIDTH)
) u_ihn_cport_tx_credit_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .link_req (link_req),
    .credit_in(credit_in),
    .in_valid (in_valid),
    .in_data  (in_data),
    .in_ready (in_ready),
    .out_valid(out_valid),
    .out_data (out_data),
    .sent     (sent)
);
