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

    // Link handshake levels, read in PORT_STATUS
    input cport_vec_t hn_cl_link_req,
    input cport_vec_t cl_hn_link_ack,

    // Caching-port adapters
    output logic                        regs_cp_init_done,
    output table_t     [NUM_CPORTS-1:0] regs_cp_table,
    output cport_vec_t                  regs_cp_in_domain,
    input  cport_vec_t                  cp_regs_link_up,
    input  cport_vec_t                  cp_regs_err,
    input  prot_err_e  [NUM_CPORTS-1:0] cp_regs_err_kind,
    input  txn_t       [NUM_CPORTS-1:0] cp_regs_err_info,
    input  logic       [NUM_CPORTS-1:0][3:0] cp_regs_err_opcode,
    input  logic       [NUM_CPORTS-1:0][2:0] cp_regs_err_channel,
    input  cport_vec_t                  port_regs_acks,  // COMP_ACKs on their way to a slice
    input  cport_vec_t                  cp_regs_req,
    input  cport_vec_t                  port_regs_pending,  // requests that no slice counts busy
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

  localparam logic [31:0] ID_VALUE = 32'h4948_0100;
  localparam logic [31:0] BUILD0_VALUE = {
    8'(NUM_WAYS), 8'(NUM_TRK), 4'd0, 4'(NUM_SLICES), 4'(NUM_IOPORTS), 4'(NUM_CPORTS)
  };
  localparam logic [31:0] BUILD1_VALUE = {8'd0, 8'(TAG_W), 16'(NUM_SETS)};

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
  localparam logic [7:0] AGING_RESET = 8'd48;
  localparam int unsigned SLICE_FIELD_W = 2;
  localparam int unsigned SET_FIELD_W = 10;
  localparam int unsigned SLICE_SEL_W = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;
  localparam int unsigned PORT_SEL_W = $clog2(NUM_PORTS);

  // Reset reservation: an eighth of the trackers for class 3, a sixteenth for classes 2 and 1
  localparam logic [NUM_QOS-1:0][RESERVE_W-1:0] RESERVE_RESET = {
    RESERVE_W'(NUM_TRK / 16), RESERVE_W'(NUM_TRK / 32), RESERVE_W'(NUM_TRK / 32), RESERVE_W'(0)
  };

  // APB
  // The address and write data hold from setup to access, so their decode is
  // registered in the setup phase, and the access phase sees the address only
  // through flops. Read data and errors come from those flops in the access
  // phase, which needs no wait state. A write is registered in its access cycle
  // and lands in the next one, before the earliest next access can see it.
  typedef struct packed {
    logic       aligned;       // word address
    logic       sel_global;
    logic       sel_port;
    logic       sel_slice;
    logic [3:0] index;
    logic [7:0] offset;
    logic       reserve_over;  // QoS reservations over their limit
    logic       target_ok;     // slice and set of a debug or lost-flag write exist
  } apb_decode_t;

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
  logic        mapped;
  logic        reserve_over;
  logic        target_ok;
  apb_decode_t decode_q;
  logic        write_refused;
  logic        slverr;
  logic        access_write;
  logic        reg_write;
  logic [31:0] reg_wdata;
  logic [31:0] read_data;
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

  // Setup phase
  assign addr_region = apb_hn_paddr[15:12];
  assign addr_index = apb_hn_paddr[11:8];
  assign addr_offset = apb_hn_paddr[7:0];
  assign sel_global = (addr_region == REGION_GLOBAL) && (addr_index == '0);
  assign sel_port = (addr_region == REGION_PORT) && (32'(addr_index) < NUM_PORTS);
  assign sel_slice = (addr_region == REGION_SLICE) && (32'(addr_index) < NUM_SLICES);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      decode_q <= '0;
    end else if (setup) begin
      decode_q <= '{
          aligned: apb_hn_paddr[1:0] == 2'b00,
          sel_global: sel_global,
          sel_port: sel_port,
          sel_slice: sel_slice,
          index: addr_index,
          offset: addr_offset,
          reserve_over: reserve_over,
          target_ok: target_ok
      };
    end
  end

  // Access phase
  assign mapped = addr_mapped && decode_q.aligned;
  assign slverr = access && (!mapped
                             || (apb_hn_pwrite && ((apb_hn_pstrb != 4'b1111) || write_refused)));
  assign access_write = access && apb_hn_pwrite && !slverr;

  // Write stage
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reg_write <= 1'b0;
    end else begin
      reg_write <= access_write;
    end
  end

  always_ff @(posedge clk) begin
    if (access_write) begin
      reg_wdata <= apb_hn_pwdata;
    end
  end

  assign hn_apb_pready  = pready_q;
  assign hn_apb_prdata  = read_data;
  assign hn_apb_pslverr = slverr;
  assign unused_pprot   = ^apb_hn_pprot;

  // SLICE STATUS
  // Events and error reports are registered once, because some come from the
  // s0 arbitration of the slice in the same cycle. The busy, sweep and init
  // flags stay direct, since the coherence and sweep handshakes wait on them,
  // and so do the protocol errors, which the error records register. The
  // memory read and write events stay direct too: the memory interface
  // registers its handshakes already, and a second stage would move them a
  // cycle past the rule that a counter loses the event of its clear's cycle.
  slc_status_t [NUM_SLICES-1:0] status_q;
  slc_status_t [NUM_SLICES-1:0] slice_status;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
    end else begin
      status_q <= slc_regs_status;
    end
  end

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_status
    always_comb begin
      slice_status[slice]            = status_q[slice];
      slice_status[slice].init_done  = slc_regs_status[slice].init_done;
      slice_status[slice].busy       = slc_regs_status[slice].busy;
      slice_status[slice].sweep_done = slc_regs_status[slice].sweep_done;
      slice_status[slice].events.mem_read  = slc_regs_status[slice].events.mem_read;
      slice_status[slice].events.mem_write = slc_regs_status[slice].events.mem_write;
    end
  end

  // PORT EVENTS
  // The request events and the bridge's AR and AW counts feed counters only,
  // so they are registered once too. The bridge's AXI rule error goes to the
  // error record direct, because it leaves a flop of the bridge and the
  // record has its own event stage.
  cport_vec_t                   cp_req_q;
  logic       [NUM_IOPORTS-1:0] io_ar_taken_q;
  logic       [NUM_IOPORTS-1:0] io_aw_taken_q;
  io_status_t [NUM_IOPORTS-1:0] io_status;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cp_req_q      <= '0;
      io_ar_taken_q <= '0;
      io_aw_taken_q <= '0;
    end else begin
      cp_req_q <= cp_regs_req;
      for (int unsigned io = 0; io < NUM_IOPORTS; io++) begin
        io_ar_taken_q[io] <= io_regs_status[io].ar_taken;
        io_aw_taken_q[io] <= io_regs_status[io].aw_taken;
      end
    end
  end

  for (genvar io = 0; io < NUM_IOPORTS; io++) begin : g_io_status
    always_comb begin
      io_status[io]          = io_regs_status[io];
      io_status[io].ar_taken = io_ar_taken_q[io];
      io_status[io].aw_taken = io_aw_taken_q[io];
    end
  end

  // INIT
  logic init_done_q;
  logic init_done_all;

  always_comb begin
    init_done_all = 1'b1;
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      init_done_all = init_done_all && slice_status[slice].init_done;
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

  assign global_write = reg_write && decode_q.sel_global;
  assign cnt_clear    = global_write && (decode_q.offset == OFFSET_CNT_CTRL) && reg_wdata[1];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_enable_q <= 1'b1;
    end else if (global_write && (decode_q.offset == OFFSET_CNT_CTRL)) begin
      cnt_enable_q <= reg_wdata[0];
    end
  end

  // The sum is checked in the setup phase and the value written a cycle after access
  always_comb begin
    reserve_sum = '0;
    for (int unsigned class_idx = 0; class_idx < NUM_QOS; class_idx++) begin
      reserve_wdata[class_idx] = reg_wdata[8*class_idx+:RESERVE_W];
      reserve_sum = reserve_sum + (RESERVE_W + 2)'(apb_hn_pwdata[8*class_idx+:RESERVE_W]);
    end
  end

  assign reserve_over = (32'(reserve_sum) > RESERVE_LIMIT);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reserve_q <= RESERVE_RESET;
    end else if (global_write && (decode_q.offset == OFFSET_QOS_RESERVE)) begin
      reserve_q <= reserve_wdata;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aging_q <= AGING_RESET;
    end else if (global_write && (decode_q.offset == OFFSET_QOS_AGING)) begin
      aging_q <= reg_wdata[7:0];
    end
  end

  // DEBUG READ AND LOST-FLAG CLEAR
  logic [    SET_FIELD_W-1:0] dbg_set;
  way_t                       dbg_way;
  logic [  SLICE_FIELD_W-1:0] dbg_slice;
  logic                       dbg_busy;
  logic [   ENTRY_CODE_W-1:0] dbg_entry_code;
  logic [SETSTATE_CODE_W-1:0] dbg_state_code;
  logic [    SET_FIELD_W-1:0] lost_set;
  logic [  SLICE_FIELD_W-1:0] lost_slice;
  logic                       lost_busy;

  // A debug or lost-flag operation must name a slice and set of this build
  assign target_ok = (32'(apb_hn_pwdata[24+:SLICE_FIELD_W]) < NUM_SLICES)
                     && (32'(apb_hn_pwdata[0+:SET_FIELD_W]) < NUM_SETS);

  ihn_regs_dbg #(
      .SET_FIELD_W  (SET_FIELD_W),
      .SLICE_FIELD_W(SLICE_FIELD_W)
  ) u_dbg (
      .clk                  (clk),
      .rst_n                (rst_n),
      .dbg_start            (global_write && (decode_q.offset == OFFSET_DBG_CTRL)),
      .lost_start           (global_write && (decode_q.offset == OFFSET_LOST_CLEAR)),
      .reg_wdata            (reg_wdata),
      .dbg_set              (dbg_set),
      .dbg_way              (dbg_way),
      .dbg_slice            (dbg_slice),
      .dbg_busy             (dbg_busy),
      .dbg_entry_code       (dbg_entry_code),
      .dbg_state_code       (dbg_state_code),
      .lost_set             (lost_set),
      .lost_slice           (lost_slice),
      .lost_busy            (lost_busy),
      .regs_slc_dbg_req     (regs_slc_dbg_req),
      .slc_regs_dbg_ack     (slc_regs_dbg_ack),
      .slc_regs_dbg_rsp     (slc_regs_dbg_rsp),
      .regs_slc_lost_clr_req(regs_slc_lost_clr_req),
      .slc_regs_lost_clr_ack(slc_regs_lost_clr_ack)
  );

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

  // Protocol errors that the slices find, by port. Acknowledge and snoop answer
  // errors come with every port's home tag, and a slice finds at most one data
  // beat, one held request and one re-send without a credit grant per cycle.
  // They are taken from the slices directly, because the error record
  // registers its events itself.
  localparam int unsigned SLC_ERR_KINDS = 5;
  localparam logic [3:0] ERR_TAG = 4'd3;
  localparam logic [3:0] ERR_RESEND = 4'd7;
  localparam logic [3:0] ERR_SNOOPRSP = 4'd8;
  localparam logic [3:0] ERR_HELD = 4'd12;
  localparam logic [2:0] CHANNEL_REQ = 3'd0;
  localparam logic [2:0] CHANNEL_RSP = 3'd1;
  localparam logic [2:0] CHANNEL_DAT = 3'd2;

  perr_event_t [ NUM_CPORTS-1:0][NUM_SLICES*SLC_ERR_KINDS-1:0] cport_slc_err;
  perr_event_t [  NUM_PORTS-1:0][           NUM_SLICES-1:0] dat_err;
  logic [ NUM_CPORTS-1:0][NUM_SLICES-1:0] sweep_done;
  logic [ NUM_CPORTS-1:0][NUM_SLICES-1:0][WAY_W:0] exerr_count;
  line_addr_t [NUM_SLICES-1:0]            exerr_line;
  logic [ NUM_CPORTS-1:0][NUM_SLICES-1:0] busy;
  logic [ NUM_CPORTS-1:0][NUM_SLICES-1:0] retry;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_err
    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_by_slice
      logic dat_here;

      assign dat_here = slc_regs_status[slice].dat_err
          && (slc_regs_status[slice].dat_err_port == port_idx_t'(port));
      assign dat_err[port][slice] = '{
              valid: dat_here,
              kind: ERR_TAG,
              channel: CHANNEL_DAT,
              opcode: slc_regs_status[slice].dat_err_kind,
              tag: 8'(slc_regs_status[slice].dat_err_htag)
          };
    end
  end

  for (genvar port = 0; port < NUM_CPORTS; port++) begin : g_cport_err
    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_by_slice
      logic held_here;
      logic resend_here;

      assign held_here = slc_regs_status[slice].held_err
          && (slc_regs_status[slice].held_err_port == port_idx_t'(port));
      assign resend_here = slc_regs_status[slice].resend_err
          && (slc_regs_status[slice].resend_err_port == port_idx_t'(port));

      assign cport_slc_err[port][SLC_ERR_KINDS*slice] = '{
              valid: slc_regs_status[slice].ack_err_ports[port],
              kind: ERR_TAG,
              channel: CHANNEL_RSP,
              opcode: 4'(RSPI_COMP_ACK),
              tag: 8'(slc_regs_status[slice].ack_err_htag[port])
          };
      assign cport_slc_err[port][SLC_ERR_KINDS*slice+1] = '{
              valid: slc_regs_status[slice].snp_err_ports[port],
              kind: slc_regs_status[slice].snp_err_rule[port] ? ERR_SNOOPRSP : ERR_TAG,
              channel: CHANNEL_RSP,
              opcode: '0,
              tag: 8'(slc_regs_status[slice].snp_err_htag[port])
          };
      assign cport_slc_err[port][SLC_ERR_KINDS*slice+2] = dat_err[port][slice];
      assign cport_slc_err[port][SLC_ERR_KINDS*slice+3] = '{
              valid: held_here,
              kind: ERR_HELD,
              channel: CHANNEL_REQ,
              opcode: 4'(slc_regs_status[slice].held_err_op),
              tag: 8'(slc_regs_status[slice].held_err_txn)
          };
      assign cport_slc_err[port][SLC_ERR_KINDS*slice+4] = '{
              valid: resend_here,
              kind: ERR_RESEND,
              channel: CHANNEL_REQ,
              opcode: 4'(slc_regs_status[slice].resend_err_op),
              tag: 8'(slc_regs_status[slice].resend_err_txn)
          };
    end
  end

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice_err
    assign exerr_line[slice] = slice_status[slice].exerr_line;
  end

  for (genvar port = 0; port < NUM_CPORTS; port++) begin : g_sweep
    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_by_slice
      assign sweep_done[port][slice] = slice_status[slice].sweep_done[port];
      assign exerr_count[port][slice] = slice_status[slice].exerr_count[port];
    end
  end

  for (genvar port = 0; port < NUM_CPORTS; port++) begin : g_retry
    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_by_slice
      assign retry[port][slice] = slice_status[slice].retry_port[port];
    end
  end

  for (genvar port = 0; port < NUM_CPORTS; port++) begin : g_busy
    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_by_slice
      assign busy[port][slice] = slice_status[slice].busy[port];
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_port_write
    assign port_write[port] = reg_write && decode_q.sel_port && (decode_q.index == 4'(port));
  end

  for (genvar port = 0; port < NUM_CPORTS; port++) begin : g_cport
    ihn_regs_port #(
        .PORT_ID      (port),
        .SLC_ERR_KINDS(SLC_ERR_KINDS)
    ) u_port (
        .clk              (clk),
        .rst_n            (rst_n),
        .reg_write        (port_write[port]),
        .reg_write_access (access && apb_hn_pwrite && decode_q.sel_port
                           && (decode_q.index == 4'(port))),
        .reg_offset       (decode_q.offset),
        .reg_read_offset  (decode_q.offset),
        .reg_wdata        (reg_wdata),
        .reg_rdata        (port_rdata[port]),
        .reg_mapped       (port_mapped[port]),
        .reg_protected    (port_protected[port]),
        .cnt_enable       (cnt_enable_q),
        .cnt_clear        (cnt_clear),
        .init_done        (init_done_q),
        .cl_hn_coh_req    (cl_hn_coh_req[port]),
        .hn_cl_coh_ack    (hn_cl_coh_ack[port]),
        .hn_cl_link_req   (hn_cl_link_req[port]),
        .cl_hn_link_ack   (cl_hn_link_ack[port]),
        .regs_cp_table    (regs_cp_table[port]),
        .regs_cp_in_domain(regs_cp_in_domain[port]),
        .cp_regs_link_up  (cp_regs_link_up[port]),
        .cp_regs_err      (cp_regs_err[port]),
        .cp_regs_err_kind (cp_regs_err_kind[port]),
        .cp_regs_err_info (cp_regs_err_info[port]),
        .cp_regs_err_opcode(cp_regs_err_opcode[port]),
        .cp_regs_err_channel(cp_regs_err_channel[port]),
        .port_regs_acks   (port_regs_acks[port]),
        .cp_regs_req      (cp_req_q[port]),
        .port_regs_pending(port_regs_pending[port]),
        .regs_cp_link_hold(regs_cp_link_hold[port]),
        .slc_busy         (busy[port]),
        .slc_retry        (retry[port]),
        .slc_err          (cport_slc_err[port]),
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
  for (genvar io = 0; io < NUM_IOPORTS; io++) begin : g_ioport
    localparam int unsigned Port = NUM_CPORTS + io;

    logic [NUM_SLICES-1:0] retry_any;

    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_retry_by_slice
      assign retry_any[slice] = slice_status[slice].retry_port[Port];
    end

    ihn_regs_io u_io (
        .clk               (clk),
        .rst_n             (rst_n),
        .reg_write         (port_write[Port]),
        .reg_offset        (decode_q.offset),
        .reg_read_offset   (decode_q.offset),
        .reg_wdata_lsb     (reg_wdata[0]),
        .reg_rdata         (port_rdata[Port]),
        .reg_mapped        (port_mapped[Port]),
        .cnt_enable        (cnt_enable_q),
        .cnt_clear         (cnt_clear),
        .io_regs_status    (io_status[io]),
        .slc_dat_err       (dat_err[Port]),
        .slc_retry         (retry_any),
        .perr_event        (io_perr_event[io])
    );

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
        .reg_write      (reg_write && decode_q.sel_slice && (decode_q.index == 4'(slice))),
        .reg_offset     (decode_q.offset),
        .reg_read_offset(decode_q.offset),
        .reg_wdata_lsb  (reg_wdata[0]),
        .reg_rdata      (slice_rdata[slice]),
        .reg_mapped     (slice_mapped[slice]),
        .cnt_enable     (cnt_enable_q),
        .cnt_clear      (cnt_clear),
        .slc_regs_status(slice_status[slice]),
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

  // The clear lands a cycle after its access, and spares the bits whose event
  // came in the access cycle, as if it had landed then.
  logic [NUM_IRQ-1:0] irq_event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_event_q <= '0;
    end else begin
      irq_event_q <= irq_event;
    end
  end

  assign irq_clear     = (global_write && (decode_q.offset == OFFSET_IRQ_STATUS)) ?
                         reg_wdata[NUM_IRQ-1:0] & ~irq_event_q : '0;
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
    end else if (global_write && (decode_q.offset == OFFSET_IRQ_ENABLE)) begin
      irq_enable_q <= reg_wdata[NUM_IRQ-1:0];
    end
  end

  assign hn_irq = |(irq_status_q & irq_enable_q);

  // READ DECODE
  logic [31:0] global_rdata;
  logic        global_mapped;

  always_comb begin
    global_mapped = 1'b1;
    global_rdata  = '0;
    case (decode_q.offset)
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
      end
      OFFSET_QOS_AGING: begin
        global_rdata[7:0] = aging_q;
      end
      OFFSET_DBG_CTRL: begin
        global_rdata[0+:SET_FIELD_W] = dbg_set;
        global_rdata[16+:WAY_W] = dbg_way;
        global_rdata[24+:SLICE_FIELD_W] = dbg_slice;
        global_rdata[31] = dbg_busy;
      end
      OFFSET_DBG_ENTRY: begin
        global_rdata = dbg_entry_code[ENTRY_DATA_W-1:0];
      end
      OFFSET_DBG_ENTRY_CHECK: begin
        global_rdata[ENTRY_CODE_W-ENTRY_DATA_W-1:0] = dbg_entry_code[ENTRY_CODE_W-1:ENTRY_DATA_W];
      end
      OFFSET_DBG_SETSTATE: begin
        global_rdata = 32'(dbg_state_code);
      end
      OFFSET_LOST_CLEAR: begin
        global_rdata[0+:SET_FIELD_W]    = lost_set;
        global_rdata[24+:SLICE_FIELD_W] = lost_slice;
        global_rdata[31]                = lost_busy;
      end
      default: begin
        global_mapped = 1'b0;
      end
    endcase
  end

  always_comb begin
    addr_mapped = 1'b0;
    read_data   = '0;
    if (decode_q.sel_global) begin
      addr_mapped = global_mapped;
      read_data   = global_rdata;
    end else if (decode_q.sel_port) begin
      addr_mapped = port_mapped[decode_q.index[PORT_SEL_W-1:0]];
      read_data   = port_rdata[decode_q.index[PORT_SEL_W-1:0]];
    end else if (decode_q.sel_slice) begin
      addr_mapped = slice_mapped[decode_q.index[SLICE_SEL_W-1:0]];
      read_data   = slice_rdata[decode_q.index[SLICE_SEL_W-1:0]];
    end
  end

  // WRITE REFUSAL
  always_comb begin
    write_refused = 1'b0;
    if (decode_q.sel_global) begin
      case (decode_q.offset)
        OFFSET_QOS_RESERVE: begin
          write_refused = decode_q.reserve_over;
        end
        OFFSET_DBG_CTRL: begin
          write_refused = dbg_busy || !init_done_q || !decode_q.target_ok;
        end
        OFFSET_LOST_CLEAR: begin
          write_refused = lost_busy || !init_done_q || !decode_q.target_ok;
        end
        default: begin
          write_refused = 1'b0;
        end
      endcase
    end else if (decode_q.sel_port) begin
      write_refused = port_protected[decode_q.index[PORT_SEL_W-1:0]];
    end
  end

endmodule
