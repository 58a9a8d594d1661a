// Decision record handed from the decide stage to the tracker, and the comp-ack table size.
package ihn_trk_pkg;

  import ihn_pkg::*;

  // FLOWS
  typedef enum logic [3:0] {
    FLOW_READ       = 4'd0,  // data grant, or data only when the grant is I
    FLOW_UPGRADE    = 4'd1,  // dataless unique grant after the invalidations
    FLOW_WRITE_BACK = 4'd2,
    FLOW_EVICT      = 4'd3,
    FLOW_REFUSE     = 4'd4,  // error response, nothing else
    FLOW_REPLAY     = 4'd5,  // every way locked, rerun after a release in the set
    FLOW_WRITE      = 4'd6,  // write unique: GO after the snoops, COMP after B
    FLOW_ATOMIC     = 4'd7,  // old line to the requester, then GO, operand and write
    FLOW_MAINT      = 4'd8   // clean or invalidate: snoops, dirty data written, COMP
  } flow_e;

  // COMP-ACK TABLE
  localparam int unsigned NUM_ACK = NUM_TRK / 4;  // lines that wait only for their COMP_ACK
  localparam int unsigned ACK_W = (NUM_ACK > 1) ? $clog2(NUM_ACK) : 1;

  typedef logic [NUM_ACK-1:0] ack_vec_t;
  typedef logic [ACK_W-1:0] ack_slot_t;

  // START RECORD
  typedef struct packed {
    logic        valid;
    trk_idx_t    trk;
    flow_e flow;
    state_e      grant;
    logic        holds_way;     // the way is locked until release
    way_t        way;
    logic        mem_rd_sent;   // memory read launched from s3
    logic        snp_sent;      // own snoop launched from s3
    logic        snp_data;      // that snoop may return data, so the memory read waits for it
    cport_vec_t  snp_targets;
    logic        vic_valid;     // live victim with holders in the domain
    logic        vic_snp_sent;  // victim snoop launched from s3, else issued after the own data
    snp_e        vic_snp_op;
    cport_vec_t  vic_targets;
    tag_t        vic_tag;
  } trk_start_t;

  // REQUEST WORD
  // The request less its line, which the pending-line CAM holds
  typedef struct packed {
    op_e                      op;
    logic [LINE_OFFSET_W-1:0] offset;
    port_idx_t                src;
    txn_t                     txn;
    qos_t                     qos;
    logic                     granted;
    logic [2:0]               size;
    amo_e                     amo;
  } trk_req_t;

  function automatic trk_req_t trk_req_of(creq_t req);
    return '{
        op: req.op,
        offset: req.addr[LINE_OFFSET_W-1:0],
        src: req.src,
        txn: req.txn,
        qos: req.qos,
        granted: req.granted,
        size: req.size,
        amo: req.amo
    };
  endfunction

  function automatic creq_t creq_of(trk_req_t word, line_addr_t line);
    return '{
        op: word.op,
        addr: {line, word.offset},
        src: word.src,
        txn: word.txn,
        qos: word.qos,
        granted: word.granted,
        give_back: 1'b0,
        size: word.size,
        amo: word.amo
    };
  endfunction

  // Snoops that can bring a line of data back
  function automatic logic snoop_returns_data(snp_e op);
    return op != SNP_INVALID;
  endfunction

endpackage
