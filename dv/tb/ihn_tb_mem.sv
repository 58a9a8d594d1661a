// AXI4 memory model behind one slice, with fixed read latency, reordering across IDs and error injection.
module ihn_tb_mem
  import ihn_pkg::*;
  import ihn_tb_pkg::*;
#(
    parameter int unsigned SLICE = 0
) (
    input  logic    clk,
    input  logic    rst_n,
    input  logic    hn_mem_aw_valid,
    input  mem_ax_t hn_mem_aw,
    output logic    mem_hn_aw_ready,
    input  logic    hn_mem_w_valid,
    input  mem_w_t  hn_mem_w,
    output logic    mem_hn_w_ready,
    output logic    mem_hn_b_valid,
    output mem_b_t  mem_hn_b,
    input  logic    hn_mem_b_ready,
    input  logic    hn_mem_ar_valid,
    input  mem_ax_t hn_mem_ar,
    output logic    mem_hn_ar_ready,
    output logic    mem_hn_r_valid,
    output mem_r_t  mem_hn_r,
    input  logic    hn_mem_r_ready
);

  typedef struct {
    logic [MEM_ID_W-1:0] id;
    line_addr_t          line;
    longint              ready;
    longint              seq;
    logic [2*DATA_W-1:0] data;  // taken when AR is accepted
    int                  beat;  // next beat to return
  } read_t;

  typedef struct {
    logic [MEM_ID_W-1:0] id;
    line_addr_t          line;
  } write_t;

  typedef struct {
    logic [MEM_ID_W-1:0] id;
    axi_resp_e           resp;
    longint              ready;
  } bresp_t;

  // IN FLIGHT
  read_t               reads [$];
  write_t              aw_q [$];
  mem_w_t              w_q [$];
  bresp_t              b_q [$];
  int                  writes_in_flight [line_addr_t];
  logic [MEM_ID_W-1:0] b_ids [$];  // writes awaiting B, oldest first
  line_addr_t          b_lines [$];
  longint              read_seq = 0;
  int                  r_index = -1;  // read whose beat is on R

  // Held AXI payloads, to check that the master keeps them stable
  logic                aw_wait = 1'b0;
  mem_ax_t             aw_held;
  logic                w_wait = 1'b0;
  mem_w_t              w_held;
  logic                ar_wait = 1'b0;
  mem_ax_t             ar_held;

  function automatic logic [2*DATA_W-1:0] read_line(line_addr_t line);
    return mem_read_line(line);
  endfunction

  function automatic void check_burst(mem_ax_t ax, string channel);
    line_addr_t line;
    line = line_of(ax.addr);
    if (ax.addr[LINE_OFFSET_W-1:0] != '0 || ax.len != 8'd1 || ax.size != AXI_SIZE_32B ||
        ax.burst != AXI_BURST_INCR) begin
      fail($sformatf("slice %0d %s: burst addr 0x%0h len %0d size %0d burst %0d is not one line",
                     SLICE, channel, ax.addr, ax.len, ax.size, ax.burst));
    end
    if (int'(slice_of(line)) != SLICE) begin
      fail($sformatf("slice %0d %s: line 0x%0h hashes to slice %0d", SLICE, channel, line,
                     slice_of(line)));
    end
  endfunction

  // Writes reach the contents once address and both beats are in
  function automatic void commit_write();
    write_t              aw;
    mem_w_t              beats[2];
    logic [2*DATA_W-1:0] value;
    int unsigned         id;
    bit                  ok;
    int                  index;
    aw = aw_q.pop_front();
    beats[0] = w_q.pop_front();
    beats[1] = w_q.pop_front();
    if (beats[0].last || !beats[1].last) begin
      fail($sformatf("slice %0d: write burst to line 0x%0h has WLAST on the wrong beat", SLICE,
                     aw.line));
    end
    value = read_line(aw.line);
    for (int beat = 0; beat < 2; beat++) begin
      for (int b = 0; b < BYTE_EN_W; b++) begin
        if (beats[beat].strb[b]) begin
          value[beat*DATA_W+b*8+:8] = beats[beat].data[b*8+:8];
        end
      end
    end
    mem_contents[aw.line] = value;
    id = line_value_id(aw.line, value[DATA_W-1:0], value[2*DATA_W-1:DATA_W]);
    ok = (id != 32'hFFFF_FFFF);
    index = pool_index.exists(aw.line) ? pool_index[aw.line] : -1;
    if (index < 0) begin
      fail($sformatf("slice %0d: write to line 0x%0h outside the address pool", SLICE, aw.line));
    end else begin
      check_model(ihn_model_mem_write(SLICE, index, ok, id, longint'(cycle)),
                  $sformatf("memory write slice %0d line 0x%0h", SLICE, aw.line));
    end
    b_q.push_back('{
        id: aw.id,
        resp: mem_error_line.exists(aw.line) ? AXI_SLVERR : AXI_OKAY,
        ready: longint'(cycle) + 1 + $urandom_range(cfg_mem_backpressure ? 6 : 0)
    });
  endfunction

  bit seeded = 1'b0;

  always @(posedge clk or negedge rst_n) begin
    if (!seeded) begin
      void'($urandom($urandom() ^ ((SLICE + 17) * 32'h85EB_CA6B)));
      seeded = 1'b1;
    end
    if (!rst_n) begin
      // The memory controller is reset with the block and drops what is in flight
      reads.delete();
      aw_q.delete();
      w_q.delete();
      b_q.delete();
      writes_in_flight.delete();
      r_index = -1;
      b_ids.delete();
      b_lines.delete();
      aw_wait = 1'b0;
      w_wait = 1'b0;
      ar_wait = 1'b0;
      mem_hn_aw_ready <= 1'b0;
      mem_hn_w_ready <= 1'b0;
      mem_hn_ar_ready <= 1'b0;
      mem_hn_b_valid <= 1'b0;
      mem_hn_r_valid <= 1'b0;
      mem_hn_b <= '0;
      mem_hn_r <= '0;
    end else begin
      // Stable payload while valid waits
      if (aw_wait && !(hn_mem_aw_valid === 1'b1 && hn_mem_aw === aw_held)) begin
        fail($sformatf("slice %0d: AW changed or dropped before AWREADY", SLICE));
      end
      if (w_wait && !(hn_mem_w_valid === 1'b1 && hn_mem_w === w_held)) begin
        fail($sformatf("slice %0d: W changed or dropped before WREADY", SLICE));
      end
      if (ar_wait && !(hn_mem_ar_valid === 1'b1 && hn_mem_ar === ar_held)) begin
        fail($sformatf("slice %0d: AR changed or dropped before ARREADY", SLICE));
      end
      aw_wait = (hn_mem_aw_valid === 1'b1) && !mem_hn_aw_ready;
      aw_held = hn_mem_aw;
      w_wait = (hn_mem_w_valid === 1'b1) && !mem_hn_w_ready;
      w_held = hn_mem_w;
      ar_wait = (hn_mem_ar_valid === 1'b1) && !mem_hn_ar_ready;
      ar_held = hn_mem_ar;

      // AR
      if (hn_mem_ar_valid === 1'b1 && mem_hn_ar_ready) begin
        line_addr_t line;
        line = line_of(hn_mem_ar.addr);
        check_burst(hn_mem_ar, "AR");
        if (cfg_mem_strict && writes_in_flight.exists(line)) begin
          fail($sformatf("slice %0d: read of line 0x%0h while its write awaits B", SLICE, line));
        end
        reads.push_back('{
            id: hn_mem_ar.id,
            line: line,
            ready: longint'(cycle) + cfg_mem_latency - 1,
            seq: read_seq,
            data: read_line(line),
            beat: 0
        });
        read_seq++;
        stat_ar[SLICE]++;
        counted_ar[SLICE]++;
        mem_ar_cycle[SLICE] = longint'(cycle);
        last_activity = longint'(cycle);
      end

      // AW and W
      if (hn_mem_aw_valid === 1'b1 && mem_hn_aw_ready) begin
        line_addr_t line;
        line = line_of(hn_mem_aw.addr);
        check_burst(hn_mem_aw, "AW");
        if (cfg_mem_strict && writes_in_flight.exists(line)) begin
          fail($sformatf("slice %0d: second write to line 0x%0h before the first has B", SLICE,
                         line));
        end
        if (cfg_mem_strict) begin
          foreach (reads[i]) begin
            if (reads[i].line == line) begin
              fail($sformatf("slice %0d: write to line 0x%0h while its read is in flight", SLICE,
                             line));
            end
          end
        end
        if (writes_in_flight.exists(line)) writes_in_flight[line]++;
        else writes_in_flight[line] = 1;
        aw_q.push_back('{id: hn_mem_aw.id, line: line});
        b_ids.push_back(hn_mem_aw.id);
        b_lines.push_back(line);
        stat_aw[SLICE]++;
        counted_aw[SLICE]++;
        last_activity = longint'(cycle);
      end
      if (hn_mem_w_valid === 1'b1 && mem_hn_w_ready) begin
        w_q.push_back(hn_mem_w);
        last_activity = longint'(cycle);
      end
      while (aw_q.size() != 0 && w_q.size() >= 2) begin
        commit_write();
      end

      // B
      if (mem_hn_b_valid && hn_mem_b_ready === 1'b1) begin
        line_addr_t line;
        line = b_line_of(mem_hn_b.id);
        if (writes_in_flight.exists(line)) begin
          writes_in_flight[line]--;
          if (writes_in_flight[line] == 0) writes_in_flight.delete(line);
        end
        mem_hn_b_valid <= 1'b0;
      end
      if (!(mem_hn_b_valid && hn_mem_b_ready !== 1'b1)) begin
        if (b_q.size() != 0 && b_q[0].ready <= longint'(cycle)) begin
          bresp_t b;
          b = b_q.pop_front();
          mem_hn_b_valid <= 1'b1;
          mem_hn_b <= '{id: b.id, resp: b.resp};
        end
      end

      // R: a beat at a time, from a burst picked at random among those whose latency is over
      if (r_index >= 0 && hn_mem_r_ready === 1'b1) begin
        stat_r_beats[SLICE]++;
        reads[r_index].beat++;
        if (reads[r_index].beat == 2) reads.delete(r_index);
        r_index = -1;
        mem_hn_r_valid <= 1'b0;
      end
      if (r_index < 0) begin
        int candidates[$];
        int started;
        candidates.delete();
        started = -1;
        for (int i = 0; i < reads.size(); i++) begin
          bit older_same_id;
          older_same_id = 1'b0;
          for (int j = 0; j < i; j++) begin
            if (reads[j].id == reads[i].id) older_same_id = 1'b1;
          end
          if (reads[i].ready <= longint'(cycle) && !older_same_id &&
              (reads[i].beat != 0 || !mem_read_gate[SLICE] || mem_read_release[SLICE] != 0)) begin
            candidates.push_back(i);
          end
          if (reads[i].beat == 1) started = i;
        end
        // Without interleaving a started burst finishes first
        if (!cfg_mem_interleave && started >= 0) begin
          candidates.delete();
          candidates.push_back(started);
        end
        if (candidates.size() != 0) begin
          read_t pick;
          r_index = candidates[$urandom_range(candidates.size() - 1)];
          pick = reads[r_index];
          if (pick.beat == 0 && mem_read_gate[SLICE]) mem_read_release[SLICE]--;
          mem_hn_r_valid <= 1'b1;
          mem_hn_r <= '{
              id: pick.id,
              data: pick.data[pick.beat*DATA_W+:DATA_W],
              resp: mem_error_line.exists(pick.line) ? AXI_SLVERR : AXI_OKAY,
              last: pick.beat == 1
          };
        end
      end

      // Ready backpressure
      mem_hn_ar_ready <= !cfg_mem_backpressure || ($urandom_range(99) < cfg_mem_ready_percent);
      mem_hn_aw_ready <= !cfg_mem_backpressure || ($urandom_range(99) < cfg_mem_ready_percent);
      mem_hn_w_ready <= !cfg_mem_backpressure || ($urandom_range(99) < cfg_mem_ready_percent);
    end
  end

  function automatic line_addr_t b_line_of(logic [MEM_ID_W-1:0] id);
    for (int i = 0; i < b_ids.size(); i++) begin
      if (b_ids[i] == id) begin
        b_line_of = b_lines[i];
        b_ids.delete(i);
        b_lines.delete(i);
        return b_line_of;
      end
    end
    fail($sformatf("slice %0d: B for ID %0d with no write outstanding", SLICE, id));
    return '0;
  endfunction

endmodule
