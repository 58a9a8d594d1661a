// Proof harness of the flop FIFO with one tracked entry.
module ihn_fifo_formal #(
    parameter  int unsigned WIDTH   = 4,
    parameter  int unsigned DEPTH   = 3,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             in_valid,
    input logic [WIDTH-1:0] in_data,
    input logic             out_ready,
    input logic             track_pick   // free choice of the tracked entry
);

  logic               in_ready;
  logic               out_valid;
  logic [  WIDTH-1:0] out_data;
  logic [COUNT_W-1:0] count;

  ihn_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) u_dut (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .in_ready (in_ready),
      .in_data  (in_data),
      .out_valid(out_valid),
      .out_ready(out_ready),
      .out_data (out_data),
      .count    (count)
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

  // TRACKED ENTRY
  // One entry, picked freely, is followed with the number of entries ahead of it.
  logic               push;
  logic               pop;
  logic               tracked_q;
  logic [COUNT_W-1:0] ahead_q;
  logic [  WIDTH-1:0] value_q;
  logic               track_start;
  logic               track_pop;

  assign push        = in_valid && in_ready;
  assign pop         = out_valid && out_ready;
  assign track_start = push && track_pick && !tracked_q;
  assign track_pop   = tracked_q && pop && (ahead_q == '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tracked_q <= 1'b0;
      ahead_q   <= '0;
      value_q   <= '0;
    end else if (track_start) begin
      tracked_q <= 1'b1;
      ahead_q   <= count - COUNT_W'(pop);
      value_q   <= in_data;
    end else if (track_pop) begin
      tracked_q <= 1'b0;
    end else if (tracked_q && pop) begin
      ahead_q <= ahead_q - COUNT_W'(1);
    end
  end

  // PROPERTIES
  // The tracked entry stays inside, moves one place per pop, and leaves as the
  // head with its own value: order kept, nothing lost or duplicated.
  a_tracked_inside :
  assert property (@(posedge clk) !rst_n || !tracked_q || (ahead_q < count));
  a_tracked_head :
  assert property (@(posedge clk) !rst_n || !tracked_q || (ahead_q != '0)
                   || (out_valid && (out_data == value_q)));
  a_count_range :
  assert property (@(posedge clk) !rst_n || (int'(count) <= DEPTH));
  a_ready_valid :
  assert property (@(posedge clk) !rst_n || ((in_ready == (int'(count) < DEPTH))
                   && (out_valid == (count != '0))));

  c_tracked_out :
  cover property (@(posedge clk) rst_n && track_pop && (int'(ahead_q) == 0) && (int'(count) == DEPTH));

endmodule
