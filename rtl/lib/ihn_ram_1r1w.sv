// RAM with one read and one write port, in flops or in the PDK's register-file macros.
module ihn_ram_1r1w #(
    parameter  int unsigned DEPTH       = 64,
    parameter  int unsigned WIDTH       = 32,
    parameter  bit          READ_STAGE  = 1'b0,          // read data two cycles after the read
    parameter  bit          DATA_STAGE  = 1'b0,          // read data registered, one cycle later
    parameter  bit          WRITE_STAGE = 1'b0,          // word written one cycle after wr_en
    localparam int unsigned ADDR_W      = $clog2(DEPTH)
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              rd_en,
    input  logic [ADDR_W-1:0] rd_addr,
    output logic [ WIDTH-1:0] rd_data,
    input  logic              wr_en,
    input  logic [ADDR_W-1:0] wr_addr,
    input  logic [ WIDTH-1:0] wr_data
);

`ifdef IHN_ASAP7
  localparam int unsigned FLOP_MAX_BITS = 4096;
  localparam bit USE_MACRO = (DEPTH * WIDTH > FLOP_MAX_BITS);

  // MACRO CHOICE
  // The tiling of least area wins. Outlines are the LEF sizes in units of 0.001 um^2.
  typedef enum int unsigned {
    MACRO_128X64,
    MACRO_64X64,
    MACRO_32X46
  } macro_e;

  function automatic int unsigned tiling_area(int unsigned tile_depth, int unsigned tile_width,
                                              int unsigned tile_area);
    return ((DEPTH + tile_depth - 1) / tile_depth) * ((WIDTH + tile_width - 1) / tile_width) *
        tile_area;
  endfunction

  localparam int unsigned AREA_128X64 = tiling_area(128, 64, 280896);
  localparam int unsigned AREA_64X64 = tiling_area(64, 64, 234080);
  localparam int unsigned AREA_32X46 = tiling_area(32, 46, 102144);
  localparam macro_e KIND =
      (AREA_32X46 < AREA_128X64 && AREA_32X46 < AREA_64X64) ? MACRO_32X46 :
      (AREA_64X64 < AREA_128X64) ? MACRO_64X64 : MACRO_128X64;
  localparam int unsigned TILE_DEPTH =
      (KIND == MACRO_128X64) ? 128 : (KIND == MACRO_64X64) ? 64 : 32;
  localparam int unsigned TILE_WIDTH = (KIND == MACRO_32X46) ? 46 : 64;
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  // Only the input registers are reset
  logic unused_rst_n;

  assign unused_rst_n = rst_n;

  if (DEPTH < 2) begin : g_depth_check
    $error("ihn_ram_1r1w needs DEPTH of 2 or more");
  end

  if (!USE_MACRO) begin : g_flop

    logic [ WIDTH-1:0] word_q       [DEPTH];
    logic [ WIDTH-1:0] rd_data_q;
    logic              core_rd_en;
    logic [ADDR_W-1:0] core_rd_addr;
    logic              core_wr_en;
    logic [ADDR_W-1:0] core_wr_addr;
    logic [ WIDTH-1:0] core_wr_data;

    // INPUT STAGES
    if (READ_STAGE) begin : g_read_stage
      logic              rd_en_q;
      logic [ADDR_W-1:0] rd_addr_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_en_q <= 1'b0;
        end else begin
          rd_en_q <= rd_en;
        end
      end

      always_ff @(posedge clk) begin
        if (rd_en) begin
          rd_addr_q <= rd_addr;
        end
      end

      assign core_rd_en   = rd_en_q;
      assign core_rd_addr = rd_addr_q;
    end else begin : g_read_direct
      assign core_rd_en   = rd_en;
      assign core_rd_addr = rd_addr;
    end

    if (WRITE_STAGE) begin : g_write_stage
      logic              wr_en_q;
      logic [ADDR_W-1:0] wr_addr_q;
      logic [ WIDTH-1:0] wr_data_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          wr_en_q <= 1'b0;
        end else begin
          wr_en_q <= wr_en;
        end
      end

      always_ff @(posedge clk) begin
        if (wr_en) begin
          wr_addr_q <= wr_addr;
          wr_data_q <= wr_data;
        end
      end

      assign core_wr_en   = wr_en_q;
      assign core_wr_addr = wr_addr_q;
      assign core_wr_data = wr_data_q;
    end else begin : g_write_direct
      assign core_wr_en   = wr_en;
      assign core_wr_addr = wr_addr;
      assign core_wr_data = wr_data;
    end

    // ARRAY
    always_ff @(posedge clk) begin
      if (core_wr_en) begin
        word_q[core_wr_addr] <= core_wr_data;
      end
    end

    always_ff @(posedge clk) begin
      if (core_rd_en) begin
        // Depths that are not a power of two read zero past the last word, so the
        // netlist and the simulation agree on an address the checker refuses.
        rd_data_q <= (int'(core_rd_addr) < DEPTH) ? word_q[core_rd_addr] : '0;
`ifndef SYNTHESIS
        // A read of the word being written returns unknown data, as the macros do
        if (core_wr_en && (core_wr_addr == core_rd_addr)) begin
          rd_data_q <= 'x;
        end
`endif
      end
    end

    // READ DATA STAGE
    if (DATA_STAGE) begin : g_data_stage
      logic             rd_done_q;
      logic [WIDTH-1:0] rd_data_stage_q;

      always_ff @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          rd_done_q <= 1'b0;
        end else begin
          rd_done_q <= core_rd_en;
        end
      end

      always_ff @(posedge clk) begin
        if (rd_done_q) begin
          rd_data_stage_q <= rd_data_q;
        end
      end

      assign rd_data = rd_data_stage_q;
    end else begin : g_data_direct
      assign rd_data = rd_data_q;
    end

  end

`ifdef IHN_ASAP7
  if (USE_MACRO) begin : g_macro

    localparam int unsigned TILE_ADDR_W = $clog2(TILE_DEPTH);
    localparam int unsigned ROWS = (DEPTH + TILE_DEPTH - 1) / TILE_DEPTH;
    localparam int unsigned COLUMNS = (WIDTH + TILE_WIDTH - 1) / TILE_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;
    localparam int unsigned PAD_W = COLUMNS * TILE_WIDTH;

    logic [TILE_ADDR_W-1:0] rd_tile_addr;
    logic [TILE_ADDR_W-1:0] wr_tile_addr;
    logic [      ROW_W-1:0] rd_row;
    logic [      ROW_W-1:0] wr_row;
    logic [      PAD_W-1:0] row_rd_data  [ROWS];
    logic [      PAD_W-1:0] rd_word;
    logic                   rd_valid_q;
    logic [      WIDTH-1:0] hold_q;

    // ADDRESS SPLIT
    if (ROWS > 1) begin : g_rows
      assign rd_tile_addr = rd_addr[TILE_ADDR_W-1:0];
      assign wr_tile_addr = wr_addr[TILE_ADDR_W-1:0];
      assign rd_row       = rd_addr[ADDR_W-1:TILE_ADDR_W];
      assign wr_row       = wr_addr[ADDR_W-1:TILE_ADDR_W];
    end else begin : g_one_row
      assign rd_tile_addr = TILE_ADDR_W'(rd_addr);
      assign wr_tile_addr = TILE_ADDR_W'(wr_addr);
      assign rd_row       = '0;
      assign wr_row       = '0;
    end

    // TILES
    // A staged row has its own input registers, which load only when the row is
    // accessed, so every macro pin is driven by a flop of its row.
    logic [ROWS-1:0] rd_row_read;

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic                   rd_row_en;
      logic                   wr_row_en;
      logic                   tile_rd_en;
      logic [TILE_ADDR_W-1:0] tile_rd_addr;
      logic                   tile_wr_en;
      logic [TILE_ADDR_W-1:0] tile_wr_addr;
      logic [      WIDTH-1:0] tile_wr_data;
      logic [      PAD_W-1:0] tile_wr_data_pad;

      assign rd_row_en = rd_en && (rd_row == ROW_W'(r));
      assign wr_row_en = wr_en && (wr_row == ROW_W'(r));

      if (READ_STAGE) begin : g_read_stage
        logic                   rd_en_q;
        logic [TILE_ADDR_W-1:0] rd_addr_q;

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            rd_en_q <= 1'b0;
          end else begin
            rd_en_q <= rd_row_en;
          end
        end

        always_ff @(posedge clk) begin
          if (rd_row_en) begin
            rd_addr_q <= rd_tile_addr;
          end
        end

        assign tile_rd_en   = rd_en_q;
        assign tile_rd_addr = rd_addr_q;
      end else begin : g_read_direct
        assign tile_rd_en   = rd_row_en;
        assign tile_rd_addr = rd_tile_addr;
      end

      if (WRITE_STAGE) begin : g_write_stage
        logic                   wr_en_q;
        logic [TILE_ADDR_W-1:0] wr_addr_q;
        logic [      WIDTH-1:0] wr_data_q;

        always_ff @(posedge clk or negedge rst_n) begin
          if (!rst_n) begin
            wr_en_q <= 1'b0;
          end else begin
            wr_en_q <= wr_row_en;
          end
        end

        always_ff @(posedge clk) begin
          if (wr_row_en) begin
            wr_addr_q <= wr_tile_addr;
            wr_data_q <= wr_data;
          end
        end

        assign tile_wr_en   = wr_en_q;
        assign tile_wr_addr = wr_addr_q;
        assign tile_wr_data = wr_data_q;
      end else begin : g_write_direct
        assign tile_wr_en   = wr_row_en;
        assign tile_wr_addr = wr_tile_addr;
        assign tile_wr_data = wr_data;
      end

      assign rd_row_read[r]   = tile_rd_en;
      assign tile_wr_data_pad = PAD_W'(tile_wr_data);

      for (genvar c = 0; c < COLUMNS; c++) begin : g_column
        if (KIND == MACRO_128X64) begin : g_128x64
          fakeregfile_128x64 u_macro (
              .rclk     (clk),
              .ren_in   (tile_rd_en),
              .raddr_in (tile_rd_addr),
              .rdata_out(row_rd_data[r][c*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk),
              .wen_in   (tile_wr_en),
              .waddr_in (tile_wr_addr),
              .wdata_in (tile_wr_data_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ('1)
          );
        end else if (KIND == MACRO_64X64) begin : g_64x64
          fakeregfile_64x64 u_macro (
              .rclk     (clk),
              .ren_in   (tile_rd_en),
              .raddr_in (tile_rd_addr),
              .rdata_out(row_rd_data[r][c*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk),
              .wen_in   (tile_wr_en),
              .waddr_in (tile_wr_addr),
              .wdata_in (tile_wr_data_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ('1)
          );
        end else begin : g_32x46
          fakeregfile_32x46 u_macro (
              .rclk     (clk),
              .ren_in   (tile_rd_en),
              .raddr_in (tile_rd_addr),
              .rdata_out(row_rd_data[r][c*TILE_WIDTH+:TILE_WIDTH]),
              .wclk     (clk),
              .wen_in   (tile_wr_en),
              .waddr_in (tile_wr_addr),
              .wdata_in (tile_wr_data_pad[c*TILE_WIDTH+:TILE_WIDTH]),
              .wmask_in ('1)
          );
        end
      end
    end

    // ROW SELECT
    if (ROWS > 1) begin : g_row_select
      logic [ROWS-1:0] rd_row_q;  // row that the macros read at the last edge

      always_ff @(posedge clk) begin
        rd_row_q <= rd_row_read;
      end

      always_comb begin
        rd_word = '0;
        for (int unsigned r = 0; r < ROWS; r++) begin
          rd_word |= row_rd_data[r] & {PAD_W{rd_row_q[r]}};
        end
      end
    end else begin : g_row_single
      assign rd_word = row_rd_data[0];
    end

    // READ HOLD
    // The macros drop their read data in a cycle without a read, so it is held here.
    // rd_valid_q, rd_row_q and hold_q are not reset because they only qualify data
    // that is undefined until the first read. With DATA_STAGE the hold register is
    // the read data register, loaded after the row select.
    always_ff @(posedge clk) begin
      rd_valid_q <= |rd_row_read;
    end

    always_ff @(posedge clk) begin
      if (rd_valid_q) begin
        hold_q <= rd_word[WIDTH-1:0];
      end
    end

    if (DATA_STAGE) begin : g_data_stage
      assign rd_data = hold_q;
    end else begin : g_data_direct
      assign rd_data = rd_valid_q ? rd_word[WIDTH-1:0] : hold_q;
    end

  end
`endif

endmodule
