// Send side of one outbound credit link: credit counter, source merge and output register.
module ihn_cport_tx #(
    parameter int unsigned N = 1,
    parameter int unsigned WIDTH = 8,
    parameter int unsigned CREDIT_W = 8,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic clk,
    input logic rst_n,

    input logic link_req,  // credits count from the request on
    input logic link_up,   // messages may be sent, else sources are drained
    input logic link_stay, // link up and staying up

    input logic credit_in,

    // Sources
    input  logic [N-1:0]            in_valid,
    input  logic [N-1:0][WIDTH-1:0] in_data,
    output logic [N-1:0]            in_ready,

    // Link
    output logic             out_valid,
    output logic [WIDTH-1:0] out_data,

    output logic [N-1:0] sent  // source message placed on the link
);

  logic [CREDIT_W-1:0] credit_q;
  logic [CREDIT_W-1:0] credit_d;
  logic                credit_en;
  logic                take;
  logic [       N-1:0] grant;
  logic [   IDX_W-1:0] unused_grant_idx;
  logic                grant_valid;
  logic                send;
  logic [   WIDTH-1:0] send_data;
  logic                out_valid_q;
  logic [   WIDTH-1:0] out_data_q;

  // SOURCE CHOICE
  // While the link is down every source is taken and dropped.
  assign take = !link_up || (credit_q != '0);

  ihn_rr_arb #(
      .N(N)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (in_valid),
      .advance    (take),
      .grant      (grant),
      .grant_idx  (unused_grant_idx),
      .grant_valid(grant_valid)
  );

  assign in_ready = take ? grant : '0;
  assign send     = link_stay && grant_valid && (credit_q != '0);
  assign sent     = send ? grant : '0;

  always_comb begin
    send_data = '0;
    for (int unsigned i = 0; i < N; i++) begin
      send_data = send_data | (grant[i] ? in_data[i] : '0);
    end
  end

  // CREDITS
  assign credit_d  = link_req ? credit_q + CREDIT_W'(credit_in) - CREDIT_W'(send) : '0;
  assign credit_en = !link_req || credit_in || send;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= '0;
    end else if (credit_en) begin
      credit_q <= credit_d;
    end
  end

  // OUTPUT REGISTER
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid_q <= 1'b0;
    end else begin
      out_valid_q <= send;
    end
  end

  always_ff @(posedge clk) begin
    if (send) begin
      out_data_q <= send_data;
    end
  end

  assign out_valid = out_valid_q;
  assign out_data  = out_data_q;

endmodule
