// Reset, link and coherence entry on every port, then one read miss and one write per port.
module tb_top_smoke;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam logic [31:0] ID_VALUE = 32'h4948_0100;

  // Runs when +test names this module
  bit selected = test_selected("tb_top_smoke");

  function automatic logic [31:0] build0();
    return {8'd16, 8'(NUM_TRK), 4'd0, 4'(NUM_SLICES), 4'(NUM_IOPORTS), 4'(NUM_CPORTS)};
  endfunction

  function automatic logic [31:0] build1();
    return {8'd0, 8'(TAG_W), 16'(NUM_SETS)};
  endfunction

  task automatic expect_reg(logic [15:0] addr, logic [31:0] expected, string name);
    logic [31:0] value;
    bit slverr;
    u_tb.apb_read(addr, value, slverr);
    if (slverr || value !== expected) begin
      fail($sformatf("%s reads 0x%08h%s, expected 0x%08h", name, value, slverr ? " with PSLVERR" : "",
                     expected));
    end
  endtask

  initial if (selected) begin
    logic [31:0] value;
    bit          slverr;
    longint      release_cycle;
    int          lines[NUM_CPORTS];

    pool_random(256, 0);
    cfg_issue_percent = 0;
    cfg_mem_backpressure = 1'b0;
    u_tb.set_timeout(INIT_CYCLES + 30000);
    u_tb.reset_home(10);
    release_cycle = longint'(cycle);

    // Registers are served during init
    expect_reg(16'h0000, ID_VALUE, "ID");
    expect_reg(16'h0004, build0(), "BUILD0");
    expect_reg(16'h0008, build1(), "BUILD1");
    u_tb.apb_read(16'h000C, value, slverr);
    if (slverr || value[0] !== 1'b0) begin
      fail($sformatf("STATUS 0x%08h during init, INIT_DONE must be clear", value));
    end
    u_tb.check_tables();

    // Refused accesses: a debug read before init is done, an unmapped address
    u_tb.apb_write(16'h0040, 32'h0, slverr);
    if (!slverr) fail("debug read accepted before INIT_DONE");
    u_tb.apb_read(16'h0FF0, value, slverr);
    if (!slverr) fail("read of unmapped address 0x0FF0 completed without PSLVERR");

    // Links, coherence entry and the first access the link allows
    u_tb.wait_links(INIT_CYCLES + 3000);
    expect_reg(16'h000C, 32'h1, "STATUS after init");
    for (int p = 0; p < NUM_CPORTS; p++) begin
      longint allowed;
      u_tb.apb_read(16'(16'h1000 + 16'h100 * p), value, slverr);
      if (slverr || value[1:0] !== 2'b11 || value[10:8] !== 3'd3) begin
        fail($sformatf("port %0d PORT_STATUS 0x%08h, expected link up, in domain, state IN", p,
                       value));
      end
      allowed = (first_credit_cycle[p] > coh_in_cycle[p] ? first_credit_cycle[p] : coh_in_cycle[p]) + 1;
      $display("port %0d: link request %0d cycles after reset, link up at %0d, first request credit %0d, in domain %0d, first request %0d (first allowed %0d)",
               p, u_tb.link_req_rise[p] - release_cycle, link_up_cycle[p], first_credit_cycle[p],
               coh_in_cycle[p], first_send_cycle[p], allowed);
      if (first_send_cycle[p] != allowed) begin
        fail($sformatf("port %0d: first request at cycle %0d, the link allowed it at %0d", p,
                       first_send_cycle[p], allowed));
      end
    end

    u_tb.check_protocol_errors();

    // Link and coherence events raise their interrupt causes; the line follows the enables
    u_tb.apb_read(16'h0010, value, slverr);
    if (slverr || value[6:5] !== 2'b11) fail($sformatf("IRQ_STATUS 0x%08h after link and entry", value));
    if (u_tb.hn_irq !== 1'b0) fail("interrupt high with every cause disabled");
    u_tb.apb_write(16'h0014, 32'h20, slverr);
    u_tb.wait_cycles(2);
    if (u_tb.hn_irq !== 1'b1) fail("interrupt low with LINK pending and enabled");
    u_tb.apb_write(16'h0010, 32'h60, slverr);
    u_tb.wait_cycles(2);
    if (u_tb.hn_irq !== 1'b0) fail("interrupt still high after LINK was cleared");
    u_tb.apb_write(16'h0014, 32'h0, slverr);

    // A table write while the port is in the domain is refused and changes nothing
    u_tb.apb_write(16'h1010, 32'h0, slverr);
    if (!slverr) fail("POLICY write to port 0 in the domain completed without PSLVERR");
    u_tb.check_tables();

    // The eager read of every port is a miss; wait for its data
    u_tb.quiesce(200, 5000);
    for (int p = 0; p < NUM_CPORTS; p++) begin
      if (stat_grants[p] != 1) begin
        fail($sformatf("port %0d: %0d grants for its first read miss", p, stat_grants[p]));
      end
    end

    // A unique read, a store and a write-back per port, then a read of that line by the next port
    for (int p = 0; p < NUM_CPORTS; p++) begin
      lines[p] = 16 + p;
      directed[p].push_back('{op: D_READ_UNIQUE, index: lines[p]});
    end
    u_tb.quiesce(100, 5000);
    for (int p = 0; p < NUM_CPORTS; p++) begin
      directed[p].push_back('{op: D_STORE, index: lines[p]});
      directed[p].push_back('{op: D_WRITE_BACK, index: lines[p]});
    end
    u_tb.quiesce(100, 5000);
    for (int p = 0; p < NUM_CPORTS; p++) begin
      directed[(p+1)%NUM_CPORTS].push_back('{op: D_READ_SHARED, index: lines[p]});
    end
    u_tb.quiesce(100, 5000);
    u_tb.check_filter(16);
    u_tb.check_protocol_errors();
    u_tb.check_counters();

    // Every cluster leaves the domain, so memory must hold every last write
    u_tb.exit_all(5000);
    u_tb.quiesce(100, 5000);
    u_tb.check_final_memory();
    u_tb.report_figures("tb_top_smoke");
    u_tb.finish_test("tb_top_smoke");
  end

endmodule
