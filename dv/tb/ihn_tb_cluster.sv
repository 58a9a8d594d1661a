// Behavioural MESI or MEI cluster on one caching port.
module ihn_tb_cluster
  import ihn_pkg::*;
  import ihn_tb_pkg::*;
#(
    parameter int unsigned PORT = 0
) (
    input  logic            clk,
    input  logic            hn_cl_link_req,
    output logic            cl_hn_link_ack,
    output logic            cl_hn_coh_req,
    input  logic            hn_cl_coh_ack,
    output logic            cl_hn_req_valid,
    output native_req_t     cl_hn_req,
    input  logic            hn_cl_req_credit,
    output logic            cl_hn_rsp_valid,
    output rsp_in_t         cl_hn_rsp,
    input  logic            hn_cl_rsp_credit,
    output logic            cl_hn_dat_valid,
    output dat_in_t         cl_hn_dat,
    input  logic            hn_cl_dat_credit,
    input  logic            hn_cl_snp_valid,
    input  native_snp_msg_t hn_cl_snp,
    output logic            cl_hn_snp_credit,
    input  logic            hn_cl_rsp_valid,
    input  native_rsp_msg_t hn_cl_rsp,
    output logic            cl_hn_rsp_credit,
    input  logic            hn_cl_dat_valid,
    input  native_dat_msg_t hn_cl_dat,
    output logic            cl_hn_dat_credit
);

  localparam bit IS_MEI = CPORT_IS_MEI[PORT];
  localparam int unsigned NUM_TXN = 256;
  localparam int unsigned CH_SNP = 0;
  localparam int unsigned CH_RSP = 1;
  localparam int unsigned CH_DAT = 2;

  typedef enum logic [1:0] {
    LK_DOWN,
    LK_RAISE,
    LK_UP
  } link_e;

  typedef struct {
    bit          valid;
    kind_e       kind;
    int          index;
    int          qos;
    bit          sent;
    bit          granted;  // last send used a credit grant
    bit          retried;
    int          retry_slice;
    bit          answered;
    bit          got_go;
    bit          got_data;
    bit          got_comp;  // an atomic's COMP, seen ahead of its old line
    amo_args_t   amo;
    int unsigned write_id;
    longint unsigned write_mask;
    bit          cancel;
    bit          err;      // a data beat came with the error flag
    int unsigned wb_id;
    bit          beat_seen[2];
    data_t       beat_data[2];
    int          beat_state;
    int          beat_htag;
    longint      issue_cycle;
    longint      first_send;
    longint      last_send;
  } req_t;

  typedef struct {
    native_snp_msg_t msg;
    longint          ready;
  } snp_entry_t;

  typedef struct {
    native_rsp_msg_t msg;
    longint          ready;
  } rsp_entry_t;

  typedef struct {
    native_dat_msg_t msg;
    longint          ready;
  } dat_entry_t;

  // LINK AND COHERENCE
  link_e       link_state = LK_DOWN;
  int unsigned link_delay = 0;
  coh_state_e  coh = CS_OUT;
  logic        link_req_prev = 1'b0;
  logic        coh_ack_prev = 1'b0;
  longint      credit_start = 0;
  bit          eager_pending = 1'b0;
  bit          need_req_low = 1'b0;
  int unsigned stream_next = 0;
  longint      coh_allowed = 0;
  bit          seeded = 1'b0;  // our acknowledge fell first; wait for the request to fall
  bit          forced_drop = 1'b0;  // link dropped with work outstanding, until it is up again

  // CREDITS
  int unsigned tx_credit_req = 0;
  int unsigned tx_credit_rsp = 0;
  int unsigned tx_credit_dat = 0;
  int unsigned rx_granted [3] = '{default: 0};  // credits held by the home
  longint      owed [3][$];  // cycles at which a credit may be returned
  longint      last_dat_credit = 0;

  // REQUESTS
  req_t        reqs [NUM_TXN];
  longint      txn_dropped [NUM_TXN] = '{default: -1};  // cycle the link went down with the txn open
  int          free_txn [$];
  int          busy [];  // txn holding each pool line, or -1
  int          send_q [$];
  int          resend_q [$];

  // INBOUND BUFFERS AND OUTBOUND QUEUES
  snp_entry_t  snp_buf [$];
  rsp_entry_t  rsp_buf [$];
  dat_entry_t  dat_buf [$];
  rsp_in_t     out_rsp [$];
  dat_in_t     out_dat [$];
  typedef struct {
    dat_in_t beats [2];
    longint  due;
    bit      reused;
  } late_dat_t;
  late_dat_t   late_dat [$];  // beats of an answer out of rule, held back

  // NATIVE ENCODING
  function automatic int native_op(kind_e kind);
    if (IS_MEI) begin
      case (kind)
        K_READ_SHARED: return MEI_RD;
        K_READ_UNIQUE: return MEI_RD_EXCL;
        K_READ_ONCE: return MEI_RD_NC;
        K_WRITE_BACK: return MEI_WB;
        K_EVICT: return MEI_EVICT;
        K_WRITE_FULL: return MEI_WR_FULL;
        K_WRITE_PARTIAL: return MEI_WR_PARTIAL;
        K_ATOMIC: return MEI_AMO;
        K_CLEAN_SHARED: return MEI_CLEAN;
        K_CLEAN_INVALID: return MEI_FLUSH;
        K_MAKE_INVALID: return MEI_INVAL;
        default: return 15;
      endcase
    end
    case (kind)
      K_READ_SHARED: return MESI_RD_SHARED;
      K_READ_UNIQUE: return MESI_RD_UNIQUE;
      K_READ_ONCE: return MESI_RD_ONCE;
      K_UPGRADE: return MESI_UPGRADE;
      K_WRITE_BACK: return MESI_WB;
      K_EVICT: return MESI_EVICT;
      K_WRITE_FULL: return MESI_WR_FULL;
      K_WRITE_PARTIAL: return MESI_WR_PARTIAL;
      K_ATOMIC: return MESI_AMO;
      K_CLEAN_SHARED: return MESI_CLEAN;
      K_CLEAN_INVALID: return MESI_FLUSH;
      K_MAKE_INVALID: return MESI_INVAL;
      default: return 15;
    endcase
  endfunction

  function automatic line_state_e native_to_line(int state, output bit ok);
    ok = 1'b1;
    if (IS_MEI) begin
      case (state)
        MEI_I: return LS_I;
        MEI_E: return LS_E;
        MEI_M: return LS_M;
        default: begin
          ok = 1'b0;
          return LS_I;
        end
      endcase
    end
    case (state)
      MESI_I: return LS_I;
      MESI_S: return LS_S;
      MESI_E: return LS_E;
      default: return LS_M;
    endcase
  endfunction

  function automatic string where(int txn);
    return $sformatf("port %0d txn %0d line 0x%0h", PORT, txn,
                     (reqs[txn].index >= 0 && reqs[txn].index < pool_line.size())
                         ? pool_line[reqs[txn].index] : 0);
  endfunction

  // SETUP
  initial begin
    cl_hn_link_ack   = 1'b0;
    cl_hn_coh_req    = 1'b0;
    cl_hn_req_valid  = 1'b0;
    cl_hn_req        = '0;
    cl_hn_rsp_valid  = 1'b0;
    cl_hn_rsp        = '0;
    cl_hn_dat_valid  = 1'b0;
    cl_hn_dat        = '0;
    cl_hn_snp_credit = 1'b0;
    cl_hn_rsp_credit = 1'b0;
    cl_hn_dat_credit = 1'b0;
    for (int t = 0; t < NUM_TXN; t++) begin
      reqs[t].valid = 1'b0;
      free_txn.push_back(t);
    end
  end

  function automatic void ensure_pool();
    if (busy.size() != pool_line.size()) begin
      busy = new[pool_line.size()];
      foreach (busy[i]) busy[i] = -1;
    end
  endfunction

  // Everything is dropped when the home lowers its link request
  function automatic void discard();
    for (int t = 0; t < NUM_TXN; t++) begin
      if (reqs[t].valid) begin
        reqs[t].valid = 1'b0;
        free_txn.push_back(t);
        txn_dropped[t] = longint'(cycle);
      end
    end
    foreach (busy[i]) busy[i] = -1;
    outstanding[PORT] = 0;
    send_q.delete();
    resend_q.delete();
    snp_buf.delete();
    rsp_buf.delete();
    dat_buf.delete();
    out_rsp.delete();
    out_dat.delete();
    late_dat.delete();
    for (int ch = 0; ch < 3; ch++) begin
      owed[ch].delete();
      rx_granted[ch] = 0;
    end
    tx_credit_req = 0;
    tx_credit_rsp = 0;
    tx_credit_dat = 0;
    for (int i = 0; i < pool_line.size(); i++) begin
      set_line(PORT, i, LS_I);
    end
    if (coh != CS_OUT) begin
      coh = CS_OUT;
      // After a forced drop the home may still hold answers of ours, so the model keeps the
      // port as leaving until the link is up again
      ihn_model_coh(PORT, forced_drop ? COH_EXITING : COH_OUT, longint'(cycle));
    end
    coh_state[PORT] = CS_OUT;
    cl_hn_coh_req <= 1'b0;
    check_model(ihn_model_link_down(PORT, longint'(cycle)), $sformatf("link down port %0d", PORT));
  endfunction

  // LINK LOSS
  // The acknowledge falls with work outstanding. Dirty lines are lost with it, and so are the
  // writes and atomics whose data the home may cancel and the dirty snoop data it may give up,
  // so the model accepts any written value for those lines until the test starts their next
  // epoch.
  function automatic void drop_link();
    for (int i = 0; i < pool_line.size(); i++) begin
      if (line_state[PORT][i] == LS_M || line_state[PORT][i] == LS_WB ||
          (busy[i] >= 0 && reqs[busy[i]].kind inside {K_WRITE_BACK, K_WRITE_FULL, K_WRITE_PARTIAL,
                                                      K_ATOMIC})) begin
        ihn_model_drop_line(i);
        dropped_lines.push_back(i);
      end
    end
    forced_drop = 1'b1;
    discard();
    for (int i = 0; i < pool_line.size(); i++) begin
      if (ihn_model_line_dropped(i) != 0 && !(i inside {dropped_lines})) dropped_lines.push_back(i);
    end
    need_req_low = 1'b1;
    cl_hn_link_ack <= 1'b0;
    link_state = LK_DOWN;
    link_up[PORT] = 1'b0;
    cfg_drop_link[PORT] = 1'b0;
    link_drop_cycle[PORT] = longint'(cycle) + 1;
  endfunction

  // STRAY DATA BEATS
  // A home tag is owed while a snoop of it waits here or its answer or data waits to be sent
  function automatic bit htag_owed(int htag);
    foreach (snp_buf[i]) if (int'(snp_buf[i].msg.htag) == htag) return 1'b1;
    foreach (out_rsp[i]) if (int'(out_rsp[i].htag) == htag) return 1'b1;
    foreach (out_dat[i]) if (int'(out_dat[i].htag) == htag) return 1'b1;
    foreach (late_dat[i]) if (int'(late_dat[i].beats[0].htag) == htag) return 1'b1;
    return 1'b0;
  endfunction

  // REQUEST CREATION
  function automatic int new_request(kind_e kind, int index);
    int txn;
    if (free_txn.size() == 0) begin
      fail($sformatf("port %0d: out of transaction ids", PORT));
      return -1;
    end
    txn = free_txn.pop_front();
    txn_dropped[txn] = -1;
    reqs[txn] = '{
        valid: 1'b1,
        kind: kind,
        index: index,
        qos: pick_qos(),
        sent: 1'b0,
        granted: 1'b0,
        retried: 1'b0,
        retry_slice: 0,
        answered: 1'b0,
        got_go: 1'b0,
        got_data: 1'b0,
        got_comp: 1'b0,
        amo: '{amo: AMO_SWAP, size: 3, offset: 0, operand: 0},
        write_id: 0,
        write_mask: 0,
        cancel: 1'b0,
        err: 1'b0,
        wb_id: 0,
        beat_seen: '{1'b0, 1'b0},
        beat_data: '{'0, '0},
        beat_state: 0,
        beat_htag: 0,
        issue_cycle: longint'(cycle),
        first_send: -1,
        last_send: -1
    };
    busy[index] = txn;
    outstanding[PORT]++;
    stat_requests[PORT]++;
    send_q.push_back(txn);
    check_model(ihn_model_req(PORT, txn, native_op(kind), index, reqs[txn].qos, 0, longint'(cycle)),
                $sformatf("request %s %s", kind.name(), where(txn)));
    return txn;
  endfunction

  function automatic void finish_request(int txn);
    busy[reqs[txn].index] = -1;
    reqs[txn].valid = 1'b0;
    free_txn.push_back(txn);
    outstanding[PORT]--;
  endfunction

  // Clean lines go silently where the port's table allows it, else with an EVICT
  function automatic void evict_line(int index, bit force_message);
    line_state_e state;
    state = line_state[PORT][index];
    if (state == LS_M) begin
      reqs[new_request(K_WRITE_BACK, index)].wb_id = line_id[PORT][index];
      set_line(PORT, index, LS_WB);
    end else if (state == LS_S || state == LS_E) begin
      set_line(PORT, index, LS_I);
      if (!force_message && cfg_silent_evict[PORT] && $urandom_range(99) < cfg_silent_percent) begin
        stat_silent++;
      end else begin
        void'(new_request(K_EVICT, index));
      end
    end
  endfunction

  function automatic void do_store(int index);
    int unsigned id;
    id = new_id();
    line_id[PORT][index] = id;
    set_line(PORT, index, LS_M);
    stat_stores++;
    check_model(ihn_model_store(PORT, index, id, longint'(cycle)),
                $sformatf("store by port %0d to line 0x%0h", PORT, pool_line[index]));
  endfunction

  function automatic void do_load(int index);
    stat_loads++;
    ihn_model_load(PORT, index, line_id[PORT][index], longint'(cycle));
  endfunction

  // One directed operation; returns 0 while it has to wait
  function automatic bit run_directed(directed_t command);
    line_state_e state;
    state = line_state[PORT][command.index];
    if (busy[command.index] >= 0) begin
      return 1'b0;
    end
    case (command.op)
      D_READ_SHARED: void'(new_request(K_READ_SHARED, command.index));
      D_READ_UNIQUE: void'(new_request(K_READ_UNIQUE, command.index));
      D_READ_ONCE: void'(new_request(K_READ_ONCE, command.index));
      D_UPGRADE: begin
        if (IS_MEI || state != LS_S) begin
          fail($sformatf("port %0d: directed upgrade needs a MESI line in S", PORT));
        end else begin
          void'(new_request(K_UPGRADE, command.index));
        end
      end
      D_WRITE_BACK, D_EVICT: evict_line(command.index, 1'b1);
      D_SILENT_DROP: begin
        if (state == LS_S || state == LS_E) begin
          set_line(PORT, command.index, LS_I);
          stat_silent++;
        end
      end
      D_STORE: begin
        if (state == LS_E || state == LS_M) begin
          do_store(command.index);
        end else begin
          fail($sformatf("port %0d: directed store to a line in %s", PORT, state.name()));
        end
      end
      D_LOAD: begin
        if (state != LS_I && state != LS_WB) begin
          do_load(command.index);
        end
      end
      D_WRITE_FULL: void'(new_noncaching(K_WRITE_FULL, command.index));
      D_WRITE_PARTIAL: void'(new_noncaching(K_WRITE_PARTIAL, command.index));
      D_ATOMIC: void'(new_noncaching(K_ATOMIC, command.index));
      D_CLEAN_SHARED: void'(new_noncaching(K_CLEAN_SHARED, command.index));
      D_CLEAN_INVALID: void'(new_noncaching(K_CLEAN_INVALID, command.index));
      D_MAKE_INVALID: void'(new_noncaching(K_MAKE_INVALID, command.index));
      default: ;
    endcase
    return 1'b1;
  endfunction

  function automatic int pick_weighted(int unsigned weights[$]);
    int unsigned total;
    int unsigned roll;
    total = 0;
    foreach (weights[i]) total += weights[i];
    if (total == 0) begin
      return -1;
    end
    roll = $urandom_range(total - 1);
    foreach (weights[i]) begin
      if (roll < weights[i]) begin
        return i;
      end
      roll -= weights[i];
    end
    return -1;
  endfunction

  function automatic void random_traffic();
    int          index;
    int          choice;
    line_state_e state;
    index = pick_index();
    if (busy[index] >= 0) begin
      return;
    end
    state = line_state[PORT][index];
    case (state)
      LS_I: begin
        if (valid_lines[PORT] >= cfg_capacity) begin
          return;
        end
        if (cfg_noncaching) begin
          choice = pick_weighted('{w_read_shared, w_read_unique, w_read_once, w_write_full,
                                   w_write_partial, w_atomic, w_clean_shared, w_clean_invalid,
                                   w_make_invalid});
        end else begin
          choice = pick_weighted('{w_read_shared, w_read_unique, w_read_once});
        end
        case (choice)
          0: void'(new_request(K_READ_SHARED, index));
          1: void'(new_request(K_READ_UNIQUE, index));
          2: void'(new_request(K_READ_ONCE, index));
          3: void'(new_noncaching(K_WRITE_FULL, index));
          4: void'(new_noncaching(K_WRITE_PARTIAL, index));
          5: void'(new_noncaching(K_ATOMIC, index));
          6: void'(new_noncaching(K_CLEAN_SHARED, index));
          7: void'(new_noncaching(K_CLEAN_INVALID, index));
          8: void'(new_noncaching(K_MAKE_INVALID, index));
          default: ;
        endcase
      end
      LS_S: begin
        choice = pick_weighted('{w_load, IS_MEI ? 0 : w_upgrade, w_evict});
        case (choice)
          0: do_load(index);
          1: void'(new_request(K_UPGRADE, index));
          2: evict_line(index, 1'b0);
          default: ;
        endcase
      end
      LS_E: begin
        choice = pick_weighted('{w_load, w_store, w_evict});
        case (choice)
          0: do_load(index);
          1: do_store(index);
          2: evict_line(index, 1'b0);
          default: ;
        endcase
      end
      LS_M: begin
        choice = pick_weighted('{w_load, w_store, w_write_back});
        case (choice)
          0: do_load(index);
          1: do_store(index);
          2: evict_line(index, 1'b0);
          default: ;
        endcase
      end
      default: ;
    endcase
    if (valid_lines[PORT] > cfg_capacity) begin
      index = $urandom_range(pool_line.size() - 1);
      if (busy[index] < 0) begin
        evict_line(index, 1'b0);
      end
    end
  endfunction

  // NON-CACHING WRITES, ATOMICS AND MAINTENANCE
  function automatic longint unsigned random_operand();
    case ($urandom_range(7))
      0: return 64'h8000_0000_0000_0000;
      1: return 64'h7FFF_FFFF_FFFF_FFFF;
      2: return '1;
      3: return 64'h0000_0000_8000_0000;
      4: return 64'h0000_0000_7FFF_FFFF;
      5: return 64'(1);
      default: return {$urandom(), $urandom()};
    endcase
  endfunction

  function automatic longint unsigned random_mask();
    longint unsigned mask;
    mask = {$urandom(), $urandom()};
    case ($urandom_range(3))
      0: mask[63:32] = '0;  // second beat with no byte enable
      1: mask[31:0] = '0;
      default: ;
    endcase
    return mask;
  endfunction

  // Writes and atomics only to lines the port does not hold; maintenance only after its
  // own copy is clean (CLEAN_SHARED) or gone (the others)
  function automatic int new_noncaching(kind_e kind, int index);
    int txn;
    line_state_e state;
    state = line_state[PORT][index];
    if (state != LS_I && !(kind == K_CLEAN_SHARED && state inside {LS_S, LS_E})) begin
      fail($sformatf("port %0d: %s to line 0x%0h held in %s", PORT, kind.name(), pool_line[index],
                     state.name()));
      return -1;
    end
    txn = new_request(kind, index);
    if (txn < 0) return txn;
    case (kind)
      K_WRITE_FULL, K_WRITE_PARTIAL: begin
        reqs[txn].write_id = new_id();
        if (kind == K_WRITE_FULL) reqs[txn].write_mask = '1;
        else if (write_masks[PORT].size() != 0) reqs[txn].write_mask = write_masks[PORT].pop_front();
        else reqs[txn].write_mask = random_mask();
        ihn_model_write_args(PORT, txn, reqs[txn].write_id, reqs[txn].write_mask);
      end
      K_ATOMIC: begin
        if (amo_args[PORT].size() != 0) begin
          reqs[txn].amo = amo_args[PORT].pop_front();
        end else begin
          reqs[txn].amo.amo = amo_e'($urandom_range(8));
          reqs[txn].amo.size = $urandom_range(3, 2);
          reqs[txn].amo.offset = $urandom_range(63) & ~((1 << reqs[txn].amo.size) - 1);
          reqs[txn].amo.operand = random_operand();
        end
        ihn_model_amo_args(PORT, txn, int'(reqs[txn].amo.amo), reqs[txn].amo.size,
                           reqs[txn].amo.offset, reqs[txn].amo.operand);
      end
      default: ;
    endcase
    return txn;
  endfunction

  function automatic void take_atomic_data(int txn, native_dat_msg_t msg, int unsigned id);
    if (reqs[txn].got_data) fail($sformatf("second old line for an atomic, %s", where(txn)));
    reqs[txn].got_data = 1'b1;
    amo_old[PORT] = ihn_model_operand(reqs[txn].index, id, reqs[txn].amo.size, reqs[txn].amo.offset);
    out_rsp.push_back('{
        kind: RSPI_COMP_ACK,
        htag: msg.htag,
        had_line: 1'b0,
        data: 1'b0,
        dirty: 1'b0,
        keep: 1'b0
    });
    stat_grants[PORT]++;
    last_grant_cycle[PORT] = longint'(cycle);
    if (reqs[txn].got_comp) finish_request(txn);
  endfunction

  // Write data after GO; bytes without an enable carry noise, which the home must ignore
  function automatic void take_noncaching_go(int txn, native_rsp_msg_t msg);
    logic [2*DATA_W-1:0] line_data;
    logic [2*BYTE_EN_W-1:0] enables;
    if (reqs[txn].got_go) begin
      fail($sformatf("second go-ahead, %s", where(txn)));
      return;
    end
    check_model(ihn_model_rsp(PORT, txn, int'(msg.kind), int'(msg.htag), 0, 0, 0, longint'(cycle)),
                $sformatf("go-ahead %s", where(txn)));
    reqs[txn].got_go = 1'b1;
    line_data = {{$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
                  $urandom()},
                 {$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom(),
                  $urandom()}};
    if (reqs[txn].kind == K_ATOMIC) begin
      int width;
      width = 1 << reqs[txn].amo.size;
      enables = '0;
      for (int b = 0; b < width; b++) begin
        line_data[(reqs[txn].amo.offset + b)*8+:8] = reqs[txn].amo.operand[b*8+:8];
        enables[reqs[txn].amo.offset+b] = 1'b1;
      end
    end else begin
      logic [2*DATA_W-1:0] written;
      written = {pattern_beat(pool_line[reqs[txn].index], reqs[txn].write_id, 1),
                 pattern_beat(pool_line[reqs[txn].index], reqs[txn].write_id, 0)};
      enables = reqs[txn].write_mask;
      for (int b = 0; b < 2 * BYTE_EN_W; b++) begin
        if (enables[b]) line_data[b*8+:8] = written[b*8+:8];
      end
    end
    for (int beat = 0; beat < 2; beat++) begin
      out_dat.push_back('{
          kind: DATI_WRITE,
          htag: msg.htag,
          beat: beat[0],
          dirty: 1'b1,
          cancel: 1'b0,
          byte_en: enables[beat*BYTE_EN_W+:BYTE_EN_W],
          data: line_data[beat*DATA_W+:DATA_W]
      });
    end
  endfunction

  function automatic void take_noncaching_comp(int txn, native_rsp_msg_t msg);
    if (reqs[txn].kind inside {K_CLEAN_SHARED, K_CLEAN_INVALID, K_MAKE_INVALID}) begin
      bit ok;
      int unsigned memory_id;
      memory_id = mem_line_value(pool_line[reqs[txn].index], ok);
      check_model(ihn_model_comp(PORT, txn, ok ? memory_id : 32'hFFFF_FFFF, longint'(cycle)),
                  $sformatf("completion %s", where(txn)));
    end else begin
      if (!reqs[txn].got_go) begin
        fail($sformatf("completion of a %s before its go-ahead, %s", reqs[txn].kind.name(),
                       where(txn)));
      end
      check_model(ihn_model_rsp(PORT, txn, int'(msg.kind), int'(msg.htag), 0, 0, 0,
                                longint'(cycle)), $sformatf("completion %s", where(txn)));
    end
    last_grant_cycle[PORT] = longint'(cycle);

    // COMP of an atomic waits for the COMP_ACK of its old line, so it never comes first. After
    // such a fault the request stays open until the old line arrives.
    if (reqs[txn].kind == K_ATOMIC && !reqs[txn].got_data) begin
      fail($sformatf("completion of an ATOMIC before its old line, %s", where(txn)));
      reqs[txn].got_comp = 1'b1;
      return;
    end
    finish_request(txn);
  endfunction

  // SNOOPS
  function automatic void answer_snoop(native_snp_msg_t msg);
    line_addr_t  line;
    int          index;
    int          op;
    line_state_e state;
    line_state_e next;
    bit          had;
    bit          data;
    bit          dirty;
    bit          keep;
    bit          wire_keep;
    bit          wire_dirty;
    bit          wire_data;
    bit          invalidate;
    bit          clean;
    bit          to_shared;
    int unsigned id;
    line = line_of(msg.addr);
    if (msg.addr[LINE_OFFSET_W-1:0] != '0) begin
      fail($sformatf("port %0d: snoop address 0x%0h not line aligned", PORT, msg.addr));
    end
    if (!pool_index.exists(line)) begin
      fail($sformatf("port %0d: snoop to line 0x%0h outside the address pool", PORT, line));
      out_rsp.push_back('{
          kind: RSPI_SNP_RESP,
          htag: msg.htag,
          had_line: 1'b0,
          data: 1'b0,
          dirty: 1'b0,
          keep: 1'b0
      });
      return;
    end
    index = pool_index[line];
    op = int'(msg.opcode);
    state = line_state[PORT][index];
    id = line_id[PORT][index];

    // Native meaning
    if (IS_MEI) begin
      invalidate = (op == MEI_SNP_INV_DATA) || (op == MEI_SNP_INV);
      clean = (op == MEI_SNP_CLEAN);
      to_shared = 1'b0;
      if (op > MEI_SNP_INV) begin
        fail($sformatf("port %0d: unknown MEI snoop opcode %0d", PORT, op));
      end
    end else begin
      invalidate = (op == MESI_SNP_INV_DATA) || (op == MESI_SNP_INV);
      clean = (op == MESI_SNP_CLEAN);
      to_shared = (op == MESI_SNP_TO_S);
    end
    had = (state != LS_I);
    data = 1'b0;
    dirty = 1'b0;
    next = state;
    case (state)
      LS_S: begin
        if (invalidate) next = LS_I;
      end
      LS_E, LS_M: begin
        if (!((IS_MEI && op == MEI_SNP_INV) || (!IS_MEI && op == MESI_SNP_INV))) begin
          data  = 1'b1;
          dirty = (state == LS_M);
        end
        if (invalidate) next = LS_I;
        else if (clean) next = LS_E;
        else if (to_shared) next = LS_S;
      end
      LS_WB: begin
        // A write-back overtaken by a snoop gives up its data and is cancelled
        data = !((IS_MEI && op == MEI_SNP_INV) || (!IS_MEI && op == MESI_SNP_INV));
        dirty = data;
        next = LS_I;
        if (busy[index] >= 0) begin
          reqs[busy[index]].cancel = 1'b1;
        end
        stat_cancels++;
      end
      default: ;
    endcase
    keep = (next != LS_I);
    set_line(PORT, index, next);
    wire_keep = keep;
    wire_dirty = dirty;
    wire_data = data;
    if (cfg_bad_snoop_percent[PORT] != 0 && $urandom_range(99) < cfg_bad_snoop_percent[PORT]) begin
      if (cfg_bad_snoop_data && had && !data && (op == (IS_MEI ? MEI_SNP_INV : MESI_SNP_INV))) begin
        wire_data = 1'b1;
        bad_snoop_data[PORT]++;
      end else if (invalidate && !keep) begin
        wire_keep = 1'b1;
      end else if (!data) begin
        wire_dirty = 1'b1;
      end
      if (wire_keep != keep || wire_dirty != dirty || wire_data != data) begin
        if (bad_snoop_sent[PORT] == 0) bad_snoop_first_htag[PORT] = int'(msg.htag);
        bad_snoop_sent[PORT]++;
      end
    end
    out_rsp.push_back('{
        kind: RSPI_SNP_RESP,
        htag: msg.htag,
        had_line: had,
        data: wire_data,
        dirty: wire_dirty,
        keep: wire_keep
    });
    if (wire_data && !data && cfg_late_bad_data[PORT] != 0) begin
      late_dat_t late;
      for (int beat = 0; beat < 2; beat++) begin
        late.beats[beat] = '{
            kind: DATI_SNOOP,
            htag: msg.htag,
            beat: beat[0],
            dirty: 1'b0,
            cancel: 1'b0,
            byte_en: '1,
            data: value_beat(line, id, beat)
        };
      end
      late.due = longint'(cycle) + longint'(cfg_late_bad_data[PORT]);
      late.reused = 1'b0;
      late_dat.push_back(late);
    end else if (wire_data) begin
      for (int beat = 0; beat < 2; beat++) begin
        out_dat.push_back('{
            kind: DATI_SNOOP,
            htag: msg.htag,
            beat: beat[0],
            dirty: dirty,
            cancel: 1'b0,
            byte_en: '1,
            data: value_beat(line, id, beat)
        });
      end
    end
    stat_snoops[PORT]++;
    check_model(ihn_model_snoop(PORT, op, index, int'(msg.htag), had, data, dirty, keep, id,
                                longint'(cycle)),
                $sformatf("snoop %0d to port %0d line 0x%0h htag 0x%0h", op, PORT, line, msg.htag));
  endfunction

  // RESPONSES FROM THE HOME
  function automatic void record_wait(int txn);
    int unsigned wait_cycles;
    if (reqs[txn].answered || reqs[txn].first_send < 0) begin
      return;
    end
    reqs[txn].answered = 1'b1;
    wait_cycles = int'(reqs[txn].last_send - reqs[txn].first_send);
    if (measure) begin
      stat_wait_count[reqs[txn].qos]++;
      stat_wait_sum[reqs[txn].qos] += wait_cycles;
      if (wait_cycles > stat_wait_max[reqs[txn].qos]) begin
        stat_wait_max[reqs[txn].qos] = wait_cycles;
      end
    end
  endfunction

  function automatic bit known_txn(int txn, string what);
    if (!reqs[txn].valid || !reqs[txn].sent) begin
      fail($sformatf("port %0d: %s for txn %0d, which has no request outstanding%s", PORT, what, txn,
                     txn_dropped[txn] >= 0 ? $sformatf(", discarded when the link went down in cycle %0d",
                                                       txn_dropped[txn]) : ""));
      return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic void take_rsp(native_rsp_msg_t msg);
    int          txn;
    int          htag;
    line_state_e next;
    bit          ok;
    txn  = int'(msg.txn);
    htag = int'(msg.htag);
    case (msg.kind)
      RSPO_GRANT: begin
        if (!known_txn(txn, "dataless grant")) return;
        record_wait(txn);
        check_model(ihn_model_rsp(PORT, txn, int'(msg.kind), htag, int'(msg.state), 0, 0,
                                  longint'(cycle)), $sformatf("dataless grant %s", where(txn)));
        next = native_to_line(int'(msg.state), ok);
        if (reqs[txn].kind != K_UPGRADE) begin
          fail($sformatf("dataless grant to a %s request, %s", reqs[txn].kind.name(), where(txn)));
        end else if (line_state[PORT][reqs[txn].index] != LS_S) begin
          fail($sformatf("dataless grant for a line held in %s, %s",
                         line_state[PORT][reqs[txn].index].name(), where(txn)));
        end else if (!ok || !(next == LS_E || next == LS_M)) begin
          fail($sformatf("dataless grant of native state %0d, %s", msg.state, where(txn)));
        end else begin
          set_line(PORT, reqs[txn].index, next);
        end
        out_rsp.push_back('{
            kind: RSPI_COMP_ACK,
            htag: msg.htag,
            had_line: 1'b0,
            data: 1'b0,
            dirty: 1'b0,
            keep: 1'b0
        });
        stat_grants[PORT]++;
        stat_dataless[PORT]++;
        last_grant_cycle[PORT] = longint'(cycle);
        finish_request(txn);
      end
      RSPO_GO: begin
        if (!known_txn(txn, "write go-ahead")) return;
        record_wait(txn);
        if (reqs[txn].kind inside {K_WRITE_FULL, K_WRITE_PARTIAL, K_ATOMIC}) begin
          take_noncaching_go(txn, msg);
          return;
        end
        if (reqs[txn].kind != K_WRITE_BACK || reqs[txn].got_go) begin
          fail($sformatf("go-ahead for a %s request, %s", reqs[txn].kind.name(), where(txn)));
          return;
        end
        check_model(ihn_model_rsp(PORT, txn, int'(msg.kind), htag, 0, 0, 0, longint'(cycle)),
                    $sformatf("go-ahead %s", where(txn)));
        reqs[txn].got_go = 1'b1;
        for (int beat = 0; beat < 2; beat++) begin
          out_dat.push_back('{
              kind: DATI_WRITE,
              htag: msg.htag,
              beat: beat[0],
              dirty: 1'b1,
              cancel: reqs[txn].cancel,
              byte_en: '1,
              data: value_beat(pool_line[reqs[txn].index], reqs[txn].wb_id, beat)
          });
        end
        check_model(ihn_model_wb_data(PORT, txn, reqs[txn].cancel, reqs[txn].wb_id,
                                      longint'(cycle)), $sformatf("write-back data %s", where(txn)));
        if (line_state[PORT][reqs[txn].index] == LS_WB) begin
          set_line(PORT, reqs[txn].index, LS_I);
        end
      end
      RSPO_COMP: begin
        if (!known_txn(txn, "completion")) return;
        record_wait(txn);
        if (reqs[txn].kind >= K_WRITE_FULL) begin
          take_noncaching_comp(txn, msg);
          return;
        end
        if (!(reqs[txn].kind == K_EVICT || (reqs[txn].kind == K_WRITE_BACK && reqs[txn].got_go))) begin
          fail($sformatf("completion for a %s request%s, %s", reqs[txn].kind.name(),
                         reqs[txn].kind == K_WRITE_BACK ? " before its go-ahead" : "", where(txn)));
          return;
        end
        check_model(ihn_model_rsp(PORT, txn, int'(msg.kind), htag, 0, 0, 0, longint'(cycle)),
                    $sformatf("completion %s", where(txn)));
        last_grant_cycle[PORT] = longint'(cycle);
        finish_request(txn);
      end
      RSPO_RETRY: begin
        if (!known_txn(txn, "retry")) return;
        if (reqs[txn].granted) begin
          fail($sformatf("request sent on a credit grant was retried again, %s", where(txn)));
        end
        if (reqs[txn].retried) begin
          fail($sformatf("second retry while waiting for a credit grant, %s", where(txn)));
        end
        if (int'(msg.qos) != reqs[txn].qos) begin
          fail($sformatf("retry names class %0d for a class %0d request, %s", msg.qos,
                         reqs[txn].qos, where(txn)));
        end
        if (msg.slice != slice_of(pool_line[reqs[txn].index])) begin
          fail($sformatf("retry names slice %0d, line maps to slice %0d, %s", msg.slice,
                         slice_of(pool_line[reqs[txn].index]), where(txn)));
        end
        reqs[txn].retried = 1'b1;
        reqs[txn].retry_slice = int'(msg.slice);
        stat_retries[PORT]++;
        counted_retries[PORT]++;
        check_model(ihn_model_rsp(PORT, txn, int'(msg.kind), htag, 0, int'(msg.slice),
                                  int'(msg.qos), longint'(cycle)), $sformatf("retry %s", where(txn)));
      end
      RSPO_CREDIT: begin
        int chosen;
        longint oldest;
        chosen = -1;
        oldest = 0;
        for (int t = 0; t < NUM_TXN; t++) begin
          if (reqs[t].valid && reqs[t].retried && reqs[t].retry_slice == int'(msg.slice) &&
              reqs[t].qos == int'(msg.qos) && (chosen < 0 || reqs[t].last_send < oldest)) begin
            chosen = t;
            oldest = reqs[t].last_send;
          end
        end
        if (chosen < 0) begin
          fail($sformatf("port %0d: credit grant for slice %0d class %0d with no retried request",
                         PORT, msg.slice, msg.qos));
        end else begin
          reqs[chosen].retried = 1'b0;
          reqs[chosen].granted = 1'b1;
          resend_q.push_back(chosen);
        end
      end
      RSPO_ERR: begin
        if (!known_txn(txn, "error response")) return;
        if (!expect_err[PORT]) begin
          fail($sformatf("request refused with ERR, %s", where(txn)));
        end
        check_model(ihn_model_rsp(PORT, txn, int'(msg.kind), htag, 0, 0, 0, longint'(cycle)),
                    $sformatf("error response %s", where(txn)));
        finish_request(txn);
      end
      default: fail($sformatf("port %0d: unknown response kind %0d", PORT, msg.kind));
    endcase
  endfunction

  function automatic void take_dat(native_dat_msg_t msg);
    int          txn;
    int          beat;
    int unsigned id;
    bit          pattern_ok;
    bit          ok;
    line_state_e next;
    line_addr_t  line;
    txn  = int'(msg.txn);
    beat = int'(msg.beat);
    if (!known_txn(txn, "data")) return;
    if (!(reqs[txn].kind inside {K_READ_SHARED, K_READ_UNIQUE, K_READ_ONCE, K_UPGRADE, K_ATOMIC})) begin
      fail($sformatf("data for a %s request, %s", reqs[txn].kind.name(), where(txn)));
      return;
    end
    if (reqs[txn].beat_seen[beat]) begin
      fail($sformatf("beat %0d received twice, %s", beat, where(txn)));
    end
    if (reqs[txn].beat_seen[1-beat] && (reqs[txn].beat_state != int'(msg.state) ||
                                        reqs[txn].beat_htag != int'(msg.htag))) begin
      fail($sformatf("beats disagree on state or home tag, %s", where(txn)));
    end
    record_wait(txn);
    reqs[txn].beat_seen[beat] = 1'b1;
    reqs[txn].beat_data[beat] = msg.data;
    reqs[txn].beat_state = int'(msg.state);
    reqs[txn].beat_htag = int'(msg.htag);
    if (msg.err) begin
      reqs[txn].err = 1'b1;
    end else if (reqs[txn].beat_seen[1-beat] && reqs[txn].err) begin
      fail($sformatf("error flag on one beat only, %s", where(txn)));
    end
    if (!(reqs[txn].beat_seen[0] && reqs[txn].beat_seen[1])) begin
      return;
    end

    line = pool_line[reqs[txn].index];
    id = line_value_id(line, reqs[txn].beat_data[0], reqs[txn].beat_data[1]);
    pattern_ok = (id != 32'hFFFF_FFFF);
    if (!pattern_ok) begin
      fail($sformatf("corrupt line data, %s: beat0 %h", where(txn), reqs[txn].beat_data[0]));
    end
    check_model(ihn_model_data(PORT, txn, int'(msg.htag), int'(msg.state), int'(reqs[txn].err),
                               pattern_ok ? id : 32'hFFFF_FFFF, longint'(cycle)),
                $sformatf("read data %s", where(txn)));
    if (reqs[txn].kind == K_ATOMIC) begin
      if (reqs[txn].err) stat_err_data[PORT]++;
      take_atomic_data(txn, msg, id);
      return;
    end
    next = native_to_line(int'(msg.state), ok);
    if (!ok) begin
      fail($sformatf("native grant state %0d unknown, %s", msg.state, where(txn)));
      next = LS_I;
    end
    if (next != LS_I) begin
      line_id[PORT][reqs[txn].index] = id;
      set_line(PORT, reqs[txn].index, next);
    end
    if (next != LS_I || cfg_ack_grant_i) begin
      out_rsp.push_back('{
          kind: RSPI_COMP_ACK,
          htag: msg.htag,
          had_line: 1'b0,
          data: 1'b0,
          dirty: 1'b0,
          keep: 1'b0
      });
    end
    if (measure && reqs[txn].first_send >= 0) begin
      int unsigned latency;
      latency = int'(longint'(cycle) - reqs[txn].first_send);
      stat_latency_sum += latency;
      stat_latency_count++;
      if (latency > stat_latency_max) stat_latency_max = latency;
    end
    line_grant_cycle[reqs[txn].index] = longint'(cycle);
    if (reqs[txn].kind == K_UPGRADE) stat_upgrade_data[PORT]++;
    if (reqs[txn].err) stat_err_data[PORT]++;
    stat_grants[PORT]++;
    last_grant_cycle[PORT] = longint'(cycle);
    finish_request(txn);
  endfunction

  // CYCLE
  always @(posedge clk) begin
    logic link_req;
    logic coh_ack;
    if (!seeded) begin
      // Every cluster draws its own sequence, or they would all pick the same lines
      void'($urandom($urandom() ^ (PORT * 32'h9E37_79B9)));
      seeded = 1'b1;
    end
    ensure_pool();
    link_req = (hn_cl_link_req === 1'b1);
    coh_ack  = (hn_cl_coh_ack === 1'b1);
    cl_hn_req_valid  <= 1'b0;
    cl_hn_rsp_valid  <= 1'b0;
    cl_hn_dat_valid  <= 1'b0;
    cl_hn_snp_credit <= 1'b0;
    cl_hn_rsp_credit <= 1'b0;
    cl_hn_dat_credit <= 1'b0;

    // Link handshake
    if (link_req && !link_req_prev && cl_hn_link_ack) begin
      fail($sformatf("port %0d: link request rose while the acknowledge was still high", PORT));
    end
    if (!link_req && link_req_prev && cl_hn_link_ack && !home_in_reset) begin
      fail($sformatf("port %0d: link request fell out of reset while the acknowledge was high", PORT));
    end
    link_req_prev = link_req;
    if (!link_req) need_req_low = 1'b0;
    case (link_state)
      LK_DOWN: begin
        if (link_req && cfg_want_link[PORT] && !need_req_low) begin
          link_delay = $urandom_range(cfg_link_delay_max);
          link_state = LK_RAISE;
        end
      end
      LK_RAISE: begin
        if (!link_req) begin
          link_state = LK_DOWN;
        end else if (link_delay == 0) begin
          cl_hn_link_ack <= 1'b1;
          link_state = LK_UP;
          credit_start = longint'(cycle) + 1 + cfg_credit_start;
          for (int ch = 0; ch < 3; ch++) begin
            int unsigned depth;
            depth = (ch == CH_SNP) ? cfg_snp_depth : (ch == CH_RSP) ? cfg_rsp_depth : cfg_dat_depth;
            for (int i = 0; i < depth; i++) owed[ch].push_back(credit_start);
          end
          link_up[PORT] = 1'b1;
          link_up_cycle[PORT] = longint'(cycle) + 1;
          if (forced_drop) begin
            forced_drop = 1'b0;
            ihn_model_coh(PORT, COH_OUT, longint'(cycle));
          end
          coh_allowed = longint'(cycle) + 1 + $urandom_range(cfg_coh_delay_max, cfg_coh_delay_min);
          first_credit_cycle[PORT] = -1;
          first_send_cycle[PORT] = -1;
          eager_pending = cfg_eager_first;
        end else begin
          link_delay--;
        end
      end
      LK_UP: begin
        if (cfg_drop_link[PORT]) begin
          drop_link();
        end else if (!link_req) begin
          discard();
          cl_hn_link_ack <= 1'b0;
          link_state = LK_DOWN;
          link_up[PORT] = 1'b0;
        end else if (!cfg_want_link[PORT] && coh == CS_OUT && outstanding[PORT] == 0 &&
                     send_q.size() == 0 && out_rsp.size() == 0 && out_dat.size() == 0 &&
                     snp_buf.size() == 0 && !cl_hn_coh_req) begin
          // Power-off of the cluster alone: nothing outstanding, outside the domain
          discard();
          need_req_low = 1'b1;
          cl_hn_link_ack <= 1'b0;
          link_state = LK_DOWN;
          link_up[PORT] = 1'b0;
        end
      end
      default: ;
    endcase

    if (link_state == LK_UP && cl_hn_link_ack) begin
      // Credits from the home
      if (tx_credit_req > HOME_CREDITS || tx_credit_rsp > HOME_CREDITS ||
          tx_credit_dat > HOME_CREDITS) begin
        fail($sformatf("port %0d: the home granted more than %0d credits on a channel", PORT,
                       HOME_CREDITS));
      end
      if (hn_cl_req_credit === 1'b1) begin
        tx_credit_req++;
        if (first_credit_cycle[PORT] < 0) first_credit_cycle[PORT] = longint'(cycle);
      end
      if (hn_cl_rsp_credit === 1'b1) tx_credit_rsp++;
      if (hn_cl_dat_credit === 1'b1) tx_credit_dat++;

      // Messages from the home
      if (hn_cl_snp_valid === 1'b1) begin
        if (rx_granted[CH_SNP] == 0) fail($sformatf("port %0d: snoop sent without a credit", PORT));
        else rx_granted[CH_SNP]--;
        snp_buf.push_back('{
            msg: hn_cl_snp,
            ready: longint'(cycle) + $urandom_range(cfg_snoop_delay_max) + snoop_hold[PORT]
        });
        snoops_seen[PORT]++;
        for (int i = late_dat.size() - 1; i >= 0; i--) begin
          if (late_dat[i].beats[0].htag == hn_cl_snp.htag) begin
            late_dat[i].due = longint'(cycle);
            late_dat[i].reused = 1'b1;
            late_bad_reused[PORT]++;
            if (late_bad_reused[PORT] <= 4) begin
              $display("cycle %0d: port %0d: snoop of htag 0x%02h while the late beats of its last answer are held",
                       cycle, PORT, hn_cl_snp.htag);
            end
          end
        end
        last_snoop_cycle[PORT] = longint'(cycle);
        last_snoop_htag[PORT] = int'(hn_cl_snp.htag);
        if (pool_index.exists(line_of(hn_cl_snp.addr))) begin
          last_snoop_index[PORT] = pool_index[line_of(hn_cl_snp.addr)];
          snoops_to_line[PORT][last_snoop_index[PORT]]++;
        end
        last_activity = longint'(cycle);
      end
      if (hn_cl_rsp_valid === 1'b1) begin
        if (rx_granted[CH_RSP] == 0) fail($sformatf("port %0d: response sent without a credit", PORT));
        else rx_granted[CH_RSP]--;
        rsp_buf.push_back('{
            msg: hn_cl_rsp,
            ready: longint'(cycle) + $urandom_range(cfg_rx_delay_max) + rsp_hold[PORT]
        });
        last_activity = longint'(cycle);
      end
      if (hn_cl_dat_valid === 1'b1) begin
        if (measure) stat_dat_beats[PORT]++;
        if (rx_granted[CH_DAT] == 0) fail($sformatf("port %0d: data sent without a credit", PORT));
        else rx_granted[CH_DAT]--;
        dat_buf.push_back('{msg: hn_cl_dat, ready: longint'(cycle) + $urandom_range(cfg_rx_delay_max)});
        last_activity = longint'(cycle);
      end
    end else if (link_state != LK_UP && cycle != 0) begin
      // Cycle 0 is the first edge of the first reset, where a random start state of the
      // home is not yet reset in simulation (see the reset check in tb_top)
      // The home sees a dropped acknowledge only at the end of its first low cycle, so a
      // message or credit up to then was sent on a live link and is discarded with the rest
      if ((hn_cl_snp_valid === 1'b1 || hn_cl_rsp_valid === 1'b1 || hn_cl_dat_valid === 1'b1) &&
          !(link_req && longint'(cycle) <= link_drop_cycle[PORT])) begin
        fail($sformatf("port %0d: message from the home while the link is down", PORT));
      end
      if (hn_cl_req_credit === 1'b1 || hn_cl_rsp_credit === 1'b1 || hn_cl_dat_credit === 1'b1) begin
        if (!cl_hn_link_ack && !(link_req && longint'(cycle) <= link_drop_cycle[PORT])) begin
          fail($sformatf("port %0d: credit from the home while the link is down", PORT));
        end
      end
    end

    // Coherence handshake
    if (coh_ack && !coh_ack_prev && !cl_hn_coh_req && cycle != 0) begin
      fail($sformatf("port %0d: coherence acknowledge rose without a request", PORT));
    end
    if (!coh_ack && coh_ack_prev && cl_hn_coh_req && link_req && !home_in_reset) begin
      fail($sformatf("port %0d: coherence acknowledge fell while the request is high", PORT));
    end
    coh_ack_prev = coh_ack;
    if (link_state == LK_UP) begin
      case (coh)
        CS_OUT: begin
          if (cfg_want_coh[PORT] && cfg_want_link[PORT] && !coh_ack &&
              longint'(cycle) >= coh_allowed) begin
            cl_hn_coh_req <= 1'b1;
            coh = CS_ENTERING;
            ihn_model_coh(PORT, COH_ENTERING, longint'(cycle));
          end
        end
        CS_ENTERING: begin
          if (coh_ack) begin
            coh = CS_IN;
            coh_in_cycle[PORT] = longint'(cycle);
            ihn_model_coh(PORT, COH_IN, longint'(cycle));
          end
        end
        CS_IN: begin
          if (!cfg_want_coh[PORT] || !cfg_want_link[PORT]) begin
            coh = CS_CLEANING;
          end
        end
        CS_CLEANING: begin
          if (outstanding[PORT] == 0 && valid_lines[PORT] == 0 && send_q.size() == 0) begin
            cl_hn_coh_req <= 1'b0;
            coh_req_fall_cycle[PORT] = longint'(cycle) + 1;
            coh = CS_EXITING;
            ihn_model_coh(PORT, COH_EXITING, longint'(cycle));
          end
        end
        CS_EXITING: begin
          if (!coh_ack) begin
            coh_ack_fall_cycle[PORT] = longint'(cycle);
            coh = CS_OUT;
            ihn_model_coh(PORT, COH_OUT, longint'(cycle));
          end
        end
        default: ;
      endcase
    end
    coh_state[PORT] = coh;
    pending_snoop_htag[PORT] = (snp_buf.size() != 0) ? int'(snp_buf[0].msg.htag) : -1;

    if (link_state == LK_UP) begin
      // Snoops are answered whatever the cluster's own requests are doing
      if (snp_buf.size() != 0 && snp_buf[0].ready <= longint'(cycle)) begin
        answer_snoop(snp_buf.pop_front().msg);
        last_snoop_answer_cycle[PORT] = longint'(cycle) + 1;
        owed[CH_SNP].push_back(longint'(cycle) + $urandom_range(cfg_credit_delay_max));
      end
      if (rsp_buf.size() != 0 && rsp_buf[0].ready <= longint'(cycle)) begin
        take_rsp(rsp_buf.pop_front().msg);
        owed[CH_RSP].push_back(longint'(cycle) + $urandom_range(cfg_credit_delay_max));
      end
      if (dat_buf.size() != 0 && dat_buf[0].ready <= longint'(cycle)) begin
        take_dat(dat_buf.pop_front().msg);
        owed[CH_DAT].push_back(longint'(cycle) + $urandom_range(cfg_credit_delay_max));
      end

      // New work
      if (coh == CS_IN && eager_pending) begin
        for (int tries = 0; tries < 64 && eager_pending; tries++) begin
          int index;
          index = $urandom_range(pool_line.size() - 1);
          if (busy[index] < 0 && line_state[PORT][index] == LS_I) begin
            void'(new_request(K_READ_SHARED, index));
            eager_pending = 1'b0;
          end
        end
      end
      if (directed[PORT].size() != 0 && coh != CS_CLEANING) begin
        if (run_directed(directed[PORT][0])) begin
          void'(directed[PORT].pop_front());
        end
      end else if (coh == CS_CLEANING && outstanding[PORT] < 32) begin
        for (int i = 0; i < pool_line.size(); i++) begin
          if (busy[i] < 0 && line_state[PORT][i] != LS_I) begin
            evict_line(i, 1'b0);
            break;
          end
        end
      end else if (coh == CS_IN && cfg_stream[PORT] && outstanding[PORT] < cfg_max_outstanding[PORT]) begin
        int index;
        index = int'(cfg_stream_base[PORT] + stream_next % cfg_stream_size[PORT]);
        if (busy[index] < 0) begin
          void'(new_request(K_READ_ONCE, index));
          stream_next++;
        end
      end else if (coh == CS_IN && cfg_traffic[PORT] &&
                   outstanding[PORT] < cfg_max_outstanding[PORT] &&
                   $urandom_range(99) < cfg_issue_percent) begin
        random_traffic();
      end

      // Sends
      if (!hold_requests[PORT] && tx_credit_req != 0 && (resend_q.size() != 0 || send_q.size() != 0)) begin
        int txn;
        txn = (resend_q.size() != 0) ? resend_q.pop_front() : send_q.pop_front();
        if (reqs[txn].valid) begin
          cl_hn_req_valid <= 1'b1;
          cl_hn_req <= '{
              opcode: native_op_t'(native_op(reqs[txn].kind)),
              addr: addr_t'({pool_line[reqs[txn].index],
                             reqs[txn].kind == K_ATOMIC ? 6'(reqs[txn].amo.offset) : 6'b0}),
              txn: txn_t'(txn),
              qos: qos_t'(reqs[txn].qos),
              granted: reqs[txn].granted,
              size: reqs[txn].kind == K_ATOMIC ? 3'(reqs[txn].amo.size) : 3'd6,
              amo: reqs[txn].kind == K_ATOMIC ? reqs[txn].amo.amo : AMO_SWAP
          };
          tx_credit_req--;
          reqs[txn].sent = 1'b1;
          if (reqs[txn].first_send < 0) reqs[txn].first_send = longint'(cycle) + 1;
          reqs[txn].last_send = longint'(cycle) + 1;
          ihn_model_send(PORT, txn, longint'(cycle) + 1);
          if (first_send_cycle[PORT] < 0) first_send_cycle[PORT] = longint'(cycle) + 1;
          last_req_cycle[PORT] = longint'(cycle) + 1;
          last_activity = longint'(cycle);
        end
      end
      if (tx_credit_rsp != 0 && out_rsp.size() != 0) begin
        cl_hn_rsp_valid <= 1'b1;
        cl_hn_rsp <= out_rsp.pop_front();
        tx_credit_rsp--;
      end
      // Held beats go out ahead of any answer to the snoop that released them
      for (int i = 0; i < late_dat.size(); i++) begin
        if (late_dat[i].due <= longint'(cycle)) begin
          if (!late_dat[i].reused) late_bad_timed[PORT]++;
          out_dat.push_back(late_dat[i].beats[0]);
          out_dat.push_back(late_dat[i].beats[1]);
          late_dat.delete(i);
          i--;
        end
      end
      if (tx_credit_dat != 0 && out_dat.size() != 0) begin
        cl_hn_dat_valid <= 1'b1;
        cl_hn_dat <= out_dat.pop_front();
        tx_credit_dat--;
      end else if (tx_credit_dat != 0 && stray_queue[PORT].size() != 0 &&
                   !htag_owed(stray_queue[PORT][0].htag)) begin
        stray_t stray;
        stray = stray_queue[PORT].pop_front();
        cl_hn_dat_valid <= 1'b1;
        cl_hn_dat <= '{
            kind: stray.write ? DATI_WRITE : DATI_SNOOP,
            htag: htag_t'(stray.htag),
            beat: 1'(stray_sent[PORT]),
            dirty: 1'b1,
            cancel: 1'b0,
            byte_en: '1,
            data: pattern_beat(pool_line[stray.index], 32'hBAD0_0000 + stray_sent[PORT], 0)
        };
        tx_credit_dat--;
        if (stray_sent[PORT] == 0) begin
          stray_first_htag[PORT] = stray.htag;
          stray_first_kind[PORT] = stray.write ? int'(DATI_WRITE) : int'(DATI_SNOOP);
        end
        stray_sent[PORT]++;
        last_activity = longint'(cycle);
      end

      // Credit returns, one per channel and cycle
      for (int ch = 0; ch < 3; ch++) begin
        if (owed[ch].size() != 0 && owed[ch][0] <= longint'(cycle) &&
            (ch != CH_DAT || longint'(cycle) >= last_dat_credit + cfg_dat_credit_gap[PORT])) begin
          void'(owed[ch].pop_front());
          if (ch == CH_DAT) last_dat_credit = longint'(cycle);
          rx_granted[ch]++;
          case (ch)
            CH_SNP: cl_hn_snp_credit <= 1'b1;
            CH_RSP: cl_hn_rsp_credit <= 1'b1;
            default: cl_hn_dat_credit <= 1'b1;
          endcase
        end
      end
    end
  end

  // LINK ANSWER AT ONCE
  // The wait state is entered on the falling edge of the request's first cycle, so the next
  // rising edge raises the acknowledge
  always @(negedge clk) begin
    if (cfg_link_ack_at_once[PORT] && link_state == LK_DOWN && hn_cl_link_req === 1'b1 &&
        cfg_want_link[PORT] && !need_req_low) begin
      link_delay = 0;
      link_state = LK_RAISE;
    end
  end

  // Outstanding requests, for a hang report
  function automatic void dump();
    for (int t = 0; t < NUM_TXN; t++) begin
      if (reqs[t].valid) begin
        $display("  port %0d txn %0d %s line 0x%0h sent %0d retried %0d go %0d data %0d comp %0d issued %0d last send %0d",
                 PORT, t, reqs[t].kind.name(), pool_line[reqs[t].index], reqs[t].sent,
                 reqs[t].retried, reqs[t].got_go, reqs[t].got_data, reqs[t].got_comp,
                 reqs[t].issue_cycle, reqs[t].last_send);
      end
    end
    $display("  port %0d link %s coh %s credits req %0d rsp %0d dat %0d queued req %0d rsp %0d dat %0d snoops %0d",
             PORT, link_state.name(), coh.name(), tx_credit_req, tx_credit_rsp, tx_credit_dat,
             send_q.size() + resend_q.size(), out_rsp.size(), out_dat.size(), snp_buf.size());
  endfunction

endmodule
