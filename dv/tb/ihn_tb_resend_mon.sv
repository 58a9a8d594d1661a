// Measures how long granted re-sends wait at the slice input for a free tracker.
module ihn_tb_resend_mon
  import ihn_pkg::*;
  import ihn_tb_pkg::*;
#(
    parameter int unsigned SLICE = 0
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic  [NUM_PORTS-1:0] xbar_arb_req_valid,
    input creq_t [NUM_PORTS-1:0] xbar_arb_req,
    input logic  [NUM_PORTS-1:0] arb_xbar_req_ready
);

  int unsigned wait_now [NUM_PORTS];
  longint      wait_sum = 0;
  int unsigned wait_max = 0;
  int unsigned resend_count = 0;
  bit          measure_prev = 1'b0;

  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      wait_now = '{default: 0};
    end else begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (xbar_arb_req_valid[p] === 1'b1 && xbar_arb_req[p].granted === 1'b1
            && xbar_arb_req[p].give_back !== 1'b1) begin
          if (arb_xbar_req_ready[p] === 1'b1) begin
            if (measure) begin
              wait_sum += wait_now[p];
              resend_count++;
              if (wait_now[p] > wait_max) wait_max = wait_now[p];
            end
            wait_now[p] = 0;
          end else begin
            wait_now[p]++;
          end
        end
      end
    end
    if (measure_prev && !measure && resend_count != 0) begin
      $display("granted re-sends at the slice input: slice %0d: %0d re-sends, wait mean %0.1f, max %0d cycles",
               SLICE, resend_count, real'(wait_sum) / real'(resend_count), wait_max);
    end
    measure_prev = measure;
  end

endmodule

bind ihn_arb ihn_tb_resend_mon #(.SLICE(SLICE_ID)) u_tb_resend_mon (.*);
