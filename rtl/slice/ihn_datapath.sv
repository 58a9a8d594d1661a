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

  // INBOUND DATA
  // A beat is offered to the trackers on arrival and written in the next cycle.
  logic     dat_valid_q;
  dat_in_t  dat_q;
  byte_en_t lbuf_mask_q [BUF_DEPTH];

  assign dp_trk_dat_check_valid = xbar_slc_dat_valid;
  assign dp_trk_dat_check = '{
          trk: xbar_slc_dat.msg.htag.trk,
          kind: xbar_slc_dat.msg.kind,
          src: xbar_slc_dat.src
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dat_valid_q <= 1'b0;
    end else begin
      dat_valid_q <= xbar_slc_dat_valid && trk_dp_dat_ok;
    end
  end

  always_ff @(posedge clk) begin
    if (xbar_slc_dat_valid) begin
      dat_q <= xbar_slc_dat.msg;
    end
  end

  // WRITE MODES
  // verilator lint_off UNUSEDSIGNAL
  logic       wr_cfg_valid_unused;  // modes other than plain are not taken yet
  dp_wr_cfg_t wr_cfg_unused;
  // verilator lint_on UNUSEDSIGNAL

  assign wr_cfg_valid_unused = trk_dp_wr_cfg_valid;
  assign wr_cfg_unused = trk_dp_wr_cfg;

  assign dp_trk_dat_valid = dat_valid_q;
  assign dp_trk_dat = '{
          trk: dat_q.htag.trk,
          kind: dat_q.kind,
          beat: dat_q.beat,
          dirty: dat_q.dirty,
          cancel: dat_q.cancel
      };

  // Each beat keeps the byte enables of its last write, used as write strobes
  for (genvar entry = 0; entry < BUF_DEPTH; entry++) begin : g_mask
    logic mask_en;

    assign mask_en = dat_valid_q && (buf_addr(dat_q.htag.trk, dat_q.beat) == buf_addr_t'(entry));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        lbuf_mask_q[entry] <= '0;
      end else if (mask_en) begin
        lbuf_mask_q[entry] <= dat_q.byte_en;
      end
    end
  end

  // BUFFER RAMS
  logic      lbuf_rd_en;
  buf_addr_t lbuf_rd_addr;
  data_t     lbuf_rd_data;
  logic      rbuf_rd_en;
  buf_addr_t rbuf_rd_addr;
  data_t     rbuf_rd_data;

  ihn_ram_1r1w #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(DATA_W)
  ) u_line_buffer (
      .clk    (clk),
      .rd_en  (lbuf_rd_en),
      .rd_addr(lbuf_rd_addr),
      .rd_data(lbuf_rd_data),
      .wr_en  (dat_valid_q),
      .wr_addr(buf_addr(dat_q.htag.trk, dat_q.beat)),
      .wr_data(dat_q.data)
  );

  ihn_ram_1r1w #(
      .DEPTH(BUF_DEPTH),
      .WIDTH(DATA_W)
  ) u_read_buffer (
      .clk    (clk),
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
  // time, one beat per cycle, into ports that no other engine is filling. An engine
  // reads the first beat in the cycle it starts and the second beat in the next.
  typedef struct packed {
    logic                  active;  // the second beat is read in this cycle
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

  assign rbuf_start = !rbuf_eng_q.active && rbuf_pick_valid;
  assign lbuf_start = !lbuf_eng_q.active && lbuf_pick_valid
      && !(lbuf_prefer_mem_q && mem_dp_wdata_req_valid);
  assign lbuf_slot_mem = mem_dp_wdata_req_valid && !lbuf_eng_q.active && !lbuf_start;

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
    end else if (rbuf_start || rbuf_eng_q.active) begin
      rbuf_eng_q <= '{active: rbuf_start, port: rbuf_pick, send: send_head[rbuf_pick]};
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lbuf_eng_q <= '0;
    end else if (lbuf_start || lbuf_eng_q.active) begin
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

  assign rbuf_rd_en = rbuf_start || rbuf_eng_q.active;
  assign rbuf_rd_addr = buf_addr(rbuf_read.send.trk, rbuf_read.beat);
  assign lbuf_rd_en = lbuf_start || lbuf_eng_q.active || lbuf_slot_mem;

  assign lbuf_rd_addr = (lbuf_start || lbuf_eng_q.active) ? buf_addr(
      lbuf_read.send.trk, lbuf_read.beat
  ) : buf_addr(
      mem_dp_wdata_req_trk, mem_dp_wdata_req_beat
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rbuf_data_valid_q  <= 1'b0;
      lbuf_data_valid_q  <= 1'b0;
      dp_mem_wdata_valid <= 1'b0;
    end else begin
      rbuf_data_valid_q  <= rbuf_start || rbuf_eng_q.active;
      lbuf_data_valid_q  <= lbuf_start || lbuf_eng_q.active;
      dp_mem_wdata_valid <= lbuf_slot_mem;
    end
  end

  always_ff @(posedge clk) begin
    if (rbuf_start || rbuf_eng_q.active) begin
      rbuf_out_q <= rbuf_read;
    end
    if (lbuf_start || lbuf_eng_q.active) begin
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
