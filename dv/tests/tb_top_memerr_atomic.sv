// Atomics whose old line comes from memory with an error: the old line carries err and nothing is written.
module tb_top_memerr_atomic;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  // Runs when +test names this module
  bit selected = test_selected("tb_top_memerr_atomic");

  task automatic settle();
    u_tb.quiesce(60, 8000);
  endtask

  task automatic atomic(int port, int index, amo_e amo, int size, int offset,
                        longint unsigned operand);
    amo_args[port].push_back('{amo: amo, size: size, offset: offset, operand: operand});
    directed[port].push_back('{op: D_ATOMIC, index: index});
  endtask

  initial if (selected) begin
    int outside;
    int requesters[2];
    int index;

    outside = NUM_CPORTS - 1;
    cfg_want_coh[outside] = 1'b0;
    requesters = '{0, outside};
    pool_random(64, 0);
    cfg_eager_first = 1'b0;
    u_tb.set_timeout(INIT_CYCLES + 40000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);

    // A port in the domain and one outside it, each on a line that no cluster holds,
    // so the old line is read from memory and comes back with SLVERR
    for (int i = 0; i < 2; i++) begin
      index = 10 + i;
      mem_error_line[pool_line[index]] = 1'b1;
      ihn_model_error_line(index, 1);
      atomic(requesters[i], index, (i == 0) ? AMO_ADD : AMO_SWAP, 3, 8 + 32 * i,
             64'h0123_4567_89ab_cdef);
      settle();
      if (stat_err_data[requesters[i]] != 1) begin
        fail($sformatf("port %0d got %0d line transfers with err set, expected 1",
                       requesters[i], stat_err_data[requesters[i]]));
      end
      mem_error_line.delete(pool_line[index]);
      ihn_model_error_line(index, 0);
    end

    // The same atomic on a line without an error is written as usual
    atomic(requesters[0], 12, AMO_ADD, 3, 8, 64'h0123_4567_89ab_cdef);
    settle();

    u_tb.exit_all(10000);
    settle();
    u_tb.check_final_memory();
    u_tb.finish_test("tb_top_memerr_atomic");
  end

endmodule
