// Unloaded miss and owned-read latency from acceptance at the slice, against the specification's limits.
module tb_top_latency;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam int unsigned LIMIT_CYCLES = 6;

  // Runs when +test names this module
  bit selected = test_selected("tb_top_latency");

  // Cycles from the line's acceptance at its slice to a later event, or -1
  function automatic longint since_accept(int index, longint event_cycle);
    if (!slice_accept_cycle.exists(pool_line[index]) || event_cycle < 0) return -1;
    return event_cycle - slice_accept_cycle[pool_line[index]];
  endfunction

  task automatic wait_idle();
    u_tb.quiesce(50, 5000);
  endtask

  initial if (selected) begin
    int unsigned miss_max;
    int unsigned snoop_max;
    int unsigned owned_max;
    longint      accept_miss_max;
    longint      accept_snoop_max;
    int          owner;
    int          reader;

    pool_random(256, 0);
    cfg_snoop_delay_max = 0;
    cfg_rx_delay_max = 0;
    cfg_credit_delay_max = 0;
    cfg_mem_backpressure = 1'b0;
    cfg_eager_first = 1'b0;
    u_tb.set_timeout(INIT_CYCLES + 40000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);
    u_tb.wait_cycles(50);

    // Unloaded miss: REQ valid at the port to AR valid at the line's memory port
    miss_max = 0;
    accept_miss_max = 0;
    for (int i = 0; i < 2 * NUM_CPORTS; i++) begin
      int port;
      int index;
      int slice;
      longint sent;
      port = i % NUM_CPORTS;
      index = i;
      slice = int'(slice_of(pool_line[index]));
      mem_ar_cycle[slice] = -1;
      directed[port].push_back('{op: D_READ_SHARED, index: index});
      wait_idle();
      sent = last_req_cycle[port];
      $display("miss: port %0d line 0x%0h slice %0d: request valid %0d, AR valid %0d (%0d cycles), data after %0d cycles",
               port, pool_line[index], slice, sent, mem_ar_cycle[slice], mem_ar_cycle[slice] - sent,
               last_grant_cycle[port] - sent);
      if (mem_ar_cycle[slice] < 0) fail($sformatf("miss of port %0d reached no AR", port));
      else if (mem_ar_cycle[slice] - sent > miss_max) miss_max = int'(mem_ar_cycle[slice] - sent);
      if (since_accept(index, mem_ar_cycle[slice]) < 0) begin
        fail($sformatf("miss of port %0d: no acceptance at slice %0d recorded", port, slice));
      end else begin
        if (since_accept(index, mem_ar_cycle[slice]) > accept_miss_max) begin
          accept_miss_max = since_accept(index, mem_ar_cycle[slice]);
        end
        if (since_accept(index, mem_ar_cycle[slice]) > LIMIT_CYCLES) begin
          fail($sformatf("unloaded miss of port %0d line 0x%0h: %0d cycles from acceptance at the slice to AR valid, the limit is %0d",
                         port, pool_line[index], since_accept(index, mem_ar_cycle[slice]), LIMIT_CYCLES));
        end
      end
    end

    // Owned read: the owner holds the line dirty, a reader of another port asks for it
    snoop_max = 0;
    accept_snoop_max = 0;
    owned_max = 0;
    for (int i = 0; i < 2 * NUM_CPORTS; i++) begin
      int index;
      longint sent;
      index = 64 + i;
      owner = i % NUM_CPORTS;
      reader = (i + 1 + i / NUM_CPORTS) % NUM_CPORTS;
      if (reader == owner) reader = (owner + 1) % NUM_CPORTS;
      directed[owner].push_back('{op: D_READ_UNIQUE, index: index});
      wait_idle();
      directed[owner].push_back('{op: D_STORE, index: index});
      wait_idle();
      last_snoop_cycle[owner] = -1;
      directed[reader].push_back('{op: D_READ_SHARED, index: index});
      wait_idle();
      sent = last_req_cycle[reader];
      $display("owned read: owner %0d reader %0d line 0x%0h: request valid %0d, snoop valid at owner %0d (%0d cycles), data at reader after %0d cycles",
               owner, reader, pool_line[index], sent, last_snoop_cycle[owner],
               last_snoop_cycle[owner] - sent, last_grant_cycle[reader] - sent);
      if (last_snoop_cycle[owner] < 0) fail($sformatf("owned read of port %0d snooped no owner", reader));
      else if (last_snoop_cycle[owner] - sent > snoop_max) snoop_max = int'(last_snoop_cycle[owner] - sent);
      if (last_grant_cycle[reader] - sent > owned_max) owned_max = int'(last_grant_cycle[reader] - sent);
      if (since_accept(index, last_snoop_cycle[owner]) < 0) begin
        fail($sformatf("owned read of port %0d: no acceptance or snoop recorded", reader));
      end else begin
        if (since_accept(index, last_snoop_cycle[owner]) > accept_snoop_max) begin
          accept_snoop_max = since_accept(index, last_snoop_cycle[owner]);
        end
        if (since_accept(index, last_snoop_cycle[owner]) > LIMIT_CYCLES) begin
          fail($sformatf("owned read of port %0d line 0x%0h: %0d cycles from acceptance at the slice to the snoop at port %0d, the limit is %0d",
                         reader, pool_line[index], since_accept(index, last_snoop_cycle[owner]), owner,
                         LIMIT_CYCLES));
        end
      end
    end

    $display("tb_top_latency: port REQ valid to memory AR valid, unloaded miss: max %0d cycles", miss_max);
    $display("tb_top_latency: port REQ valid to SNP valid at the owner, owned read: max %0d cycles", snoop_max);
    $display("tb_top_latency: port REQ valid to the second data beat at the reader, owned read: max %0d cycles",
             owned_max);
    $display("tb_top_latency: acceptance at the slice to AR valid, unloaded miss: max %0d cycles (limit %0d)",
             accept_miss_max, LIMIT_CYCLES);
    $display("tb_top_latency: acceptance at the slice to snoop valid at the owner's port, owned read: max %0d cycles (limit %0d)",
             accept_snoop_max, LIMIT_CYCLES);

    u_tb.exit_all(10000);
    u_tb.quiesce(100, 10000);
    u_tb.check_final_memory();
    u_tb.finish_test("tb_top_latency");
  end

endmodule
