// Cover points of filter errors, against a copy of the states that the filter last wrote.
module ihn_cov_sf
  import ihn_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input pipe_op_t   sf_op_s5,
    input sf_write_t  dec_sf_write_s5,
    input logic       sf_regs_ce,
    input logic       sf_regs_ue,
    input set_t       sf_regs_ue_set
);

  // States as last written through the s4 write port. Words forced into the RAMs
  // by the error tests are not seen, so a set keeps the states it had before.
  state_e written_state[NUM_SETS][NUM_WAYS];

  logic ue_owned;

  always_comb begin
    ue_owned = 1'b0;
    if (sf_regs_ue) begin
      for (int unsigned w = 0; w < NUM_WAYS; w++) begin
        if (written_state[sf_regs_ue_set][w] inside {ST_UC, ST_UD}) begin
          ue_owned = 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned s = 0; s < NUM_SETS; s++) begin
        for (int unsigned w = 0; w < NUM_WAYS; w++) begin
          written_state[s][w] <= ST_I;
        end
      end
    end else if (dec_sf_write_s5.valid) begin
      written_state[sf_op_s5.set][dec_sf_write_s5.way] <= dec_sf_write_s5.entry.state;
    end
  end

  // COVER POINTS
  c_ue_owned_set :
  cover property (@(posedge clk) disable iff (!rst_n) ue_owned);
  c_ce_written_back :
  cover property (@(posedge clk) disable iff (!rst_n) sf_regs_ce);

endmodule

bind ihn_sf ihn_cov_sf u_cov_sf (.*);
