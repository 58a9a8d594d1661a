// Unit test of the flop FIFO at several depths, with a reset in mid-traffic.
module tb_ihn_fifo;

  localparam int unsigned NUM_CONFIGS = 5;
  localparam int unsigned DEPTHS[NUM_CONFIGS] = '{1, 2, 3, 4, 5};
  localparam int unsigned WIDTH = 16;
  localparam int unsigned NUM_PHASES = 5;
  localparam int unsigned PHASE_CYCLES = 2000;
  localparam int unsigned RESET_CYCLE = 4321;
  localparam int unsigned MAX_REPORTS = 10;

  // Percent chance of in_valid and of out_ready in each phase
  localparam int unsigned PUSH_PERCENT[NUM_PHASES] = '{90, 10, 50, 100, 30};
  localparam int unsigned POP_PERCENT[NUM_PHASES] = '{20, 90, 50, 100, 30};

  logic        clk = 1'b0;
  logic        rst_n;
  logic        first_after_reset = 1'b0;
  int unsigned phase = 0;
  int unsigned errors = 0;
  int unsigned pushes                   [NUM_CONFIGS] = '{default: 0};
  event        drive;

  function automatic void report(string message);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $error("%s", message);
    end
  endfunction

  always #5 clk = ~clk;

  for (genvar g = 0; g < NUM_CONFIGS; g++) begin : g_config
    localparam int unsigned DEPTH = DEPTHS[g];
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1);

    logic               in_valid = 1'b0;
    logic               in_ready;
    logic [  WIDTH-1:0] in_data = '0;
    logic               out_valid;
    logic               out_ready = 1'b0;
    logic [  WIDTH-1:0] out_data;
    logic [COUNT_W-1:0] count;
    logic [  WIDTH-1:0] model            [$];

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

    // STIMULUS
    always @(drive) begin
      in_valid  <= first_after_reset || ($urandom_range(99) < PUSH_PERCENT[phase]);
      in_data   <= WIDTH'($urandom());
      out_ready <= $urandom_range(99) < POP_PERCENT[phase];
    end

    // CHECK AND MODEL
    always @(posedge clk) begin
      if (!rst_n) begin
        model.delete();
        if (count !== '0 || out_valid !== 1'b0) begin
          report($sformatf("depth %0d: in reset count %0d out_valid %b", DEPTH, count, out_valid));
        end
      end else begin
        if (count !== COUNT_W'(model.size())) begin
          report($sformatf("depth %0d: count %0d, model %0d", DEPTH, count, model.size()));
        end
        if (out_valid !== (model.size() != 0)) begin
          report($sformatf(
                 "depth %0d: out_valid %b with %0d entries", DEPTH, out_valid, model.size()));
        end
        if (in_ready !== (model.size() < DEPTH)) begin
          report($sformatf("depth %0d: in_ready %b with %0d entries", DEPTH, in_ready, model.size()
                 ));
        end
        if (first_after_reset && !(in_valid && in_ready)) begin
          report($sformatf("depth %0d: no push in the first cycle after reset", DEPTH));
        end
        if (model.size() != 0 && out_valid && out_data !== model[0]) begin
          report($sformatf("depth %0d: out_data %h, model %h", DEPTH, out_data, model[0]));
        end
        if (out_valid && out_ready && model.size() != 0) begin
          void'(model.pop_front());
        end
        if (in_valid && in_ready) begin
          model.push_back(in_data);
          pushes[g]++;
        end
      end
    end
  end

  // RESETS AND PHASES
  // Stimulus is drawn at the falling edge after the flags below are set.
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned cycle = 0; cycle < NUM_PHASES * PHASE_CYCLES; cycle++) begin
      @(negedge clk);
      phase = cycle / PHASE_CYCLES;
      first_after_reset = 1'b0;

      // The reset is asserted between clock edges, in mid-traffic
      if (cycle == RESET_CYCLE) begin
        #2 rst_n = 1'b0;
        repeat (3) begin
          @(negedge clk);
          ->drive;
        end
        rst_n = 1'b1;
        first_after_reset = 1'b1;
      end
      ->drive;
    end
    @(negedge clk);

    for (int unsigned g = 0; g < NUM_CONFIGS; g++) begin
      if (pushes[g] < PHASE_CYCLES) begin
        report($sformatf("depth %0d: only %0d pushes", DEPTHS[g], pushes[g]));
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
