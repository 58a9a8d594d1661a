// Records the cycle in which each line request is accepted at a slice's request input.
module ihn_tb_slice_mon
  import ihn_pkg::*;
  import ihn_tb_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic  [NUM_PORTS-1:0] xbar_slc_req_valid,
    input creq_t [NUM_PORTS-1:0] xbar_slc_req,
    input logic  [NUM_PORTS-1:0] slc_xbar_req_ready
);

  always @(posedge clk) begin
    if (rst_n === 1'b1) begin
      for (int p = 0; p < NUM_PORTS; p++) begin
        // A give-back carries no request of its own
        if (xbar_slc_req_valid[p] === 1'b1 && slc_xbar_req_ready[p] === 1'b1
            && xbar_slc_req[p].give_back !== 1'b1) begin
          slice_accept_cycle[line_of(xbar_slc_req[p].addr)] = longint'(cycle);
        end
      end
    end
  end

endmodule

bind ihn_slice ihn_tb_slice_mon u_tb_slice_mon (.*);
