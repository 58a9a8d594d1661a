// Outbound response queue of one port: flow responses and a reserved part for the arbiter.
module ihn_rsp_queue
  import ihn_pkg::*;
#(
    parameter int unsigned FLOW_DEPTH = 4,
    parameter int unsigned ARB_DEPTH  = 2
) (
    input logic clk,
    input logic rst_n,

    input  logic  flow_valid,
    input  crsp_t flow_rsp,
    output logic  flow_ready,

    input  logic  arb_valid,
    input  crsp_t arb_rsp,
    output logic  arb_ready,

    output logic  out_valid,
    output crsp_t out_rsp,
    input  logic  out_ready
);

  logic flow_head_valid;
  crsp_t flow_head;
  logic flow_pop;
  logic arb_head_valid;
  crsp_t arb_head;
  logic arb_pop;

  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(FLOW_DEPTH+1)-1:0] flow_count;  // fullness is taken from in_ready
  logic [$clog2(ARB_DEPTH+1)-1:0] arb_count;
  // verilator lint_on UNUSEDSIGNAL

  ihn_fifo #(
      .WIDTH($bits(crsp_t)),
      .DEPTH(FLOW_DEPTH)
  ) u_flow_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (flow_valid),
      .in_ready (flow_ready),
      .in_data  (flow_rsp),
      .out_valid(flow_head_valid),
      .out_ready(flow_pop),
      .out_data (flow_head),
      .count    (flow_count)
  );

  ihn_fifo #(
      .WIDTH($bits(crsp_t)),
      .DEPTH(ARB_DEPTH)
  ) u_arb_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (arb_valid),
      .in_ready (arb_ready),
      .in_data  (arb_rsp),
      .out_valid(arb_head_valid),
      .out_ready(arb_pop),
      .out_data (arb_head),
      .count    (arb_count)
  );

  // ALTERNATE WHEN BOTH WAIT
  logic arb_turn_q;
  logic take_arb;

  assign take_arb  = arb_head_valid && (!flow_head_valid || arb_turn_q);
  assign out_valid = flow_head_valid || arb_head_valid;
  assign out_rsp   = take_arb ? arb_head : flow_head;
  assign arb_pop   = out_ready && take_arb;
  assign flow_pop  = out_ready && flow_head_valid && !take_arb;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arb_turn_q <= 1'b0;
    end else if (out_valid && out_ready) begin
      arb_turn_q <= !take_arb;
    end
  end

endmodule
