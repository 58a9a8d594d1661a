// Reset from an unknown start: every control output of the home is known within reset and after it.
module tb_gates_reset;

  import ihn_pkg::*;

  localparam int RESET_CYCLES = 10;
  localparam int CHECK_FROM_CYCLE = 4;
  localparam int RUN_CYCLES = 400;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  // CACHING PORTS
  cport_vec_t                        hn_cl_link_req;
  cport_vec_t                        cl_hn_link_ack = '0;
  cport_vec_t                        cl_hn_coh_req = '0;
  cport_vec_t                        hn_cl_coh_ack;
  cport_vec_t                        cl_hn_req_valid = '0;
  native_req_t     [NUM_CPORTS-1:0] cl_hn_req = '0;
  cport_vec_t                        hn_cl_req_credit;
  cport_vec_t                        cl_hn_rsp_valid = '0;
  rsp_in_t         [NUM_CPORTS-1:0] cl_hn_rsp = '0;
  cport_vec_t                        hn_cl_rsp_credit;
  cport_vec_t                        cl_hn_dat_valid = '0;
  dat_in_t         [NUM_CPORTS-1:0] cl_hn_dat = '0;
  cport_vec_t                        hn_cl_dat_credit;
  cport_vec_t                        hn_cl_snp_valid;
  native_snp_msg_t [NUM_CPORTS-1:0] hn_cl_snp;
  cport_vec_t                        cl_hn_snp_credit = '0;
  cport_vec_t                        hn_cl_rsp_valid;
  native_rsp_msg_t [NUM_CPORTS-1:0] hn_cl_rsp;
  cport_vec_t                        cl_hn_rsp_credit = '0;
  cport_vec_t                        hn_cl_dat_valid;
  native_dat_msg_t [NUM_CPORTS-1:0] hn_cl_dat;
  cport_vec_t                        cl_hn_dat_credit = '0;

  // I/O PORTS
  logic   [NUM_IOPORTS-1:0] io_hn_aw_valid = '0;
  io_ax_t [NUM_IOPORTS-1:0] io_hn_aw = '0;
  logic   [NUM_IOPORTS-1:0] hn_io_aw_ready;
  logic   [NUM_IOPORTS-1:0] io_hn_w_valid = '0;
  io_w_t  [NUM_IOPORTS-1:0] io_hn_w = '0;
  logic   [NUM_IOPORTS-1:0] hn_io_w_ready;
  logic   [NUM_IOPORTS-1:0] hn_io_b_valid;
  io_b_t  [NUM_IOPORTS-1:0] hn_io_b;
  logic   [NUM_IOPORTS-1:0] io_hn_b_ready = '0;
  logic   [NUM_IOPORTS-1:0] io_hn_ar_valid = '0;
  io_ax_t [NUM_IOPORTS-1:0] io_hn_ar = '0;
  logic   [NUM_IOPORTS-1:0] hn_io_ar_ready;
  logic   [NUM_IOPORTS-1:0] hn_io_r_valid;
  io_r_t  [NUM_IOPORTS-1:0] hn_io_r;
  logic   [NUM_IOPORTS-1:0] io_hn_r_ready = '0;

  // MEMORY PORTS
  logic    [NUM_SLICES-1:0] hn_mem_aw_valid;
  mem_ax_t [NUM_SLICES-1:0] hn_mem_aw;
  logic    [NUM_SLICES-1:0] mem_hn_aw_ready = '0;
  logic    [NUM_SLICES-1:0] hn_mem_w_valid;
  mem_w_t  [NUM_SLICES-1:0] hn_mem_w;
  logic    [NUM_SLICES-1:0] mem_hn_w_ready = '0;
  logic    [NUM_SLICES-1:0] mem_hn_b_valid = '0;
  mem_b_t  [NUM_SLICES-1:0] mem_hn_b = '0;
  logic    [NUM_SLICES-1:0] hn_mem_b_ready;
  logic    [NUM_SLICES-1:0] hn_mem_ar_valid;
  mem_ax_t [NUM_SLICES-1:0] hn_mem_ar;
  logic    [NUM_SLICES-1:0] mem_hn_ar_ready = '0;
  logic    [NUM_SLICES-1:0] mem_hn_r_valid = '0;
  mem_r_t  [NUM_SLICES-1:0] mem_hn_r = '0;
  logic    [NUM_SLICES-1:0] hn_mem_r_ready;

  // APB
  logic        apb_hn_psel = 1'b0;
  logic        apb_hn_penable = 1'b0;
  logic        apb_hn_pwrite = 1'b0;
  logic [15:0] apb_hn_paddr = '0;
  logic [31:0] apb_hn_pwdata = '0;
  logic [ 3:0] apb_hn_pstrb = '0;
  logic [ 2:0] apb_hn_pprot = '0;
  logic        hn_apb_pready;
  logic [31:0] hn_apb_prdata;
  logic        hn_apb_pslverr;
  logic        hn_irq;

  ihn_top u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .hn_cl_link_req  (hn_cl_link_req),
      .cl_hn_link_ack  (cl_hn_link_ack),
      .cl_hn_coh_req   (cl_hn_coh_req),
      .hn_cl_coh_ack   (hn_cl_coh_ack),
      .cl_hn_req_valid (cl_hn_req_valid),
      .cl_hn_req       (cl_hn_req),
      .hn_cl_req_credit(hn_cl_req_credit),
      .cl_hn_rsp_valid (cl_hn_rsp_valid),
      .cl_hn_rsp       (cl_hn_rsp),
      .hn_cl_rsp_credit(hn_cl_rsp_credit),
      .cl_hn_dat_valid (cl_hn_dat_valid),
      .cl_hn_dat       (cl_hn_dat),
      .hn_cl_dat_credit(hn_cl_dat_credit),
      .hn_cl_snp_valid (hn_cl_snp_valid),
      .hn_cl_snp       (hn_cl_snp),
      .cl_hn_snp_credit(cl_hn_snp_credit),
      .hn_cl_rsp_valid (hn_cl_rsp_valid),
      .hn_cl_rsp       (hn_cl_rsp),
      .cl_hn_rsp_credit(cl_hn_rsp_credit),
      .hn_cl_dat_valid (hn_cl_dat_valid),
      .hn_cl_dat       (hn_cl_dat),
      .cl_hn_dat_credit(cl_hn_dat_credit),
      .io_hn_aw_valid  (io_hn_aw_valid),
      .io_hn_aw        (io_hn_aw),
      .hn_io_aw_ready  (hn_io_aw_ready),
      .io_hn_w_valid   (io_hn_w_valid),
      .io_hn_w         (io_hn_w),
      .hn_io_w_ready   (hn_io_w_ready),
      .hn_io_b_valid   (hn_io_b_valid),
      .hn_io_b         (hn_io_b),
      .io_hn_b_ready   (io_hn_b_ready),
      .io_hn_ar_valid  (io_hn_ar_valid),
      .io_hn_ar        (io_hn_ar),
      .hn_io_ar_ready  (hn_io_ar_ready),
      .hn_io_r_valid   (hn_io_r_valid),
      .hn_io_r         (hn_io_r),
      .io_hn_r_ready   (io_hn_r_ready),
      .hn_mem_aw_valid (hn_mem_aw_valid),
      .hn_mem_aw       (hn_mem_aw),
      .mem_hn_aw_ready (mem_hn_aw_ready),
      .hn_mem_w_valid  (hn_mem_w_valid),
      .hn_mem_w        (hn_mem_w),
      .mem_hn_w_ready  (mem_hn_w_ready),
      .mem_hn_b_valid  (mem_hn_b_valid),
      .mem_hn_b        (mem_hn_b),
      .hn_mem_b_ready  (hn_mem_b_ready),
      .hn_mem_ar_valid (hn_mem_ar_valid),
      .hn_mem_ar       (hn_mem_ar),
      .mem_hn_ar_ready (mem_hn_ar_ready),
      .mem_hn_r_valid  (mem_hn_r_valid),
      .mem_hn_r        (mem_hn_r),
      .hn_mem_r_ready  (hn_mem_r_ready),
      .apb_hn_psel     (apb_hn_psel),
      .apb_hn_penable  (apb_hn_penable),
      .apb_hn_pwrite   (apb_hn_pwrite),
      .apb_hn_paddr    (apb_hn_paddr),
      .apb_hn_pwdata   (apb_hn_pwdata),
      .apb_hn_pstrb    (apb_hn_pstrb),
      .apb_hn_pprot    (apb_hn_pprot),
      .hn_apb_pready   (hn_apb_pready),
      .hn_apb_prdata   (hn_apb_prdata),
      .hn_apb_pslverr  (hn_apb_pslverr),
      .hn_irq          (hn_irq)
  );

  always #5 clk = ~clk;

  // CONTROL OUTPUTS
  // Valids, readies, credits, handshakes and the interrupt. Payloads are
  // only read under their valid, so unknown payload bits are counted, not failed.
  function automatic string unknown_controls();
    string names;
    names = "";
    if ($isunknown(hn_cl_link_req)) names = {names, " hn_cl_link_req"};
    if ($isunknown(hn_cl_coh_ack)) names = {names, " hn_cl_coh_ack"};
    if ($isunknown(hn_cl_req_credit)) names = {names, " hn_cl_req_credit"};
    if ($isunknown(hn_cl_rsp_credit)) names = {names, " hn_cl_rsp_credit"};
    if ($isunknown(hn_cl_dat_credit)) names = {names, " hn_cl_dat_credit"};
    if ($isunknown(hn_cl_snp_valid)) names = {names, " hn_cl_snp_valid"};
    if ($isunknown(hn_cl_rsp_valid)) names = {names, " hn_cl_rsp_valid"};
    if ($isunknown(hn_cl_dat_valid)) names = {names, " hn_cl_dat_valid"};
    if ($isunknown(hn_io_aw_ready)) names = {names, " hn_io_aw_ready"};
    if ($isunknown(hn_io_w_ready)) names = {names, " hn_io_w_ready"};
    if ($isunknown(hn_io_b_valid)) names = {names, " hn_io_b_valid"};
    if ($isunknown(hn_io_ar_ready)) names = {names, " hn_io_ar_ready"};
    if ($isunknown(hn_io_r_valid)) names = {names, " hn_io_r_valid"};
    if ($isunknown(hn_mem_aw_valid)) names = {names, " hn_mem_aw_valid"};
    if ($isunknown(hn_mem_w_valid)) names = {names, " hn_mem_w_valid"};
    if ($isunknown(hn_mem_b_ready)) names = {names, " hn_mem_b_ready"};
    if ($isunknown(hn_mem_ar_valid)) names = {names, " hn_mem_ar_valid"};
    if ($isunknown(hn_mem_r_ready)) names = {names, " hn_mem_r_ready"};
    if ($isunknown(hn_apb_pready)) names = {names, " hn_apb_pready"};
    if ($isunknown(hn_irq)) names = {names, " hn_irq"};
    return names;
  endfunction

  function automatic int unknown_payload_bits();
    logic [$bits(hn_cl_snp) + $bits(hn_cl_rsp) + $bits(hn_cl_dat) + $bits(hn_io_b) +
           $bits(hn_io_r) + $bits(hn_mem_aw) + $bits(hn_mem_w) + $bits(hn_mem_ar) +
           $bits(hn_apb_prdata) + 1 - 1:0] payload;
    int count;
    payload = {hn_cl_snp, hn_cl_rsp, hn_cl_dat, hn_io_b, hn_io_r, hn_mem_aw, hn_mem_w, hn_mem_ar,
               hn_apb_prdata, hn_apb_pslverr};
    count = 0;
    foreach (payload[i]) if ($isunknown(payload[i])) count++;
    return count;
  endfunction

  initial begin
    int errors;
    string names;
    errors = 0;

    // Reset held from the first edge, released at a falling edge
    for (int cycle = 0; cycle < RESET_CYCLES + RUN_CYCLES; cycle++) begin
      @(negedge clk);
      if (cycle == RESET_CYCLES) rst_n = 1'b1;
      if (cycle >= CHECK_FROM_CYCLE) begin
        names = unknown_controls();
        if (names != "") begin
          errors++;
          if (errors <= 20) begin
            $error("cycle %0d (%s reset): unknown control outputs:%s", cycle,
                   cycle < RESET_CYCLES ? "in" : "after", names);
          end
        end
      end
      if (cycle == RESET_CYCLES - 1 || cycle == RESET_CYCLES + RUN_CYCLES - 1) begin
        $display("cycle %0d: %0d unknown payload bits at the outputs", cycle,
                 unknown_payload_bits());
      end
    end

    if (errors == 0) begin
      $display("every control output known from cycle %0d of reset to %0d cycles after it",
               CHECK_FROM_CYCLE, RUN_CYCLES);
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d cycles with unknown control outputs", errors);
    end
    $finish;
  end

endmodule
