// Snoop answers with flags out of rule, under traffic: recorded as SNOOPRSP, never as TAG.
module tb_top_snoop_rules;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam int unsigned REG_PERR_INFO = 16'h40;
  localparam int unsigned PERR_SNOOPRSP = 8;
  localparam int unsigned CHANNEL_RSP = 1;
  localparam int unsigned BAD_PERCENT = 20;

  // Runs when +test names this module
  bit selected = test_selected("tb_top_snoop_rules");

  initial if (selected) begin
    logic [31:0] info;
    logic [31:0] message;
    logic [31:0] count;
    bit          slverr;
    int unsigned total;
    int unsigned with_data;

    pool_random(512, 0);
    cfg_issue_percent = 40;
    for (int p = 0; p < NUM_CPORTS; p++) cfg_max_outstanding[p] = 12;
    u_tb.set_timeout(INIT_CYCLES + 200000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);
    cfg_bad_snoop_data = 1'b1;
    for (int p = 0; p < NUM_CPORTS; p++) begin
      cfg_traffic[p] = 1'b1;
      cfg_bad_snoop_percent[p] = BAD_PERCENT;
    end
    u_tb.wait_cycles(12000);
    for (int p = 0; p < NUM_CPORTS; p++) cfg_bad_snoop_percent[p] = 0;
    u_tb.quiesce(300, 40000);

    // Every answer out of rule is a SNOOPRSP error of its port, the first one
    // recorded with its home tag
    total = 0;
    with_data = 0;
    for (int p = 0; p < NUM_CPORTS; p++) begin
      total += bad_snoop_sent[p];
      with_data += bad_snoop_data[p];
      u_tb.apb_read(16'(16'h1000 + 16'h100 * p + REG_PERR_INFO), info, slverr);
      u_tb.apb_read(16'(16'h1000 + 16'h100 * p + REG_PERR_INFO + 4), message, slverr);
      u_tb.apb_read(16'(16'h1000 + 16'h100 * p + REG_PERR_INFO + 8), count, slverr);
      if (bad_snoop_sent[p] == 0) begin
        if (info[0] !== 1'b0) begin
          fail($sformatf("port %0d sent no answer out of rule, PERR_INFO 0x%08h", p, info));
        end
      end else if (info[0] !== 1'b1 || info[7:4] !== 4'(PERR_SNOOPRSP)
                   || message[14:12] !== 3'(CHANNEL_RSP) || message[11:8] !== 4'(RSPI_SNP_RESP)
                   || int'(message[7:0]) != bad_snoop_first_htag[p]
                   || count !== 32'(bad_snoop_sent[p])) begin
        fail($sformatf("port %0d PERR_INFO 0x%08h PERR_MSG 0x%08h PERR_COUNT %0d, expected %0d SNOOPRSP errors, the first on RSP with tag 0x%02h",
                       p, info, message, count, bad_snoop_sent[p], bad_snoop_first_htag[p]));
      end
      u_tb.apb_write(16'(16'h1000 + 16'h100 * p + REG_PERR_INFO), 32'h1, slverr);
    end
    if (total < 20 || with_data == 0) begin
      fail($sformatf("too few answers out of rule: %0d, %0d with data after SNP_INVALID", total,
                     with_data));
    end
    $display("tb_top_snoop_rules: %0d answers out of rule, %0d with data after SNP_INVALID", total,
             with_data);

    u_tb.check_filter(24);
    u_tb.check_protocol_errors();
    u_tb.check_counters();
    u_tb.exit_all(40000);
    u_tb.quiesce(300, 40000);
    u_tb.check_final_memory();
    u_tb.report_figures("tb_top_snoop_rules");
    u_tb.finish_test("tb_top_snoop_rules");
  end

endmodule
