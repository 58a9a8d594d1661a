// Unit test of the memory interface: write order and data, and the line of every memory error.
module tb_memif;
  import ihn_pkg::*;

  localparam int unsigned CYCLES = 40000;
  localparam int unsigned MAX_REPORTS = 20;
  localparam int unsigned ERROR_PCT = 15;

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // DUT
  logic      dec_rd_valid;
  mem_req_t  dec_rd;
  logic      trk_rd_valid;
  mem_req_t  trk_rd;
  logic      rd_done_valid;
  mem_done_t rd_done;
  logic      wr_valid;
  mem_req_t  wr;
  logic      wr_ready;
  logic      wr_done_valid;
  mem_done_t wr_done;
  logic      dp_rd_valid;
  trk_idx_t  dp_rd_trk;
  logic      dp_rd_beat;
  data_t     dp_rd_data;
  logic      wdata_req_valid;
  trk_idx_t  wdata_req_trk;
  logic      wdata_req_beat;
  logic      wdata_req_ready;
  logic      wdata_valid;
  data_t     wdata;
  byte_en_t  wdata_strb;
  logic      aw_valid;
  mem_ax_t   aw;
  logic      aw_ready;
  logic      w_valid;
  mem_w_t    w;
  logic      w_ready;
  logic      b_valid;
  mem_b_t    b;
  logic      b_ready;
  logic      ar_valid;
  mem_ax_t   ar;
  logic      ar_ready;
  logic      r_valid;
  mem_r_t    r;
  logic      r_ready;
  logic      err;
  axi_resp_e err_resp;
  addr_t     err_addr;
  logic      regs_read;
  logic      regs_write;
  logic      err_write;
  logic      err_both;

  ihn_memif u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .dec_mem_rd_valid_s3   (dec_rd_valid),
      .dec_mem_rd_s3         (dec_rd),
      .trk_mem_rd_valid      (trk_rd_valid),
      .trk_mem_rd            (trk_rd),
      .mem_trk_rd_done_valid (rd_done_valid),
      .mem_trk_rd_done       (rd_done),
      .trk_mem_wr_valid      (wr_valid),
      .trk_mem_wr            (wr),
      .mem_trk_wr_ready      (wr_ready),
      .mem_trk_wr_done_valid (wr_done_valid),
      .mem_trk_wr_done       (wr_done),
      .mem_dp_rd_valid       (dp_rd_valid),
      .mem_dp_rd_trk         (dp_rd_trk),
      .mem_dp_rd_beat        (dp_rd_beat),
      .mem_dp_rd_pair        (),
      .mem_dp_rd_data        (dp_rd_data),
      .mem_dp_wdata_req_valid(wdata_req_valid),
      .mem_dp_wdata_req_trk  (wdata_req_trk),
      .mem_dp_wdata_req_beat (wdata_req_beat),
      .dp_mem_wdata_req_ready(wdata_req_ready),
      .dp_mem_wdata_valid    (wdata_valid),
      .dp_mem_wdata          (wdata),
      .dp_mem_wdata_strb     (wdata_strb),
      .hn_mem_aw_valid       (aw_valid),
      .hn_mem_aw             (aw),
      .mem_hn_aw_ready       (aw_ready),
      .hn_mem_w_valid        (w_valid),
      .hn_mem_w              (w),
      .mem_hn_w_ready        (w_ready),
      .mem_hn_b_valid        (b_valid),
      .mem_hn_b              (b),
      .hn_mem_b_ready        (b_ready),
      .hn_mem_ar_valid       (ar_valid),
      .hn_mem_ar             (ar),
      .mem_hn_ar_ready       (ar_ready),
      .mem_hn_r_valid        (r_valid),
      .mem_hn_r              (r),
      .hn_mem_r_ready        (r_ready),
      .mem_regs_err          (err),
      .mem_regs_err_resp     (err_resp),
      .mem_regs_err_addr     (err_addr),
      .mem_regs_read         (regs_read),
      .mem_regs_write        (regs_write),
      .mem_regs_err_write    (err_write),
      .mem_regs_err_both     (err_both)
  );

  // REPORTS
  int unsigned errors = 0;

  function automatic void report(string message);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $error("[cycle %0d] %s", cycle, message);
    end
  endfunction

  // MODEL
  // Writes of a tracker in request order, and the one read each tracker may have
  line_addr_t writes[NUM_TRK][$];  // sent, waiting for their write response
  line_addr_t aw_expect[$];  // AW in request order
  int unsigned w_expect[$];  // tracker of each W line in AW order
  int unsigned w_beat = 0;
  logic reading[NUM_TRK];
  line_addr_t read_line[NUM_TRK];
  int unsigned wdata_pending[$];  // tracker*2+beat of each line-buffer read

  // Memory side
  typedef struct {
    int unsigned trk;
    longint      due;
    int unsigned sent;
  } resp_job_t;

  resp_job_t   b_jobs            [      $];
  resp_job_t   r_jobs            [      $];
  int unsigned w_lines_done = 0;
  int unsigned aw_seen = 0;
  logic        wr_taken = 1'b0;
  int unsigned b_order           [      $];  // tracker of each write, in request order
  int unsigned b_ordered = 0;
  int unsigned b_sent            [NUM_TRK];

  // Responses reach the trackers and the error record a cycle after B and two
  // cycles after R, through the edge registers
  logic        b_seen_valid;
  mem_b_t      b_seen;
  logic        read_err_next;
  line_addr_t  read_err_next_line;
  axi_resp_e   read_err_next_resp;
  logic        read_err_due;
  line_addr_t  read_err_line;
  axi_resp_e   read_err_resp;

  int unsigned write_errors = 0;
  int unsigned read_errors = 0;
  int unsigned two_writes = 0;
  int unsigned collisions = 0;

  function automatic data_t beat_data(int unsigned trk, int unsigned beat);
    return data_t'({trk[15:0], beat[7:0], 8'ha5});
  endfunction

  // DRIVERS
  // Inputs change at the falling edge and outputs are read one step later.
  task automatic drive();
    int unsigned trk;

    // A new write for a tracker with fewer than two out, held until taken
    if (wr_taken) begin
      wr_valid = 1'b0;
      wr_taken = 1'b0;
    end
    if (!wr_valid && $urandom_range(99) < 30) begin
      trk = $urandom_range(NUM_TRK - 1);
      if (writes[trk].size() < 2) begin
        wr_valid = 1'b1;
        wr = '{trk: trk_idx_t'(trk), line: line_addr_t'({$urandom, $urandom})};
      end
    end

    // Reads from the pipeline and from the trackers, always taken
    dec_rd_valid = 1'b0;
    trk_rd_valid = 1'b0;
    dec_rd = '0;
    trk_rd = '0;
    if ($urandom_range(99) < 20) begin
      trk = $urandom_range(NUM_TRK - 1);
      if (!reading[trk]) begin
        dec_rd_valid = 1'b1;
        dec_rd = '{trk: trk_idx_t'(trk), line: line_addr_t'({$urandom, $urandom})};
      end
    end
    if ($urandom_range(99) < 10) begin
      trk = $urandom_range(NUM_TRK - 1);
      if (!reading[trk] && !(dec_rd_valid && dec_rd.trk == trk_idx_t'(trk))) begin
        trk_rd_valid = 1'b1;
        trk_rd = '{trk: trk_idx_t'(trk), line: line_addr_t'({$urandom, $urandom})};
      end
    end

    wdata_req_ready = $urandom_range(99) < 70;
    wdata = '0;
    if (wdata_valid && wdata_pending.size() > 0) begin
      wdata = beat_data(wdata_pending[0] / 2, wdata_pending[0] % 2);
    end
    aw_ready = $urandom_range(99) < 70;
    w_ready = $urandom_range(99) < 70;
    ar_ready = $urandom_range(99) < 80;

    // Write responses in order per ID, any order between IDs
    b_valid = 1'b0;
    b = '0;
    for (int unsigned i = 0; i < b_jobs.size(); i++) begin
      logic older = 1'b0;
      for (int unsigned j = 0; j < i; j++) begin
        if (b_jobs[j].trk == b_jobs[i].trk) older = 1'b1;
      end
      if (!older && b_jobs[i].due <= cycle && $urandom_range(3) != 0) begin
        b_valid = 1'b1;
        b = '{
            id: trk_idx_t'(b_jobs[i].trk),
            resp: ($urandom_range(99) < ERROR_PCT) ? AXI_SLVERR : AXI_OKAY
        };
        b_jobs.delete(i);
        break;
      end
    end

    // Read data, two beats a line, lines of different IDs interleaved
    r_valid = 1'b0;
    r = '0;
    for (int unsigned i = 0; i < r_jobs.size(); i++) begin
      if (r_jobs[i].due <= cycle && $urandom_range(2) != 0) begin
        r_valid = 1'b1;
        r = '{
            id: trk_idx_t'(r_jobs[i].trk),
            data: '0,
            resp: ($urandom_range(99) < ERROR_PCT) ? AXI_DECERR : AXI_OKAY,
            last: r_jobs[i].sent == 1
        };
        if (r_jobs[i].sent == 1) begin
          r_jobs.delete(i);
        end else begin
          r_jobs[i].sent = 1;
        end
        break;
      end
    end
  endtask

  task automatic observe();
    logic       write_err_now;
    line_addr_t write_err_line;

    // Error report of this cycle
    write_err_now  = 1'b0;
    write_err_line = '0;
    if (b_seen_valid) begin
      int unsigned trk = b_seen.id;
      if (writes[trk].size() == 0) begin
        report($sformatf("write response for tracker %0d with no write", trk));
      end else begin
        write_err_line = writes[trk].pop_front();
        write_err_now  = (b_seen.resp != AXI_OKAY);
        b_sent[trk]++;
      end
      if (!wr_done_valid || wr_done.trk !== b_seen.id
          || wr_done.err !== (b_seen.resp != AXI_OKAY)) begin
        report($sformatf("write done of tracker %0d not passed on", trk));
      end
    end else if (wr_done_valid) begin
      report("write done with no write response");
    end
    b_seen_valid = b_valid;
    b_seen = b;
    // An error on B that meets a read error is reported in the same cycle as
    // the second error of the read's report
    if (read_err_due) begin
      read_errors++;
      if (err !== 1'b1 || err_write !== 1'b0 || err_both !== write_err_now
          || err_resp !== read_err_resp || err_addr !== {read_err_line, LINE_OFFSET_W'(0)}) begin
        report($sformatf(
               "read error: err %b write %b both %b address %h, expected the line %h%s",
               err,
               err_write,
               err_both,
               err_addr,
               read_err_line,
               write_err_now ? " and a write error" : ""
               ));
      end
      if (write_err_now) begin
        collisions++;
        write_errors++;
      end
    end else if (write_err_now) begin
      write_errors++;
      if (err !== 1'b1 || err_write !== 1'b1 || err_both !== 1'b0 || err_resp !== AXI_SLVERR
          || err_addr !== {write_err_line, LINE_OFFSET_W'(0)}) begin
        report($sformatf(
               "write error: err %b write %b both %b address %h, expected the line %h",
               err,
               err_write,
               err_both,
               err_addr,
               write_err_line
               ));
      end
    end else if (err !== 1'b0 || err_write !== 1'b0 || err_both !== 1'b0) begin
      report("memory error reported with none due");
    end

    read_err_due  = read_err_next;
    read_err_line = read_err_next_line;
    read_err_resp = read_err_next_resp;
    read_err_next = 1'b0;
    if (r_valid) begin
      int unsigned trk = r.id;
      if (!reading[trk]) begin
        report($sformatf("read data for tracker %0d with no read", trk));
      end else if (r.resp != AXI_OKAY) begin
        read_err_next      = 1'b1;
        read_err_next_line = read_line[trk];
        read_err_next_resp = r.resp;
      end
    end

    // A tracker reads again only once its read is done
    if (rd_done_valid) begin
      reading[rd_done.trk] = 1'b0;
    end

    // New requests
    if (wr_valid && wr_ready) begin
      if (writes[wr.trk].size() == 1) two_writes++;
      writes[wr.trk].push_back(wr.line);
      aw_expect.push_back(wr.line);
      w_expect.push_back(wr.trk);
      b_order.push_back(wr.trk);
      wr_taken = 1'b1;
    end
    if (dec_rd_valid) begin
      reading[dec_rd.trk]   = 1'b1;
      read_line[dec_rd.trk] = dec_rd.line;
    end
    if (trk_rd_valid) begin
      reading[trk_rd.trk]   = 1'b1;
      read_line[trk_rd.trk] = trk_rd.line;
    end

    // Line-buffer reads answered one cycle later
    if (wdata_valid) begin
      wdata_pending.delete(0);
    end
    if (wdata_req_valid && wdata_req_ready) begin
      wdata_pending.push_back(wdata_req_trk * 2 + wdata_req_beat);
    end

    // Memory side
    if (aw_valid && aw_ready) begin
      if (aw_expect.size() == 0 || aw.addr !== {aw_expect[0], LINE_OFFSET_W'(0)}) begin
        report($sformatf("AW address %h out of request order", aw.addr));
      end
      if (aw_expect.size() > 0) void'(aw_expect.pop_front());
      aw_seen++;
    end
    if (w_valid && w_ready) begin
      if (w_expect.size() == 0) begin
        report("W beat with no write");
      end else if (w.data !== beat_data(w_expect[0], w_beat) || w.last !== (w_beat == 1)) begin
        report($sformatf("W beat %0d of tracker %0d out of order", w_beat, w_expect[0]));
      end
      w_beat++;
      if (w_beat == BEATS) begin
        w_beat = 0;
        if (w_expect.size() > 0) void'(w_expect.pop_front());
        w_lines_done++;
      end
    end

    // A write is answered once its address and both data beats are in
    while (b_order.size() > 0 && aw_seen > b_ordered && w_lines_done > b_ordered) begin
      b_jobs.push_back('{trk: b_order.pop_front(), due: cycle + $urandom_range(30) + 1, sent: 0
                       });
      b_ordered++;
    end
    if (ar_valid && ar_ready) begin
      r_jobs.push_back('{trk: ar.id, due: cycle + $urandom_range(40) + 2, sent: 0});
    end
  endtask

  // R and B readies follow the reset: low in it, high from the first cycle after
  int unsigned reset_cycles = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      reset_cycles++;
      if (r_ready !== 1'b0 || b_ready !== 1'b0) begin
        report($sformatf("R ready %b and B ready %b in reset", r_ready, b_ready));
      end
    end else if (r_ready !== 1'b1 || b_ready !== 1'b1) begin
      report($sformatf("R ready %b and B ready %b out of reset", r_ready, b_ready));
    end
  end

  // The line buffer answers a cycle after each request
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wdata_valid <= 1'b0;
    end else begin
      wdata_valid <= wdata_req_valid && wdata_req_ready;
    end
  end

  assign wdata_strb = '1;

  always begin
    @(negedge clk);
    if (rst_n) begin
      drive();
      #1;
      observe();
    end
  end

  // SEQUENCE
  initial begin
    dec_rd_valid = 1'b0;
    dec_rd = '0;
    trk_rd_valid = 1'b0;
    trk_rd = '0;
    wr_valid = 1'b0;
    wr = '0;
    wdata_req_ready = 1'b0;
    aw_ready = 1'b0;
    w_ready = 1'b0;
    b_valid = 1'b0;
    b = '0;
    ar_ready = 1'b0;
    r_valid = 1'b0;
    r = '0;
    read_err_due = 1'b0;
    read_err_next = 1'b0;
    b_seen_valid = 1'b0;
    b_seen = '0;
    for (int unsigned t = 0; t < NUM_TRK; t++) begin
      reading[t] = 1'b0;
      b_sent[t]  = 0;
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    repeat (CYCLES) @(negedge clk);
    if (write_errors == 0 || read_errors == 0 || two_writes == 0 || collisions == 0
        || reset_cycles == 0) begin
      report($sformatf(
             "too little seen: %0d write errors, %0d read errors, %0d second writes, %0d collisions, %0d reset cycles",
             write_errors,
             read_errors,
             two_writes,
             collisions,
             reset_cycles
             ));
    end
    $display("%0d writes, %0d with a second write out, %0d write errors, %0d read errors", aw_seen,
             two_writes, write_errors, read_errors);
    $display("%0d write errors in the cycle of a read error", collisions);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
