// Unit test of the crossbar: random traffic on every path, throughput and fairness.
module tb_xbar;
  import ihn_pkg::*;

  localparam int unsigned RANDOM_CYCLES = 20000;
  localparam int unsigned STREAM_CYCLES = 1000;
  localparam int unsigned DRAIN_LIMIT = 1000;
  localparam int unsigned SPLIT_PERIOD = 16;
  localparam int unsigned MAX_REPORTS = 20;

  logic                                      clk = 1'b0;
  logic                                      rst_n;

  logic     [ NUM_PORTS-1:0]                 port_xbar_req_valid;
  creq_t    [ NUM_PORTS-1:0]                 port_xbar_req;
  logic     [ NUM_PORTS-1:0]                 xbar_port_req_ready;
  logic     [NUM_CPORTS-1:0]                 cp_xbar_rsp_valid;
  rsp_in_t  [NUM_CPORTS-1:0]                 cp_xbar_rsp;
  logic     [ NUM_PORTS-1:0]                 port_xbar_dat_valid;
  dat_in_t  [ NUM_PORTS-1:0]                 port_xbar_dat;
  logic     [ NUM_PORTS-1:0]                 xbar_port_dat_ready;
  logic     [NUM_CPORTS-1:0]                 xbar_cp_snp_valid;
  csnp_t    [NUM_CPORTS-1:0]                 xbar_cp_snp;
  logic     [NUM_CPORTS-1:0]                 cp_xbar_snp_ready;
  logic     [ NUM_PORTS-1:0]                 xbar_port_rsp_valid;
  crsp_t    [ NUM_PORTS-1:0]                 xbar_port_rsp;
  logic     [ NUM_PORTS-1:0]                 port_xbar_rsp_ready;
  logic     [ NUM_PORTS-1:0]                 xbar_port_dat_valid;
  cdat_t    [ NUM_PORTS-1:0]                 xbar_port_dat;
  logic     [ NUM_PORTS-1:0]                 port_xbar_dat_ready;
  logic     [NUM_SLICES-1:0][ NUM_PORTS-1:0] xbar_slc_req_valid;
  creq_t    [NUM_SLICES-1:0][ NUM_PORTS-1:0] xbar_slc_req;
  logic     [NUM_SLICES-1:0][ NUM_PORTS-1:0] slc_xbar_req_ready;
  logic     [NUM_SLICES-1:0][NUM_CPORTS-1:0] xbar_slc_rsp_valid;
  rsp_in_t  [NUM_SLICES-1:0][NUM_CPORTS-1:0] xbar_slc_rsp;
  logic     [NUM_SLICES-1:0]                 xbar_slc_dat_valid;
  slc_dat_t [NUM_SLICES-1:0]                 xbar_slc_dat;
  logic     [NUM_SLICES-1:0][NUM_CPORTS-1:0] slc_xbar_snp_valid;
  csnp_t    [NUM_SLICES-1:0][NUM_CPORTS-1:0] slc_xbar_snp;
  logic     [NUM_SLICES-1:0][NUM_CPORTS-1:0] xbar_slc_snp_ready;
  logic     [NUM_SLICES-1:0][ NUM_PORTS-1:0] slc_xbar_rsp_valid;
  crsp_t    [NUM_SLICES-1:0][ NUM_PORTS-1:0] slc_xbar_rsp;
  logic     [NUM_SLICES-1:0][ NUM_PORTS-1:0] xbar_slc_rsp_ready;
  logic     [NUM_SLICES-1:0][ NUM_PORTS-1:0] slc_xbar_dat_valid;
  cdat_t    [NUM_SLICES-1:0][ NUM_PORTS-1:0] slc_xbar_dat;
  logic     [NUM_SLICES-1:0][ NUM_PORTS-1:0] xbar_slc_dat_ready;
  logic     [NUM_CPORTS-1:0]                 xbar_regs_req_pending;
  logic     [NUM_CPORTS-1:0]                 xbar_regs_acks;

  ihn_xbar u_dut (
      .clk                (clk),
      .rst_n              (rst_n),
      .port_xbar_req_valid(port_xbar_req_valid),
      .port_xbar_req      (port_xbar_req),
      .xbar_port_req_ready(xbar_port_req_ready),
      .cp_xbar_link_up    ('1),
      .xbar_regs_req_pending(xbar_regs_req_pending),
      .xbar_regs_acks     (xbar_regs_acks),
      .cp_xbar_rsp_valid  (cp_xbar_rsp_valid),
      .cp_xbar_rsp        (cp_xbar_rsp),
      .port_xbar_dat_valid(port_xbar_dat_valid),
      .port_xbar_dat      (port_xbar_dat),
      .xbar_port_dat_ready(xbar_port_dat_ready),
      .xbar_cp_snp_valid  (xbar_cp_snp_valid),
      .xbar_cp_snp        (xbar_cp_snp),
      .cp_xbar_snp_ready  (cp_xbar_snp_ready),
      .xbar_port_rsp_valid(xbar_port_rsp_valid),
      .xbar_port_rsp      (xbar_port_rsp),
      .port_xbar_rsp_ready(port_xbar_rsp_ready),
      .xbar_port_dat_valid(xbar_port_dat_valid),
      .xbar_port_dat      (xbar_port_dat),
      .port_xbar_dat_ready(port_xbar_dat_ready),
      .xbar_slc_req_valid (xbar_slc_req_valid),
      .xbar_slc_req       (xbar_slc_req),
      .slc_xbar_req_ready (slc_xbar_req_ready),
      .xbar_slc_rsp_valid (xbar_slc_rsp_valid),
      .xbar_slc_rsp       (xbar_slc_rsp),
      .xbar_slc_dat_valid (xbar_slc_dat_valid),
      .xbar_slc_dat       (xbar_slc_dat),
      .slc_xbar_snp_valid (slc_xbar_snp_valid),
      .slc_xbar_snp       (slc_xbar_snp),
      .xbar_slc_snp_ready (xbar_slc_snp_ready),
      .slc_xbar_rsp_valid (slc_xbar_rsp_valid),
      .slc_xbar_rsp       (slc_xbar_rsp),
      .xbar_slc_rsp_ready (xbar_slc_rsp_ready),
      .slc_xbar_dat_valid (slc_xbar_dat_valid),
      .slc_xbar_dat       (slc_xbar_dat),
      .xbar_slc_dat_ready (xbar_slc_dat_ready)
  );

  always #5 clk = ~clk;

  int unsigned errors = 0;

  function automatic void report(string message);
    errors++;
    if (errors <= MAX_REPORTS) begin
      $error("%0t: %s", $time, message);
    end
  endfunction

  // COMP_ACKS ON THEIR WAY TO A SLICE
  // A COMP_ACK that a slice is offered in this cycle is still counted for its port,
  // since its tracker shows the port busy until the cycle after.
  int unsigned acks_seen = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int port = 0; port < NUM_CPORTS; port++) begin
        logic expected;
        expected = 1'b0;
        for (int slice = 0; slice < NUM_SLICES; slice++) begin
          if (xbar_slc_rsp_valid[slice][port] && xbar_slc_rsp[slice][port].kind == RSPI_COMP_ACK) begin
            expected = 1'b1;
          end
        end
        acks_seen += expected;
        if (xbar_regs_acks[port] !== expected) begin
          report($sformatf("port %0d COMP_ACK count %0b, expected %0b", port, xbar_regs_acks[port],
                           expected));
        end
      end
    end
  end

  // TRAFFIC SETTINGS
  // Offer and ready rates in percent, and the slice every generated address hashes
  // to when a stream is pinned (-1: any slice).
  int unsigned offer_pct = 50;
  int unsigned ready_pct = 70;
  int pinned_slice = -1;
  int held_slice = -1;  // takes no request while set
  int split_port = -1;  // sends one data beat in SPLIT_PERIOD to slice 0, the rest to slice 1
  int unsigned split_count = 0;
  logic [NUM_PORTS-1:0] active_ports = '1;
  logic [NUM_SLICES-1:0] active_slices = '1;

  // Whole lines from the slices, beat 0 then beat 1, and the next line of each path
  bit line_mode = 1'b0;
  txn_t line_next[NUM_SLICES][NUM_PORTS] = '{default: '0};

  // Message counts per path, each compared at the end
  int unsigned req_sent[NUM_PORTS];
  int unsigned req_got[NUM_PORTS];
  int unsigned rsp_in_sent[NUM_SLICES];
  int unsigned rsp_in_got[NUM_SLICES];
  int unsigned dat_in_sent[NUM_PORTS];
  int unsigned dat_in_got[NUM_SLICES];
  int unsigned dat_in_sent_total;
  int unsigned dat_in_got_total;
  int unsigned snp_sent[NUM_CPORTS];
  int unsigned snp_got[NUM_CPORTS];
  int unsigned rsp_sent[NUM_PORTS];
  int unsigned rsp_got[NUM_PORTS];
  int unsigned dat_sent[NUM_PORTS];
  int unsigned dat_got[NUM_PORTS];

  function automatic addr_t random_addr();
    addr_t addr;
    addr = {$urandom(), $urandom()};
    if (pinned_slice >= 0) begin
      // Make the hash of the line come out as the pinned slice
      addr[LINE_OFFSET_W+:SLICE_W] = SLICE_W'(pinned_slice)
                                     ^ addr[LINE_OFFSET_W+SLICE_W+SET_W+:SLICE_W];
    end
    return addr;
  endfunction

  function automatic htag_t random_htag();
    htag_t htag;
    htag.slice = slice_idx_t'(pinned_slice >= 0 ? pinned_slice : $urandom_range(NUM_SLICES - 1));
    htag.trk   = trk_idx_t'($urandom_range(NUM_TRK - 1));
    return htag;
  endfunction

  function automatic logic roll(int unsigned pct);
    return $urandom_range(99) < pct;
  endfunction

  // PORT SIDE DRIVERS
  // A valid stays up with its payload until it is taken.
  always @(negedge clk) begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (!rst_n) begin
        port_xbar_req_valid[port] <= 1'b0;
        port_xbar_dat_valid[port] <= 1'b0;
      end else begin
        if (!port_xbar_req_valid[port] || xbar_port_req_ready[port]) begin
          port_xbar_req_valid[port] <= active_ports[port] && roll(offer_pct);
          port_xbar_req[port] <= creq_t'({$urandom(), $urandom(), $urandom()});
          port_xbar_req[port].addr <= random_addr();
        end
        if (!port_xbar_dat_valid[port] || xbar_port_dat_ready[port]) begin
          dat_in_t dat;
          for (int unsigned i = 0; i <= $bits(dat_in_t) / 32; i++) begin
            dat = {dat, $urandom()};
          end
          dat.htag = random_htag();
          if (int'(port) == split_port) begin
            dat.htag.slice = slice_idx_t'((split_count % SPLIT_PERIOD) != 0);
            split_count++;
          end
          port_xbar_dat_valid[port] <= active_ports[port] && roll(offer_pct);
          port_xbar_dat[port] <= dat;
        end
        port_xbar_rsp_ready[port] <= roll(ready_pct);
        port_xbar_dat_ready[port] <= roll(ready_pct);
      end
    end
    for (int unsigned port = 0; port < NUM_CPORTS; port++) begin
      rsp_in_t rsp;
      rsp = rsp_in_t'({$urandom(), $urandom()});
      rsp.htag = random_htag();
      cp_xbar_rsp_valid[port] <= rst_n && active_ports[port] && roll(offer_pct);
      cp_xbar_rsp[port] <= rsp;
      cp_xbar_snp_ready[port] <= roll(ready_pct);
    end
  end

  // SLICE SIDE DRIVERS
  always @(negedge clk) begin
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (!rst_n) begin
          slc_xbar_rsp_valid[slice][port] <= 1'b0;
          slc_xbar_dat_valid[slice][port] <= 1'b0;
        end else begin
          slc_xbar_req_ready[slice][port] <= (int'(slice) != held_slice) && roll(ready_pct);
          if (!slc_xbar_rsp_valid[slice][port] || xbar_slc_rsp_ready[slice][port]) begin
            slc_xbar_rsp_valid[slice][port] <= active_slices[slice] && roll(offer_pct);
            slc_xbar_rsp[slice][port] <= crsp_t'({$urandom(), $urandom()});
          end
          if (!slc_xbar_dat_valid[slice][port] || xbar_slc_dat_ready[slice][port]) begin
            cdat_t dat;
            for (int unsigned i = 0; i <= $bits(cdat_t) / 32; i++) begin
              dat = {dat, $urandom()};
            end
            if (line_mode) begin
              // The beat after a beat 0 is its beat 1, the beat after a beat 1 a new line
              dat.htag.slice = slice_idx_t'(slice);
              if (slc_xbar_dat_valid[slice][port] && !slc_xbar_dat[slice][port].beat) begin
                dat.txn  = slc_xbar_dat[slice][port].txn;
                dat.beat = 1'b1;
              end else begin
                dat.txn = line_next[slice][port];
                dat.beat = 1'b0;
                line_next[slice][port] = line_next[slice][port] + txn_t'(1);
              end
            end
            slc_xbar_dat_valid[slice][port] <= active_slices[slice] && roll(offer_pct);
            slc_xbar_dat[slice][port] <= dat;
          end
        end
      end
      for (int unsigned port = 0; port < NUM_CPORTS; port++) begin
        if (!rst_n) begin
          slc_xbar_snp_valid[slice][port] <= 1'b0;
        end else if (!slc_xbar_snp_valid[slice][port] || xbar_slc_snp_ready[slice][port]) begin
          slc_xbar_snp_valid[slice][port] <= active_slices[slice] && roll(offer_pct);
          slc_xbar_snp[slice][port] <= csnp_t'({$urandom(), $urandom()});
        end
      end
    end
  end

  // COUNTERS
  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        req_sent[port] += int'(port_xbar_req_valid[port] && xbar_port_req_ready[port]);
        dat_in_sent[port] += int'(port_xbar_dat_valid[port] && xbar_port_dat_ready[port]);
        dat_in_sent_total += int'(port_xbar_dat_valid[port] && xbar_port_dat_ready[port]);
        rsp_got[port] += int'(xbar_port_rsp_valid[port] && port_xbar_rsp_ready[port]);
        dat_got[port] += int'(xbar_port_dat_valid[port] && port_xbar_dat_ready[port]);
        for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
          req_got[port] += int'(xbar_slc_req_valid[slice][port] && slc_xbar_req_ready[slice][port]);
          rsp_sent[port] += int'(slc_xbar_rsp_valid[slice][port] && xbar_slc_rsp_ready[slice][port]);
          dat_sent[port] += int'(slc_xbar_dat_valid[slice][port] && xbar_slc_dat_ready[slice][port]);
        end
      end
      for (int unsigned port = 0; port < NUM_CPORTS; port++) begin
        rsp_in_sent[int'(cp_xbar_rsp[port].htag.slice)] += int'(cp_xbar_rsp_valid[port]);
        snp_got[port] += int'(xbar_cp_snp_valid[port] && cp_xbar_snp_ready[port]);
        for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
          rsp_in_got[slice] += int'(xbar_slc_rsp_valid[slice][port]);
          snp_sent[port] += int'(slc_xbar_snp_valid[slice][port] && xbar_slc_snp_ready[slice][port]);
        end
      end
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
        dat_in_got[slice] += int'(xbar_slc_dat_valid[slice]);
        dat_in_got_total += int'(xbar_slc_dat_valid[slice]);
      end
    end
  end

  task automatic clear_counts();
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      req_sent[port] = 0;
      req_got[port] = 0;
      dat_in_sent[port] = 0;
      rsp_sent[port] = 0;
      rsp_got[port] = 0;
      dat_sent[port] = 0;
      dat_got[port] = 0;
    end
    for (int unsigned port = 0; port < NUM_CPORTS; port++) begin
      snp_sent[port] = 0;
      snp_got[port]  = 0;
    end
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      rsp_in_sent[slice] = 0;
      rsp_in_got[slice]  = 0;
      dat_in_got[slice]  = 0;
    end
    dat_in_sent_total = 0;
    dat_in_got_total  = 0;
  endtask

  // Stop offering, keep draining, then compare every count
  task automatic drain(string phase);
    offer_pct = 0;
    ready_pct = 100;
    repeat (DRAIN_LIMIT) @(negedge clk);
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (req_sent[port] != req_got[port] || rsp_sent[port] != rsp_got[port]
          || dat_sent[port] != dat_got[port]) begin
        report($sformatf(
               "%s: port %0d counts req %0d/%0d rsp %0d/%0d dat %0d/%0d",
               phase,
               port,
               req_sent[port],
               req_got[port],
               rsp_sent[port],
               rsp_got[port],
               dat_sent[port],
               dat_got[port]
               ));
      end
    end
    for (int unsigned port = 0; port < NUM_CPORTS; port++) begin
      if (snp_sent[port] != snp_got[port]) begin
        report($sformatf("%s: port %0d snoops %0d/%0d", phase, port, snp_sent[port], snp_got[port]
               ));
      end
    end
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      if (rsp_in_sent[slice] != rsp_in_got[slice]) begin
        report($sformatf(
               "%s: slice %0d responses %0d sent, %0d arrived",
               phase,
               slice,
               rsp_in_sent[slice],
               rsp_in_got[slice]
               ));
      end
    end
    if (dat_in_sent_total != dat_in_got_total) begin
      report($sformatf("%s: data beats %0d/%0d", phase, dat_in_sent_total, dat_in_got_total));
    end
  endtask

  // One port streams to one slice with nothing in the way: one message per cycle
  task automatic test_stream();
    clear_counts();
    active_ports = '0;
    active_ports[0] = 1'b1;
    active_slices = '0;
    active_slices[0] = 1'b1;
    pinned_slice = 0;
    offer_pct = 100;
    ready_pct = 100;
    repeat (STREAM_CYCLES) @(negedge clk);
    if (req_got[0] < STREAM_CYCLES - 4 || dat_in_got[0] < STREAM_CYCLES - 4
        || dat_got[0] < STREAM_CYCLES - 4 || snp_got[0] < STREAM_CYCLES - 4) begin
      report($sformatf(
             "stream: req %0d data in %0d data out %0d snoops %0d in %0d cycles",
             req_got[0],
             dat_in_got[0],
             dat_got[0],
             snp_got[0],
             STREAM_CYCLES
             ));
    end
    drain("stream");
  endtask

  // Every port sends data to one slice: the slice is busy every cycle and shares fairly
  task automatic test_fairness();
    int unsigned least;
    int unsigned most;
    clear_counts();
    active_ports = '1;
    active_slices = '1;
    pinned_slice = int'(NUM_SLICES) - 1;
    offer_pct = 100;
    ready_pct = 100;
    repeat (STREAM_CYCLES) @(negedge clk);
    least = dat_in_sent[0];
    most  = dat_in_sent[0];
    for (int unsigned port = 1; port < NUM_PORTS; port++) begin
      least = dat_in_sent[port] < least ? dat_in_sent[port] : least;
      most  = dat_in_sent[port] > most ? dat_in_sent[port] : most;
    end
    if (dat_in_got[NUM_SLICES-1] < STREAM_CYCLES - 4 || most - least > 2) begin
      report($sformatf(
             "fairness: slice took %0d beats, ports got %0d to %0d",
             dat_in_got[NUM_SLICES-1],
             least,
             most
             ));
    end
    drain("fairness");
  endtask

  // Every slice streams whole lines to one port. A slice whose beat 1 is waiting keeps
  // the port for it, so both beats of a line leave back to back and the slices share
  // the port line by line.
  int unsigned lines_out   [NUM_SLICES];
  int unsigned split_lines;
  bit          beat1_due;
  cdat_t       beat0_out;

  always @(posedge clk) begin
    cdat_t out;
    out = xbar_port_dat[0];
    if (!rst_n || !line_mode) begin
      beat1_due = 1'b0;
    end else if (xbar_port_dat_valid[0] && port_xbar_dat_ready[0]) begin
      if (beat1_due && !(out.beat && out.htag.slice == beat0_out.htag.slice
                         && out.txn == beat0_out.txn)) begin
        split_lines++;
      end
      beat1_due = !out.beat;
      beat0_out = out;
      if (out.beat) begin
        lines_out[int'(out.htag.slice)]++;
      end
    end
  end

  task automatic test_line_grants();
    int unsigned least;
    int unsigned most;
    clear_counts();
    active_ports = '0;
    active_ports[0] = 1'b1;
    active_slices = '1;
    pinned_slice = -1;
    offer_pct = 100;
    ready_pct = 100;
    split_lines = 0;
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      lines_out[slice] = 0;
    end
    line_mode = 1'b1;
    repeat (STREAM_CYCLES) @(negedge clk);
    least = lines_out[0];
    most  = lines_out[0];
    for (int unsigned slice = 1; slice < NUM_SLICES; slice++) begin
      least = lines_out[slice] < least ? lines_out[slice] : least;
      most  = lines_out[slice] > most ? lines_out[slice] : most;
    end
    if (split_lines != 0 || least * NUM_SLICES * 2 < STREAM_CYCLES - 16 || most - least > 1) begin
      report($sformatf("lines: %0d split, slices sent %0d to %0d lines", split_lines, least, most));
    end
    line_mode = 1'b0;
    drain("lines");
  endtask

  // Every port queues one request for a slice that takes nothing, then streams
  // requests to another slice, which must reach it past the waiting one.
  task automatic test_held_slice();
    clear_counts();
    active_ports = '1;
    active_slices = '1;
    ready_pct = 100;
    @(posedge clk);
    held_slice = 0;
    pinned_slice = 0;
    offer_pct = 100;
    @(posedge clk);
    pinned_slice = 1;
    repeat (50) @(posedge clk);
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      if (req_got[port] < 40) begin
        report($sformatf(
               "held slice: port %0d got %0d requests past its waiting one", port, req_got[port]));
      end
    end
    held_slice   = -1;
    pinned_slice = -1;
    drain("held slice");
  endtask

  // Every other port keeps slice 0 busy while port 0 sends most of its beats to
  // slice 1. The beats for slice 0 wait in their own queue, so port 0 streams to
  // slice 1 at nearly one beat per cycle.
  task automatic test_data_past_busy_slice();
    int unsigned expected;
    clear_counts();
    active_ports = '1;
    active_slices = '1;
    pinned_slice = 0;
    split_port = 0;
    split_count = 0;
    offer_pct = 100;
    ready_pct = 100;
    repeat (STREAM_CYCLES) @(negedge clk);
    expected = STREAM_CYCLES - STREAM_CYCLES / SPLIT_PERIOD - 8;
    if (dat_in_got[1] < expected) begin
      report($sformatf(
             "busy slice: slice 1 took %0d beats of port 0 in %0d cycles, expected %0d",
             dat_in_got[1],
             STREAM_CYCLES,
             expected
             ));
    end
    split_port = -1;
    pinned_slice = -1;
    drain("busy slice");
  endtask

  task automatic test_random(string phase, int unsigned offer, int unsigned ready);
    clear_counts();
    active_ports = '1;
    active_slices = '1;
    pinned_slice = -1;
    offer_pct = offer;
    ready_pct = ready;
    repeat (RANDOM_CYCLES) @(negedge clk);
    drain(phase);
  endtask

  initial begin
    // A falling edge, so that a random start state is reset at once
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    clear_counts();
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    test_stream();
    test_fairness();
    test_line_grants();
    test_held_slice();
    test_data_past_busy_slice();
    test_random("random light", 30, 80);
    test_random("random heavy", 90, 40);

    // Reset in mid-traffic, then traffic again from the first cycle
    offer_pct = 80;
    ready_pct = 50;
    repeat (500) @(negedge clk);
    #2 rst_n = 1'b0;
    @(negedge clk);
    rst_n = 1'b1;
    test_random("after reset", 80, 60);

    if (acks_seen == 0) begin
      report("no COMP_ACK crossed to a slice");
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
