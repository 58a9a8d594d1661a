// One tracker: the request, its flow and every event it still waits for.
module ihn_tracker_entry
  import ihn_pkg::*;
  import ihn_trk_pkg::*;
#(
    parameter int unsigned SLICE_ID = 0,
    parameter int unsigned INDEX = 0
) (
    input logic clk,
    input logic rst_n,

    // Allocation, start and reruns
    input  logic       alloc_valid,
    input  creq_t      alloc_req,
    input  logic       start_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  trk_start_t start,           // decoded into start_valid outside
    // verilator lint_on UNUSEDSIGNAL
    input  logic       replay_recheck,  // a release in the set between the lookup and the start
    input  logic       release_set_hit, // the release is in this tracker's set
    input  logic       ack_rel_set_hit, // the table release is in this tracker's set
    input  logic       wake,
    input  logic       inherit_valid,   // woken behind a release that locked this line's way
    input  way_t       inherit_way,
    input  logic       release_valid,
    input  logic       ack_rel_valid,   // a comp-ack table line left a cycle ago
    input  logic       rerun_taken,
    input  cport_vec_t link_up,         // a port whose link is down is answered for
    output logic       valid,
    output trk_req_t   req,
    output logic       rerun_req,

    // Locked way for the set in s1
    input  logic     s1_set_hit,  // the CAM's set of this tracker is the masked set
    output way_vec_t locked_ways,
    output logic     lock,
    output way_t     lock_way,

    // Snoops
    input  logic         snp_done_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  snp_summary_t snp_done,        // the flows need only the data flag
    // verilator lint_on UNUSEDSIGNAL
    input  cport_vec_t   snp_done_ports,
    input  cport_vec_t   snp_answer_data, // ports answering the snoop with data now
    input  cport_vec_t   snp_no_data, // ports that answered it without data a cycle ago
    output logic         snp_req_valid,
    output snp_req_t     snp_req,
    input  logic         snp_req_taken,

    // Memory
    output logic       rd_req_valid,
    input  logic       rd_taken,
    input  logic       rd_done_valid,
    input  logic       rd_done_err,
    output logic       wr_req_valid,
    output logic       wr_victim,       // the write is the victim's line
    input  logic       wr_taken,
    input  logic       wr_done_valid,

    // Line buffer data and sends
    input  logic                dat_valid,
    // verilator lint_off UNUSEDSIGNAL
    input  dp_dat_event_t       dat,             // tracker and kind are checked outside
    // verilator lint_on UNUSEDSIGNAL
    input  logic                dat_spare,       // the beat was written to the spare line
    output logic                lb_open_snoop,
    output logic                lb_open_write,
    output cport_vec_t          snoop_due,       // ports whose snoop data may still come
    output logic                write_due,       // write data of the requester after GO
    output logic          [1:0] lb_closed,       // beat indexes that take no more data
    input  logic                dat_claim,       // a beat passed the check in this cycle
    // verilator lint_off UNUSEDSIGNAL
    input  dp_dat_check_t       dat_check,       // tracker and kind are checked outside
    // verilator lint_on UNUSEDSIGNAL
    output logic                check_spare,     // place of a beat that the check takes
    output logic          [1:0] lb_spare,        // kept beats that sit in the spare line
    output dp_wr_cfg_t          wr_cfg,
    output logic                send_req_valid,
    output dp_send_t            send_req,
    input  logic                send_taken,
    input  logic                send_done_valid,
    output logic                fwd_ok,          // memory data may go straight out
    input  logic                send_fwd_valid,  // forwarded, with the read done
    input  logic                io_sent_valid,   // own line taken from an I/O port's queue

    // Responses and completion acknowledge
    output logic  rsp_req_valid,
    output crsp_t rsp_req,
    input  logic  rsp_taken,
    output logic  ack_wait,
    output logic  ack_only,  // frees on the ack with no other work
    input  logic  ack_valid,

    // Release and victim hand-back
    output logic release_req,
    input  logic release_taken,
    output logic vic_done_req,
    input  logic vic_done_taken,

    // Status
    output cport_vec_t busy,
    output logic       flow_active,
    output logic       own_snp_wait,
    output logic       go_wait,
    output logic       write_open,
    output logic       send_open,
    output logic       wr_open,
    output flow_e      flow,
    output logic       own_xfer_open,
    output logic       vic_xfer_open,
    output logic       event_pending,
    output state_e     grant
);

  typedef struct packed {
    logic        valid;
    logic        active;        // flow started and not yet released
    flow_e flow;
    state_e      grant;
    logic        lock;
    way_t        way;
    logic        rerun;         // offered to the arbiter
    logic        replay;        // waits for a release in its set
    logic        snp_pend;      // own snoop outstanding
    logic        snp_data;      // own snoop may return data
    cport_vec_t  snp_targets;
    logic        own_data;      // own snoop returned data into the line buffer
    logic        rd_need;
    logic        rd_pend;
    logic        rd_full;       // read buffer holds the line
    logic        rd_err;
    logic        send_need;
    logic        send_pend;
    logic        ack_pend;
    logic        old_out;       // atomic old line not yet out to a requester without COMP_ACK
    logic        rsp_need;
    rsp_out_e    rsp_kind;
    logic        wb_wait;       // go-ahead sent, write data expected
    logic        go_need;       // write or atomic GO still to send
    logic        comp_need;     // COMP sent when every event is done
    logic        old_dirty;     // dirty snoop data under the write data
    cport_vec_t  data_ports;    // ports that answered the current snoop with data
    logic        wr_need;
    logic        wr_pend;
    logic        wr_vic;        // the memory write is the victim's line
    logic        lb_vic;        // line buffer belongs to the victim transfer
    logic [1:0]  lb_beats;
    logic [1:0]  lb_dirty;
    logic        lb_cancel;
    logic        vic;           // live victim to back-invalidate
    logic        vic_snp_need;
    logic        vic_snp_pend;
    logic        vic_data;
    logic        vic_done;      // victim handed back to the hazard unit
    snp_e        vic_op;
    cport_vec_t  vic_targets;
  } ctl_t;

  // Claims stand apart, so that only they take the check's timing
  typedef struct packed {
    logic [1:0]      lb_claim;  // beat indexes passed by the check
    port_idx_t [1:0] lb_src;    // source port of each claimed snoop beat
  } claim_t;

  // Second beats and places have their own enable, which leaves out the
  // release and the responses, so that they add no load to those late nets.
  // They are cleared when a flow starts.
  typedef struct packed {
    logic [1:0]      spare;  // the kept beat sits in the spare line
    logic [1:0]      claim;  // a beat of another port in the other place
    port_idx_t [1:0] src;
    logic [1:0]      beats;  // landed
    logic [1:0]      dirty;
  } second_t;

  ctl_t       ctl_q;
  ctl_t       ctl_d;
  logic       ctl_en;
  claim_t     claim_q;
  claim_t     claim_d;
  logic       claim_en;
  second_t    second_q;
  second_t    second_d;
  logic       second_en;
  trk_req_t   req_q;
  cport_vec_t src_vec;
  logic       beats_done;

  assign src_vec = (req_q.src < port_idx_t'(NUM_CPORTS)) ? (cport_vec_t'(1) << req_q.src) : '0;
  assign beats_done = (ctl_q.lb_beats == 2'b11);

  // BEAT CLAIMS
  // A snoop beat is final once its port has answered with data. Until then a
  // beat of the same index from another target goes to the other place, because
  // either may turn out to be the owner's. A write beat is final when it is
  // claimed.
  logic [1:0] beat_answered;
  logic [1:0] second_answered;

  for (genvar beat = 0; beat < 2; beat++) begin : g_claim
    assign beat_answered[beat] = |(ctl_q.data_ports & (cport_vec_t'(1) << claim_q.lb_src[beat]));
    assign second_answered[beat] = second_q.claim[beat]
        && |(ctl_q.data_ports & (cport_vec_t'(1) << second_q.src[beat]));
    assign lb_closed[beat] = (claim_q.lb_claim[beat] && (ctl_q.wb_wait || beat_answered[beat]))
        || second_answered[beat];
  end

  assign lb_spare = second_q.spare;

  // Place of the beat under check. A third port's beat replaces the second.
  assign check_spare = second_q.spare[dat_check.beat] ^ (claim_q.lb_claim[dat_check.beat]
      && (claim_q.lb_src[dat_check.beat] != dat_check.src));

  // FORCED COMPLETION
  // A port whose link went down answers nothing more. Its acknowledge counts as
  // received, its write data as cancelled, and snoop data it still owed is given up.
  logic src_down;
  logic own_data_lost;
  logic vic_data_lost;
  logic write_flow;

  assign src_down = |(src_vec & ~link_up);
  assign own_data_lost = !ctl_q.lb_vic && ctl_q.own_data && !beats_done
      && ((ctl_q.data_ports & link_up) == '0);
  assign vic_data_lost = ctl_q.lb_vic && ctl_q.vic_data && !beats_done
      && ((ctl_q.data_ports & link_up) == '0);
  assign write_flow = ctl_q.flow inside {FLOW_WRITE, FLOW_ATOMIC};

  // Flows whose dirty snoop data is written to memory on its own
  logic snoop_flow;
  logic snoop_write_ready;

  assign snoop_flow = !write_flow && (ctl_q.flow != FLOW_WRITE_BACK);
  assign snoop_write_ready = snoop_flow && beats_done && (beat_answered == 2'b11)
      && |ctl_q.lb_dirty;

  // Claims that end in this cycle, so that a beat landing now is refused, and
  // the beats that land or stay. While the snoop is out, the beats of a port
  // that answered without data a cycle ago, or whose link is down, are
  // forgotten unless it has answered with data, so a repeated answer cannot
  // cost the owner's beats. A second beat whose kept beat goes takes its
  // place.
  logic       snoop_out;
  cport_vec_t gone_ports;
  logic [1:0] kept_gone;
  logic [1:0] second_gone;
  logic [1:0] beat_dropped;
  logic [1:0] second_dropped;
  logic [1:0] promote;
  logic [1:0] beat_lands;
  logic [1:0] second_lands;
  logic [1:0] beat_stays;
  logic       snoop_write;

  assign snoop_out  = ctl_q.snp_pend || ctl_q.vic_snp_pend;
  assign gone_ports = (snp_no_data | ~link_up) & ~ctl_q.data_ports;

  for (genvar beat = 0; beat < 2; beat++) begin : g_drop
    assign kept_gone[beat] = snoop_out && claim_q.lb_claim[beat]
        && |(gone_ports & (cport_vec_t'(1) << claim_q.lb_src[beat]));
    assign second_gone[beat] = snoop_out && second_q.claim[beat]
        && |(gone_ports & (cport_vec_t'(1) << second_q.src[beat]));
    assign beat_dropped[beat] = own_data_lost || vic_data_lost || kept_gone[beat]
        || (snp_done_valid && (!snp_done.data || !beat_answered[beat]));
    assign second_dropped[beat] = own_data_lost || vic_data_lost || second_gone[beat]
        || (snp_done_valid && (!snp_done.data || beat_answered[beat] || !second_answered[beat]));
    assign promote[beat] = beat_dropped[beat] && second_q.claim[beat] && !second_dropped[beat];
    assign beat_lands[beat] = dat_valid && (dat.beat == 1'(beat)) && claim_q.lb_claim[beat]
        && ((dat.kind == DATI_WRITE) || (dat_spare == second_q.spare[beat]))
        && !beat_dropped[beat];
    assign second_lands[beat] = dat_valid && (dat.beat == 1'(beat)) && second_q.claim[beat]
        && (dat.kind == DATI_SNOOP) && (dat_spare != second_q.spare[beat])
        && !second_dropped[beat];
    assign beat_stays[beat] = ctl_q.lb_beats[beat] && !beat_dropped[beat];
  end

  // Dirty snoop data goes to memory once the line is whole and both beats come
  // from ports that answered with data, because until then a beat may still be
  // replaced or forgotten
  assign snoop_write = snoop_flow && (beat_answered == 2'b11) && (&(beat_lands | beat_stays))
      && (|(beat_lands & {2{dat.dirty}}) || |(beat_stays & ctl_q.lb_dirty));

  // LAST WRITE BEAT
  // A write beat claimed while the other index is claimed lands in the next
  // cycle as the last of the line. The flag is taken from the claim rather than
  // from the landing, so that a loss in that cycle leaves the landing's late
  // nets alone.
  logic last_write_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_write_q <= 1'b0;
    end else begin
      last_write_q <= dat_claim && (dat_check.kind == DATI_WRITE)
          && claim_q.lb_claim[!dat_check.beat];
    end
  end

  // REQUESTS OUT
  logic drain_done;
  logic vic_xfer_done;
  logic go_ready;
  logic comp_ready;
  logic quiet;  // nothing outstanding but acknowledges and responses

  assign lb_open_snoop = ctl_q.active && (ctl_q.lb_vic ? ((ctl_q.vic_snp_pend && snoop_returns_data(
      ctl_q.vic_op
  )) || (ctl_q.vic_data && !beats_done)) :
      ((ctl_q.snp_pend && ctl_q.snp_data) || (ctl_q.own_data && !beats_done)));
  assign lb_open_write = ctl_q.wb_wait;

  // Beats the check may still pass
  always_comb begin
    snoop_due = '0;
    if (ctl_q.active) begin
      if (ctl_q.lb_vic) begin
        if (ctl_q.vic_snp_pend && snoop_returns_data(ctl_q.vic_op)) begin
          snoop_due = snoop_due | ctl_q.vic_targets;
        end
        if (ctl_q.vic_data && !beats_done) begin
          snoop_due = snoop_due | ctl_q.data_ports;
        end
      end else begin
        if (ctl_q.snp_pend && ctl_q.snp_data) begin
          snoop_due = snoop_due | ctl_q.snp_targets;
        end
        if (ctl_q.own_data && !beats_done) begin
          snoop_due = snoop_due | ctl_q.data_ports;
        end
      end
    end
  end

  assign write_due = ctl_q.wb_wait;

  // Write mode sent with GO
  always_comb begin
    wr_cfg = '0;
    wr_cfg.trk = trk_idx_t'(INDEX);
    wr_cfg.mode = DPW_PLAIN;
    if (ctl_q.flow == FLOW_ATOMIC) begin
      wr_cfg.mode = DPW_ATOMIC;
    end else if ((ctl_q.flow == FLOW_WRITE) && ctl_q.own_data && |ctl_q.lb_dirty) begin
      wr_cfg.mode = DPW_MERGE;
    end
    wr_cfg.old_rbuf = !ctl_q.own_data;
    wr_cfg.full_line = ctl_q.own_data && |ctl_q.lb_dirty;
    wr_cfg.amo = req_q.amo;
    wr_cfg.size = req_q.size;
    wr_cfg.offset = req_q.offset;
  end

  // The victim may use the line buffer only when the own data has left it
  assign drain_done = !ctl_q.snp_pend
      && (!ctl_q.own_data || (beats_done && !ctl_q.send_need && !ctl_q.send_pend))
      && !ctl_q.wr_need && !ctl_q.wr_pend;
  assign vic_xfer_done = ctl_q.lb_vic && !ctl_q.vic_snp_pend && !(ctl_q.vic_data && !beats_done)
      && !ctl_q.wr_need && !ctl_q.wr_pend;

  assign rerun_req = ctl_q.rerun;
  assign rd_req_valid = ctl_q.rd_need;
  assign wr_req_valid = ctl_q.wr_need;
  assign wr_victim = ctl_q.wr_vic;

  assign snp_req_valid = ctl_q.vic_snp_need && drain_done;
  assign snp_req = '{
          trk: trk_idx_t'(INDEX),
          op: ctl_q.vic_op,
          targets: ctl_q.vic_targets,
          line: '0  // the CAM supplies the victim line
      };

  assign send_req_valid = ctl_q.send_need && !ctl_q.snp_pend
      && (ctl_q.own_data ? beats_done : ctl_q.rd_full);
  assign send_req = '{
          trk: trk_idx_t'(INDEX),
          from_lbuf: ctl_q.own_data,
          port: req_q.src,
          txn: req_q.txn,
          state: ctl_q.grant,
          err: !ctl_q.own_data && ctl_q.rd_err
      };

  assign fwd_ok = ctl_q.active && (ctl_q.flow == FLOW_READ) && ctl_q.send_need && ctl_q.rd_pend
      && !ctl_q.snp_pend && !ctl_q.own_data;

  // GO waits for every snoop, for snoop data in the buffer and, for an atomic,
  // for the old line to have been read out of the buffer. The old line may still
  // sit in the outbound queue, so an atomic's COMP also waits for the COMP_ACK
  // that tells the old line has reached the requester.
  assign quiet = !ctl_q.snp_pend && !lb_open_snoop && !ctl_q.send_need && !ctl_q.send_pend
      && !ctl_q.rd_need && !ctl_q.rd_pend;
  assign go_ready = ctl_q.go_need && quiet;
  assign comp_ready = ctl_q.comp_need && !ctl_q.go_need && !ctl_q.wb_wait && quiet
      && !ctl_q.wr_need && !ctl_q.wr_pend && !ctl_q.ack_pend && !ctl_q.old_out;
  assign go_wait = ctl_q.go_need;
  assign write_open = ctl_q.wb_wait;
  assign send_open = ctl_q.send_need || ctl_q.send_pend;
  assign wr_open = ctl_q.wr_need || ctl_q.wr_pend;
  assign flow = ctl_q.flow;

  assign rsp_req_valid = (ctl_q.rsp_need && !((ctl_q.rsp_kind == RSPO_GRANT) && ctl_q.snp_pend))
      || go_ready || comp_ready;
  assign rsp_req = '{
          kind: ctl_q.rsp_need ? ctl_q.rsp_kind : (ctl_q.go_need ? RSPO_GO : RSPO_COMP),
          txn: req_q.txn,
          state: (ctl_q.rsp_kind == RSPO_GRANT) ? ctl_q.grant : ST_I,
          htag: '{slice: slice_idx_t'(SLICE_ID), trk: trk_idx_t'(INDEX)},
          slice: slice_idx_t'(SLICE_ID),
          qos: req_q.qos
      };
  assign ack_wait = ctl_q.ack_pend;

  logic other_pending;

  assign vic_done_req = ctl_q.vic && !ctl_q.vic_done && !ctl_q.vic_snp_need && vic_xfer_done;

  assign other_pending = ctl_q.snp_pend || ctl_q.rd_need || ctl_q.rd_pend || ctl_q.send_need
      || ctl_q.send_pend || ctl_q.rsp_need || ctl_q.wb_wait || ctl_q.wr_need || ctl_q.wr_pend
      || lb_open_snoop || (ctl_q.vic && !ctl_q.vic_done) || ctl_q.go_need || ctl_q.comp_need
      || ctl_q.old_out;
  assign event_pending = other_pending || ctl_q.ack_pend;
  assign ack_only = ctl_q.active && ctl_q.ack_pend && !other_pending && !ctl_q.rerun
      && !ctl_q.replay;

  assign release_req = ctl_q.active && !event_pending && !ctl_q.rerun && !ctl_q.replay;

  // STATUS
  assign valid = ctl_q.valid;
  assign req = req_q;
  assign flow_active = ctl_q.active;
  assign own_snp_wait = ctl_q.snp_pend;
  assign own_xfer_open = ctl_q.active && !ctl_q.lb_vic && lb_open_snoop;
  assign vic_xfer_open = ctl_q.active && ctl_q.lb_vic && lb_open_snoop;
  assign grant = ctl_q.grant;

  // A caching requester stays busy while the tracker still owes it a message or
  // expects one from it. Its link is then held down, so nothing of a lost
  // session can reach the next one, and a loss meanwhile is a LINK error.
  logic owes_src;

  assign owes_src = ctl_q.valid && (!ctl_q.active || ctl_q.rsp_need || ctl_q.go_need
      || ctl_q.comp_need || ctl_q.send_need || ctl_q.send_pend || ctl_q.ack_pend || ctl_q.wb_wait
      || ((ctl_q.flow == FLOW_WRITE_BACK) && (ctl_q.wr_need || ctl_q.wr_pend)));

  always_comb begin
    busy = '0;
    if (owes_src) begin
      busy = busy | src_vec;
    end
    if (!ctl_q.lb_vic && ctl_q.own_data && !beats_done) begin
      busy = busy | ctl_q.data_ports;
    end
    if (ctl_q.lb_vic && ctl_q.vic_data && !beats_done) begin
      busy = busy | ctl_q.data_ports;
    end
  end

  assign lock = ctl_q.lock;
  assign lock_way = ctl_q.way;

  always_comb begin
    locked_ways = '0;
    if (ctl_q.lock && s1_set_hit) begin
      locked_ways[ctl_q.way] = 1'b1;
    end
  end

  // NEXT STATE
  always_comb begin
    ctl_d    = ctl_q;
    claim_d  = claim_q;
    second_d = second_q;

    if (alloc_valid) begin
      ctl_d = '0;
      ctl_d.valid = 1'b1;
      claim_d = '0;
      second_d = '0;
    end

    if (start_valid) begin
      ctl_d.active = (start.flow != FLOW_REPLAY);
      ctl_d.flow = start.flow;
      ctl_d.grant = start.grant;
      ctl_d.lock = start.holds_way;
      ctl_d.way = start.way;
      ctl_d.replay = (start.flow == FLOW_REPLAY);
      ctl_d.snp_pend = start.snp_sent;
      ctl_d.snp_data = start.snp_data;
      ctl_d.snp_targets = start.snp_targets;
      ctl_d.own_data = 1'b0;
      ctl_d.rd_need = 1'b0;
      ctl_d.rd_pend = start.mem_rd_sent;
      ctl_d.rd_full = 1'b0;
      ctl_d.rd_err = 1'b0;
      ctl_d.send_need = (start.flow == FLOW_READ);
      if (start.flow == FLOW_ATOMIC) begin
        ctl_d.send_need = 1'b1;
      end
      ctl_d.send_pend = 1'b0;
      ctl_d.ack_pend  = 1'b0;
      ctl_d.old_out   = 1'b0;
      ctl_d.rsp_need  = start.flow inside {FLOW_UPGRADE, FLOW_WRITE_BACK, FLOW_EVICT, FLOW_REFUSE};
      case (start.flow)
        FLOW_UPGRADE:    ctl_d.rsp_kind = RSPO_GRANT;
        FLOW_WRITE_BACK: ctl_d.rsp_kind = RSPO_GO;
        FLOW_EVICT:      ctl_d.rsp_kind = RSPO_COMP;
        default:         ctl_d.rsp_kind = RSPO_ERR;
      endcase
      ctl_d.wb_wait = 1'b0;
      ctl_d.go_need = start.flow inside {FLOW_WRITE, FLOW_ATOMIC};
      ctl_d.comp_need = start.flow inside {FLOW_WRITE, FLOW_ATOMIC, FLOW_MAINT};
      ctl_d.old_dirty = 1'b0;
      ctl_d.data_ports = '0;
      claim_d.lb_claim = '0;
      second_d = '0;
      ctl_d.wr_need = '0;
      ctl_d.wr_pend = 1'b0;
      ctl_d.wr_vic = 1'b0;
      ctl_d.lb_vic = start.vic_snp_sent;
      ctl_d.lb_beats = '0;
      ctl_d.lb_dirty = '0;
      ctl_d.lb_cancel = 1'b0;
      ctl_d.vic = start.vic_valid;
      ctl_d.vic_snp_need = start.vic_valid && !start.vic_snp_sent;
      ctl_d.vic_snp_pend = start.vic_snp_sent;
      ctl_d.vic_data = 1'b0;
      ctl_d.vic_done = 1'b0;
      ctl_d.vic_op = start.vic_snp_op;
      ctl_d.vic_targets = start.vic_targets;
    end

    // Wake-ups and replays
    if (wake) begin
      ctl_d.rerun = 1'b1;
    end
    if (inherit_valid) begin
      ctl_d.lock = 1'b1;
      ctl_d.way  = inherit_way;
    end
    if (ctl_q.replay && (replay_recheck || (release_valid && release_set_hit)
        || (ack_rel_valid && ack_rel_set_hit))) begin
      ctl_d.replay = 1'b0;
      ctl_d.rerun  = 1'b1;
    end
    // From here the set interlock keeps other lookups of the set away
    if (rerun_taken) begin
      ctl_d.rerun = 1'b0;
      ctl_d.lock  = 1'b0;
    end

    // Responses leave before the events that queue the next one
    if (rsp_taken && ctl_q.rsp_need) begin
      ctl_d.rsp_need = 1'b0;
      if (ctl_q.rsp_kind == RSPO_GO) begin
        ctl_d.wb_wait = 1'b1;
      end
      if (ctl_q.rsp_kind == RSPO_GRANT) begin
        ctl_d.ack_pend = 1'b1;
      end
    end else if (rsp_taken && ctl_q.go_need) begin
      // The buffer now takes the write data, merged over any old line in it
      ctl_d.go_need   = 1'b0;
      ctl_d.wb_wait   = 1'b1;
      ctl_d.old_dirty = ctl_q.own_data && |ctl_q.lb_dirty;
      ctl_d.own_data  = 1'b0;
      ctl_d.lb_beats  = '0;
      ctl_d.lb_dirty  = '0;
      ctl_d.lb_cancel = 1'b0;
      claim_d.lb_claim = '0;
    end else if (rsp_taken) begin
      ctl_d.comp_need = 1'b0;
    end

    // Ports answering with data while the snoop is out, kept until its end
    if (ctl_q.snp_pend || ctl_q.vic_snp_pend) begin
      ctl_d.data_ports = ctl_q.data_ports | snp_answer_data;
    end

    // Snoop answers, taken after the start so an empty snoop may finish at once
    if (snp_done_valid) begin
      ctl_d.data_ports = snp_done_ports;
      if (ctl_d.vic_snp_pend) begin
        ctl_d.vic_snp_pend = 1'b0;
        ctl_d.vic_data = snp_done.data;
      end else begin
        ctl_d.snp_pend = 1'b0;
        ctl_d.own_data = snp_done.data;
        if (ctl_d.snp_data && !snp_done.data && (ctl_d.flow inside {FLOW_READ, FLOW_ATOMIC})) begin
          ctl_d.rd_need = 1'b1;
        end
      end
    end

    // Snoop data given up when its port went down
    if (own_data_lost) begin
      ctl_d.own_data   = 1'b0;
      ctl_d.data_ports = '0;
      ctl_d.lb_beats   = '0;
      ctl_d.lb_dirty   = '0;
      claim_d.lb_claim = '0;
      if ((ctl_q.flow inside {FLOW_READ, FLOW_ATOMIC}) && !ctl_q.rd_pend && !ctl_q.rd_full) begin
        ctl_d.rd_need = 1'b1;
      end
    end
    if (vic_data_lost) begin
      ctl_d.vic_data   = 1'b0;
      ctl_d.data_ports = '0;
      ctl_d.lb_beats   = '0;
      ctl_d.lb_dirty   = '0;
      claim_d.lb_claim = '0;
    end

    // Claims that end, and second beats that become kept. Beats taken before an
    // answer without data were never owed, and at the end of the snoop only the
    // beats of ports that answered with data are kept.
    for (int unsigned beat = 0; beat < 2; beat++) begin
      if (promote[beat]) begin
        ctl_d.lb_beats[beat] = second_q.beats[beat] || second_lands[beat];
        ctl_d.lb_dirty[beat] = second_lands[beat] ? dat.dirty : second_q.dirty[beat];
        claim_d.lb_src[beat] = second_q.src[beat];
        second_d.spare[beat] = !second_q.spare[beat];
      end else if (beat_dropped[beat]) begin
        ctl_d.lb_beats[beat] = 1'b0;
        claim_d.lb_claim[beat] = 1'b0;
        ctl_d.lb_dirty[beat] = 1'b0;
      end
      if (promote[beat] || second_dropped[beat]) begin
        second_d.beats[beat] = 1'b0;
        second_d.dirty[beat] = 1'b0;
        second_d.claim[beat] = 1'b0;
      end else if (second_lands[beat]) begin
        second_d.beats[beat] = 1'b1;
        second_d.dirty[beat] = dat.dirty;
      end
    end

    // Memory read
    if (rd_taken) begin
      ctl_d.rd_need = 1'b0;
      ctl_d.rd_pend = 1'b1;
    end
    if (rd_done_valid) begin
      ctl_d.rd_pend = 1'b0;
      ctl_d.rd_full = 1'b1;
      ctl_d.rd_err  = rd_done_err;
    end

    // Line buffer beats. A beat that lands over an earlier one of its index
    // replaces it, dirty flag included.
    if (|beat_lands) begin
      ctl_d.lb_beats[dat.beat] = 1'b1;
      ctl_d.lb_dirty[dat.beat] = dat.dirty;
      ctl_d.lb_cancel = ctl_q.lb_cancel | dat.cancel;
      if (ctl_d.lb_beats == 2'b11) begin
        if (ctl_q.wb_wait && write_flow) begin
          // Write unique and atomic data goes to memory, unless the atomic's old
          // line came with a memory error
          ctl_d.wb_wait = 1'b0;
          ctl_d.wr_need = !((ctl_q.flow == FLOW_ATOMIC) && ctl_q.rd_err);
          ctl_d.wr_vic  = 1'b0;
        end else if (ctl_q.wb_wait) begin
          // Write-back data goes to memory unless a snoop took it first
          ctl_d.wb_wait = 1'b0;
          if (|ctl_d.lb_dirty && !ctl_d.lb_cancel) begin
            ctl_d.wr_need = 1'b1;
            ctl_d.wr_vic  = 1'b0;
          end else begin
            ctl_d.rsp_need = 1'b1;
            ctl_d.rsp_kind = RSPO_COMP;
          end
        end
      end
    end

    // Dirty snoop data is written once, so its dirty flags are cleared. Under a
    // write or an atomic it goes out with the new bytes.
    if (snoop_write) begin
      ctl_d.wr_need  = 1'b1;
      ctl_d.wr_vic   = ctl_q.lb_vic;
      ctl_d.lb_dirty = '0;
    end

    // Claims of the beats that passed the check. A beat whose index has lost its
    // kept beat in this cycle becomes the kept beat in the place it was given.
    if (dat_claim) begin
      if (!claim_d.lb_claim[dat_check.beat]) begin
        claim_d.lb_claim[dat_check.beat] = 1'b1;
        claim_d.lb_src[dat_check.beat]   = dat_check.src;
        second_d.spare[dat_check.beat] = check_spare;
      end else if (check_spare == second_d.spare[dat_check.beat]) begin
        claim_d.lb_src[dat_check.beat] = dat_check.src;
      end else begin
        second_d.claim[dat_check.beat] = 1'b1;
        second_d.src[dat_check.beat]   = dat_check.src;
      end
    end

    // Memory write
    if (wr_taken) begin
      ctl_d.wr_need = 1'b0;
      ctl_d.wr_pend = 1'b1;
    end
    if (wr_done_valid) begin
      ctl_d.wr_pend = 1'b0;
      if (ctl_q.flow == FLOW_WRITE_BACK) begin
        ctl_d.rsp_need = 1'b1;
        ctl_d.rsp_kind = RSPO_COMP;
      end
    end

    // Data to the requester
    if (send_taken) begin
      ctl_d.send_need = 1'b0;
      ctl_d.send_pend = 1'b1;
      // Every data response to a caching port is acknowledged, grant I included
      if (|src_vec) begin
        ctl_d.ack_pend = 1'b1;
      end else if (ctl_q.flow == FLOW_ATOMIC) begin
        ctl_d.old_out = 1'b1;
      end
    end
    if (io_sent_valid) begin
      ctl_d.old_out = 1'b0;
    end
    if (send_done_valid) begin
      ctl_d.send_pend = 1'b0;
    end
    if (send_fwd_valid) begin
      ctl_d.send_need = 1'b0;
      if (|src_vec) begin
        ctl_d.ack_pend = 1'b1;
      end
    end

    if (ack_valid) begin
      ctl_d.ack_pend = 1'b0;
    end

    // Requester gone: its acknowledge counts as received and its write data as
    // cancelled, and dirty snoop data in the buffer still goes to memory. Write
    // data whose last beat lands in the cycle of the loss is whole, and its
    // write goes on as if the link had held.
    if (src_down && ctl_q.ack_pend) begin
      ctl_d.ack_pend = 1'b0;
    end
    if (src_down && ctl_q.wb_wait && !last_write_q) begin
      ctl_d.wb_wait   = 1'b0;
      ctl_d.lb_beats  = '0;
      claim_d.lb_claim = '0;
      if (!write_flow) begin
        ctl_d.rsp_need = 1'b1;
        ctl_d.rsp_kind = RSPO_COMP;
      end else if (ctl_q.old_dirty) begin
        ctl_d.wr_need = 1'b1;
        ctl_d.wr_vic  = 1'b0;
      end
    end

    // Victim back-invalidation issued after the own data drained
    if (snp_req_taken) begin
      ctl_d.vic_snp_need = 1'b0;
      ctl_d.vic_snp_pend = 1'b1;
      ctl_d.lb_vic = 1'b1;
      ctl_d.data_ports = '0;
      ctl_d.lb_beats = '0;
      claim_d.lb_claim = '0;
      ctl_d.lb_dirty = '0;
      ctl_d.lb_cancel = 1'b0;
    end
    if (vic_done_taken) begin
      ctl_d.vic_done = 1'b1;
    end

    if (release_taken) begin
      ctl_d = '0;
    end
  end

  assign ctl_en = alloc_valid || start_valid || wake || rerun_taken || rsp_taken || snp_done_valid
      || rd_taken || rd_done_valid || dat_valid || wr_taken || wr_done_valid || send_taken
      || send_done_valid || send_fwd_valid || io_sent_valid || ack_valid || snp_req_taken
      || vic_done_taken
      || release_taken
      || (ctl_q.replay && (release_valid || ack_rel_valid || replay_recheck))
      || (kept_gone != '0) || (second_gone != '0)
      || ((ctl_q.snp_pend || ctl_q.vic_snp_pend) && (snp_answer_data != '0))
      || snoop_write_ready
      || own_data_lost
      || vic_data_lost || (src_down && (ctl_q.ack_pend || ctl_q.wb_wait));

  // Claims are cleared when a flow starts rather than at its release, so that
  // their enable leaves out the release and the acknowledges
  assign claim_en = alloc_valid || start_valid || rsp_taken || snp_done_valid || own_data_lost
      || vic_data_lost || (kept_gone != '0) || (src_down && ctl_q.wb_wait) || snp_req_taken
      || dat_claim;
  assign second_en = alloc_valid || start_valid || snp_done_valid || own_data_lost || vic_data_lost
      || (kept_gone != '0) || (second_gone != '0) || dat_valid || dat_claim;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctl_q <= '0;
    end else if (ctl_en) begin
      ctl_q <= ctl_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      claim_q <= '0;
    end else if (claim_en) begin
      claim_q <= claim_d;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      second_q <= '0;
    end else if (second_en) begin
      second_q <= second_d;
    end
  end

  // REQUEST WORD
  always_ff @(posedge clk) begin
    if (alloc_valid) begin
      req_q <= trk_req_of(alloc_req);
    end
  end

endmodule
