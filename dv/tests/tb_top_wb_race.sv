// A write-back crossing a snoop to the same line, from MESI and MEI owners, held and unheld.
module tb_top_wb_race;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam int unsigned ROUNDS = 24;
  localparam int unsigned LATE_ROUNDS = 12;
  localparam int unsigned LATE_GAPS = 6;  // cycles from the read to the write-back, 0 to 5

  // Runs when +test names this module
  bit selected = test_selected("tb_top_wb_race");

  task automatic settle();
    u_tb.quiesce(60, 8000);
  endtask

  initial if (selected) begin
    int unsigned cancels_before;
    int unsigned grants_before;
    int unsigned crossed;

    pool_random(64, 0);
    cfg_mem_backpressure = 1'b1;
    cfg_eager_first = 1'b0;
    cfg_snoop_delay_max = 3;
    u_tb.set_timeout(INIT_CYCLES + (ROUNDS + LATE_ROUNDS) * 3000 + 20000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);

    crossed = 0;
    for (int round = 0; round < ROUNDS; round++) begin
      int owner;
      int reader;
      int index;
      bit held;
      owner = round % NUM_CPORTS;
      reader = (owner + 1 + (round / NUM_CPORTS) % (NUM_CPORTS - 1)) % NUM_CPORTS;
      index = round % pool_line.size();
      held = (round % 3) != 2;

      // The owner makes the line dirty
      directed[owner].push_back('{op: D_READ_UNIQUE, index: index});
      settle();
      directed[owner].push_back('{op: D_STORE, index: index});
      settle();

      // Its write-back waits unsent in the cluster while another port's read snoops it
      cancels_before = stat_cancels;
      grants_before = stat_grants[reader];
      hold_requests[owner] = held;
      directed[owner].push_back('{op: D_WRITE_BACK, index: index});
      u_tb.wait_cycles(2);
      directed[reader].push_back('{op: (round % 2) ? D_READ_SHARED : D_READ_UNIQUE, index: index});
      if (held) begin
        longint limit;
        limit = longint'(cycle) + 4000;
        while (stat_grants[reader] == grants_before && longint'(cycle) < limit) @(posedge u_tb.clk);
        if (stat_grants[reader] == grants_before) fail($sformatf("round %0d: the read waits on the held write-back", round));
        if (stat_cancels == cancels_before) begin
          fail($sformatf("round %0d: the snoop did not meet the pending write-back", round));
        end
        hold_requests[owner] = 1'b0;
      end
      settle();
      if (stat_cancels != cancels_before) crossed++;
    end
    $display("tb_top_wb_race: %0d rounds, %0d write-backs cancelled by a crossing snoop", ROUNDS, crossed);

    // The read goes first and the write-back follows it, so that the write-back
    // reaches the slice while the read's lookup is on its way to the snoop
    crossed = 0;
    for (int round = 0; round < LATE_ROUNDS; round++) begin
      int owner;
      int reader;
      int index;
      owner = round % NUM_CPORTS;
      reader = (owner + 1) % NUM_CPORTS;
      index = (round + 1) % pool_line.size();

      directed[owner].push_back('{op: D_READ_UNIQUE, index: index});
      settle();
      directed[owner].push_back('{op: D_STORE, index: index});
      settle();

      cancels_before = stat_cancels;
      directed[reader].push_back('{op: (round % 2) ? D_READ_SHARED : D_READ_UNIQUE, index: index});
      u_tb.wait_cycles(round % LATE_GAPS);
      directed[owner].push_back('{op: D_WRITE_BACK, index: index});
      settle();
      if (stat_cancels != cancels_before) crossed++;
    end
    $display("tb_top_wb_race: %0d rounds with the write-back after the read, %0d cancelled",
             LATE_ROUNDS, crossed);

    u_tb.check_protocol_errors();
    u_tb.exit_all(10000);
    settle();
    u_tb.check_final_memory();
    u_tb.finish_test("tb_top_wb_race");
  end

endmodule
