// Splits the lifetime of each tracker of one slice into the parts of its flow.
module ihn_tb_acct_trk_mon
  import ihn_pkg::*;
  import ihn_tb_acct_pkg::*;
#(
    parameter int unsigned SLICE = 0
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       alloc_valid,
    input trk_idx_t                   alloc_idx,
    input creq_t                      alloc_req,
    input trk_vec_t                   free,
    input logic                       rerun_valid,
    input trk_idx_t                   rerun_idx,
    input logic                       rerun_ready,
    input logic                       start_valid,  // flow start in s4
    input trk_idx_t                   start_idx,
    input logic                       start_replay,  // the start is a replay on a locked set
    input logic     [3:0]             start_flow,
    input logic                       sleep_valid,  // request put to sleep in s1
    input trk_idx_t                   sleep_idx,
    input trk_vec_t                   wake,
    input logic                       mem_rd_s3_valid,
    input trk_idx_t                   mem_rd_s3_idx,
    input logic                       mem_rd_valid,
    input trk_idx_t                   mem_rd_idx,
    input logic                       mem_rd_done_valid,
    input trk_idx_t                   mem_rd_done_idx,
    input logic                       mem_wr_valid,
    input trk_idx_t                   mem_wr_idx,
    input logic                       mem_wr_done_valid,
    input trk_idx_t                   mem_wr_done_idx,
    input logic                       snp_s3_valid,
    input trk_idx_t                   snp_s3_idx,
    input logic                       snp_valid,
    input trk_idx_t                   snp_idx,
    input logic                       snp_done_valid,
    input trk_idx_t                   snp_done_idx,
    input logic                       send_valid,  // line send taken by the data path
    input trk_idx_t                   send_idx,
    input logic                       send_done_valid,
    input trk_idx_t                   send_done_idx,
    input logic                       fwd_valid,  // memory data forwarded
    input trk_idx_t                   fwd_idx,
    input logic                       fwd_done_valid,
    input trk_idx_t                   fwd_done_idx,
    input logic     [NUM_PORTS-1:0]   rsp_valid,  // responses leaving the slice
    input crsp_t    [NUM_PORTS-1:0]   rsp,
    input logic     [NUM_PORTS-1:0]   rsp_ready,
    input logic     [NUM_CPORTS-1:0]  ack_valid,  // responses arriving at the tracker
    input rsp_in_t  [NUM_CPORTS-1:0]  ack,
    input logic                       dat_valid,  // inbound data beat landed
    input trk_idx_t                   dat_idx,
    input logic     [NUM_IOPORTS-1:0] io_sent_valid,  // read data taken by an I/O bridge
    input trk_idx_t [NUM_IOPORTS-1:0] io_sent_idx
);

  bit          alive     [NUM_TRK];
  bit          counted   [NUM_TRK];
  int          qos       [NUM_TRK];
  int          flow      [NUM_TRK];
  bit          in_pipe   [NUM_TRK];
  bit          asleep    [NUM_TRK];
  bit          mem_rd    [NUM_TRK];
  bit          mem_wr    [NUM_TRK];
  int          snoops    [NUM_TRK];
  bit          sending   [NUM_TRK];
  bit          forwarding[NUM_TRK];
  int unsigned gap       [NUM_TRK];
  int unsigned part      [NUM_TRK][NUM_LIFE_PARTS];
  bit          free_prev [NUM_TRK];

  // Events of this cycle per tracker, by the part they close
  bit          event_part[NUM_TRK][NUM_LIFE_PARTS];

  function automatic void note(trk_idx_t idx, life_part_e kind);
    if (idx < NUM_TRK) event_part[idx][kind] = 1'b1;
  endfunction

  always @(posedge clk) begin
    if (!enabled || rst_n !== 1'b1) begin
      alive = '{default: 1'b0};
      free_prev = '{default: 1'b1};
    end else begin
      event_part = '{default: '{default: 1'b0}};

      // TRACKER FREE
      for (int i = 0; i < NUM_TRK; i++) begin
        if (alive[i] && free[i] === 1'b1 && !free_prev[i]) begin
          part[i][LIFE_OTHER] += gap[i];
          if (counted[i]) close_life(qos[i], SLICE, flow[i], part[i]);
          alive[i] = 1'b0;
        end
        free_prev[i] = (free[i] === 1'b1);
      end

      // ALLOCATION
      if (alloc_valid === 1'b1) begin
        automatic int i = int'(alloc_idx);
        alive[i] = 1'b1;
        counted[i] = ihn_tb_pkg::measure;
        qos[i] = int'(alloc_req.qos);
        flow[i] = -1;
        in_pipe[i] = 1'b1;
        asleep[i] = 1'b0;
        mem_rd[i] = 1'b0;
        mem_wr[i] = 1'b0;
        snoops[i] = 0;
        sending[i] = 1'b0;
        forwarding[i] = 1'b0;
        gap[i] = 0;
        part[i] = '{default: 0};
      end

      // STARTS
      if (rerun_valid === 1'b1 && rerun_ready === 1'b1) begin
        in_pipe[rerun_idx] = 1'b1;
        asleep[rerun_idx] = 1'b0;
      end
      if (sleep_valid === 1'b1) begin
        in_pipe[sleep_idx] = 1'b0;
        asleep[sleep_idx] = 1'b1;
      end
      if (start_valid === 1'b1) begin
        in_pipe[start_idx] = 1'b0;
        if (start_replay === 1'b1) asleep[start_idx] = 1'b1;
        flow[start_idx] = int'(start_flow);
        note(start_idx, LIFE_PIPE);
      end
      if (mem_rd_s3_valid === 1'b1) begin
        mem_rd[mem_rd_s3_idx] = 1'b1;
        note(mem_rd_s3_idx, LIFE_MEMORY);
      end
      if (mem_rd_valid === 1'b1) begin
        mem_rd[mem_rd_idx] = 1'b1;
        note(mem_rd_idx, LIFE_MEMORY);
      end
      if (mem_wr_valid === 1'b1) begin
        mem_wr[mem_wr_idx] = 1'b1;
        note(mem_wr_idx, LIFE_MEMORY);
      end
      if (snp_s3_valid === 1'b1) begin
        snoops[snp_s3_idx]++;
        note(snp_s3_idx, LIFE_SNOOP);
      end
      if (snp_valid === 1'b1) begin
        snoops[snp_idx]++;
        note(snp_idx, LIFE_SNOOP);
      end
      if (send_valid === 1'b1) begin
        sending[send_idx] = 1'b1;
        note(send_idx, LIFE_SEND);
      end
      if (fwd_valid === 1'b1) begin
        forwarding[fwd_idx] = 1'b1;
        note(fwd_idx, LIFE_SEND);
      end
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (rsp_valid[p] === 1'b1 && rsp_ready[p] === 1'b1 && rsp[p].kind != RSPO_RETRY &&
            rsp[p].kind != RSPO_CREDIT) begin
          note(rsp[p].htag.trk, LIFE_SEND);
        end
      end
      for (int p = 0; p < NUM_CPORTS; p++) begin
        if (ack_valid[p] === 1'b1 && ack[p].kind == RSPI_COMP_ACK && ack[p].htag.slice == SLICE) begin
          note(ack[p].htag.trk, LIFE_ACK);
        end
      end
      if (dat_valid === 1'b1) note(dat_idx, LIFE_DATA);
      for (int p = 0; p < NUM_IOPORTS; p++) begin
        if (io_sent_valid[p] === 1'b1) note(io_sent_idx[p], LIFE_SEND);
      end
      for (int i = 0; i < NUM_TRK; i++) begin
        if (wake[i] === 1'b1) asleep[i] = 1'b0;
      end
      if (mem_rd_done_valid === 1'b1) note(mem_rd_done_idx, LIFE_MEMORY);
      if (mem_wr_done_valid === 1'b1) note(mem_wr_done_idx, LIFE_MEMORY);
      if (snp_done_valid === 1'b1) note(snp_done_idx, LIFE_SNOOP);
      if (send_done_valid === 1'b1) note(send_done_idx, LIFE_SEND);
      if (fwd_done_valid === 1'b1) note(fwd_done_idx, LIFE_SEND);

      // ATTRIBUTION OF THIS CYCLE
      // A cycle with no outstanding activity waits for whatever the tracker does next, so it is
      // held back and given to the part of the next event.
      for (int i = 0; i < NUM_TRK; i++) begin
        if (alive[i]) begin
          automatic int kind = -1;
          automatic int closing = -1;
          if (event_part[i][LIFE_SNOOP]) closing = LIFE_SNOOP;
          else if (event_part[i][LIFE_MEMORY]) closing = LIFE_MEMORY;
          else if (event_part[i][LIFE_SEND]) closing = LIFE_SEND;
          else if (event_part[i][LIFE_ACK]) closing = LIFE_ACK;
          else if (event_part[i][LIFE_DATA]) closing = LIFE_DATA;
          if (in_pipe[i]) kind = LIFE_PIPE;
          else if (asleep[i]) kind = LIFE_SLEEP;
          else if (snoops[i] > 0) kind = LIFE_SNOOP;
          else if (mem_rd[i] || mem_wr[i]) kind = LIFE_MEMORY;
          else if (sending[i] || forwarding[i]) kind = LIFE_SEND;
          else if (event_part[i][LIFE_PIPE]) kind = LIFE_PIPE;
          else if (closing >= 0) kind = closing;
          if (gap[i] != 0 && closing == LIFE_DATA) begin
            // Split at the first beat's arrival at the port
            automatic longint now = longint'(ihn_tb_pkg::cycle);
            automatic longint path = now - dat_at_port[SLICE][i];
            if (path < 0) path = 0;
            if (path > longint'(gap[i])) path = longint'(gap[i]);
            part[i][LIFE_INPATH] += int'(path);
            part[i][LIFE_DATA] += gap[i] - int'(path);
            gap[i] = 0;
          end else if (gap[i] != 0 && closing >= 0) begin
            part[i][closing] += gap[i];
            gap[i] = 0;
          end
          if (kind >= 0) part[i][kind]++;
          else gap[i]++;
        end
      end

      // ENDS
      if (mem_rd_done_valid === 1'b1) mem_rd[mem_rd_done_idx] = 1'b0;
      if (mem_wr_done_valid === 1'b1) mem_wr[mem_wr_done_idx] = 1'b0;
      if (snp_done_valid === 1'b1 && snoops[snp_done_idx] > 0) snoops[snp_done_idx]--;
      if (send_done_valid === 1'b1) sending[send_done_idx] = 1'b0;
      if (fwd_done_valid === 1'b1) forwarding[fwd_done_idx] = 1'b0;
    end
  end

endmodule
