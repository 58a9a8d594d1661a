// Shared state, settings, data patterns and reference-model imports of the top-level testbench.
package ihn_tb_pkg;

  import ihn_pkg::*;

  // REFERENCE MODEL
  import "DPI-C" function void ihn_model_init(
    input int cports,
    input int slices,
    input int slice_bits,
    input int set_bits,
    input int pool_size
  );
  import "DPI-C" function void ihn_model_add_line(
    input int          index,
    input longint unsigned line
  );
  import "DPI-C" function int ihn_model_reg_write(
    input int          port,
    input int          offset,
    input int unsigned value
  );
  import "DPI-C" function int ihn_model_reg_expect(
    input  int          port,
    input  int          offset,
    output int unsigned value
  );
  import "DPI-C" function void ihn_model_coh(
    input int     port,
    input int     state,
    input longint cycle
  );
  import "DPI-C" function int ihn_model_req(
    input int     port,
    input int     txn,
    input int     native_op,
    input int     index,
    input int     qos,
    input int     granted,
    input longint cycle
  );
  import "DPI-C" function int ihn_model_rsp(
    input int     port,
    input int     txn,
    input int     kind,
    input int     htag,
    input int     state,
    input int     slice,
    input int     qos,
    input longint cycle
  );
  import "DPI-C" function int ihn_model_data(
    input int          port,
    input int          txn,
    input int          htag,
    input int          state,
    input int          err,
    input int unsigned id,
    input longint      cycle
  );
  import "DPI-C" function int ihn_model_snoop(
    input int          port,
    input int          native_op,
    input int          index,
    input int          htag,
    input int          had_line,
    input int          data,
    input int          dirty,
    input int          keep,
    input int unsigned id,
    input longint      cycle
  );
  import "DPI-C" function int ihn_model_wb_data(
    input int          port,
    input int          txn,
    input int          cancel,
    input int unsigned id,
    input longint      cycle
  );
  import "DPI-C" function int ihn_model_store(
    input int          port,
    input int          index,
    input int unsigned id,
    input longint      cycle
  );
  import "DPI-C" function void ihn_model_load(
    input int          port,
    input int          index,
    input int unsigned id,
    input longint      cycle
  );
  import "DPI-C" function int ihn_model_mem_write(
    input int          slice,
    input int          index,
    input int          valid_pattern,
    input int unsigned id,
    input longint      cycle
  );
  import "DPI-C" function int ihn_model_link_down(
    input int     port,
    input longint cycle
  );
  import "DPI-C" function int ihn_model_dropped_placed();
  import "DPI-C" function int ihn_model_home_reset(input longint cycle);
  import "DPI-C" function void ihn_model_epoch_line(
    input int          index,
    input int unsigned id
  );
  import "DPI-C" function int ihn_model_settle(input longint cycle);
  import "DPI-C" function int ihn_model_dir(
    input  int index,
    output int state,
    output int presence
  );
  import "DPI-C" function int ihn_model_final_line(
    input int          index,
    input int unsigned memory_id
  );
  import "DPI-C" function int ihn_model_finish();
  import "DPI-C" function int ihn_model_errors();
  import "DPI-C" function void ihn_model_verbose(input int level);
  import "DPI-C" function void ihn_model_error_line(
    input int index,
    input int allowed
  );
  import "DPI-C" function void ihn_model_set_lost(
    input int slice,
    input int set,
    input int lost
  );
  import "DPI-C" function void ihn_model_lose_line(input int index);
  import "DPI-C" function void ihn_model_drop_line(input int index);
  import "DPI-C" function int ihn_model_line_dropped(input int index);
  import "DPI-C" function int ihn_model_line_lost(input int index);
  import "DPI-C" function void ihn_model_restart_line(
    input int          index,
    input int unsigned id
  );

  // Non-caching writes, atomics and maintenance
  import "DPI-C" function void ihn_model_write_args(
    input int              port,
    input int              txn,
    input int unsigned     id,
    input longint unsigned mask
  );
  import "DPI-C" function void ihn_model_amo_args(
    input int              port,
    input int              txn,
    input int              amo,
    input int              size,
    input int              offset,
    input longint unsigned operand
  );
  import "DPI-C" function int ihn_model_comp(
    input int          port,
    input int          txn,
    input int unsigned memory_id,
    input longint      cycle
  );
  import "DPI-C" function void ihn_model_image_word(
    input int              word,
    input longint unsigned value
  );
  import "DPI-C" function int unsigned ihn_model_line_id(input int index);
  import "DPI-C" function void ihn_model_send(
    input int     port,
    input int     txn,
    input longint cycle
  );
  import "DPI-C" function longint unsigned ihn_model_value_word(
    input int          index,
    input int unsigned id,
    input int          word
  );
  import "DPI-C" function longint unsigned ihn_model_operand(
    input int          index,
    input int unsigned id,
    input int          size,
    input int          offset
  );

  // NATIVE PROTOCOLS OF THE CLUSTER MODELS
  localparam int unsigned MESI_RD_SHARED = 0;
  localparam int unsigned MESI_RD_UNIQUE = 1;
  localparam int unsigned MESI_RD_ONCE = 2;
  localparam int unsigned MESI_UPGRADE = 3;
  localparam int unsigned MESI_WB = 4;
  localparam int unsigned MESI_EVICT = 5;
  localparam int unsigned MEI_RD = 0;
  localparam int unsigned MEI_RD_EXCL = 1;
  localparam int unsigned MEI_RD_NC = 2;
  localparam int unsigned MEI_WB = 3;
  localparam int unsigned MEI_EVICT = 4;
  localparam int unsigned MESI_WR_FULL = 6;
  localparam int unsigned MESI_WR_PARTIAL = 7;
  localparam int unsigned MESI_AMO = 8;
  localparam int unsigned MESI_CLEAN = 9;
  localparam int unsigned MESI_FLUSH = 10;
  localparam int unsigned MESI_INVAL = 11;
  localparam int unsigned MEI_WR_FULL = 5;
  localparam int unsigned MEI_WR_PARTIAL = 6;
  localparam int unsigned MEI_AMO = 7;
  localparam int unsigned MEI_CLEAN = 8;
  localparam int unsigned MEI_FLUSH = 9;
  localparam int unsigned MEI_INVAL = 10;

  localparam int unsigned MESI_SNP_TO_S = 0;
  localparam int unsigned MESI_SNP_CLEAN = 1;
  localparam int unsigned MESI_SNP_INV_DATA = 2;
  localparam int unsigned MESI_SNP_INV = 3;
  localparam int unsigned MEI_SNP_INV_DATA = 0;
  localparam int unsigned MEI_SNP_CLEAN = 1;
  localparam int unsigned MEI_SNP_INV = 2;
  localparam int unsigned HOME_CREDITS = 8;  // per channel, granted by the home

  // Request kinds of the cluster models, independent of the native encoding
  typedef enum logic [3:0] {
    K_READ_SHARED,
    K_READ_UNIQUE,
    K_READ_ONCE,
    K_UPGRADE,
    K_WRITE_BACK,
    K_EVICT,
    K_WRITE_FULL,
    K_WRITE_PARTIAL,
    K_ATOMIC,
    K_CLEAN_SHARED,
    K_CLEAN_INVALID,
    K_MAKE_INVALID
  } kind_e;

  // Directed operations a test can hand to a cluster model
  typedef enum logic [3:0] {
    D_READ_SHARED,
    D_READ_UNIQUE,
    D_READ_ONCE,
    D_UPGRADE,
    D_WRITE_BACK,
    D_EVICT,
    D_SILENT_DROP,
    D_STORE,
    D_LOAD,
    D_WRITE_FULL,
    D_WRITE_PARTIAL,
    D_ATOMIC,
    D_CLEAN_SHARED,
    D_CLEAN_INVALID,
    D_MAKE_INVALID
  } directed_e;

  typedef struct {
    directed_e op;
    int        index;
  } directed_t;

  // Line state of a cluster model; LS_WB is a dirty line held in the write-back buffer
  typedef enum logic [2:0] {
    LS_I,
    LS_S,
    LS_E,
    LS_M,
    LS_WB
  } line_state_e;

  // Coherence state of a cluster model
  typedef enum logic [2:0] {
    CS_OUT,
    CS_ENTERING,
    CS_IN,
    CS_CLEANING,
    CS_EXITING
  } coh_state_e;

  localparam int unsigned COH_OUT = 0;
  localparam int unsigned COH_ENTERING = 1;
  localparam int unsigned COH_IN = 2;
  localparam int unsigned COH_EXITING = 3;

  // SETTINGS
  // Tests set these before they start traffic; every per-port array is indexed by port.
  int unsigned cfg_issue_percent = 20;
  int unsigned cfg_max_outstanding [NUM_CPORTS] = '{default: 8};
  bit          cfg_traffic [NUM_CPORTS] = '{default: 1'b0};
  bit          cfg_want_link [NUM_CPORTS] = '{default: 1'b1};
  bit          cfg_want_coh [NUM_CPORTS] = '{default: 1'b1};
  bit          cfg_silent_evict [NUM_CPORTS] = '{default: 1'b0};
  int unsigned cfg_silent_percent = 50;
  int unsigned cfg_capacity = 512;
  int unsigned cfg_hot_lines = 64;  // the first lines of the pool, shared by every cluster
  int unsigned cfg_hot_percent = 50;
  int unsigned cfg_random_lines = 0;  // random requests pick from the first lines of the pool, all when 0
  int unsigned cfg_snoop_delay_max = 4;
  int unsigned cfg_rx_delay_max = 2;
  int unsigned cfg_credit_delay_max = 3;
  int unsigned cfg_dat_credit_gap [NUM_CPORTS] = '{default: 0};  // least cycles between DAT credits
  int unsigned cfg_link_delay_max = 5;
  int unsigned cfg_coh_delay_min = 0;  // cycles between link up and the coherence request
  int unsigned cfg_coh_delay_max = 3;
  int unsigned cfg_snp_depth = 4;
  int unsigned cfg_rsp_depth = 4;
  int unsigned cfg_dat_depth = 8;
  int unsigned cfg_credit_start = 1;
  bit          cfg_ack_grant_i = 1'b1;
  bit          cfg_eager_first = 1'b1;
  int unsigned cfg_qos_percent [NUM_QOS] = '{25, 25, 25, 25};
  bit          cfg_stream [NUM_CPORTS] = '{default: 1'b0};  // READ_ONCE to consecutive lines
  int unsigned cfg_stream_base [NUM_CPORTS] = '{default: 0};
  int unsigned cfg_stream_size [NUM_CPORTS] = '{default: 1};

  // Random mix, in weights, by line state
  int unsigned w_read_shared = 40;
  int unsigned w_read_unique = 25;
  int unsigned w_read_once = 10;
  int unsigned w_upgrade = 30;
  int unsigned w_evict = 15;
  int unsigned w_write_back = 20;
  int unsigned w_store = 40;
  int unsigned w_load = 20;

  // Non-caching requests of the caching ports: writes and atomics go to lines the port
  // does not hold, maintenance requests too, so no own copy needs cleaning first
  bit          cfg_noncaching = 1'b0;
  int unsigned w_write_full = 4;
  int unsigned w_write_partial = 4;
  int unsigned w_atomic = 6;
  int unsigned w_clean_shared = 3;
  int unsigned w_clean_invalid = 3;
  int unsigned w_make_invalid = 1;

  // Arguments of directed writes and atomics, taken in order; a random one when empty
  typedef struct {
    amo_e            amo;
    int              size;
    int              offset;
    longint unsigned operand;
  } amo_args_t;

  amo_args_t       amo_args [NUM_CPORTS][$];
  longint unsigned write_masks [NUM_CPORTS][$];
  // Old operand each port's last atomic returned, for tests that check it by hand
  longint unsigned amo_old [NUM_CPORTS];

  // Memory models
  bit          cfg_mem_backpressure = 1'b1;
  int unsigned cfg_mem_ready_percent = 70;
  int unsigned cfg_mem_latency = 100;
  bit          cfg_mem_strict = 1'b1;
  bit          cfg_mem_interleave = 1'b1;  // beats of reads with different IDs interleave
  // With mem_read_gate set, a slice's memory holds every read that has not started, and a
  // test lets them go one at a time by counting up mem_read_release
  bit          mem_read_gate [NUM_SLICES] = '{default: 1'b0};
  int unsigned mem_read_release [NUM_SLICES] = '{default: 0};

  // STATE SHARED BY THE MODELS AND CHECKERS
  longint unsigned cycle = 0;
  int unsigned errors = 0;
  int unsigned max_reports = 40;
  int unsigned next_id = 1;

  line_addr_t  pool_line [];
  int          pool_index [line_addr_t];
  line_state_e line_state [NUM_CPORTS][];
  int unsigned line_id [NUM_CPORTS][];
  int          touched [$];
  bit          touched_mark [];

  directed_t   directed [NUM_CPORTS][$];
  bit          hold_requests [NUM_CPORTS] = '{default: 1'b0};
  int unsigned snoop_hold [NUM_CPORTS] = '{default: 0};
  int unsigned rsp_hold [NUM_CPORTS] = '{default: 0};  // cycles added to each response's delay
  bit          expect_err [NUM_CPORTS] = '{default: 1'b0};

  // Memory contents behind every slice, and lines whose accesses get SLVERR
  logic [2*DATA_W-1:0] mem_contents [line_addr_t];
  bit          mem_error_line [line_addr_t];
  bit          dump_now = 1'b0;  // set by the watchdog
  bit          dump_request = 1'b0;  // set by a quiet point that never came
  bit          home_in_reset = 1'b0;

  // Per-port observations a test can poll
  int unsigned outstanding [NUM_CPORTS] = '{default: 0};
  int unsigned valid_lines [NUM_CPORTS] = '{default: 0};
  coh_state_e  coh_state [NUM_CPORTS] = '{default: CS_OUT};
  bit          link_up [NUM_CPORTS] = '{default: 1'b0};
  longint      link_up_cycle [NUM_CPORTS] = '{default: -1};
  longint      first_credit_cycle [NUM_CPORTS] = '{default: -1};
  longint      first_send_cycle [NUM_CPORTS] = '{default: -1};
  longint      coh_in_cycle [NUM_CPORTS] = '{default: -1};
  int unsigned snoops_seen [NUM_CPORTS] = '{default: 0};
  int          last_snoop_index [NUM_CPORTS] = '{default: -1};
  longint      last_snoop_cycle [NUM_CPORTS] = '{default: -1};
  longint      last_req_cycle [NUM_CPORTS] = '{default: -1};
  longint      last_grant_cycle [NUM_CPORTS] = '{default: -1};
  longint      last_activity = 0;

  // Figures
  int unsigned stat_requests [NUM_CPORTS] = '{default: 0};
  int unsigned stat_retries [NUM_CPORTS] = '{default: 0};
  int unsigned stat_grants [NUM_CPORTS] = '{default: 0};
  int unsigned stat_snoops [NUM_CPORTS] = '{default: 0};
  int unsigned stat_stores = 0;
  int unsigned stat_loads = 0;
  int unsigned stat_silent = 0;
  int unsigned stat_cancels = 0;
  int unsigned stat_dataless [NUM_CPORTS] = '{default: 0};
  int unsigned stat_upgrade_data [NUM_CPORTS] = '{default: 0};
  int unsigned stat_dat_beats [NUM_CPORTS] = '{default: 0};
  int unsigned stat_err_data [NUM_CPORTS] = '{default: 0};  // line transfers with err set
  int unsigned stat_wait_max [NUM_QOS] = '{default: 0};
  int unsigned stat_wait_count [NUM_QOS] = '{default: 0};
  longint unsigned stat_wait_sum [NUM_QOS] = '{default: 0};
  longint unsigned stat_latency_sum = 0;
  int unsigned stat_latency_count = 0;
  int unsigned stat_latency_max = 0;
  int unsigned stat_r_beats [NUM_SLICES] = '{default: 0};
  int unsigned stat_ar [NUM_SLICES] = '{default: 0};
  int unsigned stat_aw [NUM_SLICES] = '{default: 0};
  longint      mem_ar_cycle [NUM_SLICES] = '{default: -1};
  int unsigned counted_ar [NUM_SLICES] = '{default: 0};  // since the last home reset
  int unsigned counted_aw [NUM_SLICES] = '{default: 0};
  int unsigned counted_retries [NUM_CPORTS] = '{default: 0};
  bit          measure = 1'b0;
  bit          cfg_check_read_order = 1'b0;  // no memory read while a data snoop to its line is open

  // LINK LOSS AND STRAY BEATS
  // A test sets cfg_drop_link to make a cluster drop its link acknowledge at once, whatever
  // it has outstanding, and queues home tags for data beats that no tracker expects.
  typedef struct {
    int index;
    int htag;
    bit write;  // DATI_WRITE, else DATI_SNOOP
  } stray_t;

  bit          cfg_drop_link [NUM_CPORTS] = '{default: 1'b0};
  longint      link_drop_cycle [NUM_CPORTS] = '{default: -1};
  // With cfg_link_ack_at_once set, a cluster raises its acknowledge in the cycle after the
  // first one in which the link request is high, the earliest that a registered cluster can
  bit          cfg_link_ack_at_once [NUM_CPORTS] = '{default: 1'b0};
  int          dropped_lines [$];  // lines a cluster held dirty when it dropped its link
  stray_t      stray_queue [NUM_CPORTS][$];
  int unsigned stray_sent [NUM_CPORTS] = '{default: 0};
  int          stray_first_htag [NUM_CPORTS] = '{default: -1};
  int          stray_first_kind [NUM_CPORTS] = '{default: -1};
  // A test sets cfg_bad_snoop_percent to make a cluster answer that share of its
  // snoops with flags out of rule that do not change the outcome: keep after an
  // invalidating snoop, dirty without data, or (with cfg_bad_snoop_data) two
  // beats of data after SNP_INVALID. The model sees the answer the rules give.
  int unsigned cfg_bad_snoop_percent [NUM_CPORTS] = '{default: 0};
  bit          cfg_bad_snoop_data = 1'b0;
  int unsigned bad_snoop_sent [NUM_CPORTS] = '{default: 0};
  int unsigned bad_snoop_data [NUM_CPORTS] = '{default: 0};  // of them with data after SNP_INVALID
  int          bad_snoop_first_htag [NUM_CPORTS] = '{default: -1};
  // With cfg_late_bad_data set, the two beats after SNP_INVALID wait at the cluster until a
  // later snoop of the same home tag reaches the port, or for cfg_late_bad_data cycles
  int unsigned cfg_late_bad_data [NUM_CPORTS] = '{default: 0};
  int unsigned late_bad_reused [NUM_CPORTS] = '{default: 0};  // released by a snoop of their tag
  int unsigned late_bad_timed [NUM_CPORTS] = '{default: 0};  // released by the wait
  longint      last_snoop_answer_cycle [NUM_CPORTS] = '{default: -1};
  int          pending_snoop_htag [NUM_CPORTS] = '{default: -1};  // oldest snoop a cluster holds
  longint      coh_req_fall_cycle [NUM_CPORTS] = '{default: -1};
  longint      coh_ack_fall_cycle [NUM_CPORTS] = '{default: -1};
  int          last_snoop_htag [NUM_CPORTS] = '{default: -1};
  int unsigned snoops_to_line [NUM_CPORTS][int];  // snoops received per pool line

  // Exit sweep of each port in each slice, from the sweep monitor at the filter
  longint      sweep_start_cycle [NUM_CPORTS][NUM_SLICES] = '{default: '{default: -1}};
  longint      sweep_first_cycle [NUM_CPORTS][NUM_SLICES] = '{default: '{default: -1}};
  longint      sweep_last_cycle [NUM_CPORTS][NUM_SLICES] = '{default: '{default: -1}};
  longint      sweep_done_cycle [NUM_CPORTS][NUM_SLICES] = '{default: '{default: -1}};
  int unsigned sweep_sets [NUM_CPORTS][NUM_SLICES] = '{default: '{default: 0}};
  // Last cycle in which each tracker became free, from the tracker monitor
  longint      tracker_free_cycle [NUM_SLICES][NUM_TRK] = '{default: '{default: -1}};
  bit          monitor_bound [2][NUM_SLICES];  // sweep and tracker monitors, one per slice each

  // Acceptance at the slice request input, per line, from the slice monitor
  longint      slice_accept_cycle [line_addr_t];
  longint      line_grant_cycle [int];  // last data or grant received for each pool line

  // Inclusion monitor at the filter writes: cycles a left-out holder may keep its line, 0 off
  int unsigned cfg_inclusion_limit = 4000;
  int unsigned incl_writes = 0;  // filter writes of pool lines checked

  // REPORTING
  function automatic void fail(string message);
    errors++;
    if (errors <= max_reports) begin
      $error("cycle %0d: %s", cycle, message);
    end
  endfunction

  function automatic void check_model(int result, string where);
    if (result != 0) begin
      fail($sformatf("reference model: %s", where));
    end
  endfunction

  // EXIT SWEEP
  // Checks the sweep that the exit requested at the port in cycle request made in every
  // slice: each set passed, at most 8 cycles per set. Returns the cycle of the last sweep
  // operation of every slice, or -1 when a slice shows no sweep for this exit.
  function automatic longint exit_sweep_end(int port, longint request, string what);
    longint last = -1;
    longint longest = 0;
    longint start_delay = 0;
    for (int s = 0; s < NUM_SLICES; s++) begin
      if (sweep_start_cycle[port][s] < request || sweep_last_cycle[port][s] < 0) begin
        fail($sformatf("%s: slice %0d shows no sweep of port %0d after its exit request of cycle %0d",
                       what, s, port, request));
        return -1;
      end
      if (sweep_sets[port][s] != NUM_SETS) begin
        fail($sformatf("%s: the sweep of port %0d in slice %0d passed %0d of %0d sets", what, port,
                       s, sweep_sets[port][s], NUM_SETS));
      end
      if (sweep_last_cycle[port][s] - sweep_first_cycle[port][s] + 1 > 8 * NUM_SETS) begin
        fail($sformatf("%s: the sweep of port %0d in slice %0d took %0d cycles, the bound is %0d",
                       what, port, s, sweep_last_cycle[port][s] - sweep_first_cycle[port][s] + 1,
                       8 * NUM_SETS));
      end
      if (sweep_last_cycle[port][s] - sweep_first_cycle[port][s] + 1 > longest) begin
        longest = sweep_last_cycle[port][s] - sweep_first_cycle[port][s] + 1;
      end
      if (sweep_first_cycle[port][s] - request > start_delay) start_delay = sweep_first_cycle[port][s] - request;
      if (sweep_last_cycle[port][s] > last) last = sweep_last_cycle[port][s];
    end
    $display("cycle %0d: %s: sweep of port %0d started at most %0d cycles after the exit request, took at most %0d cycles (%0.2f per set, bound 8) and ended in cycle %0d",
             cycle, what, port, start_delay, longest, real'(longest) / real'(NUM_SETS), last);
    return last;
  endfunction

  // ADDRESS POOL
  function automatic void pool_build(line_addr_t lines[$]);
    pool_line = new[lines.size()];
    pool_index.delete();
    for (int i = 0; i < lines.size(); i++) begin
      pool_line[i] = lines[i];
      pool_index[lines[i]] = i;
    end
    for (int p = 0; p < NUM_CPORTS; p++) begin
      line_state[p] = new[lines.size()];
      line_id[p] = new[lines.size()];
      for (int i = 0; i < lines.size(); i++) begin
        line_state[p][i] = LS_I;
        line_id[p][i] = 0;
      end
    end
    touched_mark = new[lines.size()];
    touched.delete();
    ihn_model_init(NUM_CPORTS, NUM_SLICES, SLICE_W, SET_W, lines.size());
    for (int i = 0; i < lines.size(); i++) begin
      ihn_model_add_line(i, longint'(lines[i]));
    end
  endfunction

  // Random distinct lines; with num_groups > 0 they fall into that many (slice, set) pairs
  function automatic void pool_random(int unsigned size, int unsigned num_groups);
    line_addr_t lines[$];
    bit         seen[line_addr_t];
    slice_idx_t group_slice[$];
    set_t       group_set[$];
    for (int g = 0; g < num_groups; g++) begin
      group_slice.push_back(slice_idx_t'($urandom_range(NUM_SLICES - 1)));
      group_set.push_back(set_t'($urandom()));
    end
    while (lines.size() < size) begin
      line_addr_t line;
      if (num_groups == 0) begin
        // Lines in the low 1 GiB keep tags small
        line = line_addr_t'({$urandom(), $urandom()}) & line_addr_t'(34'h0_00FF_FFFF);
      end else begin
        int   g;
        tag_t tag;
        g   = $urandom_range(num_groups - 1);
        tag = tag_t'($urandom_range(4095));
        line = line_from(group_slice[g], group_set[g], tag);
      end
      if (!seen.exists(line)) begin
        seen[line] = 1'b1;
        lines.push_back(line);
      end
    end
    pool_build(lines);
  endfunction

  // Lines of one slice and one set
  function automatic void pool_one_set(int unsigned size, slice_idx_t slice, set_t set);
    line_addr_t lines[$];
    for (int i = 0; i < size; i++) begin
      lines.push_back(line_from(slice, set, tag_t'(i + 1)));
    end
    pool_build(lines);
  endfunction

  // DATA PATTERNS
  // Every 64-bit word of a line carries the value's id, its own word index and the line.
  function automatic data_t pattern_beat(line_addr_t line, int unsigned id, int beat);
    data_t data;
    if (id[31]) return io_value_beat(id, beat);
    for (int word = 0; word < 4; word++) begin
      data[word*64+:64] = {id, 3'(beat * 4 + word), line[28:0]};
    end
    return data;
  endfunction

  function automatic bit pattern_decode(line_addr_t line, data_t beat0, data_t beat1,
                                        output int unsigned id);
    data_t beats[2];
    bit    ok;
    beats[0] = beat0;
    beats[1] = beat1;
    id = beat0[63:32];
    ok = 1'b1;
    for (int beat = 0; beat < 2; beat++) begin
      for (int word = 0; word < 4; word++) begin
        if (beats[beat][word*64+:64] !== {id, 3'(beat * 4 + word), line[28:0]}) begin
          ok = 1'b0;
        end
      end
    end
    if (!ok) ok = io_value_decode(line, beat0, beat1, id);
    return ok;
  endfunction

  // Bytes of a value a cluster holds. Merged and atomic results of the caching ports are
  // no data pattern, so their image comes from the model, which computed them. Ids with
  // the top bit set are values merged by I/O writes.
  localparam int unsigned DERIVED_ID_BASE = 32'h4000_0000;

  function automatic data_t value_beat(line_addr_t line, int unsigned id, int beat);
    data_t data;
    if (id < DERIVED_ID_BASE || id[31] || !pool_index.exists(line)) return pattern_beat(line, id, beat);
    for (int word = 0; word < 4; word++) begin
      data[word*64+:64] = ihn_model_value_word(pool_index[line], id, beat * 4 + word);
    end
    return data;
  endfunction

  // Value id of a line: its data pattern, or a merged or atomic value the model computed,
  // or all ones. The model is asked first, because an atomic can restore an earlier pattern
  // and is then a write of its own.
  function automatic int unsigned line_value_id(line_addr_t line, data_t beat0, data_t beat1);
    int unsigned value;
    if (!pool_index.exists(line)) return pattern_decode(line, beat0, beat1, value) ? value : '1;
    for (int word = 0; word < 4; word++) begin
      ihn_model_image_word(word, beat0[word*64+:64]);
      ihn_model_image_word(4 + word, beat1[word*64+:64]);
    end
    value = ihn_model_line_id(pool_index[line]);
    if (value == '1 && !io_value_decode(line, beat0, beat1, value)) value = '1;
    return value;
  endfunction

  function automatic logic [2*DATA_W-1:0] mem_read_line(line_addr_t line);
    if (mem_contents.exists(line)) begin
      return mem_contents[line];
    end
    return {pattern_beat(line, 0, 1), pattern_beat(line, 0, 0)};
  endfunction

  function automatic int unsigned mem_line_value(line_addr_t line, output bit ok);
    logic [2*DATA_W-1:0] value;
    int unsigned         id;
    value = mem_read_line(line);
    id = line_value_id(line, value[DATA_W-1:0], value[2*DATA_W-1:DATA_W]);
    ok = (id != 32'hFFFF_FFFF);
    return id;
  endfunction

  // Lines that a cluster dropped dirty with its link start a new epoch from the value they hold
  // now: a dirty copy's, else memory's. Called at a quiet point.
  function automatic void restart_dropped_line(int index);
    int unsigned id;
    bit          ok;
    id = mem_line_value(pool_line[index], ok);
    for (int p = 0; p < NUM_CPORTS; p++) begin
      if (line_state[p][index] == LS_M || line_state[p][index] == LS_WB) id = line_id[p][index];
    end
    ihn_model_restart_line(index, id);
  endfunction

  function automatic int unsigned new_id();
    new_id = next_id;
    next_id++;
  endfunction

  // SWMR BOOKKEEPING
  function automatic void set_line(int port, int index, line_state_e state);
    if (line_state[port][index] == state) begin
      return;
    end
    if ((line_state[port][index] == LS_I) != (state == LS_I)) begin
      if (state == LS_I) begin
        valid_lines[port]--;
      end else begin
        valid_lines[port]++;
      end
    end
    line_state[port][index] = state;
    if (!touched_mark[index]) begin
      touched_mark[index] = 1'b1;
      touched.push_back(index);
    end
  endfunction

  // One writer or any number of readers, over every line touched this cycle
  function automatic void check_swmr();
    while (touched.size() != 0) begin
      int index;
      int readers;
      int owners;
      string holders;
      index = touched.pop_front();
      touched_mark[index] = 1'b0;
      readers = 0;
      owners = 0;
      holders = "";
      for (int p = 0; p < NUM_CPORTS; p++) begin
        case (line_state[p][index])
          LS_S: readers++;
          LS_E, LS_M, LS_WB: owners++;
          default: ;
        endcase
        if (line_state[p][index] != LS_I) begin
          holders = {holders, $sformatf(" p%0d:%s", p, line_state[p][index].name())};
        end
      end
      if (owners > 1 || (owners == 1 && readers != 0)) begin
        fail($sformatf("SWMR violated on line 0x%0h:%s", pool_line[index], holders));
      end
    end
  endfunction

  function automatic int pick_index();
    int unsigned size;
    size = (cfg_random_lines != 0 && cfg_random_lines < pool_line.size()) ? cfg_random_lines : pool_line.size();
    if (cfg_hot_lines != 0 && $urandom_range(99) < cfg_hot_percent) begin
      return $urandom_range((cfg_hot_lines < size ? cfg_hot_lines : size) - 1);
    end
    return $urandom_range(size - 1);
  endfunction

  function automatic int pick_qos();
    int unsigned roll;
    roll = $urandom_range(99);
    for (int q = 0; q < NUM_QOS; q++) begin
      if (roll < cfg_qos_percent[q]) begin
        return q;
      end
      roll -= cfg_qos_percent[q];
    end
    return 0;
  endfunction

  // I/O PORTS
  // Values merged from I/O writes have ids with bit 31 set, and the reference model holds
  // their bytes.
  import "DPI-C" function int ihn_io_write_byte(
    input int          index,
    input int unsigned id,
    input int          offset
  );
  import "DPI-C" function void ihn_io_write(
    input int              agent,
    input int              index,
    input int unsigned     id,
    input longint unsigned mask
  );
  import "DPI-C" function int ihn_io_read(
    input int              agent,
    input int              index,
    input longint unsigned mask,
    input bit [DATA_W-1:0] beat0,
    input bit [DATA_W-1:0] beat1
  );
  import "DPI-C" function int ihn_io_value_id(
    input  int              index,
    input  bit [DATA_W-1:0] beat0,
    input  bit [DATA_W-1:0] beat1,
    output int unsigned     id
  );
  import "DPI-C" function void ihn_io_value_beat(
    input  int unsigned     id,
    input  int              beat,
    output bit [DATA_W-1:0] data
  );
  // Line requests of the bridges, placed in their lines' order by their snoops
  import "DPI-C" function int ihn_model_io_req(
    input int     ioport,
    input int     op,
    input int     index,
    input longint cycle
  );
  import "DPI-C" function int ihn_model_io_done(
    input int     handle,
    input longint cycle
  );

  localparam int unsigned IO_AGENT_WRITE = 'h10;  // plus the I/O port
  localparam int unsigned IO_AGENT_READ = 'h1000;  // plus 256 times the I/O port, plus the ID
  localparam logic [1:0] IO_FIXED = 2'b00;
  localparam logic [1:0] IO_INCR = 2'b01;
  localparam logic [1:0] IO_WRAP = 2'b10;

  typedef struct {
    bit          write;
    int unsigned id;
    addr_t       addr;
    int unsigned len;          // AxLEN, beats minus one
    int unsigned size;
    logic [1:0]  burst;
    bit          lock;
    int unsigned qos;
    int unsigned strb_percent; // chance of each lane's strobe, 100 for every lane
  } io_burst_t;

  // Settings, per I/O port where indexed
  bit          cfg_io_traffic [NUM_IOPORTS] = '{default: 1'b0};
  bit          cfg_io_with_random = 1'b0;  // tb_top_random adds I/O traffic beside the clusters
  int unsigned cfg_io_issue_percent = 10;
  int unsigned cfg_io_max_reads = 6;
  int unsigned cfg_io_max_writes = 6;
  int unsigned cfg_io_max_bursts = 1024;  // reads and writes together
  bit          cfg_io_line_bursts = 1'b0;  // random bursts of two full beats over one line
  int unsigned cfg_io_ids = 4;
  int unsigned cfg_io_max_len = 15;
  int unsigned cfg_io_write_percent = 50;
  int unsigned cfg_io_full_strobe_percent = 50;
  int unsigned cfg_io_delay_max = 3;  // cycles before each AW, W and AR valid
  int unsigned cfg_io_ready_percent = 70;  // RREADY and BREADY
  int unsigned cfg_io_illegal_percent = 0;
  int unsigned cfg_io_lock_percent = 0;
  int unsigned cfg_io_qos_percent [NUM_QOS] = '{25, 25, 25, 25};

  // Observations
  io_burst_t   io_directed [NUM_IOPORTS][$];
  int unsigned io_outstanding [NUM_IOPORTS] = '{default: 0};
  int unsigned io_counted_req [NUM_IOPORTS] = '{default: 0};  // AR and AW handshakes since reset
  int unsigned stat_io_reads [NUM_IOPORTS] = '{default: 0};
  int unsigned stat_io_writes [NUM_IOPORTS] = '{default: 0};
  int unsigned stat_io_illegal [NUM_IOPORTS] = '{default: 0};
  int unsigned stat_io_slverr [NUM_IOPORTS] = '{default: 0};
  int unsigned stat_io_lines [NUM_IOPORTS] = '{default: 0};

  function automatic bit io_value_decode(line_addr_t line, data_t beat0, data_t beat1,
                                         output int unsigned id);
    id = 32'hFFFF_FFFF;
    if (!pool_index.exists(line)) return 1'b0;
    return ihn_io_value_id(pool_index[line], beat0, beat1, id) != 0;
  endfunction

  function automatic data_t io_value_beat(int unsigned id, int beat);
    bit [DATA_W-1:0] data;
    ihn_io_value_beat(id, beat, data);
    return data_t'(data);
  endfunction

  // A burst that breaks the AXI rules of the I/O ports
  function automatic bit io_burst_illegal(io_burst_t b);
    int unsigned bytes;
    if (b.size > 5) return 1'b1;
    bytes = 1 << b.size;
    case (b.burst)
      IO_INCR: return (b.addr & 40'hFFF) + (b.len + 1) * bytes - (b.addr & (bytes - 1)) > 4096;
      IO_WRAP: return !(b.len inside {1, 3, 7, 15}) || (b.addr & (bytes - 1)) != 0;
      IO_FIXED: return b.len > 15;
      default: return 1'b1;
    endcase
  endfunction

  // Address of beat i as AXI gives it
  function automatic addr_t io_beat_addr(io_burst_t b, int unsigned i);
    addr_t bytes;
    addr_t aligned;
    addr_t wrap;
    addr_t lower;
    bytes = addr_t'(1) << (b.size > 5 ? 5 : b.size);
    aligned = b.addr & ~(bytes - 1);
    case (b.burst)
      IO_FIXED: return b.addr;
      IO_WRAP: begin
        wrap = bytes * (b.len + 1);
        lower = b.addr & ~(wrap - 1);
        return lower + ((b.addr - lower + i * bytes) % wrap);
      end
      default: return i == 0 ? b.addr : aligned + i * bytes;
    endcase
  endfunction

  // Byte lanes of beat i
  function automatic byte_en_t io_beat_lanes(io_burst_t b, int unsigned i);
    addr_t       address;
    int unsigned bytes;
    int unsigned low;
    int unsigned high;
    byte_en_t    lanes;
    bytes = 1 << (b.size > 5 ? 5 : b.size);
    address = io_beat_addr(b, i);
    low = address % 32;
    high = ((address & ~addr_t'(bytes - 1)) % 32) + bytes - 1;
    lanes = '0;
    for (int k = low; k <= high; k++) lanes[k] = 1'b1;
    return lanes;
  endfunction

  function automatic int pick_io_qos();
    int unsigned roll;
    roll = $urandom_range(99);
    for (int q = 0; q < NUM_QOS; q++) begin
      if (roll < cfg_io_qos_percent[q]) return q;
      roll -= cfg_io_qos_percent[q];
    end
    return 0;
  endfunction

  // Directed burst for an I/O port
  function automatic void io_push(int ioport, bit write, int unsigned id, addr_t addr,
                                  int unsigned len, int unsigned size, logic [1:0] burst,
                                  bit lock = 1'b0, int unsigned strb_percent = 100,
                                  int unsigned qos = 0);
    io_directed[ioport].push_back('{
        write: write,
        id: id,
        addr: addr,
        len: len,
        size: size,
        burst: burst,
        lock: lock,
        qos: qos,
        strb_percent: strb_percent
    });
  endfunction

  // Pool of whole 4 KiB pages, so that bursts run over consecutive lines and slices
  function automatic void pool_pages(int unsigned pages);
    line_addr_t lines[$];
    for (int page = 0; page < pages; page++) begin
      line_addr_t base;
      base = line_addr_t'(34'h40 * (1 + page * 3 + $urandom_range(15) * 64));
      for (int i = 0; i < 64; i++) lines.push_back(base + i);
    end
    pool_build(lines);
  endfunction

  // Every top-level test module is compiled beside the harness, and only the one that
  // the plusarg +test=NAME names runs its processes
  function automatic bit test_selected(string name);
    string test;
    return $value$plusargs("test=%s", test) && test == name;
  endfunction

endpackage
