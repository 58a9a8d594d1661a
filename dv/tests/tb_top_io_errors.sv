// SLVERR from memory on an I/O read, illegal bursts with their PERR records, and exclusive accesses.
module tb_top_io_errors;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam int unsigned CHANNEL_READ = 5;
  localparam int unsigned CHANNEL_WRITE = 6;

  // Runs when +test names this module
  bit selected = test_selected("tb_top_io_errors");

  initial if (selected) begin
    int error_index;
    logic [31:0] value;
    bit slverr;

    pool_pages(1);
    cfg_issue_percent = 0;
    u_tb.set_timeout(INIT_CYCLES + 100000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);

    // A line that memory answers with SLVERR, read within a burst over three lines
    error_index = 10;
    mem_error_line[pool_line[error_index]] = 1'b1;
    ihn_model_error_line(error_index, 1);
    io_push(0, 1'b0, 6, {pool_line[error_index - 1], 6'h20}, 3, 5, IO_INCR);
    u_tb.wait_io_idle(5000);
    u_tb.apb_read(16'(16'h2000 + 16'h100 * slice_of(pool_line[error_index]) + 16'h20), value, slverr);
    if (value[0] !== 1'b1) fail("no memory error recorded for the I/O read");
    u_tb.apb_write(16'(16'h2000 + 16'h100 * slice_of(pool_line[error_index]) + 16'h20), 32'h1, slverr);
    mem_error_line.delete(pool_line[error_index]);

    // Illegal bursts on every port, each answered SLVERR with a PERR record, nothing written
    for (int p = 0; p < NUM_IOPORTS; p++) begin
      io_burst_t bad[$];
      bad.push_back('{write: 1, id: 11, addr: {pool_line[20], 6'h0}, len: 1, size: 6, burst: IO_INCR, lock: 0, qos: 0, strb_percent: 100});
      bad.push_back('{write: 0, id: 12, addr: {pool_line[63], 6'h20}, len: 3, size: 5, burst: IO_INCR, lock: 0, qos: 0, strb_percent: 100});
      bad.push_back('{write: 1, id: 13, addr: {pool_line[21], 6'h0}, len: 2, size: 5, burst: IO_WRAP, lock: 0, qos: 0, strb_percent: 100});
      bad.push_back('{write: 0, id: 14, addr: {pool_line[22], 6'h4}, len: 3, size: 3, burst: IO_WRAP, lock: 0, qos: 0, strb_percent: 100});
      bad.push_back('{write: 1, id: 15, addr: {pool_line[23], 6'h0}, len: 16, size: 2, burst: IO_FIXED, lock: 0, qos: 0, strb_percent: 100});
      bad.push_back('{write: 0, id: 16, addr: {pool_line[24], 6'h0}, len: 1, size: 7, burst: IO_FIXED, lock: 0, qos: 0, strb_percent: 100});
      foreach (bad[i]) begin
        io_directed[p].push_back(bad[i]);
        u_tb.wait_io_idle(5000);
        u_tb.check_io_perr(p, 1'b1, bad[i].write ? CHANNEL_WRITE : CHANNEL_READ, bad[i].id, 1'b1);
      end

      // Exclusive read answered OKAY, exclusive write not performed
      io_push(p, 1'b0, 2, {pool_line[30], 6'h0}, 1, 5, IO_INCR, 1'b1);
      io_push(p, 1'b1, 2, {pool_line[30], 6'h0}, 1, 5, IO_INCR, 1'b1);
      u_tb.wait_io_idle(5000);
      for (int line = 20; line <= 30; line++) io_push(p, 1'b0, 3, {pool_line[line], 6'h0}, 1, 5, IO_INCR);
      u_tb.wait_io_idle(5000);
    end

    u_tb.quiesce(200, 40000);
    u_tb.check_io_counters();
    for (int p = 0; p < NUM_IOPORTS; p++) u_tb.check_io_perr(p, 1'b0, 0, 0, 1'b0);
    u_tb.exit_all(40000);
    u_tb.quiesce(300, 40000);
    u_tb.check_final_memory();
    u_tb.report_figures("tb_top_io_errors");
    u_tb.finish_test("tb_top_io_errors");
  end

endmodule
