// A $past of a signal declared inside a generate loop, against a flop of the same signal.
module past_in_generate;

  localparam int unsigned N = 2;
  localparam int unsigned CYCLES = 20;

  logic         clk = 1'b0;
  logic [N-1:0] value = '0;
  int unsigned  cycle = 0;
  int unsigned  errors = 0;

  always #5 clk = !clk;

  // STIMULUS
  // Each iteration sees its own pattern, so a shared history shows as a mismatch
  always_ff @(posedge clk) begin
    cycle <= cycle + 1;
    value <= {value[0], !value[N-1]};
  end

  // CHECKS
  for (genvar i = 0; i < N; i++) begin : g_lane
    logic local_value;
    logic local_value_q;

    assign local_value = value[i];

    always_ff @(posedge clk) begin
      local_value_q <= local_value;
    end

    a_past_local :
    assert property (@(posedge clk) cycle > 1 |-> $past(local_value) == local_value_q)
    else begin
      errors++;
      $display("lane %0d, cycle %0d: $past(local_value) %b, flop %b", i, cycle,
               $past(local_value), local_value_q);
    end
  end

  initial begin
    repeat (CYCLES) @(posedge clk);
    @(negedge clk);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d mismatches", errors);
    end
    $finish;
  end

endmodule
