// A write-back answered with SLVERR: the memory error record names the write and its line, and the interrupt rises.
module tb_top_memerr_write;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam int unsigned REG_IRQ_STATUS = 16'h0010;
  localparam int unsigned REG_IRQ_ENABLE = 16'h0014;
  localparam int unsigned IRQ_MERR = 3;

  // Runs when +test names this module
  bit selected = test_selected("tb_top_memerr_write");

  task automatic settle();
    u_tb.quiesce(60, 8000);
  endtask

  initial if (selected) begin
    int          index;
    int          slice;
    logic [31:0] info;
    logic [31:0] low;
    logic [31:0] high;
    logic [31:0] irq;
    bit          slverr;

    pool_random(64, 0);
    cfg_eager_first = 1'b0;
    index = 7;
    slice = int'(slice_of(pool_line[index]));
    u_tb.set_timeout(INIT_CYCLES + 30000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);
    u_tb.apb_write(REG_IRQ_ENABLE, 32'(1 << IRQ_MERR), slverr);

    // A clean read first: no record and no interrupt
    directed[1].push_back('{op: D_READ_UNIQUE, index: index});
    settle();
    directed[1].push_back('{op: D_STORE, index: index});
    settle();
    if (u_tb.hn_irq !== 1'b0) fail("interrupt high before any memory error");

    // The write-back of the dirty line is answered with SLVERR on B
    mem_error_line[pool_line[index]] = 1'b1;
    directed[1].push_back('{op: D_WRITE_BACK, index: index});
    settle();
    mem_error_line.delete();
    u_tb.apb_read(16'(16'h2000 + 16'h100 * slice + 16'h20), info, slverr);
    u_tb.apb_read(16'(16'h2000 + 16'h100 * slice + 16'h24), low, slverr);
    u_tb.apb_read(16'(16'h2000 + 16'h100 * slice + 16'h28), high, slverr);
    u_tb.apb_read(REG_IRQ_STATUS, irq, slverr);
    if (info[0] !== 1'b1 || info[1] !== 1'b0 || info[2] !== 1'b1 || info[5:4] !== AXI_SLVERR ||
        low[31:6] !== pool_line[index][25:0] || high[7:0] !== pool_line[index][33:26]) begin
      fail($sformatf("slice %0d MERR_INFO 0x%08h ADDR 0x%02h_%08h, expected VALID, WRITE and SLVERR at line 0x%0h",
                     slice, info, high[7:0], low, pool_line[index]));
    end
    if (irq[IRQ_MERR] !== 1'b1 || u_tb.hn_irq !== 1'b1) begin
      fail($sformatf("IRQ_STATUS 0x%02h and interrupt %b after the write error, expected MERR and high",
                     irq, u_tb.hn_irq));
    end

    // Cleared record and cause, and the line is usable again
    u_tb.apb_write(16'(16'h2000 + 16'h100 * slice + 16'h20), 32'h1, slverr);
    u_tb.apb_write(REG_IRQ_STATUS, 32'(1 << IRQ_MERR), slverr);
    u_tb.apb_read(16'(16'h2000 + 16'h100 * slice + 16'h20), info, slverr);
    if (info[0] !== 1'b0 || u_tb.hn_irq !== 1'b0) begin
      fail($sformatf("MERR_INFO 0x%08h and interrupt %b after the clear", info, u_tb.hn_irq));
    end
    directed[2].push_back('{op: D_READ_SHARED, index: index});
    settle();

    u_tb.check_protocol_errors();
    u_tb.exit_all(10000);
    settle();
    u_tb.check_final_memory();
    u_tb.finish_test("tb_top_memerr_write");
  end

endmodule
