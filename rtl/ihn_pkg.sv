// Shared widths, encodings and message formats of the home node.
package ihn_pkg;

  // BUILD CONSTANTS
  localparam int unsigned NUM_CPORTS = ihn_cfg_pkg::NUM_CPORTS;
  localparam int unsigned NUM_IOPORTS = ihn_cfg_pkg::NUM_IOPORTS;
  localparam int unsigned NUM_SLICES = ihn_cfg_pkg::NUM_SLICES;
  localparam int unsigned NUM_SETS = ihn_cfg_pkg::NUM_SETS;
  localparam int unsigned NUM_TRK = ihn_cfg_pkg::NUM_TRK;
  localparam logic [NUM_CPORTS-1:0] CPORT_IS_MEI = ihn_cfg_pkg::CPORT_IS_MEI;
  localparam logic [NUM_CPORTS-1:0] CPORT_READ_NONALLOC = ihn_cfg_pkg::CPORT_READ_NONALLOC;

  // ADDRESSES AND DATA
  localparam int unsigned ADDR_W = 40;
  localparam int unsigned LINE_OFFSET_W = 6;
  localparam int unsigned LINE_ADDR_W = ADDR_W - LINE_OFFSET_W;
  localparam int unsigned DATA_W = 256;
  localparam int unsigned BYTE_EN_W = DATA_W / 8;
  localparam int unsigned BEATS = 2;

  typedef logic [ADDR_W-1:0] addr_t;
  typedef logic [LINE_ADDR_W-1:0] line_addr_t;
  typedef logic [DATA_W-1:0] data_t;
  typedef logic [BYTE_EN_W-1:0] byte_en_t;

  // PORTS, SLICES AND TRACKERS
  localparam int unsigned NUM_PORTS = NUM_CPORTS + NUM_IOPORTS;
  localparam int unsigned PORT_IDX_W = 3;
  localparam int unsigned SLICE_IDX_W = 2;
  localparam int unsigned TRK_IDX_W = 6;
  localparam int unsigned SLICE_W = (NUM_SLICES > 1) ? $clog2(NUM_SLICES) : 1;
  localparam int unsigned SET_W = $clog2(NUM_SETS);
  localparam int unsigned TAG_W = LINE_ADDR_W - SLICE_W - SET_W;
  localparam int unsigned TRK_W = $clog2(NUM_TRK);
  localparam int unsigned NUM_WAYS = 16;
  localparam int unsigned WAY_W = 4;
  localparam int unsigned PLRU_W = NUM_WAYS - 1;
  localparam int unsigned TXN_W = 8;
  localparam int unsigned NUM_QOS = 4;
  localparam int unsigned QOS_W = 2;
  localparam int unsigned INIT_CYCLES = NUM_SETS;

  typedef logic [PORT_IDX_W-1:0] port_idx_t;
  typedef logic [SLICE_IDX_W-1:0] slice_idx_t;
  typedef logic [TRK_IDX_W-1:0] trk_idx_t;
  typedef logic [SET_W-1:0] set_t;
  typedef logic [TAG_W-1:0] tag_t;
  typedef logic [WAY_W-1:0] way_t;
  typedef logic [NUM_WAYS-1:0] way_vec_t;
  typedef logic [NUM_CPORTS-1:0] cport_vec_t;
  typedef logic [NUM_PORTS-1:0] port_vec_t;
  typedef logic [NUM_TRK-1:0] trk_vec_t;
  typedef logic [TRK_W-1:0] trk_slot_t;  // tracker index sized to the build
  typedef logic [TXN_W-1:0] txn_t;
  typedef logic [QOS_W-1:0] qos_t;

  // Home tag carried by every response and data message to the home
  typedef struct packed {
    slice_idx_t slice;
    trk_idx_t   trk;
  } htag_t;

  localparam int unsigned HTAG_W = $bits(htag_t);

  // CANONICAL STATES, REQUESTS AND SNOOPS
  typedef enum logic [1:0] {
    ST_I  = 2'd0,
    ST_S  = 2'd1,
    ST_UC = 2'd2,
    ST_UD = 2'd3
  } state_e;

  typedef enum logic [3:0] {
    OP_READ_SHARED   = 4'd0,
    OP_READ_UNIQUE   = 4'd1,
    OP_READ_ONCE     = 4'd2,
    OP_CLEAN_UNIQUE  = 4'd3,
    OP_WRITE_BACK    = 4'd4,
    OP_EVICT         = 4'd5,
    OP_WRITE_FULL    = 4'd6,
    OP_WRITE_PARTIAL = 4'd7,
    OP_ATOMIC        = 4'd8,
    OP_CLEAN_SHARED  = 4'd9,
    OP_CLEAN_INVALID = 4'd10,
    OP_MAKE_INVALID  = 4'd11
  } op_e;

  typedef enum logic [1:0] {
    SNP_SHARED  = 2'd0,
    SNP_CLEAN   = 2'd1,
    SNP_UNIQUE  = 2'd2,
    SNP_INVALID = 2'd3
  } snp_e;

  // RISC-V A extension operations of the far-atomic ALU
  typedef enum logic [3:0] {
    AMO_SWAP = 4'd0,
    AMO_ADD  = 4'd1,
    AMO_AND  = 4'd2,
    AMO_OR   = 4'd3,
    AMO_XOR  = 4'd4,
    AMO_MIN  = 4'd5,
    AMO_MAX  = 4'd6,
    AMO_MINU = 4'd7,
    AMO_MAXU = 4'd8
  } amo_e;

  // NATIVE MESSAGES AT THE CACHING PORTS
  localparam int unsigned NATIVE_OP_W = 4;
  localparam int unsigned NUM_NATIVE_OPS = 16;
  localparam int unsigned NATIVE_STATE_W = 2;
  localparam int unsigned NATIVE_SNP_W = 2;

  typedef logic [NATIVE_OP_W-1:0] native_op_t;
  typedef logic [NATIVE_STATE_W-1:0] native_state_t;
  typedef logic [NATIVE_SNP_W-1:0] native_snp_t;

  typedef struct packed {
    native_op_t opcode;
    addr_t      addr;
    txn_t       txn;
    qos_t       qos;
    logic       granted;   // re-send on a credit grant
    logic [2:0] size;      // log2 of the operand bytes
    amo_e       amo;
  } native_req_t;

  typedef enum logic [1:0] {
    RSPI_SNP_RESP = 2'd0,
    RSPI_COMP_ACK = 2'd1
  } rsp_in_e;

  typedef struct packed {
    rsp_in_e kind;
    htag_t   htag;
    logic    had_line;  // held the line when the snoop arrived
    logic    data;      // two data beats follow on DAT
    logic    dirty;     // those beats are dirty
    logic    keep;      // still holds the line after the snoop
  } rsp_in_t;

  typedef enum logic {
    DATI_SNOOP = 1'b0,
    DATI_WRITE = 1'b1
  } dat_in_e;

  typedef struct packed {
    dat_in_e  kind;
    htag_t    htag;
    logic     beat;
    logic     dirty;
    logic     cancel;  // write-back overtaken by a snoop
    byte_en_t byte_en;
    data_t    data;
  } dat_in_t;

  typedef struct packed {
    native_snp_t opcode;
    addr_t       addr;
    htag_t       htag;
  } native_snp_msg_t;

  // Inbound data beat with the port it came from, crossbar to slice
  typedef struct packed {
    port_idx_t src;
    dat_in_t   msg;
  } slc_dat_t;

  typedef enum logic [2:0] {
    RSPO_GRANT  = 3'd0,
    RSPO_GO     = 3'd1,
    RSPO_COMP   = 3'd2,
    RSPO_RETRY  = 3'd3,
    RSPO_CREDIT = 3'd4,
    RSPO_ERR    = 3'd5
  } rsp_out_e;

  typedef struct packed {
    rsp_out_e      kind;
    txn_t          txn;
    native_state_t state;
    htag_t         htag;
    slice_idx_t    slice;  // credit type of RETRY and CREDIT
    qos_t          qos;
  } native_rsp_msg_t;

  typedef struct packed {
    txn_t          txn;
    htag_t         htag;
    logic          beat;
    native_state_t state;
    logic          err;
    data_t         data;
  } native_dat_msg_t;

  // CANONICAL MESSAGES INSIDE THE BLOCK
  typedef struct packed {
    op_e        op;
    addr_t      addr;
    port_idx_t  src;
    txn_t       txn;
    qos_t       qos;
    logic       granted;
    logic       give_back;  // granted re-send answered in the adapter
    logic [2:0] size;
    amo_e       amo;
  } creq_t;

  typedef struct packed {
    snp_e  op;
    addr_t addr;
    htag_t htag;
  } csnp_t;

  typedef struct packed {
    rsp_out_e   kind;
    txn_t       txn;
    state_e     state;
    htag_t      htag;
    slice_idx_t slice;
    qos_t       qos;
  } crsp_t;

  typedef struct packed {
    txn_t   txn;
    htag_t  htag;
    logic   beat;
    state_e state;
    logic   err;
    data_t  data;
  } cdat_t;

  // TRANSLATION TABLE
  typedef struct packed {
    logic can_hold_s;
    logic read_nonalloc;  // shared read served without allocation
    logic silent_evict;
    logic unshared_uc;
  } policy_t;

  typedef struct packed {
    logic valid;
    op_e  op;
  } reqmap_entry_t;

  typedef struct packed {
    logic          holdable;
    native_state_t state;
  } grantmap_entry_t;

  typedef struct packed {
    reqmap_entry_t [NUM_NATIVE_OPS-1:0] reqmap;
    grantmap_entry_t [3:0]              grantmap;
    native_snp_t [3:0]                  snpmap;
    policy_t                            policy;
  } table_t;

  // SNOOP FILTER ENTRY AND SET STATE
  localparam int unsigned ENTRY_DATA_W = 32;
  localparam int unsigned ENTRY_CODE_W = 39;
  localparam int unsigned ENTRY_PAD_W = ENTRY_DATA_W - TAG_W - 2 - NUM_CPORTS;
  localparam int unsigned SETSTATE_DATA_W = 16;
  localparam int unsigned SETSTATE_CODE_W = 22;

  typedef struct packed {
    tag_t       tag;
    state_e     state;
    cport_vec_t presence;
  } sf_entry_t;

  typedef struct packed {
    logic                lost;
    logic [PLRU_W-1:0]   plru;
  } set_state_t;

  // AXI RESPONSE CODES
  typedef enum logic [1:0] {
    AXI_OKAY   = 2'b00,
    AXI_EXOKAY = 2'b01,
    AXI_SLVERR = 2'b10,
    AXI_DECERR = 2'b11
  } axi_resp_e;

  // SLICE PIPELINE
  typedef enum logic [2:0] {
    PK_NEW        = 3'd0,  // port request, first lookup
    PK_RERUN      = 3'd1,  // woken or replayed request that owns its line
    PK_DEBUG      = 3'd2,
    PK_CLEAR_LOST = 3'd3,
    PK_SWEEP      = 3'd4
  } pipe_kind_e;

  typedef struct packed {
    logic       valid;
    pipe_kind_e kind;
    trk_idx_t   trk;
    creq_t      req;
    set_t       set;
    tag_t       tag;
    way_t       way;  // debug read and sweep only
  } pipe_op_t;

  // Lookup result leaving s2
  typedef struct packed {
    logic      hit;
    way_t      way;
    sf_entry_t entry;
    logic      lost;          // set flag, including an error found by this lookup
    logic      victim_ok;     // some way is unlocked
    way_t      victim_way;
    sf_entry_t victim_entry;  // state I when the way is free
  } sf_lookup_t;

  // The single filter write of s4
  typedef struct packed {
    logic      valid;
    way_t      way;
    sf_entry_t entry;
    logic      touch;  // move pseudo-LRU away from this way
  } sf_write_t;

  // SLICE UNIT INTERFACES
  typedef struct packed {
    trk_idx_t   trk;
    snp_e       op;
    cport_vec_t targets;
    line_addr_t line;
  } snp_req_t;

  typedef struct packed {
    cport_vec_t had_line;  // ports that held the line
    cport_vec_t kept;      // ports still holding it
    logic       data;
    logic       dirty;
  } snp_summary_t;

  typedef struct packed {
    trk_idx_t   trk;
    line_addr_t line;
  } mem_req_t;

  typedef struct packed {
    trk_idx_t trk;
    logic     err;
  } mem_done_t;

  typedef struct packed {
    trk_idx_t  trk;
    logic      from_lbuf;  // line buffer, else read buffer
    port_idx_t port;
    txn_t      txn;
    state_e    state;
    logic      err;
  } dp_send_t;

  typedef struct packed {
    trk_idx_t trk;
    dat_in_e  kind;
    logic     beat;
    logic     dirty;
    logic     cancel;
  } dp_dat_event_t;

  // Inbound beat offered to the trackers in the cycle before it is written
  typedef struct packed {
    trk_idx_t  trk;
    dat_in_e   kind;
    logic      beat;
    port_idx_t src;
  } dp_dat_check_t;

  // How the data path writes the write data of one tracker
  typedef enum logic [1:0] {
    DPW_PLAIN  = 2'd0,  // written as it comes, byte enables kept as strobes
    DPW_MERGE  = 2'd1,  // merged over the dirty line in the line buffer, full-line strobes
    DPW_ATOMIC = 2'd2   // operand applied to the old line by the atomic ALU
  } dp_wr_mode_e;

  typedef struct packed {
    trk_idx_t    trk;
    dp_wr_mode_e mode;
    logic        old_rbuf;   // atomic: the old line is in the read buffer, else the line buffer
    logic        full_line;  // atomic: write the whole line, else the operand bytes only
    amo_e        amo;
    logic [2:0]  size;
    logic [LINE_OFFSET_W-1:0] offset;  // atomic: operand byte in the line
  } dp_wr_cfg_t;

  // PROTOCOL ERRORS AT THE PORTS
  typedef enum logic [2:0] {
    PERR_NONE   = 3'd0,
    PERR_OPCODE = 3'd1,  // unknown or unmapped opcode
    PERR_DOMAIN = 3'd2,  // caching request from outside the domain
    PERR_TAG    = 3'd3,  // response or data with a tag no tracker expects
    PERR_CREDIT = 3'd4,  // message sent without a credit
    PERR_GRANT  = 3'd5   // grant state the port cannot hold
  } prot_err_e;

  // One protocol error as the register block records it
  typedef struct packed {
    logic       valid;
    logic [3:0] kind;     // register-map kind
    logic [2:0] channel;  // register-map channel
    logic [3:0] opcode;
    logic [7:0] tag;
  } perr_event_t;

  // REGISTER BLOCK TO SLICES AND BACK
  typedef logic [TRK_IDX_W:0] trk_count_t;

  typedef struct packed {
    policy_t [NUM_CPORTS-1:0]  policy;
    cport_vec_t                domain;
    trk_count_t [NUM_QOS-1:0]  reserve;    // trackers held back for each class
    logic [7:0]                age_limit;  // cycles before a waiting class is promoted
    cport_vec_t                link_up;    // a port whose link is down answers nothing
    cport_vec_t                sweep;      // ports whose presence bits are being swept
  } slc_cfg_t;

  typedef struct packed {
    logic lookup;
    logic hit;
    logic snoop;
    logic retry;
    logic mem_read;
    logic mem_write;
  } slc_events_t;

  typedef struct packed {
    logic                      init_done;
    cport_vec_t                busy;  // some tracker expects a response from the port
    slc_events_t               events;
    logic                      ce;    // corrected filter error
    logic                      ue;    // uncorrectable filter error
    set_t                      ue_set;
    way_t                      ue_way;
    logic                      ue_set_state;
    logic                      mem_err;        // an error on R or B, the read given first
    axi_resp_e                 mem_err_resp;
    addr_t                     mem_err_addr;
    logic                      mem_err_write;  // the error given was on B
    logic                      mem_err_both;   // errors on R and B in this cycle
    cport_vec_t                ack_err_ports;  // COMP_ACK that no tracker expects
    htag_t [NUM_CPORTS-1:0]    ack_err_htag;
    cport_vec_t                snp_err_ports;  // snoop answers with a tag error or out of rule
    cport_vec_t                snp_err_rule;   // those that were out of rule
    htag_t [NUM_CPORTS-1:0]    snp_err_htag;
    logic                      dat_err;        // data beat that no tracker expects
    port_idx_t                 dat_err_port;
    htag_t                     dat_err_htag;
    logic [3:0]                dat_err_kind;
    logic                      held_err;       // non-caching request from a holder of its line
    port_idx_t                 held_err_port;
    txn_t                      held_err_txn;
    op_e                       held_err_op;
    logic                      resend_err;     // granted re-send with no credit grant held
    port_idx_t                 resend_err_port;
    txn_t                      resend_err_txn;
    op_e                       resend_err_op;
    port_vec_t                 retry_port;   // ports sent a RETRY in this cycle
    logic [WAY_W:0]            ce_ways;      // corrected ways in this lookup
    logic                      ue_more;      // more than one uncorrectable error in this lookup
    cport_vec_t                sweep_done;   // the sweep of these ports has passed every set
    logic                      exerr;        // entries still naming an exited port
    logic [NUM_CPORTS-1:0][WAY_W:0] exerr_count;  // such entries per port in this cycle
    line_addr_t                exerr_line;   // line of the first of them
  } slc_status_t;

  typedef struct packed {
    logic valid;
    set_t set;
    way_t way;
  } slc_dbg_req_t;

  typedef struct packed {
    logic                        valid;
    logic [ENTRY_CODE_W-1:0]     entry_code;
    logic [SETSTATE_CODE_W-1:0]  state_code;
  } slc_dbg_rsp_t;

  // AXI4
  localparam int unsigned MEM_ID_W = TRK_IDX_W;
  localparam int unsigned IO_ID_W = 8;

  typedef struct packed {
    logic [MEM_ID_W-1:0] id;
    addr_t               addr;
    logic [7:0]          len;
    logic [2:0]          size;
    logic [1:0]          burst;
  } mem_ax_t;

  typedef struct packed {
    data_t    data;
    byte_en_t strb;
    logic     last;
  } mem_w_t;

  typedef struct packed {
    logic [MEM_ID_W-1:0] id;
    axi_resp_e           resp;
  } mem_b_t;

  typedef struct packed {
    logic [MEM_ID_W-1:0] id;
    data_t               data;
    axi_resp_e           resp;
    logic                last;
  } mem_r_t;

  typedef struct packed {
    logic [IO_ID_W-1:0] id;
    addr_t              addr;
    logic [7:0]         len;
    logic [2:0]         size;
    logic [1:0]         burst;
    logic               lock;
    logic [3:0]         cache;
    logic [2:0]         prot;
    logic [3:0]         qos;
  } io_ax_t;

  typedef struct packed {
    data_t    data;
    byte_en_t strb;
    logic     last;
  } io_w_t;

  typedef struct packed {
    logic [IO_ID_W-1:0] id;
    axi_resp_e          resp;
  } io_b_t;

  typedef struct packed {
    logic [IO_ID_W-1:0] id;
    data_t              data;
    axi_resp_e          resp;
    logic               last;
  } io_r_t;

  // I/O bridge events for the register block
  typedef struct packed {
    logic               ar_taken;
    logic               aw_taken;
    logic               rd_axi_err;     // an AR handshake of a burst that breaks the AXI rules
    logic [IO_ID_W-1:0] rd_axi_err_id;
    logic               wr_axi_err;     // an AW handshake of such a burst
    logic [IO_ID_W-1:0] wr_axi_err_id;
  } io_status_t;

  localparam logic [1:0] AXI_BURST_INCR = 2'b01;
  localparam logic [2:0] AXI_SIZE_32B = 3'd5;

  // TRACKER INDEX
  function automatic trk_slot_t trk_slot(trk_idx_t trk);
    return trk[TRK_W-1:0];
  endfunction

  // ADDRESS HASH
  function automatic line_addr_t line_of(addr_t addr);
    return addr[ADDR_W-1:LINE_OFFSET_W];
  endfunction

  function automatic tag_t tag_of(line_addr_t line);
    return line[LINE_ADDR_W-1:SLICE_W+SET_W];
  endfunction

  function automatic set_t set_of(line_addr_t line);
    return line[SLICE_W+:SET_W];
  endfunction

  function automatic slice_idx_t slice_of(line_addr_t line);
    logic [SLICE_W-1:0] hash;
    hash = line[SLICE_W-1:0] ^ line[SLICE_W+SET_W+:SLICE_W];
    return slice_idx_t'(hash);
  endfunction

  function automatic line_addr_t line_from(slice_idx_t slice, set_t set, tag_t tag);
    logic [SLICE_W-1:0] low;
    low = slice[SLICE_W-1:0] ^ tag[SLICE_W-1:0];
    return {tag, set, low};
  endfunction

  // RESET TABLES
  localparam int unsigned MESI_I = 0;
  localparam int unsigned MESI_S = 1;
  localparam int unsigned MESI_E = 2;
  localparam int unsigned MESI_M = 3;
  localparam int unsigned MEI_I = 0;
  localparam int unsigned MEI_E = 1;
  localparam int unsigned MEI_M = 2;

  function automatic table_t reset_table(logic is_mei, logic read_nonalloc);
    table_t t;
    t = '0;
    if (!is_mei) begin
      t.reqmap[0] = '{valid: 1'b1, op: OP_READ_SHARED};
      t.reqmap[1] = '{valid: 1'b1, op: OP_READ_UNIQUE};
      t.reqmap[2] = '{valid: 1'b1, op: OP_READ_ONCE};
      t.reqmap[3] = '{valid: 1'b1, op: OP_CLEAN_UNIQUE};
      t.reqmap[4] = '{valid: 1'b1, op: OP_WRITE_BACK};
      t.reqmap[5] = '{valid: 1'b1, op: OP_EVICT};
      t.reqmap[6] = '{valid: 1'b1, op: OP_WRITE_FULL};
      t.reqmap[7] = '{valid: 1'b1, op: OP_WRITE_PARTIAL};
      t.reqmap[8] = '{valid: 1'b1, op: OP_ATOMIC};
      t.reqmap[9] = '{valid: 1'b1, op: OP_CLEAN_SHARED};
      t.reqmap[10] = '{valid: 1'b1, op: OP_CLEAN_INVALID};
      t.reqmap[11] = '{valid: 1'b1, op: OP_MAKE_INVALID};
      t.grantmap[ST_I] = '{holdable: 1'b1, state: native_state_t'(MESI_I)};
      t.grantmap[ST_S] = '{holdable: 1'b1, state: native_state_t'(MESI_S)};
      t.grantmap[ST_UC] = '{holdable: 1'b1, state: native_state_t'(MESI_E)};
      t.grantmap[ST_UD] = '{holdable: 1'b1, state: native_state_t'(MESI_M)};
      t.snpmap[SNP_SHARED] = 2'd0;
      t.snpmap[SNP_CLEAN] = 2'd1;
      t.snpmap[SNP_UNIQUE] = 2'd2;
      t.snpmap[SNP_INVALID] = 2'd3;
      t.policy = '{can_hold_s: 1'b1, read_nonalloc: 1'b0, silent_evict: 1'b0, unshared_uc: 1'b1};
    end else begin
      t.reqmap[0] = '{valid: 1'b1, op: OP_READ_SHARED};
      t.reqmap[1] = '{valid: 1'b1, op: OP_READ_UNIQUE};
      t.reqmap[2] = '{valid: 1'b1, op: OP_READ_ONCE};
      t.reqmap[3] = '{valid: 1'b1, op: OP_WRITE_BACK};
      t.reqmap[4] = '{valid: 1'b1, op: OP_EVICT};
      t.reqmap[5] = '{valid: 1'b1, op: OP_WRITE_FULL};
      t.reqmap[6] = '{valid: 1'b1, op: OP_WRITE_PARTIAL};
      t.reqmap[7] = '{valid: 1'b1, op: OP_ATOMIC};
      t.reqmap[8] = '{valid: 1'b1, op: OP_CLEAN_SHARED};
      t.reqmap[9] = '{valid: 1'b1, op: OP_CLEAN_INVALID};
      t.reqmap[10] = '{valid: 1'b1, op: OP_MAKE_INVALID};
      t.grantmap[ST_I] = '{holdable: 1'b1, state: native_state_t'(MEI_I)};
      t.grantmap[ST_S] = '{holdable: 1'b0, state: native_state_t'(MEI_I)};
      t.grantmap[ST_UC] = '{holdable: 1'b1, state: native_state_t'(MEI_E)};
      t.grantmap[ST_UD] = '{holdable: 1'b1, state: native_state_t'(MEI_M)};
      t.snpmap[SNP_SHARED] = 2'd0;
      t.snpmap[SNP_CLEAN] = 2'd1;
      t.snpmap[SNP_UNIQUE] = 2'd0;
      t.snpmap[SNP_INVALID] = 2'd2;
      t.policy = '{
          can_hold_s: 1'b0,
          read_nonalloc: read_nonalloc,
          silent_evict: 1'b0,
          unshared_uc: 1'b1
      };
    end
    return t;
  endfunction

endpackage
