// Reset of the home in mid-traffic with credits held and dirty lines, then a reset of one cluster alone.
module tb_top_reset;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam int unsigned TRAFFIC_CYCLES = 3000;

  // Runs when +test names this module
  bit selected = test_selected("tb_top_reset");

  initial if (selected) begin
    int unsigned dirty;
    int unsigned victim_port;
    longint      ack_fall;
    longint      req_fall;

    pool_random(4096, 0);
    cfg_issue_percent = 40;
    cfg_capacity = 256;
    cfg_snoop_delay_max = 6;
    cfg_credit_delay_max = 4;
    for (int p = 0; p < NUM_CPORTS; p++) cfg_max_outstanding[p] = 16;
    u_tb.set_timeout(4 * INIT_CYCLES + 8 * TRAFFIC_CYCLES + 60000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);
    u_tb.check_first_requests("after the first reset");

    // Traffic, then credits held unused on half the ports
    for (int p = 0; p < NUM_CPORTS; p++) cfg_traffic[p] = 1'b1;
    u_tb.wait_cycles(TRAFFIC_CYCLES);
    for (int p = 0; p < NUM_CPORTS; p += 2) hold_requests[p] = 1'b1;
    u_tb.wait_cycles(200);
    dirty = 0;
    foreach (pool_line[i]) begin
      for (int p = 0; p < NUM_CPORTS; p++) begin
        if (line_state[p][i] == LS_M || line_state[p][i] == LS_WB) dirty++;
      end
    end
    $display("home reset at cycle %0d with %0d dirty lines in the clusters", cycle, dirty);
    if (dirty == 0) fail("no dirty line when the home is reset");

    // Reset of the home alone, mid-cycle
    u_tb.reset_home(9);
    for (int p = 0; p < NUM_CPORTS; p++) hold_requests[p] = 1'b0;
    u_tb.wait_links(INIT_CYCLES + 3000);
    u_tb.check_first_requests("after the home reset in mid-traffic");
    u_tb.wait_cycles(TRAFFIC_CYCLES);
    u_tb.quiesce(300, 40000);
    u_tb.check_filter(16);

    // Reset of one cluster alone: it leaves the domain, drops its acknowledge and relinks
    victim_port = NUM_CPORTS - 1;
    for (int p = 0; p < NUM_CPORTS; p++) cfg_traffic[p] = 1'b1;
    cfg_want_link[victim_port] = 1'b0;
    ack_fall = -1;
    req_fall = -1;
    while (req_fall < 0 && cycle < 4 * INIT_CYCLES + 8 * TRAFFIC_CYCLES + 50000) begin
      @(posedge u_tb.clk);
      if (ack_fall < 0 && u_tb.cl_hn_link_ack[victim_port] !== 1'b1) ack_fall = longint'(cycle);
      if (ack_fall >= 0 && u_tb.hn_cl_link_req[victim_port] !== 1'b1) req_fall = longint'(cycle);
    end
    $display("cluster %0d dropped its acknowledge at %0d, the home lowered its request at %0d",
             victim_port, ack_fall, req_fall);
    if (req_fall - ack_fall > 2) begin
      fail($sformatf("link request fell %0d cycles after the acknowledge", req_fall - ack_fall));
    end
    u_tb.wait_cycles(500);
    cfg_want_link[victim_port] = 1'b1;
    u_tb.wait_links(3000);
    if (first_send_cycle[victim_port] < 0 ||
        first_send_cycle[victim_port] != (first_credit_cycle[victim_port] > coh_in_cycle[victim_port] ?
                                          first_credit_cycle[victim_port] : coh_in_cycle[victim_port]) + 1) begin
      u_tb.wait_cycles(50);
      fail($sformatf("port %0d: first request after relink at %0d, credit %0d, in domain %0d",
                     victim_port, first_send_cycle[victim_port], first_credit_cycle[victim_port],
                     coh_in_cycle[victim_port]));
    end
    u_tb.wait_cycles(TRAFFIC_CYCLES);

    u_tb.check_protocol_errors();
    u_tb.exit_all(40000);
    u_tb.quiesce(300, 40000);
    u_tb.check_final_memory();
    u_tb.report_figures("tb_top_reset");
    u_tb.finish_test("tb_top_reset");
  end

endmodule
