// A string local of an automatic task kept across a wait, with the task running in several processes.
module string_task_local;

  localparam int unsigned WORKERS = 4;

  logic        clk = 1'b0;
  int unsigned errors = 0;
  int unsigned done = 0;

  always #5 clk = !clk;

  // Each call labels itself, then waits past the other calls' starts
  task automatic label_and_wait(int unsigned worker, output string label);
    string name = $sformatf("worker %0d", worker);
    repeat (worker + 1) @(negedge clk);
    name = {name, " done"};
    repeat (WORKERS) @(negedge clk);
    label = name;
  endtask

  // CHECKS
  initial begin
    for (int unsigned w = 0; w < WORKERS; w++) begin
      fork
        automatic int unsigned worker = w;
        automatic string label;
        begin
          label_and_wait(worker, label);
          if (label != $sformatf("worker %0d done", worker)) begin
            errors++;
            $display("worker %0d: label \"%s\"", worker, label);
          end
          done++;
        end
      join_none
    end

    wait (done == WORKERS);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d workers read another worker's label", errors);
    end
    $finish;
  end

endmodule
