// APB register block: tables, policy, QoS, coherence handshake, errors and counters.
module ihn_regs
  import ihn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic        apb_hn_psel,
    input  logic        apb_hn_penable,
    input  logic        apb_hn_pwrite,
    input  logic [15:0] apb_hn_paddr,
    input  logic [31:0] apb_hn_pwdata,
    input  logic [ 3:0] apb_hn_pstrb,
    input  logic [ 2:0] apb_hn_pprot,
    output logic        hn_apb_pready,
    output logic [31:0] hn_apb_prdata,
    output logic        hn_apb_pslverr,

    output logic hn_irq,

    // Coherence entry and exit handshake
    input  cport_vec_t cl_hn_coh_req,
    output cport_vec_t hn_cl_coh_ack,

    // Caching-port adapters
    output logic                        regs_cp_init_done,
    output table_t    [NUM_CPORTS-1:0] regs_cp_table,
    output cport_vec_t                  regs_cp_in_domain,
    input  cport_vec_t                  cp_regs_link_up,
    input  cport_vec_t                  cp_regs_err,
    input  prot_err_e [NUM_CPORTS-1:0] cp_regs_err_kind,
    input  txn_t      [NUM_CPORTS-1:0] cp_regs_err_info,
    input  cport_vec_t                  cp_regs_req,

    // I/O bridges
    output logic regs_io_init_done,

    // Slices
    output slc_cfg_t                       regs_slc_cfg,
    output slc_dbg_req_t [NUM_SLICES-1:0] regs_slc_dbg_req,
    input  logic         [NUM_SLICES-1:0] slc_regs_dbg_ack,
    input  slc_dbg_rsp_t [NUM_SLICES-1:0] slc_regs_dbg_rsp,
    output slc_dbg_req_t [NUM_SLICES-1:0] regs_slc_lost_clr_req,
    input  logic         [NUM_SLICES-1:0] slc_regs_lost_clr_ack,
    input  slc_status_t  [NUM_SLICES-1:0] slc_regs_status
);

  assign hn_apb_pready = 1'b1;
  assign hn_apb_prdata = '0;
  assign hn_apb_pslverr = 1'b0;
  assign hn_irq = 1'b0;
  assign hn_cl_coh_ack = '0;
  assign regs_cp_init_done = 1'b0;
  assign regs_cp_table = '0;
  assign regs_cp_in_domain = '0;
  assign regs_io_init_done = 1'b0;
  assign regs_slc_cfg = '0;
  assign regs_slc_dbg_req = '0;
  assign regs_slc_lost_clr_req = '0;

endmodule
