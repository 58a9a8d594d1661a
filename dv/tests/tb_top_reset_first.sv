// Resets of the home, idle and in mid-traffic, each met by an APB access in the first cycle after it.
module tb_top_reset_first;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam logic [31:0] ID_VALUE = 32'h4948_0100;
  localparam logic [15:0] ID_ADDR = 16'h0000;
  localparam logic [15:0] STATUS_ADDR = 16'h000C;
  localparam logic [15:0] DBG_CTRL_ADDR = 16'h0040;
  localparam int unsigned TRAFFIC_CYCLES = 1000;

  // Runs when +test names this module
  bit selected = test_selected("tb_top_reset_first");

  // The read of the first cycle out of reset, then init, with the debug read refused
  task automatic first_cycle_access(string when);
    logic [31:0] value;
    bit          slverr;

    u_tb.first_cycle_read(when, ID_ADDR, ID_VALUE);
    u_tb.apb_read(STATUS_ADDR, value, slverr);
    if (slverr || value[0] !== 1'b0) begin
      fail($sformatf("%s: STATUS 0x%08h right after reset, INIT_DONE must be clear", when, value));
    end
    u_tb.apb_write(DBG_CTRL_ADDR, 32'h0, slverr);
    if (!slverr) fail($sformatf("%s: debug read accepted during init", when));
  endtask

  initial if (selected) begin
    int unsigned in_flight;

    pool_random(1024, 0);
    cfg_issue_percent = 40;
    cfg_snoop_delay_max = 6;
    cfg_credit_delay_max = 4;
    u_tb.set_timeout(4 * INIT_CYCLES + 3 * TRAFFIC_CYCLES + 60000);
    u_tb.reset_home(5);
    first_cycle_access("first reset");
    u_tb.wait_links(INIT_CYCLES + 3000);

    // Reset of the home alone, with every link up and nothing in flight
    u_tb.quiesce(100, 10000);
    u_tb.reset_home(4);
    first_cycle_access("reset with the links idle");
    u_tb.wait_links(INIT_CYCLES + 3000);

    // Reset of the home with requests, snoops and memory accesses in flight
    for (int p = 0; p < NUM_CPORTS; p++) cfg_traffic[p] = 1'b1;
    u_tb.wait_cycles(TRAFFIC_CYCLES);
    in_flight = 0;
    for (int p = 0; p < NUM_CPORTS; p++) in_flight += outstanding[p];
    $display("tb_top_reset_first: reset at cycle %0d with %0d requests in flight", cycle, in_flight);
    if (in_flight == 0) fail("no request in flight at the reset in mid-traffic");
    u_tb.reset_home(6);
    first_cycle_access("reset in mid-traffic");
    u_tb.wait_links(INIT_CYCLES + 3000);
    u_tb.wait_cycles(TRAFFIC_CYCLES);

    u_tb.quiesce(300, 40000);
    u_tb.check_protocol_errors();
    u_tb.exit_all(40000);
    u_tb.quiesce(300, 40000);
    u_tb.check_final_memory();
    u_tb.finish_test("tb_top_reset_first");
  end

endmodule
