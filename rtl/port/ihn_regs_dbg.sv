// Debug read and lost-flag clear engines of the register block.
module ihn_regs_dbg
  import ihn_pkg::*;
#(
    parameter int unsigned SET_FIELD_W   = 10,
    parameter int unsigned SLICE_FIELD_W = 2
) (
    input logic clk,
    input logic rst_n,

    // Register writes that start an operation
    input logic        dbg_start,
    input logic        lost_start,
    // verilator lint_off UNUSEDSIGNAL
    input logic [31:0] reg_wdata,   // set, way and slice fields only
    // verilator lint_on UNUSEDSIGNAL

    // Register fields
    output logic [    SET_FIELD_W-1:0] dbg_set,
    output way_t                       dbg_way,
    output logic [  SLICE_FIELD_W-1:0] dbg_slice,
    output logic                       dbg_busy,
    output logic [   ENTRY_CODE_W-1:0] dbg_entry_code,
    output logic [SETSTATE_CODE_W-1:0] dbg_state_code,
    output logic [    SET_FIELD_W-1:0] lost_set,
    output logic [  SLICE_FIELD_W-1:0] lost_slice,
    output logic                       lost_busy,

    // Slices
    output slc_dbg_req_t [NUM_SLICES-1:0] regs_slc_dbg_req,
    input  logic         [NUM_SLICES-1:0] slc_regs_dbg_ack,
    input  slc_dbg_rsp_t [NUM_SLICES-1:0] slc_regs_dbg_rsp,
    output slc_dbg_req_t [NUM_SLICES-1:0] regs_slc_lost_clr_req,
    input  logic         [NUM_SLICES-1:0] slc_regs_lost_clr_ack
);

  localparam int unsigned SLICE_SEL_W = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;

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
  logic                               dbg_ack;
  slc_dbg_rsp_t                       dbg_rsp;
  logic                               dbg_capture;
  logic                               dbg_capture_q;
  logic         [   ENTRY_CODE_W-1:0] dbg_rsp_entry_q;
  logic         [SETSTATE_CODE_W-1:0] dbg_rsp_state_q;
  logic         [   ENTRY_CODE_W-1:0] dbg_entry_q;
  logic         [SETSTATE_CODE_W-1:0] dbg_state_code_q;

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
      dbg_set_q   <= reg_wdata[0+:SET_FIELD_W];
      dbg_way_q   <= reg_wdata[16+:WAY_W];
      dbg_slice_q <= reg_wdata[24+:SLICE_FIELD_W];
    end
  end

  // The answer comes with the slice's acknowledge in its s0 cycle, so it is
  // registered once, without an enable, before the capture, and the read stays
  // busy until then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dbg_capture_q <= 1'b0;
    end else begin
      dbg_capture_q <= dbg_capture;
    end
  end

  always_ff @(posedge clk) begin
    dbg_rsp_entry_q <= dbg_rsp.entry_code;
    dbg_rsp_state_q <= dbg_rsp.state_code;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dbg_entry_q      <= '0;
      dbg_state_code_q <= '0;
    end else if (dbg_capture_q) begin
      dbg_entry_q      <= dbg_rsp_entry_q;
      dbg_state_code_q <= dbg_rsp_state_q;
    end
  end

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_dbg_req
    assign regs_slc_dbg_req[slice].valid = (dbg_state_q == DBG_REQ)
                                           && (dbg_slice_q == SLICE_FIELD_W'(slice));
    assign regs_slc_dbg_req[slice].set = set_t'(dbg_set_q);
    assign regs_slc_dbg_req[slice].way = dbg_way_q;
  end

  assign dbg_set        = dbg_set_q;
  assign dbg_way        = dbg_way_q;
  assign dbg_slice      = dbg_slice_q;
  assign dbg_busy       = (dbg_state_q != DBG_IDLE) || dbg_capture_q;
  assign dbg_entry_code = dbg_entry_q;
  assign dbg_state_code = dbg_state_code_q;

  // LOST-FLAG CLEAR
  logic                     lost_busy_q;
  logic                     lost_ack;
  logic                     lost_busy_en;
  logic [  SET_FIELD_W-1:0] lost_set_q;
  logic [SLICE_FIELD_W-1:0] lost_slice_q;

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
      lost_set_q   <= reg_wdata[0+:SET_FIELD_W];
      lost_slice_q <= reg_wdata[24+:SLICE_FIELD_W];
    end
  end

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_lost_req
    assign regs_slc_lost_clr_req[slice].valid = lost_busy_q
                                                && (lost_slice_q == SLICE_FIELD_W'(slice));
    assign regs_slc_lost_clr_req[slice].set = set_t'(lost_set_q);
    assign regs_slc_lost_clr_req[slice].way = '0;
  end

  assign lost_set   = lost_set_q;
  assign lost_slice = lost_slice_q;
  assign lost_busy  = lost_busy_q;

endmodule
