// Write unique from caching ports: full and partial lines against every lookup, lost sets included.
module tb_top_wu;

  import ihn_pkg::*;
  import ihn_tb_pkg::*;

  typedef enum int {
    L_NONE,        // no cluster holds the line
    L_SHARED,      // every MESI port but the requester holds it in S
    L_CLEAN_MESI,  // a MESI owner in E
    L_CLEAN_MEI,   // a MEI owner in E
    L_DIRTY_MESI,  // a MESI owner in M
    L_DIRTY_MEI,   // a MEI owner in M
    L_LOST_DIRTY,  // a dirty owner whose filter way took an uncorrectable error
    L_LOST_EMPTY   // no holder, in a set whose lost flag is set
  } lookup_e;

  // Byte enables of the partial writes, bit i for byte i of the line
  localparam int unsigned MASKS = 6;
  localparam longint unsigned MASK [MASKS] = '{
      64'h0000_0000_FFFF_FFFF,  // first beat only
      64'hFFFF_FFFF_0000_0000,  // second beat only
      64'h00FF_00FF_00FF_00FF,  // every other word half
      64'h8000_0000_0000_0001,  // first and last byte
      64'hFFFF_FFFF_FFFF_FFFE,  // all but one byte
      64'hFFFF_FFFF_FFFF_FFFF   // every byte
  };

  // Runs when +test names this module
  bit selected = test_selected("tb_top_wu");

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

  // Owner of the lookup, or -1
  task automatic prepare(lookup_e lookup, int index, int requester, output int owner);
    int way;
    owner = -1;
    case (lookup)
      L_SHARED: begin
        foreach (mesi[i]) begin
          if (mesi[i] != requester) begin
            directed[mesi[i]].push_back('{op: D_READ_SHARED, index: index});
          end
        end
        settle();
      end
      L_CLEAN_MESI, L_CLEAN_MEI: begin
        owner = (lookup == L_CLEAN_MESI) ? mesi[0] : mei[0];
        run(owner, D_READ_UNIQUE, index);
      end
      L_DIRTY_MESI, L_DIRTY_MEI, L_LOST_DIRTY, L_LOST_EMPTY: begin
        owner = (lookup == L_DIRTY_MESI || (lookup != L_DIRTY_MEI && index % 2 == 0)) ? mesi[0]
                                                                                      : mei[0];
        run(owner, D_READ_UNIQUE, index);
        if (lookup != L_LOST_EMPTY) run(owner, D_STORE, index);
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

  task automatic run_case(directed_e op, lookup_e lookup, int origin, longint unsigned mask);
    int    index;
    int    owner;
    int    requester;
    bit    ok;
    string name;

    index = next_line++;
    if (origin == 2) requester = outside;
    else if (lookup inside {L_SHARED, L_CLEAN_MESI, L_DIRTY_MESI}) begin
      requester = mei[origin%mei.size()];
    end
    else if (lookup inside {L_CLEAN_MEI, L_DIRTY_MEI}) requester = mesi[origin % mesi.size()];
    else if (lookup == L_NONE) requester = (origin == 0) ? mesi[0] : mei[0];
    else requester = (index % 2 == 0) ? mei[origin % mei.size()] : mesi[origin % mesi.size()];
    name = $sformatf("%s with mask %016h against %s from port %0d, line 0x%0h", op.name(), mask,
                     lookup.name(), requester, pool_line[index]);

    prepare(lookup, index, requester, owner);
    if (op == D_WRITE_PARTIAL) write_masks[requester].push_back(mask);
    run(requester, op, index);
    cases++;

    for (int p = 0; p < NUM_CPORTS; p++) begin
      if (line_state[p][index] != LS_I) begin
        fail($sformatf("%s: port %0d still holds the line in %s", name, p,
                       line_state[p][index].name()));
      end
    end
    void'(mem_line_value(pool_line[index], ok));
    if (!ok) fail($sformatf("%s: memory holds a mixed or corrupt line", name));

    // The write is the line's latest value, which the model checks in the next read
    run(outside, D_READ_ONCE, index);
    u_tb.check_filter_lines('{index});
  endtask

  initial if (selected) begin
    int m;
    for (int p = 0; p < NUM_CPORTS - 1; p++) begin
      if (CPORT_IS_MEI[p]) mei.push_back(p);
      else mesi.push_back(p);
    end
    outside = NUM_CPORTS - 1;
    cfg_want_coh[outside] = 1'b0;
    pool_random(256, 0);
    cfg_eager_first = 1'b0;
    u_tb.set_timeout(INIT_CYCLES + 800000);
    u_tb.reset_home(5);
    u_tb.wait_links(INIT_CYCLES + 3000);

    m = 0;
    for (int lookup = 0; lookup <= int'(L_LOST_EMPTY); lookup++) begin
`ifdef IHN_TB_REFHOME
      // The behavioural home has no filter RAMs, so no way can be lost
      if (lookup inside {int'(L_LOST_DIRTY), int'(L_LOST_EMPTY)}) continue;
`endif
      for (int origin = 0; origin < 3; origin++) begin
        run_case(D_WRITE_FULL, lookup_e'(lookup), origin, '1);
        run_case(D_WRITE_PARTIAL, lookup_e'(lookup), origin, MASK[m % MASKS]);
        m++;
      end
      // Every mask over a dirty line
      if (lookup inside {int'(L_DIRTY_MESI), int'(L_DIRTY_MEI), int'(L_LOST_DIRTY)}) begin
        for (int k = 0; k < MASKS; k++) begin
          run_case(D_WRITE_PARTIAL, lookup_e'(lookup), k % 3, MASK[k]);
        end
      end
    end
`ifdef IHN_TB_REFHOME
    $display("tb_top_wu: %0d cases, the lost lookups are left out against the behavioural home",
             cases);
`else
    $display("tb_top_wu: %0d cases, %0d of them in lost sets", cases, lost_cases);
`endif

    u_tb.check_protocol_errors();
    u_tb.exit_all(20000);
    settle();
    u_tb.check_final_memory();
    u_tb.finish_test("tb_top_wu");
  end

endmodule
