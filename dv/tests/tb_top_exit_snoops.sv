// Coherence exit with snoops to the leaving port in flight, in both orders of answer and exit request.
module tb_top_exit_snoops;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam int unsigned PORT_CYCLES = 2;  // as in tb_top_exit
  localparam longint EXIT_LIMIT = 8 * NUM_SETS + 16 + PORT_CYCLES;
  localparam longint ACK_LIMIT = 16;
  localparam int unsigned HOLD = 24;
  localparam int unsigned LEAVER = 0;
  localparam int unsigned READER = 1;
  localparam int unsigned VICTIM_WAYS = 16;

  // Runs when +test names this module
  bit selected = test_selected("tb_top_exit_snoops");

  int next_line = 0;
  int victim_base[2];

  task automatic settle();
    u_tb.quiesce(40, 20000);
  endtask

  // Random lines, then two full sets of slice 0 with one more line each
  task automatic build_pool();
    line_addr_t lines[$];
    bit         seen[line_addr_t];
    while (lines.size() < 64) begin
      line_addr_t line;
      line = line_addr_t'({$urandom(), $urandom()}) & line_addr_t'(34'h0_00FF_FFFF);
      if (!seen.exists(line) && set_of(line) != set_t'(5) && set_of(line) != set_t'(6)) begin
        seen[line] = 1'b1;
        lines.push_back(line);
      end
    end
    for (int v = 0; v < 2; v++) begin
      victim_base[v] = lines.size();
      for (int i = 0; i <= VICTIM_WAYS; i++) lines.push_back(line_from('0, set_t'(5 + v), tag_t'(i + 1)));
    end
    pool_build(lines);
  endtask

  // The leaving port's acknowledge against the bound: at most 16 cycles after the later of the
  // sweep's end and the finish of the tracker that snooped the port, and never before the
  // snoop's answer
  task automatic check_exit(int port, longint last_answer, int snoop_htag, longint snoop_cycle,
                            string what);
    longint sweep_end;
    longint tracker_done;
    longint later;
    htag_t  htag;
    if (coh_state[port] != CS_OUT) begin
      fail($sformatf("%s: port %0d did not leave the domain", what, port));
      return;
    end
    if (coh_ack_fall_cycle[port] <= last_answer) begin
      fail($sformatf("%s: the acknowledge fell in cycle %0d, before the snoop answer of cycle %0d",
                     what, coh_ack_fall_cycle[port], last_answer));
    end
    sweep_end = exit_sweep_end(port, coh_req_fall_cycle[port], what);
    if (sweep_end < 0) return;
    if (coh_ack_fall_cycle[port] <= sweep_end) begin
      fail($sformatf("%s: the acknowledge fell in cycle %0d, before the sweep ended in cycle %0d",
                     what, coh_ack_fall_cycle[port], sweep_end));
    end
    htag = htag_t'(snoop_htag);
    tracker_done = tracker_free_cycle[int'(htag.slice)][int'(htag.trk)];
    if (snoop_htag < 0 || tracker_done <= snoop_cycle) begin
      fail($sformatf("%s: tracker 0x%02h that snooped port %0d in cycle %0d was not seen finishing",
                     what, snoop_htag, port, snoop_cycle));
      return;
    end
    later = (sweep_end > tracker_done) ? sweep_end : tracker_done;
    if (coh_ack_fall_cycle[port] - later > ACK_LIMIT) begin
      fail($sformatf("%s: the acknowledge fell %0d cycles after the later of sweep end (%0d) and tracker finish (%0d), the bound is %0d",
                     what, coh_ack_fall_cycle[port] - later, sweep_end, tracker_done, ACK_LIMIT));
    end
    $display("cycle %0d: %s: exit request %0d, snoop answer %0d, sweep end %0d, tracker finish %0d, acknowledge fell %0d: %0d cycles after the later of sweep end and tracker finish (bound %0d), %0d after the answer",
             cycle, what, coh_req_fall_cycle[port], last_answer, sweep_end, tracker_done,
             coh_ack_fall_cycle[port], coh_ack_fall_cycle[port] - later, ACK_LIMIT,
             coh_ack_fall_cycle[port] - last_answer);
  endtask

  task automatic wait_out(int port, longint timeout);
    longint limit;
    limit = longint'(cycle) + timeout;
    while (coh_state[port] != CS_OUT && longint'(cycle) < limit) @(posedge u_tb.clk);
  endtask

  // The leaver holds a line clean, the reader takes it unique, and the leaver asks to exit
  // offset cycles after the snoop's answer is due (negative: before)
  task automatic snoop_round(int offset, int unsigned hold);
    int          index;
    int unsigned seen;
    longint      arrival;
    string       what;
    index = next_line++;
    what = $sformatf("offset %0d hold %0d", offset, hold);
    cfg_want_coh[LEAVER] = 1'b1;
    u_tb.wait_links(5000);
    directed[LEAVER].push_back('{op: D_READ_SHARED, index: index});
    settle();
    snoop_hold[LEAVER] = hold;
    seen = snoops_seen[LEAVER];
    coh_req_fall_cycle[LEAVER] = -1;
    coh_ack_fall_cycle[LEAVER] = -1;
    directed[READER].push_back('{op: D_READ_UNIQUE, index: index});
    wait (snoops_seen[LEAVER] != seen);
    arrival = longint'(cycle);
    while (longint'(cycle) < arrival + longint'(hold) + offset) @(posedge u_tb.clk);
    cfg_want_coh[LEAVER] = 1'b0;
    wait_out(LEAVER, 4 * EXIT_LIMIT + hold);
    settle();
    if (offset <= -3 && coh_req_fall_cycle[LEAVER] >= last_snoop_answer_cycle[LEAVER]) begin
      fail($sformatf("%s: the exit request of cycle %0d did not come before the snoop answer of cycle %0d",
                     what, coh_req_fall_cycle[LEAVER], last_snoop_answer_cycle[LEAVER]));
    end
    check_exit(LEAVER, last_snoop_answer_cycle[LEAVER], last_snoop_htag[LEAVER],
               last_snoop_cycle[LEAVER], what);
    snoop_hold[LEAVER] = 0;
  endtask

  // Back-invalidation: the leaver holds a full set, a new line of the set takes one of them as
  // victim, and the leaver is told to leave as the snoop arrives. A clean set is dropped
  // silently, so the exit starts with the snoop unanswered. A dirty set must be written back
  // first, and the victim's write-back waits behind the snoop, so there the exit follows it.
  task automatic backinv_round(bit dirty);
    int unsigned seen;
    int          base;
    string       what;
    base = victim_base[dirty];
    what = dirty ? "back-invalidation, dirty set" : "back-invalidation, clean set";
    cfg_want_coh[LEAVER] = 1'b1;
    u_tb.wait_links(5000);
    for (int i = 0; i < VICTIM_WAYS; i++) begin
      directed[LEAVER].push_back('{op: D_READ_UNIQUE, index: base + i});
      if (dirty) directed[LEAVER].push_back('{op: D_STORE, index: base + i});
    end
    settle();
    snoop_hold[LEAVER] = HOLD;
    seen = snoops_seen[LEAVER];
    coh_req_fall_cycle[LEAVER] = -1;
    coh_ack_fall_cycle[LEAVER] = -1;
    directed[READER].push_back('{op: D_READ_SHARED, index: base + VICTIM_WAYS});
    wait (snoops_seen[LEAVER] != seen);
    if (last_snoop_index[LEAVER] < base || last_snoop_index[LEAVER] >= base + VICTIM_WAYS) begin
      fail($sformatf("%s: the snoop to port %0d is not a back-invalidation of its set", what, LEAVER));
    end
    cfg_want_coh[LEAVER] = 1'b0;
    wait_out(LEAVER, 4 * EXIT_LIMIT + 20000);
    settle();
    if (!dirty && coh_req_fall_cycle[LEAVER] >= last_snoop_answer_cycle[LEAVER]) begin
      fail($sformatf("%s: the exit request of cycle %0d did not come before the snoop answer of cycle %0d",
                     what, coh_req_fall_cycle[LEAVER], last_snoop_answer_cycle[LEAVER]));
    end
    check_exit(LEAVER, last_snoop_answer_cycle[LEAVER], last_snoop_htag[LEAVER],
               last_snoop_cycle[LEAVER], what);
    snoop_hold[LEAVER] = 0;
  endtask

  initial if (selected) begin
    int          offsets[$] = '{-8, -3, -1, 0, 1, 2, 4, 8};

    build_pool();
    cfg_eager_first = 1'b0;
    cfg_silent_percent = 100;
    cfg_snoop_delay_max = 0;
    cfg_rx_delay_max = 0;
    for (int p = 0; p < NUM_CPORTS; p++) cfg_want_coh[p] = 1'b0;
    u_tb.set_timeout(INIT_CYCLES + 20 * EXIT_LIMIT + 200000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);
    // Clean lines leave the leaver silently, so it can ask to exit with a snoop unanswered
    u_tb.set_policy(LEAVER, CPORT_READ_NONALLOC[LEAVER], 1'b1);
    u_tb.enter_all(5000);

    foreach (offsets[i]) snoop_round(offsets[i], HOLD);
    // An exit requested just after the snoop arrives, with the answer held past the end of the
    // sweep: the acknowledge waits for it
    snoop_round(8 - (8 * NUM_SETS + 300), 8 * NUM_SETS + 300);

    backinv_round(1'b0);
    backinv_round(1'b1);

    u_tb.check_protocol_errors();
    u_tb.exit_all(8 * EXIT_LIMIT);
    u_tb.quiesce(100, 20000);
    u_tb.check_final_memory();
    u_tb.finish_test("tb_top_exit_snoops");
  end

endmodule
