// Snoop filter pipeline of one slice: way banks, set state, s1 to s5.
module ihn_sf
  import ihn_pkg::*;
#(
    parameter int unsigned SLICE_ID = 0
) (
    input logic clk,
    input logic rst_n,

    input  pipe_op_t arb_sf_op_s0,
    output pipe_op_t sf_op_s1,
    output pipe_op_t sf_op_s2,
    output pipe_op_t sf_op_s3,
    output pipe_op_t sf_op_s4,
    output pipe_op_t sf_op_s5,

    // Ways held by active trackers, for the set in s2
    input way_vec_t trk_sf_locked_ways_s2,

    // Ports in the coherence domain, for the victim choice and the sweep
    input cport_vec_t regs_sf_domain,
    input cport_vec_t regs_sf_sweep,   // ports whose presence bits are being swept
    input cport_vec_t regs_sf_silent,  // ports that evict clean lines silently

    output sf_lookup_t sf_dec_lookup_s4,
    input  sf_write_t  dec_sf_write_s5,

    output logic sf_arb_init_done,

    output slc_dbg_rsp_t sf_regs_dbg_rsp,
    output logic         sf_regs_ce,
    output logic         sf_regs_ue,
    output set_t         sf_regs_ue_set,
    output way_t         sf_regs_ue_way,
    output logic         sf_regs_ue_set_state,
    output logic [WAY_W:0] sf_regs_ce_ways,
    output logic           sf_regs_ue_more,

    // Entries that still named a swept port
    output logic                           sf_regs_exerr,
    output logic [NUM_CPORTS-1:0][WAY_W:0] sf_regs_exerr_count,
    output line_addr_t                     sf_regs_exerr_line
);

  localparam int unsigned ENTRY_W = $bits(sf_entry_t);
  localparam int unsigned OP_PAYLOAD_W = $bits(pipe_op_t) - 1;
  localparam int unsigned NUM_STAGES = 5;
  localparam int unsigned COUNT_W = WAY_W + 1;

  typedef logic [ENTRY_CODE_W-1:0] entry_code_t;
  typedef logic [ENTRY_DATA_W-1:0] entry_data_t;
  typedef logic [SETSTATE_CODE_W-1:0] state_code_t;
  typedef logic [SETSTATE_DATA_W-1:0] state_data_t;
  typedef logic [PLRU_W-1:0] plru_t;
  typedef logic [OP_PAYLOAD_W-1:0] op_payload_t;

  // Ops that read the whole set and repair what they find
  function automatic logic scans_set(pipe_kind_e kind);
    return (kind == PK_NEW) || (kind == PK_RERUN) || (kind == PK_CLEAR_LOST) || (kind == PK_SWEEP);
  endfunction

  // Point every tree node on the way's path at the other half
  function automatic plru_t plru_touch(plru_t plru, way_t way);
    plru_t       next;
    int unsigned node;
    next = plru;
    node = 0;
    for (int unsigned level = 0; level < WAY_W; level++) begin
      next[node] = !way[WAY_W-1-level];
      node = 2 * node + 1 + int'(way[WAY_W-1-level]);
    end
    return next;
  endfunction

  // INIT ENGINE
  set_t init_set_q;
  logic init_done_q;
  logic init_active;
  logic init_last;

  assign init_active = !init_done_q;
  assign init_last   = (init_set_q == set_t'(NUM_SETS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_set_q <= '0;
    end else if (init_active) begin
      init_set_q <= init_set_q + set_t'(1);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      init_done_q <= 1'b0;
    end else if (init_active && init_last) begin
      init_done_q <= 1'b1;
    end
  end

  assign sf_arb_init_done = init_done_q;

  // PIPELINE REGISTERS
  // Only the valid bit is reset. The payload loads with a valid op and is ignored
  // otherwise. The s1 payload loads in every cycle instead, because the s0 valid
  // comes late out of arbitration and would otherwise enable every payload bit.
  pipe_op_t stage_op[NUM_STAGES+1];

  assign stage_op[0] = arb_sf_op_s0;

  for (genvar k = 1; k <= NUM_STAGES; k++) begin : g_stage
    logic        valid_q;
    op_payload_t payload_q;
    logic        payload_en;

    assign payload_en = (k == 1) || stage_op[k-1].valid;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        valid_q <= 1'b0;
      end else begin
        valid_q <= stage_op[k-1].valid;
      end
    end

    always_ff @(posedge clk) begin
      if (payload_en) begin
        payload_q <= stage_op[k-1][OP_PAYLOAD_W-1:0];
      end
    end

    assign stage_op[k] = {valid_q, payload_q};
  end

  assign sf_op_s1 = stage_op[1];
  assign sf_op_s2 = stage_op[2];
  assign sf_op_s3 = stage_op[3];
  assign sf_op_s4 = stage_op[4];
  assign sf_op_s5 = stage_op[5];

  // RAMS
  // The wrappers register the read inputs at the end of s0, so the macros read at
  // the end of s1, and register the code words after the row select at the end of
  // s2. They register the write inputs at the end of s5 and write one cycle later,
  // which the set interlock allows for.
  entry_code_t [NUM_WAYS-1:0] bank_rd_code;
  way_vec_t                   bank_wr_en;
  set_t                       wr_set;
  sf_entry_t   [NUM_WAYS-1:0] fix_wr_entry;
  way_vec_t                   dec_wr_ways;
  entry_code_t                dec_wr_code;
  state_code_t                state_rd_code;
  logic                       state_wr_en;
  set_state_t                 state_wr_word;
  state_code_t                state_wr_code;

  // Decide's entry is encoded once, ahead of the way select, so the encoder
  // and the way decode of the s5 write run side by side.
  ihn_secded_enc #(
      .DATA_W(ENTRY_DATA_W)
  ) u_dec_enc (
      .data(entry_data_t'(dec_sf_write_s5.entry)),
      .code(dec_wr_code)
  );

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_way
    entry_data_t fix_data;
    entry_code_t fix_code;
    entry_code_t wr_code;

    assign fix_data = entry_data_t'(fix_wr_entry[w]);

    ihn_secded_enc #(
        .DATA_W(ENTRY_DATA_W)
    ) u_enc (
        .data(fix_data),
        .code(fix_code)
    );

    assign wr_code = dec_wr_ways[w] ? dec_wr_code : fix_code;

    ihn_ram_1r1w #(
        .DEPTH      (NUM_SETS),
        .WIDTH      (ENTRY_CODE_W),
        .READ_STAGE (1'b1),
        .DATA_STAGE (1'b1),
        .WRITE_STAGE(1'b1)
    ) u_bank (
        .clk    (clk),
        .rst_n  (rst_n),
        .rd_en  (arb_sf_op_s0.valid),
        .rd_addr(arb_sf_op_s0.set),
        .rd_data(bank_rd_code[w]),
        .wr_en  (bank_wr_en[w]),
        .wr_addr(wr_set),
        .wr_data(wr_code)
    );
  end

  ihn_secded_enc #(
      .DATA_W(SETSTATE_DATA_W)
  ) u_state_enc (
      .data(state_data_t'(state_wr_word)),
      .code(state_wr_code)
  );

  ihn_ram_1r1w #(
      .DEPTH      (NUM_SETS),
      .WIDTH      (SETSTATE_CODE_W),
      .READ_STAGE (1'b1),
      .DATA_STAGE (1'b1),
      .WRITE_STAGE(1'b1)
  ) u_state_ram (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (arb_sf_op_s0.valid),
      .rd_addr(arb_sf_op_s0.set),
      .rd_data(state_rd_code),
      .wr_en  (state_wr_en),
      .wr_addr(wr_set),
      .wr_data(state_wr_code)
  );

  // S2 TO S3
  entry_code_t [NUM_WAYS-1:0] code_s3;
  state_code_t                state_code_s3;
  way_vec_t                   locked_ways_s3_q;
  cport_vec_t                 domain_s3_q;

  assign code_s3       = bank_rd_code;
  assign state_code_s3 = state_rd_code;

  always_ff @(posedge clk) begin
    if (sf_op_s2.valid) begin
      locked_ways_s3_q <= trk_sf_locked_ways_s2;
      domain_s3_q      <= regs_sf_domain;
    end
  end

  // S3 CORRECTION
  sf_entry_t   [NUM_WAYS-1:0] entry_s3;
  way_vec_t                   ce_ways_s3;
  way_vec_t                   ue_ways_s3;
  logic        [NUM_WAYS-1:0] unused_pad_s3;
  state_data_t                state_data_s3;
  set_state_t                 set_state_s3;
  logic                       state_ce_s3;
  logic                       state_ue_s3;
  logic                       set_lost_s3;
  plru_t                      plru_s3;

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_check
    entry_data_t data;

    ihn_secded_dec #(
        .DATA_W(ENTRY_DATA_W)
    ) u_dec (
        .code      (code_s3[w]),
        .data      (data),
        .single_err(ce_ways_s3[w]),
        .double_err(ue_ways_s3[w])
    );

    assign entry_s3[w] = data[ENTRY_W-1:0];
    assign unused_pad_s3[w] = ^data[ENTRY_DATA_W-1:ENTRY_W];
  end

  ihn_secded_dec #(
      .DATA_W(SETSTATE_DATA_W)
  ) u_state_dec (
      .code      (state_code_s3),
      .data      (state_data_s3),
      .single_err(state_ce_s3),
      .double_err(state_ue_s3)
  );

  // An unreadable set-state word loses the flag, so the set counts as lost
  assign set_state_s3 = state_data_s3;
  assign set_lost_s3 = set_state_s3.lost || state_ue_s3;
  assign plru_s3 = state_ue_s3 ? '0 : set_state_s3.plru;

  // S3 COMPARE
  way_vec_t  valid_ways_s3;
  way_vec_t  hit_ways_s3;
  way_vec_t  shareless_ways_s3;
  way_t      hit_way_s3;

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_compare
    assign valid_ways_s3[w] = !ue_ways_s3[w] && (entry_s3[w].state != ST_I);
    assign hit_ways_s3[w] = valid_ways_s3[w] && (entry_s3[w].tag == sf_op_s3.tag);
    assign shareless_ways_s3[w] = ((entry_s3[w].presence & domain_s3_q) == '0);
  end

  // At most one way hits, so the hit way is ORed together
  always_comb begin
    hit_way_s3 = '0;
    for (int unsigned w = 0; w < NUM_WAYS; w++) begin
      if (hit_ways_s3[w]) begin
        hit_way_s3 = hit_way_s3 | way_t'(w);
      end
    end
  end

  // S3 VICTIM
  logic       victim_ok_s3;
  logic       victim_free_s3;
  way_t       victim_way_s3;
  way_vec_t   victim_onehot_s3;
  way_vec_t   victim_pick_s3;
  sf_lookup_t lookup_s3;

  ihn_sf_victim u_victim (
      .valid_ways    (valid_ways_s3),
      .shareless_ways(shareless_ways_s3),
      .locked_ways   (locked_ways_s3_q),
      .plru          (plru_s3),
      .victim_ok     (victim_ok_s3),
      .victim_free   (victim_free_s3),
      .victim_way    (victim_way_s3),
      .victim_onehot (victim_onehot_s3)
  );

  assign victim_pick_s3 = victim_free_s3 ? '0 : victim_onehot_s3;

  // The hit and victim entries are picked in s4 from the registered ways,
  // because correction, compare or victim choice and a 16-way select do not fit
  // in one cycle.
  assign lookup_s3 = '{
          hit: |hit_ways_s3,
          way: hit_way_s3,
          entry: '0,
          lost: set_lost_s3 || (|ue_ways_s3),
          victim_ok: victim_ok_s3,
          victim_way: victim_way_s3,
          victim_entry: '0
      };

  // S3 TO S4
  sf_lookup_t                lookup_s4_q;
  way_vec_t                  hit_ways_s4_q;
  way_vec_t                  victim_pick_s4_q;
  sf_entry_t  [NUM_WAYS-1:0] entry_s4_q;
  way_vec_t                  ce_ways_s4_q;
  way_vec_t                  ue_ways_s4_q;
  set_state_t                set_state_s4_q;  // lost and pseudo-LRU after the error rules
  logic                      state_ce_s4_q;
  logic                      state_ue_s4_q;

  always_ff @(posedge clk) begin
    if (sf_op_s3.valid) begin
      lookup_s4_q    <= lookup_s3;
      hit_ways_s4_q  <= hit_ways_s3;
      victim_pick_s4_q <= victim_pick_s3;
      entry_s4_q     <= entry_s3;
      ce_ways_s4_q   <= ce_ways_s3;
      ue_ways_s4_q   <= ue_ways_s3;
      set_state_s4_q <= '{lost: set_lost_s3, plru: plru_s3};
      state_ce_s4_q  <= state_ce_s3;
      state_ue_s4_q  <= state_ue_s3;
    end
  end

  // S4 HIT AND VICTIM ENTRIES
  sf_entry_t hit_entry_s4;
  sf_entry_t victim_entry_s4;

  always_comb begin
    hit_entry_s4 = '0;
    victim_entry_s4 = '0;
    for (int unsigned w = 0; w < NUM_WAYS; w++) begin
      if (hit_ways_s4_q[w]) begin
        hit_entry_s4 = hit_entry_s4 | entry_s4_q[w];
      end
      if (victim_pick_s4_q[w]) begin
        victim_entry_s4 = victim_entry_s4 | entry_s4_q[w];
      end
    end
  end

  always_comb begin
    sf_dec_lookup_s4 = lookup_s4_q;
    sf_dec_lookup_s4.entry = hit_entry_s4;
    sf_dec_lookup_s4.victim_entry = victim_entry_s4;
  end

  // DEBUG READ
  // The raw code words go out one cycle after s3, uncorrected.
  logic        dbg_valid_s3;
  logic        dbg_valid_q;
  entry_code_t dbg_entry_code_q;
  state_code_t dbg_state_code_q;

  assign dbg_valid_s3 = sf_op_s3.valid && (sf_op_s3.kind == PK_DEBUG);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dbg_valid_q <= 1'b0;
    end else begin
      dbg_valid_q <= dbg_valid_s3;
    end
  end

  always_ff @(posedge clk) begin
    if (dbg_valid_s3) begin
      dbg_entry_code_q <= code_s3[sf_op_s3.way];
      dbg_state_code_q <= state_code_s3;
    end
  end

  assign sf_regs_dbg_rsp = '{
          valid: dbg_valid_q,
          entry_code: dbg_entry_code_q,
          state_code: dbg_state_code_q
      };

  // S4 SWEEP
  // Every way that names a swept port loses those bits, and an entry left with no
  // presence becomes I. In a lost set presence is a superset of the holders by
  // design, so naming a port there is no exit error. The masks are registered
  // from the configuration, so a sweep in s4 uses the configuration of its s3
  // cycle. A port joins the sweep a cycle after its bit rises, and its first
  // sweep op reaches s4 four cycles later, so the mask is in force by then.
  logic                                 sweep_s4;
  cport_vec_t                           sweep_mask_q;
  cport_vec_t                           loud_mask_q;  // swept ports that report exit errors
  cport_vec_t                           sweep_mask_s4;
  cport_vec_t                           exerr_mask_s4;
  way_vec_t                             sweep_ways_s4;
  way_vec_t                             exerr_ways_s4;
  sf_entry_t [NUM_WAYS-1:0]             swept_entry_s4;
  logic      [NUM_CPORTS-1:0][COUNT_W-1:0] exerr_count_s4;
  logic                                 exerr_found_s4;
  way_t                                 exerr_way_s4;
  way_vec_t                             unused_exerr_onehot_s4;
  line_addr_t                           exerr_line_s4;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sweep_mask_q <= '0;
      loud_mask_q  <= '0;
    end else begin
      sweep_mask_q <= regs_sf_sweep & ~regs_sf_domain;
      loud_mask_q  <= regs_sf_sweep & ~regs_sf_domain & ~regs_sf_silent;
    end
  end

  assign sweep_s4 = sf_op_s4.valid && (sf_op_s4.kind == PK_SWEEP);
  assign sweep_mask_s4 = sweep_mask_q;
  assign exerr_mask_s4 = set_state_s4_q.lost ? '0 : loud_mask_q;

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_sweep
    logic       named;
    cport_vec_t left;

    assign named = !ue_ways_s4_q[w] && (entry_s4_q[w].state != ST_I)
        && ((entry_s4_q[w].presence & sweep_mask_s4) != '0);
    assign left = entry_s4_q[w].presence & ~sweep_mask_s4;
    assign sweep_ways_s4[w] = sweep_s4 && named;
    assign exerr_ways_s4[w] = sweep_ways_s4[w] && ((entry_s4_q[w].presence & exerr_mask_s4) != '0);

    always_comb begin
      swept_entry_s4[w] = entry_s4_q[w];
      swept_entry_s4[w].presence = left;
      if (left == '0) begin
        swept_entry_s4[w].state = ST_I;
      end
    end
  end

  always_comb begin
    for (int unsigned port = 0; port < NUM_CPORTS; port++) begin
      exerr_count_s4[port] = '0;
      for (int unsigned w = 0; w < NUM_WAYS; w++) begin
        exerr_count_s4[port] = exerr_count_s4[port]
            + COUNT_W'(exerr_ways_s4[w] && entry_s4_q[w].presence[port] && exerr_mask_s4[port]);
      end
    end
  end

  ihn_first_set #(
      .N(NUM_WAYS)
  ) u_exerr_first (
      .vec   (exerr_ways_s4),
      .found (exerr_found_s4),
      .idx   (exerr_way_s4),
      .onehot(unused_exerr_onehot_s4)
  );

  assign exerr_line_s4 = line_from(slice_idx_t'(SLICE_ID), sf_op_s4.set,
                                   entry_s4_q[exerr_way_s4].tag);

  // Error counts of this op
  logic [COUNT_W-1:0] ce_ways_s4;
  logic [COUNT_W-1:0] ue_ways_count_s4;

  always_comb begin
    ce_ways_s4 = COUNT_W'(state_ce_s4_q);
    ue_ways_count_s4 = COUNT_W'(state_ue_s4_q);
    for (int unsigned w = 0; w < NUM_WAYS; w++) begin
      ce_ways_s4 = ce_ways_s4 + COUNT_W'(ce_ways_s4_q[w]);
      ue_ways_count_s4 = ue_ways_count_s4 + COUNT_W'(ue_ways_s4_q[w]);
    end
  end

  // S4 REPAIR PLAN
  logic                     scan_s4;
  logic                     way_ue_any_s4;
  logic                     lost_next_s4;
  way_vec_t                 fix_ways_s4;
  sf_entry_t [NUM_WAYS-1:0] fix_entry_s4;
  logic                     state_fix_s4;
  logic                     ce_report_s4;
  logic                     ue_report_s4;
  logic                     ue_set_state_s4;
  logic                     ue_found_s4;
  way_t                     ue_way_s4;
  way_vec_t                 unused_ue_onehot_s4;

  assign scan_s4 = sf_op_s4.valid && scans_set(sf_op_s4.kind);
  assign way_ue_any_s4 = |ue_ways_s4_q;

  // A clear of the flag still keeps an error that the same op finds
  assign lost_next_s4 = (set_state_s4_q.lost && (sf_op_s4.kind != PK_CLEAR_LOST)) || way_ue_any_s4;

  assign fix_ways_s4 = scan_s4 ? (ce_ways_s4_q | ue_ways_s4_q | sweep_ways_s4) : '0;

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_fix
    assign fix_entry_s4[w] = ue_ways_s4_q[w] ? '0 : sweep_ways_s4[w] ? swept_entry_s4[w]
        : entry_s4_q[w];
  end

  assign state_fix_s4 = scan_s4 &&
      (state_ce_s4_q || state_ue_s4_q || (lost_next_s4 != set_state_s4_q.lost));
  assign ce_report_s4 = scan_s4 && ((|ce_ways_s4_q) || state_ce_s4_q);
  assign ue_report_s4 = scan_s4 && (way_ue_any_s4 || state_ue_s4_q);
  assign ue_set_state_s4 = scan_s4 && state_ue_s4_q;

  ihn_first_set #(
      .N(NUM_WAYS)
  ) u_ue_first (
      .vec   (ue_ways_s4_q),
      .found (ue_found_s4),
      .idx   (ue_way_s4),
      .onehot(unused_ue_onehot_s4)
  );

  // S4 TO S5
  way_vec_t                  fix_ways_s5_q;
  logic                      state_fix_s5_q;
  logic                      ce_report_s5_q;
  logic                      ue_report_s5_q;
  logic                      ue_set_state_s5_q;
  sf_entry_t  [NUM_WAYS-1:0] fix_entry_s5_q;
  set_state_t                set_state_s5_q;  // set-state word before the touch
  way_t                      ue_way_s5_q;
  logic [COUNT_W-1:0]        ce_ways_s5_q;
  logic                      ue_more_s5_q;
  logic                      exerr_s5_q;
  logic [NUM_CPORTS-1:0][COUNT_W-1:0] exerr_count_s5_q;
  line_addr_t                exerr_line_s5_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fix_ways_s5_q     <= '0;
      state_fix_s5_q    <= 1'b0;
      ce_report_s5_q    <= 1'b0;
      ue_report_s5_q    <= 1'b0;
      ue_set_state_s5_q <= 1'b0;
      exerr_s5_q        <= 1'b0;
    end else begin
      fix_ways_s5_q     <= fix_ways_s4;
      state_fix_s5_q    <= state_fix_s4;
      ce_report_s5_q    <= ce_report_s4;
      ue_report_s5_q    <= ue_report_s4;
      ue_set_state_s5_q <= ue_set_state_s4;
      exerr_s5_q        <= exerr_found_s4;
    end
  end

  always_ff @(posedge clk) begin
    if (sf_op_s4.valid) begin
      fix_entry_s5_q <= fix_entry_s4;
      set_state_s5_q <= '{lost: lost_next_s4, plru: set_state_s4_q.plru};
      ue_way_s5_q    <= ue_found_s4 ? ue_way_s4 : '0;
      ce_ways_s5_q   <= scan_s4 ? ce_ways_s4 : '0;
      ue_more_s5_q   <= scan_s4 && (ue_ways_count_s4 > COUNT_W'(1));
      exerr_count_s5_q <= exerr_count_s4;
      exerr_line_s5_q  <= exerr_line_s4;
    end
  end

  // S5 WRITES
  // Decide's write of a way wins over the repair of that way. The init engine owns
  // the write ports until it is done, and no op runs before that.
  way_vec_t dec_ways_s5;
  logic     touch_s5;
  plru_t    plru_next_s5;

  assign dec_ways_s5 = dec_sf_write_s5.valid ? (way_vec_t'(1) << dec_sf_write_s5.way) : '0;
  assign touch_s5 = dec_sf_write_s5.valid && dec_sf_write_s5.touch;
  assign plru_next_s5 = touch_s5 ? plru_touch(
      set_state_s5_q.plru, dec_sf_write_s5.way
  ) : set_state_s5_q.plru;

  assign wr_set = init_active ? init_set_q : sf_op_s5.set;

  for (genvar w = 0; w < NUM_WAYS; w++) begin : g_write
    assign bank_wr_en[w] = init_active || dec_ways_s5[w] || fix_ways_s5_q[w];
    assign dec_wr_ways[w] = !init_active && dec_ways_s5[w];
    assign fix_wr_entry[w] = init_active ? '0 : fix_entry_s5_q[w];
  end

  assign state_wr_en = init_active || touch_s5 || state_fix_s5_q;
  assign state_wr_word = init_active ? '0 : '{lost: set_state_s5_q.lost, plru: plru_next_s5};

  // ERROR REPORTS
  assign sf_regs_ce = ce_report_s5_q;
  assign sf_regs_ue = ue_report_s5_q;
  assign sf_regs_ue_set = sf_op_s5.set;
  assign sf_regs_ue_way = ue_way_s5_q;
  assign sf_regs_ue_set_state = ue_set_state_s5_q;
  assign sf_regs_ce_ways = ce_report_s5_q ? ce_ways_s5_q : '0;
  assign sf_regs_ue_more = ue_report_s5_q && ue_more_s5_q;
  assign sf_regs_exerr = exerr_s5_q;
  assign sf_regs_exerr_count = exerr_s5_q ? exerr_count_s5_q : '0;
  assign sf_regs_exerr_line = exerr_line_s5_q;

endmodule
