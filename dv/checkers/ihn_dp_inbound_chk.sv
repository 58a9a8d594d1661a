// Assertions bound into the inbound side of the slice data path.
module ihn_dp_inbound_chk
  import ihn_pkg::*;
(
    input logic                    clk,
    input logic                    rst_n,
    input logic                    xbar_slc_dat_valid,
    input slc_dat_t                xbar_slc_dat,
    input logic                    dp_trk_dat_check_valid,
    input dp_dat_check_t           dp_trk_dat_check,
    input logic                    trk_dp_dat_ok,
    input logic                    dp_trk_dat_valid,
    input dp_dat_event_t           dp_trk_dat,
    input trk_vec_t                dp_trk_dat_hit,
    input logic                    trk_dp_wr_cfg_valid,
    input dp_wr_cfg_t              trk_dp_wr_cfg,
    input logic                    alu_dp_valid_a3,
    input logic                    lbuf_wr_en,
    input logic          [TRK_W:0] in_addr_i2,
    input logic          [TRK_W:0] in_addr_i3,
    input logic          [TRK_W:0] in_addr_i4,
    input logic                    in_operand_i2,
    input logic                    in_operand_i3,
    input logic                    in_operand_i4,
    input logic                    in_valid_i2,
    input logic                    in_valid_i3,
    input logic                    in_valid_i4,
    input logic                    in_merge_i1,
    input logic                    in_valid_i1,
    input logic                    last_wr_hit_i1,
    input logic                    wr_hit_i1
);

  // RESET AGE
  logic [2:0] reset_age;

  ihn_reset_age u_reset_age (
      .clk  (clk),
      .rst_n(rst_n),
      .age  (reset_age)
  );

  // INBOUND BEATS
  a_event_after_check :
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_trk_dat_valid |-> reset_age >= 1 && $past(dp_trk_dat_check_valid && trk_dp_dat_ok));
  a_refused_beat_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_trk_dat_check_valid && !trk_dp_dat_ok |=> !dp_trk_dat_valid && !lbuf_wr_en);
  // Every beat is checked four cycles after it enters the slice, which the
  // trackers count on to tell the beats of a lost link session. A reset empties
  // the pipeline, so no beat is checked while four cycles back is before the
  // latest reset.
  a_check_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_trk_dat_check_valid == (reset_age >= 4 && $past(xbar_slc_dat_valid, 4)));
  a_check_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_trk_dat_check_valid && reset_age >= 4
      |-> dp_trk_dat_check.src == $past(xbar_slc_dat.src, 4));
  a_event_hit :
  assert property (@(posedge clk) disable iff (!rst_n)
      dp_trk_dat_valid |-> dp_trk_dat_hit == (trk_vec_t'(1) << trk_slot(dp_trk_dat.trk)));
  a_alu_result_in_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid_i4 && in_operand_i4 |-> alu_dp_valid_a3);

  // The ALU takes its old word in i1, so a write of the same entry by the one or
  // two beats ahead would be missed. Only a duplicate beat can do that, and the
  // trackers refuse it in i3, so the check is made on the operand beats that
  // reach i4.
  a_atomic_old_word_current :
  assert property (@(posedge clk) disable iff (!rst_n)
      in_valid_i4 && in_operand_i4
      |-> !(reset_age >= 1
            && $past(lbuf_wr_en && in_valid_i3 && in_operand_i3 && in_addr_i3 == in_addr_i4))
      && !(reset_age >= 2
           && $past(lbuf_wr_en && in_valid_i2 && in_operand_i2 && in_addr_i2 == in_addr_i4, 2)));

  // WRITE MODES
  a_wr_cfg_mode :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_dp_wr_cfg_valid |-> trk_dp_wr_cfg.mode inside {DPW_PLAIN, DPW_MERGE, DPW_ATOMIC});
  a_wr_cfg_atomic :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_dp_wr_cfg_valid && trk_dp_wr_cfg.mode == DPW_ATOMIC
      |-> trk_dp_wr_cfg.amo inside {[AMO_SWAP : AMO_MAXU]}
      && (trk_dp_wr_cfg.size == 3'd3 && trk_dp_wr_cfg.offset[2:0] == '0
          || trk_dp_wr_cfg.size == 3'd2 && trk_dp_wr_cfg.offset[1:0] == '0));
  // A full-line atomic writes the other beat from the line buffer
  a_wr_cfg_full_line :
  assert property (@(posedge clk) disable iff (!rst_n)
      trk_dp_wr_cfg_valid && trk_dp_wr_cfg.mode == DPW_ATOMIC && trk_dp_wr_cfg.full_line
      |-> !trk_dp_wr_cfg.old_rbuf);

  c_merge_beat :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid_i1 && in_merge_i1);
  c_atomic_beat :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid_i4 && in_operand_i4);
  c_refused_beat :
  cover property (@(posedge clk) disable iff (!rst_n) dp_trk_dat_check_valid && !trk_dp_dat_ok);
  c_forward_last_write :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid_i1 && in_merge_i1 && last_wr_hit_i1);
  c_forward_write :
  cover property (@(posedge clk) disable iff (!rst_n) in_valid_i1 && in_merge_i1 && wr_hit_i1);

endmodule

bind ihn_dp_inbound ihn_dp_inbound_chk u_chk (
    .*,
    .in_operand_i2 (in_beat_i2_q.operand),
    .in_operand_i3 (in_beat_i3_q.operand),
    .in_operand_i4 (in_beat_i4_q.operand),
    .in_valid_i1   (in_valid_i1_q),
    .in_valid_i2   (in_valid_i2_q),
    .in_valid_i3   (in_valid_i3_q),
    .in_valid_i4   (in_valid_i4_q),
    .in_merge_i1   (in_beat_i1_q.mode == DPW_MERGE),
    .last_wr_hit_i1(last_wr_valid_q && last_wr_addr_q == in_addr_i1),
    .wr_hit_i1     (lbuf_wr_en && in_addr_i4 == in_addr_i1)
);
