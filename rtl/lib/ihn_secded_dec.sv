// Extended Hamming SECDED decoder and corrector.
module ihn_secded_dec #(
    parameter int unsigned DATA_W = 32,
    localparam int unsigned HAMMING_W = $clog2(DATA_W + $clog2(DATA_W + 1) + 1),
    localparam int unsigned CHECK_W = HAMMING_W + 1,
    localparam int unsigned CODE_W = DATA_W + CHECK_W
) (
    input  logic [CODE_W-1:0] code,        // {overall parity, Hamming bits, data}
    output logic [DATA_W-1:0] data,
    output logic              single_err,  // one bit flipped and corrected
    output logic              double_err   // uncorrectable
);

  typedef logic [HAMMING_W-1:0] position_t;

  localparam position_t LAST_POSITION = position_t'(DATA_W + HAMMING_W);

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

  logic      [DATA_W-1:0] data_in;
  logic      [CODE_W-1:0] recoded;
  position_t              syndrome;
  logic                   parity_err;
  logic                   position_valid;
  logic      [DATA_W-1:0] flip;

  assign data_in = code[DATA_W-1:0];

  // SYNDROME
  ihn_secded_enc #(
      .DATA_W(DATA_W)
  ) u_recode (
      .data(data_in),
      .code(recoded)
  );

  assign syndrome = recoded[DATA_W+:HAMMING_W] ^ code[DATA_W+:HAMMING_W];
  assign parity_err = ^code;

  // A syndrome past the last used position with odd parity means three or more flips
  assign position_valid = (syndrome <= LAST_POSITION);
  assign single_err = parity_err && position_valid;
  assign double_err = parity_err ? !position_valid : (syndrome != '0);

  // CORRECTION
  for (genvar i = 0; i < DATA_W; i++) begin : g_flip
    localparam position_t POSITION = data_position(i);
    assign flip[i] = parity_err && (syndrome == POSITION);
  end

  assign data = data_in ^ flip;

endmodule
