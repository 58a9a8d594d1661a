// Class 3 reads of a filler port that hold the trackers of one slice, and the class 0 admission behind them.
module ihn_tb_slice_filler
  import ihn_pkg::*;
  import ihn_tb_pkg::*;
#(
    parameter int unsigned FILLER = 0,
    parameter int OTHER = -1,  // drained with the filler, none if negative
    parameter int unsigned SLICE_STRIDE = 0,  // pool lines per slice, 0 for a pool of one slice
    parameter longint WAIT_LIMIT = 6000
);

  // Pool index of a line of the slice, counted from the slice's first line
  function automatic int pool_index(int slice, int index);
    return slice * int'(SLICE_STRIDE) + index;
  endfunction

  task automatic wait_until_idle(int port, string what);
    longint limit;
    limit = longint'(cycle) + WAIT_LIMIT;
    while ((outstanding[port] != 0 || directed[port].size() != 0) && longint'(cycle) < limit) begin
      @(posedge u_tb.clk);
    end
    if (outstanding[port] != 0) fail($sformatf("%s: port %0d still has %0d requests", what, port, outstanding[port]));
  endtask

  // The filler's class 3 reads of count lines, whose data the slice's memory holds back
  task automatic fill(int slice, int count, string what, output bit ok);
    int unsigned reads_before;
    int unsigned retries_before;
    longint      limit;
    reads_before = counted_ar[slice];
    retries_before = stat_retries[FILLER];
    cfg_qos_percent = '{0, 0, 0, 100};
    for (int i = 0; i < count; i++) directed[FILLER].push_back('{op: D_READ_ONCE, index: pool_index(slice, i)});
    limit = longint'(cycle) + WAIT_LIMIT;
    while (counted_ar[slice] != reads_before + count && stat_retries[FILLER] == retries_before &&
           longint'(cycle) < limit) begin
      @(posedge u_tb.clk);
    end
    ok = counted_ar[slice] == reads_before + count && stat_retries[FILLER] == retries_before;
    if (!ok) begin
      fail($sformatf("%s: %0d of %0d class 3 reads reached memory and %0d were retried, expected every one to take a tracker",
                     what, counted_ar[slice] - reads_before, count,
                     stat_retries[FILLER] - retries_before));
    end
  endtask

  task automatic drain(int slice, string what);
    mem_read_gate[slice] = 1'b0;
    wait_until_idle(FILLER, what);
    if (OTHER >= 0) wait_until_idle(OTHER, what);
    mem_read_gate[slice] = 1'b1;
    mem_read_release[slice] = 0;
  endtask

  // A class 0 READ_SHARED of the filler must take a tracker
  task automatic expect_admitted(int slice, int index, string what);
    int unsigned reads_before;
    int unsigned retries_before;
    longint      limit;
    reads_before = counted_ar[slice];
    retries_before = stat_retries[FILLER];
    cfg_qos_percent = '{100, 0, 0, 0};
    directed[FILLER].push_back('{op: D_READ_SHARED, index: pool_index(slice, index)});
    limit = longint'(cycle) + WAIT_LIMIT;
    while (counted_ar[slice] == reads_before && stat_retries[FILLER] == retries_before &&
           longint'(cycle) < limit) begin
      @(posedge u_tb.clk);
    end
    if (stat_retries[FILLER] != retries_before || counted_ar[slice] == reads_before) begin
      fail($sformatf("%s: port %0d's class 0 READ_SHARED of line 0x%0h was %s, expected a tracker",
                     what, FILLER, pool_line[pool_index(slice, index)],
                     stat_retries[FILLER] != retries_before ? "answered with RETRY" : "not taken"));
    end else begin
      $display("cycle %0d: %s: class 0 READ_SHARED took a tracker", cycle, what);
    end
  endtask

  // With count trackers held by the filler, its class 0 READ_SHARED of the
  // line at index must still take a tracker, then everything drains
  task automatic admit_above_floor(int slice, int count, int index, string what);
    bit ok;
    fill(slice, count, what, ok);
    if (ok) expect_admitted(slice, index, {what, ", class 0 floor and one tracker free"});
    drain(slice, what);
  endtask

endmodule
