// Top-level testbench harness: the home node between cluster models, memory models and an APB driver.
module tb_top
  import ihn_pkg::*;
  import ihn_tb_pkg::*;
();

  localparam int unsigned REG_PORT_BASE = 16'h1000;
  localparam int unsigned REG_SLICE_BASE = 16'h2000;
  localparam int unsigned REG_STRIDE = 16'h100;
  localparam int unsigned REG_STATUS = 16'h000C;
  localparam int unsigned REG_DBG_CTRL = 16'h0040;
  localparam int unsigned REG_DBG_ENTRY = 16'h0044;
  localparam int unsigned REG_PORT_STATUS = 16'h00;
  localparam int unsigned REG_POLICY = 16'h10;
  localparam int unsigned REG_PERR_INFO = 16'h40;
  localparam int unsigned REG_DBG_SETSTATE = 16'h004C;
  localparam int unsigned REG_LOST_CLEAR = 16'h0050;
  localparam int unsigned REG_UE_INFO = 16'h14;
  localparam int unsigned APB_TIMEOUT = 64;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;  // falls at the first reset, so that the reset edge is seen
  longint reset_release_cycle = -1;
  longint deadline = 0;

  always #5 clk = ~clk;

  // Model trace, from the first cycle or from the cycle given
  initial begin
    longint verbose_from;
    if ($test$plusargs("model_verbose")) ihn_model_verbose(1);
    if ($value$plusargs("model_trace_from=%d", verbose_from)) begin
      wait (cycle >= verbose_from);
      ihn_model_verbose(1);
    end
  end

  // Variants of tb_top_random
  initial begin
    if ($test$plusargs("random_io")) cfg_io_with_random = 1'b1;
    if ($test$plusargs("random_noncaching")) cfg_noncaching = 1'b1;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  // DUT PORTS
  cport_vec_t                        hn_cl_link_req;
  cport_vec_t                        cl_hn_link_ack;
  cport_vec_t                        cl_hn_coh_req;
  cport_vec_t                        hn_cl_coh_ack;
  cport_vec_t                        cl_hn_req_valid;
  native_req_t     [NUM_CPORTS-1:0] cl_hn_req;
  cport_vec_t                        hn_cl_req_credit;
  cport_vec_t                        cl_hn_rsp_valid;
  rsp_in_t         [NUM_CPORTS-1:0] cl_hn_rsp;
  cport_vec_t                        hn_cl_rsp_credit;
  cport_vec_t                        cl_hn_dat_valid;
  dat_in_t         [NUM_CPORTS-1:0] cl_hn_dat;
  cport_vec_t                        hn_cl_dat_credit;
  cport_vec_t                        hn_cl_snp_valid;
  native_snp_msg_t [NUM_CPORTS-1:0] hn_cl_snp;
  cport_vec_t                        cl_hn_snp_credit;
  cport_vec_t                        hn_cl_rsp_valid;
  native_rsp_msg_t [NUM_CPORTS-1:0] hn_cl_rsp;
  cport_vec_t                        cl_hn_rsp_credit;
  cport_vec_t                        hn_cl_dat_valid;
  native_dat_msg_t [NUM_CPORTS-1:0] hn_cl_dat;
  cport_vec_t                        cl_hn_dat_credit;

  logic   [NUM_IOPORTS-1:0] io_hn_aw_valid;
  io_ax_t [NUM_IOPORTS-1:0] io_hn_aw;
  logic   [NUM_IOPORTS-1:0] hn_io_aw_ready;
  logic   [NUM_IOPORTS-1:0] io_hn_w_valid;
  io_w_t  [NUM_IOPORTS-1:0] io_hn_w;
  logic   [NUM_IOPORTS-1:0] hn_io_w_ready;
  logic   [NUM_IOPORTS-1:0] hn_io_b_valid;
  io_b_t  [NUM_IOPORTS-1:0] hn_io_b;
  logic   [NUM_IOPORTS-1:0] io_hn_b_ready;
  logic   [NUM_IOPORTS-1:0] io_hn_ar_valid;
  io_ax_t [NUM_IOPORTS-1:0] io_hn_ar;
  logic   [NUM_IOPORTS-1:0] hn_io_ar_ready;
  logic   [NUM_IOPORTS-1:0] hn_io_r_valid;
  io_r_t  [NUM_IOPORTS-1:0] hn_io_r;
  logic   [NUM_IOPORTS-1:0] io_hn_r_ready;

  logic    [NUM_SLICES-1:0] hn_mem_aw_valid;
  mem_ax_t [NUM_SLICES-1:0] hn_mem_aw;
  logic    [NUM_SLICES-1:0] mem_hn_aw_ready;
  logic    [NUM_SLICES-1:0] hn_mem_w_valid;
  mem_w_t  [NUM_SLICES-1:0] hn_mem_w;
  logic    [NUM_SLICES-1:0] mem_hn_w_ready;
  logic    [NUM_SLICES-1:0] mem_hn_b_valid;
  mem_b_t  [NUM_SLICES-1:0] mem_hn_b;
  logic    [NUM_SLICES-1:0] hn_mem_b_ready;
  logic    [NUM_SLICES-1:0] hn_mem_ar_valid;
  mem_ax_t [NUM_SLICES-1:0] hn_mem_ar;
  logic    [NUM_SLICES-1:0] mem_hn_ar_ready;
  logic    [NUM_SLICES-1:0] mem_hn_r_valid;
  mem_r_t  [NUM_SLICES-1:0] mem_hn_r;
  logic    [NUM_SLICES-1:0] hn_mem_r_ready;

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


`ifdef IHN_TB_REFHOME
  ihn_tb_refhome u_dut (
`else
  ihn_top u_dut (
`endif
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

  // CLUSTER MODELS
  for (genvar port = 0; port < NUM_CPORTS; port++) begin : g_cluster
    ihn_tb_cluster #(
        .PORT(port)
    ) u_cluster (
        .clk             (clk),
        .hn_cl_link_req  (hn_cl_link_req[port]),
        .cl_hn_link_ack  (cl_hn_link_ack[port]),
        .cl_hn_coh_req   (cl_hn_coh_req[port]),
        .hn_cl_coh_ack   (hn_cl_coh_ack[port]),
        .cl_hn_req_valid (cl_hn_req_valid[port]),
        .cl_hn_req       (cl_hn_req[port]),
        .hn_cl_req_credit(hn_cl_req_credit[port]),
        .cl_hn_rsp_valid (cl_hn_rsp_valid[port]),
        .cl_hn_rsp       (cl_hn_rsp[port]),
        .hn_cl_rsp_credit(hn_cl_rsp_credit[port]),
        .cl_hn_dat_valid (cl_hn_dat_valid[port]),
        .cl_hn_dat       (cl_hn_dat[port]),
        .hn_cl_dat_credit(hn_cl_dat_credit[port]),
        .hn_cl_snp_valid (hn_cl_snp_valid[port]),
        .hn_cl_snp       (hn_cl_snp[port]),
        .cl_hn_snp_credit(cl_hn_snp_credit[port]),
        .hn_cl_rsp_valid (hn_cl_rsp_valid[port]),
        .hn_cl_rsp       (hn_cl_rsp[port]),
        .cl_hn_rsp_credit(cl_hn_rsp_credit[port]),
        .hn_cl_dat_valid (hn_cl_dat_valid[port]),
        .hn_cl_dat       (hn_cl_dat[port]),
        .cl_hn_dat_credit(cl_hn_dat_credit[port])
    );

    always @(posedge clk) begin
      if (dump_now || dump_request) begin
        u_cluster.dump();
      end
    end
  end

  // I/O MASTER MODELS
  // The self-test of the masters answers them from a behavioural slave on the memory image,
  // and holds the home's I/O ports idle.
  for (genvar ioport = 0; ioport < NUM_IOPORTS; ioport++) begin : g_io
    logic   aw_valid;
    io_ax_t aw;
    logic   aw_ready;
    logic   w_valid;
    io_w_t  w;
    logic   w_ready;
    logic   b_valid;
    io_b_t  b;
    logic   b_ready;
    logic   ar_valid;
    io_ax_t ar;
    logic   ar_ready;
    logic   r_valid;
    io_r_t  r;
    logic   r_ready;

    ihn_tb_io #(
        .IOPORT(ioport)
    ) u_io (
        .clk           (clk),
        .rst_n         (rst_n),
        .io_hn_aw_valid(aw_valid),
        .io_hn_aw      (aw),
        .hn_io_aw_ready(aw_ready),
        .io_hn_w_valid (w_valid),
        .io_hn_w       (w),
        .hn_io_w_ready (w_ready),
        .hn_io_b_valid (b_valid),
        .hn_io_b       (b),
        .io_hn_b_ready (b_ready),
        .io_hn_ar_valid(ar_valid),
        .io_hn_ar      (ar),
        .hn_io_ar_ready(ar_ready),
        .hn_io_r_valid (r_valid),
        .hn_io_r       (r),
        .io_hn_r_ready (r_ready)
    );

`ifdef IHN_TB_IO_SELFTEST
    ihn_tb_io_slave u_slave (
        .clk           (clk),
        .rst_n         (rst_n),
        .io_hn_aw_valid(aw_valid),
        .io_hn_aw      (aw),
        .hn_io_aw_ready(aw_ready),
        .io_hn_w_valid (w_valid),
        .io_hn_w       (w),
        .hn_io_w_ready (w_ready),
        .hn_io_b_valid (b_valid),
        .hn_io_b       (b),
        .io_hn_b_ready (b_ready),
        .io_hn_ar_valid(ar_valid),
        .io_hn_ar      (ar),
        .hn_io_ar_ready(ar_ready),
        .hn_io_r_valid (r_valid),
        .hn_io_r       (r),
        .io_hn_r_ready (r_ready)
    );

    assign io_hn_aw_valid[ioport] = 1'b0;
    assign io_hn_aw[ioport] = '0;
    assign io_hn_w_valid[ioport] = 1'b0;
    assign io_hn_w[ioport] = '0;
    assign io_hn_b_ready[ioport] = 1'b1;
    assign io_hn_ar_valid[ioport] = 1'b0;
    assign io_hn_ar[ioport] = '0;
    assign io_hn_r_ready[ioport] = 1'b1;
`else
    assign io_hn_aw_valid[ioport] = aw_valid;
    assign io_hn_aw[ioport] = aw;
    assign aw_ready = hn_io_aw_ready[ioport];
    assign io_hn_w_valid[ioport] = w_valid;
    assign io_hn_w[ioport] = w;
    assign w_ready = hn_io_w_ready[ioport];
    assign b_valid = hn_io_b_valid[ioport];
    assign b = hn_io_b[ioport];
    assign io_hn_b_ready[ioport] = b_ready;
    assign io_hn_ar_valid[ioport] = ar_valid;
    assign io_hn_ar[ioport] = ar;
    assign ar_ready = hn_io_ar_ready[ioport];
    assign r_valid = hn_io_r_valid[ioport];
    assign r = hn_io_r[ioport];
    assign io_hn_r_ready[ioport] = r_ready;
`endif

    always @(posedge clk) begin
      if (dump_now || dump_request) begin
        u_io.dump();
      end
    end
  end

  // MEMORY MODELS
  for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_mem
    ihn_tb_mem #(
        .SLICE(slice)
    ) u_mem (
        .clk            (clk),
        .rst_n          (rst_n),
        .hn_mem_aw_valid(hn_mem_aw_valid[slice]),
        .hn_mem_aw      (hn_mem_aw[slice]),
        .mem_hn_aw_ready(mem_hn_aw_ready[slice]),
        .hn_mem_w_valid (hn_mem_w_valid[slice]),
        .hn_mem_w       (hn_mem_w[slice]),
        .mem_hn_w_ready (mem_hn_w_ready[slice]),
        .mem_hn_b_valid (mem_hn_b_valid[slice]),
        .mem_hn_b       (mem_hn_b[slice]),
        .hn_mem_b_ready (hn_mem_b_ready[slice]),
        .hn_mem_ar_valid(hn_mem_ar_valid[slice]),
        .hn_mem_ar      (hn_mem_ar[slice]),
        .mem_hn_ar_ready(mem_hn_ar_ready[slice]),
        .mem_hn_r_valid (mem_hn_r_valid[slice]),
        .mem_hn_r       (mem_hn_r[slice]),
        .hn_mem_r_ready (hn_mem_r_ready[slice])
    );
  end

  // CHECKERS
  // One writer or many readers, over the cluster models, at every cycle
  always @(negedge clk) begin
    check_swmr();
  end

  // No caching or memory port moves while the block is in reset (the I/O ports are
  // checked by their master models)
  int unsigned mem_ready_cycles = 0;
  longint      link_req_rise [NUM_CPORTS];
  cport_vec_t  link_req_prev = '0;

  initial begin
    foreach (link_req_rise[p]) link_req_rise[p] = -1;
  end

  // With a random start state the synchronized reset can be low from time 0, and
  // with no falling edge the flops behind it take their reset only at the first clock
  // edge. Real flops reset on the level, so that first edge of the first reset is not
  // checked. Later resets are checked from their first edge.
  bit first_edge_seen = 1'b0;

  always @(posedge clk) begin
    if (rst_n === 1'b0 && !first_edge_seen) begin
      first_edge_seen <= 1'b1;
    end else if (rst_n === 1'b0) begin
      if (hn_cl_link_req !== '0 || hn_cl_coh_ack !== '0 || hn_cl_req_credit !== '0 ||
          hn_cl_rsp_credit !== '0 || hn_cl_dat_credit !== '0 || hn_cl_snp_valid !== '0 ||
          hn_cl_rsp_valid !== '0 || hn_cl_dat_valid !== '0) begin
        fail("caching port active while the block is in reset");
      end
      if (hn_mem_aw_valid !== '0 || hn_mem_w_valid !== '0 || hn_mem_ar_valid !== '0) begin
        fail("memory port active while the block is in reset");
      end
      if (hn_apb_pready !== 1'b0) begin
        fail("PREADY high while the block is in reset");
      end
    end
    // Read data and write responses always have a place once reset is over
    if (rst_n === 1'b1 && reset_release_cycle >= 0 && longint'(cycle) > reset_release_cycle + 2 &&
        (hn_mem_r_ready !== '1 || hn_mem_b_ready !== '1) && mem_ready_cycles++ == 0) begin
      fail($sformatf("memory RREADY %b BREADY %b not high after reset", hn_mem_r_ready,
                     hn_mem_b_ready));
    end
    for (int p = 0; p < NUM_CPORTS; p++) begin
      if (hn_cl_link_req[p] === 1'b1 && !link_req_prev[p]) begin
        link_req_rise[p] = longint'(cycle);
        if (reset_release_cycle >= 0 &&
            longint'(cycle) - reset_release_cycle < longint'(INIT_CYCLES)) begin
          fail($sformatf("port %0d link request rose %0d cycles after reset, before init can end",
                         p, longint'(cycle) - reset_release_cycle));
        end
      end
    end
    link_req_prev = hn_cl_link_req;
  end

  // Memory is read only once every snoop to the line that may return data has answered
  typedef struct {
    int         port;
    line_addr_t line;
    int         htag;
    bit         may_data;
  } open_snoop_t;

  open_snoop_t open_snoops [$];
  int unsigned read_order_errors = 0;

  always @(posedge clk) begin
    if (rst_n !== 1'b1 || !cfg_check_read_order) begin
      open_snoops.delete();
    end else begin
      for (int p = 0; p < NUM_CPORTS; p++) begin
        if (hn_cl_snp_valid[p] === 1'b1) begin
          int invalidate_only;
          invalidate_only = CPORT_IS_MEI[p] ? MEI_SNP_INV : MESI_SNP_INV;
          open_snoops.push_back('{
              port: p,
              line: line_of(hn_cl_snp[p].addr),
              htag: int'(hn_cl_snp[p].htag),
              may_data: int'(hn_cl_snp[p].opcode) != invalidate_only
          });
        end
      end
      for (int sl = 0; sl < NUM_SLICES; sl++) begin
        if (hn_mem_ar_valid[sl] === 1'b1) begin
          foreach (open_snoops[i]) begin
            if (open_snoops[i].may_data && open_snoops[i].line == line_of(hn_mem_ar[sl].addr) &&
                read_order_errors++ < 4) begin
              fail($sformatf("slice %0d reads line 0x%0h while port %0d has not answered its snoop (htag 0x%02h) that may return data",
                             sl, open_snoops[i].line, open_snoops[i].port, open_snoops[i].htag));
            end
          end
        end
      end
      for (int p = 0; p < NUM_CPORTS; p++) begin
        if (cl_hn_rsp_valid[p] === 1'b1 && cl_hn_rsp[p].kind == RSPI_SNP_RESP) begin
          foreach (open_snoops[i]) begin
            if (open_snoops[i].port == p && open_snoops[i].htag == int'(cl_hn_rsp[p].htag)) begin
              open_snoops.delete(i);
              break;
            end
          end
        end
      end
    end
  end

  // Memory reads per line, for tests that expect a read or none
  int unsigned line_reads [line_addr_t];

  always @(posedge clk) begin
    for (int sl = 0; sl < NUM_SLICES; sl++) begin
      if (rst_n === 1'b1 && hn_mem_ar_valid[sl] === 1'b1 && mem_hn_ar_ready[sl] === 1'b1) begin
        line_addr_t line;
        line = line_of(hn_mem_ar[sl].addr);
        if (line_reads.exists(line)) line_reads[line]++;
        else line_reads[line] = 1;
      end
    end
  end

  function automatic int unsigned reads_of(line_addr_t line);
    return line_reads.exists(line) ? line_reads[line] : 0;
  endfunction

  // Watchdog
  always @(posedge clk) begin
    if (deadline != 0 && longint'(cycle) > deadline) begin
      deadline = 0;
      dump_now <= 1'b1;
      fail("watchdog: the test did not finish in time; outstanding work follows");
    end else if (dump_now) begin
      dump_now <= 1'b0;
      $fatal(1, "watchdog expired");
    end
  end

  // SEQUENCING TASKS
  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  task automatic set_timeout(longint unsigned cycles);
    deadline = longint'(cycle + cycles);
  endtask

  // Reset asserted and released away from the clock edge, as an asynchronous reset may be
  task automatic reset_home(int unsigned low_cycles);
    #2;
    rst_n = 1'b0;
    home_in_reset = 1'b1;
    for (int sl = 0; sl < NUM_SLICES; sl++) begin
      counted_ar[sl] = 0;
      counted_aw[sl] = 0;
    end
    for (int p = 0; p < NUM_CPORTS; p++) counted_retries[p] = 0;
    if (reset_release_cycle >= 0) begin
      check_model(ihn_model_home_reset(longint'(cycle)), "home reset");
      foreach (pool_line[i]) begin
        bit ok;
        int unsigned id;
        id = mem_line_value(pool_line[i], ok);
        if (!ok) fail($sformatf("memory line 0x%0h corrupt at reset", pool_line[i]));
        ihn_model_epoch_line(i, id);
      end
    end
    repeat (low_cycles) @(posedge clk);
    #3;
    rst_n = 1'b1;
    reset_release_cycle = longint'(cycle);
    @(posedge clk);
    home_in_reset = 1'b0;
  endtask

  task automatic wait_links(longint unsigned timeout);
    longint unsigned limit;
    limit = cycle + timeout;
    while (cycle < limit) begin
      bit all;
      all = 1'b1;
      for (int p = 0; p < NUM_CPORTS; p++) begin
        if (cfg_want_link[p] && !link_up[p]) all = 1'b0;
        if (cfg_want_link[p] && cfg_want_coh[p] && coh_state[p] != CS_IN) all = 1'b0;
      end
      if (all) return;
      @(posedge clk);
    end
    fail($sformatf("links or coherence entry not complete after %0d cycles", timeout));
  endtask

  // APB DRIVER
  task automatic apb_access(input bit write, input logic [15:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bit slverr);
    int unsigned waited;
    @(posedge clk);
    apb_hn_psel    <= 1'b1;
    apb_hn_penable <= 1'b0;
    apb_hn_pwrite  <= write;
    apb_hn_paddr   <= addr;
    apb_hn_pwdata  <= wdata;
    apb_hn_pstrb   <= write ? 4'hF : 4'h0;
    @(posedge clk);
    apb_hn_penable <= 1'b1;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (hn_apb_pready !== 1'b1 && waited < APB_TIMEOUT);
    if (hn_apb_pready !== 1'b1) begin
      fail($sformatf("APB %s of 0x%04h: no PREADY in %0d cycles", write ? "write" : "read", addr,
                     APB_TIMEOUT));
    end
    rdata  = hn_apb_prdata;
    slverr = (hn_apb_pslverr === 1'b1);
    apb_hn_psel    <= 1'b0;
    apb_hn_penable <= 1'b0;
  endtask

  task automatic apb_write(input logic [15:0] addr, input logic [31:0] data, output bit slverr);
    logic [31:0] unused;
    apb_access(1'b1, addr, data, unused, slverr);
  endtask

  task automatic apb_read(input logic [15:0] addr, output logic [31:0] data, output bit slverr);
    apb_access(1'b0, addr, '0, data, slverr);
  endtask

  // RESET CHECKS
  // The first request after a link comes up goes in the first cycle that link allows
  task automatic check_first_requests(string when);
    for (int p = 0; p < NUM_CPORTS; p++) begin
      longint allowed;
      allowed = (first_credit_cycle[p] > coh_in_cycle[p] ? first_credit_cycle[p] : coh_in_cycle[p]) + 1;
      $display("%s, port %0d: link up at %0d, first request credit %0d, in domain %0d, first request %0d",
               when, p, link_up_cycle[p], first_credit_cycle[p], coh_in_cycle[p], first_send_cycle[p]);
      if (first_send_cycle[p] != allowed) begin
        fail($sformatf("%s, port %0d: first request at %0d, the link allowed it at %0d", when, p,
                       first_send_cycle[p], allowed));
      end
    end
  endtask

  // reset_home returns on the first edge after rst_n rises. The synchronized reset
  // lets go on the second, so the setup phase placed on that edge is the first cycle
  // out of reset, and its access phase must complete at once.
  task automatic first_cycle_read(string when, logic [15:0] addr, logic [31:0] expected);
    // Still in reset
    @(negedge clk);
    if (hn_apb_pready !== 1'b0) fail($sformatf("%s: PREADY high before the reset ends", when));

    // Setup phase in the first cycle
    @(posedge clk);
    apb_hn_psel    <= 1'b1;
    apb_hn_penable <= 1'b0;
    apb_hn_pwrite  <= 1'b0;
    apb_hn_paddr   <= addr;
    apb_hn_pwdata  <= '0;
    apb_hn_pstrb   <= '0;
    @(negedge clk);
    if (hn_mem_r_ready !== '1 || hn_mem_b_ready !== '1) begin
      fail($sformatf("%s: memory RREADY %b BREADY %b in the first cycle", when, hn_mem_r_ready,
                     hn_mem_b_ready));
    end
    if (hn_mem_ar_valid !== '0 || hn_mem_aw_valid !== '0) begin
      fail($sformatf("%s: memory request in the first cycle", when));
    end
    if (hn_cl_link_req !== '0) fail($sformatf("%s: link request in the first cycle", when));

    // Access phase
    @(posedge clk);
    apb_hn_penable <= 1'b1;
    @(negedge clk);
    if (hn_apb_pready !== 1'b1) begin
      fail($sformatf("%s: read presented in the first cycle not completed in its first access cycle",
                     when));
    end else if (hn_apb_pslverr !== 1'b0 || hn_apb_prdata !== expected) begin
      fail($sformatf("%s: first read gave 0x%08h, PSLVERR %b", when, hn_apb_prdata, hn_apb_pslverr));
    end
    @(posedge clk);
    apb_hn_psel    <= 1'b0;
    apb_hn_penable <= 1'b0;
  endtask

  // Table write of a port outside the domain, mirrored into the reference model
  task automatic write_table(int port, int offset, logic [31:0] value);
    bit slverr;
    apb_write(16'(REG_PORT_BASE + REG_STRIDE * port + offset), value, slverr);
    if (slverr) begin
      fail($sformatf("table write port %0d offset 0x%02h refused", port, offset));
    end else begin
      check_model(ihn_model_reg_write(port, offset, value), "table write");
    end
  endtask

  // Policy bits of a port outside the domain; the cluster model follows the eviction setting
  task automatic set_policy(int port, bit read_nonalloc, bit silent_evict);
    bit mei;
    mei = CPORT_IS_MEI[port];
    write_table(port, REG_POLICY, {28'b0, 1'b1, silent_evict, mei ? read_nonalloc : 1'b0, !mei});
    cfg_silent_evict[port] = silent_evict;
  endtask

  // Every cluster enters the domain
  task automatic enter_all(longint unsigned timeout);
    for (int p = 0; p < NUM_CPORTS; p++) cfg_want_coh[p] = 1'b1;
    wait_links(timeout);
  endtask

  // Every table register against the reference model
  task automatic check_tables();
    int offsets[$] = '{'h04, 'h10, 'h14, 'h18, 'h20, 'h24, 'h28, 'h2C};
    for (int p = 0; p < NUM_PORTS; p++) begin
      foreach (offsets[i]) begin
        logic [31:0] value;
        int unsigned expected;
        bit slverr;
        if (ihn_model_reg_expect(p, offsets[i], expected) != 0) begin
          apb_read(16'(REG_PORT_BASE + REG_STRIDE * p + offsets[i]), value, slverr);
          if (slverr || value !== expected) begin
            fail($sformatf("port %0d register 0x%02h reads 0x%08h%s, expected 0x%08h", p,
                           offsets[i], value, slverr ? " with PSLVERR" : "", expected));
          end
        end
      end
    end
  endtask

  // No protocol error was recorded at any caching port
  task automatic check_protocol_errors();
    for (int p = 0; p < NUM_CPORTS; p++) begin
      logic [31:0] value;
      bit slverr;
      apb_read(16'(REG_PORT_BASE + REG_STRIDE * p + REG_PERR_INFO), value, slverr);
      if (slverr || value[0] !== 1'b0) begin
        logic [31:0] message;
        logic [31:0] count;
        apb_read(16'(REG_PORT_BASE + REG_STRIDE * p + REG_PERR_INFO + 4), message, slverr);
        apb_read(16'(REG_PORT_BASE + REG_STRIDE * p + REG_PERR_INFO + 8), count, slverr);
        fail($sformatf("port %0d recorded %0d protocol errors, the first of kind %0d on channel %0d (opcode %0d, tag 0x%02h)",
                       p, count, value[7:4], message[14:12], message[11:8], message[7:0]));
      end
    end
  endtask

  // Counters that the ports can see exactly: AR and AW handshakes per slice, retries per port
  task automatic check_counters();
    for (int s = 0; s < NUM_SLICES; s++) begin
      logic [31:0] reads;
      logic [31:0] writes;
      bit slverr;
      apb_read(16'(REG_SLICE_BASE + REG_STRIDE * s + 'h50), reads, slverr);
      apb_read(16'(REG_SLICE_BASE + REG_STRIDE * s + 'h54), writes, slverr);
      if (reads !== counted_ar[s] || writes !== counted_aw[s]) begin
        fail($sformatf("slice %0d counts %0d reads and %0d writes, the memory port saw %0d and %0d", s,
                       reads, writes, counted_ar[s], counted_aw[s]));
      end
    end
    for (int p = 0; p < NUM_CPORTS; p++) begin
      logic [31:0] retries;
      bit slverr;
      apb_read(16'(REG_PORT_BASE + REG_STRIDE * p + 'h84), retries, slverr);
      if (retries !== counted_retries[p]) begin
        fail($sformatf("port %0d counts %0d retries, the port saw %0d", p, retries, counted_retries[p]));
      end
    end
  endtask

  // QUIET POINTS
  task automatic quiesce(int unsigned idle_cycles, longint unsigned timeout);
    longint unsigned limit;
    bit              busy;
    for (int p = 0; p < NUM_CPORTS; p++) cfg_traffic[p] = 1'b0;
    for (int p = 0; p < NUM_IOPORTS; p++) cfg_io_traffic[p] = 1'b0;
    limit = cycle + timeout;
    do begin
      @(posedge clk);
      busy = 1'b0;
      for (int p = 0; p < NUM_CPORTS; p++) begin
        if (outstanding[p] != 0 || directed[p].size() != 0) busy = 1'b1;
      end
      if (io_busy()) busy = 1'b1;
      if (longint'(cycle) - last_activity < longint'(idle_cycles)) busy = 1'b1;
    end while (busy && cycle < limit);
    if (busy) begin
      fail($sformatf("no quiet point within %0d cycles", timeout));
      dump_request = 1'b1;
      @(posedge clk);
      @(posedge clk);
      dump_request = 1'b0;
    end
    check_model(ihn_model_settle(longint'(cycle)), "quiet point");
    check_inclusion_all(1'b0);
  endtask

  // Every cluster cleans its cache and leaves the domain
  task automatic exit_all(longint unsigned timeout);
    longint unsigned limit;
    bit              busy;
    for (int p = 0; p < NUM_CPORTS; p++) begin
      cfg_traffic[p]  = 1'b0;
      cfg_want_coh[p] = 1'b0;
    end
    limit = cycle + timeout;
    do begin
      @(posedge clk);
      busy = 1'b0;
      for (int p = 0; p < NUM_CPORTS; p++) begin
        if (link_up[p] && coh_state[p] != CS_OUT) busy = 1'b1;
      end
    end while (busy && cycle < limit);
    if (busy) begin
      fail($sformatf("clusters did not leave the domain within %0d cycles", timeout));
    end
  endtask

  // Memory against the last write of every line, after every cache was cleaned
  task automatic check_final_memory();
    foreach (pool_line[i]) begin
      bit ok;
      int unsigned id;
      id = mem_line_value(pool_line[i], ok);
      if (!ok) begin
        fail($sformatf("memory line 0x%0h holds a mixed or corrupt value", pool_line[i]));
      end else begin
        check_model(ihn_model_final_line(i, id), $sformatf("final memory line 0x%0h", pool_line[i]));
      end
    end
  endtask

  // FILTER THROUGH THE DEBUG READ
  task automatic read_filter_way(int slice, int set, int way, output logic [31:0] entry,
                                 output bit ok);
    logic [31:0] value;
    bit slverr;
    int unsigned polls;
    ok = 1'b0;
    apb_write(REG_DBG_CTRL, {1'b0, 5'b0, 2'(slice), 4'b0, 4'(way), 6'b0, 10'(set)}, slverr);
    if (slverr) begin
      fail($sformatf("debug read of slice %0d set %0d way %0d refused", slice, set, way));
      return;
    end
    polls = 0;
    do begin
      apb_read(REG_DBG_CTRL, value, slverr);
      polls++;
    end while (value[31] && polls < 64);
    if (value[31]) begin
      fail($sformatf("debug read of slice %0d set %0d stays busy", slice, set));
      return;
    end
    apb_read(REG_DBG_ENTRY, entry, slverr);
    ok = !slverr;
  endtask

  // Presence of every holder, and the entry against the reference model, for sampled lines
  task automatic check_filter(int unsigned samples);
    int picked[$];
    for (int i = 0; i < samples && pool_line.size() != 0; i++) begin
      int index;
      int state;
      int presence;
      // Prefer lines that some cluster holds or the filter tracks
      for (int tries = 0; tries < 8; tries++) begin
        bit held;
        index = $urandom_range(pool_line.size() - 1);
        void'(ihn_model_dir(index, state, presence));
        held = (state != 0);
        for (int p = 0; p < NUM_CPORTS; p++) begin
          if (line_state[p][index] != LS_I) held = 1'b1;
        end
        if (held) break;
      end
      picked.push_back(index);
    end
    check_filter_lines(picked);
  endtask

  // Presence of every holder, and the entry against the reference model, for the given lines
  task automatic check_filter_lines(int picked[$]);
    foreach (picked[i]) begin
      int          index;
      line_addr_t  line;
      int          model_state;
      int          model_presence;
      int          found;
      logic [31:0] found_entry;
      cport_vec_t  holders;
      index = picked[i];
      line  = pool_line[index];
      void'(ihn_model_dir(index, model_state, model_presence));
      if (model_presence == 0) model_state = 0;
      holders = '0;
      for (int p = 0; p < NUM_CPORTS; p++) begin
        if (line_state[p][index] != LS_I) holders[p] = 1'b1;
      end
      found = 0;
      found_entry = '0;
      for (int way = 0; way < NUM_WAYS; way++) begin
        logic [31:0] entry;
        bit ok;
        read_filter_way(int'(slice_of(line)), int'(set_of(line)), way, entry, ok);
        // An entry left with no presence bit, as the exit sweep leaves one, counts as invalid
        if (ok && entry[NUM_CPORTS+:2] != ST_I && entry[NUM_CPORTS-1:0] != '0 &&
            entry[NUM_CPORTS+2+:TAG_W] == tag_of(line)) begin
          found++;
          found_entry = entry;
        end
      end
      if (found > 1) begin
        fail($sformatf("line 0x%0h has %0d valid filter entries", line, found));
      end
      if ((holders & ~found_entry[NUM_CPORTS-1:0]) != '0) begin
        fail($sformatf("line 0x%0h held by ports %b, filter presence %b (entry 0x%08h)", line,
                       holders, found_entry[NUM_CPORTS-1:0], found_entry));
      end
      if (found == 0 && model_state != 0) begin
        fail($sformatf("line 0x%0h: filter has no entry, model has state %0d presence %b", line,
                       model_state, model_presence));
      end else if (found != 0 && (int'(found_entry[NUM_CPORTS+:2]) != model_state ||
                                  int'(found_entry[NUM_CPORTS-1:0]) != model_presence)) begin
        fail($sformatf("line 0x%0h: filter state %0d presence %b, model state %0d presence %b",
                       line, found_entry[NUM_CPORTS+:2], found_entry[NUM_CPORTS-1:0],
                       model_state, model_presence));
      end
    end
  endtask

  // WAITING FOR ONE PORT
  task automatic wait_port_idle(int port, int unsigned idle_cycles, longint unsigned timeout);
    longint unsigned limit;
    longint          quiet_since;
    limit = cycle + timeout;
    quiet_since = longint'(cycle);
    while (cycle < limit) begin
      @(posedge clk);
      if (outstanding[port] != 0 || directed[port].size() != 0) quiet_since = longint'(cycle);
      if (longint'(cycle) - quiet_since >= longint'(idle_cycles)) return;
    end
    fail($sformatf("port %0d still busy after %0d cycles", port, timeout));
  endtask

  // SET STATE AND LOST FLAG THROUGH THE REGISTERS
  task automatic read_set_state(int slice, int set, output logic [31:0] value, output bit ok);
    logic [31:0] entry;
    bit slverr;
    read_filter_way(slice, set, 0, entry, ok);
    if (!ok) return;
    apb_read(REG_DBG_SETSTATE, value, slverr);
    ok = !slverr;
  endtask

  task automatic clear_lost_flag(int slice, int set);
    logic [31:0] value;
    bit slverr;
    int unsigned polls;
    apb_write(REG_LOST_CLEAR, {6'b0, 2'(slice), 14'b0, 10'(set)}, slverr);
    if (slverr) begin
      fail($sformatf("LOST_CLEAR of slice %0d set %0d refused", slice, set));
      return;
    end
    polls = 0;
    do begin
      apb_read(REG_LOST_CLEAR, value, slverr);
      polls++;
    end while (value[31] && polls < 64);
    if (value[31]) begin
      fail($sformatf("LOST_CLEAR of slice %0d set %0d stays busy", slice, set));
      return;
    end
    ihn_model_set_lost(slice, set, 0);
  endtask

  // FILTER BACKDOOR
  // Stored words are read from the flop RAMs of the filter and written by forcing a RAM's
  // write port from one falling edge to the next. A test injects only at a quiet point,
  // when no operation of the slice can be in s4.
  set_t                       backdoor_set = '0;
  int                         poke_slice = 0;
  int                         poke_way = 0;
  set_t                       poke_set = '0;
  logic [ENTRY_CODE_W-1:0]    poke_entry_code = '0;
  logic [SETSTATE_CODE_W-1:0] poke_state_code = '0;
  bit                         poke_entry_go = 1'b0;
  bit                         poke_state_go = 1'b0;
`ifdef IHN_TB_REFHOME
  `define IHN_TB_NO_BACKDOOR
`endif
`ifdef IHN_TB_NETLIST
  `define IHN_TB_NO_BACKDOOR
`endif
`ifndef IHN_TB_NO_BACKDOOR
  logic [ENTRY_CODE_W-1:0]    backdoor_entry [NUM_SLICES][NUM_WAYS];
  logic [SETSTATE_CODE_W-1:0] backdoor_state [NUM_SLICES];

  for (genvar sl = 0; sl < NUM_SLICES; sl++) begin : g_backdoor
    assign backdoor_state[sl] = u_dut.g_slice[sl].u_slice.u_sf.u_state_ram.g_flop.word_q[backdoor_set];

    always @(negedge clk) begin
      if (poke_state_go && poke_slice == sl) begin
        force u_dut.g_slice[sl].u_slice.u_sf.u_state_ram.wr_en = 1'b1;
        force u_dut.g_slice[sl].u_slice.u_sf.u_state_ram.wr_addr = poke_set;
        force u_dut.g_slice[sl].u_slice.u_sf.u_state_ram.wr_data = poke_state_code;
        @(negedge clk);
        release u_dut.g_slice[sl].u_slice.u_sf.u_state_ram.wr_en;
        release u_dut.g_slice[sl].u_slice.u_sf.u_state_ram.wr_addr;
        release u_dut.g_slice[sl].u_slice.u_sf.u_state_ram.wr_data;
        poke_state_go = 1'b0;
      end
    end

    for (genvar w = 0; w < NUM_WAYS; w++) begin : g_way
      assign backdoor_entry[sl][w] = u_dut.g_slice[sl].u_slice.u_sf.g_way[w].u_bank.g_flop.word_q[backdoor_set];

      always @(negedge clk) begin
        if (poke_entry_go && poke_slice == sl && poke_way == w) begin
          force u_dut.g_slice[sl].u_slice.u_sf.g_way[w].u_bank.wr_en = 1'b1;
          force u_dut.g_slice[sl].u_slice.u_sf.g_way[w].u_bank.wr_addr = poke_set;
          force u_dut.g_slice[sl].u_slice.u_sf.g_way[w].u_bank.wr_data = poke_entry_code;
          @(negedge clk);
          release u_dut.g_slice[sl].u_slice.u_sf.g_way[w].u_bank.wr_en;
          release u_dut.g_slice[sl].u_slice.u_sf.g_way[w].u_bank.wr_addr;
          release u_dut.g_slice[sl].u_slice.u_sf.g_way[w].u_bank.wr_data;
          poke_entry_go = 1'b0;
        end
      end
    end
  end

  // Stored code words of one set: every way, and the set-state word
  task automatic peek_set(int slice, int set, output logic [ENTRY_CODE_W-1:0] ways[NUM_WAYS],
                          output logic [SETSTATE_CODE_W-1:0] state);
    backdoor_set = set_t'(set);
    #1;
    for (int w = 0; w < NUM_WAYS; w++) ways[w] = backdoor_entry[slice][w];
    state = backdoor_state[slice];
  endtask
`else
  task automatic peek_set(int slice, int set, output logic [ENTRY_CODE_W-1:0] ways[NUM_WAYS],
                          output logic [SETSTATE_CODE_W-1:0] state);
    fail("this home has no filter RAMs that the testbench can read");
    foreach (ways[w]) ways[w] = '0;
    state = '0;
  endtask
`endif

  // INCLUSION OF EVERY HELD LINE
  // At a quiet point every line that a cluster holds has a valid entry with the holder's
  // presence bit, unless its set is lost
  task automatic check_inclusion_all(bit report = 1'b1);
    int unsigned held;
`ifdef IHN_TB_NETLIST
    // A flat netlist keeps no RAM hierarchy for the backdoor, so only the
    // debug reads of check_filter look at the filter there
    if (report) $display("cycle %0d: inclusion not checked on a netlist", cycle);
    return;
`endif
    held = 0;
    foreach (pool_line[i]) begin
      cport_vec_t holders;
      cport_vec_t presence;
      holders = '0;
      for (int p = 0; p < NUM_CPORTS; p++) if (line_state[p][i] != LS_I) holders[p] = 1'b1;
      if (holders == '0 || ihn_model_line_lost(i) != 0) continue;
      held++;
      presence = '0;
`ifdef IHN_TB_REFHOME
      if (u_dut.dir_pres.exists(pool_line[i]) && u_dut.dir_state[pool_line[i]] != ST_I) begin
        presence = u_dut.dir_pres[pool_line[i]];
      end
`else
      begin
        logic [ENTRY_CODE_W-1:0]    ways[NUM_WAYS];
        logic [SETSTATE_CODE_W-1:0] state;
        peek_set(int'(slice_of(pool_line[i])), int'(set_of(pool_line[i])), ways, state);
        for (int w = 0; w < NUM_WAYS; w++) begin
          if (ways[w][NUM_CPORTS+:2] != ST_I && ways[w][NUM_CPORTS+2+:TAG_W] == tag_of(pool_line[i])) begin
            presence |= ways[w][NUM_CPORTS-1:0];
          end
        end
      end
`endif
      if ((holders & ~presence) != '0) begin
        fail($sformatf("inclusion: line 0x%0h held by ports %b, filter presence %b", pool_line[i],
                       holders, presence));
      end
    end
    if (report) begin
      $display("cycle %0d: inclusion of %0d held lines checked, %0d filter writes checked so far", cycle,
               held, incl_writes);
    end
  endtask

  // Way whose stored entry holds a valid entry for the line, or -1
  task automatic find_way(line_addr_t line, output int way);
    logic [ENTRY_CODE_W-1:0]    ways[NUM_WAYS];
    logic [SETSTATE_CODE_W-1:0] state;
    peek_set(int'(slice_of(line)), int'(set_of(line)), ways, state);
    way = -1;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (ways[w][NUM_CPORTS+:2] != ST_I && ways[w][NUM_CPORTS+2+:TAG_W] == tag_of(line)) way = w;
    end
  endtask

  // Ways of a set that hold a valid entry
  task automatic valid_ways(int slice, int set, output int count);
    logic [ENTRY_CODE_W-1:0]    ways[NUM_WAYS];
    logic [SETSTATE_CODE_W-1:0] state;
    peek_set(slice, set, ways, state);
    count = 0;
    for (int w = 0; w < NUM_WAYS; w++) begin
      if (ways[w][NUM_CPORTS+:2] != ST_I) count++;
    end
  endtask

  // Two distinct bits of a code word, drawn at random
  function automatic void pick_two_bits(int width, output int first, output int second);
    first = $urandom_range(width - 1);
    second = (first + 1 + $urandom_range(width - 2)) % width;
  endfunction

  // Flips bits of one stored entry: one gives a correctable error, two an uncorrectable one
  task automatic inject_entry_error(int slice, int set, int way, int flips);
    logic [ENTRY_CODE_W-1:0]    ways[NUM_WAYS];
    logic [SETSTATE_CODE_W-1:0] state;
    int first;
    int second;
    peek_set(slice, set, ways, state);
    pick_two_bits(ENTRY_CODE_W, first, second);
    poke_slice = slice;
    poke_way = way;
    poke_set = set_t'(set);
    poke_entry_code = ways[way] ^ (ENTRY_CODE_W'(1) << first);
    if (flips > 1) poke_entry_code ^= ENTRY_CODE_W'(1) << second;
    $display("cycle %0d: slice %0d set %0d way %0d: entry 0x%010h stored as 0x%010h", cycle, slice,
             set, way, ways[way], poke_entry_code);
    poke_entry_go = 1'b1;
    wait (!poke_entry_go);
    @(posedge clk);
    peek_set(slice, set, ways, state);
    if (ways[way] !== poke_entry_code) begin
      fail($sformatf("slice %0d set %0d way %0d: injected word not stored", slice, set, way));
    end
  endtask

  task automatic inject_state_error(int slice, int set, int flips);
    logic [ENTRY_CODE_W-1:0]    ways[NUM_WAYS];
    logic [SETSTATE_CODE_W-1:0] state;
    int first;
    int second;
    peek_set(slice, set, ways, state);
    pick_two_bits(SETSTATE_CODE_W, first, second);
    poke_slice = slice;
    poke_set = set_t'(set);
    poke_state_code = state ^ (SETSTATE_CODE_W'(1) << first);
    if (flips > 1) poke_state_code ^= SETSTATE_CODE_W'(1) << second;
    $display("cycle %0d: slice %0d set %0d: set state 0x%06h stored as 0x%06h", cycle, slice, set,
             state, poke_state_code);
    poke_state_go = 1'b1;
    wait (!poke_state_go);
    @(posedge clk);
    peek_set(slice, set, ways, state);
    if (state !== poke_state_code) begin
      fail($sformatf("slice %0d set %0d: injected set state not stored", slice, set));
    end
  endtask

  // Uncorrectable error in the way that holds a line; the model loses the entry with the set
  task automatic lose_line(int index, output int way);
    line_addr_t line;
    line = pool_line[index];
    find_way(line, way);
    if (way < 0) begin
      fail($sformatf("line 0x%0h has no valid filter entry to corrupt", line));
      return;
    end
    inject_entry_error(int'(slice_of(line)), int'(set_of(line)), way, 2);
    ihn_model_lose_line(index);
    ihn_model_set_lost(int'(slice_of(line)), int'(set_of(line)), 1);
  endtask

  // I/O PORTS
  function automatic bit io_busy();
    for (int p = 0; p < NUM_IOPORTS; p++) begin
      if (io_outstanding[p] != 0 || io_directed[p].size() != 0) return 1'b1;
    end
    return 1'b0;
  endfunction

  task automatic wait_io_idle(longint unsigned timeout);
    longint unsigned limit;
    limit = cycle + timeout;
    while (io_busy() && cycle < limit) @(posedge clk);
    if (io_busy()) begin
      fail($sformatf("I/O ports still busy after %0d cycles", timeout));
      dump_request = 1'b1;
      @(posedge clk);
      @(posedge clk);
      dump_request = 1'b0;
    end
  endtask

  // CNT_REQ of every I/O port against the AR and AW handshakes seen at the port
  task automatic check_io_counters();
    for (int p = 0; p < NUM_IOPORTS; p++) begin
      logic [31:0] requests;
      bit slverr;
      apb_read(16'(REG_PORT_BASE + REG_STRIDE * (NUM_CPORTS + p) + 'h80), requests, slverr);
      if (slverr || requests !== io_counted_req[p]) begin
        fail($sformatf("I/O port %0d counts %0d requests, the port saw %0d AR and AW handshakes",
                       p, requests, io_counted_req[p]));
      end
    end
  endtask

  // PERR record of an I/O port: none, or an AXI error on the given channel and ID first
  task automatic check_io_perr(int ioport, bit expected, int channel, int id, bit clear);
    logic [31:0] info;
    logic [31:0] message;
    logic [31:0] count;
    bit slverr;
    int unsigned base;
    base = REG_PORT_BASE + REG_STRIDE * (NUM_CPORTS + ioport);
    apb_read(16'(base + REG_PERR_INFO), info, slverr);
    apb_read(16'(base + REG_PERR_INFO + 4), message, slverr);
    apb_read(16'(base + REG_PERR_INFO + 8), count, slverr);
    if (!expected && info[0] !== 1'b0) begin
      fail($sformatf("I/O port %0d recorded %0d protocol errors, the first of kind %0d on channel %0d (tag 0x%02h)",
                     ioport, count, info[7:4], message[14:12], message[7:0]));
    end else if (expected && (info[0] !== 1'b1 || info[7:4] !== 4'd11 ||
                              message[14:12] !== 3'(channel) || message[7:0] !== 8'(id))) begin
      fail($sformatf("I/O port %0d PERR_INFO 0x%08h PERR_MSG 0x%08h, expected kind AXI (11) on channel %0d with tag 0x%02h",
                     ioport, info, message, channel, id));
    end
    if (clear) apb_write(16'(base + REG_PERR_INFO), 32'h1, slverr);
  endtask

  // REPORT
  task automatic report_figures(string name);
    $display("%s: figures", name);
    for (int p = 0; p < NUM_CPORTS; p++) begin
      $display("  port %0d: %0d requests, %0d retries, %0d grants, %0d snoops answered", p,
               stat_requests[p], stat_retries[p], stat_grants[p], stat_snoops[p]);
    end
    $display("  %0d stores, %0d loads, %0d silent drops, %0d write-backs cancelled by snoops",
             stat_stores, stat_loads, stat_silent, stat_cancels);
    for (int s = 0; s < NUM_SLICES; s++) begin
      $display("  slice %0d: %0d AR, %0d AW, %0d R beats", s, stat_ar[s], stat_aw[s],
               stat_r_beats[s]);
    end
    for (int p = 0; p < NUM_IOPORTS; p++) begin
      $display("  I/O port %0d: %0d reads, %0d writes (%0d line writes), %0d illegal, %0d SLVERR beats",
               p, stat_io_reads[p], stat_io_writes[p], stat_io_lines[p], stat_io_illegal[p],
               stat_io_slverr[p]);
    end
  endtask

  // RESULT
  int unsigned target_misses = 0;

  // A missed target is counted apart from the errors and raises no $error, so that
  // a run which misses only its target exits cleanly and is told from a failure.
  task automatic miss_target(string message);
    target_misses++;
    $display("TARGET MISSED: cycle %0d: %s", cycle, message);
  endtask

  task automatic finish_test(string name);
    int model_errors;
    model_errors = ihn_model_finish();
    if (model_errors != 0) begin
      errors += model_errors;
      $error("%s: the reference model found %0d errors", name, model_errors);
    end
    if (errors != 0) begin
      $display("TEST FAILED");
      $fatal(1, "%s: %0d errors, %0d missed targets", name, errors, target_misses);
    end else if (target_misses != 0) begin
      $display("%s: %0d missed targets", name, target_misses);
      $display("TEST MISSED ITS TARGET ONLY");
      $finish;
    end else begin
      $display("TEST PASSED");
      $finish;
    end
  endtask

endmodule
