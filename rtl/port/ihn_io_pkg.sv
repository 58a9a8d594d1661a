// AXI4 burst arithmetic and bridge constants of the I/O ports.
package ihn_io_pkg;
  import ihn_pkg::*;

  // BRIDGE SIZES
  localparam int unsigned RD_SLOTS = 128;  // read lines in flight, one reorder slot each
  localparam int unsigned RD_SLOT_W = $clog2(RD_SLOTS);
  localparam int unsigned RD_BURSTS = 16;  // read bursts accepted and not yet answered
  localparam int unsigned RD_BURST_W = $clog2(RD_BURSTS);
  localparam int unsigned WR_ENTRIES = 64;  // write lines between close and COMP
  localparam int unsigned WR_ENTRY_W = $clog2(WR_ENTRIES);
  // One data slot per entry, so a line that waits behind a write of its line
  // holds no slot that other lines need
  localparam int unsigned WR_SLOTS = WR_ENTRIES;
  localparam int unsigned WR_SLOT_W = $clog2(WR_SLOTS);
  localparam int unsigned WR_BURSTS = 8;  // write bursts accepted and not yet answered
  localparam int unsigned WR_BURST_W = $clog2(WR_BURSTS);
  localparam int unsigned NUM_CREDIT_TYPES = 4 * NUM_QOS;  // slice and class
  localparam int unsigned CREDIT_TYPE_W = $clog2(NUM_CREDIT_TYPES);
  localparam int unsigned LINE_BYTES = 64;

  // Transaction IDs: bit 7 set for writes, the low bits name the slot or entry.
  // Retried requests are kept by index, the read slots first, then the write entries.
  localparam int unsigned NUM_TXN_IDX = RD_SLOTS + WR_ENTRIES;
  localparam int unsigned TXN_IDX_W = $clog2(NUM_TXN_IDX);

  typedef logic [TXN_IDX_W-1:0] txn_idx_t;
  typedef logic [CREDIT_TYPE_W-1:0] credit_type_t;
  typedef logic [LINE_BYTES-1:0] line_be_t;

  localparam logic [1:0] AXI_BURST_FIXED = 2'b00;
  localparam logic [1:0] AXI_BURST_WRAP = 2'b10;

  function automatic txn_idx_t txn_idx(txn_t txn);
    return txn[TXN_W-1] ? txn_idx_t'(RD_SLOTS) + txn_idx_t'(txn[WR_ENTRY_W-1:0])
                        : txn_idx_t'(txn[RD_SLOT_W-1:0]);
  endfunction

  function automatic credit_type_t credit_type(slice_idx_t slice, qos_t qos);
    return {slice, qos};
  endfunction

  // BURST RULES
  // A burst that breaks one of these is answered SLVERR and not performed.
  function automatic logic axi_rule_error(io_ax_t ax);
    logic [13:0] span;
    logic [13:0] end_offset;
    logic [ 8:0] beats;
    logic        error;
    beats = 9'(ax.len) + 9'd1;
    span = 14'(ax.len) << ax.size;
    end_offset = {2'b00, ax.addr[11:0] & ~size_mask(ax.size) [11:0]} + span;
    error = 1'b0;
    if (ax.size > AXI_SIZE_32B) begin
      error = 1'b1;
    end
    case (ax.burst)
      AXI_BURST_INCR: begin
        // Last beat starts past the 4 KiB page of the first
        if (end_offset[13:12] != '0) begin
          error = 1'b1;
        end
      end
      AXI_BURST_WRAP: begin
        if (!(beats == 9'd2 || beats == 9'd4 || beats == 9'd8 || beats == 9'd16)) begin
          error = 1'b1;
        end
        if ((ax.addr[4:0] & ((5'(1) << ax.size) - 5'd1)) != '0) begin
          error = 1'b1;
        end
      end
      AXI_BURST_FIXED: begin
        if (beats > 9'd16) begin
          error = 1'b1;
        end
      end
      default: error = 1'b1;
    endcase
    return error;
  endfunction

  // RULE CHECK OF A HANDSHAKEN BURST
  // The fields of an AR or AW that the rules read, with its ID, kept in a
  // register at the handshake and judged in the next cycle
  localparam int unsigned RULE_OFFSET_W = 12;

  typedef struct packed {
    logic [IO_ID_W-1:0]       id;
    logic [RULE_OFFSET_W-1:0] offset;
    logic [7:0]               len;
    logic [2:0]               size;
    logic [1:0]               burst;
  } ax_rule_t;

  function automatic ax_rule_t ax_rule(io_ax_t ax);
    return '{
        id: ax.id,
        offset: ax.addr[RULE_OFFSET_W-1:0],
        len: ax.len,
        size: ax.size,
        burst: ax.burst
    };
  endfunction

  function automatic logic ax_rule_error(ax_rule_t rule);
    io_ax_t ax;
    ax = '0;
    ax.addr[RULE_OFFSET_W-1:0] = rule.offset;
    ax.len = rule.len;
    ax.size = rule.size;
    ax.burst = rule.burst;
    return axi_rule_error(ax);
  endfunction

  // BEAT ADDRESSES
  function automatic addr_t size_mask(logic [2:0] size);
    return (addr_t'(1) << size) - addr_t'(1);
  endfunction

  function automatic addr_t next_beat_addr(addr_t addr, logic [2:0] size, logic [7:0] len,
                                           logic [1:0] burst);
    addr_t aligned;
    addr_t wrap_mask;
    addr_t step;
    step = addr_t'(1) << size;
    aligned = addr & ~size_mask(size);
    wrap_mask = ((addr_t'(len) + addr_t'(1)) << size) - addr_t'(1);
    case (burst)
      AXI_BURST_FIXED: return addr;
      AXI_BURST_WRAP: return (addr & ~wrap_mask) | ((aligned + step) & wrap_mask);
      default: return aligned + step;
    endcase
  endfunction

  // Byte lanes of a beat within its 32-byte half line
  function automatic byte_en_t beat_lanes(addr_t addr, logic [2:0] size);
    logic [5:0] low;
    logic [5:0] high;
    byte_en_t lanes;
    low  = {1'b0, addr[4:0]};
    high = {1'b0, addr[4:0] & ~size_mask(size) [4:0]} + (6'(1) << size) - 6'd1;
    for (int unsigned lane = 0; lane < BYTE_EN_W; lane++) begin
      lanes[lane] = (6'(lane) >= low) && (6'(lane) <= high);
    end
    return lanes;
  endfunction

  // LINES OF A BURST
  // Lines a burst touches, in the order its beats first reach them. A burst
  // that keeps the rules stays in its 4 KiB page, so only the offset in the
  // page is added up.
  function automatic logic [8:0] burst_lines(io_ax_t ax);
    logic [13:0] last_offset;
    logic [ 9:0] wrap_bytes;
    wrap_bytes  = 10'(ax.len + 8'd1) << ax.size;
    last_offset = {2'b00, ax.addr[11:0] & ~size_mask(ax.size) [11:0]} + (14'(ax.len) << ax.size);
    case (ax.burst)
      AXI_BURST_FIXED: return 9'd1;
      AXI_BURST_WRAP:
      return (wrap_bytes > 10'(LINE_BYTES)) ? 9'(wrap_bytes >> LINE_OFFSET_W) : 9'd1;
      default: return 9'(last_offset[13:LINE_OFFSET_W]) - 9'(ax.addr[11:LINE_OFFSET_W]) + 9'd1;
    endcase
  endfunction

  function automatic line_addr_t next_burst_line(line_addr_t line, io_ax_t ax);
    line_addr_t wrap_mask;
    wrap_mask = ((line_addr_t'(ax.len) + line_addr_t'(1)) << ax.size >> LINE_OFFSET_W) - line_addr_t'(1);
    case (ax.burst)
      AXI_BURST_FIXED: return line;
      AXI_BURST_WRAP: return (line & ~wrap_mask) | ((line + line_addr_t'(1)) & wrap_mask);
      default: return line + line_addr_t'(1);
    endcase
  endfunction

endpackage
