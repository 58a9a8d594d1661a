// APB register block: tables, policy, QoS, coherence handshake, errors and counters.
module ihn_regs
  import ihn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic        apb_hn_psel,
    input  logic        apb_hn_penable,
    input  logic        apb_hn_pwrite,
    input  logic [15:0] apb_hn_paddr,
    input  logic [31:0] apb_hn_pwdata,
    input  logic [ 3:0] apb_hn_pstrb,
    input  logic [ 2:0] apb_hn_pprot,
    output logic        hn_apb_pready,
    output logic [31:0] hn_apb_prdata,
    output logic        hn_apb_pslverr,

    output logic hn_irq,

    // Coherence entry and exit handshake
    input  cport_vec_t cl_hn_coh_req,
    output cport_vec_t hn_cl_coh_ack,

    // Caching-port adapters
    output logic                        regs_cp_init_done,
    output table_t     [NUM_CPORTS-1:0] regs_cp_table,
    output cport_vec_t                  regs_cp_in_domain,
    input  cport_vec_t                  cp_regs_link_up,
    input  cport_vec_t                  cp_regs_err,
    input  prot_err_e  [NUM_CPORTS-1:0] cp_regs_err_kind,
    input  txn_t       [NUM_CPORTS-1:0] cp_regs_err_info,
    input  cport_vec_t                  cp_regs_req,
    output cport_vec_t                  regs_cp_link_hold,

    // I/O bridges
    output logic                         regs_io_init_done,
    input  io_status_t [NUM_IOPORTS-1:0] io_regs_status,

    // Slices
    output slc_cfg_t                      regs_slc_cfg,
    output slc_dbg_req_t [NUM_SLICES-1:0] regs_slc_dbg_req,
    input  logic         [NUM_SLICES-1:0] slc_regs_dbg_ack,
    input  slc_dbg_rsp_t [NUM_SLICES-1:0] slc_regs_dbg_rsp,
    output slc_dbg_req_t [NUM_SLICES-1:0] regs_slc_lost_clr_req,
    input  logic         [NUM_SLICES-1:0] slc_regs_lost_clr_ack,
    input  slc_status_t  [NUM_SLICES-1:0] slc_regs_status
);

  // REGISTER MAP CONSTANTS
  localparam logic [3:0] REGION_GLOBAL = 4'h0;
  localparam logic [3:0] REGION_PORT = 4'h1;
  localparam logic [3:0] REGION_SLICE = 4'h2;

  localparam logic [7:0] OFFSET_ID = 8'h00;
  localparam logic [7:0] OFFSET_BUILD0 = 8'h04;
  localparam logic [7:0] OFFSET_BUILD1 = 8'h08;
  localparam logic [7:0] OFFSET_STATUS = 8'h0C;
  localparam logic [7:0] OFFSET_IRQ_STATUS = 8'h10;
  localparam logic [7:0] OFFSET_IRQ_ENABLE = 8'h14;
  localparam logic [7:0] OFFSET_CNT_CTRL = 8'h18;
  localparam logic [7:0] OFFSET_QOS_RESERVE = 8'h20;
  localparam logic [7:0] OFFSET_QOS_AGING = 8'h24;
  localparam logic [7:0] OFFSET_DBG_CTRL = 8'h40;
  localparam logic [7:0] OFFSET_DBG_ENTRY = 8'h44;
  localparam logic [7:0] OFFSET_DBG_ENTRY_CHECK = 8'h48;
  localparam logic [7:0] OFFSET_DBG_SETSTATE = 8'h4C;
  localparam logic [7:0] OFFSET_LOST_CLEAR = 8'h50;
  localparam logic [7:0] OFFSET_PORT_INFO = 8'h04;

  localparam logic [31:0] ID_VALUE = 32'h4948_0100;
  localparam logic [31:0] BUILD0_VALUE = {
    8'(NUM_WAYS), 8'(NUM_TRK), 4'd0, 4'(NUM_SLICES), 4'(NUM_IOPORTS), 4'(NUM_CPORTS)
  };
  localparam logic [31:0] BUILD1_VALUE = {8'd0, 8'(TAG_W), 16'(NUM_SETS)};
  localparam logic [1:0] KIND_IO = 2'd3;
  localparam logic [2:0] CHANNEL_RSP = 3'd1;
  localparam logic [2:0] CHANNEL_DAT = 3'd2;
  localparam logic [2:0] CHANNEL_AXI_READ = 3'd5;
  localparam logic [2:0] CHANNEL_AXI_WRITE = 3'd6;
  localparam logic [3:0] ERR_AXI = 4'd11;
  localparam logic [7:0] OFFSET_PORT_STATUS = 8'h00;
  localparam logic [7:0] OFFSET_CNT_REQ = 8'h80;
  localparam logic [7:0] OFFSET_CNT_RETRY = 8'h84;

  localparam int unsigned NUM_IRQ = 7;
  localparam int unsigned IRQ_CE = 0;
  localparam int unsigned IRQ_UE = 1;
  localparam int unsigned IRQ_PERR = 2;
  localparam int unsigned IRQ_MERR = 3;
  localparam int unsigned IRQ_EXERR = 4;
  localparam int unsigned IRQ_LINK = 5;
  localparam int unsigned IRQ_COH = 6;

  localparam int unsigned RESERVE_W = 7;
  localparam int unsigned RESERVE_LIMIT = NUM_TRK / 2;
  localparam logic [7:0] AGING_RESET = 8'h40;
  localparam int unsigned SLICE_FIELD_W = 2;
  localparam int unsigned SET_FIELD_W = 10;
  localparam int unsigned SLICE_SEL_W = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;
  localparam int unsigned PORT_SEL_W = $clog2(NUM_PORTS);

  // Reset reservation: an eighth of the trackers for class 3, a sixteenth for classes 2 and 1
  localparam logic [NUM_QOS-1:0][RESERVE_W-1:0] RESERVE_RESET = {
    RESERVE_W'(NUM_TRK / 8), RESERVE_W'(NUM_TRK / 16), RESERVE_W'(NUM_TRK / 16), RESERVE_W'(0)
  };

  // APB
  // Read data is taken in the setup phase, so the access phase needs no wait state.
  // Errors and writes use the state of the access cycle itself.
  logic        pready_q;
  logic        setup;
  logic        access;
  logic [ 3:0] addr_region;
  logic [ 3:0] addr_index;
  logic [ 7:0] addr_offset;
  logic        sel_global;
  logic        sel_port;
  logic        sel_slice;
  logic        addr_mapped;
  logic        write_refused;
  logic        slverr;
  logic        reg_write;
  logic [31:0] read_data;
  logic [31:0] prdata_q;
  logic        unused_pprot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pready_q <= 1'b0;
    end else begin
      pready_q <= 1'b1;
    end
  end

  assign setup = apb_hn_psel && !apb_hn_penable;
  assign access = apb_hn_psel && apb_hn_penable && pready_q;

  assign addr_region = apb_hn_paddr[15:12];
  assign addr_index = apb_hn_paddr[11:8];
  assign addr_offset = apb_hn_paddr[7:0];
  assign sel_global = (addr_region == REGION_GLOBAL) && (addr_index == '0);
  assign sel_port = (addr_region == REGION_PORT) && (32'(addr_index) < NUM_PORTS);
  assign sel_slice = (addr_region == REGION_SLICE) && (32'(addr_index) < NUM_SLICES);

  assign slverr = access && (!addr_mapped || (apb_hn_paddr[1:0] != 2'b00)
                             || (apb_hn_pwrite && ((apb_hn_pstrb != 4'b1111) || write_refused)));
  assign reg_write = access && apb_hn_pwrite && !slverr;

  always_ff @(posedge clk) begin
    if (setup) begin
      prdata_q <= read_data;
    end
  end

  assign hn_apb_pready  = pready_q;
  assign hn_apb_prdata  = prdata_q;
  assign hn_apb_pslverr = slverr;
  assign unused_pprot   = ^apb_hn_pprot;

  // INIT
  logic init_done_q;
  logic init_done_all;

  always_comb begin
    init_done_all = 1'b1;
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      init_done_all = init_done_all && slc_regs_status[slice].init_done;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else begin
      init_done_q <= init_done_all;
    end
  end

  assign regs_cp_init_done = init_done_q;
  assign regs_io_init_done = init_done_q;

  // GLOBAL WRITES
  logic global_write;
  logic cnt_enable_q;
  logic cnt_clear;
  logic [NUM_QOS-1:0][RESERVE_W-1:0] reserve_q;
  logic [NUM_QOS-1:0][RESERVE_W-1:0] reserve_wdata;
  logic [RESERVE_W+1:0] reserve_sum;
  logic [7:0] aging_q;

  assign global_write = reg_write && sel_global;
  assign cnt_clear    = global_write && (addr_offset == OFFSET_CNT_CTRL) && apb_hn_pwdata[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_enable_q <= 1'b1;
    end else if (global_write && (addr_offset == OFFSET_CNT_CTRL)) begin
      cnt_enable_q <= apb_hn_pwdata[0];
    end
  end

  always_comb begin
    reserve_sum = '0;
    for (int unsigned class_idx = 0; class_idx < NUM_QOS; class_idx++) begin
      reserve_wdata[class_idx] = apb_hn_pwdata[8*class_idx+:RESERVE_W];
      reserve_sum = reserve_sum + (RESERVE_W + 2)'(reserve_wdata[class_idx]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_q <= RESERVE_RESET;
    end else if (global_write && (addr_offset == OFFSET_QOS_RESERVE)) begin
      reserve_q <= reserve_wdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aging_q <= AGING_RESET;
    end else if (global_write && (addr_offset == OFFSET_QOS_AGING)) begin
      aging_q <= apb_hn_pwdata[7:0];
    end
  end

  // DEBUG READ
  typedef enum logic [1:0] {
    DBG_IDLE = 2'd0,
    DBG_REQ  = 2'd1,
    DBG_WAIT = 2'd2
  } dbg_state_e;

  dbg_state_e                         dbg_state_q;
  dbg_state_e                         dbg_state_d;
  logic                               dbg_state_en;
  logic         [    SET_FIELD_W-1:0] dbg_set_q;
  way_t                               dbg_way_q;
  logic         [  SLICE_FIELD_W-1:0] dbg_slice_q;
  logic                               dbg_start;
  logic                               dbg_ack;
  slc_dbg_rsp_t                       dbg_rsp;
  logic                               dbg_capture;
  logic         [   ENTRY_CODE_W-1:0] dbg_entry_q;
  logic         [SETSTATE_CODE_W-1:0] dbg_state_code_q;
  logic                               dbg_target_ok;

  // A debug or lost-flag operation must name a slice and set of this build
  assign dbg_target_ok = (32'(apb_hn_pwdata[24+:SLICE_FIELD_W]) < NUM_SLICES)
                         && (32'(apb_hn_pwdata[0+:SET_FIELD_W]) < NUM_SETS);
  assign dbg_start = global_write && (addr_offset == OFFSET_DBG_CTRL);
  assign dbg_ack = slc_regs_dbg_ack[dbg_slice_q[SLICE_SEL_W-1:0]];
  assign dbg_rsp = slc_regs_dbg_rsp[dbg_slice_q[SLICE_SEL_W-1:0]];

  always_comb begin
    dbg_state_d = dbg_state_q;
    dbg_capture = 1'b0;
    case (dbg_state_q)
      DBG_IDLE: begin
        if (dbg_start) begin
          dbg_state_d = DBG_REQ;
        end
      end
      DBG_REQ: begin
        if (dbg_ack) begin
          dbg_capture = dbg_rsp.valid;
          dbg_state_d = dbg_rsp.valid ? DBG_IDLE : DBG_WAIT;
        end
      end
      DBG_WAIT: begin
        if (dbg_rsp.valid) begin
          dbg_capture = 1'b1;
          dbg_state_d = DBG_IDLE;
        end
      end
      default: begin
        dbg_state_d = DBG_IDLE;
      end
    endcase
  end

  assign dbg_state_en = (dbg_state_d != dbg_state_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dbg_state_q <= DBG_IDLE;
    end else if (dbg_state_en) begin
      dbg_state_q <= dbg_state_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dbg_set_q   <= '0;
      dbg_way_q   <= '0;
      dbg_slice_q <= '0;
    end else if (dbg_start) begin
      dbg_set_q   <= apb_hn_pwdata[0+:SET_FIELD_W];
      dbg_way_q   <= apb_hn_pwdata[16+:WAY_W];
      dbg_slice_q <= apb_hn_pwdata[24+:SLICE_FIELD_W];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dbg_entry_q      <= '0;
      dbg_state_code_q <= '0;
    end else if (dbg_capture) begin
      dbg_entry_q      <= dbg_rsp.entry_code;
      dbg_state_code_q <= dbg_rsp.state_code;
    end
  end

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_dbg_req
    assign regs_slc_dbg_req[slice].valid = (dbg_state_q == DBG_REQ)
                                           && (dbg_slice_q == SLICE_FIELD_W'(slice));
    assign regs_slc_dbg_req[slice].set = set_t'(dbg_set_q);
    assign regs_slc_dbg_req[slice].way = dbg_way_q;
  end

  // LOST-FLAG CLEAR
  logic                     lost_busy_q;
  logic                     lost_start;
  logic                     lost_ack;
  logic                     lost_busy_en;
  logic [  SET_FIELD_W-1:0] lost_set_q;
  logic [SLICE_FIELD_W-1:0] lost_slice_q;

  assign lost_start   = global_write && (addr_offset == OFFSET_LOST_CLEAR);
  assign lost_ack     = slc_regs_lost_clr_ack[lost_slice_q[SLICE_SEL_W-1:0]];
  assign lost_busy_en = lost_start || (lost_busy_q && lost_ack);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_busy_q <= 1'b0;
    end else if (lost_busy_en) begin
      lost_busy_q <= lost_start;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lost_set_q   <= '0;
      lost_slice_q <= '0;
    end else if (lost_start) begin
      lost_set_q   <= apb_hn_pwdata[0+:SET_FIELD_W];
      lost_slice_q <= apb_hn_pwdata[24+:SLICE_FIELD_W];
    end
  end

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_lost_req
    assign regs_slc_lost_clr_req[slice].valid = lost_busy_q
                                                && (lost_slice_q == SLICE_FIELD_W'(slice));
    assign regs_slc_lost_clr_req[slice].set = set_t'(lost_set_q);
    assign regs_slc_lost_clr_req[slice].way = '0;
  end

  // CACHING PORTS
  logic [  NUM_PORTS-1:0][          31:0] port_rdata;
  logic [  NUM_PORTS-1:0]                 port_mapped;
  logic [  NUM_PORTS-1:0]                 port_protected;
  logic [  NUM_PORTS-1:0]                 port_write;
  logic [ NUM_CPORTS-1:0]                 port_perr_event;
  logic [ NUM_CPORTS-1:0]                 port_link_event;
  logic [ NUM_CPORTS-1:0]                 port_coh_event;
  logic [ NUM_CPORTS-1:0]                 port_exerr_event;
  cport_vec_t                             port_sweep;
  logic [NUM_IOPORTS-1:0]                 io_perr_event;

  // Tag errors of the slices, by port. The home tag and message kind belong to
  // the port named by tag_err_port, and every other port in tag_err_ports is
  // counted without them.
  logic [  NUM_PORTS-1:0][NUM_SLICES-1:0] tag_err;
  logic [  NUM_PORTS-1:0][NUM_SLICES-1:0] tag_err_detail;
  logic [  NUM_PORTS-1:0][NUM_SLICES-1:0] tag_err_dat;
  htag_t [NUM_SLICES-1:0]                 tag_err_htag;
  logic [NUM_SLICES-1:0][3:0]             tag_err_opcode;
  logic [ NUM_CPORTS-1:0][NUM_SLICES-1:0] sweep_done;
  logic [ NUM_CPORTS-1:0][NUM_SLICES-1:0][WAY_W:0] exerr_count;
  line_addr_t [NUM_SLICES-1:0]            exerr_line;
  logic [ NUM_CPORTS-1:0][NUM_SLICES-1:0] busy;
  logic [ NUM_CPORTS-1:0][NUM_SLICES-1:0] retry;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_err
    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_by_slice
      assign tag_err_detail[port][slice] = slc_regs_status[slice].tag_err
          && (slc_regs_status[slice].tag_err_port == port_idx_t'(port));
      assign tag_err[port][slice] = tag_err_detail[port][slice]
          || slc_regs_status[slice].tag_err_ports[port];
      assign tag_err_dat[port][slice] = tag_err_detail[port][slice]
          && slc_regs_status[slice].tag_err_dat;
    end
  end

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice_err
    assign tag_err_htag[slice] = slc_regs_status[slice].tag_err_htag;
    assign tag_err_opcode[slice] = slc_regs_status[slice].tag_err_opcode;
    assign exerr_line[slice] = slc_regs_status[slice].exerr_line;
  end

  for (genvar port = 0; port < NUM_CPORTS; port++) begin : g_sweep
    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_by_slice
      assign sweep_done[port][slice] = slc_regs_status[slice].sweep_done[port];
      assign exerr_count[port][slice] = slc_regs_status[slice].exerr_count[port];
    end
  end

  for (genvar port = 0; port < NUM_CPORTS; port++) begin : g_retry
    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_by_slice
      assign retry[port][slice] = slc_regs_status[slice].retry_port[port];
    end
  end

  for (genvar port = 0; port < NUM_CPORTS; port++) begin : g_busy
    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_by_slice
      assign busy[port][slice] = slc_regs_status[slice].busy[port];
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_write
    assign port_write[port] = reg_write && sel_port && (addr_index == 4'(port));
  end

  for (genvar port = 0; port < NUM_CPORTS; port++) begin : g_cport
    ihn_regs_port #(
        .PORT_ID(port)
    ) u_port (
        .clk              (clk),
        .rst_n            (rst_n),
        .reg_write        (port_write[port]),
        .reg_offset       (addr_offset),
        .reg_wdata        (apb_hn_pwdata),
        .reg_rdata        (port_rdata[port]),
        .reg_mapped       (port_mapped[port]),
        .reg_protected    (port_protected[port]),
        .cnt_enable       (cnt_enable_q),
        .cnt_clear        (cnt_clear),
        .init_done        (init_done_q),
        .cl_hn_coh_req    (cl_hn_coh_req[port]),
        .hn_cl_coh_ack    (hn_cl_coh_ack[port]),
        .regs_cp_table    (regs_cp_table[port]),
        .regs_cp_in_domain(regs_cp_in_domain[port]),
        .cp_regs_link_up  (cp_regs_link_up[port]),
        .cp_regs_err      (cp_regs_err[port]),
        .cp_regs_err_kind (cp_regs_err_kind[port]),
        .cp_regs_err_info (cp_regs_err_info[port]),
        .cp_regs_req      (cp_regs_req[port]),
        .regs_cp_link_hold(regs_cp_link_hold[port]),
        .slc_busy         (busy[port]),
        .slc_tag_err      (tag_err[port]),
        .slc_tag_err_dat  (tag_err_dat[port]),
        .slc_retry        (retry[port]),
        .slc_tag_err_htag (tag_err_htag),
        .slc_tag_err_opcode(tag_err_opcode),
        .slc_tag_err_detail(tag_err_detail[port]),
        .slc_sweep_done   (sweep_done[port]),
        .slc_exerr_count  (exerr_count[port]),
        .slc_exerr_line   (exerr_line),
        .regs_slc_sweep   (port_sweep[port]),
        .perr_event       (port_perr_event[port]),
        .link_event       (port_link_event[port]),
        .coh_event        (port_coh_event[port]),
        .exerr_event      (port_exerr_event[port])
    );
  end

  // I/O PORTS
  // Tag errors of the slices and AXI rule breaks of the bridge share one record.
  for (genvar io = 0; io < NUM_IOPORTS; io++) begin : g_ioport
    localparam int unsigned Port = NUM_CPORTS + io;
    localparam int unsigned NumEvents = NUM_SLICES + 1;

    logic [NumEvents-1:0]      err_valid;
    logic [NumEvents-1:0][3:0] err_kind;
    logic [NumEvents-1:0][2:0] err_channel;
    logic [NumEvents-1:0][3:0] err_opcode;
    logic [NumEvents-1:0][7:0] err_tag;
    logic [         31:0]      perr_rdata;
    logic                      perr_mapped;
    logic [         31:0]      cnt_req_q;
    logic [         31:0]      cnt_retry_q;
    logic [          1:0]      req_taken;
    logic                      cnt_req_en;
    logic                      cnt_retry_en;
    logic [NUM_SLICES-1:0]     retry_any;
    logic [         31:0]      retry_sum;

    assign err_valid[0] = io_regs_status[io].axi_err;
    assign err_kind[0] = ERR_AXI;
    assign err_channel[0] = io_regs_status[io].axi_err_write ? CHANNEL_AXI_WRITE : CHANNEL_AXI_READ;
    assign err_opcode[0] = '0;
    assign err_tag[0] = 8'(io_regs_status[io].axi_err_id);

    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_tag
      assign err_valid[1+slice] = tag_err[Port][slice];
      assign err_kind[1+slice] = 4'(PERR_TAG);
      assign err_channel[1+slice] = tag_err_dat[Port][slice] ? CHANNEL_DAT : CHANNEL_RSP;
      assign err_opcode[1+slice] = tag_err_detail[Port][slice] ? tag_err_opcode[slice] : '0;
      assign err_tag[1+slice] = tag_err_detail[Port][slice] ? 8'(tag_err_htag[slice]) : '0;
      assign retry_any[slice] = slc_regs_status[slice].retry_port[Port];
    end

    ihn_regs_perr #(
        .NUM_EVENTS(NumEvents)
    ) u_perr (
        .clk          (clk),
        .rst_n        (rst_n),
        .event_valid  (err_valid),
        .event_kind   (err_kind),
        .event_channel(err_channel),
        .event_opcode (err_opcode),
        .event_tag    (err_tag),
        .reg_write    (port_write[Port]),
        .reg_offset   (addr_offset),
        .reg_wdata_lsb(apb_hn_pwdata[0]),
        .reg_rdata    (perr_rdata),
        .reg_mapped   (perr_mapped)
    );

    assign io_perr_event[io] = |err_valid;

    // Requests taken are the AR and AW handshakes of the bridge
    assign req_taken = 2'(io_regs_status[io].ar_taken) + 2'(io_regs_status[io].aw_taken);
    assign cnt_req_en = cnt_clear || (cnt_enable_q && (req_taken != '0));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cnt_req_q <= '0;
      end else if (cnt_req_en) begin
        cnt_req_q <= cnt_clear ? '0 : cnt_req_q + 32'(req_taken);
      end
    end

    always_comb begin
      retry_sum = '0;
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
        retry_sum = retry_sum + 32'(retry_any[slice]);
      end
    end

    assign cnt_retry_en = cnt_clear || (cnt_enable_q && (retry_any != '0));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        cnt_retry_q <= '0;
      end else if (cnt_retry_en) begin
        cnt_retry_q <= cnt_clear ? '0 : cnt_retry_q + retry_sum;
      end
    end

    always_comb begin
      port_mapped[Port] = 1'b1;
      port_rdata[Port]  = '0;
      case (addr_offset)
        OFFSET_PORT_STATUS: begin
          port_rdata[Port] = '0;
        end
        OFFSET_CNT_REQ: begin
          port_rdata[Port] = cnt_req_q;
        end
        OFFSET_CNT_RETRY: begin
          port_rdata[Port] = cnt_retry_q;
        end
        OFFSET_PORT_INFO: begin
          port_rdata[Port][1:0] = KIND_IO;
        end
        default: begin
          port_mapped[Port] = perr_mapped;
          port_rdata[Port]  = perr_rdata;
        end
      endcase
    end

    assign port_protected[Port] = 1'b0;
  end

  // SLICES
  logic [NUM_SLICES-1:0][31:0] slice_rdata;
  logic [NUM_SLICES-1:0]       slice_mapped;
  logic [NUM_SLICES-1:0]       slice_ce_event;
  logic [NUM_SLICES-1:0]       slice_ue_event;
  logic [NUM_SLICES-1:0]       slice_merr_event;

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    ihn_regs_slice u_slice (
        .clk            (clk),
        .rst_n          (rst_n),
        .reg_write      (reg_write && sel_slice && (addr_index == 4'(slice))),
        .reg_offset     (addr_offset),
        .reg_wdata_lsb  (apb_hn_pwdata[0]),
        .reg_rdata      (slice_rdata[slice]),
        .reg_mapped     (slice_mapped[slice]),
        .cnt_enable     (cnt_enable_q),
        .cnt_clear      (cnt_clear),
        .slc_regs_status(slc_regs_status[slice]),
        .ce_event       (slice_ce_event[slice]),
        .ue_event       (slice_ue_event[slice]),
        .merr_event     (slice_merr_event[slice])
    );
  end

  // SLICE CONFIGURATION
  for (genvar port = 0; port < NUM_CPORTS; port++) begin : g_policy
    assign regs_slc_cfg.policy[port] = regs_cp_table[port].policy;
  end

  assign regs_slc_cfg.domain    = regs_cp_in_domain;
  assign regs_slc_cfg.link_up   = cp_regs_link_up;
  assign regs_slc_cfg.sweep     = port_sweep;
  assign regs_slc_cfg.age_limit = aging_q;

  for (genvar class_idx = 0; class_idx < NUM_QOS; class_idx++) begin : g_reserve
    assign regs_slc_cfg.reserve[class_idx] = trk_count_t'(reserve_q[class_idx]);
  end

  // INTERRUPTS
  // An event in the cycle of a clearing write wins.
  logic [NUM_IRQ-1:0] irq_event;
  logic [NUM_IRQ-1:0] irq_status_q;
  logic [NUM_IRQ-1:0] irq_status_d;
  logic [NUM_IRQ-1:0] irq_clear;
  logic               irq_status_en;
  logic [NUM_IRQ-1:0] irq_enable_q;

  assign irq_event[IRQ_CE] = |slice_ce_event;
  assign irq_event[IRQ_UE] = |slice_ue_event;
  assign irq_event[IRQ_PERR] = (|port_perr_event) || (|io_perr_event);
  assign irq_event[IRQ_MERR] = |slice_merr_event;
  assign irq_event[IRQ_EXERR] = |port_exerr_event;
  assign irq_event[IRQ_LINK] = |port_link_event;
  assign irq_event[IRQ_COH] = |port_coh_event;

  assign irq_clear     = (global_write && (addr_offset == OFFSET_IRQ_STATUS)) ?
                         apb_hn_pwdata[NUM_IRQ-1:0] : '0;
  assign irq_status_d = (irq_status_q & ~irq_clear) | irq_event;
  assign irq_status_en = (irq_clear != '0) || (irq_event != '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else if (irq_status_en) begin
      irq_status_q <= irq_status_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (global_write && (addr_offset == OFFSET_IRQ_ENABLE)) begin
      irq_enable_q <= apb_hn_pwdata[NUM_IRQ-1:0];
    end
  end

  assign hn_irq = |(irq_status_q & irq_enable_q);

  // DECODE AND READ
  logic [31:0] global_rdata;
  logic        global_mapped;
  logic        global_refused;
  logic [31:0] dbg_setstate_word;

  assign dbg_setstate_word = 32'(dbg_state_code_q);

  always_comb begin
    global_mapped  = 1'b1;
    global_refused = 1'b0;
    global_rdata   = '0;
    case (addr_offset)
      OFFSET_ID: begin
        global_rdata = ID_VALUE;
      end
      OFFSET_BUILD0: begin
        global_rdata = BUILD0_VALUE;
      end
      OFFSET_BUILD1: begin
        global_rdata = BUILD1_VALUE;
      end
      OFFSET_STATUS: begin
        global_rdata[0] = init_done_q;
      end
      OFFSET_IRQ_STATUS: begin
        global_rdata[NUM_IRQ-1:0] = irq_status_q;
      end
      OFFSET_IRQ_ENABLE: begin
        global_rdata[NUM_IRQ-1:0] = irq_enable_q;
      end
      OFFSET_CNT_CTRL: begin
        global_rdata[0] = cnt_enable_q;
      end
      OFFSET_QOS_RESERVE: begin
        for (int unsigned class_idx = 0; class_idx < NUM_QOS; class_idx++) begin
          global_rdata[8*class_idx+:RESERVE_W] = reserve_q[class_idx];
        end
        global_refused = (32'(reserve_sum) > RESERVE_LIMIT);
      end
      OFFSET_QOS_AGING: begin
        global_rdata[7:0] = aging_q;
      end
      OFFSET_DBG_CTRL: begin
        global_rdata[0+:SET_FIELD_W] = dbg_set_q;
        global_rdata[16+:WAY_W] = dbg_way_q;
        global_rdata[24+:SLICE_FIELD_W] = dbg_slice_q;
        global_rdata[31] = (dbg_state_q != DBG_IDLE);
        global_refused = (dbg_state_q != DBG_IDLE) || !init_done_q || !dbg_target_ok;
      end
      OFFSET_DBG_ENTRY: begin
        global_rdata = dbg_entry_q[ENTRY_DATA_W-1:0];
      end
      OFFSET_DBG_ENTRY_CHECK: begin
        global_rdata[ENTRY_CODE_W-ENTRY_DATA_W-1:0] = dbg_entry_q[ENTRY_CODE_W-1:ENTRY_DATA_W];
      end
      OFFSET_DBG_SETSTATE: begin
        global_rdata = dbg_setstate_word;
      end
      OFFSET_LOST_CLEAR: begin
        global_rdata[0+:SET_FIELD_W]    = lost_set_q;
        global_rdata[24+:SLICE_FIELD_W] = lost_slice_q;
        global_rdata[31]                = lost_busy_q;
        global_refused                  = lost_busy_q || !init_done_q || !dbg_target_ok;
      end
      default: begin
        global_mapped = 1'b0;
      end
    endcase
  end

  always_comb begin
    addr_mapped   = 1'b0;
    write_refused = 1'b0;
    read_data     = '0;
    if (sel_global) begin
      addr_mapped   = global_mapped;
      write_refused = global_refused;
      read_data     = global_rdata;
    end else if (sel_port) begin
      addr_mapped   = port_mapped[addr_index[PORT_SEL_W-1:0]];
      write_refused = port_protected[addr_index[PORT_SEL_W-1:0]];
      read_data     = port_rdata[addr_index[PORT_SEL_W-1:0]];
    end else if (sel_slice) begin
      addr_mapped = slice_mapped[addr_index[SLICE_SEL_W-1:0]];
      read_data   = slice_rdata[addr_index[SLICE_SEL_W-1:0]];
    end
  end

endmodule
