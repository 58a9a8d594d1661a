// Data beats with home tags that expect nothing from the port, injected under traffic.
module tb_top_stray;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam int unsigned REG_PERR_INFO = 16'h40;
  localparam int unsigned PERR_TAG = 3;
  localparam int unsigned CHANNEL_DAT = 2;
  localparam int unsigned STRAYS = 24;
  // The injecting port holds no line, so no tracker ever expects a message from it
  localparam int unsigned INJECTOR = NUM_CPORTS - 1;

  localparam int unsigned PERR_SNOOPRSP = 8;
  localparam int unsigned CHANNEL_RSP = 1;
  localparam int unsigned LATE_PERCENT = 25;
  localparam int unsigned LATE_WAIT = 400;

  // Runs when +test names this module
  bit selected = test_selected("tb_top_stray");
  // +stray_late: the beats after SNP_INVALID come late, after a later snoop of their tag if any
  bit late_case = $test$plusargs("stray_late");

  // LATE BEATS AFTER SNP_INVALID
  // Each late pair is one SNOOPRSP error of its port and nothing else: no TAG error, and no
  // beat of it taken as the answer to a later snoop, which the model would see as wrong data
  initial if (selected && late_case) begin
    logic [31:0] info;
    logic [31:0] message;
    logic [31:0] count;
    bit          slverr;
    int unsigned total;
    int unsigned with_data;
    int unsigned reused;

    pool_random(512, 0);
    cfg_issue_percent = 40;
    for (int p = 0; p < NUM_CPORTS; p++) cfg_max_outstanding[p] = 12;
    u_tb.set_timeout(INIT_CYCLES + 200000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);
    cfg_bad_snoop_data = 1'b1;
    for (int p = 0; p < NUM_CPORTS; p++) begin
      cfg_traffic[p] = 1'b1;
      cfg_bad_snoop_percent[p] = LATE_PERCENT;
      cfg_late_bad_data[p] = LATE_WAIT;
    end
    u_tb.wait_cycles(12000);
    for (int p = 0; p < NUM_CPORTS; p++) cfg_bad_snoop_percent[p] = 0;
    u_tb.quiesce(LATE_WAIT + 300, 40000);

    total = 0;
    with_data = 0;
    reused = 0;
    for (int p = 0; p < NUM_CPORTS; p++) begin
      total += bad_snoop_sent[p];
      with_data += bad_snoop_data[p];
      reused += late_bad_reused[p];
      u_tb.apb_read(16'(16'h1000 + 16'h100 * p + REG_PERR_INFO), info, slverr);
      u_tb.apb_read(16'(16'h1000 + 16'h100 * p + REG_PERR_INFO + 4), message, slverr);
      u_tb.apb_read(16'(16'h1000 + 16'h100 * p + REG_PERR_INFO + 8), count, slverr);
      if (bad_snoop_sent[p] == 0) begin
        if (info[0] !== 1'b0) begin
          fail($sformatf("port %0d sent no answer out of rule, PERR_INFO 0x%08h PERR_MSG 0x%08h PERR_COUNT %0d",
                         p, info, message, count));
        end
      end else if (info[0] !== 1'b1 || info[7:4] !== 4'(PERR_SNOOPRSP)
                   || message[14:12] !== 3'(CHANNEL_RSP) || message[11:8] !== 4'(RSPI_SNP_RESP)
                   || int'(message[7:0]) != bad_snoop_first_htag[p]
                   || count !== 32'(bad_snoop_sent[p])) begin
        fail($sformatf("port %0d PERR_INFO 0x%08h PERR_MSG 0x%08h PERR_COUNT %0d, expected %0d SNOOPRSP errors (%0d late pairs, %0d released by a later snoop of their tag) and no TAG error, the first on RSP with tag 0x%02h",
                       p, info, message, count, bad_snoop_sent[p], bad_snoop_data[p],
                       late_bad_reused[p], bad_snoop_first_htag[p]));
      end
      u_tb.apb_write(16'(16'h1000 + 16'h100 * p + REG_PERR_INFO), 32'h1, slverr);
    end
    if (with_data == 0) fail("no answer to SNP_INVALID came with late data");
    $display("tb_top_stray: %0d answers out of rule, %0d late pairs after SNP_INVALID, %0d of them released by a later snoop of their tag",
             total, with_data, reused);

    u_tb.check_filter(24);
    u_tb.check_protocol_errors();
    u_tb.check_counters();
    u_tb.exit_all(40000);
    u_tb.quiesce(300, 40000);
    u_tb.check_final_memory();
    u_tb.report_figures("tb_top_stray");
    u_tb.finish_test("tb_top_stray");
  end

  // STRAY BEATS
  initial if (selected && !late_case) begin
    logic [31:0] info;
    logic [31:0] message;
    logic [31:0] count;
    bit          slverr;
    int unsigned borrowed;

    pool_random(512, 0);
    cfg_issue_percent = 40;
    cfg_eager_first = 1'b0;
    for (int p = 0; p < NUM_CPORTS; p++) cfg_max_outstanding[p] = 12;
    u_tb.set_timeout(INIT_CYCLES + 200000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);
    for (int p = 0; p < NUM_CPORTS; p++) cfg_traffic[p] = (p != INJECTOR);
    u_tb.wait_cycles(1000);

    // Half the strays name a tracker that has just snooped another port, half any tracker
    borrowed = 0;
    for (int i = 0; i < STRAYS; i++) begin
      int htag;
      htag = -1;
      if (i % 2 == 0) begin
        for (int tries = 0; tries < 400 && htag < 0; tries++) begin
          for (int p = 0; p < NUM_CPORTS; p++) begin
            if (p != INJECTOR && pending_snoop_htag[p] >= 0 && htag < 0) htag = pending_snoop_htag[p];
          end
          if (htag < 0) @(posedge u_tb.clk);
        end
        if (htag >= 0) borrowed++;
      end
      if (htag < 0) htag = int'({2'($urandom_range(NUM_SLICES - 1)), 6'($urandom_range(NUM_TRK - 1))});
      stray_queue[INJECTOR].push_back('{
          index: $urandom_range(pool_line.size() - 1),
          htag: htag,
          write: (i % 4) >= 2
      });
      u_tb.wait_cycles(20 + $urandom_range(40));
    end
    if (borrowed == 0) fail("no stray beat named a tracker that snooped another port");
    u_tb.wait_cycles(500);
    if (stray_sent[INJECTOR] != STRAYS) begin
      fail($sformatf("port %0d sent %0d of %0d stray beats", INJECTOR, stray_sent[INJECTOR], STRAYS));
    end
    u_tb.quiesce(300, 40000);

    // Every stray is a TAG error of the injecting port, the first one recorded whole
    u_tb.apb_read(16'(16'h1000 + 16'h100 * INJECTOR + REG_PERR_INFO), info, slverr);
    u_tb.apb_read(16'(16'h1000 + 16'h100 * INJECTOR + REG_PERR_INFO + 4), message, slverr);
    u_tb.apb_read(16'(16'h1000 + 16'h100 * INJECTOR + REG_PERR_INFO + 8), count, slverr);
    if (info[0] !== 1'b1 || info[7:4] !== 4'(PERR_TAG) || message[14:12] !== 3'(CHANNEL_DAT) ||
        int'(message[7:0]) != stray_first_htag[INJECTOR] ||
        int'(message[11:8]) != stray_first_kind[INJECTOR] || count !== 32'(stray_sent[INJECTOR])) begin
      fail($sformatf("port %0d PERR_INFO 0x%08h PERR_MSG 0x%08h PERR_COUNT %0d, expected %0d TAG errors, the first on DAT with tag 0x%02h and kind %0d",
                     INJECTOR, info, message, count, stray_sent[INJECTOR],
                     stray_first_htag[INJECTOR], stray_first_kind[INJECTOR]));
    end
    u_tb.apb_write(16'(16'h1000 + 16'h100 * INJECTOR + REG_PERR_INFO), 32'h1, slverr);
    $display("tb_top_stray: %0d stray beats, %0d of them naming a tracker that snooped another port",
             stray_sent[INJECTOR], borrowed);

    u_tb.check_filter(24);
    u_tb.check_protocol_errors();
    u_tb.check_counters();
    u_tb.exit_all(40000);
    u_tb.quiesce(300, 40000);
    u_tb.check_final_memory();
    u_tb.report_figures("tb_top_stray");
    u_tb.finish_test("tb_top_stray");
  end

endmodule
