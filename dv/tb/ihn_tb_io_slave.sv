// Behavioural AXI4 slave on the memory image, for the self-test of the I/O master models.
module ihn_tb_io_slave
  import ihn_pkg::*;
  import ihn_tb_pkg::*;
(
    input  logic   clk,
    input  logic   rst_n,
    input  logic   io_hn_aw_valid,
    input  io_ax_t io_hn_aw,
    output logic   hn_io_aw_ready,
    input  logic   io_hn_w_valid,
    input  io_w_t  io_hn_w,
    output logic   hn_io_w_ready,
    output logic   hn_io_b_valid,
    output io_b_t  hn_io_b,
    input  logic   io_hn_b_ready,
    input  logic   io_hn_ar_valid,
    input  io_ax_t io_hn_ar,
    output logic   hn_io_ar_ready,
    output logic   hn_io_r_valid,
    output io_r_t  hn_io_r,
    input  logic   io_hn_r_ready
);

  typedef struct {
    io_burst_t burst;
    longint    ready;
  } pending_t;

  pending_t reads[$];
  pending_t writes[$];  // AW taken, W beats still coming
  io_w_t    beats[$];
  io_b_t    responses[$];
  io_r_t    r_beats[$];  // burst being returned
  longint   release_cycle = -1;

  function automatic io_burst_t burst_of(io_ax_t ax);
    io_burst_t b;
    b.write = 1'b0;
    b.id = ax.id;
    b.addr = ax.addr;
    b.len = ax.len;
    b.size = ax.size;
    b.burst = ax.burst;
    b.lock = ax.lock;
    b.qos = ax.qos;
    b.strb_percent = 100;
    return b;
  endfunction

  // Every line request is applied whole, when the burst's last beat is in
  function automatic void apply_write(io_burst_t b);
    if (io_burst_illegal(b) || b.lock) return;
    for (int i = 0; i <= b.len; i++) begin
      addr_t address;
      line_addr_t line;
      logic [2*DATA_W-1:0] value;
      address = io_beat_addr(b, i);
      line = line_of(address);
      value = mem_read_line(line);
      for (int k = 0; k < BYTE_EN_W; k++) begin
        if (beats[i].strb[k] && io_beat_lanes(b, i)[k]) begin
          value[address[5]*DATA_W+k*8+:8] = beats[i].data[k*8+:8];
        end
      end
      mem_contents[line] = value;
    end
  endfunction

  function automatic void serve_read(io_burst_t b);
    for (int i = 0; i <= b.len; i++) begin
      addr_t address;
      line_addr_t line;
      logic [2*DATA_W-1:0] value;
      address = io_beat_addr(b, i);
      line = line_of(address);
      value = mem_read_line(line);
      r_beats.push_back('{
          id: IO_ID_W'(b.id),
          data: value[address[5]*DATA_W+:DATA_W],
          resp: (io_burst_illegal(b) || mem_error_line.exists(line)) ? AXI_SLVERR : AXI_OKAY,
          last: i == b.len
      });
    end
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads.delete();
      writes.delete();
      beats.delete();
      responses.delete();
      r_beats.delete();
      release_cycle = -1;
      hn_io_aw_ready <= 1'b0;
      hn_io_w_ready <= 1'b0;
      hn_io_ar_ready <= 1'b0;
      hn_io_b_valid <= 1'b0;
      hn_io_r_valid <= 1'b0;
    end else begin
      if (release_cycle < 0) release_cycle = longint'(cycle);
      if (hn_io_ar_ready && io_hn_ar_valid) begin
        reads.push_back('{burst: burst_of(io_hn_ar), ready: longint'(cycle) + 5 + $urandom_range(40)});
      end
      if (hn_io_aw_ready && io_hn_aw_valid) begin
        io_burst_t b;
        b = burst_of(io_hn_aw);
        b.write = 1'b1;
        writes.push_back('{burst: b, ready: 0});
      end
      if (hn_io_w_ready && io_hn_w_valid) begin
        beats.push_back(io_hn_w);
        if (writes.size() != 0 && beats.size() == writes[0].burst.len + 1) begin
          apply_write(writes[0].burst);
          responses.push_back('{
              id: IO_ID_W'(writes[0].burst.id),
              resp: io_burst_illegal(writes[0].burst) ? AXI_SLVERR : AXI_OKAY
          });
          void'(writes.pop_front());
          beats.delete();
        end
      end
      if (hn_io_b_valid && io_hn_b_ready) void'(responses.pop_front());
      if (hn_io_r_valid && io_hn_r_ready) void'(r_beats.pop_front());

      // The oldest ready read of a random ID, once the burst before it is out
      if (r_beats.size() == 0 && reads.size() != 0) begin
        int pick;
        pick = $urandom_range(reads.size() - 1);
        for (int i = 0; i < pick; i++) begin
          if (reads[i].burst.id == reads[pick].burst.id) begin
            pick = i;
            break;
          end
        end
        if (reads[pick].ready <= longint'(cycle)) begin
          serve_read(reads[pick].burst);
          reads.delete(pick);
        end
      end

      if (longint'(cycle) - release_cycle > longint'(INIT_CYCLES)) begin
        hn_io_ar_ready <= reads.size() < 8 && $urandom_range(3) != 0;
        hn_io_aw_ready <= writes.size() < 4 && $urandom_range(3) != 0;
        hn_io_w_ready <= writes.size() != 0 && $urandom_range(3) != 0;
      end else begin
        hn_io_w_ready <= 1'b0;
      end
      hn_io_r_valid <= r_beats.size() != 0;
      if (r_beats.size() != 0) hn_io_r <= r_beats[0];
      hn_io_b_valid <= responses.size() != 0;
      if (responses.size() != 0) hn_io_b <= responses[0];
    end
  end

endmodule
