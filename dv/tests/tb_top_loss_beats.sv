// A caching port loses its link with snoop answers, write-back, write and atomic data on their way.
module tb_top_loss_beats;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam int unsigned REG_PERR_INFO = 16'h40;
  localparam int unsigned REG_PERR_MSG = 16'h44;
  localparam int unsigned REG_PERR_COUNT = 16'h48;
  localparam int unsigned PERR_TAG = 3;
  localparam int unsigned PERR_LINK = 9;
  localparam int unsigned CHANNEL_DAT = 2;
  localparam int unsigned CHANNEL_LINK = 3;
  localparam int unsigned DROPPER = 1;
  localparam int unsigned READER = 0;
  localparam int unsigned THIRD = 2;
  localparam int unsigned FIRST_GAP = 1;
  localparam int unsigned LAST_GAP = 5;
  localparam longint WAIT_LIMIT = 6000;
  localparam longint RELINK_LIMIT = 10 * NUM_SETS + 6000;

  // Runs when +test names this module; +last_gap=N ends the gaps at N
  bit selected = test_selected("tb_top_loss_beats");
  int unsigned last_gap = LAST_GAP;
  initial void'($value$plusargs("last_gap=%d", last_gap));

  // THE DROP
  // The watched port's first message of the watched kind leaves in cycle first. The drop is
  // asked for at the falling edge of cycle first + gap - 1, so the acknowledge is low from
  // cycle first + gap, and a gap of 1 lets only that first message leave. A stray beat of
  // another port that names the same home tag may be queued at the same edge.
  typedef enum {
    W_SNOOP_DATA,
    W_WRITE_DATA,
    W_SNOOP_RESP
  } watch_e;

  bit     armed = 1'b0;
  int     watch_port = DROPPER;
  watch_e watch_kind = W_SNOOP_DATA;
  int     gap = 1;
  int     stray_port = -1;
  longint first = -1;
  int     htag = -1;
  int     sent = 0;

  function automatic bit watched_message(int port);
    case (watch_kind)
      W_SNOOP_DATA: return u_tb.cl_hn_dat_valid[port] === 1'b1 && u_tb.cl_hn_dat[port].kind == DATI_SNOOP;
      W_WRITE_DATA: return u_tb.cl_hn_dat_valid[port] === 1'b1 && u_tb.cl_hn_dat[port].kind == DATI_WRITE;
      default: return u_tb.cl_hn_rsp_valid[port] === 1'b1 && u_tb.cl_hn_rsp[port].kind == RSPI_SNP_RESP;
    endcase
  endfunction

  always @(negedge u_tb.clk) if (selected && armed) begin
    if (watched_message(watch_port)) begin
      if (first < 0) begin
        first = longint'(cycle);
        htag = watch_kind == W_SNOOP_RESP ? int'(u_tb.cl_hn_rsp[watch_port].htag)
                                          : int'(u_tb.cl_hn_dat[watch_port].htag);
      end
      sent++;
    end
    if (first >= 0 && longint'(cycle) == first + gap - 1) begin
      cfg_drop_link[watch_port] = 1'b1;
      if (stray_port >= 0) stray_queue[stray_port].push_back('{index: 0, htag: htag, write: 1'b0});
      armed = 1'b0;
    end
  end

  task automatic arm(int port, watch_e kind, int unsigned drop_gap, int stray = -1);
    watch_port = port;
    watch_kind = kind;
    gap = drop_gap;
    stray_port = stray;
    first = -1;
    htag = -1;
    sent = 0;
    armed = 1'b1;
  endtask

  // PROTOCOL ERROR RECORDS
  task automatic read_perr(int port, output logic [31:0] info, output logic [31:0] message,
                           output logic [31:0] count);
    bit slverr;
    u_tb.apb_read(16'(16'h1000 + 16'h100 * port + REG_PERR_INFO), info, slverr);
    u_tb.apb_read(16'(16'h1000 + 16'h100 * port + REG_PERR_MSG), message, slverr);
    u_tb.apb_read(16'(16'h1000 + 16'h100 * port + REG_PERR_COUNT), count, slverr);
  endtask

  task automatic clear_perr(int port);
    bit slverr;
    u_tb.apb_write(16'(16'h1000 + 16'h100 * port + REG_PERR_INFO), 32'h1, slverr);
  endtask

  task automatic expect_link_error(int port, string what);
    logic [31:0] info;
    logic [31:0] message;
    logic [31:0] count;
    read_perr(port, info, message, count);
    if (info !== {24'b0, 4'(PERR_LINK), 4'b0001} || message !== {17'b0, 3'(CHANNEL_LINK), 12'b0} ||
        count !== 32'd1) begin
      fail($sformatf("%s: port %0d PERR_INFO 0x%08h PERR_MSG 0x%08h PERR_COUNT %0d, expected one LINK error (0x%08h, 0x%08h, 1)",
                     what, port, info, message, count, {24'b0, 4'(PERR_LINK), 4'b0001},
                     {17'b0, 3'(CHANNEL_LINK), 12'b0}));
    end
    clear_perr(port);
  endtask

  task automatic expect_tag_error(int port, int tag, int kind, string what);
    logic [31:0] info;
    logic [31:0] message;
    logic [31:0] count;
    read_perr(port, info, message, count);
    if (info !== {24'b0, 4'(PERR_TAG), 4'b0001} ||
        message !== {17'b0, 3'(CHANNEL_DAT), 4'(kind), 8'(tag)} || count !== 32'd1) begin
      fail($sformatf("%s: port %0d PERR_INFO 0x%08h PERR_MSG 0x%08h PERR_COUNT %0d, expected one TAG error on DAT (0x%08h, 0x%08h, 1)",
                     what, port, info, message, count, {24'b0, 4'(PERR_TAG), 4'b0001},
                     {17'b0, 3'(CHANNEL_DAT), 4'(kind), 8'(tag)}));
    end
    clear_perr(port);
  endtask

  task automatic expect_no_error(int port, string what);
    logic [31:0] info;
    logic [31:0] message;
    logic [31:0] count;
    read_perr(port, info, message, count);
    if (info[0] !== 1'b0) begin
      fail($sformatf("%s: port %0d PERR_INFO 0x%08h PERR_MSG 0x%08h PERR_COUNT %0d, expected no protocol error",
                     what, port, info, message, count));
      clear_perr(port);
    end
  endtask

  // STEPS
  task automatic settle();
    u_tb.quiesce(30, WAIT_LIMIT);
  endtask

  task automatic run(int port, directed_e op, int index);
    directed[port].push_back('{op: op, index: index});
    u_tb.wait_port_idle(port, 20, WAIT_LIMIT);
  endtask

  // The drop happens, the port relinks and enters the domain again, and the lines it lost
  // start their next epoch
  task automatic after_drop(int port, string what, output bit ok);
    longint limit;
    limit = longint'(cycle) + WAIT_LIMIT;
    while (armed && longint'(cycle) < limit) @(posedge u_tb.clk);
    ok = !armed;
    if (armed) begin
      armed = 1'b0;
      fail($sformatf("setup: %s: port %0d sent no message of the watched kind", what, watch_port));
      return;
    end
    @(posedge u_tb.clk);
    @(posedge u_tb.clk);
    $display("cycle %0d: %s: first message in cycle %0d (home tag 0x%02h), %0d sent, acknowledge low from cycle %0d",
             cycle, what, first, htag, sent, link_drop_cycle[port]);
    u_tb.wait_links(RELINK_LIMIT);
    settle();
    expect_link_error(port, what);
    foreach (dropped_lines[i]) restart_dropped_line(dropped_lines[i]);
    dropped_lines.delete();
  endtask

  function automatic int unsigned memory_value(int index, string what);
    bit ok;
    int unsigned id;
    id = mem_line_value(pool_line[index], ok);
    if (!ok) fail($sformatf("%s: memory holds a mixed or corrupt value of line 0x%0h", what, pool_line[index]));
    return id;
  endfunction

  // Memory holds the old value, or with every beat sent also the new one
  task automatic expect_whole(int index, int unsigned old_id, int unsigned new_id, bit complete,
                              string what);
    int unsigned id;
    id = memory_value(index, what);
    if (!(id == old_id || (complete && id == new_id))) begin
      fail($sformatf("%s: memory holds %0d for line 0x%0h, expected %0d%s", what, id,
                     pool_line[index], old_id, complete ? $sformatf(" or %0d", new_id)
                                                        : " (not every beat left the port)"));
    end
  endtask

  // The reader sees memory
  task automatic read_back(int index, string what);
    int unsigned id;
    id = memory_value(index, what);
    run(READER, D_READ_SHARED, index);
    if (line_state[READER][index] == LS_I || line_id[READER][index] != id) begin
      fail($sformatf("%s: port %0d read value %0d of line 0x%0h in %s, memory holds %0d", what,
                     READER, line_id[READER][index], pool_line[index],
                     line_state[READER][index].name(), id));
    end
    run(READER, D_EVICT, index);
  endtask

  int next_line = 0;

  function automatic int fresh_line();
    fresh_line = next_line;
    next_line++;
  endfunction

  // The dropper's link falls around the data beats of one request
  task automatic drop_beats(int index, int requester, directed_e op, watch_e kind,
                            int unsigned drop_gap, int stray, string what, output bit ok);
    arm(DROPPER, kind, drop_gap, stray);
    directed[requester].push_back('{op: op, index: index});
    after_drop(DROPPER, what, ok);
    if (!ok) return;
    if (sent != (drop_gap == 1 ? 1 : 2)) fail($sformatf("setup: %s: %0d beats left the port", what, sent));
    if (stray >= 0) begin
      expect_tag_error(stray, htag, DATI_SNOOP, {what, ", stray beat of a live port"});
    end
  endtask

  // SNOOP AND WRITE-BACK DATA
  // The dropper owns the line dirty and answers the reader's snoop with data or writes the
  // line back. With one snoop beat sent the data is given up and the reader reads memory.
  // With both sent the home may have taken them or dropped them, and the reader and memory
  // agree either way.
  task automatic dirty_round(watch_e kind, int unsigned drop_gap, int stray);
    int          index;
    int unsigned old_id;
    int unsigned new_id;
    int unsigned id;
    bit          ok;
    string       what;
    index = fresh_line();
    what = $sformatf("%s data, gap %0d, line 0x%0h", kind == W_SNOOP_DATA ? "snoop" : "write-back",
                     drop_gap, pool_line[index]);
    run(DROPPER, D_READ_UNIQUE, index);
    old_id = line_id[DROPPER][index];
    run(DROPPER, D_STORE, index);
    new_id = line_id[DROPPER][index];
    if (kind == W_SNOOP_DATA) begin
      drop_beats(index, READER, D_READ_SHARED, kind, drop_gap, stray, what, ok);
    end else begin
      drop_beats(index, DROPPER, D_WRITE_BACK, kind, drop_gap, stray, what, ok);
    end
    if (!ok) return;
    if (kind == W_WRITE_DATA) begin
      expect_whole(index, old_id, new_id, sent == 2, what);
      read_back(index, what);
    end else begin
      id = memory_value(index, what);
      if (line_state[READER][index] == LS_I) begin
        fail($sformatf("%s: the reader holds no copy", what));
      end else if (line_id[READER][index] != id ||
                   !(id == old_id || (drop_gap > 1 && id == new_id))) begin
        fail($sformatf("%s: the reader got %0d and memory holds %0d, expected both %0d%s", what,
                       line_id[READER][index], id, old_id,
                       drop_gap > 1 ? $sformatf(" or both %0d", new_id) : " (one beat left the port)"));
      end
      run(READER, D_EVICT, index);
    end
  endtask

  // WRITE UNIQUE AND ATOMIC DATA
  // The line has no holder. The write's own bytes reach memory whole or not at all.
  task automatic write_round(directed_e op, int unsigned drop_gap);
    int          index;
    int unsigned old_id;
    int unsigned new_id;
    int unsigned id;
    bit          ok;
    string       what;
    index = fresh_line();
    what = $sformatf("%s data, gap %0d, line 0x%0h", op == D_ATOMIC ? "atomic" : "write unique",
                     drop_gap, pool_line[index]);
    old_id = memory_value(index, what);
    if (op == D_ATOMIC) begin
      // Operand in beat 0, the beat that leaves first
      amo_args[DROPPER].push_back('{amo: AMO_ADD, size: 3, offset: 8, operand: 64'h0000_0100_0000_0001});
    end
    new_id = next_id;
    drop_beats(index, DROPPER, op, W_WRITE_DATA, drop_gap, -1, what, ok);
    if (!ok) return;
    id = memory_value(index, what);
    if (op == D_ATOMIC) begin
      if (drop_gap == 1 && id != old_id) begin
        fail($sformatf("%s: memory holds %0d for line 0x%0h, expected %0d (not every beat left the port)",
                       what, id, pool_line[index], old_id));
      end
    end else begin
      expect_whole(index, old_id, new_id, sent == 2, what);
    end
    read_back(index, what);
  endtask

  // SNOOP ANSWER WITHOUT DATA
  // Port 0, a sharer, answers the third port's read unique, and its link falls as the
  // answer is on its way
  task automatic answer_round(int unsigned drop_gap);
    int    index;
    bit    ok;
    string what;
    index = fresh_line();
    what = $sformatf("snoop answer, gap %0d, line 0x%0h", drop_gap, pool_line[index]);
    run(THIRD, D_READ_SHARED, index);
    run(READER, D_READ_SHARED, index);
    if (line_state[READER][index] != LS_S) begin
      fail($sformatf("setup: %s: port %0d holds the line in %s", what, READER,
                     line_state[READER][index].name()));
      return;
    end
    arm(READER, W_SNOOP_RESP, drop_gap);
    directed[THIRD].push_back('{op: D_READ_UNIQUE, index: index});
    after_drop(READER, what, ok);
    if (!ok) return;
    u_tb.wait_port_idle(THIRD, 20, WAIT_LIMIT);
    if (line_state[THIRD][index] != LS_E) begin
      fail($sformatf("%s: port %0d holds the line in %s after its read unique", what, THIRD,
                     line_state[THIRD][index].name()));
    end
    run(THIRD, D_EVICT, index);
  endtask

  initial if (selected) begin
    pool_random(64, 0);
    cfg_eager_first = 1'b0;
    cfg_rx_delay_max = 0;
    cfg_snoop_delay_max = 2;
    u_tb.set_timeout(INIT_CYCLES + 40 * (RELINK_LIMIT + 4 * WAIT_LIMIT));
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);
    settle();

    for (int unsigned g = FIRST_GAP; g <= last_gap; g++) begin
      // The second round's stray beat of a live port names the snooping tracker
      dirty_round(W_SNOOP_DATA, g, g == 2 ? THIRD : -1);
      dirty_round(W_WRITE_DATA, g, g == 2 ? THIRD : -1);
      write_round(D_WRITE_FULL, g);
      write_round(D_ATOMIC, g);
    end
    for (int unsigned g = 1; g <= 3 && g <= last_gap; g++) answer_round(g);

    // A stray beat of the port after it has relinked is still its own TAG error
    settle();
    stray_queue[DROPPER].push_back('{index: 0, htag: 8'h05, write: 1'b1});
    u_tb.wait_cycles(50);
    expect_tag_error(DROPPER, 8'h05, DATI_WRITE, "stray beat of the relinked port");
    for (int p = 0; p < NUM_CPORTS; p++) if (p != DROPPER) expect_no_error(p, "end of the rounds");

    settle();
    u_tb.check_filter(16);
    u_tb.check_protocol_errors();
    u_tb.exit_all(40000);
    u_tb.quiesce(100, 20000);
    u_tb.check_final_memory();
    u_tb.report_figures("tb_top_loss_beats");
    u_tb.finish_test("tb_top_loss_beats");
  end

endmodule
