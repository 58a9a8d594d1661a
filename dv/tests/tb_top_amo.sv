// Far atomics: every operation at both widths and at the signed limits, against every lookup, with races.
module tb_top_amo;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam int unsigned LIMITS = 8;
  localparam longint unsigned LIMIT [LIMITS] = '{
      64'h0000_0000_8000_0000,
      64'h0000_0000_7FFF_FFFF,
      64'h0000_0000_FFFF_FFFF,
      64'h8000_0000_0000_0000,
      64'h7FFF_FFFF_FFFF_FFFF,
      64'hFFFF_FFFF_FFFF_FFFF,
      64'h0000_0000_0000_0001,
      64'h0000_0000_0000_0000
  };
  // Both halves of a 64-bit word, both beats, first and last word of a beat
  localparam int unsigned OFFSETS_32 [6] = '{0, 4, 28, 32, 36, 60};
  localparam int unsigned OFFSETS_64 [5] = '{0, 8, 24, 32, 56};

  // Runs when +test names this module
  bit selected = test_selected("tb_top_amo");

  int mesi[$];
  int mei[$];  // MEI ports in the domain
  int outside;
  int requesters[$];

  task automatic settle();
    u_tb.quiesce(60, 20000);
  endtask

  task automatic atomic(int port, int index, amo_e amo, int size, int offset,
                        longint unsigned operand);
    amo_args[port].push_back('{amo: amo, size: size, offset: offset, operand: operand});
    directed[port].push_back('{op: D_ATOMIC, index: index});
  endtask

  // Old value SWAPped in, then the operation under test, on one line
  task automatic limits_case(int port, int index, amo_e amo, int size, int offset, int k);
    atomic(port, index, AMO_SWAP, size, offset, LIMIT[k%LIMITS]);
    atomic(port, index, amo, size, offset, LIMIT[(k*3+1)%LIMITS]);
  endtask

  initial if (selected) begin
    int k;
    int next_line;

    for (int p = 0; p < NUM_CPORTS - 1; p++) begin
      if (CPORT_IS_MEI[p]) mei.push_back(p);
      else mesi.push_back(p);
    end
    outside = NUM_CPORTS - 1;
    cfg_want_coh[outside] = 1'b0;
    requesters = '{mesi[0], mei[0], outside};
    pool_random(256, 0);
    cfg_eager_first = 1'b0;
    u_tb.set_timeout(INIT_CYCLES + 400000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);

    // EVERY OPERATION, WIDTH, OFFSET AND LIMIT
    k = 0;
    next_line = 0;
    for (int amo = 0; amo <= int'(AMO_MAXU); amo++) begin
      for (int size = 2; size <= 3; size++) begin
        int count;
        count = (size == 2) ? 6 : 5;
        for (int o = 0; o < count; o++) begin
          int offset;
          offset = (size == 2) ? OFFSETS_32[o] : OFFSETS_64[o];
          limits_case(requesters[k%3], next_line % 128, amo_e'(amo), size, offset, k);
          k++;
          next_line++;
        end
      end
      settle();
    end
    $display("tb_top_amo: %0d operation cases from ports %0d, %0d and %0d (outside the domain)", k,
             requesters[0], requesters[1], requesters[2]);

    // DIRTY IN A MEI CLUSTER, OWNED CLEAN, SHARED
    for (int round = 0; round < 6; round++) begin
      int index;
      int owner;
      int requester;
      index = 128 + round;
      owner = (round % 2 == 0) ? mei[0] : mesi[0];
      requester = (round % 3 == 0) ? outside : (owner == mei[0] ? mesi[0] : mei[0]);
      directed[owner].push_back('{op: D_READ_UNIQUE, index: index});
      settle();
      if (round < 4) directed[owner].push_back('{op: D_STORE, index: index});
      settle();
      atomic(requester, index, amo_e'(round + 1), 3 - round % 2, 8 * round, LIMIT[round]);
      settle();
      if (line_state[owner][index] != LS_I) begin
        fail($sformatf("owner %0d still holds line 0x%0h after an atomic", owner, pool_line[index]));
      end
    end
    for (int round = 0; round < 3; round++) begin
      int index;
      index = 136 + round;
      foreach (mesi[i]) directed[mesi[i]].push_back('{op: D_READ_SHARED, index: index});
      settle();
      atomic(round == 0 ? outside : mei[0], index, AMO_ADD, 2, 4 * round, LIMIT[round]);
      settle();
    end

`ifndef IHN_TB_REFHOME
    // IN A LOST SET, with a dirty owner and with no holder (the behavioural home has no lost sets)
    for (int round = 0; round < 6; round++) begin
      int index;
      int owner;
      int requester;
      int way;
      index = 148 + round;
      owner = (round % 2 == 0) ? mesi[0] : mei[0];
      requester = (round < 2) ? outside : (owner == mei[0] ? mesi[0] : mei[0]);
      directed[owner].push_back('{op: D_READ_UNIQUE, index: index});
      settle();
      if (round < 4) directed[owner].push_back('{op: D_STORE, index: index});
      settle();
      u_tb.lose_line(index, way);
      if (round >= 4) directed[owner].push_back('{op: D_EVICT, index: index});
      settle();
      atomic(requester, index, amo_e'(round + 3), 3 - round % 2, 16, LIMIT[round + 1]);
      settle();
      if (line_state[owner][index] != LS_I) begin
        fail($sformatf("owner %0d still holds line 0x%0h after an atomic in a lost set", owner,
                       pool_line[index]));
      end
    end
`endif

    // RACES WITH READS AND A WRITE-BACK
    for (int round = 0; round < 8; round++) begin
      int index;
      int owner;
      index = 140 + round;
      owner = mesi[0];
      directed[owner].push_back('{op: D_READ_UNIQUE, index: index});
      settle();
      directed[owner].push_back('{op: D_STORE, index: index});
      settle();
      directed[owner].push_back('{op: D_WRITE_BACK, index: index});
      atomic(mei[0], index, amo_e'(round % 9), 2 + round % 2, 0, LIMIT[round]);
      if (mei.size() > 1) directed[mei[1]].push_back('{op: D_READ_ONCE, index: index});
      else directed[outside].push_back('{op: D_READ_ONCE, index: index});
      if (mesi.size() > 1) directed[mesi[1]].push_back('{op: D_READ_SHARED, index: index});
      settle();
    end

    // TWO ATOMICS TO ONE LINE
    for (int round = 0; round < 8; round++) begin
      int index;
      int a;
      int b;
      longint unsigned start;
      index = 160 + round;
      a = requesters[round % 3];
      b = requesters[(round + 1) % 3];
      start = 64'h1000 * (round + 1);
      atomic(a, index, AMO_SWAP, 3, 16, start);
      settle();
      atomic(a, index, AMO_ADD, 3, 16, 64'h1);
      atomic(b, index, AMO_ADD, 3, 16, 64'h100);
      settle();
      if (!((amo_old[a] == start && amo_old[b] == start + 64'h1) ||
            (amo_old[b] == start && amo_old[a] == start + 64'h100))) begin
        fail($sformatf("round %0d: ports %0d and %0d saw 0x%0h and 0x%0h, start 0x%0h", round, a, b,
                       amo_old[a], amo_old[b], start));
      end
    end

    u_tb.check_protocol_errors();
    u_tb.check_filter(32);
    u_tb.exit_all(20000);
    settle();
    u_tb.check_final_memory();
    u_tb.finish_test("tb_top_amo");
  end

endmodule
