// Assertions of the bridge's read side: reorder slots and the R pipeline.
module ihn_iobridge_rd_chk
  import ihn_pkg::*;
  import ihn_io_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                           dat_valid,
    input cdat_t                                          dat,
    input logic                                           rsp_err_valid,
    input logic  [          RD_SLOT_W-1:0]                rsp_err_slot,
    input logic  [           RD_SLOTS-1:0]                slot_alloc_q,
    input logic  [           RD_SLOTS-1:0][          1:0] slot_got_q,
    input logic                                           r_fire,
    input logic                                           r_err_q,
    input logic  [          RD_SLOT_W-1:0]                r_slot_q,
    input logic                                           stage_valid_q,
    input logic                                           unused_out_in_ready,
    input logic                                           split_take,
    input logic  [          RD_SLOT_W-1:0]                slot_free_idx,
    input logic  [$clog2(RD_BURSTS+1)-1:0]                ar_held_q,
    input logic                                           r_active_q,
    input logic                                           r_start,
    input logic                                           r_park,
    input logic  [         RD_BURST_W-1:0]                r_burst_q,
    input logic  [         RD_BURST_W-1:0]                next_idx_q,
    input logic  [          RD_BURSTS-1:0]                burst_valid_q,
    input logic  [          RD_BURSTS-1:0]                burst_split_done_q,
    input logic  [          RD_BURSTS-1:0]                burst_first_valid_q,
    input logic  [          RD_BURSTS-1:0]                burst_cur_in_q,
    input logic  [          RD_BURSTS-1:0][RD_BURSTS-1:0] burst_older_q,
    input logic  [          RD_BURSTS-1:0][RD_BURSTS-1:0] burst_same_id_q,
    input logic  [          RD_BURSTS-1:0]                r_finish_onehot,
    input logic  [          RD_BURSTS-1:0]                r_park_onehot,
    input logic                                           fetch_load,
    input logic  [         RD_BURST_W-1:0]                split_head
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

  // SPLIT QUEUE
  // Every burst number in the split queue names a live burst that is not yet
  // done, and no burst ends before it has left the queue
  a_fetch_live :
  assert property (fetch_load |-> burst_valid_q[split_head] && !burst_split_done_q[split_head]);
  a_finish_split_done :
  assert property (r_finish_onehot != '0 |-> (r_finish_onehot & ~burst_split_done_q) == '0);

  // BURST LIMIT
  a_burst_count :
  assert property (ar_held_q <= RD_BURSTS);

  // R PIPELINE
  a_r_line_complete :
  assert property (r_fire && !r_err_q |-> slot_alloc_q[r_slot_q] && slot_got_q[r_slot_q] == 2'b11);
  a_r_room :
  assert property (stage_valid_q |-> unused_out_in_ready);

  // PARK AND START
  // A burst parks only before the first beat of a line, which is then not yet in
  a_park_line_not_sent :
  assert property (r_park |-> r_active_q && slot_alloc_q[r_slot_q] && !r_err_q);
  a_park_no_fire :
  assert property (r_park |-> !r_fire);

  // A burst starts or goes on only as the oldest of its ID, counting a parked
  // burst and leaving out the one that ends in this cycle
  logic [RD_BURSTS-1:0] older_same_id_left;

  always_comb begin
    for (int unsigned i = 0; i < RD_BURSTS; i++) begin
      older_same_id_left[i] = burst_valid_q[i] && burst_older_q[i][next_idx_q]
          && burst_same_id_q[i][next_idx_q] && !r_finish_onehot[i];
    end
  end

  a_start_oldest_of_id :
  assert property (r_start |-> older_same_id_left == '0);
  a_start_valid :
  assert property (r_start |-> burst_valid_q[next_idx_q]);
  a_start_not_active :
  assert property (r_start && r_active_q |-> next_idx_q != r_burst_q);

  // A burst still being split starts only as the oldest burst of all
  logic older_left;

  always_comb begin
    older_left = 1'b0;
    for (int unsigned i = 0; i < RD_BURSTS; i++) begin
      if (burst_valid_q[i] && burst_older_q[i][next_idx_q] && !r_finish_onehot[i]) begin
        older_left = 1'b1;
      end
    end
  end

  a_start_split_oldest :
  assert property (r_start && !burst_split_done_q[next_idx_q] |-> !older_left);
  a_park_onehot :
  assert property ($onehot0(r_park_onehot));

  // BURST TABLE AFTER RESET
  // Every flag of the burst table is clear in the first cycle out of reset
  a_table_reset_clear :
  assert property ($rose(rst_n) |-> burst_valid_q == '0 && burst_split_done_q == '0
                   && burst_first_valid_q == '0 && burst_cur_in_q == '0);

endmodule

bind ihn_iobridge_rd ihn_iobridge_rd_chk u_ihn_iobridge_rd_chk (.*);
