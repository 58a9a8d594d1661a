// A write-back whose port loses its link at each offset from its two data beats.
module tb_top_loss_wb_sweep;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam int unsigned REG_PERR_INFO = 16'h40;
  localparam int unsigned PERR_LINK = 9;
  localparam int unsigned CHANNEL_LINK = 3;
  localparam int unsigned DROPPER = 1;
  localparam int unsigned READER = 0;
  localparam longint WAIT_LIMIT = 6000;
  localparam longint RELINK_LIMIT = 10 * NUM_SETS + 6000;

  // Runs when +test names this module; +sweep_first=K and +sweep_last=K bound the offsets
  bit selected = test_selected("tb_top_loss_wb_sweep");
  int first_offset = -2;
  int last_offset = 12;
  initial begin
    void'($value$plusargs("sweep_first=%d", first_offset));
    void'($value$plusargs("sweep_last=%d", last_offset));
  end

  // WRITE-BACK AT THE PORT
  // Cycles seen at the falling edge. The acknowledge is low from cycle go + 1 + offset when
  // the drop is asked for at the falling edge of cycle go + offset. For a negative offset the
  // go-ahead has not come yet, so the drop is timed from the request by the delay that the
  // calibration round measured.
  bit     watching = 1'b0;
  bit     arm = 1'b0;
  int     offset = 0;
  longint go_delay = -1;
  longint req_cycle = -1;
  longint go_cycle = -1;
  longint drop_asked = -1;
  longint beat_cycle [2];
  int     beats_sent = 0;

  always @(negedge u_tb.clk) if (selected && watching) begin
    if (req_cycle < 0 && u_tb.cl_hn_req_valid[DROPPER] === 1'b1) req_cycle = longint'(cycle);
    if (go_cycle < 0 && link_up[DROPPER] && u_tb.hn_cl_rsp_valid[DROPPER] === 1'b1 &&
        u_tb.hn_cl_rsp[DROPPER].kind == RSPO_GO) begin
      go_cycle = longint'(cycle);
    end
    if (u_tb.cl_hn_dat_valid[DROPPER] === 1'b1 && u_tb.cl_hn_dat[DROPPER].kind == DATI_WRITE &&
        beats_sent < 2) begin
      beat_cycle[beats_sent] = longint'(cycle);
      beats_sent++;
    end
    if (arm && ((offset < 0 && req_cycle >= 0 && longint'(cycle) == req_cycle + go_delay + offset) ||
                (offset >= 0 && go_cycle >= 0 && longint'(cycle) == go_cycle + offset))) begin
      cfg_drop_link[DROPPER] = 1'b1;
      drop_asked = longint'(cycle);
      arm = 1'b0;
    end
  end

  task automatic expect_link_error(string what);
    logic [31:0] info;
    logic [31:0] message;
    logic [31:0] count;
    bit          slverr;
    u_tb.apb_read(16'(16'h1000 + 16'h100 * DROPPER + REG_PERR_INFO), info, slverr);
    u_tb.apb_read(16'(16'h1000 + 16'h100 * DROPPER + REG_PERR_INFO + 4), message, slverr);
    u_tb.apb_read(16'(16'h1000 + 16'h100 * DROPPER + REG_PERR_INFO + 8), count, slverr);
    if (info !== {24'b0, 4'(PERR_LINK), 4'b0001} || message[14:12] !== 3'(CHANNEL_LINK) ||
        count !== 32'd1) begin
      fail($sformatf("%s: port %0d PERR_INFO 0x%08h PERR_MSG 0x%08h PERR_COUNT %0d, expected one LINK error",
                     what, DROPPER, info, message, count));
    end
    u_tb.apb_write(16'(16'h1000 + 16'h100 * DROPPER + REG_PERR_INFO), 32'h1, slverr);
  endtask

  // The dropper takes the line unique and stores to it; returns the values before and after
  task automatic make_dirty(int index, output int unsigned old_id, output int unsigned new_id);
    directed[DROPPER].push_back('{op: D_READ_UNIQUE, index: index});
    u_tb.wait_port_idle(DROPPER, 20, WAIT_LIMIT);
    old_id = line_id[DROPPER][index];
    directed[DROPPER].push_back('{op: D_STORE, index: index});
    u_tb.wait_port_idle(DROPPER, 5, WAIT_LIMIT);
    new_id = line_id[DROPPER][index];
    if (line_state[DROPPER][index] != LS_M) begin
      fail($sformatf("setup: port %0d holds line 0x%0h in %s after its store", DROPPER,
                     pool_line[index], line_state[DROPPER][index].name()));
    end
  endtask

  task automatic start_write_back(int index);
    req_cycle = -1;
    go_cycle = -1;
    drop_asked = -1;
    beats_sent = 0;
    beat_cycle = '{-1, -1};
    watching = 1'b1;
    directed[DROPPER].push_back('{op: D_WRITE_BACK, index: index});
  endtask

  // The reader must see what memory holds
  task automatic read_back(int index, int unsigned expected, string what);
    directed[READER].push_back('{op: D_READ_SHARED, index: index});
    u_tb.wait_port_idle(READER, 20, WAIT_LIMIT);
    if (line_state[READER][index] == LS_I || line_id[READER][index] != expected) begin
      fail($sformatf("%s: port %0d read value %0d of line 0x%0h in %s, memory holds %0d", what,
                     READER, line_id[READER][index], pool_line[index],
                     line_state[READER][index].name(), expected));
    end
  endtask

  initial if (selected) begin
    int unsigned rounds;
    int unsigned written [int];
    int unsigned cancelled [int];
    int unsigned old_id;
    int unsigned new_id;
    int unsigned memory_id;
    bit          ok;
    string       report_line;

    rounds = last_offset - first_offset + 2;
    pool_random(2 * rounds + 8, 0);
    cfg_eager_first = 1'b0;
    cfg_rx_delay_max = 0;
    cfg_credit_delay_max = 0;
    u_tb.set_timeout(INIT_CYCLES + rounds * (RELINK_LIMIT + 4 * WAIT_LIMIT) + 20000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);
    u_tb.quiesce(20, 2000);

    // CALIBRATION
    // A write-back without a loss: the go-ahead delay from the request, and both beats in
    // the two cycles after the go-ahead
    make_dirty(0, old_id, new_id);
    start_write_back(0);
    u_tb.wait_port_idle(DROPPER, 20, WAIT_LIMIT);
    watching = 1'b0;
    if (req_cycle < 0 || go_cycle < 0 || beats_sent != 2 || beat_cycle[0] != go_cycle + 1 ||
        beat_cycle[1] != go_cycle + 2) begin
      fail($sformatf("setup: write-back sent in cycle %0d, go-ahead in cycle %0d, beats in cycles %0d and %0d, expected right after the go-ahead",
                     req_cycle, go_cycle, beat_cycle[0], beat_cycle[1]));
    end
    go_delay = go_cycle - req_cycle;
    memory_id = mem_line_value(pool_line[0], ok);
    if (!ok || memory_id != new_id) begin
      fail($sformatf("calibration: memory holds %s%0d for line 0x%0h, expected %0d", ok ? "" : "corrupt ",
                     memory_id, pool_line[0], new_id));
    end
    $display("cycle %0d: write-back go-ahead %0d cycles after the request, beats in cycles %0d and %0d",
             cycle, go_delay, beat_cycle[0], beat_cycle[1]);

    // SWEEP
    // Offset k: the first beat leaves in cycle t = go + 1, the second in t + 1, and the
    // acknowledge is low from cycle t + k. Up to k = 1 not both beats leave, so nothing may be
    // written. From k = 2 on the home may write the whole line or cancel it.
    for (int k = first_offset; k <= last_offset; k++) begin
      int     index;
      longint limit;
      string  what;
      index = 2 + 2 * (k - first_offset);
      what = $sformatf("offset %0d, line 0x%0h", k, pool_line[index]);
      make_dirty(index, old_id, new_id);
      offset = k;
      arm = 1'b1;
      start_write_back(index);
      limit = longint'(cycle) + WAIT_LIMIT;
      while (link_up[DROPPER] && longint'(cycle) < limit) @(posedge u_tb.clk);
      watching = 1'b0;
      if (arm || link_up[DROPPER]) begin
        arm = 1'b0;
        fail($sformatf("setup: %s: the link did not fall", what));
        break;
      end
      if (k >= 0 && go_cycle < 0) fail($sformatf("setup: %s: no go-ahead before the drop", what));
      if (beats_sent != (k <= 0 ? 0 : k == 1 ? 1 : 2)) begin
        fail($sformatf("setup: %s: %0d beats left the port, go-ahead in cycle %0d, acknowledge low from cycle %0d",
                       what, beats_sent, go_cycle, link_drop_cycle[DROPPER]));
      end
      $display("cycle %0d: %s: request in cycle %0d, go-ahead in cycle %0d, %0d beats from cycle %0d, acknowledge low from cycle %0d",
               cycle, what, req_cycle, go_cycle, beats_sent, beat_cycle[0], link_drop_cycle[DROPPER]);

      u_tb.wait_links(RELINK_LIMIT);
      u_tb.quiesce(50, WAIT_LIMIT);
      expect_link_error(what);

      // Whole line written, or nothing
      memory_id = mem_line_value(pool_line[index], ok);
      if (!ok) begin
        fail($sformatf("%s: memory holds a mixed or corrupt value", what));
      end else if (memory_id == new_id && beats_sent == 2) begin
        written[k]++;
      end else if (memory_id == old_id) begin
        cancelled[k]++;
      end else begin
        fail($sformatf("%s: memory holds %0d, expected %0d%s", what, memory_id, old_id,
                       beats_sent == 2 ? $sformatf(" or %0d", new_id) : " (not every beat left the port)"));
      end
      foreach (dropped_lines[i]) restart_dropped_line(dropped_lines[i]);
      dropped_lines.delete();
      read_back(index, memory_id, what);
    end

    report_line = "";
    for (int k = first_offset; k <= last_offset; k++) begin
      report_line = {report_line, $sformatf(" %0d:%s", k, written.exists(k) ? "written" :
                                            cancelled.exists(k) ? "cancelled" : "none")};
    end
    $display("tb_top_loss_wb_sweep: outcome by offset of the drop from the first beat:%s",
             report_line);

    u_tb.quiesce(50, WAIT_LIMIT);
    u_tb.check_filter(8);
    u_tb.check_protocol_errors();
    u_tb.exit_all(40000);
    u_tb.quiesce(100, 20000);
    u_tb.check_final_memory();
    u_tb.report_figures("tb_top_loss_wb_sweep");
    u_tb.finish_test("tb_top_loss_wb_sweep");
  end

endmodule
