// Unit test of the SECDED encoder and decoder at 16 and 32 data bits.
module tb_ihn_secded;

  localparam int unsigned NUM_WIDTHS = 2;
  localparam int unsigned DATA_WIDTHS[NUM_WIDTHS] = '{16, 32};
  localparam int unsigned CHECK_WIDTHS[NUM_WIDTHS] = '{6, 7};
  localparam int unsigned MAX_DATA_W = 32;
  localparam int unsigned MAX_CODE_W = 39;
  localparam int unsigned RANDOM_WORDS = 4000;
  localparam int unsigned FLIP_WORDS = 300;
  localparam int unsigned TRIPLE_FLIPS = 20000;
  localparam int unsigned MAX_REPORTS = 10;

  typedef logic [MAX_DATA_W-1:0] data_t;
  typedef logic [MAX_CODE_W-1:0] code_t;

  int unsigned errors = 0;
  logic [NUM_WIDTHS-1:0] done = '0;

  // REFERENCE ENCODER
  // Textbook layout: the data fills the Hamming positions that are not powers of two.
  function automatic code_t reference_code(data_t data, int unsigned data_w, int unsigned check_w);
    int unsigned hamming_w = check_w - 1;
    logic [63:0] word = '0;
    logic [7:0] hamming = '0;
    int unsigned next = 0;
    code_t code = '0;
    for (int unsigned position = 1; position < 64 && next < data_w; position++) begin
      if ((position & (position - 1)) != 0) begin
        word[position] = data[next];
        next++;
      end
    end
    for (int unsigned j = 0; j < hamming_w; j++) begin
      for (int unsigned position = 1; position < 64; position++) begin
        if (((position >> j) & 1) != 0) begin
          hamming[j] ^= word[position];
        end
      end
    end
    for (int unsigned i = 0; i < data_w; i++) begin
      code[i] = data[i];
    end
    for (int unsigned j = 0; j < hamming_w; j++) begin
      code[data_w+j] = hamming[j];
    end
    code[data_w+hamming_w] = ^{hamming, data};
    return code;
  endfunction

  // Hamming position of code bit k, with 0 for the overall parity bit
  function automatic int unsigned code_position(int unsigned k, int unsigned data_w,
                                                int unsigned check_w);
    int unsigned seen = 0;
    if (k >= data_w) begin
      return (k == data_w + check_w - 1) ? 0 : (1 << (k - data_w));
    end
    for (int unsigned position = 3; position < 64; position++) begin
      if ((position & (position - 1)) != 0) begin
        if (seen == k) begin
          return position;
        end
        seen++;
      end
    end
    return 0;
  endfunction

  function automatic void report(string message);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $error("%s", message);
    end
  endfunction

  for (genvar g = 0; g < NUM_WIDTHS; g++) begin : g_width
    localparam int unsigned DATA_W = DATA_WIDTHS[g];
    localparam int unsigned CHECK_W = CHECK_WIDTHS[g];
    localparam int unsigned CODE_W = DATA_W + CHECK_W;

    logic [DATA_W-1:0] data;
    logic [CODE_W-1:0] code;
    logic [CODE_W-1:0] flip;
    logic [DATA_W-1:0] decoded;
    logic              single_err;
    logic              double_err;

    ihn_secded_enc #(
        .DATA_W(DATA_W)
    ) u_enc (
        .data(data),
        .code(code)
    );

    ihn_secded_dec #(
        .DATA_W(DATA_W)
    ) u_dec (
        .code      (code ^ flip),
        .data      (decoded),
        .single_err(single_err),
        .double_err(double_err)
    );

    // Encode one word, compare with the reference and decode it with the given flips
    task automatic check_word(logic [DATA_W-1:0] value, logic [CODE_W-1:0] flips,
                              int unsigned num_flips);
      code_t expected;
      data = value;
      flip = flips;
      #1;
      expected = reference_code(data_t'(value), DATA_W, CHECK_W);
      if (code !== expected[CODE_W-1:0]) begin
        report($sformatf(
               "%0d bits: data %h encodes to %h, reference %h",
               DATA_W,
               value,
               code,
               expected[CODE_W-1:0]
               ));
      end
      if (num_flips == 0 && (decoded !== value || single_err !== 1'b0 || double_err !== 1'b0)) begin
        report($sformatf(
               "%0d bits: clean word %h decodes to %h single %b double %b",
               DATA_W,
               value,
               decoded,
               single_err,
               double_err
               ));
      end
      if (num_flips == 1 && (decoded !== value || single_err !== 1'b1 || double_err !== 1'b0)) begin
        report($sformatf(
               "%0d bits: word %h with flips %h decodes to %h single %b double %b",
               DATA_W,
               value,
               flips,
               decoded,
               single_err,
               double_err
               ));
      end
      if (num_flips == 3 && !(single_err ^ double_err)) begin
        report($sformatf(
               "%0d bits: word %h with flips %h gives single %b double %b",
               DATA_W,
               value,
               flips,
               single_err,
               double_err
               ));
      end
      if (num_flips == 2 && (single_err !== 1'b0 || double_err !== 1'b1)) begin
        report($sformatf(
               "%0d bits: word %h with flips %h gives single %b double %b",
               DATA_W,
               value,
               flips,
               single_err,
               double_err
               ));
      end
    endtask

    function automatic logic [DATA_W-1:0] random_word();
      logic [DATA_W-1:0] value = '0;
      for (int unsigned i = 0; i < DATA_W; i += 32) begin
        value = (value << 32) | DATA_W'($urandom());
      end
      return value;
    endfunction

    initial begin
      logic [DATA_W-1:0] value;

      if (u_enc.CHECK_W != CHECK_W || u_dec.CHECK_W != CHECK_W) begin
        report($sformatf("%0d bits: %0d check bits, %0d expected", DATA_W, u_enc.CHECK_W, CHECK_W));
      end

      // CLEAN WORDS
      if (DATA_W <= 16) begin
        for (int unsigned i = 0; i < (1 << DATA_W); i++) begin
          check_word(DATA_W'(i), '0, 0);
        end
      end else begin
        check_word('0, '0, 0);
        check_word('1, '0, 0);
        for (int unsigned i = 0; i < DATA_W; i++) begin
          check_word(DATA_W'(1) << i, '0, 0);
        end
        for (int unsigned i = 0; i < RANDOM_WORDS; i++) begin
          check_word(random_word(), '0, 0);
        end
      end

      // EVERY SINGLE AND DOUBLE FLIP
      for (int unsigned w = 0; w < FLIP_WORDS; w++) begin
        value = (w == 0) ? '0 : (w == 1) ? '1 : random_word();
        for (int unsigned a = 0; a < CODE_W; a++) begin
          check_word(value, CODE_W'(1) << a, 1);
          for (int unsigned b = a + 1; b < CODE_W; b++) begin
            check_word(value, (CODE_W'(1) << a) | (CODE_W'(1) << b), 2);
          end
        end
      end

      // TRIPLE FLIPS
      // Three flips look like one flip at the XOR of their positions. A position past the
      // code word must be reported as uncorrectable.
      for (int unsigned t = 0; t < TRIPLE_FLIPS; t++) begin
        int unsigned a;
        int unsigned b;
        int unsigned c;
        int unsigned syndrome;
        a = $urandom_range(CODE_W - 1);
        do b = $urandom_range(CODE_W - 1); while (b == a);
        do c = $urandom_range(CODE_W - 1); while (c == a || c == b);
        value = random_word();
        check_word(value, (CODE_W'(1) << a) | (CODE_W'(1) << b) | (CODE_W'(1) << c), 3);
        syndrome = code_position(a, DATA_W, CHECK_W) ^ code_position(b, DATA_W, CHECK_W) ^
            code_position(c, DATA_W, CHECK_W);
        if (syndrome >= CODE_W && double_err !== 1'b1) begin
          report($sformatf(
                 "%0d bits: flips %0d %0d %0d point past the word, not reported", DATA_W, a, b, c));
        end
      end

      done[g] = 1'b1;
    end
  end

  initial begin
    wait (&done);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
