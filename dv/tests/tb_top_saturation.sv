// Every caching and I/O port keeps 32 line requests outstanding over 4,096 lines with a 100-cycle memory.
module tb_top_saturation;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam int unsigned WARMUP_CYCLES = 2000;
  localparam int unsigned MEASURE_CYCLES = 10000;
  localparam int unsigned TOP_CLASS_LIMIT = 32;
  localparam int unsigned ANY_CLASS_LIMIT = 128;
  localparam int unsigned PORT_LOAD = 32;

  tb_top u_tb ();

  longint unsigned load_caching;
  longint unsigned load_io;

  initial begin
    int unsigned overall;
    int unsigned requests;
    bit with_io;

    // The caching-only run keeps the load of the six caching ports alone (192 in flight)
`ifdef IHN_TB_SATURATION_CACHING
    with_io = 1'b0;
`else
    with_io = 1'b1;
`endif
    pool_random(4096, 0);
    cfg_issue_percent = 100;
    cfg_hot_percent = 10;
    cfg_capacity = 1024;
    cfg_snoop_delay_max = 2;
    cfg_rx_delay_max = 0;
    cfg_credit_delay_max = 1;
    cfg_snp_depth = 8;
    cfg_rsp_depth = 8;
    cfg_dat_depth = 16;
    cfg_mem_backpressure = 1'b0;
    cfg_mem_latency = 100;
    for (int p = 0; p < NUM_CPORTS; p++) cfg_max_outstanding[p] = PORT_LOAD;

    // I/O ports: random one-line reads and writes, full and partial
    cfg_io_line_bursts = 1'b1;
    cfg_io_issue_percent = 100;
    cfg_io_max_reads = PORT_LOAD;
    cfg_io_max_writes = PORT_LOAD;
    cfg_io_max_bursts = PORT_LOAD;
    cfg_io_ids = 8;
    cfg_io_delay_max = 0;
    cfg_io_ready_percent = 100;

    u_tb.set_timeout(INIT_CYCLES + WARMUP_CYCLES + MEASURE_CYCLES + 60000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);

    for (int p = 0; p < NUM_CPORTS; p++) cfg_traffic[p] = 1'b1;
    for (int p = 0; p < NUM_IOPORTS; p++) cfg_io_traffic[p] = with_io;
    u_tb.wait_cycles(WARMUP_CYCLES);
    measure = 1'b1;
    u_tb.wait_cycles(MEASURE_CYCLES);
    measure = 1'b0;
    u_tb.quiesce(300, 40000);

    // The bridge retries inside the block, so an I/O line request's wait for a tracker is not
    // seen at the AXI port. Only the caching ports' waits are measured, under the full load.
    overall = 0;
    requests = 0;
    for (int q = 0; q < NUM_QOS; q++) begin
      $display("tb_top_saturation: class %0d: %0d requests answered, wait for a tracker max %0d mean %0d cycles",
               q, stat_wait_count[q], stat_wait_max[q],
               stat_wait_count[q] ? int'(stat_wait_sum[q] / stat_wait_count[q]) : 0);
      if (stat_wait_max[q] > overall) overall = stat_wait_max[q];
      requests += stat_wait_count[q];
    end
    $display("tb_top_saturation: mean in flight %0d.%01d at the caching ports, %0d.%01d at the I/O ports",
             load_caching / MEASURE_CYCLES, (load_caching * 10 / MEASURE_CYCLES) % 10,
             load_io / MEASURE_CYCLES, (load_io * 10 / MEASURE_CYCLES) % 10);
    $display("tb_top_saturation: highest class max wait %0d cycles (target %0d), overall max %0d cycles (target %0d), %0d requests in %0d cycles",
             stat_wait_max[NUM_QOS-1], TOP_CLASS_LIMIT, overall, ANY_CLASS_LIMIT, requests, MEASURE_CYCLES);
    if (requests == 0) fail("no request was answered in the measured window");
    if (with_io && load_io == 0) fail("no I/O line request was in flight in the measured window");
    if (stat_wait_max[NUM_QOS-1] > TOP_CLASS_LIMIT) begin
      fail($sformatf("highest class waited %0d cycles for a tracker", stat_wait_max[NUM_QOS-1]));
    end
    if (overall > ANY_CLASS_LIMIT) fail($sformatf("a request waited %0d cycles for a tracker", overall));

    u_tb.exit_all(40000);
    u_tb.quiesce(300, 40000);
    u_tb.check_final_memory();
    u_tb.report_figures("tb_top_saturation");
    u_tb.finish_test("tb_top_saturation");
  end

  // In-flight load, summed over the measured cycles. This process follows the test's own, so
  // that the test's random stream stays that of the earlier caching-only runs.
  initial begin
    load_caching = 0;
    load_io = 0;
    forever begin
      u_tb.wait_cycles(1);
      if (measure) begin
        for (int p = 0; p < NUM_CPORTS; p++) load_caching += outstanding[p];
        for (int p = 0; p < NUM_IOPORTS; p++) load_io += io_outstanding[p];
      end
    end
  end

endmodule
