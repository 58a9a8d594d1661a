// Receive side of one inbound credit link: buffer, credit grants and credit check.
module ihn_cport_rx #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 8,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic link_up,   // link up, from the first cycle with both handshake signals high
    input logic link_stay, // link up and staying up, so credits may be granted

    // Link
    input  logic             in_valid,
    input  logic [WIDTH-1:0] in_data,
    output logic             credit,

    // Buffer head, drained without a consumer while the link is down
    output logic             out_valid,
    output logic [WIDTH-1:0] out_data,
    input  logic             out_ready,

    output logic empty,
    output logic credit_err  // message arrived with no credit and was dropped
);

  localparam logic [COUNT_W-1:0] FULL = COUNT_W'(DEPTH);

  logic               push;
  logic               pop;
  logic               unused_in_ready;
  logic               fifo_out_valid;
  logic [COUNT_W-1:0] fifo_count;
  logic               grant;
  logic               credit_q;
  logic [COUNT_W-1:0] held_q;  // credits the sender holds
  logic [COUNT_W-1:0] held_d;
  logic               held_en;
  logic [COUNT_W-1:0] ungranted_q;  // buffer slots not yet covered by a credit
  logic [COUNT_W-1:0] ungranted_d;
  logic               ungranted_en;

  // ARRIVALS
  assign push       = link_up && in_valid && (held_q != '0);
  assign credit_err = link_up && in_valid && (held_q == '0);

  // BUFFER
  assign pop        = fifo_out_valid && (out_ready || !link_up);

  ihn_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_buffer (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (push),
      .in_ready (unused_in_ready),
      .in_data  (in_data),
      .out_valid(fifo_out_valid),
      .out_ready(pop),
      .out_data (out_data),
      .count    (fifo_count)
  );

  assign out_valid = fifo_out_valid && link_up;
  assign empty     = (fifo_count == '0);

  // CREDITS
  // A grant is visible on the link in the cycle after it is decided and counts
  // as held from the cycle after that, when the sender may first use it.
  assign grant     = link_stay && (ungranted_q != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_q <= 1'b0;
    end else begin
      credit_q <= grant;
    end
  end

  assign held_d  = link_up ? held_q + COUNT_W'(credit_q) - COUNT_W'(push) : '0;
  assign held_en = !link_up || credit_q || push;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= '0;
    end else if (held_en) begin
      held_q <= held_d;
    end
  end

  assign ungranted_d  = link_up ? ungranted_q - COUNT_W'(grant) + COUNT_W'(pop) : FULL;
  assign ungranted_en = !link_up || grant || pop;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ungranted_q <= FULL;
    end else if (ungranted_en) begin
      ungranted_q <= ungranted_d;
    end
  end

  assign credit = credit_q;

endmodule
