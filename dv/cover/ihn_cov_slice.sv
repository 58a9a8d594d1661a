// Cover points of the specification's corner cases, seen at a slice's boundary.
module ihn_cov_slice
  import ihn_pkg::*;
(
    input logic                      clk,
    input logic                      rst_n,
    input logic      [NUM_PORTS-1:0] xbar_slc_req_valid,
    input creq_t     [NUM_PORTS-1:0] xbar_slc_req,
    input logic      [NUM_PORTS-1:0] slc_xbar_req_ready,
    input logic     [NUM_CPORTS-1:0] xbar_slc_rsp_valid,
    input rsp_in_t  [NUM_CPORTS-1:0] xbar_slc_rsp,
    input logic     [NUM_CPORTS-1:0] slc_xbar_snp_valid,
    input csnp_t    [NUM_CPORTS-1:0] slc_xbar_snp,
    input logic     [NUM_CPORTS-1:0] xbar_slc_snp_ready,
    input logic      [NUM_PORTS-1:0] slc_xbar_rsp_valid,
    input crsp_t     [NUM_PORTS-1:0] slc_xbar_rsp,
    input logic      [NUM_PORTS-1:0] xbar_slc_rsp_ready,
    input logic      [NUM_PORTS-1:0] slc_xbar_dat_valid,
    input cdat_t     [NUM_PORTS-1:0] slc_xbar_dat,
    input logic      [NUM_PORTS-1:0] xbar_slc_dat_ready,
    input slc_cfg_t                  regs_slc_cfg
);

  localparam int unsigned NUM_TXN = 2 ** TXN_W;

  // REQUESTS ACCEPTED AND NOT YET ANSWERED
  // Indexed by port and transaction ID. A RETRY ends a request, and its re-send
  // is accepted again.
  line_addr_t req_line[NUM_PORTS][NUM_TXN];
  op_e        req_op  [NUM_PORTS][NUM_TXN];
  logic       req_open[NUM_PORTS][NUM_TXN];

  // SNOOPS OF EACH TRACKER
  // The last snoop of a tracker to each port, with what its answer said
  line_addr_t snp_line     [NUM_TRK][NUM_CPORTS];
  logic       snp_sent     [NUM_TRK][NUM_CPORTS];
  logic       snp_unique   [NUM_TRK][NUM_CPORTS];
  logic       snp_dirty    [NUM_TRK][NUM_CPORTS];
  logic       snp_dirty_mei[NUM_TRK][NUM_CPORTS];  // SNP_UNIQUE to a port that cannot hold S
  logic       snp_waited   [NUM_TRK][NUM_CPORTS];  // a request to the snooped line arrived
  int unsigned snp_out[NUM_CPORTS];                // snoops sent and not yet answered
  cport_vec_t  domain_q;
  cport_vec_t  link_up_q;

  logic wb_cross;
  logic resend_granted;
  logic exit_snooped;
  logic binv_dirty_mei;
  logic io_partial_dirty;

  function automatic line_addr_t line_of(addr_t addr);
    return addr[ADDR_W-1:LINE_OFFSET_W];
  endfunction

  // A write-back of the line from the snooped port, waiting at the input or accepted
  function automatic logic wb_pending(int unsigned port, line_addr_t line);
    if (xbar_slc_req_valid[port] && !xbar_slc_req[port].give_back
        && xbar_slc_req[port].op == OP_WRITE_BACK
        && line_of(xbar_slc_req[port].addr) == line) begin
      return 1'b1;
    end
    for (int unsigned t = 0; t < NUM_TXN; t++) begin
      if (req_open[port][t] && req_op[port][t] == OP_WRITE_BACK && req_line[port][t] == line) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Another request to the line, accepted and not yet answered
  function automatic logic other_waiting(int unsigned port, int unsigned txn, line_addr_t line);
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      for (int unsigned t = 0; t < NUM_TXN; t++) begin
        if (req_open[p][t] && req_line[p][t] == line && !(p == port && t == txn)) begin
          return 1'b1;
        end
      end
    end
    return 1'b0;
  endfunction

  // EVENTS OF THIS CYCLE
  // Covers are sampled on the values before the update below, so each event is
  // computed here from the records of earlier cycles.
  always_comb begin
    wb_cross = 1'b0;
    resend_granted = 1'b0;
    exit_snooped = 1'b0;
    for (int unsigned q = 0; q < NUM_CPORTS; q++) begin
      if (slc_xbar_snp_valid[q] && xbar_slc_snp_ready[q]
          && wb_pending(q, line_of(slc_xbar_snp[q].addr))) begin
        wb_cross = 1'b1;
      end
      if (domain_q[q] && !regs_slc_cfg.domain[q] && regs_slc_cfg.link_up[q] && snp_out[q] != 0) begin
        exit_snooped = 1'b1;
      end
    end
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      if (xbar_slc_req_valid[p] && slc_xbar_req_ready[p] && xbar_slc_req[p].granted
          && !xbar_slc_req[p].give_back) begin
        resend_granted = 1'b1;
      end
    end
  end

  // A tracker answers its requester: was one of its snoops a back-invalidation
  // of a dirty MEI line with a request to that line waiting, or the dirty snoop
  // of a partial I/O write?
  always_comb begin
    binv_dirty_mei = 1'b0;
    io_partial_dirty = 1'b0;
    for (int unsigned p = 0; p < NUM_PORTS; p++) begin
      logic       answer;
      trk_idx_t   trk;
      txn_t       txn;
      answer = 1'b0;
      trk = '0;
      txn = '0;
      if (slc_xbar_dat_valid[p] && xbar_slc_dat_ready[p]) begin
        answer = 1'b1;
        trk = slc_xbar_dat[p].htag.trk;
        txn = slc_xbar_dat[p].txn;
      end else if (slc_xbar_rsp_valid[p] && xbar_slc_rsp_ready[p]
                   && slc_xbar_rsp[p].kind inside {RSPO_GRANT, RSPO_GO}) begin
        answer = 1'b1;
        trk = slc_xbar_rsp[p].htag.trk;
        txn = slc_xbar_rsp[p].txn;
      end
      if (answer && req_open[p][txn] && trk < NUM_TRK) begin
        for (int unsigned q = 0; q < NUM_CPORTS; q++) begin
          if (snp_sent[trk][q] && snp_dirty_mei[trk][q] && snp_line[trk][q] != req_line[p][txn]
              && (snp_waited[trk][q] || other_waiting(p, txn, snp_line[trk][q]))) begin
            binv_dirty_mei = 1'b1;
          end
          if (p >= NUM_CPORTS && req_op[p][txn] == OP_WRITE_PARTIAL && snp_sent[trk][q]
              && snp_dirty[trk][q] && snp_line[trk][q] == req_line[p][txn]) begin
            io_partial_dirty = 1'b1;
          end
        end
      end
    end
  end

  // RECORDS
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      domain_q <= '0;
      link_up_q <= '0;
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        for (int unsigned t = 0; t < NUM_TXN; t++) begin
          req_open[p][t] <= 1'b0;
        end
      end
      for (int unsigned k = 0; k < NUM_TRK; k++) begin
        for (int unsigned q = 0; q < NUM_CPORTS; q++) begin
          snp_sent[k][q] <= 1'b0;
        end
      end
      for (int unsigned q = 0; q < NUM_CPORTS; q++) begin
        snp_out[q] <= 0;
      end
    end else begin
      domain_q <= regs_slc_cfg.domain;
      link_up_q <= regs_slc_cfg.link_up;

      // A port whose link falls gets no answers to its requests
      for (int unsigned p = 0; p < NUM_CPORTS; p++) begin
        if (link_up_q[p] && !regs_slc_cfg.link_up[p]) begin
          for (int unsigned t = 0; t < NUM_TXN; t++) begin
            req_open[p][t] <= 1'b0;
          end
        end
      end

      // Answers end requests and the snoop records of their trackers
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (slc_xbar_rsp_valid[p] && xbar_slc_rsp_ready[p] && slc_xbar_rsp[p].kind != RSPO_CREDIT) begin
          req_open[p][slc_xbar_rsp[p].txn] <= 1'b0;
          if (slc_xbar_rsp[p].kind inside {RSPO_GRANT, RSPO_GO}) begin
            for (int unsigned q = 0; q < NUM_CPORTS; q++) begin
              snp_sent[slc_xbar_rsp[p].htag.trk][q] <= 1'b0;
            end
          end
        end
        if (slc_xbar_dat_valid[p] && xbar_slc_dat_ready[p]) begin
          req_open[p][slc_xbar_dat[p].txn] <= 1'b0;
          for (int unsigned q = 0; q < NUM_CPORTS; q++) begin
            snp_sent[slc_xbar_dat[p].htag.trk][q] <= 1'b0;
          end
        end
      end

      // Requests accepted
      for (int unsigned p = 0; p < NUM_PORTS; p++) begin
        if (xbar_slc_req_valid[p] && slc_xbar_req_ready[p] && !xbar_slc_req[p].give_back) begin
          req_open[p][xbar_slc_req[p].txn] <= 1'b1;
          req_op[p][xbar_slc_req[p].txn] <= xbar_slc_req[p].op;
          req_line[p][xbar_slc_req[p].txn] <= line_of(xbar_slc_req[p].addr);
        end
      end

      // A request arriving for a line that some tracker has snooped
      for (int unsigned k = 0; k < NUM_TRK; k++) begin
        for (int unsigned q = 0; q < NUM_CPORTS; q++) begin
          for (int unsigned p = 0; p < NUM_PORTS; p++) begin
            if (snp_sent[k][q] && xbar_slc_req_valid[p] && !xbar_slc_req[p].give_back
                && line_of(xbar_slc_req[p].addr) == snp_line[k][q]) begin
              snp_waited[k][q] <= 1'b1;
            end
          end
        end
      end

      // Snoop answers. A port whose link is down is answered for inside the block.
      for (int unsigned q = 0; q < NUM_CPORTS; q++) begin
        logic sent;
        logic answered;
        sent = slc_xbar_snp_valid[q] && xbar_slc_snp_ready[q];
        answered = xbar_slc_rsp_valid[q] && xbar_slc_rsp[q].kind == RSPI_SNP_RESP;
        if (!regs_slc_cfg.link_up[q]) begin
          snp_out[q] <= 0;
        end else if (sent && !answered) begin
          snp_out[q] <= snp_out[q] + 1;
        end else if (answered && !sent && snp_out[q] != 0) begin
          snp_out[q] <= snp_out[q] - 1;
        end
        if (answered && xbar_slc_rsp[q].htag.trk < NUM_TRK && xbar_slc_rsp[q].dirty) begin
          snp_dirty[xbar_slc_rsp[q].htag.trk][q] <= 1'b1;
          snp_dirty_mei[xbar_slc_rsp[q].htag.trk][q] <= snp_unique[xbar_slc_rsp[q].htag.trk][q]
                                                          && !regs_slc_cfg.policy[q].can_hold_s;
        end
        if (sent && slc_xbar_snp[q].htag.trk < NUM_TRK) begin
          snp_sent[slc_xbar_snp[q].htag.trk][q] <= 1'b1;
          snp_line[slc_xbar_snp[q].htag.trk][q] <= line_of(slc_xbar_snp[q].addr);
          snp_unique[slc_xbar_snp[q].htag.trk][q] <= slc_xbar_snp[q].op == SNP_UNIQUE;
          snp_dirty[slc_xbar_snp[q].htag.trk][q] <= 1'b0;
          snp_dirty_mei[slc_xbar_snp[q].htag.trk][q] <= 1'b0;
          snp_waited[slc_xbar_snp[q].htag.trk][q] <= 1'b0;
        end
      end
    end
  end

  // COVER POINTS
  c_wb_snoop_cross :
  cover property (@(posedge clk) disable iff (!rst_n) wb_cross);
  c_binv_dirty_mei_wait :
  cover property (@(posedge clk) disable iff (!rst_n) binv_dirty_mei);
  c_io_partial_dirty :
  cover property (@(posedge clk) disable iff (!rst_n) io_partial_dirty);
  c_exit_snoops_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) exit_snooped);
  c_resend_granted :
  cover property (@(posedge clk) disable iff (!rst_n) resend_granted);

endmodule

bind ihn_slice ihn_cov_slice u_cov_slice (.*);
