// Assertions bound into the memory interface.
module ihn_memif_chk
  import ihn_pkg::*;
(
    input logic     clk,
    input logic     rst_n,
    input logic     dec_mem_rd_valid_s3,
    input mem_req_t dec_mem_rd_s3,
    input logic     trk_mem_rd_valid,
    input mem_req_t trk_mem_rd,
    input logic     hn_mem_ar_valid,
    input mem_ax_t  hn_mem_ar,
    input logic     mem_hn_ar_ready,
    input logic     hn_mem_aw_valid,
    input mem_ax_t  hn_mem_aw,
    input logic     mem_hn_aw_ready,
    input logic     hn_mem_w_valid,
    input mem_w_t   hn_mem_w,
    input logic     mem_hn_w_ready,
    input logic     mem_hn_r_valid,
    input mem_r_t   mem_hn_r,
    input logic     hn_mem_r_ready,
    input logic     hn_mem_b_ready,
    input logic     mem_dp_rd_valid,
    input trk_idx_t mem_dp_rd_trk,
    input logic     mem_dp_rd_beat,
    input logic     mem_dp_rd_pair,
    input logic     dp_mem_wdata_valid,
    input logic     w_ready,
    input logic     trk_mem_wr_valid,
    input mem_req_t trk_mem_wr,
    input logic     mem_trk_wr_ready,
    input logic     b_valid_q,
    input mem_b_t   b_q,
    input trk_vec_t wr_head_q,
    input trk_vec_t wr_tail_q,
    input logic     wr_rec_valid_q,
    input trk_idx_t wr_rec_trk_q,
    input logic     mem_regs_err,
    input logic     mem_regs_err_write,
    input logic     mem_regs_err_both,
    input logic     rd_err_report,
    input logic     wr_err_report
);

  // Reads in flight per tracker, from launch to the last beat
  trk_vec_t reading_q;
  trk_vec_t launch;
  trk_vec_t finish;

  always_comb begin
    launch = '0;
    finish = '0;
    if (dec_mem_rd_valid_s3) launch[trk_slot(dec_mem_rd_s3.trk)] = 1'b1;
    if (trk_mem_rd_valid) launch[trk_slot(trk_mem_rd.trk)] = 1'b1;
    if (mem_hn_r_valid && mem_hn_r.last) finish[trk_slot(mem_hn_r.id)] = 1'b1;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) reading_q <= '0;
    else reading_q <= (reading_q & ~finish) | launch;
  end

  // HANDSHAKES
  a_ar_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      hn_mem_ar_valid && !mem_hn_ar_ready |=> hn_mem_ar_valid && $stable(
      hn_mem_ar
  ));
  a_aw_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      hn_mem_aw_valid && !mem_hn_aw_ready |=> hn_mem_aw_valid && $stable(
      hn_mem_aw
  ));
  a_w_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      hn_mem_w_valid && !mem_hn_w_ready |=> hn_mem_w_valid && $stable(
      hn_mem_w
  ));

  // READS
  a_one_read_per_tracker :
  assert property (@(posedge clk) disable iff (!rst_n) (launch & reading_q) == '0);
  a_two_launches_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      dec_mem_rd_valid_s3 && trk_mem_rd_valid |-> dec_mem_rd_s3.trk != trk_mem_rd.trk);
  a_read_data_expected :
  assert property (@(posedge clk) disable iff (!rst_n) mem_hn_r_valid |-> reading_q[trk_slot(
      mem_hn_r.id
  )]);
  a_ar_burst :
  assert property (@(posedge clk) disable iff (!rst_n)
      hn_mem_ar_valid |-> hn_mem_ar.len == 8'd1 && hn_mem_ar.addr[LINE_OFFSET_W-1:0] == '0);

  // R and B are low in reset and never held after it, whatever the ports do
  a_r_never_held :
  assert property (@(posedge clk) hn_mem_r_ready == rst_n);
  a_b_never_held :
  assert property (@(posedge clk) hn_mem_b_ready == rst_n);

  // A forwardable pair is beat 0 followed at once by beat 1 of its tracker
  a_pair_beat_one_next :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_dp_rd_pair |-> mem_dp_rd_valid && !mem_dp_rd_beat
      ##1 mem_dp_rd_valid && mem_dp_rd_beat && (mem_dp_rd_trk == $past(
      mem_dp_rd_trk
  )));
  c_pair :
  cover property (@(posedge clk) disable iff (!rst_n) mem_dp_rd_pair);
  c_beats_apart :
  cover property (@(posedge clk) disable iff (!rst_n)
      mem_dp_rd_valid && !mem_dp_rd_beat && !mem_dp_rd_pair);

  // WRITES IN FLIGHT
  // At most two per tracker, from the request to the write response's edge register
  logic [NUM_TRK-1:0][1:0] writing_q;

  for (genvar t = 0; t < NUM_TRK; t++) begin : g_writing
    logic write_start;
    logic write_end;

    assign write_start = trk_mem_wr_valid && mem_trk_wr_ready && (trk_slot(
        trk_mem_wr.trk
    ) == trk_slot_t'(t));
    assign write_end = b_valid_q && (trk_slot(b_q.id) == trk_slot_t'(t));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) writing_q[t] <= '0;
      else writing_q[t] <= writing_q[t] + 2'(write_start) - 2'(write_end);
    end

    a_two_writes :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_start |-> (writing_q[t] < 2'd2) || write_end);
    a_response_expected :
    assert property (@(posedge clk) disable iff (!rst_n) write_end |-> writing_q[t] != 2'd0);
    // The slot turns a cycle after the request, when the line is recorded,
    // and the write's B never comes before that. A B in that cycle belongs to
    // the tracker's other write.
    logic recording;

    assign recording = wr_rec_valid_q && (trk_slot(wr_rec_trk_q) == trk_slot_t'(t));

    a_slots_in_step :
    assert property (@(posedge clk) disable iff (!rst_n)
        (wr_head_q[t] ^ wr_tail_q[t]) == (writing_q[t][0] ^ recording));
    a_line_recorded_before_b :
    assert property (@(posedge clk) disable iff (!rst_n)
        write_end && recording |-> writing_q[t] == 2'd2);
  end

  a_both_errors_reported :
  assert property (@(posedge clk) disable iff (!rst_n)
      mem_regs_err_both == (rd_err_report && wr_err_report));
  a_write_error_is_error :
  assert property (@(posedge clk) disable iff (!rst_n) mem_regs_err_write |-> mem_regs_err);
  c_two_writes :
  cover property (@(posedge clk) disable iff (!rst_n) |(writing_q &{NUM_TRK{2'b10}}));

  // WRITE DATA
  a_w_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n) dp_mem_wdata_valid |-> w_ready);

endmodule

bind ihn_memif ihn_memif_chk u_chk (.*);
