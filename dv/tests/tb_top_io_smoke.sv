// Single I/O reads and writes of every burst kind and size, then random I/O traffic alone.
module tb_top_io_smoke;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam int unsigned RANDOM_CYCLES = 8000;

  // Runs when +test names this module
  bit selected = test_selected("tb_top_io_smoke");

  initial if (selected) begin
    pool_pages(4);
    cfg_issue_percent = 0;
    cfg_io_illegal_percent = 0;
    u_tb.set_timeout(INIT_CYCLES + RANDOM_CYCLES + 120000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);

    // One write and its read back, per port, burst kind and size
    for (int p = 0; p < NUM_IOPORTS; p++) begin
      for (int size = 0; size <= 5; size++) begin
        static logic [1:0] kinds[3] = '{IO_INCR, IO_WRAP, IO_FIXED};
        foreach (kinds[k]) begin
          addr_t address;
          int unsigned len;
          address = {pool_line[$urandom_range(pool_line.size() / 2 - 1) * 2], 6'($urandom())};
          len = kinds[k] == IO_WRAP ? 3 : $urandom_range(3);
          if (kinds[k] == IO_WRAP) address &= ~addr_t'((1 << size) - 1);
          // Keep the burst inside the pool's pages
          address[11:0] = address[11:0] & 12'h7FF;
          io_push(p, 1'b1, 1 + k, address, len, size, kinds[k], 1'b0, size == 5 ? 100 : 80);
          u_tb.wait_io_idle(5000);
          io_push(p, 1'b0, 1 + k, address, len, size, kinds[k]);
          u_tb.wait_io_idle(5000);
        end
      end
    end
    $display("tb_top_io_smoke: directed bursts done at cycle %0d", cycle);

    // Random traffic of every I/O port; the self-test adds illegal and exclusive bursts
`ifdef IHN_TB_IO_SELFTEST
    cfg_io_illegal_percent = 5;
    cfg_io_lock_percent = 5;
`endif
    for (int p = 0; p < NUM_IOPORTS; p++) cfg_io_traffic[p] = 1'b1;
    u_tb.wait_cycles(RANDOM_CYCLES);
    u_tb.quiesce(200, 40000);

`ifndef IHN_TB_IO_SELFTEST
    u_tb.check_io_counters();
`endif
    for (int p = 0; p < NUM_IOPORTS; p++) u_tb.check_io_perr(p, 1'b0, 0, 0, 1'b0);
    u_tb.check_protocol_errors();
    u_tb.exit_all(40000);
    u_tb.quiesce(300, 40000);
    u_tb.check_final_memory();
    u_tb.report_figures("tb_top_io_smoke");
    u_tb.finish_test("tb_top_io_smoke");
  end

endmodule
