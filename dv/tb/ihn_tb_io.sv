// AXI4 master model of one I/O port, with the checks of the home's side of that port.
module ihn_tb_io
  import ihn_pkg::*;
  import ihn_tb_pkg::*;
#(
    parameter int unsigned IOPORT = 0
) (
    input  logic   clk,
    input  logic   rst_n,
    output logic   io_hn_aw_valid,
    output io_ax_t io_hn_aw,
    input  logic   hn_io_aw_ready,
    output logic   io_hn_w_valid,
    output io_w_t  io_hn_w,
    input  logic   hn_io_w_ready,
    input  logic   hn_io_b_valid,
    input  io_b_t  hn_io_b,
    output logic   io_hn_b_ready,
    output logic   io_hn_ar_valid,
    output io_ax_t io_hn_ar,
    input  logic   hn_io_ar_ready,
    input  logic   hn_io_r_valid,
    input  io_r_t  hn_io_r,
    output logic   io_hn_r_ready
);

  localparam int unsigned PORT = NUM_CPORTS + IOPORT;

  // One burst from its creation to its last response
  class io_txn;
    io_burst_t   burst;
    bit          illegal;
    longint      issued;
    int          part_index[$];  // pool index of each line request
    longint unsigned part_mask[$];  // bytes of the line that the request writes or reads
    int          beat_part[$];
    int          part_handle[$];  // line request in the reference model, or -1
    io_w_t       beats[$];
    data_t       rdata[$];
    axi_resp_e   rresp[$];
    int unsigned beats_sent = 0;
    bit          aw_done = 1'b0;
    bit          w_done = 1'b0;
  endclass

  io_txn aw_queue[$];
  io_txn w_queue[$];
  io_txn ar_queue[$];
  io_txn reads_open[$];  // AR sent, in AR order
  io_txn writes_open[$];  // AW sent, in AW order
  io_txn r_current;
  int unsigned aw_delay = 0;
  int unsigned w_delay = 0;
  int unsigned ar_delay = 0;
  int unsigned reads_live = 0;
  int unsigned writes_live = 0;

  // BURST CONSTRUCTION
  // Shortens a legal burst until every line it touches is in the pool
  function automatic bit burst_in_pool(io_burst_t b);
    for (int i = 0; i <= b.len; i++) begin
      if (!pool_index.exists(line_of(io_beat_addr(b, i)))) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic io_burst_t random_burst();
    io_burst_t b;
    line_addr_t line;
    int unsigned bytes;
    b.write = $urandom_range(99) < cfg_io_write_percent;
    b.id = $urandom_range(cfg_io_ids - 1);
    b.lock = $urandom_range(99) < cfg_io_lock_percent;
    b.qos = pick_io_qos() * 4 + $urandom_range(3);
    b.strb_percent = $urandom_range(99) < cfg_io_full_strobe_percent ? 100 : $urandom_range(10, 95);
    b.size = $urandom_range(5);
    bytes = 1 << b.size;
    case ($urandom_range(5))
      0: b.burst = IO_FIXED;
      1, 2: b.burst = IO_WRAP;
      default: b.burst = IO_INCR;
    endcase
    line = pool_line[$urandom_range(pool_line.size() - 1)];
    b.addr = {line, 6'($urandom())};
    if (cfg_io_line_bursts) begin
      b.burst = IO_INCR;
      b.size = 5;
      b.len = 1;
      b.addr = {line, 6'b0};
      return b;
    end
    case (b.burst)
      IO_FIXED: b.len = $urandom_range(cfg_io_max_len < 15 ? cfg_io_max_len : 15);
      IO_WRAP: begin
        int unsigned lengths[4] = '{1, 3, 7, 15};
        b.len = lengths[$urandom_range(3)];
        b.addr &= ~addr_t'(bytes - 1);
      end
      default: b.len = $urandom_range(cfg_io_max_len);
    endcase
    if ($urandom_range(99) < cfg_io_illegal_percent) begin
      case ($urandom_range(3))
        0: b.size = 6 + $urandom_range(1);
        1: begin
          b.burst = IO_INCR;
          b.addr = {line[LINE_ADDR_W-1:6], 12'hFC0} | addr_t'($urandom_range(63));
          b.len = 2 + $urandom_range(20);
        end
        2: begin
          b.burst = IO_WRAP;
          if ($urandom_range(1)) b.len = 2 + 2 * $urandom_range(6);
          else if (b.size != 0) b.addr |= 1;
          else b.len = 5;
        end
        default: begin
          b.burst = IO_FIXED;
          b.len = 16 + $urandom_range(40);
        end
      endcase
      return b;
    end
    while (b.len > 0 && !burst_in_pool(b)) begin
      if (b.burst == IO_WRAP) b.len = (b.len - 1) / 2;
      else b.len = b.len / 2;
    end
    if (b.burst == IO_WRAP && b.len == 0) b.burst = IO_INCR;
    return b;
  endfunction

  // Line requests, write data and expected strobes of one burst
  function automatic io_txn build(io_burst_t b);
    io_txn t;
    int    part_of_line[line_addr_t];
    t = new();
    t.burst = b;
    t.illegal = io_burst_illegal(b);
    t.issued = longint'(cycle);
    for (int i = 0; i <= b.len; i++) begin
      line_addr_t line;
      int part;
      byte_en_t lanes;
      addr_t address;
      io_w_t beat;
      address = io_beat_addr(b, i);
      line = line_of(address);
      lanes = io_beat_lanes(b, i);
      if (t.illegal) begin
        part = -1;
      end else if (!part_of_line.exists(line)) begin
        part = t.part_index.size();
        part_of_line[line] = part;
        t.part_index.push_back(pool_index.exists(line) ? pool_index[line] : -1);
        t.part_mask.push_back('0);
        if (!pool_index.exists(line)) begin
          fail($sformatf("I/O port %0d: burst at 0x%0h touches line 0x%0h outside the pool", IOPORT,
                         b.addr, line));
        end
      end else begin
        part = part_of_line[line];
      end
      t.beat_part.push_back(part);
      if (b.write) begin
        beat.data = {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
                     $urandom(), $urandom()};
        beat.strb = '0;
        for (int k = 0; k < BYTE_EN_W; k++) begin
          if (lanes[k] && $urandom_range(99) < b.strb_percent) beat.strb[k] = 1'b1;
        end
        beat.last = (i == b.len);
        t.beats.push_back(beat);
        if (part >= 0) begin
          for (int k = 0; k < BYTE_EN_W; k++) begin
            if (beat.strb[k]) t.part_mask[part][(address[5] * 32) + k] = 1'b1;
          end
        end
      end else if (part >= 0) begin
        for (int k = 0; k < BYTE_EN_W; k++) begin
          if (lanes[k]) t.part_mask[part][(address[5] * 32) + k] = 1'b1;
        end
      end
    end

    // Every line request with a strobe is one write of its own value
    if (b.write && !t.illegal && !b.lock) begin
      int unsigned ids[$];
      foreach (t.part_index[p]) begin
        int unsigned id;
        id = new_id();
        ids.push_back(id);
        if (t.part_index[p] >= 0 && t.part_mask[p] != '0) begin
          ihn_io_write(IO_AGENT_WRITE + IOPORT, t.part_index[p], id, t.part_mask[p]);
          stat_io_lines[IOPORT]++;
        end
      end
      for (int i = 0; i <= b.len; i++) begin
        addr_t address;
        int    part;
        address = io_beat_addr(b, i);
        part = t.beat_part[i];
        for (int k = 0; k < BYTE_EN_W; k++) begin
          if (t.beats[i].strb[k] && t.part_index[part] >= 0) begin
            t.beats[i].data[k*8+:8] = 8'(ihn_io_write_byte(t.part_index[part], ids[part],
                                                           int'(address[5]) * 32 + k));
          end
        end
      end
    end
    return t;
  endfunction

  function automatic io_ax_t ax_of(io_burst_t b);
    io_ax_t ax;
    ax = '0;
    ax.id = IO_ID_W'(b.id);
    ax.addr = b.addr;
    ax.len = 8'(b.len);
    ax.size = 3'(b.size);
    ax.burst = b.burst;
    ax.lock = b.lock;
    ax.cache = 4'($urandom());
    ax.prot = 3'($urandom());
    ax.qos = 4'(b.qos);
    return ax;
  endfunction

  // LINE REQUESTS IN THE REFERENCE MODEL
  // A read line request is READ_ONCE. A write line request is WRITE_FULL when the burst writes
  // every byte of the line, and an exclusive write makes none. The behavioural slave of the
  // self-test snoops nothing, so there the model is told of no line request.
  function automatic void open_requests(io_txn t);
    foreach (t.part_index[p]) begin
      int op;
      op = -1;
`ifndef IHN_TB_IO_SELFTEST
      if (!t.illegal && t.part_index[p] >= 0) begin
        if (!t.burst.write) op = int'(OP_READ_ONCE);
        else if (!t.burst.lock && t.part_mask[p] == '1) op = int'(OP_WRITE_FULL);
        else if (!t.burst.lock && t.part_mask[p] != '0) op = int'(OP_WRITE_PARTIAL);
      end
`endif
      t.part_handle.push_back(op < 0 ? -1 :
                              ihn_model_io_req(IOPORT, op, t.part_index[p], longint'(cycle)));
    end
  endfunction

  function automatic void close_requests(io_txn t);
    foreach (t.part_handle[p]) begin
      if (t.part_handle[p] >= 0) begin
        check_model(ihn_model_io_done(t.part_handle[p], longint'(cycle)),
                    $sformatf("I/O port %0d %s, line request %0d", IOPORT, describe(t), p));
      end
    end
  endfunction

  // CHECKS OF A FINISHED READ
  function automatic void finish_read(io_txn t);
    if (t.illegal) return;
    foreach (t.part_index[p]) begin
      bit [DATA_W-1:0] line_beats[2];
      line_beats[0] = '0;
      line_beats[1] = '0;
      for (int i = 0; i <= t.burst.len; i++) begin
        addr_t address;
        byte_en_t lanes;
        if (t.beat_part[i] != p) continue;
        address = io_beat_addr(t.burst, i);
        lanes = io_beat_lanes(t.burst, i);
        for (int k = 0; k < BYTE_EN_W; k++) begin
          if (lanes[k]) line_beats[address[5]][k*8+:8] = t.rdata[i][k*8+:8];
        end
      end
      if (t.part_index[p] >= 0) begin
        check_model(ihn_io_read(IO_AGENT_READ + 256 * IOPORT + int'(t.burst.id), t.part_index[p],
                                t.part_mask[p], line_beats[0], line_beats[1]),
                    $sformatf("I/O port %0d read ID %0d at 0x%0h, line request %0d", IOPORT,
                              t.burst.id, t.burst.addr, p));
      end
    end
  endfunction

  function automatic axi_resp_e expected_read_resp(io_txn t, int unsigned beat, output bit either);
    line_addr_t line;
    either = 1'b0;
    if (t.illegal) return AXI_SLVERR;
    line = line_of(io_beat_addr(t.burst, beat));
    if (!mem_error_line.exists(line)) return AXI_OKAY;
    // A cached copy answers without a memory read, so the error may not show
    if (pool_index.exists(line)) begin
      for (int p = 0; p < NUM_CPORTS; p++) begin
        if (line_state[p][pool_index[line]] != LS_I) either = 1'b1;
      end
    end
    return AXI_SLVERR;
  endfunction

  function automatic string describe(io_txn t);
    return $sformatf("%s ID %0d addr 0x%0h len %0d size %0d burst %0d%s%s", t.burst.write ? "write" :
                     "read", t.burst.id, t.burst.addr, t.burst.len, t.burst.size, t.burst.burst,
                     t.burst.lock ? " exclusive" : "", t.illegal ? " illegal" : "");
  endfunction

  // DRIVER AND MONITOR
  // The home's outputs of the previous cycle, to check that they wait stable
  logic   r_wait = 1'b0;
  io_r_t  r_held;
  logic   b_wait = 1'b0;
  io_b_t  b_held;
  int unsigned rule_errors = 0;
  longint release_cycle = -1;
  bit     first_edge_seen = 1'b0;

  function automatic void rule(string message);
    if (rule_errors++ < 10) fail($sformatf("I/O port %0d: %s", IOPORT, message));
  endfunction

  function automatic void drop_all();
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    reads_open.delete();
    writes_open.delete();
    r_current = null;
    reads_live = 0;
    writes_live = 0;
    io_outstanding[IOPORT] = 0;
    io_counted_req[IOPORT] = 0;
    r_wait = 1'b0;
    b_wait = 1'b0;
  endfunction

  // Nothing moves in reset; the first edge of the first reset is not checked, as in tb_top
  always @(posedge clk) begin
    if (rst_n === 1'b0 && !first_edge_seen) begin
      first_edge_seen <= 1'b1;
    end else if (rst_n === 1'b0 && (hn_io_aw_ready !== 1'b0 || hn_io_w_ready !== 1'b0 ||
                                    hn_io_ar_ready !== 1'b0 || hn_io_b_valid !== 1'b0 ||
                                    hn_io_r_valid !== 1'b0)) begin
      rule("a ready or valid is high while the block is in reset");
    end
  end

  initial begin
    io_hn_aw_valid = 1'b0;
    io_hn_aw = '0;
    io_hn_w_valid = 1'b0;
    io_hn_w = '0;
    io_hn_b_ready = 1'b0;
    io_hn_ar_valid = 1'b0;
    io_hn_ar = '0;
    io_hn_r_ready = 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (rst_n !== 1'b1) begin
      // The master shares the home's reset and drops every transfer in flight
      drop_all();
      release_cycle = -1;
      io_hn_aw_valid <= 1'b0;
      io_hn_w_valid <= 1'b0;
      io_hn_ar_valid <= 1'b0;
      io_hn_b_ready <= 1'b0;
      io_hn_r_ready <= 1'b0;
    end else begin
      if (release_cycle < 0) release_cycle = longint'(cycle);

      // Nothing is taken or sent until init can have ended
      if (longint'(cycle) - release_cycle < longint'(INIT_CYCLES) &&
          (hn_io_aw_ready === 1'b1 || hn_io_w_ready === 1'b1 || hn_io_ar_ready === 1'b1 ||
           hn_io_b_valid === 1'b1 || hn_io_r_valid === 1'b1)) begin
        rule($sformatf("a ready or valid is high %0d cycles after reset, before init can end",
                       longint'(cycle) - release_cycle));
      end
      if (hn_io_r_valid !== 1'b0 && hn_io_r_valid !== 1'b1) rule("RVALID is unknown");
      if (hn_io_b_valid !== 1'b0 && hn_io_b_valid !== 1'b1) rule("BVALID is unknown");

      // Held payloads
      if (r_wait && (hn_io_r_valid !== 1'b1 || hn_io_r !== r_held)) begin
        rule("R changed or dropped while RVALID waited for RREADY");
      end
      if (b_wait && (hn_io_b_valid !== 1'b1 || hn_io_b !== b_held)) begin
        rule("B changed or dropped while BVALID waited for BREADY");
      end
      r_wait = hn_io_r_valid === 1'b1 && io_hn_r_ready !== 1'b1;
      r_held = hn_io_r;
      b_wait = hn_io_b_valid === 1'b1 && io_hn_b_ready !== 1'b1;
      b_held = hn_io_b;

      // AR handshake
      if (io_hn_ar_valid && hn_io_ar_ready === 1'b1) begin
        io_txn t;
        t = ar_queue.pop_front();
        reads_open.push_back(t);
        open_requests(t);
        io_counted_req[IOPORT]++;
        last_activity = longint'(cycle);
        io_hn_ar_valid <= 1'b0;
        ar_delay = $urandom_range(cfg_io_delay_max);
      end

      // AW handshake
      if (io_hn_aw_valid && hn_io_aw_ready === 1'b1) begin
        io_txn t;
        t = aw_queue.pop_front();
        t.aw_done = 1'b1;
        writes_open.push_back(t);
        open_requests(t);
        io_counted_req[IOPORT]++;
        last_activity = longint'(cycle);
        io_hn_aw_valid <= 1'b0;
        aw_delay = $urandom_range(cfg_io_delay_max);
      end

      // W handshake: the beats of each burst in AW order, possibly ahead of its AW
      if (io_hn_w_valid && hn_io_w_ready === 1'b1) begin
        io_txn t;
        t = w_queue[0];
        t.beats_sent++;
        last_activity = longint'(cycle);
        if (t.beats_sent == t.burst.len + 1) begin
          t.w_done = 1'b1;
          void'(w_queue.pop_front());
        end
        io_hn_w_valid <= 1'b0;
        w_delay = $urandom_range(cfg_io_delay_max);
      end

      // R beat
      if (hn_io_r_valid === 1'b1 && io_hn_r_ready === 1'b1) begin
        io_txn t;
        int    found;
        last_activity = longint'(cycle);
        found = -1;
        foreach (reads_open[i]) begin
          if (found < 0 && reads_open[i].burst.id == int'(hn_io_r.id)) found = i;
        end
        // Another ID may take R only after a beat that leaves its line
        if (r_current != null && r_current.burst.id != int'(hn_io_r.id)) begin
          int unsigned sent;
          sent = r_current.rdata.size();
          if (r_current.illegal || line_of(io_beat_addr(r_current.burst, sent - 1))
              == line_of(io_beat_addr(r_current.burst, sent))) begin
            rule($sformatf("R beat of ID %0d inside a line of the burst of ID %0d (%s)", hn_io_r.id,
                           r_current.burst.id, describe(r_current)));
          end
        end
        if (found < 0) begin
          rule($sformatf("R beat for ID %0d, which has no read outstanding", hn_io_r.id));
        end else begin
          int unsigned beat;
          bit          either;
          axi_resp_e   expected;
          t = reads_open[found];
          beat = t.rdata.size();
          t.rdata.push_back(hn_io_r.data);
          t.rresp.push_back(hn_io_r.resp);
          expected = expected_read_resp(t, beat, either);
          if (hn_io_r.resp != expected && !(either && hn_io_r.resp == AXI_OKAY)) begin
            rule($sformatf("%s beat %0d: RRESP %0d, expected %0d", describe(t), beat, hn_io_r.resp,
                           expected));
          end
          if (hn_io_r.resp == AXI_SLVERR) stat_io_slverr[IOPORT]++;
          if (hn_io_r.last !== (beat == t.burst.len)) begin
            rule($sformatf("%s beat %0d of %0d: RLAST %b", describe(t), beat, t.burst.len + 1,
                           hn_io_r.last));
          end
          r_current = t;
          if (hn_io_r.last === 1'b1 || beat == t.burst.len) begin
            r_current = null;
            reads_open.delete(found);
            reads_live--;
            io_outstanding[IOPORT]--;
            stat_io_reads[IOPORT]++;
            if (t.illegal) stat_io_illegal[IOPORT]++;
            close_requests(t);
            finish_read(t);
          end
        end
      end

      // B
      if (hn_io_b_valid === 1'b1 && io_hn_b_ready === 1'b1) begin
        int found;
        last_activity = longint'(cycle);
        found = -1;
        foreach (writes_open[i]) begin
          if (found < 0 && writes_open[i].burst.id == int'(hn_io_b.id)) found = i;
        end
        if (found < 0) begin
          rule($sformatf("B for ID %0d, which has no write outstanding", hn_io_b.id));
        end else begin
          io_txn t;
          axi_resp_e expected;
          t = writes_open[found];
          expected = t.illegal ? AXI_SLVERR : AXI_OKAY;
          if (!t.w_done) rule($sformatf("%s: B before the last write beat", describe(t)));
          if (hn_io_b.resp != expected) begin
            rule($sformatf("%s: BRESP %0d, expected %0d", describe(t), hn_io_b.resp, expected));
          end
          writes_open.delete(found);
          close_requests(t);
          writes_live--;
          io_outstanding[IOPORT]--;
          stat_io_writes[IOPORT]++;
          if (t.illegal) stat_io_illegal[IOPORT]++;
        end
      end

      // New bursts, directed ones first
      if (io_directed[IOPORT].size() != 0) begin
        io_burst_t b;
        b = io_directed[IOPORT][0];
        if (b.write ? writes_live < cfg_io_max_writes : reads_live < cfg_io_max_reads) begin
          void'(io_directed[IOPORT].pop_front());
          start(b);
        end
      end else if (cfg_io_traffic[IOPORT] && pool_line.size() != 0 &&
                   $urandom_range(99) < cfg_io_issue_percent) begin
        io_burst_t b;
        b = random_burst();
        if ((b.write ? writes_live < cfg_io_max_writes : reads_live < cfg_io_max_reads) &&
            reads_live + writes_live < cfg_io_max_bursts) begin
          start(b);
        end
      end

      // Drive
      if (!io_hn_ar_valid || hn_io_ar_ready === 1'b1) begin
        if (ar_queue.size() != 0 && ar_delay == 0) begin
          io_hn_ar_valid <= 1'b1;
          io_hn_ar <= ax_of(ar_queue[0].burst);
        end else if (ar_delay != 0) begin
          ar_delay--;
        end
      end
      if (!io_hn_aw_valid || hn_io_aw_ready === 1'b1) begin
        if (aw_queue.size() != 0 && aw_delay == 0) begin
          io_hn_aw_valid <= 1'b1;
          io_hn_aw <= ax_of(aw_queue[0].burst);
        end else if (aw_delay != 0) begin
          aw_delay--;
        end
      end
      if (!io_hn_w_valid || hn_io_w_ready === 1'b1) begin
        if (w_queue.size() != 0 && w_delay == 0) begin
          io_hn_w_valid <= 1'b1;
          io_hn_w <= w_queue[0].beats[w_queue[0].beats_sent];
        end else if (w_delay != 0) begin
          w_delay--;
        end
      end
      io_hn_r_ready <= $urandom_range(99) < cfg_io_ready_percent;
      io_hn_b_ready <= $urandom_range(99) < cfg_io_ready_percent;
    end
  end

  task automatic start(io_burst_t b);
    io_txn t;
    t = build(b);
    io_outstanding[IOPORT]++;
    if (b.write) begin
      aw_queue.push_back(t);
      w_queue.push_back(t);
      writes_live++;
    end else begin
      ar_queue.push_back(t);
      reads_live++;
    end
  endtask

  // Outstanding work, printed by the watchdog
  function automatic void dump();
    $display("I/O port %0d: %0d AR and %0d AW waiting, %0d reads and %0d writes open, %0d W bursts",
             IOPORT, ar_queue.size(), aw_queue.size(), reads_open.size(), writes_open.size(),
             w_queue.size());
    foreach (reads_open[i]) begin
      $display("  %s issued at %0d, %0d beats in", describe(reads_open[i]), reads_open[i].issued,
               reads_open[i].rdata.size());
    end
    foreach (writes_open[i]) begin
      $display("  %s issued at %0d, %0d beats sent", describe(writes_open[i]),
               writes_open[i].issued, writes_open[i].beats_sent);
    end
  endfunction

endmodule
