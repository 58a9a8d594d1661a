// I/O writes and reads against lines dirty in clusters, bursts over several slices, and retried line requests.
module tb_top_io_coherent;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  // Runs when +test names this module
  bit selected = test_selected("tb_top_io_coherent");

  function automatic int first_mei();
    for (int p = 0; p < NUM_CPORTS; p++) if (CPORT_IS_MEI[p]) return p;
    return 0;
  endfunction

  initial if (selected) begin
    int owners[2];
    logic [31:0] retries;
    bit slverr;

    pool_pages(2);
    cfg_issue_percent = 0;
    u_tb.set_timeout(INIT_CYCLES + 200000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);

    // Partial write to a line dirty in a MESI and in a MEI cluster, then later readers
    owners = '{0, first_mei()};
    foreach (owners[o]) begin
      int index;
      int reader;
      index = 5 + 4 * o;
      reader = (owners[o] + 1) % NUM_CPORTS;
      directed[owners[o]].push_back('{op: D_READ_UNIQUE, index: index});
      directed[owners[o]].push_back('{op: D_STORE, index: index});
      u_tb.wait_port_idle(owners[o], 20, 5000);
      io_push(0, 1'b1, 1, {pool_line[index], 6'h08}, 0, 3, IO_INCR);
      io_push(0, 1'b1, 1, {pool_line[index], 6'h21}, 0, 2, IO_INCR);
      u_tb.wait_io_idle(5000);
      io_push(0, 1'b0, 2, {pool_line[index], 6'h00}, 1, 5, IO_INCR);
      u_tb.wait_io_idle(5000);
      directed[reader].push_back('{op: D_READ_SHARED, index: index});
      u_tb.wait_port_idle(reader, 20, 5000);
    end

    // Bursts over line and slice boundaries, unaligned and wrapping
    for (int round = 0; round < 16; round++) begin
      addr_t base;
      base = {pool_line[16 + 2 * $urandom_range(20)], 6'h00};
      io_push(0, 1'b1, 3, base + $urandom_range(63), 5 + $urandom_range(10), 5, IO_INCR, 1'b0, 90);
      io_push(0, 1'b0, 3, base + 8 * $urandom_range(7), 15, 3, IO_WRAP);
      io_push(0, 1'b1, 4, base + 32, 3, 5, IO_WRAP);
      io_push(0, 1'b0, 4, base, 7, 4, IO_INCR);
    end
    u_tb.wait_io_idle(20000);

    // Crossed writes from two ports to lines of two slices: A then B against B then A
    if (NUM_IOPORTS > 1) begin
      for (int round = 0; round < 24; round++) begin
        addr_t pair;
        pair = {pool_line[64 + 2 * $urandom_range(30)], 6'h00};
        io_push(0, 1'b1, round % 4, pair, 3, 5, IO_INCR);
        io_push(1, 1'b1, round % 4, pair + 64, 3, 5, IO_WRAP);
      end
      u_tb.wait_io_idle(20000);
    end

    // Same-ID reads of one line with retries between them: the top class holds back half the
    // trackers, and long class-0 reads of the other lines fill the rest. A bridge holds at most
    // 64 line reads, which the large build spreads at 16 per slice, below the 32 trackers left
    // to class 0, so class-0 traffic of the clusters joins them.
    u_tb.apb_write(16'h0020, {1'b0, 7'(NUM_TRK / 2), 24'h0}, slverr);
    if (slverr) fail("QOS_RESERVE write refused");
    cfg_qos_percent = '{100, 0, 0, 0};
    cfg_issue_percent = 50;
    for (int p = 0; p < NUM_CPORTS; p++) begin
      cfg_max_outstanding[p] = 16;
      cfg_traffic[p] = 1'b1;
    end
    for (int round = 0; round < 4; round++) begin
      for (int page = 0; page < 2; page++) begin
        io_push(NUM_IOPORTS - 1, 1'b0, 8 + page, {pool_line[64 * page], 6'h00}, 127, 5, IO_INCR);
      end
      for (int i = 0; i < 6; i++) begin
        io_push(0, 1'b0, 7, {pool_line[40], 6'h10}, 0, 4, IO_INCR);
        io_push(0, 1'b1, 5, {pool_line[40], 6'h10}, 0, 4, IO_INCR, 1'b0, 70);
      end
    end
    u_tb.wait_io_idle(60000);
    for (int p = 0; p < NUM_CPORTS; p++) cfg_traffic[p] = 1'b0;
    u_tb.apb_read(16'(16'h1000 + 16'h100 * (NUM_CPORTS + NUM_IOPORTS - 1) + 16'h84), retries, slverr);
    $display("tb_top_io_coherent: %0d retries at the last I/O port", retries);
    if (retries == 0) fail("no I/O line request was retried");

    u_tb.quiesce(200, 40000);
    u_tb.check_io_counters();
    for (int p = 0; p < NUM_IOPORTS; p++) u_tb.check_io_perr(p, 1'b0, 0, 0, 1'b0);
    u_tb.check_protocol_errors();
    u_tb.exit_all(40000);
    u_tb.quiesce(300, 40000);
    u_tb.check_final_memory();
    u_tb.report_figures("tb_top_io_coherent");
    u_tb.finish_test("tb_top_io_coherent");
  end

endmodule
