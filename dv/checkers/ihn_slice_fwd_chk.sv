// Assertions bound into the slice on the direct forwarding handshake.
module ihn_slice_fwd_chk
  import ihn_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input logic      mem_dp_rd_valid,
    input trk_idx_t  dp_trk_fwd_trk,
    input logic      trk_dp_fwd_ok,
    input dp_send_t  trk_dp_fwd,
    input logic      dp_trk_fwd_done_valid,
    input trk_idx_t  dp_trk_fwd_done_idx,
    input logic      mem_trk_rd_done_valid,
    input mem_done_t mem_trk_rd_done,
    input logic      trk_dp_send_valid,
    input dp_send_t  trk_dp_send
);

  // RESET AGE
  logic [2:0] reset_age;

  ihn_reset_age u_reset_age (
      .clk  (clk),
      .rst_n(rst_n),
      .age  (reset_age)
  );

  // The forward ends with the read, which then carries no error
  a_forward_done_with_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_trk_fwd_done_valid |-> mem_trk_rd_done_valid
      && (mem_trk_rd_done.trk == dp_trk_fwd_done_idx) && !mem_trk_rd_done.err);

  // The tracker offered the line when its beat 0 was checked
  a_forward_offered :
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_trk_fwd_done_valid |-> reset_age >= 1 && $past(trk_dp_fwd_ok)
      && (dp_trk_fwd_done_idx == $past(dp_trk_fwd_trk)));

  // The send record names its own tracker and the read buffer. The index is
  // that of the R register, which holds no reset value before the first beat.
  a_forward_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_dp_rd_valid && trk_dp_fwd_ok |-> (trk_dp_fwd.trk == dp_trk_fwd_trk)
      && !trk_dp_fwd.from_lbuf);

  // A forwarded line is never sent again from the buffer
  a_forward_not_resent :
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_trk_fwd_done_valid |=> !(trk_dp_send_valid
      && (trk_dp_send.trk == $past(
      dp_trk_fwd_done_idx
  ))));

  c_forward_done :
  cover property (@(posedge clk) disable iff (!rst_n) dp_trk_fwd_done_valid);

endmodule

bind ihn_slice ihn_slice_fwd_chk u_fwd_chk (.*);
