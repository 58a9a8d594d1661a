// Unit test of the priority encoder at several widths.
module tb_ihn_first_set;

  localparam int unsigned NUM_CONFIGS = 5;
  localparam int unsigned SIZES[NUM_CONFIGS] = '{1, 2, 7, 8, 33};
  localparam int unsigned VECTORS = 20000;
  localparam int unsigned MAX_REPORTS = 10;

  int unsigned errors = 0;
  logic [NUM_CONFIGS-1:0] done = '0;

  function automatic void report(string message);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $error("%s", message);
    end
  endfunction

  for (genvar g = 0; g < NUM_CONFIGS; g++) begin : g_config
    localparam int unsigned N = SIZES[g];
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1;

    logic [    N-1:0] vec;
    logic             found;
    logic [IDX_W-1:0] idx;
    logic [    N-1:0] onehot;

    ihn_first_set #(
        .N(N)
    ) u_dut (
        .vec   (vec),
        .found (found),
        .idx   (idx),
        .onehot(onehot)
    );

    initial begin
      int unsigned first;
      for (int unsigned v = 0; v < VECTORS; v++) begin
        // Sparse vectors often, so high indexes win too
        for (int unsigned i = 0; i < N; i++) begin
          vec[i] = $urandom_range(99) < ((v % 3 == 0) ? 50 : 5);
        end
        if (v == 0) begin
          vec = '0;
        end
        #1;
        first = N;
        for (int unsigned i = N; i > 0; i--) begin
          if (vec[i-1]) begin
            first = i - 1;
          end
        end
        if (found !== (first < N)) begin
          report($sformatf("N=%0d: vector %b found %b", N, vec, found));
        end else if (first < N && (idx !== IDX_W'(first) || onehot !== N'(1) << first)) begin
          report($sformatf("N=%0d: vector %b gives index %0d one-hot %b", N, vec, idx, onehot));
        end else if (first == N && onehot !== '0) begin
          report($sformatf("N=%0d: empty vector gives one-hot %b", N, onehot));
        end
      end
      done[g] = 1'b1;
    end
  end

  initial begin
    wait (&done);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
