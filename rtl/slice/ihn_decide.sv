// Decide stage of one slice: canonical action, grant and victim in s3.
module ihn_decide
  import ihn_pkg::*;
  import ihn_trk_pkg::*;
#(
    parameter int unsigned SLICE_ID = 0
) (
    input logic clk,
    input logic rst_n,

    input slc_cfg_t regs_dec_cfg,

    input logic       haz_dec_sleep_s1,
    input pipe_op_t   sf_op_s3,
    input sf_lookup_t sf_dec_lookup_s3,

    // Launches straight from s3
    output logic     dec_mem_rd_valid_s3,
    output mem_req_t dec_mem_rd_s3,
    output logic     dec_snp_valid_s3,
    output snp_req_t dec_snp_s3,

    // s4 outcome
    output sf_write_t  dec_sf_write_s4,
    output logic       dec_haz_victim_valid_s4,
    output trk_idx_t   dec_haz_victim_idx_s4,
    output line_addr_t dec_haz_victim_line_s4,
    output trk_start_t dec_trk_start_s4
);

  assign dec_mem_rd_valid_s3 = 1'b0;
  assign dec_mem_rd_s3 = '0;
  assign dec_snp_valid_s3 = 1'b0;
  assign dec_snp_s3 = '0;
  assign dec_sf_write_s4 = '0;
  assign dec_haz_victim_valid_s4 = 1'b0;
  assign dec_haz_victim_idx_s4 = '0;
  assign dec_haz_victim_line_s4 = '0;
  assign dec_trk_start_s4 = '0;

endmodule
