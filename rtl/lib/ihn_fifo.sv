// First-word fall-through FIFO in flops.
module ihn_fifo #(
    parameter  int unsigned WIDTH   = 8,
    parameter  int unsigned DEPTH   = 2,
    localparam int unsigned COUNT_W = $clog2(DEPTH + 1),
    localparam int unsigned PTR_W   = (DEPTH > 1) ? $clog2(DEPTH) : 1
) (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               in_valid,
    output logic               in_ready,
    input  logic [  WIDTH-1:0] in_data,
    output logic               out_valid,
    input  logic               out_ready,
    output logic [  WIDTH-1:0] out_data,
    output logic [COUNT_W-1:0] count
);

  localparam logic [PTR_W-1:0] LAST_PTR = PTR_W'(DEPTH - 1);

  logic               push;
  logic               pop;
  logic [  PTR_W-1:0] wr_ptr_q;
  logic [  PTR_W-1:0] wr_ptr_d;
  logic [  PTR_W-1:0] rd_ptr_q;
  logic [  PTR_W-1:0] rd_ptr_d;
  logic [COUNT_W-1:0] count_q;
  logic [COUNT_W-1:0] count_d;
  logic               count_en;
  logic [  WIDTH-1:0] entry_q  [DEPTH];

  assign push      = in_valid && in_ready;
  assign pop       = out_valid && out_ready;
  assign in_ready  = (count_q != COUNT_W'(DEPTH));
  assign out_valid = (count_q != '0);
  assign count     = count_q;

  // POINTERS AND COUNT
  assign wr_ptr_d  = (wr_ptr_q == LAST_PTR) ? '0 : wr_ptr_q + PTR_W'(1);
  assign rd_ptr_d  = (rd_ptr_q == LAST_PTR) ? '0 : rd_ptr_q + PTR_W'(1);
  assign count_en  = push != pop;
  assign count_d   = push ? count_q + COUNT_W'(1) : count_q - COUNT_W'(1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr_q <= '0;
    end else if (push) begin
      wr_ptr_q <= wr_ptr_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_ptr_q <= '0;
    end else if (pop) begin
      rd_ptr_q <= rd_ptr_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (count_en) begin
      count_q <= count_d;
    end
  end

  // Read by an AND-OR mux, so a depth that is not a power of two reads no entry past the end
  always_comb begin
    out_data = '0;
    for (int unsigned i = 0; i < DEPTH; i++) begin
      out_data |= entry_q[i] & {WIDTH{rd_ptr_q == PTR_W'(i)}};
    end
  end

  // STORAGE
  for (genvar i = 0; i < DEPTH; i++) begin : g_entry
    logic entry_en;

    assign entry_en = push && (wr_ptr_q == PTR_W'(i));

    always_ff @(posedge clk) begin
      if (entry_en) begin
        entry_q[i] <= in_data;
      end
    end
  end

endmodule
