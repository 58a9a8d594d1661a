// Assertions of the I/O bridge: AXI handshakes, ID order and the crossbar links.
module ihn_iobridge_chk
  import ihn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic regs_io_init_done,

    input logic   io_hn_aw_valid,
    input io_ax_t io_hn_aw,
    input logic   hn_io_aw_ready,
    input logic   io_hn_w_valid,
    input logic   hn_io_w_ready,
    input logic   hn_io_b_valid,
    input io_b_t  hn_io_b,
    input logic   io_hn_b_ready,
    input logic   io_hn_ar_valid,
    input io_ax_t io_hn_ar,
    input logic   hn_io_ar_ready,
    input logic   hn_io_r_valid,
    input io_r_t  hn_io_r,
    input logic   io_hn_r_ready,

    input logic    io_xbar_req_valid,
    input creq_t   io_xbar_req,
    input logic    xbar_io_req_ready,
    input logic    io_xbar_dat_valid,
    input dat_in_t io_xbar_dat,
    input logic    xbar_io_dat_ready,
    input logic    io_xbar_rsp_ready,
    input logic    io_xbar_dat_ready
);

  localparam int unsigned NUM_IDS = 2 ** IO_ID_W;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // AXI HANDSHAKES
  a_r_held :
  assert property (hn_io_r_valid && !io_hn_r_ready |=> hn_io_r_valid && $stable(hn_io_r));
  a_b_held :
  assert property (hn_io_b_valid && !io_hn_b_ready |=> hn_io_b_valid && $stable(hn_io_b));
  a_r_known :
  assert property (!$isunknown(hn_io_r_valid));
  a_b_known :
  assert property (!$isunknown(hn_io_b_valid));
  a_ready_in_init :
  assert property (!regs_io_init_done |-> !hn_io_aw_ready && !hn_io_w_ready && !hn_io_ar_ready);

  // CROSSBAR LINKS
  a_req_held :
  assert property (io_xbar_req_valid && !xbar_io_req_ready |=> io_xbar_req_valid && $stable(
      io_xbar_req
  ));
  a_dat_held :
  assert property (io_xbar_dat_valid && !xbar_io_dat_ready |=> io_xbar_dat_valid && $stable(
      io_xbar_dat
  ));
  a_req_kind :
  assert property (io_xbar_req_valid |-> io_xbar_req.op inside {OP_READ_ONCE, OP_WRITE_FULL,
                                                                 OP_WRITE_PARTIAL});
  a_req_line :
  assert property (io_xbar_req_valid |-> io_xbar_req.addr[LINE_OFFSET_W-1:0] == '0);
  a_write_data_kind :
  assert property (io_xbar_dat_valid |-> io_xbar_dat.kind == DATI_WRITE && !io_xbar_dat.cancel);
  a_sinks_everything :
  assert property (io_xbar_rsp_ready && io_xbar_dat_ready);

  // ORDER PER ID
  // R beats of one ID finish the bursts of that ID in AR order, with RLAST on
  // the burst's own length. Bursts of different IDs may interleave; where they
  // may switch is checked by the testbenches, which know the beat addresses.
  int unsigned ar_len    [NUM_IDS] [$];
  int unsigned r_count   [NUM_IDS];
  int unsigned aw_count  [NUM_IDS];
  int unsigned b_count   [NUM_IDS];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      foreach (ar_len[id]) ar_len[id].delete();
      foreach (aw_count[id]) begin
        aw_count[id] = 0;
        b_count[id]  = 0;
        r_count[id]  = 0;
      end
    end else begin
      if (io_hn_ar_valid && hn_io_ar_ready) ar_len[io_hn_ar.id].push_back(io_hn_ar.len);
      if (io_hn_aw_valid && hn_io_aw_ready) aw_count[io_hn_aw.id]++;
      if (hn_io_r_valid && io_hn_r_ready) begin
        a_r_outstanding : assert (ar_len[hn_io_r.id].size() != 0);
        if (ar_len[hn_io_r.id].size() != 0) begin
          a_r_last : assert (hn_io_r.last == (r_count[hn_io_r.id] == ar_len[hn_io_r.id][0]));
        end
        if (hn_io_r.last) begin
          if (ar_len[hn_io_r.id].size() != 0) void'(ar_len[hn_io_r.id].pop_front());
          r_count[hn_io_r.id] = 0;
        end else begin
          r_count[hn_io_r.id]++;
        end
      end
      if (hn_io_b_valid && io_hn_b_ready) begin
        b_count[hn_io_b.id]++;
        a_b_outstanding : assert (b_count[hn_io_b.id] <= aw_count[hn_io_b.id]);
      end
      begin
        int unsigned bursts_held;
        bursts_held = 0;
        foreach (ar_len[id]) bursts_held += ar_len[id].size();
        a_read_burst_limit : assert (bursts_held <= ihn_io_pkg::RD_BURSTS);
      end
    end
  end

endmodule

bind ihn_iobridge ihn_iobridge_chk u_ihn_iobridge_chk (.*);
