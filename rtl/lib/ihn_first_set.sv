// Lowest set bit of a vector, as a one-hot vector and an index.
module ihn_first_set #(
    parameter int unsigned N = 8,
    localparam int unsigned IDX_W = (N > 1) ? $clog2(N) : 1
) (
    input  logic [    N-1:0] vec,
    output logic             found,
    output logic [IDX_W-1:0] idx,
    output logic [    N-1:0] onehot
);

  assign found  = |vec;
  assign onehot = vec & (~vec + N'(1));

  // ONE-HOT TO INDEX
  always_comb begin
    idx = '0;
    for (int unsigned i = 0; i < N; i++) begin
      if (onehot[i]) begin
        idx = idx | IDX_W'(i);
      end
    end
  end

endmodule
