// AXI4 I/O-coherent bridge: bursts split into read-once and write-unique line requests.
module ihn_iobridge
  import ihn_pkg::*;
  import ihn_io_pkg::*;
#(
    parameter int unsigned PORT_ID = 0
) (
    input logic clk,
    input logic rst_n,

    input  logic       regs_io_init_done,
    output io_status_t io_regs_status,

    // AXI4 slave
    input  logic   io_hn_aw_valid,
    input  io_ax_t io_hn_aw,
    output logic   hn_io_aw_ready,
    input  logic   io_hn_w_valid,
    input  io_w_t  io_hn_w,
    output logic   hn_io_w_ready,
    output logic   hn_io_b_valid,
    output io_b_t  hn_io_b,
    input  logic   io_hn_b_ready,
    input  logic   io_hn_ar_valid,
    input  io_ax_t io_hn_ar,
    output logic   hn_io_ar_ready,
    output logic   hn_io_r_valid,
    output io_r_t  hn_io_r,
    input  logic   io_hn_r_ready,

    // Crossbar
    output logic    io_xbar_req_valid,
    output creq_t   io_xbar_req,
    input  logic    xbar_io_req_ready,
    output logic    io_xbar_dat_valid,
    output dat_in_t io_xbar_dat,
    input  logic    xbar_io_dat_ready,
    input  logic    xbar_io_rsp_valid,
    input  crsp_t   xbar_io_rsp,
    output logic    io_xbar_rsp_ready,
    input  logic    xbar_io_dat_valid,
    input  cdat_t   xbar_io_dat,
    output logic    io_xbar_dat_ready
);

  localparam int unsigned CREDIT_COUNT_W = $clog2(NUM_TXN_IDX + 1);
  localparam int unsigned REQ_QUEUE_DEPTH = 2;

  typedef logic [CREDIT_COUNT_W-1:0] credit_count_t;

  // READ SIDE
  logic                        rd_req_valid;
  line_addr_t                  rd_req_line;
  qos_t                        rd_req_qos;
  logic       [ RD_SLOT_W-1:0] rd_req_slot;
  logic                        rd_req_ready;
  line_addr_t [  RD_SLOTS-1:0] rd_slot_line;
  qos_t       [  RD_SLOTS-1:0] rd_slot_qos;
  logic                        rd_rsp_err_valid;
  logic                        rd_ar_taken;
  logic                        rd_axi_err;
  logic       [   IO_ID_W-1:0] rd_axi_err_id;

  // WRITE SIDE
  logic                        wr_req_valid;
  line_addr_t                  wr_req_line;
  qos_t                        wr_req_qos;
  op_e                         wr_req_op;
  logic       [WR_ENTRY_W-1:0] wr_req_entry;
  logic                        wr_req_ready;
  line_addr_t [WR_ENTRIES-1:0] wr_entry_line;
  qos_t       [WR_ENTRIES-1:0] wr_entry_qos;
  op_e        [WR_ENTRIES-1:0] wr_entry_op;
  logic                        wr_rsp_valid;
  logic                        wr_aw_taken;
  logic                        wr_axi_err;
  logic       [   IO_ID_W-1:0] wr_axi_err_id;

  // RESPONSES FROM THE SLICES
  // Every response and data beat is taken at once: read data has its slot, and GO,
  // COMP and ERR only update entries.
  logic                        rsp_write;
  logic                        rsp_retry;
  logic                        rsp_credit;

  assign io_xbar_rsp_ready = 1'b1;
  assign io_xbar_dat_ready = 1'b1;
  assign rsp_write = xbar_io_rsp.txn[TXN_W-1];
  assign rsp_retry = xbar_io_rsp_valid && (xbar_io_rsp.kind == RSPO_RETRY);
  assign rsp_credit = xbar_io_rsp_valid && (xbar_io_rsp.kind == RSPO_CREDIT);
  assign rd_rsp_err_valid = xbar_io_rsp_valid && !rsp_write && (xbar_io_rsp.kind == RSPO_ERR);
  assign wr_rsp_valid = xbar_io_rsp_valid && rsp_write;

  ihn_iobridge_rd u_rd (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_io_init_done(regs_io_init_done),
      .io_hn_ar_valid   (io_hn_ar_valid),
      .io_hn_ar         (io_hn_ar),
      .hn_io_ar_ready   (hn_io_ar_ready),
      .hn_io_r_valid    (hn_io_r_valid),
      .hn_io_r          (hn_io_r),
      .io_hn_r_ready    (io_hn_r_ready),
      .rd_req_valid     (rd_req_valid),
      .rd_req_line      (rd_req_line),
      .rd_req_qos       (rd_req_qos),
      .rd_req_slot      (rd_req_slot),
      .rd_req_ready     (rd_req_ready),
      .rd_slot_line     (rd_slot_line),
      .rd_slot_qos      (rd_slot_qos),
      .rsp_err_valid    (rd_rsp_err_valid),
      .rsp_err_slot     (xbar_io_rsp.txn[RD_SLOT_W-1:0]),
      .dat_valid        (xbar_io_dat_valid),
      .dat              (xbar_io_dat),
      .rd_ar_taken      (rd_ar_taken),
      .rd_axi_err       (rd_axi_err),
      .rd_axi_err_id    (rd_axi_err_id)
  );

  ihn_iobridge_wr u_wr (
      .clk              (clk),
      .rst_n            (rst_n),
      .regs_io_init_done(regs_io_init_done),
      .io_hn_aw_valid   (io_hn_aw_valid),
      .io_hn_aw         (io_hn_aw),
      .hn_io_aw_ready   (hn_io_aw_ready),
      .io_hn_w_valid    (io_hn_w_valid),
      .io_hn_w          (io_hn_w),
      .hn_io_w_ready    (hn_io_w_ready),
      .hn_io_b_valid    (hn_io_b_valid),
      .hn_io_b          (hn_io_b),
      .io_hn_b_ready    (io_hn_b_ready),
      .wr_req_valid     (wr_req_valid),
      .wr_req_line      (wr_req_line),
      .wr_req_qos       (wr_req_qos),
      .wr_req_op        (wr_req_op),
      .wr_req_entry     (wr_req_entry),
      .wr_req_ready     (wr_req_ready),
      .wr_entry_line    (wr_entry_line),
      .wr_entry_qos     (wr_entry_qos),
      .wr_entry_op      (wr_entry_op),
      .rsp_valid        (wr_rsp_valid),
      .rsp_kind         (xbar_io_rsp.kind),
      .rsp_entry        (xbar_io_rsp.txn[WR_ENTRY_W-1:0]),
      .rsp_htag         (xbar_io_rsp.htag),
      .wr_dat_valid     (io_xbar_dat_valid),
      .wr_dat           (io_xbar_dat),
      .wr_dat_ready     (xbar_io_dat_ready),
      .wr_aw_taken      (wr_aw_taken),
      .wr_axi_err       (wr_axi_err),
      .wr_axi_err_id    (wr_axi_err_id)
  );

  // RETRIED REQUESTS
  // A retried line request keeps its transaction ID and waits for a CREDIT of its
  // slice and class, then goes out again with granted set. The re-send is picked
  // a cycle ahead into resend_idx_q. The pick leaves out the one being sent, and
  // a pick whose type has run out of credits since is held until one comes.
  logic          [     NUM_TXN_IDX-1:0] retried_q;
  credit_type_t  [     NUM_TXN_IDX-1:0] retried_type_q;
  credit_count_t [NUM_CREDIT_TYPES-1:0] credit_count_q;
  logic          [NUM_CREDIT_TYPES-1:0] credit_avail;
  logic          [     NUM_TXN_IDX-1:0] resend_eligible;
  logic                                 resend_pick_found;
  txn_idx_t                             resend_pick_idx;
  logic          [     NUM_TXN_IDX-1:0] resend_pick_onehot;
  logic                                 resend_valid_q;
  txn_idx_t                             resend_idx_q;
  logic          [     NUM_TXN_IDX-1:0] resend_onehot_q;
  credit_type_t                         resend_type_q;
  logic                                 resend_found;
  txn_idx_t                             resend_idx;
  credit_type_t                         resend_type;
  logic                                 resend_take;
  logic                                 resend_load;
  txn_idx_t                             retry_idx;
  credit_type_t                         credit_in_type;

  assign retry_idx = txn_idx(xbar_io_rsp.txn);
  assign credit_in_type = credit_type(xbar_io_rsp.slice, xbar_io_rsp.qos);

  // A flag per type says whether its count is above zero
  credit_count_t [NUM_CREDIT_TYPES-1:0] credit_count_d;
  logic          [NUM_CREDIT_TYPES-1:0] credit_avail_q;

  assign credit_avail = credit_avail_q;

  always_comb begin
    for (int unsigned idx = 0; idx < NUM_TXN_IDX; idx++) begin
      resend_eligible[idx] = retried_q[idx] && credit_avail[retried_type_q[idx]]
          && !(resend_take && resend_onehot_q[idx]);
    end
  end

  ihn_first_set #(
      .N(NUM_TXN_IDX)
  ) u_resend (
      .vec   (resend_eligible),
      .found (resend_pick_found),
      .idx   (resend_pick_idx),
      .onehot(resend_pick_onehot)
  );

  assign resend_load = !resend_valid_q || resend_take || !credit_avail[resend_type_q];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      resend_valid_q <= 1'b0;
    end else if (resend_load) begin
      resend_valid_q <= resend_pick_found;
    end
  end

  credit_type_t resend_pick_type;

  always_comb begin
    resend_pick_type = '0;
    for (int unsigned idx = 0; idx < NUM_TXN_IDX; idx++) begin
      if (resend_pick_onehot[idx]) begin
        resend_pick_type = resend_pick_type | retried_type_q[idx];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (resend_load && resend_pick_found) begin
      resend_idx_q    <= resend_pick_idx;
      resend_onehot_q <= resend_pick_onehot;
      resend_type_q   <= resend_pick_type;
    end
  end

  assign resend_found = resend_valid_q && credit_avail[resend_type_q];
  assign resend_idx   = resend_idx_q;
  assign resend_type  = resend_type_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retried_q <= '0;
    end else begin
      for (int unsigned idx = 0; idx < NUM_TXN_IDX; idx++) begin
        if (rsp_retry && retry_idx == txn_idx_t'(idx)) begin
          retried_q[idx] <= 1'b1;
        end else if (resend_take && resend_onehot_q[idx]) begin
          retried_q[idx] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rsp_retry) begin
      retried_type_q[retry_idx] <= credit_type(xbar_io_rsp.slice, xbar_io_rsp.qos);
    end
  end

  always_comb begin
    for (int unsigned t = 0; t < NUM_CREDIT_TYPES; t++) begin
      credit_count_d[t] = credit_count_q[t]
          + credit_count_t'(rsp_credit && credit_in_type == credit_type_t'(t))
          - credit_count_t'(resend_take && resend_type == credit_type_t'(t));
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      credit_count_q <= '0;
      credit_avail_q <= '0;
    end else begin
      credit_count_q <= credit_count_d;
      for (int unsigned t = 0; t < NUM_CREDIT_TYPES; t++) begin
        credit_avail_q[t] <= (credit_count_d[t] != '0);
      end
    end
  end

  // REQUEST ARBITRATION
  // Re-sends go first, then new reads and writes take turns.
  logic req_in_valid;
  logic req_in_ready;
  // The queue holds only the fields that differ between requests, so no flop
  // holds a field that is the same for every request of the bridge.
  typedef struct packed {
    logic                 full;   // WRITE_FULL, else WRITE_PARTIAL for a write
    line_addr_t           line;
    logic                 write;  // the transaction is a write entry, else a read slot
    logic [RD_SLOT_W-1:0] idx;
    qos_t                 qos;
    logic                 granted;
  } io_req_t;

  io_req_t req_in;
  io_req_t req_out;
  logic rd_turn_q;
  logic pick_rd;
  logic pick_wr;
  logic [$bits(io_req_t)-1:0] req_out_bits;
  logic [REQ_QUEUE_DEPTH == 1 ? 0 : $clog2(REQ_QUEUE_DEPTH):0] unused_req_count;

  assign pick_rd = !resend_found && rd_req_valid && (rd_turn_q || !wr_req_valid);
  assign pick_wr = !resend_found && wr_req_valid && !pick_rd;
  assign req_in_valid = resend_found || rd_req_valid || wr_req_valid;
  assign resend_take = resend_found && req_in_ready;
  assign rd_req_ready = pick_rd && req_in_ready;
  assign wr_req_ready = pick_wr && req_in_ready;

  always_comb begin
    req_in = '0;
    if (resend_found) begin
      req_in.granted = 1'b1;
      if (resend_idx >= txn_idx_t'(RD_SLOTS)) begin
        req_in.full = wr_entry_op[resend_idx[WR_ENTRY_W-1:0]] == OP_WRITE_FULL;
        req_in.line = wr_entry_line[resend_idx[WR_ENTRY_W-1:0]];
        req_in.qos  = wr_entry_qos[resend_idx[WR_ENTRY_W-1:0]];
        req_in.write = 1'b1;
        req_in.idx  = RD_SLOT_W'(resend_idx[WR_ENTRY_W-1:0]);
      end else begin
        req_in.line = rd_slot_line[resend_idx[RD_SLOT_W-1:0]];
        req_in.qos  = rd_slot_qos[resend_idx[RD_SLOT_W-1:0]];
        req_in.idx  = resend_idx[RD_SLOT_W-1:0];
      end
    end else if (pick_rd) begin
      req_in.line = rd_req_line;
      req_in.qos  = rd_req_qos;
      req_in.idx  = rd_req_slot;
    end else begin
      req_in.full = wr_req_op == OP_WRITE_FULL;
      req_in.line = wr_req_line;
      req_in.qos  = wr_req_qos;
      req_in.write = 1'b1;
      req_in.idx  = RD_SLOT_W'(wr_req_entry);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_turn_q <= 1'b0;
    end else if (rd_req_ready || wr_req_ready) begin
      rd_turn_q <= wr_req_ready;
    end
  end

  ihn_fifo #(
      .WIDTH($bits(io_req_t)),
      .DEPTH(REQ_QUEUE_DEPTH)
  ) u_req_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (req_in_valid),
      .in_ready (req_in_ready),
      .in_data  (req_in),
      .out_valid(io_xbar_req_valid),
      .out_ready(xbar_io_req_ready),
      .out_data (req_out_bits),
      .count    (unused_req_count)
  );

  assign req_out = io_req_t'(req_out_bits);
  assign io_xbar_req = '{
          op: !req_out.write ? OP_READ_ONCE : req_out.full ? OP_WRITE_FULL : OP_WRITE_PARTIAL,
          addr: {req_out.line, LINE_OFFSET_W'(0)},
          src: port_idx_t'(PORT_ID),
          txn: {req_out.write, (TXN_W - 1)'(req_out.idx)},
          qos: req_out.qos,
          granted: req_out.granted,
          give_back: 1'b0,
          size: 3'd0,
          amo: AMO_SWAP
      };

  // EVENTS FOR THE REGISTER BLOCK
  // A rule break leaves here two cycles after its handshake, for reads and
  // writes alike
  io_status_t status_d;
  io_status_t status_q;

  always_comb begin
    status_d = '0;
    status_d.ar_taken = rd_ar_taken;
    status_d.aw_taken = wr_aw_taken;
    status_d.rd_axi_err = rd_axi_err;
    status_d.rd_axi_err_id = rd_axi_err_id;
    status_d.wr_axi_err = wr_axi_err;
    status_d.wr_axi_err_id = wr_axi_err_id;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      status_q <= '0;
    end else begin
      status_q <= status_d;
    end
  end

  assign io_regs_status = status_q;

endmodule
