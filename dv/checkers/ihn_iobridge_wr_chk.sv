// Assertions of the bridge's write side: one write per line, and data buffered before its request.
module ihn_iobridge_wr_chk
  import ihn_pkg::*;
  import ihn_io_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic                                       issue_take,
    input logic       [WR_ENTRY_W-1:0]                issue_entry,
    input logic       [WR_ENTRIES-1:0]                entry_busy_q,
    input logic       [WR_ENTRIES-1:0]                entry_issued_q,
    input line_addr_t [WR_ENTRIES-1:0]                entry_line_q,
    input logic       [  WR_SLOTS-1:0]                slot_busy_q,
    input logic                                       rsp_valid,
    input rsp_out_e                                   rsp_kind,
    input logic       [WR_ENTRY_W-1:0]                rsp_entry,
    input logic                                       send_fire,
    input logic       [ WR_SLOT_W-1:0]                go_slot,
    input logic                                       send_stage_valid_q,
    input logic                                       unused_send_in_ready,
    input logic                                       close_line,
    input logic                                       beat_close,
    input logic                                       beat_closes,
    input logic                                       w_take,
    input logic                                       close_valid_q,
    input logic                                       entry_room_q,
    input logic       [  WR_ENTRY_W:0]                entry_free_count_q,
    input logic                                       entry_pick_found,
    input logic                                       entry_free_found,
    input logic       [WR_ENTRY_W-1:0]                entry_free_idx
);

  logic two_writes_one_line;

  always_comb begin
    two_writes_one_line = 1'b0;
    for (int unsigned i = 0; i < WR_ENTRIES; i++) begin
      for (int unsigned j = i + 1; j < WR_ENTRIES; j++) begin
        if (entry_issued_q[i] && entry_issued_q[j] && entry_line_q[i] == entry_line_q[j]) begin
          two_writes_one_line = 1'b1;
        end
      end
    end
  end

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // ONE WRITE PER LINE
  a_one_write_per_line :
  assert property (!two_writes_one_line);

  // DATA BEFORE THE REQUEST
  // A line closes only on its last beat, and its request leaves with the line in a slot.
  a_close_on_last_beat :
  assert property (close_line |-> beat_close);
  a_request_buffered :
  assert property (issue_take |-> entry_busy_q[issue_entry] && !entry_issued_q[issue_entry]
                   && slot_busy_q[issue_entry]);
  a_slot_within_entry :
  assert property ((slot_busy_q & ~entry_busy_q) == '0);
  a_close_has_room :
  assert property (close_line |-> beat_closes && entry_room_q);
  a_free_count :
  assert property (entry_free_count_q == (WR_ENTRY_W + 1)'($countones(~entry_busy_q)));
  a_room_has_entry :
  assert property (entry_room_q |-> entry_pick_found || (!close_valid_q && entry_free_found));
  a_close_stage_entry_free :
  assert property (close_valid_q |-> entry_free_found && !entry_busy_q[entry_free_idx]
                   && !slot_busy_q[entry_free_idx]);
  a_close_taken :
  assert property (close_line |-> w_take);

  // RESPONSES AND DATA
  a_rsp_issued :
  assert property (rsp_valid && rsp_kind inside {RSPO_GO, RSPO_COMP, RSPO_ERR}
                   |-> entry_issued_q[rsp_entry]);
  a_send_issued :
  assert property (send_fire |-> slot_busy_q[go_slot]);
  a_send_room :
  assert property (send_stage_valid_q |-> unused_send_in_ready);

endmodule

bind ihn_iobridge_wr ihn_iobridge_wr_chk u_ihn_iobridge_wr_chk (.*);
