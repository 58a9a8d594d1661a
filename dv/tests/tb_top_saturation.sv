// Every caching and I/O port keeps 32 line requests outstanding over 4,096 lines with a 100-cycle memory.
module tb_top_saturation;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;
  import ihn_tb_acct_pkg::*;

  localparam int unsigned WARMUP_CYCLES = 2000;
  localparam int unsigned MEASURE_CYCLES = 10000;
  localparam int unsigned TOP_CLASS_LIMIT = 32;
  localparam int unsigned ANY_CLASS_LIMIT = 128;
  localparam int unsigned PORT_LOAD = 32;

  // Runs when +test names this module
  bit selected = test_selected("tb_top_saturation");

  longint unsigned load_caching;
  longint unsigned load_io;

  // Wait for a tracker, first send at the port to allocation in the slice
  longint          accept_first_send[NUM_CPORTS][2**TXN_W];
  longint          accept_cycle;
  int unsigned     accept_max[NUM_QOS];
  int unsigned     accept_count[NUM_QOS];
  longint unsigned accept_sum[NUM_QOS];
  int unsigned     accept_unmatched;
  longint          accept_first_cycle[NUM_CPORTS][2**TXN_W];

  // Worst wait per class, the first request to reach it
  int              accept_worst_port[NUM_QOS];
  int              accept_worst_txn[NUM_QOS];
  op_e             accept_worst_op[NUM_QOS];
  addr_t           accept_worst_addr[NUM_QOS];
  longint          accept_worst_sent[NUM_QOS];
  longint          accept_worst_alloc[NUM_QOS];

  // Wait at the slice input, arrival to acceptance with a tracker
  int unsigned     input_wait[NUM_SLICES][NUM_PORTS];
  int unsigned     input_max;
  int unsigned     input_count;
  longint unsigned input_sum;

  initial if (selected) begin
    int unsigned overall;
    int unsigned requests;
    bit with_io;

    // The caching-only run keeps the load of the six caching ports alone (192 in flight)
    with_io = !$test$plusargs("saturation_caching");
    ihn_tb_acct_pkg::enabled = 1'b1;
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
    clear_stats();
    measure = 1'b1;
    u_tb.wait_cycles(MEASURE_CYCLES);
    measure = 1'b0;
    u_tb.quiesce(300, 40000);

    // The bridge retries inside the block, so an I/O line request's wait for a tracker is not
    // seen at the AXI port. Only the caching ports' waits are measured, under the full load.
    // The wait ends when the slice allocates the request's tracker. The port's own figure,
    // first send to last re-send, leaves out the time at the slice input and is shown beside it.
    overall = 0;
    requests = 0;
    for (int q = 0; q < NUM_QOS; q++) begin
      $display("tb_top_saturation: class %0d: %0d requests allocated, wait for a tracker max %0d mean %0d cycles (first send to last re-send at the port: max %0d mean %0d)",
               q, accept_count[q], accept_max[q],
               accept_count[q] ? int'(accept_sum[q] / accept_count[q]) : 0, stat_wait_max[q],
               stat_wait_count[q] ? int'(stat_wait_sum[q] / stat_wait_count[q]) : 0);
      if (accept_max[q] > overall) overall = accept_max[q];
      requests += accept_count[q];
    end
    for (int q = 0; q < NUM_QOS; q++) begin
      if (accept_worst_port[q] < 0) continue;
      $display("tb_top_saturation: class %0d worst: port %0d txn %0d %s line 0x%0h, first send in cycle %0d, tracker in cycle %0d",
               q, accept_worst_port[q], accept_worst_txn[q], accept_worst_op[q].name(),
               accept_worst_addr[q] >> LINE_OFFSET_W, accept_worst_sent[q], accept_worst_alloc[q]);
    end
    $display("tb_top_saturation: wait at the slice input before allocation: %0d requests, max %0d mean %0d.%01d cycles",
             input_count, input_max, input_count ? int'(input_sum / input_count) : 0,
             input_count ? int'(input_sum * 10 / input_count) % 10 : 0);
    report_wait("tb_top_saturation");
    report_life("tb_top_saturation");
    if (accept_unmatched != 0) fail($sformatf("%0d allocations had no send at the port", accept_unmatched));
    $display("tb_top_saturation: mean in flight %0d.%01d at the caching ports, %0d.%01d at the I/O ports",
             load_caching / MEASURE_CYCLES, (load_caching * 10 / MEASURE_CYCLES) % 10,
             load_io / MEASURE_CYCLES, (load_io * 10 / MEASURE_CYCLES) % 10);
    $display("tb_top_saturation: highest class max wait %0d cycles (target %0d), overall max %0d cycles (target %0d), %0d requests in %0d cycles",
             accept_max[NUM_QOS-1], TOP_CLASS_LIMIT, overall, ANY_CLASS_LIMIT, requests, MEASURE_CYCLES);
    if (requests == 0) fail("no request was answered in the measured window");
    if (with_io && load_io == 0) fail("no I/O line request was in flight in the measured window");
    if (accept_max[NUM_QOS-1] > TOP_CLASS_LIMIT) begin
      u_tb.miss_target($sformatf("highest class waited %0d cycles for a tracker", accept_max[NUM_QOS-1]));
    end
    if (overall > ANY_CLASS_LIMIT) begin
      u_tb.miss_target($sformatf("a request waited %0d cycles for a tracker", overall));
    end

    u_tb.exit_all(40000);
    u_tb.quiesce(300, 40000);
    u_tb.check_final_memory();
    u_tb.report_figures("tb_top_saturation");
    u_tb.finish_test("tb_top_saturation");
  end

  // In-flight load, summed over the measured cycles. This process follows the test's own, so
  // that the test's random stream stays that of the earlier caching-only runs.
  initial if (selected) begin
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

  // WAIT TO ALLOCATION
  // A new request is sent without the granted flag, and its re-sends carry it
  initial if (selected) begin
    accept_cycle = 0;
    accept_unmatched = 0;
    input_max = 0;
    input_count = 0;
    input_sum = 0;
    for (int q = 0; q < NUM_QOS; q++) begin
      accept_max[q] = 0;
      accept_count[q] = 0;
      accept_sum[q] = 0;
      accept_worst_port[q] = -1;
    end
    for (int p = 0; p < NUM_CPORTS; p++) begin
      for (int t = 0; t < 2 ** TXN_W; t++) accept_first_send[p][t] = -1;
    end
    for (int slice = 0; slice < NUM_SLICES; slice++) begin
      for (int p = 0; p < NUM_PORTS; p++) input_wait[slice][p] = 0;
    end
  end

  always @(negedge u_tb.clk) if (selected) begin
    accept_cycle++;
  end

  always @(posedge u_tb.clk) if (selected) begin
    for (int p = 0; p < NUM_CPORTS; p++) begin
      if (u_tb.cl_hn_req_valid[p] === 1'b1 && u_tb.cl_hn_req[p].granted === 1'b0) begin
        accept_first_send[p][u_tb.cl_hn_req[p].txn] = accept_cycle;
        accept_first_cycle[p][u_tb.cl_hn_req[p].txn] = longint'(cycle);
      end
    end
  end

`ifndef IHN_TB_REFHOME
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_accept
    always @(posedge u_tb.clk) if (selected) begin
      automatic logic [NUM_PORTS-1:0] valid = u_tb.u_dut.g_slice[slice].u_slice.u_arb.xbar_arb_req_valid;
      automatic logic [NUM_PORTS-1:0] ready = u_tb.u_dut.g_slice[slice].u_slice.u_arb.arb_xbar_req_ready;
      automatic logic alloc = u_tb.u_dut.g_slice[slice].u_slice.u_arb.arb_trk_alloc_valid;
      automatic creq_t req = u_tb.u_dut.g_slice[slice].u_slice.u_arb.arb_trk_alloc_req;
      for (int p = 0; p < NUM_PORTS; p++) begin
        if (valid[p] === 1'b1 && ready[p] === 1'b1) begin
          if (alloc === 1'b1 && p < NUM_CPORTS) begin
            automatic longint first = accept_first_send[p][req.txn];
            if (first < 0) begin
              accept_unmatched++;
            end else if (measure) begin
              automatic int unsigned wait_cycles = int'(accept_cycle - first);
              accept_count[req.qos]++;
              accept_sum[req.qos] += wait_cycles;
              if (wait_cycles > accept_max[req.qos] || accept_worst_port[req.qos] < 0) begin
                accept_max[req.qos] = wait_cycles;
                accept_worst_port[req.qos] = p;
                accept_worst_txn[req.qos] = int'(req.txn);
                accept_worst_op[req.qos] = req.op;
                accept_worst_addr[req.qos] = req.addr;
                accept_worst_sent[req.qos] = accept_first_cycle[p][req.txn];
                accept_worst_alloc[req.qos] = longint'(cycle);
              end
              input_count++;
              input_sum += input_wait[slice][p];
              if (input_wait[slice][p] > input_max) input_max = input_wait[slice][p];
            end
            accept_first_send[p][req.txn] = -1;
          end
          input_wait[slice][p] = 0;
        end else if (valid[p] === 1'b1) begin
          input_wait[slice][p]++;
        end
      end
    end
  end
`endif

endmodule
