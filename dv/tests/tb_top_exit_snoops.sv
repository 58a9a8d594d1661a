// Coherence exit with snoops to the leaving port in flight, in both orders of answer and exit request.
module tb_top_exit_snoops;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam int unsigned PORT_CYCLES = 2;  // as in tb_top_exit
  localparam longint EXIT_LIMIT = 8 * NUM_SETS + 16 + PORT_CYCLES;
  // A comp-ack reaches the tracker a few cycles after the data reaches the requester
  localparam longint COMP_ACK_CYCLES = 8;
  localparam int unsigned HOLD = 24;
  localparam int unsigned LEAVER = 0;
  localparam int unsigned READER = 1;
  localparam int unsigned VICTIM_WAYS = 16;

  tb_top u_tb ();

  int next_line = 0;
  int victim_base;

  task automatic settle();
    u_tb.quiesce(40, 20000);
  endtask

  // Random lines, then a full set of slice 0 and one more line of that set
  task automatic build_pool();
    line_addr_t lines[$];
    bit         seen[line_addr_t];
    while (lines.size() < 64) begin
      line_addr_t line;
      line = line_addr_t'({$urandom(), $urandom()}) & line_addr_t'(34'h0_00FF_FFFF);
      if (!seen.exists(line) && set_of(line) != set_t'(5)) begin
        seen[line] = 1'b1;
        lines.push_back(line);
      end
    end
    victim_base = lines.size();
    for (int i = 0; i <= VICTIM_WAYS; i++) lines.push_back(line_from('0, set_t'(5), tag_t'(i + 1)));
    pool_build(lines);
  endtask

  // The leaving port's acknowledge against the bound and against the answers it still owed
  task automatic check_exit(int port, longint last_answer, longint requester_done, string what);
    longint later;
    if (coh_state[port] != CS_OUT) begin
      fail($sformatf("%s: port %0d did not leave the domain", what, port));
      return;
    end
    if (coh_ack_fall_cycle[port] <= last_answer) begin
      fail($sformatf("%s: the acknowledge fell in cycle %0d, before the snoop answer of cycle %0d",
                     what, coh_ack_fall_cycle[port], last_answer));
    end
    later = coh_req_fall_cycle[port] + 8 * NUM_SETS;
    if (requester_done + COMP_ACK_CYCLES > later) later = requester_done + COMP_ACK_CYCLES;
    if (coh_ack_fall_cycle[port] > later + 16 + PORT_CYCLES) begin
      fail($sformatf("%s: the acknowledge fell %0d cycles after the later of sweep end and tracker finish, the bound is %0d",
                     what, coh_ack_fall_cycle[port] - later, 16 + PORT_CYCLES));
    end
    $display("cycle %0d: %s: exit request %0d, snoop answer %0d, acknowledge fell %0d", cycle, what,
             coh_req_fall_cycle[port], last_answer, coh_ack_fall_cycle[port]);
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
    check_exit(LEAVER, last_snoop_answer_cycle[LEAVER], last_grant_cycle[READER], what);
    snoop_hold[LEAVER] = 0;
  endtask

  initial begin
    int unsigned seen;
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

    // Back-invalidation: the leaver holds a full set dirty, a new line of the set takes one
    // of them as victim, and the leaver starts its exit while that snoop is unanswered
    cfg_want_coh[LEAVER] = 1'b1;
    u_tb.wait_links(5000);
    for (int i = 0; i < VICTIM_WAYS; i++) begin
      directed[LEAVER].push_back('{op: D_READ_UNIQUE, index: victim_base + i});
      directed[LEAVER].push_back('{op: D_STORE, index: victim_base + i});
    end
    settle();
    snoop_hold[LEAVER] = HOLD;
    seen = snoops_seen[LEAVER];
    coh_req_fall_cycle[LEAVER] = -1;
    directed[READER].push_back('{op: D_READ_SHARED, index: victim_base + VICTIM_WAYS});
    wait (snoops_seen[LEAVER] != seen);
    if (last_snoop_index[LEAVER] < victim_base || last_snoop_index[LEAVER] >= victim_base + VICTIM_WAYS) begin
      fail($sformatf("the snoop to port %0d is not a back-invalidation of its set", LEAVER));
    end
    cfg_want_coh[LEAVER] = 1'b0;
    wait_out(LEAVER, 4 * EXIT_LIMIT + 20000);
    settle();
    check_exit(LEAVER, last_snoop_answer_cycle[LEAVER], last_grant_cycle[READER], "back-invalidation");
    snoop_hold[LEAVER] = 0;

    u_tb.check_protocol_errors();
    u_tb.exit_all(8 * EXIT_LIMIT);
    u_tb.quiesce(100, 20000);
    u_tb.check_final_memory();
    u_tb.finish_test("tb_top_exit_snoops");
  end

endmodule
