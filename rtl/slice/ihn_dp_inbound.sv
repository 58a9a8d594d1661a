// Inbound data beats of one slice: write modes, byte merge, atomic operands and the line-buffer write.
module ihn_dp_inbound
  import ihn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Inbound data, one beat per cycle
    input  logic          xbar_slc_dat_valid,
    input  slc_dat_t      xbar_slc_dat,
    output logic          dp_trk_dat_check_valid,
    output dp_dat_check_t dp_trk_dat_check,
    input  logic          trk_dp_dat_ok,
    input  logic          trk_dp_dat_spare,        // the beat goes to the spare line
    output logic          dp_trk_dat_valid,
    output dp_dat_event_t dp_trk_dat,
    output trk_vec_t      dp_trk_dat_hit,          // the beat's tracker, one-hot
    output logic          dp_trk_dat_spare,

    // Kept snoop beats that sit in the spare line
    input logic [NUM_TRK*BEATS-1:0] trk_dp_lb_spare,

    // Write mode of each tracker's write data
    input logic       trk_dp_wr_cfg_valid,
    input dp_wr_cfg_t trk_dp_wr_cfg,

    // Buffer reads of i0, which win the read ports
    output logic            lbuf_in_read,
    output logic            rbuf_in_read,
    output logic  [TRK_W:0] in_addr_i0,
    output logic            in_spare_i0,
    input  data_t           lbuf_rd_data,
    input  data_t           rbuf_rd_data,

    // Line-buffer write and byte masks
    output logic                                       lbuf_wr_en,
    output logic     [$clog2(2 * NUM_TRK * BEATS)-1:0] lbuf_wr_addr,
    output data_t                                      lbuf_wr_data,
    input  logic     [                        TRK_W:0] mask_rd_addr,
    output byte_en_t                                   mask_rd_data,

    // Beats whose reads go to their tracker's spare line
    output logic [NUM_TRK*BEATS-1:0] read_spare
);

  localparam int unsigned BUF_DEPTH = NUM_TRK * BEATS;
  localparam int unsigned BUF_ADDR_W = $clog2(BUF_DEPTH);
  localparam int unsigned LBUF_ADDR_W = $clog2(2 * BUF_DEPTH);

  typedef logic [BUF_ADDR_W-1:0] buf_addr_t;
  typedef logic [LBUF_ADDR_W-1:0] lbuf_addr_t;

  function automatic buf_addr_t buf_addr(trk_idx_t trk, logic beat);
    return {trk_slot(trk), beat};
  endfunction

  // Own entries first, then the spare line of every tracker
  function automatic lbuf_addr_t lbuf_addr(buf_addr_t addr, logic spare);
    return {spare, addr};
  endfunction

  // Tracker slot, one-hot
  function automatic trk_vec_t trk_hit(trk_idx_t trk);
    trk_vec_t hit;
    for (int unsigned t = 0; t < NUM_TRK; t++) begin
      hit[t] = (trk_slot(trk) == trk_slot_t'(t));
    end
    return hit;
  endfunction


  // WRITE MODES PER TRACKER
  typedef struct packed {
    dp_wr_mode_e              mode;
    logic                     old_rbuf;
    logic                     full_line;
    amo_e                     amo;
    logic                     wide;
    logic [LINE_OFFSET_W-1:0] offset;
  } wr_cfg_t;

  wr_cfg_t wr_cfg_q[NUM_TRK];

  typedef struct packed {
    amo_e                     amo;
    logic                     wide;
    logic [LINE_OFFSET_W-2:0] offset;  // operand byte in its beat
  } amo_cfg_t;

  for (genvar t = 0; t < NUM_TRK; t++) begin : g_wr_cfg
    logic wr_cfg_en;

    assign wr_cfg_en = trk_dp_wr_cfg_valid && (trk_slot(trk_dp_wr_cfg.trk) == trk_slot_t'(t));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        wr_cfg_q[t] <= '{mode: DPW_PLAIN, amo: AMO_SWAP, default: '0};
      end else if (wr_cfg_en) begin
        wr_cfg_q[t] <= '{
            mode: trk_dp_wr_cfg.mode,
            old_rbuf: trk_dp_wr_cfg.old_rbuf,
            full_line: trk_dp_wr_cfg.full_line,
            amo: trk_dp_wr_cfg.amo,
            wide: trk_dp_wr_cfg.size[0],
            offset: trk_dp_wr_cfg.offset
        };
      end
    end
  end

  // INBOUND PIPELINE
  // Every beat spends five cycles in stages i0 to i4 and is written in i4, so the
  // line buffer's one write port never sees two writes at once. i0 reads the old
  // beat of a merge or an atomic, i1 merges or hands the operand to the ALU, i3
  // offers the beat to the trackers, and i4 writes it and reports it.
  typedef struct packed {
    trk_idx_t    trk;
    dat_in_e     kind;
    logic        beat;
    logic        dirty;
    logic        cancel;
    port_idx_t   src;
    dp_wr_mode_e mode;
    logic        operand;    // the beat that holds the atomic's operand
    logic        full_line;
    byte_en_t    byte_en;
    data_t       data;
  } in_beat_t;

  logic     in_valid_i0_q;
  slc_dat_t in_dat_i0_q;
  wr_cfg_t  in_cfg_i0;
  in_beat_t in_beat_i0;
  logic     in_valid_i1_q;
  in_beat_t in_beat_i1_q;
  logic     in_rbuf_i1_q;
  amo_cfg_t in_amo_i1_q;
  logic     in_valid_i2_q;
  in_beat_t in_beat_i2_q;
  logic     in_valid_i3_q;
  in_beat_t in_beat_i3_q;
  logic     in_valid_i4_q;
  logic     in_spare_i4_q;
  trk_vec_t in_hit_i4_q;
  // verilator lint_off UNUSEDSIGNAL
  in_beat_t in_beat_i4_q;  // the source port is used by the check in i3 only
  // verilator lint_on UNUSEDSIGNAL
  byte_en_t lbuf_mask_q                                                      [BUF_DEPTH];

  // Stage i0
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_i0_q <= 1'b0;
    end else begin
      in_valid_i0_q <= xbar_slc_dat_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (xbar_slc_dat_valid) begin
      in_dat_i0_q <= xbar_slc_dat;
    end
  end

  assign in_cfg_i0 = wr_cfg_q[trk_slot(in_dat_i0_q.msg.htag.trk)];

  always_comb begin
    in_beat_i0 = '{
        trk: in_dat_i0_q.msg.htag.trk,
        kind: in_dat_i0_q.msg.kind,
        beat: in_dat_i0_q.msg.beat,
        dirty: in_dat_i0_q.msg.dirty,
        cancel: in_dat_i0_q.msg.cancel,
        src: in_dat_i0_q.src,
        mode: DPW_PLAIN,
        operand: 1'b0,
        full_line: 1'b0,
        byte_en: in_dat_i0_q.msg.byte_en,
        data: in_dat_i0_q.msg.data
    };
    if (in_dat_i0_q.msg.kind == DATI_WRITE) begin
      in_beat_i0.mode = in_cfg_i0.mode;
      in_beat_i0.operand = (in_cfg_i0.mode == DPW_ATOMIC)
          && (in_dat_i0_q.msg.beat == in_cfg_i0.offset[LINE_OFFSET_W-1]);
      in_beat_i0.full_line = in_cfg_i0.full_line;
    end
  end

  assign in_addr_i0 = buf_addr(in_beat_i0.trk, in_beat_i0.beat);
  assign in_spare_i0 = trk_dp_lb_spare[in_addr_i0];
  assign lbuf_in_read = in_valid_i0_q && ((in_beat_i0.mode == DPW_MERGE)
      || (in_beat_i0.operand && !in_cfg_i0.old_rbuf));
  assign rbuf_in_read = in_valid_i0_q && in_beat_i0.operand && in_cfg_i0.old_rbuf;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_i1_q <= 1'b0;
    end else begin
      in_valid_i1_q <= in_valid_i0_q;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid_i0_q) begin
      in_beat_i1_q <= in_beat_i0;
      in_rbuf_i1_q <= rbuf_in_read;
      in_amo_i1_q <= '{
          amo: in_cfg_i0.amo,
          wide: in_cfg_i0.wide,
          offset: in_cfg_i0.offset[LINE_OFFSET_W-2:0]
      };
    end
  end

  // Stage i1
  // The RAM read in i0 misses the writes of the four beats ahead of this one.
  // The write in i4 and the one just done (i5) are taken here, and the later two
  // in i2 and i3, since a merge keeps the old bytes apart from the write data.
  buf_addr_t in_addr_i1;
  buf_addr_t in_addr_i2;
  buf_addr_t in_addr_i3;
  buf_addr_t in_addr_i4;
  logic      last_wr_valid_q;
  buf_addr_t last_wr_addr_q;
  data_t     last_wr_data_q;
  data_t     old_i1;
  in_beat_t  in_beat_i1;

  assign in_addr_i1 = buf_addr(in_beat_i1_q.trk, in_beat_i1_q.beat);
  assign in_addr_i2 = buf_addr(in_beat_i2_q.trk, in_beat_i2_q.beat);
  assign in_addr_i3 = buf_addr(in_beat_i3_q.trk, in_beat_i3_q.beat);
  assign in_addr_i4 = buf_addr(in_beat_i4_q.trk, in_beat_i4_q.beat);

  always_comb begin
    if (in_rbuf_i1_q) begin
      old_i1 = rbuf_rd_data;
    end else if (lbuf_wr_en && (in_addr_i4 == in_addr_i1)) begin
      old_i1 = lbuf_wr_data;
    end else if (last_wr_valid_q && (last_wr_addr_q == in_addr_i1)) begin
      old_i1 = last_wr_data_q;
    end else begin
      old_i1 = lbuf_rd_data;
    end
  end

  function automatic data_t merge_bytes(byte_en_t take, data_t new_data, data_t old_data);
    data_t merged;
    for (int unsigned i = 0; i < BYTE_EN_W; i++) begin
      merged[8*i+:8] = take[i] ? new_data[8*i+:8] : old_data[8*i+:8];
    end
    return merged;
  endfunction

  always_comb begin
    in_beat_i1 = in_beat_i1_q;
    case (in_beat_i1_q.mode)
      DPW_MERGE: begin
        in_beat_i1.data = merge_bytes(in_beat_i1_q.byte_en, in_beat_i1_q.data, old_i1);
      end
      DPW_ATOMIC: begin
        in_beat_i1.data = old_i1;
      end
      default: begin
      end
    endcase
  end

  // Far-atomic ALU, its result lines up with stage i4
  // verilator lint_off UNUSEDSIGNAL
  logic     alu_dp_valid_a3;  // high with every operand beat in i4, checked by assertion
  // verilator lint_on UNUSEDSIGNAL
  data_t    alu_dp_data_a3;
  byte_en_t alu_dp_byte_en_a3;

  ihn_amo_alu u_amo_alu (
      .clk              (clk),
      .rst_n            (rst_n),
      .dp_alu_valid_a0  (in_valid_i1_q && in_beat_i1_q.operand),
      .dp_alu_amo_a0    (in_amo_i1_q.amo),
      .dp_alu_wide_a0   (in_amo_i1_q.wide),
      .dp_alu_offset_a0 (in_amo_i1_q.offset),
      .dp_alu_old_a0    (old_i1),
      .dp_alu_operand_a0(in_beat_i1_q.data),
      .alu_dp_valid_a3  (alu_dp_valid_a3),
      .alu_dp_data_a3   (alu_dp_data_a3),
      .alu_dp_byte_en_a3(alu_dp_byte_en_a3)
  );

  // Stages i2 and i3
  function automatic in_beat_t take_write(in_beat_t in_beat, buf_addr_t addr, logic wr_en,
                                          buf_addr_t wr_addr, data_t wr_data);
    in_beat_t updated;
    updated = in_beat;
    if (wr_en && (wr_addr == addr) && (in_beat.mode == DPW_MERGE)) begin
      updated.data = merge_bytes(in_beat.byte_en, in_beat.data, wr_data);
    end
    return updated;
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_i2_q <= 1'b0;
      in_valid_i3_q <= 1'b0;
    end else begin
      in_valid_i2_q <= in_valid_i1_q;
      in_valid_i3_q <= in_valid_i2_q;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid_i1_q) begin
      in_beat_i2_q <= in_beat_i1;
    end
    if (in_valid_i2_q) begin
      in_beat_i3_q <= take_write(in_beat_i2_q, in_addr_i2, lbuf_wr_en, in_addr_i4, lbuf_wr_data);
    end
  end

  // Beat check
  assign dp_trk_dat_check_valid = in_valid_i3_q;
  assign dp_trk_dat_check = '{
          trk: in_beat_i3_q.trk,
          kind: in_beat_i3_q.kind,
          beat: in_beat_i3_q.beat,
          src: in_beat_i3_q.src
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid_i4_q <= 1'b0;
    end else begin
      in_valid_i4_q <= in_valid_i3_q && trk_dp_dat_ok;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid_i3_q) begin
      in_beat_i4_q  <= take_write(in_beat_i3_q, in_addr_i3, lbuf_wr_en, in_addr_i4, lbuf_wr_data);
      in_spare_i4_q <= trk_dp_dat_spare;
      in_hit_i4_q   <= trk_hit(in_beat_i3_q.trk);
    end
  end

  // Stage i4
  // The atomic's other beat is not written, only its strobes are set. A held
  // write beat goes to the place that does not hold the kept snoop beat. A
  // snoop beat sets every strobe whatever its byte enables, because the one
  // mask of its index also serves a beat in the other place.
  byte_en_t in_mask_i4;
  logic     in_hold_i4;
  logic     in_spare_i4;

  assign lbuf_wr_en = in_valid_i4_q && !((in_beat_i4_q.mode == DPW_ATOMIC) && !in_beat_i4_q.operand);
  assign in_spare_i4 = in_spare_i4_q ^ in_hold_i4;
  assign lbuf_wr_addr = lbuf_addr(in_addr_i4, in_spare_i4);
  assign lbuf_wr_data = in_beat_i4_q.operand ? merge_bytes(
      alu_dp_byte_en_a3, alu_dp_data_a3, in_beat_i4_q.data
  ) : in_beat_i4_q.data;

  always_comb begin
    case (in_beat_i4_q.mode)
      DPW_MERGE: in_mask_i4 = '1;
      DPW_ATOMIC: begin
        if (in_beat_i4_q.full_line) begin
          in_mask_i4 = '1;
        end else if (in_beat_i4_q.operand) begin
          in_mask_i4 = alu_dp_byte_en_a3;
        end else begin
          in_mask_i4 = '0;
        end
      end
      default:   in_mask_i4 = (in_beat_i4_q.kind == DATI_SNOOP) ? '1 : in_beat_i4_q.byte_en;
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_wr_valid_q <= 1'b0;
    end else begin
      last_wr_valid_q <= lbuf_wr_en;
    end
  end

  always_ff @(posedge clk) begin
    if (lbuf_wr_en) begin
      last_wr_addr_q <= in_addr_i4;
      last_wr_data_q <= lbuf_wr_data;
    end
  end

  // HELD WRITE BEATS
  // A merge or a full-line atomic writes over dirty snoop data that memory must
  // still get if the requester's link is lost before the other beat. The first
  // write beat therefore goes to the other place of its index, and the second
  // one over its kept beat. Only when both are in do reads of the line take
  // the other place.
  // Forwarding into i1 to i3 compares the tracker and beat index whatever the
  // place, which keeps the hold and place lookups off the path into the ALU, and
  // only a duplicate beat could tell.
  typedef struct packed {
    logic [BEATS-1:0] seen;  // write beats taken since GO
    logic             held;  // a write beat sits in the other place
    logic             beat;  // its beat index
  } hold_t;

  hold_t             hold_q          [NUM_TRK];
  logic              in_hold_mode_i4;
  logic  [BEATS-1:0] in_hold_seen_i4;

  assign in_hold_mode_i4 = (in_beat_i4_q.kind == DATI_WRITE) && ((in_beat_i4_q.mode == DPW_MERGE)
      || ((in_beat_i4_q.mode == DPW_ATOMIC) && in_beat_i4_q.full_line));
  assign in_hold_i4 = in_valid_i4_q && in_hold_mode_i4 && !in_hold_seen_i4[!in_beat_i4_q.beat];

  always_comb begin
    in_hold_seen_i4 = '0;
    for (int unsigned t = 0; t < NUM_TRK; t++) begin
      in_hold_seen_i4 = in_hold_seen_i4 | ({BEATS{in_hit_i4_q[t]}} & hold_q[t].seen);
    end
  end

  for (genvar t = 0; t < NUM_TRK; t++) begin : g_hold
    logic hold_cfg_en;
    logic hold_beat_en;

    // Every GO and every snoop beat starts the entry afresh
    assign hold_cfg_en  = trk_dp_wr_cfg_valid && (trk_slot(trk_dp_wr_cfg.trk) == trk_slot_t'(t));
    assign hold_beat_en = in_valid_i4_q && in_hit_i4_q[t];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        hold_q[t] <= '0;
      end else if (hold_cfg_en) begin
        hold_q[t] <= '0;
      end else if (hold_beat_en) begin
        if (!in_hold_mode_i4) begin
          hold_q[t] <= '0;
        end else begin
          hold_q[t].seen[in_beat_i4_q.beat] <= 1'b1;
          if (in_hold_i4 && lbuf_wr_en) begin
            hold_q[t].held <= 1'b1;
            hold_q[t].beat <= in_beat_i4_q.beat;
          end
        end
      end
    end
  end

  for (genvar entry = 0; entry < BUF_DEPTH; entry++) begin : g_spare
    assign read_spare[entry] = trk_dp_lb_spare[entry] ^ (hold_q[entry/BEATS].held
        && (&hold_q[entry/BEATS].seen) && (hold_q[entry/BEATS].beat == 1'(entry % BEATS)));
  end

  assign dp_trk_dat_valid = in_valid_i4_q;
  assign dp_trk_dat_hit = in_hit_i4_q;
  assign dp_trk_dat_spare = in_spare_i4;
  assign dp_trk_dat = '{
          trk: in_beat_i4_q.trk,
          kind: in_beat_i4_q.kind,
          beat: in_beat_i4_q.beat,
          dirty: in_beat_i4_q.dirty,
          cancel: in_beat_i4_q.cancel
      };

  // Each beat keeps the byte mask of its last write, used as write strobes
  for (genvar entry = 0; entry < BUF_DEPTH; entry++) begin : g_mask
    logic mask_en;

    assign mask_en = in_valid_i4_q && in_hit_i4_q[entry/BEATS]
        && (in_beat_i4_q.beat == 1'(entry % BEATS));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lbuf_mask_q[entry] <= '0;
      end else if (mask_en) begin
        lbuf_mask_q[entry] <= in_mask_i4;
      end
    end
  end

  assign mask_rd_data = lbuf_mask_q[mask_rd_addr];

endmodule
