// Assertions bound into the far-atomic ALU.
module ihn_amo_alu_chk
  import ihn_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           dp_alu_valid_a0,
    input amo_e           dp_alu_amo_a0,
    input logic           dp_alu_wide_a0,
    input logic     [4:0] dp_alu_offset_a0,
    input logic           alu_dp_valid_a3,
    input byte_en_t       alu_dp_byte_en_a3
);

  // RESET AGE
  logic [2:0] reset_age;

  ihn_reset_age u_reset_age (
      .clk  (clk),
      .rst_n(rst_n),
      .age  (reset_age)
  );

  // OPERANDS
  // The port adapter refuses other sizes, misaligned addresses and unknown codes
  a_amo_known :
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_alu_valid_a0 |-> dp_alu_amo_a0 inside {[AMO_SWAP : AMO_MAXU]});
  a_offset_aligned :
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_alu_valid_a0 |-> (dp_alu_wide_a0 ? dp_alu_offset_a0[2:0] == '0
                                          : dp_alu_offset_a0[1:0] == '0));
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(dp_alu_valid_a0));
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) dp_alu_valid_a0 |-> !$isunknown(
      {dp_alu_amo_a0, dp_alu_wide_a0, dp_alu_offset_a0}
  ));

  // RESULTS
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) dp_alu_valid_a0 |-> ##3 alu_dp_valid_a3);
  // A reset drops the operations in flight, so no result comes while three
  // cycles back is before the latest reset
  a_no_stray_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      alu_dp_valid_a3 |-> reset_age >= 3 && $past(dp_alu_valid_a0, 3));
  a_byte_en_shape :
  assert property (@(posedge clk) disable iff (!rst_n) alu_dp_valid_a3 |-> $countones(
      alu_dp_byte_en_a3
  ) inside {4, 8});

  // COVERAGE
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) dp_alu_valid_a0 [* 4]);
  for (genvar amo = 0; amo <= int'(AMO_MAXU); amo++) begin : g_amo
    c_narrow :
    cover property (@(posedge clk) disable iff (!rst_n)
        dp_alu_valid_a0 && dp_alu_amo_a0 == amo_e'(amo) && !dp_alu_wide_a0);
    c_wide :
    cover property (@(posedge clk) disable iff (!rst_n)
        dp_alu_valid_a0 && dp_alu_amo_a0 == amo_e'(amo) && dp_alu_wide_a0);
  end

endmodule

bind ihn_amo_alu ihn_amo_alu_chk u_chk (.*);
