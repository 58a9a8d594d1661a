// Hookup of the accounting monitors to the unit ports they read.

// PORT ADAPTER
bind ihn_cport ihn_tb_acct_port_mon #(
    .PORT(PORT_ID)
) u_tb_acct_port_mon (
    .clk              (clk),
    .rst_n            (rst_n),
    .port_req_valid   (cl_hn_req_valid),
    .port_req         (cl_hn_req),
    .adapter_req_valid(cp_xbar_req_valid),
    .adapter_req      (cp_xbar_req),
    .adapter_req_ready(xbar_cp_req_ready),
    .port_rsp_valid   (hn_cl_rsp_valid),
    .port_rsp         (hn_cl_rsp),
    .port_dat_valid   (hn_cl_dat_valid),
    .port_dat         (hn_cl_dat),
    .port_dat_in_valid(cl_hn_dat_valid),
    .port_dat_in      (cl_hn_dat),
    .port_dat_in_credit(hn_cl_dat_credit),
    .adapter_dat_valid(cp_xbar_dat_valid),
    .adapter_dat_ready(xbar_cp_dat_ready)
);

// SLICE INPUT, CREDIT GRANTS AND ALLOCATION
bind ihn_slice ihn_tb_acct_slice_mon #(
    .SLICE(SLICE_ID)
) u_tb_acct_slice_mon (
    .clk        (clk),
    .rst_n      (rst_n),
    .input_valid(xbar_slc_req_valid),
    .input_req  (xbar_slc_req),
    .input_ready(slc_xbar_req_ready),
    .grant_valid(u_arb.arb_trk_rsp_valid),
    .grant_port (u_arb.arb_trk_rsp_port),
    .grant_rsp  (u_arb.arb_trk_rsp),
    .grant_ready(u_arb.trk_arb_rsp_ready),
    .alloc_valid(u_arb.arb_trk_alloc_valid),
    .alloc_req  (u_arb.arb_trk_alloc_req)
);

// TRACKER LIFETIME
bind ihn_slice ihn_tb_acct_trk_mon #(
    .SLICE(SLICE_ID)
) u_tb_acct_trk_mon (
    .clk              (clk),
    .rst_n            (rst_n),
    .alloc_valid      (u_tracker.arb_trk_alloc_valid),
    .alloc_idx        (u_tracker.arb_trk_alloc_idx),
    .alloc_req        (u_tracker.arb_trk_alloc_req),
    .free             (u_tracker.trk_arb_free),
    .rerun_valid      (u_tracker.trk_arb_rerun_valid),
    .rerun_idx        (u_tracker.trk_arb_rerun_idx),
    .rerun_ready      (u_tracker.arb_trk_rerun_ready),
    .start_valid      (u_tracker.dec_trk_start_s4.valid),
    .start_idx        (u_tracker.dec_trk_start_s4.trk),
    .start_replay     (u_tracker.dec_trk_start_s4.flow == ihn_trk_pkg::FLOW_REPLAY),
    .start_flow       (u_tracker.dec_trk_start_s4.flow),
    .sleep_valid      (u_hazard.haz_dec_sleep_s1 && u_hazard.sf_op_s1.valid),
    .sleep_idx        (u_hazard.sf_op_s1.trk),
    .wake             (u_hazard.haz_trk_wake),
    .mem_rd_s3_valid  (u_memif.dec_mem_rd_valid_s3),
    .mem_rd_s3_idx    (u_memif.dec_mem_rd_s3.trk),
    .mem_rd_valid     (u_memif.trk_mem_rd_valid),
    .mem_rd_idx       (u_memif.trk_mem_rd.trk),
    .mem_rd_done_valid(u_memif.mem_trk_rd_done_valid),
    .mem_rd_done_idx  (u_memif.mem_trk_rd_done.trk),
    .mem_wr_valid     (u_memif.trk_mem_wr_valid && u_memif.mem_trk_wr_ready),
    .mem_wr_idx       (u_memif.trk_mem_wr.trk),
    .mem_wr_done_valid(u_memif.mem_trk_wr_done_valid),
    .mem_wr_done_idx  (u_memif.mem_trk_wr_done.trk),
    .snp_s3_valid     (u_snoop.dec_snp_valid_s4),
    .snp_s3_idx       (u_snoop.dec_snp_s4.trk),
    .snp_valid        (u_snoop.trk_snp_req_valid && u_snoop.snp_trk_req_ready),
    .snp_idx          (u_snoop.trk_snp_req.trk),
    .snp_done_valid   (u_snoop.snp_trk_done_valid),
    .snp_done_idx     (u_snoop.snp_trk_done_idx),
    .send_valid       (u_datapath.trk_dp_send_valid && u_datapath.dp_trk_send_ready[u_datapath.trk_dp_send.port]),
    .send_idx         (u_datapath.trk_dp_send.trk),
    .send_done_valid  (u_datapath.dp_trk_send_done_valid),
    .send_done_idx    (u_datapath.dp_trk_send_done_idx),
    .fwd_valid        (u_datapath.trk_dp_fwd_ok),
    .fwd_idx          (u_datapath.trk_dp_fwd.trk),
    .fwd_done_valid   (u_datapath.dp_trk_fwd_done_valid),
    .fwd_done_idx     (u_datapath.dp_trk_fwd_done_idx),
    .rsp_valid        (u_tracker.slc_xbar_rsp_valid),
    .rsp              (u_tracker.slc_xbar_rsp),
    .rsp_ready        (u_tracker.xbar_slc_rsp_ready),
    .ack_valid        (u_tracker.xbar_trk_rsp_valid),
    .ack              (u_tracker.xbar_trk_rsp),
    .dat_valid        (u_datapath.dp_trk_dat_valid),
    .dat_idx          (u_datapath.dp_trk_dat.trk),
    .io_sent_valid    (u_datapath.dp_trk_io_sent_valid),
    .io_sent_idx      (u_datapath.dp_trk_io_sent_idx)
);
