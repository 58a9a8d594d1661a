// Granted re-sends that the port adapter refuses give their tracker reservations back.
module tb_top_give_back;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  localparam logic [15:0] REG_QOS_RESERVE = 16'h0020;
  localparam logic [15:0] REG_QOS_AGING = 16'h0024;
  localparam int unsigned REG_REQ_MAP0 = 16'h20;
  localparam int unsigned REG_PERR_INFO = 16'h40;
  localparam int unsigned REG_PERR_MSG = 16'h44;
  localparam int unsigned REG_PERR_COUNT = 16'h48;
  localparam int unsigned PERR_OPCODE = 1;
  localparam int unsigned PERR_DOMAIN = 2;
  localparam int unsigned PERR_ATOMIC = 6;
  localparam int unsigned CHANNEL_REQ = 0;
  localparam int unsigned FILLER = 0;  // in the domain, holds the slice's trackers
  localparam int unsigned GIVER = 1;  // outside the domain, its re-sends are refused
  localparam int unsigned READ_ONCE_NATIVE = 2;  // RD_ONCE and RD_NC
  localparam longint WAIT_LIMIT = 6000;
  // A freed tracker reaches the credit grant logic well within this many cycles of its read
  // data's release at the memory port. The specification gives no bound, so a grant that
  // has not come by then is taken to wait for a second free tracker.
  localparam longint CREDIT_WAIT = 400;

  // Runs when +test names this module; +give_back_rounds=N sets the number of refused
  // re-sends, by default as many as the slice has trackers above the class 0 floor
  bit selected = test_selected("tb_top_give_back");
  int rounds = -1;
  initial void'($value$plusargs("give_back_rounds=%d", rounds));

  typedef enum {
    REFUSE_OPCODE,
    REFUSE_DOMAIN,
    REFUSE_ATOMIC
  } refusal_e;

  // FILLER AND ADMISSION
  ihn_tb_slice_filler #(
      .FILLER(FILLER),
      .WAIT_LIMIT(WAIT_LIMIT)
  ) u_filler ();

  // MESSAGES OF THE GIVER
  int          slice_under_test = 0;
  int unsigned credits = 0;
  int          credit_slice = -1;
  int          credit_class = -1;
  int unsigned errs = 0;
  int          resend_txn = -1;

  always @(posedge u_tb.clk) if (selected) begin
    if (u_tb.hn_cl_rsp_valid[GIVER] === 1'b1 && u_tb.hn_cl_rsp[GIVER].kind == RSPO_CREDIT) begin
      credits++;
      credit_slice = int'(u_tb.hn_cl_rsp[GIVER].slice);
      credit_class = int'(u_tb.hn_cl_rsp[GIVER].qos);
    end
    if (u_tb.hn_cl_rsp_valid[GIVER] === 1'b1 && u_tb.hn_cl_rsp[GIVER].kind == RSPO_ERR) errs++;
    if (u_tb.cl_hn_req_valid[GIVER] === 1'b1 && u_tb.cl_hn_req[GIVER].granted) begin
      resend_txn = int'(u_tb.cl_hn_req[GIVER].txn);
    end
  end

  function automatic logic [15:0] port_reg(int port, int unsigned offset);
    return 16'(16'h1000 + 16'h100 * port + offset);
  endfunction

  // One refused re-send. Returns the trackers freed before the credit grant came, or 0 when
  // the round could not be run to its end.
  task automatic refused_round(int round, refusal_e refusal, int fillers, logic [31:0] map0,
                               output int freed);
    logic [31:0] map;
    logic [31:0] info;
    logic [31:0] message;
    logic [31:0] count;
    int unsigned retries_before;
    int unsigned credits_before;
    int unsigned errs_before;
    int unsigned kind;
    longint      limit;
    bit          ok;
    bit          slverr;
    string       what;

    what = $sformatf("round %0d (%s)", round, refusal.name());
    freed = 0;
    u_filler.fill(slice_under_test, fillers, what, ok);
    if (!ok) begin
      u_filler.drain(slice_under_test, what);
      return;
    end

    // The giver's class 0 READ_ONCE finds only the class 0 floor free
    retries_before = stat_retries[GIVER];
    credits_before = credits;
    cfg_qos_percent = '{100, 0, 0, 0};
    directed[GIVER].push_back('{op: D_READ_ONCE, index: fillers});
    limit = longint'(cycle) + WAIT_LIMIT;
    while (stat_retries[GIVER] == retries_before && outstanding[GIVER] + directed[GIVER].size() != 0 &&
           longint'(cycle) < limit) begin
      @(posedge u_tb.clk);
    end
    hold_requests[GIVER] = 1'b1;
    if (stat_retries[GIVER] == retries_before) begin
      fail($sformatf("%s: port %0d's class 0 READ_ONCE was not retried with %0d of %0d trackers busy",
                     what, GIVER, fillers, NUM_TRK));
      hold_requests[GIVER] = 1'b0;
      u_filler.drain(slice_under_test, what);
      u_filler.wait_until_idle(GIVER, what);
      return;
    end

    // Trackers freed one at a time until the credit grant comes
    while (credits == credits_before && freed < fillers) begin
      mem_read_release[slice_under_test]++;
      freed++;
      limit = longint'(cycle) + CREDIT_WAIT;
      while (credits == credits_before && longint'(cycle) < limit) @(posedge u_tb.clk);
    end
    if (credits == credits_before) begin
      fail($sformatf("%s: no CREDIT for port %0d with every tracker of slice %0d free", what, GIVER,
                     slice_under_test));
      return;
    end
    if (credit_slice != slice_under_test || credit_class != 0) begin
      fail($sformatf("%s: CREDIT of slice %0d class %0d, expected slice %0d class 0", what,
                     credit_slice, credit_class, slice_under_test));
    end

    // The request map changes under the held re-send, which the adapter then refuses
    map = map0;
    case (refusal)
      REFUSE_OPCODE: map[8*READ_ONCE_NATIVE+4] = 1'b0;
      REFUSE_DOMAIN: map[8*READ_ONCE_NATIVE+:8] = 8'h10 | 8'(0);  // READ_SHARED, caching
      default: map[8*READ_ONCE_NATIVE+:8] = 8'h10 | 8'(8);  // ATOMIC, with the size 6 it carries
    endcase
    kind = refusal == REFUSE_OPCODE ? PERR_OPCODE : refusal == REFUSE_DOMAIN ? PERR_DOMAIN : PERR_ATOMIC;
    u_tb.write_table(GIVER, REG_REQ_MAP0, map);
    errs_before = errs;
    resend_txn = -1;
    expect_err[GIVER] = 1'b1;
    hold_requests[GIVER] = 1'b0;
    u_filler.wait_until_idle(GIVER, what);
    expect_err[GIVER] = 1'b0;
    if (errs != errs_before + 1 || resend_txn < 0) begin
      fail($sformatf("%s: the re-send was %0sanswered with %0d ERR", what, resend_txn < 0 ? "not sent and " : "",
                     errs - errs_before));
    end
    u_tb.apb_read(port_reg(GIVER, REG_PERR_INFO), info, slverr);
    u_tb.apb_read(port_reg(GIVER, REG_PERR_MSG), message, slverr);
    u_tb.apb_read(port_reg(GIVER, REG_PERR_COUNT), count, slverr);
    if (info !== {24'b0, 4'(kind), 4'b0001} ||
        message !== {17'b0, 3'(CHANNEL_REQ), 4'(READ_ONCE_NATIVE), 8'(resend_txn)} || count !== 32'd1) begin
      fail($sformatf("%s: port %0d PERR_INFO 0x%08h PERR_MSG 0x%08h PERR_COUNT %0d, expected 0x%08h, 0x%08h, 1",
                     what, GIVER, info, message, count, {24'b0, 4'(kind), 4'b0001},
                     {17'b0, 3'(CHANNEL_REQ), 4'(READ_ONCE_NATIVE), 8'(resend_txn)}));
    end
    u_tb.apb_write(port_reg(GIVER, REG_PERR_INFO), 32'h1, slverr);
    u_tb.write_table(GIVER, REG_REQ_MAP0, map0);
    u_filler.drain(slice_under_test, what);
  endtask

  initial if (selected) begin
    logic [31:0] reserve;
    logic [31:0] map0;
    line_addr_t  lines[$];
    int          floor;
    int          fillers;
    int          freed;
    int          late;
    bit          slverr;
    bit          ok;

    // Lines of one slice in distinct sets
    slice_under_test = $urandom_range(NUM_SLICES - 1);
    for (int i = 0; i < NUM_TRK + 4; i++) begin
      lines.push_back(line_from(slice_idx_t'(slice_under_test), set_t'(i), tag_t'($urandom_range(4095) + 1)));
    end
    pool_build(lines);
    cfg_eager_first = 1'b0;
    cfg_want_coh[GIVER] = 1'b0;
    u_tb.set_timeout(INIT_CYCLES + 4000 * NUM_TRK + 60000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);
    while (!link_up[GIVER]) @(posedge u_tb.clk);
    u_tb.quiesce(20, 2000);

    // Aging off, the reset class floors, and the giver's reset request map
    u_tb.apb_write(REG_QOS_AGING, 32'h0, slverr);
    u_tb.apb_read(REG_QOS_RESERVE, reserve, slverr);
    floor = int'(reserve[14:8]) + int'(reserve[22:16]) + int'(reserve[30:24]);
    fillers = NUM_TRK - floor;
    if (rounds < 0) rounds = fillers;
    u_tb.apb_read(port_reg(GIVER, REG_REQ_MAP0), map0, slverr);
    mem_read_gate[slice_under_test] = 1'b1;
    mem_read_release[slice_under_test] = 0;
    $display("cycle %0d: slice %0d, %0d trackers, class 0 floor %0d, %0d rounds", cycle,
             slice_under_test, NUM_TRK, floor, rounds);

    // ONE REFUSED RE-SEND
    // Then with the class 0 floor and one more tracker free, a class 0 request is admitted
    refused_round(0, REFUSE_OPCODE, fillers, map0, freed);
    if (freed > 1) fail($sformatf("round 0: the CREDIT came after %0d trackers were freed, expected 1", freed));
    u_filler.admit_above_floor(slice_under_test, fillers - 1, fillers + 1, "after one refused re-send");

    // MANY REFUSED RE-SENDS
    // Each round frees one tracker for its credit grant once the reservations are back
    late = 0;
    for (int round = 1; round < rounds; round++) begin
      refused_round(round, refusal_e'(round % 3), fillers, map0, freed);
      if (freed == 0) break;
      if (freed > 1) begin
        late++;
        if (late <= 4) begin
          fail($sformatf("round %0d: the CREDIT came after %0d trackers were freed, expected 1 (%0d reservations not given back)",
                         round, freed, freed - 1));
        end
      end
    end

    // The idle slice admits a class 0 request, and so does one with one tracker above the floor
    u_tb.quiesce(50, WAIT_LIMIT);
    u_filler.expect_admitted(slice_under_test, fillers + 2, "idle slice");
    u_filler.drain(slice_under_test, "idle slice");
    u_filler.admit_above_floor(slice_under_test, fillers - 1, fillers + 3, "after every round");

    mem_read_gate[slice_under_test] = 1'b0;
    u_tb.quiesce(50, WAIT_LIMIT);
    u_tb.check_protocol_errors();
    u_tb.check_tables();
    u_tb.exit_all(40000);
    u_tb.quiesce(100, 20000);
    u_tb.check_final_memory();
    u_tb.report_figures("tb_top_give_back");
    u_tb.finish_test("tb_top_give_back");
  end

endmodule
