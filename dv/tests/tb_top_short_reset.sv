// Resets of the home one cycle long, timed from data beats taken at a caching port, under coherent traffic.
module tb_top_short_reset;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam logic [31:0] ID_VALUE = 32'h4948_0100;
  localparam logic [15:0] ID_ADDR = 16'h0000;
  localparam logic [15:0] STATUS_ADDR = 16'h000C;
  localparam int unsigned TRAFFIC_CYCLES = 400;
  localparam longint BEAT_LIMIT = 4000;
  localparam longint ROUND_LIMIT = INIT_CYCLES + 3000 + TRAFFIC_CYCLES + BEAT_LIMIT;

  // Runs when +test names this module. +short_reset_first=K and +short_reset_last=K bound
  // the offsets, in cycles from the edge that takes the beat to the edge before the fall.
  bit selected = test_selected("tb_top_short_reset");
  int first_offset = 0;
  int last_offset = 7;
  initial begin
    void'($value$plusargs("short_reset_first=%d", first_offset));
    void'($value$plusargs("short_reset_last=%d", last_offset));
  end

  // DATA BEATS AT THE CACHING PORTS
  // Counted at the falling edge, before the edge that takes them. recent_beats holds the
  // beats of every port taken at each of the last eight edges.
  int unsigned beats_snoop = 0;
  int unsigned beats_write = 0;
  int unsigned recent_beats [8] = '{default: 0};

  always @(negedge u_tb.clk) if (selected) begin
    int unsigned now;
    now = 0;
    for (int p = 0; p < NUM_CPORTS; p++) begin
      if (u_tb.cl_hn_dat_valid[p] === 1'b1) begin
        now++;
        if (u_tb.cl_hn_dat[p].kind == DATI_WRITE) beats_write++;
        else beats_snoop++;
      end
    end
    recent_beats[cycle % 8] = now;
  end

  // Waits for a data beat of the port, then returns on the edge that is offset cycles
  // after the one that takes it
  task automatic wait_beat(int port, int offset, output int slice, output bit write);
    longint limit;
    limit = longint'(cycle) + BEAT_LIMIT;
    slice = -1;
    write = 1'b0;
    while (slice < 0 && longint'(cycle) < limit) begin
      @(negedge u_tb.clk);
      if (u_tb.cl_hn_dat_valid[port] === 1'b1) begin
        slice = int'(u_tb.cl_hn_dat[port].htag.slice);
        write = (u_tb.cl_hn_dat[port].kind == DATI_WRITE);
      end
    end
    if (slice < 0) begin
      fail($sformatf("no data beat at port %0d in %0d cycles", port, BEAT_LIMIT));
      return;
    end
    @(posedge u_tb.clk);
    repeat (offset) @(posedge u_tb.clk);
  endtask

  initial if (selected) begin
    int          ports[2];
    int unsigned rounds;
    int unsigned round;
    logic [31:0] value;
    bit          slverr;

    pool_random(512, 0);
    cfg_noncaching = 1'b1;
    cfg_issue_percent = 50;
    cfg_capacity = 48;
    cfg_hot_lines = 32;
    cfg_snoop_delay_max = 3;
    cfg_credit_delay_max = 2;
    w_store = 80;
    w_write_back = 40;
    for (int p = 0; p < NUM_CPORTS; p++) cfg_max_outstanding[p] = 16;
    ports = '{0, NUM_CPORTS - 1};
    rounds = 2 * (last_offset - first_offset + 1);
    u_tb.set_timeout(INIT_CYCLES + 3000 + rounds * ROUND_LIMIT + 100000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);
    for (int p = 0; p < NUM_CPORTS; p++) cfg_traffic[p] = 1'b1;
    u_tb.wait_cycles(TRAFFIC_CYCLES);

    // SWEEP
    // One reset per offset and port. Beats of every port keep entering the slices, so
    // each pulse may also meet beats other than the one it is timed from.
    round = 0;
    foreach (ports[i]) begin
      for (int offset = first_offset; offset <= last_offset; offset++) begin
        int          slice;
        bit          write;
        int unsigned snoop_before;
        int unsigned write_before;
        int unsigned grants_before;
        int unsigned grants_after;
        int unsigned recent;
        string       when;

        wait_beat(ports[i], offset, slice, write);
        recent = 0;
        foreach (recent_beats[c]) recent += recent_beats[c];
        when = $sformatf("round %0d (port %0d, offset %0d)", round, ports[i], offset);
        $display("cycle %0d: %s: one-cycle reset after a %s beat to slice %0d, %0d beats taken at the caching ports in the last 8 cycles",
                 cycle, when, write ? "write" : "snoop", slice, recent);
        u_tb.reset_home(1);
        if (round == 0) begin
          u_tb.first_cycle_read(when, ID_ADDR, ID_VALUE);
          u_tb.apb_read(STATUS_ADDR, value, slverr);
          if (slverr || value[0] !== 1'b0) begin
            fail($sformatf("%s: STATUS 0x%08h right after reset, INIT_DONE must be clear", when,
                           value));
          end
        end

        // Links back, then traffic with data beats again
        u_tb.wait_links(INIT_CYCLES + 3000);
        u_tb.wait_cycles(4);
        u_tb.check_first_requests(when);
        snoop_before = beats_snoop;
        write_before = beats_write;
        grants_before = 0;
        for (int p = 0; p < NUM_CPORTS; p++) grants_before += stat_grants[p];
        u_tb.wait_cycles(TRAFFIC_CYCLES);
        grants_after = 0;
        for (int p = 0; p < NUM_CPORTS; p++) grants_after += stat_grants[p];
        $display("cycle %0d: %s: %0d grants, %0d snoop and %0d write beats since the links came back",
                 cycle, when, grants_after - grants_before, beats_snoop - snoop_before,
                 beats_write - write_before);
        if (grants_after == grants_before || beats_snoop == snoop_before ||
            beats_write == write_before) begin
          fail($sformatf("%s: traffic did not run again after the reset", when));
        end
        round++;
      end
    end

    // CHECKS AFTER THE LAST RESET
    u_tb.quiesce(300, 40000);
    u_tb.check_filter(16);
    u_tb.check_protocol_errors();
    u_tb.exit_all(40000);
    u_tb.quiesce(300, 40000);
    u_tb.check_final_memory();
    u_tb.report_figures("tb_top_short_reset");
    u_tb.finish_test("tb_top_short_reset");
  end

endmodule
