// Registers of one slice: status, error records and event counters.
module ihn_regs_slice
  import ihn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register access, offsets within the slice block
    input  logic        reg_write,
    input  logic [ 7:0] reg_offset,       // access phase
    input  logic [ 7:0] reg_read_offset,  // access phase
    input  logic        reg_wdata_lsb,
    output logic [31:0] reg_rdata,
    output logic        reg_mapped,

    input logic cnt_enable,
    input logic cnt_clear,

    input slc_status_t slc_regs_status,

    // Interrupt events
    output logic ce_event,
    output logic ue_event,
    output logic merr_event
);

  localparam int unsigned COUNT_W = 32;
  localparam int unsigned NUM_COUNTERS = $bits(slc_events_t);
  localparam int unsigned COUNTER_IDX_W = $clog2(NUM_COUNTERS);
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;
  localparam int unsigned CE_ADD_W = WAY_W + 1;  // width of a lookup's corrected ways

  localparam logic [7:0] OFFSET_STATUS = 8'h00;
  localparam logic [7:0] OFFSET_CE_COUNT = 8'h10;
  localparam logic [7:0] OFFSET_UE_INFO = 8'h14;
  localparam logic [7:0] OFFSET_MERR_INFO = 8'h20;
  localparam logic [7:0] OFFSET_MERR_ADDR_LO = 8'h24;
  localparam logic [7:0] OFFSET_MERR_ADDR_HI = 8'h28;
  localparam logic [7:0] OFFSET_CNT_FIRST = 8'h40;

  logic unused_port_events;

  // Tag errors, retries, sweeps and exit errors are recorded per port, outside this block
  assign unused_port_events = ^{
    slc_regs_status.ack_err_ports,
    slc_regs_status.ack_err_htag,
    slc_regs_status.snp_err_ports,
    slc_regs_status.snp_err_rule,
    slc_regs_status.snp_err_htag,
    slc_regs_status.dat_err,
    slc_regs_status.dat_err_port,
    slc_regs_status.dat_err_htag,
    slc_regs_status.dat_err_kind,
    slc_regs_status.held_err,
    slc_regs_status.held_err_port,
    slc_regs_status.held_err_txn,
    slc_regs_status.held_err_op,
    slc_regs_status.resend_err,
    slc_regs_status.resend_err_port,
    slc_regs_status.resend_err_txn,
    slc_regs_status.resend_err_op,
    slc_regs_status.retry_port,
    slc_regs_status.sweep_done,
    slc_regs_status.exerr,
    slc_regs_status.exerr_count,
    slc_regs_status.exerr_line
  };

  assign ce_event = slc_regs_status.ce;
  assign ue_event = slc_regs_status.ue;
  assign merr_event = slc_regs_status.mem_err;

  // CORRECTED ERRORS
  // Every corrected word of a lookup counts. A report without a count is one.
  logic [COUNT_W-1:0] ce_count_q;
  logic               ce_clear;
  logic [COUNT_W-1:0] ce_added;
  logic [COUNT_W-1:0] ce_count_sum;
  logic [  CE_ADD_W:0] ce_low_sum;
  logic               ce_overflow;
  logic [COUNT_W-1:0] ce_count_d;
  logic               ce_count_en;

  assign ce_clear = reg_write && (reg_offset == OFFSET_CE_COUNT);
  assign ce_added = !slc_regs_status.ce ? '0 : (slc_regs_status.ce_ways == '0) ? COUNT_W'(1)
      : COUNT_W'(slc_regs_status.ce_ways);
  // The clear selects after the add, to keep the write decode off the carry
  // chain, and the count saturates on a carry found from the low bits and the
  // all-ones test of the others, beside the add rather than after it.
  assign ce_count_sum = ce_count_q + ce_added;
  assign ce_low_sum = {1'b0, ce_count_q[CE_ADD_W-1:0]} + {1'b0, ce_added[CE_ADD_W-1:0]};
  assign ce_overflow = ce_low_sum[CE_ADD_W] && (&ce_count_q[COUNT_W-1:CE_ADD_W]);
  assign ce_count_d = ce_clear ? ce_added : ce_overflow ? COUNT_MAX : ce_count_sum;
  assign ce_count_en = ce_clear || slc_regs_status.ce;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ce_count_q <= '0;
    end else if (ce_count_en) begin
      ce_count_q <= ce_count_d;
    end
  end

  // UNCORRECTABLE ERROR RECORD
  // Records keep their first error, and an error in the cycle of the clearing
  // write starts the new record.
  logic ue_clear;
  logic ue_load;
  logic ue_valid_q;
  logic ue_overflow_q;
  logic ue_set_state_q;
  way_t ue_way_q;
  set_t ue_set_q;

  assign ue_clear = reg_write && (reg_offset == OFFSET_UE_INFO) && reg_wdata_lsb;
  assign ue_load  = slc_regs_status.ue && (!ue_valid_q || ue_clear);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ue_valid_q    <= 1'b0;
      ue_overflow_q <= 1'b0;
    end else if (ue_clear || slc_regs_status.ue) begin
      ue_valid_q    <= slc_regs_status.ue;
      ue_overflow_q <= slc_regs_status.ue && (!ue_load || slc_regs_status.ue_more);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ue_set_state_q <= 1'b0;
      ue_way_q       <= '0;
      ue_set_q       <= '0;
    end else if (ue_load || ue_clear) begin
      ue_set_state_q <= ue_load && slc_regs_status.ue_set_state;
      ue_way_q       <= ue_load ? slc_regs_status.ue_way : '0;
      ue_set_q       <= ue_load ? slc_regs_status.ue_set : '0;
    end
  end

  // MEMORY ERROR RECORD
  logic       merr_clear;
  logic       merr_load;
  logic       merr_valid_q;
  logic       merr_overflow_q;
  axi_resp_e  merr_resp_q;
  logic       merr_write_q;
  line_addr_t merr_line_q;

  assign merr_clear = reg_write && (reg_offset == OFFSET_MERR_INFO) && reg_wdata_lsb;
  assign merr_load  = slc_regs_status.mem_err && (!merr_valid_q || merr_clear);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merr_valid_q    <= 1'b0;
      merr_overflow_q <= 1'b0;
    end else if (merr_clear || slc_regs_status.mem_err) begin
      merr_valid_q    <= slc_regs_status.mem_err;
      merr_overflow_q <= slc_regs_status.mem_err && (!merr_load || slc_regs_status.mem_err_both);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      merr_resp_q  <= AXI_OKAY;
      merr_write_q <= 1'b0;
      merr_line_q  <= '0;
    end else if (merr_load || merr_clear) begin
      merr_resp_q  <= merr_load ? slc_regs_status.mem_err_resp : AXI_OKAY;
      merr_write_q <= merr_load && slc_regs_status.mem_err_write;
      merr_line_q <= merr_load ? line_of(slc_regs_status.mem_err_addr) : '0;
    end
  end

  // EVENT COUNTERS
  // Counter n sits at offset 0x40 + 4n in the order lookup, hit, snoop, retry,
  // memory read, memory write.
  logic [NUM_COUNTERS-1:0]              counter_event;
  logic [NUM_COUNTERS-1:0][COUNT_W-1:0] counter_q;

  assign counter_event[0] = slc_regs_status.events.lookup;
  assign counter_event[1] = slc_regs_status.events.hit;
  assign counter_event[2] = slc_regs_status.events.snoop;
  assign counter_event[3] = slc_regs_status.events.retry;
  assign counter_event[4] = slc_regs_status.events.mem_read;
  assign counter_event[5] = slc_regs_status.events.mem_write;

  for (genvar n = 0; n < NUM_COUNTERS; n++) begin : g_counter
    logic counter_en;

    assign counter_en = cnt_clear || (cnt_enable && counter_event[n]);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        counter_q[n] <= '0;
      end else if (counter_en) begin
        counter_q[n] <= cnt_clear ? '0 : counter_q[n] + COUNT_W'(1);
      end
    end
  end

  // READ
  logic [              7:0] counter_offset;
  logic [COUNTER_IDX_W-1:0] counter_idx;
  logic                     counter_hit;

  assign counter_offset = reg_read_offset - OFFSET_CNT_FIRST;
  assign counter_idx = counter_offset[2+:COUNTER_IDX_W];
  assign counter_hit = (reg_read_offset >= OFFSET_CNT_FIRST)
      && (counter_offset < 8'(4 * NUM_COUNTERS));

  always_comb begin
    reg_mapped = 1'b1;
    reg_rdata  = '0;
    case (reg_read_offset)
      OFFSET_STATUS: begin
        reg_rdata[0] = slc_regs_status.init_done;
        reg_rdata[8+:NUM_CPORTS] = slc_regs_status.busy;
      end
      OFFSET_CE_COUNT: begin
        reg_rdata = ce_count_q;
      end
      OFFSET_UE_INFO: begin
        reg_rdata[0]         = ue_valid_q;
        reg_rdata[1]         = ue_overflow_q;
        reg_rdata[2]         = ue_set_state_q;
        reg_rdata[7:4]       = ue_way_q;
        reg_rdata[16+:SET_W] = ue_set_q;
      end
      OFFSET_MERR_INFO: begin
        reg_rdata[0]   = merr_valid_q;
        reg_rdata[1]   = merr_overflow_q;
        reg_rdata[2]   = merr_write_q;
        reg_rdata[5:4] = merr_resp_q;
      end
      OFFSET_MERR_ADDR_LO: begin
        reg_rdata[31:LINE_OFFSET_W] = merr_line_q[31-LINE_OFFSET_W:0];
      end
      OFFSET_MERR_ADDR_HI: begin
        reg_rdata[ADDR_W-33:0] = merr_line_q[LINE_ADDR_W-1:32-LINE_OFFSET_W];
      end
      default: begin
        reg_mapped = counter_hit;
        for (int unsigned n = 0; n < NUM_COUNTERS; n++) begin
          if (counter_hit && (counter_idx == COUNTER_IDX_W'(n))) begin
            reg_rdata = counter_q[n];
          end
        end
      end
    endcase
  end

endmodule
