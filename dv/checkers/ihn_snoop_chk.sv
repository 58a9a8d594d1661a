// Assertions of the snoop engine.
module ihn_snoop_chk
  import ihn_pkg::*;
#(
    localparam int unsigned SLOT_W = $clog2(NUM_TRK)
) (
    input logic                        clk,
    input logic                        rst_n,
    input cport_vec_t                  regs_snp_domain,
    input cport_vec_t                  regs_snp_link_up,
    input cport_vec_t [   NUM_TRK-1:0] expect_q,
    input cport_vec_t [   NUM_TRK-1:0] answered_q,
    input cport_vec_t [   NUM_TRK-1:0] data_ports_q,
    input logic                        dec_snp_valid_s4,
    input snp_req_t                    dec_snp_s4,
    input logic                        trk_snp_req_valid,
    input snp_req_t                    trk_snp_req,
    input logic                        snp_trk_req_ready,
    input cport_vec_t                  push,
    input cport_vec_t                  room,
    input logic                        issue_valid,
    input cport_vec_t                  issue_targets,
    input logic       [   NUM_TRK-1:0] pend_q,
    input logic       [   NUM_TRK-1:0] coll_q,
    input logic       [   NUM_TRK-1:0] complete,
    input logic                        snp_trk_done_valid,
    input trk_idx_t                    snp_trk_done_idx,
    input logic       [NUM_CPORTS-1:0] rsp_snoop,
    input logic       [NUM_CPORTS-1:0] rsp_expected,
    input logic                        snp_regs_tag_err,
    input logic                        snp_regs_snoop
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // RESET AGE
  logic [2:0] reset_age;

  ihn_reset_age u_reset_age (
      .clk  (clk),
      .rst_n(rst_n),
      .age  (reset_age)
  );

  // HANDSHAKES
  a_inputs_known :
  assert property (!$isunknown({dec_snp_valid_s4, trk_snp_req_valid}));
  a_done_known :
  assert property (!$isunknown(snp_trk_done_valid));

  // One snoop per tracker: a new one only into an empty slot
  a_dec_slot_free :
  assert property (dec_snp_valid_s4 |-> !pend_q[SLOT_W'(dec_snp_s4.trk)]
                   && !coll_q[SLOT_W'(dec_snp_s4.trk)]);
  a_trk_slot_free :
  assert property (trk_snp_req_valid |-> !pend_q[SLOT_W'(trk_snp_req.trk)]
                   && !coll_q[SLOT_W'(trk_snp_req.trk)]);
  a_one_source_per_slot :
  assert property (dec_snp_valid_s4 && trk_snp_req_valid && snp_trk_req_ready
                   |-> dec_snp_s4.trk != trk_snp_req.trk);
  a_pend_or_coll :
  assert property ((pend_q & coll_q) == '0);

  // QUEUES
  a_no_overflow :
  assert property ((push & ~room) == '0);
  a_multicast_whole :
  assert property (issue_valid |-> push == issue_targets);
  a_targets_in_domain :
  assert property ((push & ~regs_snp_domain) == '0);
  a_snoop_pulse :
  assert property (##1 snp_regs_snoop == $past(issue_valid && (issue_targets != '0)));

  // COLLECTION
  a_done_complete :
  assert property (snp_trk_done_valid |-> complete[SLOT_W'(snp_trk_done_idx)]);
  a_tag_err :
  assert property (##1 snp_regs_tag_err == $past((rsp_snoop & ~rsp_expected) != '0));

  // FORCED COMPLETION
  // A port whose link is down is answered for within a cycle, and only a port
  // that answered can owe data
  for (genvar slot = 0; slot < NUM_TRK; slot++) begin : g_slot
    a_down_port_answered :
    assert property (reset_age >= 1 && coll_q[slot] && $past(coll_q[slot])
                     |-> (expect_q[slot] & ~answered_q[slot] & ~$past(regs_snp_link_up)) == '0);
    a_data_from_answered :
    assert property (coll_q[slot] |-> (data_ports_q[slot] & ~answered_q[slot]) == '0);
  end

endmodule

bind ihn_snoop ihn_snoop_chk u_chk (.*);
