// Unit test of the far-atomic ALU against a C model of the atomic table.
module tb_amo_alu;
  import ihn_pkg::*;

  import "DPI-C" function longint amo_ref_value(
    input int     amo,
    input int     size,
    input longint old,
    input longint operand
  );

  localparam int unsigned LATENCY = 3;
  localparam int unsigned BEAT_BYTES = DATA_W / 8;
  localparam int unsigned NUM_AMOS = 9;
  localparam int unsigned RANDOM_OPS = 40000;
  localparam int unsigned MAX_REPORTS = 10;
  localparam int unsigned NUM_LIMITS = 10;

  // Values at the edges of both widths
  localparam longint unsigned LIMITS[NUM_LIMITS] = '{
      64'h0000_0000_0000_0000,
      64'h0000_0000_0000_0001,
      64'h0000_0000_7fff_ffff,
      64'h0000_0000_8000_0000,
      64'h0000_0000_ffff_ffff,
      64'h7fff_ffff_ffff_ffff,
      64'h8000_0000_0000_0000,
      64'hffff_ffff_ffff_ffff,
      64'hffff_ffff_8000_0000,
      64'h8000_0000_ffff_ffff
  };

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = ~clk;

  // DUT
  logic           in_valid;
  amo_e           in_amo;
  logic           in_wide;
  logic     [4:0] in_offset;
  data_t          in_old;
  data_t          in_operand;
  logic           out_valid;
  data_t          out_data;
  byte_en_t       out_byte_en;

  ihn_amo_alu u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .dp_alu_valid_a0  (in_valid),
      .dp_alu_amo_a0    (in_amo),
      .dp_alu_wide_a0   (in_wide),
      .dp_alu_offset_a0 (in_offset),
      .dp_alu_old_a0    (in_old),
      .dp_alu_operand_a0(in_operand),
      .alu_dp_valid_a3  (out_valid),
      .alu_dp_data_a3   (out_data),
      .alu_dp_byte_en_a3(out_byte_en)
  );

  // EXPECTED RESULTS
  // The model's value is placed little-endian at the operand's byte offset.
  typedef struct {
    byte_en_t byte_en;
    data_t    data;
    string    text;
  } expect_t;

  expect_t     expected     [       $];
  logic        valid_history[ LATENCY];
  int unsigned errors = 0;
  int unsigned checked = 0;
  int unsigned per_amo      [NUM_AMOS] [2];

  function automatic void report(string message);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $error("%s", message);
    end
  endfunction

  function automatic longint unsigned operand_at(data_t beat, int unsigned offset,
                                                 int unsigned bytes);
    longint unsigned value = 0;
    for (int unsigned i = 0; i < bytes; i++) begin
      value[8*i+:8] = beat[8*(offset+i)+:8];
    end
    return value;
  endfunction

  function automatic expect_t predict(int unsigned amo, int unsigned size, int unsigned offset,
                                      data_t old, data_t operand);
    expect_t         result;
    int unsigned     bytes = 1 << size;
    longint unsigned old_value = operand_at(old, offset, bytes);
    longint unsigned operand_value = operand_at(operand, offset, bytes);
    longint unsigned new_value = amo_ref_value(amo, size, old_value, operand_value);

    result.byte_en = '0;
    result.data = '0;
    for (int unsigned i = 0; i < bytes; i++) begin
      result.byte_en[offset+i] = 1'b1;
      result.data[8*(offset+i)+:8] = new_value[8*i+:8];
    end
    result.text = $sformatf(
        "amo %0d size %0d offset %0d old %h operand %h new %h",
        amo,
        size,
        offset,
        old_value,
        operand_value,
        new_value
    );
    return result;
  endfunction

  // STIMULUS
  function automatic data_t random_beat();
    data_t beat;
    for (int unsigned i = 0; i < DATA_W / 32; i++) begin
      beat[32*i+:32] = $urandom;
    end
    return beat;
  endfunction

  function automatic longint unsigned random_value(int unsigned size);
    longint unsigned value;
    int unsigned     pick = $urandom_range(9);
    if (pick < 3) begin
      value = LIMITS[$urandom_range(NUM_LIMITS-1)];
    end else if (pick < 4) begin
      value = LIMITS[$urandom_range(NUM_LIMITS-1)] + $urandom_range(2) - 1;
    end else begin
      value = {$urandom, $urandom};
    end
    if (size == 2 && $urandom_range(1) == 0) begin
      value[63:32] = $urandom;
    end
    return value;
  endfunction

  function automatic data_t place(data_t beat, int unsigned offset, int unsigned size,
                                  longint unsigned value);
    for (int unsigned i = 0; i < (1 << size); i++) begin
      beat[8*(offset+i)+:8] = value[8*i+:8];
    end
    return beat;
  endfunction

  // One operation in one cycle, with the expected result queued
  task automatic issue(int unsigned amo, int unsigned size, int unsigned offset,
                       longint unsigned old_value, longint unsigned operand_value);
    data_t old = place(random_beat(), offset, size, old_value);
    data_t operand = place(random_beat(), offset, size, operand_value);
    @(negedge clk);
    in_valid = 1'b1;
    in_amo = amo_e'(amo);
    in_wide = (size == 3);
    in_offset = 5'(offset);
    in_old = old;
    in_operand = operand;
    expected.push_back(predict(amo, size, offset, old, operand));
    per_amo[amo][size-2]++;
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) begin
      @(negedge clk);
      in_valid = 1'b0;
      in_old = random_beat();
      in_operand = random_beat();
    end
  endtask

  // CHECK
  // Results come exactly three cycles after their operands, in order.
  always @(posedge clk) begin
    if (rst_n) begin
      if (out_valid !== valid_history[LATENCY-1]) begin
        report($sformatf(
               "result valid %b, operands valid %0d cycles earlier %b",
               out_valid,
               LATENCY,
               valid_history[LATENCY-1]
               ));
      end
      if (out_valid === 1'b1) begin
        if (expected.size() == 0) begin
          report("result with no operation outstanding");
        end else begin
          automatic expect_t want = expected.pop_front();
          checked++;
          if (out_byte_en !== want.byte_en) begin
            report($sformatf(
                   "%s: byte enables %h, expected %h", want.text, out_byte_en, want.byte_en));
          end else begin
            for (int unsigned i = 0; i < BEAT_BYTES; i++) begin
              if (want.byte_en[i] && out_data[8*i+:8] !== want.data[8*i+:8]) begin
                report($sformatf(
                       "%s: byte %0d is %h, expected %h",
                       want.text,
                       i,
                       out_data[8*i+:8],
                       want.data[8*i+:8]
                       ));
                break;
              end
            end
          end
        end
      end
      for (int unsigned i = LATENCY - 1; i > 0; i--) begin
        valid_history[i] <= valid_history[i-1];
      end
      valid_history[0] <= in_valid;
    end
  end

  // SEQUENCE
  initial begin
    in_valid = 1'b0;
    in_amo = AMO_SWAP;
    in_wide = 1'b0;
    in_offset = '0;
    in_old = '0;
    in_operand = '0;
    for (int unsigned i = 0; i < LATENCY; i++) begin
      valid_history[i] = 1'b0;
    end
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    idle(2);

    // Every operation, width, legal offset and pair of edge values, back to back
    for (int unsigned amo = 0; amo < NUM_AMOS; amo++) begin
      for (int unsigned size = 2; size <= 3; size++) begin
        for (int unsigned offset = 0; offset < BEAT_BYTES; offset += (1 << size)) begin
          for (int unsigned a = 0; a < NUM_LIMITS; a++) begin
            for (int unsigned b = 0; b < NUM_LIMITS; b++) begin
              issue(amo, size, offset, LIMITS[a], LIMITS[b]);
            end
          end
        end
      end
    end

    // Random operations, mostly back to back
    for (int unsigned n = 0; n < RANDOM_OPS; n++) begin
      automatic int unsigned size = 2 + $urandom_range(1);
      automatic int unsigned offset = $urandom_range(BEAT_BYTES / (1 << size) - 1) << size;
      issue($urandom_range(NUM_AMOS - 1), size, offset, random_value(size), random_value(size));
      if ($urandom_range(15) == 0) begin
        idle($urandom_range(3) + 1);
      end
    end

    idle(LATENCY + 2);
    if (expected.size() != 0) begin
      report($sformatf("%0d operations without a result", expected.size()));
    end
    for (int unsigned amo = 0; amo < NUM_AMOS; amo++) begin
      for (int unsigned size = 0; size < 2; size++) begin
        if (per_amo[amo][size] == 0) begin
          report($sformatf("amo %0d size %0d never ran", amo, size + 2));
        end
      end
    end
    $display("%0d operations checked", checked);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
