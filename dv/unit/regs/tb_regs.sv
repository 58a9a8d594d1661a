// Unit test of the register block: APB access, table protection, coherence handshake and records.
module tb_regs;
  import ihn_pkg::*;

  localparam int unsigned MAX_REPORTS = 20;
  localparam int unsigned WATCHDOG_CYCLES = 200000;
  localparam logic LARGE = (NUM_CPORTS == 6);

  // Register map, as software sees it
  localparam logic [15:0] ID = 16'h0000;
  localparam logic [15:0] BUILD0 = 16'h0004;
  localparam logic [15:0] BUILD1 = 16'h0008;
  localparam logic [15:0] STATUS = 16'h000C;
  localparam logic [15:0] IRQ_STATUS = 16'h0010;
  localparam logic [15:0] IRQ_ENABLE = 16'h0014;
  localparam logic [15:0] CNT_CTRL = 16'h0018;
  localparam logic [15:0] QOS_RESERVE = 16'h0020;
  localparam logic [15:0] QOS_AGING = 16'h0024;
  localparam logic [15:0] DBG_CTRL = 16'h0040;
  localparam logic [15:0] DBG_ENTRY = 16'h0044;
  localparam logic [15:0] DBG_ENTRY_CHECK = 16'h0048;
  localparam logic [15:0] DBG_SETSTATE = 16'h004C;
  localparam logic [15:0] LOST_CLEAR = 16'h0050;

  localparam logic [7:0] PORT_STATUS = 8'h00;
  localparam logic [7:0] PORT_INFO = 8'h04;
  localparam logic [7:0] POLICY = 8'h10;
  localparam logic [7:0] GRANT_MAP = 8'h14;
  localparam logic [7:0] SNOOP_MAP = 8'h18;
  localparam logic [7:0] REQ_MAP0 = 8'h20;
  localparam logic [7:0] PERR_INFO = 8'h40;
  localparam logic [7:0] PERR_MSG = 8'h44;
  localparam logic [7:0] PERR_COUNT = 8'h48;
  localparam logic [7:0] EXERR_INFO = 8'h50;
  localparam logic [7:0] EXERR_ADDR_LO = 8'h54;
  localparam logic [7:0] EXERR_ADDR_HI = 8'h58;
  localparam logic [7:0] CNT_REQ = 8'h80;
  localparam logic [7:0] CNT_RETRY = 8'h84;

  localparam logic [7:0] SLICE_STATUS = 8'h00;
  localparam logic [7:0] CE_COUNT = 8'h10;
  localparam logic [7:0] UE_INFO = 8'h14;
  localparam logic [7:0] MERR_INFO = 8'h20;
  localparam logic [7:0] MERR_ADDR_LO = 8'h24;
  localparam logic [7:0] MERR_ADDR_HI = 8'h28;
  localparam logic [7:0] CNT_LOOKUP = 8'h40;

  localparam int unsigned IRQ_CE = 0;
  localparam int unsigned IRQ_UE = 1;
  localparam int unsigned IRQ_PERR = 2;
  localparam int unsigned IRQ_MERR = 3;
  localparam int unsigned IRQ_EXERR = 4;
  localparam int unsigned IRQ_LINK = 5;
  localparam int unsigned IRQ_COH = 6;

  localparam logic [2:0] COH_DOWN = 3'd0;
  localparam logic [2:0] COH_OUT = 3'd1;
  localparam logic [2:0] COH_ENTERING = 3'd2;
  localparam logic [2:0] COH_IN = 3'd3;
  localparam logic [2:0] COH_EXITING = 3'd4;

  // Reset tables by register, in the order PORT_INFO, POLICY, GRANT_MAP, SNOOP_MAP, REQ_MAP0..3
  localparam logic [7:0][31:0] MESI_RESET = {
    32'h0000_0000,
    32'h1B1A_1918,
    32'h1716_1514,
    32'h1312_1110,
    32'h0000_3210,
    32'h0000_7654,
    32'h0000_0009,
    32'h0000_0001
  };
  localparam logic [7:0][31:0] MEI_RESET = {
    32'h0000_0000,
    32'h001B_1A19,
    32'h1817_1615,
    32'h1412_1110,
    32'h0000_2010,
    32'h0000_6504,
    32'h0000_0008,
    32'h0000_0002
  };
  localparam logic [31:0] MEI_NONALLOC_POLICY = 32'h0000_000A;

  // DUT SIGNALS
  logic                          clk = 1'b0;
  logic                          rst_n;
  logic                          apb_hn_psel;
  logic                          apb_hn_penable;
  logic                          apb_hn_pwrite;
  logic         [          15:0] apb_hn_paddr;
  logic         [          31:0] apb_hn_pwdata;
  logic         [           3:0] apb_hn_pstrb;
  logic         [           2:0] apb_hn_pprot;
  logic                          hn_apb_pready;
  logic         [          31:0] hn_apb_prdata;
  logic                          hn_apb_pslverr;
  logic                          hn_irq;
  cport_vec_t                    cl_hn_coh_req;
  cport_vec_t                    hn_cl_coh_ack;
  cport_vec_t                    hn_cl_link_req = '0;
  cport_vec_t                    cl_hn_link_ack = '0;
  logic                          regs_cp_init_done;
  table_t       [NUM_CPORTS-1:0] regs_cp_table;
  cport_vec_t                    regs_cp_in_domain;
  cport_vec_t                    cp_regs_link_up;
  cport_vec_t                    cp_regs_err;
  prot_err_e    [NUM_CPORTS-1:0] cp_regs_err_kind;
  txn_t         [NUM_CPORTS-1:0] cp_regs_err_info;
  cport_vec_t                    cp_regs_req;
  cport_vec_t                    port_regs_pending;
  cport_vec_t                    regs_cp_link_hold;
  logic                          regs_io_init_done;
  io_status_t   [NUM_IOPORTS-1:0] io_regs_status;
  slc_cfg_t                      regs_slc_cfg;
  slc_dbg_req_t [NUM_SLICES-1:0] regs_slc_dbg_req;
  logic         [NUM_SLICES-1:0] slc_regs_dbg_ack;
  slc_dbg_rsp_t [NUM_SLICES-1:0] slc_regs_dbg_rsp;
  slc_dbg_req_t [NUM_SLICES-1:0] regs_slc_lost_clr_req;
  logic         [NUM_SLICES-1:0] slc_regs_lost_clr_ack;
  slc_status_t  [NUM_SLICES-1:0] slc_regs_status;

  ihn_regs u_dut (
      .clk                  (clk),
      .rst_n                (rst_n),
      .apb_hn_psel          (apb_hn_psel),
      .apb_hn_penable       (apb_hn_penable),
      .apb_hn_pwrite        (apb_hn_pwrite),
      .apb_hn_paddr         (apb_hn_paddr),
      .apb_hn_pwdata        (apb_hn_pwdata),
      .apb_hn_pstrb         (apb_hn_pstrb),
      .apb_hn_pprot         (apb_hn_pprot),
      .hn_apb_pready        (hn_apb_pready),
      .hn_apb_prdata        (hn_apb_prdata),
      .hn_apb_pslverr       (hn_apb_pslverr),
      .hn_irq               (hn_irq),
      .cl_hn_coh_req        (cl_hn_coh_req),
      .hn_cl_coh_ack        (hn_cl_coh_ack),
      .hn_cl_link_req       (hn_cl_link_req),
      .cl_hn_link_ack       (cl_hn_link_ack),
      .regs_cp_init_done    (regs_cp_init_done),
      .regs_cp_table        (regs_cp_table),
      .regs_cp_in_domain    (regs_cp_in_domain),
      .cp_regs_link_up      (cp_regs_link_up),
      .cp_regs_err          (cp_regs_err),
      .cp_regs_err_kind     (cp_regs_err_kind),
      .cp_regs_err_info     (cp_regs_err_info),
      .cp_regs_err_opcode   ('0),
      .cp_regs_err_channel  ('0),
      .port_regs_acks       ('0),
      .cp_regs_req          (cp_regs_req),
      .port_regs_pending    (port_regs_pending),
      .regs_cp_link_hold    (regs_cp_link_hold),
      .regs_io_init_done    (regs_io_init_done),
      .io_regs_status       (io_regs_status),
      .regs_slc_cfg         (regs_slc_cfg),
      .regs_slc_dbg_req     (regs_slc_dbg_req),
      .slc_regs_dbg_ack     (slc_regs_dbg_ack),
      .slc_regs_dbg_rsp     (slc_regs_dbg_rsp),
      .regs_slc_lost_clr_req(regs_slc_lost_clr_req),
      .slc_regs_lost_clr_ack(slc_regs_lost_clr_ack),
      .slc_regs_status      (slc_regs_status)
  );

  always #5 clk = ~clk;

  // REPORTING
  int unsigned errors = 0;

  function automatic void report(string message);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $error("%0t: %s", $time, message);
    end
  endfunction

  task automatic check(string what, logic [31:0] actual, logic [31:0] expected);
    if (actual !== expected) begin
      report($sformatf("%s: %08h, expected %08h", what, actual, expected));
    end
  endtask

  // APB MASTER
  // Setup and access phase each take one cycle, and the next transfer may follow at once.
  task automatic apb(input logic write, input logic [15:0] addr, input logic [31:0] wdata,
                     input logic [3:0] strb, output logic [31:0] rdata, output logic slverr);
    if (clk !== 1'b0) @(negedge clk);
    apb_hn_psel    = 1'b1;
    apb_hn_penable = 1'b0;
    apb_hn_pwrite  = write;
    apb_hn_paddr   = addr;
    apb_hn_pwdata  = write ? wdata : 32'($urandom());
    apb_hn_pstrb   = write ? strb : 4'b0000;
    apb_hn_pprot   = 3'($urandom());
    @(negedge clk);
    apb_hn_penable = 1'b1;
    do begin
      @(posedge clk);
    end while (!hn_apb_pready);
    rdata  = hn_apb_prdata;
    slverr = hn_apb_pslverr;
    @(negedge clk);
    apb_hn_psel    = 1'b0;
    apb_hn_penable = 1'b0;
  endtask

  task automatic write_reg(logic [15:0] addr, logic [31:0] data, logic expect_err = 1'b0,
                           logic [3:0] strb = 4'b1111);
    logic [31:0] rdata;
    logic        slverr;
    apb(1'b1, addr, data, strb, rdata, slverr);
    dbg_accepted += int'(addr == DBG_CTRL && !slverr);
    lost_accepted += int'(addr == LOST_CLEAR && !slverr);
    if (slverr !== expect_err) begin
      report($sformatf("write %04h: PSLVERR %b, expected %b", addr, slverr, expect_err));
    end
  endtask

  task automatic read_reg(logic [15:0] addr, output logic [31:0] data,
                          input logic expect_err = 1'b0);
    logic slverr;
    apb(1'b0, addr, '0, '0, data, slverr);
    if (slverr !== expect_err) begin
      report($sformatf("read %04h: PSLVERR %b, expected %b", addr, slverr, expect_err));
    end
  endtask

  task automatic expect_reg(string what, logic [15:0] addr, logic [31:0] expected);
    logic [31:0] data;
    read_reg(addr, data);
    check($sformatf("%s (%04h)", what, addr), data, expected);
  endtask

  function automatic logic [15:0] port_addr(int unsigned port, logic [7:0] offset);
    return 16'h1000 + 16'(port) * 16'h100 + 16'(offset);
  endfunction

  function automatic logic [15:0] slice_addr(int unsigned slice, logic [7:0] offset);
    return 16'h2000 + 16'(slice) * 16'h100 + 16'(offset);
  endfunction

  // Kind of caching port p: 0 MESI, 1 MEI, 2 MEI with non-allocating reads
  function automatic int unsigned port_type(int unsigned port);
    if (LARGE) begin
      return port < 2 ? 0 : port < 4 ? 1 : 2;
    end
    return port == 0 ? 0 : port == 1 ? 1 : 2;
  endfunction

  function automatic logic [31:0] reset_word(int unsigned port, int unsigned index);
    if (port_type(port) == 0) return MESI_RESET[index];
    if (index == 1 && port_type(port) == 2) return MEI_NONALLOC_POLICY;
    return MEI_RESET[index];
  endfunction

  // SLICE MODEL
  // Debug and lost-flag requests are acknowledged after a random delay, and the
  // debug result follows the acknowledge by another.
  logic         [NUM_SLICES-1:0] dbg_pending;
  logic                          slice_hold = 1'b0;  // leave requests unanswered
  int unsigned                   dbg_delay                                       [NUM_SLICES];
  slc_dbg_rsp_t                  dbg_answer                                      [NUM_SLICES];
  int unsigned                   dbg_served = 0;
  int unsigned                   lost_served = 0;
  slc_dbg_req_t                  last_dbg_req;
  slc_dbg_req_t                  last_lost_req;

  function automatic logic answer_now();
    return !slice_hold && $urandom_range(2) == 0;
  endfunction

  always @(negedge clk) begin
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      slc_regs_dbg_ack[slice] <= 1'b0;
      slc_regs_dbg_rsp[slice] <= '0;
      slc_regs_lost_clr_ack[slice] <= 1'b0;
      if (regs_slc_dbg_req[slice].valid && !dbg_pending[slice] && answer_now()) begin
        slc_regs_dbg_ack[slice] <= 1'b1;
        last_dbg_req = regs_slc_dbg_req[slice];
        dbg_pending[slice] = 1'b1;
        dbg_delay[slice] = $urandom_range(1) ? 0 : $urandom_range(4);
        dbg_answer[slice].valid = 1'b1;
        dbg_answer[slice].entry_code = {$urandom(), $urandom()};
        dbg_answer[slice].state_code = 22'($urandom());
      end
      if (dbg_pending[slice]) begin
        if (dbg_delay[slice] == 0) begin
          slc_regs_dbg_rsp[slice] <= dbg_answer[slice];
          dbg_pending[slice] = 1'b0;
          dbg_served++;
        end else begin
          dbg_delay[slice]--;
        end
      end
      if (regs_slc_lost_clr_req[slice].valid && !slice_hold && $urandom_range(3) == 0) begin
        slc_regs_lost_clr_ack[slice] <= 1'b1;
        last_lost_req = regs_slc_lost_clr_req[slice];
        lost_served++;
      end
    end
  end

  // Operations started, and writes that should have started them
  int unsigned dbg_started = 0;
  int unsigned lost_started = 0;
  int unsigned dbg_accepted = 0;
  int unsigned lost_accepted = 0;
  logic [NUM_SLICES-1:0] dbg_valid_q = '0;
  logic [NUM_SLICES-1:0] lost_valid_q = '0;

  always @(posedge clk) begin
    for (int unsigned slice = 0; slice < NUM_SLICES && rst_n; slice++) begin
      dbg_started += int'(regs_slc_dbg_req[slice].valid && !dbg_valid_q[slice]);
      lost_started += int'(regs_slc_lost_clr_req[slice].valid && !lost_valid_q[slice]);
      dbg_valid_q[slice]  <= regs_slc_dbg_req[slice].valid && !slc_regs_dbg_ack[slice];
      lost_valid_q[slice] <= regs_slc_lost_clr_req[slice].valid && !slc_regs_lost_clr_ack[slice];
    end
  end

  // SLICE SWEEPS
  // Each slice answers a raised sweep bit with sweep_done after its own number of
  // cycles, unless the test holds the sweeps. The sweep bit must never rise while
  // the port is still in the domain.
  int unsigned sweep_cycles[NUM_SLICES];
  int unsigned sweep_age[NUM_SLICES][NUM_CPORTS];
  bit sweep_stall = 1'b0;

  always @(negedge clk) begin
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      for (int unsigned port = 0; port < NUM_CPORTS; port++) begin
        if (rst_n && regs_slc_cfg.sweep[port] && regs_slc_cfg.domain[port]) begin
          report($sformatf("port %0d swept while in the domain", port));
        end
        if (!regs_slc_cfg.sweep[port]) begin
          sweep_age[slice][port] = 0;
        end else if (!sweep_stall) begin
          sweep_age[slice][port]++;
        end
        slc_regs_status[slice].sweep_done[port] = regs_slc_cfg.sweep[port]
            && (sweep_age[slice][port] > sweep_cycles[slice]);
      end
    end
  end

  // STATUS DRIVERS
  task automatic idle_inputs();
    cp_regs_err = '0;
    cp_regs_req = '0;
    port_regs_pending = '0;
    io_regs_status = '0;
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      slc_regs_status[slice].events = '0;
      slc_regs_status[slice].ce = 1'b0;
      slc_regs_status[slice].ce_ways = '0;
      slc_regs_status[slice].ue = 1'b0;
      slc_regs_status[slice].ue_more = 1'b0;
      slc_regs_status[slice].mem_err = 1'b0;
      slc_regs_status[slice].mem_err_write = 1'b0;
      slc_regs_status[slice].mem_err_both = 1'b0;
      slc_regs_status[slice].ack_err_ports = '0;
      slc_regs_status[slice].ack_err_htag = '0;
      slc_regs_status[slice].snp_err_ports = '0;
      slc_regs_status[slice].snp_err_rule = '0;
      slc_regs_status[slice].snp_err_htag = '0;
      slc_regs_status[slice].dat_err = 1'b0;
      slc_regs_status[slice].dat_err_port = '0;
      slc_regs_status[slice].dat_err_htag = '0;
      slc_regs_status[slice].dat_err_kind = '0;
      slc_regs_status[slice].held_err = 1'b0;
      slc_regs_status[slice].held_err_port = '0;
      slc_regs_status[slice].held_err_txn = '0;
      slc_regs_status[slice].held_err_op = OP_READ_SHARED;
      slc_regs_status[slice].resend_err = 1'b0;
      slc_regs_status[slice].resend_err_port = '0;
      slc_regs_status[slice].resend_err_txn = '0;
      slc_regs_status[slice].resend_err_op = OP_READ_SHARED;
      slc_regs_status[slice].exerr = 1'b0;
      slc_regs_status[slice].exerr_count = '0;
    end
  endtask

  // Hold the given inputs for one cycle
  task automatic pulse_cycle();
    @(negedge clk);
    idle_inputs();
  endtask

  // TESTS
  task automatic test_reset_values();
    expect_reg("ID", ID, 32'h4948_0100);
    expect_reg("BUILD0", BUILD0, LARGE ? 32'h1040_0426 : 32'h1020_0213);
    expect_reg("BUILD1", BUILD1, LARGE ? 32'h0016_0400 : 32'h0018_0200);
    expect_reg("STATUS before init", STATUS, 32'h0);
    expect_reg("IRQ_STATUS", IRQ_STATUS, 32'h0);
    expect_reg("IRQ_ENABLE", IRQ_ENABLE, 32'h0);
    expect_reg("CNT_CTRL", CNT_CTRL, 32'h1);
    expect_reg("QOS_RESERVE", QOS_RESERVE, LARGE ? 32'h0402_0200 : 32'h0201_0100);
    expect_reg("QOS_AGING", QOS_AGING, 32'h30);
    expect_reg("DBG_CTRL", DBG_CTRL, 32'h0);
    expect_reg("DBG_ENTRY", DBG_ENTRY, 32'h0);
    expect_reg("DBG_ENTRY_CHECK", DBG_ENTRY_CHECK, 32'h0);
    expect_reg("DBG_SETSTATE", DBG_SETSTATE, 32'h0);
    expect_reg("LOST_CLEAR", LOST_CLEAR, 32'h0);
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (port < NUM_CPORTS) begin
        expect_reg("PORT_INFO", port_addr(port, PORT_INFO), reset_word(port, 0));
        expect_reg("POLICY", port_addr(port, POLICY), reset_word(port, 1));
        expect_reg("GRANT_MAP", port_addr(port, GRANT_MAP), reset_word(port, 2));
        expect_reg("SNOOP_MAP", port_addr(port, SNOOP_MAP), reset_word(port, 3));
        for (int unsigned word = 0; word < 4; word++) begin
          expect_reg("REQ_MAP", port_addr(port, REQ_MAP0 + 8'(4 * word)), reset_word(port, 4 + word
                     ));
        end
        expect_reg("EXERR_INFO", port_addr(port, EXERR_INFO), 32'h0);
      end else begin
        expect_reg("PORT_INFO", port_addr(port, PORT_INFO), 32'h3);
      end
      expect_reg("PORT_STATUS", port_addr(port, PORT_STATUS), 32'h0);
      expect_reg("PERR_INFO", port_addr(port, PERR_INFO), 32'h0);
      expect_reg("PERR_MSG", port_addr(port, PERR_MSG), 32'h0);
      expect_reg("PERR_COUNT", port_addr(port, PERR_COUNT), 32'h0);
      expect_reg("CNT_REQ", port_addr(port, CNT_REQ), 32'h0);
      expect_reg("CNT_RETRY", port_addr(port, CNT_RETRY), 32'h0);
    end
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      expect_reg("SLICE_STATUS", slice_addr(slice, SLICE_STATUS), 32'h0);
      expect_reg("CE_COUNT", slice_addr(slice, CE_COUNT), 32'h0);
      expect_reg("UE_INFO", slice_addr(slice, UE_INFO), 32'h0);
      expect_reg("MERR_INFO", slice_addr(slice, MERR_INFO), 32'h0);
      for (int unsigned n = 0; n < 6; n++) begin
        expect_reg("slice counter", slice_addr(slice, CNT_LOOKUP + 8'(4 * n)), 32'h0);
      end
    end

    // The adapters and slices see the same reset configuration
    for (int unsigned port = 0; port < NUM_CPORTS; port++) begin
      table_t expected;
      expected = reset_table(port_type(port) != 0, port_type(port) == 2);
      if (regs_cp_table[port] !== expected) begin
        report($sformatf("port %0d table output differs from its reset table", port));
      end
      if (regs_slc_cfg.policy[port] !== expected.policy) begin
        report($sformatf("port %0d policy copy differs", port));
      end
    end
    check("domain", 32'(regs_slc_cfg.domain), 32'h0);
    check("age limit", 32'(regs_slc_cfg.age_limit), 32'h30);
    check("reserve 3", 32'(regs_slc_cfg.reserve[3]), NUM_TRK / 16);
    check("reserve 2", 32'(regs_slc_cfg.reserve[2]), NUM_TRK / 32);
    check("reserve 1", 32'(regs_slc_cfg.reserve[1]), NUM_TRK / 32);
    check("reserve 0", 32'(regs_slc_cfg.reserve[0]), 0);
  endtask

  // Addresses that are not mapped, misaligned or written with partial strobes
  task automatic test_unmapped();
    logic [31:0] data;
    read_reg(16'h001C, data, 1'b1);
    read_reg(16'h0054, data, 1'b1);
    read_reg(16'h0100, data, 1'b1);
    read_reg(16'h0002, data, 1'b1);
    read_reg(16'h3000, data, 1'b1);
    read_reg(port_addr(NUM_PORTS, PORT_INFO), data, 1'b1);
    read_reg(slice_addr(NUM_SLICES, SLICE_STATUS), data, 1'b1);
    read_reg(port_addr(0, 8'h1C), data, 1'b1);
    read_reg(port_addr(0, 8'h4C), data, 1'b1);
    read_reg(port_addr(0, 8'h88), data, 1'b1);
    read_reg(slice_addr(0, 8'h58), data, 1'b1);
    read_reg(slice_addr(0, 8'h04), data, 1'b1);
    read_reg(port_addr(NUM_CPORTS, POLICY), data, 1'b1);
    read_reg(port_addr(NUM_CPORTS, EXERR_INFO), data, 1'b1);
    write_reg(port_addr(NUM_CPORTS, POLICY), 32'h1, 1'b1);
    write_reg(port_addr(0, POLICY), 32'h0, 1'b1, 4'b0111);
    write_reg(16'h0026, 32'h0, 1'b1);
    expect_reg("POLICY after refused writes", port_addr(0, POLICY), reset_word(0, 1));
    expect_reg("QOS_AGING after a misaligned write", QOS_AGING, 32'h30);

    // Read-only registers ignore writes without an error
    write_reg(ID, 32'h0);
    expect_reg("ID after a write", ID, 32'h4948_0100);
    write_reg(port_addr(0, PORT_INFO), 32'h3);
    expect_reg("PORT_INFO after a write", port_addr(0, PORT_INFO), reset_word(0, 0));
    write_reg(port_addr(0, EXERR_INFO), 32'hFFFF_FFFF);
    write_reg(slice_addr(0, CNT_LOOKUP), 32'hFFFF_FFFF);
    write_reg(slice_addr(0, CNT_LOOKUP + 8'h10), 32'hFFFF_FFFF);
    expect_reg("counter after a write", slice_addr(0, CNT_LOOKUP), 32'h0);
  endtask

  // Table registers are writable only outside the domain, and the outputs follow
  task automatic test_table_access(int unsigned port);
    logic [31:0] words[8];
    for (int unsigned index = 1; index < 8; index++) begin
      words[index] = $urandom();
    end
    write_reg(port_addr(port, POLICY), words[1]);
    write_reg(port_addr(port, GRANT_MAP), words[2]);
    write_reg(port_addr(port, SNOOP_MAP), words[3]);
    for (int unsigned word = 0; word < 4; word++) begin
      write_reg(port_addr(port, REQ_MAP0 + 8'(4 * word)), words[4+word]);
    end
    expect_reg("POLICY", port_addr(port, POLICY), words[1] & 32'hF);
    expect_reg("GRANT_MAP", port_addr(port, GRANT_MAP), words[2] & 32'h7777);
    expect_reg("SNOOP_MAP", port_addr(port, SNOOP_MAP), words[3] & 32'h3333);
    for (int unsigned word = 0; word < 4; word++) begin
      expect_reg("REQ_MAP", port_addr(port, REQ_MAP0 + 8'(4 * word)),
                 words[4+word] & 32'h1F1F_1F1F);
    end

    // What the adapter and the slices get
    check("can_hold_s", 32'(regs_cp_table[port].policy.can_hold_s), 32'(words[1][0]));
    check("read_nonalloc", 32'(regs_cp_table[port].policy.read_nonalloc), 32'(words[1][1]));
    check("silent_evict", 32'(regs_cp_table[port].policy.silent_evict), 32'(words[1][2]));
    check("unshared_uc", 32'(regs_cp_table[port].policy.unshared_uc), 32'(words[1][3]));
    if (regs_slc_cfg.policy[port] !== regs_cp_table[port].policy) begin
      report("slice policy copy differs from the table");
    end
    for (int unsigned code = 0; code < 4; code++) begin
      check("holdable", 32'(regs_cp_table[port].grantmap[code].holdable), 32'(words[2][4*code+2]));
      check("grant state", 32'(regs_cp_table[port].grantmap[code].state), 32'(words[2][4*code+:2]));
      check("snoop", 32'(regs_cp_table[port].snpmap[code]), 32'(words[3][4*code+:2]));
    end
    for (int unsigned opcode = 0; opcode < NUM_NATIVE_OPS; opcode++) begin
      logic [7:0] entry;
      entry = words[4+opcode/4][8*(opcode%4)+:8];
      check($sformatf("opcode %0d valid", opcode), 32'(regs_cp_table[port].reqmap[opcode].valid),
            32'(entry[4] && entry[3:0] <= 4'd11));
      if (entry[4] && entry[3:0] <= 4'd11) begin
        check($sformatf("opcode %0d op", opcode), 32'(regs_cp_table[port].reqmap[opcode].op),
              32'(entry[3:0]));
      end
    end
  endtask

  task automatic restore_table(int unsigned port);
    write_reg(port_addr(port, POLICY), reset_word(port, 1));
    write_reg(port_addr(port, GRANT_MAP), reset_word(port, 2));
    write_reg(port_addr(port, SNOOP_MAP), reset_word(port, 3));
    for (int unsigned word = 0; word < 4; word++) begin
      write_reg(port_addr(port, REQ_MAP0 + 8'(4 * word)), reset_word(port, 4 + word));
    end
  endtask

  task automatic wait_state(int unsigned port, logic [2:0] state, string what);
    logic [31:0] data;
    int unsigned tries;
    tries = 0;
    do begin
      read_reg(port_addr(port, PORT_STATUS), data);
      tries++;
    end while (data[10:8] != state && tries < 50);
    if (data[10:8] != state) begin
      report($sformatf("port %0d %s: COH_STATE %0d, expected %0d", port, what, data[10:8], state));
    end
  endtask

  task automatic expect_refused_table_write(int unsigned port, string what);
    logic [31:0] before_policy;
    read_reg(port_addr(port, POLICY), before_policy);
    write_reg(port_addr(port, POLICY), ~before_policy, 1'b1);
    write_reg(port_addr(port, REQ_MAP0), 32'h0, 1'b1);
    expect_reg({what, ": POLICY unchanged"}, port_addr(port, POLICY), before_policy);
  endtask

  // Entry and exit, with table writes refused in between
  task automatic test_coherence(int unsigned port);
    logic [31:0] data;

    write_reg(port_addr(port, PERR_INFO), 32'h1);

    // The link levels read as they are driven, whatever the link state
    hn_cl_link_req[port] = 1'b1;
    expect_reg("PORT_STATUS with the request high", port_addr(port, PORT_STATUS), 32'h0000_0004);
    hn_cl_link_req[port] = 1'b0;
    cl_hn_link_ack[port] = 1'b1;
    expect_reg("PORT_STATUS with a stale acknowledge", port_addr(port, PORT_STATUS),
               32'h0000_0008);
    cl_hn_link_ack[port] = 1'b0;
    hn_cl_link_req[port] = 1'b1;

    // Requests while the link is down are ignored
    cl_hn_coh_req[port] = 1'b1;
    repeat (5) @(negedge clk);
    check("domain without link", 32'(regs_cp_in_domain[port]), 32'h0);
    check("ack without link", 32'(hn_cl_coh_ack[port]), 32'h0);
    cl_hn_coh_req[port]   = 1'b0;
    cl_hn_link_ack[port]  = 1'b1;
    cp_regs_link_up[port] = 1'b1;
    wait_state(port, COH_OUT, "link up");
    expect_reg("PORT_STATUS with the link up", port_addr(port, PORT_STATUS), 32'h0000_010D);
    test_table_access(port);
    restore_table(port);

    // Entry: the domain first, then the acknowledge
    @(negedge clk);
    cl_hn_coh_req[port] = 1'b1;
    @(posedge clk);
    #1;
    check("domain after the request", 32'(regs_cp_in_domain[port]), 32'h1);
    check("slice domain", 32'(regs_slc_cfg.domain[port]), 32'h1);
    check("ack with the domain", 32'(hn_cl_coh_ack[port]), 32'h0);
    @(posedge clk);
    #1;
    check("ack after entry", 32'(hn_cl_coh_ack[port]), 32'h1);
    wait_state(port, COH_IN, "entry");
    read_reg(port_addr(port, PORT_STATUS), data);
    check("PORT_STATUS in", data, 32'h0000_033F);
    expect_refused_table_write(port, "in the domain");

    // Exit: the domain at once, the acknowledge after the slices are quiet
    slc_regs_status[0].busy[port] = 1'b1;
    @(negedge clk);
    cl_hn_coh_req[port] = 1'b0;
    @(posedge clk);
    #1;
    @(posedge clk);
    #1;
    check("domain after exit request", 32'(regs_cp_in_domain[port]), 32'h0);
    check("ack while busy", 32'(hn_cl_coh_ack[port]), 32'h1);
    wait_state(port, COH_EXITING, "exit");
    expect_refused_table_write(port, "while exiting");
    repeat (20) @(negedge clk);
    check("ack while still busy", 32'(hn_cl_coh_ack[port]), 32'h1);
    slc_regs_status[0].busy[port] = 1'b0;
    slc_regs_status[NUM_SLICES-1].busy[port] = 1'b1;
    repeat (10) @(negedge clk);
    check("ack while another slice is busy", 32'(hn_cl_coh_ack[port]), 32'h1);
    slc_regs_status[NUM_SLICES-1].busy[port] = 1'b0;
    repeat (2) @(negedge clk);
    check("ack right after busy cleared", 32'(hn_cl_coh_ack[port]), 32'h1);
    repeat (6) @(negedge clk);
    check("ack after the quiet time", 32'(hn_cl_coh_ack[port]), 32'h0);
    wait_state(port, COH_OUT, "after exit");
    expect_reg("PERR_COUNT after a clean entry and exit", port_addr(port, PERR_COUNT), 32'h0);
    write_reg(port_addr(port, POLICY), reset_word(port, 1));
    read_reg(IRQ_STATUS, data);
    check("COH interrupt", 32'(data[IRQ_COH]), 32'h1);
    check("LINK interrupt", 32'(data[IRQ_LINK]), 32'h1);
    write_reg(IRQ_STATUS, 32'h7F);
  endtask

  // A table write whose access phase meets the rise of the coherence request is taken
  task automatic test_write_at_entry(int unsigned port);
    logic [31:0] rdata;
    logic        slverr;
    fork
      apb(1'b1, port_addr(port, POLICY), 32'h0, 4'b1111, rdata, slverr);
      begin
        @(negedge clk);
        cl_hn_coh_req[port] = 1'b1;
      end
    join
    if (slverr) begin
      report("table write in the cycle of the entry request refused");
    end
    expect_reg("POLICY written at entry", port_addr(port, POLICY), 32'h0);
    wait_state(port, COH_IN, "entry after write");
    cl_hn_coh_req[port] = 1'b0;
    wait_state(port, COH_OUT, "exit after write");
    write_reg(port_addr(port, POLICY), reset_word(port, 1));
  endtask

  // Out-of-sequence handshakes and a lost link are protocol errors
  task automatic test_coherence_errors(int unsigned port);
    logic [31:0] data;
    write_reg(port_addr(port, PERR_INFO), 32'h1);

    // A request that falls during ENTERING
    @(negedge clk);
    cl_hn_coh_req[port] = 1'b1;
    @(negedge clk);
    cl_hn_coh_req[port] = 1'b0;
    repeat (12) @(negedge clk);
    wait_state(port, COH_OUT, "after a short request");
    expect_reg("PERR_INFO after a short request", port_addr(port, PERR_INFO), 32'h0000_00A1);
    expect_reg("PERR_MSG after a short request", port_addr(port, PERR_MSG), 32'h0000_4000);

    // A request that rises again during EXITING
    write_reg(port_addr(port, PERR_INFO), 32'h1);
    cl_hn_coh_req[port] = 1'b1;
    wait_state(port, COH_IN, "second entry");
    slc_regs_status[0].busy[port] = 1'b1;
    cl_hn_coh_req[port] = 1'b0;
    wait_state(port, COH_EXITING, "second exit");
    cl_hn_coh_req[port] = 1'b1;
    repeat (3) @(negedge clk);
    slc_regs_status[0].busy[port] = 1'b0;
    wait_state(port, COH_IN, "entry after the early request");
    expect_reg("PERR_COUNT after an early request", port_addr(port, PERR_COUNT), 32'h1);

    // The link falls while the port leaves the domain
    write_reg(port_addr(port, PERR_INFO), 32'h1);
    @(negedge clk);
    cl_hn_coh_req[port] = 1'b0;
    @(negedge clk);
    cp_regs_link_up[port] = 1'b0;
    @(negedge clk);
    cp_regs_link_up[port] = 1'b1;
    cl_hn_coh_req[port]   = 1'b1;
    expect_reg("PERR_INFO after link loss in exit", port_addr(port, PERR_INFO), 32'h0000_0091);
    wait_state(port, COH_IN, "entry after link loss");

    // The link falls in the domain
    write_reg(port_addr(port, PERR_INFO), 32'h1);
    cp_regs_link_up[port] = 1'b0;
    cl_hn_link_ack[port]  = 1'b0;
    hn_cl_link_req[port]  = 1'b0;
    repeat (2) @(negedge clk);
    check("domain after link loss", 32'(regs_cp_in_domain[port]), 32'h0);
    check("ack after link loss", 32'(hn_cl_coh_ack[port]), 32'h0);
    expect_reg("PERR_INFO after link loss", port_addr(port, PERR_INFO), 32'h0000_0091);
    expect_reg("PERR_MSG after link loss", port_addr(port, PERR_MSG), 32'h0000_3000);
    read_reg(port_addr(port, PORT_STATUS), data);
    check("PORT_STATUS after link loss", data, 32'h0000_0010);
    cl_hn_coh_req[port] = 1'b0;
    write_reg(port_addr(port, PERR_INFO), 32'h1);
    write_reg(IRQ_STATUS, 32'h7F);
  endtask

  // Exit waits for every slice's sweep and for busy to clear, then lowers the
  // acknowledge within 16 cycles of the later of the two, and drops the sweep bit.
  task automatic test_exit_sweep(int unsigned port, bit busy_last);
    int unsigned waited;
    cp_regs_link_up[port] = 1'b1;
    wait_state(port, COH_OUT, "link up before the sweep");
    cl_hn_coh_req[port] = 1'b1;
    wait_state(port, COH_IN, "entry before the sweep");
    sweep_stall = 1'b1;
    slc_regs_status[0].busy[port] = 1'b1;
    @(negedge clk);
    cl_hn_coh_req[port] = 1'b0;
    wait_state(port, COH_EXITING, "exit with the sweep held");
    check("sweep bit in EXITING", 32'(regs_slc_cfg.sweep[port]), 32'h1);
    check("domain in EXITING", 32'(regs_slc_cfg.domain[port]), 32'h0);
    if (busy_last) begin
      sweep_stall = 1'b0;
      wait (slc_regs_status[0].sweep_done[port] && slc_regs_status[NUM_SLICES-1].sweep_done[port]);
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
        wait (slc_regs_status[slice].sweep_done[port]);
      end
      repeat (40) @(negedge clk);
      check("ack while busy after the sweep", 32'(hn_cl_coh_ack[port]), 32'h1);
      slc_regs_status[0].busy[port] = 1'b0;
    end else begin
      slc_regs_status[0].busy[port] = 1'b0;
      repeat (40) @(negedge clk);
      check("ack while the sweep runs", 32'(hn_cl_coh_ack[port]), 32'h1);
      check("sweep bit while the sweep runs", 32'(regs_slc_cfg.sweep[port]), 32'h1);
      sweep_stall = 1'b0;
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
        wait (slc_regs_status[slice].sweep_done[port]);
      end
    end
    waited = 0;
    while (hn_cl_coh_ack[port] && waited < 100) begin
      @(negedge clk);
      waited++;
    end
    $display("port %0d: acknowledge fell %0d cycles after the %s", port, waited,
             busy_last ? "last busy" : "last sweep done");
    if (waited > 16) begin
      report($sformatf("port %0d: acknowledge fell %0d cycles after the %s, limit 16", port,
                       waited, busy_last ? "last busy" : "last sweep"));
    end
    @(negedge clk);
    check("sweep bit after exit", 32'(regs_slc_cfg.sweep[port]), 32'h0);
    wait_state(port, COH_OUT, "after the sweep");
    write_reg(IRQ_STATUS, 32'h7F);
  endtask

  // A link lost in the domain leaves it as an exit does, sweeps, records LINK and
  // holds the link down until the sweep is done and no tracker expects a message.
  task automatic test_link_loss_cleanup(int unsigned port);
    cp_regs_link_up[port] = 1'b1;
    wait_state(port, COH_OUT, "link up before link loss");
    write_reg(port_addr(port, PERR_INFO), 32'h1);
    cl_hn_coh_req[port] = 1'b1;
    wait_state(port, COH_IN, "entry before link loss");
    sweep_stall = 1'b1;
    slc_regs_status[NUM_SLICES-1].busy[port] = 1'b1;
    @(negedge clk);
    cp_regs_link_up[port] = 1'b0;
    cl_hn_coh_req[port] = 1'b0;
    repeat (3) @(negedge clk);
    check("domain after link loss", 32'(regs_slc_cfg.domain[port]), 32'h0);
    check("sweep after link loss", 32'(regs_slc_cfg.sweep[port]), 32'h1);
    check("ack after link loss", 32'(hn_cl_coh_ack[port]), 32'h0);
    check("link held after link loss", 32'(regs_cp_link_hold[port]), 32'h1);
    expect_reg("PERR_INFO LINK", port_addr(port, PERR_INFO), 32'h0000_0091);
    sweep_stall = 1'b0;
    repeat (40) @(negedge clk);
    check("link held while busy", 32'(regs_cp_link_hold[port]), 32'h1);
    slc_regs_status[NUM_SLICES-1].busy[port] = 1'b0;
    repeat (16) @(negedge clk);
    check("link free after the cleanup", 32'(regs_cp_link_hold[port]), 32'h0);
    check("sweep bit after the cleanup", 32'(regs_slc_cfg.sweep[port]), 32'h0);
    cp_regs_link_up[port] = 1'b1;
    wait_state(port, COH_OUT, "link up after the cleanup");
    write_reg(port_addr(port, PERR_INFO), 32'h1);
    write_reg(IRQ_STATUS, 32'h7F);
  endtask

  // A link dropped outside the domain records LINK while the port has requests
  // without a tracker, and once more when a slice counts it busy only after
  // the drop. A drop with nothing outstanding records nothing.
  task automatic test_link_pending(int unsigned port);
    cp_regs_link_up[port] = 1'b1;
    wait_state(port, COH_OUT, "link up before the pending drop");
    write_reg(port_addr(port, PERR_INFO), 32'h1);

    // Requests in the adapter or crossbar, or retried
    @(negedge clk);
    port_regs_pending[port] = 1'b1;
    @(negedge clk);
    cp_regs_link_up[port] = 1'b0;
    port_regs_pending[port] = 1'b0;
    repeat (3) @(negedge clk);
    expect_reg("PERR_INFO LINK with requests pending", port_addr(port, PERR_INFO), 32'h0000_0091);
    expect_reg("PERR_COUNT LINK with requests pending", port_addr(port, PERR_COUNT), 32'h1);
    write_reg(port_addr(port, PERR_INFO), 32'h1);
    cp_regs_link_up[port] = 1'b1;
    wait_state(port, COH_OUT, "link up after the pending drop");

    // Nothing outstanding
    @(negedge clk);
    cp_regs_link_up[port] = 1'b0;
    repeat (3) @(negedge clk);
    expect_reg("PERR_INFO after a clean drop", port_addr(port, PERR_INFO), 32'h0);
    cp_regs_link_up[port] = 1'b1;
    wait_state(port, COH_OUT, "link up after the clean drop");

    // A request that reaches its tracker after the drop, counted once
    @(negedge clk);
    cp_regs_link_up[port] = 1'b0;
    repeat (2) @(negedge clk);
    slc_regs_status[0].busy[port] = 1'b1;
    repeat (2) @(negedge clk);
    slc_regs_status[0].busy[port] = 1'b0;
    @(negedge clk);
    slc_regs_status[NUM_SLICES-1].busy[port] = 1'b1;
    @(negedge clk);
    slc_regs_status[NUM_SLICES-1].busy[port] = 1'b0;
    repeat (3) @(negedge clk);
    expect_reg("PERR_INFO LINK seen late", port_addr(port, PERR_INFO), 32'h0000_0091);
    expect_reg("PERR_COUNT LINK seen late", port_addr(port, PERR_COUNT), 32'h1);
    write_reg(port_addr(port, PERR_INFO), 32'h1);
    cp_regs_link_up[port] = 1'b1;
    wait_state(port, COH_OUT, "link up after the late busy");
    write_reg(IRQ_STATUS, 32'h7F);
  endtask

  // A link lost in the domain with nothing outstanding is held down from the
  // cycle in which the loss is seen, and until every slice has swept the port
  task automatic test_link_loss_hold(int unsigned port);
    logic [NUM_SLICES-1:0] swept;
    int unsigned           waited;
    cp_regs_link_up[port] = 1'b1;
    wait_state(port, COH_OUT, "link up before a quiet link loss");
    cl_hn_coh_req[port] = 1'b1;
    wait_state(port, COH_IN, "entry before a quiet link loss");
    sweep_stall = 1'b1;
    @(negedge clk);
    cp_regs_link_up[port] = 1'b0;
    cl_hn_coh_req[port] = 1'b0;
    #1;
    check("link held in the cycle the loss is seen", 32'(regs_cp_link_hold[port]), 32'h1);
    repeat (20) begin
      @(negedge clk);
      check("link held while the sweep waits", 32'(regs_cp_link_hold[port]), 32'h1);
    end
    sweep_stall = 1'b0;
    swept = '0;
    waited = 0;
    while (regs_cp_link_hold[port] && waited < 100) begin
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
        swept[slice] = swept[slice] || slc_regs_status[slice].sweep_done[port];
      end
      @(negedge clk);
      waited++;
    end
    check("link free after the quiet loss", 32'(regs_cp_link_hold[port]), 32'h0);
    check("slices swept before the link was free", 32'(swept), 32'((1 << NUM_SLICES) - 1));
    expect_reg("PERR_INFO after a quiet loss in the domain", port_addr(port, PERR_INFO),
               32'h0000_0091);
    write_reg(port_addr(port, PERR_INFO), 32'h1);
    cp_regs_link_up[port] = 1'b1;
    wait_state(port, COH_OUT, "link up after the quiet loss");
    write_reg(IRQ_STATUS, 32'h7F);
  endtask

  // Exit errors: counts of all slices add up and saturate, the first line is kept
  task automatic test_exit_errors();
    int unsigned port;
    line_addr_t line;
    logic [31:0] data;
    port = $urandom_range(NUM_CPORTS - 1);
    line = line_addr_t'({$urandom(), $urandom()});
    write_reg(IRQ_STATUS, 32'h7F);
    @(negedge clk);
    slc_regs_status[NUM_SLICES-1].exerr = 1'b1;
    slc_regs_status[NUM_SLICES-1].exerr_count[port] = 5'd3;
    slc_regs_status[NUM_SLICES-1].exerr_line = line + 1;
    slc_regs_status[0].exerr = 1'b1;
    slc_regs_status[0].exerr_count[port] = 5'd2;
    slc_regs_status[0].exerr_line = line;
    pulse_cycle();
    slc_regs_status[0].exerr = 1'b1;
    slc_regs_status[0].exerr_count[port] = 5'd16;
    slc_regs_status[0].exerr_line = line + 2;
    pulse_cycle();
    expect_reg("EXERR_INFO", port_addr(port, EXERR_INFO), (32'd21 << 16) | 32'h1);
    expect_reg("EXERR_ADDR_LO", port_addr(port, EXERR_ADDR_LO), 32'(line[25:0]) << 6);
    expect_reg("EXERR_ADDR_HI", port_addr(port, EXERR_ADDR_HI), 32'(line[33:26]));
    expect_reg("EXERR_INFO of another port", port_addr((port + 1) % NUM_CPORTS, EXERR_INFO), 32'h0);
    read_reg(IRQ_STATUS, data);
    check("EXERR interrupt", 32'(data[IRQ_EXERR]), 32'h1);
    for (int unsigned i = 0; i < 4200; i++) begin
      @(negedge clk);
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
        slc_regs_status[slice].exerr = 1'b1;
        slc_regs_status[slice].exerr_count[port] = 5'd16;
      end
    end
    pulse_cycle();
    expect_reg("EXERR_INFO saturated", port_addr(port, EXERR_INFO), 32'hFFFF_0001);
    write_reg(port_addr(port, EXERR_INFO), 32'h1);
    expect_reg("EXERR_INFO cleared", port_addr(port, EXERR_INFO), 32'h0);
    expect_reg("EXERR_ADDR_LO cleared", port_addr(port, EXERR_ADDR_LO), 32'h0);
    write_reg(IRQ_STATUS, 32'h7F);
  endtask

  // Records fed by the newer status fields
  task automatic test_more_records();
    int unsigned port;
    int unsigned other;
    int unsigned io;
    int unsigned slice;
    int unsigned requests;
    addr_t addr;
    port = $urandom_range(NUM_CPORTS - 1);
    other = (port + 1) % NUM_CPORTS;
    io = $urandom_range(NUM_IOPORTS - 1);
    slice = $urandom_range(NUM_SLICES - 1);
    addr = {$urandom(), $urandom()};

    // Tag error of a data beat with its home tag and message kind, and an
    // acknowledge of a second port counted without its message
    write_reg(port_addr(port, PERR_INFO), 32'h1);
    write_reg(port_addr(other, PERR_INFO), 32'h1);
    @(negedge clk);
    slc_regs_status[slice].dat_err = 1'b1;
    slc_regs_status[slice].dat_err_port = port_idx_t'(port);
    slc_regs_status[slice].dat_err_htag = htag_t'(8'hC5);
    slc_regs_status[slice].dat_err_kind = 4'd1;
    slc_regs_status[slice].ack_err_ports = cport_vec_t'(1 << other);
    slc_regs_status[slice].ack_err_htag[other] = htag_t'(8'h2D);
    pulse_cycle();
    expect_reg("PERR_INFO TAG", port_addr(port, PERR_INFO), 32'h0000_0031);
    expect_reg("PERR_MSG TAG", port_addr(port, PERR_MSG), 32'h0000_21C5);
    expect_reg("PERR_COUNT TAG", port_addr(port, PERR_COUNT), 32'h1);
    expect_reg("PERR_COUNT of the other port", port_addr(other, PERR_COUNT), 32'h1);
    expect_reg("PERR_INFO of the other port", port_addr(other, PERR_INFO), 32'h0000_0031);
    expect_reg("PERR_MSG of the other port", port_addr(other, PERR_MSG), 32'h0000_112D);
    write_reg(port_addr(port, PERR_INFO), 32'h1);
    write_reg(port_addr(other, PERR_INFO), 32'h1);

    // An acknowledge, a snoop answer and a data beat of one port in one cycle
    // count three errors, the acknowledge given first
    @(negedge clk);
    slc_regs_status[slice].ack_err_ports = cport_vec_t'(1 << port);
    slc_regs_status[slice].ack_err_htag[port] = htag_t'(8'h17);
    slc_regs_status[slice].snp_err_ports = cport_vec_t'(1 << port);
    slc_regs_status[slice].dat_err = 1'b1;
    slc_regs_status[slice].dat_err_port = port_idx_t'(port);
    pulse_cycle();
    expect_reg("PERR_INFO of three", port_addr(port, PERR_INFO), 32'h0000_0031);
    expect_reg("PERR_MSG of three", port_addr(port, PERR_MSG), 32'h0000_1117);
    expect_reg("PERR_COUNT of three", port_addr(port, PERR_COUNT), 32'h3);
    write_reg(port_addr(port, PERR_INFO), 32'h1);

    // Snoop answer out of rule, with its home tag
    @(negedge clk);
    slc_regs_status[slice].snp_err_ports = cport_vec_t'((1 << port) | (1 << other));
    slc_regs_status[slice].snp_err_rule = cport_vec_t'(1 << port);
    slc_regs_status[slice].snp_err_htag[port] = htag_t'(8'h4A);
    slc_regs_status[slice].snp_err_htag[other] = htag_t'(8'h4B);
    pulse_cycle();
    expect_reg("PERR_INFO SNOOPRSP", port_addr(port, PERR_INFO), 32'h0000_0081);
    expect_reg("PERR_MSG SNOOPRSP", port_addr(port, PERR_MSG), 32'h0000_104A);
    expect_reg("PERR_INFO TAG of the other port", port_addr(other, PERR_INFO), 32'h0000_0031);
    expect_reg("PERR_MSG TAG of the other port", port_addr(other, PERR_MSG), 32'h0000_104B);
    write_reg(port_addr(port, PERR_INFO), 32'h1);
    write_reg(port_addr(other, PERR_INFO), 32'h1);

    // Write from a holder of the line, with its txn and canonical request
    @(negedge clk);
    slc_regs_status[slice].held_err = 1'b1;
    slc_regs_status[slice].held_err_port = port_idx_t'(port);
    slc_regs_status[slice].held_err_txn = txn_t'(8'h33);
    slc_regs_status[slice].held_err_op = OP_ATOMIC;
    pulse_cycle();
    expect_reg("PERR_INFO HELD", port_addr(port, PERR_INFO), 32'h0000_00C1);
    expect_reg("PERR_MSG HELD", port_addr(port, PERR_MSG), 32'h0000_0833);
    expect_reg("PERR_COUNT of the other port after HELD", port_addr(other, PERR_COUNT), 32'h0);
    write_reg(port_addr(port, PERR_INFO), 32'h1);

    // Errors on R and B in one cycle: the read is recorded, OVERFLOW set
    write_reg(slice_addr(slice, MERR_INFO), 32'h1);
    @(negedge clk);
    slc_regs_status[slice].mem_err = 1'b1;
    slc_regs_status[slice].mem_err_both = 1'b1;
    slc_regs_status[slice].mem_err_resp = AXI_SLVERR;
    slc_regs_status[slice].mem_err_addr = addr;
    pulse_cycle();
    expect_reg("MERR_INFO of R and B", slice_addr(slice, MERR_INFO), 32'h23);
    write_reg(slice_addr(slice, MERR_INFO), 32'h1);

    // Memory error on B
    write_reg(slice_addr(slice, MERR_INFO), 32'h1);
    @(negedge clk);
    slc_regs_status[slice].mem_err = 1'b1;
    slc_regs_status[slice].mem_err_write = 1'b1;
    slc_regs_status[slice].mem_err_resp = AXI_SLVERR;
    slc_regs_status[slice].mem_err_addr = addr;
    pulse_cycle();
    expect_reg("MERR_INFO WRITE", slice_addr(slice, MERR_INFO), 32'h25);
    expect_reg("MERR_ADDR_LO of a write", slice_addr(slice, MERR_ADDR_LO), {addr[31:6], 6'd0});
    write_reg(slice_addr(slice, MERR_INFO), 32'h1);

    // Corrected words add up, and a second uncorrectable word sets OVERFLOW
    write_reg(slice_addr(slice, CE_COUNT), 32'h0);
    @(negedge clk);
    slc_regs_status[slice].ce = 1'b1;
    slc_regs_status[slice].ce_ways = 5'd5;
    pulse_cycle();
    slc_regs_status[slice].ce = 1'b1;
    slc_regs_status[slice].ce_ways = 5'd17;
    pulse_cycle();
    expect_reg("CE_COUNT by words", slice_addr(slice, CE_COUNT), 32'd22);
    write_reg(slice_addr(slice, CE_COUNT), 32'h0);
    write_reg(slice_addr(slice, UE_INFO), 32'h1);
    @(negedge clk);
    slc_regs_status[slice].ue = 1'b1;
    slc_regs_status[slice].ue_more = 1'b1;
    slc_regs_status[slice].ue_set = set_t'(7);
    slc_regs_status[slice].ue_way = way_t'(3);
    slc_regs_status[slice].ue_set_state = 1'b0;
    pulse_cycle();
    expect_reg("UE_INFO with two words", slice_addr(slice, UE_INFO), (32'd7 << 16) | 32'h33);
    write_reg(slice_addr(slice, UE_INFO), 32'h1);

    // I/O port requests and AXI errors
    write_reg(CNT_CTRL, 32'h3);
    requests = 0;
    for (int unsigned i = 0; i < 50; i++) begin
      @(negedge clk);
      io_regs_status[io].ar_taken = $urandom_range(1);
      io_regs_status[io].aw_taken = $urandom_range(1);
      requests += int'(io_regs_status[io].ar_taken) + int'(io_regs_status[io].aw_taken);
    end
    pulse_cycle();
    expect_reg("I/O CNT_REQ", port_addr(NUM_CPORTS + io, CNT_REQ), requests);
    write_reg(port_addr(NUM_CPORTS + io, PERR_INFO), 32'h1);
    @(negedge clk);
    io_regs_status[io].wr_axi_err = 1'b1;
    io_regs_status[io].wr_axi_err_id = 8'h3C;
    pulse_cycle();
    io_regs_status[io].rd_axi_err = 1'b1;
    io_regs_status[io].rd_axi_err_id = 8'h01;
    pulse_cycle();
    expect_reg("I/O PERR_INFO AXI", port_addr(NUM_CPORTS + io, PERR_INFO), 32'h0000_00B1);
    expect_reg("I/O PERR_MSG AXI", port_addr(NUM_CPORTS + io, PERR_MSG), 32'h0000_603C);
    expect_reg("I/O PERR_COUNT AXI", port_addr(NUM_CPORTS + io, PERR_COUNT), 32'h2);
    write_reg(port_addr(NUM_CPORTS + io, PERR_INFO), 32'h1);
    write_reg(IRQ_STATUS, 32'h7F);
  endtask

  // Protocol error records from the adapter and the slices
  task automatic test_protocol_errors();
    int unsigned port;
    int unsigned io_port;
    logic [31:0] data;
    port = $urandom_range(NUM_CPORTS - 1);
    io_port = NUM_CPORTS + $urandom_range(NUM_IOPORTS - 1);
    write_reg(IRQ_ENABLE, 32'h7F);

    // Block offsets that match the debug and lost-flag registers start nothing
    write_reg(port_addr(port, EXERR_INFO), 32'hFFFF_FFFF);
    write_reg(port_addr(port, PERR_INFO), 32'hFFFF_FFFF);
    write_reg(slice_addr(0, CNT_LOOKUP), 32'hFFFF_FFFF);
    write_reg(slice_addr(0, CNT_LOOKUP + 8'h10), 32'hFFFF_FFFF);

    @(negedge clk);
    cp_regs_err[port] = 1'b1;
    cp_regs_err_kind[port] = PERR_DOMAIN;
    cp_regs_err_info[port] = 8'h5A;
    pulse_cycle();
    cp_regs_err[port] = 1'b1;
    cp_regs_err_kind[port] = PERR_CREDIT;
    cp_regs_err_info[port] = 8'h11;
    slc_regs_status[0].ack_err_ports = cport_vec_t'(1 << port);
    pulse_cycle();
    @(negedge clk);
    check("irq after a protocol error", 32'(hn_irq), 32'h1);
    expect_reg("PERR_INFO", port_addr(port, PERR_INFO), 32'h0000_0021);
    expect_reg("PERR_MSG", port_addr(port, PERR_MSG), 32'h0000_005A);
    expect_reg("PERR_COUNT", port_addr(port, PERR_COUNT), 32'h3);
    read_reg(IRQ_STATUS, data);
    check("PERR interrupt", 32'(data[IRQ_PERR]), 32'h1);

    // Clearing the record clears message and count; a new error starts a new record
    write_reg(port_addr(port, PERR_INFO), 32'h1);
    expect_reg("PERR_INFO cleared", port_addr(port, PERR_INFO), 32'h0);
    expect_reg("PERR_MSG cleared", port_addr(port, PERR_MSG), 32'h0);
    expect_reg("PERR_COUNT cleared", port_addr(port, PERR_COUNT), 32'h0);
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      slc_regs_status[slice].dat_err = 1'b1;
      slc_regs_status[slice].dat_err_port = port_idx_t'(io_port);
    end
    pulse_cycle();
    expect_reg("I/O PERR_INFO", port_addr(io_port, PERR_INFO), 32'h0000_0031);
    expect_reg("I/O PERR_COUNT", port_addr(io_port, PERR_COUNT), 32'(NUM_SLICES));
    write_reg(port_addr(io_port, PERR_INFO), 32'h1);
    expect_reg("I/O PERR_INFO cleared", port_addr(io_port, PERR_INFO), 32'h0);

    // The interrupt status bit is W1C and the line follows it. An event in the
    // cycle of the clearing write keeps its bit set.
    write_reg(IRQ_STATUS, 32'h7F);
    expect_reg("IRQ_STATUS cleared", IRQ_STATUS, 32'h0);
    check("irq cleared", 32'(hn_irq), 32'h0);
    @(negedge clk);
    cp_regs_err[port] = 1'b1;
    cp_regs_err_kind[port] = PERR_OPCODE;
    pulse_cycle();
    fork
      write_reg(IRQ_STATUS, 32'h7F);
      begin
        @(negedge clk);
        cp_regs_err[port] = 1'b1;
        pulse_cycle();
      end
    join
    expect_reg("IRQ_STATUS after a clear that met an event", IRQ_STATUS, 32'(1 << IRQ_PERR));
    write_reg(IRQ_STATUS, 32'h7F);
    write_reg(port_addr(port, PERR_INFO), 32'h1);
    write_reg(IRQ_ENABLE, 32'h0);
  endtask

  // AXI rule breaks of a read and a write in one cycle: the read is recorded,
  // and both count, also in two such cycles back to back
  task automatic test_axi_pairs();
    int unsigned io;
    io = $urandom_range(NUM_IOPORTS - 1);
    write_reg(port_addr(NUM_CPORTS + io, PERR_INFO), 32'h1);
    write_reg(IRQ_STATUS, 32'h7F);
    @(negedge clk);
    io_regs_status[io].rd_axi_err = 1'b1;
    io_regs_status[io].rd_axi_err_id = 8'h3F;
    io_regs_status[io].wr_axi_err = 1'b1;
    io_regs_status[io].wr_axi_err_id = 8'h52;
    pulse_cycle();
    expect_reg("PERR_INFO of a read and a write", port_addr(NUM_CPORTS + io, PERR_INFO),
               32'h0000_00B1);
    expect_reg("PERR_MSG of a read and a write", port_addr(NUM_CPORTS + io, PERR_MSG),
               32'h0000_503F);
    expect_reg("PERR_COUNT of a read and a write", port_addr(NUM_CPORTS + io, PERR_COUNT),
               32'h2);
    write_reg(port_addr(NUM_CPORTS + io, PERR_INFO), 32'h1);

    @(negedge clk);
    repeat (2) begin
      io_regs_status[io].rd_axi_err = 1'b1;
      io_regs_status[io].rd_axi_err_id = 8'h3F;
      io_regs_status[io].wr_axi_err = 1'b1;
      io_regs_status[io].wr_axi_err_id = 8'h52;
      pulse_cycle();
    end
    expect_reg("PERR_MSG of two pairs", port_addr(NUM_CPORTS + io, PERR_MSG), 32'h0000_503F);
    expect_reg("PERR_COUNT of two pairs", port_addr(NUM_CPORTS + io, PERR_COUNT), 32'h4);
    write_reg(port_addr(NUM_CPORTS + io, PERR_INFO), 32'h1);
    write_reg(IRQ_STATUS, 32'h7F);
  endtask

  // A granted re-send without a credit grant is recorded as RESEND with its txn
  // and canonical request. In one cycle the HELD error of a slice comes before
  // its RESEND error, and every error of a slice before those of the next.
  task automatic test_resend(int unsigned port);
    int unsigned slice;
    int unsigned other;
    logic [31:0] data;
    slice = $urandom_range(NUM_SLICES - 1);
    other = (port + 1) % NUM_CPORTS;
    write_reg(port_addr(port, PERR_INFO), 32'h1);
    write_reg(port_addr(other, PERR_INFO), 32'h1);
    write_reg(IRQ_STATUS, 32'h7F);

    @(negedge clk);
    slc_regs_status[slice].resend_err = 1'b1;
    slc_regs_status[slice].resend_err_port = port_idx_t'(port);
    slc_regs_status[slice].resend_err_txn = txn_t'(8'h4E);
    slc_regs_status[slice].resend_err_op = OP_READ_UNIQUE;
    pulse_cycle();
    expect_reg("PERR_INFO RESEND", port_addr(port, PERR_INFO), 32'h0000_0071);
    expect_reg("PERR_MSG RESEND", port_addr(port, PERR_MSG), 32'h0000_014E);
    expect_reg("PERR_COUNT RESEND", port_addr(port, PERR_COUNT), 32'h1);
    expect_reg("PERR_COUNT of the other port after RESEND", port_addr(other, PERR_COUNT), 32'h0);
    read_reg(IRQ_STATUS, data);
    check("PERR interrupt after RESEND", 32'(data[IRQ_PERR]), 32'h1);
    write_reg(port_addr(port, PERR_INFO), 32'h1);
    write_reg(IRQ_STATUS, 32'h7F);

    @(negedge clk);
    slc_regs_status[slice].held_err = 1'b1;
    slc_regs_status[slice].held_err_port = port_idx_t'(port);
    slc_regs_status[slice].held_err_txn = txn_t'(8'h21);
    slc_regs_status[slice].held_err_op = OP_WRITE_FULL;
    slc_regs_status[slice].resend_err = 1'b1;
    slc_regs_status[slice].resend_err_port = port_idx_t'(port);
    slc_regs_status[slice].resend_err_txn = txn_t'(8'h22);
    slc_regs_status[slice].resend_err_op = OP_READ_SHARED;
    pulse_cycle();
    expect_reg("PERR_INFO of HELD and RESEND", port_addr(port, PERR_INFO), 32'h0000_00C1);
    expect_reg("PERR_MSG of HELD and RESEND", port_addr(port, PERR_MSG), 32'h0000_0621);
    expect_reg("PERR_COUNT of HELD and RESEND", port_addr(port, PERR_COUNT), 32'h2);
    write_reg(port_addr(port, PERR_INFO), 32'h1);

    @(negedge clk);
    slc_regs_status[0].resend_err = 1'b1;
    slc_regs_status[0].resend_err_port = port_idx_t'(port);
    slc_regs_status[0].resend_err_txn = txn_t'(8'h35);
    slc_regs_status[0].resend_err_op = OP_READ_SHARED;
    slc_regs_status[NUM_SLICES-1].held_err = 1'b1;
    slc_regs_status[NUM_SLICES-1].held_err_port = port_idx_t'(port);
    slc_regs_status[NUM_SLICES-1].held_err_txn = txn_t'(8'h36);
    slc_regs_status[NUM_SLICES-1].held_err_op = OP_ATOMIC;
    pulse_cycle();
    expect_reg("PERR_INFO of RESEND in slice 0 and HELD in the last",
               port_addr(port, PERR_INFO), 32'h0000_0071);
    expect_reg("PERR_MSG of RESEND in slice 0 and HELD in the last",
               port_addr(port, PERR_MSG), 32'h0000_0035);
    expect_reg("PERR_COUNT of RESEND in slice 0 and HELD in the last",
               port_addr(port, PERR_COUNT), 32'h2);
    write_reg(port_addr(port, PERR_INFO), 32'h1);
    write_reg(IRQ_STATUS, 32'h7F);
  endtask

  // Slice records, interrupt and the clear rules
  task automatic test_slice_records();
    int unsigned        slice;
    logic        [31:0] data;
    addr_t              addr;
    slice = $urandom_range(NUM_SLICES - 1);
    addr  = {$urandom(), $urandom()};

    // Corrected errors count and saturate never here; any write clears
    repeat (3) begin
      @(negedge clk);
      slc_regs_status[slice].ce = 1'b1;
      pulse_cycle();
    end
    expect_reg("CE_COUNT", slice_addr(slice, CE_COUNT), 32'h3);
    write_reg(slice_addr(slice, CE_COUNT), 32'h0);
    expect_reg("CE_COUNT cleared", slice_addr(slice, CE_COUNT), 32'h0);

    // The first uncorrectable error is kept, the second sets OVERFLOW
    @(negedge clk);
    slc_regs_status[slice].ue = 1'b1;
    slc_regs_status[slice].ue_set = set_t'(NUM_SETS - 3);
    slc_regs_status[slice].ue_way = way_t'(9);
    slc_regs_status[slice].ue_set_state = 1'b0;
    pulse_cycle();
    slc_regs_status[slice].ue = 1'b1;
    slc_regs_status[slice].ue_set = set_t'(5);
    slc_regs_status[slice].ue_set_state = 1'b1;
    pulse_cycle();
    expect_reg("UE_INFO", slice_addr(slice, UE_INFO), (32'(NUM_SETS - 3) << 16) | 32'h93);
    write_reg(slice_addr(slice, UE_INFO), 32'h1);
    expect_reg("UE_INFO cleared", slice_addr(slice, UE_INFO), 32'h0);

    // Memory error with its line address
    @(negedge clk);
    slc_regs_status[slice].mem_err = 1'b1;
    slc_regs_status[slice].mem_err_resp = AXI_DECERR;
    slc_regs_status[slice].mem_err_addr = addr;
    pulse_cycle();
    expect_reg("MERR_INFO", slice_addr(slice, MERR_INFO), 32'h31);
    expect_reg("MERR_ADDR_LO", slice_addr(slice, MERR_ADDR_LO), {addr[31:6], 6'd0});
    expect_reg("MERR_ADDR_HI", slice_addr(slice, MERR_ADDR_HI), 32'(addr[39:32]));
    read_reg(IRQ_STATUS, data);
    check("slice interrupts", data & 32'hB, 32'hB);

    // An error in the cycle of the clearing write starts a new record
    fork
      write_reg(slice_addr(slice, MERR_INFO), 32'h1);
      begin
        @(negedge clk);
        slc_regs_status[slice].mem_err = 1'b1;
        slc_regs_status[slice].mem_err_resp = AXI_SLVERR;
        pulse_cycle();
      end
    join
    expect_reg("MERR_INFO after a clear that met an error", slice_addr(slice, MERR_INFO), 32'h21);
    write_reg(slice_addr(slice, MERR_INFO), 32'h1);
    expect_reg("MERR_ADDR_LO cleared", slice_addr(slice, MERR_ADDR_LO), 32'h0);
    write_reg(IRQ_STATUS, 32'h7F);
  endtask

  // Event counters: enable, clear and one count per event
  task automatic test_counters();
    int unsigned counts  [NUM_SLICES] [6];
    int unsigned requests[NUM_CPORTS];
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      for (int unsigned n = 0; n < 6; n++) counts[slice][n] = 0;
    end
    for (int unsigned port = 0; port < NUM_CPORTS; port++) requests[port] = 0;
    write_reg(CNT_CTRL, 32'h3);
    for (int unsigned cycle = 0; cycle < 200; cycle++) begin
      @(negedge clk);
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
        slc_events_t events;
        events = slc_events_t'($urandom());
        slc_regs_status[slice].events = events;
        counts[slice][0] += int'(events.lookup);
        counts[slice][1] += int'(events.hit);
        counts[slice][2] += int'(events.snoop);
        counts[slice][3] += int'(events.retry);
        counts[slice][4] += int'(events.mem_read);
        counts[slice][5] += int'(events.mem_write);
      end
      cp_regs_req = cport_vec_t'($urandom());
      for (int unsigned port = 0; port < NUM_CPORTS; port++)
      requests[port] += int'(cp_regs_req[port]);
    end
    pulse_cycle();
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      for (int unsigned n = 0; n < 6; n++) begin
        logic [15:0] addr;
        addr = slice_addr(slice, CNT_LOOKUP + 8'(4 * n));
        expect_reg($sformatf("slice %0d counter %0d", slice, n), addr, counts[slice][n]);
      end
    end
    for (int unsigned port = 0; port < NUM_CPORTS; port++) begin
      expect_reg($sformatf("port %0d CNT_REQ", port), port_addr(port, CNT_REQ), requests[port]);
    end

    // Disabled counters hold, and CLEAR zeroes them
    write_reg(CNT_CTRL, 32'h0);
    @(negedge clk);
    slc_regs_status[0].events = '1;
    cp_regs_req = '1;
    pulse_cycle();
    expect_reg("CNT_CTRL", CNT_CTRL, 32'h0);
    expect_reg("disabled counter", slice_addr(0, CNT_LOOKUP), counts[0][0]);
    write_reg(CNT_CTRL, 32'h3);
    expect_reg("cleared counter", slice_addr(0, CNT_LOOKUP), 32'h0);
    expect_reg("cleared request counter", port_addr(0, CNT_REQ), 32'h0);
    expect_reg("CNT_CTRL after clear", CNT_CTRL, 32'h1);
  endtask

  // Events beside a clearing write. The memory events at this port are the
  // memory interface's flops, a cycle after the handshake, so the handshake of
  // the access cycle is lost and the one before it is counted and then
  // cleared. The lookup event comes from s0, so the one of the access cycle
  // is lost and the next one counts. An I/O AXI error of the setup cycle goes
  // with the cleared record, and one of the access cycle starts a new record.
  task automatic test_clear_edges();
    int unsigned slice;
    int unsigned io;
    slice = $urandom_range(NUM_SLICES - 1);
    io = $urandom_range(NUM_IOPORTS - 1);
    write_reg(CNT_CTRL, 32'h1);
    @(negedge clk);
    fork
      write_reg(CNT_CTRL, 32'h3);
      begin
        @(negedge clk);
        repeat (2) begin
          slc_regs_status[slice].events.lookup = 1'b1;
          slc_regs_status[slice].events.mem_read = 1'b1;
          slc_regs_status[slice].events.mem_write = 1'b1;
          @(negedge clk);
        end
        idle_inputs();
      end
    join
    pulse_cycle();
    expect_reg("CNT_LOOKUP after a clear between two events", slice_addr(slice, CNT_LOOKUP),
               32'h1);
    expect_reg("CNT_MEM_READ after a clear between two handshakes",
               slice_addr(slice, CNT_LOOKUP + 8'h10), 32'h0);
    expect_reg("CNT_MEM_WRITE after a clear between two handshakes",
               slice_addr(slice, CNT_LOOKUP + 8'h14), 32'h0);

    write_reg(port_addr(NUM_CPORTS + io, PERR_INFO), 32'h1);
    @(negedge clk);
    fork
      write_reg(port_addr(NUM_CPORTS + io, PERR_INFO), 32'h1);
      begin
        io_regs_status[io].rd_axi_err = 1'b1;
        io_regs_status[io].rd_axi_err_id = 8'h2D;
        pulse_cycle();
      end
    join
    pulse_cycle();
    expect_reg("I/O PERR_INFO after a clear that followed an AXI error",
               port_addr(NUM_CPORTS + io, PERR_INFO), 32'h0);
    @(negedge clk);
    fork
      write_reg(port_addr(NUM_CPORTS + io, PERR_INFO), 32'h1);
      begin
        @(negedge clk);
        io_regs_status[io].rd_axi_err = 1'b1;
        io_regs_status[io].rd_axi_err_id = 8'h2D;
        pulse_cycle();
      end
    join
    pulse_cycle();
    expect_reg("I/O PERR_INFO after a clear that met an AXI error",
               port_addr(NUM_CPORTS + io, PERR_INFO), 32'h0000_00B1);
    write_reg(port_addr(NUM_CPORTS + io, PERR_INFO), 32'h1);
    write_reg(IRQ_STATUS, 32'h7F);
  endtask

  // QoS registers and their copies
  task automatic test_qos();
    logic [31:0] value;
    value = {
      1'b0, 7'(NUM_TRK / 8), 1'b0, 7'(NUM_TRK / 8), 1'b0, 7'(NUM_TRK / 8), 1'b0, 7'(NUM_TRK / 8)
    };
    write_reg(QOS_RESERVE, value);
    expect_reg("QOS_RESERVE", QOS_RESERVE, value);
    check("reserve copy", 32'(regs_slc_cfg.reserve[2]), NUM_TRK / 8);
    write_reg(QOS_RESERVE, {1'b0, 7'(NUM_TRK / 4), 1'b0, 7'(NUM_TRK / 4), 8'd1, 8'd0}, 1'b1);
    expect_reg("QOS_RESERVE after a refused write", QOS_RESERVE, value);
    write_reg(QOS_RESERVE, LARGE ? 32'h0402_0200 : 32'h0201_0100);
    write_reg(QOS_AGING, 32'hFFFF_FF17);
    expect_reg("QOS_AGING", QOS_AGING, 32'h17);
    check("age copy", 32'(regs_slc_cfg.age_limit), 32'h17);
  endtask

  // Debug read and lost-flag clear, refused before init and while busy
  task automatic test_debug(logic init_done);
    logic [31:0] data;
    logic [31:0] ctrl;
    int unsigned slice;
    int unsigned tries;
    slice = $urandom_range(NUM_SLICES - 1);
    ctrl  = {6'd0, 2'(slice), 4'd0, 4'($urandom()), 6'd0, 10'($urandom_range(NUM_SETS - 1))};
    if (!init_done) begin
      write_reg(DBG_CTRL, ctrl, 1'b1);
      write_reg(LOST_CLEAR, ctrl, 1'b1);
      return;
    end
    if (NUM_SLICES < 4) write_reg(DBG_CTRL, {6'd0, 2'(NUM_SLICES), 24'd0}, 1'b1);
    if (NUM_SETS < 1024) write_reg(DBG_CTRL, 32'h3FF, 1'b1);
    read_reg(DBG_CTRL, data);
    check("DBG_CTRL idle", 32'(data[31]), 32'h0);

    slice_hold = 1'b1;
    write_reg(DBG_CTRL, ctrl);
    read_reg(DBG_CTRL, data);
    check("DBG_CTRL busy", 32'(data[31]), 32'h1);
    write_reg(DBG_CTRL, ctrl ^ 32'h1, 1'b1);
    write_reg(LOST_CLEAR, ctrl, 1'b0);
    write_reg(LOST_CLEAR, ctrl, 1'b1);
    slice_hold = 1'b0;
    tries = 0;
    do begin
      read_reg(DBG_CTRL, data);
      tries++;
    end while (data[31] && tries < 50);
    check("DBG_CTRL after the read", data, ctrl);
    check("debug request set", 32'(last_dbg_req.set), ctrl[9:0] & (NUM_SETS - 1));
    check("debug request way", 32'(last_dbg_req.way), 32'(ctrl[19:16]));
    expect_reg("DBG_ENTRY", DBG_ENTRY, dbg_answer[slice].entry_code[31:0]);
    expect_reg("DBG_ENTRY_CHECK", DBG_ENTRY_CHECK, 32'(dbg_answer[slice].entry_code[38:32]));
    expect_reg("DBG_SETSTATE", DBG_SETSTATE, 32'(dbg_answer[slice].state_code));

    tries = 0;
    do begin
      read_reg(LOST_CLEAR, data);
      tries++;
    end while (data[31] && tries < 50);
    write_reg(LOST_CLEAR, ctrl & 32'h0300_03FF);
    tries = 0;
    do begin
      read_reg(LOST_CLEAR, data);
      tries++;
    end while (data[31] && tries < 50);
    check("LOST_CLEAR after the clear", data, ctrl & 32'h0300_03FF);
    check("lost clear set", 32'(last_lost_req.set), ctrl[9:0] & (NUM_SETS - 1));
  endtask

  // A reset in mid-operation, and an access in the first cycle after it
  task automatic test_reset_mid_traffic();
    logic [31:0] data;
    logic        slverr;
    cp_regs_link_up = '1;
    cl_hn_coh_req   = '1;
    write_reg(QOS_AGING, 32'h22);
    write_reg(DBG_CTRL, 32'h0);
    #3 rst_n = 1'b0;
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++)
      slc_regs_status[slice].init_done = 1'b0;
    cp_regs_link_up = '0;
    cl_hn_coh_req   = '0;
    @(negedge clk);
    check("pready in reset", 32'(hn_apb_pready), 32'h0);
    check("ack in reset", 32'(hn_cl_coh_ack), 32'h0);
    rst_n = 1'b1;
    apb(1'b0, QOS_AGING, '0, '0, data, slverr);
    check("first read after reset", data, 32'h30);
    check("first read error", 32'(slverr), 32'h0);
  endtask

  // A wait that never ends fails the test
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    report("watchdog expired");
    $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    // A falling edge, so that a random start state is reset at once
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    apb_hn_psel = 1'b0;
    apb_hn_penable = 1'b0;
    apb_hn_pwrite = 1'b0;
    apb_hn_paddr = '0;
    apb_hn_pwdata = '0;
    apb_hn_pstrb = '0;
    apb_hn_pprot = '0;
    cl_hn_coh_req = '0;
    cp_regs_link_up = '0;
    cp_regs_err_kind = '{default: PERR_NONE};
    cp_regs_err_info = '0;
    dbg_pending = '0;
    slc_regs_status = '0;
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      sweep_cycles[slice] = 2 + 3 * slice;
    end
    idle_inputs();
    repeat (3) @(negedge clk);
    check("pready in reset", 32'(hn_apb_pready), 32'h0);
    rst_n = 1'b1;
    @(negedge clk);

    test_reset_values();
    test_unmapped();
    test_debug(1'b0);
    for (int unsigned port = 0; port < NUM_CPORTS; port++) begin
      test_table_access(port);
      restore_table(port);
    end

    // Init completes in one slice after the other, the last slice first
    for (int slice = NUM_SLICES - 1; slice >= 0; slice--) begin
      expect_reg("STATUS during init", STATUS, 32'h0);
      check("adapter init", 32'(regs_cp_init_done), 32'h0);
      slc_regs_status[slice].init_done = 1'b1;
      @(negedge clk);
    end
    expect_reg("STATUS after init", STATUS, 32'h1);
    check("adapter init done", 32'(regs_cp_init_done), 32'h1);
    check("bridge init done", 32'(regs_io_init_done), 32'h1);

    for (int unsigned port = 0; port < NUM_CPORTS; port++) begin
      test_coherence(port);
    end
    test_write_at_entry($urandom_range(NUM_CPORTS - 1));
    test_coherence_errors($urandom_range(NUM_CPORTS - 1));
    test_exit_sweep($urandom_range(NUM_CPORTS - 1), 1'b0);
    test_exit_sweep($urandom_range(NUM_CPORTS - 1), 1'b1);
    test_link_loss_cleanup($urandom_range(NUM_CPORTS - 1));
    test_link_pending($urandom_range(NUM_CPORTS - 1));
    test_link_loss_hold($urandom_range(NUM_CPORTS - 1));
    test_exit_errors();
    test_more_records();
    test_protocol_errors();
    test_axi_pairs();
    test_resend($urandom_range(NUM_CPORTS - 1));
    test_slice_records();
    test_counters();
    test_clear_edges();
    test_qos();
    repeat (12) test_debug(1'b1);
    if (dbg_started != dbg_accepted || lost_started != lost_accepted) begin
      report($sformatf(
             "%0d debug reads for %0d writes, %0d lost-flag clears for %0d writes",
             dbg_started,
             dbg_accepted,
             lost_started,
             lost_accepted
             ));
    end
    test_reset_mid_traffic();

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
