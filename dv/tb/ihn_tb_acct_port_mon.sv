// Follows each request of one caching port through the port adapter for the wait accounting.
module ihn_tb_acct_port_mon
  import ihn_pkg::*;
  import ihn_tb_acct_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input logic            clk,
    input logic            rst_n,
    input logic            port_req_valid,   // request arriving at the port
    input native_req_t     port_req,
    input logic            adapter_req_valid,  // request leaving the adapter to the crossbar
    input creq_t           adapter_req,
    input logic            adapter_req_ready,
    input logic            port_rsp_valid,   // response leaving the port
    input native_rsp_msg_t port_rsp,
    input logic            port_dat_valid,   // data beat leaving the port
    input native_dat_msg_t port_dat,
    input logic            port_dat_in_valid,  // data beat arriving at the port
    input dat_in_t         port_dat_in,
    input logic            port_dat_in_credit,
    input logic            adapter_dat_valid,  // data beat leaving the adapter to the crossbar
    input logic            adapter_dat_ready
);

  int unsigned beats_seen[2**TXN_W];
  bit          dat_odd[NUM_SLICES][NUM_TRK];

  always @(posedge clk) begin
    longint now;
    now = longint'(ihn_tb_pkg::cycle);
    if (enabled && rst_n !== 1'b1) begin
      beats_seen = '{default: 0};
      dat_odd = '{default: '{default: 1'b0}};
      if (PORT == 0) clear_requests();
    end else if (enabled) begin

      // ARRIVAL AT THE PORT
      if (port_req_valid === 1'b1) begin
        automatic int txn = int'(port_req.txn);
        if (port_req.granted !== 1'b1) begin
          request[PORT][txn].open = 1'b1;
          request[PORT][txn].data_open = 1'b0;
          request[PORT][txn].phase = 1;
          request[PORT][txn].retries = 0;
          request[PORT][txn].held = 0;
          request[PORT][txn].qos = int'(port_req.qos);
          request[PORT][txn].port_in = now;
          beats_seen[txn] = 0;
        end else if (request[PORT][txn].open) begin
          request[PORT][txn].phase = 1;
          request[PORT][txn].resend_port = now;
        end
      end

      // ADAPTER TO CROSSBAR
      // A give-back is not the request's own passage
      if (adapter_req_valid === 1'b1 && adapter_req_ready !== 1'b1 && adapter_req.granted !== 1'b1 &&
          request[PORT][adapter_req.txn].open && request[PORT][adapter_req.txn].phase == 1) begin
        request[PORT][adapter_req.txn].held++;
      end
      if (adapter_req_valid === 1'b1 && adapter_req_ready === 1'b1 && adapter_req.give_back !== 1'b1) begin
        automatic int txn = int'(adapter_req.txn);
        if (request[PORT][txn].open && request[PORT][txn].phase == 1) begin
          request[PORT][txn].phase = 2;
          if (adapter_req.granted !== 1'b1) request[PORT][txn].xbar_in = now;
        end
      end

      // RETRY AND CREDIT AT THE PORT
      if (port_rsp_valid === 1'b1) begin
        if (port_rsp.kind == RSPO_RETRY && request[PORT][port_rsp.txn].open) begin
          if (request[PORT][port_rsp.txn].retries == 1) anomaly_double++;
          request[PORT][port_rsp.txn].retries++;
        end
        if (port_rsp.kind == RSPO_CREDIT) begin
          grant_port_queue[port_rsp.slice][PORT][port_rsp.qos].push_back(now);
        end
      end

      // INBOUND DATA AT THE PORT
      // Beats come in pairs, so the first of each pair starts a transfer
      if (port_dat_in_valid === 1'b1) begin
        if (!dat_odd[port_dat_in.htag.slice][port_dat_in.htag.trk]) begin
          dat_at_port[port_dat_in.htag.slice][port_dat_in.htag.trk] = now;
        end
        dat_odd[port_dat_in.htag.slice][port_dat_in.htag.trk] ^= 1'b1;
      end

      if (ihn_tb_pkg::measure) begin
        if (port_dat_in_valid === 1'b1) dat_port_beats[PORT]++;
        if (port_dat_in_credit === 1'b1) dat_credits[PORT]++;
        if (adapter_dat_valid === 1'b1) dat_offered[PORT]++;
        if (adapter_dat_valid === 1'b1 && adapter_dat_ready !== 1'b1) dat_held[PORT]++;
      end

      // LAST DATA BEAT
      if (port_dat_valid === 1'b1) begin
        automatic int txn = int'(port_dat.txn);
        beats_seen[txn]++;
        if (beats_seen[txn] == BEATS) begin
          beats_seen[txn] = 0;
          close_trip(PORT, txn, now);
        end
      end
    end
  end

endmodule
