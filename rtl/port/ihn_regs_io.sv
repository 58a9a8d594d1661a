// Registers of one I/O port: request and retry counters and the protocol error record.
module ihn_regs_io
  import ihn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register access, offsets within the port block
    input  logic        reg_write,
    input  logic [ 7:0] reg_offset,       // access phase
    input  logic [ 7:0] reg_read_offset,  // access phase
    input  logic        reg_wdata_lsb,
    output logic [31:0] reg_rdata,
    output logic        reg_mapped,

    input logic cnt_enable,
    input logic cnt_clear,

    input io_status_t io_regs_status,

    // Tag errors of write data beats in the slices
    input perr_event_t [NUM_SLICES-1:0] slc_dat_err,
    input logic        [NUM_SLICES-1:0] slc_retry,

    output logic perr_event
);

  localparam logic [1:0] KIND_IO = 2'd3;
  localparam logic [2:0] CHANNEL_AXI_READ = 3'd5;
  localparam logic [2:0] CHANNEL_AXI_WRITE = 3'd6;
  localparam logic [3:0] ERR_AXI = 4'd11;
  localparam logic [7:0] OFFSET_PORT_STATUS = 8'h00;
  localparam logic [7:0] OFFSET_PORT_INFO = 8'h04;
  localparam logic [7:0] OFFSET_CNT_REQ = 8'h80;
  localparam logic [7:0] OFFSET_CNT_RETRY = 8'h84;
  localparam int unsigned NUM_EVENTS = NUM_SLICES + 2;

  // ERROR RECORD
  // AXI rule breaks of the bridge, the read first, and tag errors of the slices
  // share one record.
  logic [NUM_EVENTS-1:0]      err_valid;
  logic [NUM_EVENTS-1:0][3:0] err_kind;
  logic [NUM_EVENTS-1:0][2:0] err_channel;
  logic [NUM_EVENTS-1:0][3:0] err_opcode;
  logic [NUM_EVENTS-1:0][7:0] err_tag;
  logic [          31:0]      perr_rdata;
  logic                       perr_mapped;

  assign err_valid[0] = io_regs_status.rd_axi_err;
  assign err_kind[0] = ERR_AXI;
  assign err_channel[0] = CHANNEL_AXI_READ;
  assign err_opcode[0] = '0;
  assign err_tag[0] = 8'(io_regs_status.rd_axi_err_id);

  assign err_valid[1] = io_regs_status.wr_axi_err;
  assign err_kind[1] = ERR_AXI;
  assign err_channel[1] = CHANNEL_AXI_WRITE;
  assign err_opcode[1] = '0;
  assign err_tag[1] = 8'(io_regs_status.wr_axi_err_id);

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_tag
    assign err_valid[2+slice] = slc_dat_err[slice].valid;
    assign err_kind[2+slice] = slc_dat_err[slice].kind;
    assign err_channel[2+slice] = slc_dat_err[slice].channel;
    assign err_opcode[2+slice] = slc_dat_err[slice].opcode;
    assign err_tag[2+slice] = slc_dat_err[slice].tag;
  end

  ihn_regs_perr #(
      .NUM_EVENTS(NUM_EVENTS)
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
      .reg_wdata_lsb  (reg_wdata_lsb),
      .reg_rdata      (perr_rdata),
      .reg_mapped     (perr_mapped)
  );

  assign perr_event = |err_valid;

  // COUNTERS
  // Requests taken are the AR and AW handshakes of the bridge
  logic [31:0] cnt_req_q;
  logic [31:0] cnt_retry_q;
  logic [ 1:0] req_taken;
  logic        cnt_req_en;
  logic        cnt_retry_en;
  logic [31:0] retry_sum;

  assign req_taken  = 2'(io_regs_status.ar_taken) + 2'(io_regs_status.aw_taken);
  assign cnt_req_en = cnt_clear || (cnt_enable && (req_taken != '0));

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
      retry_sum = retry_sum + 32'(slc_retry[slice]);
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

  // READ
  always_comb begin
    reg_mapped = 1'b1;
    reg_rdata  = '0;
    case (reg_read_offset)
      OFFSET_PORT_STATUS: begin
        reg_rdata = '0;
      end
      OFFSET_CNT_REQ: begin
        reg_rdata = cnt_req_q;
      end
      OFFSET_CNT_RETRY: begin
        reg_rdata = cnt_retry_q;
      end
      OFFSET_PORT_INFO: begin
        reg_rdata[1:0] = KIND_IO;
      end
      default: begin
        reg_mapped = perr_mapped;
        reg_rdata  = perr_rdata;
      end
    endcase
  end

endmodule
