// Assertions of the register block: APB protocol, interrupt and slice handshakes.
module ihn_regs_chk
  import ihn_pkg::*;
(
    input logic                          clk,
    input logic                          rst_n,
    input logic                          apb_hn_psel,
    input logic                          apb_hn_penable,
    input logic                          apb_hn_pwrite,
    input logic         [          15:0] apb_hn_paddr,
    input logic         [          31:0] apb_hn_pwdata,
    input logic         [           3:0] apb_hn_pstrb,
    input logic                          hn_apb_pready,
    input logic                          hn_apb_pslverr,
    input logic                          hn_irq,
    input logic         [           6:0] irq_status_q,
    input logic         [           6:0] irq_enable_q,
    input logic                          regs_cp_init_done,
    input logic                          init_done_q,
    input cport_vec_t                    regs_cp_in_domain,
    input slc_cfg_t                      regs_slc_cfg,
    input slc_dbg_req_t [NUM_SLICES-1:0] regs_slc_dbg_req,
    input logic         [NUM_SLICES-1:0] slc_regs_dbg_ack,
    input slc_dbg_req_t [NUM_SLICES-1:0] regs_slc_lost_clr_req,
    input logic         [NUM_SLICES-1:0] slc_regs_lost_clr_ack
);

  logic [NUM_SLICES-1:0] dbg_valid;
  logic [NUM_SLICES-1:0] dbg_waiting;
  logic [NUM_SLICES-1:0] lost_valid;
  logic [NUM_SLICES-1:0] lost_waiting;
  logic                  access;
  logic [          52:0] request;  // address, direction, data and strobes

  assign access  = apb_hn_psel && apb_hn_penable;
  assign request = {apb_hn_paddr, apb_hn_pwrite, apb_hn_pwdata, apb_hn_pstrb};

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // RESET AGE
  logic [2:0] reset_age;

  ihn_reset_age u_reset_age (
      .clk  (clk),
      .rst_n(rst_n),
      .age  (reset_age)
  );

  // SLICE HANDSHAKES
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
    assign dbg_valid[slice]    = regs_slc_dbg_req[slice].valid;
    assign dbg_waiting[slice]  = dbg_valid[slice] && !slc_regs_dbg_ack[slice];
    assign lost_valid[slice]   = regs_slc_lost_clr_req[slice].valid;
    assign lost_waiting[slice] = lost_valid[slice] && !slc_regs_lost_clr_ack[slice];

    a_dbg_hold :
    assert property (dbg_waiting[slice] |=> dbg_valid[slice] && $stable(regs_slc_dbg_req[slice]));
    a_lost_hold :
    assert property (lost_waiting[slice] |=> $stable(regs_slc_lost_clr_req[slice]));
  end

  // APB MASTER
  a_enable_needs_select :
  assert property (apb_hn_penable |-> apb_hn_psel);
  a_setup_then_access :
  assert property (apb_hn_psel && !apb_hn_penable |=> access);
  a_access_stable :
  assert property (reset_age >= 1 && access |-> $stable(request));
  a_inputs_known :
  assert property (!$isunknown({apb_hn_psel, apb_hn_penable}));

  // APB SLAVE
  a_ready_after_reset :
  assert property (reset_age >= 1 && $past(rst_n) |-> hn_apb_pready);
  a_error_in_access :
  assert property (hn_apb_pslverr |-> apb_hn_psel && apb_hn_penable);

  // OUTPUTS
  a_irq :
  assert property (hn_irq == |(irq_status_q & irq_enable_q));
  a_init_done :
  assert property (regs_cp_init_done == init_done_q);
  a_domain_copy :
  assert property (regs_slc_cfg.domain == regs_cp_in_domain);
  a_one_debug :
  assert property ($onehot0(dbg_valid));
  a_one_lost_clear :
  assert property ($onehot0(lost_valid));
  a_debug_after_init :
  assert property ((dbg_valid != '0 || lost_valid != '0) |-> init_done_q);

endmodule

bind ihn_regs ihn_regs_chk u_chk (.*);
