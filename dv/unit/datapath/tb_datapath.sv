// Unit test of the slice data path: write modes, beat checks, sends and memory write data.
module tb_datapath;
  import ihn_pkg::*;

  import "DPI-C" function longint amo_ref_value(
    input int     amo,
    input int     size,
    input longint old,
    input longint operand
  );

  localparam int unsigned WORKERS = (NUM_TRK < 32) ? NUM_TRK : 32;
  localparam int unsigned TXNS_PER_WORKER = 60;
  localparam int unsigned BEAT_BYTES = DATA_W / 8;
  localparam int unsigned TIMEOUT_CYCLES = 200000;
  localparam int unsigned MAX_REPORTS = 20;

  typedef enum int unsigned {
    SC_PLAIN,
    SC_MERGE,
    SC_MERGE_TIGHT,
    SC_ATOMIC_LBUF,
    SC_ATOMIC_RBUF,
    SC_SPARE
  } scenario_e;

  localparam int unsigned SCENARIOS = SC_SPARE + 1;

  // CLOCK AND RESET
  logic   clk = 1'b0;
  logic   rst_n = 1'b0;
  longint cycle = 0;

  always #5 clk = ~clk;

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // DUT
  logic                          dat_valid;
  slc_dat_t                      dat;
  logic                          check_valid;
  dp_dat_check_t                 check;
  logic                          check_ok;
  logic                          event_valid;
  dp_dat_event_t                 event_msg;
  logic                          cfg_valid;
  dp_wr_cfg_t                    cfg;
  logic                          rd_valid;
  trk_idx_t                      rd_trk;
  logic                          rd_beat;
  data_t                         rd_data;
  logic                          fetch_valid;
  trk_idx_t                      fetch_trk;
  logic                          fetch_beat;
  logic                          fetch_ready;
  logic                          wdata_valid;
  data_t                         wdata;
  byte_en_t                      wdata_strb;
  logic                          send_valid;
  dp_send_t                      send;
  port_vec_t                     send_ready;
  logic                          send_done_valid;
  trk_idx_t                      send_done_idx;
  logic        [NUM_IOPORTS-1:0] io_sent_valid;
  trk_idx_t    [NUM_IOPORTS-1:0] io_sent_idx;
  logic          [NUM_PORTS-1:0] out_valid;
  cdat_t         [NUM_PORTS-1:0] out_dat;
  logic          [NUM_PORTS-1:0] out_ready;
  logic                          check_spare;
  logic      [NUM_TRK*BEATS-1:0] place;  // kept beats in the spare line

  ihn_datapath #(
      .SLICE_ID(0)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .xbar_slc_dat_valid    (dat_valid),
      .xbar_slc_dat          (dat),
      .dp_trk_dat_check_valid(check_valid),
      .dp_trk_dat_check      (check),
      .trk_dp_dat_ok         (check_ok),
      .trk_dp_dat_spare      (check_spare),
      .dp_trk_dat_valid      (event_valid),
      .dp_trk_dat            (event_msg),
      .dp_trk_dat_hit        (),
      .dp_trk_dat_spare      (),
      .trk_dp_lb_spare       (place),
      .trk_dp_wr_cfg_valid   (cfg_valid),
      .trk_dp_wr_cfg         (cfg),
      .mem_dp_rd_valid       (rd_valid),
      .mem_dp_rd_trk         (rd_trk),
      .mem_dp_rd_beat        (rd_beat),
      .mem_dp_rd_pair        (1'b0),
      .mem_dp_rd_data        (rd_data),
      .dp_trk_fwd_trk        (),
      .trk_dp_fwd_ok         (1'b0),
      .trk_dp_fwd            ('0),
      .dp_trk_fwd_done_valid (),
      .dp_trk_fwd_done_idx   (),
      .mem_dp_wdata_req_valid(fetch_valid),
      .mem_dp_wdata_req_trk  (fetch_trk),
      .mem_dp_wdata_req_beat (fetch_beat),
      .dp_mem_wdata_req_ready(fetch_ready),
      .dp_mem_wdata_valid    (wdata_valid),
      .dp_mem_wdata          (wdata),
      .dp_mem_wdata_strb     (wdata_strb),
      .trk_dp_send_valid     (send_valid),
      .trk_dp_send           (send),
      .dp_trk_send_ready     (send_ready),
      .dp_trk_send_done_valid(send_done_valid),
      .dp_trk_send_done_idx  (send_done_idx),
      .dp_trk_io_sent_valid  (io_sent_valid),
      .dp_trk_io_sent_idx    (io_sent_idx),
      .slc_xbar_dat_valid    (out_valid),
      .slc_xbar_dat          (out_dat),
      .xbar_slc_dat_ready    (out_ready)
  );

  // REPORTS
  int unsigned errors = 0;
  int unsigned checks = 0;

  function automatic void report(string message);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $error("[cycle %0d] %s", cycle, message);
    end
  endfunction

  // MODEL
  // Line and read buffer contents and strobes as the rules of each write mode
  // leave them, updated at each beat's event.
  typedef struct {
    dat_in_t   msg;
    port_idx_t src;
    logic      stray;  // refused by the check
    logic      spare;  // place given by the check
  } in_job_t;

  typedef struct {
    dp_wr_mode_e mode;
    logic        old_rbuf;
    logic        full_line;
    int unsigned amo;
    int unsigned size;
    int unsigned offset;
  } mode_t;

  data_t lbuf[NUM_TRK][BEATS];
  byte_en_t mask[NUM_TRK][BEATS];
  data_t rbuf[NUM_TRK][BEATS];
  logic lbuf_known[NUM_TRK][BEATS];  // every byte of the beat is modelled
  mode_t modes[NUM_TRK];
  int unsigned events[NUM_TRK];
  int unsigned cfg_sent[NUM_TRK];
  int unsigned rd_sent[NUM_TRK];
  int unsigned sends_done[NUM_TRK];

  in_job_t in_queue[$];
  in_job_t in_flight[$];  // beats inside the data path, in order
  in_job_t event_queue[$];  // accepted beats awaiting their event
  dp_wr_cfg_t cfg_queue[$];
  int unsigned rd_queue[$];  // slot and beat, slot*2+beat
  data_t rd_data_queue[$];
  int unsigned fetch_queue[$];
  int unsigned fetch_pending[$];
  data_t fetched[NUM_TRK][BEATS];
  byte_en_t fetched_strb[NUM_TRK][BEATS];
  int unsigned fetch_count[NUM_TRK];
  dp_send_t send_queue[$];
  cdat_t expect_out[NUM_PORTS][$];
  int unsigned stray_refused = 0;
  int unsigned sends_checked = 0;
  int unsigned per_scenario[SCENARIOS];
  string labels[NUM_TRK];  // each tracker's scenario, for reports

  // Workers poll their counters at this event, raised after each drive and each
  // observe, where every counter changes. A wait on a task's own variables would
  // share them between the workers in Verilator (dv/verilator/wait_task_local.sv),
  // and so would a string local kept across a wait (string_task_local.sv), hence
  // the labels above.
  event model_step;

  function automatic data_t random_beat();
    data_t beat;
    for (int unsigned i = 0; i < DATA_W / 32; i++) begin
      beat[32*i+:32] = $urandom;
    end
    return beat;
  endfunction

  function automatic byte_en_t random_byte_en();
    byte_en_t byte_en;
    int unsigned kind = $urandom_range(3);
    byte_en = {$urandom};
    if (kind == 0) byte_en = '1;
    if (kind == 1) byte_en = '0;
    return byte_en;
  endfunction

  function automatic data_t merge(byte_en_t take, data_t new_data, data_t old_data);
    data_t merged = old_data;
    for (int unsigned i = 0; i < BEAT_BYTES; i++) begin
      if (take[i]) merged[8*i+:8] = new_data[8*i+:8];
    end
    return merged;
  endfunction

  // The atomic's new value in its beat, from the C model of the atomic table
  function automatic void apply_atomic(int unsigned slot, mode_t mode, data_t operand_beat);
    int unsigned     beat = mode.offset / BEAT_BYTES;
    int unsigned     byte_offset = mode.offset % BEAT_BYTES;
    int unsigned     bytes = 1 << mode.size;
    data_t           old_beat = mode.old_rbuf ? rbuf[slot][beat] : lbuf[slot][beat];
    longint unsigned old_value = 0;
    longint unsigned operand_value = 0;
    longint unsigned new_value;
    byte_en_t        operand_bytes = '0;

    for (int unsigned i = 0; i < bytes; i++) begin
      old_value[8*i+:8] = old_beat[8*(byte_offset+i)+:8];
      operand_value[8*i+:8] = operand_beat[8*(byte_offset+i)+:8];
      operand_bytes[byte_offset+i] = 1'b1;
    end
    new_value = amo_ref_value(mode.amo, mode.size, old_value, operand_value);
    for (int unsigned i = 0; i < bytes; i++) begin
      old_beat[8*(byte_offset+i)+:8] = new_value[8*i+:8];
    end
    lbuf[slot][beat] = old_beat;
    lbuf_known[slot][beat] = 1'b1;
    mask[slot][beat] = mode.full_line ? '1 : operand_bytes;
  endfunction

  // A merge or a full-line atomic keeps its first write beat in the other place,
  // which the next write mode or snoop beat of the tracker gives up. The line
  // such a write left is therefore no longer known.
  function automatic void forget_held(int unsigned slot);
    if (modes[slot].mode == DPW_MERGE || (modes[slot].mode == DPW_ATOMIC && modes[slot].full_line))
    begin
      for (int unsigned beat = 0; beat < BEATS; beat++) begin
        lbuf_known[slot][beat] = 1'b0;
      end
    end
  endfunction

  function automatic void model_event(in_job_t job);
    int unsigned slot = int'(trk_slot(job.msg.htag.trk));
    int unsigned beat = job.msg.beat;
    mode_t       mode = modes[slot];

    events[slot]++;
    if (job.msg.kind == DATI_SNOOP) begin
      forget_held(slot);
    end
    // Snoop beats strobe the whole beat, and one in the other place leaves the
    // kept beat alone
    if (job.msg.kind == DATI_SNOOP) begin
      mask[slot][beat] = '1;
      if (job.spare == place[slot*BEATS+beat]) begin
        lbuf[slot][beat] = job.msg.data;
        lbuf_known[slot][beat] = 1'b1;
      end
    end else if (mode.mode == DPW_PLAIN) begin
      lbuf[slot][beat] = job.msg.data;
      mask[slot][beat] = job.msg.byte_en;
      lbuf_known[slot][beat] = 1'b1;
    end else if (mode.mode == DPW_MERGE) begin
      lbuf[slot][beat] = merge(job.msg.byte_en, job.msg.data, lbuf[slot][beat]);
      mask[slot][beat] = '1;
    end else if (beat == mode.offset / BEAT_BYTES) begin
      apply_atomic(slot, mode, job.msg.data);
    end else begin
      mask[slot][beat] = mode.full_line ? '1 : '0;
    end
  endfunction

  // DRIVERS
  // Inputs change at the falling edge. Outputs are read one step later, once
  // the combinational answers have settled.
  int unsigned in_rate = 100;
  int unsigned out_ready_pct = 70;

  task automatic drive();
    dat_valid = 1'b0;
    dat = '0;
    if (in_queue.size() > 0 && $urandom_range(99) < in_rate) begin
      in_job_t job = in_queue.pop_front();
      dat_valid = 1'b1;
      dat = '{src: job.src, msg: job.msg};
      in_flight.push_back(job);
    end

    cfg_valid = 1'b0;
    cfg = '0;
    if (cfg_queue.size() > 0) begin
      cfg_valid = 1'b1;
      cfg = cfg_queue.pop_front();
      forget_held(trk_slot(cfg.trk));
      modes[trk_slot(
          cfg.trk
      )] =
      '{
          mode: cfg.mode,
          old_rbuf: cfg.old_rbuf,
          full_line: cfg.full_line,
          amo: int'(cfg.amo),
          size: int'(cfg.size),
          offset: int'(cfg.offset)
      };
      cfg_sent[trk_slot(cfg.trk)]++;
    end

    rd_valid = 1'b0;
    rd_trk   = '0;
    rd_beat  = 1'b0;
    rd_data  = '0;
    if (rd_queue.size() > 0) begin
      int unsigned code = rd_queue.pop_front();
      rd_valid = 1'b1;
      rd_trk = trk_idx_t'(code / 2);
      rd_beat = code[0];
      rd_data = rd_data_queue.pop_front();
      rbuf[code/2][code%2] = rd_data;
      rd_sent[code/2]++;
    end

    fetch_valid = fetch_queue.size() > 0;
    fetch_trk = fetch_valid ? trk_idx_t'(fetch_queue[0] / 2) : '0;
    fetch_beat = fetch_valid ? fetch_queue[0][0] : 1'b0;

    send_valid = 1'b0;
    send = '0;
    if (send_queue.size() > 0 && send_ready[send_queue[0].port]) begin
      send_valid = 1'b1;
      send = send_queue.pop_front();
    end

    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      out_ready[port] = $urandom_range(99) < out_ready_pct;
    end

    // The check is answered from the beat at the head of the data path
    check_ok = 1'b0;
    check_spare = 1'b0;
    if (check_valid) begin
      if (in_flight.size() == 0) begin
        report("beat offered with none in the data path");
      end else begin
        in_job_t job = in_flight.pop_front();
        if (check.trk !== job.msg.htag.trk || check.kind !== job.msg.kind
            || check.src !== job.src) begin
          report($sformatf(
                 "check of tracker %0d kind %0d port %0d, expected %0d %0d %0d",
                 check.trk,
                 check.kind,
                 check.src,
                 job.msg.htag.trk,
                 job.msg.kind,
                 job.src
                 ));
        end
        check_ok = !job.stray;
        check_spare = job.spare;
        if (job.stray) begin
          stray_refused++;
        end else begin
          event_queue.push_back(job);
        end
      end
    end
  endtask

  task automatic observe();
    // Memory write data of the beat requested one cycle earlier
    if (wdata_valid) begin
      if (fetch_pending.size() == 0) begin
        report("memory write data with no request");
      end else begin
        int unsigned code = fetch_pending.pop_front();
        fetched[code/2][code%2] = wdata;
        fetched_strb[code/2][code%2] = wdata_strb;
        fetch_count[code/2]++;
      end
    end
    if (fetch_valid && fetch_ready) begin
      fetch_pending.push_back(fetch_queue.pop_front());
    end

    if (send_done_valid) begin
      sends_done[trk_slot(send_done_idx)]++;
    end

    if (event_valid) begin
      if (event_queue.size() == 0) begin
        report($sformatf("event for tracker %0d with no beat accepted", event_msg.trk));
      end else begin
        in_job_t job = event_queue.pop_front();
        checks++;
        if (event_msg.trk !== job.msg.htag.trk || event_msg.beat !== job.msg.beat
            || event_msg.kind !== job.msg.kind || event_msg.dirty !== job.msg.dirty
            || event_msg.cancel !== job.msg.cancel) begin
          report($sformatf(
                 "event tracker %0d beat %0d kind %0d, expected %0d %0d %0d",
                 event_msg.trk,
                 event_msg.beat,
                 event_msg.kind,
                 job.msg.htag.trk,
                 job.msg.beat,
                 job.msg.kind
                 ));
        end
        model_event(job);
      end
    end

    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (out_valid[port] && out_ready[port]) begin
        if (expect_out[port].size() == 0) begin
          report($sformatf("port %0d: data beat with no send", port));
        end else begin
          cdat_t want = expect_out[port].pop_front();
          sends_checked++;
          if (out_dat[port].htag.trk !== want.htag.trk || out_dat[port].beat !== want.beat
              || out_dat[port].data !== want.data) begin
            report($sformatf(
                   "port %0d: %s tracker %0d beat %0d data differs from the model",
                   port,
                   labels[trk_slot(want.htag.trk)],
                   want.htag.trk,
                   want.beat
                   ));
          end
        end
      end
    end
  endtask

  always begin
    @(negedge clk);
    if (rst_n) begin
      drive();
      ->model_step;
      #1;
      observe();
      ->model_step;
    end
  end

  // TRANSACTIONS
  task automatic wait_events(int unsigned slot, int unsigned target);
    while (events[slot] < target) @(model_step);
  endtask

  // Beats go to the kept place of their index, or to the other place
  task automatic push_line(int unsigned slot, dat_in_e kind, data_t data[BEATS],
                           byte_en_t byte_en[BEATS], logic swap_order, logic other = 1'b0);
    for (int unsigned n = 0; n < BEATS; n++) begin
      int unsigned beat = swap_order ? BEATS - 1 - n : n;
      in_queue.push_back('{
                         msg: '{
                             kind: kind,
                             htag: '{slice: '0, trk: trk_idx_t'(slot)},
                             beat: beat[0],
                             dirty: 1'($urandom_range(1)),
                             cancel: 1'b0,
                             byte_en: byte_en[beat],
                             data: data[beat]
                         },
                         src: port_idx_t'($urandom_range(NUM_PORTS - 1)), stray: 1'b0,
                         spare: place[slot*BEATS+beat] ^ other});
    end
  endtask

  task automatic push_stray(int unsigned slot, dat_in_e kind);
    in_queue.push_back('{
                       msg: '{
                           kind: kind,
                           htag: '{slice: '0, trk: trk_idx_t'(slot)},
                           beat: 1'($urandom_range(1)),
                           dirty: 1'b1,
                           cancel: 1'b0,
                           byte_en: '1,
                           data: random_beat()
                       },
                       src: port_idx_t'($urandom_range(NUM_PORTS - 1)), stray: 1'b1,
                       spare: 1'($urandom_range(1))});
  endtask

  task automatic send_cfg(int unsigned slot, dp_wr_mode_e mode, logic old_rbuf, logic full_line,
                          int unsigned amo, int unsigned size, int unsigned offset);
    int unsigned target = cfg_sent[slot] + 1;
    cfg_queue.push_back('{trk: trk_idx_t'(slot), mode: mode, old_rbuf: old_rbuf,
                        full_line: full_line, amo: amo_e'(amo), size: 3'(size),
                        offset: LINE_OFFSET_W'(offset)});
    while (cfg_sent[slot] < target) @(model_step);
  endtask

  // Both beats through the memory write port, compared with the model
  task automatic fetch_and_compare(int unsigned slot);
    int unsigned target = fetch_count[slot] + BEATS;
    for (int unsigned beat = 0; beat < BEATS; beat++) begin
      fetch_queue.push_back(slot * 2 + beat);
    end
    while (fetch_count[slot] < target) @(model_step);
    for (int unsigned beat = 0; beat < BEATS; beat++) begin
      checks++;
      if (fetched_strb[slot][beat] !== mask[slot][beat]) begin
        report($sformatf(
               "%s tracker %0d beat %0d: strobes %h, expected %h",
               labels[slot],
               slot,
               beat,
               fetched_strb[slot][beat],
               mask[slot][beat]
               ));
      end else if (merge(
              mask[slot][beat], fetched[slot][beat], '0
          ) !== merge(
              mask[slot][beat], lbuf[slot][beat], '0
          )) begin
        report($sformatf(
               "%s tracker %0d beat %0d: strobed bytes differ from the model",
               labels[slot],
               slot,
               beat
               ));
      end
    end
  endtask

  task automatic send_line(int unsigned slot, logic from_lbuf);
    dp_send_t    line_send;
    int unsigned port = $urandom_range(NUM_PORTS - 1);
    int unsigned target = sends_done[slot] + 1;
    line_send = '{
        trk: trk_idx_t'(slot),
        from_lbuf: from_lbuf,
        port: port_idx_t'(port),
        txn: txn_t'($urandom),
        state: ST_I,
        err: 1'b0
    };
    for (int unsigned beat = 0; beat < BEATS; beat++) begin
      cdat_t want;
      want = '0;
      want.htag = '{slice: '0, trk: trk_idx_t'(slot)};
      want.beat = beat[0];
      want.data = from_lbuf ? lbuf[slot][beat] : rbuf[slot][beat];
      expect_out[port].push_back(want);
    end
    send_queue.push_back(line_send);
    while (sends_done[slot] < target) @(model_step);
  endtask

  task automatic run_txn(int unsigned slot);
    scenario_e   scenario = scenario_e'($urandom_range(SCENARIOS - 1));
    data_t       data                                      [BEATS];
    byte_en_t    byte_en                                   [BEATS];
    byte_en_t    ones                                      [BEATS];
    logic        swap = 1'($urandom_range(1));
    int unsigned base = events[slot];

    // A flow starts with random place bits, as a snoop without data may leave
    // them, and every beat is read from the place they name. A beat whose bit
    // changes is no longer known.
    for (int unsigned beat = 0; beat < BEATS; beat++) begin
      logic bit_now = 1'($urandom);
      if (bit_now != place[slot*BEATS+beat]) lbuf_known[slot][beat] = 1'b0;
      place[slot*BEATS+beat] = bit_now;
    end
    per_scenario[scenario]++;
    labels[slot] = scenario.name();
    for (int unsigned beat = 0; beat < BEATS; beat++) begin
      data[beat] = random_beat();
      byte_en[beat] = random_byte_en();
      ones[beat] = '1;
    end

    case (scenario)
      SC_PLAIN: begin
        send_cfg(slot, DPW_PLAIN, 1'b0, 1'b0, 0, 2, 0);
        push_line(slot, DATI_WRITE, data, byte_en, swap);
        wait_events(slot, base + 2);
        // A refused beat leaves data and strobes alone
        push_stray(slot, DATI_WRITE);
        repeat (10) @(negedge clk);
      end
      SC_MERGE, SC_MERGE_TIGHT: begin
        data_t old[BEATS];
        for (int unsigned beat = 0; beat < BEATS; beat++) old[beat] = random_beat();
        send_cfg(slot, DPW_MERGE, 1'b0, 1'b0, 0, 2, 0);
        push_line(slot, DATI_SNOOP, old, ones, 1'b0);
        if (scenario == SC_MERGE) begin
          wait_events(slot, base + 2);
          push_stray(slot, DATI_WRITE);
        end
        push_line(slot, DATI_WRITE, data, byte_en, swap);
        wait_events(slot, base + 4);
      end
      SC_SPARE: begin
        // A false target's line in the other place, after the owner's line
        // or before it. Before it, the false target's beats are kept until
        // its answer flips the place bits.
        data_t owner[BEATS];
        logic  stale_first = 1'($urandom_range(1));
        for (int unsigned beat = 0; beat < BEATS; beat++) owner[beat] = random_beat();
        labels[slot] = $sformatf("%s place %b stale first %0d", labels[slot],
                                 place[slot*BEATS+:BEATS], stale_first);
        if (stale_first) begin
          push_line(slot, DATI_SNOOP, data, byte_en, swap);
          wait_events(slot, base + 2);
          push_line(slot, DATI_SNOOP, owner, byte_en, 1'b0, 1'b1);
          wait_events(slot, base + 4);
          place[slot*BEATS+:BEATS] = ~place[slot*BEATS+:BEATS];
          for (int unsigned beat = 0; beat < BEATS; beat++) lbuf[slot][beat] = owner[beat];
        end else begin
          push_line(slot, DATI_SNOOP, owner, ones, 1'b0);
          wait_events(slot, base + 2);
          push_line(slot, DATI_SNOOP, data, byte_en, swap, 1'b1);
          wait_events(slot, base + 4);
        end
      end
      default: begin
        int unsigned size = 2 + $urandom_range(1);
        int unsigned offset = $urandom_range(2 * BEAT_BYTES / (1 << size) - 1) << size;
        int unsigned amo = $urandom_range(8);
        logic        from_rbuf = (scenario == SC_ATOMIC_RBUF);
        logic        full_line = !from_rbuf && ($urandom_range(1) == 1);
        data_t       old                                                               [BEATS];
        for (int unsigned beat = 0; beat < BEATS; beat++) old[beat] = random_beat();
        if (from_rbuf) begin
          int unsigned target = rd_sent[slot] + BEATS;
          for (int unsigned beat = 0; beat < BEATS; beat++) begin
            rd_queue.push_back(slot * 2 + beat);
            rd_data_queue.push_back(old[beat]);
          end
          while (rd_sent[slot] < target) @(model_step);
        end else begin
          push_line(slot, DATI_SNOOP, old, ones, 1'b0);
          wait_events(slot, base + 2);
          base += 2;
        end
        send_cfg(slot, DPW_ATOMIC, from_rbuf, full_line, amo, size, offset);
        push_line(slot, DATI_WRITE, data, byte_en, swap);
        wait_events(slot, base + 2);
        labels[slot] = $sformatf("%s amo %0d size %0d offset %0d full %0d", labels[slot], amo, size,
                                 offset, full_line);
      end
    endcase

    fetch_and_compare(slot);

    // A line whose every byte is modelled can be sent. A line in the spare
    // line always is.
    if (scenario == SC_SPARE || $urandom_range(1) == 0) begin
      if (scenario == SC_ATOMIC_RBUF && $urandom_range(1) == 0) begin
        send_line(slot, 1'b0);
      end else if (lbuf_known[slot][0] && lbuf_known[slot][1]) begin
        send_line(slot, 1'b1);
      end
    end
  endtask

  // SEQUENCE
  int unsigned workers_done = 0;

  initial begin
    dat_valid = 1'b0;
    dat = '0;
    check_ok = 1'b0;
    check_spare = 1'b0;
    place = '0;
    cfg_valid = 1'b0;
    cfg = '0;
    rd_valid = 1'b0;
    rd_trk = '0;
    rd_beat = 1'b0;
    rd_data = '0;
    fetch_valid = 1'b0;
    fetch_trk = '0;
    fetch_beat = 1'b0;
    send_valid = 1'b0;
    send = '0;
    out_ready = '0;
    for (int unsigned slot = 0; slot < NUM_TRK; slot++) begin
      modes[slot] = '{mode: DPW_PLAIN, old_rbuf: 0, full_line: 0, amo: 0, size: 2, offset: 0};
      events[slot] = 0;
      cfg_sent[slot] = 0;
      rd_sent[slot] = 0;
      sends_done[slot] = 0;
      fetch_count[slot] = 0;
      for (int unsigned beat = 0; beat < BEATS; beat++) begin
        lbuf_known[slot][beat] = 1'b0;
        mask[slot][beat] = '0;
      end
    end
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    for (int unsigned w = 0; w < WORKERS; w++) begin
      fork
        automatic int unsigned slot = w;
        begin
          for (int unsigned n = 0; n < TXNS_PER_WORKER; n++) begin
            if (n == TXNS_PER_WORKER / 2) in_rate = 60;
            run_txn(slot);
          end
          workers_done++;
        end
      join_none
    end

    wait (workers_done == WORKERS);
    repeat (40) @(negedge clk);
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (expect_out[port].size() != 0) begin
        report($sformatf("port %0d: %0d beats never sent", port, expect_out[port].size()));
      end
    end
    if (in_flight.size() != 0 || event_queue.size() != 0) begin
      report("beats left in the data path");
    end
    for (int unsigned s = 0; s < SCENARIOS; s++) begin
      if (per_scenario[s] == 0) report($sformatf("scenario %0d never ran", s));
    end
    if (stray_refused == 0) report("no beat was refused");
    $display("%0d checks, %0d refused beats, %0d beats sent", checks, stray_refused, sends_checked);
    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

  initial begin
    wait (cycle > TIMEOUT_CYCLES);
    report("time-out");
    $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
