// Atomics from a port outside the domain whose data link is slow: COMP never reaches it before the old line.
module tb_top_amo_comp;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  // Runs when +test names this module
  bit selected = test_selected("tb_top_amo_comp");

  task automatic settle();
    u_tb.quiesce(60, 40000);
  endtask

  task automatic atomic(int port, int index, amo_e amo, int size, int offset,
                        longint unsigned operand);
    amo_args[port].push_back('{amo: amo, size: size, offset: offset, operand: operand});
    directed[port].push_back('{op: D_ATOMIC, index: index});
  endtask

  initial if (selected) begin
    int outside;

    outside = NUM_CPORTS - 1;
    cfg_want_coh[outside] = 1'b0;
    // A DAT credit every 300 cycles holds the old line back far longer than the
    // memory write of the result takes
    cfg_dat_credit_gap[outside] = 300;
    pool_random(64, 0);
    cfg_eager_first = 1'b0;
    u_tb.set_timeout(INIT_CYCLES + 120000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);

    // Lines no cluster holds, then a line dirty in a cluster of the domain
    for (int i = 0; i < 4; i++) begin
      atomic(outside, 20 + i, AMO_ADD, 2 + i % 2, 8 * i, 64'h0000_0001_0000_0003);
    end
    settle();
    directed[0].push_back('{op: D_READ_UNIQUE, index: 30});
    settle();
    directed[0].push_back('{op: D_STORE, index: 30});
    settle();
    atomic(outside, 30, AMO_MAXU, 3, 16, 64'h8000_0000_0000_0000);
    settle();

    u_tb.exit_all(10000);
    settle();
    u_tb.check_final_memory();
    u_tb.finish_test("tb_top_amo_comp");
  end

endmodule
