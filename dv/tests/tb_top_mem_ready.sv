// Memory port readies of every slice: low while the block is in reset, high from the first cycle after it.
module tb_top_mem_ready;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam int unsigned TRAFFIC_CYCLES = 600;

  // Runs when +test names this module
  bit selected = test_selected("tb_top_mem_ready");

  // The logic leaves reset on the second rising edge after rst_n rises, so the cycle
  // that starts there is the first one after reset
  bit          reset_seen = 1'b0;
  int unsigned edges_since_release = 0;
  int unsigned low_checked = 0;
  int unsigned high_checked = 0;
  int unsigned wrong = 0;

  always @(negedge u_tb.rst_n) if (selected) reset_seen = 1'b1;

  always @(posedge u_tb.clk) if (selected) begin
    if (u_tb.rst_n !== 1'b1) edges_since_release = 0;
    else if (edges_since_release < 2) edges_since_release++;
  end

  always @(negedge u_tb.clk) if (selected && reset_seen) begin
    if (u_tb.rst_n !== 1'b1 || edges_since_release < 2) begin
      low_checked++;
      if ((u_tb.hn_mem_r_ready !== '0 || u_tb.hn_mem_b_ready !== '0) && wrong++ < 4) begin
        fail($sformatf("memory RREADY %b BREADY %b while the block is in reset (rst_n %b, %0d edges since it rose)",
                       u_tb.hn_mem_r_ready, u_tb.hn_mem_b_ready, u_tb.rst_n, edges_since_release));
      end
    end else begin
      high_checked++;
      if ((u_tb.hn_mem_r_ready !== '1 || u_tb.hn_mem_b_ready !== '1) && wrong++ < 4) begin
        fail($sformatf("memory RREADY %b BREADY %b after reset", u_tb.hn_mem_r_ready,
                       u_tb.hn_mem_b_ready));
      end
    end
  end

  initial if (selected) begin
    int unsigned in_flight;

    pool_random(512, 0);
    cfg_issue_percent = 40;
    u_tb.set_timeout(3 * INIT_CYCLES + TRAFFIC_CYCLES + 60000);

    // Reset from power-up, held for a while with the clock running
    u_tb.reset_home(24);
    u_tb.wait_links(INIT_CYCLES + 3000);

    // Reset with memory reads and writes in flight
    for (int p = 0; p < NUM_CPORTS; p++) cfg_traffic[p] = 1'b1;
    u_tb.wait_cycles(TRAFFIC_CYCLES);
    in_flight = 0;
    for (int p = 0; p < NUM_CPORTS; p++) in_flight += outstanding[p];
    $display("tb_top_mem_ready: reset at cycle %0d with %0d requests in flight", cycle, in_flight);
    u_tb.reset_home(16);
    u_tb.wait_links(INIT_CYCLES + 3000);
    u_tb.wait_cycles(TRAFFIC_CYCLES);

    $display("tb_top_mem_ready: readies checked low in %0d cycles of reset and high in %0d cycles after it",
             low_checked, high_checked);
    u_tb.quiesce(300, 40000);
    u_tb.check_protocol_errors();
    u_tb.exit_all(40000);
    u_tb.quiesce(300, 40000);
    u_tb.check_final_memory();
    u_tb.finish_test("tb_top_mem_ready");
  end

endmodule
