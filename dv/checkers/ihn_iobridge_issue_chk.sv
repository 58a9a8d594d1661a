// Assertions of a bridge side's line issue: order per key and the issue stage.
module ihn_iobridge_issue_chk #(
    parameter int unsigned N = 64,
    parameter int unsigned KEY_W = 34,
    localparam int unsigned IDX_W = $clog2(N)
) (
    input logic clk,
    input logic rst_n,

    input logic [N-1:0]             slot_live,
    input logic                     compare_valid_q,
    input logic [N-1:0]             tail_match,
    input logic [N-1:0]             holding,
    input logic [N-1:0]             checked_q,
    input logic [N-1:0]             issued_q,
    input logic                     pick_take,
    input logic [N-1:0]             pick_onehot,
    input logic                     issue_valid,
    input logic [IDX_W-1:0]         issue_idx,
    input logic                     issue_ready,
    input logic                     new_valid,
    input logic [IDX_W-1:0]         new_idx
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // KEY ORDER
  a_one_tail_per_key :
  assert property (compare_valid_q |-> $onehot0(tail_match));
  a_pick_ready :
  assert property (pick_take |-> $onehot(pick_onehot)
                   && (pick_onehot & (slot_live & checked_q & ~issued_q & ~holding)) == pick_onehot);
  a_new_slot_free :
  assert property (new_valid |-> !slot_live[new_idx]);
  a_wait_after_compare :
  assert property ((holding & ~checked_q) == '0);

  // ISSUE STAGE
  a_issue_live :
  assert property (issue_valid |-> slot_live[issue_idx] && issued_q[issue_idx]);
  a_issue_held :
  assert property (issue_valid && !issue_ready |=> issue_valid && $stable(issue_idx));

endmodule

bind ihn_iobridge_issue ihn_iobridge_issue_chk #(
    .N    (N),
    .KEY_W(KEY_W)
) u_ihn_iobridge_issue_chk (
    .*
);
