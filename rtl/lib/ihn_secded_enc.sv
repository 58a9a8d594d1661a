// Extended Hamming SECDED encoder.
module ihn_secded_enc #(
    parameter int unsigned DATA_W = 32,
    localparam int unsigned HAMMING_W = $clog2(DATA_W + $clog2(DATA_W + 1) + 1),
    localparam int unsigned CHECK_W = HAMMING_W + 1,
    localparam int unsigned CODE_W = DATA_W + CHECK_W
) (
    input  logic [DATA_W-1:0] data,
    output logic [CODE_W-1:0] code   // {overall parity, Hamming bits, data}
);

  typedef logic [HAMMING_W-1:0] position_t;

  // Position of data bit i in the Hamming word, skipping the powers of two
  function automatic position_t data_position(int unsigned index);
    int unsigned seen = 0;
    for (int unsigned position = 3; position < (1 << HAMMING_W); position++) begin
      if ((position & (position - 1)) != 0) begin
        if (seen == index) begin
          return position_t'(position);
        end
        seen++;
      end
    end
    return '0;
  endfunction

  function automatic logic [DATA_W-1:0] check_mask(int unsigned check_index);
    logic [DATA_W-1:0] mask;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      mask[i] = 1'(data_position(i) >> check_index);
    end
    return mask;
  endfunction

  // Data bits whose position has an even number of ones reach the overall
  // parity an odd number of times, counting the Hamming bits they feed
  function automatic logic [DATA_W-1:0] parity_mask();
    logic [DATA_W-1:0] mask;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      mask[i] = !(^data_position(i));
    end
    return mask;
  endfunction

  localparam logic [DATA_W-1:0] PARITY_MASK = parity_mask();

  logic [HAMMING_W-1:0] hamming;

  for (genvar j = 0; j < HAMMING_W; j++) begin : g_check
    localparam logic [DATA_W-1:0] MASK = check_mask(j);
    assign hamming[j] = ^(data & MASK);
  end

  // The overall parity is taken from the data directly, so it is no deeper than
  // a Hamming bit.
  assign code = {^(data & PARITY_MASK), hamming, data};

endmodule
