// Read side of the I/O bridge: AR bursts split into READ_ONCE lines, reorder buffer and R.
module ihn_iobridge_rd
  import ihn_pkg::*;
  import ihn_io_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic regs_io_init_done,

    // AXI4 read channels
    input  logic   io_hn_ar_valid,
    input  io_ax_t io_hn_ar,
    output logic   hn_io_ar_ready,
    output logic   hn_io_r_valid,
    output io_r_t  hn_io_r,
    input  logic   io_hn_r_ready,

    // New line requests
    output logic                       rd_req_valid,
    output line_addr_t                 rd_req_line,
    output qos_t                       rd_req_qos,
    output logic       [RD_SLOT_W-1:0] rd_req_slot,
    input  logic                       rd_req_ready,

    // Line request of every slot, for re-sends
    output line_addr_t [RD_SLOTS-1:0] rd_slot_line,
    output qos_t       [RD_SLOTS-1:0] rd_slot_qos,

    // ERR answer and read data of a slot
    input logic                  rsp_err_valid,
    input logic  [RD_SLOT_W-1:0] rsp_err_slot,
    input logic                  dat_valid,
    input cdat_t                 dat,

    // Events
    output logic               rd_ar_taken,
    output logic               rd_axi_err,
    output logic [IO_ID_W-1:0] rd_axi_err_id
);

  localparam int unsigned R_OUT_DEPTH = 3;
  localparam int unsigned R_OUT_COUNT_W = $clog2(R_OUT_DEPTH + 1);
  localparam int unsigned RAM_DEPTH = 2 * RD_SLOTS;
  localparam int unsigned PAGE_OFFSET_W = 12;

  typedef logic [RD_SLOT_W-1:0] slot_t;

  // An R beat in the output queue, answered OKAY or SLVERR
  typedef struct packed {
    logic [IO_ID_W-1:0] id;
    data_t              data;
    logic               slverr;
    logic               last;
  } r_beat_t;
  typedef logic [RD_BURST_W-1:0] burst_t;

  // Where R goes on in a burst: the next beat's address within its page, the
  // beats after it, and whether that beat leaves its line
  typedef struct packed {
    logic [PAGE_OFFSET_W-1:0] addr;
    logic [7:0]               left;
    logic                     line_change;
  } r_pos_t;

  // BURST TABLE
  logic       [ RD_BURSTS-1:0]                burst_valid_q;
  io_ax_t     [ RD_BURSTS-1:0]                burst_ax_q;
  logic       [ RD_BURSTS-1:0]                burst_err_q;
  logic       [ RD_BURSTS-1:0]                burst_split_done_q;
  logic       [ RD_BURSTS-1:0]                burst_first_valid_q;
  slot_t      [ RD_BURSTS-1:0]                burst_first_slot_q;
  // The diagonal of the age matrix is always zero and is kept for the plain
  // indexing; synthesis removes its flops.
  logic       [ RD_BURSTS-1:0][RD_BURSTS-1:0] burst_older_q;  // [i][j]: i is older than j
  logic       [ RD_BURSTS-1:0][RD_BURSTS-1:0] burst_same_id_q;
  slot_t      [ RD_BURSTS-1:0]                burst_cur_slot_q;  // line of the next R beat
  r_pos_t     [ RD_BURSTS-1:0]                burst_pos_q;
  logic       [ RD_BURSTS-1:0]                burst_cur_in_q;  // that line has both beats

  // REORDER SLOTS
  logic       [  RD_SLOTS-1:0]                slot_alloc_q;
  logic       [  RD_SLOTS-1:0][          1:0] slot_got_q;
  logic       [  RD_SLOTS-1:0]                slot_err_q;
  logic       [  RD_SLOTS-1:0]                slot_refused_q;  // answered ERR, no data
  logic       [  RD_SLOTS-1:0]                slot_next_valid_q;
  slot_t      [  RD_SLOTS-1:0]                slot_next_q;
  line_addr_t [  RD_SLOTS-1:0]                slot_line_q;
  qos_t       [  RD_SLOTS-1:0]                slot_qos_q;
  logic       [  RD_SLOTS-1:0][  IO_ID_W-1:0] slot_id_q;

  // AR ACCEPT
  logic                                       burst_free_found;
  burst_t                                     burst_free_idx;
  logic       [ RD_BURSTS-1:0]                burst_free_onehot;
  logic                                       ar_take;
  logic                                       ar_err;
  logic                                       split_push;
  logic                                       split_in_ready;
  logic                                       split_head_valid;
  logic       [RD_BURST_W-1:0]                split_head_bits;
  burst_t                                     split_head;
  logic                                       split_pop;

  ihn_first_set #(
      .N(RD_BURSTS)
  ) u_burst_free (
      .vec   (~burst_valid_q),
      .found (burst_free_found),
      .idx   (burst_free_idx),
      .onehot(burst_free_onehot)
  );

  // AR is registered at the edge in a two-entry queue whose room comes from its
  // own count, so the rule check and the burst table see only flops.
  logic   ar_room;
  logic   ar_in_valid;
  io_ax_t ar_in;
  logic   ar_accept;

  ihn_fifo #(
      .WIDTH($bits(io_ax_t)),
      .DEPTH(2)
  ) u_ar_in (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (ar_accept),
      .in_ready (ar_room),
      .in_data  (io_hn_ar),
      .out_valid(ar_in_valid),
      .out_ready(ar_take),
      .out_data (ar_in),
      .count    ()
  );

  // READ BURST LIMIT
  // The bursts accepted and not yet answered are counted, and the limit flag
  // is registered, so ARREADY comes from flops only.
  localparam int unsigned HELD_W = $clog2(RD_BURSTS + 1);

  logic              ar_finish;
  logic [HELD_W-1:0] ar_held_q;
  logic [HELD_W-1:0] ar_held_next;
  logic              ar_full_q;

  assign ar_accept = io_hn_ar_valid && hn_io_ar_ready;
  assign ar_held_next = ar_held_q + HELD_W'(ar_accept) - HELD_W'(ar_finish);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_held_q <= '0;
      ar_full_q <= 1'b0;
    end else begin
      ar_held_q <= ar_held_next;
      ar_full_q <= (ar_held_next == HELD_W'(RD_BURSTS));
    end
  end

  assign hn_io_ar_ready = regs_io_init_done && ar_room && !ar_full_q;
  assign ar_take = ar_in_valid && burst_free_found && split_in_ready;
  assign ar_err = axi_rule_error(ar_in);
  // Every burst joins the split queue, and one that breaks the rules leaves it
  // unsplit, so the rule check stays off the queue's enables
  assign split_push = ar_take;

  assign rd_ar_taken = ar_take;

  // RULE BREAK EVENT
  // The event is judged on a register of the handshaken AR, not at the head of
  // the input queue, so that it comes a fixed cycle after the handshake, in the
  // same cycle as that of a write handshaken with it.
  logic     ar_check_valid_q;
  ax_rule_t ar_check_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ar_check_valid_q <= 1'b0;
    end else begin
      ar_check_valid_q <= ar_accept;
    end
  end

  always_ff @(posedge clk) begin
    if (ar_accept) begin
      ar_check_q <= ax_rule(io_hn_ar);
    end
  end

  assign rd_axi_err = ar_check_valid_q && ax_rule_error(ar_check_q);
  assign rd_axi_err_id = ar_check_q.id;

  // Bursts are split in AR order, one at a time
  ihn_fifo #(
      .WIDTH(RD_BURST_W),
      .DEPTH(RD_BURSTS)
  ) u_split_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (split_push),
      .in_ready (split_in_ready),
      .in_data  (burst_free_idx),
      .out_valid(split_head_valid),
      .out_ready(split_pop),
      .out_data (split_head_bits),
      .count    ()
  );

  assign split_head = burst_t'(split_head_bits);

  // SPLITTER
  // The head burst is fetched from the table into the fetch registers, loaded
  // into the split registers with its line count, and split from there. The
  // fetch holds the next burst while one is split, so bursts still follow each
  // other without a gap. The free slot is picked a cycle ahead, leaving out the
  // one being taken.
  logic                      fetch_valid_q;
  logic                      fetch_load;
  logic                      fetch_move;
  burst_t                    fetch_burst_q;
  io_ax_t                    fetch_ax_q;
  logic                      fetch_err_q;
  logic                      split_valid_q;
  logic                      split_load;
  burst_t                    split_burst_q;
  io_ax_t                    split_ax;
  logic                      split_started_q;
  line_addr_t                split_line;
  logic       [         8:0] split_left;
  slot_t                     split_prev_q;
  slot_t                     split_first_q;
  logic                      split_last;
  logic                      split_take;
  slot_t                     split_first_slot;
  logic                      free_pick_found;
  slot_t                     free_pick_idx;
  logic       [RD_SLOTS-1:0] free_pick_onehot;
  logic                      slot_free_found;
  slot_t                     slot_free_idx;
  logic       [RD_SLOTS-1:0] slot_free_onehot;

  assign fetch_move = fetch_valid_q && !split_valid_q;
  assign fetch_load = split_head_valid && (!fetch_valid_q || fetch_move);
  assign split_load = fetch_move && !fetch_err_q;
  assign split_pop = fetch_load;
  assign split_last = (split_left == 9'd1);
  assign split_first_slot = split_started_q ? split_first_q : slot_free_idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_valid_q <= 1'b0;
    end else if (fetch_load || fetch_move) begin
      fetch_valid_q <= fetch_load;
    end
  end

  always_ff @(posedge clk) begin
    if (fetch_load) begin
      fetch_burst_q <= split_head;
      fetch_ax_q    <= burst_ax_q[split_head];
      fetch_err_q   <= burst_err_q[split_head];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      split_valid_q <= 1'b0;
    end else if (split_load || (split_take && split_last)) begin
      split_valid_q <= split_load;
    end
  end

  always_ff @(posedge clk) begin
    if (split_load) begin
      split_burst_q   <= fetch_burst_q;
      split_ax        <= fetch_ax_q;
      split_line      <= line_of(fetch_ax_q.addr);
      split_left      <= burst_lines(fetch_ax_q);
      split_started_q <= 1'b0;
    end else if (split_take) begin
      split_line      <= next_burst_line(split_line, split_ax);
      split_left      <= split_left - 9'd1;
      split_started_q <= 1'b1;
    end
  end

  ihn_first_set #(
      .N(RD_SLOTS)
  ) u_slot_free (
      .vec   (~slot_alloc_q & ~(split_take ? slot_free_onehot : '0)),
      .found (free_pick_found),
      .idx   (free_pick_idx),
      .onehot(free_pick_onehot)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_free_found <= 1'b0;
    end else begin
      slot_free_found <= free_pick_found;
    end
  end

  always_ff @(posedge clk) begin
    slot_free_idx    <= free_pick_idx;
    slot_free_onehot <= free_pick_onehot;
  end

  // The splitter takes a slot for every line and goes on. A line waits in its
  // slot while an earlier same-ID read of its line has not got its data.
  assign split_take = split_valid_q && slot_free_found;

  // LINE ISSUE
  logic  [RD_SLOTS-1:0]                          slot_done;
  logic  [RD_SLOTS-1:0][IO_ID_W+LINE_ADDR_W-1:0] slot_key;
  logic                                          issue_valid;
  slot_t                                         issue_slot;

  always_comb begin
    for (int unsigned slot = 0; slot < RD_SLOTS; slot++) begin
      slot_done[slot] = (slot_got_q[slot] == 2'b11);
      slot_key[slot]  = {slot_id_q[slot], slot_line_q[slot]};
    end
  end

  ihn_iobridge_issue #(
      .N    (RD_SLOTS),
      .KEY_W(IO_ID_W + LINE_ADDR_W)
  ) u_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .new_valid  (split_take),
      .new_idx    (slot_free_idx),
      .new_key    ({split_ax.id, split_line}),
      .slot_key   (slot_key),
      .slot_live  (slot_alloc_q),
      .slot_done  (slot_done),
      .issue_valid(issue_valid),
      .issue_idx  (issue_slot),
      .issue_ready(rd_req_ready)
  );

  assign rd_req_valid = issue_valid;
  assign rd_req_line  = slot_line_q[issue_slot];
  assign rd_req_qos   = slot_qos_q[issue_slot];
  assign rd_req_slot  = issue_slot;

  always_ff @(posedge clk) begin
    if (split_take) begin
      split_prev_q <= slot_free_idx;
      if (!split_started_q) begin
        split_first_q <= slot_free_idx;
      end
    end
  end

  // R ENGINE
  logic                          next_valid_q;  // burst to start after the active one
  burst_t                        next_idx_q;
  logic                          r_active_q;
  burst_t                        r_burst_q;
  logic    [        IO_ID_W-1:0] r_id_q;
  logic    [                7:0] r_len_q;
  logic    [                2:0] r_size_q;
  logic    [                1:0] r_burst_type_q;
  logic                          r_err_q;
  addr_t                         r_addr_q;
  logic    [                7:0] r_left_q;
  slot_t                         r_slot_q;
  slot_t                         r_first_q;
  logic                          r_half;
  logic                          r_ready;
  logic                          r_space;
  logic                          r_fire;
  logic                          r_last;
  logic                          r_line_change;
  logic                          r_free_cur;
  logic                          r_free_first;
  logic    [       RD_SLOTS-1:0] slot_free_mask;
  logic    [      RD_BURSTS-1:0] r_finish_onehot;
  logic    [      RD_BURSTS-1:0] r_eligible;
  logic                          r_start_found;
  burst_t                        r_start_idx;
  logic                          r_start;
  logic                          r_park;
  logic                          r_switch;
  logic                          r_other_ready_q;
  logic                          next_load;
  logic    [      RD_BURSTS-1:0] r_park_onehot;
  logic                          stage_valid_q;
  logic    [        IO_ID_W-1:0] stage_id_q;
  logic                          stage_slverr_q;
  logic                          stage_last_q;
  logic                          stage_zero_q;
  logic                          unused_out_in_ready;
  logic    [  R_OUT_COUNT_W-1:0] out_count;
  r_beat_t                       out_entry;
  r_beat_t                       out_head;
  logic    [         DATA_W-1:0] ram_rd_data;
  logic    [$bits(r_beat_t)-1:0] out_bits;

  assign r_half  = r_addr_q[LINE_OFFSET_W-1];
  assign r_last  = (r_left_q == '0);
  assign r_space = (32'(out_count) + 32'(stage_valid_q)) < R_OUT_DEPTH;
  // A burst never crosses a 4 KiB page, so the next beat address and the line
  // change are found from the low 12 address bits. The line change of the beat
  // in r_addr_q is kept in a flop, found when the beat's address is loaded, so
  // the handshake and the slot lookups that follow it start from flops.
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic beat_line_change(logic [11:0] addr, logic [2:0] size, logic [7:0] len,
                                            logic [1:0] burst);
    addr_t next;
    next = next_beat_addr(addr_t'(addr), size, len, burst);
    return next[11:LINE_OFFSET_W] != addr[11:LINE_OFFSET_W];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  addr_t r_next_low;
  logic  r_line_change_q;
  logic  unused_next_low;

  assign r_next_low = next_beat_addr(addr_t'(r_addr_q[11:0]), r_size_q, r_len_q, r_burst_type_q);
  assign r_line_change = r_line_change_q;
  assign unused_next_low = ^r_next_low[ADDR_W-1:12];

  // CURRENT AND NEXT SLOT
  // The done flag of the current slot and the slot of the next line are held in
  // registers, so the R handshake does not wait on a slot lookup. Both are
  // looked up for the current slot, the next slot and the slot where the next
  // burst goes on, and picked late by the handshake.
  logic  r_cur_done_q;
  logic  r_nxt_valid_q;
  slot_t r_nxt_slot_q;
  slot_t r_start_slot;
  logic  r_move;

  assign r_start_slot = burst_cur_slot_q[next_idx_q];
  assign r_move = r_fire && r_line_change;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_cur_done_q  <= 1'b0;
      r_nxt_valid_q <= 1'b0;
    end else if (r_start) begin
      r_cur_done_q  <= (slot_got_q[r_start_slot] == 2'b11);
      r_nxt_valid_q <= slot_next_valid_q[r_start_slot];
    end else if (r_move) begin
      r_cur_done_q  <= (slot_got_q[r_nxt_slot_q] == 2'b11);
      r_nxt_valid_q <= slot_next_valid_q[r_nxt_slot_q];
    end else begin
      r_cur_done_q  <= (slot_got_q[r_slot_q] == 2'b11);
      r_nxt_valid_q <= slot_next_valid_q[r_slot_q];
    end
  end

  always_ff @(posedge clk) begin
    if (r_start) begin
      r_nxt_slot_q <= slot_next_q[r_start_slot];
    end else if (r_move) begin
      r_nxt_slot_q <= slot_next_q[r_nxt_slot_q];
    end else begin
      r_nxt_slot_q <= slot_next_q[r_slot_q];
    end
  end

  // A line is answered only once both of its beats are in, because an error on
  // either beat makes every beat of the line SLVERR. The next line's slot must be
  // known before the beat that leaves this line.
  assign r_ready = r_err_q || (r_cur_done_q && (r_last || !r_line_change || r_nxt_valid_q));
  assign r_fire  = r_active_q && r_ready && r_space;

  always_comb begin
    r_free_cur   = 1'b0;
    r_free_first = 1'b0;
    if (r_fire && !r_err_q) begin
      if (r_burst_type_q == AXI_BURST_WRAP) begin
        // The first line can come back at the end of a wrap, so it is kept until the last beat
        r_free_cur   = r_last || (r_line_change && r_slot_q != r_first_q);
        r_free_first = r_last;
      end else begin
        r_free_cur = r_last || r_line_change;
      end
    end
  end

  always_comb begin
    slot_free_mask = '0;
    if (r_free_cur) begin
      slot_free_mask[r_slot_q] = 1'b1;
    end
    if (r_free_first) begin
      slot_free_mask[r_first_q] = 1'b1;
    end
  end

  assign r_finish_onehot = (r_fire && r_last) ? (RD_BURSTS'(1) << r_burst_q) : '0;

  // PARK
  // A burst whose next line is not in yet gives R up at the line boundary when
  // a burst of another ID can go, and keeps its slots. Its position goes back
  // to the burst table, and it is picked again once that line is in. The
  // current line is never partly sent, because its done flag only rises.
  logic next_other_id;

  assign next_other_id = burst_ax_q[next_idx_q].id != r_id_q;
  assign r_park = r_active_q && !r_err_q && !r_cur_done_q && r_other_ready_q;
  // The held pick treated the parked burst as finished, so only a fully split
  // burst of another ID may take its place at once. Any other pick is redone.
  // That test is registered, and it is cleared whenever the held pick or the
  // active burst changes, to keep the ID compare off the start path.
  logic next_switch_ok_q;

  assign r_switch = r_park && next_switch_ok_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_switch_ok_q <= 1'b0;
    end else begin
      next_switch_ok_q <= r_active_q && next_valid_q && !next_load && next_other_id
          && burst_split_done_q[next_idx_q];
    end
  end
  assign r_park_onehot = r_park ? (RD_BURSTS'(1) << r_burst_q) : '0;

  // NEXT BURST
  // The burst to start after the active one is picked a cycle ahead and held in
  // next_idx_q, so the start of a burst depends on the R handshake only. The pick
  // treats the active burst and the held one as finished, because both end first
  // or the active one parks and the pick is redone. A burst starts, or goes on
  // after a park, when it is the oldest of its ID and the line of its next beat
  // is in. A burst still being split starts only when no older burst is left,
  // because its later lines may need slots that older bursts hold.
  logic [RD_BURSTS-1:0] burst_leaving;

  always_comb begin
    burst_leaving = '0;
    if (r_active_q) begin
      burst_leaving[r_burst_q] = 1'b1;
    end
    if (next_valid_q) begin
      burst_leaving[next_idx_q] = 1'b1;
    end
  end

  always_comb begin
    for (int unsigned j = 0; j < RD_BURSTS; j++) begin
      logic older_any;
      logic older_same_id;
      logic line_in;
      older_any = 1'b0;
      older_same_id = 1'b0;
      for (int unsigned i = 0; i < RD_BURSTS; i++) begin
        if (burst_valid_q[i] && !burst_leaving[i] && burst_older_q[i][j]) begin
          older_any = 1'b1;
          if (burst_same_id_q[i][j]) begin
            older_same_id = 1'b1;
          end
        end
      end
      line_in = burst_cur_in_q[j];
      r_eligible[j] = burst_valid_q[j] && !burst_leaving[j] && !older_same_id
          && (burst_split_done_q[j] || !older_any)
          && ((burst_err_q[j] && burst_split_done_q[j]) || line_in);
    end
  end

  // Oldest eligible burst first
  logic [RD_BURSTS-1:0] r_oldest;

  always_comb begin
    for (int unsigned j = 0; j < RD_BURSTS; j++) begin
      r_oldest[j] = r_eligible[j];
      for (int unsigned i = 0; i < RD_BURSTS; i++) begin
        if (r_eligible[i] && burst_older_q[i][j]) begin
          r_oldest[j] = 1'b0;
        end
      end
    end
  end

  ihn_first_set #(
      .N(RD_BURSTS)
  ) u_r_start (
      .vec   (r_oldest),
      .found (r_start_found),
      .idx   (r_start_idx),
      .onehot()
  );

  assign r_start   = next_valid_q && (!r_active_q || (r_fire && r_last) || r_switch);
  assign next_load = !next_valid_q || r_start || r_park;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      next_valid_q <= 1'b0;
    end else if (next_load) begin
      next_valid_q <= r_start_found && !r_park;
    end
  end

  always_ff @(posedge clk) begin
    if (next_load && r_start_found) begin
      next_idx_q <= r_start_idx;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_active_q <= 1'b0;
    end else if (r_start || (r_fire && r_last) || r_park) begin
      r_active_q <= r_start;
    end
  end

  // Another ID has a fully split burst that can go
  logic [RD_BURSTS-1:0] r_other_id;
  logic                 r_other_ready;

  assign r_other_id = ~burst_same_id_q[r_burst_q];
  // Gated by the active flag, because r_burst_q and r_id_q have no reset value
  assign r_other_ready = r_active_q && (|(r_eligible & r_other_id & burst_split_done_q)
      || (next_valid_q && next_other_id && burst_split_done_q[next_idx_q]));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_other_ready_q <= 1'b0;
    end else begin
      r_other_ready_q <= r_other_ready;
    end
  end

  always_ff @(posedge clk) begin
    if (r_start) begin
      r_burst_q <= next_idx_q;
      r_id_q <= burst_ax_q[next_idx_q].id;
      r_len_q <= burst_ax_q[next_idx_q].len;
      r_size_q <= burst_ax_q[next_idx_q].size;
      r_burst_type_q <= burst_ax_q[next_idx_q].burst;
      r_err_q <= burst_err_q[next_idx_q];
      r_addr_q <= {
        burst_ax_q[next_idx_q].addr[ADDR_W-1:PAGE_OFFSET_W], burst_pos_q[next_idx_q].addr
      };
      r_left_q <= burst_pos_q[next_idx_q].left;
      r_slot_q <= r_start_slot;
      r_first_q <= burst_first_slot_q[next_idx_q];
      r_line_change_q <= burst_pos_q[next_idx_q].line_change;
    end else if (r_fire) begin
      r_addr_q <= {r_addr_q[ADDR_W-1:12], r_next_low[11:0]};
      r_line_change_q <= beat_line_change(r_next_low[11:0], r_size_q, r_len_q, r_burst_type_q);
      r_left_q <= r_left_q - 8'd1;
      if (r_line_change) begin
        r_slot_q <= r_nxt_slot_q;
      end
    end
  end

  // DATA STORE
  // Two entries per slot, one per beat. Every line request has its slot before it is
  // sent, so data from the slices always has a place.
  ihn_ram_1r1w #(
      .DEPTH(RAM_DEPTH),
      .WIDTH(DATA_W)
  ) u_data (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (r_fire && !r_err_q),
      .rd_addr({r_slot_q, r_half}),
      .rd_data(ram_rd_data),
      .wr_en  (dat_valid),
      .wr_addr({dat.txn[RD_SLOT_W-1:0], dat.beat}),
      .wr_data(dat.data)
  );

  // A line refused with ERR was never written, so its beats carry zero data. A line
  // with a memory error carries the data that memory returned.
  // Only the slot index of the transaction ID is read back
  logic unused_dat_fields;

  assign unused_dat_fields = ^{dat.txn[TXN_W-1:RD_SLOT_W], dat.htag, dat.state};

  // R OUTPUT
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= r_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (r_fire) begin
      stage_id_q <= r_id_q;
      stage_slverr_q <= r_err_q || slot_err_q[r_slot_q];
      stage_last_q <= r_last;
      stage_zero_q <= r_err_q || slot_refused_q[r_slot_q];
    end
  end

  always_comb begin
    out_entry = '{
        id: stage_id_q,
        data: stage_zero_q ? '0 : ram_rd_data,
        slverr: stage_slverr_q,
        last: stage_last_q
    };
  end

  ihn_fifo #(
      .WIDTH($bits(r_beat_t)),
      .DEPTH(R_OUT_DEPTH)
  ) u_r_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (stage_valid_q),
      .in_ready (unused_out_in_ready),
      .in_data  (out_entry),
      .out_valid(hn_io_r_valid),
      .out_ready(io_hn_r_ready),
      .out_data (out_bits),
      .count    (out_count)
  );

  assign out_head = r_beat_t'(out_bits);
  // A burst is answered once its last beat leaves on R
  assign ar_finish = hn_io_r_valid && io_hn_r_ready && out_head.last;
  assign hn_io_r = '{
          id: out_head.id,
          data: out_head.data,
          resp: out_head.slverr ? AXI_SLVERR : AXI_OKAY,
          last: out_head.last
      };

  // BURST TABLE UPDATE
  logic [RD_BURSTS-1:0] split_head_onehot;

  assign split_head_onehot = split_take ? (RD_BURSTS'(1) << split_burst_q) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_valid_q       <= '0;
      burst_split_done_q  <= '0;
      burst_first_valid_q <= '0;
      burst_older_q       <= '0;
      burst_same_id_q     <= '0;
      burst_cur_in_q      <= '0;
    end else begin
      for (int unsigned j = 0; j < RD_BURSTS; j++) begin
        if (ar_take && burst_free_onehot[j]) begin
          burst_valid_q[j]       <= 1'b1;
          burst_split_done_q[j]  <= 1'b0;
          burst_first_valid_q[j] <= 1'b0;
          burst_cur_in_q[j]      <= 1'b0;
          for (int unsigned i = 0; i < RD_BURSTS; i++) begin
            burst_older_q[i][j]   <= burst_valid_q[i] && !r_finish_onehot[i];
            burst_older_q[j][i]   <= 1'b0;
            burst_same_id_q[i][j] <= (burst_ax_q[i].id == ar_in.id);
            burst_same_id_q[j][i] <= (burst_ax_q[i].id == ar_in.id);
          end
        end else begin
          if (r_finish_onehot[j]) begin
            burst_valid_q[j] <= 1'b0;
          end
          burst_cur_in_q[j] <= burst_first_valid_q[j] && !r_park_onehot[j]
              && (slot_got_q[burst_cur_slot_q[j]] == 2'b11);
          // A burst that breaks the rules is done once it leaves the split
          // queue. Its entry must not be freed and taken again while its
          // number still waits there, or the new burst would be split twice.
          if (fetch_load && split_head == burst_t'(j) && burst_err_q[j]) begin
            burst_split_done_q[j] <= 1'b1;
          end
          if (split_head_onehot[j]) begin
            burst_first_valid_q[j] <= 1'b1;
            if (split_last) begin
              burst_split_done_q[j] <= 1'b1;
            end
          end
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned j = 0; j < RD_BURSTS; j++) begin
      if (ar_take && burst_free_onehot[j]) begin
        burst_ax_q[j] <= ar_in;
        burst_err_q[j] <= ar_err;
        burst_pos_q[j] <= '{
            addr: ar_in.addr[PAGE_OFFSET_W-1:0],
            left: ar_in.len,
            line_change: beat_line_change(ar_in.addr[11:0], ar_in.size, ar_in.len, ar_in.burst)
        };
      end
      if (split_head_onehot[j] && !split_started_q) begin
        burst_first_slot_q[j] <= slot_free_idx;
        burst_cur_slot_q[j]   <= slot_free_idx;
      end
      if (r_park_onehot[j]) begin
        burst_cur_slot_q[j] <= r_slot_q;
        burst_pos_q[j] <= '{
            addr: r_addr_q[PAGE_OFFSET_W-1:0],
            left: r_left_q,
            line_change: r_line_change_q
        };
      end
    end
  end

  // SLOT UPDATE
  logic [RD_SLOTS-1:0] slot_take_onehot;

  assign slot_take_onehot = split_take ? slot_free_onehot : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_alloc_q      <= '0;
      slot_got_q        <= '0;
      slot_err_q        <= '0;
      slot_refused_q    <= '0;
      slot_next_valid_q <= '0;
    end else begin
      for (int unsigned slot = 0; slot < RD_SLOTS; slot++) begin
        if (slot_take_onehot[slot]) begin
          slot_alloc_q[slot]      <= 1'b1;
          slot_got_q[slot]        <= 2'b00;
          slot_err_q[slot]        <= 1'b0;
          slot_refused_q[slot]    <= 1'b0;
          slot_next_valid_q[slot] <= 1'b0;
        end else begin
          if (slot_free_mask[slot]) begin
            slot_alloc_q[slot] <= 1'b0;
          end
          if (dat_valid && dat.txn[RD_SLOT_W-1:0] == slot_t'(slot)) begin
            slot_got_q[slot][dat.beat] <= 1'b1;
            slot_err_q[slot] <= slot_err_q[slot] | dat.err;
          end
          if (rsp_err_valid && rsp_err_slot == slot_t'(slot)) begin
            slot_got_q[slot]     <= 2'b11;
            slot_err_q[slot]     <= 1'b1;
            slot_refused_q[slot] <= 1'b1;
          end
          // Lines of one burst are chained in split order, a wrap back to its first line
          if (split_take && split_started_q && split_prev_q == slot_t'(slot)) begin
            slot_next_valid_q[slot] <= 1'b1;
          end
        end
        if (split_take && split_last && split_ax.burst == AXI_BURST_WRAP
            && split_started_q && slot_free_onehot[slot]) begin
          slot_next_valid_q[slot] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned slot = 0; slot < RD_SLOTS; slot++) begin
      if (slot_take_onehot[slot]) begin
        slot_line_q[slot] <= split_line;
        slot_qos_q[slot]  <= split_ax.qos[3:2];
        slot_id_q[slot]   <= split_ax.id;
        if (split_last && split_ax.burst == AXI_BURST_WRAP) begin
          slot_next_q[slot] <= split_first_slot;
        end
      end
      if (split_take && split_started_q && split_prev_q == slot_t'(slot)) begin
        slot_next_q[slot] <= slot_free_idx;
      end
    end
  end

  assign rd_slot_line = slot_line_q;
  assign rd_slot_qos  = slot_qos_q;

endmodule
