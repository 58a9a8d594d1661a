// Behavioral model of the PDK's register-file macros for simulation.
module ihn_fakeregfile_model #(
    parameter  int unsigned DEPTH  = 128,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
    input  logic              rclk,
    input  logic              ren_in,
    input  logic [ADDR_W-1:0] raddr_in,
    output logic [ WIDTH-1:0] rdata_out,
    input  logic              wclk,
    input  logic              wen_in,
    input  logic [ADDR_W-1:0] waddr_in,
    input  logic [ WIDTH-1:0] wdata_in,
    input  logic [ WIDTH-1:0] wmask_in    // bit set: the bit is written
);

  logic [WIDTH-1:0] word_q[DEPTH];

  // WRITE
  // An unknown write enable, or an unknown address of a write, corrupts every word.
  always @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      for (int unsigned i = 0; i < DEPTH; i++) begin
        word_q[i] <= 'x;
      end
    end else if (wen_in) begin
      word_q[waddr_in] <= (word_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // READ
  // The data is unknown in a cycle without a read, and when the word read is being
  // written. The collision check assumes that both ports run on one clock.
  always @(posedge rclk) begin
    if (ren_in !== 1'b1) begin
      rdata_out <= 'x;
    end else if (wen_in !== 1'b0 && waddr_in == raddr_in) begin
      rdata_out <= 'x;
    end else begin
      rdata_out <= word_q[raddr_in];
    end
  end

endmodule
