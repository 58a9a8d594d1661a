// Assertions bound into the snoop filter pipeline.
module ihn_sf_chk
  import ihn_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input pipe_op_t                    arb_sf_op_s0,
    input pipe_op_t                    sf_op_s1,
    input pipe_op_t                    sf_op_s2,
    input pipe_op_t                    sf_op_s3,
    input pipe_op_t                    sf_op_s4,
    input pipe_op_t                    sf_op_s5,
    input sf_lookup_t                  sf_dec_lookup_s4,
    input sf_write_t                   dec_sf_write_s5,
    input logic                        sf_arb_init_done,
    input slc_dbg_rsp_t                sf_regs_dbg_rsp,
    input logic                        sf_regs_ce,
    input logic                        sf_regs_ue,
    input sf_entry_t    [NUM_WAYS-1:0] entry_s3,
    input way_vec_t                    valid_ways_s3,
    input way_vec_t                    hit_ways_s3,
    input way_vec_t                    locked_ways_s3_q,
    input sf_lookup_t                  lookup_s3
);

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // CORRECTED VIEW OF THE SET
  logic duplicate_tag_s3;

  always_comb begin
    duplicate_tag_s3 = 1'b0;
    for (int unsigned i = 0; i < NUM_WAYS; i++) begin
      for (int unsigned j = i + 1; j < NUM_WAYS; j++) begin
        if (valid_ways_s3[i] && valid_ways_s3[j] && (entry_s3[i].tag == entry_s3[j].tag)) begin
          duplicate_tag_s3 = 1'b1;
        end
      end
    end
  end

  // LOOKUP OF THE OP IN S5
  sf_lookup_t lookup_s5_q;

  always_ff @(posedge clk) begin
    lookup_s5_q <= sf_dec_lookup_s4;
  end

  // A hit writes its own way, a miss the victim
  logic write_way_ok_s5;

  assign write_way_ok_s5 = lookup_s5_q.hit ? (dec_sf_write_s5.way == lookup_s5_q.way) :
      (lookup_s5_q.victim_ok && (dec_sf_write_s5.way == lookup_s5_q.victim_way));

  // WRITES PER TRANSACTION
  // A tracker starts a transaction with its PK_NEW op, so the flag of its index is
  // cleared there and set by the filter write.
  trk_vec_t written_q;
  trk_vec_t written_set;
  trk_vec_t written_clear;

  always_comb begin
    written_set   = '0;
    written_clear = '0;
    if (arb_sf_op_s0.valid && (arb_sf_op_s0.kind == PK_NEW)) begin
      written_clear[trk_slot(arb_sf_op_s0.trk)] = 1'b1;
    end
    if (dec_sf_write_s5.valid) begin
      written_set[trk_slot(sf_op_s5.trk)] = 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      written_q <= '0;
    end else begin
      written_q <= (written_q & ~written_clear) | written_set;
    end
  end

  // ONE OPERATION PER SET
  // s6 is the RAM write, which must not meet the s1 read of its set either
  localparam int unsigned LAST_STAGE = 6;

  logic                    valid_s6_q;
  set_t                    set_s6_q;
  logic [LAST_STAGE:1]     stage_valid;
  set_t [LAST_STAGE:1]     stage_set;
  logic                    set_shared;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s6_q <= 1'b0;
    end else begin
      valid_s6_q <= sf_op_s5.valid;
    end
  end

  always_ff @(posedge clk) begin
    set_s6_q <= sf_op_s5.set;
  end

  assign stage_valid = {valid_s6_q, sf_op_s5.valid, sf_op_s4.valid, sf_op_s3.valid,
                        sf_op_s2.valid, sf_op_s1.valid};
  assign stage_set = {set_s6_q, sf_op_s5.set, sf_op_s4.set, sf_op_s3.set, sf_op_s2.set,
                      sf_op_s1.set};

  always_comb begin
    set_shared = 1'b0;
    for (int unsigned i = 1; i <= LAST_STAGE; i++) begin
      for (int unsigned j = i + 1; j <= LAST_STAGE; j++) begin
        if (stage_valid[i] && stage_valid[j] && (stage_set[i] == stage_set[j])) begin
          set_shared = 1'b1;
        end
      end
    end
  end

  a_one_op_per_set :
  assert property (!set_shared);

  // INIT
  a_init_done_stays :
  assert property (sf_arb_init_done |=> sf_arb_init_done);
  a_no_op_before_init :
  assert property (arb_sf_op_s0.valid |-> sf_arb_init_done);

  // INPUTS
  a_op_valid_known :
  assert property (!$isunknown(arb_sf_op_s0.valid));
  a_op_known :
  assert property (arb_sf_op_s0.valid |-> !$isunknown({arb_sf_op_s0.kind, arb_sf_op_s0.set}));
  a_write_valid_known :
  assert property (!$isunknown(dec_sf_write_s5.valid));
  a_write_known :
  assert property (dec_sf_write_s5.valid |-> !$isunknown(dec_sf_write_s5));

  // S3 LOOKUP
  a_unique_tags :
  assert property (sf_op_s3.valid |-> !duplicate_tag_s3);
  a_one_hit :
  assert property (sf_op_s3.valid |-> $onehot0(hit_ways_s3));
  a_victim_ok :
  assert property (sf_op_s3.valid |-> lookup_s3.victim_ok == (locked_ways_s3_q != '1));
  a_victim_unlocked :
  assert property (sf_op_s3.valid && lookup_s3.victim_ok |->
      !locked_ways_s3_q[lookup_s3.victim_way]);

  // S5 WRITE
  a_write_with_lookup :
  assert property (dec_sf_write_s5.valid |->
      sf_op_s5.valid && ((sf_op_s5.kind == PK_NEW) || (sf_op_s5.kind == PK_RERUN)));
  a_write_to_lookup_way :
  assert property (dec_sf_write_s5.valid |-> write_way_ok_s5);
  a_one_write_per_transaction :
  assert property (dec_sf_write_s5.valid |-> !written_q[trk_slot(sf_op_s5.trk)]);

  // REPORTS
  a_reports_known :
  assert property (!$isunknown({sf_regs_ce, sf_regs_ue, sf_regs_dbg_rsp.valid}));
  a_error_with_op :
  assert property (sf_regs_ce || sf_regs_ue |-> sf_op_s5.valid);

endmodule

bind ihn_sf ihn_sf_chk u_chk (.*);
