// Protocol error record of one port: first error, saturating count and its registers.
module ihn_regs_perr #(
    parameter int unsigned NUM_EVENTS = 2,
    localparam int unsigned COUNT_W = 32,
    localparam int unsigned EVENT_IDX_W = (NUM_EVENTS > 1) ? $clog2(NUM_EVENTS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Errors of this cycle, the lowest index recorded first
    input logic [NUM_EVENTS-1:0]      event_valid,
    input logic [NUM_EVENTS-1:0][3:0] event_kind,
    input logic [NUM_EVENTS-1:0][2:0] event_channel,
    input logic [NUM_EVENTS-1:0][3:0] event_opcode,
    input logic [NUM_EVENTS-1:0][7:0] event_tag,

    // Register access, offsets within the port block
    input  logic        reg_write,
    input  logic [ 7:0] reg_offset,       // access phase
    input  logic [ 7:0] reg_read_offset,  // setup phase
    input  logic        reg_wdata_lsb,
    output logic [31:0] reg_rdata,
    output logic        reg_mapped
);

  localparam logic [7:0] OFFSET_INFO = 8'h40;
  localparam logic [7:0] OFFSET_MSG = 8'h44;
  localparam logic [7:0] OFFSET_COUNT = 8'h48;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam int unsigned EVENT_COUNT_W = $clog2(NUM_EVENTS + 1);

  logic                     clear;
  logic                     any_event;
  logic [  EVENT_IDX_W-1:0] unused_first_idx;
  logic [   NUM_EVENTS-1:0] first_onehot;
  logic [              3:0] first_kind;
  logic [              2:0] first_channel;
  logic [              3:0] first_opcode;
  logic [              7:0] first_tag;
  logic [EVENT_COUNT_W-1:0] event_count;
  logic                     valid_q;
  logic                     valid_en;
  logic                     record_load;
  logic [              3:0] kind_q;
  logic [              2:0] channel_q;
  logic [              3:0] opcode_q;
  logic [              7:0] tag_q;
  logic [      COUNT_W-1:0] count_q;
  logic [      COUNT_W-1:0] count_base;
  logic [        COUNT_W:0] count_sum;
  logic [      COUNT_W-1:0] count_d;
  logic                     count_en;

  // CLEAR BY SOFTWARE
  // An error in the cycle of the clearing write starts the new record.
  assign clear = reg_write && (reg_offset == OFFSET_INFO) && reg_wdata_lsb;

  // FIRST ERROR
  ihn_first_set #(
      .N(NUM_EVENTS)
  ) u_first (
      .vec   (event_valid),
      .found (any_event),
      .idx   (unused_first_idx),
      .onehot(first_onehot)
  );

  always_comb begin
    first_kind    = '0;
    first_channel = '0;
    first_opcode  = '0;
    first_tag     = '0;
    for (int unsigned i = 0; i < NUM_EVENTS; i++) begin
      first_kind    = first_kind | (first_onehot[i] ? event_kind[i] : '0);
      first_channel = first_channel | (first_onehot[i] ? event_channel[i] : '0);
      first_opcode  = first_opcode | (first_onehot[i] ? event_opcode[i] : '0);
      first_tag     = first_tag | (first_onehot[i] ? event_tag[i] : '0);
    end
  end

  assign record_load = any_event && (!valid_q || clear);
  assign valid_en    = clear || any_event;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else if (valid_en) begin
      valid_q <= any_event;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_q    <= '0;
      channel_q <= '0;
      opcode_q  <= '0;
      tag_q     <= '0;
    end else if (record_load || clear) begin
      kind_q    <= first_kind;
      channel_q <= first_channel;
      opcode_q  <= first_opcode;
      tag_q     <= first_tag;
    end
  end

  // COUNT
  always_comb begin
    event_count = '0;
    for (int unsigned i = 0; i < NUM_EVENTS; i++) begin
      event_count = event_count + EVENT_COUNT_W'(event_valid[i]);
    end
  end

  assign count_base = clear ? '0 : count_q;
  assign count_sum  = {1'b0, count_base} + (COUNT_W + 1)'(event_count);
  assign count_d    = count_sum[COUNT_W] ? COUNT_MAX : count_sum[COUNT_W-1:0];
  assign count_en   = clear || any_event;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q <= '0;
    end else if (count_en) begin
      count_q <= count_d;
    end
  end

  // READ
  always_comb begin
    reg_mapped = 1'b1;
    reg_rdata  = '0;
    case (reg_read_offset)
      OFFSET_INFO: begin
        reg_rdata[0]   = valid_q;
        reg_rdata[7:4] = kind_q;
      end
      OFFSET_MSG: begin
        reg_rdata[7:0]   = tag_q;
        reg_rdata[11:8]  = opcode_q;
        reg_rdata[14:12] = channel_q;
      end
      OFFSET_COUNT: begin
        reg_rdata = count_q;
      end
      default: begin
        reg_mapped = 1'b0;
      end
    endcase
  end

endmodule
