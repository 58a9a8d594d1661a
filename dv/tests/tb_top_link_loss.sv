// A cluster drops its link acknowledge with requests, snoops and a write-back outstanding.
module tb_top_link_loss;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam int unsigned REG_IRQ_STATUS = 16'h0010;
  localparam int unsigned REG_PERR_INFO = 16'h40;
  localparam int unsigned PERR_LINK = 9;
  localparam int unsigned CHANNEL_LINK = 3;
  localparam int unsigned IRQ_PERR = 2;
  localparam int unsigned DROPPER = 1;
  localparam int unsigned READER = 0;
  localparam int unsigned WB_LINE = 300;  // outside the hot lines

  localparam int unsigned OWNED_LINE = 301;

  // Runs when +test names this module
  bit selected = test_selected("tb_top_link_loss");
  // +link_loss_answered: the dropper's read of a line the reader owns has had its snoop
  // answered, and its data is still on the way, when the link falls
  bit answered_case = $test$plusargs("link_loss_answered");
  bit arm_drop = 1'b0;
  int owner_htag = -1;
  longint answer_cycle = -1;
  int unsigned outstanding_at_drop = 0;

  // The snoop of the owned line is taken before the reader can answer it
  always @(negedge u_tb.clk) if (selected && answered_case && arm_drop) begin
    if (owner_htag < 0 && u_tb.g_cluster[READER].u_cluster.hn_cl_snp_valid === 1'b1
        && line_of(u_tb.g_cluster[READER].u_cluster.hn_cl_snp.addr) == pool_line[OWNED_LINE]) begin
      owner_htag = int'(u_tb.g_cluster[READER].u_cluster.hn_cl_snp.htag);
    end
    if (owner_htag >= 0 && u_tb.g_cluster[READER].u_cluster.cl_hn_rsp_valid === 1'b1
        && u_tb.g_cluster[READER].u_cluster.cl_hn_rsp.kind == RSPI_SNP_RESP
        && int'(u_tb.g_cluster[READER].u_cluster.cl_hn_rsp.htag) == owner_htag) begin
      cfg_drop_link[DROPPER] = 1'b1;
      arm_drop = 1'b0;
      answer_cycle = longint'(cycle);
      outstanding_at_drop = outstanding[DROPPER];
    end
  end

  // SNOOPS OF A DROPPED REQUEST ANSWERED BEFORE THE DROP
  initial if (selected && answered_case) begin
    logic [31:0] info;
    logic [31:0] message;
    logic [31:0] count;
    bit          slverr;
    longint      limit;
    int          placed_before;

    // Random requests keep off the owned line, so the dropper's read alone snoops it at the reader
    pool_random(512, 0);
    cfg_random_lines = OWNED_LINE;
    cfg_issue_percent = 30;
    for (int p = 0; p < NUM_CPORTS; p++) cfg_max_outstanding[p] = 8;
    u_tb.set_timeout(INIT_CYCLES + 200000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);
    for (int p = 0; p < NUM_CPORTS; p++) cfg_traffic[p] = 1'b1;
    u_tb.wait_cycles(1500);

    // The reader owns the line dirty, and the dropper has nothing outstanding
    directed[READER].push_back('{op: D_READ_UNIQUE, index: OWNED_LINE});
    directed[READER].push_back('{op: D_STORE, index: OWNED_LINE});
    limit = longint'(cycle) + 20000;
    while (line_state[READER][OWNED_LINE] != LS_M && longint'(cycle) < limit) @(posedge u_tb.clk);
    cfg_traffic[DROPPER] = 1'b0;
    while (outstanding[DROPPER] != 0 && longint'(cycle) < limit) @(posedge u_tb.clk);
    if (longint'(cycle) >= limit || line_state[READER][OWNED_LINE] != LS_M) begin
      fail("setup: the reader does not own the line, or the dropper is busy");
    end

    // The link falls at the edge that takes the reader's answer to the read's snoop
    placed_before = ihn_model_dropped_placed();
    arm_drop = 1'b1;
    directed[DROPPER].push_back('{op: D_READ_SHARED, index: OWNED_LINE});
    while (arm_drop && longint'(cycle) < limit) @(posedge u_tb.clk);
    if (arm_drop) begin
      arm_drop = 1'b0;
      fail($sformatf("setup: port %0d never answered a snoop of line 0x%0h", READER, pool_line[OWNED_LINE]));
    end
    $display("cycle %0d: port %0d drops its link as port %0d answers htag 0x%02h", answer_cycle + 1,
             DROPPER, READER, owner_htag);
    if (outstanding_at_drop != 1) begin
      fail($sformatf("setup: port %0d had %0d requests outstanding at its drop, expected its read alone",
                     DROPPER, outstanding_at_drop));
    end
    cfg_random_lines = 0;
    cfg_traffic[READER] = 1'b1;
    for (int p = 0; p < NUM_CPORTS; p++) cfg_traffic[p] = (p != DROPPER);
    u_tb.wait_cycles(2000);
    u_tb.quiesce(300, 40000);
    foreach (dropped_lines[i]) restart_dropped_line(dropped_lines[i]);
    u_tb.wait_links(20000);
    if (ihn_model_dropped_placed() == placed_before) begin
      fail($sformatf("the model placed no dropped request by its snoops (htag 0x%02h)", owner_htag));
    end

    u_tb.apb_read(16'(16'h1000 + 16'h100 * DROPPER + REG_PERR_INFO), info, slverr);
    u_tb.apb_read(16'(16'h1000 + 16'h100 * DROPPER + REG_PERR_INFO + 4), message, slverr);
    u_tb.apb_read(16'(16'h1000 + 16'h100 * DROPPER + REG_PERR_INFO + 8), count, slverr);
    if (info[0] !== 1'b1 || info[7:4] !== 4'(PERR_LINK) || count !== 32'd1) begin
      fail($sformatf("port %0d PERR_INFO 0x%08h PERR_MSG 0x%08h PERR_COUNT %0d, expected one LINK error",
                     DROPPER, info, message, count));
    end
    u_tb.apb_write(16'(16'h1000 + 16'h100 * DROPPER + REG_PERR_INFO), 32'h1, slverr);

    for (int p = 0; p < NUM_CPORTS; p++) cfg_traffic[p] = 1'b1;
    u_tb.wait_cycles(3000);
    u_tb.quiesce(300, 40000);
    u_tb.check_filter(24);
    u_tb.check_protocol_errors();
    u_tb.exit_all(40000);
    u_tb.quiesce(300, 40000);
    u_tb.check_final_memory();
    u_tb.report_figures("tb_top_link_loss");
    u_tb.finish_test("tb_top_link_loss");
  end

  // DROP WITH A WRITE-BACK AND A HELD SNOOP
  initial if (selected && !answered_case) begin
    logic [31:0] info;
    logic [31:0] message;
    logic [31:0] count;
    logic [31:0] irq;
    bit          slverr;
    longint      limit;
    int          others_before [NUM_CPORTS];
    int unsigned snoops_before;

    pool_random(512, 0);
    cfg_issue_percent = 30;
    for (int p = 0; p < NUM_CPORTS; p++) cfg_max_outstanding[p] = 8;
    u_tb.set_timeout(INIT_CYCLES + 200000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);
    for (int p = 0; p < NUM_CPORTS; p++) cfg_traffic[p] = 1'b1;
    u_tb.wait_cycles(1500);

    // A dirty line whose write-back will wait for its go-ahead behind another port's read
    directed[DROPPER].push_back('{op: D_READ_UNIQUE, index: WB_LINE});
    directed[DROPPER].push_back('{op: D_STORE, index: WB_LINE});
    limit = longint'(cycle) + 20000;
    while (line_state[DROPPER][WB_LINE] != LS_M && longint'(cycle) < limit) @(posedge u_tb.clk);
    // Every snoop to the dropper is held from here on. The reader first finishes its own
    // requests, which could wait on those snoops and keep its read from being sent, and the
    // wait for the read's snoop must not take another line's snoop for it.
    cfg_traffic[READER] = 1'b0;
    while (outstanding[READER] != 0 && longint'(cycle) < limit) @(posedge u_tb.clk);
    snoop_hold[DROPPER] = 1000000;
    snoops_before = snoops_to_line[DROPPER].exists(WB_LINE) ? snoops_to_line[DROPPER][WB_LINE] : 0;
    directed[READER].push_back('{op: D_READ_SHARED, index: WB_LINE});
    while (!(snoops_to_line[DROPPER].exists(WB_LINE) && snoops_to_line[DROPPER][WB_LINE] != snoops_before &&
             pending_snoop_htag[DROPPER] >= 0) && longint'(cycle) < limit) begin
      @(posedge u_tb.clk);
    end
    if (longint'(cycle) >= limit) begin
      fail($sformatf("setup: no snoop of line 0x%0h reached port %0d", pool_line[WB_LINE], DROPPER));
    end
    directed[DROPPER].push_back('{op: D_WRITE_BACK, index: WB_LINE});
    u_tb.wait_cycles(60);
    if (line_state[DROPPER][WB_LINE] != LS_WB || outstanding[DROPPER] == 0 ||
        pending_snoop_htag[DROPPER] < 0) begin
      fail($sformatf("setup: port %0d holds line 0x%0h in %s with %0d requests outstanding and snoop %0d held",
                     DROPPER, pool_line[WB_LINE], line_state[DROPPER][WB_LINE].name(),
                     outstanding[DROPPER], pending_snoop_htag[DROPPER]));
    end
    $display("cycle %0d: port %0d drops its link with %0d requests outstanding", cycle, DROPPER,
             outstanding[DROPPER]);
    foreach (others_before[p]) others_before[p] = stat_grants[p];
    cfg_drop_link[DROPPER] = 1'b1;
    @(posedge u_tb.clk);
    @(posedge u_tb.clk);
    snoop_hold[DROPPER] = 0;
    cfg_traffic[READER] = 1'b1;

    // Every other port goes on working, and the dropper relinks and re-enters
    u_tb.wait_cycles(3000);
    for (int p = 0; p < NUM_CPORTS; p++) begin
      if (p != DROPPER && stat_grants[p] == others_before[p]) begin
        fail($sformatf("port %0d made no progress after port %0d dropped its link", p, DROPPER));
      end
    end
    u_tb.quiesce(300, 40000);
    foreach (dropped_lines[i]) restart_dropped_line(dropped_lines[i]);
    u_tb.wait_links(20000);
    if (link_up_cycle[DROPPER] <= link_drop_cycle[DROPPER]) begin
      fail($sformatf("port %0d did not relink after its drop", DROPPER));
    end

    // The drop is recorded as a LINK protocol error of the port
    u_tb.apb_read(16'(16'h1000 + 16'h100 * DROPPER + REG_PERR_INFO), info, slverr);
    u_tb.apb_read(16'(16'h1000 + 16'h100 * DROPPER + REG_PERR_INFO + 4), message, slverr);
    u_tb.apb_read(16'(16'h1000 + 16'h100 * DROPPER + REG_PERR_INFO + 8), count, slverr);
    u_tb.apb_read(REG_IRQ_STATUS, irq, slverr);
    if (info[0] !== 1'b1 || info[7:4] !== 4'(PERR_LINK) || message[14:12] !== 3'(CHANNEL_LINK) ||
        count !== 32'd1 || irq[IRQ_PERR] !== 1'b1) begin
      fail($sformatf("port %0d PERR_INFO 0x%08h PERR_MSG 0x%08h PERR_COUNT %0d IRQ_STATUS 0x%02h, expected one LINK error on the link channel",
                     DROPPER, info, message, count, irq));
    end
    u_tb.apb_write(16'(16'h1000 + 16'h100 * DROPPER + REG_PERR_INFO), 32'h1, slverr);

    // Traffic from every port again, the dropper included
    for (int p = 0; p < NUM_CPORTS; p++) cfg_traffic[p] = 1'b1;
    u_tb.wait_cycles(3000);
    u_tb.quiesce(300, 40000);
    u_tb.check_filter(24);
    u_tb.check_protocol_errors();
    u_tb.exit_all(40000);
    u_tb.quiesce(300, 40000);
    u_tb.check_final_memory();
    u_tb.report_figures("tb_top_link_loss");
    u_tb.finish_test("tb_top_link_loss");
  end

endmodule
