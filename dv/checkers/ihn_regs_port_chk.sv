// Assertions of the per-port registers: table protection and the coherence handshake.
module ihn_regs_port_chk
  import ihn_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic   [2:0] coh_state,
    input table_t       table_q,
    input logic         reg_write,
    input logic         is_table_offset,
    input logic         table_writable,
    input logic         cl_hn_coh_req,
    input logic         hn_cl_coh_ack,
    input logic         regs_cp_in_domain,
    input logic         cp_regs_link_up,
    input logic         quiet_done,
    input logic                  regs_slc_sweep,
    input logic [NUM_SLICES-1:0] slc_sweep_done,
    input logic [NUM_SLICES-1:0] slc_busy,
    input logic                  regs_cp_link_hold,
    input logic                  cleanup_q
);

  localparam logic [2:0] STATE_DOWN = 3'd0;
  localparam logic [2:0] STATE_OUT = 3'd1;
  localparam logic [2:0] STATE_ENTERING = 3'd2;
  localparam logic [2:0] STATE_IN = 3'd3;
  localparam logic [2:0] STATE_EXITING = 3'd4;

  logic engaged;  // entering, in or leaving the domain
  logic entering;

  assign entering = (coh_state == STATE_ENTERING);
  assign engaged = (coh_state == STATE_ENTERING) || (coh_state == STATE_IN)
                   || (coh_state == STATE_EXITING);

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

  // TABLE
  a_table_frozen :
  assert property (reset_age >= 1 && engaged && $past(engaged) |-> $stable(table_q));
  a_no_refused_write :
  assert property (reg_write && is_table_offset |-> table_writable);
  a_writable_states :
  assert property (table_writable == ((coh_state == STATE_DOWN) || (coh_state == STATE_OUT)));

  // COHERENCE HANDSHAKE
  a_state_legal :
  assert property (coh_state <= STATE_EXITING);
  a_down_without_link :
  assert property (reset_age >= 1 && !$past(cp_regs_link_up) |-> coh_state == STATE_DOWN);
  a_ack_rise :
  assert property (reset_age >= 1 && $rose(hn_cl_coh_ack)
                   |-> $past(entering) && regs_cp_in_domain);
  a_ack_fall :
  assert property (reset_age >= 1 && $fell(hn_cl_coh_ack)
                   |-> $past(!cp_regs_link_up || quiet_done));
  a_domain_needs_link :
  assert property (regs_cp_in_domain |-> reset_age >= 1 && $past(cp_regs_link_up));
  a_domain_states :
  assert property (regs_cp_in_domain == ((coh_state == STATE_ENTERING) || (coh_state == STATE_IN)));
  a_ack_states :
  assert property (hn_cl_coh_ack == ((coh_state == STATE_IN) || (coh_state == STATE_EXITING)));

  // EXIT SWEEP AND CLEANUP
  // The sweep bit never meets the domain bit, and an exit ends only after every
  // slice has swept and none reports the port busy.
  a_sweep_out_of_domain :
  assert property (regs_slc_sweep |-> !regs_cp_in_domain);
  a_exit_after_sweep :
  assert property (reset_age >= 1 && $past(coh_state == STATE_EXITING)
                   && coh_state == STATE_OUT |-> $past(&slc_sweep_done && slc_busy == '0));
  a_sweep_while_exiting :
  assert property (reset_age >= 1 && coh_state == STATE_EXITING
                   && $past(coh_state == STATE_EXITING) |-> regs_slc_sweep);
  a_cleanup_holds_link :
  assert property (cleanup_q || slc_busy != '0 |-> regs_cp_link_hold);
  a_loss_holds_at_once :
  assert property (reset_age >= 1 && $fell(cp_regs_link_up) && engaged |-> regs_cp_link_hold);
  a_cleanup_ends_swept :
  assert property (reset_age >= 1 && $fell(cleanup_q)
                   |-> $past(&slc_sweep_done && slc_busy == '0));

endmodule

bind ihn_regs_port ihn_regs_port_chk u_chk (
    .*,
    .coh_state(coh_state_q[2:0])
);
