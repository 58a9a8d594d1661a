// Reset of the home with I/O and caching traffic in flight, then I/O accesses from the first cycle after it.
module tb_top_io_reset;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  // Runs when +test names this module
  bit selected = test_selected("tb_top_io_reset");

  initial if (selected) begin
    pool_pages(2);
    cfg_issue_percent = 30;
    cfg_io_issue_percent = 30;
    u_tb.set_timeout(3 * INIT_CYCLES + 150000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);

    for (int round = 0; round < 2; round++) begin
      for (int p = 0; p < NUM_CPORTS; p++) cfg_traffic[p] = 1'b1;
      for (int p = 0; p < NUM_IOPORTS; p++) cfg_io_traffic[p] = 1'b1;
      u_tb.wait_cycles(1500 + $urandom_range(500));
      for (int p = 0; p < NUM_CPORTS; p++) cfg_traffic[p] = 1'b0;
      for (int p = 0; p < NUM_IOPORTS; p++) cfg_io_traffic[p] = 1'b0;
      $display("tb_top_io_reset: reset at cycle %0d with %0d I/O bursts open", cycle,
               io_outstanding[0]);
      u_tb.reset_home(3);

      // Valid from the first cycle after reset ends; ready must stay low until init is done
      for (int p = 0; p < NUM_IOPORTS; p++) begin
        io_push(p, 1'b1, 1, {pool_line[3], 6'h10}, 1, 4, IO_INCR, 1'b0, 60);
        io_push(p, 1'b0, 1, {pool_line[4], 6'h00}, 1, 5, IO_INCR);
      end
      u_tb.wait_io_idle(INIT_CYCLES + 5000);
      u_tb.wait_links(INIT_CYCLES + 3000);
    end

    u_tb.quiesce(200, 40000);
    u_tb.check_io_counters();
    u_tb.exit_all(40000);
    u_tb.quiesce(300, 40000);
    u_tb.check_final_memory();
    u_tb.report_figures("tb_top_io_reset");
    u_tb.finish_test("tb_top_io_reset");
  end

endmodule
