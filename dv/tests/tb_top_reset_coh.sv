// Coherence requests in the first cycle after each reset: ignored while the link is down, taken once it is up.
module tb_top_reset_coh;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam int unsigned TRAFFIC_CYCLES = 2000;
  localparam int unsigned PORT_STATUS_BASE = 16'h1000;
  localparam int unsigned PORT_STRIDE = 16'h100;
  localparam int unsigned COH_DOWN = 0;

  // Runs when +test names this module
  bit selected = test_selected("tb_top_reset_coh");

  // FORCED COHERENCE REQUESTS
  // The clusters keep their own requests low while their links are down, so the
  // harness's request vector is forced to the clusters' own requests with the
  // forced ports added. The vector is forced whole, because a bit of a variable
  // cannot be forced.
  cport_vec_t forced = '0;
  cport_vec_t cluster_coh_req;
  int unsigned forced_acks = 0;

  for (genvar p = 0; p < NUM_CPORTS; p++) begin : g_own
    assign cluster_coh_req[p] = u_tb.g_cluster[p].u_cluster.cl_hn_coh_req;
  end

  // No acknowledge for a forced port, whose link stays down meanwhile
  always @(negedge u_tb.clk) if (selected) begin
    for (int p = 0; p < NUM_CPORTS; p++) begin
      if (forced[p] && (u_tb.hn_cl_coh_ack[p] !== 1'b0
                        || (u_tb.hn_cl_link_req[p] === 1'b1 && u_tb.cl_hn_link_ack[p] === 1'b1))) begin
        if (forced_acks++ == 0) begin
          fail($sformatf("port %0d: coherence acknowledge %b, link request %b and acknowledge %b under a forced request",
                         p, u_tb.hn_cl_coh_ack[p], u_tb.hn_cl_link_req[p], u_tb.cl_hn_link_ack[p]));
        end
      end
    end
  end

  // Rise of each port's own request after its link comes up
  longint     coh_req_rise [NUM_CPORTS];
  cport_vec_t coh_req_prev = '0;

  always @(posedge u_tb.clk) if (selected) begin
    for (int p = 0; p < NUM_CPORTS; p++) begin
      if (cluster_coh_req[p] === 1'b1 && !coh_req_prev[p]) coh_req_rise[p] = longint'(cycle);
    end
    coh_req_prev <= cluster_coh_req;
  end

  // A request held on the given ports while their links are down: the home shows its
  // level and stays DOWN
  task automatic force_while_down(cport_vec_t ports, string when);
    forced = ports;
    force u_tb.cl_hn_coh_req = cluster_coh_req | forced;
    for (int p = 0; p < NUM_CPORTS; p++) begin
      logic [31:0] status;
      bit          slverr;
      if (!ports[p]) continue;
      u_tb.apb_read(16'(PORT_STATUS_BASE + PORT_STRIDE * p), status, slverr);
      if (slverr || status[4] !== 1'b1 || status[1] !== 1'b0 || status[10:8] !== 3'(COH_DOWN)) begin
        fail($sformatf("%s, port %0d: PORT_STATUS 0x%08h under a forced request while the link is down",
                       when, p, status));
      end
    end
    u_tb.wait_cycles(8);
    release u_tb.cl_hn_coh_req;
    forced = '0;
  endtask

  // Each entry request goes in the first cycle after its link is up, and the port's
  // first request goes in the first cycle that its entry and credits allow
  task automatic check_entry(cport_vec_t ports, string when);
    for (int p = 0; p < NUM_CPORTS; p++) begin
      longint allowed;
      if (!ports[p]) continue;
      allowed = (first_credit_cycle[p] > coh_in_cycle[p] ? first_credit_cycle[p] : coh_in_cycle[p]) + 1;
      $display("%s, port %0d: link up at %0d, entry requested at %0d, in domain at %0d, first request at %0d",
               when, p, link_up_cycle[p], coh_req_rise[p], coh_in_cycle[p], first_send_cycle[p]);
      if (coh_req_rise[p] < link_up_cycle[p] || coh_req_rise[p] > link_up_cycle[p] + 1) begin
        fail($sformatf("%s, port %0d: entry requested at %0d, not in the first cycle of the link at %0d",
                       when, p, coh_req_rise[p], link_up_cycle[p]));
      end
      if (first_send_cycle[p] != allowed) begin
        fail($sformatf("%s, port %0d: first request at %0d, the entry allowed it at %0d", when, p,
                       first_send_cycle[p], allowed));
      end
    end
  endtask

  initial if (selected) begin
    int unsigned in_flight;
    int unsigned victim_port;
    longint unsigned limit;

    foreach (coh_req_rise[p]) coh_req_rise[p] = -1;
    pool_random(2048, 0);
    cfg_issue_percent = 40;
    cfg_snoop_delay_max = 6;
    cfg_credit_delay_max = 4;
    cfg_coh_delay_min = 0;
    cfg_coh_delay_max = 0;
    u_tb.set_timeout(4 * INIT_CYCLES + 6 * TRAFFIC_CYCLES + 80000);

    // First reset. reset_home returns on the first edge after rst_n rises, and the
    // logic leaves reset on the next, so the force below starts in the first cycle.
    u_tb.reset_home(5);
    @(posedge u_tb.clk);
    #1;
    force_while_down('1, "first reset");
    u_tb.wait_links(INIT_CYCLES + 3000);
    check_entry('1, "after the first reset");

    // Reset of the home in mid-traffic, with every port in the domain
    for (int p = 0; p < NUM_CPORTS; p++) cfg_traffic[p] = 1'b1;
    u_tb.wait_cycles(TRAFFIC_CYCLES);
    in_flight = 0;
    for (int p = 0; p < NUM_CPORTS; p++) in_flight += outstanding[p];
    $display("tb_top_reset_coh: home reset at cycle %0d with %0d requests in flight", cycle, in_flight);
    if (in_flight == 0) fail("no request in flight at the home reset");
    u_tb.reset_home(7);
    @(posedge u_tb.clk);
    #1;
    force_while_down('1, "home reset in mid-traffic");
    u_tb.wait_links(INIT_CYCLES + 3000);
    check_entry('1, "after the home reset in mid-traffic");
    u_tb.wait_cycles(TRAFFIC_CYCLES);

    // Reset of one cluster alone: it leaves the domain and drops its acknowledge, and
    // its request is forced from the first cycle after the home lowers its link request
    victim_port = 0;
    cfg_want_link[victim_port] = 1'b0;
    limit = cycle + 20000;
    while (u_tb.hn_cl_link_req[victim_port] !== 1'b0 && cycle < limit) @(posedge u_tb.clk);
    if (u_tb.hn_cl_link_req[victim_port] !== 1'b0) fail("the link request of the leaving port did not fall");
    #1;
    force_while_down(cport_vec_t'(1) << victim_port, "cluster reset");
    cfg_want_link[victim_port] = 1'b1;
    u_tb.wait_links(3000);
    check_entry(cport_vec_t'(1) << victim_port, "after the cluster reset");
    u_tb.wait_cycles(TRAFFIC_CYCLES);

    u_tb.quiesce(300, 40000);
    u_tb.check_protocol_errors();
    u_tb.exit_all(40000);
    u_tb.quiesce(300, 40000);
    u_tb.check_final_memory();
    u_tb.report_figures("tb_top_reset_coh");
    u_tb.finish_test("tb_top_reset_coh");
  end

endmodule
