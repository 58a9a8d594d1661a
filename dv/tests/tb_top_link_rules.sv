// Link handshake rules at one caching port: the request held through the exit sweep of a loss, the first cycle of a link, and PORT_STATUS.
module tb_top_link_rules;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam logic [15:0] REG_IRQ_STATUS = 16'h0010;
  localparam int unsigned REG_PORT_STATUS = 16'h00;
  localparam int unsigned REG_PERR_INFO = 16'h40;
  localparam int unsigned REG_PERR_MSG = 16'h44;
  localparam int unsigned REG_PERR_COUNT = 16'h48;
  localparam int unsigned PERR_DOMAIN = 2;
  localparam int unsigned PERR_CREDIT = 4;
  localparam int unsigned PERR_LINK = 9;
  localparam int unsigned CHANNEL_REQ = 0;
  localparam int unsigned CHANNEL_LINK = 3;
  localparam int unsigned IRQ_PERR = 2;
  localparam logic [2:0] COH_DOWN = 3'd0;
  localparam logic [31:0] STATUS_REQ_ONLY = 32'h0000_0004;  // link request high, all else low
  localparam logic [31:0] STATUS_IN = 32'h0000_033F;  // link up, port IN, every level high
  localparam logic [31:0] STATUS_COH_ACK = 32'h0000_0020;

  // The port whose link is lost, and the port that the test drives itself
  localparam int unsigned LOSER = NUM_CPORTS - 1;
  localparam int unsigned DRIVEN = NUM_CPORTS - 1;
  localparam logic [TXN_W-1:0] FIRST_TXN = 8'hA5;
  localparam logic [TXN_W-1:0] SECOND_TXN = 8'h3C;
  localparam logic [TXN_W-1:0] CLEAN_TXN = 8'h5A;
  // Lines outside every pool, which no cluster model holds
  localparam line_addr_t OUTSIDE_LINE = 34'h2_0000_0040;
  localparam line_addr_t OTHER_LINE = 34'h2_0000_1080;

  // Runs when +test names this module; +link_case=NAME picks the case
  bit selected = test_selected("tb_top_link_rules");
  string link_case = "";
  initial void'($value$plusargs("link_case=%s", link_case));

  function automatic logic [15:0] port_reg(int port, int unsigned offset);
    return 16'(16'h1000 + 16'h100 * port + offset);
  endfunction

  // PERR record of a port and the PERR interrupt bit, cleared after the read
  task automatic expect_perr(int port, int unsigned kind, int unsigned channel, string what,
                             bit check_opcode = 1'b0, int unsigned opcode = 0);
    logic [31:0] info;
    logic [31:0] message;
    logic [31:0] count;
    logic [31:0] irq;
    bit          slverr;
    u_tb.apb_read(port_reg(port, REG_PERR_INFO), info, slverr);
    u_tb.apb_read(port_reg(port, REG_PERR_MSG), message, slverr);
    u_tb.apb_read(port_reg(port, REG_PERR_COUNT), count, slverr);
    u_tb.apb_read(REG_IRQ_STATUS, irq, slverr);
    $display("cycle %0d: %s: port %0d PERR_INFO 0x%08h PERR_MSG 0x%08h PERR_COUNT %0d IRQ_STATUS 0x%02h",
             cycle, what, port, info, message, count, irq);
    if (info !== {24'b0, 4'(kind), 4'b0001} || message[14:12] !== 3'(channel) ||
        (check_opcode && message[11:8] !== 4'(opcode)) ||
        count !== 32'd1 || irq[IRQ_PERR] !== 1'b1) begin
      fail($sformatf("%s: port %0d PERR_INFO 0x%08h PERR_MSG 0x%08h PERR_COUNT %0d IRQ_STATUS 0x%02h, expected one error of kind %0d on channel %0d%s and the PERR interrupt",
                     what, port, info, message, count, irq, kind, channel,
                     check_opcode ? $sformatf(" with opcode %0d", opcode) : ""));
    end
    u_tb.apb_write(port_reg(port, REG_PERR_INFO), 32'h1, slverr);
    u_tb.apb_write(REG_IRQ_STATUS, 32'(1 << IRQ_PERR), slverr);
  endtask

  task automatic expect_status(int port, logic [31:0] expected, string what);
    logic [31:0] value;
    bit          slverr;
    u_tb.apb_read(port_reg(port, REG_PORT_STATUS), value, slverr);
    if (slverr || value !== expected) begin
      fail($sformatf("%s: port %0d PORT_STATUS 0x%08h, expected 0x%08h (link request %b, acknowledge %b)",
                     what, port, value, expected, u_tb.hn_cl_link_req[port], u_tb.cl_hn_link_ack[port]));
    end
  endtask

  // LINK LEVELS OF THE LOSING PORT
  bit     watch_link = 1'b0;
  longint ack_fall = -1;
  longint req_fall = -1;
  longint req_rise = -1;
  logic   coh_ack_at_fall;

  // The cluster lowers its acknowledge alone, and its coherence request at the edge after
  // it sees the link request low. Its model drops both at once, so the request is held.
  bit     holding_coh = 1'b0;

  always @(negedge u_tb.clk) if (selected && watch_link) begin
    if (holding_coh && req_fall >= 0 && longint'(cycle) > req_fall) begin
      force u_tb.g_cluster[LOSER].u_cluster.cl_hn_coh_req = 1'b0;
      release u_tb.g_cluster[LOSER].u_cluster.cl_hn_coh_req;
      holding_coh = 1'b0;
    end
    if (ack_fall < 0 && u_tb.cl_hn_link_ack[LOSER] !== 1'b1) begin
      ack_fall = longint'(cycle);
      coh_ack_at_fall = u_tb.hn_cl_coh_ack[LOSER];
    end
    if (ack_fall >= 0 && req_fall < 0 && u_tb.hn_cl_link_req[LOSER] !== 1'b1) begin
      req_fall = longint'(cycle);
    end else if (req_fall >= 0 && req_rise < 0 && u_tb.hn_cl_link_req[LOSER] === 1'b1) begin
      req_rise = longint'(cycle);
    end
  end

  // REQUEST HELD THROUGH THE SWEEP OF A LOSS
  // The cluster drops its acknowledge while its port is IN, or ENTERING, with nothing
  // outstanding, and raises it again as soon as it sees the request high
  typedef struct {
    logic [31:0] value;
    longint      access;  // cycle of the access phase
  } status_read_t;

  task automatic hold_case(bit entering);
    status_read_t reads[$];
    logic [31:0]  value;
    bit           slverr;
    longint       limit;
    longint       sweep_end;
    int unsigned  inconsistent;
    int unsigned  transitions;
    bit           previous_disagrees;
    int unsigned  held_reads;
    string        what;

    what = entering ? "loss in ENTERING" : "loss in IN";
    pool_random(64, 0);
    cfg_eager_first = 1'b0;
    cfg_link_delay_max = 0;
    if (entering) cfg_want_coh[LOSER] = 1'b0;
    u_tb.set_timeout(INIT_CYCLES + 12 * NUM_SETS + 20000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);
    u_tb.quiesce(20, 2000);
    u_tb.apb_write(REG_IRQ_STATUS, 32'h7F, slverr);

    // The acknowledge falls in the domain
    watch_link = 1'b1;
    if (entering) begin
      cfg_want_coh[LOSER] = 1'b1;
      limit = longint'(cycle) + 200;
      while (u_tb.cl_hn_coh_req[LOSER] !== 1'b1 && longint'(cycle) < limit) @(negedge u_tb.clk);
      if (u_tb.cl_hn_coh_req[LOSER] !== 1'b1) fail($sformatf("setup: port %0d never asked to enter", LOSER));
      // The home takes the entry request at the next edge, and the acknowledge is low
      // from the one after, so the loss meets the port ENTERING
      if (u_tb.hn_cl_coh_ack[LOSER] !== 1'b0) fail($sformatf("setup: port %0d already IN", LOSER));
    end else begin
      @(negedge u_tb.clk);
    end
    force u_tb.g_cluster[LOSER].u_cluster.cl_hn_coh_req = 1'b1;
    holding_coh = 1'b1;
    cfg_drop_link[LOSER] = 1'b1;

    // PORT_STATUS until the port is IN again
    limit = longint'(cycle) + 10 * NUM_SETS + 6000;
    do begin
      u_tb.apb_read(port_reg(LOSER, REG_PORT_STATUS), value, slverr);
      reads.push_back('{value: value, access: longint'(cycle)});
    end while (!(link_up[LOSER] && coh_state[LOSER] == CS_IN) && longint'(cycle) < limit);
    watch_link = 1'b0;
    if (!(link_up[LOSER] && coh_state[LOSER] == CS_IN)) begin
      fail($sformatf("%s: port %0d is not IN again within %0d cycles", what, LOSER, 10 * NUM_SETS + 6000));
    end
    $display("cycle %0d: %s: acknowledge low from cycle %0d, request low from %0d, high again in %0d",
             cycle, what, ack_fall, req_fall, req_rise);

    if (coh_ack_at_fall !== !entering) begin
      fail($sformatf("setup: coherence acknowledge %b when the link acknowledge fell, the port was not %s",
                     coh_ack_at_fall, entering ? "ENTERING" : "IN"));
    end

    // The request falls in the next cycle and stays low through the whole sweep
    if (req_fall != ack_fall + 1) begin
      fail($sformatf("%s: the acknowledge is low from cycle %0d, the request from %0d, expected %0d",
                     what, ack_fall, req_fall, ack_fall + 1));
    end
    if (req_rise < 0 || req_rise - req_fall < longint'(NUM_SETS)) begin
      fail($sformatf("%s: link request low for %0d cycles (cycles %0d to %0d), shorter than the %0d sets of the sweep",
                     what, req_rise - req_fall, req_fall, req_rise - 1, NUM_SETS));
    end
    sweep_end = exit_sweep_end(LOSER, ack_fall, what);
    if (sweep_end >= 0 && req_rise >= 0 && req_rise <= sweep_end) begin
      fail($sformatf("%s: link request high again in cycle %0d, before the sweep ended in cycle %0d",
                     what, req_rise, sweep_end));
    end

    // LINK_UP is set exactly when COH_STATE is not DOWN. The specification gives the status
    // fields no latency, so one read that disagrees is taken as a transition and only shown,
    // and two reads in a row fail. Reads inside the hold show the link down, both levels low.
    inconsistent = 0;
    transitions = 0;
    previous_disagrees = 1'b0;
    held_reads = 0;
    foreach (reads[i]) begin
      logic [31:0] status;
      bit          disagree;
      status = reads[i].value;
      disagree = (status[0] === 1'b1) != (status[10:8] !== COH_DOWN);
      if (disagree && i > 0 && previous_disagrees) begin
        if (inconsistent++ < 4) begin
          fail($sformatf("%s: PORT_STATUS 0x%08h read in cycle %0d shows LINK_UP %b with COH_STATE %0d, as the read before it did",
                         what, status, reads[i].access, status[0], status[10:8]));
        end
      end else if (disagree) begin
        transitions++;
        $display("cycle %0d: %s: PORT_STATUS 0x%08h read in cycle %0d shows LINK_UP %b with COH_STATE %0d",
                 cycle, what, status, reads[i].access, status[0], status[10:8]);
      end
      previous_disagrees = disagree;
      if (req_rise >= 0 && reads[i].access - 1 >= req_fall + 2 && reads[i].access <= req_rise - 2) begin
        held_reads++;
        if ((status & ~STATUS_COH_ACK) !== 32'h0 && held_reads <= 4) begin
          fail($sformatf("%s: PORT_STATUS 0x%08h read in cycle %0d while the link request is held low",
                         what, status, reads[i].access));
        end
      end
    end
    $display("cycle %0d: %s: %0d PORT_STATUS reads, %0d of them inside the hold, %0d single reads with LINK_UP and COH_STATE apart",
             cycle, what, reads.size(), held_reads, transitions);
    expect_status(LOSER, STATUS_IN, $sformatf("%s, port IN again", what));
    expect_perr(LOSER, PERR_LINK, CHANNEL_LINK, what);

    u_tb.quiesce(50, 10000);
    u_tb.check_protocol_errors();
  endtask

  // PORT DRIVEN BY THE TEST
  // The cluster model of the port keeps its link down, and the test drives the port's
  // acknowledge, requests and response credits in its place. The model is told that the
  // home may send to the port, which it takes as a link of its own otherwise.
  logic        drive_ack = 1'b0;
  logic        drive_req_valid = 1'b0;
  native_req_t drive_req = '0;
  logic        drive_rsp_credit = 1'b0;

  bit              watch_out = 1'b0;
  native_rsp_msg_t rsp_seen [$];
  int unsigned     dat_seen = 0;
  int unsigned     snp_seen = 0;
  int unsigned     req_credits = 0;

  always @(posedge u_tb.clk) if (selected && watch_out) begin
    if (u_tb.hn_cl_rsp_valid[DRIVEN] === 1'b1) rsp_seen.push_back(u_tb.hn_cl_rsp[DRIVEN]);
    if (u_tb.hn_cl_dat_valid[DRIVEN] === 1'b1) dat_seen++;
    if (u_tb.hn_cl_snp_valid[DRIVEN] === 1'b1) snp_seen++;
    if (u_tb.hn_cl_req_credit[DRIVEN] === 1'b1) req_credits++;
  end

  function automatic native_req_t request_of(int native_op, line_addr_t line, logic [TXN_W-1:0] txn);
    return '{
        opcode: native_op_t'(native_op),
        addr: addr_t'({line, 6'b0}),
        txn: txn_t'(txn),
        qos: qos_t'(0),
        granted: 1'b0,
        size: 3'd6,
        amo: AMO_SWAP
    };
  endfunction

  task automatic take_port();
    force u_tb.g_cluster[DRIVEN].u_cluster.cl_hn_link_ack = drive_ack;
    force u_tb.g_cluster[DRIVEN].u_cluster.cl_hn_req_valid = drive_req_valid;
    force u_tb.g_cluster[DRIVEN].u_cluster.cl_hn_req = drive_req;
    force u_tb.g_cluster[DRIVEN].u_cluster.cl_hn_rsp_credit = drive_rsp_credit;
    link_drop_cycle[DRIVEN] = 64'h7FFF_FFFF_FFFF_FFFF;
  endtask

  task automatic wait_request(logic level, string what);
    longint limit;
    limit = longint'(cycle) + INIT_CYCLES + 4000;
    do @(posedge u_tb.clk); while (u_tb.hn_cl_link_req[DRIVEN] !== level && longint'(cycle) < limit);
    if (u_tb.hn_cl_link_req[DRIVEN] !== level) begin
      fail($sformatf("%s: port %0d link request not %b within %0d cycles", what, DRIVEN, level,
                     INIT_CYCLES + 4000));
    end
  endtask

  // A message with no credit is dropped and recorded; the first cycle's credit pulses count
  task automatic first_case();
    int unsigned clean_op;
    bit          slverr;
    bit          credit_in_first;
    longint      first_cycle;
    longint      limit;

    clean_op = CPORT_IS_MEI[DRIVEN] ? MEI_CLEAN : MESI_CLEAN;
    pool_random(64, 0);
    cfg_eager_first = 1'b0;
    cfg_want_link[DRIVEN] = 1'b0;
    take_port();
    u_tb.set_timeout(INIT_CYCLES + 30000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);
    wait_request(1'b1, "first link");
    u_tb.apb_write(REG_IRQ_STATUS, 32'h7F, slverr);

    // Acknowledge, READ_SHARED and one RSP credit in the first cycle of the link
    @(posedge u_tb.clk);
    first_cycle = longint'(cycle) + 1;
    drive_ack <= 1'b1;
    drive_req_valid <= 1'b1;
    drive_req <= request_of(CPORT_IS_MEI[DRIVEN] ? MEI_RD : MESI_RD_SHARED, OUTSIDE_LINE, FIRST_TXN);
    drive_rsp_credit <= 1'b1;
    watch_out = 1'b1;
    @(posedge u_tb.clk);
    drive_req_valid <= 1'b0;
    drive_rsp_credit <= 1'b0;
    $display("cycle %0d: port %0d: acknowledge and READ_SHARED txn 0x%02h in cycle %0d, the first of the link",
             cycle, DRIVEN, FIRST_TXN, first_cycle);

    // CLEAN_SHARED on the home's first REQ credit, answered on the first cycle's RSP credit
    limit = longint'(cycle) + 200;
    while (req_credits == 0 && longint'(cycle) < limit) @(posedge u_tb.clk);
    if (req_credits == 0) fail($sformatf("port %0d: no REQ credit within 200 cycles of the link", DRIVEN));
    drive_req_valid <= 1'b1;
    drive_req <= request_of(clean_op, OTHER_LINE, CLEAN_TXN);
    @(posedge u_tb.clk);
    drive_req_valid <= 1'b0;
    limit = longint'(cycle) + 2000;
    while (rsp_seen.size() == 0 && longint'(cycle) < limit) @(posedge u_tb.clk);
    u_tb.wait_cycles(200);
    if (rsp_seen.size() != 1 || rsp_seen[0].kind != RSPO_COMP || rsp_seen[0].txn != CLEAN_TXN ||
        dat_seen != 0 || snp_seen != 0) begin
      fail($sformatf("port %0d: %0d responses (the first of kind %0d for txn 0x%02h), %0d data beats and %0d snoops, expected only COMP for CLEAN_SHARED txn 0x%02h on the RSP credit of the first cycle",
                     DRIVEN, rsp_seen.size(), rsp_seen.size() != 0 ? int'(rsp_seen[0].kind) : -1,
                     rsp_seen.size() != 0 ? int'(rsp_seen[0].txn) : -1, dat_seen, snp_seen, CLEAN_TXN));
    end
    expect_perr(DRIVEN, PERR_CREDIT, CHANNEL_REQ, "READ_SHARED in the first cycle of the link", 1'b1, 0);

    // The same message one cycle later, after a new link
    @(posedge u_tb.clk);
    drive_ack <= 1'b0;
    wait_request(1'b0, "acknowledge dropped");
    wait_request(1'b1, "second link");
    rsp_seen.delete();
    dat_seen = 0;
    snp_seen = 0;
    first_cycle = longint'(cycle) + 1;
    drive_ack <= 1'b1;
    drive_rsp_credit <= 1'b1;
    @(posedge u_tb.clk);
    credit_in_first = (u_tb.hn_cl_req_credit[DRIVEN] === 1'b1);
    drive_rsp_credit <= 1'b0;
    drive_req_valid <= 1'b1;
    drive_req <= request_of(CPORT_IS_MEI[DRIVEN] ? MEI_RD : MESI_RD_SHARED, OUTSIDE_LINE, SECOND_TXN);
    @(posedge u_tb.clk);
    drive_req_valid <= 1'b0;
    $display("cycle %0d: port %0d: READ_SHARED txn 0x%02h in cycle %0d, the second of the link, REQ credit in the first: %b",
             cycle, DRIVEN, SECOND_TXN, first_cycle + 1, credit_in_first);
    u_tb.wait_cycles(300);
    if (!credit_in_first) begin
      if (rsp_seen.size() != 0 || dat_seen != 0 || snp_seen != 0) begin
        fail($sformatf("port %0d: %0d responses, %0d data beats and %0d snoops for a request sent without a credit",
                       DRIVEN, rsp_seen.size(), dat_seen, snp_seen));
      end
      expect_perr(DRIVEN, PERR_CREDIT, CHANNEL_REQ, "READ_SHARED in the second cycle of the link", 1'b1, 0);
    end else begin
      // The home granted a credit in the first cycle, so the request is legal and refused
      // because the port is outside the domain
      if (rsp_seen.size() != 1 || rsp_seen[0].kind != RSPO_ERR || rsp_seen[0].txn != SECOND_TXN) begin
        fail($sformatf("port %0d: %0d responses to a READ_SHARED from outside the domain, expected ERR",
                       DRIVEN, rsp_seen.size()));
      end
      expect_perr(DRIVEN, PERR_DOMAIN, CHANNEL_REQ, "READ_SHARED in the second cycle of the link");
    end
    watch_out = 1'b0;

    u_tb.quiesce(50, 10000);
    u_tb.check_protocol_errors();
  endtask

  // PORT_STATUS BEFORE AND AFTER THE LINK
  task automatic status_case();
    longint limit;
    bit     all_high;
    pool_random(64, 0);
    cfg_eager_first = 1'b0;
    for (int p = 0; p < NUM_CPORTS; p++) cfg_want_link[p] = 1'b0;
    u_tb.set_timeout(INIT_CYCLES + 20000);
    u_tb.reset_home(5);
    limit = longint'(cycle) + INIT_CYCLES + 4000;
    do begin
      @(posedge u_tb.clk);
      all_high = (u_tb.hn_cl_link_req === '1);
    end while (!all_high && longint'(cycle) < limit);
    if (!all_high) fail($sformatf("link requests %b after init", u_tb.hn_cl_link_req));
    for (int p = 0; p < NUM_CPORTS; p++) begin
      expect_status(p, STATUS_REQ_ONLY, "after init, acknowledge low");
    end
    for (int p = 0; p < NUM_CPORTS; p++) cfg_want_link[p] = 1'b1;
    u_tb.wait_links(3000);
    u_tb.wait_cycles(4);
    for (int p = 0; p < NUM_CPORTS; p++) begin
      expect_status(p, STATUS_IN, "link up, port IN");
    end
    u_tb.quiesce(50, 10000);
    u_tb.check_protocol_errors();
  endtask

  initial if (selected) begin
    case (link_case)
      "hold": hold_case(1'b0);
      "hold_entering": hold_case(1'b1);
      "first": first_case();
      "status": status_case();
      default: fail($sformatf("+link_case=%s names no case", link_case));
    endcase
    u_tb.finish_test("tb_top_link_rules");
  end

endmodule
