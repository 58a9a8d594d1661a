// Assertions bound into the slice data path.
module ihn_datapath_chk
  import ihn_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  trk_dp_send_valid,
    input dp_send_t              trk_dp_send,
    input port_vec_t             dp_trk_send_ready,
    input logic [NUM_PORTS-1:0]  out_push,
    input cdat_t [NUM_PORTS-1:0] out_data,
    input logic [NUM_PORTS-1:0]  out_in_ready,
    input logic [NUM_PORTS-1:0]  slc_xbar_dat_valid,
    input cdat_t [NUM_PORTS-1:0] slc_xbar_dat,
    input logic [NUM_PORTS-1:0]  xbar_slc_dat_ready,
    input logic                  mem_dp_wdata_req_valid,
    input logic                  dp_mem_wdata_req_ready,
    input logic                  lbuf_slot_mem,
    input logic                  lbuf_start,
    input logic                  rbuf_start
);

  a_send_accepted :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_dp_send_valid |-> dp_trk_send_ready[trk_dp_send.port]);

  a_out_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) (out_push & ~out_in_ready) == '0);

  a_wdata_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_mem_wdata_req_ready |-> mem_dp_wdata_req_valid);

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port
    a_dat_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        slc_xbar_dat_valid[port] && !xbar_slc_dat_ready[port]
        |=> slc_xbar_dat_valid[port] && $stable(slc_xbar_dat[port]));

    // The two beats of a line enter the queue in order, with nothing between them
    logic     second_due_q;
    trk_idx_t first_trk_q;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        second_due_q <= 1'b0;
        first_trk_q  <= '0;
      end else if (out_push[port]) begin
        second_due_q <= !out_data[port].beat;
        first_trk_q  <= out_data[port].htag.trk;
      end
    end

    a_beats_in_order :
    assert property (@(posedge clk) disable iff (!rst_n)
        out_push[port] |-> (out_data[port].beat == second_due_q)
        && (!out_data[port].beat || out_data[port].htag.trk == first_trk_q));
  end

  c_both_engines :
  cover property (@(posedge clk) disable iff (!rst_n) lbuf_start && rbuf_start);
  c_memory_slot :
  cover property (@(posedge clk) disable iff (!rst_n) lbuf_slot_mem);

endmodule

bind ihn_datapath ihn_datapath_chk u_chk (.*);
