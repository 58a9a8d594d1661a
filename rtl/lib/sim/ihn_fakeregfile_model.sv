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
  always @(posedge wclk) begin
    if (wen_in && (int'(waddr_in) < DEPTH)) begin
      word_q[waddr_in] <= (word_q[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

`ifndef SYNTHESIS
  // An unknown write enable, or an unknown address of a write, is an error of the
  // user, which the unknown values of a four-state simulation would otherwise hide.
  always @(posedge wclk) begin
    if ($isunknown(wen_in) || (wen_in && $isunknown(waddr_in))) begin
      $error("%m: write with an unknown enable or address");
    end
  end
`endif

  // READ
  // The output holds in a cycle without a read. A read of the word being written
  // returns the old word inverted, so a design that uses such a read sees wrong
  // data and, behind SECDED, an error. The collision check assumes that both ports
  // run on one clock.
  always @(posedge rclk) begin
    if (ren_in && (int'(raddr_in) < DEPTH)) begin
      if (wen_in && (waddr_in == raddr_in)) begin
        rdata_out <= ~word_q[raddr_in];
      end else begin
        rdata_out <= word_q[raddr_in];
      end
    end
  end

endmodule
