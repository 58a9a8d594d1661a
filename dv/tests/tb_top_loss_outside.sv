// A port outside the domain drops its link a few cycles after it sends its only read.
module tb_top_loss_outside;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam int unsigned REG_PORT_BASE = 16'h1000;
  localparam int unsigned REG_STRIDE = 16'h100;
  localparam int unsigned REG_PERR_INFO = 16'h40;
  localparam int unsigned REG_PERR_MSG = 16'h44;
  localparam int unsigned REG_PERR_COUNT = 16'h48;
  localparam int unsigned PERR_LINK = 9;
  localparam int unsigned CHANNEL_LINK = 3;
  localparam int unsigned DROPPER = NUM_CPORTS - 1;
  localparam int unsigned POOL_LINES = 64;
  localparam longint SEND_TIMEOUT = 2000;
  localparam longint RELINK_TIMEOUT = 4000;
  localparam longint NO_READ_CYCLES = 400;  // an idle slice reads memory long before this
  localparam longint SETTLE_CYCLES = 100;  // after the last R beat, for the data to reach the port

  // Runs when +test names this module
  bit selected = test_selected("tb_top_loss_outside");

  // +loss_first=N and +loss_last=N bound the sweep. Offset k puts the first low cycle of the
  // acknowledge k+1 cycles after the cycle in which the read is valid at the port.
  int unsigned offset_first = 0;
  int unsigned offset_last = 10;

  initial begin
    void'($value$plusargs("loss_first=%d", offset_first));
    void'($value$plusargs("loss_last=%d", offset_last));
  end

  // TRY STATE
  bit          armed = 1'b0;  // the next read of the dropper sets the fall
  bit          watching = 1'b0;
  int unsigned offset = 0;
  line_addr_t  lost_line = '0;
  int          lost_slice = 0;
  int          lost_txn = -1;
  longint      send_cycle = -1;
  longint      fall_cycle = -1;  // first low cycle of the acknowledge
  longint      ar_cycle = -1;
  int          ar_id = -1;
  longint      r_last_cycle = -1;
  longint      req_low_cycle = -1;
  longint      req_rise_cycle = -1;
  longint      up_cycle = -1;  // first cycle of the new link
  int unsigned beats_before_fall = 0;
  int unsigned late_messages = 0;  // messages of the port after the fall

  // Figures of the sweep
  int unsigned tries = 0;
  int unsigned tries_window = 0;
  int unsigned tries_answered = 0;
  int unsigned tries_dropped = 0;
  int unsigned tries_take_at_fall = 0;
  int unsigned tries_failed = 0;
  string       failed_offsets = "";

  function automatic string at(longint value);
    if (value < 0) return "never";
    return $sformatf("F%s%0d", value >= fall_cycle ? "+" : "-",
                     value >= fall_cycle ? value - fall_cycle : fall_cycle - value);
  endfunction

  // DROP
  // A drop asked for before a rising edge takes the acknowledge low from that edge
  always @(negedge u_tb.clk) if (selected && armed) begin
    if (send_cycle < 0 && u_tb.cl_hn_req_valid[DROPPER] === 1'b1) begin
      send_cycle = longint'(cycle);
      lost_txn = int'(u_tb.cl_hn_req[DROPPER].txn);
      fall_cycle = send_cycle + longint'(offset) + 1;
    end
    if (send_cycle >= 0 && longint'(cycle) + 1 == fall_cycle) begin
      cfg_drop_link[DROPPER] = 1'b1;
      armed = 1'b0;
    end
  end

  // PORT MONITOR
  always @(posedge u_tb.clk) if (selected && watching && fall_cycle >= 0) begin
    longint now;
    now = longint'(cycle);

    // Memory read of the lost line, and its last beat
    if (u_tb.hn_mem_ar_valid[lost_slice] === 1'b1 && u_tb.mem_hn_ar_ready[lost_slice] === 1'b1 &&
        line_of(u_tb.hn_mem_ar[lost_slice].addr) == lost_line && ar_cycle < 0) begin
      ar_cycle = now;
      ar_id = int'(u_tb.hn_mem_ar[lost_slice].id);
    end
    if (ar_cycle >= 0 && r_last_cycle < 0 && u_tb.mem_hn_r_valid[lost_slice] === 1'b1 &&
        u_tb.hn_mem_r_ready[lost_slice] === 1'b1 && int'(u_tb.mem_hn_r[lost_slice].id) == ar_id &&
        u_tb.mem_hn_r[lost_slice].last === 1'b1) begin
      r_last_cycle = now;
    end

    // Data of the read that reached the port while the link was up
    if (now < fall_cycle && u_tb.hn_cl_dat_valid[DROPPER] === 1'b1 &&
        int'(u_tb.hn_cl_dat[DROPPER].txn) == lost_txn) begin
      beats_before_fall++;
    end

    // Link request after the fall
    if (now > fall_cycle && req_low_cycle < 0 && u_tb.hn_cl_link_req[DROPPER] !== 1'b1) begin
      req_low_cycle = now;
    end
    if (req_low_cycle >= 0 && req_rise_cycle < 0 && u_tb.hn_cl_link_req[DROPPER] === 1'b1) begin
      req_rise_cycle = now;
    end
    if (req_rise_cycle >= 0 && up_cycle < 0 && u_tb.hn_cl_link_req[DROPPER] === 1'b1 &&
        u_tb.cl_hn_link_ack[DROPPER] === 1'b1) begin
      up_cycle = now;
    end

    // The new session sends nothing, so every message after the fall is of the lost one. A
    // message in the fall cycle still belongs to the link.
    if (now > fall_cycle) begin
      string where;
      where = (up_cycle >= 0) ? "in the next session" : "while the link is down";
      if (u_tb.hn_cl_snp_valid[DROPPER] === 1'b1) begin
        late_messages++;
        fail($sformatf("k=%0d: port %0d gets a snoop of line 0x%0h (htag 0x%02h) %s, at %s", offset,
                       DROPPER, line_of(u_tb.hn_cl_snp[DROPPER].addr), u_tb.hn_cl_snp[DROPPER].htag,
                       where, at(now)));
      end
      if (u_tb.hn_cl_rsp_valid[DROPPER] === 1'b1) begin
        late_messages++;
        fail($sformatf("k=%0d: port %0d gets response kind %0d txn %0d%s %s, at %s", offset,
                       DROPPER, u_tb.hn_cl_rsp[DROPPER].kind, u_tb.hn_cl_rsp[DROPPER].txn,
                       int'(u_tb.hn_cl_rsp[DROPPER].txn) == lost_txn ? " (the lost read)" : "",
                       where, at(now)));
      end
      if (u_tb.hn_cl_dat_valid[DROPPER] === 1'b1) begin
        late_messages++;
        fail($sformatf("k=%0d: port %0d gets data beat %0d of txn %0d%s %s, at %s", offset,
                       DROPPER, u_tb.hn_cl_dat[DROPPER].beat, u_tb.hn_cl_dat[DROPPER].txn,
                       int'(u_tb.hn_cl_dat[DROPPER].txn) == lost_txn ? " (the lost read)" : "",
                       where, at(now)));
      end
    end
  end

  // PROTOCOL ERROR OF THE LOSS
  task automatic expect_link_error(bit check);
    logic [31:0] info;
    logic [31:0] message;
    logic [31:0] count;
    bit          slverr;
    int unsigned base;
    base = REG_PORT_BASE + REG_STRIDE * DROPPER;
    u_tb.apb_read(16'(base + REG_PERR_INFO), info, slverr);
    u_tb.apb_read(16'(base + REG_PERR_MSG), message, slverr);
    u_tb.apb_read(16'(base + REG_PERR_COUNT), count, slverr);
    if (check && (info[0] !== 1'b1 || info[7:4] !== 4'(PERR_LINK) ||
                  message !== {17'b0, 3'(CHANNEL_LINK), 12'b0} || count !== 32'd1)) begin
      fail($sformatf("k=%0d: port %0d PERR_INFO 0x%08h PERR_MSG 0x%08h PERR_COUNT %0d, expected one LINK error on the link channel",
                     offset, DROPPER, info, message, count));
    end
    u_tb.apb_write(16'(base + REG_PERR_INFO), 32'h1, slverr);
  endtask

  // ONE TRY
  task automatic run_try(int unsigned k, int index);
    longint      limit;
    int unsigned errors_before;
    longint      take_cycle;
    string       verdict;

    errors_before = errors;
    offset = k;
    lost_line = pool_line[index];
    lost_slice = int'(slice_of(lost_line));
    lost_txn = -1;
    send_cycle = -1;
    fall_cycle = -1;
    ar_cycle = -1;
    ar_id = -1;
    r_last_cycle = -1;
    req_low_cycle = -1;
    req_rise_cycle = -1;
    up_cycle = -1;
    beats_before_fall = 0;
    late_messages = 0;
    armed = 1'b1;
    watching = 1'b1;
    tries++;
    directed[DROPPER].push_back('{op: D_READ_ONCE, index: index});

    // Send and fall
    limit = longint'(cycle) + SEND_TIMEOUT;
    while (!(fall_cycle >= 0 && longint'(cycle) > fall_cycle) && longint'(cycle) < limit) begin
      @(posedge u_tb.clk);
    end
    if (fall_cycle < 0 || longint'(cycle) <= fall_cycle) begin
      fail($sformatf("k=%0d: port %0d sent no read of line 0x%0h", k, DROPPER, lost_line));
      armed = 1'b0;
      watching = 1'b0;
      tries_failed++;
      failed_offsets = {failed_offsets, $sformatf(" %0d", k)};
      return;
    end
    if (link_drop_cycle[DROPPER] != fall_cycle) begin
      fail($sformatf("k=%0d: the acknowledge fell in cycle %0d, the try asked for %0d", k,
                     link_drop_cycle[DROPPER], fall_cycle));
    end

    // Relink, then the lost read's data from memory and time for it to reach the port
    limit = fall_cycle + RELINK_TIMEOUT;
    while (up_cycle < 0 && longint'(cycle) < limit) @(posedge u_tb.clk);
    if (up_cycle < 0) begin
      fail($sformatf("k=%0d: port %0d did not relink within %0d cycles of the fall", k, DROPPER,
                     RELINK_TIMEOUT));
    end
    while (!((r_last_cycle >= 0 && longint'(cycle) >= r_last_cycle + SETTLE_CYCLES) ||
             (ar_cycle < 0 && longint'(cycle) >= fall_cycle + NO_READ_CYCLES)) &&
           longint'(cycle) < limit) begin
      @(posedge u_tb.clk);
    end
    if (ar_cycle >= 0 && r_last_cycle < 0) begin
      fail($sformatf("k=%0d: the lost read's memory data did not come back", k));
    end
    while (up_cycle >= 0 && longint'(cycle) < up_cycle + SETTLE_CYCLES) @(posedge u_tb.clk);
    watching = 1'b0;

    // What the slice took, for the report only
    take_cycle = -1;
    if (slice_accept_cycle.exists(lost_line) && slice_accept_cycle[lost_line] >= send_cycle) begin
      take_cycle = slice_accept_cycle[lost_line];
    end
    if (take_cycle == fall_cycle) tries_take_at_fall++;

    // Checks
    if (beats_before_fall == 2) begin
      tries_answered++;
      verdict = "read answered before the fall, nothing checked";
      expect_link_error(1'b0);
    end else begin
      if (req_low_cycle != fall_cycle + 1) begin
        fail($sformatf("k=%0d: link request low from %s, expected from F+1", k, at(req_low_cycle)));
      end
      if (ar_cycle < 0) begin
        tries_dropped++;
        verdict = "read dropped at the port (no memory read)";
      end else begin
        tries_window++;
        verdict = "in the window";
        if (req_rise_cycle >= 0 && req_rise_cycle <= ar_cycle) begin
          fail($sformatf("k=%0d: link request rose at %s, before the lost read's memory read at %s",
                         k, at(req_rise_cycle), at(ar_cycle)));
        end else if (req_rise_cycle >= 0 && req_rise_cycle <= r_last_cycle) begin
          fail($sformatf("k=%0d: link request rose at %s, while the lost read's data was still due from memory (last R beat at %s)",
                         k, at(req_rise_cycle), at(r_last_cycle)));
        end
      end
      expect_link_error(1'b1);
    end
    if (errors != errors_before) begin
      tries_failed++;
      failed_offsets = {failed_offsets, $sformatf(" %0d", k)};
      verdict = {verdict, ", FAILED"};
    end
    $display("cycle %0d: k=%0d txn %0d line 0x%0h slice %0d: sent F-%0d, slice take %s, AR %s, last R %s, request low %s, rose %s, link up %s, %0d late messages: %s",
             cycle, k, lost_txn, lost_line, lost_slice, fall_cycle - send_cycle, at(take_cycle),
             at(ar_cycle), at(r_last_cycle), at(req_low_cycle), at(req_rise_cycle), at(up_cycle),
             late_messages, verdict);
  endtask

  // Next pool line of the given slice from start on, that no cluster holds
  function automatic int pick_line(int slice, int start);
    for (int i = start; i < pool_line.size(); i++) begin
      bit held;
      held = 1'b0;
      for (int p = 0; p < NUM_CPORTS; p++) if (line_state[p][i] != LS_I) held = 1'b1;
      if (!held && int'(slice_of(pool_line[i])) == slice) return i;
    end
    return -1;
  endfunction

  // SWEEP
  initial if (selected) begin
    int next_index;

    pool_random(POOL_LINES, 0);
    cfg_eager_first = 1'b0;
    cfg_link_delay_max = 0;
    cfg_link_ack_at_once[DROPPER] = 1'b1;
    cfg_want_coh[DROPPER] = 1'b0;
    u_tb.set_timeout(INIT_CYCLES + 3000 + (offset_last + 1) * (INIT_CYCLES + 8000));
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);
    u_tb.wait_cycles(20);

    next_index = 0;
    for (int unsigned k = offset_first; k <= offset_last; k++) begin
      int index;
      int unsigned errors_before;
      index = pick_line(int'(k % NUM_SLICES), next_index);
      if (index < 0) index = pick_line(int'(k % NUM_SLICES), 0);
      if (index < 0) begin
        fail($sformatf("k=%0d: no free pool line in slice %0d", k, k % NUM_SLICES));
        break;
      end
      next_index = index + 1;
      errors_before = errors;
      run_try(k, index);

      // A failed try can leave the home owing the port, so the next one starts from reset
      if (errors != errors_before) begin
        $display("cycle %0d: reset of the home after the failed try k=%0d", cycle, k);
        u_tb.reset_home(5);
        u_tb.wait_links(INIT_CYCLES + 3000);
      end
      u_tb.wait_cycles(20);
    end

    $display("tb_top_loss_outside: %0d tries, %0d in the window (%0d taken by the slice in the fall cycle), %0d answered before the fall, %0d dropped at the port, %0d failed%s",
             tries, tries_window, tries_take_at_fall, tries_answered, tries_dropped, tries_failed,
             tries_failed != 0 ? {" (k =", failed_offsets, ")"} : "");
    if (tries_window == 0) fail("no try met the window");
    u_tb.quiesce(100, 20000);
    u_tb.check_protocol_errors();
    u_tb.finish_test("tb_top_loss_outside");
  end

endmodule
