// Proof harness of the caching port's credit links: one outbound and one inbound.
module ihn_cport_credit_formal #(
    parameter  int unsigned N        = 2,
    parameter  int unsigned WIDTH    = 4,
    parameter  int unsigned CREDIT_W = 5,
    parameter  int unsigned DEPTH    = 4,
    localparam int unsigned LIMIT    = (1 << CREDIT_W) - 1,
    localparam int unsigned COUNT_W  = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    // Outbound link
    input logic                     tx_link_req,
    input logic                     tx_link_up,
    input logic                     tx_link_stay,
    input logic                     tx_credit_in,
    input logic [N-1:0]             tx_in_valid,
    input logic [N-1:0][WIDTH-1:0]  tx_in_data,

    // Inbound link
    input logic             rx_link_up,
    input logic             rx_link_stay,
    input logic             rx_in_valid,
    input logic [WIDTH-1:0] rx_in_data,
    input logic             rx_out_ready
);

  logic [    N-1:0] tx_in_ready;
  logic             tx_out_valid;
  logic [WIDTH-1:0] tx_out_data;
  logic [    N-1:0] tx_sent;
  logic             rx_credit;
  logic             rx_out_valid;
  logic [WIDTH-1:0] rx_out_data;
  logic             rx_empty;
  logic             rx_credit_err;

  ihn_cport_tx #(
      .N       (N),
      .WIDTH   (WIDTH),
      .CREDIT_W(CREDIT_W)
  ) u_tx (
      .clk      (clk),
      .rst_n    (rst_n),
      .link_req (tx_link_req),
      .link_up  (tx_link_up),
      .link_stay(tx_link_stay),
      .credit_in(tx_credit_in),
      .in_valid (tx_in_valid),
      .in_data  (tx_in_data),
      .in_ready (tx_in_ready),
      .out_valid(tx_out_valid),
      .out_data (tx_out_data),
      .sent     (tx_sent)
  );

  ihn_cport_rx #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_rx (
      .clk       (clk),
      .rst_n     (rst_n),
      .link_up   (rx_link_up),
      .link_stay (rx_link_stay),
      .in_valid  (rx_in_valid),
      .in_data   (rx_in_data),
      .credit    (rx_credit),
      .out_valid (rx_out_valid),
      .out_data  (rx_out_data),
      .out_ready (rx_out_ready),
      .empty     (rx_empty),
      .credit_err(rx_credit_err)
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

  // OUTBOUND LINK
  // The cluster grants at most the specification's 31 credits, and only while
  // the home's request is high. The harness counts the credits the home holds
  // from the pulses and the messages seen on the link.
  logic [CREDIT_W-1:0] tx_held_q;

  always_comb begin
    if (rst_n) begin
      assume (!tx_link_stay || tx_link_up);
      assume (!tx_link_up || tx_link_req);
      assume (!tx_credit_in || (tx_link_req && (int'(tx_held_q) < LIMIT)));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_held_q <= '0;
    end else if (!tx_link_req) begin
      tx_held_q <= '0;
    end else begin
      tx_held_q <= tx_held_q + CREDIT_W'(tx_credit_in) - CREDIT_W'(tx_out_valid);
    end
  end

  // No message without a credit, and one source at a time
  a_tx_credit_held :
  assert property (@(posedge clk) !rst_n || !tx_out_valid || (tx_held_q != '0));
  a_tx_sent_one :
  assert property (@(posedge clk) !rst_n || ((tx_sent & (tx_sent - N'(1))) == '0));
  a_tx_sent_ready :
  assert property (@(posedge clk) !rst_n || ((tx_sent & ~(tx_in_valid & tx_in_ready)) == '0));

  // A sent message is on the link in the next cycle with its value
  logic             tx_sent_q;
  logic [WIDTH-1:0] tx_value_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tx_sent_q  <= 1'b0;
      tx_value_q <= '0;
    end else begin
      tx_sent_q <= tx_sent != '0;
      for (int unsigned i = 0; i < N; i++) begin
        if (tx_sent[i]) begin
          tx_value_q <= tx_in_data[i];
        end
      end
    end
  end

  a_tx_link :
  assert property (@(posedge clk) !rst_n || !started_q || (tx_out_valid == tx_sent_q));
  a_tx_value :
  assert property (@(posedge clk) !rst_n || !tx_out_valid || (tx_out_data == tx_value_q));

  // INBOUND LINK
  // The cluster may send with or without a credit. The harness counts the
  // credits the cluster holds and the messages in the home's buffer.
  logic [COUNT_W:0] rx_held_q;
  logic [COUNT_W:0] rx_buffered_q;
  logic             rx_legal;
  logic             rx_stay_q;

  // The link comes up only on a drained buffer, as the adapter's handshake waits
  logic rx_up_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_up_q <= 1'b0;
    end else begin
      rx_up_q <= rx_link_up;
    end
  end

  always_comb begin
    if (rst_n) begin
      assume (!rx_link_stay || rx_link_up);
      assume (!rx_link_up || rx_up_q || rx_empty);
    end
  end

  assign rx_legal = rx_link_up && rx_in_valid && (rx_held_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rx_held_q     <= '0;
      rx_buffered_q <= '0;
      rx_stay_q     <= 1'b0;
    end else begin
      rx_stay_q <= rx_link_stay;
      if (!rx_link_up) begin
        rx_held_q <= '0;
      end else begin
        rx_held_q <= rx_held_q + (COUNT_W + 1)'(rx_credit) - (COUNT_W + 1)'(rx_legal);
      end
      if (!rx_link_up) begin
        rx_buffered_q <= '0;
      end else begin
        rx_buffered_q <= rx_buffered_q + (COUNT_W + 1)'(rx_legal)
            - (COUNT_W + 1)'(rx_out_valid && rx_out_ready);
      end
    end
  end

  // Credits held and messages buffered never pass the buffer depth, a credit
  // is granted only on a link that stays up, and only a message without a
  // credit is refused
  a_rx_limit :
  assert property (@(posedge clk) !rst_n || (int'(rx_held_q) + int'(rx_buffered_q) <= DEPTH));
  a_rx_credit_link :
  assert property (@(posedge clk) !rst_n || !started_q || !rx_credit || rx_stay_q);
  a_rx_credit_err :
  assert property (@(posedge clk) !rst_n
                   || (rx_credit_err == (rx_link_up && rx_in_valid && (rx_held_q == '0))));
  a_rx_delivered :
  assert property (@(posedge clk) !rst_n || !rx_out_valid || (rx_buffered_q != '0));

  c_rx_full :
  cover property (@(posedge clk) rst_n && (int'(rx_buffered_q) == DEPTH));
  c_tx_limit :
  cover property (@(posedge clk) rst_n && (int'(tx_held_q) == LIMIT) && tx_out_valid);

endmodule
