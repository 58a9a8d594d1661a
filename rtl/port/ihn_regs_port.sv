// Registers of one caching port: translation table, coherence handshake, errors and counters.
module ihn_regs_port
  import ihn_pkg::*;
#(
    parameter int unsigned PORT_ID = 0,
    parameter int unsigned SLC_ERR_KINDS = 5
) (
    input logic clk,
    input logic rst_n,

    // Register access, offsets within the port block
    input  logic        reg_write,
    input  logic        reg_write_access,  // a write to this block in its access cycle
    input  logic [ 7:0] reg_offset,       // access phase
    input  logic [ 7:0] reg_read_offset,  // access phase
    input  logic [31:0] reg_wdata,
    output logic [31:0] reg_rdata,
    output logic        reg_mapped,
    output logic        reg_protected, // table write refused in this state

    input logic cnt_enable,
    input logic cnt_clear,
    input logic init_done,

    // Coherence handshake
    input  logic cl_hn_coh_req,
    output logic hn_cl_coh_ack,

    // Link handshake levels
    input logic hn_cl_link_req,
    input logic cl_hn_link_ack,

    // Port adapter
    output table_t    regs_cp_table,
    output logic      regs_cp_in_domain,
    input  logic      cp_regs_link_up,
    input  logic      cp_regs_err,
    input  prot_err_e cp_regs_err_kind,
    input  txn_t      cp_regs_err_info,
    input  logic [3:0] cp_regs_err_opcode,
    input  logic [2:0] cp_regs_err_channel,
    input  logic      cp_regs_req,
    input  logic      port_regs_pending,  // requests of the port that no slice counts busy
    input  logic      port_regs_acks,  // COMP_ACKs of the port on their way to a slice
    output logic      regs_cp_link_hold,  // the link may not come up again yet

    // Slices
    input logic [NUM_SLICES-1:0] slc_busy,         // the port has work or messages in the slice
    input logic [NUM_SLICES-1:0] slc_retry,        // a RETRY was sent to the port
    input perr_event_t [NUM_SLICES*SLC_ERR_KINDS-1:0] slc_err,  // protocol errors found in the slices
    input logic [NUM_SLICES-1:0] slc_sweep_done,
    input logic [NUM_SLICES-1:0][WAY_W:0] slc_exerr_count,
    input line_addr_t [NUM_SLICES-1:0] slc_exerr_line,
    output logic regs_slc_sweep,

    // Interrupt events
    output logic perr_event,
    output logic link_event,
    output logic coh_event,
    output logic exerr_event
);

  localparam int unsigned EXIT_QUIET_CYCLES = 4;
  localparam int unsigned QUIET_W = $clog2(EXIT_QUIET_CYCLES + 1);
  localparam int unsigned NUM_ERR_EVENTS = 3 + NUM_SLICES * SLC_ERR_KINDS;
  localparam int unsigned COUNT_W = 32;

  // Register offsets
  localparam logic [7:0] OFFSET_STATUS = 8'h00;
  localparam logic [7:0] OFFSET_INFO = 8'h04;
  localparam logic [7:0] OFFSET_POLICY = 8'h10;
  localparam logic [7:0] OFFSET_GRANT_MAP = 8'h14;
  localparam logic [7:0] OFFSET_SNOOP_MAP = 8'h18;
  localparam logic [7:0] OFFSET_REQ_MAP0 = 8'h20;
  localparam logic [7:0] OFFSET_REQ_MAP1 = 8'h24;
  localparam logic [7:0] OFFSET_REQ_MAP2 = 8'h28;
  localparam logic [7:0] OFFSET_REQ_MAP3 = 8'h2C;
  localparam logic [7:0] OFFSET_EXERR_INFO = 8'h50;
  localparam logic [7:0] OFFSET_EXERR_ADDR_LO = 8'h54;
  localparam logic [7:0] OFFSET_EXERR_ADDR_HI = 8'h58;
  localparam logic [7:0] OFFSET_CNT_REQ = 8'h80;
  localparam logic [7:0] OFFSET_CNT_RETRY = 8'h84;
  localparam int unsigned EXERR_COUNT_W = 16;
  localparam logic [EXERR_COUNT_W-1:0] EXERR_COUNT_MAX = '1;
  localparam int unsigned EXERR_SUM_W = WAY_W + 1 + $clog2(NUM_SLICES + 1);

  // Register-map codes of errors, channels and port kinds
  localparam logic [3:0] ERR_LINK = 4'd9;
  localparam logic [3:0] ERR_COH = 4'd10;
  localparam logic [2:0] CHANNEL_LINK = 3'd3;
  localparam logic [2:0] CHANNEL_COH = 3'd4;
  localparam logic [1:0] KIND_MESI = 2'd1;
  localparam logic [1:0] KIND_MEI = 2'd2;

  localparam table_t RESET_TABLE = reset_table(CPORT_IS_MEI[PORT_ID], CPORT_READ_NONALLOC[PORT_ID]);

  typedef enum logic [2:0] {
    COH_DOWN     = 3'd0,
    COH_OUT      = 3'd1,
    COH_ENTERING = 3'd2,
    COH_IN       = 3'd3,
    COH_EXITING  = 3'd4
  } coh_state_e;

  // COHERENCE HANDSHAKE
  // The port leaves the domain as soon as the request falls, and the slices sweep
  // its presence bits. The acknowledge waits until every slice has swept and no
  // slice has reported the port busy for EXIT_QUIET_CYCLES cycles, which covers
  // the snoops that slices launch from the domain they saw before the exit. A link
  // lost in the domain runs the same cleanup in the DOWN state.
  coh_state_e               coh_state_q;
  coh_state_e               coh_state_d;
  logic                     coh_state_en;
  logic                     coh_req_q;
  logic                     link_up_q;
  logic                     in_domain_q;
  logic                     coh_ack_q;
  logic                     busy_any;
  logic       [QUIET_W-1:0] quiet_q;
  logic       [QUIET_W-1:0] quiet_d;
  logic                     quiet_en;
  logic                     quiet_done;
  logic                     link_err;
  logic                     coh_err;
  logic                     sweep_all;
  logic                     cleanup_q;  // link lost in the domain, sweep still running
  logic                     cleanup_start;
  logic                     cleanup_en;
  logic                     sweep_q;
  logic                     settling;

  assign busy_any   = |slc_busy;
  assign sweep_all  = &slc_sweep_done;
  assign quiet_done = (quiet_q == QUIET_W'(EXIT_QUIET_CYCLES));
  assign settling   = (coh_state_q == COH_EXITING) || cleanup_q;

  always_comb begin
    coh_state_d = coh_state_q;
    if (!cp_regs_link_up) begin
      coh_state_d = COH_DOWN;
    end else begin
      case (coh_state_q)
        COH_DOWN: begin
          if (!cleanup_q) begin
            coh_state_d = COH_OUT;
          end
        end
        // A write accepted in its access cycle lands in the next one, so the
        // table stays writable for that cycle.
        COH_OUT: begin
          if (cl_hn_coh_req && init_done && !reg_write_access) begin
            coh_state_d = COH_ENTERING;
          end
        end
        COH_ENTERING: begin
          coh_state_d = COH_IN;
        end
        COH_IN: begin
          if (!cl_hn_coh_req) begin
            coh_state_d = COH_EXITING;
          end
        end
        COH_EXITING: begin
          if (quiet_done) begin
            coh_state_d = COH_OUT;
          end
        end
        default: begin
          coh_state_d = COH_DOWN;
        end
      endcase
    end
  end

  assign coh_state_en = (coh_state_d != coh_state_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coh_state_q <= COH_DOWN;
      in_domain_q <= 1'b0;
      coh_ack_q   <= 1'b0;
    end else if (coh_state_en) begin
      coh_state_q <= coh_state_d;
      in_domain_q <= (coh_state_d == COH_ENTERING) || (coh_state_d == COH_IN);
      coh_ack_q   <= (coh_state_d == COH_IN) || (coh_state_d == COH_EXITING);
    end
  end

  assign quiet_d  = !settling || busy_any || !sweep_all ? '0 : quiet_q + QUIET_W'(1);
  assign quiet_en = !settling || busy_any || !sweep_all || !quiet_done;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      quiet_q <= '0;
    end else if (quiet_en) begin
      quiet_q <= quiet_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coh_req_q <= 1'b0;
      link_up_q <= 1'b0;
    end else begin
      coh_req_q <= cl_hn_coh_req;
      link_up_q <= cp_regs_link_up;
    end
  end

  assign regs_cp_in_domain = in_domain_q;
  assign hn_cl_coh_ack = coh_ack_q;

  // Cleanup after a link lost in the domain
  assign cleanup_start = link_up_q && !cp_regs_link_up
                         && ((coh_state_q == COH_ENTERING) || (coh_state_q == COH_IN)
                             || (coh_state_q == COH_EXITING));
  assign cleanup_en = cleanup_start || (cleanup_q && quiet_done);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cleanup_q <= 1'b0;
    end else if (cleanup_en) begin
      cleanup_q <= cleanup_start;
    end
  end

  // The sweep bit rises with the domain bit already clear and falls when the
  // acknowledge falls or the cleanup ends.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_q <= 1'b0;
    end else begin
      sweep_q <= ((coh_state_q == COH_EXITING) && (coh_state_d == COH_EXITING))
                 || cleanup_start || (cleanup_q && !quiet_done);
    end
  end

  assign regs_slc_sweep = sweep_q;

  // The hold rises in the cycle in which the fall is seen, a cycle before
  // cleanup_q, because the adapter decides in that cycle whether to raise its
  // request again.
  assign regs_cp_link_hold = cleanup_start || cleanup_q || busy_any;

  // A link lost while the port is in or leaving the domain, or while it has any
  // request outstanding, is an error. A request on its way from the crossbar to
  // a tracker shows only as busy after the drop, so busy seen while the lost link
  // is still down is an error of the same loss, once. Busy in the cycle of the
  // drop is left out while a COMP_ACK of the port is still on its way to a slice,
  // because the tracker that waits for it is busy only until it arrives. So is a
  // coherence request
  // that rises before the last exit finished or falls before its entry finished.
  logic link_fall;
  logic link_err_now;
  logic link_err_late;
  logic pending_q;
  logic loss_q;      // the link fell and is not up again
  logic loss_err_q;  // the loss was recorded
  logic loss_en;

  assign link_fall = link_up_q && !cp_regs_link_up;
  assign link_err_now = link_fall
                        && ((coh_state_q == COH_ENTERING) || (coh_state_q == COH_IN)
                            || (coh_state_q == COH_EXITING) || (busy_any && !port_regs_acks)
                            || pending_q || port_regs_pending);
  assign link_err_late = loss_q && !loss_err_q && busy_any;
  assign link_err = link_err_now || link_err_late;
  assign loss_en = link_fall || link_err_late || (loss_q && cp_regs_link_up);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else begin
      pending_q <= port_regs_pending;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loss_q     <= 1'b0;
      loss_err_q <= 1'b0;
    end else if (loss_en) begin
      loss_q     <= !cp_regs_link_up;
      loss_err_q <= !cp_regs_link_up && link_err;
    end
  end

  assign coh_err  = cp_regs_link_up
                    && ((cl_hn_coh_req && !coh_req_q && (coh_state_q == COH_EXITING))
                        || (!cl_hn_coh_req && (coh_state_q == COH_ENTERING)));

  assign link_event = (link_up_q != cp_regs_link_up);
  assign coh_event  = ((coh_state_q == COH_ENTERING) && (coh_state_d == COH_IN))
                      || ((coh_state_q == COH_EXITING) && (coh_state_d == COH_OUT));

  // TRANSLATION TABLE
  table_t table_q;
  logic table_writable;
  logic write_policy;
  logic write_grant_map;
  logic write_snoop_map;
  logic [3:0] write_req_map;
  logic is_table_offset;

  logic [7:0] unused_reserved_wdata;

  assign unused_reserved_wdata = {reg_wdata[31:29], reg_wdata[23:21], reg_wdata[15], reg_wdata[7]};
  assign table_writable  = (coh_state_q == COH_DOWN) || (coh_state_q == COH_OUT);
  assign write_policy    = reg_write && (reg_offset == OFFSET_POLICY);
  assign write_grant_map = reg_write && (reg_offset == OFFSET_GRANT_MAP);
  assign write_snoop_map = reg_write && (reg_offset == OFFSET_SNOOP_MAP);

  for (genvar word = 0; word < 4; word++) begin : g_req_map_write
    assign write_req_map[word] = reg_write && (reg_offset == OFFSET_REQ_MAP0 + 8'(4 * word));
  end

  assign is_table_offset = (reg_offset >= OFFSET_POLICY) && (reg_offset <= OFFSET_REQ_MAP3)
                           && (reg_offset != 8'h1C);
  assign reg_protected = is_table_offset && !table_writable;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_q.policy <= RESET_TABLE.policy;
    end else if (write_policy) begin
      table_q.policy.can_hold_s    <= reg_wdata[0];
      table_q.policy.read_nonalloc <= reg_wdata[1];
      table_q.policy.silent_evict  <= reg_wdata[2];
      table_q.policy.unshared_uc   <= reg_wdata[3];
    end
  end

  for (genvar code = 0; code < 4; code++) begin : g_state_map
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        table_q.grantmap[code] <= RESET_TABLE.grantmap[code];
      end else if (write_grant_map) begin
        table_q.grantmap[code].holdable <= reg_wdata[4*code+2];
        table_q.grantmap[code].state    <= reg_wdata[4*code+:NATIVE_STATE_W];
      end
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        table_q.snpmap[code] <= RESET_TABLE.snpmap[code];
      end else if (write_snoop_map) begin
        table_q.snpmap[code] <= reg_wdata[4*code+:NATIVE_SNP_W];
      end
    end
  end

  for (genvar opcode = 0; opcode < NUM_NATIVE_OPS; opcode++) begin : g_req_map
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        table_q.reqmap[opcode] <= RESET_TABLE.reqmap[opcode];
      end else if (write_req_map[opcode/4]) begin
        table_q.reqmap[opcode].valid <= reg_wdata[8*(opcode%4)+4];
        table_q.reqmap[opcode].op    <= op_e'(reg_wdata[8*(opcode%4)+:4]);
      end
    end
  end

  // An entry naming no canonical request is unmapped
  always_comb begin
    regs_cp_table = table_q;
    for (int unsigned opcode = 0; opcode < NUM_NATIVE_OPS; opcode++) begin
      regs_cp_table.reqmap[opcode].valid = table_q.reqmap[opcode].valid
                                           && (table_q.reqmap[opcode].op <= OP_MAKE_INVALID);
    end
  end

  // PROTOCOL ERRORS
  logic [NUM_ERR_EVENTS-1:0]      err_valid;
  logic [NUM_ERR_EVENTS-1:0][3:0] err_kind;
  logic [NUM_ERR_EVENTS-1:0][2:0] err_channel;
  logic [NUM_ERR_EVENTS-1:0][3:0] err_opcode;
  logic [NUM_ERR_EVENTS-1:0][7:0] err_tag;
  logic [              31:0]      perr_rdata;
  logic                           perr_mapped;

  assign err_valid[0]   = cp_regs_err;
  assign err_kind[0]    = 4'(cp_regs_err_kind);
  assign err_channel[0] = cp_regs_err_channel;
  assign err_opcode[0]  = cp_regs_err_opcode;
  assign err_tag[0]     = cp_regs_err_info;

  assign err_valid[1]   = link_err;
  assign err_kind[1]    = ERR_LINK;
  assign err_channel[1] = CHANNEL_LINK;
  assign err_opcode[1]  = '0;
  assign err_tag[1]     = '0;

  assign err_valid[2]   = coh_err;
  assign err_kind[2]    = ERR_COH;
  assign err_channel[2] = CHANNEL_COH;
  assign err_opcode[2]  = '0;
  assign err_tag[2]     = '0;

  for (genvar event_idx = 0; event_idx < NUM_SLICES * SLC_ERR_KINDS; event_idx++) begin : g_slc_err
    assign err_valid[3+event_idx]   = slc_err[event_idx].valid;
    assign err_kind[3+event_idx]    = slc_err[event_idx].kind;
    assign err_channel[3+event_idx] = slc_err[event_idx].channel;
    assign err_opcode[3+event_idx]  = slc_err[event_idx].opcode;
    assign err_tag[3+event_idx]     = slc_err[event_idx].tag;
  end

  assign perr_event = |err_valid;

  ihn_regs_perr #(
      .NUM_EVENTS(NUM_ERR_EVENTS)
  ) u_perr (
      .clk            (clk),
      .rst_n          (rst_n),
      .event_valid    (err_valid),
      .event_kind     (err_kind),
      .event_channel  (err_channel),
      .event_opcode   (err_opcode),
      .event_tag      (err_tag),
      .reg_write      (reg_write),
      .reg_offset     (reg_offset),
      .reg_read_offset(reg_read_offset),
      .reg_wdata_lsb  (reg_wdata[0]),
      .reg_rdata      (perr_rdata),
      .reg_mapped     (perr_mapped)
  );

  // REQUEST COUNTER
  logic [COUNT_W-1:0] cnt_req_q;
  logic               cnt_req_en;

  assign cnt_req_en = cnt_clear || (cnt_enable && cp_regs_req);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_req_q <= '0;
    end else if (cnt_req_en) begin
      cnt_req_q <= cnt_clear ? '0 : cnt_req_q + COUNT_W'(1);
    end
  end

  // RETRY COUNTER
  // Several slices can retry the port in one cycle, so the counter adds them all
  logic [COUNT_W-1:0] cnt_retry_q;
  logic [COUNT_W-1:0] retry_sum;
  logic               cnt_retry_en;

  always_comb begin
    retry_sum = '0;
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      retry_sum = retry_sum + COUNT_W'(slc_retry[slice]);
    end
  end

  assign cnt_retry_en = cnt_clear || (cnt_enable && (slc_retry != '0));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cnt_retry_q <= '0;
    end else if (cnt_retry_en) begin
      cnt_retry_q <= cnt_clear ? '0 : cnt_retry_q + retry_sum;
    end
  end

  // EXIT ERRORS
  // Counts of every slice add up in one cycle. The first line comes from the
  // lowest slice that reports one.
  logic [EXERR_SUM_W-1:0]   exerr_sum;
  logic                     exerr_any;
  line_addr_t               exerr_first_line;
  logic                     exerr_clear;
  logic                     exerr_load;
  logic                     exerr_valid_q;
  logic [EXERR_COUNT_W-1:0] exerr_count_q;
  logic [EXERR_COUNT_W:0]   exerr_count_sum;
  logic [EXERR_COUNT_W-1:0] exerr_count_base;
  line_addr_t               exerr_line_q;

  always_comb begin
    exerr_sum = '0;
    exerr_first_line = '0;
    for (int slice = NUM_SLICES - 1; slice >= 0; slice--) begin
      exerr_sum = exerr_sum + EXERR_SUM_W'(slc_exerr_count[slice]);
      if (slc_exerr_count[slice] != '0) begin
        exerr_first_line = slc_exerr_line[slice];
      end
    end
  end

  assign exerr_any = exerr_sum != '0;
  assign exerr_clear = reg_write && (reg_offset == OFFSET_EXERR_INFO) && reg_wdata[0];
  assign exerr_load = exerr_any && (!exerr_valid_q || exerr_clear);
  assign exerr_event = exerr_any;
  assign exerr_count_base = exerr_clear ? '0 : exerr_count_q;
  assign exerr_count_sum = {1'b0, exerr_count_base} + (EXERR_COUNT_W + 1)'(exerr_sum);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exerr_valid_q <= 1'b0;
      exerr_count_q <= '0;
    end else if (exerr_clear || exerr_any) begin
      exerr_valid_q <= exerr_any;
      exerr_count_q <= exerr_count_sum[EXERR_COUNT_W] ? EXERR_COUNT_MAX
          : exerr_count_sum[EXERR_COUNT_W-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exerr_line_q <= '0;
    end else if (exerr_load || exerr_clear) begin
      exerr_line_q <= exerr_load ? exerr_first_line : '0;
    end
  end

  // READ
  always_comb begin
    reg_mapped = 1'b1;
    reg_rdata  = '0;
    case (reg_read_offset)
      OFFSET_STATUS: begin
        reg_rdata[0]    = cp_regs_link_up;
        reg_rdata[1]    = in_domain_q;
        reg_rdata[2]    = hn_cl_link_req;
        reg_rdata[3]    = cl_hn_link_ack;
        reg_rdata[4]    = cl_hn_coh_req;
        reg_rdata[5]    = coh_ack_q;
        reg_rdata[10:8] = coh_state_q;
      end
      OFFSET_INFO: begin
        reg_rdata[1:0] = CPORT_IS_MEI[PORT_ID] ? KIND_MEI : KIND_MESI;
      end
      OFFSET_POLICY: begin
        reg_rdata[0] = table_q.policy.can_hold_s;
        reg_rdata[1] = table_q.policy.read_nonalloc;
        reg_rdata[2] = table_q.policy.silent_evict;
        reg_rdata[3] = table_q.policy.unshared_uc;
      end
      OFFSET_GRANT_MAP: begin
        for (int unsigned code = 0; code < 4; code++) begin
          reg_rdata[4*code+2] = table_q.grantmap[code].holdable;
          reg_rdata[4*code+:NATIVE_STATE_W] = table_q.grantmap[code].state;
        end
      end
      OFFSET_SNOOP_MAP: begin
        for (int unsigned code = 0; code < 4; code++) begin
          reg_rdata[4*code+:NATIVE_SNP_W] = table_q.snpmap[code];
        end
      end
      OFFSET_REQ_MAP0, OFFSET_REQ_MAP1, OFFSET_REQ_MAP2, OFFSET_REQ_MAP3: begin
        for (int unsigned k = 0; k < 4; k++) begin
          reg_rdata[8*k+4]  = table_q.reqmap[4*reg_read_offset[3:2]+k].valid;
          reg_rdata[8*k+:4] = table_q.reqmap[4*reg_read_offset[3:2]+k].op;
        end
      end
      OFFSET_EXERR_INFO: begin
        reg_rdata[0] = exerr_valid_q;
        reg_rdata[31:16] = exerr_count_q;
      end
      OFFSET_EXERR_ADDR_LO: begin
        reg_rdata[31:LINE_OFFSET_W] = exerr_line_q[31-LINE_OFFSET_W:0];
      end
      OFFSET_EXERR_ADDR_HI: begin
        reg_rdata[ADDR_W-33:0] = exerr_line_q[LINE_ADDR_W-1:32-LINE_OFFSET_W];
      end
      OFFSET_CNT_RETRY: begin
        reg_rdata = cnt_retry_q;
      end
      OFFSET_CNT_REQ: begin
        reg_rdata = cnt_req_q;
      end
      default: begin
        reg_mapped = perr_mapped;
        reg_rdata  = perr_rdata;
      end
    endcase
  end

endmodule
