// Samples taken since the first one of the latest reset, for checks that look back.
module ihn_reset_age #(
    parameter  int unsigned MAX_AGE = 7,
    localparam int unsigned AGE_W   = $clog2(MAX_AGE + 1)
) (
    input  logic             clk,
    input  logic             rst_n,
    output logic [AGE_W-1:0] age
);

  // A look-back of N samples at an edge reads no sample older than the first
  // one of the latest reset while age is N or more. Samples taken in reset
  // count, because they hold reset values. Both simulators may check at the
  // edge whose sample still shows the reset, so age counts sampled edges, not
  // cycles out of reset.

  // The start value of started_q stands for a state that no reset has set, so
  // the sample of the first edge is never read as a reset value. A reset that
  // is low from time 0 reaches the flops only at that edge.
  logic             started_q = 1'b0;  // an edge has passed
  logic             live_q;  // no reset since the last edge
  logic             low_q;  // reset low at the last edge
  logic [AGE_W-1:0] count_q;

  // RESET SEEN
  // A reset that falls between two edges, however short, clears the live flop
  // at once, and one that was already low at the last edge keeps counting
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
    end else begin
      live_q <= 1'b1;
    end
  end

  always_comb begin
    if (started_q && (live_q || low_q)) begin
      age = count_q;
    end else begin
      age = '0;
    end
  end

  // COUNT
  // The reset is taken as the checks sample it, so one written at an edge
  // starts after that edge in either simulator
  always_ff @(posedge clk) begin
    started_q <= 1'b1;
    low_q     <= !$sampled(rst_n);
    if (!started_q) begin
      count_q <= '0;
    end else if (age != AGE_W'(MAX_AGE)) begin
      count_q <= age + AGE_W'(1);
    end else begin
      count_q <= age;
    end
  end

endmodule
