// Outbound data of one slice: send queues, streaming engines, direct forwarding and the queues to the ports.
module ihn_dp_outbound
  import ihn_pkg::*;
#(
    parameter int unsigned SLICE_ID = 0
) (
    input logic clk,
    input logic rst_n,

    // Line sends to the ports
    input  logic      trk_dp_send_valid,
    input  dp_send_t  trk_dp_send,
    output port_vec_t dp_trk_send_ready,
    output logic      dp_trk_send_done_valid,
    output trk_idx_t  dp_trk_send_done_idx,

    // Memory read data in r1 and its forward check
    input  logic     mem_dp_rd_valid,
    input  trk_idx_t mem_dp_rd_trk,
    input  logic     mem_dp_rd_pair,
    input  data_t    mem_dp_rd_data,
    output trk_idx_t dp_trk_fwd_trk,
    input  logic     trk_dp_fwd_ok,
    input  dp_send_t trk_dp_fwd,
    output logic     dp_trk_fwd_done_valid,
    output trk_idx_t dp_trk_fwd_done_idx,
    output logic     fwd_rbuf_skip,          // the beat in r1 is not written to the read buffer

    // Memory write data out of the line buffer
    input  logic               mem_dp_wdata_req_valid,
    input  trk_idx_t           mem_dp_wdata_req_trk,
    input  logic               mem_dp_wdata_req_beat,
    output logic               dp_mem_wdata_req_ready,
    output logic               dp_mem_wdata_valid,
    output logic     [TRK_W:0] wdata_addr,

    // Lines that have left the outbound queue of an I/O port
    output logic     [NUM_IOPORTS-1:0] dp_trk_io_sent_valid,
    output trk_idx_t [NUM_IOPORTS-1:0] dp_trk_io_sent_idx,

    // Buffer reads left over by the inbound beats
    input  logic            lbuf_in_read,
    input  logic            rbuf_in_read,
    input  logic [NUM_TRK*BEATS-1:0] read_spare,  // beats read from the spare line
    output logic            out_lbuf_rd_en,
    output logic  [$clog2(NUM_TRK*(BEATS+1))-1:0] out_lbuf_rd_addr,
    input  data_t           lbuf_rd_data,
    output logic            out_rbuf_rd_en,
    output logic  [TRK_W:0] out_rbuf_rd_addr,
    input  data_t           rbuf_rd_data,

    // Outbound data queues
    output logic  [NUM_PORTS-1:0] slc_xbar_dat_valid,
    output cdat_t [NUM_PORTS-1:0] slc_xbar_dat,
    input  logic  [NUM_PORTS-1:0] xbar_slc_dat_ready
);

  localparam int unsigned SEND_QUEUE_DEPTH = 2;
  localparam int unsigned OUT_QUEUE_DEPTH = 4;
  localparam int unsigned OUT_COUNT_W = $clog2(OUT_QUEUE_DEPTH + 1);
  localparam int unsigned PORT_SEL_W = (NUM_PORTS > 1) ? $clog2(NUM_PORTS) : 1;

  localparam int unsigned BUF_DEPTH = NUM_TRK * BEATS;
  localparam int unsigned LBUF_ADDR_W = $clog2(2 * BUF_DEPTH);

  typedef logic [TRK_W:0] buf_addr_t;
  typedef logic [LBUF_ADDR_W-1:0] lbuf_addr_t;

  function automatic buf_addr_t buf_addr(trk_idx_t trk, logic beat);
    return {trk_slot(trk), beat};
  endfunction

  // The spare lines follow the entries of every tracker
  function automatic lbuf_addr_t lbuf_addr(buf_addr_t addr, logic spare);
    return {spare, addr};
  endfunction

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

  assign out_rbuf_rd_en = rbuf_start || rbuf_second;
  assign out_rbuf_rd_addr = buf_addr(rbuf_read.send.trk, rbuf_read.beat);
  // Line-buffer address. The first beat of every port's head is looked up in
  // parallel with the pick, which then only selects, so the lookup of the spare
  // line stays off the path from the send queues to the RAM.
  lbuf_addr_t [NUM_PORTS-1:0] lbuf_head_addr;
  lbuf_addr_t                 lbuf_start_addr;
  lbuf_addr_t                 lbuf_second_addr;
  lbuf_addr_t                 lbuf_mem_addr;
  buf_addr_t                  second_beat;
  buf_addr_t                  mem_beat;

  always_comb begin
    lbuf_start_addr = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      lbuf_head_addr[port] = lbuf_addr(buf_addr(send_head[port].trk, 1'b0),
                                       read_spare[buf_addr(send_head[port].trk, 1'b0)]);
      lbuf_start_addr = lbuf_start_addr | (lbuf_grant[port] ? lbuf_head_addr[port] : '0);
    end
  end

  assign second_beat = buf_addr(lbuf_eng_q.send.trk, 1'b1);
  assign mem_beat = buf_addr(mem_dp_wdata_req_trk, mem_dp_wdata_req_beat);
  assign lbuf_second_addr = lbuf_addr(second_beat, read_spare[second_beat]);
  assign lbuf_mem_addr = lbuf_addr(mem_beat, read_spare[mem_beat]);

  assign out_lbuf_rd_en = lbuf_start || lbuf_second || lbuf_slot_mem;
  assign out_lbuf_rd_addr = lbuf_eng_q.active ? lbuf_second_addr
      : (lbuf_pick_valid && !(lbuf_prefer_mem_q && mem_dp_wdata_req_valid)) ? lbuf_start_addr
      : lbuf_mem_addr;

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

  assign wdata_addr = wdata_addr_q;


  // DIRECT FORWARDING
  // A whole clean line whose tracker would send it now goes from r1 to its port
  // when nothing is queued or streaming for that port. Beat 1 is always the next
  // R beat, and the port stays closed to the engines until it is in.
  typedef struct packed {
    logic [PORT_SEL_W-1:0] port;
    dp_send_t              send;
  } fwd_t;

  logic                      fwd_start;
  logic     [ NUM_PORTS-1:0] fwd_start_port;
  logic     [PORT_SEL_W-1:0] fwd_port;
  dp_send_t                  fwd_send;
  logic                      fwd_second_valid_q;
  fwd_t                      fwd_second_q;

  assign dp_trk_fwd_trk = mem_dp_rd_trk;
  assign fwd_port = PORT_SEL_W'(trk_dp_fwd.port);

  // The check is made per port, so the tracker's port field meets the flops'
  // conditions in one decode and goes straight to the queue's push
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_fwd_start
    assign fwd_start_port[port] = mem_dp_rd_valid && mem_dp_rd_pair && trk_dp_fwd_ok
        && (trk_dp_fwd.port == port_idx_t'(port)) && !send_head_valid[port] && port_room[port];
  end

  assign fwd_start = |fwd_start_port;

  always_comb begin
    fwd_send = trk_dp_fwd;
    fwd_send.err = 1'b0;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fwd_second_valid_q <= 1'b0;
    end else begin
      fwd_second_valid_q <= fwd_start;
    end
  end

  always_ff @(posedge clk) begin
    if (fwd_start) begin
      fwd_second_q.port <= fwd_port;
      fwd_second_q.send <= fwd_send;
    end
  end

  assign fwd_rbuf_skip = fwd_start || fwd_second_valid_q;
  assign dp_trk_fwd_done_valid = fwd_second_valid_q;
  assign dp_trk_fwd_done_idx = fwd_second_q.send.trk;

  // Port busy while a line streams in: from the start until its second beat is queued
  logic [NUM_PORTS-1:0] busy_set;
  logic [NUM_PORTS-1:0] busy_clr;

  always_comb begin
    busy_set = (rbuf_grant & {NUM_PORTS{rbuf_start}}) | (lbuf_grant & {NUM_PORTS{lbuf_start}});
    busy_clr = '0;
    if (fwd_start) begin
      busy_set[fwd_port] = 1'b1;
    end
    if (fwd_second_valid_q) begin
      busy_clr[fwd_second_q.port] = 1'b1;
    end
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

  logic [NUM_PORTS-1:0] rbuf_push;
  logic [NUM_PORTS-1:0] lbuf_push;
  logic [NUM_PORTS-1:0] fwd_push;

  always_comb begin
    rbuf_push = '0;
    lbuf_push = '0;
    fwd_push  = '0;
    out_push  = '0;
    out_data  = '0;
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      rbuf_push[port] = rbuf_data_valid_q && (rbuf_out_q.port == PORT_SEL_W'(port));
      lbuf_push[port] = lbuf_data_valid_q && (lbuf_out_q.port == PORT_SEL_W'(port));
      fwd_push[port] = fwd_start_port[port]
          || (fwd_second_valid_q && (fwd_second_q.port == PORT_SEL_W'(port)));
      out_push[port] = rbuf_push[port] || lbuf_push[port] || fwd_push[port];
      if (rbuf_push[port]) begin
        out_data[port] = make_beat(rbuf_out_q.send, rbuf_out_q.beat, rbuf_rd_data);
      end else if (lbuf_push[port]) begin
        out_data[port] = make_beat(lbuf_out_q.send, lbuf_out_q.beat, lbuf_rd_data);
      end else if (fwd_second_valid_q) begin
        out_data[port] = make_beat(fwd_second_q.send, 1'b1, mem_dp_rd_data);
      end else begin
        out_data[port] = make_beat(fwd_send, 1'b0, mem_dp_rd_data);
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

  // LINES SENT TO I/O PORTS
  // An I/O requester sends no COMP_ACK, so the tracker of its atomic learns here
  // that the old line has left the slice, once its second beat is taken.
  logic [NUM_IOPORTS-1:0] io_sent;

  always_comb begin
    for (int unsigned io = 0; io < NUM_IOPORTS; io++) begin
      io_sent[io] = slc_xbar_dat_valid[NUM_CPORTS+io] && xbar_slc_dat_ready[NUM_CPORTS+io]
          && slc_xbar_dat[NUM_CPORTS+io].beat;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dp_trk_io_sent_valid <= '0;
    end else begin
      dp_trk_io_sent_valid <= io_sent;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned io = 0; io < NUM_IOPORTS; io++) begin
      if (io_sent[io]) begin
        dp_trk_io_sent_idx[io] <= slc_xbar_dat[NUM_CPORTS+io].htag.trk;
      end
    end
  end

endmodule
