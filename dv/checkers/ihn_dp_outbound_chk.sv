// Assertions bound into the outbound side of the slice data path.
module ihn_dp_outbound_chk
  import ihn_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic                      trk_dp_send_valid,
    input dp_send_t                  trk_dp_send,
    input port_vec_t                 dp_trk_send_ready,
    input logic      [NUM_PORTS-1:0] out_push,
    input cdat_t     [NUM_PORTS-1:0] out_data,
    input logic      [NUM_PORTS-1:0] out_in_ready,
    input logic      [NUM_PORTS-1:0] slc_xbar_dat_valid,
    input cdat_t     [NUM_PORTS-1:0] slc_xbar_dat,
    input logic      [NUM_PORTS-1:0] xbar_slc_dat_ready,
    input logic                      mem_dp_wdata_req_valid,
    input logic                      dp_mem_wdata_req_ready,
    input logic                      lbuf_slot_mem,
    input logic                      lbuf_start,
    input logic                      rbuf_start,
    input logic                      lbuf_second,
    input logic                      rbuf_second,
    input logic                      lbuf_in_read,
    input logic                      rbuf_in_read,
    input logic                      mem_dp_rd_valid,
    input trk_idx_t                  mem_dp_rd_trk,
    input logic                      mem_dp_rd_pair,
    input logic                      trk_dp_fwd_ok,
    input logic                      fwd_start,
    input logic                      fwd_second,
    input port_idx_t                 fwd_port,
    input trk_idx_t                  fwd_second_trk,
    input logic      [NUM_PORTS-1:0] send_head_valid,
    input logic      [NUM_PORTS-1:0] port_room,
    input logic      [NUM_PORTS-1:0] push_rbuf,
    input logic      [NUM_PORTS-1:0] push_lbuf,
    input logic      [NUM_PORTS-1:0] push_fwd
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
        |=> slc_xbar_dat_valid[port] && $stable(
        slc_xbar_dat[port]
    ));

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

  // Inbound reads own the RAM read ports in their cycle
  a_lbuf_read_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      lbuf_in_read |-> !lbuf_start && !lbuf_second && !lbuf_slot_mem);
  a_rbuf_read_owner :
  assert property (@(posedge clk) disable iff (!rst_n)
      rbuf_in_read |-> !rbuf_start && !rbuf_second);

  c_engine_held :
  cover property (@(posedge clk) disable iff (!rst_n) lbuf_in_read && !lbuf_second && lbuf_start);
  c_both_engines :
  cover property (@(posedge clk) disable iff (!rst_n) lbuf_start && rbuf_start);
  c_memory_slot :
  cover property (@(posedge clk) disable iff (!rst_n) lbuf_slot_mem);

  // DIRECT FORWARDING
  // Beat 1 of a forwarded line is the next beat in r1, of the same tracker
  a_forward_second_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      fwd_start |=> fwd_second && mem_dp_rd_valid && (mem_dp_rd_trk == fwd_second_trk));
  a_forward_checked :
  assert property (@(posedge clk) disable iff (!rst_n)
      fwd_start |-> mem_dp_rd_valid && mem_dp_rd_pair && trk_dp_fwd_ok
      && !send_head_valid[fwd_port] && port_room[fwd_port]);

  // One source fills a queue in a cycle, so no beat is lost in the push mux
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_push
    a_one_source :
    assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
        {push_rbuf[port], push_lbuf[port], push_fwd[port]}
    ));
  end

  c_forward :
  cover property (@(posedge clk) disable iff (!rst_n) fwd_start);
  c_forward_behind_send :
  cover property (@(posedge clk) disable iff (!rst_n)
      mem_dp_rd_valid && mem_dp_rd_pair && trk_dp_fwd_ok && send_head_valid[fwd_port]);
  c_forward_no_room :
  cover property (@(posedge clk) disable iff (!rst_n)
      mem_dp_rd_valid && mem_dp_rd_pair && trk_dp_fwd_ok && !port_room[fwd_port]);
  c_forward_beside_engine :
  cover property (@(posedge clk) disable iff (!rst_n) fwd_second && (rbuf_second || lbuf_second));

endmodule

bind ihn_dp_outbound ihn_dp_outbound_chk u_chk (
    .*,
    .fwd_second    (fwd_second_valid_q),
    .fwd_port      (port_idx_t'(fwd_port)),
    .fwd_second_trk(fwd_second_q.send.trk),
    .push_rbuf     (rbuf_push),
    .push_lbuf     (lbuf_push),
    .push_fwd      (fwd_push)
);
