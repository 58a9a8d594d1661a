// Write side of the I/O bridge: W beats gathered per line, write line requests, data and B.
module ihn_iobridge_wr
  import ihn_pkg::*;
  import ihn_io_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic regs_io_init_done,

    // AXI4 write channels
    input  logic   io_hn_aw_valid,
    input  io_ax_t io_hn_aw,
    output logic   hn_io_aw_ready,
    input  logic   io_hn_w_valid,
    input  io_w_t  io_hn_w,
    output logic   hn_io_w_ready,
    output logic   hn_io_b_valid,
    output io_b_t  hn_io_b,
    input  logic   io_hn_b_ready,

    // New line requests
    output logic                        wr_req_valid,
    output line_addr_t                  wr_req_line,
    output qos_t                        wr_req_qos,
    output op_e                         wr_req_op,
    output logic       [WR_ENTRY_W-1:0] wr_req_entry,
    input  logic                        wr_req_ready,

    // Line request of every entry, for re-sends
    output line_addr_t [WR_ENTRIES-1:0] wr_entry_line,
    output qos_t       [WR_ENTRIES-1:0] wr_entry_qos,
    output op_e        [WR_ENTRIES-1:0] wr_entry_op,

    // GO, COMP and ERR of an entry
    input logic                      rsp_valid,
    input rsp_out_e                  rsp_kind,
    input logic     [WR_ENTRY_W-1:0] rsp_entry,
    input htag_t                     rsp_htag,

    // Write data towards the slices
    output logic    wr_dat_valid,
    output dat_in_t wr_dat,
    input  logic    wr_dat_ready,

    // Events
    output logic               wr_aw_taken,
    output logic               wr_axi_err,
    output logic [IO_ID_W-1:0] wr_axi_err_id
);

  localparam int unsigned DAT_OUT_DEPTH = 3;
  localparam int unsigned DAT_OUT_COUNT_W = $clog2(DAT_OUT_DEPTH + 1);
  localparam int unsigned LINE_COUNT_W = WR_ENTRY_W + 1;
  localparam int unsigned PAGE_OFFSET_W = 12;  // 4 KiB
  // A wrap covers at most 16 beats of 32 bytes, so its lines differ only in
  // the low WRAP_LINE_W bits of the line address
  localparam int unsigned WRAP_LINE_W = $clog2(16 * BYTE_EN_W / LINE_BYTES);

  typedef logic [WR_ENTRY_W-1:0] entry_t;
  typedef logic [WR_SLOT_W-1:0] slot_t;
  typedef logic [WR_BURST_W-1:0] burst_t;
  typedef logic [LINE_COUNT_W-1:0] line_count_t;

  // BURST TABLE
  // B of one ID keeps AW order. Different IDs are answered as their bursts complete.
  logic        [WR_BURSTS-1:0]                burst_valid_q;
  logic        [WR_BURSTS-1:0]                burst_open_q;  // write beats still to come
  logic        [WR_BURSTS-1:0]                burst_slverr_q;
  line_count_t [WR_BURSTS-1:0]                burst_lines_q;  // line requests not yet completed
  logic        [WR_BURSTS-1:0][  IO_ID_W-1:0] burst_id_q;
  // The diagonal of the age matrix is always zero and is kept for the plain
  // indexing; synthesis removes its flops.
  logic        [WR_BURSTS-1:0][WR_BURSTS-1:0] burst_older_q;  // [i][j]: i is older than j
  logic                                       burst_free_found;
  burst_t                                     burst_free_idx;
  logic        [WR_BURSTS-1:0]                burst_free_onehot;
  burst_t                                     burst_walk;  // burst whose beats arrive on W

  ihn_first_set #(
      .N(WR_BURSTS)
  ) u_burst_free (
      .vec   (~burst_valid_q),
      .found (burst_free_found),
      .idx   (burst_free_idx),
      .onehot(burst_free_onehot)
  );

  // AW QUEUE
  // The walker keeps the fields of the burst it gathers
  typedef struct packed {
    io_ax_t ax;
    burst_t burst;
    logic   drop;  // rule break or exclusive, data taken and dropped
  } aw_entry_t;

  logic                              aw_take;
  logic                              aw_err;
  aw_entry_t                         aw_push;
  logic                              aw_in_ready;
  logic                              aw_head_valid;
  logic      [$bits(aw_entry_t)-1:0] aw_head_bits;
  aw_entry_t                         aw_head;
  logic                              aw_pop;

  assign aw_err = axi_rule_error(io_hn_aw);
  assign hn_io_aw_ready = regs_io_init_done && aw_in_ready && burst_free_found;
  assign aw_take = io_hn_aw_valid && hn_io_aw_ready;
  assign aw_push.ax = io_hn_aw;
  assign aw_push.burst = burst_free_idx;
  assign aw_push.drop = aw_err || io_hn_aw.lock;

  assign wr_aw_taken = aw_take;

  // RULE BREAK EVENT
  // The rules are judged again on a register of the handshaken AW, as on the
  // read side, so that a read and a write handshaken in one cycle report their
  // rule breaks in one cycle, and no AW input reaches the status register.
  logic     aw_check_valid_q;
  ax_rule_t aw_check_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      aw_check_valid_q <= 1'b0;
    end else begin
      aw_check_valid_q <= aw_take;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_take) begin
      aw_check_q <= ax_rule(io_hn_aw);
    end
  end

  assign wr_axi_err = aw_check_valid_q && ax_rule_error(aw_check_q);
  assign wr_axi_err_id = aw_check_q.id;

  ihn_fifo #(
      .WIDTH($bits(aw_entry_t)),
      .DEPTH(2)
  ) u_aw_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (aw_take),
      .in_ready (aw_in_ready),
      .in_data  (aw_push),
      .out_valid(aw_head_valid),
      .out_ready(aw_pop),
      .out_data (aw_head_bits),
      .count    ()
  );

  assign aw_head = aw_entry_t'(aw_head_bits);
  assign burst_walk = aw_head.burst;

  // W WALKER
  logic                      walk_started_q;
  logic [PAGE_OFFSET_W-1:0]  walk_offset_q;  // beat address within the page
  logic     [           7:0] walk_left_q;
  addr_t                     beat_addr;
  logic     [           7:0] beat_left;
  logic                      beat_last;
  logic [PAGE_OFFSET_W-1:0]  beat_next_offset;
  logic                      beat_close;
  logic                      wrap_lines;  // the wrap spans more than one line
  logic [ LINE_OFFSET_W:0]   beat_end;
  logic                      beat_cross;
  byte_en_t                  beat_strb;
  logic                      w_take;
  slot_t                     slot_free_idx;
  logic     [  WR_SLOTS-1:0] slot_free_onehot;
  logic                      entry_free_found;
  entry_t                    entry_free_idx;
  logic     [WR_ENTRIES-1:0] entry_free_onehot;
  logic                      entry_room_q;  // a closing beat can be taken
  logic                      beat_closes;

  // LINE ASSEMBLY
  logic                      asm_valid_q;
  data_t    [           1:0] asm_data_q;
  line_be_t                  asm_be_q;
  data_t    [           1:0] merge_data;
  line_be_t                  merge_be;
  logic                      close_line;
  logic                      close_full;
  logic                      close_valid_q;  // line closed in the cycle before
  line_addr_t                close_line_q;
  qos_t                      close_qos_q;
  logic                      close_full_q;
  burst_t                    close_burst_q;

  // A burst that keeps the rules stays in the 4 KiB page of its first beat, so
  // the walker keeps and steps only the offset in the page
  assign beat_addr = walk_started_q ? {aw_head.ax.addr[ADDR_W-1:PAGE_OFFSET_W], walk_offset_q}
      : aw_head.ax.addr;
  assign beat_left = walk_started_q ? walk_left_q : aw_head.ax.len;
  assign beat_last = (beat_left == '0);
  assign beat_next_offset = PAGE_OFFSET_W'(next_beat_addr(
      beat_addr, aw_head.ax.size, aw_head.ax.len, aw_head.ax.burst
  ));

  // LINE END
  // The next beat leaves the line when the aligned offset plus the beat size
  // passes the line end. That holds for INCR, and for WRAP when the wrap spans
  // more than one line, since its next line or its wrap point is then another
  // line. The test reads only the low address bits and stays off the 40-bit
  // address add, because it sets WREADY. A FIXED burst stays in its line, so
  // its beats merge and close on the last.
  assign wrap_lines = (10'(aw_head.ax.len + 8'd1) << aw_head.ax.size) > 10'(LINE_BYTES);
  assign beat_end = {1'b0, beat_addr[LINE_OFFSET_W-1:0] & ~size_mask(aw_head.ax.size)
      [LINE_OFFSET_W-1:0]} + ((LINE_OFFSET_W + 1)'(1) << aw_head.ax.size);
  always_comb begin
    case (aw_head.ax.burst)
      AXI_BURST_FIXED: beat_cross = 1'b0;
      AXI_BURST_WRAP:  beat_cross = beat_end[LINE_OFFSET_W] && wrap_lines;
      default:         beat_cross = beat_end[LINE_OFFSET_W];
    endcase
  end
  assign beat_close = beat_last || beat_cross;
  assign beat_strb = io_hn_w.strb & beat_lanes(beat_addr, aw_head.ax.size);


  // The burst ends on its AWLEN count, so WLAST is not needed
  logic unused_w_last;

  assign unused_w_last = io_hn_w.last;
  assign aw_pop = w_take && beat_last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_started_q <= 1'b0;
    end else if (w_take) begin
      walk_started_q <= !beat_last;
    end
  end

  always_ff @(posedge clk) begin
    if (w_take) begin
      walk_offset_q <= beat_next_offset;
      walk_left_q <= beat_left - 8'd1;
    end
  end

  // A wrap that starts inside a line comes back to that line with its last beats.
  // The first line is held aside until then, so it makes one line request.
  logic             hold_burst;
  logic             walk_in_first_q;
  logic             in_first_line;
  logic             to_hold;
  logic             hold_valid_q;
  logic [WRAP_LINE_W-1:0] hold_line_q;
  data_t      [1:0] hold_data_q;
  line_be_t         hold_be_q;
  logic             hold_base;

  assign hold_burst = (aw_head.ax.burst == AXI_BURST_WRAP) && wrap_lines
      && (aw_head.ax.addr[LINE_OFFSET_W-1:0] != '0);
  assign in_first_line = !walk_started_q || walk_in_first_q;
  // Only a beat that closes a line needs a data slot and an entry. The first
  // line of a wrap is held aside instead, and the last beat closes it.
  assign beat_closes = beat_close && !(hold_burst && in_first_line && !beat_last);
  assign hn_io_w_ready = aw_head_valid && (aw_head.drop || !beat_closes || entry_room_q);
  assign w_take = io_hn_w_valid && hn_io_w_ready;

  assign to_hold = w_take && !aw_head.drop && beat_close && !beat_last && in_first_line
      && hold_burst;
  // The held line belongs to the burst being walked, so the low bits of the
  // line address tell it from the other lines of the wrap
  assign hold_base = !asm_valid_q && hold_valid_q
      && (hold_line_q == beat_addr[LINE_OFFSET_W+:WRAP_LINE_W]);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      walk_in_first_q <= 1'b0;
      hold_valid_q    <= 1'b0;
    end else if (w_take) begin
      walk_in_first_q <= in_first_line && !beat_close;
      hold_valid_q    <= to_hold || (hold_valid_q && !beat_last);
    end
  end

  always_ff @(posedge clk) begin
    if (to_hold) begin
      hold_line_q <= beat_addr[LINE_OFFSET_W+:WRAP_LINE_W];
      hold_data_q <= merge_data;
      hold_be_q   <= merge_be;
    end
  end

  always_comb begin
    merge_data = asm_valid_q ? asm_data_q : hold_base ? hold_data_q : '0;
    merge_be   = asm_valid_q ? asm_be_q : hold_base ? hold_be_q : '0;
    for (int unsigned lane = 0; lane < BYTE_EN_W; lane++) begin
      if (beat_strb[lane]) begin
        merge_data[beat_addr[LINE_OFFSET_W-1]][8*lane+:8] = io_hn_w.data[8*lane+:8];
        merge_be[{beat_addr[LINE_OFFSET_W-1], 5'(lane)}]  = 1'b1;
      end
    end
  end

  assign close_line = w_take && !aw_head.drop && beat_close && !to_hold && (merge_be != '0);
  assign close_full = (merge_be == '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      asm_valid_q <= 1'b0;
    end else if (w_take && !aw_head.drop) begin
      asm_valid_q <= !beat_close;
    end
  end

  // The line register also keeps a closed line for the cycle after its last
  // beat, in which the line is written to its entry and data slot. A beat in
  // that cycle starts a new line and does not read the register.
  always_ff @(posedge clk) begin
    if (w_take && !aw_head.drop) begin
      asm_data_q <= merge_data;
      asm_be_q   <= merge_be;
    end
  end

  // LINE CLOSE STAGE
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      close_valid_q <= 1'b0;
    end else begin
      close_valid_q <= close_line;
    end
  end

  // The fields load with every beat that has its burst, so the late close
  // decision drives only the valid flop
  always_ff @(posedge clk) begin
    if (aw_head_valid) begin
      close_line_q  <= line_of(beat_addr);
      close_qos_q   <= aw_head.ax.qos[3:2];
      close_full_q  <= close_full;
      close_burst_q <= burst_walk;
    end
  end

  // DATA SLOTS
  // Each entry has the slot of its own index. A slot is freed once its data
  // has gone, before its entry's COMP, so a free entry always has a free slot.
  logic [WR_SLOTS-1:0] slot_busy_q;
  logic [WR_SLOTS-1:0] slot_release;

  assign slot_free_idx    = slot_t'(entry_free_idx);
  assign slot_free_onehot = entry_free_onehot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_busy_q <= '0;
    end else begin
      slot_busy_q <= (slot_busy_q & ~slot_release) | (close_valid_q ? slot_free_onehot : '0);
    end
  end


  // ENTRIES
  logic [WR_ENTRIES-1:0] entry_busy_q;
  logic [WR_ENTRIES-1:0] entry_issued_q;
  line_addr_t [WR_ENTRIES-1:0] entry_line_q;
  qos_t [WR_ENTRIES-1:0] entry_qos_q;
  logic [WR_ENTRIES-1:0] entry_full_q;  // WRITE_FULL, else WRITE_PARTIAL
  burst_t [WR_ENTRIES-1:0] entry_burst_q;
  logic [WR_ENTRIES-1:0] entry_done;
  logic [WR_ENTRIES-1:0] entry_issue_onehot;

  // FREE ENTRY
  // The entry of the next closed line is picked a cycle ahead and held in
  // flops, so WREADY and the entry writes see no search over the busy flags.
  // The search leaves out the held entry, and its result is loaded when the
  // close stage takes the held entry or when none is held.
  logic                  entry_pick_found;
  entry_t                entry_pick_idx;
  logic [WR_ENTRIES-1:0] entry_pick_onehot;
  logic                  entry_free_load;

  // Any free entry will do. The grouped search, with no pointer, finds the
  // lowest one without a carry chain over all 64 entries.
  ihn_rr_pick #(
      .N(WR_ENTRIES)
  ) u_entry_free (
      .req   (~entry_busy_q & ~entry_free_onehot),
      .above ('0),
      .found (entry_pick_found),
      .idx   (entry_pick_idx),
      .onehot(entry_pick_onehot)
  );

  assign entry_free_load = close_valid_q || !entry_free_found;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_free_found  <= 1'b0;
      entry_free_onehot <= '0;
    end else if (entry_free_load) begin
      entry_free_found  <= entry_pick_found;
      entry_free_onehot <= entry_pick_onehot;
    end
  end

  always_ff @(posedge clk) begin
    if (entry_free_load) begin
      entry_free_idx <= entry_pick_idx;
    end
  end

  // LINE ISSUE
  // A line waits in its entry while an earlier write of its line is in flight,
  // so writes to one line keep AW order and never overlap.
  logic [WR_ENTRIES-1:0] entry_idle;
  logic                  issue_valid;
  entry_t                issue_entry;
  logic                  issue_take;

  assign entry_idle = ~entry_busy_q;

  ihn_iobridge_issue #(
      .N    (WR_ENTRIES),
      .KEY_W(LINE_ADDR_W)
  ) u_issue (
      .clk        (clk),
      .rst_n      (rst_n),
      .new_valid  (close_valid_q),
      .new_idx    (entry_free_idx),
      .new_key    (close_line_q),
      .slot_key   (entry_line_q),
      .slot_live  (entry_busy_q),
      .slot_done  (entry_idle),
      .issue_valid(issue_valid),
      .issue_idx  (issue_entry),
      .issue_ready(wr_req_ready)
  );

  assign wr_req_valid = issue_valid;
  assign wr_req_line  = entry_line_q[issue_entry];
  assign wr_req_qos   = entry_qos_q[issue_entry];
  assign wr_req_op    = entry_full_q[issue_entry] ? OP_WRITE_FULL : OP_WRITE_PARTIAL;
  assign wr_req_entry = issue_entry;
  assign issue_take   = wr_req_valid && wr_req_ready;
  assign entry_issue_onehot = issue_take ? (WR_ENTRIES'(1) << issue_entry) : '0;

  // COMP and ERR end an entry. ERR comes instead of GO, so its slot is released too.
  logic rsp_go;
  logic rsp_comp;
  logic rsp_err;

  assign rsp_go = rsp_valid && (rsp_kind == RSPO_GO);
  assign rsp_comp = rsp_valid && (rsp_kind == RSPO_COMP);
  assign rsp_err = rsp_valid && (rsp_kind == RSPO_ERR);
  assign entry_done = (rsp_comp || rsp_err) ? (WR_ENTRIES'(1) << rsp_entry) : '0;

  // ROOM FOR A CLOSING BEAT
  // The free entries are counted, and whether the next cycle can take a
  // closing beat is kept in a flop, so WREADY does not wait on the close
  // stage's wide enable net. A closing beat needs one free entry, or two while
  // the close stage takes the held one. The count includes the held entry,
  // which stays free until the close stage writes it.
  typedef logic [WR_ENTRY_W:0] entry_count_t;

  entry_count_t entry_free_count_q;
  entry_count_t entry_free_count_next;

  assign entry_free_count_next = entry_free_count_q - entry_count_t'(close_valid_q)
      + entry_count_t'(rsp_comp || rsp_err);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_free_count_q <= entry_count_t'(WR_ENTRIES);
      entry_room_q       <= 1'b1;
    end else begin
      entry_free_count_q <= entry_free_count_next;
      entry_room_q       <= close_line ? (entry_free_count_next >= entry_count_t'(2))
                                       : (entry_free_count_next != '0);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entry_busy_q   <= '0;
      entry_issued_q <= '0;
    end else begin
      entry_busy_q   <= (entry_busy_q & ~entry_done) | (close_valid_q ? entry_free_onehot : '0);
      entry_issued_q <= (entry_issued_q & ~entry_done) | entry_issue_onehot;
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned entry = 0; entry < WR_ENTRIES; entry++) begin
      if (close_valid_q && entry_free_onehot[entry]) begin
        entry_line_q[entry]  <= close_line_q;
        entry_qos_q[entry]   <= close_qos_q;
        entry_full_q[entry]  <= close_full_q;
        entry_burst_q[entry] <= close_burst_q;
      end
    end
  end

  assign wr_entry_line = entry_line_q;
  assign wr_entry_qos  = entry_qos_q;
  for (genvar entry = 0; entry < WR_ENTRIES; entry++) begin : g_entry_op
    assign wr_entry_op[entry] = entry_full_q[entry] ? OP_WRITE_FULL : OP_WRITE_PARTIAL;
  end

  // DATA STORE
  // One RAM per beat, so a closing line is written whole in one cycle. The
  // byte enables of a beat are stored beside its data.
  logic  [1:0] ram_rd_en;
  slot_t       ram_rd_addr;
  data_t [1:0] ram_rd_data;
  byte_en_t [1:0] ram_rd_be;
  logic        ram_wr_en;

  assign ram_wr_en = close_valid_q;

  for (genvar beat = 0; beat < BEATS; beat++) begin : g_ram
    ihn_ram_1r1w #(
        .DEPTH(WR_SLOTS),
        .WIDTH(BYTE_EN_W + DATA_W)
    ) u_data (
        .clk    (clk),
        .rst_n  (rst_n),
        .rd_en  (ram_rd_en[beat]),
        .rd_addr(ram_rd_addr),
        .rd_data({ram_rd_be[beat], ram_rd_data[beat]}),
        .wr_en  (ram_wr_en),
        .wr_addr(slot_free_idx),
        .wr_data({asm_be_q[beat*BYTE_EN_W+:BYTE_EN_W], asm_data_q[beat]})
    );
  end

  // DATA SEND
  // GO queues its entry's data slot. Each slot sends beat 0 then beat 1, with the
  // home tag of its GO.
  logic                                      go_head_valid;
  logic    [WR_SLOT_W+HTAG_W-1:0]            go_head_bits;
  slot_t                                     go_slot;
  htag_t                                     go_htag;
  logic                            send_beat_q;
  logic                            send_fire;
  logic                            send_space;
  logic                            go_pop;
  logic                            send_stage_valid_q;
  htag_t                           send_stage_htag_q;
  logic                            send_stage_beat_q;
  // The queue holds the fields that change, and the kind and flags of a write
  // beat are added at its output
  typedef struct packed {
    htag_t    htag;
    logic     beat;
    byte_en_t byte_en;
    data_t    data;
  } send_beat_t;

  send_beat_t                      send_out;
  send_beat_t                      send_head;
  logic    [  DAT_OUT_COUNT_W-1:0] send_count;
  logic                            unused_send_in_ready;
  logic                            unused_go_in_ready;
  logic    [$bits(send_beat_t)-1:0] send_bits;

  ihn_fifo #(
      .WIDTH(WR_SLOT_W + HTAG_W),
      .DEPTH(WR_ENTRIES)
  ) u_go_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rsp_go),
      .in_ready (unused_go_in_ready),
      .in_data  ({slot_t'(rsp_entry), rsp_htag}),
      .out_valid(go_head_valid),
      .out_ready(go_pop),
      .out_data (go_head_bits),
      .count    ()
  );

  assign {go_slot, go_htag} = go_head_bits;
  assign send_space = (32'(send_count) + 32'(send_stage_valid_q)) < DAT_OUT_DEPTH;
  assign send_fire = go_head_valid && send_space;
  assign go_pop = send_fire && send_beat_q;
  assign ram_rd_addr = go_slot;
  assign ram_rd_en = send_fire ? (send_beat_q ? 2'b10 : 2'b01) : 2'b00;

  always_comb begin
    slot_release = '0;
    if (go_pop) begin
      slot_release[go_slot] = 1'b1;
    end
    if (rsp_err) begin
      slot_release[rsp_entry] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_beat_q <= 1'b0;
    end else if (send_fire) begin
      send_beat_q <= !send_beat_q;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      send_stage_valid_q <= 1'b0;
    end else begin
      send_stage_valid_q <= send_fire;
    end
  end

  always_ff @(posedge clk) begin
    if (send_fire) begin
      send_stage_htag_q <= go_htag;
      send_stage_beat_q <= send_beat_q;
    end
  end

  always_comb begin
    send_out = '{
        htag: send_stage_htag_q,
        beat: send_stage_beat_q,
        byte_en: ram_rd_be[send_stage_beat_q],
        data: ram_rd_data[send_stage_beat_q]
    };
  end

  ihn_fifo #(
      .WIDTH($bits(send_beat_t)),
      .DEPTH(DAT_OUT_DEPTH)
  ) u_dat_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (send_stage_valid_q),
      .in_ready (unused_send_in_ready),
      .in_data  (send_out),
      .out_valid(wr_dat_valid),
      .out_ready(wr_dat_ready),
      .out_data (send_bits),
      .count    (send_count)
  );

  assign send_head = send_beat_t'(send_bits);
  assign wr_dat = '{
          kind: DATI_WRITE,
          htag: send_head.htag,
          beat: send_head.beat,
          dirty: 1'b1,
          cancel: 1'b0,
          byte_en: send_head.byte_en,
          data: send_head.data
      };

  // BURST TABLE UPDATE
  logic [WR_BURSTS-1:0] burst_line_inc;
  logic [WR_BURSTS-1:0] burst_line_dec;
  logic [WR_BURSTS-1:0] burst_slverr_set;
  logic [WR_BURSTS-1:0] burst_aw_onehot;
  logic [WR_BURSTS-1:0] burst_pop_onehot;
  logic [WR_BURSTS-1:0] b_fire_onehot;

  assign burst_aw_onehot = aw_take ? burst_free_onehot : '0;
  // A burst's lines are counted in the close stage, and its open flag clears
  // in the same cycle, one after its last beat, so B cannot see the burst
  // closed before its last line is counted.
  logic   pop_valid_q;
  burst_t pop_burst_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_valid_q <= 1'b0;
    end else begin
      pop_valid_q <= aw_pop;
    end
  end

  always_ff @(posedge clk) begin
    if (aw_pop) begin
      pop_burst_q <= burst_walk;
    end
  end

  assign burst_pop_onehot = pop_valid_q ? (WR_BURSTS'(1) << pop_burst_q) : '0;
  assign burst_line_inc = close_valid_q ? (WR_BURSTS'(1) << close_burst_q) : '0;
  assign burst_line_dec = (rsp_comp || rsp_err) ? (WR_BURSTS'(1) << entry_burst_q[rsp_entry]) : '0;
  assign burst_slverr_set = rsp_err ? (WR_BURSTS'(1) << entry_burst_q[rsp_entry]) : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_valid_q <= '0;
      burst_open_q  <= '0;
      burst_lines_q <= '0;
      burst_older_q <= '0;
    end else begin
      for (int unsigned b = 0; b < WR_BURSTS; b++) begin
        if (burst_aw_onehot[b]) begin
          burst_valid_q[b] <= 1'b1;
          burst_open_q[b]  <= 1'b1;
          burst_lines_q[b] <= '0;
          for (int unsigned i = 0; i < WR_BURSTS; i++) begin
            burst_older_q[i][b] <= burst_valid_q[i] && !b_fire_onehot[i];
            burst_older_q[b][i] <= 1'b0;
          end
        end else begin
          if (b_fire_onehot[b]) begin
            burst_valid_q[b] <= 1'b0;
          end
          if (burst_pop_onehot[b]) begin
            burst_open_q[b] <= 1'b0;
          end
          burst_lines_q[b] <= burst_lines_q[b] + line_count_t'(burst_line_inc[b])
              - line_count_t'(burst_line_dec[b]);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int unsigned b = 0; b < WR_BURSTS; b++) begin
      if (burst_aw_onehot[b]) begin
        burst_id_q[b]     <= io_hn_aw.id;
        burst_slverr_q[b] <= aw_err;
      end else if (burst_slverr_set[b]) begin
        burst_slverr_q[b] <= 1'b1;
      end
    end
  end

  // B
  // A burst is answered once all its lines have completed and no older burst
  // of its ID is waiting.
  logic   [WR_BURSTS-1:0] b_complete;
  logic                   b_found;
  burst_t                 b_idx;
  logic   [WR_BURSTS-1:0] b_onehot;
  logic                   b_out_valid_q;
  logic   [  IO_ID_W-1:0] b_out_id_q;
  logic                   b_out_slverr_q;
  logic                   b_load;
  logic                   b_fire;

  always_comb begin
    for (int unsigned j = 0; j < WR_BURSTS; j++) begin
      logic older_same_id;
      older_same_id = 1'b0;
      for (int unsigned i = 0; i < WR_BURSTS; i++) begin
        if (burst_valid_q[i] && burst_older_q[i][j] && burst_id_q[i] == burst_id_q[j]) begin
          older_same_id = 1'b1;
        end
      end
      // A line in the close stage or an ERR in this cycle always finds its
      // burst open or with a line outstanding, so B never misses it
      b_complete[j] = burst_valid_q[j] && !burst_open_q[j] && (burst_lines_q[j] == '0)
          && !older_same_id;
    end
  end

  ihn_first_set #(
      .N(WR_BURSTS)
  ) u_b_pick (
      .vec   (b_complete),
      .found (b_found),
      .idx   (b_idx),
      .onehot(b_onehot)
  );

  assign b_load = !b_out_valid_q || io_hn_b_ready;
  assign b_fire = b_found && b_load;
  assign b_fire_onehot = b_fire ? b_onehot : '0;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_out_valid_q <= 1'b0;
    end else if (b_load) begin
      b_out_valid_q <= b_found;
    end
  end

  always_ff @(posedge clk) begin
    if (b_fire) begin
      b_out_id_q     <= burst_id_q[b_idx];
      b_out_slverr_q <= burst_slverr_q[b_idx];
    end
  end

  assign hn_io_b_valid = b_out_valid_q;
  assign hn_io_b = '{id: b_out_id_q, resp: b_out_slverr_q ? AXI_SLVERR : AXI_OKAY};

endmodule
