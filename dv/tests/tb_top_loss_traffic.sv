// Random traffic in which caching ports lose their links while their requests wait at slice inputs.
module tb_top_loss_traffic;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam int unsigned REG_PERR_INFO = 16'h40;
  localparam int unsigned PERR_LINK = 9;
  localparam int unsigned CHANNEL_LINK = 3;
  localparam int unsigned POOL_LINES = 32;
  localparam int unsigned WARM_CYCLES = 200;
  localparam int unsigned ARM_CYCLES = 3000;  // longest wait for a request at a slice input
  localparam int unsigned AFTER_CYCLES = 400;
  localparam longint EPISODE_CYCLES = ARM_CYCLES + 10 * NUM_SETS + 20000;

  // Runs when +test names this module; +loss_episodes=N sets the number of losses
  bit selected = test_selected("tb_top_loss_traffic");
  int unsigned episodes = 12;
  initial void'($value$plusargs("loss_episodes=%d", episodes));

  // REQUESTS WAITING AT THE SLICE INPUTS
  // Peeked at the slice monitors, only to time a loss and to count the losses that met
  // such a request
  cport_vec_t waiting [NUM_SLICES];

  for (genvar s = 0; s < NUM_SLICES; s++) begin : g_slice
    assign waiting[s] = u_tb.u_dut.g_slice[s].u_slice.u_tb_slice_mon.xbar_slc_req_valid[NUM_CPORTS-1:0]
        & ~u_tb.u_dut.g_slice[s].u_slice.u_tb_slice_mon.slc_xbar_req_ready[NUM_CPORTS-1:0];
  end

  function automatic bit port_waiting(int port);
    for (int s = 0; s < NUM_SLICES; s++) if (waiting[s][port] === 1'b1) return 1'b1;
    return 1'b0;
  endfunction

  // The loss is armed on one port, and falls at the next edge once a request of that port
  // has waited at a slice input for two cycles. It takes effect in the first cycle with the
  // acknowledge low, and counts as met when a request of the port still waits then.
  int          armed = -1;
  int          counting = -1;
  bit          waited_before = 1'b0;
  int unsigned met [NUM_CPORTS] = '{default: 0};
  int unsigned lost [NUM_CPORTS] = '{default: 0};

  always @(negedge u_tb.clk) if (selected) begin
    if (armed >= 0 && link_up[armed] && coh_state[armed] == CS_IN && port_waiting(armed)
        && waited_before) begin
      cfg_drop_link[armed] = 1'b1;
      armed = -1;
    end
    waited_before = armed >= 0 && port_waiting(armed);
    if (counting >= 0 && link_drop_cycle[counting] == longint'(cycle)) begin
      lost[counting]++;
      if (port_waiting(counting)) begin
        met[counting]++;
        $display("cycle %0d: port %0d loses its link with a request waiting at a slice input", cycle,
                 counting);
      end else begin
        $display("cycle %0d: port %0d loses its link", cycle, counting);
      end
      counting = -1;
    end
  end

  task automatic traffic(bit on);
    for (int p = 0; p < NUM_CPORTS; p++) cfg_traffic[p] = on;
    for (int p = 0; p < NUM_IOPORTS; p++) cfg_io_traffic[p] = on;
  endtask

  task automatic expect_link_error(int port, int episode);
    logic [31:0] info;
    logic [31:0] message;
    logic [31:0] count;
    bit          slverr;
    u_tb.apb_read(16'(16'h1000 + 16'h100 * port + REG_PERR_INFO), info, slverr);
    u_tb.apb_read(16'(16'h1000 + 16'h100 * port + REG_PERR_INFO + 4), message, slverr);
    u_tb.apb_read(16'(16'h1000 + 16'h100 * port + REG_PERR_INFO + 8), count, slverr);
    if (info !== {24'b0, 4'(PERR_LINK), 4'b0001} || message[14:12] !== 3'(CHANNEL_LINK) ||
        count !== 32'd1) begin
      fail($sformatf("loss %0d: port %0d PERR_INFO 0x%08h PERR_MSG 0x%08h PERR_COUNT %0d, expected one LINK error",
                     episode, port, info, message, count));
    end
    u_tb.apb_write(16'(16'h1000 + 16'h100 * port + REG_PERR_INFO), 32'h1, slverr);
  endtask

  initial if (selected) begin
    int unsigned total_met;
    int unsigned total_lost;
    longint      limit;

    pool_random(POOL_LINES, 0);
    cfg_issue_percent = 20;
    cfg_io_issue_percent = 3;
    u_tb.set_timeout(INIT_CYCLES + episodes * EPISODE_CYCLES + 80000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);

    for (int episode = 0; episode < int'(episodes); episode++) begin
      int port;
      port = (episode + $urandom_range(NUM_CPORTS - 1)) % NUM_CPORTS;
      traffic(1'b1);
      u_tb.wait_cycles(WARM_CYCLES);

      // Loss at a waiting request, or at the end of the wait
      counting = port;
      armed = port;
      limit = longint'(cycle) + ARM_CYCLES;
      while (armed >= 0 && longint'(cycle) < limit) @(posedge u_tb.clk);
      if (armed >= 0) begin
        armed = -1;
        cfg_drop_link[port] = 1'b1;
      end
      while (counting >= 0) @(posedge u_tb.clk);

      // The others go on, then the lines the port held dirty start again
      u_tb.wait_cycles(AFTER_CYCLES);
      u_tb.quiesce(300, 40000);
      foreach (dropped_lines[i]) restart_dropped_line(dropped_lines[i]);
      dropped_lines.delete();
      expect_link_error(port, episode);
      u_tb.wait_links(10 * NUM_SETS + 6000);
    end

    traffic(1'b1);
    u_tb.wait_cycles(1000);
    u_tb.quiesce(300, 40000);
    u_tb.check_filter(16);
    u_tb.check_protocol_errors();
    u_tb.exit_all(40000);
    u_tb.quiesce(300, 40000);
    u_tb.check_final_memory();
    u_tb.report_figures("tb_top_loss_traffic");

    total_met = 0;
    total_lost = 0;
    for (int p = 0; p < NUM_CPORTS; p++) begin
      $display("  port %0d: %0d link losses, %0d of them with a request waiting at a slice input", p,
               lost[p], met[p]);
      total_met += met[p];
      total_lost += lost[p];
    end
    $display("tb_top_loss_traffic: %0d link losses, %0d with a request waiting at a slice input",
             total_lost, total_met);
    if (total_met == 0) fail("no link loss met a request waiting at a slice input");
    u_tb.finish_test("tb_top_loss_traffic");
  end

endmodule
