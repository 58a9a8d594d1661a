Isonoe-HN verification plan
===========================

We verify the block against the interface specification, at the top level
with every port driven by a model, and unit by unit only where a unit is hard
enough to need its own bench. Expected values come from a reference model
written from the specification by someone who has not read the RTL, never
from the design. Where the model and the RTL disagree, the specification
decides which one is fixed.

Testbench
---------

The top-level testbench ``tb_top`` instantiates ``ihn_top`` of one build and
these components:

* **Reference model**, in C over DPI. It holds the canonical directory, the
  port tables (loaded from the reset values or from the APB writes it sees), a
  golden memory and the lost flags. Requests to one line are served in the
  order in which they reach the filter, which the ports do not show, so the
  model orders them by the first message the home emits for each (AR, SNP, or
  a message to the requester other than RETRY, CREDIT and ERR). A later request to a pending line cannot emit
  anything before the earlier one is released, so that order is the filter
  order. From it the model predicts every grant state, the set of snoops and
  their kinds, every memory write and the final data of every line. Where the
  specification leaves a choice (victim way, arbitration), the model accepts
  any outcome the specification allows.
* **Cluster models**, SystemVerilog classes for a MESI and a MEI cache, one
  per caching port with the type of its reset table. They keep the cluster
  rules of the specification, issue random requests over a configurable line
  pool, evict at random (silently where the port's policy allows), answer
  snoops after a random delay, grant random credit counts from 1 to 31, hold
  ``cl_hn_link_ack`` high for a random time after the link request falls, and
  can be reset or powered off alone.
* **AXI memory model**, one per memory port. It has a fixed-latency mode (100
  cycles, used by the target tests) and a random mode that reorders reads
  across IDs, interleaves their beats, stalls every ready at random and
  injects SLVERR and DECERR on chosen addresses. It checks the AXI rules and
  the memory-port rules of the specification, among them that one line never
  has a read and a write, or two writes, outstanding at once.
* **AXI I/O master models**, one per I/O port, with every burst type, narrow
  sizes, random strobes, exclusives and illegal bursts (planned with the
  bridge).
* **APB driver**, with a register model built from ``include/ihn_regs.h``.
* **Error injection**, through a testbench-only task of the RAM simulation
  models that flips chosen bits of a stored word.

Checkers
~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - checker
     - what it checks
   * - one writer or many readers
     - every cycle, for every line, at most one cluster model holds it in E or
       M, and then no other holds it valid
   * - inclusion
     - every cycle, every valid line of a cluster model has its port's
       presence bit in the filter, read from the way-bank RAM models, except in
       a set whose lost flag is set
   * - write order
     - after the run, a C checker finds for each line one order of its writes
       that explains every read in the recorded trace, as the consistency
       tests in "BlackParrot Deep Dive", page 29 do
   * - reference model
     - every outbound message and memory access against the model's
       prediction, and the final memory image
   * - protocol monitors
     - credits never exceeded on any channel, link and coherence handshakes in
       sequence, every snoop answered once, every data response acknowledged,
       AXI rules at every AXI port, APB rules
   * - bound SVA checkers
     - handshakes, FIFOs and unit invariants in ``dv/checkers``, bound into the
       RTL in every test, among them one filter write per request, the set
       interlock, at most one lookup per cycle per slice, and
       ``hn_mem_r_ready`` and ``hn_mem_b_ready`` high after reset
   * - progress
     - every request finishes within a bound set per test, and the run ends with
       no tracker busy

Tests
-----

Every test is self-checking, runs with the assertions on, on fixed seeds, and
ends with the testbench's pass line. Top-level tests run on both builds, as
``NAME`` (large build) and ``NAME_small`` in ``dv/tests.mk``. Random tests use
backpressure on every channel, random snoop delay and memory reordering unless
a target test needs fixed latency.

Unit tests
~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - content
   * - ``unit_secded``, ``unit_fifo``, ``unit_first_set``, ``unit_rr_arb``,
       ``unit_reset_sync``, ``unit_ram``, ``unit_ram_asap7``
     - library units, the RAM wrapper in flops and on the macro models
   * - ``unit_hazard``
     - CAM and wait chains: chains of three and more, head finishing in the
       link cycle, victim chains, every tracker busy (planned)
   * - ``unit_sf``
     - init, SECDED on every bit of an entry and set-state word, double errors,
       tag compare, victim candidates (planned)
   * - ``unit_arb``
     - reservations, aging, retry and credit grants per class, set interlock
       (planned)
   * - ``unit_cport``
     - credits, link handshake in every order, table maps, protocol checks,
       silent evict (planned)

Top-level tests
~~~~~~~~~~~~~~~

All are planned.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - test
     - content
   * - ``top_smoke_read_wb``
     - reads and write-backs through one slice, from the real adapters to the
       memory model
   * - ``top_link_up``
     - link handshake and credit grants on every port, slow and fast
       acknowledges
   * - ``top_flow_read_shared``
     - every row of the READ_SHARED table, on MESI and MEI requesters
   * - ``top_flow_read_unique``
     - every row of the READ_UNIQUE table
   * - ``top_flow_read_once``
     - READ_ONCE on every lookup kind
   * - ``top_flow_read_nonalloc``
     - shared reads from MEI ports under both ``read_nonalloc`` values
   * - ``top_flow_upgrade``
     - upgrades granted without data and answered with data
   * - ``top_flow_write_back``
     - write-backs, including one lost to a snoop and one cancelled
   * - ``top_flow_evict``
     - evicts, including one that lost a race, and silent evictions
   * - ``top_flow_backinval``
     - victims of every kind (invalid way, no sharer, pseudo-LRU), dirty and
       clean, MESI and MEI holders, all ways locked
   * - ``top_corner_backinval_mei_dirty``
     - back-invalidation of a line dirty in a MEI cluster while a new request
       to it waits
   * - ``top_flow_write_unique``
     - WRITE_FULL and WRITE_PARTIAL from caching ports, on every lookup kind
   * - ``top_flow_atomic``
     - every AMO on 32 and 64 bits, signed and unsigned limits, every lookup
       kind
   * - ``top_flow_maintenance``
     - CLEAN_SHARED, CLEAN_INVALID and MAKE_INVALID on every lookup kind
   * - ``top_flow_io_read``, ``top_flow_io_write``
     - INCR, WRAP and FIXED bursts, every size, random strobes, ID order
   * - ``top_io_axi_rules``
     - exclusives, illegal bursts, memory errors at an I/O port
   * - ``top_corner_io_partial_dirty``
     - a partial I/O write to a line dirty in a cluster
   * - ``top_retry_credit``
     - every class retried and granted, re-sends never retried, RESEND errors
   * - ``top_qos_reserve_aging``
     - reservations and aging under load, ``QOS_RESERVE`` written under traffic
   * - ``top_coh_entry_exit``
     - entry and exit on every port, exit with snoops in flight, table writes
       refused in the domain
   * - ``top_exit_sweep``
     - presence bits cleared on exit, exit errors and silent ports
   * - ``top_reset_home_mid_traffic``
     - reset of the home in mid-traffic, with credits held and dirty lines in
       every cluster
   * - ``top_reset_cluster_alone``
     - reset and power-off of one cluster while the others run
   * - ``top_reset_first_cycle``
     - an access in the first cycle allowed after each reset ends, on every
       kind of port
   * - ``top_err_ce``, ``top_err_ue``, ``top_err_mem``
     - injected filter errors in ways and set-state words, memory error
       responses, the records and interrupts
   * - ``top_err_protocol``
     - every protocol error kind and its outcome
   * - ``top_regs_access``
     - reset values, every register and field, every PSLVERR cause, counters,
       interrupt
   * - ``top_regs_debug_read``
     - debug read of entries and set-state words, lost-flag clear
   * - ``top_rand_mixed``
     - random traffic from every port over 4,096 lines, both table policies,
       silent evictions on and off
   * - ``top_rand_lost``
     - random traffic with uncorrectable errors injected, and rebuild by
       software
   * - ``top_rand_reset``
     - random traffic with resets of the home and of single clusters
   * - ``top_lat_miss``, ``top_lat_owned``, ``top_saturation``,
       ``top_stream_bw``
     - the targets, see below
   * - ``top_dr01_wait_chain``, ``top_dr01_head_done_at_link``,
       ``top_dr01_victim_chain``, ``top_dr02_home_reset_traffic``,
       ``top_dr03_lost_flag``, ``top_dr04_lost_broadcast_victim``,
       ``top_dr07_upgrade_race``, ``top_dr07_upgrade_vs_backinval``,
       ``top_dr07_upgrade_vs_mei_read``, ``top_dr07_upgrade_vs_io_write``,
       ``top_dr08_io_crossed_writes``, ``top_dr09_exit_left_line``,
       ``top_dr09_exit_silent``
     - the failing cases of the design review, one each
   * - ``top_r2c1_lost_writeback``, ``top_r2c2_lost_upgrade``,
       ``top_r2c3_cluster_reset``, ``top_r2c4_slow_link_ack``,
       ``top_r2c5_io_same_id_reads``, ``top_r2c6_slow_port_stream``
     - the failing cases of the second review, one each

Every counterexample found by ``make model`` becomes a directed test named
``top_model_`` and the property it broke.

Cover points
~~~~~~~~~~~~

* every row of every flow table, for a MESI and a MEI requester
* every canonical snoop sent to a MESI and a MEI port, with every answer
  (no line, clean data, dirty data, kept)
* upgrade answered by GRANT and by data
* write-back with ``cancel`` 0 and 1, as owner, after a lost race and in a lost
  set
* victim taken as an invalid way, as a way with no sharer in the domain, and
  by pseudo-LRU, and all 16 ways locked
* wait chains of length 1, 2 and 3 or more, a head finishing in the link cycle
* RETRY and CREDIT for every class on every slice, aging promotion, a
  reservation reached
* every protocol error kind, CE and UE in a way and in a set-state word
* lost set hit, lost set miss with and without a dirty owner, lost flag
  cleared
* link brought down and up on every port, coherence entry and exit, an exit
  with snoops in flight
* read data of two IDs reordered and interleaved at a memory port, memory
  error on R and on B
* an outbound data queue full while R data for that port arrives
* every PSLVERR cause of the register block

Targets and how they are measured
---------------------------------

The targets are measured by tests in ``make test``. Each prints its figure in
its log, and fails if the target is missed.

.. list-table::
   :header-rows: 1
   :widths: 25 20 40 15

   * - target
     - test
     - measurement
     - result
   * - unloaded miss: slice accept to AR valid at most 6 cycles
     - ``top_lat_miss``
     - one read at a time to lines no cache holds, cycles from the handshake
       at the slice's request input to ``hn_mem_ar_valid``
     - not run
   * - owned read: slice accept to snoop at most 6 cycles
     - ``top_lat_owned``
     - one read at a time to lines owned by another cluster, cycles from the
       same handshake to ``hn_cl_snp_valid`` at the owner
     - not run
   * - highest class waits at most 32 cycles for a tracker, any request at
       most 128
     - ``top_saturation``
     - all ports, random traffic over 4,096 lines, memory latency fixed at 100
       cycles, 32 requests outstanding per port, so the block holds its 256
       transactions. The wait of a request runs from its first arrival at the
       slice, retries included, to its tracker allocation. The test reports the
       maximum per class
     - not run
   * - streaming reads at 90% of the slices' AXI read bandwidth
     - ``top_stream_bw``
     - four caching ports each read distinct lines with up to 64 outstanding,
       memory latency 100 cycles. R beats per cycle per slice over a window
       after warm-up, against 1.0. An assertion checks one filter lookup per
       cycle per slice at most
     - not run
   * - 575 MHz at the slow and fast corners
     - ``make synth``, ``make pnr``
     - worst setup and hold slack
     - not run

Other targets
-------------

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - make target
     - what it does
     - status
   * - ``lint``
     - Verilator ``-Wall`` and slang on each build, every waiver with a reason
     - in CI
   * - ``test``
     - every test above
     - in CI, top-level tests not written yet
   * - ``elab``
     - synthesis lint with chip rules: no latch, combinational loop, undriven
       or multiply driven net
     - in CI
   * - ``model``
     - the Murphi message model and pipeline model, with rumur, outside CI
     - not run for this plan
   * - ``coverage``
     - Verilator line and branch coverage of the tests, 90% with every
       exclusion reasoned, and the cover points above
     - not built
   * - ``formal``
     - SymbiYosys proofs at small sizes: one writer or many readers, nothing
       lost or duplicated in the credit links and FIFOs, order of one line's
       requests, progress within a bound. Each property also runs as
       concurrent SVA in the simulator
     - not built
   * - ``mutants``
     - 30 one-line RTL faults drawn once across the units, each run against the
       test that should catch it
     - not built
   * - ``synth``, ``pnr``
     - full-size synthesis and timing, place and route at the ASAP7 corners,
       equivalence of the routed netlist, gate-level test
     - not built

Known issues
------------

* The I/O bridge is not built. Every I/O port holds its ready signals low.
* Atomics are not built (the far-atomic ALU and the atomic flow).
* The maintenance flows (CLEAN_SHARED, CLEAN_INVALID, MAKE_INVALID) are not
  built.
* The exit sweep is not built. Exit only masks the port out of the domain and
  waits for its trackers. The forced completion after a link lost in the
  domain waits for the same work.
* The coverage, formal and mutant targets are not built.
* Place and route (``make pnr``) has not been set up.
* No top-level test has been written yet, so no target has been measured.
