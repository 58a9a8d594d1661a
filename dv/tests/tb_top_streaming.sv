// Four caching ports stream reads with up to 64 outstanding each; the AXI read bandwidth used is measured.
module tb_top_streaming;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;
  import ihn_tb_acct_pkg::*;

  localparam int unsigned STREAMS = 4;
  localparam int unsigned WARMUP_CYCLES = 1500;
  localparam int unsigned MEASURE_CYCLES = 6000;
  localparam real TARGET = 0.90;
  localparam int unsigned OUTSTANDING = 64;

  // Runs when +test names this module
  bit selected = test_selected("tb_top_streaming");

  initial if (selected) begin
    int unsigned beats_before [NUM_SLICES];
    int unsigned beats;
    int unsigned streams;
    real         fraction;
    int unsigned trip_limit;

    streams = (NUM_CPORTS < STREAMS) ? NUM_CPORTS : STREAMS;
    ihn_tb_acct_pkg::enabled = 1'b1;
    pool_random(4096, 0);
    cfg_snoop_delay_max = 0;
    cfg_rx_delay_max = 0;
    cfg_credit_delay_max = 0;
    cfg_snp_depth = 8;
    cfg_rsp_depth = 8;
    cfg_dat_depth = 16;
    cfg_mem_backpressure = 1'b0;
    cfg_eager_first = 1'b0;
    for (int p = 0; p < streams; p++) begin
      cfg_max_outstanding[p] = OUTSTANDING;
      cfg_stream_base[p] = p * (4096 / streams);
      cfg_stream_size[p] = 4096 / streams;
    end
    u_tb.set_timeout(INIT_CYCLES + WARMUP_CYCLES + MEASURE_CYCLES + 20000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);

    for (int p = 0; p < streams; p++) cfg_stream[p] = 1'b1;
    u_tb.wait_cycles(WARMUP_CYCLES);
    for (int s = 0; s < NUM_SLICES; s++) beats_before[s] = stat_r_beats[s];
    clear_stats();
    measure = 1'b1;
    u_tb.wait_cycles(MEASURE_CYCLES);
    measure = 1'b0;
    beats = 0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      $display("tb_top_streaming: slice %0d: %0d R beats in %0d cycles", s,
               stat_r_beats[s] - beats_before[s], MEASURE_CYCLES);
      beats += stat_r_beats[s] - beats_before[s];
    end
    for (int p = 0; p < streams; p++) begin
      $display("tb_top_streaming: port %0d: %0.3f data beats per cycle", p,
               real'(stat_dat_beats[p]) / real'(MEASURE_CYCLES));
    end
    fraction = real'(beats) / real'(MEASURE_CYCLES * NUM_SLICES);
    $display("tb_top_streaming: %0d ports reading, %0.1f%% of the slices' AXI read bandwidth (target %0.0f%%)",
             streams, 100.0 * fraction, 100.0 * TARGET);
    if (fraction < TARGET) begin
      u_tb.miss_target($sformatf("streaming reads reach %0.1f%% of the AXI read bandwidth", 100.0 * fraction));
    end

    for (int p = 0; p < streams; p++) cfg_stream[p] = 1'b0;
    u_tb.quiesce(300, 20000);

    // Round trip that the outstanding reads of one port allow at the target bandwidth
    trip_limit = int'(real'(OUTSTANDING) * real'(2 * streams) / (TARGET * real'(NUM_SLICES)));
    report_wait("tb_top_streaming");
    report_life("tb_top_streaming");
    report_trip("tb_top_streaming", streams, trip_limit);
    u_tb.finish_test("tb_top_streaming");
  end

endmodule
