// Unit test of the reset synchronizer: immediate assertion, release on the second edge.
module tb_ihn_reset_sync;

  localparam int unsigned PULSES = 200;
  localparam int unsigned MAX_REPORTS = 10;

  logic        clk = 1'b0;
  logic        rst_n_async;
  logic        rst_n_sync;
  int unsigned errors = 0;

  function automatic void report(string message);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $error("%s", message);
    end
  endfunction

  ihn_reset_sync u_dut (
      .clk        (clk),
      .rst_n_async(rst_n_async),
      .rst_n_sync (rst_n_sync)
  );

  always #5 clk = ~clk;

  initial begin
    rst_n_async = 1'b1;
    for (int unsigned p = 0; p < PULSES; p++) begin
      // Assert at a random time between edges
      #($urandom_range(1, 9));
      rst_n_async = 1'b0;
      #0.1;
      if (rst_n_sync !== 1'b0) begin
        report($sformatf("pulse %0d: synchronized reset not asserted at once", p));
      end
      repeat ($urandom_range(1, 4)) @(posedge clk);
      #($urandom_range(1, 8));
      rst_n_async = 1'b1;

      // Still low at the first edge after release, high after the second
      @(posedge clk);
      #1;
      if (rst_n_sync !== 1'b0) begin
        report($sformatf("pulse %0d: released at the first edge", p));
      end
      @(posedge clk);
      #1;
      if (rst_n_sync !== 1'b1) begin
        report($sformatf("pulse %0d: not released at the second edge", p));
      end
      repeat ($urandom_range(0, 3)) @(posedge clk);
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
