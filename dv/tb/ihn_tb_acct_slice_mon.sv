// Follows caching-port requests through one slice's input, credit grants and allocation for the wait accounting.
module ihn_tb_acct_slice_mon
  import ihn_pkg::*;
  import ihn_tb_acct_pkg::*;
#(
    parameter int unsigned SLICE = 0
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic  [NUM_PORTS-1:0] input_valid,  // slice request input
    input creq_t [NUM_PORTS-1:0] input_req,
    input logic  [NUM_PORTS-1:0] input_ready,
    input logic                  grant_valid,  // retry and credit responses of the arbiter
    input port_idx_t             grant_port,
    input crsp_t                 grant_rsp,
    input port_vec_t             grant_ready,
    input logic                  alloc_valid,  // tracker allocation
    input creq_t                 alloc_req
);

  always @(posedge clk) begin
    longint now;
    now = longint'(ihn_tb_pkg::cycle);
    if (enabled && rst_n === 1'b1) begin

      // CREDIT GRANTS AT THE ARBITER
      if (grant_valid === 1'b1 && grant_ready[grant_port] === 1'b1 && grant_rsp.kind == RSPO_CREDIT &&
          grant_port < NUM_CPORTS) begin
        grant_arb_queue[SLICE][grant_port][grant_rsp.qos].push_back(now);
      end

      // SLICE INPUT
      // A give-back that uses a credit grant takes that grant's times off the
      // queues, and is no passage of its request
      for (int p = 0; p < NUM_CPORTS; p++) begin
        if (input_valid[p] === 1'b1 && input_req[p].give_back === 1'b1) begin
          automatic int q = int'(input_req[p].qos);
          if (input_ready[p] === 1'b1 && grant_arb_queue[SLICE][p][q].size() != 0
              && grant_port_queue[SLICE][p][q].size() != 0) begin
            void'(grant_arb_queue[SLICE][p][q].pop_front());
            void'(grant_port_queue[SLICE][p][q].pop_front());
          end
        end else if (input_valid[p] === 1'b1) begin
          automatic int txn = int'(input_req[p].txn);
          automatic bit granted = (input_req[p].granted === 1'b1);
          if (request[p][txn].open && request[p][txn].phase < 3) begin
            // The crossbar may pass a request on in the cycle it leaves the adapter
            if (request[p][txn].phase == 1 && !granted) request[p][txn].xbar_in = now;
            request[p][txn].phase = 3;
            if (granted) begin
              request[p][txn].resend_slice = now;
            end else begin
              request[p][txn].slice_in = now;
              request[p][txn].slice = SLICE;
            end
          end
          if (input_ready[p] === 1'b1 && request[p][txn].open) begin
            request[p][txn].phase = 4;
            if (granted) begin
              automatic int q = int'(input_req[p].qos);
              if (grant_arb_queue[SLICE][p][q].size() == 0 || grant_port_queue[SLICE][p][q].size() == 0) begin
                anomaly_no_grant++;
                request[p][txn].grant_arb = request[p][txn].accepted;
                request[p][txn].grant_port = request[p][txn].accepted;
              end else begin
                request[p][txn].grant_arb = grant_arb_queue[SLICE][p][q].pop_front();
                request[p][txn].grant_port = grant_port_queue[SLICE][p][q].pop_front();
              end
            end else begin
              request[p][txn].accepted = now;
            end
          end
        end
      end

      // ALLOCATION
      if (alloc_valid === 1'b1 && alloc_req.src < NUM_CPORTS) begin
        close_wait(int'(alloc_req.src), int'(alloc_req.txn), alloc_req.op, now, ihn_tb_pkg::measure);
      end
    end
  end

endmodule
