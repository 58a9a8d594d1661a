// A wait on a local of an automatic task that runs in several processes at once.
module wait_task_local;

  localparam int unsigned WORKERS = 4;

  logic        clk = 1'b0;
  int unsigned ticks = 0;
  int unsigned errors = 0;
  int unsigned done = 0;

  always #5 clk = !clk;

  always @(posedge clk) begin
    ticks <= ticks + 1;
  end

  // Each call waits for a tick of its own, so a shared target wakes every call at the last one
  task automatic wait_ticks(int unsigned worker);
    int unsigned target = 2 * (worker + 1);
    wait (ticks >= target);
  endtask

  // CHECKS
  initial begin
    for (int unsigned w = 0; w < WORKERS; w++) begin
      fork
        automatic int unsigned worker = w;
        begin
          wait_ticks(worker);
          if (ticks != 2 * (worker + 1)) begin
            errors++;
            $display("worker %0d: woke at tick %0d, expected %0d", worker, ticks, 2 * (worker + 1));
          end
          done++;
        end
      join_none
    end

    wait (done == WORKERS);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d workers woke at the wrong tick", errors);
    end
    $finish;
  end

endmodule
