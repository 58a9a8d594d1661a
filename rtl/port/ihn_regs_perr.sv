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
    input  logic [ 7:0] reg_read_offset,  // access phase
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
  logic                     any_event_q;
  logic [              3:0] first_kind_q;
  logic [              2:0] first_channel_q;
  logic [              3:0] first_opcode_q;
  logic [              7:0] first_tag_q;
  logic [EVENT_COUNT_W-1:0] event_count_q;
  logic                     valid_q;
  logic                     valid_en;
  logic                     record_load;
  // A kind bit that none of a port's events sets stays zero, and synthesis
  // drops its flops (bit 2 of the I/O ports' kinds)
  logic [              3:0] kind_q;
  logic [              2:0] channel_q;
  logic [              3:0] opcode_q;
  logic [              7:0] tag_q;
  logic [      COUNT_W-1:0] count_q;
  logic [      COUNT_W-1:0] count_sum;
  logic [    EVENT_COUNT_W:0] count_low_sum;
  logic                     count_overflow;
  logic [      COUNT_W-1:0] count_d;
  logic                     count_en;

  // CLEAR BY SOFTWARE
  // An error in the access cycle of the clearing write starts the new record,
  // because both the error and the write land a cycle later.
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

  // COUNT
  always_comb begin
    event_count = '0;
    for (int unsigned i = 0; i < NUM_EVENTS; i++) begin
      event_count = event_count + EVENT_COUNT_W'(event_valid[i]);
    end
  end

  // EVENT STAGE
  // The first error and the count of the cycle are registered once, since the
  // errors come from the ports and slices in the cycle they are found.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      any_event_q   <= 1'b0;
      event_count_q <= '0;
    end else begin
      any_event_q   <= any_event;
      event_count_q <= event_count;
    end
  end

  always_ff @(posedge clk) begin
    if (any_event) begin
      first_kind_q    <= first_kind;
      first_channel_q <= first_channel;
      first_opcode_q  <= first_opcode;
      first_tag_q     <= first_tag;
    end
  end

  // RECORD
  assign record_load = any_event_q && (!valid_q || clear);
  assign valid_en    = clear || any_event_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
    end else if (valid_en) begin
      valid_q <= any_event_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kind_q    <= '0;
      channel_q <= '0;
      opcode_q  <= '0;
      tag_q     <= '0;
    end else if (record_load || clear) begin
      kind_q    <= any_event_q ? first_kind_q : '0;
      channel_q <= any_event_q ? first_channel_q : '0;
      opcode_q  <= any_event_q ? first_opcode_q : '0;
      tag_q     <= any_event_q ? first_tag_q : '0;
    end
  end

  // The clear selects after the add, to keep the write decode off the carry
  // chain, and the count saturates on a carry found from the low bits and the
  // all-ones test of the others, beside the add rather than after it.
  assign count_sum = count_q + COUNT_W'(event_count_q);
  assign count_low_sum = {1'b0, count_q[EVENT_COUNT_W-1:0]} + {1'b0, event_count_q};
  assign count_overflow = count_low_sum[EVENT_COUNT_W] && (&count_q[COUNT_W-1:EVENT_COUNT_W]);
  assign count_d = clear ? COUNT_W'(event_count_q) : count_overflow ? COUNT_MAX : count_sum;
  assign count_en   = clear || any_event_q;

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
