// Caching-port adapter: credit links, link handshake and translation table.
module ihn_cport
  import ihn_pkg::*;
#(
    parameter int unsigned PORT_ID = 0
) (
    input logic clk,
    input logic rst_n,

    // Link handshake
    output logic hn_cl_link_req,
    input  logic cl_hn_link_ack,

    // Inbound credit links
    input  logic        cl_hn_req_valid,
    input  native_req_t cl_hn_req,
    output logic        hn_cl_req_credit,
    input  logic        cl_hn_rsp_valid,
    input  rsp_in_t     cl_hn_rsp,
    output logic        hn_cl_rsp_credit,
    input  logic        cl_hn_dat_valid,
    input  dat_in_t     cl_hn_dat,
    output logic        hn_cl_dat_credit,

    // Outbound credit links
    output logic            hn_cl_snp_valid,
    output native_snp_msg_t hn_cl_snp,
    input  logic            cl_hn_snp_credit,
    output logic            hn_cl_rsp_valid,
    output native_rsp_msg_t hn_cl_rsp,
    input  logic            cl_hn_rsp_credit,
    output logic            hn_cl_dat_valid,
    output native_dat_msg_t hn_cl_dat,
    input  logic            cl_hn_dat_credit,

    // Register block
    input  logic      regs_cp_init_done,
    input  table_t    regs_cp_table,
    input  logic      regs_cp_in_domain,
    output logic      cp_regs_link_up,
    output logic      cp_regs_err,
    output prot_err_e cp_regs_err_kind,
    output txn_t      cp_regs_err_info,
    output logic [3:0] cp_regs_err_opcode,  // native opcode or message kind
    output logic [2:0] cp_regs_err_channel,
    output logic      cp_regs_req,
    output logic      cp_regs_pending,  // requests outstanding that no slice counts busy
    output logic      cp_regs_acks,  // COMP_ACKs taken and not yet passed to the crossbar
    input  logic      regs_cp_link_hold,  // trackers still expect messages from the port

    // Crossbar, towards the slices
    output logic    cp_xbar_req_valid,
    output creq_t   cp_xbar_req,
    input  logic    xbar_cp_req_ready,
    output logic    cp_xbar_rsp_valid,
    output rsp_in_t cp_xbar_rsp,
    output logic    cp_xbar_dat_valid,
    output dat_in_t cp_xbar_dat,
    input  logic    xbar_cp_dat_ready,

    // Crossbar, from the slices
    input  logic  xbar_cp_snp_valid,
    input  csnp_t xbar_cp_snp,
    output logic  cp_xbar_snp_ready,
    input  logic  xbar_cp_rsp_valid,
    input  crsp_t xbar_cp_rsp,
    output logic  cp_xbar_rsp_ready,
    input  logic  xbar_cp_dat_valid,
    input  cdat_t xbar_cp_dat,
    output logic  cp_xbar_dat_ready
);

  localparam int unsigned REQ_DEPTH = 8;
  localparam int unsigned RSP_DEPTH = 8;
  localparam int unsigned DAT_DEPTH = 8;  // beats
  localparam int unsigned LOCAL_RSP_DEPTH = 2;
  localparam int unsigned OUT_CREDIT_W = 5;  // a receiver grants at most 31 credits
  localparam int unsigned LOCAL_COUNT_W = $clog2(LOCAL_RSP_DEPTH + 1);

  // Link state, coded so that the request and up flags are state bits
  typedef enum logic [1:0] {
    LINK_DOWN  = 2'b00,
    LINK_ARMED = 2'b10,
    LINK_UP    = 2'b11
  } link_state_e;

  // Error sources, one pending record each
  typedef enum int unsigned {
    ES_REQ_CREDIT = 0,
    ES_RSP_CREDIT = 1,
    ES_DAT_CREDIT = 2,
    ES_REQ_MAP    = 3,
    ES_RSP_CHECK  = 4,
    ES_DAT_TAG    = 5,
    ES_RSP_GRANT  = 6,
    ES_DAT_GRANT  = 7
  } err_source_e;

  localparam int unsigned NUM_ERR_SOURCES = 8;
  localparam int unsigned ERR_SOURCE_W = $clog2(NUM_ERR_SOURCES);

  // Register-map kind of a malformed atomic, which ihn_pkg does not name
  localparam prot_err_e PERR_ATOMIC = prot_err_e'(3'd6);

  // Channels of the error record
  localparam logic [2:0] CHANNEL_REQ = 3'd0;
  localparam logic [2:0] CHANNEL_RSP = 3'd1;
  localparam logic [2:0] CHANNEL_DAT = 3'd2;

  link_state_e link_state_q;
  link_state_e link_state_d;
  logic        link_state_en;
  logic        link_req;
  logic        link_up;
  logic        link_stay;
  logic        link_open;  // both handshake signals high, so credit pulses count
  logic        link_live;  // link up from its first cycle
  logic        drained;

  // LINK HANDSHAKE
  // The request rises only after the acknowledge was sampled low with the request
  // low, so an acknowledge left high from before a reset cannot bring the link up.
  always_comb begin
    link_state_d = link_state_q;
    case (link_state_q)
      LINK_DOWN: begin
        if (regs_cp_init_done && !cl_hn_link_ack && drained && !regs_cp_link_hold) begin
          link_state_d = LINK_ARMED;
        end
      end
      LINK_ARMED: begin
        if (cl_hn_link_ack) begin
          link_state_d = LINK_UP;
        end
      end
      LINK_UP: begin
        if (!cl_hn_link_ack) begin
          link_state_d = LINK_DOWN;
        end
      end
      default: begin
        link_state_d = LINK_DOWN;
      end
    endcase
  end

  assign link_state_en = (link_state_d != link_state_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      link_state_q <= LINK_DOWN;
    end else if (link_state_en) begin
      link_state_q <= link_state_d;
    end
  end

  assign link_req        = link_state_q[1];
  assign link_up         = link_state_q[0];
  assign link_stay       = link_up && cl_hn_link_ack;
  assign link_open       = link_req && cl_hn_link_ack;
  assign link_live       = link_up || link_open;
  assign hn_cl_link_req  = link_req;
  assign cp_regs_link_up = link_up;

  // INBOUND LINKS
  // The receivers see the link up from its first cycle, one cycle before the
  // state flop, so that a message sent in that cycle is found to hold no credit.
  logic        req_rx_valid;
  native_req_t req_rx;
  logic        req_rx_ready;
  logic        req_rx_empty;
  logic        req_credit_err;
  logic        rsp_rx_valid;
  rsp_in_t     rsp_rx;
  logic        rsp_rx_ready;
  logic        rsp_rx_empty;
  logic        rsp_credit_err;
  logic        dat_rx_valid;
  dat_in_t     dat_rx;
  logic        dat_rx_ready;
  logic        dat_rx_empty;
  logic        dat_credit_err;

  ihn_cport_rx #(
      .WIDTH($bits(native_req_t)),
      .DEPTH(REQ_DEPTH)
  ) u_req_rx (
      .clk       (clk),
      .rst_n     (rst_n),
      .link_up   (link_live),
      .link_stay (link_stay),
      .in_valid  (cl_hn_req_valid),
      .in_data   (cl_hn_req),
      .credit    (hn_cl_req_credit),
      .out_valid (req_rx_valid),
      .out_data  (req_rx),
      .out_ready (req_rx_ready),
      .empty     (req_rx_empty),
      .credit_err(req_credit_err)
  );

  ihn_cport_rx #(
      .WIDTH($bits(rsp_in_t)),
      .DEPTH(RSP_DEPTH)
  ) u_rsp_rx (
      .clk       (clk),
      .rst_n     (rst_n),
      .link_up   (link_live),
      .link_stay (link_stay),
      .in_valid  (cl_hn_rsp_valid),
      .in_data   (cl_hn_rsp),
      .credit    (hn_cl_rsp_credit),
      .out_valid (rsp_rx_valid),
      .out_data  (rsp_rx),
      .out_ready (rsp_rx_ready),
      .empty     (rsp_rx_empty),
      .credit_err(rsp_credit_err)
  );

  ihn_cport_rx #(
      .WIDTH($bits(dat_in_t)),
      .DEPTH(DAT_DEPTH)
  ) u_dat_rx (
      .clk       (clk),
      .rst_n     (rst_n),
      .link_up   (link_live),
      .link_stay (link_stay),
      .in_valid  (cl_hn_dat_valid),
      .in_data   (cl_hn_dat),
      .credit    (hn_cl_dat_credit),
      .out_valid (dat_rx_valid),
      .out_data  (dat_rx),
      .out_ready (dat_rx_ready),
      .empty     (dat_rx_empty),
      .credit_err(dat_credit_err)
  );

  // HOME TAG CHECK
  // A tag naming no slice or tracker of this build is dropped here, since no
  // slice could match it.
  localparam logic [SLICE_IDX_W:0] SLICE_LIMIT = (SLICE_IDX_W + 1)'(NUM_SLICES);
  localparam logic [TRK_IDX_W:0] TRK_LIMIT = (TRK_IDX_W + 1)'(NUM_TRK);

  function automatic logic htag_ok(htag_t htag);
    return ({1'b0, htag.slice} < SLICE_LIMIT) && ({1'b0, htag.trk} < TRK_LIMIT);
  endfunction

  logic rsp_kind_ok;
  logic rsp_tag_ok;
  logic dat_tag_ok;
  logic rsp_err;
  logic dat_tag_err;

  // A response of an unknown kind is dropped as well
  assign rsp_kind_ok       = (rsp_rx.kind == RSPI_SNP_RESP) || (rsp_rx.kind == RSPI_COMP_ACK);
  assign rsp_tag_ok        = htag_ok(rsp_rx.htag);
  assign rsp_err           = rsp_rx_valid && !(rsp_kind_ok && rsp_tag_ok);
  assign cp_xbar_rsp_valid = rsp_rx_valid && rsp_kind_ok && rsp_tag_ok;
  assign cp_xbar_rsp       = rsp_rx;
  assign rsp_rx_ready      = 1'b1;

  assign dat_tag_ok        = htag_ok(dat_rx.htag);
  assign dat_tag_err       = dat_rx_valid && !dat_tag_ok;
  assign cp_xbar_dat_valid = dat_rx_valid && dat_tag_ok;
  assign cp_xbar_dat       = dat_rx;
  assign dat_rx_ready      = dat_tag_ok ? xbar_cp_dat_ready : 1'b1;

  // OWED GIVE-BACKS
  logic                owed_drop;
  logic  [SLICE_W-1:0] owed_drop_slice;
  logic                owed_valid;
  creq_t               owed_req;

  assign owed_drop       = req_credit_err && cl_hn_req.granted;
  assign owed_drop_slice = SLICE_W'(slice_of(line_of(cl_hn_req.addr)));

  ihn_cport_owed #(
      .PORT_ID(PORT_ID)
  ) u_owed (
      .clk        (clk),
      .rst_n      (rst_n),
      .link_up    (link_up),
      .link_stay  (link_stay),
      .drop       (owed_drop),
      .drop_slice (owed_drop_slice),
      .drop_qos   (cl_hn_req.qos),
      .offer_valid(owed_valid),
      .offer_req  (owed_req),
      .offer_ready(xbar_cp_req_ready)
  );

  // REQUEST TRANSLATION
  reqmap_entry_t   req_map;
  logic            req_caching;
  logic            req_unmapped;
  logic            req_outside;
  logic            req_bad_atomic;
  logic            req_aligned;
  logic            req_silent;
  logic            req_local;
  logic            req_give_back;  // answered here, and its credit grant returned to the slice
  logic            req_xbar_ok;
  logic            head_xbar_valid;
  creq_t           head_xbar_req;
  logic            head_turn;  // no owed give-back ahead of the buffer head
  logic            req_take;
  logic            local_push;
  logic            local_ready;
  native_rsp_msg_t local_rsp;

  assign req_map = regs_cp_table.reqmap[req_rx.opcode];

  always_comb begin
    case (req_map.op)
      OP_READ_SHARED, OP_READ_UNIQUE, OP_CLEAN_UNIQUE, OP_WRITE_BACK, OP_EVICT: begin
        req_caching = 1'b1;
      end
      default: begin
        req_caching = 1'b0;
      end
    endcase
  end

  assign req_unmapped = !req_map.valid;
  assign req_outside = req_map.valid && req_caching && !regs_cp_in_domain;

  // An atomic works on 4 or 8 aligned bytes with one of the nine operations
  assign req_aligned = (req_rx.size == 3'd2) ? (req_rx.addr[1:0] == '0) : (req_rx.addr[2:0] == '0);
  assign req_bad_atomic = req_map.valid && (req_map.op == OP_ATOMIC)
                          && ((req_rx.size != 3'd2 && req_rx.size != 3'd3) || !req_aligned
                              || (req_rx.amo > AMO_MAXU));

  assign req_silent   = req_map.valid && !req_outside && (req_map.op == OP_EVICT)
                        && regs_cp_table.policy.silent_evict;
  assign req_local = req_unmapped || req_outside || req_bad_atomic || req_silent;
  assign req_give_back = req_local && req_rx.granted;

  // A give-back is offered only while the local queue has room, because the
  // buffer head leaves when both sides take it in the same cycle
  assign head_xbar_valid = req_rx_valid && (req_local ? req_give_back && local_ready : 1'b1);
  assign head_xbar_req.op = req_map.op;
  assign head_xbar_req.addr = req_rx.addr;
  assign head_xbar_req.src = port_idx_t'(PORT_ID);
  assign head_xbar_req.txn = req_rx.txn;
  assign head_xbar_req.qos = req_rx.qos;
  assign head_xbar_req.granted = req_rx.granted;
  assign head_xbar_req.give_back = req_local;
  assign head_xbar_req.size = req_rx.size;
  assign head_xbar_req.amo = req_rx.amo;

  // An owed give-back goes first, and the head waits for the next cycle
  assign head_turn = !owed_valid;
  assign cp_xbar_req_valid = owed_valid || head_xbar_valid;
  assign cp_xbar_req = owed_valid ? owed_req : head_xbar_req;

  // Refused requests and silent evictions are answered from here
  assign req_xbar_ok = !req_give_back || xbar_cp_req_ready;
  assign local_push = req_rx_valid && head_turn && req_local && local_ready && req_xbar_ok;
  assign local_rsp.kind = req_silent ? RSPO_COMP : RSPO_ERR;
  assign local_rsp.txn = req_rx.txn;
  assign local_rsp.state = '0;
  assign local_rsp.htag = '0;
  assign local_rsp.slice = '0;
  assign local_rsp.qos = '0;

  assign req_rx_ready = !link_up
      || (head_turn && (req_local ? local_ready && req_xbar_ok : xbar_cp_req_ready));
  assign req_take = local_push || (req_rx_valid && head_turn && xbar_cp_req_ready && !req_local);
  assign cp_regs_req = req_take;

  logic                                local_valid;
  native_rsp_msg_t                     local_head;
  logic                                local_pop;
  logic            [LOCAL_COUNT_W-1:0] local_count;

  ihn_fifo #(
      .WIDTH($bits(native_rsp_msg_t)),
      .DEPTH(LOCAL_RSP_DEPTH)
  ) u_local_rsp (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (local_push),
      .in_ready (local_ready),
      .in_data  (local_rsp),
      .out_valid(local_valid),
      .out_ready(local_pop),
      .out_data (local_head),
      .count    (local_count)
  );

  // OUTBOUND SNOOPS
  native_snp_msg_t snp_native;
  logic            unused_snp_sent;

  assign snp_native.opcode = regs_cp_table.snpmap[xbar_cp_snp.op];
  assign snp_native.addr   = {line_of(xbar_cp_snp.addr), LINE_OFFSET_W'(0)};
  assign snp_native.htag   = xbar_cp_snp.htag;

  ihn_cport_tx #(
      .N       (1),
      .WIDTH   ($bits(native_snp_msg_t)),
      .CREDIT_W(OUT_CREDIT_W)
  ) u_snp_tx (
      .clk      (clk),
      .rst_n    (rst_n),
      .link_req (link_req),
      .link_up  (link_up),
      .link_stay(link_stay),
      .credit_in(cl_hn_snp_credit && link_open),
      .in_valid (xbar_cp_snp_valid),
      .in_data  (snp_native),
      .in_ready (cp_xbar_snp_ready),
      .out_valid(hn_cl_snp_valid),
      .out_data (hn_cl_snp),
      .sent     (unused_snp_sent)
  );

  // OUTBOUND RESPONSES
  // A grant of a state marked not holdable still goes out with its mapped state,
  // and is recorded. Fields that the kind does not use are sent as zero.
  grantmap_entry_t       rsp_grant;
  logic                  rsp_is_grant;
  logic                  rsp_has_htag;
  logic                  rsp_has_credit;
  native_rsp_msg_t       rsp_native;
  logic            [1:0] rsp_src_valid;
  native_rsp_msg_t [1:0] rsp_src;
  logic            [1:0] rsp_src_ready;
  logic            [1:0] rsp_sent;  // bit 0 is the local queue
  logic                  rsp_grant_err;
  logic                  unused_local_sent;

  assign rsp_grant         = regs_cp_table.grantmap[xbar_cp_rsp.state];
  assign rsp_is_grant      = (xbar_cp_rsp.kind == RSPO_GRANT);

  assign rsp_has_htag      = rsp_is_grant || (xbar_cp_rsp.kind == RSPO_GO);
  assign rsp_has_credit    = (xbar_cp_rsp.kind == RSPO_RETRY) || (xbar_cp_rsp.kind == RSPO_CREDIT);

  assign rsp_native.kind   = xbar_cp_rsp.kind;
  assign rsp_native.txn    = (xbar_cp_rsp.kind == RSPO_CREDIT) ? '0 : xbar_cp_rsp.txn;
  assign rsp_native.state  = rsp_is_grant ? rsp_grant.state : '0;
  assign rsp_native.htag   = rsp_has_htag ? xbar_cp_rsp.htag : '0;
  assign rsp_native.slice  = rsp_has_credit ? xbar_cp_rsp.slice : '0;
  assign rsp_native.qos    = rsp_has_credit ? xbar_cp_rsp.qos : '0;

  assign rsp_src_valid     = {xbar_cp_rsp_valid, local_valid};
  assign rsp_src           = {rsp_native, local_head};
  assign local_pop         = rsp_src_ready[0];
  assign cp_xbar_rsp_ready = rsp_src_ready[1];

  ihn_cport_tx #(
      .N       (2),
      .WIDTH   ($bits(native_rsp_msg_t)),
      .CREDIT_W(OUT_CREDIT_W)
  ) u_rsp_tx (
      .clk      (clk),
      .rst_n    (rst_n),
      .link_req (link_req),
      .link_up  (link_up),
      .link_stay(link_stay),
      .credit_in(cl_hn_rsp_credit && link_open),
      .in_valid (rsp_src_valid),
      .in_data  (rsp_src),
      .in_ready (rsp_src_ready),
      .out_valid(hn_cl_rsp_valid),
      .out_data (hn_cl_rsp),
      .sent     (rsp_sent)
  );

  assign rsp_grant_err = rsp_sent[1] && rsp_is_grant && !rsp_grant.holdable;
  assign unused_local_sent = rsp_sent[0];

  // OUTBOUND DATA
  // Both beats carry the grant, so an error is recorded on beat 0 only.
  grantmap_entry_t dat_grant;
  native_dat_msg_t dat_native;
  logic            dat_sent;
  logic            dat_grant_err;

  assign dat_grant = regs_cp_table.grantmap[xbar_cp_dat.state];

  assign dat_native.txn = xbar_cp_dat.txn;
  assign dat_native.htag = xbar_cp_dat.htag;
  assign dat_native.beat = xbar_cp_dat.beat;
  assign dat_native.state = dat_grant.state;
  assign dat_native.err = xbar_cp_dat.err;
  assign dat_native.data = xbar_cp_dat.data;

  ihn_cport_tx #(
      .N       (1),
      .WIDTH   ($bits(native_dat_msg_t)),
      .CREDIT_W(OUT_CREDIT_W)
  ) u_dat_tx (
      .clk      (clk),
      .rst_n    (rst_n),
      .link_req (link_req),
      .link_up  (link_up),
      .link_stay(link_stay),
      .credit_in(cl_hn_dat_credit && link_open),
      .in_valid (xbar_cp_dat_valid),
      .in_data  (dat_native),
      .in_ready (cp_xbar_dat_ready),
      .out_valid(hn_cl_dat_valid),
      .out_data (hn_cl_dat),
      .sent     (dat_sent)
  );

  assign dat_grant_err = dat_sent && !xbar_cp_dat.beat && !dat_grant.holdable;

  // REQUESTS WITHOUT A TRACKER
  // A retried request is counted from its RETRY to its re-send. With the requests
  // still in the adapter and the answers on their way to the port, this tells the
  // register block about work that no slice counts busy.
  localparam int unsigned RETRIED_W = TXN_W + 1;

  logic [RETRIED_W-1:0] retried_q;
  logic [RETRIED_W-1:0] retried_d;
  logic [RETRIED_W-1:0] retried_up;
  logic [RETRIED_W-1:0] retried_down;
  logic                 retried_en;
  logic                 retry_out;
  logic                 resend_in;

  assign retry_out = rsp_sent[1] && (xbar_cp_rsp.kind == RSPO_RETRY);
  assign resend_in = req_take && req_rx.granted && (retried_q != '0);

  // The take of the buffer head comes late in the cycle, so it selects a step
  // made from the flop rather than feeding an adder
  assign retried_up = retried_q + RETRIED_W'(1);
  assign retried_down = retried_q - RETRIED_W'(1);

  always_comb begin
    if (!link_up) begin
      retried_d = '0;
    end else if (retry_out && !resend_in) begin
      retried_d = retried_up;
    end else if (resend_in && !retry_out) begin
      retried_d = retried_down;
    end else begin
      retried_d = retried_q;
    end
  end

  assign retried_en = !link_up || retry_out || resend_in;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      retried_q <= '0;
    end else if (retried_en) begin
      retried_q <= retried_d;
    end
  end

  assign cp_regs_pending = link_up && ((retried_q != '0) || !req_rx_empty || (local_count != '0)
                                       || xbar_cp_rsp_valid || xbar_cp_dat_valid);

  // COMP_ACKS IN THE RECEIVE BUFFER
  // A loss of the link empties the buffer, so the count restarts at zero.
  localparam int unsigned ACK_COUNT_W = $clog2(RSP_DEPTH + 1);

  logic [ACK_COUNT_W-1:0] acks_q;
  logic [ACK_COUNT_W-1:0] acks_d;
  logic                   acks_en;
  logic                   ack_in;
  logic                   ack_out;

  assign ack_in  = link_up && cl_hn_rsp_valid && !rsp_credit_err && (cl_hn_rsp.kind == RSPI_COMP_ACK);
  assign ack_out = rsp_rx_valid && (rsp_rx.kind == RSPI_COMP_ACK);
  assign acks_d  = link_up ? acks_q + ACK_COUNT_W'(ack_in) - ACK_COUNT_W'(ack_out) : '0;
  assign acks_en = !link_up || ack_in || ack_out;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      acks_q <= '0;
    end else if (acks_en) begin
      acks_q <= acks_d;
    end
  end

  assign cp_regs_acks = link_up && (acks_q != '0);

  // DRAIN BEFORE A NEW LINK
  // Outbound messages still arriving from the crossbar belong to the old session
  // and are dropped before the request rises.
  assign drained = req_rx_empty && rsp_rx_empty && dat_rx_empty && (local_count == '0)
      && !xbar_cp_snp_valid && !xbar_cp_rsp_valid && !xbar_cp_dat_valid;

  // PROTOCOL ERRORS
  // Each source keeps its first unreported error, and the sources take turns to
  // report one error per cycle. A second error of a source whose record is still
  // waiting is lost.
  logic      [NUM_ERR_SOURCES-1:0] err_event;
  prot_err_e [NUM_ERR_SOURCES-1:0] err_event_kind;
  txn_t      [NUM_ERR_SOURCES-1:0] err_event_info;
  logic      [NUM_ERR_SOURCES-1:0][3:0] err_event_opcode;
  logic      [NUM_ERR_SOURCES-1:0][2:0] err_event_channel;
  logic      [NUM_ERR_SOURCES-1:0] err_pend_q;
  logic      [NUM_ERR_SOURCES-1:0] err_pend_d;
  logic      [NUM_ERR_SOURCES-1:0] err_pend_en;
  prot_err_e [NUM_ERR_SOURCES-1:0] err_kind_q;
  txn_t      [NUM_ERR_SOURCES-1:0] err_info_q;
  logic      [NUM_ERR_SOURCES-1:0][3:0] err_opcode_q;
  logic      [NUM_ERR_SOURCES-1:0] err_load;
  logic                            err_found;
  logic      [   ERR_SOURCE_W-1:0] err_idx;
  logic      [NUM_ERR_SOURCES-1:0] err_pick;
  logic                            err_out_q;
  prot_err_e                       err_out_kind_q;
  txn_t                            err_out_info_q;
  logic      [                3:0] err_out_opcode_q;
  logic      [                2:0] err_out_channel_q;

  assign err_event[ES_REQ_CREDIT] = req_credit_err;
  assign err_event_kind[ES_REQ_CREDIT] = PERR_CREDIT;
  assign err_event_info[ES_REQ_CREDIT] = cl_hn_req.txn;
  assign err_event_opcode[ES_REQ_CREDIT] = 4'(cl_hn_req.opcode);
  assign err_event_channel[ES_REQ_CREDIT] = CHANNEL_REQ;

  assign err_event[ES_RSP_CREDIT] = rsp_credit_err;
  assign err_event_kind[ES_RSP_CREDIT] = PERR_CREDIT;
  assign err_event_info[ES_RSP_CREDIT] = cl_hn_rsp.htag;
  assign err_event_opcode[ES_RSP_CREDIT] = 4'(cl_hn_rsp.kind);
  assign err_event_channel[ES_RSP_CREDIT] = CHANNEL_RSP;

  assign err_event[ES_DAT_CREDIT] = dat_credit_err;
  assign err_event_kind[ES_DAT_CREDIT] = PERR_CREDIT;
  assign err_event_info[ES_DAT_CREDIT] = cl_hn_dat.htag;
  assign err_event_opcode[ES_DAT_CREDIT] = 4'(cl_hn_dat.kind);
  assign err_event_channel[ES_DAT_CREDIT] = CHANNEL_DAT;

  assign err_event[ES_REQ_MAP] = local_push && !req_silent;
  assign err_event_kind[ES_REQ_MAP] = req_unmapped ? PERR_OPCODE :
                                      req_outside ? PERR_DOMAIN : PERR_ATOMIC;
  assign err_event_info[ES_REQ_MAP] = req_rx.txn;
  assign err_event_opcode[ES_REQ_MAP] = 4'(req_rx.opcode);
  assign err_event_channel[ES_REQ_MAP] = CHANNEL_REQ;

  assign err_event[ES_RSP_CHECK] = rsp_err;
  assign err_event_kind[ES_RSP_CHECK] = rsp_kind_ok ? PERR_TAG : PERR_OPCODE;
  assign err_event_info[ES_RSP_CHECK] = rsp_rx.htag;
  assign err_event_opcode[ES_RSP_CHECK] = 4'(rsp_rx.kind);
  assign err_event_channel[ES_RSP_CHECK] = CHANNEL_RSP;

  assign err_event[ES_DAT_TAG] = dat_tag_err;
  assign err_event_kind[ES_DAT_TAG] = PERR_TAG;
  assign err_event_info[ES_DAT_TAG] = dat_rx.htag;
  assign err_event_opcode[ES_DAT_TAG] = 4'(dat_rx.kind);
  assign err_event_channel[ES_DAT_TAG] = CHANNEL_DAT;

  assign err_event[ES_RSP_GRANT] = rsp_grant_err;
  assign err_event_kind[ES_RSP_GRANT] = PERR_GRANT;
  assign err_event_info[ES_RSP_GRANT] = xbar_cp_rsp.txn;
  assign err_event_opcode[ES_RSP_GRANT] = 4'(xbar_cp_rsp.kind);
  assign err_event_channel[ES_RSP_GRANT] = CHANNEL_RSP;

  assign err_event[ES_DAT_GRANT] = dat_grant_err;
  assign err_event_kind[ES_DAT_GRANT] = PERR_GRANT;
  assign err_event_info[ES_DAT_GRANT] = xbar_cp_dat.txn;
  assign err_event_opcode[ES_DAT_GRANT] = '0;
  assign err_event_channel[ES_DAT_GRANT] = CHANNEL_DAT;

  ihn_rr_arb #(
      .N(NUM_ERR_SOURCES)
  ) u_err_arb (
      .clk        (clk),
      .rst_n      (rst_n),
      .req        (err_pend_q),
      .advance    (1'b1),
      .grant      (err_pick),
      .grant_idx  (err_idx),
      .grant_valid(err_found)
  );

  assign err_load    = err_event & (~err_pend_q | err_pick);
  assign err_pend_d  = (err_pend_q & ~err_pick) | err_event;
  assign err_pend_en = err_pick | err_event;

  for (genvar source = 0; source < NUM_ERR_SOURCES; source++) begin : g_err
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        err_pend_q[source] <= 1'b0;
      end else if (err_pend_en[source]) begin
        err_pend_q[source] <= err_pend_d[source];
      end
    end

    always_ff @(posedge clk) begin
      if (err_load[source]) begin
        err_kind_q[source] <= err_event_kind[source];
        err_info_q[source] <= err_event_info[source];
        err_opcode_q[source] <= err_event_opcode[source];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      err_out_q      <= 1'b0;
      err_out_kind_q <= PERR_NONE;
      err_out_info_q <= '0;
      err_out_opcode_q <= '0;
      err_out_channel_q <= CHANNEL_REQ;
    end else begin
      err_out_q <= err_found;
      if (err_found) begin
        err_out_kind_q <= err_kind_q[err_idx];
        err_out_info_q <= err_info_q[err_idx];
        err_out_opcode_q <= err_opcode_q[err_idx];
        err_out_channel_q <= err_event_channel[err_idx];
      end
    end
  end

  assign cp_regs_err      = err_out_q;
  assign cp_regs_err_kind = err_out_kind_q;
  assign cp_regs_err_info = err_out_info_q;
  assign cp_regs_err_opcode = err_out_opcode_q;
  assign cp_regs_err_channel = err_out_channel_q;

endmodule
