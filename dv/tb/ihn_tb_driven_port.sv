// A caching port, by default the last, driven by a test in place of its cluster model, beside filler traffic of the other ports.
module ihn_tb_driven_port
  import ihn_pkg::*;
  import ihn_tb_pkg::*;
#(
    parameter int unsigned PORT = NUM_CPORTS - 1,
    parameter int unsigned SLICE = 1,  // slice of the fillers and of the admission check
    parameter int unsigned FILL_FIRST = 0,  // pool index of the first filler line
    parameter int unsigned ADMIT_LATENCY = 400,
    parameter int unsigned SNP_DEPTH = 0,  // credits granted at every link up
    parameter int unsigned RSP_DEPTH = 4,
    parameter int unsigned DAT_DEPTH = 0
) (
    input bit enable
);

  localparam int unsigned NUM_OTHERS = NUM_CPORTS - 1;
  localparam logic [15:0] REG_IRQ_STATUS = 16'h0010;
  localparam logic [15:0] REG_QOS_RESERVE = 16'h0020;
  localparam int unsigned REG_PERR_INFO = 16'h40;
  localparam int unsigned REG_PERR_MSG = 16'h44;
  localparam int unsigned REG_PERR_COUNT = 16'h48;
  localparam int unsigned CHANNEL_REQ = 0;
  localparam int unsigned IRQ_PERR = 2;

  // Class 3 holds back half the trackers, so class 0 is retried once half are busy
  localparam int unsigned HELD_BACK = NUM_TRK / 2;
  localparam logic [31:0] QOS_RESERVE_VALUE = 32'(HELD_BACK) << 24;

  // DRIVE
  logic        drive_ack = 1'b0;
  logic        drive_coh = 1'b0;
  logic        drive_req_valid = 1'b0;
  native_req_t drive_req = '0;
  logic        drive_rsp_valid = 1'b0;
  rsp_in_t     drive_rsp = '0;
  logic        drive_snp_credit = 1'b0;
  logic        drive_rsp_credit = 1'b0;
  logic        drive_dat_credit = 1'b0;

  bit          session = 1'b0;  // both link levels were high at the last edge
  int unsigned req_credits = 0;
  int unsigned rsp_out_credits = 0;  // inbound RSP credits granted by the home
  int unsigned grants [3] = '{default: 0};  // SNP, RSP and DAT credits still to grant
  bit          hold_rsp_credits = 1'b0;  // RSP credits owed are kept back while set
  int          acks [$];  // home tags owed a COMP_ACK

  typedef struct {
    native_rsp_msg_t msg;
    longint          cycle;
  } seen_rsp_t;

  seen_rsp_t   rsp_seen [$];
  int unsigned beats [int];  // data beats per txn
  int unsigned dat_seen = 0;
  int unsigned snp_seen = 0;

  // BURST WITHOUT CREDIT
  // While armed, the fillers go one a cycle while the port holds a REQ credit, and the last
  // request goes in the first cycle in which it holds none
  bit          burst_armed = 1'b0;
  native_req_t burst_fillers [$];
  native_req_t burst_last = '0;
  int unsigned burst_sent = 0;  // fillers sent
  longint      burst_last_cycle = -1;  // cycle of the last request at the port
  logic        burst_req_valid = 1'b0;
  native_req_t burst_req = '0;

  // Requests of the send task and of the burst, which never overlap
  logic        req_valid_out;
  native_req_t req_out;

  assign req_valid_out = drive_req_valid | burst_req_valid;
  assign req_out = burst_req_valid ? burst_req : drive_req;

  // The other caching ports, in order
  function automatic int unsigned other_port(int unsigned index);
    return index < PORT ? index : index + 1;
  endfunction

  // The cluster model keeps its own link down and is told that the home may send to the port
  task automatic take_port();
    cfg_want_link[PORT] = 1'b0;
    cfg_want_coh[PORT] = 1'b0;
    force u_tb.g_cluster[PORT].u_cluster.cl_hn_link_ack = drive_ack;
    force u_tb.g_cluster[PORT].u_cluster.cl_hn_coh_req = drive_coh;
    force u_tb.g_cluster[PORT].u_cluster.cl_hn_req_valid = req_valid_out;
    force u_tb.g_cluster[PORT].u_cluster.cl_hn_req = req_out;
    force u_tb.g_cluster[PORT].u_cluster.cl_hn_rsp_valid = drive_rsp_valid;
    force u_tb.g_cluster[PORT].u_cluster.cl_hn_rsp = drive_rsp;
    force u_tb.g_cluster[PORT].u_cluster.cl_hn_snp_credit = drive_snp_credit;
    force u_tb.g_cluster[PORT].u_cluster.cl_hn_rsp_credit = drive_rsp_credit;
    force u_tb.g_cluster[PORT].u_cluster.cl_hn_dat_credit = drive_dat_credit;
    link_drop_cycle[PORT] = 64'h7FFF_FFFF_FFFF_FFFF;
  endtask

  always @(posedge u_tb.clk) if (enable) begin
    bit up;
    up = (drive_ack === 1'b1 && u_tb.hn_cl_link_req[PORT] === 1'b1);
    drive_snp_credit <= 1'b0;
    drive_rsp_credit <= 1'b0;
    drive_dat_credit <= 1'b0;
    drive_rsp_valid <= 1'b0;

    if (up && !session) grants = '{SNP_DEPTH, RSP_DEPTH, DAT_DEPTH};
    if (!up) begin
      req_credits = 0;
      rsp_out_credits = 0;
      grants = '{default: 0};
      acks.delete();
    end
    session = up;

    if (up) begin
      if (u_tb.hn_cl_req_credit[PORT] === 1'b1) req_credits++;
      if (u_tb.hn_cl_rsp_credit[PORT] === 1'b1) rsp_out_credits++;
      if (u_tb.hn_cl_snp_valid[PORT] === 1'b1) snp_seen++;
      if (u_tb.hn_cl_rsp_valid[PORT] === 1'b1) begin
        rsp_seen.push_back('{msg: u_tb.hn_cl_rsp[PORT], cycle: longint'(cycle)});
        grants[1]++;
      end
      if (u_tb.hn_cl_dat_valid[PORT] === 1'b1) begin
        int txn;
        txn = int'(u_tb.hn_cl_dat[PORT].txn);
        beats[txn] = beats.exists(txn) ? beats[txn] + 1 : 1;
        if (beats[txn] == 2) acks.push_back(int'(u_tb.hn_cl_dat[PORT].htag));
        dat_seen++;
        grants[2]++;
      end

      // One credit per channel and cycle, and the COMP_ACKs owed
      if (grants[0] != 0) begin
        drive_snp_credit <= 1'b1;
        grants[0]--;
      end
      if (grants[1] != 0 && !hold_rsp_credits) begin
        drive_rsp_credit <= 1'b1;
        grants[1]--;
      end
      if (grants[2] != 0) begin
        drive_dat_credit <= 1'b1;
        grants[2]--;
      end
      if (acks.size() != 0 && rsp_out_credits != 0) begin
        drive_rsp_valid <= 1'b1;
        drive_rsp <= '{
            kind: RSPI_COMP_ACK,
            htag: htag_t'(acks.pop_front()),
            had_line: 1'b0,
            data: 1'b0,
            dirty: 1'b0,
            keep: 1'b0
        };
        rsp_out_credits--;
      end

      // Burst, ending with a request sent while the port holds no REQ credit
      burst_req_valid <= 1'b0;
      if (burst_armed && req_credits == 0) begin
        burst_req_valid <= 1'b1;
        burst_req <= burst_last;
        burst_last_cycle = longint'(cycle) + 1;
        burst_armed = 1'b0;
      end else if (burst_armed && burst_fillers.size() != 0) begin
        burst_req_valid <= 1'b1;
        burst_req <= burst_fillers.pop_front();
        req_credits--;
        burst_sent++;
      end
    end else begin
      burst_req_valid <= 1'b0;
    end
  end

  task automatic start_burst(native_req_t fillers[$], native_req_t last);
    burst_fillers = fillers;
    burst_last = last;
    burst_sent = 0;
    burst_last_cycle = -1;
    burst_armed = 1'b1;
  endtask

  // REQUESTS AND ANSWERS
  function automatic native_req_t line_request(int unsigned native_op, line_addr_t line,
                                               logic [TXN_W-1:0] txn, bit granted);
    return '{
        opcode: native_op_t'(native_op),
        addr: addr_t'({line, 6'b0}),
        txn: txn_t'(txn),
        qos: qos_t'(0),
        granted: granted,
        size: 3'd6,
        amo: AMO_SWAP
    };
  endfunction

  task automatic send(native_req_t request, string what);
    longint limit;
    limit = longint'(cycle) + 200;
    while (!(session && req_credits != 0) && longint'(cycle) < limit) @(posedge u_tb.clk);
    if (!(session && req_credits != 0)) begin
      fail($sformatf("setup: %s: port %0d holds no REQ credit", what, PORT));
      return;
    end
    req_credits--;
    drive_req_valid <= 1'b1;
    drive_req <= request;
    @(posedge u_tb.clk);
    drive_req_valid <= 1'b0;
  endtask

  // First answer of a kind for a txn at or after index from of rsp_seen, or -1
  function automatic int find_rsp(int from, rsp_out_e kind, int txn);
    for (int i = from; i < rsp_seen.size(); i++) begin
      if (rsp_seen[i].msg.kind == kind && (kind == RSPO_CREDIT || int'(rsp_seen[i].msg.txn) == txn)) return i;
    end
    return -1;
  endfunction

  task automatic wait_rsp(int from, rsp_out_e kind, int txn, longint timeout, output int found);
    longint limit;
    limit = longint'(cycle) + timeout;
    found = find_rsp(from, kind, txn);
    while (found < 0 && longint'(cycle) < limit) begin
      @(posedge u_tb.clk);
      found = find_rsp(from, kind, txn);
    end
  endtask

  // The link is up with every REQ credit of the home
  task automatic wait_session(longint limit);
    while (!(session && req_credits == HOME_CREDITS) && longint'(cycle) < limit) @(posedge u_tb.clk);
  endtask

  // LINK AND DOMAIN
  task automatic bring_link_up(longint timeout);
    longint limit;
    limit = longint'(cycle) + timeout;
    while (u_tb.hn_cl_link_req[PORT] !== 1'b1 && longint'(cycle) < limit) @(posedge u_tb.clk);
    drive_ack <= 1'b1;
    wait_session(limit);
    if (!session) begin
      fail($sformatf("setup: port %0d link not up within %0d cycles", PORT, timeout));
    end
  endtask

  task automatic set_coherence(bit enter, longint timeout);
    longint limit;
    limit = longint'(cycle) + timeout;
    drive_coh <= enter;
    do @(posedge u_tb.clk); while (u_tb.hn_cl_coh_ack[PORT] !== enter && longint'(cycle) < limit);
    if (u_tb.hn_cl_coh_ack[PORT] !== enter) begin
      fail($sformatf("setup: port %0d coherence acknowledge not %b within %0d cycles", PORT,
                     enter, timeout));
    end
  endtask

  // SETUP AND RECORDS
  // Reset with the port taken and the class 3 reservation set
  task automatic start_home(longint timeout);
    bit slverr;
    cfg_eager_first = 1'b0;
    cfg_issue_percent = 0;
    cfg_rx_delay_max = 0;
    take_port();
    u_tb.set_timeout(timeout);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);
    u_tb.apb_write(REG_QOS_RESERVE, QOS_RESERVE_VALUE, slverr);
    if (slverr) fail("setup: QOS_RESERVE write refused");
  endtask

  function automatic logic [15:0] port_reg(int unsigned offset);
    return 16'(16'h1000 + 16'h100 * PORT + offset);
  endfunction

  task automatic read_perr(output logic [31:0] info, output logic [31:0] message,
                           output logic [31:0] count, output logic [31:0] irq);
    bit slverr;
    u_tb.apb_read(port_reg(REG_PERR_INFO), info, slverr);
    u_tb.apb_read(port_reg(REG_PERR_MSG), message, slverr);
    u_tb.apb_read(port_reg(REG_PERR_COUNT), count, slverr);
    u_tb.apb_read(REG_IRQ_STATUS, irq, slverr);
  endtask

  task automatic clear_perr(logic [31:0] irq_clear);
    bit slverr;
    u_tb.apb_write(port_reg(REG_PERR_INFO), 32'h1, slverr);
    u_tb.apb_write(REG_IRQ_STATUS, irq_clear, slverr);
  endtask

  // The first error's record and the count, then the record and the interrupts in irq_clear
  // are cleared
  task automatic expect_record(string what, int unsigned kind, int unsigned opcode,
                               logic [TXN_W-1:0] txn, int unsigned expected_count,
                               int unsigned channel = CHANNEL_REQ,
                               logic [31:0] irq_clear = 32'h7F);
    logic [31:0] info;
    logic [31:0] message;
    logic [31:0] count;
    logic [31:0] irq;
    logic [31:0] expected_message;
    read_perr(info, message, count, irq);
    expected_message = {17'b0, 3'(channel), 4'(opcode), 8'(txn)};
    $display("cycle %0d: %s: PERR_INFO 0x%08h PERR_MSG 0x%08h PERR_COUNT %0d", cycle, what, info,
             message, count);
    if (info !== {24'b0, 4'(kind), 4'b0001} || message !== expected_message ||
        count !== 32'(expected_count) || irq[IRQ_PERR] !== 1'b1) begin
      fail($sformatf("%s: port %0d PERR_INFO 0x%08h PERR_MSG 0x%08h PERR_COUNT %0d IRQ_STATUS 0x%02h, expected 0x%08h, 0x%08h, %0d and the PERR interrupt",
                     what, PORT, info, message, count, irq, {24'b0, 4'(kind), 4'b0001},
                     expected_message, expected_count));
    end
    clear_perr(irq_clear);
  endtask

  // With quick set only PERR_INFO and PERR_COUNT are read, and only a record found is
  // cleared. Otherwise the record and every interrupt are cleared after the check.
  task automatic expect_no_record(string what, bit quick = 1'b0);
    logic [31:0] info;
    logic [31:0] message;
    logic [31:0] count;
    logic [31:0] irq;
    bit          slverr;
    if (quick) begin
      u_tb.apb_read(port_reg(REG_PERR_INFO), info, slverr);
      u_tb.apb_read(port_reg(REG_PERR_COUNT), count, slverr);
    end else begin
      read_perr(info, message, count, irq);
    end
    if (info[0] !== 1'b0 || count !== 32'd0) begin
      fail($sformatf("%s: port %0d PERR_INFO 0x%08h%s PERR_COUNT %0d, expected no protocol error",
                     what, PORT, info, quick ? "" : $sformatf(" PERR_MSG 0x%08h", message), count));
      if (quick) u_tb.apb_write(port_reg(REG_PERR_INFO), 32'h1, slverr);
    end
    if (!quick) clear_perr(32'h7F);
  endtask

  // FILLERS ON THE OTHER PORTS
  task automatic fill_slice(int unsigned count, int unsigned qos, int unsigned latency);
    longint limit;
    bit     pending;
    cfg_mem_latency = latency;
    cfg_qos_percent = '{default: 0};
    cfg_qos_percent[qos] = 100;
    for (int i = 0; i < count; i++) begin
      directed[other_port(i % NUM_OTHERS)].push_back('{op: D_READ_ONCE, index: FILL_FIRST + i});
    end
    limit = longint'(cycle) + 2000;
    do begin
      @(posedge u_tb.clk);
      pending = 1'b0;
      for (int p = 0; p < NUM_OTHERS; p++) if (directed[other_port(p)].size() != 0) pending = 1'b1;
    end while (pending && longint'(cycle) < limit);
    if (pending) fail("setup: the fillers were not sent within 2000 cycles");
    u_tb.wait_cycles(40);
  endtask

  // Exactly HELD_BACK class 0 requests are taken while no reservation is held, and the one
  // after them is retried
  task automatic check_admission(string what);
    int unsigned retries_before;
    int unsigned retries;
    retries_before = 0;
    for (int p = 0; p < NUM_OTHERS; p++) retries_before += stat_retries[other_port(p)];
    fill_slice(HELD_BACK + 1, 0, ADMIT_LATENCY);
    u_tb.wait_cycles(100);
    retries = 0;
    for (int p = 0; p < NUM_OTHERS; p++) retries += stat_retries[other_port(p)];
    retries -= retries_before;
    $display("cycle %0d: %s: %0d class 0 READ_ONCEs to idle slice %0d, %0d retried", cycle, what,
             HELD_BACK + 1, SLICE, retries);
    if (retries != 1) begin
      fail($sformatf("%s: %0d of %0d class 0 READ_ONCEs to idle slice %0d retried, expected exactly 1 with %0d of %0d trackers held back and no reservation held",
                     what, retries, HELD_BACK + 1, SLICE, HELD_BACK, NUM_TRK));
    end
    u_tb.quiesce(50, 20000);
  endtask

endmodule
