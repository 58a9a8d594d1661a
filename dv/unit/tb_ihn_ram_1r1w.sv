// Unit test of the RAM wrapper at sizes that map to flops and to each macro tiling, with and without register stages.
module tb_ihn_ram_1r1w;

  localparam int unsigned NUM_CONFIGS = 12;
  localparam int unsigned DEPTHS[NUM_CONFIGS] = '{
      16, 96, 1000, 128, 64, 32, 96, 1024, 512, 96, 1024, 512
  };
  localparam int unsigned WIDTHS[NUM_CONFIGS] = '{8, 40, 39, 256, 100, 138, 40, 39, 22, 40, 39, 22};
  localparam bit READ_STAGES[NUM_CONFIGS] = '{0, 0, 0, 0, 0, 0, 1, 1, 1, 1, 1, 1};
  localparam bit DATA_STAGES[NUM_CONFIGS] = '{0, 0, 0, 0, 0, 0, 0, 0, 0, 1, 1, 1};
  localparam bit WRITE_STAGES[NUM_CONFIGS] = '{0, 0, 0, 0, 0, 0, 1, 1, 0, 1, 1, 1};

  // Macro tiles of least area in the ASAP7 mapping, 0 for an array in flops
  localparam int unsigned TILE_DEPTHS[NUM_CONFIGS] = '{0, 0, 128, 128, 64, 32, 0, 128, 128, 0, 128, 128};
  localparam int unsigned TILE_WIDTHS[NUM_CONFIGS] = '{0, 0, 64, 64, 64, 46, 0, 64, 64, 0, 64, 64};
  localparam int unsigned MAX_WIDTH = 256;
  localparam int unsigned CYCLES = 20000;
  localparam int unsigned MAX_REPORTS = 10;

  logic        clk = 1'b0;
  logic        rst_n = 1'b0;
  logic        running = 1'b1;
  int unsigned errors = 0;
  int unsigned checked_reads  [NUM_CONFIGS] = '{default: 0};

  function automatic void report(string message);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $error("%s", message);
    end
  endfunction

  function automatic logic [MAX_WIDTH-1:0] random_data();
    logic [MAX_WIDTH-1:0] value = '0;
    for (int unsigned i = 0; i < MAX_WIDTH; i += 32) begin
      value = (value << 32) | MAX_WIDTH'($urandom());
    end
    return value;
  endfunction

  always #5 clk = ~clk;

  initial begin
    #12 rst_n = 1'b1;
  end

  for (genvar g = 0; g < NUM_CONFIGS; g++) begin : g_config
    localparam int unsigned DEPTH = DEPTHS[g];
    localparam int unsigned WIDTH = WIDTHS[g];
    localparam int unsigned ADDR_W = $clog2(DEPTH);
    localparam bit READ_STAGE = READ_STAGES[g];
    localparam bit DATA_STAGE = DATA_STAGES[g];
    localparam bit WRITE_STAGE = WRITE_STAGES[g];

    logic              rd_en = 1'b0;
    logic [ADDR_W-1:0] rd_addr = '0;
    logic [ WIDTH-1:0] rd_data;
    logic              wr_en = 1'b0;
    logic [ADDR_W-1:0] wr_addr = '0;
    logic [ WIDTH-1:0] wr_data = '0;

    // Reference words, and whether a word and the held read data are known
    logic [ WIDTH-1:0] model                 [DEPTH];
    logic              written               [DEPTH] = '{default: 1'b0};
    logic [ WIDTH-1:0] expected;
    logic              expected_known = 1'b0;
    logic              array_rd_done = 1'b0;
    logic [ WIDTH-1:0] expected_stage;
    logic              expected_stage_known = 1'b0;
    logic [ WIDTH-1:0] expected_out;
    logic              expected_out_known;

    // Stimulus as the array sees it, one cycle later behind an input stage
    logic              array_rd_en;
    logic [ADDR_W-1:0] array_rd_addr;
    logic              array_wr_en;
    logic [ADDR_W-1:0] array_wr_addr;
    logic [ WIDTH-1:0] array_wr_data;
    logic              rd_en_q = 1'b0;
    logic [ADDR_W-1:0] rd_addr_q;
    logic              wr_en_q = 1'b0;
    logic [ADDR_W-1:0] wr_addr_q;
    logic [ WIDTH-1:0] wr_data_q;

    always @(posedge clk) begin
      rd_en_q   <= rd_en;
      rd_addr_q <= rd_addr;
      wr_en_q   <= wr_en;
      wr_addr_q <= wr_addr;
      wr_data_q <= wr_data;
    end

    assign array_rd_en   = READ_STAGE ? rd_en_q : rd_en;
    assign array_rd_addr = READ_STAGE ? rd_addr_q : rd_addr;
    assign array_wr_en   = WRITE_STAGE ? wr_en_q : wr_en;
    assign array_wr_addr = WRITE_STAGE ? wr_addr_q : wr_addr;
    assign array_wr_data = WRITE_STAGE ? wr_data_q : wr_data;

    ihn_ram_1r1w #(
        .DEPTH      (DEPTH),
        .WIDTH      (WIDTH),
        .READ_STAGE (READ_STAGE),
        .DATA_STAGE (DATA_STAGE),
        .WRITE_STAGE(WRITE_STAGE)
    ) u_dut (
        .clk    (clk),
        .rst_n  (rst_n),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data)
    );

`ifdef IHN_ASAP7
    // TILING
    initial begin
      if (u_dut.USE_MACRO != (TILE_DEPTHS[g] != 0) ||
          (u_dut.USE_MACRO &&
           (u_dut.TILE_DEPTH != TILE_DEPTHS[g] || u_dut.TILE_WIDTH != TILE_WIDTHS[g]))) begin
        report($sformatf("%0dx%0d: mapped to %0dx%0d tiles, least area is %0dx%0d", DEPTH, WIDTH,
                         u_dut.USE_MACRO ? u_dut.TILE_DEPTH : 0,
                         u_dut.USE_MACRO ? u_dut.TILE_WIDTH : 0, TILE_DEPTHS[g], TILE_WIDTHS[g]));
      end
    end
`endif

    // MODEL
    // A read of the word written in the same cycle is unknown, so it is not checked.
    always @(posedge clk) begin
      if (array_rd_en) begin
        expected       <= model[array_rd_addr];
        expected_known <= written[array_rd_addr]
            && !(array_wr_en && array_wr_addr == array_rd_addr);
      end
      if (array_wr_en) begin
        model[array_wr_addr]   <= array_wr_data;
        written[array_wr_addr] <= 1'b1;
      end
    end

    // Behind the read data stage, the data of a read moves on one cycle later
    always @(posedge clk) begin
      array_rd_done <= array_rd_en;
      if (array_rd_done) begin
        expected_stage       <= expected;
        expected_stage_known <= expected_known;
      end
    end

    assign expected_out       = DATA_STAGE ? expected_stage : expected;
    assign expected_out_known = DATA_STAGE ? expected_stage_known : expected_known;

    // CHECK, THEN NEXT STIMULUS
    // Read data must hold through cycles without a read, even when its word is rewritten.
    always @(negedge clk) begin
      if (expected_out_known) begin
        checked_reads[g]++;
        if (rd_data !== expected_out) begin
          report($sformatf("%0dx%0d: read data %h, expected %h", DEPTH, WIDTH, rd_data,
                           expected_out));
        end
      end
      rd_en   <= running && ($urandom_range(99) < 50);
      rd_addr <= ADDR_W'($urandom_range(DEPTH - 1));
      wr_en   <= running && ($urandom_range(99) < 60);
      wr_addr <= ADDR_W'($urandom_range(DEPTH - 1));
      wr_data <= WIDTH'(random_data());
    end
  end

  initial begin
    repeat (CYCLES) @(negedge clk);
    running = 1'b0;
    repeat (3) @(negedge clk);

    for (int unsigned g = 0; g < NUM_CONFIGS; g++) begin
      if (checked_reads[g] < CYCLES / 4) begin
        report($sformatf("%0dx%0d: only %0d reads checked", DEPTHS[g], WIDTHS[g], checked_reads[g]
               ));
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
