// Assertions bound into each tracker entry.
module ihn_tracker_entry_chk (
    input logic       clk,
    input logic       rst_n,
    input logic       last_write_q,
    input logic       wb_wait,
    input logic [1:0] lb_beats,
    input logic [1:0] beat_lands
);

  // LAST WRITE BEAT
  // The flag taken from the claim is set exactly when a landing makes the write
  // data whole, which a link loss in that cycle relies on
  a_last_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_write_q == (wb_wait && (beat_lands != '0) && ((lb_beats | beat_lands) == 2'b11)));

endmodule

bind ihn_tracker_entry ihn_tracker_entry_chk u_chk (
    .*,
    .wb_wait (ctl_q.wb_wait),
    .lb_beats(ctl_q.lb_beats)
);
