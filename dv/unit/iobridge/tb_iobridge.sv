// Unit test of the I/O bridge: AXI bursts against a model of the slices' line-request interface.
module tb_iobridge;
  import ihn_pkg::*;

  localparam int unsigned PORT_ID = NUM_CPORTS;
  localparam int unsigned RANDOM_BURSTS = 1500;
  localparam int unsigned RESET_BURSTS = 200;
  localparam int unsigned STREAM_BURSTS = 16;
  localparam int unsigned DRAIN_LIMIT = 20000;
  localparam int unsigned MAX_REPORTS = 20;
  localparam int unsigned NUM_IDS = 4;
  localparam int unsigned REGION_LINES = 96;
  localparam longint unsigned REGION_BASE = 64'h12_3456_7000;
  localparam real STREAM_MIN_RATE = 0.9;
  localparam int unsigned MEMORY_LATENCY = 100;
  localparam int unsigned HOLD_CYCLES = 400;

  // DUT SIGNALS
  logic       clk = 1'b0;
  logic       rst_n = 1'b0;
  logic       regs_io_init_done = 1'b0;
  io_status_t io_regs_status;
  logic       io_hn_aw_valid;
  io_ax_t     io_hn_aw;
  logic       hn_io_aw_ready;
  logic       io_hn_w_valid;
  io_w_t      io_hn_w;
  logic       hn_io_w_ready;
  logic       hn_io_b_valid;
  io_b_t      hn_io_b;
  logic       io_hn_b_ready;
  logic       io_hn_ar_valid;
  io_ax_t     io_hn_ar;
  logic       hn_io_ar_ready;
  logic       hn_io_r_valid;
  io_r_t      hn_io_r;
  logic       io_hn_r_ready;
  logic       io_xbar_req_valid;
  creq_t      io_xbar_req;
  logic       xbar_io_req_ready;
  logic       io_xbar_dat_valid;
  dat_in_t    io_xbar_dat;
  logic       xbar_io_dat_ready;
  logic       xbar_io_rsp_valid;
  crsp_t      xbar_io_rsp;
  logic       io_xbar_rsp_ready;
  logic       xbar_io_dat_valid;
  cdat_t      xbar_io_dat;
  logic       io_xbar_dat_ready;

  ihn_iobridge #(
      .PORT_ID(PORT_ID)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_io_init_done(regs_io_init_done),
      .io_regs_status   (io_regs_status),
      .io_hn_aw_valid   (io_hn_aw_valid),
      .io_hn_aw         (io_hn_aw),
      .hn_io_aw_ready   (hn_io_aw_ready),
      .io_hn_w_valid    (io_hn_w_valid),
      .io_hn_w          (io_hn_w),
      .hn_io_w_ready    (hn_io_w_ready),
      .hn_io_b_valid    (hn_io_b_valid),
      .hn_io_b          (hn_io_b),
      .io_hn_b_ready    (io_hn_b_ready),
      .io_hn_ar_valid   (io_hn_ar_valid),
      .io_hn_ar         (io_hn_ar),
      .hn_io_ar_ready   (hn_io_ar_ready),
      .hn_io_r_valid    (hn_io_r_valid),
      .hn_io_r          (hn_io_r),
      .io_hn_r_ready    (io_hn_r_ready),
      .io_xbar_req_valid(io_xbar_req_valid),
      .io_xbar_req      (io_xbar_req),
      .xbar_io_req_ready(xbar_io_req_ready),
      .io_xbar_dat_valid(io_xbar_dat_valid),
      .io_xbar_dat      (io_xbar_dat),
      .xbar_io_dat_ready(xbar_io_dat_ready),
      .xbar_io_rsp_valid(xbar_io_rsp_valid),
      .xbar_io_rsp      (xbar_io_rsp),
      .io_xbar_rsp_ready(io_xbar_rsp_ready),
      .xbar_io_dat_valid(xbar_io_dat_valid),
      .xbar_io_dat      (xbar_io_dat),
      .io_xbar_dat_ready(io_xbar_dat_ready)
  );

  always #1 clk = !clk;

  int unsigned errors = 0;
  int unsigned cycle = 0;

  function automatic void report(string message);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $error("%0t: %s", $time, message);
    end
  endfunction

  always @(posedge clk) cycle <= cycle + 1;

  // EXPECTED LINE REQUESTS
  // Written from the AXI address rules and the bridge rules of the specification.
  typedef struct {
    int unsigned     burst;
    logic            write;
    longint unsigned line;
    op_e             op;
    logic [63:0]     be;
    logic [7:0]      data[64];
    logic            sent;
    logic            err;       // answered with an error
    logic            refused;   // answered ERR, no data
    logic            done;      // data delivered, or COMP sent
    int unsigned     done_cycle;
    int unsigned     id;
  } line_rec_t;

  typedef struct {
    logic            write;
    io_ax_t          ax;
    logic            rule_err;
    int unsigned     recs[$];       // record per line
    longint unsigned beat_addr[$];
    int unsigned     beat_rec[$];
    logic [255:0]    wdata[$];
    logic [31:0]     wstrb[$];
  } burst_t;

  line_rec_t recs[$];
  burst_t    bursts[$];
  int unsigned rd_order[NUM_IDS][$];  // outstanding bursts per ID, AXI order
  int unsigned wr_order[NUM_IDS][$];

  function automatic longint unsigned lower_lane_addr(longint unsigned addr);
    return addr - (addr % 32);
  endfunction

  // AXI beat addresses
  function automatic void beat_addresses(io_ax_t ax, ref longint unsigned addrs[$]);
    longint unsigned start;
    longint unsigned number_bytes;
    longint unsigned burst_length;
    longint unsigned aligned;
    longint unsigned wrap_boundary;
    longint unsigned addr;
    start = ax.addr;
    number_bytes = 64'd1 << ax.size;
    burst_length = ax.len + 1;
    aligned = (start / number_bytes) * number_bytes;
    wrap_boundary = (start / (number_bytes * burst_length)) * (number_bytes * burst_length);
    addrs.delete();
    addr = start;
    for (int unsigned n = 0; n < burst_length; n++) begin
      addrs.push_back(addr);
      if (ax.burst == 2'b00) begin
        addr = start;
      end else begin
        addr = (addr / number_bytes) * number_bytes + number_bytes;
        if (ax.burst == 2'b10 && addr == wrap_boundary + number_bytes * burst_length) begin
          addr = wrap_boundary;
        end
      end
    end
  endfunction

  function automatic logic [31:0] lanes_of(longint unsigned addr, int unsigned size, logic first,
                                           longint unsigned aligned_first);
    longint unsigned number_bytes;
    longint unsigned lower;
    longint unsigned upper;
    logic [31:0] lanes;
    number_bytes = 64'd1 << size;
    lower = addr - lower_lane_addr(addr);
    upper = (first ? aligned_first : addr) + number_bytes - 1 - lower_lane_addr(addr);
    for (int unsigned lane = 0; lane < 32; lane++) begin
      lanes[lane] = (lane >= lower) && (lane <= upper);
    end
    return lanes;
  endfunction

  function automatic logic rule_error(io_ax_t ax);
    longint unsigned number_bytes;
    longint unsigned total;
    if (ax.size > 5) return 1'b1;
    number_bytes = 64'd1 << ax.size;
    total = number_bytes * (ax.len + 1);
    case (ax.burst)
      2'b01:
      return ((ax.addr / number_bytes) * number_bytes + number_bytes * ax.len) / 4096
          != ax.addr / 4096;
      2'b10: return !(ax.len inside {1, 3, 7, 15}) || (ax.addr % number_bytes != 0);
      2'b00: return ax.len > 15;
      default: return 1'b1;
    endcase
  endfunction

  function automatic logic [7:0] memory_byte(longint unsigned line, int unsigned byte_idx);
    return 8'(line * 37 + byte_idx * 11 + (line >> 7));
  endfunction

  // Build the expected records of one burst
  function automatic int unsigned add_burst(logic write, io_ax_t ax, logic [255:0] wdata[$],
                                            logic [31:0] wstrb[$]);
    burst_t b;
    int unsigned index;
    longint unsigned aligned_first;
    int unsigned line_rec[longint unsigned];
    index = bursts.size();
    b.write = write;
    b.ax = ax;
    b.rule_err = rule_error(ax);
    b.wdata = wdata;
    b.wstrb = wstrb;
    if (!b.rule_err) begin
      beat_addresses(ax, b.beat_addr);
      aligned_first = (longint'(ax.addr) >> ax.size) << ax.size;
      foreach (b.beat_addr[n]) begin
        longint unsigned line;
        int unsigned rec;
        line = b.beat_addr[n] >> 6;
        if (!line_rec.exists(line)) begin
          line_rec_t r;
          r.burst = index;
          r.write = write;
          r.line = line;
          r.be = '0;
          foreach (r.data[i]) r.data[i] = '0;
          r.sent = 1'b0;
          r.err = 1'b0;
          r.refused = 1'b0;
          r.done = 1'b0;
          r.id = ax.id;
          rec = recs.size();
          recs.push_back(r);
          b.recs.push_back(rec);
          line_rec[line] = rec;
        end
        rec = line_rec[line];
        b.beat_rec.push_back(rec);
        if (write) begin
          logic [31:0] lanes;
          // A FIXED burst repeats the lanes of its first beat
          lanes = lanes_of(b.beat_addr[n], ax.size, n == 0 || ax.burst == 2'b00, aligned_first) &
              wstrb[n];
          for (int unsigned lane = 0; lane < 32; lane++) begin
            if (lanes[lane]) begin
              int unsigned byte_idx;
              byte_idx = (b.beat_addr[n][5] ? 32 : 0) + lane;
              recs[rec].be[byte_idx] = 1'b1;
              recs[rec].data[byte_idx] = wdata[n][8*lane+:8];
            end
          end
        end
      end
      // Exclusive writes and lines without strobes make no request
      foreach (b.recs[i]) begin
        int unsigned rec;
        rec = b.recs[i];
        if (write && (ax.lock || recs[rec].be == '0)) begin
          recs[rec].sent = 1'b1;
          recs[rec].done = 1'b1;
        end
        recs[rec].op = !write ? OP_READ_ONCE : (&recs[rec].be) ? OP_WRITE_FULL : OP_WRITE_PARTIAL;
      end
    end
    bursts.push_back(b);
    return index;
  endfunction

  // AXI MASTER
  typedef struct {
    io_ax_t       ax;
    logic [255:0] wdata[$];
    logic [31:0]  wstrb[$];
  } gen_t;

  int unsigned traffic_reads = 50;  // percent
  int unsigned rule_err_rate = 3;
  int unsigned lock_rate = 4;
  int unsigned ready_rate = 80;
  logic        stream_mode = 1'b0;
  int unsigned stream_page = 0;

  function automatic gen_t gen_burst(logic write);
    gen_t g;
    io_ax_t ax;
    int unsigned kind;
    longint unsigned number_bytes;
    ax = '0;
    ax.id = IO_ID_W'($urandom_range(NUM_IDS - 1));
    ax.qos = 4'($urandom);
    ax.lock = ($urandom_range(99) < lock_rate);
    ax.size = ($urandom_range(3) == 0) ? 3'($urandom_range(4)) : 3'd5;
    number_bytes = 64'd1 << ax.size;
    kind = $urandom_range(99);
    ax.addr = addr_t'(REGION_BASE + $urandom_range(REGION_LINES * 64 - 1));
    if (stream_mode) begin
      ax.lock  = 1'b0;
      ax.size  = 3'd5;
      ax.burst = AXI_BURST_INCR;
      ax.len   = 8'd127;
      ax.addr  = addr_t'(REGION_BASE + 64'h1000 * (8 + stream_page++ % 8));
    end else if (kind < 60) begin
      int unsigned room;
      ax.burst = AXI_BURST_INCR;
      ax.len = ($urandom_range(9) == 0) ? 8'($urandom_range(255)) : 8'($urandom_range(7));
      room = (4096 - (ax.addr % 4096)) / number_bytes;
      if (room == 0) room = 1;
      if (ax.len >= room) ax.len = 8'(room - 1);
    end else if (kind < 80) begin
      ax.burst = 2'b10;
      ax.len   = 8'((2 << $urandom_range(3)) - 1);
      ax.addr  = addr_t'((ax.addr / number_bytes) * number_bytes);
    end else begin
      ax.burst = 2'b00;
      ax.len   = 8'($urandom_range(15));
    end
    // Some bursts break the AXI rules
    if (!stream_mode && $urandom_range(99) < rule_err_rate) begin
      case ($urandom_range(
          4
      ))
        0: ax.size = 3'd6 + 3'($urandom_range(1));
        1: begin
          ax.burst = AXI_BURST_INCR;
          ax.size  = 3'd5;
          ax.addr  = addr_t'(REGION_BASE + 64'h1000 - 64);
          ax.len   = 8'd4;
        end
        2: begin
          ax.burst = 2'b10;
          ax.len   = 8'd5;
        end
        3: begin
          ax.burst = 2'b10;
          ax.size  = 3'd5;
          ax.len   = 8'd3;
          ax.addr  = addr_t'(REGION_BASE + 8);
        end
        default: begin
          ax.burst = 2'b00;
          ax.len   = 8'd16 + 8'($urandom_range(30));
        end
      endcase
    end
    g.ax = ax;
    if (write) begin
      for (int unsigned n = 0; n <= ax.len; n++) begin
        logic [255:0] data;
        logic [ 31:0] strb;
        for (int unsigned w = 0; w < 8; w++) data[32*w+:32] = $urandom;
        case ($urandom_range(
            9
        ))
          0: strb = $urandom;
          1: strb = '0;
          default: strb = '1;
        endcase
        g.wdata.push_back(data);
        g.wstrb.push_back(strb);
      end
    end
    return g;
  endfunction

  gen_t        aw_queue          [$];
  gen_t        w_queue           [$];
  gen_t        ar_queue          [$];
  int unsigned w_beat = 0;
  int unsigned bursts_sent = 0;
  int unsigned burst_budget = 0;
  logic        generating = 1'b0;
  logic [255:0] no_wdata[$];  // reads carry no write data
  logic [ 31:0] no_wstrb[$];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      io_hn_aw_valid <= 1'b0;
      io_hn_w_valid  <= 1'b0;
      io_hn_ar_valid <= 1'b0;
      io_hn_b_ready  <= 1'b0;
      io_hn_r_ready  <= 1'b0;
      aw_queue.delete();
      w_queue.delete();
      ar_queue.delete();
      w_beat = 0;
    end else begin
      // Handshakes of the cycle that ends
      if (io_hn_aw_valid && hn_io_aw_ready) begin
        void'(add_burst(1'b1, aw_queue[0].ax, aw_queue[0].wdata, aw_queue[0].wstrb));
        wr_order[aw_queue[0].ax.id].push_back(bursts.size() - 1);
        w_queue.push_back(aw_queue[0]);
        aw_queue.pop_front();
        io_hn_aw_valid <= 1'b0;
      end
      if (io_hn_ar_valid && hn_io_ar_ready) begin
        void'(add_burst(1'b0, ar_queue[0].ax, no_wdata, no_wstrb));
        rd_order[ar_queue[0].ax.id].push_back(bursts.size() - 1);
        ar_queue.pop_front();
        io_hn_ar_valid <= 1'b0;
      end
      if (io_hn_w_valid && hn_io_w_ready) begin
        w_beat++;
        if (w_beat > w_queue[0].ax.len) begin
          w_queue.pop_front();
          w_beat = 0;
        end
        io_hn_w_valid <= 1'b0;
      end

      // New bursts
      if (generating && bursts_sent < burst_budget && aw_queue.size() < 2 && ar_queue.size() < 2) begin
        logic write;
        write = ($urandom_range(99) >= traffic_reads);
        if (write) aw_queue.push_back(gen_burst(1'b1));
        else ar_queue.push_back(gen_burst(1'b0));
        bursts_sent++;
      end

      // Drive the channels
      if (aw_queue.size() != 0 && (!io_hn_aw_valid || hn_io_aw_ready)
          && (stream_mode || $urandom_range(
              99
          ) < 70)) begin
        io_hn_aw_valid <= 1'b1;
        io_hn_aw <= aw_queue[0].ax;
      end
      if (ar_queue.size() != 0 && (!io_hn_ar_valid || hn_io_ar_ready)
          && (stream_mode || $urandom_range(
              99
          ) < 70)) begin
        io_hn_ar_valid <= 1'b1;
        io_hn_ar <= ar_queue[0].ax;
      end
      if (w_queue.size() != 0 && (stream_mode || $urandom_range(99) < 85)) begin
        io_hn_w_valid <= 1'b1;
        io_hn_w.data  <= w_queue[0].wdata[w_beat];
        io_hn_w.strb  <= w_queue[0].wstrb[w_beat];
        io_hn_w.last  <= (w_beat == w_queue[0].ax.len);
      end
      io_hn_b_ready <= stream_mode || ($urandom_range(99) < ready_rate);
      io_hn_r_ready <= stream_mode || ($urandom_range(99) < ready_rate);
    end
  end

  // SLICE MODEL
  // Takes line requests, answers RETRY and CREDIT, GO and data, COMP and ERR after
  // random delays.
  typedef struct {
    int unsigned due;
    crsp_t       rsp;
  } rsp_event_t;

  typedef struct {
    int unsigned due;
    cdat_t       dat;
  } dat_event_t;

  rsp_event_t  rsp_events      [ $];
  dat_event_t  dat_events      [ $];
  int          txn_rec         [int unsigned];  // txn to record
  int          htag_txn        [int unsigned];  // htag of a GO to txn
  int unsigned htag_beats      [int unsigned];
  int unsigned credits_sent    [16];
  int unsigned retried_count   [16];
  int unsigned write_line_busy [longint unsigned];
  int unsigned next_htag = 0;
  int unsigned retry_rate = 15;
  int unsigned err_rate = 3;
  int unsigned max_delay = 40;
  int unsigned reqs_taken = 0;
  int unsigned hold_count      [longint unsigned];  // requests of a line to hold
  localparam int unsigned HOLD_DUE = 32'hffff_ffff;

  function automatic int unsigned delay();
    return stream_mode ? 2 : $urandom_range(max_delay);
  endfunction

  // Read data and COMP wait for memory, which streaming holds at its fixed latency
  function automatic int unsigned memory_delay();
    return stream_mode ? MEMORY_LATENCY : $urandom_range(max_delay);
  endfunction

  // Reads of one line and different IDs may be sent in any order, and the line
  // request does not carry the AXI ID. The ID is taken from the bridge's reorder
  // slot that the transaction ID names.
  function automatic int find_rec(creq_t req);
    logic write;
    longint unsigned line;
    int unsigned id;
    write = (req.op != OP_READ_ONCE);
    line  = longint'(req.addr) >> 6;
    id    = u_dut.u_rd.slot_id_q[req.txn[ihn_io_pkg::RD_SLOT_W-1:0]];
    foreach (recs[i]) begin
      if (!recs[i].sent && recs[i].write == write && recs[i].line == line
          && (write || recs[i].id == id)) begin
        return i;
      end
    end
    return -1;
  endfunction

  // Held answers go out from the next cycle on
  function automatic void release_held();
    foreach (rsp_events[i]) begin
      if (rsp_events[i].due >= HOLD_DUE - 8) rsp_events[i].due = cycle + 1;
    end
    foreach (dat_events[i]) begin
      if (dat_events[i].due >= HOLD_DUE - 8) dat_events[i].due = cycle + 1;
    end
    hold_count.delete();
  endfunction

  function automatic void push_rsp(int unsigned due, crsp_t rsp);
    rsp_event_t e;
    e.due = due;
    e.rsp = rsp;
    rsp_events.push_back(e);
  endfunction

  function automatic void take_request(creq_t req);
    int rec;
    logic held;
    int unsigned type_idx;
    crsp_t rsp;
    type_idx = {2'(slice_of(line_of(req.addr))), req.qos};
    held = 1'b0;
    reqs_taken++;
    if (req.src != port_idx_t'(PORT_ID)) report($sformatf("request with source %0d", req.src));
    if (req.addr[5:0] != '0) report("request address not at a line");
    if (req.granted) begin
      if (!txn_rec.exists(req.txn)) begin
        report($sformatf("re-send of txn %0h that was never retried", req.txn));
        return;
      end
      if (credits_sent[type_idx] == 0)
        report($sformatf("re-send of txn %0h without a credit", req.txn));
      else credits_sent[type_idx]--;
      retried_count[type_idx]--;
      rec = txn_rec[req.txn];
      if (recs[rec].line != (longint'(req.addr) >> 6) || recs[rec].op != req.op) begin
        report($sformatf("re-send of txn %0h changed its request", req.txn));
      end
    end else begin
      rec = find_rec(req);
      if (rec < 0) begin
        report($sformatf("unexpected request op %s addr %0h", req.op.name(), req.addr));
        return;
      end
      if (txn_rec.exists(req.txn)) report($sformatf("txn %0h reused while outstanding", req.txn));
      txn_rec[req.txn] = rec;
      recs[rec].sent   = 1'b1;
      if (req.op != recs[rec].op) begin
        report($sformatf(
               "line %0h: op %s, expected %s", recs[rec].line, req.op.name(), recs[rec].op.name()));
      end
      if (req.qos != bursts[recs[rec].burst].ax.qos[3:2]) report("request class is not AxQOS[3:2]");
      // Reads of one ID and line wait for the earlier one's data
      if (!recs[rec].write) begin
        for (int i = 0; i < rec; i++) begin
          if (!recs[i].write && recs[i].sent && !recs[i].done && recs[i].id == recs[rec].id
              && recs[i].line == recs[rec].line) begin
            report(
                $sformatf(
                "read of line %0h sent while an earlier same-ID read is outstanding", recs[rec].line
                ));
          end
        end
      end else begin
        if (write_line_busy.exists(recs[rec].line) && write_line_busy[recs[rec].line] != 0) begin
          report($sformatf("two writes to line %0h in flight", recs[rec].line));
        end
        write_line_busy[recs[rec].line] = 1;
      end
      // Lines of one FIXED burst go out in beat order
      foreach (bursts[recs[rec].burst].recs[i]) begin
        int unsigned other;
        other = bursts[recs[rec].burst].recs[i];
        if (other < rec && !recs[other].sent && recs[other].line == recs[rec].line) begin
          report("line requests of one line out of order");
        end
      end
    end

    rsp = '0;
    rsp.txn = req.txn;
    if (!stream_mode && !req.granted && $urandom_range(99) < retry_rate) begin
      rsp.kind  = RSPO_RETRY;
      rsp.slice = slice_of(line_of(req.addr));
      rsp.qos   = req.qos;
      push_rsp(cycle + delay(), rsp);
      retried_count[type_idx]++;
      return;
    end
    if (!stream_mode && $urandom_range(99) < err_rate) begin
      rsp.kind = RSPO_ERR;
      recs[rec].err = 1'b1;
      recs[rec].refused = 1'b1;
      push_rsp(cycle + delay(), rsp);
      return;
    end
    if (hold_count.exists(recs[rec].line) && hold_count[recs[rec].line] != 0) begin
      hold_count[recs[rec].line]--;
      held = 1'b1;
    end
    if (!recs[rec].write) begin
      logic err;
      int unsigned due;
      logic [1:0] err_beats;
      err = !stream_mode && ($urandom_range(99) < err_rate);
      err_beats = err ? 2'($urandom_range(1, 3)) : 2'b00;
      recs[rec].err = err;
      due = held ? HOLD_DUE - 8 : cycle + memory_delay();
      for (int unsigned beat = 0; beat < 2; beat++) begin
        dat_event_t e;
        e.due = due + $urandom_range(stream_mode ? 0 : 3);
        e.dat = '0;
        e.dat.txn = req.txn;
        e.dat.beat = beat[0];
        e.dat.state = ST_I;
        e.dat.err = err_beats[beat];
        for (int unsigned i = 0; i < 32; i++) begin
          e.dat.data[8*i+:8] = memory_byte(recs[rec].line, 32 * beat + i);
        end
        dat_events.push_back(e);
      end
    end else begin
      htag_t htag;
      htag.slice = slice_of(line_of(req.addr));
      do begin
        htag.trk = trk_idx_t'(next_htag);
        next_htag++;
      end while (htag_txn.exists(
          htag
      ));
      rsp.kind = RSPO_GO;
      rsp.htag = htag;
      htag_txn[htag] = req.txn;
      htag_beats[htag] = 0;
      push_rsp(held ? HOLD_DUE : cycle + delay(), rsp);
    end
  endfunction

  function automatic void take_write_data(dat_in_t dat);
    int unsigned txn;
    int rec;
    if (!htag_txn.exists(dat.htag)) begin
      report($sformatf("write data with unknown htag %0h", dat.htag));
      return;
    end
    txn = htag_txn[dat.htag];
    rec = txn_rec[txn];
    if (dat.kind != DATI_WRITE || dat.cancel) report("write data with wrong kind or cancel");
    if (recs[rec].op == OP_WRITE_FULL && dat.byte_en != '1)
      report("WRITE_FULL beat without every byte enable");
    if (dat.byte_en != recs[rec].be[32*dat.beat+:32]) begin
      report($sformatf(
             "line %0h beat %0d: byte enables %h, expected %h (burst %p)",
             recs[rec].line,
             dat.beat,
             dat.byte_en,
             recs[rec].be[32*dat.beat+:32],
             bursts[recs[rec].burst].ax
             ));
    end
    for (int unsigned i = 0; i < 32; i++) begin
      if (dat.byte_en[i] && dat.data[8*i+:8] != recs[rec].data[32*dat.beat+i]) begin
        report($sformatf(
               "line %0h byte %0d: data %h, expected %h",
               recs[rec].line,
               32 * dat.beat + i,
               dat.data[8*i+:8],
               recs[rec].data[32*dat.beat+i]
               ));
        break;
      end
    end
    if (htag_beats[dat.htag][dat.beat]) report("write beat sent twice");
    htag_beats[dat.htag][dat.beat] = 1'b1;
    if (htag_beats[dat.htag] == 3) begin
      crsp_t rsp;
      rsp = '0;
      rsp.kind = RSPO_COMP;
      rsp.txn = txn;
      push_rsp(cycle + memory_delay(), rsp);
      htag_txn.delete(dat.htag);
    end
  endfunction

  // Credits follow their RETRY after a delay
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      xbar_io_rsp_valid <= 1'b0;
      xbar_io_dat_valid <= 1'b0;
      xbar_io_req_ready <= 1'b0;
      xbar_io_dat_ready <= 1'b0;
    end else begin
      // Taken in the cycle that ends
      if (io_xbar_req_valid && xbar_io_req_ready) take_request(io_xbar_req);
      if (io_xbar_dat_valid && xbar_io_dat_ready) take_write_data(io_xbar_dat);
      if (xbar_io_rsp_valid) begin
        if (!io_xbar_rsp_ready) report("response not taken");
        if (xbar_io_rsp.kind == RSPO_COMP || xbar_io_rsp.kind == RSPO_ERR) begin
          int rec;
          rec = txn_rec[xbar_io_rsp.txn];
          recs[rec].done = 1'b1;
          if (recs[rec].write) write_line_busy[recs[rec].line] = 0;
          txn_rec.delete(xbar_io_rsp.txn);
        end
        if (xbar_io_rsp.kind == RSPO_RETRY) begin
          crsp_t credit;
          credit = '0;
          credit.kind = RSPO_CREDIT;
          credit.slice = xbar_io_rsp.slice;
          credit.qos = xbar_io_rsp.qos;
          push_rsp(cycle + 1 + delay(), credit);
        end
        if (xbar_io_rsp.kind == RSPO_CREDIT)
          credits_sent[{2'(xbar_io_rsp.slice), xbar_io_rsp.qos}]++;
      end
      if (xbar_io_dat_valid) begin
        int rec;
        if (!io_xbar_dat_ready) report("read data not taken");
        rec = txn_rec[xbar_io_dat.txn];
        if (recs[rec].done) report("read data after its line completed");
        htag_beats[{1'b1, xbar_io_dat.txn}][xbar_io_dat.beat] = 1'b1;
        if (htag_beats[{1'b1, xbar_io_dat.txn}] == 3) begin
          recs[rec].done = 1'b1;
          recs[rec].done_cycle = cycle;
          txn_rec.delete(xbar_io_dat.txn);
          htag_beats.delete({1'b1, xbar_io_dat.txn});
        end
      end

      // Next response and data beat
      // A due COMP gives way to other responses, so the one response link per
      // port can carry a GO and a COMP for every two write beats.
      xbar_io_rsp_valid <= 1'b0;
      begin
        int pick;
        pick = -1;
        foreach (rsp_events[i]) begin
          if (rsp_events[i].due <= cycle
              && (pick < 0 || (rsp_events[pick].rsp.kind == RSPO_COMP
                               && rsp_events[i].rsp.kind != RSPO_COMP))) begin
            pick = i;
          end
        end
        if (pick >= 0) begin
          xbar_io_rsp_valid <= 1'b1;
          xbar_io_rsp <= rsp_events[pick].rsp;
          rsp_events.delete(pick);
        end
      end
      xbar_io_dat_valid <= 1'b0;
      foreach (dat_events[i]) begin
        if (dat_events[i].due <= cycle) begin
          xbar_io_dat_valid <= 1'b1;
          xbar_io_dat <= dat_events[i].dat;
          dat_events.delete(i);
          break;
        end
      end
      xbar_io_req_ready <= stream_mode || ($urandom_range(99) < ready_rate);
      xbar_io_dat_ready <= stream_mode || ($urandom_range(99) < ready_rate);
    end
  end

  // R AND B CHECKS
  // Beats of one burst come in order. Bursts of different IDs may interleave,
  // but a burst yields R to another ID only after a beat that leaves its line.
  int r_burst[NUM_IDS];
  int unsigned r_beat[NUM_IDS];
  int r_open = -1;  // burst of the last R beat, until its last beat
  int unsigned r_beats_total = 0;
  int unsigned w_beats_total = 0;
  int unsigned b_count = 0;
  int unsigned r_first_cycle = 0;
  int unsigned r_last_cycle = 0;
  int unsigned w_first_cycle = 0;
  int unsigned w_last_cycle = 0;
  int unsigned r_switches = 0;

  initial foreach (r_burst[id]) r_burst[id] = -1;

  function automatic logic leaves_line(int burst, int unsigned beat);
    if (bursts[burst].rule_err || beat + 1 >= bursts[burst].beat_addr.size()) return 1'b0;
    return (bursts[burst].beat_addr[beat] >> 6) != (bursts[burst].beat_addr[beat+1] >> 6);
  endfunction

  always @(posedge clk) begin
    if (rst_n && hn_io_r_valid && io_hn_r_ready) begin
      int unsigned id;
      int burst;
      id = hn_io_r.id;
      r_beats_total++;
      burst = -1;
      if (id >= NUM_IDS) begin
        report($sformatf("R beat with ID %0d", id));
      end else if (r_burst[id] >= 0) begin
        burst = r_burst[id];
      end else if (rd_order[id].size() == 0) begin
        report($sformatf("R beat with ID %0d and no burst outstanding", id));
      end else begin
        burst = rd_order[id][0];
        r_burst[id] = burst;
        r_beat[id] = 0;
      end
      if (r_open >= 0 && burst != r_open) begin
        int unsigned open_id;
        open_id = bursts[r_open].ax.id;
        if (!leaves_line(r_open, r_beat[open_id] - 1)) begin
          report($sformatf("R beat of ID %0d inside a line of the burst of ID %0d (beat %0d)", id,
                           open_id, r_beat[open_id] - 1));
        end
        r_switches++;
      end
      if (burst >= 0) begin
        burst_t b;
        logic   last;
        int unsigned beat;
        b = bursts[burst];
        beat = r_beat[id];
        last = (beat == b.ax.len);
        if (hn_io_r.last != last)
          report($sformatf("RLAST %0d on beat %0d of %0d", hn_io_r.last, beat, b.ax.len + 1));
        if (b.rule_err) begin
          if (hn_io_r.resp != AXI_SLVERR)
            report("burst that breaks the AXI rules not answered SLVERR");
        end else begin
          int unsigned rec;
          logic [31:0] lanes;
          rec = b.beat_rec[beat];
          if (!recs[rec].done) begin
            report(
                $sformatf(
                "R beat %0d before line %0h data arrived (burst %p)", beat, recs[rec].line, b.ax
                ));
          end
          if (hn_io_r.resp != (recs[rec].err ? AXI_SLVERR : AXI_OKAY)) begin
            report($sformatf(
                   "line %0h: RRESP %0d, error %0d", recs[rec].line, hn_io_r.resp, recs[rec].err));
          end
          lanes = lanes_of(
            b.beat_addr[beat],
            b.ax.size,
            beat == 0 || b.ax.burst == 2'b00,
            (longint'(b.ax.addr) >> b.ax.size) << b.ax.size
          );
          if (!recs[rec].refused) begin
            for (int unsigned lane = 0; lane < 32; lane++) begin
              int unsigned byte_idx;
              byte_idx = (b.beat_addr[beat][5] ? 32 : 0) + lane;
              if (lanes[lane] && hn_io_r.data[8*lane+:8] != memory_byte(
                      recs[rec].line, byte_idx
                  )) begin
                report($sformatf("R data of line %0h byte %0d wrong", recs[rec].line, byte_idx));
                break;
              end
            end
          end
        end
        r_beat[id]++;
        r_open = burst;
        if (last) begin
          void'(rd_order[id].pop_front());
          r_burst[id] = -1;
          r_open = -1;
        end
      end
    end
    if (rst_n && io_hn_w_valid && hn_io_w_ready) begin
      w_beats_total++;
      if (w_first_cycle == 0) w_first_cycle = cycle;
      w_last_cycle = cycle;
    end
    if (rst_n && hn_io_r_valid && io_hn_r_ready) begin
      if (r_first_cycle == 0) r_first_cycle = cycle;
      r_last_cycle = cycle;
    end
    if (rst_n && hn_io_b_valid && io_hn_b_ready) begin
      int unsigned id;
      id = hn_io_b.id;
      b_count++;
      if (id >= NUM_IDS || wr_order[id].size() == 0) begin
        report($sformatf("B with ID %0d and no burst outstanding", id));
      end else begin
        burst_t b;
        logic   slverr;
        b = bursts[wr_order[id][0]];
        slverr = b.rule_err;
        foreach (b.recs[i]) begin
          if (!recs[b.recs[i]].done)
            report($sformatf("B before line %0h completed", recs[b.recs[i]].line));
          if (recs[b.recs[i]].err && !b.ax.lock) slverr = 1'b1;
        end
        if (hn_io_b.resp != (slverr ? AXI_SLVERR : AXI_OKAY)) begin
          report($sformatf("BRESP %0d, expected %0d", hn_io_b.resp, slverr ? 2 : 0));
        end
        void'(wr_order[id].pop_front());
      end
    end
  end

  // RULE-BREAK EVENTS
  // Each rule break is reported RULE_ERR_DELAY cycles after its handshake, for
  // reads and writes alike, so that a read and a write handshaken together reach
  // the register block together.
  localparam int unsigned RULE_ERR_DELAY = 2;

  typedef struct {
    int unsigned due;
    int unsigned id;
  } rule_event_t;

  int unsigned rule_errs_seen = 0;
  int unsigned rule_errs_expected = 0;
  int unsigned rule_pairs_sent = 0;  // rule-breaking AR and AW in one cycle
  int unsigned rule_pairs_seen = 0;
  int unsigned ar_handshakes = 0;
  rule_event_t rd_rule_due[$];
  rule_event_t wr_rule_due[$];

  task automatic check_rule_event(string channel, logic valid, int unsigned id,
                                  ref rule_event_t due[$]);
    if (due.size() != 0 && due[0].due < cycle) begin
      report($sformatf(
             "%s rule break of ID %0d not reported %0d cycles after its handshake",
             channel,
             due[0].id,
             RULE_ERR_DELAY
             ));
      void'(due.pop_front());
    end
    if (valid) begin
      if (due.size() == 0 || due[0].due != cycle) begin
        report($sformatf(
               "%s rule break of ID %0d reported with no handshake %0d cycles before",
               channel,
               id,
               RULE_ERR_DELAY
               ));
      end else begin
        if (id != due[0].id) begin
          report($sformatf(
                 "%s rule break reported with ID %0d, expected %0d", channel, id, due[0].id));
        end
        void'(due.pop_front());
      end
    end
  endtask

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_rule_due.delete();
      wr_rule_due.delete();
    end else begin
      logic rd_break;
      logic wr_break;
      rd_break = io_hn_ar_valid && hn_io_ar_ready && rule_error(io_hn_ar);
      wr_break = io_hn_aw_valid && hn_io_aw_ready && rule_error(io_hn_aw);
      if (io_hn_ar_valid && hn_io_ar_ready) ar_handshakes++;
      rule_errs_seen += int'(io_regs_status.rd_axi_err) + int'(io_regs_status.wr_axi_err);
      rule_errs_expected += int'(rd_break) + int'(wr_break);
      if (rd_break && wr_break) rule_pairs_sent++;
      if (io_regs_status.rd_axi_err && io_regs_status.wr_axi_err) rule_pairs_seen++;
      check_rule_event("read", io_regs_status.rd_axi_err, io_regs_status.rd_axi_err_id,
                       rd_rule_due);
      check_rule_event("write", io_regs_status.wr_axi_err, io_regs_status.wr_axi_err_id,
                       wr_rule_due);
      if (rd_break) rd_rule_due.push_back('{due: cycle + RULE_ERR_DELAY, id: io_hn_ar.id});
      if (wr_break) wr_rule_due.push_back('{due: cycle + RULE_ERR_DELAY, id: io_hn_aw.id});
    end
  end

  // READY AND VALID IN RESET AND INIT
  // The first edge is left out: with a random start state the flops take their reset there
  always @(posedge clk) begin
    if ((!rst_n || !regs_io_init_done) && cycle > 0) begin
      if (hn_io_aw_ready || hn_io_w_ready || hn_io_ar_ready) report("ready high in reset or init");
    end
    if (!rst_n && cycle > 0 && (hn_io_b_valid || hn_io_r_valid)) report("B or R valid in reset");
  end

  // PHASES
  function automatic logic quiet();
    logic busy;
    busy = aw_queue.size() != 0 || ar_queue.size() != 0 || w_queue.size() != 0;
    for (int unsigned id = 0; id < NUM_IDS; id++) begin
      busy = busy || rd_order[id].size() != 0 || wr_order[id].size() != 0;
    end
    return !busy && rsp_events.size() == 0 && dat_events.size() == 0;
  endfunction

  task automatic run_bursts(int unsigned count);
    int unsigned waited;
    bursts_sent = 0;
    burst_budget = count;
    generating = 1'b1;
    waited = 0;
    while ((bursts_sent < burst_budget || !quiet()) && waited < DRAIN_LIMIT + 200 * count) begin
      @(posedge clk);
      waited++;
    end
    generating = 1'b0;
    if (!quiet()) report("traffic did not drain");
  endtask

  task automatic clear_model();
    recs.delete();
    bursts.delete();
    for (int unsigned id = 0; id < NUM_IDS; id++) begin
      rd_order[id].delete();
      wr_order[id].delete();
    end
    rsp_events.delete();
    dat_events.delete();
    txn_rec.delete();
    htag_txn.delete();
    htag_beats.delete();
    write_line_busy.delete();
    foreach (credits_sent[t]) begin
      credits_sent[t]  = 0;
      retried_count[t] = 0;
    end
    foreach (r_burst[id]) r_burst[id] = -1;
    r_open = -1;
  endtask

  task automatic reset_dut(int unsigned init_cycles);
    @(negedge clk);
    rst_n = 1'b0;
    regs_io_init_done = 1'b0;
    repeat (4) @(posedge clk);
    clear_model();
    rst_n = 1'b1;
    repeat (init_cycles) @(posedge clk);
    regs_io_init_done = 1'b1;
  endtask

  // DIRECTED BURSTS
  function automatic gen_t directed_burst(logic write, int unsigned id, longint unsigned addr,
                                          logic [1:0] burst, int unsigned len);
    gen_t g;
    g.ax = '0;
    g.ax.id = IO_ID_W'(id);
    g.ax.addr = addr_t'(addr);
    g.ax.size = 3'd5;
    g.ax.burst = burst;
    g.ax.len = 8'(len);
    if (write) begin
      for (int unsigned n = 0; n <= len; n++) begin
        logic [255:0] data;
        for (int unsigned w = 0; w < 8; w++) data[32*w+:32] = $urandom;
        g.wdata.push_back(data);
        g.wstrb.push_back('1);
      end
    end
    return g;
  endfunction

  task automatic drain();
    int unsigned waited;
    waited = 0;
    while (!quiet() && waited < DRAIN_LIMIT) begin
      @(posedge clk);
      waited++;
    end
    if (!quiet()) report("traffic did not drain");
  endtask

  // A held read line: the first read of line H by ID 0 gets no data until it is
  // released. A FIXED burst of ID 0 on H must wait for it in its own slots, while
  // the reads of IDs 1 to 3 behind it, one of them on H, complete.
  task automatic held_read_line();
    longint unsigned base;
    base = REGION_BASE + 64'h2000;
    hold_count[base>>6] = 1;
    ar_queue.push_back(directed_burst(1'b0, 0, base, AXI_BURST_INCR, 1));
    ar_queue.push_back(directed_burst(1'b0, 0, base + 32, 2'b00, 3));
    ar_queue.push_back(directed_burst(1'b0, 1, base + 64'h40, AXI_BURST_INCR, 3));
    ar_queue.push_back(directed_burst(1'b0, 2, base + 64'h100, AXI_BURST_INCR, 1));
    ar_queue.push_back(directed_burst(1'b0, 1, base, AXI_BURST_INCR, 1));
    ar_queue.push_back(directed_burst(1'b0, 3, base + 64'h200, 2'b00, 2));
    repeat (HOLD_CYCLES) @(posedge clk);
    for (int unsigned id = 1; id < NUM_IDS; id++) begin
      if (rd_order[id].size() != 0) begin
        report($sformatf("held read line: %0d bursts of ID %0d wait behind ID 0",
                         rd_order[id].size(), id));
      end
    end
    if (rd_order[0].size() != 2) report("held read line: ID 0 answered while its line is held");
    release_held();
    drain();
  endtask

  // B per ID: the write of ID 0 gets no GO until it is released, and the write
  // of ID 1 to another line is answered meanwhile.
  task automatic b_per_id();
    longint unsigned base;
    base = REGION_BASE + 64'h3000;
    hold_count[base>>6] = 1;
    aw_queue.push_back(directed_burst(1'b1, 0, base, AXI_BURST_INCR, 1));
    aw_queue.push_back(directed_burst(1'b1, 1, base + 64'h80, AXI_BURST_INCR, 1));
    repeat (HOLD_CYCLES) @(posedge clk);
    if (wr_order[1].size() != 0) report("B of ID 1 waits behind ID 0");
    if (wr_order[0].size() != 1) report("B of ID 0 sent while its line is held");
    release_held();
    drain();
  endtask

  // A held write line: the second write of line X waits in its entry for the
  // first, whose GO is held, while writes of other lines and IDs complete.
  task automatic held_write_line();
    longint unsigned base;
    base = REGION_BASE + 64'h3400;
    hold_count[base>>6] = 1;
    aw_queue.push_back(directed_burst(1'b1, 0, base, AXI_BURST_INCR, 1));
    aw_queue.push_back(directed_burst(1'b1, 0, base, AXI_BURST_INCR, 1));
    aw_queue.push_back(directed_burst(1'b1, 1, base + 64'h40, AXI_BURST_INCR, 1));
    aw_queue.push_back(directed_burst(1'b1, 2, base + 64'h100, AXI_BURST_INCR, 3));
    repeat (HOLD_CYCLES) @(posedge clk);
    for (int unsigned id = 1; id < 3; id++) begin
      if (wr_order[id].size() != 0) report($sformatf("held write line: ID %0d waits behind it", id));
    end
    if (wr_order[0].size() != 2) report("held write line: ID 0 answered while its line is held");
    release_held();
    drain();
  endtask

  // With every data slot full, a beat that does not close a line is still taken.
  task automatic beat_without_slot();
    longint unsigned base;
    int unsigned start;
    int unsigned lines;
    base  = REGION_BASE + 64'h5000;
    lines = ihn_io_pkg::WR_SLOTS;
    // The slots are filled by one burst within a 4 KiB page, and the next
    // burst starts on the page after it
    for (int unsigned l = 0; l < lines; l++) hold_count[(base>>6)+l] = 1;
    for (int unsigned l = 0; l < 4; l++) hold_count[((base+64'h1000)>>6)+l] = 1;
    start = w_beats_total;
    aw_queue.push_back(directed_burst(1'b1, 0, base, AXI_BURST_INCR, 2 * lines - 1));
    aw_queue.push_back(directed_burst(1'b1, 0, base + 64'h1000, AXI_BURST_INCR, 7));
    repeat (HOLD_CYCLES) @(posedge clk);
    if (w_beats_total - start != 2 * ihn_io_pkg::WR_SLOTS + 1) begin
      report($sformatf("%0d W beats taken with the data slots full, expected %0d",
                       w_beats_total - start, 2 * ihn_io_pkg::WR_SLOTS + 1));
    end
    release_held();
    drain();
  endtask

  // Eighteen one-line reads with their data held: the bridge takes 16 and
  // holds ARREADY low for the rest until data comes back.
  task automatic read_burst_limit();
    longint unsigned base;
    int unsigned start;
    base  = REGION_BASE + 64'h8000;
    start = ar_handshakes;
    for (int unsigned n = 0; n < ihn_io_pkg::RD_BURSTS + 2; n++) begin
      hold_count[(base>>6)+n] = 1;
      ar_queue.push_back(directed_burst(1'b0, n % NUM_IDS, base + 64 * n, AXI_BURST_INCR, 0));
    end
    repeat (HOLD_CYCLES) @(posedge clk);
    if (ar_handshakes - start != ihn_io_pkg::RD_BURSTS) begin
      report($sformatf("%0d read bursts accepted with their data held, limit %0d",
                       ar_handshakes - start, ihn_io_pkg::RD_BURSTS));
    end
    release_held();
    drain();
  endtask

  // Waits until the one-line read of ID 1 has been answered, or until the limit
  task automatic wait_other_id(inout int burst, inout int unsigned waited,
                               input int unsigned limit);
    while (waited < limit && (burst < 0 || rd_order[1].size() != 0)) begin
      @(posedge clk);
      waited++;
      if (burst < 0 && rd_order[1].size() != 0) burst = rd_order[1][0];
    end
  endtask

  // R of the read of ID 1 must follow its data within one memory latency
  task automatic check_other_id(int burst, string what);
    int unsigned rec;
    if (burst < 0 || rd_order[1].size() != 0) begin
      report($sformatf("%s: the read of ID 1 was not answered", what));
    end else begin
      rec = bursts[burst].recs[0];
      $display("%s: R of ID 1 %0d cycles after its data", what, cycle - recs[rec].done_cycle);
      if (cycle - recs[rec].done_cycle > MEMORY_LATENCY) begin
        report($sformatf("%s: R of ID 1 %0d cycles after its data", what,
                         cycle - recs[rec].done_cycle));
      end
    end
  endtask

  // A FIXED read of ID 0 with a read of ID 1 behind it, at the fixed memory
  // latency. R of ID 1 must follow its data within one memory latency.
  task automatic fixed_read_other_id();
    longint unsigned base;
    int unsigned waited;
    int burst;
    base  = REGION_BASE + 64'h6000;
    burst = -1;
    stream_mode = 1'b1;
    ar_queue.push_back(directed_burst(1'b0, 0, base, 2'b00, 15));
    ar_queue.push_back(directed_burst(1'b0, 1, base + 64'h400, AXI_BURST_INCR, 1));
    waited = 0;
    wait_other_id(burst, waited, DRAIN_LIMIT);
    check_other_id(burst, "FIXED read");
    drain();
    stream_mode = 1'b0;
  endtask

  // A two-line INCR read of ID 0 whose second line is held, a one-line read of
  // ID 1 and a one-line read of ID 0 behind it, at the fixed memory latency.
  // R of ID 1 must follow its data within one memory latency, while the later
  // read of ID 0 waits for the held burst.
  task automatic held_later_line_other_id();
    longint unsigned base;
    int unsigned waited;
    int burst;
    base = REGION_BASE + 64'ha000;
    burst = -1;
    stream_mode = 1'b1;
    hold_count[(base>>6)+1] = 1;
    ar_queue.push_back(directed_burst(1'b0, 0, base, AXI_BURST_INCR, 3));
    ar_queue.push_back(directed_burst(1'b0, 1, base + 64'h400, AXI_BURST_INCR, 1));
    ar_queue.push_back(directed_burst(1'b0, 0, base + 64'h800, AXI_BURST_INCR, 1));
    waited = 0;
    wait_other_id(burst, waited, HOLD_CYCLES);
    if (rd_order[0].size() != 2) begin
      report($sformatf("held later line: %0d bursts of ID 0 open while its line is held, expected 2",
                       rd_order[0].size()));
    end
    release_held();
    wait_other_id(burst, waited, DRAIN_LIMIT);
    check_other_id(burst, "held later line");
    drain();
    stream_mode = 1'b0;
  endtask

  // A FIXED write of ID 0, then four 8-line writes of ID 1, at the fixed memory
  // latency. Every B must be in within two round trips of the W beats.
  task automatic fixed_write_other_id();
    int unsigned other_bursts = 4;
    longint unsigned base;
    int unsigned start;
    int unsigned limit;
    base = REGION_BASE + 64'h7000;
    stream_mode = 1'b1;
    aw_queue.push_back(directed_burst(1'b1, 0, base, 2'b00, 15));
    for (int unsigned n = 0; n < other_bursts; n++) begin
      aw_queue.push_back(directed_burst(1'b1, 1, base + 64'h400 + 64'h200 * n, AXI_BURST_INCR, 15));
    end
    start = cycle;
    limit = 16 * (other_bursts + 1) + 2 * MEMORY_LATENCY;
    drain();
    $display("FIXED write: every B in %0d cycles", cycle - start);
    if (cycle - start > limit) begin
      report($sformatf("FIXED write: every B in %0d cycles, limit %0d", cycle - start, limit));
    end
    stream_mode = 1'b0;
  endtask

  // Two 16-line writes of ID 0 to the same lines, so the second one's lines
  // wait behind the first one's until its COMPs, then two 8-line writes of ID 1
  // to other lines, at the fixed memory latency. The W beats of ID 1 must be
  // taken at about one per cycle while the lines of ID 0 wait.
  task automatic waiting_lines_other_id();
    longint unsigned base;
    int unsigned start;
    int unsigned waited;
    int unsigned first;
    int unsigned last;
    base = REGION_BASE + 64'h9000;
    stream_mode = 1'b1;
    start = w_beats_total;
    for (int unsigned n = 0; n < 2; n++) begin
      aw_queue.push_back(directed_burst(1'b1, 0, base, AXI_BURST_INCR, 31));
    end
    for (int unsigned n = 0; n < 2; n++) begin
      aw_queue.push_back(directed_burst(1'b1, 1, base + 64'h800 + 64'h200 * n, AXI_BURST_INCR, 15));
    end
    first = 0;
    last = 0;
    waited = 0;
    while (waited < DRAIN_LIMIT && w_beats_total - start < 96) begin
      @(posedge clk);
      waited++;
      if (first == 0 && w_beats_total - start >= 64) first = cycle;
    end
    last = cycle;
    $display("waiting lines: 32 W beats of ID 1 in %0d cycles", last - first);
    if (w_beats_total - start < 96 || last - first > 48) begin
      report($sformatf("waiting lines: 32 W beats of ID 1 in %0d cycles, limit 48", last - first));
    end
    drain();
    stream_mode = 1'b0;
  endtask

  // A read and a write of size 64 bytes handshaken in one cycle, and another
  // such pair in the next cycle. Both breaks of each pair are reported in one
  // cycle, and none is lost.
  task automatic rule_breaks_together();
    longint unsigned base;
    int unsigned pairs_sent;
    int unsigned pairs_seen;
    int unsigned seen;
    gen_t read_burst;
    gen_t write_burst;
    base = REGION_BASE + 64'hb000;
    pairs_sent = rule_pairs_sent;
    pairs_seen = rule_pairs_seen;
    seen = rule_errs_seen;
    stream_mode = 1'b1;
    @(negedge clk);
    for (int unsigned n = 0; n < 2; n++) begin
      read_burst = directed_burst(1'b0, n, base, AXI_BURST_INCR, 0);
      read_burst.ax.size = 3'd6;
      write_burst = directed_burst(1'b1, n + 2, base + 64'h40, AXI_BURST_INCR, 0);
      write_burst.ax.size = 3'd6;
      ar_queue.push_back(read_burst);
      aw_queue.push_back(write_burst);
    end
    drain();
    repeat (RULE_ERR_DELAY + 1) @(posedge clk);
    if (rule_pairs_sent - pairs_sent != 2 || rule_pairs_seen - pairs_seen != 2
        || rule_errs_seen - seen != 4) begin
      report($sformatf(
             "rule breaks together: %0d pairs sent, %0d pairs and %0d breaks reported, expected 2, 2 and 4",
             rule_pairs_sent - pairs_sent,
             rule_pairs_seen - pairs_seen,
             rule_errs_seen - seen
             ));
    end
    stream_mode = 1'b0;
  endtask

  task automatic check_complete();
    foreach (recs[i]) begin
      if (!recs[i].sent) begin
        report($sformatf("line %0h of burst %0d never requested", recs[i].line, recs[i].burst));
        break;
      end
    end
  endtask

  initial begin
    int unsigned start_r;
    int unsigned start_w;
    real r_rate;
    real w_rate;

    reset_dut(50);

    // Random traffic with retries, errors and backpressure
    run_bursts(RANDOM_BURSTS);
    check_complete();
    if (rule_errs_seen != rule_errs_expected || rule_errs_expected == 0) begin
      report($sformatf(
             "%0d AXI rule errors reported, %0d expected", rule_errs_seen, rule_errs_expected));
    end
    $display("random: %0d bursts, %0d line records, %0d R beats, %0d W beats, %0d B, %0d R switches",
             bursts.size(), recs.size(), r_beats_total, w_beats_total, b_count, r_switches);

    // Reset in mid-traffic, then an access in the first cycle after init
    bursts_sent  = 0;
    burst_budget = RESET_BURSTS;
    generating   = 1'b1;
    repeat (300) @(posedge clk);
    generating = 1'b0;
    reset_dut(10);
    rule_errs_seen = 0;
    rule_errs_expected = 0;
    run_bursts(RESET_BURSTS);
    check_complete();

    // Held lines and B per ID, with no retries or errors
    retry_rate = 0;
    err_rate   = 0;
    held_read_line();
    b_per_id();
    held_write_line();
    beat_without_slot();
    read_burst_limit();
    fixed_read_other_id();
    held_later_line_other_id();
    fixed_write_other_id();
    waiting_lines_other_id();
    rule_breaks_together();
    check_complete();
    retry_rate = 15;
    err_rate   = 3;
    $display("directed: held lines and B per ID done");

    // Streaming: long reads and writes with no stalls at the master or the slices
    stream_mode = 1'b1;
    traffic_reads = 100;
    // The rate is taken from the first to the last beat on the AXI data channel
    start_r = r_beats_total;
    r_first_cycle = 0;
    run_bursts(STREAM_BURSTS);
    r_rate = real'(r_beats_total - start_r) / real'(r_last_cycle - r_first_cycle + 1);
    traffic_reads = 0;
    start_w = w_beats_total;
    w_first_cycle = 0;
    run_bursts(STREAM_BURSTS);
    w_rate = real'(w_beats_total - start_w) / real'(w_last_cycle - w_first_cycle + 1);
    $display("streaming: %.3f R beats and %.3f W beats per cycle", r_rate, w_rate);
    if (r_rate < STREAM_MIN_RATE || w_rate < STREAM_MIN_RATE) begin
      report($sformatf("streaming below %.2f beats per cycle", STREAM_MIN_RATE));
    end
    check_complete();
    if (rule_errs_seen != rule_errs_expected) begin
      report($sformatf(
             "%0d AXI rule errors reported after the reset, %0d expected",
             rule_errs_seen,
             rule_errs_expected
             ));
    end

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED with %0d errors", errors);
    $finish;
  end

  initial begin
    #(2 * 3000000);
    report("watchdog");
    $display("TEST FAILED");
    $finish;
  end

endmodule
