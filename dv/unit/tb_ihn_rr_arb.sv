// Unit test of the round-robin arbiter against a reference pointer model.
module tb_ihn_rr_arb;

  localparam int unsigned NUM_CONFIGS = 5;
  localparam int unsigned SIZES[NUM_CONFIGS] = '{1, 2, 3, 5, 8};
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned RESET_CYCLE = 7777;
  localparam int unsigned MAX_REPORTS = 10;

  logic        clk = 1'b0;
  logic        rst_n;
  int unsigned request_percent = 50;
  int unsigned errors = 0;
  int unsigned grants               [NUM_CONFIGS] = '{default: 0};
  event        drive;

  function automatic void report(string message);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $error("%s", message);
    end
  endfunction

  always #5 clk = ~clk;

  for (genvar g = 0; g < NUM_CONFIGS; g++) begin : g_config
    localparam int unsigned N = SIZES[g];
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1;

    logic        [    N-1:0] req = '0;
    logic                    advance = 1'b0;
    logic        [    N-1:0] grant;
    logic        [IDX_W-1:0] grant_idx;
    logic                    grant_valid;
    int unsigned             next_first = 0;  // requester with the highest priority

    ihn_rr_arb #(
        .N(N)
    ) u_dut (
        .clk        (clk),
        .rst_n      (rst_n),
        .req        (req),
        .advance    (advance),
        .grant      (grant),
        .grant_idx  (grant_idx),
        .grant_valid(grant_valid)
    );

    always @(drive) begin
      for (int unsigned i = 0; i < N; i++) begin
        req[i] <= $urandom_range(99) < request_percent;
      end
      advance <= $urandom_range(99) < 70;
    end

    // REFERENCE AND CHECK
    always @(posedge clk) begin
      int unsigned winner;
      logic found;
      if (!rst_n) begin
        next_first = 0;
      end else begin
        found  = 1'b0;
        winner = 0;
        for (int unsigned k = 0; k < N; k++) begin
          if (!found && req[(next_first+k)%N]) begin
            found  = 1'b1;
            winner = (next_first + k) % N;
          end
        end
        if (grant_valid !== found) begin
          report($sformatf("N=%0d: grant_valid %b for requests %b", N, grant_valid, req));
        end else if (found && (grant !== N'(1) << winner || grant_idx !== IDX_W'(winner))) begin
          report($sformatf(
                 "N=%0d: requests %b from %0d: grant %b index %0d, expected %0d",
                 N,
                 req,
                 next_first,
                 grant,
                 grant_idx,
                 winner
                 ));
        end
        if (found && advance) begin
          next_first = (winner + 1) % N;
          grants[g]++;
        end
      end
    end
  end

  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (2) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      request_percent = (cycle / 1000) % 2 == 0 ? 30 : 90;
      if (cycle == RESET_CYCLE) begin
        #2 rst_n = 1'b0;
        @(negedge clk);
        rst_n = 1'b1;
      end
      ->drive;
    end
    @(negedge clk);

    for (int unsigned g = 0; g < NUM_CONFIGS; g++) begin
      if (grants[g] < CYCLES / 4) begin
        report($sformatf("N=%0d: only %0d grants", SIZES[g], grants[g]));
      end
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
