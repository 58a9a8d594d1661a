// Assertions of the trackers and their response queues.
module ihn_tracker_chk
  import ihn_pkg::*;
  import ihn_trk_pkg::*;
#(
    localparam int unsigned SLOT_W = $clog2(NUM_TRK)
) (
    input logic                     clk,
    input logic                     rst_n,
    input trk_start_t               dec_trk_start_s4,
    input logic                     arb_trk_alloc_valid,
    input trk_idx_t                 arb_trk_alloc_idx,
    input creq_t                    arb_trk_alloc_req,
    input creq_t                    trk_arb_rerun_req,
    input logic       [ SLOT_W-1:0] rerun_idx,
    input logic                     trk_haz_release_valid,
    input trk_idx_t                 trk_haz_release_idx,
    input logic                     trk_haz_release_ack,
    input trk_vec_t                 haz_trk_ack_held,
    input cport_vec_t               haz_trk_ack_hit,
    input logic       [NUM_CPORTS-1:0] ack_ok,
    input logic       [NUM_TRK-1:0] ack_hold,
    input logic       [NUM_TRK-1:0] entry_ack_only,
    input logic       [NUM_TRK-1:0] entry_ack_wait,
    input logic       [NUM_TRK-1:0] entry_snp,
    input logic                     snp_offer_q,
    input logic       [ SLOT_W-1:0] snp_offer_idx_q,
    input logic                     trk_haz_victim_done_valid,
    input logic                     trk_dp_send_valid,
    input dp_send_t                 trk_dp_send,
    input logic                     trk_mem_rd_valid,
    input mem_req_t                 trk_mem_rd,
    input logic                     trk_mem_wr_valid,
    input mem_req_t                 trk_mem_wr,
    input logic                     trk_dp_wr_cfg_valid,
    input dp_wr_cfg_t               trk_dp_wr_cfg,
    input slc_cfg_t                 regs_trk_cfg,
    input logic                     dp_trk_dat_check_valid,
    input dp_dat_check_t            dp_trk_dat_check,
    input logic                     trk_dp_dat_ok,
    input logic                     trk_regs_dat_err,
    input port_idx_t                trk_regs_dat_err_port,
    input logic                     trk_snp_req_valid,
    input logic                     trk_arb_rerun_valid,
    input port_vec_t                flow_push,
    input crsp_t                    flow_rsp,
    input port_vec_t                rsp_room,
    input logic       [ SLOT_W-1:0] rsp_pick,
    input logic                     rsp_any,
    input logic                     arb_trk_rsp_valid,
    input port_idx_t                arb_trk_rsp_port,
    input port_vec_t                trk_arb_rsp_ready,
    input logic       [NUM_TRK-1:0] entry_valid,
    input trk_req_t   [NUM_TRK-1:0] entry_req,
    input logic       [NUM_TRK-1:0] entry_active,
    input logic       [NUM_TRK-1:0] entry_own_snp_wait,
    input logic       [NUM_TRK-1:0] entry_write_open,
    input logic       [NUM_TRK-1:0] entry_send_open,
    input logic       [NUM_TRK-1:0] entry_wr_open,
    input flow_e      [NUM_TRK-1:0] entry_flow,
    input cport_vec_t [NUM_TRK-1:0] entry_busy,
    input logic       [NUM_TRK-1:0] entry_own_xfer,
    input logic       [NUM_TRK-1:0] entry_vic_xfer,
    input logic       [NUM_TRK-1:0] entry_lb_open_write,
    input logic       [NUM_TRK-1:0][1:0] entry_lb_closed,
    input logic       [NUM_TRK-1:0] entry_pending,
    input logic       [NUM_TRK-1:0] entry_rerun,
    input state_e     [NUM_TRK-1:0] entry_grant
);

  // Line of each tracker, as allocated
  line_addr_t [NUM_TRK-1:0] alloc_line_q;

  always_ff @(posedge clk) begin
    if (arb_trk_alloc_valid) begin
      alloc_line_q[SLOT_W'(arb_trk_alloc_idx)] <= line_of(arb_trk_alloc_req.addr);
    end
  end

  // Two running flows never own one line
  logic line_shared;

  always_comb begin
    line_shared = 1'b0;
    for (int unsigned a = 0; a < NUM_TRK; a++) begin
      for (int unsigned b = a + 1; b < NUM_TRK; b++) begin
        if (entry_active[a] && entry_active[b] && (alloc_line_q[a] == alloc_line_q[b])) begin
          line_shared = 1'b1;
        end
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // HANDSHAKES KNOWN
  a_outputs_known :
  assert property (!$isunknown(
      {
        trk_haz_release_valid,
        trk_haz_victim_done_valid,
        trk_dp_send_valid,
        trk_mem_rd_valid,
        trk_mem_wr_valid,
        trk_snp_req_valid,
        trk_arb_rerun_valid,
        flow_push
      }
  ));

  // ALLOCATION AND START
  a_alloc_free :
  assert property (arb_trk_alloc_valid |-> !entry_valid[SLOT_W'(arb_trk_alloc_idx)]);
  a_start_idle :
  assert property (dec_trk_start_s4.valid |-> entry_valid[SLOT_W'(dec_trk_start_s4.trk)]
                   && !entry_active[SLOT_W'(dec_trk_start_s4.trk)]
                   && !entry_rerun[SLOT_W'(dec_trk_start_s4.trk)]);

  // LINES READ FROM THE CAM
  a_rerun_line :
  assert property (trk_arb_rerun_valid |-> (line_of(trk_arb_rerun_req.addr) == alloc_line_q[rerun_idx]));
  a_mem_rd_line :
  assert property (trk_mem_rd_valid |-> (trk_mem_rd.line == alloc_line_q[SLOT_W'(trk_mem_rd.trk)]));

  // One data transfer into a line buffer at a time
  for (genvar trk = 0; trk < NUM_TRK; trk++) begin : g_entry
    a_one_transfer :
    assert property ($onehot0(
        {entry_own_xfer[trk], entry_vic_xfer[trk], entry_lb_open_write[trk]}
    ));
  end

  // RELEASE
  a_release_idle :
  assert property (trk_haz_release_valid && !trk_haz_release_ack
                   |-> entry_active[SLOT_W'(trk_haz_release_idx)]
                       && !entry_pending[SLOT_W'(trk_haz_release_idx)]);
  // A move leaves only the COMP_ACK behind
  a_move_ack_only :
  assert property (trk_haz_release_valid && trk_haz_release_ack
                   |-> entry_ack_only[SLOT_W'(trk_haz_release_idx)]);

  // COMP-ACK TABLE
  // A reused index never waits for a COMP_ACK while the table waits under its
  // tag, and a COMP_ACK goes to the table or to a tracker, never both.
  a_one_ack_per_tag :
  assert property ((entry_ack_wait & ack_hold) == '0);
  // The picks read the hold a cycle late, so it must never rise under a send
  // or a GRANT that is already picked
  a_send_not_held :
  assert property (trk_dp_send_valid |-> !ack_hold[SLOT_W'(trk_dp_send.trk)]);
  a_grant_not_held :
  assert property (rsp_any && (flow_rsp.kind == RSPO_GRANT) |-> !ack_hold[rsp_pick]);
  for (genvar port = 0; port < NUM_CPORTS; port++) begin : g_ack
    a_ack_routed_once :
    assert property (!(ack_ok[port] && haz_trk_ack_hit[port]));
  end

  // The snoop offer stays wanted until it is taken
  a_snp_offer_wanted :
  assert property (snp_offer_q |-> entry_snp[snp_offer_idx_q]);

  // GRANTS
  a_send_after_snoops :
  assert property (trk_dp_send_valid |-> !entry_own_snp_wait[SLOT_W'(trk_dp_send.trk)]);
  a_grant_after_snoops :
  assert property (rsp_any && (flow_rsp.kind == RSPO_GRANT) |-> !entry_own_snp_wait[rsp_pick]);
  a_send_state :
  assert property (trk_dp_send_valid |-> trk_dp_send.state == entry_grant[SLOT_W'(trk_dp_send.trk)]
                   && trk_dp_send.state != ST_UD);
  a_dataless_grant_unique :
  assert property (rsp_any && (flow_rsp.kind == RSPO_GRANT) |-> flow_rsp.state == ST_UC);
  a_one_flow_per_line :
  assert property (!line_shared);

  // Memory is read only after the snoops that may return data have answered
  a_read_after_snoop :
  assert property (trk_mem_rd_valid |-> !entry_own_snp_wait[SLOT_W'(trk_mem_rd.trk)]);

  // WRITES, ATOMICS AND MAINTENANCE
  // GO only after every snoop, and for an atomic only after its old line has left
  a_go_after_snoops :
  assert property (rsp_any && (flow_rsp.kind == RSPO_GO) |-> !entry_own_snp_wait[rsp_pick]);
  a_atomic_go_after_send :
  assert property (rsp_any && (flow_rsp.kind == RSPO_GO) && (entry_flow[rsp_pick] == FLOW_ATOMIC)
                   |-> !entry_send_open[rsp_pick]);
  // The write mode leaves with its GO, for the same tracker
  a_wr_cfg_with_go :
  assert property (trk_dp_wr_cfg_valid == (rsp_any && (flow_rsp.kind == RSPO_GO)));
  a_wr_cfg_tracker :
  assert property (trk_dp_wr_cfg_valid |-> SLOT_W'(trk_dp_wr_cfg.trk) == rsp_pick);
  a_wr_cfg_mode :
  assert property (trk_dp_wr_cfg_valid |-> (trk_dp_wr_cfg.mode == DPW_ATOMIC)
                   == (entry_flow[rsp_pick] == FLOW_ATOMIC));
  // No memory write while write data is still due, so both beats are in first
  a_write_after_beats :
  assert property (trk_mem_wr_valid |-> !entry_write_open[SLOT_W'(trk_mem_wr.trk)]);
  // Snoop data goes to memory only from beats whose ports answered with data,
  // which no later beat may replace
  a_write_final_beats :
  assert property (trk_mem_wr_valid
                   && (entry_flow[SLOT_W'(trk_mem_wr.trk)] inside {FLOW_READ, FLOW_MAINT})
                   |-> entry_lb_closed[SLOT_W'(trk_mem_wr.trk)] == 2'b11);
  // COMP only once the last memory write has its response
  a_comp_after_write :
  assert property (rsp_any && (flow_rsp.kind == RSPO_COMP) |-> !entry_wr_open[rsp_pick]);
  // Write data still due keeps a caching requester busy
  for (genvar trk = 0; trk < NUM_TRK; trk++) begin : g_busy
    a_write_busy :
    assert property (entry_write_open[trk] && (entry_req[trk].src < port_idx_t'(NUM_CPORTS))
                     |-> entry_busy[trk][entry_req[trk].src]);
  end
  // A caching requester is busy whenever a response or data is sent to it, so no
  // message of a lost link session can outlast the link's down time
  a_rsp_busy :
  assert property (rsp_any && (entry_req[rsp_pick].src < port_idx_t'(NUM_CPORTS))
                   |-> entry_busy[rsp_pick][entry_req[rsp_pick].src]);
  a_send_busy :
  assert property (trk_dp_send_valid && (trk_dp_send.port < port_idx_t'(NUM_CPORTS))
                   |-> entry_busy[SLOT_W'(trk_dp_send.trk)][trk_dp_send.port]);
  a_dat_ok_offered :
  assert property (trk_dp_dat_ok |-> dp_trk_dat_check_valid);

  // LINK LOSS
  // A beat reaches the check four cycles after it enters the slice. One of a
  // port whose link was down in any of those cycles was sent before the loss:
  // it is never taken and never a tag error. I/O ports have no link, so each
  // of their beats that no tracker takes is a tag error.
  cport_vec_t [3:0] link_up_q;
  cport_vec_t       link_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_up_q <= '0;
    end else begin
      link_up_q <= {link_up_q[2:0], regs_trk_cfg.link_up};
    end
  end

  assign link_held = regs_trk_cfg.link_up & link_up_q[0] & link_up_q[1] & link_up_q[2]
      & link_up_q[3];

  for (genvar port = 0; port < NUM_CPORTS; port++) begin : g_loss
    a_lost_beat_no_err :
    assert property (trk_regs_dat_err && (trk_regs_dat_err_port == port_idx_t'(port))
                     |-> link_held[port]);
    a_lost_beat_refused :
    assert property (trk_dp_dat_ok && (dp_trk_dat_check.src == port_idx_t'(port))
                     |-> link_held[port]);
  end
  a_io_beat_err :
  assert property (dp_trk_dat_check_valid && !trk_dp_dat_ok
                   && (dp_trk_dat_check.src >= port_idx_t'(NUM_CPORTS)) |-> trk_regs_dat_err);

  // One COMP per allocation, so a write that goes on after a loss is not
  // also completed as cancelled
  logic [NUM_TRK-1:0] comp_sent_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      comp_sent_q <= '0;
    end else begin
      if (rsp_any && (flow_rsp.kind == RSPO_COMP)) begin
        comp_sent_q[rsp_pick] <= 1'b1;
      end
      if (arb_trk_alloc_valid) begin
        comp_sent_q[SLOT_W'(arb_trk_alloc_idx)] <= 1'b0;
      end
    end
  end

  a_one_comp :
  assert property (rsp_any && (flow_rsp.kind == RSPO_COMP) |-> !comp_sent_q[rsp_pick]);

  // QUEUES
  a_flow_rsp_room :
  assert property ((flow_push & ~rsp_room) == '0);
  a_arb_rsp_room :
  assert property (arb_trk_rsp_valid |-> (int'(arb_trk_rsp_port) < NUM_PORTS)
                   && trk_arb_rsp_ready[arb_trk_rsp_port]);

endmodule

bind ihn_tracker ihn_tracker_chk u_chk (.*);
