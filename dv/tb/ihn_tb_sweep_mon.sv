// Records the exit sweep of each port at a slice's filter: its start, every set it passes and its end.
module ihn_tb_sweep_mon
  import ihn_pkg::*;
  import ihn_tb_pkg::*;
#(
    parameter int unsigned SLICE = 0
) (
    input logic       clk,
    input logic       rst_n,
    input pipe_op_t   sf_op_s5,
    input cport_vec_t regs_sf_sweep
);

  cport_vec_t sweep_prev;

  // The slice number comes from the bound instance's parameter, so two monitors must never share it
  initial begin
    if (monitor_bound[0][SLICE]) fail($sformatf("two sweep monitors are bound to slice %0d", SLICE));
    monitor_bound[0][SLICE] = 1'b1;
  end
  bit         passed [NUM_CPORTS][NUM_SETS];

  // A sweep operation in s4 counts for every port whose sweep bit is high
  always @(posedge clk) begin
    if (rst_n !== 1'b1) begin
      sweep_prev = '0;
    end else begin
      for (int p = 0; p < NUM_CPORTS; p++) begin
        if (regs_sf_sweep[p] === 1'b1 && !sweep_prev[p]) begin
          sweep_start_cycle[p][SLICE] = longint'(cycle);
          sweep_first_cycle[p][SLICE] = -1;
          sweep_last_cycle[p][SLICE] = -1;
          sweep_done_cycle[p][SLICE] = -1;
          sweep_sets[p][SLICE] = 0;
          for (int s = 0; s < NUM_SETS; s++) passed[p][s] = 1'b0;
        end
        if (regs_sf_sweep[p] !== 1'b1 && sweep_prev[p]) begin
          sweep_done_cycle[p][SLICE] = longint'(cycle);
        end
        if (regs_sf_sweep[p] === 1'b1 && sf_op_s5.valid === 1'b1 && sf_op_s5.kind == PK_SWEEP) begin
          if (sweep_first_cycle[p][SLICE] < 0) sweep_first_cycle[p][SLICE] = longint'(cycle);
          sweep_last_cycle[p][SLICE] = longint'(cycle);
          if (!passed[p][int'(sf_op_s5.set)]) begin
            passed[p][int'(sf_op_s5.set)] = 1'b1;
            sweep_sets[p][SLICE]++;
          end
        end
        sweep_prev[p] = (regs_sf_sweep[p] === 1'b1);
      end
    end
  end

endmodule

bind ihn_sf ihn_tb_sweep_mon #(.SLICE(SLICE_ID)) u_tb_sweep_mon (.*);
