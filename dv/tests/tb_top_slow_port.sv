// A port that returns data credits slowly, with many reads outstanding, must not slow the read data of the other ports.
module tb_top_slow_port;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam int unsigned SLOW_PORT = NUM_CPORTS - 1;
  localparam int unsigned CREDIT_GAP = 4;  // one data credit every 4 cycles
  // About half the trackers in use, so that neither trackers nor AXI bandwidth limit the fast ports
  localparam int unsigned FAST_OUTSTANDING = NUM_SLICES * NUM_TRK / (2 * NUM_CPORTS);
  localparam int unsigned SLOW_OUTSTANDING = 2 * FAST_OUTSTANDING;
  localparam int unsigned WARMUP_CYCLES = 2000;
  localparam int unsigned MEASURE_CYCLES = 6000;
  // A busy port never blocks read data for another, so each fast port keeps its rate
  // within the run-to-run spread of the streams, taken as 10%
  localparam real KEEP_FRACTION = 0.90;

  // Runs when +test names this module
  bit selected = test_selected("tb_top_slow_port");

  longint unsigned slow_outstanding_sum = 0;
  int unsigned     slow_outstanding_min = '1;

  always @(posedge u_tb.clk) if (selected) begin
    if (measure && cfg_stream[SLOW_PORT]) begin
      slow_outstanding_sum += outstanding[SLOW_PORT];
      if (outstanding[SLOW_PORT] < slow_outstanding_min) slow_outstanding_min = outstanding[SLOW_PORT];
    end
  end

  task automatic measure_rates(output real rate[NUM_CPORTS]);
    int unsigned start[NUM_CPORTS];
    u_tb.wait_cycles(WARMUP_CYCLES);
    for (int p = 0; p < NUM_CPORTS; p++) start[p] = stat_dat_beats[p];
    measure = 1'b1;
    u_tb.wait_cycles(MEASURE_CYCLES);
    measure = 1'b0;
    for (int p = 0; p < NUM_CPORTS; p++) begin
      rate[p] = real'(stat_dat_beats[p] - start[p]) / real'(MEASURE_CYCLES);
    end
  endtask

  initial if (selected) begin
    real alone[NUM_CPORTS];
    real beside[NUM_CPORTS];
    real sum_alone;
    real sum_beside;
    int  lines_per_port;

    pool_random(4096, 0);
    lines_per_port = 4096 / NUM_CPORTS;
    cfg_snoop_delay_max = 0;
    cfg_rx_delay_max = 0;
    cfg_credit_delay_max = 0;
    cfg_dat_depth = 8;
    cfg_mem_backpressure = 1'b0;
    cfg_eager_first = 1'b0;
    for (int p = 0; p < NUM_CPORTS; p++) begin
      cfg_max_outstanding[p] = (p == SLOW_PORT) ? SLOW_OUTSTANDING : FAST_OUTSTANDING;
      cfg_stream_base[p] = p * lines_per_port;
      cfg_stream_size[p] = lines_per_port;
    end
    cfg_dat_credit_gap[SLOW_PORT] = CREDIT_GAP;
    u_tb.set_timeout(INIT_CYCLES + 4 * (WARMUP_CYCLES + MEASURE_CYCLES) + 30000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);

    // The fast ports alone
    for (int p = 0; p < NUM_CPORTS; p++) cfg_stream[p] = (p != SLOW_PORT);
    measure_rates(alone);

    // The same streams beside the slow port
    cfg_stream[SLOW_PORT] = 1'b1;
    measure_rates(beside);

    sum_alone = 0.0;
    sum_beside = 0.0;
    for (int p = 0; p < NUM_CPORTS; p++) begin
      if (p == SLOW_PORT) continue;
      sum_alone += alone[p];
      sum_beside += beside[p];
      $display("tb_top_slow_port: port %0d: %0.3f data beats per cycle alone, %0.3f beside the slow port (%0.1f%%)",
               p, alone[p], beside[p], 100.0 * beside[p] / alone[p]);
      if (beside[p] < KEEP_FRACTION * alone[p]) begin
        fail($sformatf("port %0d falls from %0.3f to %0.3f data beats per cycle beside the slow port (keep at least %0.0f%%)",
                       p, alone[p], beside[p], 100.0 * KEEP_FRACTION));
      end
    end
    $display("tb_top_slow_port: slow port %0d: %0.3f data beats per cycle with one credit every %0d cycles, %0.1f reads outstanding on average (minimum %0d of %0d)",
             SLOW_PORT, beside[SLOW_PORT], CREDIT_GAP,
             real'(slow_outstanding_sum) / real'(MEASURE_CYCLES), slow_outstanding_min,
             SLOW_OUTSTANDING);
    $display("tb_top_slow_port: fast ports %0.3f data beats per cycle alone, %0.3f beside the slow port; %0d reads outstanding per fast port, memory latency %0d",
             sum_alone, sum_beside, FAST_OUTSTANDING, cfg_mem_latency);

    // The slow port must really be limited by its credits and backlogged
    if (beside[SLOW_PORT] > 1.0 / real'(CREDIT_GAP) + 0.01) begin
      fail($sformatf("slow port received %0.3f data beats per cycle, more than its credits allow",
                     beside[SLOW_PORT]));
    end
    if (beside[SLOW_PORT] < 0.8 / real'(CREDIT_GAP) || slow_outstanding_min < SLOW_OUTSTANDING / 2) begin
      fail($sformatf("slow port not backlogged: %0.3f data beats per cycle, as few as %0d reads outstanding",
                     beside[SLOW_PORT], slow_outstanding_min));
    end
    if (sum_beside < KEEP_FRACTION * sum_alone) begin
      fail($sformatf("the fast ports together fall from %0.3f to %0.3f data beats per cycle",
                     sum_alone, sum_beside));
    end

    for (int p = 0; p < NUM_CPORTS; p++) cfg_stream[p] = 1'b0;
    u_tb.quiesce(300, 30000);
    u_tb.check_protocol_errors();
    u_tb.finish_test("tb_top_slow_port");
  end

endmodule
