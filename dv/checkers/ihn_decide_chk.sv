// Assertions of the decide stage.
module ihn_decide_chk
  import ihn_pkg::*;
  import ihn_trk_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       active_s4,
    input logic       go_s4,
    input logic       replay,
    input logic       alloc_go,
    input sf_lookup_t lookup,
    input cport_vec_t domain,
    input cport_vec_t src_vec,
    input cport_vec_t hit_others,
    input logic       owner_other,
    input logic       self_owned,
    input creq_t      req,
    input logic       lost_miss,
    input flow_e      flow,
    input state_e     grant,
    input logic       own_snp,
    input snp_e       snp_op,
    input cport_vec_t snp_targets,
    input cport_vec_t vic_targets,
    input sf_write_t  write_d,
    input logic       dec_mem_rd_valid_s4,
    input logic       dec_snp_valid_s4,
    input snp_req_t   dec_snp_s4,
    input sf_write_t  dec_sf_write_s5,
    input trk_start_t dec_trk_start_s5,
    input logic       dec_haz_victim_valid_s5
);

  logic unique_grant;
  logic shared_grant;

  assign unique_grant = go_s4 && (flow inside {FLOW_READ, FLOW_UPGRADE}) && (grant inside {ST_UC, ST_UD});
  assign shared_grant = go_s4 && (flow == FLOW_READ) && (grant == ST_S);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // OUTPUTS KNOWN
  a_launch_known :
  assert property (!$isunknown({dec_mem_rd_valid_s4, dec_snp_valid_s4}));
  a_s5_known :
  assert property (!$isunknown(
      {dec_sf_write_s5.valid, dec_trk_start_s5.valid, dec_haz_victim_valid_s5}
  ));

  // IDLE OPS
  a_idle_no_launch :
  assert property (!active_s4 |-> !dec_mem_rd_valid_s4 && !dec_snp_valid_s4);
  a_idle_no_outcome :
  assert property (!active_s4 |=> !dec_sf_write_s5.valid && !dec_trk_start_s5.valid
                                   && !dec_haz_victim_valid_s5);
  a_replay_no_effect :
  assert property (active_s4 && replay |-> !dec_mem_rd_valid_s4 && !dec_snp_valid_s4 && !write_d.valid);

  // SNOOP TARGETS
  a_own_targets_exclude_requester :
  assert property (go_s4 && own_snp && !((req.op == OP_READ_ONCE) && self_owned)
                   |-> (snp_targets & src_vec) == '0);
  // The one snoop of the requester: a read once of a line it owns alone
  a_self_snoop_clean :
  assert property (go_s4 && own_snp && ((snp_targets & src_vec) != '0)
                   |-> (req.op == OP_READ_ONCE) && (snp_op == SNP_CLEAN) && (snp_targets == src_vec));
  a_own_targets_in_domain :
  assert property (go_s4 && own_snp |-> (snp_targets & ~domain) == '0);
  a_victim_targets_in_domain :
  assert property ((vic_targets & ~domain) == '0);
  a_snoop_not_empty :
  assert property (dec_snp_valid_s4 |-> dec_snp_s4.targets != '0);

  // Memory is read only when no snoop of this transaction can return data
  a_no_read_beside_data_snoop :
  assert property (dec_mem_rd_valid_s4 && own_snp |-> snp_op == SNP_INVALID);

  // FILTER WRITE
  a_grant_recorded :
  assert property (unique_grant || shared_grant |-> write_d.valid
                   && ((write_d.entry.presence & src_vec) != '0));
  a_unique_entry :
  assert property (unique_grant |-> (write_d.entry.state inside {ST_UC, ST_UD})
                   && (write_d.entry.presence == src_vec));
  a_shared_entry :
  assert property (shared_grant |-> write_d.entry.state == ST_S);
  a_write_way :
  assert property (write_d.valid && !lookup.hit |-> alloc_go && write_d.way == lookup.victim_way);
  a_hit_way :
  assert property (write_d.valid && lookup.hit |-> write_d.way == lookup.way);

  // SINGLE WRITER
  // A unique grant invalidates every other holder in the domain, and a shared grant
  // downgrades an owner.
  a_unique_invalidates :
  assert property (unique_grant |-> ((hit_others & ~snp_targets) == '0)
                   && (!own_snp || snp_op inside {SNP_UNIQUE, SNP_INVALID}));
  a_unique_lost_broadcast :
  assert property (unique_grant && lost_miss |-> snp_targets == (domain & ~src_vec));
  a_shared_downgrades :
  assert property (shared_grant && owner_other |-> own_snp && snp_op == SNP_SHARED
                   && ((hit_others & ~snp_targets) == '0));

endmodule

bind ihn_decide ihn_decide_chk u_chk (.*);
