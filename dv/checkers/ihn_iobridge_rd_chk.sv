// Assertions of the bridge's read side: reorder slots and the R pipeline.
module ihn_iobridge_rd_chk
  import ihn_pkg::*;
  import ihn_io_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                       dat_valid,
    input cdat_t                      dat,
    input logic                       rsp_err_valid,
    input logic  [RD_SLOT_W-1:0]      rsp_err_slot,
    input logic  [ RD_SLOTS-1:0]      slot_alloc_q,
    input logic  [ RD_SLOTS-1:0][1:0] slot_got_q,
    input logic                       r_fire,
    input logic                       r_err_q,
    input logic  [RD_SLOT_W-1:0]      r_slot_q,
    input logic                       stage_valid_q,
    input logic                       unused_out_in_ready,
    input logic                       split_take,
    input logic  [RD_SLOT_W-1:0]      slot_free_idx,
    input logic  [$clog2(RD_BURSTS+1)-1:0] ar_held_q
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // SLOTS
  a_data_allocated :
  assert property (dat_valid |-> slot_alloc_q[dat.txn[RD_SLOT_W-1:0]]
                   && !slot_got_q[dat.txn[RD_SLOT_W-1:0]][dat.beat]);
  a_err_allocated :
  assert property (rsp_err_valid |-> slot_alloc_q[rsp_err_slot] && slot_got_q[rsp_err_slot] == '0);
  a_split_takes_free_slot :
  assert property (split_take |-> !slot_alloc_q[slot_free_idx]);

  // BURST LIMIT
  a_burst_count : assert property (ar_held_q <= RD_BURSTS);

  // R PIPELINE
  a_r_line_complete :
  assert property (r_fire && !r_err_q |-> slot_alloc_q[r_slot_q] && slot_got_q[r_slot_q] == 2'b11);
  a_r_room :
  assert property (stage_valid_q |-> unused_out_in_ready);

endmodule

bind ihn_iobridge_rd ihn_iobridge_rd_chk u_ihn_iobridge_rd_chk (.*);
