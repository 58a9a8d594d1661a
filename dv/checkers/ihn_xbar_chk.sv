// Assertions of the crossbar: nothing lost, duplicated or reordered on any path.
module ihn_xbar_chk
  import ihn_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic    [ NUM_PORTS-1:0] port_xbar_req_valid,
    input creq_t   [ NUM_PORTS-1:0] port_xbar_req,
    input logic    [ NUM_PORTS-1:0] xbar_port_req_ready,
    input logic    [NUM_CPORTS-1:0] cp_xbar_link_up,
    input logic    [NUM_CPORTS-1:0] xbar_regs_req_pending,
    input logic    [NUM_CPORTS-1:0] cp_xbar_rsp_valid,
    input rsp_in_t [NUM_CPORTS-1:0] cp_xbar_rsp,
    input logic    [ NUM_PORTS-1:0] port_xbar_dat_valid,
    input dat_in_t [ NUM_PORTS-1:0] port_xbar_dat,
    input logic    [ NUM_PORTS-1:0] xbar_port_dat_ready,

    input logic  [NUM_CPORTS-1:0] xbar_cp_snp_valid,
    input csnp_t [NUM_CPORTS-1:0] xbar_cp_snp,
    input logic  [NUM_CPORTS-1:0] cp_xbar_snp_ready,
    input logic  [ NUM_PORTS-1:0] xbar_port_rsp_valid,
    input crsp_t [ NUM_PORTS-1:0] xbar_port_rsp,
    input logic  [ NUM_PORTS-1:0] port_xbar_rsp_ready,
    input logic  [ NUM_PORTS-1:0] xbar_port_dat_valid,
    input cdat_t [ NUM_PORTS-1:0] xbar_port_dat,
    input logic  [ NUM_PORTS-1:0] port_xbar_dat_ready,

    input logic     [NUM_SLICES-1:0][ NUM_PORTS-1:0] xbar_slc_req_valid,
    input creq_t    [NUM_SLICES-1:0][ NUM_PORTS-1:0] xbar_slc_req,
    input logic     [NUM_SLICES-1:0][ NUM_PORTS-1:0] slc_xbar_req_ready,
    input logic     [NUM_SLICES-1:0][NUM_CPORTS-1:0] xbar_slc_rsp_valid,
    input rsp_in_t  [NUM_SLICES-1:0][NUM_CPORTS-1:0] xbar_slc_rsp,
    input logic     [NUM_SLICES-1:0]                 xbar_slc_dat_valid,
    input slc_dat_t [NUM_SLICES-1:0]                 xbar_slc_dat,
    input logic     [NUM_SLICES-1:0][NUM_CPORTS-1:0] slc_xbar_snp_valid,
    input csnp_t    [NUM_SLICES-1:0][NUM_CPORTS-1:0] slc_xbar_snp,
    input logic     [NUM_SLICES-1:0][NUM_CPORTS-1:0] xbar_slc_snp_ready,
    input logic     [NUM_SLICES-1:0][ NUM_PORTS-1:0] slc_xbar_rsp_valid,
    input crsp_t    [NUM_SLICES-1:0][ NUM_PORTS-1:0] slc_xbar_rsp,
    input logic     [NUM_SLICES-1:0][ NUM_PORTS-1:0] xbar_slc_rsp_ready,
    input logic     [NUM_SLICES-1:0][ NUM_PORTS-1:0] slc_xbar_dat_valid,
    input cdat_t    [NUM_SLICES-1:0][ NUM_PORTS-1:0] slc_xbar_dat,
    input logic     [NUM_SLICES-1:0][ NUM_PORTS-1:0] xbar_slc_dat_ready
);

  localparam int unsigned REQ_CAPACITY = 2;  // per port and slice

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

  // REQUESTS
  // One queue per port and slice holds what entered and has not left. A request
  // leaving for a slice must be the oldest of its port for that slice, and at most
  // two wait for one slice. A caching port whose link is down loses what waits
  // and takes nothing in, so a request left over from before must never reach a
  // slice once the link is up again.
  creq_t req_model[NUM_PORTS][NUM_SLICES][$];
  logic  [NUM_PORTS-1:0] req_live;

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_req_live
    if (port < NUM_CPORTS) begin : g_link
      assign req_live[port] = cp_xbar_link_up[port];
    end else begin : g_io
      assign req_live[port] = 1'b1;
    end
  end

  // A queued give-back is no waiting request of its port
  function automatic bit waiting_request(int unsigned port);
    for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
      foreach (req_model[port][slice][entry]) begin
        if (!req_model[port][slice][entry].give_back) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    int target;
    if (!rst_n) begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
          req_model[port][slice].delete();
        end
      end
    end else begin
      for (int unsigned port = 0; port < NUM_CPORTS; port++) begin
        if (req_live[port] && xbar_regs_req_pending[port] != waiting_request(port)) begin
          $error("port %0d reports pending %0b against its queued requests", port,
                 xbar_regs_req_pending[port]);
        end
      end
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
          if (!req_live[port]) begin
            if (xbar_slc_req_valid[slice][port]) begin
              $error("request from port %0d to slice %0d offered while its link is down", port, slice);
            end
            req_model[port][slice].delete();
          end
          // A waiting request is offered to its slice whatever the port's other slices do
          if (req_model[port][slice].size() != 0 && !xbar_slc_req_valid[slice][port]) begin
            $error("request from port %0d to slice %0d waits and is not offered", port, slice);
          end
          if (xbar_slc_req_valid[slice][port] && slc_xbar_req_ready[slice][port]) begin
            if (req_model[port][slice].size() == 0) begin
              $error("request from port %0d to slice %0d that never entered", port, slice);
            end else begin
              if (xbar_slc_req[slice][port] !== req_model[port][slice][0]) begin
                $error("request from port %0d to slice %0d out of order or changed", port, slice);
              end
              void'(req_model[port][slice].pop_front());
            end
          end
        end
        if (port_xbar_req_valid[port] && xbar_port_req_ready[port] && req_live[port]) begin
          target = int'(slice_of(line_of(port_xbar_req[port].addr)));
          req_model[port][target].push_back(port_xbar_req[port]);
        end
        for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
          if (req_model[port][slice].size() > REQ_CAPACITY) begin
            $error("port %0d holds more requests for slice %0d than the crossbar can", port, slice);
          end
        end
      end
    end
  end

  // INBOUND RESPONSES
  // A response reaches its slice in the next cycle, and nothing else reaches it.
  logic    [NUM_SLICES-1:0][NUM_CPORTS-1:0] rsp_in_sent;
  rsp_in_t [NUM_CPORTS-1:0]                 rsp_in_last;

  always @(posedge clk) begin
    rsp_in_last <= cp_xbar_rsp;
  end

  for (genvar port = 0; port < NUM_CPORTS; port++) begin : g_rsp_in
    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
      assign rsp_in_sent[slice][port] = cp_xbar_rsp_valid[port]
                                        && int'(cp_xbar_rsp[port].htag.slice) == slice;

      a_rsp_routed :
      assert property (rsp_in_sent[slice][port] |=> xbar_slc_rsp_valid[slice][port]);
      a_rsp_kept :
      assert property (rsp_in_sent[slice][port] |=> xbar_slc_rsp[slice][port] == rsp_in_last[port]);
      a_rsp_only_routed :
      assert property (xbar_slc_rsp_valid[slice][port]
                       |-> reset_age >= 1 && $past(rsp_in_sent[slice][port]));
    end

    a_rsp_in_range :
    assert property (cp_xbar_rsp_valid[port] |-> int'(cp_xbar_rsp[port].htag.slice) < NUM_SLICES);
  end

  // INBOUND DATA
  // One queue per port and slice holds the beats that entered and have not
  // reached the slice. A beat reaching a slice must be the oldest of its port
  // for that slice, at most two wait for one slice behind the merge register,
  // and a caching port whose link is down loses what waits.
  localparam int unsigned DAT_CAPACITY = 2;  // per port and slice, beside the merge register

  dat_in_t dat_model[NUM_PORTS][NUM_SLICES][$];

  always @(posedge clk or negedge rst_n) begin
    int target;
    if (!rst_n) begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
          dat_model[port][slice].delete();
        end
      end
    end else begin
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
        if (xbar_slc_dat_valid[slice]) begin
          target = int'(xbar_slc_dat[slice].src);
          if (dat_model[target][slice].size() == 0) begin
            $error("data beat from port %0d to slice %0d that never entered", target, slice);
          end else begin
            if (xbar_slc_dat[slice].msg !== dat_model[target][slice][0]) begin
              $error("data beat from port %0d to slice %0d out of order or changed", target, slice);
            end
            void'(dat_model[target][slice].pop_front());
          end
        end
      end
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        if (!req_live[port]) begin
          for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
            dat_model[port][slice].delete();
          end
        end
        if (port_xbar_dat_valid[port] && xbar_port_dat_ready[port] && req_live[port]) begin
          target = int'(port_xbar_dat[port].htag.slice);
          dat_model[port][target].push_back(port_xbar_dat[port]);
        end
        for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
          if (dat_model[port][slice].size() > DAT_CAPACITY + 1) begin
            $error("port %0d holds more data beats for slice %0d than the crossbar can", port, slice);
          end
        end
      end
    end
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_dat_port
    a_dat_in_range :
    assert property (port_xbar_dat_valid[port] |-> int'(port_xbar_dat[port].htag.slice) < NUM_SLICES);
    a_dat_ready_valid :
    assert property (xbar_port_dat_ready[port] |-> port_xbar_dat_valid[port]);
  end

  // OUTBOUND CHANNELS
  // Each port link holds at most one message, which stays until taken and is the
  // one the slices handed over last. Snoops pass in the cycle they are taken.
  logic        [NUM_CPORTS-1:0][NUM_SLICES-1:0] snp_taken;
  logic        [ NUM_PORTS-1:0][NUM_SLICES-1:0] rsp_taken;
  logic        [ NUM_PORTS-1:0][NUM_SLICES-1:0] dat_taken;
  csnp_t       [NUM_CPORTS-1:0]                 snp_through;
  crsp_t       [ NUM_PORTS-1:0]                 rsp_last;
  cdat_t       [ NUM_PORTS-1:0]                 dat_last;
  logic        [NUM_CPORTS-1:0]                 snp_waiting;
  logic        [ NUM_PORTS-1:0]                 rsp_waiting;
  logic        [ NUM_PORTS-1:0]                 dat_waiting;
  int unsigned                                  snp_in_count [NUM_CPORTS];
  int unsigned                                  snp_out_count[NUM_CPORTS];
  int unsigned                                  rsp_in_count [ NUM_PORTS];
  int unsigned                                  rsp_out_count[ NUM_PORTS];
  int unsigned                                  dat_in_count [ NUM_PORTS];
  int unsigned                                  dat_out_count[ NUM_PORTS];

  // The message each link took last from a slice
  always @(posedge clk) begin
    for (int unsigned port = 0; port < NUM_PORTS; port++) begin
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
        if (rsp_taken[port][slice]) rsp_last[port] <= slc_xbar_rsp[slice][port];
        if (dat_taken[port][slice]) dat_last[port] <= slc_xbar_dat[slice][port];
      end
    end
  end

  for (genvar port = 0; port < NUM_CPORTS; port++) begin : g_snp_out
    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
      assign snp_taken[port][slice] = slc_xbar_snp_valid[slice][port]
                                      && xbar_slc_snp_ready[slice][port];
    end

    assign snp_waiting[port] = xbar_cp_snp_valid[port] && !cp_xbar_snp_ready[port];

    always_comb begin
      snp_through[port] = '0;
      for (int unsigned slice = 0; slice < NUM_SLICES; slice++) begin
        if (snp_taken[port][slice]) snp_through[port] = snp_through[port] | slc_xbar_snp[slice][port];
      end
    end

    a_snp_valid :
    assert property (snp_taken[port] != '0 |-> xbar_cp_snp_valid[port] && cp_xbar_snp_ready[port]);
    a_snp_forward :
    assert property (snp_taken[port] != '0 |-> xbar_cp_snp[port] == snp_through[port]);
    a_snp_one :
    assert property ($onehot0(snp_taken[port]));
    a_snp_hold :
    assert property (snp_waiting[port] |=> xbar_cp_snp_valid[port]);
    a_snp_stable :
    assert property (snp_waiting[port] |=> $stable(xbar_cp_snp[port]));
  end

  for (genvar port = 0; port < NUM_PORTS; port++) begin : g_out
    for (genvar slice = 0; slice < NUM_SLICES; slice++) begin : g_slice
      assign rsp_taken[port][slice] = slc_xbar_rsp_valid[slice][port]
                                      && xbar_slc_rsp_ready[slice][port];
      assign dat_taken[port][slice] = slc_xbar_dat_valid[slice][port]
                                      && xbar_slc_dat_ready[slice][port];
    end

    assign rsp_waiting[port] = xbar_port_rsp_valid[port] && !port_xbar_rsp_ready[port];
    assign dat_waiting[port] = xbar_port_dat_valid[port] && !port_xbar_dat_ready[port];

    a_rsp_valid :
    assert property (rsp_taken[port] != '0 |=> xbar_port_rsp_valid[port]);
    a_dat_valid :
    assert property (dat_taken[port] != '0 |=> xbar_port_dat_valid[port]);
    a_rsp_forward :
    assert property (rsp_taken[port] != '0 |=> xbar_port_rsp[port] == rsp_last[port]);
    a_dat_forward :
    assert property (dat_taken[port] != '0 |=> xbar_port_dat[port] == dat_last[port]);
    a_rsp_one :
    assert property ($onehot0(rsp_taken[port]));
    a_dat_one :
    assert property ($onehot0(dat_taken[port]));
    a_rsp_hold :
    assert property (rsp_waiting[port] |=> xbar_port_rsp_valid[port]);
    a_rsp_stable :
    assert property (rsp_waiting[port] |=> $stable(xbar_port_rsp[port]));
    a_dat_hold :
    assert property (dat_waiting[port] |=> xbar_port_dat_valid[port]);
    a_dat_stable :
    assert property (dat_waiting[port] |=> $stable(xbar_port_dat[port]));
  end

  // Messages in and out of every port link, at most one apart
  function automatic logic out_of_step(int unsigned taken, int unsigned delivered);
    return delivered > taken || taken > delivered + 1;
  endfunction

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        rsp_in_count[port]  = 0;
        rsp_out_count[port] = 0;
        dat_in_count[port]  = 0;
        dat_out_count[port] = 0;
      end
      for (int unsigned port = 0; port < NUM_CPORTS; port++) begin
        snp_in_count[port]  = 0;
        snp_out_count[port] = 0;
      end
    end else begin
      for (int unsigned port = 0; port < NUM_CPORTS; port++) begin
        snp_in_count[port] += int'($countones(snp_taken[port]));
        snp_out_count[port] += int'(xbar_cp_snp_valid[port] && cp_xbar_snp_ready[port]);
        if (out_of_step(snp_in_count[port], snp_out_count[port])) begin
          $error("snoops to port %0d piled up, were lost or were duplicated", port);
        end
      end
      for (int unsigned port = 0; port < NUM_PORTS; port++) begin
        rsp_in_count[port] += int'($countones(rsp_taken[port]));
        rsp_out_count[port] += int'(xbar_port_rsp_valid[port] && port_xbar_rsp_ready[port]);
        dat_in_count[port] += int'($countones(dat_taken[port]));
        dat_out_count[port] += int'(xbar_port_dat_valid[port] && port_xbar_dat_ready[port]);
        if (out_of_step(rsp_in_count[port], rsp_out_count[port])) begin
          $error("responses to port %0d piled up, were lost or were duplicated", port);
        end
        if (out_of_step(dat_in_count[port], dat_out_count[port])) begin
          $error("data to port %0d piled up, was lost or was duplicated", port);
        end
      end
    end
  end

endmodule

bind ihn_xbar ihn_xbar_chk u_chk (.*);
