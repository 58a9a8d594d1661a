// Random MESI and MEI traffic over 4,096 lines, under both shared-read policies and both eviction settings.
module tb_top_random;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam int unsigned NUM_PHASES = 4;
  localparam int unsigned PHASE_CYCLES = 6000;
  localparam int unsigned FILTER_SAMPLES = 24;

  // Runs when +test names this module
  bit selected = test_selected("tb_top_random");

  initial if (selected) begin
    int unsigned groups;
    int unsigned phase_cycles;

    // Coverage runs of the large build shorten the traffic of each phase
    if (!$value$plusargs("random_phase_cycles=%d", phase_cycles)) phase_cycles = PHASE_CYCLES;

    // Half the seeds crowd the pool into few sets, so that victims are frequent
    groups = ($urandom_range(1) == 0) ? 0 : 64;
    // I/O traffic beside the clusters comes with +random_io, which the harness reads
    pool_random(4096, groups);
    cfg_issue_percent = 40;
    cfg_capacity = 384;
    cfg_snoop_delay_max = 12;
    cfg_rx_delay_max = 6;
    cfg_credit_delay_max = 8;
    cfg_snp_depth = 2;
    cfg_rsp_depth = 2;
    cfg_dat_depth = 4;
    cfg_mem_backpressure = 1'b1;
    cfg_mem_ready_percent = 60;
    // Write unique, atomics and maintenance requests, in the self-test and in the runs
    // with +random_noncaching, which the harness reads
`ifdef IHN_TB_REFHOME
    cfg_noncaching = 1'b1;
`endif
    for (int p = 0; p < NUM_CPORTS; p++) cfg_max_outstanding[p] = 16;
    $display("tb_top_random: %0d lines in %s", pool_line.size(),
             groups == 0 ? "random sets" : $sformatf("%0d sets", groups));
    u_tb.set_timeout(INIT_CYCLES + NUM_PHASES * (phase_cycles + 40000) + 40000);
    u_tb.reset_home(7);
    u_tb.wait_links(INIT_CYCLES + 3000);
    u_tb.check_tables();

    for (int phase = 0; phase < NUM_PHASES; phase++) begin
      // Tables change only outside the domain
      if (phase != 0) begin
        u_tb.exit_all(40000);
        for (int p = 0; p < NUM_CPORTS; p++) begin
          bit nonalloc;
          bit silent;
          nonalloc = (phase % 2 == 1) ? !CPORT_READ_NONALLOC[p] : CPORT_READ_NONALLOC[p];
          silent = (phase == 1) || (phase == 2 && p % 2 == 1);
          u_tb.set_policy(p, nonalloc, silent);
        end
        u_tb.check_tables();
        u_tb.enter_all(5000);
      end
      $display("tb_top_random: phase %0d from cycle %0d", phase, cycle);
      for (int p = 0; p < NUM_CPORTS; p++) cfg_traffic[p] = 1'b1;
      for (int p = 0; p < NUM_IOPORTS; p++) cfg_io_traffic[p] = cfg_io_with_random;
      u_tb.wait_cycles(phase_cycles);
      u_tb.quiesce(300, 40000);
      u_tb.check_filter(FILTER_SAMPLES);
      u_tb.check_inclusion_all();
    end

    u_tb.check_protocol_errors();
    u_tb.check_counters();
    if (cfg_io_with_random) u_tb.check_io_counters();
    u_tb.exit_all(40000);
    u_tb.quiesce(300, 40000);
    u_tb.check_final_memory();
    u_tb.report_figures("tb_top_random");
    u_tb.finish_test("tb_top_random");
  end

endmodule
