// Decide stage of one slice: canonical action, grant and victim in s4.
module ihn_decide
  import ihn_pkg::*;
  import ihn_trk_pkg::*;
#(
    parameter int unsigned SLICE_ID = 0
) (
    input logic clk,
    input logic rst_n,

    // Only the policies and the domain are read
    // verilator lint_off UNUSEDSIGNAL
    input slc_cfg_t regs_dec_cfg,
    // verilator lint_on UNUSEDSIGNAL

    // Entries still naming ports that left the domain
    output logic                                 dec_regs_exerr,
    output logic       [NUM_CPORTS-1:0][WAY_W:0] dec_regs_exerr_count,
    output line_addr_t                           dec_regs_exerr_line,

    // Non-caching request from a port that the filter shows holding its line
    output logic      dec_regs_held_err,
    output port_idx_t dec_regs_held_port,
    output txn_t      dec_regs_held_txn,
    output op_e       dec_regs_held_op,

    input logic haz_dec_sleep_s1,
    // verilator lint_off UNUSEDSIGNAL
    input pipe_op_t sf_op_s4,  // the way field serves debug reads only
    // verilator lint_on UNUSEDSIGNAL
    input sf_lookup_t sf_dec_lookup_s4,

    // Launches straight from s4
    output logic     dec_mem_rd_valid_s4,
    output mem_req_t dec_mem_rd_s4,
    output logic     dec_snp_valid_s4,
    output snp_req_t dec_snp_s4,

    // s5 outcome
    output sf_write_t  dec_sf_write_s5,
    output logic       dec_haz_victim_valid_s5,
    output trk_idx_t   dec_haz_victim_idx_s5,
    output line_addr_t dec_haz_victim_line_s5,
    output trk_start_t dec_trk_start_s5
);

  // SLEEP BIT ALONG THE PIPE
  logic sleep_s2_q;
  logic sleep_s3_q;
  logic sleep_s4_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sleep_s2_q <= 1'b0;
      sleep_s3_q <= 1'b0;
      sleep_s4_q <= 1'b0;
    end else begin
      sleep_s2_q <= haz_dec_sleep_s1;
      sleep_s3_q <= sleep_s2_q;
      sleep_s4_q <= sleep_s3_q;
    end
  end

  // OPERATION IN S4
  // verilator lint_off UNUSEDSIGNAL
  creq_t      req;  // transaction fields travel with the tracker
  // verilator lint_on UNUSEDSIGNAL
  logic       lookup_s4;
  logic       active_s4;
  line_addr_t line_s4;

  assign req = sf_op_s4.req;
  assign lookup_s4 = sf_op_s4.valid && (sf_op_s4.kind inside {PK_NEW, PK_RERUN});
  assign active_s4 = lookup_s4 && !((sf_op_s4.kind == PK_NEW) && sleep_s4_q);
  assign line_s4 = line_of(req.addr);

  // REQUESTER AND POLICIES
  cport_vec_t domain;
  logic       src_cport;
  cport_vec_t src_vec;
  // verilator lint_off UNUSEDSIGNAL
  policy_t    src_policy;  // silent eviction is handled in the port adapter
  // verilator lint_on UNUSEDSIGNAL
  logic       src_in_domain;
  cport_vec_t can_hold_s_vec;
  cport_vec_t loud_vec;  // clean evictions reach the filter

  assign domain = regs_dec_cfg.domain;
  assign src_cport = (req.src < port_idx_t'(NUM_CPORTS));
  assign src_vec = src_cport ? (cport_vec_t'(1) << req.src) : '0;
  assign src_in_domain = |(src_vec & domain);

  always_comb begin
    src_policy = '0;
    for (int unsigned port = 0; port < NUM_CPORTS; port++) begin
      can_hold_s_vec[port] = regs_dec_cfg.policy[port].can_hold_s;
      loud_vec[port] = !regs_dec_cfg.policy[port].silent_evict;
      if (src_vec[port]) begin
        src_policy = regs_dec_cfg.policy[port];
      end
    end
  end

  // LOOKUP CLASSES
  sf_lookup_t lookup;
  logic       hit_shared;
  logic       hit_owned;
  cport_vec_t hit_others;  // holders in the domain other than the requester
  logic       src_present;
  logic       lost_miss;
  cport_vec_t broadcast;
  logic       lost_others;  // lost lookup with a possible holder other than the requester
  logic       owner_other;
  logic       sharer_other;
  logic       self_owned;  // the requester alone owns the line
  cport_vec_t removed;

  assign lookup = sf_dec_lookup_s4;
  assign hit_shared = lookup.hit && (lookup.entry.state == ST_S);
  assign hit_owned = lookup.hit && (lookup.entry.state inside {ST_UC, ST_UD});
  assign hit_others = lookup.hit ? (lookup.entry.presence & domain & ~src_vec) : '0;
  assign src_present = lookup.hit && |(lookup.entry.presence & src_vec);
  assign lost_miss = lookup.lost && !lookup.hit;
  assign broadcast = domain & ~src_vec;
  assign lost_others = lost_miss && |broadcast;
  assign owner_other = hit_owned && |hit_others;
  assign sharer_other = hit_shared && |hit_others;
  assign self_owned = hit_owned && src_in_domain && ((lookup.entry.presence & domain) == src_vec);
  assign removed = lookup.entry.presence & domain & ~src_vec;

  // DECISION TABLE
  flow_e      flow;
  state_e     grant;
  logic       needs_data;
  logic       alloc;
  logic       write_hit;
  state_e     write_state;
  cport_vec_t write_presence;
  snp_e       snp_op;
  cport_vec_t snp_targets;
  logic       caching_ok;

  assign caching_ok = src_cport && src_in_domain;

  always_comb begin
    flow = FLOW_REFUSE;
    grant = ST_I;
    needs_data = 1'b0;
    alloc = 1'b0;
    write_hit = 1'b0;
    write_state = ST_I;
    write_presence = '0;
    snp_op = SNP_INVALID;
    snp_targets = '0;

    case (req.op)
      OP_READ_SHARED: begin
        if (caching_ok) begin
          flow = FLOW_READ;
          needs_data = 1'b1;
          if (lost_others) begin
            // Every port in the domain may hold the line dirty
            if (src_policy.can_hold_s) begin
              snp_op = SNP_SHARED;
              snp_targets = broadcast;
              grant = ST_S;
              alloc = 1'b1;
              write_state = ST_S;
              write_presence = domain | src_vec;
            end else if (!src_policy.read_nonalloc) begin
              snp_op = SNP_UNIQUE;
              snp_targets = broadcast;
              grant = ST_UC;
              alloc = 1'b1;
              write_state = ST_UD;
              write_presence = src_vec;
            end else begin
              snp_op = SNP_CLEAN;
              snp_targets = broadcast;
            end
          end else if (owner_other) begin
            snp_targets = hit_others;
            if (src_policy.can_hold_s) begin
              snp_op = SNP_SHARED;
              grant = ST_S;
              write_hit = 1'b1;
              write_state = ST_S;
              write_presence = src_vec | (hit_others & can_hold_s_vec);
            end else if (!src_policy.read_nonalloc) begin
              snp_op = SNP_UNIQUE;
              grant = ST_UC;
              write_hit = 1'b1;
              write_state = ST_UD;
              write_presence = src_vec;
            end else begin
              snp_op = SNP_CLEAN;
            end
          end else if (sharer_other) begin
            if (src_policy.can_hold_s) begin
              grant = ST_S;
              write_hit = 1'b1;
              write_state = ST_S;
              write_presence = lookup.entry.presence | src_vec;
            end else if (!src_policy.read_nonalloc) begin
              snp_op = SNP_INVALID;
              snp_targets = hit_others;
              grant = ST_UC;
              write_hit = 1'b1;
              write_state = ST_UC;
              write_presence = src_vec;
            end
          end else begin
            // No other holder: a miss, or a hit held only by the requester
            grant = (src_policy.unshared_uc || !src_policy.can_hold_s) ? ST_UC : ST_S;
            alloc = !lookup.hit;
            write_hit = lookup.hit;
            write_state = (src_policy.unshared_uc || !src_policy.can_hold_s) ? ST_UC : ST_S;
            write_presence = src_vec;
          end
        end
      end

      OP_READ_UNIQUE, OP_CLEAN_UNIQUE: begin
        if (caching_ok) begin
          flow = FLOW_READ;
          needs_data = 1'b1;
          grant = ST_UC;
          alloc = !lookup.hit;
          write_hit = lookup.hit;
          write_state = ST_UD;
          write_presence = src_vec;
          if ((req.op == OP_CLEAN_UNIQUE) && !lookup.lost && hit_shared && src_present) begin
            flow = FLOW_UPGRADE;
            needs_data = 1'b0;
            snp_targets = hit_others;
          end else if (lost_miss || (lookup.lost && (req.op == OP_CLEAN_UNIQUE))) begin
            // An upgrade in a lost set cannot trust its own copy
            snp_op = SNP_UNIQUE;
            snp_targets = broadcast;
          end else if (owner_other) begin
            snp_op = SNP_UNIQUE;
            snp_targets = hit_others;
          end else begin
            snp_targets = hit_others;
          end
        end
      end

      OP_READ_ONCE: begin
        flow = FLOW_READ;
        needs_data = 1'b1;
        if (lost_miss) begin
          snp_op = SNP_CLEAN;
          snp_targets = broadcast;
        end else if (owner_other) begin
          snp_op = SNP_CLEAN;
          snp_targets = hit_others;
        end else if (self_owned) begin
          // The requester's own dirty copy may be newer than memory
          snp_op = SNP_CLEAN;
          snp_targets = src_vec;
        end
      end

      OP_WRITE_BACK, OP_EVICT: begin
        if (caching_ok) begin
          flow = (req.op == OP_WRITE_BACK) ? FLOW_WRITE_BACK : FLOW_EVICT;
          // A request that lost its race leaves the entry alone
          if (src_present) begin
            write_hit = 1'b1;
            if (hit_shared && |removed) begin
              write_state = ST_S;
              write_presence = removed;
            end
          end
        end
      end

      OP_WRITE_FULL, OP_WRITE_PARTIAL: begin
        flow = FLOW_WRITE;
        write_hit = lookup.hit;
        snp_targets = lost_miss ? broadcast : hit_others;
        if ((req.op == OP_WRITE_PARTIAL) && (lost_miss || owner_other)) begin
          snp_op = SNP_UNIQUE;
        end
      end

      OP_ATOMIC: begin
        flow = FLOW_ATOMIC;
        needs_data = 1'b1;
        write_hit = lookup.hit;
        snp_targets = lost_miss ? broadcast : hit_others;
        if (lost_miss || owner_other) begin
          snp_op = SNP_UNIQUE;
        end
      end

      OP_CLEAN_SHARED: begin
        flow = FLOW_MAINT;
        if (lost_miss || owner_other) begin
          snp_op = SNP_CLEAN;
          snp_targets = lost_miss ? broadcast : hit_others;
        end
      end

      OP_CLEAN_INVALID, OP_MAKE_INVALID: begin
        flow = FLOW_MAINT;
        write_hit = lookup.hit;
        snp_op = (req.op == OP_CLEAN_INVALID) ? SNP_UNIQUE : SNP_INVALID;
        snp_targets = lost_miss ? broadcast : hit_others;
      end

      default: begin
        flow = FLOW_REFUSE;
      end
    endcase
  end

  // VICTIM AND REPLAY
  logic       replay;
  logic       alloc_go;
  logic       own_snp;
  logic       own_snp_data;
  logic       mem_rd;
  logic       vic_live;
  cport_vec_t vic_targets;
  logic       vic_valid;
  logic       vic_snp_now;
  snp_e       vic_op;
  line_addr_t vic_line;

  assign replay = alloc && !lookup.victim_ok;
  assign alloc_go = alloc && lookup.victim_ok;
  assign own_snp = |snp_targets;
  assign own_snp_data = own_snp && snoop_returns_data(snp_op);
  assign mem_rd = needs_data && !own_snp_data;

  assign vic_live = alloc_go && (lookup.victim_entry.state != ST_I);
  assign vic_targets = lookup.victim_entry.presence & domain;
  assign vic_valid = vic_live && |vic_targets;
  assign vic_snp_now = vic_valid && !own_snp;
  assign vic_op = (lookup.victim_entry.state == ST_S) ? SNP_INVALID : SNP_UNIQUE;
  assign vic_line = line_from(slice_idx_t'(SLICE_ID), sf_op_s4.set, lookup.victim_entry.tag);

  // LAUNCHES FROM S4
  logic go_s4;

  assign go_s4 = active_s4 && !replay;

  assign dec_mem_rd_valid_s4 = go_s4 && mem_rd;
  assign dec_mem_rd_s4 = '{trk: sf_op_s4.trk, line: line_s4};

  assign dec_snp_valid_s4 = go_s4 && (own_snp || vic_snp_now);

  always_comb begin
    if (own_snp) begin
      dec_snp_s4 = '{trk: sf_op_s4.trk, op: snp_op, targets: snp_targets, line: line_s4};
    end else begin
      dec_snp_s4 = '{trk: sf_op_s4.trk, op: vic_op, targets: vic_targets, line: vic_line};
    end
  end

  // EXIT ERRORS
  // A hit or a victim that still names a port outside the domain is counted for
  // that port, unless the port evicts clean lines silently.
  cport_vec_t                           hit_exited;
  cport_vec_t                           vic_exited;
  logic                                 exerr_d;
  logic       [NUM_CPORTS-1:0][WAY_W:0] exerr_count_d;
  line_addr_t                           exerr_line_d;
  logic                                 exerr_q;
  logic       [NUM_CPORTS-1:0][WAY_W:0] exerr_count_q;
  line_addr_t                           exerr_line_q;

  assign hit_exited = (active_s4 && lookup.hit) ? (lookup.entry.presence & ~domain & loud_vec) : '0;
  assign vic_exited = (go_s4 && vic_live) ? (lookup.victim_entry.presence & ~domain & loud_vec) : '0;
  assign exerr_d = |{hit_exited, vic_exited};
  assign exerr_line_d = |hit_exited ? line_s4 : vic_line;

  always_comb begin
    for (int unsigned port = 0; port < NUM_CPORTS; port++) begin
      exerr_count_d[port] = (WAY_W + 1)'(hit_exited[port]) + (WAY_W + 1)'(vic_exited[port]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      exerr_q <= 1'b0;
    end else begin
      exerr_q <= exerr_d;
    end
  end

  always_ff @(posedge clk) begin
    if (exerr_d) begin
      exerr_count_q <= exerr_count_d;
      exerr_line_q  <= exerr_line_d;
    end
  end

  assign dec_regs_exerr = exerr_q;
  assign dec_regs_exerr_count = exerr_q ? exerr_count_q : '0;
  assign dec_regs_exerr_line = exerr_line_q;

  // HOLDER ERRORS
  // A requester must not hold the line of a write, an atomic or an invalidating
  // maintenance request. A port that evicts clean lines silently may still be
  // named after dropping its copy, so it is not checked.
  logic held_d;
  logic held_q;
  logic held_op;

  assign held_op = (req.op inside {OP_WRITE_FULL, OP_WRITE_PARTIAL, OP_ATOMIC, OP_CLEAN_INVALID,
                                   OP_MAKE_INVALID});
  assign held_d = go_s4 && held_op && !lookup.lost && src_in_domain && src_present
                  && |(src_vec & loud_vec);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      held_q <= 1'b0;
    end else begin
      held_q <= held_d;
    end
  end

  always_ff @(posedge clk) begin
    if (held_d) begin
      dec_regs_held_port <= req.src;
      dec_regs_held_txn  <= req.txn;
      dec_regs_held_op   <= req.op;
    end
  end

  assign dec_regs_held_err = held_q;

  // S5 RECORDS
  sf_write_t  write_d;
  trk_start_t start_d;
  logic       write_valid_q;
  sf_write_t  write_q;
  logic       victim_valid_q;
  trk_idx_t   victim_idx_q;
  line_addr_t victim_line_q;
  logic       start_valid_q;
  trk_start_t start_q;

  always_comb begin
    write_d = '0;
    write_d.valid = go_s4 && (write_hit || alloc_go);
    write_d.way = write_hit ? lookup.way : lookup.victim_way;
    // Bits of ports outside the domain are dropped by every write
    write_d.entry = '{tag: sf_op_s4.tag, state: write_state, presence: write_presence & domain};
    write_d.touch = (write_state != ST_I);
  end

  always_comb begin
    start_d = '0;
    start_d.valid = active_s4;
    start_d.trk = sf_op_s4.trk;
    start_d.flow = replay ? FLOW_REPLAY : flow;
    start_d.grant = grant;
    start_d.holds_way = !replay && (lookup.hit || alloc_go);
    start_d.way = lookup.hit ? lookup.way : lookup.victim_way;
    start_d.mem_rd_sent = dec_mem_rd_valid_s4;
    start_d.snp_sent = own_snp && go_s4;
    start_d.snp_data = own_snp_data;
    start_d.snp_targets = snp_targets;
    start_d.vic_valid = vic_valid && go_s4;
    start_d.vic_snp_sent = vic_snp_now && go_s4;
    start_d.vic_snp_op = vic_op;
    start_d.vic_targets = vic_targets;
    start_d.vic_tag = lookup.victim_entry.tag;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_valid_q  <= 1'b0;
      victim_valid_q <= 1'b0;
      start_valid_q  <= 1'b0;
    end else begin
      write_valid_q  <= write_d.valid;
      victim_valid_q <= go_s4 && vic_valid;
      start_valid_q  <= active_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (write_d.valid) begin
      write_q <= write_d;
    end
  end

  always_ff @(posedge clk) begin
    if (go_s4 && vic_valid) begin
      victim_idx_q  <= sf_op_s4.trk;
      victim_line_q <= vic_line;
    end
  end

  always_ff @(posedge clk) begin
    if (active_s4) begin
      start_q <= start_d;
    end
  end

  always_comb begin
    dec_sf_write_s5 = write_q;
    dec_sf_write_s5.valid = write_valid_q;
    dec_trk_start_s5 = start_q;
    dec_trk_start_s5.valid = start_valid_q;
  end

  assign dec_haz_victim_valid_s5 = victim_valid_q;
  assign dec_haz_victim_idx_s5   = victim_idx_q;
  assign dec_haz_victim_line_s5  = victim_line_q;

endmodule
