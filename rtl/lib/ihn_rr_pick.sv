// Round-robin pick over a wide request vector, searched in groups of 16.
module ihn_rr_pick #(
    parameter int unsigned N = 64,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [    N-1:0] req,
    input  logic [    N-1:0] above,  // requesters after the last one picked
    output logic             found,
    output logic [IDX_W-1:0] idx,
    output logic [    N-1:0] onehot
);

  // Each search runs over groups of GROUP_W requesters and then over the
  // groups, so no carry chain spans the whole vector.
  localparam int unsigned GROUP_W = (N > 16) ? 16 : N;
  localparam int unsigned GROUPS = N / GROUP_W;
  localparam int unsigned GROUP_IDX_W = (GROUP_W > 1) ? $clog2(GROUP_W) : 1;
  localparam int unsigned GROUP_SEL_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;

  if (N % GROUP_W != 0) begin : g_size_check
    $error("ihn_rr_pick: N must be a multiple of %0d", GROUP_W);
  end

  // TWO SEARCHES
  // The first search looks above the last pick, the second over all
  // requesters, and the first wins when it finds one.
  logic [1:0][    N-1:0] search_vec;
  logic [1:0]            search_found;
  logic [1:0][IDX_W-1:0] search_idx;
  logic [1:0][    N-1:0] search_onehot;

  assign search_vec[0] = req & above;
  assign search_vec[1] = req;

  for (genvar search = 0; search < 2; search++) begin : g_search
    logic [     GROUPS-1:0]                  group_found;
    logic [     GROUPS-1:0][GROUP_IDX_W-1:0] group_idx;
    logic [     GROUPS-1:0][    GROUP_W-1:0] group_onehot;
    logic [GROUP_SEL_W-1:0]                  group_sel;
    logic [     GROUPS-1:0]                  group_sel_onehot;

    for (genvar group = 0; group < GROUPS; group++) begin : g_group
      ihn_first_set #(
          .N(GROUP_W)
      ) u_group_first (
          .vec   (search_vec[search][group*GROUP_W+:GROUP_W]),
          .found (group_found[group]),
          .idx   (group_idx[group]),
          .onehot(group_onehot[group])
      );

      assign search_onehot[search][group*GROUP_W+:GROUP_W] =
          group_sel_onehot[group] ? group_onehot[group] : '0;
    end

    ihn_first_set #(
        .N(GROUPS)
    ) u_group_pick (
        .vec   (group_found),
        .found (search_found[search]),
        .idx   (group_sel),
        .onehot(group_sel_onehot)
    );

    if (GROUPS > 1) begin : g_grouped
      assign search_idx[search] = IDX_W'({group_sel, group_idx[group_sel]});
    end else begin : g_single
      // verilator lint_off UNUSEDSIGNAL
      logic unused_group_sel;
      // verilator lint_on UNUSEDSIGNAL
      assign unused_group_sel   = ^group_sel;
      assign search_idx[search] = IDX_W'(group_idx[0]);
    end
  end

  // RESULT
  assign found  = search_found[1];
  assign idx    = search_found[0] ? search_idx[0] : search_idx[1];
  assign onehot = search_found[0] ? search_onehot[0] : search_onehot[1];

endmodule
