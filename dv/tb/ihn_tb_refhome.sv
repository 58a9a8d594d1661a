// Behavioural home node written from the interface specification, used to prove the testbench itself.
module ihn_tb_refhome
  import ihn_pkg::*;
  import ihn_tb_pkg::*;
#(
    parameter int unsigned TRACKERS = 6,  // per slice
    parameter int unsigned WAYS = 4       // per set, small so that victims come often
) (
    input  logic                              clk,
    input  logic                              rst_n,
    output cport_vec_t                        hn_cl_link_req,
    input  cport_vec_t                        cl_hn_link_ack,
    input  cport_vec_t                        cl_hn_coh_req,
    output cport_vec_t                        hn_cl_coh_ack,
    input  cport_vec_t                        cl_hn_req_valid,
    input  native_req_t     [NUM_CPORTS-1:0] cl_hn_req,
    output cport_vec_t                        hn_cl_req_credit,
    input  cport_vec_t                        cl_hn_rsp_valid,
    input  rsp_in_t         [NUM_CPORTS-1:0] cl_hn_rsp,
    output cport_vec_t                        hn_cl_rsp_credit,
    input  cport_vec_t                        cl_hn_dat_valid,
    input  dat_in_t         [NUM_CPORTS-1:0] cl_hn_dat,
    output cport_vec_t                        hn_cl_dat_credit,
    output cport_vec_t                        hn_cl_snp_valid,
    output native_snp_msg_t [NUM_CPORTS-1:0] hn_cl_snp,
    input  cport_vec_t                        cl_hn_snp_credit,
    output cport_vec_t                        hn_cl_rsp_valid,
    output native_rsp_msg_t [NUM_CPORTS-1:0] hn_cl_rsp,
    input  cport_vec_t                        cl_hn_rsp_credit,
    output cport_vec_t                        hn_cl_dat_valid,
    output native_dat_msg_t [NUM_CPORTS-1:0] hn_cl_dat,
    input  cport_vec_t                        cl_hn_dat_credit,
    input  logic            [NUM_IOPORTS-1:0] io_hn_aw_valid,
    input  io_ax_t          [NUM_IOPORTS-1:0] io_hn_aw,
    output logic            [NUM_IOPORTS-1:0] hn_io_aw_ready,
    input  logic            [NUM_IOPORTS-1:0] io_hn_w_valid,
    input  io_w_t           [NUM_IOPORTS-1:0] io_hn_w,
    output logic            [NUM_IOPORTS-1:0] hn_io_w_ready,
    output logic            [NUM_IOPORTS-1:0] hn_io_b_valid,
    output io_b_t           [NUM_IOPORTS-1:0] hn_io_b,
    input  logic            [NUM_IOPORTS-1:0] io_hn_b_ready,
    input  logic            [NUM_IOPORTS-1:0] io_hn_ar_valid,
    input  io_ax_t          [NUM_IOPORTS-1:0] io_hn_ar,
    output logic            [NUM_IOPORTS-1:0] hn_io_ar_ready,
    output logic            [NUM_IOPORTS-1:0] hn_io_r_valid,
    output io_r_t           [NUM_IOPORTS-1:0] hn_io_r,
    input  logic            [NUM_IOPORTS-1:0] io_hn_r_ready,
    output logic            [ NUM_SLICES-1:0] hn_mem_aw_valid,
    output mem_ax_t         [ NUM_SLICES-1:0] hn_mem_aw,
    input  logic            [ NUM_SLICES-1:0] mem_hn_aw_ready,
    output logic            [ NUM_SLICES-1:0] hn_mem_w_valid,
    output mem_w_t          [ NUM_SLICES-1:0] hn_mem_w,
    input  logic            [ NUM_SLICES-1:0] mem_hn_w_ready,
    input  logic            [ NUM_SLICES-1:0] mem_hn_b_valid,
    input  mem_b_t          [ NUM_SLICES-1:0] mem_hn_b,
    output logic            [ NUM_SLICES-1:0] hn_mem_b_ready,
    output logic            [ NUM_SLICES-1:0] hn_mem_ar_valid,
    output mem_ax_t         [ NUM_SLICES-1:0] hn_mem_ar,
    input  logic            [ NUM_SLICES-1:0] mem_hn_ar_ready,
    input  logic            [ NUM_SLICES-1:0] mem_hn_r_valid,
    input  mem_r_t          [ NUM_SLICES-1:0] mem_hn_r,
    output logic            [ NUM_SLICES-1:0] hn_mem_r_ready,
    input  logic                              apb_hn_psel,
    input  logic                              apb_hn_penable,
    input  logic                              apb_hn_pwrite,
    input  logic            [           15:0] apb_hn_paddr,
    input  logic            [           31:0] apb_hn_pwdata,
    input  logic            [            3:0] apb_hn_pstrb,
    input  logic            [            2:0] apb_hn_pprot,
    output logic                              hn_apb_pready,
    output logic            [           31:0] hn_apb_prdata,
    output logic                              hn_apb_pslverr,
    output logic                              hn_irq
);

  typedef logic [2*DATA_W-1:0] line_data_t;

  typedef enum logic [3:0] {
    T_FREE,
    T_LOOKUP,
    T_VICTIM,
    T_SNOOP,
    T_GRANT,
    T_ACK,
    T_GO,
    T_WDATA,
    T_DRAIN,
    T_AMO_GO,
    T_NCDATA
  } phase_e;

  typedef struct {
    phase_e     phase;
    int         port;
    int         txn;
    op_e        op;
    line_addr_t line;
    bit         reserved;  // held for a credit grant
    int         reserved_port;
    int         reserved_qos;
    cport_vec_t waiting;   // snoop answers still due
    int         beats_due;
    int         beats;
    line_data_t data;
    bit         data_dirty;
    bit         have_data;
    bit         mem_read;  // a memory read is in flight
    int         writes;    // memory writes without B
    state_e     grant;
    bit         dataless;
    bit         victim;
    line_addr_t victim_line;
    bit         cancel;
    bit         dirty;
    bit         mem_err;
    line_addr_t wline;  // line of the last memory write
    bit         acked;
    line_data_t wdata;  // write data of a write unique or an atomic
    logic [2*BYTE_EN_W-1:0] wmask;
    int         wbeats;
    amo_e       amo;
    int         amo_size;
    int         amo_offset;
  } trk_t;

  typedef struct {
    native_req_t req;
    int          port;
  } req_entry_t;

  typedef struct {
    logic [MEM_ID_W-1:0] id;
    line_addr_t          line;
    line_data_t          data;
  } mem_op_t;

  // TABLES (reset tables, written through the APB model below)
  logic [31:0] reg_policy [NUM_CPORTS];
  logic [31:0] reg_grant [NUM_CPORTS];
  logic [31:0] reg_snoop [NUM_CPORTS];
  logic [31:0] reg_reqmap [NUM_CPORTS][4];

  // STATE
  int unsigned init_count;
  bit          init_done;
  bit          link_up [NUM_CPORTS];
  bit          saw_ack_low [NUM_CPORTS];
  cport_vec_t  domain;
  int unsigned credits_out [NUM_CPORTS][3];  // REQ, RSP, DAT credits still to grant
  int unsigned snp_credit [NUM_CPORTS];
  int unsigned rsp_credit [NUM_CPORTS];
  int unsigned dat_credit [NUM_CPORTS];
  req_entry_t  req_q [NUM_CPORTS][$];
  native_snp_msg_t snp_q [NUM_CPORTS][$];
  native_rsp_msg_t rsp_q [NUM_CPORTS][$];
  native_dat_msg_t dat_q [NUM_CPORTS][$];
  int unsigned retried [NUM_CPORTS][NUM_SLICES][NUM_QOS];
  trk_t        trk [NUM_SLICES][TRACKERS];
  state_e      dir_state [line_addr_t];
  cport_vec_t  dir_pres [line_addr_t];
  line_addr_t  set_lines [int][$];
  bit          busy [line_addr_t];
  mem_op_t     ar_q [NUM_SLICES][$];
  mem_op_t     aw_q [NUM_SLICES][$];
  mem_w_t      w_q [NUM_SLICES][$];
  int          rr = 0;
  logic [31:0] dbg_ctrl = '0;
  logic [6:0]  irq_status = '0;
  logic [6:0]  irq_enable = '0;
  int unsigned cnt_ar [NUM_SLICES];
  int unsigned cnt_aw [NUM_SLICES];
  int unsigned cnt_retry [NUM_CPORTS];
  logic [31:0] merr_info [NUM_SLICES];
  int unsigned exerr_count [NUM_CPORTS];
  line_addr_t  exerr_line [NUM_CPORTS];
  line_addr_t  merr_line [NUM_SLICES];

  function automatic void memory_error(int slice, line_addr_t line, axi_resp_e resp);
    irq_status[3] = 1'b1;
    if (merr_info[slice][0]) begin
      merr_info[slice][1] = 1'b1;
    end else begin
      merr_info[slice] = {26'b0, resp, 4'b0001};
      merr_line[slice] = line;
    end
  endfunction

  // An entry still names a port that has left and whose clean evictions reach the filter
  function automatic void exit_error(int port, line_addr_t line);
    irq_status[4] = 1'b1;
    if (exerr_count[port] == 0) exerr_line[port] = line;
    if (exerr_count[port] != 16'hFFFF) exerr_count[port]++;
  endfunction

  function automatic int policy(int port, int bit_index);
    return int'(reg_policy[port][bit_index]);
  endfunction

  function automatic native_state_t native_grant(int port, state_e state);
    return native_state_t'(reg_grant[port][4*state+:2]);
  endfunction

  function automatic op_e canonical(int port, native_op_t opcode);
    logic [7:0] entry;
    entry = reg_reqmap[port][opcode/4][8*(opcode%4)+:8];
    if (!entry[4] || entry[3:0] > 11) return OP_MAKE_INVALID;  // unmapped, not served here
    return op_e'(entry[3:0]);
  endfunction

  function automatic int group_of(line_addr_t line);
    return int'(slice_of(line)) * NUM_SETS + int'(set_of(line));
  endfunction

  function automatic void reset_tables();
    for (int p = 0; p < NUM_CPORTS; p++) begin
      table_t t;
      t = reset_table(CPORT_IS_MEI[p], CPORT_READ_NONALLOC[p]);
      reg_policy[p] = {28'b0, t.policy.unshared_uc, t.policy.silent_evict, t.policy.read_nonalloc,
                       t.policy.can_hold_s};
      reg_grant[p] = '0;
      reg_snoop[p] = '0;
      for (int c = 0; c < 4; c++) begin
        reg_grant[p][4*c+:3] = {t.grantmap[c].holdable, t.grantmap[c].state};
        reg_snoop[p][4*c+:2] = t.snpmap[c];
      end
      for (int n = 0; n < 4; n++) begin
        reg_reqmap[p][n] = '0;
        for (int k = 0; k < 4; k++) begin
          reg_reqmap[p][n][8*k+:5] = {t.reqmap[4*n+k].valid, t.reqmap[4*n+k].op};
        end
      end
    end
  endfunction

  // MESSAGES
  function automatic void send_snoop(int port, snp_e op, line_addr_t line, int slice, int index);
    snp_q[port].push_back('{
        opcode: native_snp_t'(reg_snoop[port][4*op+:2]),
        addr: addr_t'({line, 6'b0}),
        htag: htag_t'({slice_idx_t'(slice), trk_idx_t'(index)})
    });
  endfunction

  function automatic void send_rsp(int port, rsp_out_e kind, int txn, int state, int slice, int index,
                                   int qos);
    rsp_q[port].push_back('{
        kind: kind,
        txn: txn_t'(txn),
        state: native_state_t'(state),
        htag: htag_t'({slice_idx_t'(slice), trk_idx_t'(index)}),
        slice: slice_idx_t'(slice),
        qos: qos_t'(qos)
    });
  endfunction

  function automatic void mem_write(int slice, int index, line_addr_t line, line_data_t data);
    aw_q[slice].push_back('{id: MEM_ID_W'(index), line: line, data: data});
    w_q[slice].push_back('{data: data[0+:DATA_W], strb: '1, last: 1'b0});
    w_q[slice].push_back('{data: data[DATA_W+:DATA_W], strb: '1, last: 1'b1});
    trk[slice][index].writes++;
    trk[slice][index].wline = line;
  endfunction

  // NON-CACHING WRITES, ATOMICS AND MAINTENANCE
  function automatic void mem_write_strobed(int slice, int index, line_addr_t line, line_data_t data,
                                            logic [2*BYTE_EN_W-1:0] mask);
    aw_q[slice].push_back('{id: MEM_ID_W'(index), line: line, data: data});
    w_q[slice].push_back('{data: data[0+:DATA_W], strb: mask[0+:BYTE_EN_W], last: 1'b0});
    w_q[slice].push_back('{data: data[DATA_W+:DATA_W], strb: mask[BYTE_EN_W+:BYTE_EN_W], last: 1'b1});
    trk[slice][index].writes++;
    trk[slice][index].wline = line;
  endfunction

  function automatic bit noncaching(op_e op);
    return op inside {OP_WRITE_FULL, OP_WRITE_PARTIAL, OP_ATOMIC, OP_CLEAN_SHARED, OP_CLEAN_INVALID,
                      OP_MAKE_INVALID};
  endfunction

  function automatic logic [63:0] amo_alu(amo_e amo, int size, logic [63:0] old,
                                          logic [63:0] operand);
    logic [63:0]        mask;
    logic signed [63:0] old_signed;
    logic signed [63:0] operand_signed;
    mask = (size == 3) ? '1 : 64'hFFFF_FFFF;
    old &= mask;
    operand &= mask;
    old_signed = (size == 3) ? old : {{32{old[31]}}, old[31:0]};
    operand_signed = (size == 3) ? operand : {{32{operand[31]}}, operand[31:0]};
    case (amo)
      AMO_SWAP: return operand;
      AMO_ADD: return (old + operand) & mask;
      AMO_AND: return old & operand;
      AMO_OR: return old | operand;
      AMO_XOR: return old ^ operand;
      AMO_MIN: return (old_signed < operand_signed) ? old : operand;
      AMO_MAX: return (old_signed > operand_signed) ? old : operand;
      AMO_MINU: return (old < operand) ? old : operand;
      default: return (old > operand) ? old : operand;
    endcase
  endfunction

  // Snoops done: GO for a write, the write for a maintenance request
  function automatic void noncaching_snooped(int slice, int index);
    trk_t t;
    t = trk[slice][index];
    if (t.waiting != '0 || t.beats != t.beats_due) return;
    t.have_data = (t.beats_due != 0);
    if (t.op inside {OP_WRITE_FULL, OP_WRITE_PARTIAL}) begin
      send_rsp(t.port, RSPO_GO, t.txn, 0, slice, index, 0);
      t.wbeats = 0;
      t.wmask = '0;
      t.phase = T_NCDATA;
    end else begin
      trk[slice][index] = t;
      if (t.have_data && t.data_dirty && t.op != OP_MAKE_INVALID) begin
        mem_write(slice, index, t.line, t.data);
      end
      t = trk[slice][index];
      t.phase = T_GO;
    end
    trk[slice][index] = t;
  endfunction

  // Write data in: merge over a dirty snoop copy, or write with the strobes
  function automatic void noncaching_write(int slice, int index);
    trk_t t;
    t = trk[slice][index];
    if (t.wbeats < 2 || (t.op == OP_ATOMIC && !t.acked)) return;
    if (t.op == OP_ATOMIC) begin
      logic [63:0] old;
      logic [63:0] operand;
      logic [63:0] result;
      logic [2*BYTE_EN_W-1:0] mask;
      int width;
      width = 1 << t.amo_size;
      old = '0;
      operand = '0;
      mask = '0;
      for (int b = 0; b < width; b++) begin
        old[b*8+:8] = t.data[(t.amo_offset+b)*8+:8];
        operand[b*8+:8] = t.wdata[(t.amo_offset+b)*8+:8];
        mask[t.amo_offset+b] = 1'b1;
      end
      result = amo_alu(t.amo, t.amo_size, old, operand);
      for (int b = 0; b < width; b++) t.data[(t.amo_offset+b)*8+:8] = result[b*8+:8];
      trk[slice][index] = t;
      if (t.have_data && t.data_dirty) mem_write(slice, index, t.line, t.data);
      else mem_write_strobed(slice, index, t.line, t.data, mask);
    end else if (t.have_data && t.data_dirty) begin
      for (int b = 0; b < 2 * BYTE_EN_W; b++) begin
        if (t.wmask[b]) t.data[b*8+:8] = t.wdata[b*8+:8];
      end
      trk[slice][index] = t;
      mem_write(slice, index, t.line, t.data);
    end else begin
      mem_write_strobed(slice, index, t.line, t.wdata, t.wmask);
    end
    trk[slice][index].phase = T_GO;
  endfunction

  // Lookup of a request that owns its line: the flow tables
  function automatic void lookup(int slice, int index);
    trk_t       t;
    state_e     state;
    cport_vec_t pres;
    cport_vec_t holders;
    cport_vec_t self;
    bit         none;
    bit         owned;
    bit         hit;
    snp_e       snoop;
    bit         any_snoop;
    t = trk[slice][index];
    hit = dir_state.exists(t.line);
    state = hit ? dir_state[t.line] : ST_I;
    pres = hit ? dir_pres[t.line] : '0;
    self = cport_vec_t'(1) << t.port;
    holders = (state == ST_I) ? '0 : (pres & domain & ~self);
    none = (holders == '0);
    owned = !none && (state == ST_UC || state == ST_UD);
    any_snoop = 1'b0;
    snoop = SNP_INVALID;
    t.dataless = 1'b0;
    t.grant = ST_I;
    case (t.op)
      OP_READ_SHARED: begin
        if (none) begin
          t.grant = (policy(t.port, 3) || !policy(t.port, 0)) ? ST_UC : ST_S;
          state = t.grant;
          pres = self;
        end else if (!owned) begin
          if (policy(t.port, 0)) begin
            t.grant = ST_S;
            pres = pres | self;
          end else if (!policy(t.port, 1)) begin
            any_snoop = 1'b1;
            snoop = SNP_INVALID;
            t.grant = ST_UC;
            state = ST_UC;
            pres = self;
          end
        end else begin
          any_snoop = 1'b1;
          if (policy(t.port, 0)) begin
            snoop = SNP_SHARED;
            t.grant = ST_S;
            state = ST_S;
            pres = self;
            for (int p = 0; p < NUM_CPORTS; p++) if (holders[p] && policy(p, 0)) pres[p] = 1'b1;
          end else if (!policy(t.port, 1)) begin
            snoop = SNP_UNIQUE;
            t.grant = ST_UC;
            state = ST_UD;
            pres = self;
          end else begin
            snoop = SNP_CLEAN;
          end
        end
      end
      OP_READ_UNIQUE, OP_CLEAN_UNIQUE: begin
        if (t.op == OP_CLEAN_UNIQUE && state == ST_S && pres[t.port]) t.dataless = 1'b1;
        any_snoop = !none;
        snoop = owned ? SNP_UNIQUE : SNP_INVALID;
        t.grant = ST_UC;
        state = ST_UD;
        pres = self;
      end
      OP_READ_ONCE: begin
        any_snoop = owned;
        snoop = SNP_CLEAN;
        // An owner reading its own line is snooped itself
        if (!owned && (state == ST_UC || state == ST_UD) && pres == self && domain[t.port]) begin
          any_snoop = 1'b1;
          holders = self;
        end
      end
      OP_WRITE_FULL, OP_WRITE_PARTIAL, OP_ATOMIC, OP_CLEAN_SHARED, OP_CLEAN_INVALID,
      OP_MAKE_INVALID: begin
        any_snoop = !none;
        case (t.op)
          OP_WRITE_FULL, OP_MAKE_INVALID: snoop = SNP_INVALID;
          OP_WRITE_PARTIAL, OP_ATOMIC: snoop = owned ? SNP_UNIQUE : SNP_INVALID;
          OP_CLEAN_INVALID: snoop = SNP_UNIQUE;
          default: begin
            snoop = SNP_CLEAN;
            any_snoop = owned;
          end
        endcase
        if (t.op != OP_CLEAN_SHARED) begin
          state = ST_I;
          pres  = '0;
        end
      end
      OP_WRITE_BACK, OP_EVICT: begin
        if (state != ST_I && pres[t.port]) begin
          pres[t.port] = 1'b0;
          if (state != ST_S || pres == '0) begin
            state = ST_I;
            pres  = '0;
          end
        end
      end
      default: ;
    endcase

    // Filter write, with a victim when the set is full
    if (state == ST_I || pres == '0) begin
      if (hit) begin
        dir_state.delete(t.line);
        dir_pres.delete(t.line);
        foreach (set_lines[group_of(t.line)][i]) begin
          if (set_lines[group_of(t.line)][i] == t.line) begin
            set_lines[group_of(t.line)].delete(i);
            break;
          end
        end
      end
    end else begin
      if (!hit) begin
        int group;
        group = group_of(t.line);
        if (set_lines.exists(group) && set_lines[group].size() >= WAYS) begin
          int pick;
          pick = -1;
          foreach (set_lines[group][i]) begin
            if (!busy.exists(set_lines[group][i]) && pick < 0) pick = i;
          end
          if (pick < 0) begin
            return;  // every way in use: look up again later
          end
          t.victim = 1'b1;
          t.victim_line = set_lines[group][pick];
          set_lines[group].delete(pick);
          busy[t.victim_line] = 1'b1;
        end
        set_lines[group].push_back(t.line);
      end
      dir_state[t.line] = state;
      dir_pres[t.line] = pres;
    end

    // Launch
    t.waiting = '0;
    t.beats = 0;
    t.beats_due = 0;
    t.have_data = 1'b0;
    t.data_dirty = 1'b0;
    if (t.op == OP_WRITE_BACK) begin
      send_rsp(t.port, RSPO_GO, t.txn, 0, slice, index, 0);
      t.phase = T_WDATA;
      t.beats_due = 2;
    end else if (t.op == OP_EVICT) begin
      send_rsp(t.port, RSPO_COMP, t.txn, 0, slice, index, 0);
      t.phase = T_DRAIN;
    end else begin
      if (any_snoop) begin
        for (int p = 0; p < NUM_CPORTS; p++) begin
          if (holders[p]) begin
            send_snoop(p, snoop, t.line, slice, index);
            t.waiting[p] = 1'b1;
          end
        end
      end
      if (!t.dataless && (!noncaching(t.op) || t.op == OP_ATOMIC) &&
          (!any_snoop || snoop == SNP_INVALID)) begin
        ar_q[slice].push_back('{id: MEM_ID_W'(index), line: t.line, data: '0});
        t.mem_read = 1'b1;
      end
      t.phase = T_SNOOP;
    end
    trk[slice][index] = t;
    if (t.victim) begin
      start_victim(slice, index);
    end
  endfunction

  // Back-invalidation runs beside the request, in its own small record
  cport_vec_t victim_waiting [NUM_SLICES][TRACKERS];
  int         victim_beats [NUM_SLICES][TRACKERS];
  line_data_t victim_data [NUM_SLICES][TRACKERS];
  bit         victim_dirty [NUM_SLICES][TRACKERS];

  function automatic void start_victim(int slice, int index);
    line_addr_t line;
    state_e     state;
    cport_vec_t pres;
    line = trk[slice][index].victim_line;
    state = dir_state[line];
    pres = dir_pres[line] & domain;
    dir_state.delete(line);
    dir_pres.delete(line);
    victim_waiting[slice][index] = pres;
    victim_beats[slice][index] = 0;
    victim_dirty[slice][index] = 1'b0;
    for (int p = 0; p < NUM_CPORTS; p++) begin
      if (pres[p]) send_snoop(p, state == ST_S ? SNP_INVALID : SNP_UNIQUE, line, slice, index);
    end
  endfunction

  // APB: tables, a few status registers, counters and the memory error record
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hn_apb_pready <= 1'b0;
      hn_apb_prdata <= '0;
      hn_apb_pslverr <= 1'b0;
      irq_enable = '0;
    end else begin
      hn_apb_pready <= 1'b1;
      hn_apb_pslverr <= 1'b0;
      hn_apb_prdata <= '0;
      if (apb_hn_psel && !apb_hn_penable) begin
        int port;
        int slice;
        int offset;
        bit mapped;
        port = (int'(apb_hn_paddr) - 'h1000) / 'h100;
        slice = (int'(apb_hn_paddr) - 'h2000) / 'h100;
        offset = int'(apb_hn_paddr) % 'h100;
        mapped = 1'b1;
        if (apb_hn_paddr == 16'h0000) hn_apb_prdata <= 32'h4948_0100;
        else if (apb_hn_paddr == 16'h0004)
          hn_apb_prdata <= {8'd16, 8'(NUM_TRK), 4'd0, 4'(NUM_SLICES), 4'(NUM_IOPORTS), 4'(NUM_CPORTS)};
        else if (apb_hn_paddr == 16'h0008) hn_apb_prdata <= {8'd0, 8'(TAG_W), 16'(NUM_SETS)};
        else if (apb_hn_paddr == 16'h000C) hn_apb_prdata <= {31'b0, init_done};
        else if (apb_hn_paddr == 16'h0010) begin
          hn_apb_prdata <= {25'b0, irq_status};
          if (apb_hn_pwrite) irq_status = irq_status & ~apb_hn_pwdata[6:0];
        end else if (apb_hn_paddr == 16'h0014) begin
          hn_apb_prdata <= {25'b0, irq_enable};
          if (apb_hn_pwrite) irq_enable = apb_hn_pwdata[6:0];
        end else if (apb_hn_paddr == 16'h0040) begin
          if (apb_hn_pwrite && !init_done) hn_apb_pslverr <= 1'b1;
          else if (apb_hn_pwrite) dbg_ctrl = apb_hn_pwdata;
          hn_apb_prdata <= dbg_ctrl & 32'h7FFF_FFFF;
        end else if (apb_hn_paddr == 16'h0044) begin
          int group;
          int way;
          group = int'(dbg_ctrl[25:24]) * NUM_SETS + int'(dbg_ctrl[9:0]);
          way = int'(dbg_ctrl[19:16]);
          if (set_lines.exists(group) && way < set_lines[group].size()) begin
            line_addr_t line;
            line = set_lines[group][way];
            hn_apb_prdata <= 32'({tag_of(line), dir_state[line], dir_pres[line]});
          end
        end else if (apb_hn_paddr >= 16'h1000 && apb_hn_paddr < 16'h1000 + 16'h100 * NUM_PORTS) begin
          if (port >= NUM_CPORTS) begin
            if (offset == 'h04) hn_apb_prdata <= 32'd3;
          end else begin
            case (offset)
              'h00: hn_apb_prdata <= {21'b0, (cl_hn_coh_req[port] && hn_cl_coh_ack[port]) ? 3'd3 :
                                       link_up[port] ? 3'd1 : 3'd0, 6'b0, domain[port], link_up[port]};
              'h04: hn_apb_prdata <= CPORT_IS_MEI[port] ? 32'd2 : 32'd1;
              'h10: hn_apb_prdata <= reg_policy[port];
              'h14: hn_apb_prdata <= reg_grant[port];
              'h18: hn_apb_prdata <= reg_snoop[port];
              'h20, 'h24, 'h28, 'h2C: hn_apb_prdata <= reg_reqmap[port][(offset-'h20)/4];
              'h40, 'h44, 'h48: ;
              'h50: begin
                hn_apb_prdata <= {16'(exerr_count[port]), 15'b0, exerr_count[port] != 0};
                if (apb_hn_pwrite && apb_hn_pwdata[0]) exerr_count[port] = 0;
              end
              'h54: hn_apb_prdata <= {exerr_line[port][25:0], 6'b0};
              'h58: hn_apb_prdata <= {24'b0, exerr_line[port][33:26]};
              'h84: hn_apb_prdata <= cnt_retry[port];
              default: mapped = 1'b0;
            endcase
            if (apb_hn_pwrite && offset >= 'h10 && offset <= 'h2C) begin
              if (hn_cl_coh_ack[port] || cl_hn_coh_req[port]) begin
                hn_apb_pslverr <= 1'b1;
              end else begin
                case (offset)
                  'h10: reg_policy[port] = apb_hn_pwdata & 32'hF;
                  'h14: reg_grant[port] = apb_hn_pwdata & 32'h7777;
                  'h18: reg_snoop[port] = apb_hn_pwdata & 32'h3333;
                  default: reg_reqmap[port][(offset-'h20)/4] = apb_hn_pwdata & 32'h1F1F1F1F;
                endcase
              end
            end
          end
        end else if (apb_hn_paddr >= 16'h2000 && apb_hn_paddr < 16'h2000 + 16'h100 * NUM_SLICES) begin
          case (offset)
            'h20: begin
              hn_apb_prdata <= merr_info[slice];
              if (apb_hn_pwrite && apb_hn_pwdata[0]) merr_info[slice] = '0;
            end
            'h24: hn_apb_prdata <= {merr_line[slice][25:0], 6'b0};
            'h28: hn_apb_prdata <= {24'b0, merr_line[slice][33:26]};
            'h50: hn_apb_prdata <= cnt_ar[slice];
            'h54: hn_apb_prdata <= cnt_aw[slice];
            default: ;
          endcase
        end else begin
          mapped = 1'b0;
        end
        if (!mapped) hn_apb_pslverr <= 1'b1;
      end
    end
  end
  assign hn_irq = |(irq_status & irq_enable);

  // I/O PORTS ARE NOT SERVED
  assign hn_io_aw_ready = '0;
  assign hn_io_w_ready = '0;
  assign hn_io_b_valid = '0;
  assign hn_io_b = '0;
  assign hn_io_ar_ready = '0;
  assign hn_io_r_valid = '0;
  assign hn_io_r = '0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_count = 0;
      init_done = 1'b0;
      irq_status = '0;
      for (int sl = 0; sl < NUM_SLICES; sl++) begin
        cnt_ar[sl] = 0;
        cnt_aw[sl] = 0;
        merr_info[sl] = '0;
        merr_line[sl] = '0;
      end
      for (int p = 0; p < NUM_CPORTS; p++) begin
        cnt_retry[p] = 0;
        exerr_count[p] = 0;
        exerr_line[p] = '0;
      end
      domain = '0;
      reset_tables();
      dir_state.delete();
      dir_pres.delete();
      set_lines.delete();
      busy.delete();
      for (int p = 0; p < NUM_CPORTS; p++) begin
        link_up[p] = 1'b0;
        saw_ack_low[p] = 1'b0;
        req_q[p].delete();
        snp_q[p].delete();
        rsp_q[p].delete();
        dat_q[p].delete();
        snp_credit[p] = 0;
        rsp_credit[p] = 0;
        dat_credit[p] = 0;
        for (int c = 0; c < 3; c++) credits_out[p][c] = 0;
        for (int s = 0; s < NUM_SLICES; s++) for (int q = 0; q < NUM_QOS; q++) retried[p][s][q] = 0;
      end
      for (int s = 0; s < NUM_SLICES; s++) begin
        ar_q[s].delete();
        aw_q[s].delete();
        w_q[s].delete();
        for (int i = 0; i < TRACKERS; i++) begin
          trk[s][i].phase = T_FREE;
          trk[s][i].reserved = 1'b0;
          trk[s][i].writes = 0;
          victim_waiting[s][i] = '0;
        end
      end
      hn_cl_link_req <= '0;
      hn_cl_coh_ack <= '0;
      hn_cl_req_credit <= '0;
      hn_cl_rsp_credit <= '0;
      hn_cl_dat_credit <= '0;
      hn_cl_snp_valid <= '0;
      hn_cl_rsp_valid <= '0;
      hn_cl_dat_valid <= '0;
      hn_cl_snp <= '0;
      hn_cl_rsp <= '0;
      hn_cl_dat <= '0;
      hn_mem_ar_valid <= '0;
      hn_mem_aw_valid <= '0;
      hn_mem_w_valid <= '0;
      hn_mem_ar <= '0;
      hn_mem_aw <= '0;
      hn_mem_w <= '0;
      hn_mem_r_ready <= '0;
      hn_mem_b_ready <= '0;
    end else begin
      hn_mem_r_ready <= '1;
      hn_mem_b_ready <= '1;
      if (init_count < INIT_CYCLES) init_count++;
      else init_done = 1'b1;

      // LINKS AND COHERENCE
      for (int p = 0; p < NUM_CPORTS; p++) begin
        hn_cl_req_credit[p] <= 1'b0;
        hn_cl_rsp_credit[p] <= 1'b0;
        hn_cl_dat_credit[p] <= 1'b0;
        if (!cl_hn_link_ack[p]) saw_ack_low[p] = 1'b1;
        if (!link_up[p]) begin
          if (init_done && saw_ack_low[p]) hn_cl_link_req[p] <= 1'b1;
          if (hn_cl_link_req[p] && cl_hn_link_ack[p] && saw_ack_low[p]) begin
            link_up[p] = 1'b1;
            irq_status[5] = 1'b1;
            for (int c = 0; c < 3; c++) credits_out[p][c] = 8;
          end
        end else if (!cl_hn_link_ack[p]) begin
          link_up[p] = 1'b0;
          irq_status[5] = 1'b1;
          saw_ack_low[p] = 1'b1;
          hn_cl_link_req[p] <= 1'b0;
          domain[p] = 1'b0;
          hn_cl_coh_ack[p] <= 1'b0;
          req_q[p].delete();
          snp_q[p].delete();
          rsp_q[p].delete();
          dat_q[p].delete();
          snp_credit[p] = 0;
          rsp_credit[p] = 0;
          dat_credit[p] = 0;
          for (int s = 0; s < NUM_SLICES; s++) for (int q = 0; q < NUM_QOS; q++) retried[p][s][q] = 0;
        end
        if (link_up[p]) begin
          if (credits_out[p][0] != 0) begin
            hn_cl_req_credit[p] <= 1'b1;
            credits_out[p][0]--;
          end
          if (credits_out[p][1] != 0) begin
            hn_cl_rsp_credit[p] <= 1'b1;
            credits_out[p][1]--;
          end
          if (credits_out[p][2] != 0) begin
            hn_cl_dat_credit[p] <= 1'b1;
            credits_out[p][2]--;
          end
          if (cl_hn_snp_credit[p]) snp_credit[p]++;
          if (cl_hn_rsp_credit[p]) rsp_credit[p]++;
          if (cl_hn_dat_credit[p]) dat_credit[p]++;
          if (cl_hn_coh_req[p] && !hn_cl_coh_ack[p]) begin
            domain[p] = 1'b1;
            hn_cl_coh_ack[p] <= 1'b1;
            irq_status[6] = 1'b1;
          end else if (!cl_hn_coh_req[p] && hn_cl_coh_ack[p]) begin
            bit waiting;
            // The sweep runs at once here, so every entry it finds is reported by it
            if (domain[p]) begin
              foreach (dir_pres[line]) begin
                if (dir_pres[line][p] && dir_state[line] != ST_I && !policy(p, 2)) exit_error(p, line);
              end
            end
            domain[p] = 1'b0;
            foreach (dir_pres[line]) dir_pres[line][p] = 1'b0;
            waiting = 1'b0;
            for (int s = 0; s < NUM_SLICES; s++) begin
              for (int i = 0; i < TRACKERS; i++) begin
                if (trk[s][i].phase != T_FREE && (trk[s][i].waiting[p] || victim_waiting[s][i][p] ||
                                                  trk[s][i].port == p)) waiting = 1'b1;
              end
            end
            if (!waiting) begin
              hn_cl_coh_ack[p] <= 1'b0;
              irq_status[6] = 1'b1;
            end
          end

          // Inbound messages
          if (cl_hn_req_valid[p]) begin
            req_q[p].push_back('{req: cl_hn_req[p], port: p});
          end
          if (cl_hn_rsp_valid[p]) begin
            rsp_in_t m;
            int s;
            int i;
            m = cl_hn_rsp[p];
            s = int'(m.htag.slice);
            i = int'(m.htag.trk);
            credits_out[p][1]++;
            if (m.kind == RSPI_SNP_RESP) begin
              if (victim_waiting[s][i][p]) begin
                victim_waiting[s][i][p] = 1'b0;
                if (m.data) victim_beats[s][i] -= 2;
              end else begin
                trk[s][i].waiting[p] = 1'b0;
                if (m.data) trk[s][i].beats_due += 2;
              end
            end else begin
              trk[s][i].acked = 1'b1;
              if (trk[s][i].phase == T_ACK) trk[s][i].phase = T_DRAIN;
            end
          end
          if (cl_hn_dat_valid[p]) begin
            dat_in_t m;
            int s;
            int i;
            m = cl_hn_dat[p];
            s = int'(m.htag.slice);
            i = int'(m.htag.trk);
            credits_out[p][2]++;
            if (m.kind == DATI_WRITE && noncaching(trk[s][i].op)) begin
              trk[s][i].wdata[int'(m.beat)*DATA_W+:DATA_W] = m.data;
              trk[s][i].wmask[int'(m.beat)*BYTE_EN_W+:BYTE_EN_W] = m.byte_en;
              trk[s][i].wbeats++;
            end else if (m.kind == DATI_WRITE) begin
              trk[s][i].data[int'(m.beat)*DATA_W+:DATA_W] = m.data;
              trk[s][i].beats++;
              trk[s][i].cancel = m.cancel;
              trk[s][i].dirty = m.dirty;
            end else if (victim_waiting[s][i] != '0 || victim_beats[s][i] < 0) begin
              victim_data[s][i][int'(m.beat)*DATA_W+:DATA_W] = m.data;
              victim_beats[s][i]++;
              victim_dirty[s][i] = m.dirty;
            end else begin
              trk[s][i].data[int'(m.beat)*DATA_W+:DATA_W] = m.data;
              trk[s][i].beats++;
              trk[s][i].data_dirty = m.dirty;
            end
          end
        end
      end

      // MEMORY RESPONSES
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (mem_hn_r_valid[s]) begin
          int i;
          i = int'(mem_hn_r[s].id);
          if (!trk[s][i].have_data && trk[s][i].beats < 2) begin
            trk[s][i].data[(mem_hn_r[s].last ? 1 : 0)*DATA_W+:DATA_W] = mem_hn_r[s].data;
          end
          if (mem_hn_r[s].resp != AXI_OKAY) begin
            trk[s][i].mem_err = 1'b1;
            if (mem_hn_r[s].last) memory_error(s, trk[s][i].line, mem_hn_r[s].resp);
          end
          if (mem_hn_r[s].last) begin
            trk[s][i].mem_read = 1'b0;
            if (trk[s][i].beats < 2) trk[s][i].have_data = 1'b1;
          end
        end
        if (mem_hn_b_valid[s]) begin
          trk[s][int'(mem_hn_b[s].id)].writes--;
          if (mem_hn_b[s].resp != AXI_OKAY) begin
            memory_error(s, trk[s][int'(mem_hn_b[s].id)].wline, mem_hn_b[s].resp);
          end
        end
      end

      // NEW REQUESTS, one a cycle
      for (int n = 0; n < NUM_CPORTS; n++) begin
        int p;
        p = (rr + n) % NUM_CPORTS;
        if (req_q[p].size() != 0) begin
          native_req_t r;
          line_addr_t  line;
          int          s;
          int          chosen;
          op_e         op;
          r = req_q[p][0].req;
          line = line_of(r.addr);
          s = int'(slice_of(line));
          op = canonical(p, r.opcode);
          if (op == OP_EVICT && policy(p, 2)) begin
            void'(req_q[p].pop_front());
            credits_out[p][0]++;
            send_rsp(p, RSPO_COMP, int'(r.txn), 0, 0, 0, 0);
            rr = p + 1;
            break;
          end
          if (busy.exists(line)) continue;
          chosen = -1;
          for (int i = 0; i < TRACKERS; i++) begin
            if (r.granted) begin
              if (trk[s][i].phase == T_FREE && trk[s][i].reserved && trk[s][i].reserved_port == p &&
                  trk[s][i].reserved_qos == int'(r.qos)) begin
                chosen = i;
                break;
              end
            end else if (trk[s][i].phase == T_FREE && !trk[s][i].reserved) begin
              chosen = i;
              break;
            end
          end
          void'(req_q[p].pop_front());
          credits_out[p][0]++;
          if (chosen < 0) begin
            send_rsp(p, RSPO_RETRY, int'(r.txn), 0, s, 0, int'(r.qos));
            cnt_retry[p]++;
            retried[p][s][int'(r.qos)]++;
          end else begin
            trk[s][chosen].phase = T_LOOKUP;
            trk[s][chosen].reserved = 1'b0;
            trk[s][chosen].port = p;
            trk[s][chosen].txn = int'(r.txn);
            trk[s][chosen].op = op;
            trk[s][chosen].line = line;
            trk[s][chosen].victim = 1'b0;
            trk[s][chosen].writes = 0;
            trk[s][chosen].mem_read = 1'b0;
            trk[s][chosen].mem_err = 1'b0;
            trk[s][chosen].acked = 1'b0;
            trk[s][chosen].wbeats = 0;
            trk[s][chosen].amo = r.amo;
            trk[s][chosen].amo_size = int'(r.size);
            trk[s][chosen].amo_offset = int'(r.addr[LINE_OFFSET_W-1:0]);
            busy[line] = 1'b1;
          end
          rr = p + 1;
          break;
        end
      end

      // TRACKERS
      for (int s = 0; s < NUM_SLICES; s++) begin
        for (int i = 0; i < TRACKERS; i++) begin
          case (trk[s][i].phase)
            T_LOOKUP: lookup(s, i);
            T_SNOOP: if (noncaching(trk[s][i].op) && trk[s][i].op != OP_ATOMIC) begin
              noncaching_snooped(s, i);
            end else begin
              if (trk[s][i].waiting == '0 && trk[s][i].beats == trk[s][i].beats_due) begin
                if (trk[s][i].beats_due != 0) begin
                  trk[s][i].have_data = 1'b1;
                  if (trk[s][i].data_dirty && trk[s][i].op != OP_ATOMIC) begin
                    mem_write(s, i, trk[s][i].line, trk[s][i].data);
                  end
                  trk[s][i].phase = T_GRANT;
                end else if (trk[s][i].have_data) begin
                  trk[s][i].phase = T_GRANT;
                end else if (!trk[s][i].mem_read) begin
                  ar_q[s].push_back('{id: MEM_ID_W'(i), line: trk[s][i].line, data: '0});
                  trk[s][i].mem_read = 1'b1;
                end
              end
              if (trk[s][i].dataless && trk[s][i].waiting == '0) begin
                trk[s][i].phase = T_GRANT;
              end
            end
            T_GRANT: begin
              if (!trk[s][i].mem_read || trk[s][i].dataless) begin
                int p;
                p = trk[s][i].port;
                if (trk[s][i].dataless) begin
                  send_rsp(p, RSPO_GRANT, trk[s][i].txn, int'(native_grant(p, trk[s][i].grant)), s, i, 0);
                end else begin
                  for (int b = 0; b < 2; b++) begin
                    dat_q[p].push_back('{
                        txn: txn_t'(trk[s][i].txn),
                        htag: htag_t'({slice_idx_t'(s), trk_idx_t'(i)}),
                        beat: b[0],
                        state: native_grant(p, trk[s][i].grant),
                        err: trk[s][i].mem_err,
                        data: trk[s][i].data[b*DATA_W+:DATA_W]
                    });
                  end
                end
                trk[s][i].phase = (trk[s][i].op == OP_ATOMIC) ? T_AMO_GO : T_ACK;
              end
            end
            // GO only once both beats of the old line have left
            T_AMO_GO: begin
              bit queued;
              queued = 1'b0;
              foreach (dat_q[trk[s][i].port][k]) begin
                if (dat_q[trk[s][i].port][k].htag == htag_t'({slice_idx_t'(s), trk_idx_t'(i)})) queued = 1'b1;
              end
              if (!queued) begin
                send_rsp(trk[s][i].port, RSPO_GO, trk[s][i].txn, 0, s, i, 0);
                trk[s][i].wbeats = 0;
                trk[s][i].phase = T_NCDATA;
              end
            end
            T_NCDATA: noncaching_write(s, i);
            T_WDATA: begin
              if (trk[s][i].beats == 2) begin
                if (!trk[s][i].cancel && trk[s][i].dirty) mem_write(s, i, trk[s][i].line, trk[s][i].data);
                trk[s][i].phase = T_GO;
              end
            end
            T_GO: begin
              if (trk[s][i].writes == 0) begin
                send_rsp(trk[s][i].port, RSPO_COMP, trk[s][i].txn, 0, s, i, 0);
                trk[s][i].phase = T_DRAIN;
              end
            end
            T_DRAIN: begin
              if (trk[s][i].victim && victim_waiting[s][i] == '0 && victim_beats[s][i] == 0) begin
                if (victim_dirty[s][i]) begin
                  mem_write(s, i, trk[s][i].victim_line, victim_data[s][i]);
                  victim_dirty[s][i] = 1'b0;
                end else if (trk[s][i].writes == 0) begin
                  busy.delete(trk[s][i].victim_line);
                  trk[s][i].victim = 1'b0;
                end
              end
              if (!trk[s][i].victim && trk[s][i].writes == 0 && !trk[s][i].mem_read) begin
                busy.delete(trk[s][i].line);
                trk[s][i].phase = T_FREE;
                // Credit grant for a retried request, if one waits
                for (int p = 0; p < NUM_CPORTS && !trk[s][i].reserved; p++) begin
                  for (int q = NUM_QOS - 1; q >= 0 && !trk[s][i].reserved; q--) begin
                    if (retried[p][s][q] != 0) begin
                      retried[p][s][q]--;
                      trk[s][i].reserved = 1'b1;
                      trk[s][i].reserved_port = p;
                      trk[s][i].reserved_qos = q;
                      send_rsp(p, RSPO_CREDIT, 0, 0, s, 0, q);
                    end
                  end
                end
              end
            end
            default: ;
          endcase
        end
      end

      // OUTBOUND
      for (int p = 0; p < NUM_CPORTS; p++) begin
        hn_cl_snp_valid[p] <= 1'b0;
        hn_cl_rsp_valid[p] <= 1'b0;
        hn_cl_dat_valid[p] <= 1'b0;
        if (link_up[p]) begin
          if (snp_credit[p] != 0 && snp_q[p].size() != 0) begin
            hn_cl_snp_valid[p] <= 1'b1;
            hn_cl_snp[p] <= snp_q[p].pop_front();
            snp_credit[p]--;
          end
          if (rsp_credit[p] != 0 && rsp_q[p].size() != 0) begin
            hn_cl_rsp_valid[p] <= 1'b1;
            hn_cl_rsp[p] <= rsp_q[p].pop_front();
            rsp_credit[p]--;
          end
          if (dat_credit[p] != 0 && dat_q[p].size() != 0) begin
            hn_cl_dat_valid[p] <= 1'b1;
            hn_cl_dat[p] <= dat_q[p].pop_front();
            dat_credit[p]--;
          end
        end
      end
      for (int s = 0; s < NUM_SLICES; s++) begin
        if (hn_mem_ar_valid[s] && mem_hn_ar_ready[s]) begin
          void'(ar_q[s].pop_front());
          cnt_ar[s]++;
        end
        if (hn_mem_aw_valid[s] && mem_hn_aw_ready[s]) begin
          void'(aw_q[s].pop_front());
          cnt_aw[s]++;
        end
        if (hn_mem_w_valid[s] && mem_hn_w_ready[s]) void'(w_q[s].pop_front());
        hn_mem_ar_valid[s] <= ar_q[s].size() != 0;
        if (ar_q[s].size() != 0) begin
          hn_mem_ar[s] <= '{id: ar_q[s][0].id, addr: addr_t'({ar_q[s][0].line, 6'b0}), len: 8'd1,
                             size: AXI_SIZE_32B, burst: AXI_BURST_INCR};
        end
        hn_mem_aw_valid[s] <= aw_q[s].size() != 0;
        if (aw_q[s].size() != 0) begin
          hn_mem_aw[s] <= '{id: aw_q[s][0].id, addr: addr_t'({aw_q[s][0].line, 6'b0}), len: 8'd1,
                             size: AXI_SIZE_32B, burst: AXI_BURST_INCR};
        end
        hn_mem_w_valid[s] <= w_q[s].size() != 0;
        if (w_q[s].size() != 0) hn_mem_w[s] <= w_q[s][0];
      end
    end
  end

endmodule
