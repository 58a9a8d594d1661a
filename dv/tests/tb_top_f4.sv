// Model counterexample F4: requests of several ports to one line reach the slice in consecutive cycles.
module tb_top_f4;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam int unsigned ROUNDS = 60;

  // Runs when +test names this module
  bit selected = test_selected("tb_top_f4");

  initial if (selected) begin
    int checked[$];

    pool_random(64, 0);
    cfg_eager_first = 1'b0;
    cfg_rx_delay_max = 0;
    cfg_credit_delay_max = 0;
    cfg_mem_backpressure = 1'b0;
    u_tb.set_timeout(INIT_CYCLES + ROUNDS * 3000 + 20000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);

    // Up to three ports send a request for one line in the same cycle, so the slice takes them
    // back to back: the second is allocated while the first is in s1, the third behind it
    for (int round = 0; round < ROUNDS; round++) begin
      int index;
      int first;
      int count;
      index = round % 16;
      first = $urandom_range(NUM_CPORTS - 1);
      count = (NUM_CPORTS < 3) ? NUM_CPORTS : 2 + (round % 2);
      @(negedge u_tb.clk);
      for (int k = 0; k < count; k++) begin
        int          port;
        line_state_e state;
        port = (first + k) % NUM_CPORTS;
        state = line_state[port][index];
        if (state == LS_I) begin
          case ($urandom_range(2))
            0: directed[port].push_back('{op: D_READ_SHARED, index: index});
            1: directed[port].push_back('{op: D_READ_UNIQUE, index: index});
            default: directed[port].push_back('{op: D_READ_ONCE, index: index});
          endcase
        end else if (state == LS_M) begin
          directed[port].push_back('{op: D_WRITE_BACK, index: index});
        end else begin
          directed[port].push_back('{op: D_EVICT, index: index});
        end
      end
      u_tb.quiesce(20, 3000);
      for (int port = 0; port < NUM_CPORTS; port++) begin
        if (line_state[port][index] == LS_E && $urandom_range(1)) begin
          directed[port].push_back('{op: D_STORE, index: index});
        end
      end
      u_tb.quiesce(20, 3000);
      if (round % 8 == 7) begin
        for (int i = 0; i < 16; i++) checked.push_back(i);
        u_tb.check_filter_lines(checked);
        checked.delete();
      end
    end

    u_tb.check_inclusion_all();
    u_tb.check_protocol_errors();
    u_tb.exit_all(20000);
    u_tb.quiesce(100, 20000);
    u_tb.check_final_memory();
    u_tb.finish_test("tb_top_f4");
  end

endmodule
