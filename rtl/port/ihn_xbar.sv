// Slice interleave and response crossbar.
module ihn_xbar
  import ihn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Ports towards the slices
    input  logic    [ NUM_PORTS-1:0] port_xbar_req_valid,
    input  creq_t   [ NUM_PORTS-1:0] port_xbar_req,
    output logic    [ NUM_PORTS-1:0] xbar_port_req_ready,
    input  logic    [NUM_CPORTS-1:0] cp_xbar_link_up,     // a port whose link is down loses its requests
    output logic    [NUM_CPORTS-1:0] xbar_regs_req_pending,  // requests of the port still queued, give-backs aside
    output logic    [NUM_CPORTS-1:0] xbar_regs_acks,  // a COMP_ACK of the port is on its way to a slice
    input  logic    [NUM_CPORTS-1:0] cp_xbar_rsp_valid,
    input  rsp_in_t [NUM_CPORTS-1:0] cp_xbar_rsp,
    input  logic    [ NUM_PORTS-1:0] port_xbar_dat_valid,
    input  dat_in_t [ NUM_PORTS-1:0] port_xbar_dat,
    output logic    [ NUM_PORTS-1:0] xbar_port_dat_ready,

    // Slices towards the ports
    output logic  [NUM_CPORTS-1:0] xbar_cp_snp_valid,
    output csnp_t [NUM_CPORTS-1:0] xbar_cp_snp,
    input  logic  [NUM_CPORTS-1:0] cp_xbar_snp_ready,
    output logic  [ NUM_PORTS-1:0] xbar_port_rsp_valid,
    output crsp_t [ NUM_PORTS-1:0] xbar_port_rsp,
    input  logic  [ NUM_PORTS-1:0] port_xbar_rsp_ready,
    output logic  [ NUM_PORTS-1:0] xbar_port_dat_valid,
    output cdat_t [ NUM_PORTS-1:0] xbar_port_dat,
    input  logic  [ NUM_PORTS-1:0] port_xbar_dat_ready,

    // Slice side
    output logic     [NUM_SLICES-1:0][ NUM_PORTS-1:0] xbar_slc_req_valid,
    output creq_t    [NUM_SLICES-1:0][ NUM_PORTS-1:0] xbar_slc_req,
    input  logic     [NUM_SLICES-1:0][ NUM_PORTS-1:0] slc_xbar_req_ready,
    output logic     [NUM_SLICES-1:0][NUM_CPORTS-1:0] xbar_slc_rsp_valid,
    output rsp_in_t  [NUM_SLICES-1:0][NUM_CPORTS-1:0] xbar_slc_rsp,
    output logic     [NUM_SLICES-1:0]                 xbar_slc_dat_valid,
    output slc_dat_t [NUM_SLICES-1:0]                 xbar_slc_dat,
    input  logic     [NUM_SLICES-1:0][NUM_CPORTS-1:0] slc_xbar_snp_valid,
    input  csnp_t    [NUM_SLICES-1:0][NUM_CPORTS-1:0] slc_xbar_snp,
    output logic     [NUM_SLICES-1:0][NUM_CPORTS-1:0] xbar_slc_snp_ready,
    input  logic     [NUM_SLICES-1:0][ NUM_PORTS-1:0] slc_xbar_rsp_valid,
    input  crsp_t    [NUM_SLICES-1:0][ NUM_PORTS-1:0] slc_xbar_rsp,
    output logic     [NUM_SLICES-1:0][ NUM_PORTS-1:0] xbar_slc_rsp_ready,
    input  logic     [NUM_SLICES-1:0][ NUM_PORTS-1:0] slc_xbar_dat_valid,
    input  cdat_t    [NUM_SLICES-1:0][ NUM_PORTS-1:0] slc_xbar_dat,
    output logic     [NUM_SLICES-1:0][ NUM_PORTS-1:0] xbar_slc_dat_ready
);

  localparam int unsigned REQ_QUEUE_DEPTH = 2;
  localparam int unsigned REQ_COUNT_W = $clog2(REQ_QUEUE_DEPTH + 1);

  // REQUESTS
  // Every port has one queue per slice, so a request waiting for a busy slice
  // does not hold back the port's requests to other slices, and requests of a
  // port to one slice keep their order. The two entries keep the stream at one
  // request per cycle with registered valid and ready.
  //
  // While a caching port's link is down its queues are emptied and nothing enters
  // them, because a request of the lost session must not reach a slice once the
  // link comes back. The link stays down for at least two cycles, which drains
  // both entries.
  //
  // A give-back at the head has had its answer in the adapter already, so it is
  // no request pending for the register block's link check. One behind the head
  // still counts.
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_req
    slice_idx_t                  req_slice;
    logic       [NUM_SLICES-1:0] queue_ready;
    logic       [NUM_SLICES-1:0] queue_work;
    logic                        port_live;

    if (port < NUM_CPORTS) begin : g_link
      assign port_live = cp_xbar_link_up[port];
      assign xbar_regs_req_pending[port] = |queue_work;
    end else begin : g_io
      logic unused_queue_work;

      assign port_live = 1'b1;
      assign unused_queue_work = |queue_work;
    end

    // Ready follows the request's own slice, so it is only defined with valid
    assign req_slice = slice_of(line_of(port_xbar_req[port].addr));
    assign xbar_port_req_ready[port] = port_xbar_req_valid[port]
        && queue_ready[req_slice[SLICE_W-1:0]];

    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
      logic                     push;
      logic                     queue_push;
      logic                     head_valid;
      logic                     head_pop;
      logic [$bits(creq_t)-1:0] head_bits;
      logic [  REQ_COUNT_W-1:0] queue_count;

      assign push = port_xbar_req_valid[port] && (req_slice == slice_idx_t'(slice));
      assign queue_push = push && port_live;
      assign head_pop = slc_xbar_req_ready[slice][port] || !port_live;
      assign xbar_slc_req_valid[slice][port] = head_valid && port_live;
      assign queue_work[slice] = head_valid
          && (!xbar_slc_req[slice][port].give_back || queue_count > REQ_COUNT_W'(1));

      ihn_fifo #(
          .WIDTH($bits(creq_t)),
          .DEPTH(REQ_QUEUE_DEPTH)
      ) u_req_queue (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (queue_push),
          .in_ready (queue_ready[slice]),
          .in_data  (port_xbar_req[port]),
          .out_valid(head_valid),
          .out_ready(head_pop),
          .out_data (head_bits),
          .count    (queue_count)
      );

      assign xbar_slc_req[slice][port] = creq_t'(head_bits);
    end
  end

  // INBOUND RESPONSES
  // Slices sink every response, so one register per port carries them.
  for (genvar port = 0; port < NUM_CPORTS; port++) begin : g_rsp_in
    logic    [NUM_SLICES-1:0] valid_d;
    logic    [NUM_SLICES-1:0] valid_q;
    rsp_in_t                  rsp_q;

    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
      assign valid_d[slice] = cp_xbar_rsp_valid[port] && (cp_xbar_rsp[port].htag.slice == slice_idx_t'(slice));
      assign xbar_slc_rsp_valid[slice][port] = valid_q[slice];
      assign xbar_slc_rsp[slice][port] = rsp_q;
    end

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= '0;
      end else begin
        valid_q <= valid_d;
      end
    end

    always_ff @(posedge clk) begin
      if (cp_xbar_rsp_valid[port]) begin
        rsp_q <= cp_xbar_rsp[port];
      end
    end

    assign xbar_regs_acks[port] = (valid_q != '0) && (rsp_q.kind == RSPI_COMP_ACK);
  end

  // INBOUND DATA
  // Every port has one two-beat queue per slice, so a beat for a busy slice
  // holds back the port's beats for other slices only while its own queue is
  // full. Each slice merges the queue heads and takes one beat per cycle. A
  // caching port's queues are emptied while its link is down, as the adapter's
  // receive buffer is.
  localparam int unsigned DAT_QUEUE_DEPTH = 2;
  localparam int unsigned DAT_COUNT_W = $clog2(DAT_QUEUE_DEPTH + 1);

  logic     [NUM_SLICES-1:0][NUM_PORTS-1:0] dat_head_valid;
  slc_dat_t [NUM_SLICES-1:0][NUM_PORTS-1:0] dat_head;
  logic     [NUM_SLICES-1:0][NUM_PORTS-1:0] dat_head_ready;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_dat_in
    slice_idx_t                  dat_slice;
    logic       [NUM_SLICES-1:0] queue_ready;
    logic                        port_live;

    if (port < NUM_CPORTS) begin : g_link
      assign port_live = cp_xbar_link_up[port];
    end else begin : g_io
      assign port_live = 1'b1;
    end

    // Ready follows the beat's own slice, so it is only defined with valid
    assign dat_slice = port_xbar_dat[port].htag.slice;
    assign xbar_port_dat_ready[port] = port_xbar_dat_valid[port]
        && queue_ready[dat_slice[SLICE_W-1:0]];

    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
      logic                       queue_push;
      logic                       queue_valid;
      logic                       queue_pop;
      logic [$bits(dat_in_t)-1:0] queue_bits;
      logic [    DAT_COUNT_W-1:0] unused_count;

      assign queue_push = port_xbar_dat_valid[port] && port_live
          && (dat_slice == slice_idx_t'(slice));
      assign queue_pop = dat_head_ready[slice][port] || !port_live;
      assign dat_head_valid[slice][port] = queue_valid && port_live;
      assign dat_head[slice][port].src = port_idx_t'(port);
      assign dat_head[slice][port].msg = dat_in_t'(queue_bits);

      ihn_fifo #(
          .WIDTH($bits(dat_in_t)),
          .DEPTH(DAT_QUEUE_DEPTH)
      ) u_dat_queue (
          .clk      (clk),
          .rst_n    (rst_n),
          .in_valid (queue_push),
          .in_ready (queue_ready[slice]),
          .in_data  (port_xbar_dat[port]),
          .out_valid(queue_valid),
          .out_ready(queue_pop),
          .out_data (queue_bits),
          .count    (unused_count)
      );
    end
  end

  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_dat_merge
    ihn_xbar_merge #(
        .N    (NUM_PORTS),
        .WIDTH($bits(slc_dat_t))
    ) u_merge (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (dat_head_valid[slice]),
        .in_data  (dat_head[slice]),
        .in_more  ('0),
        .in_ready (dat_head_ready[slice]),
        .out_valid(xbar_slc_dat_valid[slice]),
        .out_data (xbar_slc_dat[slice]),
        .out_ready(1'b1)
    );
  end

  // OUTBOUND SNOOPS
  // The slices' snoop queues and the adapter's output register bound this merge,
  // so it has no register of its own, which keeps the owned-read snoop in budget.
  for (genvar port = 0; port < NUM_CPORTS; port++) begin : g_snp_out
    logic  [NUM_SLICES-1:0] slice_valid;
    csnp_t [NUM_SLICES-1:0] slice_snp;
    logic  [NUM_SLICES-1:0] slice_ready;

    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
      assign slice_valid[slice] = slc_xbar_snp_valid[slice][port];
      assign slice_snp[slice] = slc_xbar_snp[slice][port];
      assign xbar_slc_snp_ready[slice][port] = slice_ready[slice];
    end

    ihn_xbar_merge #(
        .N      (NUM_SLICES),
        .WIDTH  ($bits(csnp_t)),
        .OUT_REG(1'b0)
    ) u_merge (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (slice_valid),
        .in_data  (slice_snp),
        .in_more  ('0),
        .in_ready (slice_ready),
        .out_valid(xbar_cp_snp_valid[port]),
        .out_data (xbar_cp_snp[port]),
        .out_ready(cp_xbar_snp_ready[port])
    );
  end

  // OUTBOUND RESPONSES AND DATA
  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_out
    logic  [NUM_SLICES-1:0] rsp_valid;
    crsp_t [NUM_SLICES-1:0] rsp;
    logic  [NUM_SLICES-1:0] rsp_ready;
    logic  [NUM_SLICES-1:0] dat_valid;
    cdat_t [NUM_SLICES-1:0] dat;
    logic  [NUM_SLICES-1:0] dat_more;
    logic  [NUM_SLICES-1:0] dat_ready;

    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
      assign rsp_valid[slice] = slc_xbar_rsp_valid[slice][port];
      assign rsp[slice] = slc_xbar_rsp[slice][port];
      assign xbar_slc_rsp_ready[slice][port] = rsp_ready[slice];
      assign dat_valid[slice] = slc_xbar_dat_valid[slice][port];
      assign dat[slice] = slc_xbar_dat[slice][port];
      assign dat_more[slice] = !slc_xbar_dat[slice][port].beat;
      assign xbar_slc_dat_ready[slice][port] = dat_ready[slice];
    end

    ihn_xbar_merge #(
        .N    (NUM_SLICES),
        .WIDTH($bits(crsp_t))
    ) u_rsp_merge (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (rsp_valid),
        .in_data  (rsp),
        .in_more  ('0),
        .in_ready (rsp_ready),
        .out_valid(xbar_port_rsp_valid[port]),
        .out_data (xbar_port_rsp[port]),
        .out_ready(port_xbar_rsp_ready[port])
    );

    ihn_xbar_merge #(
        .N    (NUM_SLICES),
        .WIDTH($bits(cdat_t))
    ) u_dat_merge (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (dat_valid),
        .in_data  (dat),
        .in_more  (dat_more),
        .in_ready (dat_ready),
        .out_valid(xbar_port_dat_valid[port]),
        .out_data (xbar_port_dat[port]),
        .out_ready(port_xbar_dat_ready[port])
    );
  end

endmodule
