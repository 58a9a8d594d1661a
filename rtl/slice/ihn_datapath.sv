// Line buffers, read buffers and outbound data queues of one slice.
module ihn_datapath
  import ihn_pkg::*;
#(
    parameter int unsigned SLICE_ID = 0
) (
    input logic clk,
    input logic rst_n,

    // Inbound data into the line buffer, one beat per cycle
    input  logic          xbar_slc_dat_valid,
    input  slc_dat_t      xbar_slc_dat,
    output logic          dp_trk_dat_check_valid,
    output dp_dat_check_t dp_trk_dat_check,
    input  logic          trk_dp_dat_ok,
    output logic          dp_trk_dat_valid,
    output dp_dat_event_t dp_trk_dat,

    // Write mode of each tracker's write data
    input logic       trk_dp_wr_cfg_valid,
    input dp_wr_cfg_t trk_dp_wr_cfg,

    // Memory read data into the read buffer
    input logic     mem_dp_rd_valid,
    input trk_idx_t mem_dp_rd_trk,
    input logic     mem_dp_rd_beat,
    input data_t    mem_dp_rd_data,

    // Memory write data out of the line buffer
    input  logic     mem_dp_wdata_req_valid,
    input  trk_idx_t mem_dp_wdata_req_trk,
    input  logic     mem_dp_wdata_req_beat,
    output logic     dp_mem_wdata_req_ready,
    output logic     dp_mem_wdata_valid,
    output data_t    dp_mem_wdata,
    output byte_en_t dp_mem_wdata_strb,

    // Line sends to the ports
    input  logic      trk_dp_send_valid,
    input  dp_send_t  trk_dp_send,
    output port_vec_t dp_trk_send_ready,
    output logic      dp_trk_send_done_valid,
    output trk_idx_t  dp_trk_send_done_idx,

    // Outbound data queues
    output logic  [NUM_PORTS-1:0] slc_xbar_dat_valid,
    output cdat_t [NUM_PORTS-1:0] slc_xbar_dat,
    input  logic  [NUM_PORTS-1:0] xbar_slc_dat_ready
);

  localparam int unsigned BUF_DEPTH = NUM_TRK * BEATS;
  localparam int unsigned BUF_ADDR_W = $clog2(BUF_DEPTH);
  localparam int unsigned SEND_QUEUE_DEPTH = 2;
  localparam int unsigned OUT_QUEUE_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_QUEUE_DEPTH + 1);
  localparam int unsigned PORT_SEL_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;

  typedef logic [BUF_ADDR_W-1:0] buf_addr_t;

  function automatic buf_addr_t buf_addr(trk_idx_t trk, logic beat);
    return {trk_slot(trk), beat};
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

  logic      lbuf_rd_en;
  buf_addr_t lbuf_rd_addr;
  data_t     lbuf_rd_data;
  logic      rbuf_rd_en;
  buf_addr_t rbuf_rd_addr;
  data_t     rbuf_rd_data;
  buf_addr_t in_addr_i0;
  logic      in_valid_i0_q;
  slc_dat_t  in_dat_i0_q;
  wr_cfg_t   in_cfg_i0;
  in_beat_t  in_beat_i0;
  logic      lbuf_in_read;
  logic      rbuf_in_read;
  logic      in_valid_i1_q;
  in_beat_t  in_beat_i1_q;
  logic      in_rbuf_i1_q;
  amo_cfg_t  in_amo_i1_q;
  logic      in_valid_i2_q;
  in_beat_t  in_beat_i2_q;
  logic      in_valid_i3_q;
  in_beat_t  in_beat_i3_q;
  logic      in_valid_i4_q;
  // verilator lint_off UNUSEDSIGNAL
  in_beat_t  in_beat_i4_q;  // the source port is used by the check in i3 only
  // verilator lint_on UNUSEDSIGNAL
  byte_en_t  lbuf_mask_q                                                      [BUF_DEPTH];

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
  logic      lbuf_wr_en;
  data_t     lbuf_wr_data;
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
      in_beat_i4_q <= take_write(in_beat_i3_q, in_addr_i3, lbuf_wr_en, in_addr_i4, lbuf_wr_data);
    end
  end

  // Stage i4
  // The atomic's other beat is not written, only its strobes are set.
  byte_en_t in_mask_i4;

  assign lbuf_wr_en = in_valid_i4_q && !((in_beat_i4_q.mode == DPW_ATOMIC) && !in_beat_i4_q.operand);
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
      default:   in_mask_i4 = in_beat_i4_q.byte_en;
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

  assign dp_trk_dat_valid = in_valid_i4_q;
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

    assign mask_en = in_valid_i4_q && (in_addr_i4 == buf_addr_t'(entry));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lbuf_mask_q[entry] <= '0;
      end else if (mask_en) begin
        lbuf_mask_q[entry] <= in_mask_i4;
      end
    end
  end

  // BUFFER RAMS
  // Inbound reads take the read ports first, and sends and memory writes wait.
  assign in_addr_i0 = buf_addr(in_beat_i0.trk, in_beat_i0.beat);

  ihn_ram_1r1w #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(DATA_W)
  ) u_line_buffer (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (lbuf_rd_en),
      .rd_addr(lbuf_rd_addr),
      .rd_data(lbuf_rd_data),
      .wr_en  (lbuf_wr_en),
      .wr_addr(in_addr_i4),
      .wr_data(lbuf_wr_data)
  );

  ihn_ram_1r1w #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(DATA_W)
  ) u_read_buffer (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (rbuf_rd_en),
      .rd_addr(rbuf_rd_addr),
      .rd_data(rbuf_rd_data),
      .wr_en  (mem_dp_rd_valid),
      .wr_addr(buf_addr(mem_dp_rd_trk, mem_dp_rd_beat)),
      .wr_data(mem_dp_rd_data)
  );

  // SEND QUEUES PER PORT
  logic     [NUM_PORTS-1:0] send_push;
  logic     [NUM_PORTS-1:0] send_head_valid;
  dp_send_t [NUM_PORTS-1:0] send_head;
  logic     [NUM_PORTS-1:0] send_pop;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_send_queue
    assign send_push[port] = trk_dp_send_valid && (trk_dp_send.port == port_idx_t'(port));

    ihn_fifo #(
        .WIDTH($bits(dp_send_t)),
        .DEPTH(SEND_QUEUE_DEPTH)
    ) u_send_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (send_push[port]),
        .in_ready (dp_trk_send_ready[port]),
        .in_data  (trk_dp_send),
        .out_valid(send_head_valid[port]),
        .out_ready(send_pop[port]),
        .out_data (send_head[port]),
        .count    ()
    );
  end

  // OUTBOUND QUEUES
  logic [NUM_PORTS-1:0] out_push;
  cdat_t [NUM_PORTS-1:0] out_data;
  logic [NUM_PORTS-1:0][OUT_COUNT_W-1:0] out_count;
  // verilator lint_off UNUSEDSIGNAL
  logic [NUM_PORTS-1:0] out_in_ready;  // always high by port_room, checked by assertion
  // verilator lint_on UNUSEDSIGNAL
  logic [NUM_PORTS-1:0] port_busy_q;  // a line is streaming into the queue
  logic [NUM_PORTS-1:0] port_room;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_out_queue
    ihn_fifo #(
        .WIDTH($bits(cdat_t)),
        .DEPTH(OUT_QUEUE_DEPTH)
    ) u_out_queue (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (out_push[port]),
        .in_ready (out_in_ready[port]),
        .in_data  (out_data[port]),
        .out_valid(slc_xbar_dat_valid[port]),
        .out_ready(xbar_slc_dat_ready[port]),
        .out_data (slc_xbar_dat[port]),
        .count    (out_count[port])
    );

    // Room for a whole line once no other line is on its way in
    assign port_room[port] = !port_busy_q[port]
        && (out_count[port] <= OUT_COUNT_W'(OUT_QUEUE_DEPTH - BEATS));
  end

  // STREAMING ENGINES
  // The read-buffer engine and the line-buffer engine each move one line at a
  // time into ports that no other engine is filling. An engine reads the first
  // beat in the cycle it starts and the second beat in the next cycle in which
  // no inbound beat reads its RAM.
  typedef struct packed {
    logic                  active;  // the second beat is still to be read
    logic [PORT_SEL_W-1:0] port;
    dp_send_t              send;
  } engine_t;

  typedef struct packed {
    logic                  beat;
    logic [PORT_SEL_W-1:0] port;
    dp_send_t              send;
  } ram_beat_t;

  engine_t                    rbuf_eng_q;
  engine_t                    lbuf_eng_q;
  logic                       rbuf_data_valid_q;
  logic                       lbuf_data_valid_q;
  ram_beat_t                  rbuf_read;  // the beat read in this cycle
  ram_beat_t                  lbuf_read;
  ram_beat_t                  rbuf_out_q;  // the beat whose data is on the RAM output
  ram_beat_t                  lbuf_out_q;

  logic      [ NUM_PORTS-1:0] rbuf_cand;
  logic      [ NUM_PORTS-1:0] lbuf_cand;
  logic                       rbuf_start;
  logic                       lbuf_start;
  logic      [PORT_SEL_W-1:0] rbuf_pick;
  logic      [PORT_SEL_W-1:0] lbuf_pick;
  logic                       rbuf_pick_valid;
  logic                       lbuf_pick_valid;
  logic      [ NUM_PORTS-1:0] rbuf_grant;
  logic      [ NUM_PORTS-1:0] lbuf_grant;
  logic                       lbuf_slot_mem;
  logic                       rbuf_second;
  logic                       lbuf_second;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_cand
    assign rbuf_cand[port] = send_head_valid[port] && !send_head[port].from_lbuf && port_room[port];
    assign lbuf_cand[port] = send_head_valid[port] && send_head[port].from_lbuf && port_room[port];
  end

  ihn_rr_arb #(
      .N(NUM_PORTS)
  ) u_rbuf_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (rbuf_cand),
      .advance    (rbuf_start),
      .grant      (rbuf_grant),
      .grant_idx  (rbuf_pick),
      .grant_valid(rbuf_pick_valid)
  );

  ihn_rr_arb #(
      .N(NUM_PORTS)
  ) u_lbuf_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (lbuf_cand & ~(rbuf_grant &{NUM_PORTS{rbuf_start}})),
      .advance    (lbuf_start),
      .grant      (lbuf_grant),
      .grant_idx  (lbuf_pick),
      .grant_valid(lbuf_pick_valid)
  );

  // The line buffer's read port serves memory writes whenever no send reads it.
  // After each send a waiting memory write gets the port before the next send.
  logic lbuf_prefer_mem_q;

  assign rbuf_start = !rbuf_eng_q.active && rbuf_pick_valid && !rbuf_in_read;
  assign rbuf_second = rbuf_eng_q.active && !rbuf_in_read;
  assign lbuf_start = !lbuf_eng_q.active && lbuf_pick_valid && !lbuf_in_read
      && !(lbuf_prefer_mem_q && mem_dp_wdata_req_valid);
  assign lbuf_second = lbuf_eng_q.active && !lbuf_in_read;
  assign lbuf_slot_mem = mem_dp_wdata_req_valid && !lbuf_eng_q.active && !lbuf_start
      && !lbuf_in_read;

  assign dp_mem_wdata_req_ready = lbuf_slot_mem;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lbuf_prefer_mem_q <= 1'b0;
    end else if (lbuf_start || (lbuf_slot_mem && mem_dp_wdata_req_beat)) begin
      lbuf_prefer_mem_q <= lbuf_start;
    end
  end

  assign send_pop = (rbuf_grant & {NUM_PORTS{rbuf_start}}) | (lbuf_grant & {NUM_PORTS{lbuf_start}});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rbuf_eng_q <= '0;
    end else if (rbuf_start || rbuf_second) begin
      rbuf_eng_q <= '{active: rbuf_start, port: rbuf_pick, send: send_head[rbuf_pick]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lbuf_eng_q <= '0;
    end else if (lbuf_start || lbuf_second) begin
      lbuf_eng_q <= '{active: lbuf_start, port: lbuf_pick, send: send_head[lbuf_pick]};
    end
  end

  // RAM reads
  always_comb begin
    if (rbuf_eng_q.active) begin
      rbuf_read = '{beat: 1'b1, port: rbuf_eng_q.port, send: rbuf_eng_q.send};
    end else begin
      rbuf_read = '{beat: 1'b0, port: rbuf_pick, send: send_head[rbuf_pick]};
    end
    if (lbuf_eng_q.active) begin
      lbuf_read = '{beat: 1'b1, port: lbuf_eng_q.port, send: lbuf_eng_q.send};
    end else begin
      lbuf_read = '{beat: 1'b0, port: lbuf_pick, send: send_head[lbuf_pick]};
    end
  end

  assign rbuf_rd_en   = rbuf_in_read || rbuf_start || rbuf_second;
  assign rbuf_rd_addr = rbuf_in_read ? in_addr_i0 : buf_addr(rbuf_read.send.trk, rbuf_read.beat);
  assign lbuf_rd_en   = lbuf_in_read || lbuf_start || lbuf_second || lbuf_slot_mem;

  always_comb begin
    if (lbuf_in_read) begin
      lbuf_rd_addr = in_addr_i0;
    end else if (lbuf_start || lbuf_second) begin
      lbuf_rd_addr = buf_addr(lbuf_read.send.trk, lbuf_read.beat);
    end else begin
      lbuf_rd_addr = buf_addr(mem_dp_wdata_req_trk, mem_dp_wdata_req_beat);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rbuf_data_valid_q  <= 1'b0;
      lbuf_data_valid_q  <= 1'b0;
      dp_mem_wdata_valid <= 1'b0;
    end else begin
      rbuf_data_valid_q  <= rbuf_start || rbuf_second;
      lbuf_data_valid_q  <= lbuf_start || lbuf_second;
      dp_mem_wdata_valid <= lbuf_slot_mem;
    end
  end

  always_ff @(posedge clk) begin
    if (rbuf_start || rbuf_second) begin
      rbuf_out_q <= rbuf_read;
    end
    if (lbuf_start || lbuf_second) begin
      lbuf_out_q <= lbuf_read;
    end
  end

  // Memory write data and strobes
  buf_addr_t wdata_addr_q;

  always_ff @(posedge clk) begin
    if (lbuf_slot_mem) begin
      wdata_addr_q <= buf_addr(mem_dp_wdata_req_trk, mem_dp_wdata_req_beat);
    end
  end

  assign dp_mem_wdata = lbuf_rd_data;
  assign dp_mem_wdata_strb = lbuf_mask_q[wdata_addr_q];

  // Port busy while a line streams in: from the start until its second beat is queued
  logic [NUM_PORTS-1:0] busy_set;
  logic [NUM_PORTS-1:0] busy_clr;

  always_comb begin
    busy_set = (rbuf_grant & {NUM_PORTS{rbuf_start}}) | (lbuf_grant & {NUM_PORTS{lbuf_start}});
    busy_clr = '0;
    if (rbuf_data_valid_q && rbuf_out_q.beat) begin
      busy_clr[rbuf_out_q.port] = 1'b1;
    end
    if (lbuf_data_valid_q && lbuf_out_q.beat) begin
      busy_clr[lbuf_out_q.port] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      port_busy_q <= '0;
    end else if (|busy_set || |busy_clr) begin
      port_busy_q <= (port_busy_q & ~busy_clr) | busy_set;
    end
  end

  // Beats into the outbound queues
  // Routing fields of the send are not part of the beat
  // verilator lint_off UNUSEDSIGNAL
  function automatic cdat_t make_beat(dp_send_t send, logic beat_idx, data_t data);
    cdat_t beat;
    beat.txn   = send.txn;
    beat.htag  = '{slice: slice_idx_t'(SLICE_ID), trk: send.trk};
    beat.beat  = beat_idx;
    beat.state = send.state;
    beat.err   = send.err;
    beat.data  = data;
    return beat;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    out_push = '0;
    out_data = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (rbuf_data_valid_q && rbuf_out_q.port == PORT_SEL_W'(port)) begin
        out_push[port] = 1'b1;
        out_data[port] = make_beat(rbuf_out_q.send, rbuf_out_q.beat, rbuf_rd_data);
      end else if (lbuf_data_valid_q && lbuf_out_q.port == PORT_SEL_W'(port)) begin
        out_push[port] = 1'b1;
        out_data[port] = make_beat(lbuf_out_q.send, lbuf_out_q.beat, lbuf_rd_data);
      end
    end
  end

  // Send done when the second beat is queued; both engines can finish in one
  // cycle, so the line-buffer engine's completion waits a cycle in a register.
  logic     rbuf_done;
  logic     lbuf_done;
  logic     lbuf_done_held_q;
  trk_idx_t lbuf_done_idx_q;

  assign rbuf_done = rbuf_data_valid_q && rbuf_out_q.beat;
  assign lbuf_done = lbuf_data_valid_q && lbuf_out_q.beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lbuf_done_held_q <= 1'b0;
    end else begin
      lbuf_done_held_q <= lbuf_done && rbuf_done;
    end
  end

  always_ff @(posedge clk) begin
    if (lbuf_done) begin
      lbuf_done_idx_q <= lbuf_out_q.send.trk;
    end
  end

  always_comb begin
    dp_trk_send_done_valid = 1'b0;
    dp_trk_send_done_idx   = '0;
    if (lbuf_done_held_q) begin
      dp_trk_send_done_valid = 1'b1;
      dp_trk_send_done_idx   = lbuf_done_idx_q;
    end else if (rbuf_done) begin
      dp_trk_send_done_valid = 1'b1;
      dp_trk_send_done_idx   = rbuf_out_q.send.trk;
    end else if (lbuf_done) begin
      dp_trk_send_done_valid = 1'b1;
      dp_trk_send_done_idx   = lbuf_out_q.send.trk;
    end
  end

endmodule
