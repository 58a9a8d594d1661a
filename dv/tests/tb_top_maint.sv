// Cache maintenance: every request against every lookup, from ports inside and outside the domain.
module tb_top_maint;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  typedef enum int {
    L_NONE,        // no cluster holds the line
    L_OWN_CLEAN,   // only the requester holds it, clean (CLEAN_SHARED only)
    L_SHARED,      // every MESI port but the requester holds it in S
    L_CLEAN_MESI,  // a MESI owner in E
    L_DIRTY_MESI,  // a MESI owner in M
    L_DIRTY_MEI,   // a MEI owner in M
    L_LOST_DIRTY,  // a dirty owner whose filter way took an uncorrectable error
    L_LOST_EMPTY   // no holder, in a set whose lost flag is set
  } lookup_e;

  localparam directed_e REQUESTS [3] = '{D_CLEAN_SHARED, D_CLEAN_INVALID, D_MAKE_INVALID};

  // Runs when +test names this module
  bit selected = test_selected("tb_top_maint");

  int mesi[$];
  int mei[$];
  int outside;
  int next_line = 0;
  int cases = 0;
  int lost_cases = 0;

  task automatic settle();
    u_tb.quiesce(60, 20000);
  endtask

  task automatic run(int port, directed_e op, int index);
    directed[port].push_back('{op: op, index: index});
    settle();
  endtask

  // Owner of the lookup, or -1; the line's dirty value goes to dirty_id
  task automatic prepare(lookup_e lookup, int index, int requester, output int owner,
                         output int unsigned dirty_id, output bit dirty);
    int way;
    owner = -1;
    dirty = 1'b0;
    dirty_id = 0;
    case (lookup)
      L_OWN_CLEAN: begin
        run(requester, D_READ_SHARED, index);
      end
      L_SHARED: begin
        foreach (mesi[i]) begin
          if (mesi[i] != requester) begin
            directed[mesi[i]].push_back('{op: D_READ_SHARED, index: index});
          end
        end
        settle();
      end
      L_CLEAN_MESI: begin
        owner = mesi[0];
        run(owner, D_READ_UNIQUE, index);
      end
      L_DIRTY_MESI, L_DIRTY_MEI, L_LOST_DIRTY, L_LOST_EMPTY: begin
        owner = (lookup == L_DIRTY_MESI || (lookup != L_DIRTY_MEI && index % 2 == 0)) ? mesi[0]
                                                                                      : mei[0];
        run(owner, D_READ_UNIQUE, index);
        if (lookup != L_LOST_EMPTY) begin
          run(owner, D_STORE, index);
          dirty = 1'b1;
          dirty_id = line_id[owner][index];
        end
        if (lookup == L_LOST_DIRTY || lookup == L_LOST_EMPTY) begin
          u_tb.lose_line(index, way);
          lost_cases++;
        end
        if (lookup == L_LOST_EMPTY) begin
          run(owner, D_EVICT, index);
          owner = -1;
        end
      end
      default: ;
    endcase
  endtask

  task automatic run_case(directed_e op, lookup_e lookup, bit from_outside);
    int          index;
    int          owner;
    int          requester;
    int unsigned dirty_id;
    int unsigned memory_id;
    bit          dirty;
    bit          ok;
    string       name;

    index = next_line++;
    name = $sformatf("%s against %s from port", op.name(), lookup.name());
    if (from_outside) requester = outside;
    else if (lookup inside {L_SHARED, L_CLEAN_MESI, L_DIRTY_MESI}) requester = mei[0];
    else if (lookup inside {L_DIRTY_MEI, L_OWN_CLEAN}) requester = mesi[0];
    else requester = (index % 2 == 0) ? mei[0] : mesi[0];
    name = $sformatf("%s %0d, line 0x%0h", name, requester, pool_line[index]);

    prepare(lookup, index, requester, owner, dirty_id, dirty);
    run(requester, op, index);
    cases++;

    // Holders after the request
    for (int p = 0; p < NUM_CPORTS; p++) begin
      if (op == D_CLEAN_SHARED) begin
        if (line_state[p][index] == LS_M) begin
          fail($sformatf("%s: port %0d still holds it dirty", name, p));
        end
      end else if (line_state[p][index] != LS_I) begin
        fail($sformatf("%s: port %0d still holds it in %s", name, p, line_state[p][index].name()));
      end
    end
    if (op == D_CLEAN_SHARED && owner >= 0 && line_state[owner][index] != LS_E) begin
      fail($sformatf("%s: owner %0d holds it in %s, expected E", name, owner,
                     line_state[owner][index].name()));
    end

    // Dirty data in memory after a clean, and not after MAKE_INVALID
    memory_id = mem_line_value(pool_line[index], ok);
    if (!ok) fail($sformatf("%s: memory holds a mixed or corrupt line", name));
    else if (dirty && op != D_MAKE_INVALID && memory_id != dirty_id) begin
      fail($sformatf("%s: memory holds value %0d, the dirty value is %0d", name, memory_id,
                     dirty_id));
    end else if (dirty && op == D_MAKE_INVALID && memory_id == dirty_id) begin
      fail($sformatf("%s: memory holds the dirty value %0d, which MAKE_INVALID discards", name,
                     dirty_id));
    end

    // The next reader sees what the request left, as the model predicts
    run(outside, D_READ_ONCE, index);

    // A line of a lost set may be held with no entry, because the lost flag stands for it
    if (!(lookup inside {L_LOST_DIRTY, L_LOST_EMPTY})) u_tb.check_filter_lines('{index});
  endtask

  initial if (selected) begin
    for (int p = 0; p < NUM_CPORTS - 1; p++) begin
      if (CPORT_IS_MEI[p]) mei.push_back(p);
      else mesi.push_back(p);
    end
    outside = NUM_CPORTS - 1;
    cfg_want_coh[outside] = 1'b0;
    pool_random(256, 0);
    cfg_eager_first = 1'b0;
    u_tb.set_timeout(INIT_CYCLES + 600000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);

    foreach (REQUESTS[r]) begin
      for (int lookup = 0; lookup <= int'(L_LOST_EMPTY); lookup++) begin
        if (lookup == int'(L_OWN_CLEAN) && REQUESTS[r] != D_CLEAN_SHARED) continue;
`ifdef IHN_TB_REFHOME
        // The behavioural home has no filter RAMs, so no way can be lost
        if (lookup inside {int'(L_LOST_DIRTY), int'(L_LOST_EMPTY)}) continue;
`endif
        for (int origin = 0; origin < 2; origin++) begin
          if (origin == 1 && lookup == int'(L_OWN_CLEAN)) continue;
          run_case(REQUESTS[r], lookup_e'(lookup), origin == 1);
        end
      end
    end
`ifdef IHN_TB_REFHOME
    $display("tb_top_maint: %0d cases, the lost lookups are left out against the behavioural home",
             cases);
`else
    $display("tb_top_maint: %0d cases, %0d of them in lost sets", cases, lost_cases);
`endif

    u_tb.check_protocol_errors();
    u_tb.exit_all(20000);
    settle();
    u_tb.check_final_memory();
    u_tb.finish_test("tb_top_maint");
  end

endmodule
