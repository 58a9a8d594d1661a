// A READ_ONCE from the owner of a line snoops the owner itself and returns its own copy.
module tb_top_read_once_owner;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam int unsigned ROUNDS = 4;

  // Runs when +test names this module
  bit selected = test_selected("tb_top_read_once_owner");

  task automatic settle();
    u_tb.quiesce(40, 8000);
  endtask

  initial if (selected) begin
    int          index;
    int          checked[$];
    int unsigned seen;

    pool_random(128, 0);
    cfg_eager_first = 1'b0;
    u_tb.set_timeout(INIT_CYCLES + 200000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);

    index = 0;
    for (int round = 0; round < ROUNDS; round++) begin
      for (int port = 0; port < NUM_CPORTS; port++) begin
        bit dirty;
        int reader;
        dirty = (round % 2 == 0);
        reader = (port + 1) % NUM_CPORTS;

        // The owner takes the line unique, dirty on even rounds
        directed[port].push_back('{op: D_READ_UNIQUE, index: index});
        settle();
        if (dirty) begin
          directed[port].push_back('{op: D_STORE, index: index});
          settle();
        end

        // Its own READ_ONCE: the model expects SNP_CLEAN to the owner and its latest value
        seen = snoops_seen[port];
        directed[port].push_back('{op: D_READ_ONCE, index: index});
        settle();
        if (snoops_seen[port] != seen + 1) begin
          fail($sformatf("round %0d: READ_ONCE of port %0d to its own %s line 0x%0h brought %0d snoops to it, expected 1",
                         round, port, dirty ? "dirty" : "clean", pool_line[index],
                         snoops_seen[port] - seen));
        end
        if (line_state[port][index] != LS_E) begin
          fail($sformatf("round %0d: port %0d holds line 0x%0h in %s after its own READ_ONCE, expected E",
                         round, port, pool_line[index], line_state[port][index].name()));
        end

        // The line is still the owner's: it stores again and another port reads it
        directed[port].push_back('{op: D_STORE, index: index});
        settle();
        directed[reader].push_back('{op: D_READ_SHARED, index: index});
        settle();
        checked.push_back(index);
        index++;
      end
    end

    u_tb.check_filter_lines(checked);
    u_tb.check_protocol_errors();
    u_tb.exit_all(20000);
    u_tb.quiesce(100, 20000);
    u_tb.check_final_memory();
    u_tb.finish_test("tb_top_read_once_owner");
  end

endmodule
