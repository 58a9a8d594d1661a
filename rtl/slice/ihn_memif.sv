// AXI4 master of one slice: line reads to the data path, write-backs from the line buffer.
module ihn_memif
  import ihn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Reads, always accepted
    input logic     dec_mem_rd_valid_s3,
    input mem_req_t dec_mem_rd_s3,
    input logic     trk_mem_rd_valid,
    input mem_req_t trk_mem_rd,

    output logic      mem_trk_rd_done_valid,
    output mem_done_t mem_trk_rd_done,

    // Writes
    input  logic      trk_mem_wr_valid,
    input  mem_req_t  trk_mem_wr,
    output logic      mem_trk_wr_ready,
    output logic      mem_trk_wr_done_valid,
    output mem_done_t mem_trk_wr_done,

    // Read data to the ports or the read buffer
    output logic     mem_dp_rd_valid,
    output trk_idx_t mem_dp_rd_trk,
    output logic     mem_dp_rd_beat,
    output logic     mem_dp_rd_pair,   // beat 0 with beat 1 on R now, both OKAY
    output data_t    mem_dp_rd_data,

    // Write data out of the line buffer, one cycle after the request
    output logic     mem_dp_wdata_req_valid,
    output trk_idx_t mem_dp_wdata_req_trk,
    output logic     mem_dp_wdata_req_beat,
    input  logic     dp_mem_wdata_req_ready,
    input  logic     dp_mem_wdata_valid,
    input  data_t    dp_mem_wdata,
    input  byte_en_t dp_mem_wdata_strb,

    // AXI4 master
    output logic    hn_mem_aw_valid,
    output mem_ax_t hn_mem_aw,
    input  logic    mem_hn_aw_ready,
    output logic    hn_mem_w_valid,
    output mem_w_t  hn_mem_w,
    input  logic    mem_hn_w_ready,
    input  logic    mem_hn_b_valid,
    input  mem_b_t  mem_hn_b,
    output logic    hn_mem_b_ready,
    output logic    hn_mem_ar_valid,
    output mem_ax_t hn_mem_ar,
    input  logic    mem_hn_ar_ready,
    input  logic    mem_hn_r_valid,
    input  mem_r_t  mem_hn_r,
    output logic    hn_mem_r_ready,

    output logic      mem_regs_err,
    output axi_resp_e mem_regs_err_resp,
    output addr_t     mem_regs_err_addr,
    output logic      mem_regs_read,
    output logic      mem_regs_write,
    output logic      mem_regs_err_write,
    output logic      mem_regs_err_both  // errors on R and B in the same cycle
);

  localparam int unsigned WR_QUEUE_DEPTH = 4;
  localparam int unsigned AR_QUEUE_DEPTH = 2;
  localparam int unsigned W_QUEUE_DEPTH = 4;
  localparam int unsigned W_COUNT_W = $clog2(W_QUEUE_DEPTH + 1);

  // Every access is one line: two 32-byte beats of INCR from the line base
  function automatic mem_ax_t line_burst(mem_req_t req);
    return
    '{
        id: req.trk,
        addr: {req.line, LINE_OFFSET_W'(0)},
        len: 8'd1,
        size: AXI_SIZE_32B,
        burst: AXI_BURST_INCR
    }
    ;
  endfunction

  // READ ADDRESS
  // A read goes straight into the AR queue when nothing waits; otherwise it
  // parks as a pending bit of its tracker, since every tracker has at most one read.
  // The queue is the AR output register. Its room comes from its own count, so
  // AR ready reaches only the queue's pointers and the pending logic never sees it.
  trk_vec_t                         rd_pend_q;
  trk_vec_t                         rd_pend_set;
  trk_vec_t                         rd_pend_clr;
  line_addr_t                       rd_line_q    [NUM_TRK];

  logic                             ar_room;
  logic                             ar_load;
  logic                             ar_push;
  mem_req_t                         ar_req;
  logic                             ar_load_pend;
  logic                             ar_load_dec;
  logic                             ar_load_trk;
  mem_req_t                         ar_req_d;

  logic                             pend_any;
  trk_vec_t                         pend_grant;
  trk_slot_t                        pend_slot;
  line_addr_t                       pend_line;

  // PENDING PICK
  // Round robin over the pending reads. The mask of trackers after the last
  // one taken is decoded when the pick is loaded and held in flops, so the
  // pick starts from a register.
  trk_vec_t pend_above_q;
  trk_vec_t pend_above_d;

  always_comb begin
    for (int unsigned t = 0; t < NUM_TRK; t++) begin
      pend_above_d[t] = trk_slot_t'(t) > pend_slot;
    end
  end

  ihn_rr_pick #(
      .N(NUM_TRK)
  ) u_pend_pick (
      .req   (rd_pend_q),
      .above (pend_above_q),
      .found (pend_any),
      .idx   (pend_slot),
      .onehot(pend_grant)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_above_q <= '0;
    end else if (ar_load_pend) begin
      pend_above_q <= pend_above_d;
    end
  end

  // The line is read by the one-hot grant, beside the encode
  always_comb begin
    pend_line = '0;
    for (int unsigned t = 0; t < NUM_TRK; t++) begin
      pend_line = pend_line | (pend_grant[t] ? rd_line_q[t] : '0);
    end
  end
  assign ar_load = ar_room;
  assign ar_load_pend = ar_load && pend_any;
  assign ar_load_dec = ar_load && !pend_any && dec_mem_rd_valid_s3;
  assign ar_load_trk = ar_load && !pend_any && !dec_mem_rd_valid_s3 && trk_mem_rd_valid;

  always_comb begin
    ar_req_d = '0;
    if (pend_any) begin
      ar_req_d.trk  = trk_idx_t'(pend_slot);
      ar_req_d.line = pend_line;
    end else if (dec_mem_rd_valid_s3) begin
      ar_req_d = dec_mem_rd_s3;
    end else begin
      ar_req_d = trk_mem_rd;
    end
  end

  always_comb begin
    rd_pend_set = '0;
    rd_pend_clr = '0;
    if (dec_mem_rd_valid_s3 && !ar_load_dec) begin
      rd_pend_set[trk_slot(dec_mem_rd_s3.trk)] = 1'b1;
    end
    if (trk_mem_rd_valid && !ar_load_trk) begin
      rd_pend_set[trk_slot(trk_mem_rd.trk)] = 1'b1;
    end
    // The one-hot grant clears the bit, to keep the encode and decode off the loop
    if (ar_load_pend) begin
      rd_pend_clr = pend_grant;
    end
  end

  // The grant is one-hot whenever a pending read loads, so the load itself
  // stands for the clear in the enable, which keeps a reduction of the grant
  // off the pick path.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_pend_q <= '0;
    end else if (|rd_pend_set || ar_load_pend) begin
      rd_pend_q <= (rd_pend_q & ~rd_pend_clr) | rd_pend_set;
    end
  end

  for (genvar t = 0; t < NUM_TRK; t++) begin : g_rd_line
    logic rd_line_en;

    assign rd_line_en = (dec_mem_rd_valid_s3 && dec_mem_rd_s3.trk == trk_idx_t'(t))
        || (trk_mem_rd_valid && trk_mem_rd.trk == trk_idx_t'(t));

    always_ff @(posedge clk) begin
      if (rd_line_en) begin
        rd_line_q[t] <= (dec_mem_rd_valid_s3 && dec_mem_rd_s3.trk == trk_idx_t'(t)) ?
            dec_mem_rd_s3.line : trk_mem_rd.line;
      end
    end
  end

  assign ar_push = ar_load_pend || ar_load_dec || ar_load_trk;

  ihn_fifo #(
      .WIDTH($bits(mem_req_t)),
      .DEPTH(AR_QUEUE_DEPTH)
  ) u_ar_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_push),
      .in_ready (ar_room),
      .in_data  (ar_req_d),
      .out_valid(hn_mem_ar_valid),
      .out_ready(mem_hn_ar_ready),
      .out_data (ar_req),
      .count    ()
  );

  assign hn_mem_ar = line_burst(ar_req);

  // READ DATA
  // Beats are registered at the edge (r0) and once more (r1), and always taken
  // by the data path, so R never waits once the slice is out of reset. The pair
  // check compares r1 with r0, so no input reaches the forwarding decision.
  logic     r_in_valid_q;
  mem_r_t   r_in_q;
  logic     r_valid_q;
  mem_r_t   r_q;
  trk_vec_t r_beat_q;  // second beat expected next
  trk_vec_t r_err_q;
  logic     r_err;

  // R and B are refused while the slice is in reset, so both readies follow its
  // synchronized reset
  assign hn_mem_r_ready = rst_n;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_in_valid_q <= 1'b0;
      r_valid_q    <= 1'b0;
    end else begin
      r_in_valid_q <= mem_hn_r_valid;
      r_valid_q    <= r_in_valid_q;
    end
  end

  always_ff @(posedge clk) begin
    if (mem_hn_r_valid) begin
      r_in_q <= mem_hn_r;
    end
    if (r_in_valid_q) begin
      r_q <= r_in_q;
    end
  end

  assign r_err = (r_q.resp != AXI_OKAY);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_beat_q <= '0;
      r_err_q  <= '0;
    end else if (r_valid_q) begin
      r_beat_q[trk_slot(r_q.id)] <= !r_q.last;
      r_err_q[trk_slot(r_q.id)]  <= !r_q.last && (r_err_q[trk_slot(r_q.id)] || r_err);
    end
  end

  assign mem_dp_rd_valid = r_valid_q;
  assign mem_dp_rd_trk = r_q.id;
  assign mem_dp_rd_beat = r_beat_q[trk_slot(r_q.id)];
  assign mem_dp_rd_data = r_q.data;

  // A line may be forwarded only when it is whole and clean at beat 0
  assign mem_dp_rd_pair = r_valid_q && !mem_dp_rd_beat && !r_err && r_in_valid_q
      && (r_in_q.id == r_q.id) && r_in_q.last && (r_in_q.resp == AXI_OKAY);

  assign mem_trk_rd_done_valid = r_valid_q && r_q.last;
  assign mem_trk_rd_done = '{trk: r_q.id, err: r_err_q[trk_slot(r_q.id)] || r_err};

  // WRITE REQUESTS
  logic     wr_req_valid;
  trk_idx_t wr_req_trk;
  logic     wr_req_pop;
  logic     aw_push;
  logic     aw_ready;
  logic     job_ready;

  assign mem_trk_wr_ready = aw_ready && job_ready;
  assign aw_push = trk_mem_wr_valid && mem_trk_wr_ready;

  // Address channel
  mem_req_t aw_req;

  ihn_fifo #(
      .WIDTH($bits(mem_req_t)),
      .DEPTH(WR_QUEUE_DEPTH)
  ) u_aw_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_push),
      .in_ready (aw_ready),
      .in_data  (trk_mem_wr),
      .out_valid(hn_mem_aw_valid),
      .out_ready(mem_hn_aw_ready),
      .out_data (aw_req),
      .count    ()
  );

  assign hn_mem_aw = line_burst(aw_req);

  // Data fetch jobs, one per line, two line-buffer reads each
  ihn_fifo #(
      .WIDTH(TRK_IDX_W),
      .DEPTH(WR_QUEUE_DEPTH)
  ) u_job_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_push),
      .in_ready (job_ready),
      .in_data  (trk_mem_wr.trk),
      .out_valid(wr_req_valid),
      .out_ready(wr_req_pop),
      .out_data (wr_req_trk),
      .count    ()
  );

  // Line addresses of the writes in flight, for the error record. A tracker has
  // at most two writes out, and AXI answers one ID in order, so each tracker keeps
  // two slots used in turn.
  line_addr_t wr_line_even_q[NUM_TRK];
  line_addr_t wr_line_odd_q[NUM_TRK];
  trk_vec_t wr_tail_q;  // slot of the tracker's next write
  trk_vec_t wr_head_q;  // slot of its oldest write
  trk_vec_t wr_tail_flip;
  trk_vec_t wr_head_flip;

  // The line of a new write is recorded a cycle after its request, so the
  // tracker's write pick does not reach the line slots of every tracker in one
  // cycle. Its B is registered three cycles after the request at the earliest
  // (AW queue, memory, B edge register).
  logic       wr_rec_valid_q;
  trk_idx_t   wr_rec_trk_q;
  line_addr_t wr_rec_line_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_rec_valid_q <= 1'b0;
    end else begin
      wr_rec_valid_q <= aw_push;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_push) begin
      wr_rec_trk_q  <= trk_mem_wr.trk;
      wr_rec_line_q <= trk_mem_wr.line;
    end
  end

  // WRITE RESPONSE INPUT
  // B is registered at the edge, so write done and the error record take it a
  // cycle after the handshake.
  logic   b_valid_q;
  mem_b_t b_q;

  assign hn_mem_b_ready = rst_n;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_valid_q <= 1'b0;
    end else begin
      b_valid_q <= mem_hn_b_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (mem_hn_b_valid) begin
      b_q <= mem_hn_b;
    end
  end

  always_comb begin
    wr_tail_flip = '0;
    wr_head_flip = '0;
    if (wr_rec_valid_q) begin
      wr_tail_flip[trk_slot(wr_rec_trk_q)] = 1'b1;
    end
    if (b_valid_q) begin
      wr_head_flip[trk_slot(b_q.id)] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_tail_q <= '0;
      wr_head_q <= '0;
    end else if (|wr_tail_flip || |wr_head_flip) begin
      wr_tail_q <= wr_tail_q ^ wr_tail_flip;
      wr_head_q <= wr_head_q ^ wr_head_flip;
    end
  end

  for (genvar t = 0; t < NUM_TRK; t++) begin : g_wr_line
    logic wr_line_even_en;
    logic wr_line_odd_en;

    assign wr_line_even_en = wr_tail_flip[t] && !wr_tail_q[t];
    assign wr_line_odd_en  = wr_tail_flip[t] && wr_tail_q[t];

    always_ff @(posedge clk) begin
      if (wr_line_even_en) begin
        wr_line_even_q[t] <= wr_rec_line_q;
      end
      if (wr_line_odd_en) begin
        wr_line_odd_q[t] <= wr_rec_line_q;
      end
    end
  end

  line_addr_t b_line;

  assign b_line = wr_head_q[trk_slot(
      b_q.id
  )] ? wr_line_odd_q[trk_slot(
      b_q.id
  )] : wr_line_even_q[trk_slot(
      b_q.id
  )];

  // WRITE DATA
  // A beat is requested only when the W queue has room for it and every beat in flight.
  logic                   fetch_beat_q;
  logic                   fetch;
  logic                   fetch_valid_q;
  logic                   fetch_last_q;
  logic   [W_COUNT_W-1:0] w_count;
  logic                   w_room;
  // verilator lint_off UNUSEDSIGNAL
  logic                   w_ready;  // always high by w_room, checked by assertion
  // verilator lint_on UNUSEDSIGNAL
  mem_w_t                 w_in;

  assign w_room = (w_count + W_COUNT_W'(fetch_valid_q)) < W_COUNT_W'(W_QUEUE_DEPTH);
  assign mem_dp_wdata_req_valid = wr_req_valid && w_room;
  assign mem_dp_wdata_req_trk = wr_req_trk;
  assign mem_dp_wdata_req_beat = fetch_beat_q;
  assign fetch = mem_dp_wdata_req_valid && dp_mem_wdata_req_ready;
  assign wr_req_pop = fetch && fetch_beat_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_beat_q <= 1'b0;
    end else if (fetch) begin
      fetch_beat_q <= !fetch_beat_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid_q <= 1'b0;
      fetch_last_q  <= 1'b0;
    end else begin
      fetch_valid_q <= fetch;
      fetch_last_q  <= fetch && fetch_beat_q;
    end
  end

  assign w_in = '{data: dp_mem_wdata, strb: dp_mem_wdata_strb, last: fetch_last_q};

  ihn_fifo #(
      .WIDTH($bits(mem_w_t)),
      .DEPTH(W_QUEUE_DEPTH)
  ) u_w_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (dp_mem_wdata_valid),
      .in_ready (w_ready),
      .in_data  (w_in),
      .out_valid(hn_mem_w_valid),
      .out_ready(mem_hn_w_ready),
      .out_data (hn_mem_w),
      .count    (w_count)
  );

  // WRITE RESPONSE
  logic b_err;

  assign b_err = (b_q.resp != AXI_OKAY);
  assign mem_trk_wr_done_valid = b_valid_q;
  assign mem_trk_wr_done = '{trk: b_q.id, err: b_err};

  // TRAFFIC EVENTS
  // The counters take the address handshakes a cycle late, so the ready inputs
  // end at these flops.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mem_regs_read  <= 1'b0;
      mem_regs_write <= 1'b0;
    end else begin
      mem_regs_read  <= hn_mem_ar_valid && mem_hn_ar_ready;
      mem_regs_write <= hn_mem_aw_valid && mem_hn_aw_ready;
    end
  end

  // ERROR RECORD
  // Errors on R and B in one cycle are both reported, the read given whole and
  // the write as a second error, so the record sets its overflow flag.
  logic rd_err_report;
  logic wr_err_report;

  assign rd_err_report = r_valid_q && r_err;
  assign wr_err_report = b_valid_q && b_err;

  always_comb begin
    mem_regs_err = rd_err_report || wr_err_report;
    mem_regs_err_write = !rd_err_report && wr_err_report;
    mem_regs_err_both = rd_err_report && wr_err_report;
    mem_regs_err_resp = AXI_OKAY;
    mem_regs_err_addr = '0;
    if (rd_err_report) begin
      mem_regs_err_resp = r_q.resp;
      mem_regs_err_addr = {rd_line_q[trk_slot(r_q.id)], LINE_OFFSET_W'(0)};
    end else if (wr_err_report) begin
      mem_regs_err_resp = b_q.resp;
      mem_regs_err_addr = {b_line, LINE_OFFSET_W'(0)};
    end
  end

endmodule
