// Round-robin merge of several valid/ready streams, with or without an output register.
module ihn_xbar_merge #(
    parameter int unsigned N = 4,
    parameter int unsigned WIDTH = 8,
    parameter bit OUT_REG = 1'b1,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input logic clk,
    input logic rst_n,

    input  logic [N-1:0]            in_valid,
    input  logic [N-1:0][WIDTH-1:0] in_data,
    input  logic [N-1:0]            in_more,   // another message of the same group follows
    output logic [N-1:0]            in_ready,

    output logic             out_valid,
    output logic [WIDTH-1:0] out_data,
    input  logic             out_ready
);

  logic [    N-1:0] grant;
  logic [IDX_W-1:0] unused_grant_idx;
  logic             grant_valid;
  logic             load;
  logic [WIDTH-1:0] load_data;

  // ARBITRATION
  // The register takes a new message when it is empty or drained this cycle. A
  // source that starts a group keeps the output until its last message, and the
  // turn moves past it when the group starts. A late second beat therefore
  // leaves the output idle rather than let another source's beat in between.
  // Without the register a message is taken when the output is ready, and a
  // message offered but not taken stays on the output until it is.
  logic [    N-1:0] lock_q;  // source of the open group, zero when none
  logic [    N-1:0] lock_d;
  logic             lock_en;
  logic             locked;
  logic [    N-1:0] hold;  // source offered and not taken last cycle
  logic [    N-1:0] arb_req;
  logic [    N-1:0] pick;
  logic             pick_valid;
  logic             advance;

  assign locked = (lock_q != '0);
  assign arb_req = ((hold & in_valid) != '0) ? (hold & in_valid) : in_valid;
  assign advance = load && !locked;

  ihn_rr_arb #(
      .N(N)
  ) u_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (arb_req),
      .advance    (advance),
      .grant      (grant),
      .grant_idx  (unused_grant_idx),
      .grant_valid(grant_valid)
  );

  assign pick = locked ? (lock_q & in_valid) : grant;
  assign pick_valid = locked ? ((lock_q & in_valid) != '0) : grant_valid;
  assign in_ready = load ? pick : '0;

  // GROUP LOCK
  assign lock_en = load && pick_valid;
  assign lock_d = ((pick & in_more) != '0) ? pick : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock_q <= '0;
    end else if (lock_en) begin
      lock_q <= lock_d;
    end
  end

  always_comb begin
    load_data = '0;
    for (int unsigned i = 0; i < N; i++) begin
      load_data = load_data | (pick[i] ? in_data[i] : '0);
    end
  end

  // OUTPUT REGISTER
  if (OUT_REG) begin : g_out_reg
    logic             out_valid_q;
    logic             out_valid_en;
    logic [WIDTH-1:0] out_data_q;

    assign load = !out_valid_q || out_ready;
    assign hold = '0;
    assign out_valid_en = load;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        out_valid_q <= 1'b0;
      end else if (out_valid_en) begin
        out_valid_q <= pick_valid;
      end
    end

    always_ff @(posedge clk) begin
      if (load && pick_valid) begin
        out_data_q <= load_data;
      end
    end

    assign out_valid = out_valid_q;
    assign out_data  = out_data_q;
  end else begin : g_out_direct
    logic [N-1:0] hold_q;

    assign load = out_ready;
    assign hold = hold_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_q <= '0;
      end else begin
        hold_q <= (pick_valid && !out_ready) ? pick : '0;
      end
    end

    assign out_valid = pick_valid;
    assign out_data  = load_data;
  end

endmodule
