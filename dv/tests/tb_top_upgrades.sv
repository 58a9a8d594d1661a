// Two MESI sharers upgrade the same line at once: one gets a dataless grant, the other the line with data.
module tb_top_upgrades;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam int unsigned ROUNDS = 20;

  // Runs when +test names this module
  bit selected = test_selected("tb_top_upgrades");

  task automatic settle();
    u_tb.quiesce(60, 8000);
  endtask

  initial if (selected) begin
    int mesi[$];
    int a;
    int b;

    for (int p = 0; p < NUM_CPORTS; p++) if (!CPORT_IS_MEI[p]) mesi.push_back(p);
    pool_random(64, 0);
    cfg_eager_first = 1'b0;
    cfg_snoop_delay_max = 5;
    u_tb.set_timeout(INIT_CYCLES + ROUNDS * 2000 + 20000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);
    if (mesi.size() < 2) begin
      fail($sformatf("this build has %0d MESI ports, two racing upgrades need two", mesi.size()));
    end else begin
      a = mesi[0];
      b = mesi[1];
      for (int round = 0; round < ROUNDS; round++) begin
        int index;
        int unsigned dataless_before;
        int unsigned data_before;
        index = round;
        directed[a].push_back('{op: D_READ_SHARED, index: index});
        settle();
        directed[b].push_back('{op: D_READ_SHARED, index: index});
        settle();
        if (line_state[a][index] != LS_S || line_state[b][index] != LS_S) begin
          fail($sformatf("round %0d: sharers in %s and %s", round, line_state[a][index].name(),
                         line_state[b][index].name()));
          continue;
        end
        dataless_before = stat_dataless[a] + stat_dataless[b];
        data_before = stat_upgrade_data[a] + stat_upgrade_data[b];
        directed[a].push_back('{op: D_UPGRADE, index: index});
        directed[b].push_back('{op: D_UPGRADE, index: index});
        settle();
        if (stat_dataless[a] + stat_dataless[b] - dataless_before != 1 ||
            stat_upgrade_data[a] + stat_upgrade_data[b] - data_before != 1) begin
          fail($sformatf("round %0d: %0d dataless grants and %0d upgrades with data, expected one each",
                         round, stat_dataless[a] + stat_dataless[b] - dataless_before,
                         stat_upgrade_data[a] + stat_upgrade_data[b] - data_before));
        end
        // The winner now owns the line and writes it
        for (int p = 0; p < NUM_CPORTS; p++) begin
          if (line_state[p][index] inside {LS_E, LS_M}) directed[p].push_back('{op: D_STORE, index: index});
        end
        settle();
      end
      $display("tb_top_upgrades: %0d racing upgrade pairs between ports %0d and %0d", ROUNDS, a, b);
    end

    u_tb.check_protocol_errors();
    u_tb.exit_all(10000);
    settle();
    u_tb.check_final_memory();
    u_tb.finish_test("tb_top_upgrades");
  end

endmodule
