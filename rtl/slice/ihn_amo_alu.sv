// Far-atomic ALU: one operation per cycle, result three cycles after the operands.
module ihn_amo_alu
  import ihn_pkg::*;
#(
    localparam int unsigned BEAT_OFFSET_W = LINE_OFFSET_W - 1
) (
    input logic clk,
    input logic rst_n,

    // Old beat and write data beat that hold the operand
    input logic                      dp_alu_valid_a0,
    input amo_e                      dp_alu_amo_a0,
    input logic                      dp_alu_wide_a0,    // 64-bit operand, else 32-bit
    // The low two bits are zero for a legal operand, and the checker asserts it
    // verilator lint_off UNUSEDSIGNAL
    input logic  [BEAT_OFFSET_W-1:0] dp_alu_offset_a0,  // operand byte in the beat
    // verilator lint_on UNUSEDSIGNAL
    input data_t                     dp_alu_old_a0,
    input data_t                     dp_alu_operand_a0,

    // New value in the operand's bytes
    output logic     alu_dp_valid_a3,
    output data_t    alu_dp_data_a3,
    output byte_en_t alu_dp_byte_en_a3
);

  localparam int unsigned WORD_W = 64;
  localparam int unsigned HALF_W = WORD_W / 2;
  localparam int unsigned WORDS = DATA_W / WORD_W;
  localparam int unsigned WORD_BYTES = WORD_W / 8;
  localparam int unsigned HALF_BYTES = HALF_W / 8;
  localparam int unsigned WORD_SEL_W = $clog2(WORDS);
  localparam int unsigned HALF_SEL_W = $clog2(DATA_W / HALF_W);

  typedef logic [WORD_W-1:0] word_t;
  typedef logic [HALF_W-1:0] half_t;
  typedef logic [WORD_SEL_W-1:0] word_sel_t;
  typedef logic [HALF_SEL_W-1:0] half_sel_t;

  // STAGE A0: OPERAND WORDS
  // A 32-bit operand is moved to the low half and extended, with sign for the
  // signed compares, so one 64-bit datapath serves both widths.
  word_sel_t word_sel;
  half_sel_t half_sel;
  word_t     old_word;
  word_t     operand_word;
  logic      extend_sign;
  half_t     old_half;
  half_t     operand_half;
  word_t     old_ext_a0;
  word_t     operand_ext_a0;

  assign word_sel = dp_alu_offset_a0[BEAT_OFFSET_W-1-:WORD_SEL_W];
  assign half_sel = dp_alu_offset_a0[BEAT_OFFSET_W-1-:HALF_SEL_W];
  assign old_word = dp_alu_old_a0[word_sel*WORD_W+:WORD_W];
  assign operand_word = dp_alu_operand_a0[word_sel*WORD_W+:WORD_W];
  assign extend_sign = (dp_alu_amo_a0 == AMO_MIN) || (dp_alu_amo_a0 == AMO_MAX);
  assign old_half = half_sel[0] ? old_word[WORD_W-1:HALF_W] : old_word[HALF_W-1:0];
  assign operand_half = half_sel[0] ? operand_word[WORD_W-1:HALF_W] : operand_word[HALF_W-1:0];

  always_comb begin
    if (dp_alu_wide_a0) begin
      old_ext_a0     = old_word;
      operand_ext_a0 = operand_word;
    end else begin
      old_ext_a0     = {{HALF_W{extend_sign && old_half[HALF_W-1]}}, old_half};
      operand_ext_a0 = {{HALF_W{extend_sign && operand_half[HALF_W-1]}}, operand_half};
    end
  end

  typedef struct packed {
    amo_e      amo;
    logic      wide;
    logic      extend_sign;
    half_sel_t half_sel;
    word_t     old_ext;
    word_t     operand_ext;
  } stage_a1_t;

  logic      valid_a1_q;
  stage_a1_t stage_a1_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_a1_q <= 1'b0;
    end else begin
      valid_a1_q <= dp_alu_valid_a0;
    end
  end

  always_ff @(posedge clk) begin
    if (dp_alu_valid_a0) begin
      stage_a1_q <= '{
          amo: dp_alu_amo_a0,
          wide: dp_alu_wide_a0,
          extend_sign: extend_sign,
          half_sel: half_sel,
          old_ext: old_ext_a0,
          operand_ext: operand_ext_a0
      };
    end
  end

  // STAGE A1: CHUNK ADDS AND COMPARES
  // Each 16-bit chunk is added for both carries in and compared on its own, so
  // the next stage only selects along four chunks.
  localparam int unsigned CHUNK_W = 16;
  localparam int unsigned CHUNKS = WORD_W / CHUNK_W;

  typedef logic [CHUNK_W-1:0] chunk_t;
  typedef logic [CHUNK_W:0] chunk_sum_t;

  word_t                         old_ext;
  word_t                         operand_ext;
  chunk_t                        old_high;
  chunk_t                        operand_high;
  chunk_sum_t [CHUNKS-1:0]       sum_carry0;
  chunk_sum_t [CHUNKS-1:0]       sum_carry1;
  logic       [CHUNKS-1:0]       chunk_less;
  logic       [CHUNKS-1:0]       chunk_equal;
  logic                          high_less;

  assign old_ext = stage_a1_q.old_ext;
  assign operand_ext = stage_a1_q.operand_ext;

  for (genvar chunk = 0; chunk < CHUNKS; chunk++) begin : g_chunk
    chunk_t old_chunk;
    chunk_t operand_chunk;

    assign old_chunk = old_ext[chunk*CHUNK_W+:CHUNK_W];
    assign operand_chunk = operand_ext[chunk*CHUNK_W+:CHUNK_W];
    assign sum_carry0[chunk] = {1'b0, old_chunk} + {1'b0, operand_chunk};
    assign sum_carry1[chunk] = {1'b0, old_chunk} + {1'b0, operand_chunk} + chunk_sum_t'(1);
    assign chunk_equal[chunk] = old_chunk == operand_chunk;
    if (chunk == CHUNKS - 1) begin : g_top
      assign chunk_less[chunk] = high_less;
    end else begin : g_lower
      assign chunk_less[chunk] = old_chunk < operand_chunk;
    end
  end

  // Only the top chunk carries the sign
  assign old_high = old_ext[WORD_W-1-:CHUNK_W];
  assign operand_high = operand_ext[WORD_W-1-:CHUNK_W];
  assign high_less = stage_a1_q.extend_sign ? ($signed(
      old_high
  ) < $signed(
      operand_high
  )) : (old_high < operand_high);

  typedef struct packed {
    amo_e                    amo;
    logic                    wide;
    half_sel_t               half_sel;
    word_t                   old_ext;
    word_t                   operand_ext;
    chunk_sum_t [CHUNKS-1:0] sum_carry0;
    chunk_sum_t [CHUNKS-1:0] sum_carry1;
    logic [CHUNKS-1:0]       chunk_less;
    logic [CHUNKS-1:0]       chunk_equal;
  } stage_a2_t;

  logic      valid_a2_q;
  stage_a2_t stage_a2_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_a2_q <= 1'b0;
    end else begin
      valid_a2_q <= valid_a1_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_a1_q) begin
      stage_a2_q <= '{
          amo: stage_a1_q.amo,
          wide: stage_a1_q.wide,
          half_sel: stage_a1_q.half_sel,
          old_ext: old_ext,
          operand_ext: operand_ext,
          sum_carry0: sum_carry0,
          sum_carry1: sum_carry1,
          chunk_less: chunk_less,
          chunk_equal: chunk_equal
      };
    end
  end

  // STAGE A2: CARRY SELECT, COMPARE AND RESULT
  word_t               sum;
  // The carry out of the word is dropped
  // verilator lint_off UNUSEDSIGNAL
  logic [CHUNKS:0]     carry;
  // verilator lint_on UNUSEDSIGNAL
  logic [CHUNKS:0]     less_below;  // old below operand in the chunks under this one
  logic                old_less;
  word_t               result;
  word_t               word_new;
  byte_en_t            byte_en;

  assign carry[0] = 1'b0;
  assign less_below[0] = 1'b0;

  for (genvar chunk = 0; chunk < CHUNKS; chunk++) begin : g_select
    chunk_sum_t chunk_sum;

    assign chunk_sum = carry[chunk] ? stage_a2_q.sum_carry1[chunk] : stage_a2_q.sum_carry0[chunk];
    assign sum[chunk*CHUNK_W+:CHUNK_W] = chunk_sum[CHUNK_W-1:0];
    assign carry[chunk+1] = chunk_sum[CHUNK_W];
    assign less_below[chunk+1] = stage_a2_q.chunk_less[chunk]
        || (stage_a2_q.chunk_equal[chunk] && less_below[chunk]);
  end

  assign old_less = less_below[CHUNKS];

  always_comb begin
    case (stage_a2_q.amo)
      AMO_SWAP: result = stage_a2_q.operand_ext;
      AMO_ADD: result = sum;
      AMO_AND: result = stage_a2_q.old_ext & stage_a2_q.operand_ext;
      AMO_OR: result = stage_a2_q.old_ext | stage_a2_q.operand_ext;
      AMO_XOR: result = stage_a2_q.old_ext ^ stage_a2_q.operand_ext;
      AMO_MIN, AMO_MINU: result = old_less ? stage_a2_q.old_ext : stage_a2_q.operand_ext;
      AMO_MAX, AMO_MAXU: result = old_less ? stage_a2_q.operand_ext : stage_a2_q.old_ext;
      default: result = stage_a2_q.operand_ext;
    endcase
  end

  // A 32-bit result fills both halves, and the byte enables pick its own half
  always_comb begin
    if (stage_a2_q.wide) begin
      word_new = result;
      byte_en  = byte_en_t'({WORD_BYTES{1'b1}}) << (stage_a2_q.half_sel[HALF_SEL_W-1:1] * WORD_BYTES);
    end else begin
      word_new = {result[HALF_W-1:0], result[HALF_W-1:0]};
      byte_en  = byte_en_t'({HALF_BYTES{1'b1}}) << (stage_a2_q.half_sel * HALF_BYTES);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alu_dp_valid_a3 <= 1'b0;
    end else begin
      alu_dp_valid_a3 <= valid_a2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_a2_q) begin
      alu_dp_data_a3    <= {WORDS{word_new}};
      alu_dp_byte_en_a3 <= byte_en;
    end
  end

endmodule
