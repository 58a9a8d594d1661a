// Round-robin arbiter with a combinational grant.
module ihn_rr_arb #(
    parameter int unsigned N = 4,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [    N-1:0] req,
    input  logic             advance,
    output logic [    N-1:0] grant,
    output logic [IDX_W-1:0] grant_idx,
    output logic             grant_valid
);

  if (N == 1) begin : g_single

    assign grant       = req;
    assign grant_idx   = '0;
    assign grant_valid = req[0];

  end else begin : g_multi

    logic [    N-1:0] above_mask_q;  // requesters after the last grant
    logic [    N-1:0] above_mask_d;
    logic             above_mask_en;
    logic [    N-1:0] masked_req;
    logic             masked_found;
    logic [IDX_W-1:0] masked_idx;
    logic [    N-1:0] masked_onehot;
    logic             any_found;
    logic [IDX_W-1:0] any_idx;
    logic [    N-1:0] any_onehot;

    // TWO PRIORITY SEARCHES
    assign masked_req = req & above_mask_q;

    ihn_first_set #(
        .N(N)
    ) u_masked_first (
        .vec   (masked_req),
        .found (masked_found),
        .idx   (masked_idx),
        .onehot(masked_onehot)
    );

    ihn_first_set #(
        .N(N)
    ) u_any_first (
        .vec   (req),
        .found (any_found),
        .idx   (any_idx),
        .onehot(any_onehot)
    );

    assign grant         = masked_found ? masked_onehot : any_onehot;
    assign grant_idx     = masked_found ? masked_idx : any_idx;
    assign grant_valid   = any_found;

    // POINTER
    assign above_mask_en = advance && grant_valid;
    assign above_mask_d  = ~(grant | (grant - N'(1)));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        above_mask_q <= '1;
      end else if (above_mask_en) begin
        above_mask_q <= above_mask_d;
      end
    end

  end

endmodule
