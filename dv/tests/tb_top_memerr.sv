// Memory error responses: read data still delivered with err set, writes completed, both recorded.
module tb_top_memerr;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  // Runs when +test names this module
  bit selected = test_selected("tb_top_memerr");

  task automatic settle();
    u_tb.quiesce(60, 8000);
  endtask

  // overflow 0 accepts either value: whether the second beat of one burst counts again is open
  task automatic expect_merr(int slice, line_addr_t line, bit overflow, string what);
    logic [31:0] info;
    logic [31:0] low;
    logic [31:0] high;
    bit slverr;
    u_tb.apb_read(16'(16'h2000 + 16'h100 * slice + 16'h20), info, slverr);
    u_tb.apb_read(16'(16'h2000 + 16'h100 * slice + 16'h24), low, slverr);
    u_tb.apb_read(16'(16'h2000 + 16'h100 * slice + 16'h28), high, slverr);
    if (info[0] !== 1'b1 || (overflow && info[1] !== 1'b1) || info[5:4] !== AXI_SLVERR ||
        low[31:6] !== line[25:0] || high[7:0] !== line[33:26]) begin
      fail($sformatf("%s: slice %0d MERR_INFO 0x%08h ADDR 0x%02h_%08h, expected SLVERR at line 0x%0h%s",
                     what, slice, info, high[7:0], low, line, overflow ? " with OVERFLOW" : ""));
    end
  endtask

  initial if (selected) begin
    int          read_line;
    int          write_line;
    int          read_slice;
    int          write_slice;
    logic [31:0] value;
    bit          slverr;

    pool_random(64, 0);
    cfg_eager_first = 1'b0;
    read_line = 5;
    write_line = 6;
    for (int i = 6; i < 64; i++) begin
      if (slice_of(pool_line[i]) != slice_of(pool_line[read_line])) begin
        write_line = i;
        break;
      end
    end
    read_slice = int'(slice_of(pool_line[read_line]));
    write_slice = int'(slice_of(pool_line[write_line]));
    u_tb.set_timeout(INIT_CYCLES + 30000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);

    // A read answered with SLVERR: data and grant as usual, err on both beats
    mem_error_line[pool_line[read_line]] = 1'b1;
    ihn_model_error_line(read_line, 1);
    directed[0].push_back('{op: D_READ_SHARED, index: read_line});
    settle();
    if (stat_err_data[0] != 1) fail($sformatf("port 0 got %0d line transfers with err set, expected 1", stat_err_data[0]));
    expect_merr(read_slice, pool_line[read_line], 1'b0, "read error");
    u_tb.apb_read(16'h0010, value, slverr);
    if (value[3] !== 1'b1) fail($sformatf("IRQ_STATUS 0x%08h, MERR not set", value));

    // A second error before the record is cleared only sets OVERFLOW
    directed[0].push_back('{op: D_EVICT, index: read_line});
    settle();
    directed[1].push_back('{op: D_READ_ONCE, index: read_line});
    settle();
    if (stat_err_data[1] != 1) fail($sformatf("port 1 got %0d line transfers with err set, expected 1", stat_err_data[1]));
    expect_merr(read_slice, pool_line[read_line], 1'b1, "second read error");
    u_tb.apb_write(16'(16'h2000 + 16'h100 * read_slice + 16'h20), 32'h1, slverr);
    u_tb.apb_read(16'(16'h2000 + 16'h100 * read_slice + 16'h20), value, slverr);
    if (value[0] !== 1'b0) fail($sformatf("MERR_INFO 0x%08h after the clearing write", value));

    // A write-back answered with SLVERR completes as usual
    directed[1].push_back('{op: D_READ_UNIQUE, index: write_line});
    settle();
    directed[1].push_back('{op: D_STORE, index: write_line});
    settle();
    mem_error_line[pool_line[write_line]] = 1'b1;
    directed[1].push_back('{op: D_WRITE_BACK, index: write_line});
    settle();
    expect_merr(write_slice, pool_line[write_line], 1'b0, "write error");
    if (stat_err_data[1] != 1) fail("a write-back error reached the data of a read");
    mem_error_line.delete();
    ihn_model_error_line(read_line, 0);

    u_tb.exit_all(10000);
    settle();
    u_tb.check_final_memory();
    u_tb.finish_test("tb_top_memerr");
  end

endmodule
