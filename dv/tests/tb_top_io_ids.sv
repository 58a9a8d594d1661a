// Reads, then writes, of four IDs interleaved on one I/O port with a held line among them: beats per cycle on R and W.
module tb_top_io_ids;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam int unsigned IDS = 4;
  localparam int unsigned ROUNDS = 12;  // bursts per ID
  localparam int unsigned BURST_LINES = 8;
  localparam int unsigned HELD_ROUND = 3;  // round whose ID 0 burst is followed by a held line
  localparam int unsigned QOS = 15;  // class 3, which no tracker reservation holds back
  localparam real TARGET = 1.0;
  localparam int unsigned READ_BEATS = 2 * BURST_LINES * IDS * ROUNDS + 2;

  // Runs when +test names this module
  bit selected = test_selected("tb_top_io_ids");

  // BEAT COUNTS AT THE PORT
  int unsigned r_beats = 0;
  int unsigned in_beats = 0;  // read data beats from the slices in the R window
  int unsigned w_beats = 0;
  longint      r_first = -1;
  longint      r_last = 0;
  longint      w_first = -1;
  longint      w_last = 0;

  always @(posedge u_tb.clk) if (selected) begin
    // Read data into the bridge, for the report: R cannot run faster than it
    if (r_first >= 0 && r_beats < READ_BEATS
        && u_tb.u_dut.g_iobridge[0].u_iobridge.xbar_io_dat_valid === 1'b1) begin
      in_beats++;
    end
    if (u_tb.hn_io_r_valid[0] === 1'b1 && u_tb.io_hn_r_ready[0] === 1'b1) begin
      r_beats++;
      if (r_first < 0) r_first = longint'(cycle);
      r_last = longint'(cycle);
    end
    if (u_tb.io_hn_w_valid[0] === 1'b1 && u_tb.hn_io_w_ready[0] === 1'b1) begin
      w_beats++;
      if (w_first < 0) w_first = longint'(cycle);
      w_last = longint'(cycle);
    end
  end

  // Bursts of eight lines, the IDs taking turns. After the ID 0 burst of the held
  // round, ID 0 accesses the last line of that burst again, so that line waits in
  // the bridge behind the earlier access while the other IDs go on.
  function automatic void push_round_robin(bit write);
    for (int unsigned round = 0; round < ROUNDS; round++) begin
      for (int unsigned id = 0; id < IDS; id++) begin
        line_addr_t line;
        line = pool_line[(round * IDS + id) * BURST_LINES];
        io_push(0, write, id, {line, 6'b0}, 2 * BURST_LINES - 1, 5, IO_INCR, 1'b0, 100, QOS);
        if (id == 0 && round == HELD_ROUND) begin
          io_push(0, write, id, {line + line_addr_t'(BURST_LINES - 1), 6'b0}, 1, 5, IO_INCR, 1'b0, 100,
                  QOS);
        end
      end
    end
  endfunction

  function automatic real rate(int unsigned beats, longint first, longint last);
    return (first < 0) ? 0.0 : real'(beats) / real'(last - first + 1);
  endfunction

  initial if (selected) begin
    real r_rate;
    real w_rate;

    pool_pages(8);
    cfg_issue_percent = 0;
    cfg_io_illegal_percent = 0;
    cfg_io_delay_max = 0;
    cfg_io_ready_percent = 100;
    cfg_io_max_reads = 16;
    cfg_io_max_writes = 16;
    cfg_mem_backpressure = 1'b0;
    u_tb.set_timeout(INIT_CYCLES + 60000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);

    push_round_robin(1'b0);
    u_tb.wait_io_idle(20000);
    r_rate = rate(r_beats, r_first, r_last);
    $display("tb_top_io_ids: %0d R beats in %0d cycles, %0.3f beats per cycle (target %0.2f)",
             r_beats, r_last - r_first + 1, r_rate, TARGET);
    $display("tb_top_io_ids: %0d read data beats reached the bridge in that window", in_beats);

    push_round_robin(1'b1);
    u_tb.wait_io_idle(20000);
    w_rate = rate(w_beats, w_first, w_last);
    $display("tb_top_io_ids: %0d W beats in %0d cycles, %0.3f beats per cycle (target %0.2f)",
             w_beats, w_last - w_first + 1, w_rate, TARGET);

    if (r_rate < TARGET) u_tb.miss_target($sformatf("R carries %0.3f beats per cycle", r_rate));
    if (w_rate < TARGET) u_tb.miss_target($sformatf("W carries %0.3f beats per cycle", w_rate));

    u_tb.quiesce(300, 20000);
    u_tb.check_protocol_errors();
    u_tb.check_final_memory();
    u_tb.report_figures("tb_top_io_ids");
    u_tb.finish_test("tb_top_io_ids");
  end

endmodule
