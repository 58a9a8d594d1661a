# Each test sets NAME.build (large or small) and NAME.seeds, one run per seed.
# A unit test sets NAME.top and NAME.files (testbench sources, C files for DPI
# and .f lists), and each of its runs compiles them.
#
# A top-level test sets NAME.bench and NAME.test in place of NAME.top and
# NAME.files. NAME.test names a test module, which stands in the file of the
# same name in dv/tests, and NAME.bench names one of the benches below. Every
# run of a bench and build compiles the same sources: the bench's files, the
# test modules of every test of this file on that bench and build, and a top
# module tb_run that make writes under build/, which holds the harness
# instance u_tb and one instance of each test module. The plusarg +test=MODULE
# picks the test that runs, and NAME.plusargs gives the test's variant (say
# +random_io). SIM=verilator and make coverage build each bench and build once
# for all of its tests. A test module does not instantiate the harness,
# reaches it by the upward name u_tb, and gates every process on its flag, so
# that it does nothing unless selected:
#
#   module tb_top_example;
#     import ihn_pkg::*;
#     import ihn_tb_pkg::*;
#
#     // Runs when +test names this module
#     bit selected = test_selected("tb_top_example");
#
#     initial if (selected) begin
#       u_tb.reset_home(10);
#       ...
#       u_tb.finish_test("tb_top_example");
#     end
#
#     always @(posedge u_tb.clk) if (selected) begin
#       ...
#     end
#   endmodule
#
# A variant of a test is a plusarg that the test or the harness reads, never a
# define, because every test of a bench shares its compile. Only a bench sets
# defines (NAME.defines of the bench).
#
# Optional: NAME.ci_seeds (the seeds that make ci runs), NAME.ci := no (a test
# that only make test runs), NAME.ci_plusargs (plusargs added to the CI runs
# of a top-level test, such as a shorter length), NAME.dut (module that starts from a random state),
# NAME.defines (unit tests), NAME.plusargs (top-level tests), NAME.timeout
# (seconds) and NAME.known (set while the test misses a target, a known issue).
#
# A test reports a missed target with u_tb.miss_target in place of fail, and
# u_tb.finish_test then closes the run with a line of its own. A run of a test
# marked known that missed its targets and failed no other check is counted
# apart and does not fail make test. Any other failure of that run fails make
# test, and so does a missed target in a test not marked known.

# The large build's top-level tests that CI runs although they have a
# small-build twin (see ci_seeds in the Makefile)
CI_LARGE_TESTS := tb_top_smoke tb_top_random tb_top_random_io tb_top_random_noncaching tb_top_reset \
	tb_top_short_reset

# LIBRARY
TESTS += unit_secded
unit_secded.build := large
unit_secded.top := tb_ihn_secded
unit_secded.files := dv/unit/tb_ihn_secded.sv
unit_secded.seeds := 1 2

TESTS += unit_fifo
unit_fifo.build := large
unit_fifo.top := tb_ihn_fifo
unit_fifo.files := dv/unit/tb_ihn_fifo.sv
unit_fifo.seeds := 1 2 3
unit_fifo.dut := ihn_fifo

TESTS += unit_first_set
unit_first_set.build := large
unit_first_set.top := tb_ihn_first_set
unit_first_set.files := dv/unit/tb_ihn_first_set.sv
unit_first_set.seeds := 1

TESTS += unit_rr_arb
unit_rr_arb.build := large
unit_rr_arb.top := tb_ihn_rr_arb
unit_rr_arb.files := dv/unit/tb_ihn_rr_arb.sv
unit_rr_arb.seeds := 1 2
unit_rr_arb.dut := ihn_rr_arb

TESTS += unit_reset_sync
unit_reset_sync.build := large
unit_reset_sync.top := tb_ihn_reset_sync
unit_reset_sync.files := dv/unit/tb_ihn_reset_sync.sv
unit_reset_sync.seeds := 1
unit_reset_sync.dut := ihn_reset_sync

TESTS += unit_ram
unit_ram.build := large
unit_ram.top := tb_ihn_ram_1r1w
unit_ram.files := dv/unit/tb_ihn_ram_1r1w.sv
unit_ram.seeds := 1 2
unit_ram.dut := ihn_ram_1r1w

TESTS += unit_ram_asap7
unit_ram_asap7.build := large
unit_ram_asap7.top := tb_ihn_ram_1r1w
unit_ram_asap7.files := rtl/lib/sim/ihn_asap7_models.f dv/unit/tb_ihn_ram_1r1w.sv
unit_ram_asap7.seeds := 1 2
unit_ram_asap7.defines := IHN_ASAP7
unit_ram_asap7.dut := ihn_ram_1r1w

# SNOOP FILTER
TESTS += unit_sf_smoke
unit_sf_smoke.build := large
unit_sf_smoke.top := tb_sf_smoke
unit_sf_smoke.files := dv/unit/sf/tb_sf_smoke.sv
unit_sf_smoke.seeds := 1 2 3
unit_sf_smoke.dut := ihn_sf

TESTS += unit_sf_smoke_small
unit_sf_smoke_small.build := small
unit_sf_smoke_small.top := tb_sf_smoke
unit_sf_smoke_small.files := dv/unit/sf/tb_sf_smoke.sv
unit_sf_smoke_small.seeds := 1
unit_sf_smoke_small.dut := ihn_sf

TESTS += unit_sf
unit_sf.build := large
unit_sf.top := tb_sf
unit_sf.files := dv/unit/sf/sf_model.c dv/unit/sf/tb_sf.sv
unit_sf.seeds := 1 2 3
unit_sf.dut := ihn_sf

TESTS += unit_sf_small
unit_sf_small.build := small
unit_sf_small.top := tb_sf
unit_sf_small.files := dv/unit/sf/sf_model.c dv/unit/sf/tb_sf.sv
unit_sf_small.seeds := 1 2 3
unit_sf_small.dut := ihn_sf

# ARBITER AND HAZARD UNIT
# Both units of s0 and s1 against models of the pipeline, trackers and ports, with
# the wait-chain races of the design review and random traffic under retry.
TESTS += unit_arb_hazard
unit_arb_hazard.build := large
unit_arb_hazard.top := tb_arb_hazard
unit_arb_hazard.files := dv/unit/arb_hazard/tb_arb_hazard.sv
unit_arb_hazard.seeds := 1 2 3
unit_arb_hazard.dut := ihn_hazard

TESTS += unit_arb_hazard_small
unit_arb_hazard_small.build := small
unit_arb_hazard_small.top := tb_arb_hazard
unit_arb_hazard_small.files := dv/unit/arb_hazard/tb_arb_hazard.sv
unit_arb_hazard_small.seeds := 1 2
unit_arb_hazard_small.dut := ihn_hazard

# SLICE FLOWS
# Caching flows of one slice against cluster and memory models at its boundary,
# with the directed races, the lost-set cases and the latency targets.
TESTS += slice_flows
slice_flows.build := large
slice_flows.top := tb_slice
slice_flows.files := dv/unit/slice/tb_slice.sv
slice_flows.seeds := 1 2 3 4
slice_flows.dut := ihn_slice

# Cases of the design review, each alone on the slice bench
TESTS += slice_review_relink
slice_review_relink.build := large
slice_review_relink.top := tb_slice
slice_review_relink.files := dv/unit/slice/tb_slice.sv
slice_review_relink.seeds := 1
slice_review_relink.dut := ihn_slice
slice_review_relink.defines := IHN_REVIEW_COMP_RELINK

TESTS += slice_review_atomic_go
slice_review_atomic_go.build := large
slice_review_atomic_go.top := tb_slice
slice_review_atomic_go.files := dv/unit/slice/tb_slice.sv
slice_review_atomic_go.seeds := 1
slice_review_atomic_go.dut := ihn_slice
slice_review_atomic_go.defines := IHN_REVIEW_ATOMIC_GO

# Write data and atomics on the slice bench: the requester's link lost between
# the two write beats over dirty snoop data, an atomic whose old line had a
# memory error, and an atomic COMP held behind an old line at an I/O port
TESTS += slice_cancel_merge
slice_cancel_merge.build := large
slice_cancel_merge.top := tb_slice
slice_cancel_merge.files := dv/unit/slice/tb_slice.sv
slice_cancel_merge.seeds := 1 2
slice_cancel_merge.dut := ihn_slice
slice_cancel_merge.defines := IHN_REVIEW_CANCEL_MERGE

TESTS += slice_atomic_memerr
slice_atomic_memerr.build := large
slice_atomic_memerr.top := tb_slice
slice_atomic_memerr.files := dv/unit/slice/tb_slice.sv
slice_atomic_memerr.seeds := 1
slice_atomic_memerr.dut := ihn_slice
slice_atomic_memerr.defines := IHN_REVIEW_ATOMIC_MEMERR

TESTS += slice_atomic_comp
slice_atomic_comp.build := large
slice_atomic_comp.top := tb_slice
slice_atomic_comp.files := dv/unit/slice/tb_slice.sv
slice_atomic_comp.seeds := 1
slice_atomic_comp.dut := ihn_slice
slice_atomic_comp.defines := IHN_REVIEW_ATOMIC_COMP

# Request path on the slice bench: a port slow to take its responses while its
# retried requests get credit grants, memory data forwarded to a port as a
# line-buffer send to it is picked, and RETRY with a tracker response to one port
TESTS += slice_slow_retry
slice_slow_retry.build := large
slice_slow_retry.top := tb_slice
slice_slow_retry.files := dv/unit/slice/tb_slice.sv
slice_slow_retry.seeds := 1
slice_slow_retry.dut := ihn_slice
slice_slow_retry.defines := IHN_REVIEW_SLOW_RETRY

TESTS += slice_fwd_send
slice_fwd_send.build := large
slice_fwd_send.top := tb_slice
slice_fwd_send.files := dv/unit/slice/tb_slice.sv
slice_fwd_send.seeds := 1
slice_fwd_send.dut := ihn_slice
slice_fwd_send.defines := IHN_REVIEW_FWD_SEND

TESTS += slice_retry_rsp
slice_retry_rsp.build := large
slice_retry_rsp.top := tb_slice
slice_retry_rsp.files := dv/unit/slice/tb_slice.sv
slice_retry_rsp.seeds := 1
slice_retry_rsp.dut := ihn_slice
slice_retry_rsp.defines := IHN_REVIEW_RETRY_RSP

# A granted request with no credit grant held, answered RETRY and recorded as a
# RESEND error, and its re-send after the CREDIT, which is not
TESTS += slice_resend_err
slice_resend_err.build := large
slice_resend_err.top := tb_slice
slice_resend_err.files := dv/unit/slice/tb_slice.sv
slice_resend_err.seeds := 1
slice_resend_err.dut := ihn_slice
slice_resend_err.defines := IHN_RESEND_ERR

# A lost-set broadcast whose owner's beat 0 comes before a false target's
# answer without data
TESTS += slice_stale_beat
slice_stale_beat.build := large
slice_stale_beat.top := tb_slice
slice_stale_beat.files := dv/unit/slice/tb_slice.sv
slice_stale_beat.seeds := 1
slice_stale_beat.dut := ihn_slice
slice_stale_beat.defines := IHN_REVIEW_STALE_BEAT

# Stale snoop beats of a false target before and after the owner's beat of the
# same index, and a dirty one beside a clean owner line (also run by slice_flows)
TESTS += slice_stale_owner
slice_stale_owner.build := large
slice_stale_owner.top := tb_slice
slice_stale_owner.files := dv/unit/slice/tb_slice.sv
slice_stale_owner.seeds := 1
slice_stale_owner.dut := ihn_slice
slice_stale_owner.defines := IHN_REVIEW_STALE_OWNER

# Stale snoop beats of false targets beside the owner's beats, all before any of
# them answers, then the false targets' answers without data and the owner's
# answer (design review row R9-3)
TESTS += slice_stale_owner_swap
slice_stale_owner_swap.build := large
slice_stale_owner_swap.top := tb_slice
slice_stale_owner_swap.files := dv/unit/slice/tb_slice.sv
slice_stale_owner_swap.seeds := 1
slice_stale_owner_swap.dut := ihn_slice
slice_stale_owner_swap.defines := IHN_STALE_BEFORE_ANSWER

# A lost-set partial write and atomic whose clean owner's beat 0 follows a false
# target's stale beat 0 and is kept in the other place once that target answers
# without data (design review row R10-1)
TESTS += slice_stale_swap_write
slice_stale_swap_write.build := large
slice_stale_swap_write.top := tb_slice
slice_stale_swap_write.files := dv/unit/slice/tb_slice.sv
slice_stale_swap_write.seeds := 1
slice_stale_swap_write.dut := ihn_slice
slice_stale_swap_write.defines := IHN_REVIEW_STALE_SWAP_WRITE

# Snoop beats with no byte enable set, a false target's after the dirty owner's
# beat and the dirty owner's own, whose line must reach memory whole (design
# review row R10-2)
TESTS += slice_stale_mask
slice_stale_mask.build := large
slice_stale_mask.top := tb_slice
slice_stale_mask.files := dv/unit/slice/tb_slice.sv
slice_stale_mask.seeds := 1
slice_stale_mask.dut := ihn_slice
slice_stale_mask.defines := IHN_REVIEW_STALE_MASK

# The owner's beat 0 checked around the cycle in which a false target's stale
# beat 0 is forgotten, with that target's answer last or before port 3's (design
# review row R10-3)
TESTS += slice_stale_collision
slice_stale_collision.build := large
slice_stale_collision.top := tb_slice
slice_stale_collision.files := dv/unit/slice/tb_slice.sv
slice_stale_collision.seeds := 1
slice_stale_collision.dut := ihn_slice
slice_stale_collision.defines := IHN_REVIEW_STALE_COLLISION

# Messages of a port still on their way through the slice when its link falls:
# snoop data with the loss at each cycle around its beats, snoop answers and
# COMP_ACKs in the cycle of the loss, and write and atomic data at each cycle
# around their beats. None may be a tag error, while stray beats of an I/O port
# and of a live caching port still are.
TESTS += slice_loss_beats
slice_loss_beats.build := large
slice_loss_beats.top := tb_slice
slice_loss_beats.files := dv/unit/slice/tb_slice.sv
slice_loss_beats.seeds := 1 2
slice_loss_beats.dut := ihn_slice
slice_loss_beats.defines := IHN_LOSS_BEATS

# A write-back's and a merged write's data beats with the requester's link lost
# at each cycle around them: one COMP, after the write response of any write
TESTS += slice_loss_writeback
slice_loss_writeback.build := large
slice_loss_writeback.top := tb_slice
slice_loss_writeback.files := dv/unit/slice/tb_slice.sv
slice_loss_writeback.seeds := 1 2
slice_loss_writeback.dut := ihn_slice
slice_loss_writeback.defines := IHN_LOSS_WRITEBACK

# Design review row R6-1: a comp-ack table release as another op of the set
# reads the locked-way mask, the set full
TESTS += slice_table_release
slice_table_release.build := large
slice_table_release.top := tb_slice
slice_table_release.files := dv/unit/slice/tb_slice.sv
slice_table_release.seeds := 1
slice_table_release.dut := ihn_slice
slice_table_release.defines := IHN_REVIEW_TABLE_RELEASE

# FAR-ATOMIC ALU
# Every operation at both widths and every legal offset against a C model of the
# atomic table, with edge values and random operands streamed one per cycle.
TESTS += unit_amo
unit_amo.build := large
unit_amo.top := tb_amo_alu
unit_amo.files := dv/unit/amo/amo_ref.c dv/unit/amo/tb_amo_alu.sv
unit_amo.seeds := 1 2
unit_amo.dut := ihn_amo_alu

TESTS += unit_amo_small
unit_amo_small.build := small
unit_amo_small.top := tb_amo_alu
unit_amo_small.files := dv/unit/amo/amo_ref.c dv/unit/amo/tb_amo_alu.sv
unit_amo_small.seeds := 1
unit_amo_small.dut := ihn_amo_alu

# DATA PATH
# The write modes, beat checks, sends and memory write data of the data path
# against a model of its buffers, with merges close behind the line they merge over.
TESTS += unit_datapath
unit_datapath.build := large
unit_datapath.top := tb_datapath
unit_datapath.files := dv/unit/amo/amo_ref.c dv/unit/datapath/tb_datapath.sv
unit_datapath.seeds := 1 2 3
unit_datapath.dut := ihn_datapath

TESTS += unit_datapath_small
unit_datapath_small.build := small
unit_datapath_small.top := tb_datapath
unit_datapath_small.files := dv/unit/amo/amo_ref.c dv/unit/datapath/tb_datapath.sv
unit_datapath_small.seeds := 1
unit_datapath_small.dut := ihn_datapath

# MEMORY INTERFACE
# Writes against an AXI memory model that answers IDs out of order and with
# errors, checking write order and data and the line of every error record.
TESTS += unit_memif
unit_memif.build := large
unit_memif.top := tb_memif
unit_memif.files := dv/unit/memif/tb_memif.sv
unit_memif.seeds := 1 2
unit_memif.dut := ihn_memif

TESTS += unit_memif_small
unit_memif_small.build := small
unit_memif_small.top := tb_memif
unit_memif_small.files := dv/unit/memif/tb_memif.sv
unit_memif_small.seeds := 1
unit_memif_small.dut := ihn_memif

# PORT ADAPTER, CROSSBAR AND REGISTERS
# The adapter against cluster and crossbar models (link handshake, credits,
# translation, protocol errors, resets of either side), the crossbar under random
# traffic with its bound checkers (the order checker also holds a port for a
# line's beat 1 when its slice offers it right behind beat 0), and the register
# block over APB.
TESTS += unit_cport
unit_cport.build := large
unit_cport.top := tb_cport
unit_cport.files := dv/unit/cport/tb_cport.sv
unit_cport.seeds := 1 2 3
unit_cport.dut := ihn_cport

TESTS += unit_cport_small
unit_cport_small.build := small
unit_cport_small.top := tb_cport
unit_cport_small.files := dv/unit/cport/tb_cport.sv
unit_cport_small.seeds := 1 2
unit_cport_small.dut := ihn_cport

TESTS += unit_xbar
unit_xbar.build := large
unit_xbar.top := tb_xbar
unit_xbar.files := dv/unit/xbar/tb_xbar.sv
unit_xbar.seeds := 1 2
unit_xbar.dut := ihn_xbar

TESTS += unit_xbar_small
unit_xbar_small.build := small
unit_xbar_small.top := tb_xbar
unit_xbar_small.files := dv/unit/xbar/tb_xbar.sv
unit_xbar_small.seeds := 1
unit_xbar_small.dut := ihn_xbar

TESTS += unit_iobridge
unit_iobridge.build := large
unit_iobridge.top := tb_iobridge
unit_iobridge.files := dv/unit/iobridge/tb_iobridge.sv
unit_iobridge.seeds := 1 2 3
unit_iobridge.dut := ihn_iobridge

TESTS += unit_iobridge_small
unit_iobridge_small.build := small
unit_iobridge_small.top := tb_iobridge
unit_iobridge_small.files := dv/unit/iobridge/tb_iobridge.sv
unit_iobridge_small.seeds := 1
unit_iobridge_small.dut := ihn_iobridge

TESTS += unit_regs
unit_regs.build := large
unit_regs.top := tb_regs
unit_regs.files := dv/unit/regs/tb_regs.sv
unit_regs.seeds := 1 2
unit_regs.dut := ihn_regs

TESTS += unit_regs_small
unit_regs_small.build := small
unit_regs_small.top := tb_regs
unit_regs_small.files := dv/unit/regs/tb_regs.sv
unit_regs_small.seeds := 1 2
unit_regs_small.dut := ihn_regs

# TOP LEVEL
# The top-level tests check the ports against the reference model in dv/model. A test
# marked known misses a target today and stands in the known-issues list of
# doc/verification.rst.
# The self-tests run the same testbench against a behavioural home written from the
# specification.
TOP_TB := dv/tb/tb_top.f
TOP_REFHOME := dv/tb/ihn_tb_refhome.sv

# Benches: the harness against the design, against the behavioural home, and the
# I/O master models against a behavioural slave
BENCHES := top top_refhome top_io_selftest
top.files := $(TOP_TB) dv/tb/ihn_tb_acct.f
top_refhome.files := $(TOP_TB) $(TOP_REFHOME)
top_refhome.defines := IHN_TB_REFHOME
top_io_selftest.files := $(TOP_TB) dv/tb/ihn_tb_io_slave.sv
top_io_selftest.defines := IHN_TB_IO_SELFTEST

TESTS += tb_top_smoke
tb_top_smoke.build := large
tb_top_smoke.bench := top
tb_top_smoke.test := tb_top_smoke
tb_top_smoke.seeds := 1 2

TESTS += tb_top_smoke_small
tb_top_smoke_small.build := small
tb_top_smoke_small.bench := top
tb_top_smoke_small.test := tb_top_smoke
tb_top_smoke_small.seeds := 1

# CI runs the random tests with a quarter of the traffic of each phase (1,500
# cycles against 6,000), to keep CI within its processor time
RANDOM_CI_LENGTH := +random_phase_cycles=1500

TESTS += tb_top_random
tb_top_random.build := large
tb_top_random.bench := top
tb_top_random.test := tb_top_random
tb_top_random.ci_plusargs := $(RANDOM_CI_LENGTH)
tb_top_random.seeds := 1 2 3 4 5 6 7 8
tb_top_random.dut := ihn_top
tb_top_random.timeout := 1200

TESTS += tb_top_random_small
tb_top_random_small.build := small
tb_top_random_small.bench := top
tb_top_random_small.test := tb_top_random
tb_top_random_small.ci_plusargs := $(RANDOM_CI_LENGTH)
tb_top_random_small.seeds := 1 2 3 4 5 6 7 8
tb_top_random_small.dut := ihn_top
tb_top_random_small.timeout := 1200

# The random traffic with write unique, atomics and maintenance requests mixed in
TESTS += tb_top_random_noncaching
tb_top_random_noncaching.build := large
tb_top_random_noncaching.bench := top
tb_top_random_noncaching.test := tb_top_random
tb_top_random_noncaching.ci_plusargs := $(RANDOM_CI_LENGTH)
tb_top_random_noncaching.plusargs := +random_noncaching
tb_top_random_noncaching.seeds := 1 2 3 4 5 6 7 8
tb_top_random_noncaching.dut := ihn_top
tb_top_random_noncaching.timeout := 1200

TESTS += tb_top_random_noncaching_small
tb_top_random_noncaching_small.build := small
tb_top_random_noncaching_small.bench := top
tb_top_random_noncaching_small.test := tb_top_random
tb_top_random_noncaching_small.ci_plusargs := $(RANDOM_CI_LENGTH)
tb_top_random_noncaching_small.plusargs := +random_noncaching
tb_top_random_noncaching_small.seeds := 1 2 3 4 5 6 7 8
tb_top_random_noncaching_small.dut := ihn_top
tb_top_random_noncaching_small.timeout := 1200

# The random traffic with the I/O ports beside the clusters
TESTS += tb_top_random_io
tb_top_random_io.build := large
tb_top_random_io.bench := top
tb_top_random_io.test := tb_top_random
tb_top_random_io.ci_plusargs := $(RANDOM_CI_LENGTH)
tb_top_random_io.plusargs := +random_io
tb_top_random_io.seeds := 1 2 3 4 5 6 7 8
tb_top_random_io.dut := ihn_top
tb_top_random_io.timeout := 1200

TESTS += tb_top_random_io_small
tb_top_random_io_small.build := small
tb_top_random_io_small.bench := top
tb_top_random_io_small.test := tb_top_random
tb_top_random_io_small.ci_plusargs := $(RANDOM_CI_LENGTH)
tb_top_random_io_small.plusargs := +random_io
tb_top_random_io_small.seeds := 1 2 3 4 5 6 7 8
tb_top_random_io_small.dut := ihn_top
tb_top_random_io_small.timeout := 1200

TESTS += tb_top_reset
tb_top_reset.build := large
tb_top_reset.bench := top
tb_top_reset.test := tb_top_reset
tb_top_reset.seeds := 1 2
tb_top_reset.dut := ihn_top

TESTS += tb_top_reset_small
tb_top_reset_small.build := small
tb_top_reset_small.bench := top
tb_top_reset_small.test := tb_top_reset
tb_top_reset_small.seeds := 1
tb_top_reset_small.dut := ihn_top

TESTS += tb_top_latency
tb_top_latency.build := large
tb_top_latency.bench := top
tb_top_latency.test := tb_top_latency
tb_top_latency.seeds := 1

# The load tests run eight seeds, because each of their figures is the worst over the seeds
TESTS += tb_top_saturation
tb_top_saturation.build := large
tb_top_saturation.bench := top
tb_top_saturation.test := tb_top_saturation
tb_top_saturation.seeds := 1 2 3 4 5 6 7 8
tb_top_saturation.timeout := 1200
tb_top_saturation.known := yes

# The same load on the six caching ports alone
TESTS += tb_top_saturation_caching
tb_top_saturation_caching.build := large
tb_top_saturation_caching.bench := top
tb_top_saturation_caching.test := tb_top_saturation
tb_top_saturation_caching.plusargs := +saturation_caching
tb_top_saturation_caching.seeds := 1 2 3 4 5 6 7 8
tb_top_saturation_caching.ci := no
tb_top_saturation_caching.timeout := 1200
tb_top_saturation_caching.known := yes

TESTS += tb_top_streaming
tb_top_streaming.build := large
tb_top_streaming.bench := top
tb_top_streaming.test := tb_top_streaming
tb_top_streaming.seeds := 1 2 3 4 5 6 7 8
tb_top_streaming.known := yes

TESTS += tb_top_wb_race
tb_top_wb_race.build := large
tb_top_wb_race.bench := top
tb_top_wb_race.test := tb_top_wb_race
tb_top_wb_race.seeds := 1 2

TESTS += tb_top_wb_race_small
tb_top_wb_race_small.build := small
tb_top_wb_race_small.bench := top
tb_top_wb_race_small.test := tb_top_wb_race
tb_top_wb_race_small.seeds := 1 2

TESTS += tb_top_backinv
tb_top_backinv.build := large
tb_top_backinv.bench := top
tb_top_backinv.test := tb_top_backinv
tb_top_backinv.seeds := 1 2

TESTS += tb_top_backinv_small
tb_top_backinv_small.build := small
tb_top_backinv_small.bench := top
tb_top_backinv_small.test := tb_top_backinv
tb_top_backinv_small.seeds := 1

TESTS += tb_top_upgrades
tb_top_upgrades.build := large
tb_top_upgrades.bench := top
tb_top_upgrades.test := tb_top_upgrades
tb_top_upgrades.seeds := 1 2

# Home resets, idle and in mid-traffic, each met by an APB read in the first cycle out
# of reset that must complete in its first access cycle, with the memory port ready
TESTS += tb_top_reset_first
tb_top_reset_first.build := large
tb_top_reset_first.bench := top
tb_top_reset_first.test := tb_top_reset_first
tb_top_reset_first.seeds := 1 2
tb_top_reset_first.dut := ihn_top

TESTS += tb_top_reset_first_small
tb_top_reset_first_small.build := small
tb_top_reset_first_small.bench := top
tb_top_reset_first_small.test := tb_top_reset_first
tb_top_reset_first_small.seeds := 1
tb_top_reset_first_small.dut := ihn_top

# A home reset with held credits, a dirty line and memory reads in flight
TESTS += tb_top_home_reset
tb_top_home_reset.build := large
tb_top_home_reset.bench := top
tb_top_home_reset.test := tb_top_home_reset
tb_top_home_reset.seeds := 1
tb_top_home_reset.dut := ihn_top

# Coherence requests at the home from the first cycle after a home reset, idle and
# in mid-traffic, and after a cluster reset, ignored while the link is down, then an
# entry in the first cycle of the link
TESTS += tb_top_reset_coh
tb_top_reset_coh.build := large
tb_top_reset_coh.bench := top
tb_top_reset_coh.test := tb_top_reset_coh
tb_top_reset_coh.seeds := 1 2
tb_top_reset_coh.dut := ihn_top

TESTS += tb_top_reset_coh_small
tb_top_reset_coh_small.build := small
tb_top_reset_coh_small.bench := top
tb_top_reset_coh_small.test := tb_top_reset_coh
tb_top_reset_coh_small.seeds := 1
tb_top_reset_coh_small.dut := ihn_top

# A reset of the home one cycle long, 0 to 7 cycles after a data beat is taken at the first
# and the last caching port, under coherent traffic with the bound checkers on. After each
# reset the links come back and traffic runs, and after the first one an APB read goes in the
# first cycle out of reset.
TESTS += tb_top_short_reset
tb_top_short_reset.build := large
tb_top_short_reset.bench := top
tb_top_short_reset.test := tb_top_short_reset
tb_top_short_reset.seeds := 1 2
tb_top_short_reset.dut := ihn_top

TESTS += tb_top_short_reset_small
tb_top_short_reset_small.build := small
tb_top_short_reset_small.bench := top
tb_top_short_reset_small.test := tb_top_short_reset
tb_top_short_reset_small.seeds := 1 2 3
tb_top_short_reset_small.dut := ihn_top

TESTS += tb_top_selftest
tb_top_selftest.build := large
tb_top_selftest.bench := top_refhome
tb_top_selftest.test := tb_top_random
tb_top_selftest.ci_plusargs := $(RANDOM_CI_LENGTH)
tb_top_selftest.seeds := 1 3

TESTS += tb_top_selftest_small
tb_top_selftest_small.build := small
tb_top_selftest_small.bench := top_refhome
tb_top_selftest_small.test := tb_top_random
tb_top_selftest_small.ci_plusargs := $(RANDOM_CI_LENGTH)
tb_top_selftest_small.seeds := 1

TESTS += tb_top_memerr
tb_top_memerr.build := large
tb_top_memerr.bench := top
tb_top_memerr.test := tb_top_memerr
tb_top_memerr.seeds := 1

TESTS += tb_top_lost_writeback
tb_top_lost_writeback.build := large
tb_top_lost_writeback.bench := top
tb_top_lost_writeback.test := tb_top_lost_writeback
tb_top_lost_writeback.seeds := 1 2

TESTS += tb_top_lost_writeback_small
tb_top_lost_writeback_small.build := small
tb_top_lost_writeback_small.bench := top
tb_top_lost_writeback_small.test := tb_top_lost_writeback
tb_top_lost_writeback_small.seeds := 1

# Two MESI upgraders are needed, and the small build has one MESI port
TESTS += tb_top_lost_upgrade
tb_top_lost_upgrade.build := large
tb_top_lost_upgrade.bench := top
tb_top_lost_upgrade.test := tb_top_lost_upgrade
tb_top_lost_upgrade.seeds := 1 2

TESTS += tb_top_lost_owner
tb_top_lost_owner.build := large
tb_top_lost_owner.bench := top
tb_top_lost_owner.test := tb_top_lost_owner
tb_top_lost_owner.seeds := 1 2

TESTS += tb_top_lost_owner_small
tb_top_lost_owner_small.build := small
tb_top_lost_owner_small.bench := top
tb_top_lost_owner_small.test := tb_top_lost_owner
tb_top_lost_owner_small.seeds := 1

TESTS += tb_top_slow_port
tb_top_slow_port.build := large
tb_top_slow_port.bench := top
tb_top_slow_port.test := tb_top_slow_port
tb_top_slow_port.seeds := 1 2 3 4 5 6 7 8

TESTS += tb_top_slow_port_small
tb_top_slow_port_small.build := small
tb_top_slow_port_small.bench := top
tb_top_slow_port_small.test := tb_top_slow_port
tb_top_slow_port_small.seeds := 1 2 3 4 5 6 7 8

# ATOMICS FROM CACHING PORTS
# Ports inside and outside the domain against every lookup, and the same test run
# against the behavioural home.
TESTS += tb_top_amo
tb_top_amo.build := large
tb_top_amo.bench := top
tb_top_amo.test := tb_top_amo
tb_top_amo.seeds := 1 2

TESTS += tb_top_amo_small
tb_top_amo_small.build := small
tb_top_amo_small.bench := top
tb_top_amo_small.test := tb_top_amo
tb_top_amo_small.seeds := 1

TESTS += tb_top_amo_ref
tb_top_amo_ref.build := large
tb_top_amo_ref.bench := top_refhome
tb_top_amo_ref.test := tb_top_amo
tb_top_amo_ref.seeds := 1

# EXIT, LINK LOSS, STRAY BEATS AND SELF-OWNED READ ONCE
TESTS += tb_top_read_once_owner
tb_top_read_once_owner.build := large
tb_top_read_once_owner.bench := top
tb_top_read_once_owner.test := tb_top_read_once_owner
tb_top_read_once_owner.seeds := 1 2

TESTS += tb_top_read_once_owner_small
tb_top_read_once_owner_small.build := small
tb_top_read_once_owner_small.bench := top
tb_top_read_once_owner_small.test := tb_top_read_once_owner
tb_top_read_once_owner_small.seeds := 1

TESTS += tb_top_selftest_read_once_owner
tb_top_selftest_read_once_owner.build := large
tb_top_selftest_read_once_owner.bench := top_refhome
tb_top_selftest_read_once_owner.test := tb_top_read_once_owner
tb_top_selftest_read_once_owner.seeds := 1

TESTS += tb_top_exit
tb_top_exit.build := large
tb_top_exit.bench := top
tb_top_exit.test := tb_top_exit
tb_top_exit.seeds := 1 2

TESTS += tb_top_exit_small
tb_top_exit_small.build := small
tb_top_exit_small.bench := top
tb_top_exit_small.test := tb_top_exit
tb_top_exit_small.seeds := 1

TESTS += tb_top_exit_snoops
tb_top_exit_snoops.build := large
tb_top_exit_snoops.bench := top
tb_top_exit_snoops.test := tb_top_exit_snoops
tb_top_exit_snoops.seeds := 1 2

TESTS += tb_top_exit_snoops_small
tb_top_exit_snoops_small.build := small
tb_top_exit_snoops_small.bench := top
tb_top_exit_snoops_small.test := tb_top_exit_snoops
tb_top_exit_snoops_small.seeds := 1

TESTS += tb_top_link_loss
tb_top_link_loss.build := large
tb_top_link_loss.bench := top
tb_top_link_loss.test := tb_top_link_loss
tb_top_link_loss.seeds := 1 2

TESTS += tb_top_link_loss_small
tb_top_link_loss_small.build := small
tb_top_link_loss_small.bench := top
tb_top_link_loss_small.test := tb_top_link_loss
tb_top_link_loss_small.seeds := 1

# The snoop of a dropped read answered before the drop, placed by the model
TESTS += tb_top_link_loss_answered
tb_top_link_loss_answered.build := large
tb_top_link_loss_answered.bench := top
tb_top_link_loss_answered.test := tb_top_link_loss
tb_top_link_loss_answered.plusargs := +link_loss_answered
tb_top_link_loss_answered.seeds := 1 2

TESTS += tb_top_link_loss_answered_small
tb_top_link_loss_answered_small.build := small
tb_top_link_loss_answered_small.bench := top
tb_top_link_loss_answered_small.test := tb_top_link_loss
tb_top_link_loss_answered_small.plusargs := +link_loss_answered
tb_top_link_loss_answered_small.seeds := 1 2

TESTS += tb_top_link_pending
tb_top_link_pending.build := large
tb_top_link_pending.bench := top
tb_top_link_pending.test := tb_top_link_pending
tb_top_link_pending.seeds := 1 2

TESTS += tb_top_link_pending_small
tb_top_link_pending_small.build := small
tb_top_link_pending_small.bench := top
tb_top_link_pending_small.test := tb_top_link_pending
tb_top_link_pending_small.seeds := 1

# Design review row R5-6: the link falls the cycle after the last COMP_ACK
TESTS += tb_top_link_pending_ack
tb_top_link_pending_ack.build := large
tb_top_link_pending_ack.bench := top
tb_top_link_pending_ack.test := tb_top_link_pending
tb_top_link_pending_ack.plusargs := +link_pending_ack
tb_top_link_pending_ack.seeds := 1 2

TESTS += tb_top_link_pending_ack_small
tb_top_link_pending_ack_small.build := small
tb_top_link_pending_ack_small.bench := top
tb_top_link_pending_ack_small.test := tb_top_link_pending
tb_top_link_pending_ack_small.plusargs := +link_pending_ack
tb_top_link_pending_ack_small.seeds := 1

# Design review row R11-1: a port outside the domain loses its link around the send of its only read
TESTS += tb_top_loss_outside
tb_top_loss_outside.build := large
tb_top_loss_outside.bench := top
tb_top_loss_outside.test := tb_top_loss_outside
tb_top_loss_outside.seeds := 1 2

TESTS += tb_top_loss_outside_small
tb_top_loss_outside_small.build := small
tb_top_loss_outside_small.bench := top
tb_top_loss_outside_small.test := tb_top_loss_outside
tb_top_loss_outside_small.seeds := 1 2

TESTS += tb_top_stray
tb_top_stray.build := large
tb_top_stray.bench := top
tb_top_stray.test := tb_top_stray
tb_top_stray.seeds := 1 2

TESTS += tb_top_stray_small
tb_top_stray_small.build := small
tb_top_stray_small.bench := top
tb_top_stray_small.test := tb_top_stray
tb_top_stray_small.seeds := 1

# Design review row R5-7: beats after SNP_INVALID that come after the tag's next snoop
TESTS += tb_top_stray_late
tb_top_stray_late.build := large
tb_top_stray_late.bench := top
tb_top_stray_late.test := tb_top_stray
tb_top_stray_late.plusargs := +stray_late
tb_top_stray_late.seeds := 1 2

TESTS += tb_top_stray_late_small
tb_top_stray_late_small.build := small
tb_top_stray_late_small.bench := top
tb_top_stray_late_small.test := tb_top_stray
tb_top_stray_late_small.plusargs := +stray_late
tb_top_stray_late_small.seeds := 1

# Design review rows R6-4 and R6-7: six class 3 reads of one line, and a read behind them
TESTS += tb_top_hot_line
tb_top_hot_line.build := large
tb_top_hot_line.bench := top
tb_top_hot_line.test := tb_top_hot_line
tb_top_hot_line.seeds := 1 2

TESTS += tb_top_hot_line_behind
tb_top_hot_line_behind.build := large
tb_top_hot_line_behind.bench := top
tb_top_hot_line_behind.test := tb_top_hot_line
tb_top_hot_line_behind.plusargs := +hot_line_behind
tb_top_hot_line_behind.seeds := 1

TESTS += tb_top_snoop_rules
tb_top_snoop_rules.build := large
tb_top_snoop_rules.bench := top
tb_top_snoop_rules.test := tb_top_snoop_rules
tb_top_snoop_rules.seeds := 1 2

TESTS += tb_top_snoop_rules_small
tb_top_snoop_rules_small.build := small
tb_top_snoop_rules_small.bench := top
tb_top_snoop_rules_small.test := tb_top_snoop_rules
tb_top_snoop_rules_small.seeds := 1

TESTS += tb_top_held
tb_top_held.build := large
tb_top_held.bench := top
tb_top_held.test := tb_top_held
tb_top_held.seeds := 1

TESTS += tb_top_held_small
tb_top_held_small.build := small
tb_top_held_small.bench := top
tb_top_held_small.test := tb_top_held
tb_top_held_small.seeds := 1

TESTS += tb_top_selftest_exit
tb_top_selftest_exit.build := large
tb_top_selftest_exit.bench := top_refhome
tb_top_selftest_exit.test := tb_top_exit
tb_top_selftest_exit.seeds := 1

TESTS += tb_top_selftest_exit_snoops
tb_top_selftest_exit_snoops.build := large
tb_top_selftest_exit_snoops.bench := top_refhome
tb_top_selftest_exit_snoops.test := tb_top_exit_snoops
tb_top_selftest_exit_snoops.seeds := 1

# Atomics from a port outside the domain with a slow data link, COMP after the old line
TESTS += tb_top_amo_comp
tb_top_amo_comp.build := large
tb_top_amo_comp.bench := top
tb_top_amo_comp.test := tb_top_amo_comp
tb_top_amo_comp.seeds := 1

# Atomics whose old line is read from memory with an error response
TESTS += tb_top_memerr_atomic
tb_top_memerr_atomic.build := large
tb_top_memerr_atomic.bench := top
tb_top_memerr_atomic.test := tb_top_memerr_atomic
tb_top_memerr_atomic.seeds := 1

# A write-back answered with SLVERR, its error record and interrupt
TESTS += tb_top_memerr_write
tb_top_memerr_write.build := large
tb_top_memerr_write.bench := top
tb_top_memerr_write.test := tb_top_memerr_write
tb_top_memerr_write.seeds := 1

# DIRECTED TESTS OF THE MODEL COUNTEREXAMPLES
TESTS += tb_top_f1
tb_top_f1.build := large
tb_top_f1.bench := top
tb_top_f1.test := tb_top_f1
tb_top_f1.seeds := 1 2

TESTS += tb_top_f1_small
tb_top_f1_small.build := small
tb_top_f1_small.bench := top
tb_top_f1_small.test := tb_top_f1
tb_top_f1_small.seeds := 1

TESTS += tb_top_f2
tb_top_f2.build := large
tb_top_f2.bench := top
tb_top_f2.test := tb_top_f2
tb_top_f2.seeds := 1 2

TESTS += tb_top_f4
tb_top_f4.build := large
tb_top_f4.bench := top
tb_top_f4.test := tb_top_f4
tb_top_f4.seeds := 1 2

TESTS += tb_top_f4_small
tb_top_f4_small.build := small
tb_top_f4_small.bench := top
tb_top_f4_small.test := tb_top_f4
tb_top_f4_small.seeds := 1

TESTS += tb_top_f3
tb_top_f3.build := large
tb_top_f3.bench := top
tb_top_f3.test := tb_top_f3
tb_top_f3.seeds := 1 2

# I/O PORTS
# AXI4 master models on every I/O port, with byte-level data checks in the reference model.
TESTS += tb_top_io_smoke
tb_top_io_smoke.build := large
tb_top_io_smoke.bench := top
tb_top_io_smoke.test := tb_top_io_smoke
tb_top_io_smoke.seeds := 1 2

TESTS += tb_top_io_smoke_small
tb_top_io_smoke_small.build := small
tb_top_io_smoke_small.bench := top
tb_top_io_smoke_small.test := tb_top_io_smoke
tb_top_io_smoke_small.seeds := 1

# The I/O master models and their checks against a behavioural slave on the memory image
TESTS += tb_top_io_selftest
tb_top_io_selftest.build := large
tb_top_io_selftest.bench := top_io_selftest
tb_top_io_selftest.test := tb_top_io_smoke
tb_top_io_selftest.seeds := 1 2

TESTS += tb_top_io_coherent
tb_top_io_coherent.build := large
tb_top_io_coherent.bench := top
tb_top_io_coherent.test := tb_top_io_coherent
tb_top_io_coherent.seeds := 1 2 3

TESTS += tb_top_io_coherent_small
tb_top_io_coherent_small.build := small
tb_top_io_coherent_small.bench := top
tb_top_io_coherent_small.test := tb_top_io_coherent
tb_top_io_coherent_small.seeds := 1 2 3

TESTS += tb_top_io_errors
tb_top_io_errors.build := large
tb_top_io_errors.bench := top
tb_top_io_errors.test := tb_top_io_errors
tb_top_io_errors.seeds := 1

TESTS += tb_top_io_errors_small
tb_top_io_errors_small.build := small
tb_top_io_errors_small.bench := top
tb_top_io_errors_small.test := tb_top_io_errors
tb_top_io_errors_small.seeds := 1

TESTS += tb_top_io_reset
tb_top_io_reset.build := large
tb_top_io_reset.bench := top
tb_top_io_reset.test := tb_top_io_reset
tb_top_io_reset.seeds := 1 2
tb_top_io_reset.dut := ihn_top

TESTS += tb_top_io_reset_small
tb_top_io_reset_small.build := small
tb_top_io_reset_small.bench := top
tb_top_io_reset_small.test := tb_top_io_reset
tb_top_io_reset_small.seeds := 1
tb_top_io_reset_small.dut := ihn_top

TESTS += tb_top_io_ids
tb_top_io_ids.build := large
tb_top_io_ids.bench := top
tb_top_io_ids.test := tb_top_io_ids
tb_top_io_ids.seeds := 1 2 3 4 5 6 7 8
tb_top_io_ids.known := yes

TESTS += tb_top_io_ids_small
tb_top_io_ids_small.build := small
tb_top_io_ids_small.bench := top
tb_top_io_ids_small.test := tb_top_io_ids
tb_top_io_ids_small.seeds := 1 2 3 4 5 6 7 8
tb_top_io_ids_small.known := yes

# CACHE MAINTENANCE AND WRITE UNIQUE FROM CACHING PORTS
# Every request against every lookup from ports inside and outside the domain, lost sets
# included, and the same tests against the behavioural home, which has no lost sets.
TESTS += tb_top_maint
tb_top_maint.build := large
tb_top_maint.bench := top
tb_top_maint.test := tb_top_maint
tb_top_maint.seeds := 1 2

TESTS += tb_top_maint_small
tb_top_maint_small.build := small
tb_top_maint_small.bench := top
tb_top_maint_small.test := tb_top_maint
tb_top_maint_small.seeds := 1

TESTS += tb_top_maint_ref
tb_top_maint_ref.build := large
tb_top_maint_ref.bench := top_refhome
tb_top_maint_ref.test := tb_top_maint
tb_top_maint_ref.seeds := 1

TESTS += tb_top_wu
tb_top_wu.build := large
tb_top_wu.bench := top
tb_top_wu.test := tb_top_wu
tb_top_wu.seeds := 1 2

TESTS += tb_top_wu_small
tb_top_wu_small.build := small
tb_top_wu_small.bench := top
tb_top_wu_small.test := tb_top_wu
tb_top_wu_small.seeds := 1

TESTS += tb_top_wu_ref
tb_top_wu_ref.build := large
tb_top_wu_ref.bench := top_refhome
tb_top_wu_ref.test := tb_top_wu
tb_top_wu_ref.seeds := 1

# LINK RULES, MEMORY READIES AND ERROR RECORDS
# The link request held low through the exit sweep of a loss in IN and in ENTERING, a
# message in the first and the second cycle of a link, and PORT_STATUS before and after
# the link. The first-cycle test drives the cluster's side of its port itself.
TESTS += tb_top_link_hold
tb_top_link_hold.build := large
tb_top_link_hold.bench := top
tb_top_link_hold.test := tb_top_link_rules
tb_top_link_hold.plusargs := +link_case=hold
tb_top_link_hold.seeds := 1 2

TESTS += tb_top_link_hold_small
tb_top_link_hold_small.build := small
tb_top_link_hold_small.bench := top
tb_top_link_hold_small.test := tb_top_link_rules
tb_top_link_hold_small.plusargs := +link_case=hold
tb_top_link_hold_small.seeds := 1

TESTS += tb_top_link_hold_entering
tb_top_link_hold_entering.build := large
tb_top_link_hold_entering.bench := top
tb_top_link_hold_entering.test := tb_top_link_rules
tb_top_link_hold_entering.plusargs := +link_case=hold_entering
tb_top_link_hold_entering.seeds := 1 2

TESTS += tb_top_link_hold_entering_small
tb_top_link_hold_entering_small.build := small
tb_top_link_hold_entering_small.bench := top
tb_top_link_hold_entering_small.test := tb_top_link_rules
tb_top_link_hold_entering_small.plusargs := +link_case=hold_entering
tb_top_link_hold_entering_small.seeds := 1

TESTS += tb_top_link_first
tb_top_link_first.build := large
tb_top_link_first.bench := top
tb_top_link_first.test := tb_top_link_rules
tb_top_link_first.plusargs := +link_case=first
tb_top_link_first.seeds := 1 2

TESTS += tb_top_link_first_small
tb_top_link_first_small.build := small
tb_top_link_first_small.bench := top
tb_top_link_first_small.test := tb_top_link_rules
tb_top_link_first_small.plusargs := +link_case=first
tb_top_link_first_small.seeds := 1

TESTS += tb_top_port_status
tb_top_port_status.build := large
tb_top_port_status.bench := top
tb_top_port_status.test := tb_top_link_rules
tb_top_port_status.plusargs := +link_case=status
tb_top_port_status.seeds := 1

TESTS += tb_top_port_status_small
tb_top_port_status_small.build := small
tb_top_port_status_small.bench := top
tb_top_port_status_small.test := tb_top_link_rules
tb_top_port_status_small.plusargs := +link_case=status
tb_top_port_status_small.seeds := 1

# Links lost under random traffic while a request of the port waits at a slice input.
# Both fail on every seed (see the known issues of the verification plan), so CI
# leaves them to make test.
TESTS += tb_top_loss_traffic
tb_top_loss_traffic.build := large
tb_top_loss_traffic.bench := top
tb_top_loss_traffic.test := tb_top_loss_traffic
tb_top_loss_traffic.ci_plusargs := +loss_episodes=4
tb_top_loss_traffic.ci := no
tb_top_loss_traffic.seeds := 1 2 3 4
tb_top_loss_traffic.timeout := 1200

TESTS += tb_top_loss_traffic_small
tb_top_loss_traffic_small.build := small
tb_top_loss_traffic_small.bench := top
tb_top_loss_traffic_small.test := tb_top_loss_traffic
tb_top_loss_traffic_small.ci_plusargs := +loss_episodes=4
tb_top_loss_traffic_small.ci := no
tb_top_loss_traffic_small.seeds := 1 2 3 4
tb_top_loss_traffic_small.timeout := 1200

# Memory port readies through a reset from power-up and one in mid-traffic
TESTS += tb_top_mem_ready
tb_top_mem_ready.build := large
tb_top_mem_ready.bench := top
tb_top_mem_ready.test := tb_top_mem_ready
tb_top_mem_ready.seeds := 1 2
tb_top_mem_ready.dut := ihn_top

TESTS += tb_top_mem_ready_small
tb_top_mem_ready_small.build := small
tb_top_mem_ready_small.bench := top
tb_top_mem_ready_small.test := tb_top_mem_ready
tb_top_mem_ready_small.seeds := 1
tb_top_mem_ready_small.dut := ihn_top

# AXI rule breaks of a read and a write in one cycle and in two cycles in a row, and
# the cycle between their records
TESTS += tb_top_axi_pair
tb_top_axi_pair.build := large
tb_top_axi_pair.bench := top
tb_top_axi_pair.test := tb_top_error_records
tb_top_axi_pair.plusargs := +error_case=axi
tb_top_axi_pair.seeds := 1

TESTS += tb_top_axi_pair_small
tb_top_axi_pair_small.build := small
tb_top_axi_pair_small.bench := top
tb_top_axi_pair_small.test := tb_top_error_records
tb_top_axi_pair_small.plusargs := +error_case=axi
tb_top_axi_pair_small.seeds := 1

# A READ_SHARED and a write-back sent with granted set and no credit grant
TESTS += tb_top_resend
tb_top_resend.build := large
tb_top_resend.bench := top
tb_top_resend.test := tb_top_error_records
tb_top_resend.plusargs := +error_case=resend
tb_top_resend.seeds := 1 2

TESTS += tb_top_resend_small
tb_top_resend_small.build := small
tb_top_resend_small.bench := top
tb_top_resend_small.test := tb_top_error_records
tb_top_resend_small.plusargs := +error_case=resend
tb_top_resend_small.seeds := 1

# A refused re-send on a credit grant answered with ERR while a hot set keeps its slice
# busy, the acknowledge dropped 1 to 8 cycles after the ERR (1 to 4 in CI), and the
# reservation back after each round
TESTS += tb_top_giveback_link
tb_top_giveback_link.build := large
tb_top_giveback_link.bench := top
tb_top_giveback_link.test := tb_top_giveback_link
tb_top_giveback_link.seeds := 1 2

TESTS += tb_top_giveback_link_small
tb_top_giveback_link_small.build := small
tb_top_giveback_link_small.bench := top
tb_top_giveback_link_small.test := tb_top_giveback_link
tb_top_giveback_link_small.ci_plusargs := +giveback_last=4
tb_top_giveback_link_small.seeds := 1 2

# Re-sends with granted set that the home answers without a slice: an unmapped opcode and
# an EVICT from outside the domain with no credit grant, a silent EVICT in the domain with
# none and one on the credit grant of a retried READ_ONCE
TESTS += tb_top_resend_refused
tb_top_resend_refused.build := large
tb_top_resend_refused.bench := top
tb_top_resend_refused.test := tb_top_resend_refused
tb_top_resend_refused.seeds := 1

TESTS += tb_top_resend_refused_small
tb_top_resend_refused_small.build := small
tb_top_resend_refused_small.bench := top
tb_top_resend_refused_small.test := tb_top_resend_refused
tb_top_resend_refused_small.seeds := 1

# A write-back's port loses its link at each offset from -2 to 12 cycles around its data
# beats, with the bound checkers on
TESTS += tb_top_loss_wb_sweep
tb_top_loss_wb_sweep.build := large
tb_top_loss_wb_sweep.bench := top
tb_top_loss_wb_sweep.test := tb_top_loss_wb_sweep
tb_top_loss_wb_sweep.seeds := 1 2

TESTS += tb_top_loss_wb_sweep_small
tb_top_loss_wb_sweep_small.build := small
tb_top_loss_wb_sweep_small.bench := top
tb_top_loss_wb_sweep_small.test := tb_top_loss_wb_sweep
tb_top_loss_wb_sweep_small.ci_plusargs := +sweep_first=5 +sweep_last=9
tb_top_loss_wb_sweep_small.seeds := 1 2

# A caching port loses its link 1 to 5 cycles after the first beat of snoop data, write-back
# data, write unique data and atomic data leaves it, and with a snoop answer without data on
# its way. One LINK error per loss, and TAG errors of live ports are still recorded.
TESTS += tb_top_loss_beats
tb_top_loss_beats.build := large
tb_top_loss_beats.bench := top
tb_top_loss_beats.test := tb_top_loss_beats
tb_top_loss_beats.seeds := 1 2

TESTS += tb_top_loss_beats_small
tb_top_loss_beats_small.build := small
tb_top_loss_beats_small.bench := top
tb_top_loss_beats_small.test := tb_top_loss_beats
tb_top_loss_beats_small.ci_plusargs := +last_gap=2
tb_top_loss_beats_small.seeds := 1 2

# Granted re-sends of a port outside the domain that the adapter refuses (OPCODE, DOMAIN
# and ATOMIC through request map changes), once and then once per tracker above the class 0
# floor. The reservation must come back each time.
TESTS += tb_top_give_back
tb_top_give_back.build := large
tb_top_give_back.bench := top
tb_top_give_back.test := tb_top_give_back
tb_top_give_back.seeds := 1 2

TESTS += tb_top_give_back_small
tb_top_give_back_small.build := small
tb_top_give_back_small.bench := top
tb_top_give_back_small.test := tb_top_give_back
tb_top_give_back_small.ci_plusargs := +give_back_rounds=6
tb_top_give_back_small.seeds := 1 2

# Granted re-sends that the home drops for want of a REQ credit, once and then once per
# tracker above the class 0 floor, two with no credit grant held (CREDIT, then RESEND, the
# second read after a clear while other ports keep the slice input busy), one for each
# slice, and one before the port leaves the domain and drops its link (one LINK error).
# The reservation must come back each time.
TESTS += tb_top_credit_give_back
tb_top_credit_give_back.build := large
tb_top_credit_give_back.bench := top
tb_top_credit_give_back.test := tb_top_credit_give_back
tb_top_credit_give_back.seeds := 1 2

TESTS += tb_top_credit_give_back_small
tb_top_credit_give_back_small.build := small
tb_top_credit_give_back_small.bench := top
tb_top_credit_give_back_small.test := tb_top_credit_give_back
tb_top_credit_give_back_small.ci_plusargs := +credit_give_back_rounds=6
tb_top_credit_give_back_small.seeds := 1 2
