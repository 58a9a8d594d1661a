// Slice-level test of the caching flows: cluster and memory models around one slice.
module tb_slice;

  import ihn_pkg::*;

  localparam int unsigned SLICE = 0;
  localparam int unsigned PERIOD = 10;
  localparam int unsigned TXNS = 256;
  localparam int unsigned TIMEOUT_CYCLES = 2000000;
  localparam int unsigned DEFAULT_RANDOM_CYCLES = 6000;

  typedef longint unsigned key_t;

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #(PERIOD / 2) clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // DUT SIGNALS
  logic         [ NUM_PORTS-1:0] req_valid;
  creq_t        [ NUM_PORTS-1:0] req;
  logic         [ NUM_PORTS-1:0] req_ready;
  logic         [NUM_CPORTS-1:0] rsp_in_valid;
  rsp_in_t      [NUM_CPORTS-1:0] rsp_in;
  logic                          dat_in_valid;
  dat_in_t                       dat_in;
  slc_dat_t                      dat_in_beat;
  logic         [NUM_CPORTS-1:0] snp_valid;
  csnp_t        [NUM_CPORTS-1:0] snp;
  logic         [NUM_CPORTS-1:0] snp_ready;
  logic         [ NUM_PORTS-1:0] rsp_valid;
  crsp_t        [ NUM_PORTS-1:0] rsp;
  logic         [ NUM_PORTS-1:0] rsp_ready;
  logic         [ NUM_PORTS-1:0] dat_valid;
  cdat_t        [ NUM_PORTS-1:0] dat;
  logic         [ NUM_PORTS-1:0] dat_ready;
  logic                          aw_valid;
  mem_ax_t                       aw;
  logic                          aw_ready;
  logic                          w_valid;
  mem_w_t                        w;
  logic                          w_ready;
  logic                          b_valid;
  mem_b_t                        b;
  logic                          b_ready;
  logic                          ar_valid;
  mem_ax_t                       ar;
  logic                          ar_ready;
  logic                          r_valid;
  mem_r_t                        r;
  logic                          r_ready;
  slc_cfg_t                      cfg;
  slc_dbg_req_t                  dbg_req;
  logic                          dbg_ack;
  slc_dbg_rsp_t                  dbg_rsp;
  slc_dbg_req_t                  clr_req;
  logic                          clr_ack;
  slc_status_t                   status;

  ihn_slice #(
      .SLICE_ID(SLICE)
  ) u_slice (
      .clk                  (clk),
      .rst_n                (rst_n),
      .xbar_slc_req_valid   (req_valid),
      .xbar_slc_req         (req),
      .slc_xbar_req_ready   (req_ready),
      .xbar_slc_rsp_valid   (rsp_in_valid),
      .xbar_slc_rsp         (rsp_in),
      .xbar_slc_dat_valid   (dat_in_valid),
      .xbar_slc_dat         (dat_in_beat),
      .slc_xbar_snp_valid   (snp_valid),
      .slc_xbar_snp         (snp),
      .xbar_slc_snp_ready   (snp_ready),
      .slc_xbar_rsp_valid   (rsp_valid),
      .slc_xbar_rsp         (rsp),
      .xbar_slc_rsp_ready   (rsp_ready),
      .slc_xbar_dat_valid   (dat_valid),
      .slc_xbar_dat         (dat),
      .xbar_slc_dat_ready   (dat_ready),
      .hn_mem_aw_valid      (aw_valid),
      .hn_mem_aw            (aw),
      .mem_hn_aw_ready      (aw_ready),
      .hn_mem_w_valid       (w_valid),
      .hn_mem_w             (w),
      .mem_hn_w_ready       (w_ready),
      .mem_hn_b_valid       (b_valid),
      .mem_hn_b             (b),
      .hn_mem_b_ready       (b_ready),
      .hn_mem_ar_valid      (ar_valid),
      .hn_mem_ar            (ar),
      .mem_hn_ar_ready      (ar_ready),
      .mem_hn_r_valid       (r_valid),
      .mem_hn_r             (r),
      .hn_mem_r_ready       (r_ready),
      .regs_slc_cfg         (cfg),
      .regs_slc_dbg_req     (dbg_req),
      .slc_regs_dbg_ack     (dbg_ack),
      .slc_regs_dbg_rsp     (dbg_rsp),
      .regs_slc_lost_clr_req(clr_req),
      .slc_regs_lost_clr_ack(clr_ack),
      .slc_regs_status      (status)
  );

  // CHECK BOOKKEEPING
  int unsigned errors = 0;
  int unsigned checks = 0;

  function automatic void fail(string message);
    errors++;
    $display("ERROR [cycle %0d] %s", cycle, message);
  endfunction

  function automatic void check(bit condition, string message);
    checks++;
    if (!condition) begin
      fail(message);
    end
  endfunction

  // CONFIGURATION
  // Reset tables of the large build: MESI ports 0 and 1, MEI ports 2 to 5 with the
  // non-allocating shared read on 4 and 5.
  function automatic policy_t port_policy(int port);
    table_t t;
    t = reset_table(CPORT_IS_MEI[port], CPORT_READ_NONALLOC[port]);
    return t.policy;
  endfunction

  function automatic bit is_mei(int port);
    return CPORT_IS_MEI[port];
  endfunction

  initial begin
    cfg = '0;
    for (int port = 0; port < NUM_CPORTS; port++) begin
      cfg.policy[port] = port_policy(port);
    end
    cfg.domain = '1;
    cfg.link_up = '1;
    cfg.reserve[3] = trk_count_t'(NUM_TRK / 8);
    cfg.reserve[2] = trk_count_t'(NUM_TRK / 16);
    cfg.reserve[1] = trk_count_t'(NUM_TRK / 16);
    cfg.reserve[0] = '0;
    cfg.age_limit = 8'h40;
    dbg_req = '0;
    clr_req = '0;
  end

  // DATA PATTERN
  // Every beat names its line, beat and version, so a stale or misplaced beat shows.
  function automatic data_t make_data(line_addr_t line, logic beat, int unsigned version);
    data_t d;
    d = '0;
    d[255:224] = version;
    d[223:190] = line;
    d[189] = beat;
    d[127:96] = version ^ 32'h5a5a_5a5a;
    d[63:32] = 32'(line) ^ 32'hc3c3_3c3c;
    d[31:0] = ~version;
    return d;
  endfunction

  function automatic int unsigned data_version(data_t d);
    return d[255:224];
  endfunction

  function automatic line_addr_t make_line(int unsigned set, int unsigned tag);
    return line_from(slice_idx_t'(SLICE), set_t'(set), tag_t'(tag));
  endfunction

  // GOLDEN STATE
  int unsigned gold[key_t];  // latest version of each line
  bit unmodelled[key_t];  // lines whose content left the version model

  function automatic int unsigned gold_of(line_addr_t line);
    return gold.exists(key_t'(line)) ? gold[key_t'(line)] : 0;
  endfunction

  // MEMORY MODEL
  // Reads return after a latency in any order across IDs. Writes land when both W
  // beats are in, and B follows after the latency.
  data_t mem[key_t];
  int unsigned mem_lat_min = 10;
  int unsigned mem_lat_max = 10;
  int unsigned ar_ready_pct = 100;
  int unsigned mem_reads[key_t];
  int unsigned mem_writes[key_t];
  longint last_b_cycle[key_t];
  longint last_ar_cycle[key_t];
  longint first_ar_cycle = -1;

  typedef struct {
    logic [MEM_ID_W-1:0] id;
    line_addr_t          line;
    longint              due;
  } mem_job_t;

  mem_job_t ar_jobs[$];
  mem_job_t aw_jobs[$];
  mem_job_t b_jobs[$];
  logic [MEM_ID_W-1:0] r_id;
  line_addr_t r_line;
  logic r_beat;
  bit r_busy = 0;
  int unsigned w_beats = 0;
  data_t w_data[2];
  byte_en_t w_strb[2];
  bit mem_err_line[key_t];  // reads of the line are answered SLVERR
  int unsigned err_beats[NUM_PORTS];
  int unsigned mem_errs = 0;

  function automatic key_t beat_key(line_addr_t line, logic beat);
    return {key_t'(line), beat};
  endfunction

  function automatic data_t mem_read(line_addr_t line, logic beat);
    key_t key;
    key = beat_key(line, beat);
    return mem.exists(key) ? mem[key] : make_data(line, beat, 0);
  endfunction

  function automatic int unsigned mem_latency();
    return mem_lat_min + ($urandom % (mem_lat_max - mem_lat_min + 1));
  endfunction

  // CLUSTER MODELS
  // Line state per port (absent means I), the version each copy holds, and the
  // write-back buffer of each port.
  state_e cstate[key_t];
  int unsigned cver[key_t];
  bit wb_pending[key_t];
  int unsigned wb_ver[key_t];
  bit wb_cancel[key_t];
  bit line_busy[key_t];  // the port has a request outstanding on the line

  function automatic key_t port_key(int port, line_addr_t line);
    return (key_t'(port) << 40) | key_t'(line);
  endfunction

  function automatic state_e state_of(int port, line_addr_t line);
    key_t key;
    key = port_key(port, line);
    return cstate.exists(key) ? cstate[key] : ST_I;
  endfunction

  function automatic void set_state(int port, line_addr_t line, state_e state,
                                    int unsigned version);
    key_t key;
    key = port_key(port, line);
    if (state == ST_I) begin
      cstate.delete(key);
      cver.delete(key);
    end else begin
      cstate[key] = state;
      cver[key]   = version;
    end
  endfunction

  // Outstanding requests
  typedef struct {
    bit          valid;
    op_e         op;
    line_addr_t  line;
    qos_t        qos;
    longint      accepted;
    int unsigned gold_at_accept;
    bit          retried;
    int unsigned beats;
    htag_t       htag;
    state_e      state;
    bit          data_ok;
    bit          got_grant;
    bit          got_data;
    bit          got_go;
    longint      go_cycle;
    longint      old_queued_cycle;  // second beat of an atomic's old line queued for the port
    longint      data_cycle;
    int unsigned version;  // version of the first data beat
    amo_e        amo;
    logic [2:0]  size;
    logic [5:0]  offset;
    byte_en_t    wr_en[2];  // byte enables of a partial write
  } txn_rec_t;

  txn_rec_t txns[NUM_PORTS][TXNS];
  int unsigned txn_next[NUM_PORTS];
  int unsigned outstanding[NUM_PORTS];
  creq_t req_queue[NUM_PORTS][$];
  int unsigned retried[NUM_PORTS][$];
  int unsigned done_count = 0;
  int unsigned done_port[NUM_PORTS];
  longint last_progress = 0;

  // Channels into the slice
  rsp_in_t rsp_queue[NUM_CPORTS][$];
  dat_in_t dat_queue[$];
  int unsigned dat_src_queue[$];  // source port of each queued beat
  bit hold_write[NUM_PORTS];  // write data of the port is held back

  // Operand of atomics and bytes of partial writes
  data_t operand_data = {8{32'h0123_4567}};
  longint comp_cycle[key_t];  // last COMP per port and line

  // Every COMP that leaves the slice, taken by its port or dropped at a lost link
  typedef struct {
    int unsigned txn;
    longint      cycle;
  } comp_out_t;

  comp_out_t comps_out[NUM_PORTS][$];

  // Snoops waiting for their answer
  typedef struct {
    csnp_t  msg;
    longint due;
  } snoop_job_t;

  snoop_job_t snoop_jobs[NUM_CPORTS][$];
  int unsigned snp_delay_min = 1;
  int unsigned snp_delay_max = 4;
  int unsigned snoops_seen[NUM_CPORTS];
  longint last_snoop_cycle[key_t];  // per port and line
  bit hold_snoops[NUM_CPORTS];
  bit hold_rsp[NUM_CPORTS];  // responses of the port wait in its channel
  bit hold_dat_out[NUM_PORTS];  // outbound data to the port waits in the slice
  int unsigned rsps_seen[NUM_PORTS];  // responses taken by each port
  int unsigned beats_seen[NUM_PORTS];  // data beats taken by each port

  // Backpressure on the outbound channels, and how often a unique grant is written
  int unsigned out_ready_pct = 100;
  int unsigned rsp_slow_pct[NUM_PORTS] = '{default: 100};  // a slow port's response readiness
  bit hold_rsp_out[NUM_PORTS];  // outbound responses to the port wait in the slice
  int unsigned store_pct = 50;

  // Counters of what the flows did
  int unsigned grants_dataless[NUM_PORTS];
  int unsigned grants_data[NUM_PORTS];
  longint last_data_cycle[key_t];  // per port and line
  longint accept_cycle[key_t];     // last acceptance per port and line
  int unsigned wb_cancelled = 0;
  int unsigned retries = 0;
  int unsigned refused = 0;

  typedef struct {
    int         port;
    line_addr_t line;
    snp_e       op;
    longint     cycle;
  } snoop_log_t;

  snoop_log_t snoop_log[$];
  bit log_snoops = 0;
  bit verbose = 0;

  int unsigned random_cycles = DEFAULT_RANDOM_CYCLES;

  initial begin
    verbose = $test$plusargs("verbose");
    void'($value$plusargs("random_cycles=%d", random_cycles));
  end

  dat_in_t held_dat[NUM_PORTS][$];

  bit divert_snoop_dat[NUM_PORTS];  // snoop beats of the port wait in held_dat

  function automatic void push_dat(int src, dat_in_t beat);
    if (beat.kind == DATI_SNOOP && divert_snoop_dat[src]) begin
      held_dat[src].push_back(beat);
      return;
    end
    if (beat.kind == DATI_WRITE && hold_write[src]) begin
      held_dat[src].push_back(beat);
      return;
    end
    dat_queue.push_back(beat);
    dat_src_queue.push_back(src);
  endfunction

  function automatic void release_writes(int src, bit drop);
    hold_write[src] = 0;
    while (held_dat[src].size() > 0) begin
      dat_in_t beat;
      beat = held_dat[src].pop_front();
      if (!drop) begin
        push_dat(src, beat);
      end
    end
  endfunction

  // REQUEST ISSUE
  function automatic int unsigned issue(int port, op_e op, line_addr_t line, qos_t qos = 0);
    int unsigned txn;
    creq_t request;
    key_t key;
    txn = txn_next[port];
    for (int unsigned tries = 0; tries < TXNS && txns[port][txn].valid; tries++) begin
      txn = (txn + 1) % TXNS;
    end
    if (txns[port][txn].valid) begin
      fail($sformatf("port %0d has no free transaction ID", port));
      return 0;
    end
    txn_next[port] = (txn + 1) % TXNS;
    txns[port][txn] = '{
        valid: 1,
        op: op,
        line: line,
        qos: qos,
        accepted: -1,
        gold_at_accept: 0,
        retried: 0,
        beats: 0,
        htag: '0,
        state: ST_I,
        data_ok: 1,
        got_grant: 0,
        got_data: 0,
        got_go: 0,
        go_cycle: -1,
        old_queued_cycle: -1,
        data_cycle: -1,
        version: 0,
        amo: AMO_SWAP,
        size: 3'd3,
        offset: '0,
        wr_en: '{default: '1}
    };
    outstanding[port]++;
    key = port_key(port, line);
    if (port < NUM_CPORTS) begin
      line_busy[key] = 1;
    end

    // A write-back moves the dirty line into the buffer and an evict drops it
    if (op == OP_WRITE_BACK) begin
      wb_pending[key] = 1;
      wb_ver[key] = cver[key];
      wb_cancel[key] = 0;
      set_state(port, line, ST_I, 0);
    end else if (op == OP_EVICT) begin
      set_state(port, line, ST_I, 0);
    end

    request = '0;
    request.op = op;
    request.addr = {line, LINE_OFFSET_W'(0)};
    request.src = port_idx_t'(port);
    request.txn = txn_t'(txn);
    request.qos = qos;
    request.granted = 1'b0;
    request.size = 3'd6;
    req_queue[port].push_back(request);
    return txn;
  endfunction

  function automatic int unsigned issue_amo(int port, line_addr_t line, logic [5:0] offset,
                                            logic [2:0] size, amo_e amo);
    int unsigned txn;
    txn = issue(port, OP_ATOMIC, line);
    txns[port][txn].amo = amo;
    txns[port][txn].size = size;
    txns[port][txn].offset = offset;
    req_queue[port][$].addr = {line, offset};
    req_queue[port][$].size = size;
    req_queue[port][$].amo = amo;
    return txn;
  endfunction

  function automatic void finish_txn(int port, int unsigned txn);
    key_t key;
    key = port_key(port, txns[port][txn].line);
    txns[port][txn].valid = 0;
    outstanding[port]--;
    line_busy.delete(key);
    done_count++;
    done_port[port]++;
    last_progress = cycle;
  endfunction

  function automatic void store(int port, line_addr_t line);
    int unsigned version;
    version = gold_of(line) + 1;
    gold[key_t'(line)] = version;
    set_state(port, line, ST_UD, version);
  endfunction

  // SINGLE WRITER, MANY READERS
  function automatic void check_swmr(line_addr_t line);
    int unsigned owners;
    int unsigned sharers;
    owners  = 0;
    sharers = 0;
    for (int port = 0; port < NUM_CPORTS; port++) begin
      case (state_of(
          port, line
      ))
        ST_S: sharers++;
        ST_UC, ST_UD: owners++;
        default: ;
      endcase
    end
    check(owners <= 1 && (owners == 0 || sharers == 0), $sformatf(
          "line %h has %0d owners and %0d sharers", line, owners, sharers));
  endfunction

  // RESPONSES FROM THE SLICE
  function automatic void take_rsp(int port, crsp_t msg);
    int unsigned txn;
    key_t key;
    txn = int'(msg.txn);
    case (msg.kind)
      RSPO_RETRY: begin
        check(txns[port][txn].valid, $sformatf("port %0d retry for idle txn %0d", port, txn));
        txns[port][txn].retried = 1;
        retried[port].push_back(txn);
        retries++;
      end
      RSPO_CREDIT: begin
        int found;
        creq_t request;
        found = -1;
        for (int i = 0; i < retried[port].size(); i++) begin
          if (found < 0 && txns[port][retried[port][i]].qos == msg.qos) begin
            found = i;
          end
        end
        if (found < 0) begin
          fail($sformatf("port %0d credit for class %0d without a retried request", port, msg.qos));
        end else begin
          txn = retried[port][found];
          retried[port].delete(found);
          request = '0;
          request.op = txns[port][txn].op;
          request.addr = {txns[port][txn].line, LINE_OFFSET_W'(0)};
          request.src = port_idx_t'(port);
          request.txn = txn_t'(txn);
          request.qos = txns[port][txn].qos;
          request.granted = 1'b1;
          request.size = 3'd6;
          // A request on the channel stays there until it is taken
          if (req_valid[port] && !req_ready[port]) begin
            req_queue[port].insert(1, request);
          end else begin
            req_queue[port].push_front(request);
          end
        end
      end
      RSPO_GRANT: begin
        line_addr_t line;
        check(txns[port][txn].valid && txns[port][txn].op == OP_CLEAN_UNIQUE, $sformatf(
              "port %0d dataless grant for txn %0d", port, txn));
        line = txns[port][txn].line;
        key  = port_key(port, line);
        // A dataless grant is only right while the requester still holds its copy
        check(
            state_of(port, line) == ST_S, $sformatf(
            "port %0d dataless grant on line %h held in %s", port, line, state_of(port, line).name()
            ));
        check(msg.state == ST_UC, $sformatf("port %0d dataless grant in %s", port, msg.state.name()
              ));
        set_state(port, line, ST_UC, cver.exists(key) ? cver[key] : 0);
        check_swmr(line);
        grants_dataless[port]++;
        rsp_queue[port].push_back('{kind: RSPI_COMP_ACK, htag: msg.htag, had_line: 0, data: 0,
                                  dirty: 0, keep: 0});
        if (($urandom % 100) < store_pct) begin
          store(port, line);
        end
        finish_txn(port, txn);
      end
      RSPO_GO: begin
        line_addr_t line;
        check(txns[port][txn].valid && (txns[port][txn].op inside {OP_WRITE_BACK, OP_WRITE_FULL,
              OP_WRITE_PARTIAL, OP_ATOMIC}), $sformatf("port %0d go-ahead for txn %0d", port, txn));
        line = txns[port][txn].line;
        key  = port_key(port, line);
        txns[port][txn].got_go = 1;
        txns[port][txn].go_cycle = cycle;
        // GO and the old line may reach the port in either order, but GO leaves
        // only once the old line has been read out of the line buffer
        if (txns[port][txn].op == OP_ATOMIC) begin
          check(txns[port][txn].old_queued_cycle >= 0 && txns[port][txn].old_queued_cycle < cycle,
                $sformatf("port %0d atomic GO before its old line was read from the buffer", port));
        end
        if (txns[port][txn].op != OP_WRITE_BACK) begin
          write_data(port, txn, msg.htag);
          return;
        end
        if (wb_cancel[key]) begin
          wb_cancelled++;
        end
        for (int beat = 0; beat < BEATS; beat++) begin
          push_dat(port, '{kind: DATI_WRITE, htag: msg.htag, beat: beat[0], dirty: 1'b1,
                           cancel: wb_cancel[key], byte_en: '1,
                           data: make_data(line, beat[0], wb_ver[key])});
        end
      end
      RSPO_COMP: begin
        check(txns[port][txn].valid && (txns[port][txn].op inside {OP_WRITE_BACK, OP_EVICT,
              OP_WRITE_FULL, OP_WRITE_PARTIAL, OP_ATOMIC, OP_CLEAN_SHARED, OP_CLEAN_INVALID,
              OP_MAKE_INVALID}), $sformatf("port %0d completion for txn %0d", port, txn));
        comp_cycle[port_key(port, txns[port][txn].line)] = cycle;
        if (txns[port][txn].op inside {OP_WRITE_FULL, OP_WRITE_PARTIAL}) begin
          check(txns[port][txn].got_go, $sformatf("port %0d write completed without GO", port));
        end
        if (txns[port][txn].op == OP_ATOMIC) begin
          check(txns[port][txn].got_go && txns[port][txn].got_data, $sformatf(
                "port %0d atomic completed without its old line and GO", port));
        end
        if (txns[port][txn].op == OP_WRITE_BACK) begin
          key = port_key(port, txns[port][txn].line);
          wb_pending.delete(key);
        end
        finish_txn(port, txn);
      end
      RSPO_ERR: begin
        // Only a caching request from outside the domain is refused
        check(
            txns[port][txn].valid && (txns[port][txn].op inside {OP_READ_SHARED, OP_READ_UNIQUE,
              OP_CLEAN_UNIQUE, OP_WRITE_BACK, OP_EVICT}) && (port >= NUM_CPORTS || !cfg.domain[port]),
            $sformatf("port %0d refused txn %0d", port, txn));
        refused++;
        finish_txn(port, txn);
      end
      default: begin
        fail($sformatf("port %0d unexpected response %s txn %0d", port, msg.kind.name(), txn));
        if (txns[port][txn].valid) begin
          finish_txn(port, txn);
        end
      end
    endcase
  endfunction

  // DATA FROM THE SLICE
  function automatic void take_dat(int port, cdat_t beat);
    int unsigned txn;
    line_addr_t  line;
    txn = int'(beat.txn);
    if (!txns[port][txn].valid) begin
      fail($sformatf("port %0d data for idle txn %0d", port, txn));
      return;
    end
    line = txns[port][txn].line;
    check(!beat.err || mem_err_line.exists(key_t'(line)), $sformatf(
          "port %0d data error on line %h", port, line));
    if (beat.err) begin
      err_beats[port]++;
    end
    check(beat.beat == txns[port][txn].beats[0], $sformatf(
          "port %0d beat %0d out of order on line %h", port, beat.beat, line));
    // A copy that is kept must be the latest. Data without a grant may be overtaken
    // by a store that follows its snoop, but never be older than the request.
    if (unmodelled.exists(key_t'(line))) begin
      // Content written by a partial write or an atomic is checked in memory
    end else if (beat.state == ST_I) begin
      if (beat.data != make_data(
              line, beat.beat, data_version(beat.data)
          ) || data_version(
              beat.data
          ) < txns[port][txn].gold_at_accept || data_version(
              beat.data
          ) > gold_of(
              line
          )) begin
        txns[port][txn].data_ok = 0;
        fail($sformatf(
             "port %0d line %h beat %0d has version %0d, expected %0d to %0d",
             port,
             line,
             beat.beat,
             data_version(
                 beat.data
             ),
             txns[port][txn].gold_at_accept,
             gold_of(
                 line
             )
             ));
      end
    end else if (beat.data != make_data(line, beat.beat, gold_of(line))) begin
      txns[port][txn].data_ok = 0;
      fail($sformatf(
           "port %0d line %h beat %0d has version %0d, latest is %0d",
           port,
           line,
           beat.beat,
           data_version(
               beat.data
           ),
           gold_of(
               line
           )
           ));
    end
    if (txns[port][txn].beats == 0) begin
      txns[port][txn].htag  = beat.htag;
      txns[port][txn].state = beat.state;
      txns[port][txn].version = data_version(beat.data);
    end else begin
      check(beat.htag == txns[port][txn].htag && beat.state == txns[port][txn].state, $sformatf(
            "port %0d beats of line %h disagree", port, line));
    end
    txns[port][txn].beats++;
    if (txns[port][txn].beats == BEATS) begin
      grant_with_data(port, txn);
    end
  endfunction

  function automatic void grant_with_data(int port, int unsigned txn);
    line_addr_t line;
    state_e state;
    op_e op;
    line = txns[port][txn].line;
    state = txns[port][txn].state;
    op = txns[port][txn].op;
    grants_data[port]++;
    last_data_cycle[port_key(port, line)] = cycle;
    case (op)
      OP_READ_ONCE: check(state == ST_I, $sformatf("read once granted %s", state.name()));
      OP_ATOMIC: begin
        check(state == ST_I, $sformatf("atomic old line granted %s", state.name()));
      end
      OP_READ_UNIQUE, OP_CLEAN_UNIQUE:
      check(state == ST_UC, $sformatf("port %0d unique read granted %s", port, state.name()));
      OP_READ_SHARED: begin
        if (port < NUM_CPORTS && is_mei(port)) begin
          check(state inside {ST_UC, ST_I}, $sformatf("MEI port %0d granted %s", port, state.name()
                ));
          check(state != ST_I || port_policy(port).read_nonalloc, $sformatf(
                "port %0d granted I without the non-allocating policy", port));
        end else begin
          check(state inside {ST_S, ST_UC}, $sformatf("port %0d granted %s", port, state.name()));
        end
      end
      default: fail($sformatf("port %0d data for %s", port, op.name()));
    endcase
    // A caching port acknowledges every data response, grant I included
    if (port < NUM_CPORTS) begin
      if (state != ST_I) begin
        set_state(port, line, state, gold_of(line));
        check_swmr(line);
      end
      rsp_queue[port].push_back('{kind: RSPI_COMP_ACK, htag: txns[port][txn].htag, had_line: 0,
                                data: 0, dirty: 0, keep: 0});
      if (state == ST_UC && ($urandom % 100) < store_pct) begin
        store(port, line);
      end
    end
    txns[port][txn].got_data = 1;
    txns[port][txn].data_cycle = cycle;
    // An atomic finishes with its COMP
    if (op != OP_ATOMIC) begin
      finish_txn(port, txn);
    end
  endfunction

  // Write data after GO: a whole new version for a full write, the marked bytes of
  // a new version for a partial write, the operand for an atomic
  function automatic void write_data(int port, int unsigned txn, htag_t htag);
    line_addr_t line;
    int unsigned version;
    line = txns[port][txn].line;
    if (txns[port][txn].op == OP_ATOMIC) begin
      for (int beat = 0; beat < BEATS; beat++) begin
        push_dat(port, '{kind: DATI_WRITE, htag: htag, beat: beat[0], dirty: 1'b1, cancel: 1'b0,
                         byte_en: operand_enables(txns[port][txn].offset, txns[port][txn].size,
                                                  beat[0]), data: operand_data});
      end
      return;
    end
    version = gold_of(line) + 1;
    gold[key_t'(line)] = version;
    for (int beat = 0; beat < BEATS; beat++) begin
      push_dat(port, '{kind: DATI_WRITE, htag: htag, beat: beat[0], dirty: 1'b1, cancel: 1'b0,
                       byte_en: txns[port][txn].wr_en[beat], data: make_data(line, beat[0], version)});
    end
  endfunction

  function automatic byte_en_t operand_enables(logic [5:0] offset, logic [2:0] size, logic beat);
    byte_en_t enables;
    enables = '0;
    if (offset[5] == beat) begin
      for (int i = 0; i < (1 << size); i++) begin
        enables[int'(offset[4:0])+i] = 1'b1;
      end
    end
    return enables;
  endfunction

  function automatic bit discard_ok(line_addr_t line);
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int txn = 0; txn < TXNS; txn++) begin
        if (txns[port][txn].valid && txns[port][txn].line == line
            && (txns[port][txn].op inside {OP_WRITE_FULL, OP_MAKE_INVALID})) begin
          return 1;
        end
      end
    end
    return 0;
  endfunction

  // SNOOP ANSWERS
  function automatic void answer_snoop(int port, csnp_t msg);
    line_addr_t line;
    key_t key;
    state_e state;
    logic had;
    logic data;
    logic dirty;
    logic keep;
    int unsigned version;
    state_e next;
    line = line_of(msg.addr);
    key = port_key(port, line);
    state = state_of(port, line);
    had = 0;
    data = 0;
    dirty = 0;
    keep = 0;
    version = 0;
    next = state;

    if (wb_pending.exists(key) && !wb_cancel[key]) begin
      // Answered from the write-back buffer, which any snoop here cancels
      had = 1;
      if (msg.op != SNP_INVALID) begin
        data = 1;
        dirty = 1;
        version = wb_ver[key];
      end
      wb_cancel[key] = 1;
    end else begin
      case (state)
        ST_S: begin
          had = 1;
          if (msg.op inside {SNP_UNIQUE, SNP_INVALID}) begin
            next = ST_I;
          end
        end
        ST_UC, ST_UD: begin
          had = 1;
          version = cver[key];
          dirty = (state == ST_UD);
          if (msg.op == SNP_INVALID) begin
            // Only a full write or a make-invalid may discard dirty data
            check(state != ST_UD || discard_ok(line), $sformatf(
                  "port %0d invalidated dirty line %h without data", port, line));
            next  = ST_I;
            dirty = 0;
          end else begin
            data = 1;
            if (msg.op == SNP_CLEAN) begin
              next = ST_UC;
            end else if (msg.op == SNP_SHARED && !is_mei(port)) begin
              next = ST_S;
            end else begin
              next = ST_I;
            end
          end
        end
        default: ;
      endcase
      if (next != state) begin
        set_state(port, line, next, version);
      end
    end

    if (data) begin
      check(version == gold_of(line), $sformatf(
            "port %0d holds line %h at version %0d, latest %0d", port, line, version, gold_of(line)
            ));
    end
    keep = (next != ST_I) && !wb_pending.exists(key);
    rsp_queue[port].push_back('{kind: RSPI_SNP_RESP, htag: msg.htag, had_line: had, data: data,
                              dirty: dirty, keep: keep});
    if (data) begin
      for (int beat = 0; beat < BEATS; beat++) begin
        push_dat(port, '{kind: DATI_SNOOP, htag: msg.htag, beat: beat[0], dirty: dirty,
                         cancel: 1'b0, byte_en: '1, data: make_data(line, beat[0], version)});
      end
    end
  endfunction

  // Every beat names the port that sent it
  port_idx_t dat_in_src = '0;

  assign dat_in_beat = '{src: dat_in_src, msg: dat_in};

  // CYCLE LOOP
  // Inputs are driven at the falling edge, and the handshakes are read one step
  // later, when the slice's combinational outputs have settled.
  initial begin
    req_valid = '0;
    req = '0;
    rsp_in_valid = '0;
    rsp_in = '0;
    dat_in_valid = 1'b0;
    dat_in = '0;
    snp_ready = '0;
    rsp_ready = '0;
    dat_ready = '0;
    aw_ready = 1'b0;
    w_ready = 1'b0;
    b_valid = 1'b0;
    b = '0;
    ar_ready = 1'b0;
    r_valid = 1'b0;
    r = '0;
  end

  always begin
    @(negedge clk);
    if (rst_n) begin
      drive();
      #1;
      observe();
    end
  end

  function automatic void drive();
    // Requests
    for (int port = 0; port < NUM_PORTS; port++) begin
      req_valid[port] = req_queue[port].size() > 0;
      req[port] = req_valid[port] ? req_queue[port][0] : '0;
    end

    // Responses and data into the slice
    for (int port = 0; port < NUM_CPORTS; port++) begin
      rsp_in_valid[port] = !hold_rsp[port] && rsp_queue[port].size() > 0;
      rsp_in[port] = rsp_in_valid[port] ? rsp_queue[port][0] : '0;
    end
    dat_in_valid = dat_queue.size() > 0;
    dat_in = dat_in_valid ? dat_queue[0] : '0;
    dat_in_src = dat_in_valid ? port_idx_t'(dat_src_queue[0]) : '0;

    // Outbound readiness
    for (int port = 0; port < NUM_PORTS; port++) begin
      rsp_ready[port] = ($urandom % 100) < out_ready_pct;
      if (rsp_slow_pct[port] < 100 && rsp_ready[port]) rsp_ready[port] = ($urandom % 100) < rsp_slow_pct[port];
      if (hold_rsp_out[port]) rsp_ready[port] = 1'b0;
      dat_ready[port] = !hold_dat_out[port] && (($urandom % 100) < out_ready_pct);
    end
    for (int port = 0; port < NUM_CPORTS; port++) begin
      snp_ready[port] = ($urandom % 100) < out_ready_pct;
    end

    // Memory
    ar_ready = ($urandom % 100) < ar_ready_pct;
    aw_ready = 1'b1;
    w_ready  = 1'b1;
    if (!r_busy) begin
      int pick;
      pick = -1;
      foreach (ar_jobs[i]) begin
        if (ar_jobs[i].due <= cycle && (pick < 0 || $urandom % 2 == 0)) begin
          pick = i;
        end
      end
      if (pick >= 0) begin
        r_busy = 1;
        r_id   = ar_jobs[pick].id;
        r_line = ar_jobs[pick].line;
        r_beat = 0;
        ar_jobs.delete(pick);
      end
    end
    r_valid = r_busy;
    r = '0;
    if (r_busy) begin
      r.id   = r_id;
      r.data = mem_read(r_line, r_beat);
      r.resp = mem_err_line.exists(key_t'(r_line)) ? AXI_SLVERR : AXI_OKAY;
      r.last = r_beat;
    end
    b_valid = b_jobs.size() > 0 && b_jobs[0].due <= cycle;
    b = '0;
    if (b_valid) begin
      b.id   = b_jobs[0].id;
      b.resp = AXI_OKAY;
    end
  endfunction

  function automatic bit link_ok(int port);
    return port >= NUM_CPORTS || cfg.link_up[port];
  endfunction

  function automatic void observe();
    // Old lines of atomics entering the outbound queues
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (u_slice.u_datapath.u_outbound.out_push[port] && u_slice.u_datapath.u_outbound.out_data[port].beat) begin
        int unsigned txn;
        txn = int'(u_slice.u_datapath.u_outbound.out_data[port].txn);
        if (txn < TXNS && txns[port][txn].valid && txns[port][txn].op == OP_ATOMIC
            && txns[port][txn].old_queued_cycle < 0) begin
          txns[port][txn].old_queued_cycle = cycle;
        end
      end
    end

    // Requests accepted
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (req_valid[port] && req_ready[port]) begin
        creq_t request;
        request = req_queue[port].pop_front();
        txns[port][int'(request.txn)].accepted = cycle;
        txns[port][int'(request.txn)].gold_at_accept = gold_of(line_of(request.addr));
        accept_cycle[port_key(port, line_of(request.addr))] = cycle;
      end
    end

    // Inbound channels always sink
    for (int port = 0; port < NUM_CPORTS; port++) begin
      if (rsp_in_valid[port]) begin
        void'(rsp_queue[port].pop_front());
      end
    end
    if (dat_in_valid) begin
      void'(dat_queue.pop_front());
      void'(dat_src_queue.pop_front());
    end

    // Outbound responses and data
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (rsp_valid[port] && rsp_ready[port] && rsp[port].kind == RSPO_COMP) begin
        comps_out[port].push_back('{txn: int'(rsp[port].txn), cycle: cycle});
      end
      // A port whose link is down drops what reaches it
      if (rsp_valid[port] && rsp_ready[port] && link_ok(port)) begin
        rsps_seen[port]++;
        take_rsp(port, rsp[port]);
      end
      if (dat_valid[port] && dat_ready[port] && link_ok(port)) begin
        beats_seen[port]++;
        take_dat(port, dat[port]);
      end
    end

    // Snoops
    for (int port = 0; port < NUM_CPORTS; port++) begin
      if (snp_valid[port] && snp_ready[port] && link_ok(port)) begin
        int unsigned delay;
        delay = snp_delay_min + ($urandom % (snp_delay_max - snp_delay_min + 1));
        check(snp[port].htag.slice == slice_idx_t'(SLICE), "snoop with a foreign slice tag");
        check(snp[port].addr[LINE_OFFSET_W-1:0] == '0, "snoop address not line aligned");
        snoop_jobs[port].push_back('{msg: snp[port], due: cycle + delay});
        snoops_seen[port]++;
        last_snoop_cycle[port_key(port, line_of(snp[port].addr))] = cycle;
        if (log_snoops) begin
          snoop_log.push_back('{port: port, line: line_of(snp[port].addr), op: snp[port].op,
                              cycle: cycle});
        end
      end
      if (!hold_snoops[port]) begin
        while (snoop_jobs[port].size() > 0 && snoop_jobs[port][0].due <= cycle) begin
          answer_snoop(port, snoop_jobs[port][0].msg);
          void'(snoop_jobs[port].pop_front());
        end
      end
    end

    // Memory
    if (ar_valid && ar_ready) begin
      line_addr_t line;
      line = line_of(ar.addr);
      check(
          ar.addr[LINE_OFFSET_W-1:0] == '0 && ar.len == 8'd1 && ar.size == AXI_SIZE_32B
            && ar.burst == AXI_BURST_INCR,
          "AR is not a two-beat line burst");
      ar_jobs.push_back('{id: ar.id, line: line, due: cycle + mem_latency()});
      mem_reads[key_t'(line)] = mem_reads.exists(key_t'(line)) ? mem_reads[key_t'(line)] + 1 : 1;
      last_ar_cycle[key_t'(line)] = cycle;
    end
    if (r_valid && r_ready) begin
      if (r_beat) begin
        r_busy = 0;
      end
      r_beat = 1;
    end
    if (aw_valid && aw_ready) begin
      line_addr_t line;
      line = line_of(aw.addr);
      check(
          aw.addr[LINE_OFFSET_W-1:0] == '0 && aw.len == 8'd1 && aw.size == AXI_SIZE_32B
            && aw.burst == AXI_BURST_INCR,
          "AW is not a two-beat line burst");
      aw_jobs.push_back('{id: aw.id, line: line, due: 0});
    end
    if (w_valid && w_ready) begin
      w_data[w_beats] = w.data;
      w_strb[w_beats] = w.strb;
      check(w.last == (w_beats == 1), "W last flag misplaced");
      w_beats++;
    end
    if (w_beats == 2 && aw_jobs.size() > 0) begin
      mem_job_t job;
      job = aw_jobs.pop_front();
      for (int beat = 0; beat < BEATS; beat++) begin
        data_t old;
        old = mem_read(job.line, beat[0]);
        for (int i = 0; i < BYTE_EN_W; i++) begin
          if (w_strb[beat][i]) begin
            old[8*i+:8] = w_data[beat][8*i+:8];
          end
        end
        mem[beat_key(job.line, beat[0])] = old;
      end
      w_beats = 0;
      mem_writes[key_t'(job.line)] = mem_writes.exists(key_t'(job.line)) ?
          mem_writes[key_t'(job.line)] + 1 : 1;
      job.due = cycle + mem_latency();
      b_jobs.push_back(job);
    end
    if (b_valid && b_ready) begin
      mem_job_t job;
      job = b_jobs.pop_front();
      last_b_cycle[key_t'(job.line)] = cycle;
    end
    if (ar_valid && first_ar_cycle < 0) begin
      first_ar_cycle = cycle;
    end
  endfunction

  // TEST HELPERS
  task automatic wait_cycles(int unsigned n);
    repeat (n) @(posedge clk);
  endtask

  // Wait until every port is idle and every snoop has been answered
  task automatic quiesce(string what);
    longint start;
    bit idle;
    start = cycle;
    idle  = 0;
    while (!idle) begin
      @(posedge clk);
      idle = 1;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (outstanding[port] != 0 || req_queue[port].size() != 0) begin
          idle = 0;
        end
      end
      for (int port = 0; port < NUM_CPORTS; port++) begin
        if (snoop_jobs[port].size() != 0 || rsp_queue[port].size() != 0) begin
          idle = 0;
        end
      end
      if (dat_queue.size() != 0 || ar_jobs.size() != 0 || b_jobs.size() != 0 || r_busy) begin
        idle = 0;
      end
      if (u_slice.trk_arb_free != '1) begin
        idle = 0;
      end
      if (cycle - start > 20000) begin
        fail($sformatf("%s: no quiet state after 20000 cycles", what));
        dump_outstanding();
        return;
      end
    end
    wait_cycles(8);
  endtask

  function automatic void dump_outstanding();
    for (int port = 0; port < NUM_PORTS; port++) begin
      for (int txn = 0; txn < TXNS; txn++) begin
        if (txns[port][txn].valid) begin
          $display("  port %0d txn %0d %s line %h accepted %0d retried %0d beats %0d", port, txn,
                   txns[port][txn].op.name(), txns[port][txn].line, txns[port][txn].accepted,
                   txns[port][txn].retried, txns[port][txn].beats);
        end
      end
    end
  endfunction

  // Run one request to completion
  task automatic run(int port, op_e op, line_addr_t line);
    int unsigned txn;
    txn = issue(port, op, line);
    while (txns[port][txn].valid) begin
      @(posedge clk);
    end
  endtask

  // Hold a line at a port: read it unique and store to it, or read it shared
  task automatic own(int port, line_addr_t line);
    run(port, OP_READ_UNIQUE, line);
    if (state_of(port, line) == ST_UC) begin
      store(port, line);
    end
  endtask

  // FILTER BACKDOOR
  // Entries are read from the flop arrays of the way banks. Data bits sit in the low
  // bits of each code word, so the entry is read without decoding.
  localparam int unsigned ENTRY_W = $bits(sf_entry_t);

  typedef logic [ENTRY_CODE_W-1:0] entry_code_t;

  set_t        peek_set = '0;
  entry_code_t peek_code      [NUM_WAYS];
  set_t        poke_set;
  entry_code_t poke_code;
  logic        poke_en = 1'b0;
  way_t        poke_way;

  for (genvar way = 0; way < NUM_WAYS; way++) begin : g_backdoor
    assign peek_code[way] = u_slice.u_sf.g_way[way].u_bank.g_flop.word_q[peek_set];

    always @(poke_en) begin
      if (poke_en && poke_way == way_t'(way)) begin
        force u_slice.u_sf.g_way[way].u_bank.wr_en = 1'b1;
        force u_slice.u_sf.g_way[way].u_bank.wr_addr = poke_set;
        force u_slice.u_sf.g_way[way].u_bank.wr_data = poke_code;
      end else begin
        release u_slice.u_sf.g_way[way].u_bank.wr_en;
        release u_slice.u_sf.g_way[way].u_bank.wr_addr;
        release u_slice.u_sf.g_way[way].u_bank.wr_data;
      end
    end
  end

  function automatic sf_entry_t entry_at(int unsigned way);
    return peek_code[way][ENTRY_W-1:0];
  endfunction

  // Way holding a line, or -1
  task automatic find_way(line_addr_t line, output int found);
    peek_set = set_of(line);
    #1;
    found = -1;
    for (int way = 0; way < NUM_WAYS; way++) begin
      sf_entry_t entry;
      entry = entry_at(way);
      if (entry.state != ST_I && entry.tag == tag_of(line)) begin
        found = way;
      end
    end
  endtask

  // Flip two bits of a stored way for one idle cycle of its write port
  task automatic inject_ue(set_t set, way_t way);
    @(negedge clk);
    peek_set = set;
    #1;
    poke_set  = set;
    poke_way  = way;
    poke_code = peek_code[way] ^ entry_code_t'(39'h3);
    poke_en   = 1'b1;
    @(negedge clk);
    poke_en = 1'b0;
  endtask

  // Every line a cluster holds has its presence bit in the filter
  task automatic check_inclusion();
    key_t keys[$];
    foreach (cstate[key]) begin
      keys.push_back(key);
    end
    foreach (keys[i]) begin
      int port;
      line_addr_t line;
      int way;
      sf_entry_t entry;
      port = int'(keys[i] >> 40);
      line = line_addr_t'(keys[i]);
      find_way(line, way);
      if (way < 0) begin
        // A lost set may have dropped the entry; its lookups broadcast instead
        peek_set = set_of(line);
        #1;
        check(u_slice.u_sf.u_state_ram.g_flop.word_q[set_of(line)][PLRU_W], $sformatf(
              "port %0d holds line %h with no filter entry", port, line));
      end else begin
        entry = entry_at(way);
        check(entry.presence[port], $sformatf(
              "port %0d holds line %h without its presence bit", port, line));
        if (cstate[keys[i]] inside {ST_UC, ST_UD}) begin
          check(
              (entry.state inside {ST_UC, ST_UD}) && entry.presence == (cport_vec_t'(1) << port),
              $sformatf(
              "owner %0d of line %h but entry %s %b", port, line, entry.state.name(), entry.presence
              ));
        end
      end
    end
  endtask

  // Memory holds the latest version of every line that no cluster holds dirty
  function automatic void check_memory();
    foreach (gold[key]) begin
      bit dirty_somewhere;
      line_addr_t line;
      line = line_addr_t'(key);
      dirty_somewhere = 0;
      for (int port = 0; port < NUM_CPORTS; port++) begin
        if (state_of(port, line) == ST_UD) begin
          dirty_somewhere = 1;
        end
      end
      if (!dirty_somewhere) begin
        check(data_version(mem_read(line, 0)) == gold[key] && mem_read(line, 0) == make_data(
              line, 0, gold[key]) && mem_read(line, 1) == make_data(line, 1, gold[key]), $sformatf(
              "memory holds version %0d of line %h, latest is %0d",
              data_version(
                  mem_read(line, 0)
              ),
              line,
              gold[key]
              ));
      end
    end
  endfunction

  // FLOW STATISTICS
  // Counts of the flow starts, read from the decide stage's record, so a run shows
  // which paths it has covered.
  int unsigned flow_count[16];
  int unsigned lost_lookups = 0;
  int unsigned victims = 0;
  int unsigned deferred_victims = 0;
  int unsigned reruns = 0;

  always @(posedge clk) begin
    if (rst_n && u_slice.dec_trk_start_s5.valid) begin
      flow_count[int'(u_slice.dec_trk_start_s5.flow)]++;
      if (u_slice.dec_trk_start_s5.vic_valid) begin
        victims++;
        if (!u_slice.dec_trk_start_s5.vic_snp_sent) begin
          deferred_victims++;
        end
      end
    end
    if (rst_n && u_slice.sf_op_s4.valid && u_slice.sf_dec_lookup_s4.lost
        && (u_slice.sf_op_s4.kind inside {PK_NEW, PK_RERUN})) begin
      lost_lookups++;
    end
    if (rst_n && u_slice.trk_arb_rerun_valid && u_slice.arb_trk_rerun_ready) begin
      reruns++;
    end
  end

  function automatic void report_flows(string what);
    $display("%s: reads %0d, upgrades %0d, write-backs %0d, evicts %0d, refused %0d, replays %0d",
             what, flow_count[0], flow_count[1], flow_count[2], flow_count[3], flow_count[4],
             flow_count[5]);
    $display("%s: writes %0d, atomics %0d, maintenance %0d", what, flow_count[6], flow_count[7],
             flow_count[8]);
    $display("%s: victims %0d (%0d after a broadcast), lost-set lookups %0d, reruns %0d", what,
             victims, deferred_victims, lost_lookups, reruns);
  endfunction

  // TAG AND PROTOCOL ERRORS
  // A directed test that sends stray messages collects the reports instead.
  typedef struct {
    port_idx_t port;
    logic      dat;
  } tag_err_rec_t;

  bit           expect_tag_errors = 0;
  tag_err_rec_t tag_errors            [$];
  bit           expect_rule_errors = 0;  // snoop answers out of rule are counted
  int unsigned  rule_errors           [NUM_CPORTS];

  function automatic void take_tag_error(port_idx_t port, logic dat);
    if (expect_tag_errors) begin
      tag_errors.push_back('{port: port, dat: dat});
    end else begin
      fail($sformatf("slice reported a tag error from port %0d", port));
    end
  endfunction

  always @(posedge clk) begin
    if (rst_n) begin
      for (int port = 0; port < NUM_CPORTS; port++) begin
        if (status.ack_err_ports[port]) take_tag_error(port_idx_t'(port), 1'b0);
      end
      for (int port = 0; port < NUM_CPORTS; port++) begin
        if (status.snp_err_rule[port] && expect_rule_errors) begin
          rule_errors[port]++;
        end else begin
          if (status.snp_err_ports[port]) take_tag_error(port_idx_t'(port), 1'b0);
          if (status.snp_err_rule[port]) begin
            fail($sformatf("slice reported a snoop answer out of rule from port %0d", port));
          end
        end
      end
      if (status.dat_err) take_tag_error(status.dat_err_port, 1'b1);
      if (status.held_err) begin
        fail($sformatf("slice reported a request from port %0d that holds its line",
                       status.held_err_port));
      end
    end
    if (rst_n && status.mem_err && mem_err_line.size() != 0) begin
      mem_errs++;
    end
    if (rst_n && status.mem_err && mem_err_line.size() == 0) begin
      fail("slice reported a memory error");
    end
  end

  // WATCHDOG
  always @(posedge clk) begin
    if (cycle > TIMEOUT_CYCLES) begin
      fail("timeout");
      dump_outstanding();
      $fatal(1, "TEST FAILED");
    end
  end


  // DIRECTED CASES

  // Unloaded miss and owned read, counted from the acceptance cycle at the slice
  task automatic test_latency();
    line_addr_t miss_line;
    line_addr_t owned_line;
    int unsigned txn;
    longint miss_cycles;
    longint owned_cycles;
    miss_line = make_line(5, 'h100);
    owned_line = make_line(5, 'h101);

    txn = issue(0, OP_READ_SHARED, miss_line);
    while (txns[0][txn].valid) @(posedge clk);
    miss_cycles = last_ar_cycle[key_t'(miss_line)] - accept_cycle[port_key(0, miss_line)];

    own(1, owned_line);
    quiesce("latency setup");
    txn = issue(0, OP_READ_SHARED, owned_line);
    while (txns[0][txn].valid) @(posedge clk);
    owned_cycles = last_snoop_cycle[port_key(1, owned_line)] -
        accept_cycle[port_key(0, owned_line)];

    $display("latency: unloaded miss, acceptance to AR valid: %0d cycles (limit 6)", miss_cycles);
    $display("latency: owned read, acceptance to snoop out of the slice: %0d cycles (limit 5)",
             owned_cycles);
    check(miss_cycles <= 6, "unloaded miss misses its latency target");
    check(owned_cycles <= 5, "owned read misses its latency target");
    quiesce("latency");
  endtask

  // Two sharers upgrade at once: the loser has lost its copy and must get data
  task automatic test_upgrade_race();
    line_addr_t  line;
    int unsigned txn0;
    int unsigned txn1;
    int unsigned dataless;
    int unsigned with_data;
    line = make_line(6, 'h200);
    run(0, OP_READ_SHARED, line);
    run(1, OP_READ_SHARED, line);
    check(state_of(0, line) == ST_S && state_of(1, line) == ST_S, "upgrade race: no two sharers");
    dataless = grants_dataless[0] + grants_dataless[1];
    with_data = grants_data[0] + grants_data[1];
    store_pct = 100;
    txn0 = issue(0, OP_CLEAN_UNIQUE, line);
    txn1 = issue(1, OP_CLEAN_UNIQUE, line);
    while (txns[0][txn0].valid || txns[1][txn1].valid) @(posedge clk);
    store_pct = 50;
    check(grants_dataless[0] + grants_dataless[1] - dataless == 1,
          "upgrade race: not exactly one dataless grant");
    check(grants_data[0] + grants_data[1] - with_data == 1,
          "upgrade race: the upgrade without a copy got no data");
    check_swmr(line);
    quiesce("upgrade race");
  endtask

  // Write-back that crosses a snoop (cancelled), and one that wins the race
  task automatic test_writeback_race();
    line_addr_t  line;
    int unsigned reader;
    int unsigned writer;
    int unsigned writes;
    int unsigned cancelled;

    line = make_line(7, 'h300);
    own(0, line);
    writes = mem_writes.exists(key_t'(line)) ? mem_writes[key_t'(line)] : 0;
    cancelled = wb_cancelled;
    reader = issue(1, OP_READ_UNIQUE, line);
    while (txns[1][reader].accepted < 0) @(posedge clk);
    writer = issue(0, OP_WRITE_BACK, line);
    while (txns[0][writer].valid || txns[1][reader].valid) @(posedge clk);
    check(wb_cancelled - cancelled == 1, "crossed write-back: data not sent as cancelled");
    check(mem_writes[key_t'(line)] - writes == 1,
          "crossed write-back: expected one memory write (the snoop data) only");
    check(state_of(1, line) inside {ST_UC, ST_UD}, "crossed write-back: reader holds no copy");
    quiesce("crossed write-back");

    line = make_line(7, 'h301);
    own(0, line);
    writes = mem_writes.exists(key_t'(line)) ? mem_writes[key_t'(line)] : 0;
    writer = issue(0, OP_WRITE_BACK, line);
    while (txns[0][writer].accepted < 0) @(posedge clk);
    reader = issue(1, OP_READ_UNIQUE, line);
    while (txns[0][writer].valid || txns[1][reader].valid) @(posedge clk);
    check(mem_writes[key_t'(line)] - writes == 1, "winning write-back: expected one memory write");
    check(last_ar_cycle[key_t'(line)] > last_b_cycle[key_t'(line)],
          "winning write-back: the read reached memory before the write was done");
    quiesce("winning write-back");
  endtask

  // Fill a set with dirty lines of one port
  task automatic fill_set(int port, int unsigned set, int unsigned tag_base, int unsigned count);
    for (int unsigned i = 0; i < count; i++) begin
      own(port, make_line(set, tag_base + i));
    end
  endtask

  // Back-invalidation of a dirty MEI victim while a request to the victim waits
  task automatic test_victim_wait();
    line_addr_t  line;
    line_addr_t  victim;
    int unsigned requester;
    int unsigned waiter;
    int unsigned seen;

    fill_set(2, 9, 'h400, NUM_WAYS);
    quiesce("victim fill");
    hold_snoops[2] = 1;
    seen = snoops_seen[2];
    line = make_line(9, 'h4ff);
    requester = issue(0, OP_READ_SHARED, line);
    while (snoops_seen[2] == seen) @(posedge clk);
    victim = line_of(snoop_jobs[2][0].msg.addr);
    check(snoop_jobs[2][0].msg.op == SNP_UNIQUE, "victim of an owner not snooped unique");
    check(state_of(2, victim) == ST_UD, "victim test: the victim is not dirty");
    waiter = issue(3, OP_READ_SHARED, victim);
    wait_cycles(60);
    check(!txns[0][requester].valid, "victim test: the requester waited for its victim");
    check(txns[3][waiter].valid, "victim test: the request to the victim did not wait");
    hold_snoops[2] = 0;
    while (txns[3][waiter].valid) @(posedge clk);
    check(state_of(2, victim) == ST_I, "victim test: the victim owner kept its copy");
    check(last_ar_cycle[key_t'(victim)] > last_b_cycle[key_t'(victim)],
          "victim test: the victim was read before its data reached memory");
    quiesce("victim wait");
  endtask

  // Upgrade in a lost set runs as a read unique with data and a broadcast
  task automatic test_lost_upgrade();
    line_addr_t line;
    line_addr_t lost_line;
    int way;
    int unsigned txn;
    int unsigned dataless;
    int unsigned with_data;
    int unsigned seen[NUM_CPORTS];

    line = make_line(11, 'h500);
    lost_line = make_line(11, 'h501);
    run(0, OP_READ_SHARED, line);
    run(1, OP_READ_SHARED, line);
    own(3, lost_line);
    quiesce("lost upgrade setup");
    find_way(lost_line, way);
    check(way >= 0, "lost upgrade: no entry to corrupt");
    inject_ue(set_of(lost_line), way_t'(way));

    dataless = grants_dataless[0];
    with_data = grants_data[0];
    seen = snoops_seen;
    txn = issue(0, OP_CLEAN_UNIQUE, line);
    while (txns[0][txn].valid) @(posedge clk);
    check(grants_dataless[0] == dataless && grants_data[0] == with_data + 1,
          "lost upgrade: not answered with data");
    for (int port = 1; port < NUM_CPORTS; port++) begin
      check(snoops_seen[port] > seen[port], $sformatf("lost upgrade: port %0d not snooped", port));
    end
    check(snoops_seen[0] == seen[0], "lost upgrade: the requester was snooped");
    check(state_of(1, line) == ST_I, "lost upgrade: the other sharer kept its copy");

    // The lost line is found by the broadcast in its owner
    run(1, OP_READ_SHARED, lost_line);
    check(state_of(1, lost_line) == ST_S && state_of(3, lost_line) == ST_I,
          "lost line: not moved from its MEI owner");
    quiesce("lost upgrade");
  endtask

  // Broadcast miss in a full lost set whose victim is dirty
  task automatic test_lost_victim();
    line_addr_t lost_line;
    line_addr_t line;
    int way;
    int unsigned txn;
    int unsigned writes;
    longint start;
    int found;

    lost_line = make_line(13, 'h600);
    own(2, lost_line);
    fill_set(3, 13, 'h601, NUM_WAYS - 1);
    quiesce("lost victim setup");
    find_way(lost_line, way);
    check(way >= 0, "lost victim: no entry to corrupt");
    inject_ue(set_of(lost_line), way_t'(way));

    // A miss finds the error, flags the set and takes the corrupted way
    line = make_line(13, 'h6ff);
    own(4, line);
    quiesce("lost victim flag");

    writes = mem_writes.exists(key_t'(lost_line)) ? mem_writes[key_t'(lost_line)] : 0;
    snoop_log.delete();
    log_snoops = 1;
    start = cycle;
    txn = issue(1, OP_READ_SHARED, lost_line);
    while (txns[1][txn].valid) @(posedge clk);
    quiesce("lost victim");
    log_snoops = 0;

    check(state_of(1, lost_line) == ST_S && state_of(2, lost_line) == ST_I,
          "lost victim: the dirty lost line was not taken from its owner");
    check(mem_writes[key_t'(lost_line)] - writes == 1, "lost victim: dirty data not written");
    found = 0;
    foreach (snoop_log[i]) begin
      if (verbose) begin
        $display("  snoop port %0d line %h %s cycle %0d", snoop_log[i].port, snoop_log[i].line,
                 snoop_log[i].op.name(), snoop_log[i].cycle);
      end
      if (snoop_log[i].line != lost_line) begin
        found++;
        check(snoop_log[i].op == SNP_UNIQUE, "lost victim: the victim owner not snooped unique");
        check(snoop_log[i].cycle > last_b_cycle[key_t'(lost_line)],
              "lost victim: the victim was snooped before the broadcast data drained");
        check(state_of(snoop_log[i].port, snoop_log[i].line) == ST_I,
              "lost victim: the victim owner kept its copy");
        check(mem_writes.exists(key_t'(snoop_log[i].line)
              ) && last_b_cycle[key_t'(snoop_log[i].line)] > start,
              "lost victim: dirty victim data not written");
      end else begin
        check(snoop_log[i].op == SNP_SHARED, "lost victim: broadcast is not a shared snoop");
      end
    end
    check(found == 1, $sformatf("lost victim: %0d victim snoops, expected one", found));
  endtask

  // A non-allocating read keeps its line pending until its acknowledge, so a later
  // snoop of the line cannot overtake the data
  task automatic test_nonalloc_ack();
    line_addr_t  line;
    int unsigned reader;
    int unsigned second;
    int unsigned seen;

    line = make_line(18, 'ha00);
    own(0, line);
    quiesce("non-allocating read setup");
    check(port_policy(4).read_nonalloc && port_policy(5).read_nonalloc,
          "non-allocating read: ports 4 and 5 lack the policy");
    hold_rsp[4] = 1;
    seen = snoops_seen[0];
    reader = issue(4, OP_READ_SHARED, line);
    while (txns[4][reader].valid) @(posedge clk);
    check(txns[4][reader].state == ST_I, "non-allocating read: not granted I");
    check(snoops_seen[0] == seen + 1, "non-allocating read: the owner was not snooped once");
    second = issue(5, OP_READ_SHARED, line);
    wait_cycles(100);
    check(snoops_seen[0] == seen + 1,
          "non-allocating read: a later snoop went out before the acknowledge");
    check(txns[5][second].valid, "non-allocating read: the next read did not wait");
    hold_rsp[4] = 0;
    while (txns[5][second].valid) @(posedge clk);
    check(snoops_seen[0] == seen + 2, "non-allocating read: the next read did not snoop the owner");
    quiesce("non-allocating read");
  endtask

  // A shared read that finds no other holder in the domain runs as a miss: a hit on
  // the requester's own stale S entry, and a miss in a lost set whose domain holds
  // only the requester
  task automatic test_unshared_read();
    line_addr_t  line;
    line_addr_t  other;
    int unsigned txn;
    int unsigned seen  [NUM_CPORTS];
    int          way;
    sf_entry_t   entry;

    store_pct = 0;
    line = make_line(16, 'h900);
    run(0, OP_READ_SHARED, line);
    run(1, OP_READ_SHARED, line);
    run(1, OP_EVICT, line);
    check(state_of(0, line) == ST_S, "unshared read: the requester does not share the line");
    // The requester drops its copy as a silent-evicting port would
    set_state(0, line, ST_I, 0);
    seen = snoops_seen;
    txn  = issue(0, OP_READ_SHARED, line);
    while (txns[0][txn].valid) @(posedge clk);
    check(
        txns[0][txn].state == ST_UC, $sformatf(
        "unshared read: a hit on the requester's own S entry granted %s", txns[0][txn].state.name()
        ));
    check(snoops_seen == seen, "unshared read: a hit with no other holder snooped");
    find_way(line, way);
    check(way >= 0, "unshared read: no entry");
    if (way >= 0) begin
      entry = entry_at(way);
      check(entry.state == ST_UC && entry.presence == cport_vec_t'(1), $sformatf(
            "unshared read: entry %s %b", entry.state.name(), entry.presence));
    end
    quiesce("unshared hit");

    // Lost set with the requester alone in the domain
    line  = make_line(17, 'h910);
    other = make_line(17, 'h911);
    run(3, OP_READ_UNIQUE, other);
    quiesce("unshared lost setup");
    find_way(other, way);
    check(way >= 0, "unshared lost read: no entry to corrupt");
    inject_ue(set_of(other), way_t'(way));
    // Port 3 leaves the domain with its clean copy dropped
    set_state(3, other, ST_I, 0);
    cfg.domain = cport_vec_t'(1);
    seen = snoops_seen;
    txn = issue(0, OP_READ_SHARED, line);
    while (txns[0][txn].valid) @(posedge clk);
    check(txns[0][txn].state == ST_UC, $sformatf(
          "unshared lost read: a lost miss with no other port in the domain granted %s",
          txns[0][txn].state.name()
          ));
    check(snoops_seen == seen, "unshared lost read: snooped with no other port in the domain");
    find_way(line, way);
    check(way >= 0, "unshared lost read: not allocated");
    if (way >= 0) begin
      entry = entry_at(way);
      check(entry.state == ST_UC && entry.presence == cport_vec_t'(1), $sformatf(
            "unshared lost read: entry %s %b", entry.state.name(), entry.presence));
    end
    quiesce("unshared lost read");
    cfg.domain = '1;
    store_pct  = 50;
  endtask

  // Stray messages are dropped and reported with their port and channel
  task automatic test_tag_errors();
    htag_t stray;
    tag_errors.delete();
    expect_tag_errors = 1;
    stray = '{slice: slice_idx_t'(SLICE), trk: trk_idx_t'(NUM_TRK - 1)};
    rsp_queue[2].push_back('{kind: RSPI_COMP_ACK, htag: stray, had_line: 0, data: 0, dirty: 0,
                           keep: 0});
    wait_cycles(4);
    rsp_queue[1].push_back('{kind: RSPI_SNP_RESP, htag: stray, had_line: 1, data: 0, dirty: 0,
                           keep: 0});
    wait_cycles(4);
    push_dat(3, '{kind: DATI_SNOOP, htag: stray, beat: 1'b0, dirty: 1'b0, cancel: 1'b0,
                  byte_en: '1, data: '0});
    wait_cycles(8);  // a data beat takes five cycles through the data path
    expect_tag_errors = 0;
    check(tag_errors.size() == 3, $sformatf(
          "tag errors: %0d reported, expected 3", tag_errors.size()));
    if (tag_errors.size() == 3) begin
      check(tag_errors[0].port == 2 && !tag_errors[0].dat,
            "tag errors: stray acknowledge not reported on port 2, response channel");
      check(tag_errors[1].port == 1 && !tag_errors[1].dat,
            "tag errors: stray snoop response not reported on port 1, response channel");
      check(tag_errors[2].port == 3 && tag_errors[2].dat,
            "tag errors: stray data beat not reported on port 3, data channel");
    end
    quiesce("tag errors");
  endtask

  // NEW FLOW HELPERS
  // Exit errors reported by the slice, and the filter entry of a line
  typedef struct {
    line_addr_t line;
    logic [NUM_CPORTS-1:0][WAY_W:0] count;
  } exerr_rec_t;

  exerr_rec_t exerrs[$];

  always @(posedge clk) begin
    if (rst_n && status.exerr) begin
      exerrs.push_back('{line: status.exerr_line, count: status.exerr_count});
    end
  end

  task automatic entry_of(line_addr_t line, output bit found, output sf_entry_t entry);
    int way;
    find_way(line, way);
    found = (way >= 0);
    entry = '0;
    if (found) begin
      entry = entry_at(way);
    end
  endtask

  function automatic data_t merge_bytes(data_t old, data_t value, byte_en_t enables);
    for (int i = 0; i < BYTE_EN_W; i++) begin
      if (enables[i]) begin
        old[8*i+:8] = value[8*i+:8];
      end
    end
    return old;
  endfunction

  // The atomic's new value from the old line, per the operation table
  function automatic data_t amo_result(data_t old, logic [5:0] offset, logic [2:0] size,
                                       amo_e amo);
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] r;
    int unsigned bytes;
    int unsigned base;
    bytes = 1 << size;
    base = 8 * int'(offset[4:0]);
    a = '0;
    b = '0;
    for (int i = 0; i < 8 * bytes; i++) begin
      a[i] = old[base+i];
      b[i] = operand_data[base+i];
    end
    if (size == 3'd2) begin
      case (amo)
        AMO_SWAP: r = b;
        AMO_ADD:  r = 64'(a[31:0] + b[31:0]);
        AMO_AND:  r = a & b;
        AMO_OR:   r = a | b;
        AMO_XOR:  r = a ^ b;
        AMO_MIN:  r = ($signed(a[31:0]) < $signed(b[31:0])) ? a : b;
        AMO_MAX:  r = ($signed(a[31:0]) > $signed(b[31:0])) ? a : b;
        AMO_MINU: r = (a[31:0] < b[31:0]) ? a : b;
        default:  r = (a[31:0] > b[31:0]) ? a : b;
      endcase
    end else begin
      case (amo)
        AMO_SWAP: r = b;
        AMO_ADD:  r = a + b;
        AMO_AND:  r = a & b;
        AMO_OR:   r = a | b;
        AMO_XOR:  r = a ^ b;
        AMO_MIN:  r = ($signed(a) < $signed(b)) ? a : b;
        AMO_MAX:  r = ($signed(a) > $signed(b)) ? a : b;
        AMO_MINU: r = (a < b) ? a : b;
        default:  r = (a > b) ? a : b;
      endcase
    end
    for (int i = 0; i < 8 * bytes; i++) begin
      old[base+i] = r[i];
    end
    return old;
  endfunction

  function automatic int unsigned count_of(int unsigned counts[key_t], line_addr_t line);
    return counts.exists(key_t'(line)) ? counts[key_t'(line)] : 0;
  endfunction

  // A line's content outside the version model, after a partial write or an atomic
  function automatic void forget_line(line_addr_t line);
    gold.delete(key_t'(line));
    unmodelled[key_t'(line)] = 1;
  endfunction

  // Run a non-caching write and check the ordering the flows promise
  task automatic run_write(int port, op_e op, line_addr_t line, byte_en_t enables[2],
                           string what);
    int unsigned txn;
    txn = issue(port, op, line);
    txns[port][txn].wr_en = enables;
    while (txns[port][txn].valid) @(posedge clk);
    check(last_b_cycle.exists(key_t'(line)) && comp_cycle[port_key(port, line)] > last_b_cycle[
          key_t'(line)], $sformatf("%s: COMP before the write response", what));
  endtask

  // WRITE UNIQUE
  task automatic test_write_unique();
    line_addr_t line;
    byte_en_t full[2];
    byte_en_t partial[2];
    data_t prior[2];
    int unsigned seen[NUM_CPORTS];
    int unsigned reads;
    int unsigned txn;
    bit found;
    sf_entry_t entry;

    full = '{default: '1};
    partial[0] = 32'h0f0f_00ff;
    partial[1] = 32'h0000_8001;

    // None: an I/O port writes a line no cache holds
    line = make_line(19, 'hb00);
    seen = snoops_seen;
    reads = count_of(mem_reads, line);
    run_write(6, OP_WRITE_FULL, line, full, "write none");
    check(snoops_seen == seen, "write none: snooped");
    check(count_of(mem_reads, line) == reads, "write none: memory was read");
    check(mem_read(line, 0) == make_data(line, 0, gold_of(line)) && mem_read(line, 1) == make_data(
          line, 1, gold_of(line)), "write none: memory does not hold the written line");

    // Partial write with no holder: strobes only, no read
    line = make_line(19, 'hb01);
    prior[0] = mem_read(line, 0);
    prior[1] = mem_read(line, 1);
    run_write(7, OP_WRITE_PARTIAL, line, partial, "partial none");
    check(count_of(mem_reads, line) == 0, "partial none: memory was read");
    for (int beat = 0; beat < BEATS; beat++) begin
      check(mem_read(line, beat[0]) == merge_bytes(prior[beat], make_data(line, beat[0], gold_of(
            line)), partial[beat]), $sformatf("partial none: beat %0d holds the wrong bytes", beat));
    end
    forget_line(line);

    // Shared: both sharers are invalidated before GO
    line = make_line(19, 'hb02);
    run(0, OP_READ_SHARED, line);
    run(1, OP_READ_SHARED, line);
    quiesce("write shared setup");
    prior[0] = mem_read(line, 0);
    prior[1] = mem_read(line, 1);
    hold_snoops[1] = 1;
    seen = snoops_seen;
    txn = issue(6, OP_WRITE_PARTIAL, line);
    txns[6][txn].wr_en = partial;
    while (snoops_seen[1] == seen[1]) @(posedge clk);
    wait_cycles(40);
    check(!txns[6][txn].got_go, "write shared: GO before every snoop was answered");
    hold_snoops[1] = 0;
    while (txns[6][txn].valid) @(posedge clk);
    check(snoops_seen[0] == seen[0] + 1 && snoops_seen[1] == seen[1] + 1,
          "write shared: the sharers were not each snooped once");
    check(state_of(0, line) == ST_I && state_of(1, line) == ST_I,
          "write shared: a sharer kept its copy");
    for (int beat = 0; beat < BEATS; beat++) begin
      check(mem_read(line, beat[0]) == merge_bytes(prior[beat], make_data(line, beat[0], gold_of(
            line)), partial[beat]), $sformatf("write shared: beat %0d holds the wrong bytes", beat));
    end
    entry_of(line, found, entry);
    check(!found, "write shared: the entry was not written I");
    forget_line(line);
    quiesce("write shared");

    // Owned, full line from a caching port outside the domain: the dirty copy is
    // invalidated and the new line written whole
    line = make_line(19, 'hb03);
    own(3, line);
    quiesce("write owned setup");
    cfg.domain[5] = 1'b0;
    seen = snoops_seen;
    run_write(5, OP_WRITE_FULL, line, full, "write owned");
    cfg.domain[5] = 1'b1;
    check(snoops_seen[3] == seen[3] + 1 && snoops_seen[5] == seen[5],
          "write owned: not the owner alone snooped");
    check(state_of(3, line) == ST_I, "write owned: the owner kept its copy");
    check(mem_read(line, 0) == make_data(line, 0, gold_of(line)) && mem_read(line, 1) == make_data(
          line, 1, gold_of(line)), "write owned: memory does not hold the written line");
    quiesce("write owned");

    // Lost: the owner of a corrupted entry is found by the broadcast
    line = make_line(19, 'hb04);
    own(2, line);
    quiesce("write lost setup");
    begin
      int way;
      find_way(line, way);
      check(way >= 0, "write lost: no entry to corrupt");
      inject_ue(set_of(line), way_t'(way));
    end
    seen = snoops_seen;
    run_write(6, OP_WRITE_FULL, line, full, "write lost");
    for (int port = 0; port < NUM_CPORTS; port++) begin
      check(snoops_seen[port] == seen[port] + 1, $sformatf(
            "write lost: port %0d not snooped once", port));
    end
    check(state_of(2, line) == ST_I, "write lost: the owner kept its copy");
    check(mem_read(line, 0) == make_data(line, 0, gold_of(line)), "write lost: memory is stale");
    quiesce("write lost");
  endtask

  // Partial write over a dirty owner: the write data is merged over the dirty line
  task automatic test_write_merge();
    line_addr_t line;
    byte_en_t partial[2];
    int unsigned dirty_version;
    int unsigned writes;
    line = make_line(19, 'hb10);
    partial[0] = 32'hff00_0001;
    partial[1] = 32'h0000_0000;
    own(2, line);
    quiesce("merge setup");
    dirty_version = gold_of(line);
    writes = count_of(mem_writes, line);
    run_write(7, OP_WRITE_PARTIAL, line, partial, "merge");
    check(count_of(mem_writes, line) == writes + 1, "merge: not one memory write");
    for (int beat = 0; beat < BEATS; beat++) begin
      check(mem_read(line, beat[0]) == merge_bytes(make_data(line, beat[0], dirty_version),
            make_data(line, beat[0], gold_of(line)), partial[beat]), $sformatf(
            "merge: beat %0d is not the write merged over the dirty line", beat));
    end
    forget_line(line);
    quiesce("merge");
  endtask

  // ATOMICS
  task automatic run_amo(int port, line_addr_t line, logic [5:0] offset, logic [2:0] size,
                         amo_e amo, string what);
    int unsigned txn;
    txn = issue_amo(port, line, offset, size, amo);
    while (txns[port][txn].valid) @(posedge clk);
    check(txns[port][txn].got_data && txns[port][txn].got_go, $sformatf(
          "%s: old line or GO missing", what));
    check(comp_cycle[port_key(port, line)] > last_b_cycle[key_t'(line)], $sformatf(
          "%s: COMP before the write response", what));
  endtask

  // Atomics whose result is taken from the operand alone
  task automatic test_atomic_swap();
    line_addr_t line;
    data_t old[2];
    line = make_line(22, 'hc00);
    old[0] = mem_read(line, 0);
    old[1] = mem_read(line, 1);
    run_amo(6, line, 6'd40, 3'd3, AMO_SWAP, "swap none");
    check(mem_read(line, 0) == old[0], "swap none: the other beat changed");
    check(mem_read(line, 1) == amo_result(old[1], 6'd40, 3'd3, AMO_SWAP),
          "swap none: memory does not hold the operand");
    forget_line(line);
    quiesce("swap none");
  endtask

  // Atomics that need the old value: none, owned dirty, and two on one line
  task automatic test_atomic_alu();
    line_addr_t line;
    data_t old[2];
    int unsigned seen[NUM_CPORTS];
    int unsigned txn0;
    int unsigned txn1;

    line = make_line(23, 'hc01);
    old[0] = mem_read(line, 0);
    old[1] = mem_read(line, 1);
    run_amo(7, line, 6'd8, 3'd3, AMO_ADD, "add none");
    check(mem_read(line, 0) == amo_result(old[0], 6'd8, 3'd3, AMO_ADD) && mem_read(line, 1) == old[
          1], "add none: memory does not hold old + operand");
    forget_line(line);

    line = make_line(23, 'hc02);
    own(2, line);
    quiesce("atomic owned setup");
    old[0] = make_data(line, 0, gold_of(line));
    old[1] = make_data(line, 1, gold_of(line));
    seen = snoops_seen;
    run_amo(0, line, 6'd36, 3'd2, AMO_MAXU, "maxu owned");
    check(snoops_seen[2] == seen[2] + 1, "maxu owned: the owner was not snooped");
    check(state_of(2, line) == ST_I, "maxu owned: the owner kept its copy");
    check(mem_read(line, 0) == old[0] && mem_read(line, 1) == amo_result(old[1], 6'd36, 3'd2,
          AMO_MAXU), "maxu owned: memory is not the dirty line with the result");
    forget_line(line);
    quiesce("atomic owned");

    line = make_line(23, 'hc03);
    old[0] = mem_read(line, 0);
    forget_line(line);
    txn0 = issue_amo(6, line, 6'd0, 3'd3, AMO_ADD);
    txn1 = issue_amo(7, line, 6'd0, 3'd3, AMO_ADD);
    while (txns[6][txn0].valid || txns[7][txn1].valid) @(posedge clk);
    check(mem_read(line, 0) == amo_result(amo_result(old[0], 6'd0, 3'd3, AMO_ADD), 6'd0, 3'd3,
          AMO_ADD), "two atomics: the second did not see the first");
    forget_line(line);
    quiesce("two atomics");
  endtask

  // MAINTENANCE
  task automatic test_maintenance();
    line_addr_t line;
    int unsigned seen[NUM_CPORTS];
    int unsigned writes;
    int unsigned txn;
    bit found;
    sf_entry_t entry;

    // Clean shared of a dirty MESI owner from an I/O port: the owner keeps a clean copy
    line = make_line(24, 'hd00);
    own(0, line);
    quiesce("clean shared setup");
    writes = count_of(mem_writes, line);
    seen = snoops_seen;
    hold_snoops[0] = 1;
    txn = issue(6, OP_CLEAN_SHARED, line);
    wait_cycles(40);
    check(txns[6][txn].valid, "clean shared: COMP before the owner answered");
    hold_snoops[0] = 0;
    while (txns[6][txn].valid) @(posedge clk);
    check(snoops_seen[0] == seen[0] + 1, "clean shared: the owner was not snooped");
    check(count_of(mem_writes, line) == writes + 1, "clean shared: dirty data not written");
    check(comp_cycle[port_key(6, line)] > last_b_cycle[key_t'(line)],
          "clean shared: COMP before the write response");
    check(state_of(0, line) == ST_UC, "clean shared: the owner did not keep a clean copy");
    entry_of(line, found, entry);
    check(found && entry.presence == cport_vec_t'(1), "clean shared: the entry changed");
    quiesce("clean shared");

    // Clean invalid of a dirty MEI owner from a caching port
    line = make_line(24, 'hd01);
    own(2, line);
    quiesce("clean invalid setup");
    writes = count_of(mem_writes, line);
    run(1, OP_CLEAN_INVALID, line);
    check(state_of(2, line) == ST_I, "clean invalid: the owner kept its copy");
    check(count_of(mem_writes, line) == writes + 1, "clean invalid: dirty data not written");
    check(comp_cycle[port_key(1, line)] > last_b_cycle[key_t'(line)],
          "clean invalid: COMP before the write response");
    entry_of(line, found, entry);
    check(!found, "clean invalid: the entry was not written I");
    quiesce("clean invalid");

    // Make invalid of two sharers from an I/O port: nothing reaches memory
    line = make_line(24, 'hd02);
    run(0, OP_READ_SHARED, line);
    run(1, OP_READ_SHARED, line);
    quiesce("make invalid setup");
    writes = count_of(mem_writes, line);
    seen = snoops_seen;
    run(7, OP_MAKE_INVALID, line);
    check(snoops_seen[0] == seen[0] + 1 && snoops_seen[1] == seen[1] + 1,
          "make invalid: the sharers were not snooped");
    check(state_of(0, line) == ST_I && state_of(1, line) == ST_I,
          "make invalid: a sharer kept its copy");
    check(count_of(mem_writes, line) == writes, "make invalid: memory was written");
    entry_of(line, found, entry);
    check(!found, "make invalid: the entry was not written I");
    quiesce("make invalid");

    // None, from a caching port outside the domain
    line = make_line(24, 'hd03);
    cfg.domain[3] = 1'b0;
    seen = snoops_seen;
    run(3, OP_CLEAN_SHARED, line);
    run(3, OP_CLEAN_INVALID, line);
    run(3, OP_MAKE_INVALID, line);
    cfg.domain[3] = 1'b1;
    check(snoops_seen == seen, "maintenance none: snooped");
    check(count_of(mem_writes, line) == 0 && count_of(mem_reads, line) == 0,
          "maintenance none: memory accessed");
    quiesce("maintenance none");

    // Lost: clean invalid broadcasts and writes the dirty copy it finds
    line = make_line(24, 'hd04);
    own(4, line);
    quiesce("clean invalid lost setup");
    begin
      int way;
      find_way(line, way);
      inject_ue(set_of(line), way_t'(way));
    end
    writes = count_of(mem_writes, line);
    seen = snoops_seen;
    run(6, OP_CLEAN_INVALID, line);
    for (int port = 0; port < NUM_CPORTS; port++) begin
      check(snoops_seen[port] == seen[port] + 1, $sformatf(
            "clean invalid lost: port %0d not snooped once", port));
    end
    check(state_of(4, line) == ST_I && count_of(mem_writes, line) == writes + 1,
          "clean invalid lost: the dirty copy was not taken and written");
    quiesce("clean invalid lost");
  endtask

  // READ_ONCE from the line's own dirty owner snoops the owner itself
  task automatic test_read_once_self();
    line_addr_t line;
    int unsigned seen;
    int unsigned reads;
    int unsigned writes;
    int unsigned txn;
    line = make_line(25, 'he00);
    own(0, line);
    quiesce("self read once setup");
    check(state_of(0, line) == ST_UD, "self read once: the owner is not dirty");
    seen = snoops_seen[0];
    reads = count_of(mem_reads, line);
    writes = count_of(mem_writes, line);
    txn = issue(0, OP_READ_ONCE, line);
    while (txns[0][txn].valid) @(posedge clk);
    check(snoops_seen[0] == seen + 1, "self read once: the requester was not snooped");
    check(txns[0][txn].data_ok && txns[0][txn].state == ST_I,
          "self read once: not the latest data with grant I");
    quiesce("self read once");
    check(count_of(mem_reads, line) == reads, "self read once: memory read though data came");
    check(count_of(mem_writes, line) == writes + 1, "self read once: dirty data not written");
    check(state_of(0, line) == ST_UC, "self read once: the owner's copy not left clean");
  endtask

  // EXIT ERRORS
  task automatic test_exit_errors();
    line_addr_t line;
    bit found;
    sf_entry_t entry;
    int unsigned seen;

    // A loud port leaves the domain still holding a line
    line = make_line(26, 'hf00);
    own(3, line);
    quiesce("exit error setup");
    cfg.domain[3] = 1'b0;
    set_state(3, line, ST_I, 0);
    gold[key_t'(line)] = data_version(mem_read(line, 0));
    exerrs.delete();
    run(1, OP_READ_SHARED, line);
    check(exerrs.size() == 1, $sformatf("exit error: %0d reports, expected 1", exerrs.size()));
    if (exerrs.size() == 1) begin
      check(exerrs[0].line == line && exerrs[0].count[3] == 1 && exerrs[0].count[1] == 0,
            "exit error: wrong line or count");
    end
    entry_of(line, found, entry);
    check(found && !entry.presence[3] && entry.presence[1], "exit error: the bit was not dropped");
    quiesce("exit error");

    // A silent port leaves its bit without an error
    line = make_line(26, 'hf01);
    cfg.policy[3].silent_evict = 1'b1;
    cfg.domain[3] = 1'b1;
    store_pct = 0;
    run(3, OP_READ_SHARED, line);
    store_pct = 50;
    quiesce("silent exit setup");
    cfg.domain[3] = 1'b0;
    set_state(3, line, ST_I, 0);
    exerrs.delete();
    run(1, OP_READ_UNIQUE, line);
    check(exerrs.size() == 0, "silent exit: reported as an error");
    entry_of(line, found, entry);
    check(found && entry.presence == cport_vec_t'(2), "silent exit: the bit was not dropped");
    cfg.policy[3].silent_evict = 1'b0;
    quiesce("silent exit");

    // A victim naming the exited port is reported and never back-invalidated
    cfg.domain[3] = 1'b1;
    fill_set(3, 27, 'hf10, NUM_WAYS);
    quiesce("exit victim setup");
    cfg.domain[3] = 1'b0;
    for (int i = 0; i < NUM_WAYS; i++) begin
      set_state(3, make_line(27, 'hf10 + i), ST_I, 0);
      gold[key_t'(make_line(27, 'hf10 + i))] = data_version(mem_read(make_line(27, 'hf10 + i), 0));
    end
    exerrs.delete();
    seen = snoops_seen[3];
    run(0, OP_READ_SHARED, make_line(27, 'hf20));
    check(exerrs.size() == 1 && exerrs[0].count[3] == 1, "exit victim: not reported once");
    check(snoops_seen[3] == seen, "exit victim: the exited port was snooped");
    cfg.domain[3] = 1'b1;
    quiesce("exit victim");
  endtask

  // FORCED COMPLETION
  // The cluster behind a port that loses its link drops everything it had
  function automatic void link_lost(int port);
    key_t keys[$];
    cfg.link_up[port] = 1'b0;
    cfg.domain[port] = 1'b0;
    snoop_jobs[port].delete();
    rsp_queue[port].delete();
    foreach (cstate[key]) begin
      if (int'(key >> 40) == port) begin
        keys.push_back(key);
      end
    end
    foreach (keys[i]) begin
      line_addr_t line;
      line = line_addr_t'(keys[i]);
      if (cstate[keys[i]] == ST_UD) begin
        gold[key_t'(line)] = data_version(mem_read(line, 0));
      end
      cstate.delete(keys[i]);
      cver.delete(keys[i]);
    end
    for (int txn = 0; txn < TXNS; txn++) begin
      if (txns[port][txn].valid) begin
        finish_txn(port, txn);
      end
    end
    req_queue[port].delete();
    retried[port].delete();
  endfunction

  task automatic wait_not_busy(int port, string what);
    longint start;
    start = cycle;
    while (status.busy[port] && cycle - start < 2000) @(posedge clk);
    check(!status.busy[port], $sformatf("%s: port %0d still busy", what, port));
  endtask

  task automatic link_back(int port);
    wait_not_busy(port, "link back");
    cfg.link_up[port] = 1'b1;
    cfg.domain[port] = 1'b1;
  endtask

  task automatic test_forced_completion();
    line_addr_t line;
    int unsigned txn;

    // A snoop the port never answers
    line = make_line(28, 'h1000);
    own(2, line);
    quiesce("forced snoop setup");
    hold_snoops[2] = 1;
    expect_tag_errors = 1;
    txn = issue(0, OP_READ_SHARED, line);
    wait_cycles(30);
    check(txns[0][txn].valid && status.busy[2], "forced snoop: the read did not wait on port 2");
    link_lost(2);
    while (txns[0][txn].valid) @(posedge clk);
    hold_snoops[2] = 0;
    wait_not_busy(2, "forced snoop");
    quiesce("forced snoop");

    // An acknowledge that never comes
    line = make_line(28, 'h1001);
    hold_rsp[1] = 1;
    txn = issue(1, OP_READ_SHARED, line);
    while (txns[1][txn].valid) @(posedge clk);
    wait_cycles(20);
    check(status.busy[1], "forced acknowledge: port 1 not busy while its acknowledge is due");
    link_lost(1);
    hold_rsp[1] = 0;
    wait_not_busy(1, "forced acknowledge");
    run(0, OP_READ_SHARED, line);
    quiesce("forced acknowledge");

    // Write data that never comes
    line = make_line(28, 'h1002);
    hold_write[3] = 1;
    txn = issue(3, OP_WRITE_FULL, line);
    while (!txns[3][txn].got_go) @(posedge clk);
    wait_cycles(20);
    check(status.busy[3], "forced write: port 3 not busy while its write data is due");
    link_lost(3);
    release_writes(3, 1);
    wait_not_busy(3, "forced write");
    check(count_of(mem_writes, line) == 0, "forced write: cancelled data reached memory");
    gold.delete(key_t'(line));
    run(0, OP_READ_SHARED, line);
    quiesce("forced write");

    link_back(1);
    link_back(2);
    link_back(3);
    expect_tag_errors = 0;
    tag_errors.delete();
    // Entries that still name the ports are cleared by lookups as exit errors
    exerrs.delete();
  endtask

  // A write beat naming a tracker that waits for snoop data is dropped
  task automatic test_stray_beats();
    line_addr_t line;
    int unsigned txn;
    htag_t htag;
    line = make_line(29, 'h1100);
    own(2, line);
    quiesce("stray setup");
    hold_snoops[2] = 1;
    tag_errors.delete();
    expect_tag_errors = 1;
    txn = issue(0, OP_READ_UNIQUE, line);
    while (snoop_jobs[2].size() == 0) @(posedge clk);
    htag = snoop_jobs[2][0].msg.htag;
    push_dat(5, '{kind: DATI_WRITE, htag: htag, beat: 1'b0, dirty: 1'b1, cancel: 1'b0,
                  byte_en: '1, data: '1});
    push_dat(5, '{kind: DATI_WRITE, htag: htag, beat: 1'b1, dirty: 1'b1, cancel: 1'b0,
                  byte_en: '1, data: '1});
    wait_cycles(10);
    hold_snoops[2] = 0;
    while (txns[0][txn].valid) @(posedge clk);
    check(txns[0][txn].data_ok, "stray beats: the read got the stray data");
    check(tag_errors.size() == 2, $sformatf("stray beats: %0d tag errors, expected 2",
                                            tag_errors.size()));
    expect_tag_errors = 0;
    quiesce("stray beats");
  endtask

  // Snoop data from a port that was not snooped, seen only by the beat check
  task automatic test_stray_port();
    line_addr_t line;
    int unsigned txn;
    htag_t htag;
    line = make_line(29, 'h1101);
    own(2, line);
    quiesce("stray port setup");
    hold_snoops[2] = 1;
    tag_errors.delete();
    expect_tag_errors = 1;
    txn = issue(0, OP_READ_UNIQUE, line);
    while (snoop_jobs[2].size() == 0) @(posedge clk);
    htag = snoop_jobs[2][0].msg.htag;
    for (int beat = 0; beat < BEATS; beat++) begin
      push_dat(4, '{kind: DATI_SNOOP, htag: htag, beat: beat[0], dirty: 1'b1, cancel: 1'b0,
                    byte_en: '1, data: '1});
    end
    wait_cycles(10);
    hold_snoops[2] = 0;
    while (txns[0][txn].valid) @(posedge clk);
    check(txns[0][txn].data_ok, "stray port: the read got the stray data");
    check(tag_errors.size() == 2 && tag_errors[0].port == 4 && tag_errors[0].dat,
          "stray port: beats from port 4 not reported as data tag errors of port 4");
    expect_tag_errors = 0;
    quiesce("stray port");
  endtask

  // Snoop data from a target that already answered without data is a tag error,
  // even while the snoop still waits for other targets
  task automatic test_stray_answered();
    line_addr_t lost_line;
    line_addr_t line;
    int way;
    int unsigned txn;
    int unsigned seen;
    htag_t htag;
    lost_line = make_line(14, 'h1110);
    line = make_line(14, 'h1111);
    own(3, lost_line);
    quiesce("stray answered setup");
    find_way(lost_line, way);
    check(way >= 0, "stray answered: no entry to corrupt");
    inject_ue(set_of(lost_line), way_t'(way));
    hold_snoops[2] = 1;
    tag_errors.delete();
    expect_tag_errors = 1;
    seen = snoops_seen[3];
    txn = issue(0, OP_READ_SHARED, line);
    while (snoops_seen[3] == seen || snoop_jobs[3].size() != 0) @(posedge clk);
    wait_cycles(10);
    check(snoop_jobs[2].size() == 1 && txns[0][txn].valid,
          "stray answered: the broadcast did not wait on port 2");
    htag = snoop_jobs[2][0].msg.htag;
    for (int beat = 0; beat < BEATS; beat++) begin
      push_dat(3, '{kind: DATI_SNOOP, htag: htag, beat: beat[0], dirty: 1'b1, cancel: 1'b0,
                    byte_en: '1, data: '1});
    end
    wait_cycles(10);
    hold_snoops[2] = 0;
    while (txns[0][txn].valid) @(posedge clk);
    check(txns[0][txn].data_ok, "stray answered: the read got the stray data");
    check(tag_errors.size() == 2 && tag_errors[0].port == 3 && tag_errors[0].dat,
          "stray answered: beats from port 3 after its dataless answer not reported as tag errors");
    expect_tag_errors = 0;
    quiesce("stray answered");
  endtask

  // A snoop data beat from a target that has not answered yet is taken. When that
  // target then answers without data, the beat is forgotten and the owner's
  // beats of the same index are taken, so the read gets the owner's line.
  task automatic test_early_beat();
    line_addr_t line;
    int way;
    int unsigned txn;
    htag_t htag;
    line = make_line(15, 'h1120);
    own(1, line);
    quiesce("early beat setup");
    find_way(line, way);
    check(way >= 0, "early beat: no entry to corrupt");
    inject_ue(set_of(line), way_t'(way));
    hold_snoops[1] = 1;
    hold_snoops[2] = 1;
    tag_errors.delete();
    expect_tag_errors = 1;
    txn = issue(0, OP_READ_SHARED, line);
    while (snoop_jobs[1].size() == 0 || snoop_jobs[2].size() == 0) @(posedge clk);
    htag = snoop_jobs[2][0].msg.htag;
    check(snoop_jobs[1][0].msg.htag == htag, "early beat: the broadcast has two home tags");
    push_dat(2, '{kind: DATI_SNOOP, htag: htag, beat: 1'b0, dirty: 1'b1, cancel: 1'b0,
                  byte_en: '1, data: '1});
    wait_cycles(10);
    hold_snoops[2] = 0;
    wait_cycles(10);
    hold_snoops[1] = 0;
    while (txns[0][txn].valid) @(posedge clk);
    check(txns[0][txn].data_ok, "early beat: the read did not get the owner's line");
    check(tag_errors.size() == 0, $sformatf(
          "early beat: %0d tag errors, expected none", tag_errors.size()));
    expect_tag_errors = 0;
    quiesce("early beat");
  endtask

  // Port 0's read of a line whose owner sent its beats around a stale one must
  // finish with the owner's line and no tag error
  // Answer the owner's (port 1's) head snoop with its beats held back
  function automatic csnp_t answer_owner_held();
    csnp_t owner_snoop = snoop_jobs[1][0].msg;
    void'(snoop_jobs[1].pop_front());
    divert_snoop_dat[1] = 1;
    answer_snoop(1, owner_snoop);
    divert_snoop_dat[1] = 0;
    return owner_snoop;
  endfunction

  task automatic finish_owner_read(int unsigned txn, string what);
    int unsigned limit;
    limit = 0;
    while (txns[0][txn].valid && limit < 3000) begin
      @(posedge clk);
      limit++;
    end
    check(!txns[0][txn].valid, $sformatf("%s: the read did not finish within 3000 cycles", what));
    check(txns[0][txn].data_ok, $sformatf("%s: the read did not get the owner's line", what));
    check(tag_errors.size() == 0, $sformatf(
          "%s: %0d tag errors, expected none", what, tag_errors.size()));
    expect_tag_errors = 0;
  endtask

  // STALE BEATS BESIDE THE OWNER'S
  // A lost-set read of a line that port 1 owns broadcasts to port 2 as well, which
  // holds nothing but sends a snoop beat before it answers without data. The owner
  // answers with its data and its beats are released one at a time around the
  // stale beat and port 2's answer.
  typedef enum int {
    STALE_BEFORE_OWNER,  // stale beat 0, owner's beat 0, port 2's answer, owner's beat 1
    STALE_AFTER_OWNER,   // owner's beat 0, stale beat 0, port 2's answer, owner's beat 1
    STALE_DIRTY_BESIDE,  // clean owner: owner's beat 0, dirty stale beat 1, answer, beat 1
    STALE_BEFORE_ANSWER,  // owner's beat 0, stale beat 0, port 2's answer, owner's answer, beat 1
    STALE_LINE_AFTER,     // owner's line, stale line, port 2's answer, owner's answer
    STALE_LINE_BEFORE,    // stale line, owner's line, port 2's answer, owner's answer
    STALE_TWO_FALSE,      // stale beats 0 of ports 2 and 3, owner's beat 0, their answers, owner's
    STALE_MASK_SECOND,    // as STALE_BEFORE_ANSWER, the stale beat with no byte enable set
    STALE_MASK_OWNER      // as STALE_BEFORE_ANSWER, the owner's beats with no byte enable set
  } stale_case_e;

  task automatic stale_owner_case(stale_case_e kind);
    line_addr_t line;
    int way;
    int unsigned txn;
    int unsigned writes;
    bit clean;
    string what;
    htag_t htag;
    csnp_t owner_snoop;
    rsp_in_t owner_answer;
    bit hold_answer;
    dat_in_t stale_beat;
    what = kind.name();
    hold_answer = kind inside {STALE_BEFORE_ANSWER, STALE_LINE_AFTER, STALE_LINE_BEFORE,
                               STALE_TWO_FALSE, STALE_MASK_SECOND, STALE_MASK_OWNER};
    clean = (kind == STALE_DIRTY_BESIDE);
    line = make_line(33 + int'(kind), 'h1140);

    // Owner: dirty, or clean in UC with no store
    if (clean) begin
      store_pct = 0;
      run(1, OP_READ_UNIQUE, line);
      store_pct = 50;
      check(state_of(1, line) == ST_UC, $sformatf("%s: the owner did not get the line clean", what));
    end else begin
      own(1, line);
    end
    quiesce({what, " setup"});
    find_way(line, way);
    check(way >= 0, $sformatf("%s: no entry to corrupt", what));
    inject_ue(set_of(line), way_t'(way));
    hold_snoops[1] = 1;
    hold_snoops[2] = 1;
    hold_snoops[3] = (kind == STALE_TWO_FALSE);
    tag_errors.delete();
    expect_tag_errors = 1;
    writes = mem_writes.exists(key_t'(line)) ? mem_writes[key_t'(line)] : 0;
    txn = issue(0, OP_READ_SHARED, line);
    while (snoop_jobs[1].size() == 0 || snoop_jobs[2].size() == 0) @(posedge clk);
    htag = snoop_jobs[2][0].msg.htag;
    check(snoop_jobs[1][0].msg.htag == htag, $sformatf("%s: the broadcast has two home tags", what));

    // The owner answers at once and its beats are held
    owner_snoop = answer_owner_held();
    check(held_dat[1].size() == BEATS, $sformatf("%s: the owner gave no data", what));
    if (kind == STALE_MASK_OWNER) begin
      for (int beat = 0; beat < BEATS; beat++) held_dat[1][beat].byte_en = '0;
    end

    // The owner's answer waits until after port 2's, so that neither port has
    // answered when the stale beats arrive
    if (hold_answer) begin
      check(rsp_queue[1].size() != 0, $sformatf("%s: the owner gave no answer", what));
      owner_answer = rsp_queue[1].pop_back();
    end

    stale_beat = '{kind: DATI_SNOOP, htag: htag, beat: 1'b0, dirty: 1'b1, cancel: 1'b0,
                   byte_en: '1, data: '1};
    if (kind == STALE_MASK_SECOND) stale_beat.byte_en = '0;
    case (kind)
      STALE_BEFORE_OWNER: begin
        push_dat(2, stale_beat);
        wait_cycles(10);
        push_dat(1, held_dat[1].pop_front());
      end
      STALE_LINE_AFTER: begin
        push_dat(1, held_dat[1].pop_front());
        push_dat(1, held_dat[1].pop_front());
        wait_cycles(10);
        push_dat(2, stale_beat);
        stale_beat.beat = 1'b1;
        push_dat(2, stale_beat);
      end
      STALE_LINE_BEFORE: begin
        push_dat(2, stale_beat);
        stale_beat.beat = 1'b1;
        push_dat(2, stale_beat);
        wait_cycles(10);
        push_dat(1, held_dat[1].pop_front());
        push_dat(1, held_dat[1].pop_front());
      end
      STALE_TWO_FALSE: begin
        check(snoop_jobs[3].size() != 0 && snoop_jobs[3][0].msg.htag == htag,
              $sformatf("%s: port 3 was not snooped", what));
        push_dat(2, stale_beat);
        wait_cycles(10);
        push_dat(3, stale_beat);
        wait_cycles(10);
        push_dat(1, held_dat[1].pop_front());
      end
      default: begin
        push_dat(1, held_dat[1].pop_front());
        wait_cycles(10);
        stale_beat.beat = clean;
        push_dat(2, stale_beat);
      end
    endcase
    wait_cycles(10);

    // Port 2 answers without data, then the owner's last beat
    hold_snoops[2] = 0;
    hold_snoops[3] = 0;
    wait_cycles(10);
    if (hold_answer) begin
      rsp_queue[1].push_back(owner_answer);
      wait_cycles(10);
    end
    if (held_dat[1].size() != 0) push_dat(1, held_dat[1].pop_front());
    hold_snoops[1] = 0;
    finish_owner_read(txn, what);
    if (txns[0][txn].valid) return;
    quiesce(what);

    // Dirty data reaches memory, and a clean line is not written
    if (clean) begin
      check((mem_writes.exists(key_t'(line)) ? mem_writes[key_t'(line)] : 0) == writes,
            $sformatf("%s: the clean line was written to memory", what));
    end
    check(mem_read(line, 0) == make_data(line, 0, gold_of(line))
          && mem_read(line, 1) == make_data(line, 1, gold_of(line)), $sformatf(
          "%s: memory holds versions %0d and %0d, latest is %0d", what,
          data_version(mem_read(line, 0)), data_version(mem_read(line, 1)), gold_of(line)));
  endtask

  task automatic test_stale_owner_beats();
    stale_owner_case(STALE_BEFORE_OWNER);
    stale_owner_case(STALE_AFTER_OWNER);
    stale_owner_case(STALE_DIRTY_BESIDE);
  endtask

  // STALE BEAT BEFORE A CLEAN OWNER'S, UNDER A WRITE
  // A lost-set WRITE_PARTIAL, or an ATOMIC with its operand in beat 0, of a line that
  // port 1 holds clean. Port 2's stale beat 0 comes first, then the owner's beat 0,
  // and port 2's answer without data comes before the owner's answer, so that the
  // owner's beat is kept in the other place. The write data and the atomic's result
  // must reach memory, and the atomic's old line must be the owner's.
  int unsigned swap_promotes;  // second beats that became kept

`ifdef IHN_REVIEW_STALE_SWAP_WRITE
  for (genvar trk = 0; trk < NUM_TRK; trk++) begin : g_swap
    always @(posedge clk) begin
      if (u_slice.u_tracker.g_entry[trk].u_entry.promote[0]) swap_promotes++;
    end
  end
`endif

  task automatic stale_swap_write_case(bit atomic);
    line_addr_t line;
    int way;
    int unsigned txn;
    int unsigned limit;
    int port;
    string what;
    htag_t htag;
    csnp_t owner_snoop;
    rsp_in_t owner_answer;
    byte_en_t partial[2];
    data_t old[2];
    int unsigned promotes;
    what = atomic ? "swap atomic" : "swap write";
    port = atomic ? 6 : 7;
    partial[0] = 32'h0f0f_00ff;
    partial[1] = 32'h0000_8001;
    line = make_line(80 + int'(atomic), 'h11a0);
    store_pct = 0;
    run(1, OP_READ_UNIQUE, line);
    store_pct = 50;
    check(state_of(1, line) == ST_UC, $sformatf("%s: the owner did not get the line clean", what));
    quiesce({what, " setup"});
    find_way(line, way);
    check(way >= 0, $sformatf("%s: no entry to corrupt", what));
    inject_ue(set_of(line), way_t'(way));
    old[0] = mem_read(line, 0);
    old[1] = mem_read(line, 1);
    hold_snoops[1] = 1;
    hold_snoops[2] = 1;
    tag_errors.delete();
    expect_tag_errors = 1;
    promotes = swap_promotes;
    if (atomic) begin
      txn = issue_amo(port, line, 6'd8, 3'd3, AMO_ADD);
    end else begin
      txn = issue(port, OP_WRITE_PARTIAL, line);
      txns[port][txn].wr_en = partial;
    end
    while (snoop_jobs[1].size() == 0 || snoop_jobs[2].size() == 0) @(posedge clk);
    htag = snoop_jobs[2][0].msg.htag;
    check(snoop_jobs[1][0].msg.htag == htag, $sformatf("%s: the broadcast has two home tags", what));

    // Stale beat 0, then the owner's beat 0 with its answer held
    push_dat(2, '{kind: DATI_SNOOP, htag: htag, beat: 1'b0, dirty: 1'b0, cancel: 1'b0,
                  byte_en: '1, data: '1});
    wait_cycles(10);
    owner_snoop = answer_owner_held();
    check(held_dat[1].size() == BEATS && rsp_queue[1].size() != 0, $sformatf(
          "%s: the owner gave no data", what));
    owner_answer = rsp_queue[1].pop_back();
    push_dat(1, held_dat[1].pop_front());
    wait_cycles(10);

    // Port 2's answer, then the owner's answer and beat 1
    hold_snoops[2] = 0;
    wait_cycles(10);
    rsp_queue[1].push_back(owner_answer);
    wait_cycles(10);
    push_dat(1, held_dat[1].pop_front());
    hold_snoops[1] = 0;

    limit = 0;
    while (txns[port][txn].valid && limit < 3000) begin
      @(posedge clk);
      limit++;
    end
    check(!txns[port][txn].valid, $sformatf("%s: not finished within 3000 cycles", what));
    check(swap_promotes == promotes + 1, $sformatf(
          "%s: the owner's beat 0 was not kept in the other place", what));
    check(tag_errors.size() == 0, $sformatf(
          "%s: %0d tag errors, expected none", what, tag_errors.size()));
    expect_tag_errors = 0;
    if (txns[port][txn].valid) return;
    if (atomic) begin
      check(txns[port][txn].got_data && txns[port][txn].data_ok, $sformatf(
            "%s: the old line is not the owner's", what));
      check(mem_read(line, 0) == amo_result(old[0], 6'd8, 3'd3, AMO_ADD)
            && mem_read(line, 1) == old[1], $sformatf(
            "%s: memory is not the owner's line with the result", what));
    end else begin
      for (int beat = 0; beat < BEATS; beat++) begin
        check(mem_read(line, beat[0]) == merge_bytes(old[beat], make_data(line, beat[0], gold_of(
              line)), partial[beat]), $sformatf("%s: beat %0d holds the wrong bytes", what, beat));
      end
    end
    forget_line(line);
    quiesce(what);
  endtask

  // STALE BEAT AND OWNER'S BEAT AT A FORGET
  // The owner, port 1, answers with data first and holds its beats. Port 2's stale
  // beat 0 then takes index 0, and the owner's beat 0 is let go from OFFSET cycles
  // before to OFFSET cycles after port 2's answer without data, so that one of them
  // reaches the check in the cycle in which port 2's claim is forgotten. With that
  // answer last, the snoop ends in the same cycle. With port 3 still to answer, it
  // ends later. Every read must finish with the owner's line.
  localparam int COLLISION_SPAN = 8;

  task automatic stale_collision_case(int offset, bit port3_after);
    line_addr_t line;
    int way;
    int unsigned txn;
    string what;
    htag_t htag;
    csnp_t owner_snoop;
    csnp_t stale_snoop;
    what = $sformatf("collision at %0d%s", offset, port3_after ? ", port 3 after" : "");
    line = make_line(44 + (port3_after ? 2 * COLLISION_SPAN + 1 : 0) + offset + COLLISION_SPAN,
                     'h1180);
    own(1, line);
    quiesce({what, " setup"});
    find_way(line, way);
    check(way >= 0, $sformatf("%s: no entry to corrupt", what));
    inject_ue(set_of(line), way_t'(way));
    hold_snoops[1] = 1;
    hold_snoops[2] = 1;
    hold_snoops[3] = port3_after;
    tag_errors.delete();
    expect_tag_errors = 1;
    txn = issue(0, OP_READ_SHARED, line);
    while (snoop_jobs[1].size() == 0 || snoop_jobs[2].size() == 0
           || (port3_after && snoop_jobs[3].size() == 0)) begin
      @(posedge clk);
    end
    htag = snoop_jobs[2][0].msg.htag;
    check(snoop_jobs[1][0].msg.htag == htag, $sformatf("%s: the broadcast has two home tags", what));

    // Owner's answer with data, its beats held
    owner_snoop = answer_owner_held();
    check(held_dat[1].size() == BEATS, $sformatf("%s: the owner gave no data", what));
    wait_cycles(10);

    // Stale beat 0, then port 2's answer and the owner's beat 0 around each other
    push_dat(2, '{kind: DATI_SNOOP, htag: htag, beat: 1'b0, dirty: 1'b1, cancel: 1'b0,
                  byte_en: '1, data: '1});
    wait_cycles(10);
    stale_snoop = snoop_jobs[2][0].msg;
    void'(snoop_jobs[2].pop_front());
    if (offset < 0) begin
      push_dat(1, held_dat[1].pop_front());
      wait_cycles(-offset);
      answer_snoop(2, stale_snoop);
    end else begin
      answer_snoop(2, stale_snoop);
      wait_cycles(offset);
      push_dat(1, held_dat[1].pop_front());
    end
    wait_cycles(10);
    hold_snoops[2] = 0;
    hold_snoops[3] = 0;
    wait_cycles(10);
    push_dat(1, held_dat[1].pop_front());
    hold_snoops[1] = 0;
    finish_owner_read(txn, what);
    if (txns[0][txn].valid) return;
    quiesce(what);
    check(mem_read(line, 0) == make_data(line, 0, gold_of(line))
          && mem_read(line, 1) == make_data(line, 1, gold_of(line)), $sformatf(
          "%s: memory holds versions %0d and %0d, latest is %0d", what,
          data_version(mem_read(line, 0)), data_version(mem_read(line, 1)), gold_of(line)));
  endtask

  // Claims made in the cycle in which the kept claim of their index is forgotten,
  // and those of them in the cycle of the snoop's end
  int unsigned collision_forgets;
  int unsigned collision_ends;

`ifdef IHN_REVIEW_STALE_COLLISION
  for (genvar trk = 0; trk < NUM_TRK; trk++) begin : g_collision
    always @(posedge clk) begin
      if (u_slice.u_tracker.g_entry[trk].u_entry.dat_claim
          && u_slice.u_tracker.g_entry[trk].u_entry.kept_gone[
             u_slice.u_tracker.g_entry[trk].u_entry.dat_check.beat]) begin
        collision_forgets++;
        if (u_slice.u_tracker.g_entry[trk].u_entry.snp_done_valid) collision_ends++;
      end
    end
  end
`endif

  task automatic test_stale_collision();
    int unsigned forgets;
    int unsigned ends;
    for (int offset = -COLLISION_SPAN; offset <= COLLISION_SPAN; offset++) begin
      stale_collision_case(offset, 1'b0);
    end
    check(collision_ends != 0, "collision: no owner's beat was claimed at the snoop's end");
    forgets = collision_forgets;
    ends = collision_ends;
    for (int offset = -COLLISION_SPAN; offset <= COLLISION_SPAN; offset++) begin
      stale_collision_case(offset, 1'b1);
    end
    check(collision_forgets != forgets && collision_ends == ends,
          "collision, port 3 after: no owner's beat was claimed at a forget alone");
    $display("collision: %0d claims at a forget, %0d of them at the snoop's end",
             collision_forgets, collision_ends);
  endtask

  // The owner's beat 0 comes before a false target's answer without data, and before or
  // after the owner's own answer. That beat must not be forgotten with the false target's
  // slot: the read gets the owner's line and finishes.
  task automatic review_stale_beat(bit answer_first);
    line_addr_t line;
    int way;
    int unsigned txn;
    csnp_t owner_snoop;
    rsp_in_t owner_answer;
    line = make_line(16, answer_first ? 'h1131 : 'h1130);
    own(1, line);
    quiesce("stale beat setup");
    find_way(line, way);
    check(way >= 0, "stale beat: no entry to corrupt");
    inject_ue(set_of(line), way_t'(way));
    hold_snoops[1] = 1;
    hold_snoops[2] = 1;
    tag_errors.delete();
    expect_tag_errors = 1;
    txn = issue(0, OP_READ_SHARED, line);
    while (snoop_jobs[1].size() == 0 || snoop_jobs[2].size() == 0) @(posedge clk);
    check(snoop_jobs[1][0].msg.htag == snoop_jobs[2][0].msg.htag,
          "stale beat: the broadcast has two home tags");

    // The owner answers, its answer and beat 1 held back
    owner_snoop = answer_owner_held();
    check(rsp_queue[1].size() != 0 && held_dat[1].size() == BEATS,
          "stale beat: the owner gave no data");
    owner_answer = rsp_queue[1].pop_back();
    if (answer_first) begin
      rsp_queue[1].push_back(owner_answer);
      wait_cycles(10);
    end
    push_dat(1, held_dat[1].pop_front());
    wait_cycles(10);

    // The false target answers without data, then the owner's answer and last beat
    hold_snoops[2] = 0;
    wait_cycles(10);
    if (!answer_first) rsp_queue[1].push_back(owner_answer);
    push_dat(1, held_dat[1].pop_front());
    hold_snoops[1] = 0;
    finish_owner_read(txn, "stale beat");
    if (!txns[0][txn].valid) quiesce("stale beat");
  endtask

  // A comp-ack table entry of line L releases as another op of L's set reads the locked-way
  // mask. Port 0 holds L dirty with its COMP_ACK held back, and port 1's read of L sleeps
  // behind the entry. Port 3 then reads a new line of the full set, whose victim may be L's
  // way, while the COMP_ACK is let go 0 to 15 cycles after that read is issued. Port 1 must
  // get port 0's data whichever way the victim falls.
  task automatic review_table_release();
    localparam int unsigned OFFSETS = 16;
    line_addr_t line;
    line_addr_t other;
    int unsigned owner_txn;
    int unsigned waiter;
    int unsigned reader;
    int unsigned set;
    int unsigned limit;
    for (int unsigned round = 0; round < OFFSETS; round++) begin
      set = 70 + round;
      fill_set(2, set, 'h500, NUM_WAYS);
      quiesce("table release fill");
      line = make_line(set, 'h500 + (round % NUM_WAYS));
      other = make_line(set, 'h5ff);

      // L goes to port 0 and its COMP_ACK waits at the port
      hold_rsp[0] = 1;
      owner_txn = issue(0, OP_READ_UNIQUE, line);
      limit = 0;
      while (state_of(0, line) == ST_I && limit < 2000) begin
        @(posedge clk);
        limit++;
      end
      check(state_of(0, line) != ST_I, $sformatf("table release %0d: port 0 did not get the line", round));
      store(0, line);
      waiter = issue(1, OP_READ_SHARED, line);
      wait_cycles(20);
      check(txns[1][waiter].valid, $sformatf("table release %0d: the read of L did not wait", round));

      // The mask read of port 3's miss meets the release
      reader = issue(3, OP_READ_SHARED, other);
      wait_cycles(round);
      hold_rsp[0] = 0;
      limit = 0;
      while ((txns[1][waiter].valid || txns[3][reader].valid) && limit < 4000) begin
        @(posedge clk);
        limit++;
      end
      check(!txns[1][waiter].valid && !txns[3][reader].valid,
            $sformatf("table release %0d: the reads did not finish within 4000 cycles", round));
      check(txns[1][waiter].data_ok, $sformatf(
            "table release %0d: port 1 did not get port 0's data of line %h", round, line));
      quiesce("table release");
    end
  endtask

  // RANDOM TRAFFIC
  bit traffic_on = 0;
  int unsigned pool_set_base = 20;
  int unsigned pool_sets = 3;
  int unsigned pool_tags = 22;
  int unsigned max_outstanding = 4;
  int capped_port = -1;  // a port with a lower outstanding limit of its own
  int unsigned capped_max = 0;
  int unsigned issue_pct = 30;
  int unsigned noncaching_pct = 0;
  int unsigned ue_pct = 0;  // per mille per cycle

  function automatic line_addr_t pool_line();
    return make_line(pool_set_base + ($urandom % pool_sets), 'h700 + ($urandom % pool_tags));
  endfunction

  function automatic void random_step(int port);
    line_addr_t line;
    key_t key;
    int unsigned pick;
    line = pool_line();
    key  = port_key(port, line);
    pick = $urandom % 100;
    if (port >= NUM_CPORTS) begin
      if (outstanding[port] < 2) begin
        void'(issue(port, (pick < 70) ? OP_READ_ONCE : OP_WRITE_FULL, line, qos_t'($urandom)));
      end
      return;
    end
    if (outstanding[port] >= max_outstanding ||
        (port == capped_port && outstanding[port] >= capped_max) || line_busy.exists(
            key
        ) || wb_pending.exists(
            key
        )) begin
      return;
    end
    // Non-caching writes and maintenance for lines the port does not hold
    if ((($urandom % 100) < noncaching_pct) && state_of(port, line) == ST_I) begin
      op_e noncaching_ops[3] = '{OP_WRITE_FULL, OP_CLEAN_SHARED, OP_CLEAN_INVALID};
      void'(issue(port, noncaching_ops[$urandom%3], line, qos_t'($urandom)));
      return;
    end
    case (state_of(
        port, line
    ))
      ST_I: begin
        if (pick < 45) void'(issue(port, OP_READ_SHARED, line, qos_t'($urandom)));
        else if (pick < 75) void'(issue(port, OP_READ_UNIQUE, line, qos_t'($urandom)));
        else if (pick < 85) void'(issue(port, OP_READ_ONCE, line, qos_t'($urandom)));
      end
      ST_S: begin
        if (pick < 40) void'(issue(port, OP_CLEAN_UNIQUE, line, qos_t'($urandom)));
        else if (pick < 70) void'(issue(port, OP_EVICT, line, qos_t'($urandom)));
      end
      ST_UC: begin
        if (pick < 40) store(port, line);
        else if (pick < 70) void'(issue(port, OP_EVICT, line, qos_t'($urandom)));
      end
      ST_UD: begin
        if (pick < 30) store(port, line);
        else if (pick < 70) void'(issue(port, OP_WRITE_BACK, line, qos_t'($urandom)));
      end
      default: ;
    endcase
  endfunction

  always @(posedge clk) begin
    if (traffic_on) begin
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (($urandom % 100) < issue_pct) begin
          random_step(port);
        end
      end
    end
  end

  // Uncorrectable errors in the pool's sets, injected only in a cycle without a
  // filter write so the forced write port drops no real write
  int unsigned ue_injected = 0;

  always begin
    @(negedge clk);
    if (traffic_on && ue_pct != 0 && ($urandom % 1000) < ue_pct) begin
      #1;
      if (!u_slice.sf_op_s5.valid && !u_slice.arb_sf_op_s0.valid && u_slice.sf_arb_init_done) begin
        int unsigned set;
        int unsigned way;
        set = pool_set_base + ($urandom % pool_sets);
        way = $urandom % NUM_WAYS;
        peek_set = set_t'(set);
        #1;
        poke_set  = set_t'(set);
        poke_way  = way_t'(way);
        poke_code = peek_code[way] ^ entry_code_t'(39'h3 << ($urandom % 30));
        poke_en   = 1'b1;
        ue_injected++;
        @(negedge clk);
        poke_en = 1'b0;
      end
    end
  end

  task automatic test_random(string what, int unsigned cycles);
    int unsigned done;
    done = done_count;
    traffic_on = 1;
    wait_cycles(cycles);
    traffic_on = 0;
    quiesce(what);
    $display(
        "%s: %0d requests completed, %0d retries, %0d write-backs cancelled, %0d refused, %0d errors injected",
        what, done_count - done, retries, wb_cancelled, refused, ue_injected);
    check(done_count - done > cycles / 20, $sformatf("%s: too few requests completed", what));
  endtask

  // Caching requests from an I/O port or from outside the domain get an error
  // response and free their tracker
  task automatic test_refused();
    int unsigned refused_before;
    refused_before = refused;
    run(6, OP_READ_SHARED, make_line(15, 'h800));
    run(7, OP_READ_UNIQUE, make_line(15, 'h801));
    cfg.domain[3] = 1'b0;
    run(3, OP_READ_SHARED, make_line(15, 'h802));
    run(3, OP_READ_UNIQUE, make_line(15, 'h803));
    cfg.domain[3] = 1'b1;
    check(refused - refused_before == 4, "refused requests not answered with an error");
    quiesce("refused");
  endtask

  // DESIGN REVIEW CASES
  // Each one runs alone in a test of its own and expects what the specification says.

  // No response of a lost link session may reach the port in its next one. The
  // link comes back only once the slice no longer reports the port busy, as the
  // register block does, and a loss while the port is reported busy is a LINK
  // error there.
  task automatic relink_and_watch(int port, string what);
    int unsigned rsps_before;
    int unsigned beats_before;
    link_lost(port);
    link_back(port);
    rsps_before  = rsps_seen[port];
    beats_before = beats_seen[port];
    wait_cycles(300);
    check(rsps_seen[port] == rsps_before && beats_seen[port] == beats_before, $sformatf(
          "relink, %s: %0d response(s) and %0d beat(s) of the lost session reached port %0d after its link came up again",
          what, rsps_seen[port] - rsps_before, beats_seen[port] - beats_before, port));
  endtask

  task automatic review_comp_after_relink();
    line_addr_t line;
    int unsigned txn;
    int unsigned seen;
    int unsigned lat_min;
    int unsigned lat_max;

    // CLEAN_INVALID waiting on the owner's snoop answer
    line = make_line(31, 'h1200);
    own(2, line);
    quiesce("relink setup");
    seen = snoops_seen[2];
    hold_snoops[2] = 1;
    txn = issue(1, OP_CLEAN_INVALID, line);
    while (snoops_seen[2] == seen) @(posedge clk);
    wait_cycles(20);
    check(txns[1][txn].valid, "relink: CLEAN_INVALID completed before the owner answered");
    check(status.busy[1], "relink: port 1 not busy while its CLEAN_INVALID waits");
    fork
      begin
        wait_cycles(100);
        hold_snoops[2] = 0;
      end
      relink_and_watch(1, "CLEAN_INVALID");
    join
    quiesce("relink CLEAN_INVALID");

    // WRITE_FULL and atomic with their memory write outstanding
    lat_min = mem_lat_min;
    lat_max = mem_lat_max;
    mem_lat_min = 200;
    mem_lat_max = 200;
    line = make_line(31, 'h1202);
    txn = issue(1, OP_WRITE_FULL, line);
    while (b_jobs.size() == 0) @(posedge clk);
    check(txns[1][txn].valid && status.busy[1],
          "relink: port 1 not busy while its WRITE_FULL waits for memory");
    relink_and_watch(1, "WRITE_FULL");
    quiesce("relink WRITE_FULL");
    line = make_line(31, 'h1203);
    txn = issue_amo(1, line, 6'd16, 3'd2, AMO_XOR);
    while (b_jobs.size() == 0) @(posedge clk);
    check(txns[1][txn].valid && status.busy[1],
          "relink: port 1 not busy while its atomic waits for memory");
    relink_and_watch(1, "atomic");
    quiesce("relink atomic");
    mem_lat_min = lat_min;
    mem_lat_max = lat_max;
  endtask

  // An atomic's GO may overtake its old line at the port, but it must never leave
  // before both beats of the old line have been read from the line buffer, that
  // is queued for the port. The check itself sits where GO is taken.
  task automatic review_atomic_go_order();
    line_addr_t line;
    int unsigned txn;
    longint start;
    line = make_line(31, 'h1201);
    hold_dat_out[6] = 1;
    txn = issue_amo(6, line, 6'd8, 3'd3, AMO_ADD);
    start = cycle;
    while (!txns[6][txn].got_go && cycle - start < 400) @(posedge clk);
    check(txns[6][txn].got_go, "atomic GO: no GO while the old line was held in the slice");
    check(!txns[6][txn].got_data, "atomic GO: old line delivered although port 6 held its data");
    hold_dat_out[6] = 0;
    start = cycle;
    while (txns[6][txn].valid && cycle - start < 2000) @(posedge clk);
    check(!txns[6][txn].valid, "atomic GO: the atomic did not complete");
    quiesce("atomic GO");
  endtask

  // A write unique or an atomic over dirty snoop data whose requester's link is
  // lost after one write beat has been merged: memory must get the snooped line
  // alone, in one write.
  task automatic cancel_after_one_beat(int port, int owner, line_addr_t line, bit atomic,
                                       logic [5:0] offset, string what);
    int unsigned txn;
    int unsigned dirty_version;
    int unsigned writes;
    byte_en_t partial[2];
    dat_in_t first;
    longint start;
    own(owner, line);
    quiesce($sformatf("%s setup", what));
    check(state_of(owner, line) == ST_UD, $sformatf("%s: line not dirty at port %0d", what, owner));
    dirty_version = gold_of(line);
    writes = count_of(mem_writes, line);
    hold_write[port] = 1;
    if (atomic) begin
      txn = issue_amo(port, line, offset, 3'd3, AMO_ADD);
    end else begin
      partial[0] = 32'h0ff0_00ff;
      partial[1] = 32'hf000_0f0f;
      txn = issue(port, OP_WRITE_PARTIAL, line);
      txns[port][txn].wr_en = partial;
    end
    start = cycle;
    while (held_dat[port].size() < BEATS && cycle - start < 2000) @(posedge clk);
    check(held_dat[port].size() == BEATS, $sformatf("%s: no write data after GO", what));
    // The beat that carries the operand, or the first beat of the write
    first = held_dat[port][0];
    if (atomic && first.byte_en == '0) begin
      first = held_dat[port][1];
    end
    dat_queue.push_back(first);
    dat_src_queue.push_back(port);
    wait_cycles(40);
    check(txns[port][txn].valid && status.busy[port], $sformatf(
          "%s: port %0d not busy while its second write beat is due", what, port));
    check(count_of(mem_writes, line) == writes, $sformatf(
          "%s: memory written before the second write beat", what));
    link_lost(port);
    release_writes(port, 1);
    wait_not_busy(port, what);
    start = cycle;
    while (b_jobs.size() != 0 && cycle - start < 2000) @(posedge clk);
    wait_cycles(20);
    check(count_of(mem_writes, line) == writes + 1, $sformatf(
          "%s: %0d memory writes, expected one of the snooped line", what,
          count_of(mem_writes, line) - writes));
    for (int beat = 0; beat < BEATS; beat++) begin
      check(mem_read(line, beat[0]) == make_data(line, beat[0], dirty_version), $sformatf(
            "%s: memory beat %0d is not the snooped line (version %0d)", what, beat,
            data_version(mem_read(line, beat[0]))));
    end
    gold[key_t'(line)] = dirty_version;
    link_back(port);
    quiesce(what);
    exerrs.delete();
  endtask

  task automatic review_cancel_after_merge();
    cancel_after_one_beat(1, 2, make_line(31, 'h1300), 0, 6'd0, "cancelled merge");
    cancel_after_one_beat(1, 2, make_line(31, 'h1301), 1, 6'd40, "cancelled atomic, beat 1");
    cancel_after_one_beat(3, 0, make_line(31, 'h1302), 1, 6'd8, "cancelled atomic, beat 0");
  endtask

  // An atomic whose old line came from memory with an error writes nothing
  task automatic review_atomic_memory_error();
    line_addr_t line;
    data_t old[2];
    int unsigned writes;
    int unsigned errs;
    int unsigned txn;
    for (int round = 0; round < 2; round++) begin
      line = make_line(31, 'h1400 + round);
      old[0] = mem_read(line, 0);
      old[1] = mem_read(line, 1);
      writes = count_of(mem_writes, line);
      mem_err_line[key_t'(line)] = 1;
      errs = err_beats[round == 0 ? 0 : 6];
      txn = issue_amo(round == 0 ? 0 : 6, line, 6'd16, 3'd3, AMO_SWAP);
      while (txns[round == 0 ? 0 : 6][txn].valid) @(posedge clk);
      wait_cycles(40);
      check(err_beats[round == 0 ? 0 : 6] == errs + BEATS, "atomic memory error: old line without err");
      check(mem_errs == 2 * (round + 1), $sformatf(
            "atomic memory error: %0d memory errors reported, expected one per beat", mem_errs));
      check(count_of(mem_writes, line) == writes, $sformatf(
            "atomic memory error: %0d memory writes of the result", count_of(mem_writes, line) - writes));
      check(mem_read(line, 0) == old[0] && mem_read(line, 1) == old[1],
            "atomic memory error: memory changed");
      mem_err_line.delete(key_t'(line));
      quiesce("atomic memory error");
    end
  endtask

  // An atomic from an I/O port, which sends no COMP_ACK: its COMP must not reach
  // the port before the old line, however long the port holds its data
  task automatic review_atomic_comp_order();
    line_addr_t line;
    int unsigned txn;
    longint start;
    line = make_line(31, 'h1500);
    hold_dat_out[6] = 1;
    txn = issue_amo(6, line, 6'd0, 3'd2, AMO_OR);
    start = cycle;
    while (!txns[6][txn].got_go && cycle - start < 400) @(posedge clk);
    check(txns[6][txn].got_go, "atomic COMP: no GO while the old line was held in the slice");
    wait_cycles(600);
    check(txns[6][txn].valid && !txns[6][txn].got_data,
          "atomic COMP: the atomic ended while port 6 held its old line");
    hold_dat_out[6] = 0;
    start = cycle;
    while (txns[6][txn].valid && cycle - start < 2000) @(posedge clk);
    check(!txns[6][txn].valid, "atomic COMP: the atomic did not complete");
    forget_line(line);
    quiesce("atomic COMP");
  endtask

  // REQUEST PATH CASES
  // Responses, credit grants and data as they pass the arbiter, the tracker's
  // response output and the data path, sampled once drive() has set this cycle's inputs.
  int unsigned arb_retries[NUM_PORTS];
  int unsigned arb_credits[NUM_PORTS];
  int unsigned port_retries[NUM_PORTS];
  int unsigned port_credits[NUM_PORTS];
  int unsigned granted_taken[NUM_PORTS];
  int          watch_port = -1;
  int unsigned retry_with_rsp_offered = 0;  // RETRY and a tracker response to the port in one cycle
  int unsigned retry_with_rsp_taken = 0;
  int unsigned fwd_with_send_offered = 0;  // forward and a line-buffer send to the port in one cycle
  int unsigned fwd_with_send_taken = 0;

  always begin
    @(negedge clk);
    #1;
    if (rst_n) begin
      automatic logic arb_valid = u_slice.u_arb.arb_trk_rsp_valid;
      automatic int arb_port = int'(u_slice.u_arb.arb_trk_rsp_port);
      automatic crsp_t arb_rsp = u_slice.u_arb.arb_trk_rsp;
      automatic logic arb_taken = arb_valid && u_slice.u_arb.trk_arb_rsp_ready[arb_port];
      if (arb_taken && arb_rsp.kind == RSPO_RETRY) arb_retries[arb_port]++;
      if (arb_taken && arb_rsp.kind == RSPO_CREDIT) arb_credits[arb_port]++;
      for (int port = 0; port < NUM_PORTS; port++) begin
        if (rsp_valid[port] && rsp_ready[port] && rsp[port].kind == RSPO_RETRY) port_retries[port]++;
        if (rsp_valid[port] && rsp_ready[port] && rsp[port].kind == RSPO_CREDIT) port_credits[port]++;
        if (req_valid[port] && req_ready[port] && req[port].granted) granted_taken[port]++;
      end
      if (watch_port >= 0) begin
        automatic bit tracker_rsp = rsp_valid[watch_port] && !(rsp[watch_port].kind inside {RSPO_RETRY, RSPO_CREDIT});
        automatic bit fwd = u_slice.u_datapath.trk_dp_fwd_ok &&
            u_slice.u_datapath.trk_dp_fwd.port == port_idx_t'(watch_port);
        automatic bit send = u_slice.u_datapath.trk_dp_send_valid &&
            u_slice.u_datapath.trk_dp_send.from_lbuf &&
            u_slice.u_datapath.trk_dp_send.port == port_idx_t'(watch_port);
        if (arb_valid && arb_port == watch_port && arb_rsp.kind == RSPO_RETRY && tracker_rsp) begin
          retry_with_rsp_offered++;
          if (arb_taken && rsp_ready[watch_port]) retry_with_rsp_taken++;
        end
        if (fwd && send) begin
          fwd_with_send_offered++;
          if (u_slice.u_datapath.dp_trk_send_ready[watch_port]) fwd_with_send_taken++;
        end
      end
    end
  end

  // Every RETRY and CREDIT the arbiter hands out reaches its port, and every
  // CREDIT is used by exactly one granted re-send
  function automatic void check_grants(string what);
    for (int port = 0; port < NUM_PORTS; port++) begin
      check(arb_retries[port] == port_retries[port], $sformatf(
            "%s: port %0d: %0d RETRY from the arbiter, %0d at the port", what, port,
            arb_retries[port], port_retries[port]));
      check(arb_credits[port] == port_credits[port], $sformatf(
            "%s: port %0d: %0d CREDIT from the arbiter, %0d at the port", what, port,
            arb_credits[port], port_credits[port]));
      check(port_credits[port] == granted_taken[port], $sformatf(
            "%s: port %0d: %0d CREDIT at the port, %0d granted re-sends taken", what, port,
            port_credits[port], granted_taken[port]));
      check(port_retries[port] == port_credits[port], $sformatf(
            "%s: port %0d: %0d RETRY but %0d CREDIT", what, port, port_retries[port],
            port_credits[port]));
    end
  endfunction

  // More requests than trackers, with long memory reads
  task automatic saturate_pool();
    pool_set_base = 60;
    pool_sets = 32;
    pool_tags = 6;
    max_outstanding = 16;
    issue_pct = 100;
    mem_lat_min = 150;
    mem_lat_max = 200;
  endtask

  // One port takes its responses slowly while its retried requests get credit
  // grants. The others must keep at least 90% of the completion rate they had
  // with the port at full speed, and every grant is used exactly once.
  task automatic review_slow_port_retry();
    localparam int unsigned SLOW = 1;
    localparam int unsigned WINDOW = 4000;
    int unsigned done_before[NUM_PORTS];
    int unsigned others_fast;
    int unsigned others_slow;
    int unsigned slow_credits;
    saturate_pool();
    capped_port = SLOW;
    capped_max = 4;

    // Baseline with the port at full speed
    traffic_on = 1;
    wait_cycles(1000);
    done_before = done_port;
    wait_cycles(WINDOW);
    others_fast = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (port != SLOW) others_fast += done_port[port] - done_before[port];
    end

    // The same traffic with the port taking one response in twenty cycles
    rsp_slow_pct[SLOW] = 5;
    wait_cycles(1000);
    done_before = done_port;
    slow_credits = port_credits[SLOW];
    wait_cycles(WINDOW);
    others_slow = 0;
    for (int port = 0; port < NUM_PORTS; port++) begin
      if (port != SLOW) others_slow += done_port[port] - done_before[port];
    end
    slow_credits = port_credits[SLOW] - slow_credits;
    traffic_on = 0;
    rsp_slow_pct[SLOW] = 100;
    quiesce("slow port");
    capped_port = -1;

    $display("slow port: other ports completed %0d requests at full speed and %0d with port %0d slow, %0d credit grants reached port %0d while slow",
             others_fast, others_slow, SLOW, slow_credits, SLOW);
    check(slow_credits > 0, "slow port: no credit grant reached the slow port, the case was not reached");
    check(others_slow * 10 >= others_fast * 9, $sformatf(
          "slow port: the other ports completed %0d requests with port %0d slow, below 90%% of %0d",
          others_slow, SLOW, others_fast));
    check_grants("slow port");
  endtask

  // Memory data forwarded to a port in the cycle that a line-buffer send to the
  // same port is offered. The owned read's snoop data goes through the line
  // buffer and the miss is forwarded from R; the miss starts at every offset in
  // a window so that the two meet. Both lines must arrive whole with the latest data.
  task automatic review_forward_with_send();
    localparam int unsigned REQUESTER = 0;
    localparam int unsigned OWNER = 1;
    localparam int unsigned OFFSETS = 48;
    int unsigned owned_txn;
    int unsigned miss_txn;
    line_addr_t owned_line;
    line_addr_t miss_line;
    longint start;
    mem_lat_min = 24;
    mem_lat_max = 24;
    snp_delay_min = 1;
    snp_delay_max = 1;
    watch_port = REQUESTER;
    for (int offset = 0; offset < OFFSETS; offset++) begin
      owned_line = make_line(100 + offset % 64, 'h900 + offset);
      miss_line = make_line(200 + offset % 64, 'h900 + offset);
      own(OWNER, owned_line);
      quiesce("forward with send, setup");
      miss_txn = issue(REQUESTER, OP_READ_SHARED, miss_line);
      wait_cycles(offset);
      owned_txn = issue(REQUESTER, OP_READ_SHARED, owned_line);
      start = cycle;
      while ((txns[REQUESTER][miss_txn].valid || txns[REQUESTER][owned_txn].valid) &&
             cycle - start < 2000) begin
        @(posedge clk);
      end
      check(!txns[REQUESTER][miss_txn].valid && !txns[REQUESTER][owned_txn].valid, $sformatf(
            "forward with send: offset %0d: a line did not arrive whole", offset));
      quiesce("forward with send");
    end
    watch_port = -1;
    $display("forward with send: forward and line-buffer send to port %0d in one cycle %0d times, the send taken in %0d of them",
             REQUESTER, fwd_with_send_offered, fwd_with_send_taken);
    check(fwd_with_send_offered > 0,
          "forward with send: no forward met a line-buffer send to the port, the case was not reached");
    check_memory();
    check_inclusion();
  endtask

  // RETRY and a tracker response for the same port in one cycle. The pool is
  // kept full, so the port's requests are retried, while its dataless flows
  // (upgrades, evictions and write-backs) answer. The port holds its responses
  // in bursts so that tracker responses wait at the output as retries come.
  task automatic review_retry_with_response();
    localparam int unsigned PORT = 0;
    saturate_pool();
    watch_port = PORT;
    traffic_on = 1;
    repeat (200) begin
      wait_cycles(30);
      hold_rsp_out[PORT] = 1;
      wait_cycles(20);
      hold_rsp_out[PORT] = 0;
    end
    traffic_on = 0;
    quiesce("retry with response");
    watch_port = -1;
    $display("retry with response: %0d RETRY to port %0d, with a tracker response to it in the same cycle %0d times, both taken in %0d of them",
             port_retries[PORT], PORT, retry_with_rsp_offered, retry_with_rsp_taken);
    check(retry_with_rsp_offered > 0,
          "retry with response: no RETRY met a tracker response to the port, the case was not reached");
    check_grants("retry with response");
    check_memory();
    check_inclusion();
  endtask

  // RESEND ERRORS
  // Only the resend case sends a granted request that holds no credit grant, so
  // a RESEND error anywhere else is a failure. The error is recorded in the
  // cycle after the request is taken.
  int          resend_port = -1;
  int unsigned resend_txn = 0;
  longint      resend_taken = -1;
  int unsigned resend_errors = 0;

  always begin
    @(negedge clk);
    #1;
    if (rst_n) begin
      if (status.resend_err) begin
        resend_errors++;
        check(resend_port >= 0 && resend_taken == cycle - 1
              && int'(status.resend_err_port) == resend_port
              && int'(status.resend_err_txn) == resend_txn
              && status.resend_err_op == OP_READ_SHARED, $sformatf(
              "RESEND error of port %0d txn %0d op %s, expected only for port %0d txn %0d taken in cycle %0d",
              status.resend_err_port, status.resend_err_txn, status.resend_err_op.name(),
              resend_port, resend_txn, resend_taken + 1));
      end
      if (resend_port >= 0 && resend_taken < 0 && req_valid[resend_port] && req_ready[resend_port]
          && req[resend_port].granted && int'(req[resend_port].txn) == resend_txn) begin
        resend_taken = cycle;
      end
    end
  end

  // A READ_SHARED with granted set and no credit grant held for its port, slice
  // and class is answered RETRY and recorded as a RESEND error with its port,
  // txn and op. Its re-send after the CREDIT completes and records nothing.
  task automatic test_resend_error();
    localparam int unsigned PORT = 2;
    int unsigned txn;
    int unsigned credits_before;
    int unsigned retries_before;
    int unsigned granted_before;
    longint start;
    credits_before = port_credits[PORT];
    retries_before = port_retries[PORT];
    granted_before = granted_taken[PORT];
    txn = issue(PORT, OP_READ_SHARED, make_line(70, 'h950));
    req_queue[PORT][$].granted = 1'b1;
    resend_port = PORT;
    resend_txn = txn;
    start = cycle;
    while (txns[PORT][txn].valid && cycle - start < 2000) @(posedge clk);
    check(!txns[PORT][txn].valid, "resend error: the read did not complete");
    quiesce("resend error");
    $display("resend error: RETRY %0d, CREDIT %0d, granted requests taken %0d, RESEND errors %0d",
             port_retries[PORT] - retries_before, port_credits[PORT] - credits_before,
             granted_taken[PORT] - granted_before, resend_errors);
    check(txns[PORT][txn].retried && port_retries[PORT] - retries_before == 1
          && port_credits[PORT] - credits_before == 1, "resend error: not one RETRY and one CREDIT");
    check(granted_taken[PORT] - granted_before == 2,
          "resend error: the request and its re-send were not both taken");
    check(resend_errors == 1, $sformatf(
          "resend error: %0d RESEND errors, expected 1", resend_errors));
    resend_port = -1;
  endtask

  task automatic finish_review(string what);
    $display("tb_slice %s: %0d checks, %0d errors", what, checks, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED");
    end
  endtask

  // LOSS WITH MESSAGES IN FLIGHT
  // A port's messages sent before its link falls may still be on their way
  // through the slice. Each is dropped without a tag error, and every flow that
  // waited on the port completes once, as the specification's link handshake
  // gives.
  longint loss_cycle = -1;
  longint write_beat_in[NUM_TRK][2];  // last cycle a write beat of the tracker reached the buffer

  always @(posedge clk) begin
    if (rst_n && u_slice.dp_trk_dat_valid && u_slice.dp_trk_dat.kind == DATI_WRITE) begin
      write_beat_in[trk_slot(u_slice.dp_trk_dat.trk)][u_slice.dp_trk_dat.beat] = cycle;
    end
  end

  // The link falls in the cycle of the next falling edge, after that cycle's
  // inputs are driven, so they are the last messages of the lost session.
  // Messages of the port still queued in the bench are never sent.
  task automatic lose_link_now(int port);
    @(negedge clk);
    #2;
    loss_cycle = cycle;
    link_lost(port);
    release_writes(port, 1);
    for (int i = dat_queue.size() - 1; i >= 0; i--) begin
      if (dat_src_queue[i] == port) begin
        dat_queue.delete(i);
        dat_src_queue.delete(i);
      end
    end
  endtask

  // Called just after a rising edge: the port's held beats enter the slice one
  // per cycle from this cycle on, and the link falls OFFSET cycles after the
  // first of them
  task automatic send_held_then_lose(int port, int offset);
    while (held_dat[port].size() > 0) begin
      dat_queue.push_back(held_dat[port].pop_front());
      dat_src_queue.push_back(port);
    end
    repeat (offset) @(posedge clk);
    lose_link_now(port);
  endtask

  task automatic wait_txn(int port, int unsigned txn, string what);
    longint start;
    start = cycle;
    while (txns[port][txn].valid && cycle - start < 4000) @(posedge clk);
    check(!txns[port][txn].valid, $sformatf("%s: port %0d txn %0d did not complete", what, port,
                                            txn));
  endtask

  // COMPs of a port's txn sent since entry FIRST of the log
  function automatic int unsigned comps_since(int port, int unsigned first, int unsigned txn,
                                              output longint last);
    int unsigned count;
    count = 0;
    last  = -1;
    for (int unsigned i = first; i < comps_out[port].size(); i++) begin
      if (comps_out[port][i].txn == txn) begin
        count++;
        last = comps_out[port][i].cycle;
      end
    end
    return count;
  endfunction

  // Port 1 answers port 0's read with its dirty line and loses its link OFFSET
  // cycles after the answer and the first beat enter the slice. With STRAYS,
  // write beats naming the read's tracker follow from I/O port 6 and from port
  // 2, whose link stays up, and each is a tag error of its own port.
  task automatic loss_snoop_data(int offset, bit strays);
    line_addr_t line;
    int unsigned txn;
    int unsigned dirty_version;
    int unsigned mem_version;
    csnp_t msg;
    int unsigned stray_ports[2] = '{6, 2};
    string what;
    what = $sformatf("snoop data lost at %0d", offset);
    line = make_line(40 + offset, 'h1600 + strays);
    own(1, line);
    quiesce($sformatf("%s setup", what));
    dirty_version = gold_of(line);
    mem_version = data_version(mem_read(line, 0));
    unmodelled[key_t'(line)] = 1;
    hold_snoops[1] = 1;
    txn = issue(0, OP_READ_SHARED, line);
    while (snoop_jobs[1].size() == 0) @(posedge clk);
    @(posedge clk);
    msg = snoop_jobs[1][0].msg;
    void'(snoop_jobs[1].pop_front());
    divert_snoop_dat[1] = 1;
    answer_snoop(1, msg);
    divert_snoop_dat[1] = 0;
    check(held_dat[1].size() == BEATS, $sformatf("%s: the owner sent no data", what));
    while (held_dat[1].size() > 0) begin
      dat_queue.push_back(held_dat[1].pop_front());
      dat_src_queue.push_back(1);
    end
    if (strays) begin
      tag_errors.delete();
      expect_tag_errors = 1;
      foreach (stray_ports[i]) begin
        for (int beat = 0; beat < BEATS; beat++) begin
          dat_queue.push_back('{kind: DATI_WRITE, htag: msg.htag, beat: beat[0], dirty: 1'b1,
                                cancel: 1'b0, byte_en: '1, data: '1});
          dat_src_queue.push_back(stray_ports[i]);
        end
      end
    end
    repeat (offset) @(posedge clk);
    lose_link_now(1);
    hold_snoops[1] = 0;
    wait_txn(0, txn, what);
    check(txns[0][txn].version inside {dirty_version, mem_version}, $sformatf(
          "%s: the read got version %0d, expected %0d (owner) or %0d (memory)", what,
          txns[0][txn].version, dirty_version, mem_version));
    $display("%s: the read got the %s line", what,
             txns[0][txn].version == dirty_version ? "owner's" : "memory's");
    link_back(1);
    quiesce(what);
    if (strays) begin
      int unsigned io_errors;
      int unsigned live_errors;
      io_errors   = 0;
      live_errors = 0;
      foreach (tag_errors[i]) begin
        if (tag_errors[i].dat && tag_errors[i].port == 6) io_errors++;
        if (tag_errors[i].dat && tag_errors[i].port == 2) live_errors++;
      end
      check(io_errors == BEATS && live_errors == BEATS && tag_errors.size() == 2 * BEATS,
            $sformatf("%s: %0d tag errors, %0d of I/O port 6 and %0d of port 2, expected %0d each",
                      what, tag_errors.size(), io_errors, live_errors, BEATS));
      expect_tag_errors = 0;
    end
    exerrs.delete();
  endtask

  // Port 1 answers a write's SNP_INVALID without data OFFSET cycles before its
  // link falls, or not at all when OFFSET is negative
  task automatic loss_answer(int offset);
    line_addr_t line;
    int unsigned txn;
    csnp_t msg;
    string what;
    what = $sformatf("answer lost at %0d", offset);
    line = make_line(52 + offset, 'h1610);
    run(1, OP_READ_SHARED, line);
    quiesce($sformatf("%s setup", what));
    hold_snoops[1] = 1;
    txn = issue(3, OP_WRITE_FULL, line);
    while (snoop_jobs[1].size() == 0) @(posedge clk);
    if (offset >= 0) begin
      @(posedge clk);
      msg = snoop_jobs[1][0].msg;
      void'(snoop_jobs[1].pop_front());
      answer_snoop(1, msg);
      repeat (offset) @(posedge clk);
    end
    lose_link_now(1);
    hold_snoops[1] = 0;
    wait_txn(3, txn, what);
    link_back(1);
    quiesce(what);
    check(mem_read(line, 0) == make_data(line, 0, gold_of(line)), $sformatf(
          "%s: memory does not hold the write", what));
    exerrs.delete();
  endtask

  // Port 1's COMP_ACK enters the slice OFFSET cycles before its link falls, or
  // never when OFFSET is negative. The read's line waits in the comp-ack table,
  // the atomic's in its tracker.
  task automatic loss_comp_ack(bit atomic, int offset);
    line_addr_t line;
    int unsigned txn;
    longint start;
    string what;
    what = $sformatf("%s COMP_ACK lost at %0d", atomic ? "atomic" : "read", offset);
    line = make_line(56 + offset, 'h1620 + atomic);
    hold_rsp[1] = 1;
    txn = atomic ? issue_amo(1, line, 6'd8, 3'd3, AMO_ADD) : issue(1, OP_READ_SHARED, line);
    start = cycle;
    while (rsp_queue[1].size() == 0 && cycle - start < 2000) @(posedge clk);
    check(rsp_queue[1].size() == 1, $sformatf("%s: no COMP_ACK", what));
    wait_cycles(atomic ? 60 : 10);
    if (offset >= 0) begin
      @(posedge clk);
      hold_rsp[1] = 0;
      repeat (offset) @(posedge clk);
    end
    lose_link_now(1);
    hold_rsp[1] = 0;
    wait_not_busy(1, what);
    link_back(1);
    quiesce(what);
    forget_line(line);
  endtask

  // Port 1 answers a write's SNP_INVALID with data, out of rule, and sends its
  // two beats, which the snoop engine would sink. Its link falls OFFSET cycles
  // after the answer and the first beat enter the slice. The answer is one
  // SNOOPRSP error and no beat is a tag error.
  task automatic loss_sink(int offset);
    line_addr_t line;
    int unsigned txn;
    csnp_t msg;
    string what;
    what = $sformatf("sunk beats lost at %0d", offset);
    line = make_line(48 + offset, 'h1630);
    run(1, OP_READ_SHARED, line);
    quiesce($sformatf("%s setup", what));
    hold_snoops[1] = 1;
    expect_rule_errors = 1;
    rule_errors[1] = 0;
    txn = issue(3, OP_WRITE_FULL, line);
    while (snoop_jobs[1].size() == 0) @(posedge clk);
    @(posedge clk);
    msg = snoop_jobs[1][0].msg;
    void'(snoop_jobs[1].pop_front());
    check(msg.op == SNP_INVALID, $sformatf("%s: port 1 got %s", what, msg.op.name()));
    rsp_queue[1].push_back('{kind: RSPI_SNP_RESP, htag: msg.htag, had_line: 1, data: 1, dirty: 0,
                             keep: 0});
    for (int beat = 0; beat < BEATS; beat++) begin
      dat_queue.push_back('{kind: DATI_SNOOP, htag: msg.htag, beat: beat[0], dirty: 1'b0,
                            cancel: 1'b0, byte_en: '1,
                            data: make_data(line, beat[0], gold_of(line))});
      dat_src_queue.push_back(1);
    end
    repeat (offset) @(posedge clk);
    lose_link_now(1);
    hold_snoops[1] = 0;
    wait_txn(3, txn, what);
    link_back(1);
    quiesce(what);
    check(rule_errors[1] == 1, $sformatf("%s: %0d SNOOPRSP errors, expected one", what,
                                         rule_errors[1]));
    expect_rule_errors = 0;
    exerrs.delete();
  endtask

  typedef enum {
    LOSS_WRITE_BACK,
    LOSS_WRITE_FULL,
    LOSS_MERGE,
    LOSS_ATOMIC
  } loss_write_e;

  // Port 1's write data enters the slice from the cycle after GO is seen, one
  // beat per cycle, and its link falls OFFSET cycles after the first beat
  // (before it when OFFSET is negative). The write goes to memory exactly when
  // both beats reached the line buffer by the cycle of the loss, else the data
  // counts as cancelled and only dirty snoop data under it is written. Either
  // way one COMP leaves, after the write response of any write.
  task automatic loss_write(loss_write_e kind, int offset);
    line_addr_t line;
    int unsigned txn;
    int unsigned writes;
    int unsigned comps_first;
    int unsigned old_version;
    int unsigned new_version;
    int unsigned comps;
    longint comp_last;
    longint start;
    byte_en_t enables[2];
    data_t expected[2];
    trk_slot_t slot;
    bit landed;
    bit written;
    string what;
    what = $sformatf("%s lost at %0d", kind.name(), offset);
    line = make_line(60 + offset, 'h1700 + int'(kind));
    enables = '{32'h0ff0_00ff, 32'hf000_0f0f};
    case (kind)
      LOSS_WRITE_BACK: own(1, line);
      LOSS_MERGE: own(2, line);
      default: ;
    endcase
    quiesce($sformatf("%s setup", what));
    old_version = (kind == LOSS_MERGE) ? gold_of(line) : data_version(mem_read(line, 0));
    writes = count_of(mem_writes, line);
    hold_write[1] = 1;
    case (kind)
      LOSS_WRITE_BACK: txn = issue(1, OP_WRITE_BACK, line);
      LOSS_WRITE_FULL: txn = issue(1, OP_WRITE_FULL, line);
      LOSS_MERGE: begin
        txn = issue(1, OP_WRITE_PARTIAL, line);
        txns[1][txn].wr_en = enables;
      end
      default: txn = issue_amo(1, line, 6'd40, 3'd3, AMO_ADD);
    endcase
    start = cycle;
    while (held_dat[1].size() < BEATS && cycle - start < 2000) @(posedge clk);
    check(held_dat[1].size() == BEATS, $sformatf("%s: no write data after GO", what));
    slot = trk_slot(held_dat[1][0].htag.trk);
    new_version = data_version(held_dat[1][0].data);
    for (int beat = 0; beat < BEATS; beat++) begin
      write_beat_in[slot][beat] = -1;
    end
    comps_first = comps_out[1].size();
    if (offset < 0) begin
      lose_link_now(1);
    end else begin
      @(posedge clk);
      send_held_then_lose(1, offset);
    end
    wait_not_busy(1, what);
    start = cycle;
    while (b_jobs.size() != 0 && cycle - start < 2000) @(posedge clk);
    wait_cycles(40);

    landed = 1;
    for (int beat = 0; beat < BEATS; beat++) begin
      if (write_beat_in[slot][beat] < 0 || write_beat_in[slot][beat] > loss_cycle) begin
        landed = 0;
      end
    end
    written = count_of(mem_writes, line) > writes;
    comps = comps_since(1, comps_first, txn, comp_last);
    $display("%s: beats %0d and %0d in the buffer, loss in %0d, %s", what,
             write_beat_in[slot][0], write_beat_in[slot][1], loss_cycle,
             written ? "written" : "not written");
    check(comps == 1, $sformatf("%s: %0d COMPs, expected one", what, comps));
    check(count_of(mem_writes, line) - writes <= 1, $sformatf("%s: %0d memory writes", what,
                                                                count_of(mem_writes, line) - writes));
    if (written) begin
      check(comp_last > last_b_cycle[key_t'(line)], $sformatf(
            "%s: COMP before the write response", what));
    end
    case (kind)
      LOSS_WRITE_BACK, LOSS_WRITE_FULL: begin
        check(written == landed, $sformatf("%s: %s although the data %s", what,
              written ? "written" : "not written",
              landed ? "was complete" : "was not complete at the loss"));
        for (int beat = 0; beat < BEATS; beat++) begin
          check(mem_read(line, beat[0]) == make_data(line, beat[0], written ? new_version : old_version),
                $sformatf("%s: memory beat %0d holds version %0d", what, beat,
                          data_version(mem_read(line, beat[0]))));
        end
        gold[key_t'(line)] = written ? new_version : old_version;
      end
      LOSS_MERGE: begin
        check(written, $sformatf("%s: the snooped dirty line was not written", what));
        for (int beat = 0; beat < BEATS; beat++) begin
          expected[beat] = make_data(line, beat[0], old_version);
          if (landed) begin
            expected[beat] = merge_bytes(expected[beat], make_data(line, beat[0], new_version),
                                         enables[beat]);
          end
          check(mem_read(line, beat[0]) == expected[beat], $sformatf(
                "%s: memory beat %0d is not the %s", what, beat,
                landed ? "merged line" : "snooped line alone"));
        end
        forget_line(line);
      end
      default: begin
        check(written == landed, $sformatf("%s: %s although the operand %s", what,
              written ? "written" : "not written",
              landed ? "was complete" : "was not complete at the loss"));
        forget_line(line);
      end
    endcase
    wb_pending.delete(port_key(1, line));
    wb_cancel.delete(port_key(1, line));
    link_back(1);
    quiesce(what);
    exerrs.delete();
  endtask

  task automatic test_loss_beats();
    for (int offset = 0; offset <= 7; offset++) begin
      loss_snoop_data(offset, 1'b0);
    end
    loss_snoop_data(1, 1'b1);
    for (int offset = -1; offset <= 1; offset++) begin
      loss_answer(offset);
    end
    for (int offset = 0; offset <= 3; offset++) begin
      loss_sink(offset);
    end
    for (int offset = -1; offset <= 1; offset++) begin
      loss_comp_ack(1'b0, offset);
      loss_comp_ack(1'b1, offset);
    end
    for (int offset = -1; offset <= 8; offset++) begin
      loss_write(LOSS_WRITE_FULL, offset);
      loss_write(LOSS_ATOMIC, offset);
    end
  endtask

  task automatic test_loss_writeback();
    for (int offset = -1; offset <= 9; offset++) begin
      loss_write(LOSS_WRITE_BACK, offset);
      loss_write(LOSS_MERGE, offset);
    end
  endtask

  // SEQUENCE
  initial begin
    $display("tb_slice: slice %0d, %0d caching ports, %0d trackers", SLICE, NUM_CPORTS, NUM_TRK);
    rst_n = 1'b0;
    wait_cycles(5);
    @(negedge clk);
    rst_n = 1'b1;
    while (!status.init_done) @(posedge clk);
    wait_cycles(4);

`ifdef IHN_REVIEW_COMP_RELINK
    review_comp_after_relink();
    finish_review("review, COMP after relink");
`elsif IHN_REVIEW_ATOMIC_GO
    review_atomic_go_order();
    finish_review("review, atomic GO order");
`elsif IHN_REVIEW_CANCEL_MERGE
    review_cancel_after_merge();
    finish_review("review, write cancelled after a merged beat");
`elsif IHN_REVIEW_ATOMIC_MEMERR
    review_atomic_memory_error();
    finish_review("review, atomic over a memory error");
`elsif IHN_REVIEW_ATOMIC_COMP
    review_atomic_comp_order();
    finish_review("review, atomic COMP order");
`elsif IHN_REVIEW_SLOW_RETRY
    review_slow_port_retry();
    finish_review("review, slow port with retries");
`elsif IHN_REVIEW_FWD_SEND
    review_forward_with_send();
    finish_review("review, forward and line-buffer send in one cycle");
`elsif IHN_REVIEW_RETRY_RSP
    review_retry_with_response();
    finish_review("review, RETRY and a tracker response in one cycle");
`elsif IHN_RESEND_ERR
    test_resend_error();
    finish_review("granted request with no credit grant");
`elsif IHN_REVIEW_TABLE_RELEASE
    review_table_release();
    finish_review("review, comp-ack table release at the mask read");
`elsif IHN_REVIEW_STALE_BEAT
    review_stale_beat(1'b0);
    review_stale_beat(1'b1);
    finish_review("review, owner's beat before a false target's answer");
`elsif IHN_REVIEW_STALE_OWNER
    test_stale_owner_beats();
    finish_review("stale beats beside the owner's");
`elsif IHN_REVIEW_STALE_MASK
    stale_owner_case(STALE_MASK_SECOND);
    stale_owner_case(STALE_MASK_OWNER);
    finish_review("snoop beats with no byte enable set");
`elsif IHN_REVIEW_STALE_COLLISION
    test_stale_collision();
    finish_review("owner's beat at a false target's forget");
`elsif IHN_REVIEW_STALE_SWAP_WRITE
    stale_swap_write_case(1'b0);
    stale_swap_write_case(1'b1);
    finish_review("stale beat before a clean owner's, under a write");
`elsif IHN_LOSS_BEATS
    test_loss_beats();
    finish_review("messages in flight at a link loss");
`elsif IHN_LOSS_WRITEBACK
    test_loss_writeback();
    finish_review("write data at a link loss");
`elsif IHN_STALE_BEFORE_ANSWER
    stale_owner_case(STALE_BEFORE_ANSWER);
    stale_owner_case(STALE_LINE_AFTER);
    stale_owner_case(STALE_LINE_BEFORE);
    stale_owner_case(STALE_TWO_FALSE);
    finish_review("stale beats before the owner's answer");
`endif

    test_latency();
    test_upgrade_race();
    test_writeback_race();
    test_victim_wait();
    test_lost_upgrade();
    test_lost_victim();
    test_refused();
    test_nonalloc_ack();
    test_unshared_read();
    test_tag_errors();
    test_write_unique();
    test_atomic_swap();
    test_maintenance();
    test_read_once_self();
    test_exit_errors();
    test_forced_completion();
    test_stray_beats();

    test_write_merge();
    test_atomic_alu();
    test_stray_port();
    test_stray_answered();
    test_early_beat();

    // Mixed traffic over three sets, with backpressure and slow snoops
    snp_delay_min = 1;
    snp_delay_max = 24;
    mem_lat_min = 5;
    mem_lat_max = 60;
    out_ready_pct = 80;
    ar_ready_pct = 90;
    noncaching_pct = 4;
    test_random("random traffic", random_cycles);

    // One hot set with many trackers: chains, replays and retries
    pool_set_base = 30;
    pool_sets = 1;
    pool_tags = 64;
    max_outstanding = 16;
    issue_pct = 100;
    mem_lat_min = 80;
    mem_lat_max = 160;
    test_random("hot set", random_cycles);

    // More requests than trackers: retries and credit grants
    pool_set_base = 60;
    pool_sets = 32;
    pool_tags = 6;
    max_outstanding = 16;
    issue_pct = 100;
    mem_lat_min = 150;
    mem_lat_max = 200;
    test_random("saturation", random_cycles / 2);

    // Lost sets: errors injected while traffic runs
    pool_set_base = 40;
    pool_sets = 2;
    pool_tags = 24;
    max_outstanding = 4;
    issue_pct = 30;
    mem_lat_min = 5;
    mem_lat_max = 40;
    ue_pct = 5;
    test_random("lost sets", random_cycles);
    ue_pct = 0;

    // Stale beats beside the owner's, run last so that the random phases keep
    // the traffic of their seed
    test_stale_owner_beats();

    check_memory();
    check_inclusion();
    report_flows("flows");
    $display("tb_slice: %0d checks, %0d errors", checks, errors);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED");
    end
  end

endmodule
