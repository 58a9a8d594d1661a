Isonoe-HN verification plan
===========================

We verify the block against the interface specification at the top level, with
every caching port driven by a cluster model and every memory port by a memory
model, and unit by unit where a unit is hard enough to need its own bench.
Expected values come from the C reference model, from the models of the unit
benches or from a behavioural home, never from the design. Where a model and
the RTL disagree, the specification decides which one is fixed.

Every test is listed in ``dv/tests.mk`` with its build, top module, sources and
seeds, and ``make test`` runs every seed of every test. ``make ci`` runs the
first seed of every test, and no run of a test marked ``NAME.ci := no`` (the
caching-only saturation test), so that CI stays within its time on two cores.
A directed top-level test that has a small-build twin (``NAME_small``) runs
in CI on the small build only, and its large-build run is left to ``make
test``. The large build's smoke, reset, one-cycle reset and random tests
(``CI_LARGE_TESTS`` in ``dv/tests.mk``) and its tests without a twin stay in
CI, so that CI still drives every port, slice and I/O bridge of the large
build. ``make coverage`` measures both builds, and CI's coverage run
measures the small build only (see Cost of CI).
CI runs the random tests (``tb_top_random`` and its variants and self-tests)
with 1,500 cycles of traffic in each of their four phases, set by
``NAME.ci_plusargs`` in ``dv/tests.mk``, and ``make test`` runs them at their
full 6,000 cycles a phase. The other seeds, eight of each random test among
them, run only under ``make test``, and CI's summary counts them. In the team
simulator the top-level tests of one bench, build, seed and random start
state are compiled once and run as one batch (``TEST_BATCH=no`` compiles
each run on its own, as a single run and the mutants always do). The processor time
of CI is given under Cost of CI below. A run passes when the
simulator exits cleanly and the testbench has printed ``TEST PASSED``. The
bound checkers of ``dv/checkers`` are compiled into every test. A test that
names a module in ``NAME.dut`` starts that module from a random state drawn
from the seed. ``SIM=verilator`` runs the same tests in
Verilator, from a random start state of the whole design. Each unit test is
then a Verilator build of its own, and each bench of the top-level tests is
one build per design build, so a full ``make test SIM=verilator`` builds the
top level five times (the plain bench and the behavioural home on both
builds, and the I/O self-test on the large build) before any run.
``VERILATOR_BUILD_JOBS`` sets how many C++ files of a build compile at once
(1 by default), and ``VERILATOR_BUILD_OPT`` their optimization in place of
Verilator's own.

A test that measures a target reports a miss with the harness task
``miss_target``, which is counted apart from the errors and raises none. At
its end the harness prints one closing line:

.. list-table::
   :header-rows: 1
   :widths: 34 30 36

   * - closing line
     - printed when
     - result word of a run that exits cleanly
   * - ``TEST PASSED``
     - no error and no missed target
     - ``pass``
   * - ``TEST MISSED ITS TARGET ONLY``
     - one or more missed targets and no error
     - ``missed``
   * - ``TEST FAILED``
     - one or more errors of the testbench or the reference model
     - ``fail`` (the run stops with ``$fatal``)

Any other run is ``fail``, and a run stopped at its time limit is
``timeout``. A failed assertion, an ``$error`` outside the harness's count
or a watchdog expiry ends the run with a non-zero exit, so it is ``fail``
whatever closing line was printed. A test marked ``NAME.known`` in
``dv/tests.mk`` misses a target that stands in the known issues. Only its
``missed`` runs are counted as known issues, on the line of the summary
before its closing line, and do not fail ``make test``. Every other result
of a marked test fails, as does a ``missed`` run of a test that is not
marked. A marked test that passes is reported as a known issue that now
passes, so that its mark can be removed. The closing line of the summary,
``N passed, N failed`` (with ``N skipped`` where builds are left out),
counts every run that fails CI.

Cost of CI
----------

The aim is 150 minutes of processor time for the whole of ``.ci/run``, and
the limit is 120 minutes on the clock on a machine of 2 cores. ``.ci/run``
runs the targets of ``make ci`` one at a time and writes each target's time
on the clock and its user and system time to ``build/ci_times.txt``.

Two rules keep CI within that time. A directed top-level test that has a
small-build twin runs in CI on the small build only, and CI measures
coverage on the small build only, because the large build's coverage bench
alone took 51.6 minutes of processor time to build. ``make test`` and
``make coverage`` still run both builds.

A clean-clone ``.ci/run`` of commit 1b9f3aa was run on 2 cores (held to two
processors with ``taskset -c 0,1``, so that ``nproc`` gives 2, empty HOME),
while layout and synthesis runs used the machine's other cores for part of
its time, and passed:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - target
     - processor time
     - on the clock, 2 cores
   * - ``lint``
     - 3.6 minutes
     - 3.5 minutes
   * - ``test``, 122 runs, 234 left to ``make test``
     - 44.0 minutes
     - 22.8 minutes
   * - ``elab``
     - 0.3 minutes
     - 0.3 minutes
   * - ``mutants``, 49 rows
     - 14.8 minutes
     - 7.4 minutes
   * - ``coverage``, small build
     - 13.5 minutes
     - 7.8 minutes
   * - ``formal``, 21 tasks
     - 5.6 minutes
     - 3.1 minutes
   * - ``.ci/run`` in all
     - 81.8 minutes
     - 44.9 minutes

The test target's 122 runs are 119 passes and 3 runs of tests marked known
that missed only their targets (``tb_top_saturation``,
``tb_top_streaming`` and ``tb_top_io_ids_small``). The same targets took
125.1 minutes of processor time in an earlier run of this kind, of commit
e572be7 with 120 test runs, while a second clean-clone run used the other
cores. How much of the difference comes from the jobs beside each run was
not measured.


Testbench
---------

The top-level harness is the module ``tb_top`` (``dv/tb/tb_top.sv``, sources
in ``dv/tb/tb_top.f``). Each top-level test is a module in ``dv/tests`` that
sets the knobs of ``ihn_tb_pkg`` and runs the tasks of the harness (reset,
link wait, APB access, quiet points, filter checks, exit and the final memory
check). Every test module of a bench is compiled beside one instance of the
harness, in a top module ``tb_run`` that make writes, and the plusarg
``+test=NAME`` selects the one that runs, while the others keep every process idle.
The variants of a test are plusargs (``+random_io``, ``+random_noncaching``,
``+saturation_caching``). The benches differ only in defines: the plain one,
the behavioural home (``IHN_TB_REFHOME``) and the I/O self-test
(``IHN_TB_IO_SELFTEST``). The form of a test module is given at the head of
``dv/tests.mk``. A test that drives a caching port itself (the last one unless
it names another), in place of its cluster model, instantiates
``ihn_tb_driven_port`` (``dv/tb``) with its own selected flag, so only the
selected test forces that port. The module keeps the port's credits and the
answers it receives, can hold back the port's RSP credits and send a burst
whose last request goes without a REQ credit, and holds the filler traffic and
admission check of the slice behind it. It also brings the port's link up,
moves the port into or out of the domain and checks the port's error record.
The give-back tests share ``ihn_tb_slice_filler`` (``dv/tb``). Its class 3
reads from a filler port hold trackers of a slice while the slice's memory
holds back their data, and it checks that a class 0 read of the filler takes a
tracker. The harness holds these components:

* **Reference model**, in C over DPI (``dv/model/ihn_tb_model.c``). It holds
  the canonical entry of every line of the test's pool, the port tables (the
  reset values, and the APB writes that the tests mirror into it), the domain,
  the lost flags and the history of values written to each line. It serializes
  a request at the first answer to its requester (data, dataless grant,
  go-ahead or completion). From the flow tables of the specification it
  predicts the answer, the grant state through the grant map, the snoop of
  every target through the snoop map and the new entry. Where the order is
  open (an EVICT that has completed but is not yet placed, a port entering or
  leaving the domain), it tries every placement and accepts one that matches.
  How it ties snoops to their requests is described below. Victim choice and
  arbitration are not predicted. The model does not see memory reads.
* **Cluster models**, the module ``ihn_tb_cluster``, one instance per caching
  port, MESI or MEI as the port's reset table gives. Each keeps a line state
  (I, S, E, M, or dirty in the write-back buffer) per pool line and follows the
  cluster rules of the specification. It answers snoops from its present state
  after a random delay, whatever its own requests are doing, and cancels a
  pending write-back whose line a snoop takes. It issues random requests over
  the pool, with a share of hot lines that every cluster uses, a random QoS
  class and a per-port limit on requests outstanding. With
  ``cfg_noncaching`` set it also sends WRITE_FULL, WRITE_PARTIAL (random byte
  enables), ATOMIC (random operation, width, offset and operand) and the three
  maintenance requests to lines it does not hold. It stores to and loads
  from the lines it holds and evicts at random, silently where the port's
  policy and the test allow it. Tests also queue directed operations, hold a
  port's requests back, keep random requests to the first lines of the pool
  (``cfg_random_lines``), or stream READ_ONCE reads over a range of pool lines
  in turn. A retried request is kept and re-sent with ``granted`` set on its
  CREDIT. The model grants the home its buffer depths in credits (4 snoop, 4
  response and 8 data by default) and returns each credit after a random
  delay, with an optional least gap between data credits. It raises ``cl_hn_link_ack`` 0 to 5
  cycles after the link request, drops all it holds when the request falls,
  and powers off alone when a test asks, outside the domain with nothing
  outstanding. To leave the domain it cleans its cache before it lowers its
  coherence request. A test can also make it drop its acknowledge at once with
  work outstanding (link loss), and queue single data beats with home tags
  that expect nothing from it (stray beats). A port that drops its link
  holding dirty lines hands them to the reference model as lost, so their
  readers may see any value written so far until the next quiet point starts
  a new epoch of the line.
* **AXI memory models**, the module ``ihn_tb_mem``, one per slice, with one
  memory image shared by all. Every read returns after a fixed latency (100
  cycles unless a test sets another). Among the reads whose latency is over,
  the model picks one at random, keeping the order of one ID, and interleaves
  the beats of different IDs. AR, AW and W ready are random (70 % by default,
  always high in the target tests). Lines that a test names are answered with
  SLVERR on R and B. The model is reset with the block and drops what is in
  flight.
* **APB driver**, tasks of ``tb_top`` with the register offsets as local
  parameters. It is not built from ``include/ihn_regs.h``.
* **Filter access**. The inclusion and entry checks read the filter through
  the APB debug read (``DBG_CTRL``, ``DBG_ENTRY``, ``DBG_SETSTATE``) at quiet
  points. Error injection and the way lookups of the lost-set tests use a RAM
  backdoor. Stored words are read from the flop arrays of the RAM wrappers,
  and a word is written by forcing a RAM's write port for one cycle at a quiet
  point. The filter RAMs register their write inputs, so such a word lands one
  cycle after the forced cycle. The backdoor exists only with the RAMs in
  flops.
* **Behavioural home**, the module ``ihn_tb_refhome``, written from the
  specification with 6 trackers per slice and 4 ways per set. It replaces
  ``ihn_top`` in the self-tests, which run the random, exit and self-owned
  READ_ONCE tests against it, so the testbench is checked against a second
  home written from the specification. Its exit sweep runs in the cycle of the
  exit request and records exit errors, and it reports that sweep and the
  cycle in which each of its trackers finishes as the monitors below do. It
  has no forced completion and no check of stray beats, so the link-loss and
  stray-beat tests have no self-test.
* **Slice monitors**, bound into every slice. ``ihn_tb_slice_mon`` records the
  cycle in which each line request is accepted at the slice's request input,
  for the latency limits and the exit tests. ``ihn_tb_incl_mon`` sits on the
  filter's write port and checks inclusion at every filter write (see
  below). ``ihn_tb_sweep_mon`` records the exit sweep of each port at the
  filter: the cycle its sweep bit rises, every set that a sweep operation
  passes in s5, and the first and last such operation. ``ihn_tb_tracker_mon``
  records the cycle in which each tracker becomes free. The exit tests take
  the sweep's end and the tracker finish of the specification's exit bound
  from these two.

* **I/O master models**, the module ``ihn_tb_io``, one per I/O port. Each
  issues random INCR, WRAP and FIXED bursts of every legal length and size,
  narrow and unaligned, with random strobes, several IDs, QoS classes and
  random delays before every AW, W and AR valid and on RREADY and BREADY. W
  beats go out in AW order and may run ahead of their AW. Optional knobs add
  illegal bursts (``AxSIZE`` above 5, INCR over 4 KiB, bad WRAP, FIXED over 16
  beats) and exclusive accesses. Others limit the reads and writes
  outstanding together and make every random burst one line of two full
  beats, as the saturation test does. Tests also queue directed bursts. The
  master tells the reference model of one line request per line that a burst
  touches, so a FIXED burst is one request. The master
  shares the home's reset and drops what it has in flight.
* **I/O data**. Each line request of an I/O write writes its own value, whose
  bytes are a hash of a fresh id, the line and the byte offset. The reference
  model (``dv/model/ihn_tb_io_model.c``) keeps every write of a line with its
  byte mask and resolves each byte that a read returns to the write that made
  it. A line value that merges several writes gets an id of its own (bit 31
  set), so the cluster and memory models carry it like any other value. Such
  merged values are accepted only on lines that an I/O port wrote.
* **I/O self-test slave**, the module ``ihn_tb_io_slave``, a behavioural AXI4
  slave on the memory image that replaces the home's I/O ports in
  ``tb_top_io_selftest``, so the masters and the byte-level checks are tried
  without the bridge.

Data carries its own identity. Every 64-bit word of a line holds the value's id,
its word index and the line, so a mixed, stale or misplaced line is seen by the
cluster model that receives it and by the memory model that stores it. A merged
or atomic result is no such pattern. The model keeps its image, and a cluster
that holds one sends that image in its snoop and write-back data.

Snoops and their requests
~~~~~~~~~~~~~~~~~~~~~~~~~

The reference model sees a snoop when the cluster answers it. It ties snoops
to requests by home tag and line, from these facts of the specification: a
request's answer is sent only after its snoops are answered, a line stays
pending until its request has its comp-ack and every snoop answered, and a
home tag can name a new request before the previous request under it has its
COMP_ACK, but a port never owes two COMP_ACKs under one home tag. Home tags
are reused, so a home tag alone does not name a request, and the answers of
two requests under one home tag can reach the model in either order.

* The snoops that carry a caching request's home tag and line are its own.
  Where two of them reached one port, the request owns the later one, because
  every snoop of the line answered before the answer belongs to the request
  or to an earlier request of the line. A snoop answered before the request
  was last sent is never its own, because a retried request is looked up
  only after its re-send. Such a snoop is offered to the I/O requests of the
  line first, and is otherwise placed ahead of the request as an earlier
  request's (a maintenance request, a dropped request or a
  back-invalidation). The model prints the count of such snoops (7 in
  ``tb_top_io_coherent_small`` seed 1).
* A snoop of a home tag to the line of a caching request that was sent before
  the snoop and is not answered yet is left to that request, which is the
  request open for snoops under the tag. Answers under the tag that reach the
  model first do not claim it, because their requests are older and take no
  more snoops once their tracker has moved on.
* Snoops of a home tag to another line are back-invalidations, checked
  against that line's entry. One that is found before its tracker's request
  is answered is checked against that request's set when it is.
* A maintenance request ends with COMP, which carries no home tag. It is
  placed in the line's order with the snoops of one home tag to its line that
  match it, answered after it was last sent, as soon as a later request to
  the line is answered, or else at its COMP. At the COMP, snoops whose home
  tag has answered another request since are tried first, because they cannot
  belong to a caching request still waiting for its answer.
* The line requests of the I/O bridges are seen at no port, so the I/O master
  models name each one to the model when its burst is accepted (READ_ONCE, or
  WRITE_FULL or WRITE_PARTIAL by its byte mask) and again when the burst is
  answered. A snoop whose home tag no I/O request holds, to a line with an
  I/O request that is not yet placed, belongs to the oldest such request
  whose flow row sends that snoop kind to that port and whose burst was
  accepted before the snoop was answered and not answered before it. A snoop
  answered before a burst was accepted is never that burst's, because the
  bridge sends no line request before it has the burst's address. The request is placed in the line's order when
  the snoops of its row are in, after the requests that own the snoops of
  its line answered before its first one, and the snoops are checked against
  that row. Snoops that waited for a caching request's answer are handed to
  the I/O requests in the order in which they were answered, so those
  earlier requests are already known when one is placed. An I/O request
  that still lacks a snoop of its row stays open on its tracker when an
  older request under its home tag is answered, or when a snoop of the
  tracker answered before its first one is handed on, because a tracker
  moves on only once every snoop of its request is answered.
* Snoops that a caching request of the same line and home tag could also own
  are its own when its row matches them, unless a later snoop of that home
  tag and line reached the same port, in which case the I/O request went
  first.
* An I/O request that got no snoop passes at its answer if the line's entry
  needed none at some time while it was outstanding, but not while a snoop of
  its line that its row could send still waits for a caching request's
  answer. A holder whose EVICT of the line has been sent and is not yet
  placed counts as one the entry may already lack, because the order of an
  EVICT and the requests around it is free until it is placed.
* A request that its port had sent when the port's link fell is kept until
  the next quiet point. The snoops of one home tag to its line that are
  answered after it was last sent and before its port's link is up again,
  by a tracker of the line's slice, are its own when they match its row on
  the present entry exactly. The entry then takes the row's write without
  the dropped port, because the exit sweep of the loss came after the
  lookup. Every snoop of such a request is answered before the link comes
  up again, since the home holds the link down while a tracker still owes
  the port an answer. Snoops that also fit a back-invalidation of the entry
  are checked as one only where a request of their tracker just before or
  after them lies in the line's set, and are otherwise the dropped
  request's. The rows whose snoops look alike (SNP_INVALID to every sharer,
  SNP_UNIQUE to the owner, or the invalidation of an MEI owner) leave the
  requester as the only holder or no holder at all, so with the dropped
  port swept both leave the entry invalid.
* Requests of one line and kind cannot be told apart at the ports, and two
  bridges serve theirs in any order. A request answered without snoops
  therefore takes over the snoops of another that is still outstanding and
  was outstanding when they were answered, unless only the answered one could
  have needed none. The other must then find snoops of its own.

Checks of the harness
~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 26 22 52

   * - check
     - when
     - what
   * - one writer or many readers
     - every cycle
     - over the cluster models, on every line whose state changed in the
       cycle: at most one holds it in E, M or the write-back buffer, and then
       no other holds it
   * - reference model
     - at every event
     - every answer, grant state, snoop set and snoop kind against the
       prediction, and the data value (the latest write for a grant that keeps
       the line, a value written since the request for grant I). Dirty snoop
       data and uncancelled write-back data must reach memory, and every memory
       write must be one of them. Dirty snoop data of a WRITE_PARTIAL or an
       ATOMIC must reach memory inside the merged line and never on its own
   * - quiet point
     - when a test calls ``quiesce``
     - every pending dirty value has reached memory and no request is
       outstanding in the model, within the test's time limit
   * - inclusion and entry
     - at quiet points, on lines the test names or samples
     - all 16 ways of the line's set read by APB debug read. At most one valid
       entry, every cluster that holds the line has its presence bit, and
       state and presence equal the model's
   * - inclusion at filter writes
     - every filter write of a request's own line
     - every cluster that holds the line has its presence bit, or lets the
       line go (to I) within ``cfg_inclusion_limit`` cycles (4,000 by
       default), as a holder does that the write's snoops or its own
       write-back remove
   * - inclusion of every held line
     - at every quiet point
     - every line that a cluster holds has a valid entry with the holder's bit
       (read from the filter RAMs, or from the behavioural home's directory),
       except in a lost set
   * - write order
     - at the final memory check and at each home reset
     - for each line, a C checker finds one order of its writes that explains
       every read on the recorded trace and the final memory value, as the
       consistency tests in "BlackParrot Deep Dive", page 29 do. On a
       line that an I/O port read or wrote the order is found byte by byte: a
       write seen at one byte of a read comes before the write seen at each
       other byte it covers, every agent's view of a byte never goes back (an
       agent is a cluster, the writes of one I/O port, or the reads of one I/O
       port and ID), and memory ends with the last write of each byte
   * - I/O read data
     - at the last beat of every I/O read
     - each line request's bytes come from writes to that line, byte lanes as
       AXI assigns them to the beat addresses
   * - I/O ports
     - every cycle
     - nothing moves in reset, ready and valid low until init can have ended,
       R and B payload stable while valid waits, RLAST on the last beat only,
       no R or B for an ID with nothing outstanding, no B before the last W
       beat, R of another ID only after a beat that leaves its line (never
       inside a FIXED burst or one that breaks the rules), RRESP and BRESP as
       predicted (SLVERR for an illegal burst and on the beats of a line that
       memory answers with SLVERR, OKAY for exclusives and everything else)
   * - final memory
     - after every cluster has left the domain
     - every pool line holds an intact value, and it is the last write
   * - reset and port rules
     - every cycle
     - no caching or memory port moves and ``hn_apb_pready`` stays low while
       the block is in reset, ``hn_mem_r_ready`` and
       ``hn_mem_b_ready`` are high from the third cycle after reset, and no
       link request rises before init can have ended
   * - cluster side
     - every cycle
     - no message without a credit or while the link is down, no more than 8
       credits granted on a channel, link and coherence handshakes in order,
       dataless grants only to upgrades of S lines, go-aheads only to
       write-backs, RETRY never for a re-send or twice, with the right class
       and slice, both beats with one state and home tag
   * - memory side
     - every handshake
     - one-line INCR bursts of two 32-byte beats to the line's own slice,
       payload stable while valid waits, WLAST on the second beat, no read of
       a line whose write awaits B, no second write before B, no write while
       a read of the line is in flight
   * - read after snoops
     - every cycle, where the test enables it
     - no memory read of a line while a snoop to it that may return data is
       unanswered (the lost-set tests)
   * - registers
     - where the test calls them
     - table registers against the model, no protocol error recorded, and the
       slice AR and AW counters and port retry counters against the counts
       seen at the ports
   * - watchdog
     - every cycle
     - the test ends within its cycle limit, or its outstanding work is
       printed and it fails

Checkers
~~~~~~~~

The bound checkers hold the concurrent assertions of every unit built so far.
They are compiled into every test, top level and unit alike.

Every check is off while its unit's reset is low. A check that compares with
an earlier sample reads ``ihn_reset_age``, the count of sampled edges since
the first one of the latest reset, and looks N samples back only while that
count is N or more. Samples taken in reset count, because they hold reset
values. Where the earlier sample is the cause of an event, such as a beat at
the trackers' check or an ALU result, the event must not come before the
count reaches N, because the reset dropped its cause. Checker registers that
hold earlier samples clear in reset, or are read only under a flag that does.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - checker
     - what it checks
   * - ``ihn_arb_chk``
     - stable port requests, one pipe operation per cycle per slice (one
       filter lookup), the set interlock against s1 to s5, register
       operations kept out of the sweep's next two sets, allocation of free
       trackers only, RETRY, a granted re-send never retried, a RESEND error
       exactly in the cycle after a winner with ``granted`` set is retried,
       a waiting request withdrawn only in a cycle in which its port is
       dropped, no tracker both free and ack-only, every reservation backed by a free or ack-only
       tracker, and a new request allocated only with a free tracker left for
       every reservation, a give-back with ``granted`` set, on the granted
       path only with a reservation, never given a tracker or a RETRY. The
       progress properties of the arbiter's proof
       (see Formal proofs)
   * - ``ihn_arb_credit_chk``
     - retry and reservation counts and their total, credit grants, a
       reservation used only by a re-send of its own port and class
   * - ``ihn_hazard_chk``
     - allocation and release of allocated entries only, victim ownership and
       sets, one tail per line, every waiting entry in a chain, at most one
       tail at a link, wake-ups of allocated entries only
   * - ``ihn_sf_chk``
     - init, no two operations of one set in s1 to s6 (s6 being the RAM
       write), a consistent corrected view of the set, no duplicate tag, one
       hit at most, victim choice among unlocked ways, a hit writes its own
       way and a miss the victim, one filter write per transaction, error
       reports only with an operation in s5
   * - ``ihn_decide_chk``
     - known outputs, snoop targets exclude the requester (but for the
       self-owned read once, which snoops the requester alone with SNP_CLEAN)
       and stay in the domain, no memory read beside a snoop that may return
       data, entries written as granted into the hit way or the victim, unique grants
       invalidate every other holder (all of the domain in a lost-set miss),
       shared grants downgrade an owner
   * - ``ihn_tracker_chk``
     - two running flows never own one line, one data transfer into a line
       buffer at a time, grants and sends only after their snoops, memory read
       only after the snoops that may return data, response queue room, GO
       only after every snoop and for an atomic only after its old line has
       left, the write mode with its GO, no memory write while write data is
       due, COMP only after the last write response, write data due keeps its
       requester busy, a beat passed only when offered
   * - ``ihn_snoop_chk``
     - one snoop per tracker, targets in the domain, multicast sent whole,
       queues never overflow, completion after every answer, a port whose
       link is down answered for within a cycle, data owed only by a port
       that answered
   * - ``ihn_dp_inbound_chk``
     - every beat checked four cycles after it enters the slice and none
       sooner after a reset, inbound beats reported only after their check,
       refused beats dropped, the event's one-hot of its tracker equal to
       its index, the ALU result in step, write modes
   * - ``ihn_dp_outbound_chk``
     - sends accepted, outbound queue room, the two beats of a line queued in
       order with nothing between them, stable data while valid waits, one
       source per outbound queue per cycle, a forward only after its check
       and with beat 1 of its tracker in the next cycle
   * - ``ihn_slice_fwd_chk``
     - a forward ends with the read done and no error, the tracker offered
       it, and the line is not sent again from the buffer
   * - ``ihn_memif_chk``
     - AR, AW and W stable while waiting, one read per tracker, read data
       expected, one-line bursts, write queue room, ``hn_mem_r_ready`` and
       ``hn_mem_b_ready`` low in reset and never low after it, a forwardable
       pair followed at once by its beat 1
   * - ``ihn_cport_chk``, ``ihn_cport_rx_chk``, ``ihn_cport_tx_chk``
     - link handshake, nothing moves while the link is down, a message in the
       first cycle of the link checked as a message without credit on its own
       channel, no credit error outside the link, translation, every receive
       buffer slot accounted for, send credits never exceeded, the owed
       give-back counts stepping by their drops and takes and clear while the
       link is down, the count flops themselves clear from the second cycle
       with the LINK_UP flop clear (``a_owed_flops_clear``), the offer only
       with the link up, with every field of an owed give-back (``size`` and
       ``amo`` included), in round robin over slices and classes, and with the
       buffer head held behind it, and the owed give-back left out of the
       request count and of the local give-back checks
   * - ``ihn_xbar_chk``
     - nothing lost, duplicated or reordered on any path, each port link
       holds one message at most until taken, two requests at most per port
       and slice, each offered to its slice while it waits, two data beats
       at most per port and slice besides the slice's merge register
   * - ``ihn_iobridge_chk``, ``ihn_iobridge_rd_chk``, ``ihn_iobridge_wr_chk``,
       ``ihn_iobridge_issue_chk``
     - R, B, line requests and write data stable while waiting, ready low in
       init, RLAST on the burst's own length and R bursts of one ID in AR
       order, never two writes to one line in flight, a
       write request only with its line closed in a data slot, a closing beat
       only with a free data slot and entry, data only into allocated read
       slots, R only from a complete line, at most one tail per key, a
       line issued only when it is not waiting, a slot waiting only after
       its key compare, a burst number in the split
       queue naming a live burst that is not yet split, a park only before a
       line is sent, a burst that starts or resumes on R the oldest of
       its ID (and of all bursts while it is still being split), a free
       write entry for the line in the close stage, the count of free write
       entries equal to the free flags, the room flag only with a free
       entry, and every flag of the read burst table clear in the first
       cycle out of reset
   * - ``ihn_iobridge_wr_burst_chk``
     - a free write burst slot of the I/O bridge counts no line requests
   * - ``ihn_arb_pool_chk``
     - every admission limit of the tracker pool within its sum, the
       reserves of three classes of at most the largest count plus a take of
       at most 3
   * - ``ihn_regs_chk``, ``ihn_regs_port_chk``
     - APB protocol, interrupt, slice handshakes, tables frozen and never
       written in the domain, coherence handshake states, a link lost in the
       domain held from the cycle in which the register block sees the fall
   * - ``ihn_fifo_chk``, ``ihn_rr_arb_chk``, ``ihn_ram_1r1w_chk``
     - FIFO handshakes, flags and count, a one-hot grant of a requester only,
       RAM addresses in range

Tests
-----

Unit tests
~~~~~~~~~~

A name with ``(_small)`` runs on both builds.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - content
   * - ``unit_secded``
     - encoder and decoder at 16 and 32 data bits against a textbook Hamming
       reference, clean words, every single and double flip, triple flips
   * - ``unit_fifo``
     - flop FIFO at depths 1 to 5, random handshakes, reset in mid-traffic
   * - ``unit_first_set``
     - priority encoder at widths 1, 2, 7, 8 and 33
   * - ``unit_rr_arb``
     - round-robin arbiter at 1, 2, 3, 5 and 8 requesters against a pointer
       model
   * - ``unit_reset_sync``
     - immediate assertion and release on the second edge, 200 pulses
   * - ``unit_ram``
     - RAM wrapper at nine sizes, in flops. Three of them register their
       inputs (read and write, or read alone), and the reference model
       delays its own inputs to match
   * - ``unit_ram_asap7``
     - the same sizes on the macro models, where the tiling chosen must also
       be the least-area one
   * - ``unit_sf_smoke(_small)``
     - snoop filter pipeline: init, allocation into invalid ways, hits,
       pseudo-LRU, locked ways, ways with no sharer in the domain,
       back-to-back operations, correctable and uncorrectable errors in a way
       and in the set-state word, lost-flag clear, debug read, sweep
   * - ``unit_sf(_small)``
     - snoop filter pipeline against its C model with a RAM backdoor: init of
       every set, pseudo-LRU order, victim classes with chosen domains and
       locked ways, an uncorrectable error in a UD way and in the set-state
       word with lookups of the lost line and others and the clear, single
       errors in every entry and set-state bit, double errors in every pair,
       the exit sweep (owner and sharer entries of swept ports, a silent port,
       correctable and uncorrectable errors in the swept set, a lost set, a
       second port joining a run of sweeps, lookups on both sides of a sweep
       of their set) with the exit-error counts and first line checked
       against the model, random operations and sweeps under the set
       interlock, reset in mid-traffic. The stored words of an operation are
       taken in s1, when the RAMs read, and its write is checked one cycle
       after s4, when the RAMs write. Errors are injected only into sets with
       no operation in s1 to s5
   * - ``unit_arb_hazard(_small)``
     - arbiter and hazard unit of one slice against models of the pipeline,
       trackers and ports: a directed three-requester chain (a woken request
       does not match its own chain), a head finishing in the link cycle on a
       line chain and on a victim chain, a victim chain of three, nothing taken
       before init, class priority with round robin, aging, reservations,
       retries and credit grants in class order (an overdue aged port and
       class ahead of class 3), a re-send without a credit
       grant (RESEND), retried requests aging into credit grants, a full
       response queue, a link lost with retried requests and credit grants
       held (reservations returned, no request taken until the link is up),
       the links of every caching port lost in one cycle and back three
       cycles later with a credit grant held by each (every reservation
       returned), give-backs after one and after eight refused re-sends
       (each reservation used up without a tracker, and the trackers taken
       by new class 0 requests) and a give-back with no credit grant held
       (dropped with a RESEND, no RETRY), give-backs without a credit grant
       at the input in every cycle for 300 cycles beside a class 3 request
       of another port (its wait within 32 cycles, one RESEND per
       give-back), exit sweeps under random traffic with register
       operations (every set swept once per port after its mask, a second
       port joining a pass and getting a full pass of its own, the done flag
       only after the last set is written, at most 8 cycles between sweep
       operations, the interlock), three random mixes and a fourth in which
       re-sends come back as give-backs, reset in mid-traffic.
       The random mixes move half of the caching requests' lines to the
       comp-ack table and answer them 1 to 40 cycles later, with stray
       COMP_ACKs between, and the model checks the sleeps behind table lines,
       their wake-ups and lock hand-over, the busy ports, the table's way
       locks and the held tracker indices in every cycle. A directed case
       mutes one port's COMP_ACKs and drops its link, which must release its
       table lines
   * - ``slice_flows``
     - the caching flows of one slice between cluster and memory models: the
       latency of a miss and an owned read, two racing upgrades, a write-back
       crossing a snoop and one winning the race, back-invalidation of a dirty
       MEI victim while a request to it waits, a lost-set upgrade, a lost-set
       broadcast miss in a full set with a dirty victim, refused requests
       (caching requests from an I/O port or from outside the domain), a
       non-allocating read held until its acknowledge, a shared read with no
       other holder, stray messages. Write unique on each lookup kind (none
       from an I/O port, partial with no holder, shared with GO held until
       the last answer, owned from a port outside the domain, lost, and a
       partial write merged over a dirty owner), atomics (swap and add with no
       holder, maxu on a dirty owner's line with the full-line write, two adds
       on one line), the three maintenance requests on each lookup kind with
       COMP after B, the self-owned read once, exit errors on a hit, on a
       silent port and on a victim, forced completion of a snoop, an
       acknowledge and write data, stray write beats, snoop data from a
       port that was not snooped and from a target that answered without
       data, and an early snoop beat from a target of a lost-set broadcast
       that then answers without data, after which the owner's beats must be
       taken and the read must get the owner's line. Then random traffic over
       three sets
       with full-line writes and cleans, one hot set, more requests than
       trackers, and lost sets with errors injected, then the cases of
       ``slice_stale_owner``. It ends with the memory and inclusion checks,
       read by backdoor
   * - ``slice_review_relink``
     - design review case on the slice bench: a CLEAN_INVALID whose owner
       holds its snoop answer, then a WRITE_FULL and an atomic whose memory
       write is outstanding. Each time the port must be reported busy, its
       link is lost and brought back as soon as the slice no longer reports it
       busy, and no response or data beat of the lost session may reach the
       port in the next 300 cycles
   * - ``slice_review_atomic_go``
     - design review case on the slice bench: an atomic from an I/O port
       whose outbound data is held. GO must arrive while the old line is
       held, and never before the second beat of the old line has been read
       from the line buffer into the port's outbound queue. ``slice_flows``
       makes the same check on every atomic
   * - ``slice_cancel_merge``
     - a WRITE_PARTIAL and two full-line atomics (operand in beat 1, then in
       beat 0) over a line dirty in another cluster. The requester sends only
       one write beat, the one with the operand for the atomics, and its link
       is lost 40 cycles later. Memory must get exactly one write, of the
       snooped line alone, and nothing before the loss
   * - ``slice_atomic_memerr``
     - an atomic from a caching port and one from an I/O port, each to a line
       that no cluster holds and whose memory read is answered SLVERR. The old
       line must carry ``err`` on both beats, one memory error must be
       reported per beat, and memory must get no write
   * - ``slice_atomic_comp``
     - an atomic from an I/O port whose outbound data is held for 600 cycles
       after GO, long past its memory write. COMP must not reach the port
       before both beats of the old line
   * - ``slice_slow_retry``
     - more requests than trackers, with port 1 limited to 4 outstanding.
       After 4,000 cycles at full speed, port 1 takes a response in only 5 %
       of the cycles for 4,000 more, while its retried requests get credit
       grants. At least one CREDIT must reach port 1 while it is slow, the
       other ports must complete at least 90 % of their requests of the
       full-speed window, and every RETRY and CREDIT that the arbiter hands
       out must reach its port, with one granted re-send per CREDIT
   * - ``slice_fwd_send``
     - port 0 reads a line that misses (forwarded from R) and, 0 to 47
       cycles later, a line dirty in port 1 (sent from the line buffer), with
       fixed memory and snoop latencies. At least one forward to port 0 must
       meet a line-buffer send offered to port 0 in the same cycle, and both
       lines must arrive whole with the latest data
   * - ``slice_retry_rsp``
     - more requests than trackers while port 0 holds its responses 20 of
       every 50 cycles, so that tracker responses (GRANT, GO, COMP) wait at
       its output as its requests are retried. At least one RETRY must be
       offered to port 0 in a cycle in which a tracker response to it is
       offered, and every RETRY and CREDIT must reach the port, with one
       granted re-send per CREDIT
   * - ``slice_stale_beat``
     - a read of a line in a lost set broadcasts to the owner, port 1, and to port 2, which holds nothing.
       The owner's beat 0 reaches the slice before port 2's answer without
       data, once before the owner's own answer and once after it, and beat
       1 comes last. Each read must finish within 3,000 cycles with the
       owner's line, and no TAG error is expected
   * - ``slice_stale_owner``
     - a read of a line in a lost set broadcasts to the owner, port 1, and to
       port 2, which holds nothing but sends a snoop beat before it answers
       without data. The owner answers at once and its beats are let go one
       at a time: port 2's beat 0, the owner's beat 0, port 2's answer, the
       owner's beat 1; then the owner's beat 0, port 2's beat 0, port 2's
       answer, the owner's beat 1; then, with the owner's line clean, the
       owner's beat 0, a dirty beat 1 of port 2, port 2's answer, the owner's
       beat 1. Each read must finish within 3,000 cycles with the owner's
       line and no TAG error. Memory must then hold the owner's line, and the
       clean line must not be written. ``slice_flows`` runs the same cases
   * - ``slice_stale_owner_swap``
     - the read of ``slice_stale_owner`` with the owner's answer held back
       until the false targets have answered without data (design review row
       R9-3), in four cases: the owner's beat 0, port 2's beat 0, the
       answers, the owner's beat 1; the owner's line, then port 2's dirty
       line, then the answers; port 2's line, then the owner's line, then the
       answers; and port 2's beat 0, port 3's beat 0 and the owner's beat 0,
       then the answers of ports 2 and 3, the owner's answer and its beat 1.
       Each read must finish within 3,000 cycles with the owner's line and no
       TAG error, and memory must hold the owner's line
   * - ``slice_stale_swap_write``
     - design review row R10-1: port 7's WRITE_PARTIAL, then port 6's ADD
       with its operand in beat 0, to a line in a lost set that port 1 holds
       clean. Port 2's beat 0 comes first, then the owner's beat 0, then
       port 2's answer without data, the owner's answer and its beat 1, so
       the owner's beat 0 is kept in the spare line. The owner's beat must
       be promoted once, memory must hold the write's bytes over the owner's
       line or the atomic's result, and the atomic's old line must be the
       owner's
   * - ``slice_stale_mask``
     - design review row R10-2: the second case of
       ``slice_stale_owner_swap`` with port 2's beat 0 carrying ``byte_en``
       zero, then with the dirty owner's own beats carrying ``byte_en``
       zero. Memory must hold the owner's whole line
   * - ``slice_stale_collision``
     - design review row R10-3: the owner, port 1, answers a lost-set read
       with data, port 2's beat 0 comes next, and the owner's beat 0 is let
       go from 8 cycles before to 8 cycles after port 2's answer without
       data, with that answer last and then with port 3's answer after it
       (34 reads). Each read must finish within 3,000 cycles with the
       owner's line, memory must hold it, and each of the two sweeps must
       make a claim in the cycle in which port 2's claim is forgotten, at
       the snoop's end in the first and before it in the second
   * - ``slice_resend_err``
     - a READ_SHARED with ``granted`` set whose port and class hold no
       credit grant is answered with one RETRY and later one CREDIT, and the
       slice reports one RESEND error with the request's port, ``txn`` and
       canonical request in the cycle after the request is taken. Its
       re-send after the CREDIT completes with no error. Every other slice
       test fails on any RESEND error
   * - ``slice_table_release``
     - design review row R6-1: in a set full of port 2's dirty lines, port 0
       reads line L unique and stores to it with its COMP_ACK held back, so
       L waits in the comp-ack table, and port 1's read of L sleeps behind
       it. Port 3 then reads a new line of the set, which needs a victim,
       and port 0's COMP_ACK is let go 0 to 15 cycles after that read is
       issued, one offset per round and set. Port 1 must get port 0's data
       and both reads must finish
   * - ``slice_loss_beats``
     - port 1 loses its link while its messages are still on their way
       through the slice. Its link falls from the cycle in which its answer
       with data to port 0's read and the first of its two snoop beats enter
       the slice to seven cycles after it, once with stray write beats of I/O
       port 6 and of port 2 behind them. An answer without data, a COMP_ACK
       through the comp-ack table and one held by an atomic's tracker enter
       in the cycle of the loss, one cycle before it or never. An answer
       with data to SNP_INVALID, whose beats the snoop engine would sink,
       enters zero to three cycles before the loss and must be one SNOOPRSP
       error. The link falls from before the first of the two beats of a
       WRITE_FULL and of an atomic's operand to eight cycles after it. No
       tag error of port 1 may be reported, each stray beat must be one tag
       error of its own port, the read must get the owner's line or
       memory's, and the write must reach memory exactly when both of its
       beats reached the line buffer by the cycle of the loss
   * - ``slice_loss_writeback``
     - the sweep of ``slice_loss_beats`` over port 1's WRITE_BACK of a line
       it holds dirty and its WRITE_PARTIAL over port 2's dirty line, from
       before the first beat to nine cycles after it. Exactly one COMP must
       leave for the request, after the write response of any write, the
       write-back must reach memory exactly when both beats reached the line
       buffer by the cycle of the loss, and the partial write must write the
       merged line then and the snooped line alone otherwise
   * - ``unit_amo(_small)``
     - far-atomic ALU against a C model of the atomic table: every operation
       at both widths, at every legal offset in the beat, with every pair of
       ten edge values (0, 1, 0x7fffffff, 0x80000000, all ones and their
       64-bit counterparts among them), then 40,000 random operations streamed
       one per cycle with a few gaps. The result must come exactly three
       cycles after its operands
   * - ``unit_datapath(_small)``
     - data path against a model of its buffers: plain writes, merges after
       the snoop data and right behind it (forwarding from every later
       stage), atomics with the old line in either buffer and with or without
       the full-line write, refused beats that must change nothing, and line
       sends from both buffers under outbound backpressure, all checked
       through the memory write data and strobes and the outbound beats.
       Every flow starts with random place bits, so that every mode is run
       over kept beats in the spare line. A further case writes a false
       target's snoop line, with random byte enables, to the other place
       after the owner's line, or before it with the place bits flipped
       afterwards as at a promotion. The owner's line must then be read
       whole with every strobe set. Direct forwarding is tied off here and
       is run by ``slice_flows`` and the top-level tests
   * - ``unit_memif(_small)``
     - memory interface against an AXI memory model that answers IDs out of
       order after random delays with 15 % error responses: AW and W in
       request order with the right line data, up to two writes per tracker,
       and the line, response and ``WRITE`` flag of every error record. An
       error on B in the cycle of one on R must be reported in that cycle as
       the second error, and the run must see at least one such cycle. Both
       readies must be low in every cycle of reset and high from the first
       cycle after it
   * - ``unit_cport(_small)``
     - port adapter against cluster and crossbar models: a stale high link
       acknowledge after reset, outbound credits and the snoop map, every
       opcode in and out of the domain, the grant map, tag errors, messages
       without credit on every channel, a full local response queue, a
       give-back beside the ERR or COMP of a re-send with ``granted`` set for
       each refusal (OPCODE, DOMAIN, ATOMIC, silent EVICT) and none for a
       refusal without it, held while the crossbar or the local queue is
       full, a cluster
       reset alone with the link held down by the register block, a home
       reset with the acknowledge left high, a response in
       the first cycle of the link, a REQ, a RSP and a DAT message with one
       credit pulse per outbound channel in the first cycle of the link (three
       CREDIT errors on channels 0 to 2, the pulses counted), random traffic,
       the acknowledge dropped in mid-traffic again and again. Owed
       give-backs: a granted re-send without a REQ credit brings one
       give-back of its slice and class, one and many drops, every slice and
       class, a full crossbar queue of the give-back's slice with the head's
       queue free, one type dropped in every cycle beside another with one
       drop, drops meeting takes, ``NUM_TRK`` + 3 drops of one type giving
       exactly ``NUM_TRK`` give-backs, drops at a full count behind an offer
       of another type (1 to 3 with nothing taken and one as the other type
       is taken, all lost, then 2 to 5 as the full type is taken, all kept,
       so ``NUM_TRK`` + 1 + the kept drops in all), a local refusal behind
       the offer,
       counts pending at a link loss (none given after it), and drops in the
       last cycle before the acknowledge falls, in the first cycle with it
       low and in the first cycle of the next link, with the crossbar ready
       and not ready
   * - ``unit_xbar(_small)``
     - crossbar: one message per cycle on a free path, fair sharing of one
       slice, both beats of a line back to back with slices sharing a port by
       line, requests that pass one waiting for a slice that takes nothing,
       data beats for an idle slice that pass beats waiting for a busy one,
       light and heavy random traffic, reset in mid-traffic
   * - ``unit_iobridge(_small)``
     - I/O bridge against an AXI master and a model of the slices' line
       request interface with random RETRY and CREDIT, GO, data, COMP and ERR
       delays and backpressure on every channel. Random INCR, WRAP and FIXED
       bursts of every size, narrow, unaligned and strobed, exclusives and
       rule breaks, over 96 lines and four IDs. The bench predicts every line
       request, its byte enables and data, R data and responses per ID and B
       per ID from the specification, and checks the same-ID line hold, one
       write per line and that R switches between IDs only at line
       boundaries. Then a reset in mid-traffic, directed cases whose
       slice model holds one line's data or GO for 400 cycles (a FIXED read
       and reads of three other IDs behind a held read line, B of another ID
       behind a held write, writes of other lines behind a write waiting for
       the held one, and 129 beats taken with the 64 data slots full), 18
       one-line reads with their data held of which exactly 16 are taken, a
       16-beat FIXED read, a FIXED write and two writes of the same 16 lines
       each followed by traffic of another ID at the fixed memory latency,
       a two-line read whose second line is held with a read of another ID
       behind it, whose R must follow its data within one memory latency,
       and streaming reads and
       writes with read data and COMP 100 cycles after the request, which
       must reach 0.9 beats per cycle. Every rule-break event must come
       exactly two cycles after its own AR or AW handshake with its ID, and
       two rule-breaking read and write pairs handshaken in consecutive
       cycles must give one pair of events per cycle, four in all
   * - ``unit_regs(_small)``
     - register block over APB: reset values, unmapped, misaligned and partial
       accesses, table protection, init slice by slice, entry and exit on every
       port, a table write meeting the coherence request, handshake errors,
       protocol and slice error records, interrupt and clear rules, counters,
       an exit that waits for the sweep of every slice and for busy to clear
       with the acknowledge bound of 16 cycles, a link lost in the domain
       (sweep, PERR LINK, link held down until swept and idle), EXERR counts
       and first line, tag errors with home tag and message kind for several
       ports, an acknowledge, a snoop answer and a data beat of one port in
       one cycle counted as three, SNOOPRSP and HELD records with their
       messages, a link dropped outside the domain with requests pending,
       with nothing outstanding, and with busy seen only after the drop
       (counted once), MERR WRITE, R and B errors in one cycle, CE_COUNT by
       words, UE OVERFLOW within one operation,
       I/O CNT_REQ and PERR AXI, a read and a write rule break in one cycle
       (the read recorded first, counted twice) and two such pairs in
       consecutive cycles (counted four times), RESEND records of a slice
       (KIND 7, the request's ``txn`` and canonical request, the interrupt)
       and a HELD and a RESEND error in one cycle, ``PORT_STATUS`` with both
       link levels driven, a link lost in the domain held low from the cycle
       the fall is seen, QoS registers, debug read and lost-flag
       clear, reset in mid-operation with an access in the first cycle after
       it

Top-level tests
~~~~~~~~~~~~~~~

``tb_top_upgrades`` and ``tb_top_lost_upgrade`` need two MESI ports and run on
the large build only.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - test
     - content
   * - ``tb_top_smoke(_small)``
     - registers read during init, refused accesses, link and coherence entry
       on every port with the first request in the first cycle allowed,
       interrupt causes, a table write refused in the domain, a miss, unique
       read, store, write-back and a read by the next port on every port,
       filter, counter and final memory checks
   * - ``tb_top_random(_small)``
     - random traffic from every caching port over 4,096 lines (crowded into
       64 sets on half the seeds) in four phases, with exit and re-entry
       between phases, both shared-read policies and silent eviction on and
       off. It and its variants below run seeds 1 to 8 under ``make test``
       and seeds 1 and 2 in CI
   * - ``tb_top_random_noncaching(_small)``
     - ``tb_top_random`` with write unique, atomics and maintenance requests
       mixed in (the define ``IHN_TB_RANDOM_NONCACHING`` sets
       ``cfg_noncaching``)
   * - ``tb_top_random_io(_small)``
     - ``tb_top_random`` with random traffic on every I/O port beside the
       clusters (define ``IHN_TB_RANDOM_IO``), and the I/O counters checked
       at the end
   * - ``tb_top_selftest(_small)``
     - ``tb_top_random`` against the behavioural home, with the mix of
       ``tb_top_random_noncaching``
   * - ``tb_top_reset(_small)``
     - reset of the home in mid-traffic with credits held and dirty lines,
       the first request after each reset in the first cycle allowed, then
       power-off and relink of one cluster alone
   * - ``tb_top_home_reset``
     - reset of the home with a dirty line, unused request credits and memory
       reads in flight. The clusters come back empty and the line reads
       memory's value
   * - ``tb_top_reset_first(_small)``
     - resets of the home after start-up, with every link up and idle, and in
       mid-traffic. After each, an APB read of ``ID`` has its setup phase in
       the first cycle out of reset and must complete in its first access
       cycle, and in that cycle the memory port must have both ready signals
       high, no request valid and no link request. ``STATUS.INIT_DONE`` must
       be clear and a debug read refused right after
   * - ``tb_top_reset_coh(_small)``
     - ``cl_hn_coh_req`` forced high at the home's input from the first cycle
       after a reset of the home (at start-up and in mid-traffic) and from the
       first cycle after a cluster's link falls, for the time of a
       ``PORT_STATUS`` read of each forced port. The home must show the level
       in ``COH_REQ``, stay in DOWN and never raise ``hn_cl_coh_ack``. Once
       the force is released, every cluster requests entry in the first
       cycle after its link is up and sends its first request in the first
       cycle that entry and credits allow. No protocol error may be recorded.
       A fault planted in a copy of the register block, which leaves DOWN on
       a coherence request while the link is down, passed
       ``tb_top_reset_small`` and ``tb_top_reset_first_small`` (seed 1) and
       failed this test on ``a_down_without_link`` of ``ihn_regs_port_chk``
   * - ``tb_top_short_reset(_small)``
     - resets of the home with ``rst_n`` low across one rising edge, under
       coherent traffic on every caching port with write unique and atomics
       mixed in, so that snoop data, write-back data and write data keep
       entering the slices. Each reset falls 0 to 7 cycles after the edge
       that takes a data beat at the first or the last caching port, one
       reset per offset and port (16 in all), with the bound checkers on.
       After each reset the links come back, every port sends its first
       request in the first cycle its link allows, and grants, snoop data and
       write data must be seen again within 400 cycles. After the first reset
       an APB read of ``ID`` has its setup phase in the first cycle out of
       reset and must complete in its first access cycle. Then the filter,
       protocol-error and final memory checks. The test prints how many beats
       the ports took in the 8 cycles before each reset
   * - ``tb_top_latency``
     - unloaded miss and owned read, one at a time, from acceptance at the
       slice, failing above 6 cycles
   * - ``tb_top_saturation``
     - the tracker-wait target at 256 transactions in flight, see below.
       Known issue
   * - ``tb_top_saturation_caching``
     - the same load on the six caching ports alone (192 in flight), with no
       I/O traffic
   * - ``tb_top_streaming``
     - the streaming target, see below. Known issue
   * - ``tb_top_slow_port(_small)``
     - one port returns a data credit every 4 cycles with twice the reads
       outstanding, and every other port must keep 90 % of its read rate
       alone
   * - ``tb_top_wb_race(_small)``
     - 24 rounds of a write-back held or sent while another port's read
       snoops the line, from MESI and MEI owners
   * - ``tb_top_backinv(_small)``
     - 12 rounds in one full set: lines dirty in a MEI cluster are
       back-invalidated while it answers slowly and a new request to the
       victim waits
   * - ``tb_top_upgrades``
     - two MESI sharers upgrade one line at once, 20 rounds. One gets a
       dataless grant and the other the line with data
   * - ``tb_top_memerr``
     - SLVERR on a read (data delivered with ``err`` on both beats) and on a
       write-back (completed), the memory error records, overflow and clear
   * - ``tb_top_memerr_write``
     - SLVERR on B of a write-back: ``MERR_INFO`` with ``WRITE`` and the line
       address, the MERR cause and the interrupt output
   * - ``tb_top_amo_comp``
     - atomics from a port outside the domain whose cluster grants a DAT
       credit only every 300 cycles, to lines no cluster holds and to a line
       dirty in a cluster, so the old line reaches the port long after the
       memory write. The reference model fails a COMP ahead of the old line.
       Then the exit and the final memory check
   * - ``tb_top_memerr_atomic``
     - atomics from a port in the domain and from one outside it, each to a
       line no cluster holds, whose memory read is answered SLVERR: one line
       transfer with ``err`` per atomic, and the reference model expects no
       memory write of a result. Then an atomic to a line without an error,
       the exit and the final memory check
   * - ``tb_top_read_once_owner(_small)``
     - a READ_ONCE from the port that holds the line, dirty and clean, on
       every port: one SNP_CLEAN to the requester, its own latest value in the
       data, the line left in E
   * - ``tb_top_f1(_small)``
     - the model counterexample F1 (see the protocol models): a MEI owner's
       write-back has sent its data while its COMP is held back longer each
       round, a full-line I/O write of the line finds no entry, an
       uncorrectable error loses the set, and a lost-set read of the line by
       another port must get the I/O value. The test fails if no round had
       the read snoop the owner before its COMP
   * - ``tb_top_f2``, ``tb_top_f3``, ``tb_top_f4(_small)``
     - the model counterexamples F2 to F5 at the top level (see the protocol
       models): a read that finds its set locked while its reads finish, a
       victim chosen as a line's head finishes and wakes an evict, and
       requests of several ports to one line taken in consecutive cycles
   * - ``tb_top_exit(_small)``
     - presence of a silent port cleared by its exit with no exit error, a
       port whose clean evictions reach the filter leaving one line behind
       (``EXERR`` count, first line, the EXERR cause and the clear), two lines
       left in the first and last set of a slice and read by another port as
       soon as the exit starts. Every exit is checked against the sweep bound
       (every set of every slice passed, at most 8 cycles per set) and the
       acknowledge falls after the sweep's end and at most 16 cycles after
       it, because no tracker expects a message from the port. The whole exit
       must also take at most 8 cycles per set plus 18
   * - ``tb_top_exit_snoops(_small)``
     - a snoop to the leaving port answered from 8 cycles before to 8 cycles
       after its exit request, one held past the end of the sweep, an exit
       started while a back-invalidation of a clean line of the port is
       unanswered, and a back-invalidation of a dirty line, whose write-back
       holds the exit until the snoop is answered. The rounds that must meet
       their race fail if the exit request does not come before the answer.
       Every exit is checked against the sweep bound as in ``tb_top_exit``,
       and the acknowledge must fall after the answer and the sweep's end and
       at most 16 cycles after the later of the sweep's end and the finish of
       the tracker that snooped the port
   * - ``tb_top_link_loss(_small)``
     - a port drops its link acknowledge with requests in flight, snoops held
       and a write-back waiting for GO. Every other port keeps making
       progress, nothing hangs, PERR LINK is recorded, and the port relinks
       and re-enters. The reader's own requests are finished before the
       dropper starts holding its snoops, so the read meant to be held is
       sent at once
   * - ``tb_top_stray(_small)``
     - 24 single data beats under traffic from a port that holds no line, half
       with the home tag of a tracker that is snooping another port, of both
       kinds. No data changes, and ``PERR_INFO``, ``PERR_MSG`` and
       ``PERR_COUNT`` name every one
   * - ``tb_top_snoop_rules(_small)``
     - every cluster answers a fifth of its snoops for 12,000 cycles with
       flags out of rule that must not change the outcome: ``keep`` after an
       invalidating snoop, ``dirty`` without data, and two beats of data after
       SNP_INVALID. The reference model sees the answer the rules give. Every
       such answer is one SNOOPRSP error of its port with the first one's home
       tag, no beat is a TAG error, and the filter and final memory checks
       pass
   * - ``tb_top_link_pending(_small)``
     - a port outside the domain drops its link while its only requests are
       retried and wait for credit grants (the other ports keep every slice
       full of class 0 requests), and again with one read just sent. Each
       drop is one PERR LINK, the port relinks, enters the domain and works
       with the others
   * - ``tb_top_link_hold(_small)``, ``tb_top_link_hold_entering(_small)``
     - a port in IN (or ENTERING) with nothing outstanding drops its link
       acknowledge and raises it again as soon as it sees the request high.
       The request must stay low until the exit sweep of the loss has passed
       every set (at least as many cycles as a slice has sets), and no two
       PORT_STATUS reads in a row may show LINK_UP with COH_STATE DOWN
   * - ``tb_top_link_first(_small)``
     - the cluster raises its acknowledge and sends a READ_SHARED and one RSP
       credit pulse in the first cycle of the link: PERR CREDIT on channel 0
       with the request's ``txn``, ``PERR_COUNT`` 1 and the PERR interrupt,
       the request never answered, the credit pulse counted. Then the same
       message one cycle into the link
   * - ``tb_top_port_status(_small)``
     - ``PORT_STATUS`` of a caching port with the link request high and the
       acknowledge low (0x00000004) and with the link up and the port IN
       (0x0000033F)
   * - ``tb_top_mem_ready(_small)``
     - ``hn_mem_r_ready`` and ``hn_mem_b_ready`` of every slice low while
       ``rst_n`` is low and until the logic leaves reset, and high from the
       first cycle after, from power-up and in a reset in mid-traffic
   * - ``tb_top_axi_pair(_small)``
     - an AR with ``ARSIZE`` 6 (ID 0x3F) and an AW with ``AWSIZE`` 6 (ID
       0x52) in one cycle: PERR_MSG 0x0000503F and ``PERR_COUNT`` 2; two such
       pairs in consecutive cycles: ``PERR_COUNT`` 4; and the count read at
       every offset from the handshake, which must go from 0 to 2 in one
       cycle
   * - ``tb_top_resend(_small)``
     - a READ_SHARED and a MEI port's write-back sent with ``granted`` set and
       no credit grant: RETRY first, then PERR RESEND with the request's
       ``txn`` and canonical request in PERR_MSG, ``PERR_COUNT`` 1 and the
       PERR interrupt
   * - ``tb_top_giveback_link(_small)``
     - design review row R12-1: the test drives the last caching port, outside
       the domain. Its class 0 READ_ONCE is retried by slice 1, which class 3
       fillers hold full with half the trackers held back from class 0.
       Software unmaps the opcode, the slice grants a CREDIT, and the
       re-send with ``granted`` set is refused with ERR while the other
       ports' reads of one hot set keep the slice's port slot busy
       (``QOS_AGING.LIMIT`` 1). The acknowledge falls 1 to 8 cycles after the
       ERR, one round per offset, and the link comes back between rounds.
       Each round must record exactly one OPCODE error (no LINK) and no
       message may reach the port while its link is down. After each round
       exactly one of 17 (small) or 33 (large) class 0 READ_ONCEs to the idle
       slice must be retried, so the reservation is back in the pool. The
       test shows where the slice took the give-back against the fall
   * - ``tb_top_resend_refused(_small)``
     - design review row R12-2, at the last caching port driven by the test:
       an unmapped opcode with ``granted`` set and no credit grant (ERR,
       OPCODE first, ``PERR_COUNT`` 2), EVICT of a port outside the domain
       with ``SILENT_EVICT`` set, without and with ``granted`` (ERR, DOMAIN
       first, ``PERR_COUNT`` 1 and 2), and in the domain a silent EVICT with
       ``granted`` and no credit grant (COMP, one RESEND naming EVICT). No
       other answer may come. Then a silent EVICT re-sent on the credit grant
       of the port's retried READ_ONCE uses it up with no error, the
       READ_ONCE's re-send gets RETRY and one RESEND naming READ_ONCE, and it
       is served on its next grant. The admission check of
       ``tb_top_giveback_link`` closes the test
   * - ``tb_top_loss_traffic(_small)``
     - caching ports send about 0.2 requests per cycle over 32 lines and I/O
       ports 0.03 bursts per cycle, and caching ports lose their links 12
       times while a request of the port waits at a slice input (the test
       counts how many losses met one). No assertion may fail, each loss
       must record one protocol error (LINK), and the reference model's
       checks must pass. Outside CI (see Known issues)
   * - ``tb_top_loss_outside(_small)``
     - design review row R11-1: the last caching port, outside the domain,
       sends one READ_ONCE, and its acknowledge falls 1 to 11 cycles later,
       one try per offset, with a cluster that raises its acknowledge one
       cycle after the request rises. The request must not rise before the
       read's last R beat, no message of the lost session may reach the port
       after the fall, and each try records one PERR LINK. The test prints
       which tries met the window (the read taken by a slice and not yet
       answered at the fall)
   * - ``tb_top_link_pending_ack(_small)``
     - design review row R5-6: a port outside the domain sends READ_ONCE
       under the other ports' traffic and drops its link acknowledge in the
       cycle after its COMP_ACK is on the wire, 24 times. A clean leave is
       expected, so no protocol error may be recorded. With ``+ack_gap=N``
       the drop comes N cycles later, as a control of the check
   * - ``tb_top_link_loss_answered(_small)``
     - the dropper's READ_SHARED of a line that the reader holds dirty has
       its snoop answered, and the link falls at the edge that takes that
       answer, while the data is still on its way. Random requests keep off
       the line until the drop, so the only snoop of it at the reader is the
       read's. The setup fails unless the reader holds the line dirty when
       the read is queued and the read is the dropper's only request
       outstanding at the drop. The reference model must place the dropped
       read by its snoops (it counts such placements), one PERR LINK is
       recorded, and the filter and final memory checks pass
   * - ``tb_top_loss_beats(_small)``
     - port 1 loses its link 1 to 5 cycles after the first beat of its
       answer to a snoop with dirty data, of a write-back, of a WRITE_FULL
       and of an atomic has left it, and port 0 loses its link 1 to 3 cycles
       after a SNP_RESP without data. Each loss must record exactly one
       LINK error. With one beat sent the data counts as cancelled or given
       up, so memory and the reader keep the old line. With both sent the
       home may write the whole line or drop it, and the reader sees what
       memory holds. A stray beat of port 2 that names the snooping or
       write-back tracker in the cycle of the loss, and one of port 1 after
       it has relinked, must each be one TAG error of that port
   * - ``tb_top_loss_wb_sweep(_small)``
     - port 1 takes a line unique, stores, writes it back and has its
       acknowledge low from cycle t + k, where the first WRITE_DATA beat
       leaves in cycle t, one round per k from -2 to 12 (negative offsets
       are timed from the request by the go-ahead delay of a calibration
       round). The bound checkers run, ``a_comp_after_write`` among them.
       Each loss is one LINK error. Memory holds the old line up to k = 1
       and the old or the new whole line after, and a read by port 0 sees
       it. The test prints the outcome at each offset
   * - ``tb_top_give_back(_small)``
     - with aging off and port 1 outside the domain, port 0's class 3
       READ_ONCEs hold all trackers of one slice but the class 0 floor, with
       their memory reads held. Port 1's class 0 READ_ONCE is retried,
       the held reads are let go one at a time, and the first one must bring
       port 1 a CREDIT. A change of port 1's request map then makes the
       adapter refuse the re-send (OPCODE, or the READ_ONCE opcode mapped to
       READ_SHARED for DOMAIN, or to ATOMIC, whose size 6 gives ATOMIC), with
       one record of that kind, and the map is restored. After the first
       refusal, and again after one per tracker above the floor (56 on the
       large build, 28 on the small), a class 0 READ_SHARED of port 0 must
       take a tracker with the floor and one more tracker free, and in the
       idle slice
   * - ``tb_top_credit_give_back(_small)``
     - as ``tb_top_give_back``, but port 1 is driven by the test and sits
       in the domain with silent evictions. Once it holds its CREDIT, it
       keeps its RSP credits back and sends silent EVICTs, whose answers
       cannot leave its adapter, until it holds no REQ credit, and then
       sends the re-send with ``granted`` set. The home must record CREDIT
       on REQ with the re-send's ``txn`` and native opcode and no RESEND,
       answer every EVICT once and the re-send never. The admission checks
       and the number of rounds are those of ``tb_top_give_back``. The
       cases:

       * After the first round two re-sends go without a REQ credit and
         without a credit grant. The first must leave CREDIT as the first
         record with a count of 2. The second is sent while the slice's
         trackers are busy and ports 0 and 2 keep class 3 READ_ONCEs
         waiting for REQ credits, so that with aging off the owed
         give-back, a class 0 request without a reservation, cannot win
         the slice input. The record is cleared as soon as the PERR
         interrupt rises, and only then do ports 0 and 2 stop. The record
         must then hold RESEND with ``TAG`` 0 and ``OPCODE`` 0 and a count
         of 1. The setup fails if either port had no request waiting in a
         cycle between the burst and the clear. Afterwards the slice must
         admit a class 0 request with one tracker above the floor.
       * Design review row R13-5: one round on a credit grant of every
         slice in turn, each dropping the re-send to that slice. The
         CREDIT must come after one freed tracker, the record must hold
         the CREDIT alone, and the slice must then admit a class 0 request
         with one tracker above the floor. A give-back taken by another
         slice would leave a RESEND there and the reservation held.
       * Design review row R13-7: one more round, after which the slice
         admits the class 0 request as above, so the owed give-back has
         returned the reservation. Port 1 then leaves the domain and, in
         OUT with only the dropped re-send's request outstanding, drops
         its acknowledge. Exactly one LINK error must be recorded
         (``PERR_COUNT`` 1, ``TAG`` and ``OPCODE`` 0, channel 3). The link
         must come up again, and a READ_ONCE of port 1 must then get its
         two data beats and no response, with no error recorded
   * - ``tb_top_stray_late(_small)``
     - design review row R5-7: every cluster answers a quarter of its snoops
       out of rule for 12,000 cycles, as in ``tb_top_snoop_rules``, and holds
       the two beats of an answer to SNP_INVALID with ``data`` set until a
       later snoop of the same home tag reaches it (they go out ahead of
       that snoop's answer) or for 400 cycles. Each such answer is one
       SNOOPRSP error, and no beat may be a TAG error or be taken as the data
       of a later snoop
   * - ``tb_top_hot_line``, ``tb_top_hot_line_behind``
     - design review rows R6-4 and R6-7: in 16 rounds every caching port
       sends a class 3 READ_SHARED of one fresh line in the same cycle, and
       each must be allocated a tracker within 32 cycles of its first send.
       The second test adds a class 3 read of another slice from port 0
       behind its hot read, held to the same 32 cycles. It does not queue
       the two further requests of port 0 to slice 0 that the review row
       R6-7 needs, so it does not meet that row's case
   * - ``tb_top_held(_small)``
     - a MESI port takes a line clean, drops it without telling the home and
       then sends WRITE_FULL, WRITE_PARTIAL, ATOMIC, CLEAN_INVALID and
       MAKE_INVALID for such lines. Each is one HELD error with the first
       one's ``txn`` and request, and completes. CLEAN_SHARED after such a
       drop is no error
   * - ``tb_top_lost_writeback(_small)``
     - write-backs in a lost set: the only dirty copy is written, and a
       cancelled write-back never overwrites a newer value, whether it
       arrives before or after it
   * - ``tb_top_lost_upgrade``
     - upgrades in a lost set run as broadcast read uniques with data, racing
       and in turn, and are granted without data again after the rebuild
   * - ``tb_top_io_smoke(_small)``
     - single reads and writes of each burst kind and size on every I/O port,
       then random I/O traffic alone, counter, error-record and final memory
       checks
   * - ``tb_top_io_selftest``
     - ``tb_top_io_smoke`` against the behavioural slave, with illegal and
       exclusive bursts added
   * - ``tb_top_io_coherent(_small)``
     - partial I/O writes to a line dirty in a MESI and in a MEI cluster, then
       an I/O read and a cluster read, unaligned and wrapping bursts over line
       and slice boundaries, crossed write bursts from both I/O ports (large
       build), same-ID reads of one line beside writes while class 0 is
       retried (``QOS_RESERVE`` holds half the trackers for class 3, and the
       clusters add class-0 traffic, because one bridge's 128 line reads
       spread over four slices do not reliably exceed class 0's share). The I/O port
       must count retries in ``CNT_RETRY``
   * - ``tb_top_io_ids(_small)``
     - reads, then writes, of four IDs taking turns on I/O port 0 in bursts of
       eight full lines, with one line accessed again by ID 0 right after its
       first access, so that it waits in the bridge. Prints the beats per
       cycle on R and W, from the first beat to the last, and fails below one
   * - ``tb_top_io_errors(_small)``
     - SLVERR from memory inside a three-line read, every kind of illegal
       burst with its PERR AXI record and nothing written, an exclusive read
       answered OKAY and an exclusive write not performed
   * - ``tb_top_io_reset(_small)``
     - two resets of the home with I/O and caching traffic in flight, each
       followed by an I/O read and write presented from the first cycle after
       reset
   * - ``tb_top_lost_owner(_small)``
     - uncorrectable errors in a full set with dirty MESI and MEI owners and in
       its set-state word, the error record and interrupt, broadcast misses
       each with one victim (some dirty), the rebuild by software and traffic
       after it, and a correctable and an uncorrectable error in two ways met
       by one lookup, both recorded
   * - ``tb_top_amo(_small, _ref)``
     - the nine atomic operations at both widths and at six (32-bit) or five
       (64-bit) offsets in both beats and both halves of a word, each after a
       SWAP of a signed limit, from a MESI port, a MEI port and a port outside
       the domain. Then atomics to lines dirty or clean in a MEI or MESI owner,
       to shared lines and in lost sets (dirty owner and no holder), atomics
       racing a write-back and reads of one line, and two atomics to one line
       whose old values must show one order. ``_ref`` runs against the
       behavioural home and leaves out the lost sets
   * - ``tb_top_maint(_small, _ref)``
     - CLEAN_SHARED, CLEAN_INVALID and MAKE_INVALID against every lookup
       (none, the requester's own clean copy for CLEAN_SHARED, shared, a MESI
       owner clean and dirty, a MEI owner dirty, a lost set with a dirty owner
       and with no holder), each from a port in the domain and from one
       outside it. The memory image is checked at COMP, and again at the quiet
       point after it: the dirty value after a clean, never after
       MAKE_INVALID. Then the holders' states, a read from outside the domain
       and the line's filter entry. ``_ref`` runs against the behavioural home
       and leaves out the lost sets, because that home has no filter RAMs
   * - ``tb_top_wu(_small, _ref)``
     - WRITE_FULL and WRITE_PARTIAL against every lookup (none, shared, a
       MESI or MEI owner clean and dirty, a lost set with a dirty owner and
       with no holder), from a MESI port, a MEI port and a port outside the
       domain, then six byte-enable masks (one beat only, scattered bytes,
       all but one, all) over lines dirty in a MESI cluster, in a MEI cluster
       and in a lost set. Every holder must be invalid after the write, the
       memory write must be the merged line the model computes, and a read
       from outside the domain and the filter entry follow. ``_ref`` as for
       ``tb_top_maint``

The model computes every atomic's result with an ALU of its own and every
merged write over its own copy of the line, and registers each new line image
under a value id, so that data, memory writes and the write-order check
treat an atomic as a read of the line's latest value and a write of the
result, and a write unique as a write. An atomic is serialized at its old
line or at its GO, whichever the cluster sees first. Its old line travels on
DAT and its GO on RSP, so the cluster model and the model take the two in
either order. COMP must come after GO and after both beats of the old line,
as the specification's ATOMIC flow requires. An early COMP fails the test,
and the request then stays open until the old line arrives. An atomic whose
old line carries ``err`` writes no result, so its line keeps its value. The write data of an
atomic or a partial write carries random bytes where its byte enables are low,
which the home must ignore. A maintenance request is checked at its COMP
against the memory model's image at that moment: the snoop data after a
clean, the line's latest value when no data came, and after MAKE_INVALID the
memory value, from which the line's history starts again. On a line that an
I/O port read or wrote, a write unique or an atomic goes to the byte-level
order check as the bytes it writes.

Reset tests
~~~~~~~~~~~

The specification names two reset domains that can be reset alone: the home,
whose reset the memory controller and the I/O masters share, and each cluster,
which resets or powers off by dropping its link acknowledge. A reset of the
memory controller or of an I/O master alone is not supported, so it has no
test. Each domain is tested alone, in mid-traffic, and with an access in the
first cycle after its reset ends.

.. list-table::
   :header-rows: 1
   :widths: 16 24 60

   * - domain
     - case
     - tests
   * - home
     - alone
     - ``tb_top_reset_first(_small)`` (every link up and nothing in flight).
       Every top-level test also starts with a reset of the home
   * - home
     - in mid-traffic
     - ``tb_top_reset(_small)`` (credits held, dirty lines),
       ``tb_top_home_reset`` (memory reads in flight),
       ``tb_top_short_reset(_small)`` (resets of one cycle while data beats
       enter the slices),
       ``tb_top_io_reset(_small)`` (I/O bursts open),
       ``tb_top_reset_first(_small)``, and at unit level ``unit_fifo``,
       ``unit_sf(_small)``, ``unit_arb_hazard(_small)``, ``unit_xbar(_small)``,
       ``unit_iobridge(_small)`` and ``unit_regs(_small)``
   * - home
     - first cycle after, APB
     - ``tb_top_reset_first(_small)`` (setup phase in the first cycle,
       completed in the first access cycle), ``tb_top_short_reset(_small)``
       (the same after a reset of one cycle), ``unit_regs(_small)``
   * - home
     - first cycle after, caching ports
     - ``tb_top_reset(_small)`` (the first request of every port in the first
       cycle its link, credits and domain entry allow, after each reset),
       ``unit_cport(_small)`` (an acknowledge left high across the reset is
       not taken as the answer)
   * - home
     - first cycle after, I/O ports
     - ``tb_top_io_reset(_small)`` (a read and a write valid from the first
       cycle, not accepted before init is done)
   * - home
     - first cycle after, coherence handshake
     - ``tb_top_reset_coh(_small)`` (a coherence request held from the first
       cycle while the link is down is ignored, and an entry in the first
       cycle of the link completes). The harness also checks
       ``hn_cl_coh_ack`` low in every reset of every top-level test
   * - home
     - first cycle after, memory port
     - ``tb_top_reset_first(_small)`` (both ready signals high in the first
       cycle). The harness also checks them from the third cycle after every
       reset in every top-level test
   * - cluster
     - alone
     - ``tb_top_reset(_small)`` (the last port leaves the domain, drops its
       acknowledge and relinks while the others carry traffic),
       ``unit_cport(_small)`` (with the link held down by the register block)
   * - cluster
     - in mid-traffic
     - ``tb_top_link_loss(_small)`` (the acknowledge dropped with requests in
       flight, snoops held and a write-back waiting, which the specification
       makes a protocol error with a stated outcome), ``unit_cport(_small)``
       (dropped again and again under random traffic),
       ``unit_arb_hazard(_small)`` (a link lost with retried requests and
       credit grants held)
   * - cluster
     - first cycle after
     - ``tb_top_reset(_small)`` (the relinked port's first request in the
       first cycle it is allowed), ``tb_top_reset_coh(_small)`` (a coherence
       request held while the link is down, then an entry in the first cycle
       of the link), ``unit_cport(_small)`` (a response in the first cycle of
       the link)

Planned tests
~~~~~~~~~~~~~

These tests are planned and have no implementation yet.

* Protocol-error injection at the top level for the kinds OPCODE, DOMAIN,
  ATOMIC, GRANT and COH, with their outcomes. These kinds are tested today
  in ``unit_cport`` and ``unit_regs``. TAG, SNOOPRSP, LINK, HELD, AXI,
  RESEND (``tb_top_resend``, and in ``unit_regs``, ``unit_arb_hazard`` and
  ``slice_resend_err``) and CREDIT on REQ in the first cycle of a link
  (``tb_top_link_first``) run at the top level.
* Table remapping at the top level, with request, grant and snoop maps other
  than the reset ones. Only the policy bits are changed today.
* Upgrade races with a back-invalidation, with a MEI read and with an I/O
  write.

Formal proofs
-------------

``make formal`` proves the units whose rules simulation is least likely to
break by chance: the FIFO, the round-robin arbiter, the crossbar, the snoop
engine, the credit links of the caching port, the pending-line CAM and the
progress of the slice's request arbiter. Each unit has a proof
harness in ``formal/`` that drives its ports freely, restricts them only by
the rules of the specification, and states its properties on the ports. The
harnesses read the RTL unchanged. Proofs run in SymbiYosys with ``abc pdr``
and are full proofs, except the slice arbiter's two progress bounds, which
fail (see Known issues). The CAM's proof is a k-induction in ``smtbmc``
instead, because ``abc pdr`` had not closed it after 8 minutes of processor
time. The arbiter's proof uses both. Cover tasks run with ``smtbmc`` to the
depth given, to show that the restricted inputs still reach the interesting
states (a full FIFO, a request passed over N-1 times, a snoop answered with
data by both ports, a full receive buffer, the outbound credit limit).

Sizes. The crossbar, the snoop engine and the CAM are proved with the
package constants of ``formal/ihn_cfg_formal.sv``: two caching ports, one
I/O port, two slices and four trackers. The CAM's lines differ in one set
bit and one tag bit, which gives two lines in each of two sets. The FIFO is proved at depths 2, 3 and 4 with
4-bit entries, the arbiter with 2, 3 and 4 requesters, and the credit links
with two sources, 5-bit send credits (the specification's 31) and a receive
buffer of 4. The cover of the credit limit uses 3-bit credits (7).

Tracked values. Order, loss and duplication are proved with one tracked
entry: the harness picks any accepted entry, records its value and the number
of entries ahead of it, counts that number down on each exit, and asserts that
the entry is still inside and leaves exactly when the count reaches zero, with
its own value. Because the choice is free, the proof covers every entry. The
crossbar's data beats are compared on every control field and the low 8
bits of data, since the crossbar never looks at the data. The snoop engine
follows one freely chosen tracker slot and compares the low 2 bits of the
line.

The arbiter's proof runs ``ihn_arb`` with its tracker pool, port
arbitration and credit unit in a build of two ports (one caching, one I/O),
two trackers and two sets (``formal/ihn_cfg_arb_formal.sv``), with the
ports using classes 0 and 3. The harness feeds s1 to s5 from the arbiter's
own output, so that the set interlock is the real one. Its properties that
hold in every cycle are proved by k-induction at depth 6, and again with
``abc pdr`` together with the credit bound of every class. The admission
bound is shown to 36 cycles with ``abc bmc3``.

We took the bounds from the arbiter's rules, with A the age limit and P the
ports. The proof keeps A = 7, above the interlock of the other port (6 (P -
1) cycles), so that promotion alone serves most waits. A request that has
waited 2A cycles is urgent. It then loses at most one turn of the other
urgent port, the interlock behind the last op of its set and the reruns,
which the harness keeps short by its bound on a tracker's hold. A retried
port and class that has aged 2A cycles goes ahead of class 3, and its wait
counts only the cycles in which its class admits a credit grant, which never
exceed its age. It then loses the count and age latency and a grant to the
other port. We allow 4 cycles per port past 2A for both waits (2A + 4P, 22
cycles). On copies of the harness that were not kept, an admission bound of
2A + 4 failed at step 23 and one of 2A + 6 held to depth 30, so the bound
has about two cycles of margin.

Invariants of the arbiter. The k-induction closes at depth 6 with these
invariants, which the harness asserts along with its properties. The
harness counts the RETRY and CREDIT responses and the used credit grants of
every port and class, and the credit unit sees each of them one cycle later:

* the credit unit's retry and reservation counts equal the harness's counts
  less the RETRY, CREDIT or used grant of the previous cycle that has not
  reached them yet, and its non-zero flags follow from them
* the reservation total is the sum of the reservation counts plus the
  CREDIT of the previous cycle, and the free trackers plus the reservation
  used in the previous cycle cover it
* the arbiter's set of every tracker is the harness's, and a busy tracker
  has been held for at most 3 cycles
* the urgent port register is one-hot or empty and matches its index
* a port keeps at most one retried request or unused credit grant, none of
  a class it does not use, and a request it holds was offered with nothing
  open or as a granted re-send of a class it holds a grant for
* the arbiter's input wait of a port is non-zero exactly while the port
  holds a request, never below the harness's wait, and equal to it for a
  request that is not a granted re-send
* a port and class without retried requests has no credit wait, and its
  credit wait never exceeds its age in the credit unit

Neither bound is inductive with these. The credit wait counts only the
cycles in which the class admits a credit grant, so the induction step can
start from a wait at the bound with the grant still some admitted cycles
away, however deep it looks back. ``abc pdr`` finds the missing invariants
for the credit bound, and not within 5 minutes for the admission bound.

Invariants of the CAM. The k-induction of the CAM closes at depth 4 with
these invariants, which the harness asserts along with its properties. The
harness keeps its own view of every tracker (free, in its lookup, sleeping
or owner, with its line and its victim), and the invariants tie the CAM's
entries to it:

* a main entry is valid exactly while its tracker is not free, with the
  tracker's line, and a victim entry exactly while the victim is recorded,
  with the victim's line in its owner's set
* a tracker is in its lookup exactly in the cycle after its allocation
* a linked entry is valid and names a sleeper on its own line that is not
  being woken, and no two linked entries name the same sleeper
* every sleeper is either named by a linked entry or being woken, never both
* following the links from any main entry reaches an unlinked entry within
  NUM_TRK steps, so the links form no loop
* a line has at most one unlinked entry, its tail
* a line seen without an owner while requests sleep on it has an owner again
  in the next cycle

With these, the entries of one line form a single chain whose head is its
one owner or the sleeper being woken, which gives both properties.

Restrictions. These are the rules of the specification that the harnesses
assume:

* reset in the first cycle, and free afterwards
* crossbar: a lost link stays down for at least two cycles
* snoop engine: one snoop per tracker at a time, a port answers only a snoop
  it has received and only while its link is up, the domain does not change,
  and a lost link does not come back within the proof
* credit links: the cluster grants at most 31 credits and only while the
  home's request is high, and the inbound link comes up only on a drained
  buffer, as the adapter's handshake waits for it
* CAM: a tracker is allocated only when free, its lookup reaches s1 in the
  next cycle with its own line, only an owner records a victim or releases
  its line, a victim shares its requester's set and is never the line or
  victim of an allocated tracker (the way locks and the set interlock), and
  a victim is done only once recorded
* arbiter: a port holds its request until it is taken and keeps at most one
  retried request or unused credit grant open. While it holds a credit
  grant, its next request is a granted re-send of that class. A tracker is
  released within 3 cycles of its allocation, and one that waits only for
  its comp-ack stays so until released. A busy tracker offers at most one
  rerun per allocation, of its own set, held until taken. No register
  operation or sweep is requested, every link is up, every response path
  is ready, the reservations keep to the register's limit, and the age
  limit is 7 cycles

.. list-table::
   :header-rows: 1
   :widths: 12 46 14 12 8 8

   * - unit
     - property
     - kind
     - engine
     - result
     - time (s)
   * - ``ihn_fifo``
     - the tracked entry stays inside, moves one place per exit and leaves as
       the head with its value (order, nothing lost or duplicated). Count in
       range, ready and valid follow the count
     - full, depths 2, 3, 4
     - abc pdr
     - pass
     - 1
   * - ``ihn_rr_arb``
     - a held request is passed over by at most N-1 grants to others, one-hot
       grant of a requester only, grant index and valid
     - full, N = 2, 3, 4
     - abc pdr
     - pass
     - 0
   * - ``ihn_xbar``
     - requests of one port to one slice reach it in order, with their value,
       nothing lost or duplicated, two at most in flight. Nothing reaches a
       slice that its port did not send in the current session, so the queued
       requests of a lost link are dropped
     - full
     - abc pdr
     - pass
     - 32
   * - ``ihn_xbar``
     - every inbound response reaches the slice of its home tag in the next
       cycle, once. Inbound data beats of one port to one slice reach it in
       order, with their value and source, nothing lost or duplicated, three
       at most in flight. Nothing reaches a slice that its port did not send,
       and the beats queued for a lost link are dropped. A queued beat keeps
       its slice's input busy in the next cycle, and a pair with beats in
       flight waits at most NUM_PORTS cycles for its next beat to arrive
     - full
     - abc pdr
     - pass
     - 24
   * - ``ihn_xbar``
     - a snoop, response or data beat taken from a slice is the next message
       on its port's link, one per cycle, never over a message not yet taken,
       and the link shows nothing else
     - full
     - abc pdr
     - pass
     - 7
   * - ``ihn_xbar``
     - after a slice's beat 0 is taken, while that slice offers its beat 1 no
       other slice's beat is taken for that port
     - full
     - abc pdr
     - pass since the merge holds a port for a line's second beat. It failed
       before, with a trace of 4 cycles
     - 7
   * - ``ihn_snoop``
     - one message per expected port with the snoop's operation and line,
       done reported once per snoop and only when every expected port has
       answered or lost its link, every expected port with a live link
       snooped before done, the ports with data reported at done, done within
       NUM_TRK cycles of the last answer, a stray or repeated answer reported
       in the next cycle and counted for nothing, an awaited one not reported
     - full
     - abc pdr
     - pass
     - 59
   * - ``ihn_cport_tx``
     - no message on the link without a credit held, one source at a time,
       a sent message on the link in the next cycle with its value
     - full
     - abc pdr
     - pass
     - 1
   * - ``ihn_cport_rx``
     - credits held by the sender plus messages buffered never exceed the
       depth, a credit only on a link that stays up, a message refused exactly
       when it has no credit, nothing delivered that was not received
     - full (with ``ihn_cport_tx``)
     - abc pdr
     - pass
     - (above)
   * - ``ihn_hazard``
     - at most one owner of a line at a time, counting a request from a
       lookup that does not sleep or from its wake-up until its release, and
       a victim from s4 until it is done. Only a sleeping request is woken. A
       line left without an owner while requests sleep on it wakes one of
       them within two cycles (no lost wake-up)
     - full (k-induction, depth 4)
     - smtbmc bitwuzla
     - pass
     - 4
   * - ``ihn_arb``
     - a request taken from the slice input gets a tracker or a RETRY in
       that cycle, a re-send that uses a credit grant gets a tracker, a
       CREDIT answers a retried request of its port and class, a tracker is
       allocated only when free
     - full (k-induction, depth 6)
     - smtbmc yices
     - pass
     - 3
   * - ``ihn_arb``
     - a port and class with retried requests gets a CREDIT within 2A + 4P
       cycles in which its class admits a credit grant (A the age limit, P
       the ports), with the properties above
     - full
     - abc pdr
     - pass
     - 154
   * - ``ihn_arb``
     - every request is taken within 2A + 4P cycles of waiting. A granted
       re-send's wait counts only while some tracker is free
     - bounded, depth 36
     - abc bmc3
     - pass
     - 80
   * - covers
     - the states listed above, and a line with an owner and two sleeping
       requests
     - depth 10 to 16
     - smtbmc yices
     - pass
     - 2

The times are processor seconds of each task as sby reports them, from one
run of ``make formal`` with two tasks at a time on an 8-core machine with a
load of about 15 (287 s in all). The whole target, sby and Yosys included,
took 307 s of processor time (296 user, 10 system) and 217 s of wall time,
within the budget of 10 minutes of processor time on a 2-core machine. With
the arbiter's one bounded task of 18 cycles in place of its four tasks, the
target had taken 228 s of processor time and 220 s of wall time at a load
of about 25. A run before the CAM's proof became a k-induction and the
arbiter's run was added, on a more heavily loaded machine, took 271 s of
processor time and 534 s of wall time.

A task passes only on the status PASS. A known-issue task must end in FAIL.
An error, a time-out (``FORMAL_TIMEOUT``, 600 s a task), an undecided proof
or a status that is not understood fails the target, which prints one line
per task and ``build/formal/summary.txt``.

Before the target was committed, each harness was checked against a planted
fault in a copy of the RTL (a push while the link is down in the crossbar, an
output register loaded while full in its merge, a snoop slot that never
leaves collection, a send without a credit, a FIFO entry not written, a
lookup that ignores victim entries and a request linked behind a leaving
owner left asleep in the CAM), and each was caught. The two CAM faults were
run again on the k-induction: neither passes, each ends undecided on an
invariant that the fault breaks in the induction step (one tail per line,
and every sleeper named or being woken), which fails the target. The arbiter's harness fails at step 3 on an
arbiter that takes a request without its RETRY.

Every property is also written as a concurrent assertion in a bound checker,
so that it runs in every simulation test that contains the unit:

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - checker
     - what it checks
   * - ``ihn_fifo_order_chk``
     - each entry is numbered at its write, and the entry that leaves with
       each number carries the value written under it. The count equals the
       numbers in flight
   * - ``ihn_rr_arb_progress_chk``
     - a held request is passed over by at most N-1 grants
   * - ``ihn_xbar_order_chk``
     - the crossbar properties above
   * - ``ihn_snoop_collect_chk``
     - the snoop engine properties above, for every tracker slot. A domain
       change or a lost link while a snoop runs leaves the checks that depend
       on them out for that snoop
   * - ``ihn_cport_tx_credit_chk``, ``ihn_cport_rx_credit_chk``
     - the credit link properties above
   * - ``ihn_arb_chk``
     - the arbiter properties above. The waits are counted only in cycles in
       which the proof's restrictions hold (no register operation or sweep
       pending, every link up and response path ready, no port with more
       than one retried request or unused grant open, no tracker rerun twice
       in one allocation, aging on). The bound is 2A + 10P for both waits
       (2A at most 255), looser than the proof's. The admission bound also
       adds 6 cycles for each rerun that passes an urgent request
   * - ``ihn_hazard_owner_chk``
     - the CAM properties above, for every line. Each start of ownership
       (a lookup that does not sleep, a wake-up, a victim) is checked against
       every other owner, and each release, victim done and link to a
       leaving owner against the wake-up that must follow

The arbiter's checks were run, once added, in ``unit_arb_hazard`` seeds 1
and 2, ``unit_arb_hazard_small`` seeds 1 and 2, ``slice_flows`` seed 1 and
``tb_top_random`` seed 1, which passed, and in ``tb_top_saturation`` seed 1,
which failed on its two known target misses only. The other tests were not
run with them.

Cover points
------------

The cover points of the plan are SVA cover properties. ``make coverage``
counts their hits and fails when one of them is never hit (see Coverage
below). The first five stand for the corner cases of the requirements, and the
next two for a corrected filter error and a retry with a credit grant. These
seven sit in ``ihn_cov_slice``, bound into every slice, and ``ihn_cov_sf``,
bound into every filter (``dv/cover``), and are compiled into the coverage
builds only.
They watch the slice's boundary, where requests, snoops and answers are
canonical, and the filter's write port and error reports.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - cover point
     - hit when
   * - ``c_wb_snoop_cross``
     - a snoop leaves the slice for a port whose WRITE_BACK of the same line
       waits at the slice's input or was accepted and has no GO yet
   * - ``c_binv_dirty_mei_wait``
     - a tracker answers its requester after a SNP_UNIQUE of another line to
       a port that cannot hold S (MEI) came back dirty, while a request to
       that line waited (offered at the input after the snoop, or accepted
       and not yet answered)
   * - ``c_io_partial_dirty``
     - an I/O port's WRITE_PARTIAL gets its GO after a snoop of its line,
       with its home tag, came back dirty
   * - ``c_exit_snoops_in_flight``
     - a port leaves the domain with its link up while a snoop to it is
       unanswered
   * - ``c_ue_owned_set``
     - the filter reports an uncorrectable error in a set where the last
       write of some way left it UC or UD
   * - ``c_ce_written_back``
     - the filter reports a corrected error
   * - ``c_resend_granted``
     - a request that uses a credit grant (a re-send after RETRY) is accepted
   * - ``c_both_engines``
     - both send engines of the data path start in one cycle
       (``ihn_dp_outbound_chk``)
   * - ``c_memory_slot``
     - the line buffer read slot goes to a memory write
       (``ihn_dp_outbound_chk``)

The list is in ``dv/cover/cover_points.txt``. The report also prints the
other cover properties of the checkers (for example ``c_merge_beat`` and
``c_atomic_beat``) with their hits, without a target.

Besides the cover points, the tests report what they exercised:

* Counters that the tests print. Every top-level test prints the model's
  count of requests serialized, snoops, back-invalidations and memory writes.
  The smoke, random, reset, saturation and three lost-set tests also print
  requests, retries, grants and snoops per port, stores, loads, silent drops,
  cancelled write-backs, and AR, AW and R beats per slice. ``slice_flows`` prints the flow starts, victims, lost-set lookups
  and reruns, and ``unit_sf`` the lookups, injected errors and lookups with
  every way locked. Every top-level test with a measure window prints, per
  slice, the mean and longest tracker lifetime from allocation to release
  (``ihn_tb_life_mon``) and the mean and longest wait of granted re-sends at
  the slice input (``ihn_tb_resend_mon``). Neither fails a test.
* Counters that fail a test when zero. ``unit_arb_hazard`` fails if it saw no
  link-cycle wake-up, retry, credit grant, aged credit grant, debug read,
  lost-flag clear, move to the comp-ack table, table release, wake-up behind
  a table line, stray COMP_ACK, give-back or dropped give-back. ``tb_top_backinv`` fails with no back-invalidation and
  ``tb_top_lost_owner`` with no dirty victim.

Coverage
--------

The simulator counts no line or branch coverage, so ``make coverage`` runs a
few tests in Verilator with ``--coverage-line`` and ``--coverage-user``. The
figures are those of Verilator 5.052, computed from its merged coverage data
by ``dv/cover/coverage_report.py`` over the files under ``rtl/`` only:

* **Lines.** Verilator counts each block of procedural statements (an
  ``always`` body, a branch of an ``if`` or ``case``, a function body) and
  names the source lines it holds. We count a line as hit when every block
  that holds it ran. Continuous assignments are not counted.
* **Branches.** Verilator counts both arms of every ``if``, the implicit
  ``else`` included, and both arms of every ``?:``. We report the share of
  arms taken. ``case`` items count as blocks, not as branches.
* Counts are summed over the instances of a module, so a line or arm is hit
  when any instance reached it. Code inside a ``generate`` branch that the
  build does not elaborate has no points and is not counted.

The target is 90 % of lines and 90 % of branch arms after exclusions, and
every cover point of the plan hit at least once.

Coverage is given per build. The runs of each build are merged and reported
on their own, and each build must meet the line and branch targets. The cover
points are counted on the small build's runs. Each bench of the top-level
tests is built once per design build with the checkers and the cover modules,
and every top-level run of that build shares the build, as does each unit test
with its own. Only the RTL, the cover modules and ``ihn_dp_outbound_chk``,
which holds two of the cover points, are instrumented
(``dv/cover/coverage.vlt``), since the figures read the RTL only. The other
checkers run their assertions uninstrumented.
Each run below is one seed. The plain random run is left out of the small
build, because both of its variants carry its caching traffic.

The large build runs the code that only it elaborates (six caching ports, four
slices, 64 trackers) with the random test and its I/O variant, and reaches the
I/O bridges, the register block and the filter's victim classes with the exit
tests and the unit benches of the registers, the filter and the I/O bridge.
The random runs are kept short: the plusarg ``+random_phase_cycles=1500`` cuts
each of the four traffic phases from 6,000 to 1,500 cycles. The C++ of every
coverage build is compiled with ``-O0``, split into files of about 20,000
statements (``--output-split``) and joined into eight groups
(``--output-groups``), which Verilator's make compiles ``COVERAGE_BUILD_JOBS``
at a time (4, or ``JOBS`` when that is 1 or 2). With four groups a group of
the large bench took 2 to 3.5 GB to compile.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - run
     - what it adds
   * - ``tb_top_random_small`` with ``+random_noncaching``, seed 1
     - write unique, atomics and maintenance beside the caching traffic
   * - ``tb_top_random_small`` with ``+random_io``, seed 1
     - the I/O bridge beside the caching traffic
   * - ``tb_top_exit_snoops_small``, seed 1
     - exits with snoops in flight
   * - ``unit_regs_small``, seed 1
     - register accesses and error records that the top-level tests leave out
   * - ``unit_sf_smoke_small``, seed 1
     - filter errors, locked ways and the victim classes
   * - ``tb_top_random`` (large build) with ``+random_phase_cycles=1500``,
       seed 1
     - the large build's ports, slices and trackers under random caching
       traffic
   * - ``tb_top_random_io`` (large build) with ``+random_phase_cycles=1500``,
       seed 1
     - the large build's I/O bridges beside the caching traffic
   * - ``tb_top_exit`` and ``tb_top_exit_snoops`` (large build), seed 1
     - exits, with snoops in flight, on every port of the large build
   * - ``unit_regs`` and ``unit_sf_smoke`` (large build), seed 1
     - the large build's register block and filter, with its victim classes
   * - ``unit_sf`` and ``unit_iobridge`` (large build), seed 1
     - the filter pipeline against its C model, with errors injected into its
       RAMs, and the I/O bridge under AXI bursts that include ones breaking
       the AXI rules, against a model of the slices' line requests

A run fails the target when it does not build, fails its own checks, times out
(``COVERAGE_TIMEOUT``, 1,800 s) or leaves no coverage data. The report fails
on an unparsed line of the data, an exclusion without a reason, one whose
lines no longer hold its text, one that matches no point of a kind it names,
and a cover point missing from the data. A missed figure or
a cover point with no hit fails the target too, unless ``COVERAGE_KNOWN`` is
set for that build (``COVERAGE_KNOWN_small`` or ``COVERAGE_KNOWN_large`` in
``dv/coverage.mk``) while the miss stands in the known issues below. Both
reports are printed before the target fails. They are left in
``build/coverage/report_small.txt`` and ``report_large.txt``, with the points
not hit in ``missed_small.txt`` and ``missed_large.txt``.

Exclusions are listed in ``dv/cover/exclusions.txt``, one a line, as the file,
a line range, the kinds (``line``, ``branch`` or both), a quoted part of the
range's first line, for a range of several lines a quoted part of its last
line, and the reason. The report reads each excluded file and fails when a
line of the range no longer holds its text, so that an edit which moves the
excluded code is caught before the figures are taken. The range is then
moved, or the exclusion dropped, by hand. A kind that matches no point of
its range fails the report as well.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - excluded
     - reason
   * - ``ihn_secded_enc`` lines 15 to 44, lines and branches
     - constant functions that compute the check and parity masks at
       elaboration and never run in simulation
   * - ``ihn_secded_dec`` lines 19 to 30, lines and branches
     - the same for the bit positions
   * - ``ihn_tracker_entry`` lines 721 and 722, branches
     - the hold of an atomic's COMP for a requester that sends no COMP_ACK.
       Only an I/O port is such a requester, and the I/O bridges issue no
       atomics (``a_atomic_from_cport`` of ``ihn_slice_atomic_chk`` asserts
       it at the top level, and only the slice bench drives the case). Both
       arms of the ``if`` on line 721 are dropped, the else arm taken by
       every other send to an I/O port included. The two lines hold no line
       point of their own

The small build's figures are those of ``make coverage SEEDS=ci``, the run
that CI makes, and the large build's those of ``make coverage
COVERAGE_BUILDS=large COVERAGE_BUILD_JOBS=3 COVERAGE_JOBS=2``, both on the
present design. Every run of both builds passed, and the runs of each build
meet every target that applies to it. The large build's figures are those of
commit fd29105, with the reference model's fix of the snoop of a reused
tracker (see the known issues), which ``cov_random_io_large`` needed. The
target took 25 minutes on the clock and 36 minutes of processor time, 885 s
of it on the clock in the build of the top-level bench. The large build's
miss of the branch target is no longer a known issue, and
``COVERAGE_KNOWN_large`` is clear. The small build's figures are those of the
clean-clone ``.ci/run`` of commit 1b9f3aa (``make coverage SEEDS=ci``), with
the present exclusions and ``tb_top_wb_race_small`` among its runs. The large
build's figures were taken on an earlier RTL, while the tracker entry's
exclusion still named lines 636 and 637, so they leave out the two arms of
the data path's ``if (|beat_lands)`` there and count the two arms of the
atomic's hold in their place. They have not been measured with the present exclusions
and RTL.

.. list-table::
   :header-rows: 1
   :widths: 30 20 25 25

   * - figure
     - target
     - small build
     - large build
   * - lines
     - 90 %
     - met. 1,778 of 1,836 hit, 96.8 % (18 excluded)
     - met. 1,698 of 1,753 hit, 96.9 % (18 excluded), earlier RTL
   * - branch arms
     - 90 %
     - met. 1,261 of 1,332 hit, 94.7 % (10 excluded)
     - met. 1,228 of 1,294 hit, 94.9 % (10 excluded), earlier RTL
   * - cover points
     - every one hit
     - met. Fewest hits: ``c_io_partial_dirty`` 3, ``c_ue_owned_set`` 3,
       ``c_ce_written_back`` 4, ``c_binv_dirty_mei_wait`` 5,
       ``c_exit_snoops_in_flight`` 5, ``c_wb_snoop_cross`` 10
     - counted on the small build only. The eight runs do not hit
       ``c_resend_granted``, ``c_atomic_beat``, ``c_back_to_back``,
       ``c_engine_held``, ``c_forward_last_write``, ``c_forward_write``,
       ``c_narrow``, ``c_refused_beat``, ``c_two_writes`` or ``c_wide`` on
       the large build

The units under 90 % on the large build are ``ihn_decide`` (75.9 % of lines,
74.4 % of arms), ``ihn_tracker_entry`` (75.5 % of lines), ``ihn_arb_credit``
(89.0 % of lines, 70.0 % of arms), ``ihn_datapath`` (4 of 6 arms),
``ihn_arb`` (79.4 % of arms), ``ihn_amo_alu`` (83.3 % of lines, 82.1 % of
arms) and ``ihn_dp_inbound`` (88.1 % of arms). The I/O bridge, the register
block and the filter are at 90 % or more in both figures. The points not hit
are in ``build/coverage/missed_small.txt`` and ``missed_large.txt``.

On the large build the Verilator builds of the unit benches took 68 to 102 s
on the clock, and that of the top-level bench 1,621 s, with three C++ groups
compiled at a time on a machine shared with other jobs. The Verilator process
of the top-level bench held 4.5 GB until its C++ compile ended, beside about
2 GB for each group being compiled. The runs took 550 s on the clock
(``cov_random_large``), 204 s (``tb_top_exit``, 70 s of processor time),
334 s (``tb_top_exit_snoops``, 195 s of processor time) and at most 32 s for
each unit bench. The small build's target took 483 s on the clock and 7.8
minutes of processor time, with the Verilator builds of its two unit benches
already in place from an earlier start (about 50 s each).

The cover properties ``c_back_to_back``, ``c_engine_held``,
``c_forward_last_write``, ``c_forward_write``, ``c_refused_beat`` and
``c_two_writes`` of the checkers were not hit. They are not plan cover
points.

Targets
-------

The latency figures count from acceptance at the slice, the handshake at the
slice's request input, as the requirement does. An unloaded request is
accepted at the slice in the second cycle after the one in which its REQ is
valid at the port. All figures below are from ``make test``, on the large
build unless stated.

.. list-table::
   :header-rows: 1
   :widths: 22 44 34

   * - target
     - measurement
     - result
   * - unloaded miss, at most 6 cycles from acceptance to AR valid
     - ``slice_flows``: one read to a line no cluster holds, from acceptance
       to ``hn_mem_ar_valid``, failing above 6. ``tb_top_latency``: one read
       at a time from every port, from acceptance at the slice's request
       input to AR valid, failing above 6
     - met. 5 cycles in ``slice_flows``, and in ``tb_top_latency`` on every
       request of seeds 1 to 8 (7 from request valid at the port). The seed
       picks the test's lines, and so their slices, but the test adds no
       random delay, so the figure does not change with it. ``make test``
       runs seed 1, and seeds 2 to 8 were run with ``tb_top_latency.seeds``
       set on the command line
   * - owned read, at most 6 cycles from acceptance to the snoop
     - ``slice_flows``: a read of a line another cluster holds dirty, from
       acceptance to the snoop leaving the slice, failing above 5 (the
       crossbar and adapter add 1 cycle on the way to the owner).
       ``tb_top_latency``: from acceptance at the slice to snoop valid at the
       owner's port, failing above 6
     - met. 5 cycles in ``slice_flows``, and 6 at the owner's port in
       ``tb_top_latency`` on every request of seeds 1 to 8 (8 from request
       valid at the port)
   * - highest class waits at most 32 cycles for a tracker, every request at
       most 128
     - The target holds for a load of 32 line requests outstanding on every
       port, the I/O ports included (256 in flight). An I/O bridge may hold
       up to 128 read and 64 write line requests, and a larger I/O load than
       32 can exceed the 128-cycle bound, which is not checked.
       ``tb_top_saturation``: every caching port keeps 32 requests
       outstanding, and every I/O port 32 random one-line reads and writes
       (INCR bursts of two full beats, half of the writes partial), all over
       the same 4,096 lines. Memory latency is fixed at 100 cycles, with no
       memory or I/O backpressure. After 2,000 cycles of warm-up, the wait of
       each caching request whose tracker is allocated in the next 10,000
       cycles is taken from its first send at the port to that allocation in
       the slice, and the maximum is reported per class, with the port,
       request, line and cycles of the first request that reached it and the
       parts of its wait. The test also prints
       the wait at the slice input before allocation, the port's own figure
       (first send to last re-send) and the mean load in flight over the
       window. The bridge retries its line requests inside the block, so
       the wait of an I/O request for a tracker is not seen at the AXI port
       and is not measured
     - both missed. Over seeds 1 to 8 (``make test``) the highest class
       waits at most 136 cycles and every request at most 212, both on seed
       3 (see the table below). Seeds 9 to 24, run with
       ``tb_top_saturation.seeds`` set on the command line, reach 145 cycles
       in the highest class (seed 18) and 287 for any request (seed 14). No
       seed meets the 32-cycle bound, and seed 4 alone meets the 128-cycle
       bound. The load in flight is 255 on average on every seed (191 at the
       caching ports and 64 at the I/O ports). With the caching ports alone
       (``tb_top_saturation_caching``, seeds 1 to 16) the highest class
       waits 13 to 57 cycles and any request 68 to 118, so that load meets
       the 128-cycle bound on every seed and the 32-cycle bound on seeds 2,
       3, 6, 7, 8, 10, 12 and 14
   * - streaming reads at 90 % of the slices' AXI read bandwidth, one lookup
       per cycle per slice
     - ``tb_top_streaming``: four caching ports each read their own quarter
       of 4,096 lines in turn with READ_ONCE, up to 64 outstanding each,
       memory latency 100 cycles, no memory backpressure. R beats per slice
       over 6,000 cycles after 1,500 of warm-up, against one beat per cycle
       per slice. ``ihn_arb_chk`` asserts one pipe operation per cycle per
       slice
     - missed on every seed. 82.2 % at worst over seeds 1 to 8 (seed 2) and
       89.5 % at best (seed 7). The spread follows the random line pool,
       which loads the slices unevenly. On seed 2 a read of slice 0 waits 91
       cycles for a tracker on average, against 5 to 6 cycles in the other
       slices
   * - read data of other ports not held by a slow port (second review)
     - ``tb_top_slow_port``: the fast ports' data beats per cycle alone and
       beside a port held to one data credit every 4 cycles. Each port must
       keep 90 %
     - met on every seed. Over seeds 1 to 8 each fast port keeps 98.8 to
       100.4 % of its own rate (1.803 to 1.811 beats per cycle alone, 1.795
       to 1.800 beside the slow port). Small build, seeds 1 to 8: 98.9 to
       100.3 % (0.348 to 0.350 and 0.346 to 0.349 beats per cycle)
   * - exit sweep at most 8 cycles per set, coherence acknowledge at most
       16 cycles after the later of the sweep's end and the last tracker
       finish (specification bound)
     - ``tb_top_exit`` and ``tb_top_exit_snoops``, both builds: every set of
       every slice passed once by a sweep, the time from first to last sweep
       operation per slice, and the acknowledge against the sweep's end and
       the finish of the tracker that snooped the port, failing above the
       bounds
     - met. 1.00 cycles per set (1,024 cycles in the large build, 512 in the
       small), the first sweep operation 8 cycles after the exit request, and
       the acknowledge 6 cycles after the later event in every round of both
       tests (seeds 1 and 2, small build seed 1), except the long answer
       round, where it falls 8 cycles after the answer and before the tracker
       finishes
   * - 575 MHz at the slow and fast corners
     - ``make synth``: setup slack of the synthesized netlist at the slow
       corner (ASAP7 RVT, SS libraries, register-file macros) against
       ``syn/ihn_top.sdc``, with ideal clocks and wires estimated by fan-out.
       Worst setup and hold slack after place and route at both corners
       (``make pnr``)
     - missed at synthesis after five attempts on the large build: -31.0 ps
       worst, -201.3 ps total over 24 of 411,465 endpoints (``make
       synth``). The small build meets it with 101.1 ps to spare (``make
       synth SYNTH_BUILD=small``). After layout, missed: the whole builds
       are not laid out, and of the twelve units of the small build
       (``make pnr``) nine meet setup and hold at both corners, ``ihn_arb``
       misses setup by 4.4 ps, and ``ihn_sf``, ``ihn_datapath`` and
       ``ihn_iobridge`` are left with router DRC violations and not timed
       after routing (see Known issues)

Tracker waits under the saturation load
---------------------------------------

``tb_top_saturation`` prints, for each class, the request that first
reached the class's longest wait and the parts of that wait: the adapter
(first send at the port to the crossbar handshake, with the cycles the
request was held at the adapter's output in parentheses), the crossbar, the
slice input, the retry to its credit grant, and the grant to the
allocation. The figures are from ``make test TESTS=tb_top_saturation``.

.. list-table::
   :header-rows: 1
   :widths: 6 10 32 10 42

   * - seed
     - class 3 worst
     - request and parts
     - any class worst
     - request and parts
   * - 1
     - 103
     - port 2 READ_UNIQUE, cycles 2953 to 3056. Adapter 51 (1), crossbar 51, input 1
     - 164
     - class 0, port 2 READ_UNIQUE, cycles 2914 to 3078. Adapter 1, crossbar 4, input 25, retry 27, grant 107
   * - 2
     - 86
     - port 1 READ_SHARED, cycles 4852 to 4938. Adapter 85 (42), crossbar 1
     - 163
     - class 0, port 2 READ_SHARED, cycles 12260 to 12423. Adapter 9, crossbar 1, input 54, retry 42, grant 57
   * - 3
     - 136
     - port 2 EVICT, cycles 8487 to 8623. Adapter 135 (38), crossbar 1
     - 212
     - class 0, port 2 READ_SHARED, cycles 8470 to 8682. Adapter 110 (38), crossbar 1, input 40, retry 10, grant 51
   * - 4
     - 74
     - port 0 EVICT, cycles 6217 to 6291. Adapter 73 (0), crossbar 1
     - 124
     - class 0, port 0 CLEAN_UNIQUE, cycles 6165 to 6289. Adapter 1, crossbar 1, input 6, retry 38, grant 78
   * - 5
     - 101
     - port 0 READ_SHARED, cycles 3901 to 4002. Adapter 100 (0), crossbar 1
     - 172
     - class 0, port 0 READ_UNIQUE, cycles 3893 to 4065. Adapter 50 (36), crossbar 21, input 35, retry 34, grant 32
   * - 6
     - 104
     - port 5 READ_UNIQUE, cycles 4332 to 4436. Adapter 103 (0), crossbar 1
     - 178
     - class 0, port 3 READ_SHARED, cycles 6148 to 6326. Adapter 1, crossbar 1, input 28, retry 36, grant 112
   * - 7
     - 78
     - port 0 READ_ONCE, cycles 5835 to 5913. Adapter 76 (12), crossbar 2
     - 158
     - class 0, port 0 READ_SHARED, cycles 5758 to 5916. Adapter 21, crossbar 1, input 34, retry 26, grant 76
   * - 8
     - 102
     - port 4 READ_SHARED, cycles 4010 to 4112. Adapter 89 (31), crossbar 11, input 2
     - 181
     - class 0, port 5 READ_ONCE, cycles 10432 to 10613. Adapter 30 (29), crossbar 41, input 19, retry 61, grant 30

Other make targets
------------------

.. list-table::
   :header-rows: 1
   :widths: 14 56 30

   * - target
     - what it does
     - status
   * - ``lint``
     - Verilator ``-Wall`` and slang on both builds, with the RAMs in flops
       and on the macro models, every waiver with a reason. The checkers are
       linted by slang only
     - in CI
   * - ``test``
     - every seed of every test in ``dv/tests.mk``
     - in CI, with the known issues listed below
   * - ``elab``
     - synthesis lint with chip rules on both builds: no latch,
       combinational loop, undriven or multiply driven net
     - in CI
   * - ``mutants``
     - one-line RTL faults of ``mutants/table.tsv``, each run against its
       test (see ``doc/mutants.rst``)
     - in CI. 32 rows, 29 killed, 2 proved equivalent by eqy, 1 waived
   * - ``model``
     - the message model and the pipeline model with rumur
     - outside CI
   * - ``coverage``
     - line and branch coverage of the RTL and the cover points, measured in
       Verilator per build, five runs of the small build and one of the
       large (see Coverage)
     - in CI. With the runs before the benches were shared: small build
       met, 97.6 % of lines, 96.1 % of branch arms, every cover point hit.
       Large build with its one run 91.6 % of lines, 81.1 % of branch arms
       (missed, a known issue). About 48 minutes of processor time in all.
       The large build's added runs have no figures yet (see known issues)
   * - ``formal``
     - SymbiYosys proofs at small sizes (see Formal proofs)
     - in CI. 21 tasks pass, 351 s of processor time (see Formal
       proofs)
   * - ``synth``
     - synthesis of ``SYNTH_BUILD`` (``large`` by default, or ``small``, or
       both) for ASAP7 with ``IHN_ASAP7`` defined, so that the RAM wrapper
       tiles arrays over 4,096 bits from the register-file macros, then
       setup timing at the slow corner against ``syn/ihn_top.sdc``.
       ``syn/check_synth.py`` reads the summary, prints worst and total
       negative slack, cell area, flop and macro counts and the worst paths,
       and fails on a missing section, an unparsed line or negative slack.
       Four threads (``SYNTH_THREADS``)
     - outside CI. Large build: fails, missed by 31.0 ps (see known issues),
       1,809,104 cells, 421,527 um2 of which 171,901 um2 are 628 macros,
       337,494 flops, in about 15 minutes and 10 GB beside other jobs. Small
       build: passes with 101.1 ps to spare, 555,598 cells, 122,094 um2 of
       which 45,956 um2 are 170 macros, 106,767 flops
   * - ``pnr``
     - the small build unit by unit (``PNR_UNITS``, or the units that
       ``PNR_TOP`` names; ``ihn_top`` is the whole build): each unit is
       synthesized alone and laid out by the stock OpenROAD-flow-scripts
       flow with ``syn/config.mk`` and ``syn/ihn_top_layout.sdc`` at the
       slow (setup) and fast (hold) corners. ``syn/check_layout.py`` reads
       the summary that the final-report hook writes (setup and hold slack
       at both corners, area, utilization, macros, power, unrouted nets and
       router DRC count), and fails on a missing section, an unparsed line,
       an unrouted net, a DRC violation or negative slack. The routed
       netlist is then proved equal to the unit's RTL, and ``pnr-gates``
       runs ``gates_reset`` and ``gates_smoke_small`` on the whole small
       build's synthesized netlist from unknown flop values
     - outside CI, fails. Nine of the twelve units pass every check;
       ``ihn_arb`` misses setup at the slow corner by 4.4 ps, and
       ``ihn_sf``, ``ihn_datapath`` and ``ihn_iobridge`` are left with router
       DRC violations (see the README's Layout and the known issues). Both
       gate-level tests pass on the small build's netlist of the present RTL. The whole builds were not laid out
   * - ``ci``
     - ``lint``, ``test``, ``elab``, ``mutants``, ``coverage`` and ``formal``
     - 5,437 s on 8 cores for the last clean-clone ``.ci/run`` before the
       batches and the CI length of the random tests. About 253 minutes of
       processor time projected with them, against the aim of 150 (missed,
       see Cost of CI). ``.ci/run`` writes each target's times to
       ``build/ci_times.txt``

Known issues
------------

Failing tests and missed targets:

* Two sets of runs left CI for ``make test`` and ``make coverage`` to bring
  it within its time (see Cost of CI): the large-build runs of the directed
  tests that have a small-build twin, and the large build's coverage, which
  meets both targets under ``make coverage`` (see Coverage).
* The large build's coverage figures have not been measured with the
  present exclusions and RTL (see Coverage).
* ``make test SIM=verilator`` has not been run to its end in one call. We
  ran it in parts on a machine loaded by other jobs (load average 11 to 23
  on 8 cores), every C++ build at ``-O0``. The unit tests ran every seed
  through ``make test``, for example:

  .. code-block:: sh

     make test SIM=verilator TESTS="unit_fifo unit_first_set unit_ram ..." \
         JOBS=2 VERILATOR_BUILD_JOBS=1 VERILATOR_BUILD_OPT=-O0

  The top-level tests ran from one build of each bench and build, by naming
  their result files to make: seed 1 of every test first, then every other
  seed of the small build and some of the large. ``BUILD`` picks the build
  and ``TESTS`` lists its top-level tests:

  .. code-block:: sh

     make -k -j3 SIM=verilator BUILD=large TESTS="tb_top_smoke tb_top_random ..." \
         VERILATOR_BUILD_JOBS=2 VERILATOR_BUILD_OPT=-O0 \
         build/test/tb_top_random_1.result build/test/tb_top_smoke_1.result ...

  The rows from ``unit_amo`` to ``unit_regs_small`` are from the round
  before this one, on the RTL as it stood before its last merges (the
  filter RAMs' read registers, the registered class floors of the tracker
  pool and the pending-pick mask of the memory interface), and were not run
  again. Every other row is from this round, on the RTL of commit d8b44bd,
  before the second place per beat index and the arbiter's starvation
  guard were merged. Those two changes have not been run in Verilator.

  .. list-table::
     :header-rows: 1
     :widths: 40 20 40

     * - test
       - seeds
       - result
     * - ``unit_secded``, ``unit_rr_arb``, ``unit_ram``, ``unit_ram_asap7``
       - 1 and 2 each
       - pass
     * - ``unit_fifo``
       - 1 to 3
       - pass
     * - ``unit_first_set``, ``unit_reset_sync``
       - 1
       - pass
     * - ``unit_sf_smoke``, ``unit_sf_smoke_small``
       - 1 to 3, 1
       - pass
     * - ``unit_sf``, ``unit_sf_small``
       - 1 to 3 each
       - pass
     * - ``unit_arb_hazard``, ``unit_arb_hazard_small``
       - 1 to 3, 1 and 2
       - pass (``unit_arb_hazard`` seed 1 failed in the round before,
         before its bench change)
     * - ``unit_memif``, ``unit_memif_small``
       - 1 and 2, 1
       - pass
     * - ``slice_flows``
       - 1 to 4
       - pass
     * - the other ten slice tests, ``slice_review_relink`` to
         ``slice_table_release``
       - 1 (``slice_cancel_merge`` 1 and 2)
       - pass
     * - ``unit_amo``, ``unit_amo_small``
       - 1 and 2, 1
       - pass
     * - ``unit_datapath``, ``unit_datapath_small``
       - 1 to 3, 1
       - pass (``unit_datapath_small`` failed before its bench change)
     * - ``unit_cport``, ``unit_cport_small``
       - 1 to 3, 1 and 2
       - pass
     * - ``unit_xbar``, ``unit_xbar_small``
       - 1 and 2, 1
       - pass
     * - ``unit_regs``, ``unit_regs_small``
       - 1 and 2, 1 and 2
       - pass
     * - ``unit_iobridge``
       - 1 to 3
       - pass (seeds 2 and 3 failed before the bench change below)
     * - ``unit_iobridge_small``
       - 1
       - pass
     * - ``tb_top_held_small``
       - 1
       - pass (failed before the bench change below)
     * - ``tb_top_io_ids_small``
       - 1
       - fails as in the simulator, a listed known issue (R at 0.811 beats
         per cycle)
     * - the other 30 top-level tests of the small build
       - 1
       - pass
     * - the small build's random tests (``tb_top_random_small`` and its
         ``noncaching`` and ``io`` variants)
       - 2 to 8 each
       - pass (72 to 123 s a run)
     * - ``tb_top_link_loss_answered_small``, ``tb_top_io_coherent_small``
       - 2, 2 and 3
       - pass
     * - ``tb_top_random``, ``tb_top_random_noncaching``,
         ``tb_top_random_io``
       - 1
       - pass (938 to 976 s a run, against the limit of 1,200 s)
     * - ``tb_top_saturation``, ``tb_top_saturation_caching``
       - 1
       - fail as in the simulator, listed known issues (the highest class
         waits 129 and 38 cycles against 32, and the longest wait is 220
         and 91 cycles against 128)
     * - ``tb_top_streaming``
       - 1
       - fails as in the simulator, a listed known issue (85.0 % of the
         read bandwidth against 90 %)
     * - ``tb_top_io_ids``
       - 1
       - fails as in the simulator, a listed known issue (R at 0.930 beats
         per cycle)
     * - ``tb_top_io_selftest``
       - 1 and 2
       - pass
     * - ``tb_top_held``
       - 1
       - pass, from the build made before the test's change below
     * - the other 46 top-level tests of the large build
       - 1
       - pass
     * - ``tb_top_smoke``, ``tb_top_exit``, ``tb_top_f1`` to ``tb_top_f4``,
         ``tb_top_stray``, ``tb_top_io_smoke``, ``tb_top_io_reset``,
         ``tb_top_maint``, ``tb_top_reset_first``
       - 2
       - pass
     * - ``tb_top_io_coherent``
       - 2 and 3
       - pass

  ``unit_datapath_small`` seed 1 failed in cycle 34 with "strobed bytes
  differ from the model" because of a Verilator fault (see the weaknesses
  below): every worker that had waited in ``send_cfg`` then sent its line to
  tracker 31, the last worker's. ``unit_arb_hazard`` seed 1 failed in cycle
  2870 with "no table line waits for the muted port". Verilator's random
  stream gave the muted port no caching request in the 150 cycles of traffic
  of that case, where a port makes about 12 new requests in 1,000 cycles.
  The bench now runs the traffic on, at most 3,000 more cycles,
  until the port owes a COMP_ACK. Seed 1 needed 56 more cycles, and none of
  the simulator's runs needed any.

  ``unit_iobridge`` seeds 2 and 3 failed in the bench, which left ``rst_n``
  and ``regs_io_init_done`` undriven until its first falling edge. From a
  random start state the bound checkers then ran at the first rising edge
  over random flops (``a_burst_count`` of ``ihn_iobridge_rd_chk`` in seed 2,
  ``a_count_range`` of the split queue's ``ihn_fifo_chk`` in seed 3). Both
  are now low from time 0. The flops take their reset at the first rising
  edge, so the bench's checks of ready in reset or init and of B and R valid
  in reset leave out that one edge. The valid check used to leave out two.
  Every seed of ``unit_iobridge`` and ``unit_iobridge_small`` passes in
  Verilator and in the simulator with the change. ``unit_iobridge_small``
  seed 1, which failed in cycle 7873 with a second READ_ONCE of a FIXED
  burst's line, passes on the present bridge.

  ``tb_top_held_small`` seed 1 failed in cycle 3446 with "PERR_COUNT 4,
  expected 5 HELD errors", a fault of the test. Port 0 had taken line
  ``0xdd1a97`` with READ_UNIQUE in cycle 1221 of the random traffic and
  still held it in E when the test chose it for MAKE_INVALID. The test's
  wait for a clean copy then ended before its READ_SHARED was sent, and it
  took that READ_SHARED for the rule-breaking request. It read the error
  record as soon as the READ_SHARED completed, before the MAKE_INVALID had
  reached the slice. The test now evicts any copy the holder has before
  the READ_SHARED, and looks for the request only once the holder's
  directed queue is empty. In the same run the holder now evicts the line
  in cycle 3322, and the MAKE_INVALID is recorded. ``tb_top_held`` and
  ``tb_top_held_small`` pass in the simulator with the change.

  Make builds each bench and build once, as below (``VERILATOR_BUILD_JOBS=2``,
  ``-O0``, times on the clock on the loaded machine). Verilator splits the
  C++ of a build into as many files as it has build jobs, so the plain
  large bench compiles as two files of about 170 modules each.

  .. list-table::
     :header-rows: 1
     :widths: 28 24 22 26

     * - bench and build
       - Verilator
       - C++ compile
       - peak memory
     * - plain bench, large build
       - 26.3 minutes (12.1 minutes of processor time)
       - 7.3 minutes
       - 4.1 GB in Verilator, 7.8 GB in the compile
     * - I/O self-test bench, large build
       - 11.8 minutes
       - 5.7 minutes
       - 3.8 GB in Verilator, 7.3 GB in the compile
     * - behavioural home, large build
       - 11 s
       - 2.8 minutes
       - under 1 GB
     * - plain bench, small build
       - 69 s
       - 2.8 minutes
       - 3.5 GB

  Verilator keeps its memory while its make compiles the C++, so a large
  build made in one step needs the sum of both figures. The plain large
  bench reached 10.2 GB six minutes into its compile, where we stopped it.
  The I/O self-test bench's build was stopped as its compile began. For
  both we then ran the same make command again, and Verilator found its
  output up to date and only compiled, which gives the compile figures
  above. Two large builds at once, as ``make test`` starts them with
  ``JOBS`` above 1, would need about twice as much.

  The large build's plain bench was built before the change to
  ``tb_top_held`` above, and every large run was made from that build
  (``make -o build/test/verilator/top_large/Vtb_run`` after the change),
  because a new build takes about 35 minutes. So ``tb_top_held`` has run in
  Verilator on the large build with its old test only.

  Not run: the large build's random tests on seeds 2 to 8 (21 runs of about
  16 minutes each at ``-O0`` on the loaded machine), ``tb_top_saturation``
  and ``tb_top_saturation_caching`` on seeds 2 and 3, and the 19 other runs
  of the large build on seeds 2 and 3 (``tb_top_selftest`` seed 3 and seed 2
  of ``tb_top_wu``, ``tb_top_wb_race``, ``tb_top_backinv`` and the others),
  which were stopped or not started for lack of time. The rows of the round
  before (``unit_amo`` to ``unit_regs_small``) were not run on the present
  RTL.

* The large build's coverage run ``cov_random_io_large`` (``tb_top_random``
  with ``+random_io`` and ``+random_phase_cycles=1500``, in Verilator) failed
  on seed 1 at cycle 12169 with "victim line 0x8bc50a is not in the set of a
  request served by htag 0x80", and on seed 2 at cycle 30928 in the same
  way. The model's trace pointed at the reference model: port 5's
  READ_UNIQUE of the line was served on tracker 0x8a ahead of I/O port 0's
  WRITE_PARTIAL, and the model tied the read's snoop of the owner to the
  write. The fault is of the kind traced on seed 7 of ``tb_top_random_io``
  in the entry below (cycle 7239), and with that fix seed 1 of the run
  passes (``make coverage COVERAGE_BUILDS=large``
  on commit fd29105). Seed 2 was not run again.
* The random top-level tests were last run at full length on seeds 1 to 8
  of both builds on the RTL of commit fd29105 (the second place per beat
  index and the arbiter's starvation guard), with the corrected reference
  model, and all 48 runs pass. Each call set the tests' ``.seeds`` on the
  command line and had a build folder of its own, two calls at once at
  ``JOBS=2`` and ``JOBS=1``: the small build's 24 runs took 0.5 to 2
  minutes each and the large build's 24 runs 2 to 5 minutes each, on a
  machine whose load average stood at 2 to 9. The table and the traces
  below are those of the round before, on the RTL of commit d8b44bd, where
  the model faults were found.

  The runs on commit d8b44bd were made as ``make test`` runs::

     make test TESTS="tb_top_random tb_top_random_io tb_top_random_noncaching" JOBS=1
     make test TESTS="tb_top_random_small tb_top_random_io_small tb_top_random_noncaching_small" JOBS=1

  Each call set the tests' ``.seeds`` on the command line (for example
  ``tb_top_random_io.seeds="2 3"``) and had a build folder of its own
  (``BUILD_DIR``), so that at most three runs, two of them of the large
  build, went at once. Every run passes:

  .. list-table::
     :header-rows: 1
     :widths: 44 28 28

     * - test
       - seeds passed
       - seeds failed
     * - ``tb_top_random``
       - 1 to 8
       - none
     * - ``tb_top_random_small``
       - 1 to 8
       - none
     * - ``tb_top_random_io``
       - 1 to 8
       - none
     * - ``tb_top_random_io_small``
       - 1 to 8
       - none
     * - ``tb_top_random_noncaching``
       - 1 to 8
       - none
     * - ``tb_top_random_noncaching_small``
       - 1 to 8
       - none

  Both I/O variants and seed 8 of the other two large-build tests ran with
  the reference model as corrected below. The other runs began before the
  corrections, which change only how the model ties snoops to I/O line
  requests, and these tests make none. A large-build run took 1.5 to 7.5
  minutes on the clock and a small-build run 0.5 to 1.8 minutes, its compile
  included, on a machine whose load average stood at 8 to 22 from other
  jobs. No run reached its time limit.

  Before the corrections ``tb_top_random_io`` failed on seeds 2, 3, 6 and 7,
  and every other run passed. The reference model was at fault each time,
  not the design. Both faults lay in how the model ties the snoops of a
  reused home tag to I/O line requests. The interface specification frees
  a home tag once its tracker has sent its last response or data, so the
  snoops of the tracker's next request can be answered before the older
  request's answer reaches its port. The cases below were traced with the
  model's trace (``+model_trace_from=N`` added to the test's plusargs).

  * Seed 3 failed in cycle 22213 with "I/O port 0 WRITE_PARTIAL line
    0xc8fb83 htag 0xf, entry S {0,1}: port 0 expected SNP_INVALID seen
    none", then in cycles 22395 and 22407 on a back-invalidation of that
    line by htag 0xf that found no entry and lay in the set of none of the
    tracker's requests. Tracker 0xf had served port 4's READ_SHARED of line
    0x82ef06, a miss whose victim 0x48db81 port 5 gave up in cycle 21987.
    It then served the write, whose burst was accepted in cycle 22190. Port
    1 answered the write's SNP_INVALID in cycle 22213, the cycle in which
    port 4 received its read data, and port 0 answered in cycle 22241. The
    bridge answered the burst in cycle 22277. At port 4's answer the model
    took the answer, and the victim's snoop handed on with it, as a sign
    that the tracker had moved on from the write. It placed the write with
    port 1's snoop alone and later checked port 0's snoop as a
    back-invalidation. The model now keeps an I/O request open on its
    tracker while a snoop of its row is missing, and a snoop of the tracker
    answered before the request's first one no longer closes it.
  * Seeds 2 (cycle 32896, WRITE_PARTIAL of I/O port 1 to line 0xc61570), 6
    (cycle 53884, WRITE_FULL of I/O port 1 to line 0xd27152) and 7 (cycle
    35613, WRITE_PARTIAL of I/O port 1 to line 0x3b87b7) failed with the
    same three messages, each on an I/O write to a line shared by two
    ports. The trace of seed 7 shows the same order of events, with port
    0's READ_UNIQUE of line 0x91c0a answered under htag 0xc6 between the
    write's two snoops. Seeds 2 and 6 were not traced.
  * Seed 7 also failed in cycle 7239 with "victim line 0x16bab is not in
    the set of a request served by htag 0x50". Port 3's READ_UNIQUE of that
    line was sent, and a WRITE_PARTIAL of I/O port 0 to it accepted, in
    cycle 6534, with the line held UC by port 1. Tracker 0x41 served the
    read first. Port 1 answered its snoop in cycle 6556 and port 3 was
    granted UC in cycle 6618. Tracker 0x50 then served the write, whose
    SNP_UNIQUE port 3 answered with its data in cycle 6655, and the burst
    was answered in cycle 6704. In cycle 6579 the answer of an older
    request of tracker 0x41 (port 3's READ_SHARED of line 0x1c0375)
    arrived, and the model gave the read's snoop to the write, although the
    read had been sent before that snoop and was still open for it under
    the reused tag (see "Snoops and their requests"). Port 3's snoop was
    then left over. The model now leaves such a snoop to the caching
    request.

  With the corrected model the other tests that make I/O line requests were
  run on every seed of ``make test``. ``tb_top_io_smoke``,
  ``tb_top_io_coherent``, ``tb_top_io_errors`` and ``tb_top_io_reset`` pass
  on both builds, and ``tb_top_saturation`` and ``tb_top_io_ids`` (both
  builds) fail on their targets alone, as listed here, with no reference
  model error.

  Earlier rounds of these tests found and fixed these testbench faults,
  none of them in the design:

  * The I/O master opened one line request per beat of a FIXED burst. It
    now opens one per line.
  * The cluster model answered a snoop of a line in its write-back buffer
    with ``dirty`` set and no data. It now sets ``dirty`` only with data.
  * The bound assertion ``ihn_slice_fwd_chk.a_forward_record`` compared the
    memory interface's R register before its first beat, which a random
    start state leaves unset. It now holds only with a valid R beat.
  * The reference model tied a snoop to an I/O request whose burst was
    accepted after the snoop was answered, and it released an I/O read
    whose snoop it had taken out of its list but not yet handed on. The
    rules of "Snoops and their requests" cover both.

* ``tb_top_io_coherent_small`` seed 1 failed from the merge of the timing
  fixes of the memory interface, register block, data path and atomic ALU
  onward, with "victim line 0xb068 is not in the set of a request served by
  htag 0x1" at cycle 8786. The reference model was at fault, not the block.
  Port 0's READ_SHARED of line 0xb068 (first sent in cycle 8431) was retried
  and sent again in cycle 8539. Before that, tracker 0x1 served a
  WRITE_PARTIAL of I/O port 0 to the line (entry UD {1}). Its SNP_UNIQUE was
  answered by port 1 with clean data in cycle 8482, the merged line was
  written to memory in cycle 8513 and the bridge answered the burst in
  cycle 8525. The tracker then served the read, which found no entry and
  was granted UC, with entry UC {0}. The model took the write's snoop for
  the read's own, because it carried the read's home tag and line. The read's
  row did not match it, so the model checked it as a back-invalidation
  whose set no request of the tracker shared. The model now ties no snoop
  answered before a request was last sent to that request (see "Snoops and
  their requests"). It offers such a snoop to the I/O requests of the line
  first, and the seed places the write with it. A short program that calls
  the model's entry points in the order of this case (not kept in the
  project) gets the same message from the earlier model and none from the
  present one, which still reports the case with the read granted S or the
  write's snoop of the wrong kind. With the present model
  (runs of ``make test``, with the test's ``.seeds`` set on the command line,
  at most two at once, on the design of commit 35dd8aa) these runs pass:

  .. list-table::
     :header-rows: 1
     :widths: 44 28 28

     * - test
       - seeds passed
       - seeds failed
     * - ``tb_top_io_coherent``
       - 1, 2, 3
       - none
     * - ``tb_top_io_coherent_small``
       - 1, 2, 3
       - none
     * - ``tb_top_io_reset``
       - 1
       - none
     * - ``tb_top_io_reset_small``
       - 1
       - none
     * - ``tb_top_link_loss_answered_small``
       - 1, 2
       - none

  ``tb_top_saturation`` seed 1 was also run with the present model. It fails
  on its tracker-wait targets alone (see Targets), and the model finds no
  error in it.

* ``tb_top_saturation`` misses both tracker-wait targets on every seed of 1
  to 24 but seed 4, which meets the 128-cycle bound (see Targets and the
  table of tracker waits). The worst class 3 request of each seed spent 28
  to 135 cycles between its first send at the port and the crossbar
  handshake, in the port adapter's request buffer, which is served in
  order. It was itself held at the buffer's output, with the crossbar not
  ready, for at most 50 of those cycles, so most of the time went to
  earlier requests of its port. The class has no effect there, and class 3
  is never retried. On every seed the longest wait of any class is that of
  a retried request of class 0, 1 or 2. Its time goes to the slice input,
  the retry and the wait for its credit grant, and to the granted re-send's
  second pass through the adapter and the crossbar, which took up to 121
  cycles (seed 16) while its tracker was reserved. Two attempts at the
  reworked request path did not meet the targets. The reference model finds
  no error on any seed.
* ``tb_top_saturation_caching`` misses the highest-class target on seeds
  1, 4, 5, 9, 11, 13, 15 and 16 of seeds 1 to 16 (33 to 57 cycles) and meets
  the 128-cycle bound on all of them. Its runs of seeds 2, 3, 6, 7 and 8
  under ``make test`` pass, and are reported as known issues that now pass.
* ``tb_top_streaming`` fails on every seed because the streaming target is
  missed, at 82.2 % to 89.5 % of the AXI read bandwidth against 90 % (seeds
  1 to 8). Every port keeps 64 requests outstanding, so 90 % needs a port
  round trip of at most 142 cycles. On seed 1 a tracker lives 120.6 to
  121.3 cycles on average per class, of which 108.4 to 109.1 are the memory
  read, and the round trip is 143.1 to 145.2 cycles. The rest is the wait
  for a tracker: 1,790 of 2,678 class 0 requests and 1,211 of 2,599 class 1
  requests were retried, and a class 0 request waited 35.1 cycles on average
  for its tracker. On seed 2 the random line pool loads slice 0 most, and a
  read there waits 91 cycles for a tracker on average. Two attempts at the
  reworked request path did not meet the target. The testbench memory
  interleaves the beats of different IDs, so it returns only about half of
  the lines with their two beats back to back.
* ``tb_top_io_ids`` and ``tb_top_io_ids_small`` fail on every seed, because
  R carries 0.919 to 0.958 beats per cycle on the large build and 0.806 to
  0.821 on the small one (seeds 1 to 8, ``make test TESTS=tb_top_io_ids``
  and ``TESTS=tb_top_io_ids_small``) against the specification's one, with
  four IDs interleaved in bursts of eight lines. W carries 1.000 on every
  seed of both. A build of the test with counters (not committed, R at 0.937
  on the large build, before the write data slots were merged with the
  entries) shows that
  read data reaches the bridge only as fast as its lines are requested, and
  that the requests are bounded by the read burst limit. The master and the
  bridge both hold at most 16 read bursts, so with bursts of eight lines one
  beat per cycle needs a burst to go from AR to its last R beat in 256
  cycles on average. On the large build that took 267 cycles on average,
  and a line took 179 cycles on average (228 at most) from leaving the
  bridge to both of its beats being in, against a memory latency of 100.
  No line was retried, the bridge never held ``ARREADY`` low, and R was idle
  for 52 of 822 cycles, 24 of them waiting for a later line of a started
  burst. On the small build 109 line requests were retried in the R window,
  because its two slices have 64 trackers in all for up to 128 lines in
  flight, so a line took 147 cycles on average and 353 at most, and a burst
  311. Where the 79 cycles go that a line spends in the crossbar, the slices
  and the memory interface beyond the memory latency was not traced.
  An earlier build of the bridge with 64 reorder slots and 4-line bursts reached 0.789 on the small build,
  with its slots and burst entries all in use, which is why the read side now
  has 128 slots.
  R now interleaves the bursts of different IDs at line boundaries (design
  review rows R5-1 and R8-5), and the figures above are with it (0.805 on
  the small build before), because the read data reaches the bridge no
  faster. A build of the test with a monitor on the R engine (not committed)
  counted 4 cycles on the large build and 157 on the small one in which the
  active burst waited for a line, and 1 and 5 parks, because no burst of
  another ID had its line in. ``tb_top_io_coherent`` and
  ``tb_top_io_reset_small`` pass with the change. The reference model fault
  that stopped an earlier attempt at the change is described under
  ``tb_top_io_coherent_small`` above: the model handed the snoops that
  waited for a caching answer on in the order of its list, not in the
  order in which they were answered, and it now hands them on in answer
  order.
* The second READ_ONCE seen after a trial change of the write side was traced
  with R interleaving (``unit_iobridge`` seed 3, cycle 2560). A read burst
  that broke the AXI rules was answered on R while its number still waited
  in the split queue, its entry was taken by the next AR, and the stale
  number split that burst a second time. The read side now counts such a
  burst as split only once it has left the split queue.
* The 575 MHz target at synthesis (``make synth``, slow corner, setup) is
  missed on the large build by 31.0 ps, -201.3 ps in total over 24 of
  411,465 endpoints (``make synth`` at d4b6961). The worst paths run from
  one tracker entry's state register ``ctl_q`` into another's (-31.0 to
  -16.7 ps) and from the snoop engine's collection register ``coll_q``
  into its done round robin (-25.7 ps). At c6b2e28, before the tracker's
  send offer was registered, the same settings gave -20.5 ps over 2
  endpoints, from ``coll_q`` into a tracker entry's ``ctl_q``. The small
  build meets the clock with 101.1 ps to spare (``make synth
  SYNTH_BUILD=small``). Synthesis builds for 80 % of the period and builds
  the buffer trees of wide nets itself (``tools/synth.tcl``), because the
  check times the netlist as written, with ideal clocks and wires by
  fan-out, while synthesis steers by its own estimate of the layout, which
  counts on layout to rebuild those trees and so had left weak drivers on
  nets of fan-out 15 to 19. With the same RTL the large build was at
  -201.1 ps before, and aiming at 85 % without the trees gave -416.3 ps.
  Figures of this check still move by tens of picoseconds with any change
  of the RTL, on paths the change does not touch, so a later change of any
  unit can move them again.
* The whole builds are not laid out by ``make pnr``, which lays out the
  small build unit by unit (see the README's Layout). A run of the whole
  small build at 99e3ff7, on 8 cores, reached detailed routing and
  stopped there with nets unrouted. It was not run again. The large build's units are
  not laid out. The top's and the slice's own wiring and gates, and the
  reset synchronizer, are laid out only within a whole build.
* A unit laid out alone takes 30 % of the period at each of its ports, which
  no slice-level budget has set, so its figures do not stand for the whole
  top, and paths from an input straight to an output of a unit get 40 % of
  the period less the uncertainty. Its own clock tree reaches its flops
  earlier (about 70 ps in ``ihn_decide``) or later (about 540 ps in
  ``ihn_iobridge``) than the 150 ps insertion that the ports are timed
  with. The second hold repair (``syn/layout_hold_repair.tcl``) closes the
  outputs of small units with buffers, up to half of the instances.
* ``ihn_sf`` does not route (``make pnr PNR_TOP=ihn_sf``, run at c6b2e28,
  whose RTL of the unit is that of the head). It has 24,742 cells at
  synthesis and 68 register-file macros, at 47 % utilization after
  placement. The router stopped after five rounds with 4,706 violations,
  most of them spacing, short and end-of-line faults on M4, the layer of
  the macros' pins, where the router finds the pins hemmed in by the
  supply straps and the macros' own obstructions, and with nets unrouted.
  So no timing, power or equivalence was measured on a routed netlist.
* ``ihn_datapath`` (43,152 cells, 8 macros) and ``ihn_iobridge`` (port 0,
  130,643 cells, 18 macros) route with 824 and 209 router DRC violations,
  of the same kinds on M4 at the macros' pin edges (run at c6b2e28, whose
  RTL of these units is that of the head). The final report of each then
  refused to extract the layout, so neither was timed after routing or
  proved equal to its RTL. A trial that moves each macro by up to half a
  track pitch, so that its pins lie between the tracks of the layer above,
  brought ``ihn_sf`` to 1,633 violations with nets still unrouted. It is
  not part of the config. That trial ran at 99e3ff7, with the synthesis
  settings of that commit.
* ``ihn_arb`` misses setup by 4.4 ps at the slow corner (-25.8 ps total
  over 15 endpoints, ``make pnr PNR_TOP=ihn_arb`` at d4b6961), on paths
  from the inputs ``sf_op_s3`` and ``regs_arb_cfg`` straight to the s0
  operation ``arb_sf_op_s0``, input to output through the unit with 30 % of
  the period at each end. At c6b2e28, before the arbiter kept each
  tracker's s1 compares, it missed by 30.1 ps. The present RTL laid out
  from a netlist synthesized for the full period (the settings before
  c6b2e28) met setup by 11.8 ps.
* The tracker's send is offered from a pick made a cycle ahead, so that
  the data path's send ready reaches only the pick, and a port gets at
  most one send every other cycle (see the architecture's trackers). The
  streaming, saturation and latency figures of the README were measured
  before this change. On seed 1 at d4b6961 (``make test SEEDS=ci``, in a
  clean-clone ``.ci/run``) streaming reached 87.3 % of the read bandwidth,
  the highest class waited at most 93 cycles for a tracker and any request
  208 cycles, and the unloaded miss and the owned read took 5 and 6 cycles.
  Seeds 2 to 8 were not run again.

Features not built yet: none beyond the layouts above.

Weaknesses:

* Six RTL files are past about 600 lines of logic, counted as
  ``mutants/draw`` counts them, and are not split: ``ihn_tracker.sv``
  (712), ``ihn_iobridge_rd.sv`` (696), ``ihn_slice.sv`` (686),
  ``ihn_tracker_entry.sv`` (669), ``ihn_regs.sv`` (639) and
  ``ihn_iobridge_wr.sv`` (616).
* The arbiter's port choice after its rework was proved equal to a netlist
  of the rework that followed it, which was proved equal to the arbiter
  before the rework (both from reset, registers free). The one-hot of the
  inbound beat's tracker was not proved equal to the data path and tracker
  before it. Both rest on that and on the tests.
* In one ``make test SEEDS=ci`` run of the present RTL made beside other
  jobs (about 13 at once on 8 cores), ``tb_top_random_noncaching`` seed 1
  left the simulator's two-state trial ("differs from the plain run") and
  ran past its 1,200 s limit, a time-out and so a failure. The same batch
  of the large bench's five ``ihn_top`` rows, run again alone with
  ``JOBS=2``, and the three random tests alone passed in the fast form with
  no such note. Which start value reached behaviour, if any, was not found,
  so a CI run can still fail this way.
* ``tb_top_link_loss_answered`` seed 2 of the large build failed because
  its setup missed the case, not through the block or the reference model.
  The reader's own random traffic wrote the line back before the dropper's
  read, which memory then served without a snoop. The test took the home
  tag of a later snoop of the line for another port's READ_UNIQUE (0x06),
  and the link fell at the reader's next answer under that tag, to a snoop
  of another line, with no request of the dropper outstanding. There was
  nothing for the model to place. The test now keeps random requests off
  the line until the drop, takes the tag from the snoop of the line at the
  reader's port, and fails its setup unless the reader holds the line dirty
  when the read is queued and the read is the dropper's only request at the
  drop. Seeds 1 to 6 of the large build and 1 to 4 of the small build pass.
  No request of another port competes for the line during the case.
* ``tb_top_loss_traffic`` and ``tb_top_loss_traffic_small`` run under
  ``make test`` only, for time. They pass seeds 1 to 4 of both builds, and
  seeds 5 to 8 of both builds, which were run once and are not in the test
  list. The reference model gives the SNP_CLEAN of an I/O READ_ONCE to an
  answered READ_ONCE of its line first, earliest answer first. That choice
  is a guess where the answered request could have been served without
  snoops and the outstanding one could not.
* A slice drops without a TAG error every beat of a caching port whose link
  was down in any of the four cycles before the beat reached the tracker's
  check, so a beat with a bad home tag that a cluster sends in its last few
  cycles before a loss is not recorded either. The window rests on the
  inbound path's fixed delay of four cycles (``a_check_delay``) and on no
  beat of a lost session entering the slice once the link is back, which
  the adapter and the crossbar give today.
* ``tb_top_short_reset`` times each reset from the edge that takes a data
  beat at a caching port, because the ports do not show when a beat enters
  a slice. It cannot tell whether a given reset met a beat at a slice's data
  input, so a check that looks back across a reset fails only in the rounds
  that did. With the inbound checker of commit 056712d, ``a_check_delay``
  of ``ihn_dp_inbound_chk`` failed in 11 to 15 of the 16 rounds of each
  run (seeds 1 and 2 of the large build, 1 to 3 of the small build), at
  every offset, so the traffic around each reset meets the case more than
  the offset does. No other check failed in those runs.
* At a link loss, write data whose last beat reaches the tracker by the
  cycle in which it sees the loss is written, while snoop data in the same
  position is given up and its reader reads memory. The specification
  allows both. In ``tb_top_loss_beats`` every round ended with the write
  cancelled, so only ``tb_top_loss_wb_sweep`` (offsets 8 and later) and
  ``slice_loss_writeback`` reach the written outcome.
* A give-back of an unmapped opcode carries the request map entry's
  operation field, and a RESEND record of it shows that field as its
  OPCODE. The record can be seen only when software clears ``PERR_INFO``
  between the adapter's OPCODE error and the slice's RESEND. The
  specification does not say what that field holds, and no test reads it.
* The slice arbiter's proofs hold every link up, so the arbiter's hold of a
  lost port until its reservations have gone back is checked in simulation
  only (``unit_arb_hazard``, link loss of all ports).
* ``tb_top_giveback_link`` prints whether a give-back was still in the
  crossbar when the link fell (2 or 3 of 8 rounds per seed) but does not
  require it, because that is internal timing.
* The saturation test starts a request's wait at its first send at the port.
  A request that waits in the cluster model for a REQ credit before that is
  not counted, so under the saturation load the figures understate the wait
  from issue.
* The reservation step check of ``ihn_arb_credit_chk`` (``a_credit_step``)
  was first written with ``$past(credit_left)``, a count declared inside the
  checker's generate loops over ports and classes. It failed in the
  Verilator runs of ``make coverage`` (``tb_top_random_io_small`` and
  ``tb_top_random_noncaching_small``, seed 1) while the simulator passed the
  same tests. The cause is the Verilator fault of ``$past`` in a generate
  loop described below, and neither the design nor the rule of the check was
  wrong. We rebuilt the small build's coverage bench with the ``$past``
  version and reproduced both failures. In ``tb_top_random_io_small`` the
  check first fired in cycle 732, for port 3 and class 1 of slice 0. A
  credit had been granted there in cycle 731, so the count rose from 0 to 1
  as it must, but the check expected 0, the count of port 0 and class 0. In
  ``tb_top_random_noncaching_small`` it first fired the same way in cycle
  1209, for port 1 and class 1 of slice 1. We then gave each iteration of a
  copy of the checker a register holding ``credit_left``. In both runs
  Verilator's ``$past(credit_left)`` equalled the register of iteration 0
  in every cycle and every iteration, and it differed from the iteration's
  own register in exactly the cycles in which the check fired (85,731 and
  53,944 times with the error limit lifted). In the simulator the ``$past``
  value always equalled the iteration's own register, and the check passed.
  Every failure was one of ``credit_left``, and a small case showed that
  Verilator takes ``$past`` of a vector indexed by the loop variable, as in
  ``$past(cancel_onehot[port])``, from the right element. These checks were
  written after the search for such properties that the entry on that fault
  describes, and no lint rule or CI step refuses a new one.
* The first give-back checks of ``ihn_arb_chk`` had ``taken``, declared
  inside a generate loop over ports, as the antecedent of ``|=>``, which
  Verilator also takes from iteration 0. In Verilator they were therefore
  checked for port 0 only and could never fire for another port. They were
  not the cause of the failures above, because neither random test took a
  give-back in either simulator. In ``tb_top_give_back`` (seed 1, the same
  Verilator build) 28 give-backs were taken at port 1 of slice 0 and the old
  checks stayed silent. The checks now keep the flag, the reservation and
  the class in registers of the checker, as ``a_credit_step`` keeps its
  expected count, and read them without ``$past`` or ``|=>``. In this form
  they passed ``tb_top_give_back_small`` (seed 1, CI length) in Verilator.
* The adapter's owed give-back counts are read through the LINK_UP flop and
  clear one cycle after it falls, so a drop in that cycle enters a count that
  is never seen and is cleared a cycle later. The checker states the counts as
  seen, and checks the count flops on their own from the second cycle with the
  flop clear. An offer that waits for a full crossbar queue holds back the
  buffer head and every other slice and class's give-back, and a drop of a type
  that comes sooner in the round robin does not replace it. Three of the
  planted faults tried on copies of the adapter while it was built (counts not
  cleared, counts not masked, an offer lost on a drop in the same cycle) were
  caught by the checker alone, not by the unit bench's scoreboard. Two faults
  planted since on copies of ``ihn_cport_owed`` are caught with the link still
  down or by the bench itself. Count flops without the clear at a link fall
  failed ``a_owed_flops_clear`` in ``unit_cport`` seed 1 in both simulators, 11
  cycles before ``a_owed_step`` saw the stale count at the next link in the
  team simulator. A drop at a full count lost although its type was taken in
  that cycle failed ``a_owed_step`` and the bench's own give-back count of the
  full-count case in ``unit_cport`` and ``unit_cport_small`` seed 1 in the team
  simulator.
* At the slice input a give-back without a reservation now competes as a
  new request of its class. A low-class one waits at a busy slice up to its
  promotion or urgent bound, with its port's buffer head behind it, and
  several ports sending top-class give-backs without a reservation share
  class 3's round robin with ports that keep the rules, which no test runs.
  The arbiter's formal harness leaves ``give_back`` free, so its proofs run
  with give-backs with and without a reservation offered, but no property
  bounds the wait of other ports behind give-backs without one. That load
  is run in simulation only, by a case of ``unit_arb_hazard`` that does the
  same on every seed apart from random fields. ``a_admit_in_time`` of
  ``ihn_arb_chk`` and the harness's wait count skip a wait while no tracker
  is free and the request has ``granted`` set, which a give-back always has,
  so that bound does not cover give-backs.
* The specification puts no lower bound on the time from an owed
  give-back's CREDIT record to its RESEND at the slice (two cycles in the
  first runs of ``tb_top_credit_give_back``), so software that clears
  ``PERR_INFO`` on the interrupt can lose the RESEND. The test therefore
  holds the class 0 give-back behind class 3 traffic of two other ports,
  with aging off, until the clear. It checks at the cluster models that
  both ports had a request waiting for a REQ credit in every cycle of that
  time, not that one stood at the slice input in every cycle. With the two
  ports at class 0 the record read empty, as before. In the link drop case
  the re-send is dropped while the port is still in the domain, because its
  silent EVICTs would be DOMAIN errors outside it, and the port leaves the
  domain before it drops its acknowledge.
* ``make coverage`` runs no test that takes a give-back, so its Verilator
  runs do not exercise the give-back checks. A ``|=>`` whose antecedent is a
  signal declared inside a generate loop is vacuous in Verilator for every
  iteration but 0, and ``make verilator-faults`` holds a minimal case of the
  ``$past`` form only. Nothing in lint or CI refuses a new property of
  either form.
* Design review row R11-2 is open: an acknowledge that is low for one cycle
  only, and high again in the cycle in which the home lowers its request,
  lets the link come up on an acknowledge that answered the old request.
  Step 1 of the link handshake allows it as written, nothing is lost and no
  error is recorded, and the adapter does not require the acknowledge to be
  sampled low while its own request is low. No test runs the case.
* In the first cycle of a link the receivers take and check messages, while
  ``PORT_STATUS.LINK_UP``, the LINK interrupt and the slices' view of the
  link follow the adapter's LINK_UP flop, one cycle later. The
  specification does not say which cycle a register read reflects.
* ``CNT_REQ`` of an I/O port counts an AR when its burst leaves the bridge's
  AR input queue, one or more cycles after the handshake, and an AW at its
  handshake. The counts agree once the queue is empty.
* The write side of the I/O bridge still judges the AXI rules on the raw AW
  input for the drop bit of its AW queue, so a path from the AW input
  through the rule check into a flop remains. The read side judges them
  twice, on its handshake register and at the head of its queue.
* ``tb_top_loss_outside`` bounds the rise of the link request after a loss
  by the lost read's last R beat at the memory port, not by the cycle in
  which its data leaves the home, and runs READ_ONCE alone, with the other
  ports idle.
* The benches of the bridge and the slice fix the distance from a
  handshake to its rule-break event (two cycles) and from a taken request to
  its RESEND event (one cycle), which are the design's choices and not the
  specification's.
* Under a reused home tag the reference model ties a snoop by send times
  and sets, not by the tracker's own order, which it cannot see. A snoop to
  the line of a caching request that was sent before it and is not answered
  yet is left to that request, so a back-invalidation of such a line is
  checked only at that request's answer. A back-invalidation passes the set
  check if its line is in the set of a request of its home tag that was sent
  before it and answered after it, and one that fits no such request yet is
  checked once more, against the tag's next answer. An I/O request stays open
  for snoops at the answer of a caching request of its home tag only if it
  snooped after that request's own snoops, so where the caching request had
  no snoop the model still takes its answer as the end of the I/O request's
  snoops.
* Every top-level bench of both builds now has a Verilator build, and the
  large build's plain bench took 26 minutes on the clock in Verilator's
  front end and 7 minutes of C++ compile at ``-O0``, with a peak of 10.2 GB
  (see the known issue on ``make test SIM=verilator`` above). Its seeds 2 to
  8 have not been run in Verilator, and at ``-O0`` on a loaded machine a
  large random test takes 938 to 976 s against its limit of 1,200 s.
* The cover points of ``dv/cover`` are checked by ``make coverage`` only, and
  they follow requests and snoops at the slice's boundary with records that
  may miss a hit (one record per tracker and port), never add one.
  ``c_ue_owned_set`` keeps the states the filter last wrote, so a word that a
  test forces into a RAM leaves the set with the states it had.
* Verilator 5.052 keeps one history for a ``$past``, the antecedent of a
  ``|=>`` or a delay of a signal that is declared inside a generate loop, and
  takes it from iteration 0, so every other iteration checks the wrong
  signal. ``dv/verilator/past_in_generate.sv`` is the minimal case, which
  Verilator fails and the simulator passes, and ``make verilator-faults`` runs
  it. It explains the failure of ``a_dat_out_sent`` of ``ihn_xbar_order_chk``
  in cycle 641 of ``tb_top_random_small``, where the code that Verilator
  generated read port 0's take for every port. With that checker,
  ``unit_xbar_small`` failed in Verilator in its fourth cycle
  (``a_dat_in_delivered`` of slice 1). A search of the checker and cover
  sources found such properties in ``ihn_xbar_order_chk`` and
  ``ihn_snoop_collect_chk`` only. In both, the signals these properties read
  are now declared at module level, and the crossbar checker is back in the
  Verilator builds. ``p_req_in_turn`` of the crossbar checker still reads loop
  signals in a sequence with ``[->1]``, which Verilator does not check in any
  case. A property of this kind written inside a generate loop will again be
  checked for iteration 0 only in Verilator. The changed crossbar checker has
  passed ``unit_xbar`` and ``unit_xbar_small`` in Verilator and in the
  simulator, and the large build's shortened ``tb_top_random`` seed 1 in the
  coverage build. No other top-level test has been run in Verilator with it.
* Verilator 5.052 keeps one copy of a task's local variable for every call
  of the task in two cases: a variable that a ``wait`` reads, and a string.
  A task that several processes run at once then reads the values of
  another call after it resumes. ``dv/verilator/wait_task_local.sv`` and
  ``dv/verilator/string_task_local.sv`` are the minimal cases, which
  Verilator fails and the simulator passes (``make verilator-faults``). The
  data path bench, whose workers each run one tracker's transactions through
  the same tasks, now waits for its counters by testing them at an event
  that its driver raises after each drive and each observe, and keeps the
  label of each tracker's transaction in an array indexed by tracker. In the
  simulator its runs make the same checks as before (10,012 checks, 765
  refused beats and 824 beats sent in ``unit_datapath_small`` seed 1, before
  and after). In no other unit bench do two processes run the same task
  call at once. A task written so, with a ``wait`` on its own variables or a
  string kept across a wait, will again go wrong in Verilator.
* ``make coverage`` as it now stands, with one build of each bench and the
  added runs of the large build, has not completed a run. The small build's
  bench was built in Verilator, and the unit benches of both builds were
  built and run with coverage.
* Every top-level test of a bench shares its compile, so a test module that
  does not compile stops every test of that bench and build, where it
  stopped only its own test before.
* A test module now runs beside the other test modules of its bench, so the
  random streams of its processes differ from those of the same seed before
  the benches were shared. A seed given in an earlier case (say in a known
  issue) no longer replays the same traffic. ``tb_top_streaming`` seed 1
  still reports 81.7 % of the read bandwidth.

* The arbiter's admission bound is shown to 36 cycles by ``abc bmc3``
  (``ihn_arb@admit``) and not proved. ``abc pdr`` had not closed it after 5
  minutes on the clock, and k-induction fails for want of invariants on the
  urgent choice. Before the starvation guard the bound did not hold at all:
  another port that looped RETRY, CREDIT and granted re-send on the waiting
  request's set passed it for ever (a failure at step 20), and a port that
  kept a class 3 type retried took every admitted cycle that an aged lower
  class needed. The interface specification now makes a request urgent after
  twice the age limit and lets a port and class that has aged twice the
  limit go ahead of class 3 (Arbitration).
* k-induction with the arbiter's invariants closes at depth 6 for every
  property but the two bounds (``ihn_arb@prove``). ``abc pdr`` proves the
  credit bound of every class with them (``ihn_arb@credit``), but had not
  closed two of the invariants (the input wait never below the harness's,
  and the credit wait never above the age) after 4 minutes on the clock on a
  loaded machine, so that task leaves them to the k-induction.
* By the specification's rule that promoted classes go first, highest first,
  a promoted request of a low class can be passed over by requests of a
  higher class that are promoted themselves, whenever the set interlock, 6
  cycles per op of a set, holds the other ports' requests for the age limit
  or more. This was found by reasoning. In ``unit_arb_hazard_small`` seed 1
  (hot-line phase, four ports on one set, age limit 16) a class-0 request
  waited 68 cycles while class-2 and class-3 requests of the same set were
  taken. The urgent rule ends such a wait at twice the age limit plus the
  interlock, the other urgent ports' turns and the reruns, so the checker
  now counts waits for every age limit above 0. A hot set with long rerun
  chains can still hold a request past the 128-cycle target, because reruns
  win s0 over urgent requests.
  Neither the proof nor the checker gives the requirement's tracker-wait
  target a bound at full load, where ``tb_top_saturation`` measures it.
* Credit grants age by port and class, and an aged port and class keeps its
  age until every retried request of it has a grant. A port that keeps two
  or more retried requests of one class open, re-sending one as the next is
  retried, never lets its age restart, so it stays the oldest and takes
  every credit grant that its class is admitted for, and a younger aged port
  and class can wait without bound. This was found by reasoning and is not
  in the proof, which keeps one request open per port.
* The arbiter checker's waits are seldom counted in the tests, because the
  proof's restrictions rarely hold there. In ``unit_arb_hazard_small`` seed 1,
  read once with a counting probe that was not kept, 18,772 cycles were
  counted, the longest counted wait at the slice input was 204 cycles (with
  an age limit of 255) and the longest counted wait for a credit grant
  1 cycle, so the credit bound is hardly exercised in simulation.
* The time-out of ``make formal`` is wall time. On a machine with a load of
  about 40 on 8 cores, the snoop proof (125 s of processor time when it
  passes) was stopped at the 600 s limit, which fails the target.
* The proofs take the rules that other units keep as assumptions: the set
  interlock and way locks for the CAM, one snoop per tracker for the snoop
  engine, and a link that stays down two cycles for the crossbar. The snoop
  proof also holds the domain fixed and never brings a lost link back, so
  exits and re-entries in mid-snoop are checked only in simulation, where
  the checker leaves out the checks that such a change affects.
* Data is compared on a few low bits where a unit only carries it (8 bits of
  a crossbar data beat, 2 bits of a snooped line), on the grounds that the
  unit never looks at it.

* The tests of the model counterexamples F1 to F5 set their timing through
  the cluster, I/O and memory models, so they walk the race window and count
  the rounds that met it rather than force one cycle.
* The message model runs two trackers, but a request to a pending line waits
  at its port rather than in a tracker, so a sleeping request that holds a
  tracker is checked only in the pipeline model.
* The crossbar queues two requests per port and slice. A third request for a
  busy slice still waits at the port and holds back the requests behind it in
  the port's own queue.
* Under sustained overload an aged class may use every tracker except the
  reservation of class 3, so the reservations of classes 1 and 2 stop
  protecting them. Two fixes were built and measured with
  ``tb_top_saturation`` and not kept, because both moved the 128-cycle target
  further away. Holding the reservation of class 1 or 2 back from an aged
  lower class while that class had a request waiting raised the longest wait
  from 101 to 322 cycles on seed 1 and from 135 to 195 on seed 2. Holding it
  back only while that class was itself aged gave 185 and 196. A third rule,
  with credit grants promised to trackers that wait only for their comp-ack,
  held the reservation of class 3 and half of those of classes 1 and 2 back
  from an aged class. It did protect classes 1 and 2 (their longest waits
  fell to 140, 128 and 111 cycles and to 87, 71 and 71 on seeds 1 to 3), but
  class 0 then waited up to 307, 257 and 198 cycles, against 147 on seed 1
  with the kept rule, so it was not kept either.
* The interface specification gives no timing budget at the ports, so
  ``syn/ihn_top.sdc`` leaves 30 % of the period to the partner on every input
  and output (2 % as the minimum for hold) and 50 ps of clock uncertainty.
  The asynchronous reset pins are not timed before placement, because the
  reset tree is built there.
* ``make synth`` times setup only, at one corner and with ideal clocks. Hold
  and the fast corner are timed only by ``make pnr``, and only on the units
  that it has laid out so far.
* The register-file macros have one timing model in the platform, which the
  layout uses at both corners, so their hold and setup times at the fast
  corner are those of the slow one.
* At the fast corner the router's timer passes by the A-to-Y arc of the
  XOR2 and XNOR2 cells (STA-1122: the fast library's cell lacks a group that
  the slow one has), so a hold path through such an arc is not timed there.
* In a unit laid out alone the reset is an input port, which the layout SDC
  leaves untimed, so the recovery and removal checks of that unit's
  asynchronous pins are not timed. In the whole top they are timed from
  clock tree synthesis on, from the reset synchronizer.
* Timing repair in layout is bounded to the worst 10 % of failing endpoints
  (``TNS_END_PERCENT``) and leaves out the last-gasp pass and the repair
  after global routing, because the clock is already missed at synthesis and
  a full repair of the whole build would not end in a working day. The
  slack that ``make pnr`` reports is therefore not the best the router could
  reach.
* The gate-level smoke test runs without the backdoor of the filter RAMs,
  which a flat netlist does not keep, so the inclusion check at every quiet
  point is left out there. The filter is still read over APB by
  ``check_filter``, and every port-level check of the test runs.
* The equivalence proofs let registers be matched freely (``mode:
  replace``) and read the RTL's control pins by their function alone
  (``coarse_cells: true``). The reference of ``ihn_sf`` holds an x from an
  index that can pass the end of its array (finding ``x Index``), so its
  proof takes that x as any value that serves (``golden_x: dont_care``).
  Which index it is has not been traced.
* The floorplan step of the stock flow removes logic that drives nothing:
  1,606 cells of the small build's synthesized netlist. The equivalence
  proof compares the routed netlist without them.

* With two false targets in one snoop, the owner's beat of an index is lost
  when it is the second of three beats of that index from three ports that
  have not answered, because the third replaces it in the spare line, and
  the read then waits until the owner's link goes down (design review row
  R10-4). No test runs this order.
* A false target's beat that is checked before its answer without data is
  forgotten and records no error, and one checked in or after the cycle of
  that answer is refused as a TAG error. Beats take more inbound stages than
  answers, so the outcome depends on arrival timing that the interface does
  not let a port see, and the interface's error table states neither case
  (design review row R10-5).
* No slice test runs a merge or a full-line atomic over a kept snoop beat
  that sits in the spare line, which needs a lost-set write or atomic over a
  dirty owner whose beat came after a false target's. ``unit_datapath`` runs
  both with random place bits, against its own model of the trackers'
  place rules, and ``slice_stale_swap_write`` runs a plain write and an
  atomic that is not full-line over a clean owner.
* A snoop beat that a target still owes but whose index already holds the
  beat of a port that answered with data is dropped without a TAG error, so
  a stale beat after the owner's, or a second beat of one index from the
  owner, is not reported. The interface specification does not yet say so
  (design review row R9-4).
* While the bridge's 128 read slots are full, a burst still being split is
  never a park target, so a slow line of one ID can hold back R of another
  ID for as long as the slots stay full (design review row R9-2, run on a
  copy of the bench, not kept). The interface's order rule does not yet
  state this case.
* A port that answers SNP_INVALID with data and never sends its two beats
  keeps the snoop engine's sink of that tracker set, so the tracker's later
  snoops to that port wait for ever (design review row R5-7). Only a port
  that breaks the snoop rules does this, and containment is later work.
* The port adapter keeps one waiting error per source, so a second error of a
  source in the cycles before the first is reported is dropped and
  ``PERR_COUNT`` undercounts (see the interface's error records).
* The LINK check in the cycle of a link drop leaves out all busy of the port
  while the adapter or the crossbar holds a COMP_ACK of it (design review row
  R5-6). A tracker that owes the port something else and is answered for at
  the drop is then not recorded. No test drops a link with a COMP_ACK held
  and another debt of the port outstanding.
* An atomic from a requester that sends no COMP_ACK holds its COMP until its
  old line has left the slice, but only I/O ports send no COMP_ACK and the
  bridges issue no atomics, so only ``slice_atomic_comp`` reaches that branch
  (row R5-5). No assertion in the slice says that an atomic never names an
  I/O port.
* HELD is not checked at a port that evicts clean lines silently, in a lost
  set or outside the domain, where the filter's presence bit does not show
  that the port holds the line.
* The adapter's and the crossbar's report of requests without a tracker is
  checked only by ``tb_top_link_pending`` (one retried read, one read just
  sent) and, as a driven input, by ``unit_regs``. The benches of the adapter
  and the crossbar leave it unchecked, and no test drops a link with a
  request waiting in the crossbar for a busy slice or with only a credit
  grant on its way to the port.
* An atomic takes its old word from the line buffer in stage i1, so a write to
  the same buffer entry by one of the two beats ahead of it is missed. Only a
  duplicate beat that the tracker accepts can do that, and the data-path
  checker asserts that it never happens. Forwarding was not built, because
  the beat in i2 may itself be an atomic operand whose result is known only
  in i4, and whether either beat is accepted is decided only in i3, so the
  ALU's operand would have to wait two more stages.
* The tracker request store keeps each tracker's line and victim tag in the
  pending-line CAM alone and the rest of the request in a 31-bit word per
  tracker (1,984 bits in the large build, from 4,160). Before its merge it
  passed ``unit_arb_hazard`` and ``unit_arb_hazard_small``, the ``slice_*``
  tests, the hazard proof and cover, and ``tb_top_random``,
  ``tb_top_random_small`` and ``tb_top_link_loss`` seed 1, and mutant m16
  was proved on it in 759 s of its 900 s. Its other tests ran first in the
  CI run of the merged design. The proof of m16 has only 141 s to spare and
  was once stopped at its limit at a load average of 30 to 47, so on a
  loaded machine m16 can end undecided. The memory interface's write slots
  (``wr_line_even_q`` and ``wr_line_odd_q``, read together by one index,
  4,352 bits in the large build) are still over the 4,096-bit limit for flop
  arrays, and the memory interface and the snoop engine keep line copies of
  their own (design review row R8-1). The trackers' flow state (69 bits
  each, 4,416 bits in the large build) is not counted as an array read by
  index (see the request store in the architecture).
* The reference model used to forget a port's requests when its link
  dropped, so a snoop that such a request's tracker sent was checked as a
  back-invalidation. An earlier, unmerged tracker store change met this in
  ``tb_top_link_loss`` (seed 1, READ_SHARED of port 1 to line 0x2f9b3 on
  tracker 5 of slice 0, snooped at port 0 before port 1's link fell). The
  model now ties such snoops to the dropped request (see "Snoops and their
  requests"). The present design does not meet the case on the test's
  seeds: ``tb_top_link_loss`` and ``tb_top_link_loss_small`` pass on every
  seed, and their model places no dropped request. The case was therefore
  tried only outside the testbench, by a short program that calls the
  model's entry points in the order of that failure (a MESI port reads a
  line that the other MESI port owns, the owner answers SNP_SHARED with
  dirty data, then the reader's link falls). The earlier model reported a
  back-invalidation that expected SNP_UNIQUE, the present one leaves the
  entry S with the owner alone. Copies of that call sequence with one fault
  each were all still reported: SNP_CLEAN instead of SNP_SHARED, a snoop of a
  port that holds nothing, the snoop at a non-holder instead of the owner, a
  snoop answered before the read was sent or after the link was up again,
  and a tracker of another slice. The program is not kept in the project.
  ``tb_top_link_loss_answered`` now meets the case in the testbench: the link
  falls at the edge that takes the owner's answer to the dropper's
  READ_SHARED. On the small build's seed 1 the owner was an MEI port, whose
  answer to that read is the same invalidation as a back-invalidation's, and
  the model took it for one, which passed only because the entry it left is
  the same. The model now ties snoops that would also make a
  back-invalidation to a dropped request that fits them, unless a request
  of their tracker just before or after them lies in the line's set, and
  that seed places the dropped read (``make test
  TESTS=tb_top_link_loss_answered_small``, "1 requests dropped with a link
  placed by their snoops").
* A back-invalidation of a line that has a dropped request, whose snoops are
  wrong in exactly the way that request's row would send them (SNP_SHARED or
  SNP_CLEAN to the owner), passes as the dropped request's own, if it was
  answered between that request's last send and the return of its port's
  link. Snoops of a dropped request that a later request of the same tracker
  and line takes are split from that request's own only at its last send,
  and a dropped request's snoops that an I/O or maintenance request of the
  line can own are tied to those first.
* A back-invalidation of a line that has a dropped request, answered between
  that request's last send and the return of its port's link, whose tracker's
  requests before and after it are not yet known to lie in the line's set,
  is tied to the dropped request when that request's row would send the same
  snoops (a read unique, or any read of a line that an MEI port owns). Its
  set check is then skipped. The entry it leaves is the same either way.
* The saturation test sees a request's first send on the port's own wires and
  its allocation at the arbiter of the slice, by hierarchical reference, so
  it cannot run against another home model. A request allocated just before
  the window and answered in it counts in the port's figure only, so that
  figure can be higher than the one taken to the allocation.
* Credit grants and new requests are admitted from the free trackers alone,
  so a reserved tracker is idle from its grant until the re-send arrives.
  ``tb_top_streaming`` seed 1 measured that round trip at 8.0 to 10.4 cycles
  on average per class (3.1 to the port, 1.3 to 1.6 in the cluster, 3.6 to
  5.3 in the adapter and crossbar, 0.1 at the slice input), and 14.6 cycles
  before this rework, when a re-send could wait at the slice input. Grants
  are still frequent there (see ``tb_top_streaming`` above).
* A granted re-send never waits for a tracker (``a_granted_finds_tracker``
  in ``ihn_arb_chk``), but it still waits at the slice input behind the set
  interlock, reruns and overdue internal operations, and meanwhile holds its
  port's crossbar queue for the slice.
* The highest class's bound of 32 cycles does not hold when more than five
  requests of one filter set reach the slice input together. They leave s0
  6 cycles apart behind the interlock over s1 to s5, so the sixth is
  allocated about 33 cycles after its send without any retry (design review
  row R6-4). No top-level test drives this case.
* Class 3 is granted first and has no limit of its own, so a stream of class
  3 requests that takes every release holds every lower class back without
  bound. While the free trackers do not admit the oldest aged port and
  class, every other grant below class 3 waits for it (design review row
  R6-5). ``unit_arb_hazard`` checks that rule in ``test_credit_aging`` with
  one aged class 0 and one aged class 1, and has no directed case of a
  class 2 stream against an aged class 0.
* The caching-port adapter keeps its requests in one buffer in arrival
  order, so a request waits behind one for a slice whose crossbar queue is
  full, of any class. A port with a request behind a hot set therefore
  stalls its class 3 requests and its granted re-sends to every slice
  (design review rows R6-7 and R6-8), and this is where the worst class 3
  waits of ``tb_top_saturation`` are spent. One queue per slice in the adapter, the head chosen by
  class and then age among the heads with room, was built and measured on
  the arbiter changes merged with the request accounting monitors
  (``tb_top_saturation`` seeds 1 to 3): highest class 259, 189 and 200
  cycles, every class 396, 358 and 366. A slice queue held behind a busy set
  or behind a lower-class head at the slice input, which waits there up to
  the promotion at ``QOS_AGING.LIMIT``, took all 8 request credits of the
  link, so the port stalled as before with more of its requests inside the
  block. Adding a RETRY for a new request that waited 8 cycles at the slice
  input for a busy set gave 230, 230 and 82 cycles, and 472, 426 and 191.
  Neither is kept.
* The I/O bridge sends its line requests to the crossbar from one in-order
  queue, so a request for a slice whose crossbar queue is full holds back the
  bridge's requests to the other slices. The saturation figures leave this
  out, since they measure the caching ports only.
* ``unit_arb_hazard`` drives moves to the comp-ack table only in its random
  phases and the muted-port case. No directed case holds a re-send at the
  slice input while a tracker frees, releases a table line in the cycle
  before another op of its set reads its mask, or releases a line of a
  replay's set in the replay's start cycle.
* The proof of the pending-line CAM (``formal/ihn_hazard_formal.sv``) moves
  no tracker to the comp-ack table and asserts that the table stays empty,
  so the table's chains and wake-ups are checked only in simulation.
* A stray or duplicate COMP_ACK that reaches a reused tracker index while
  that tracker waits for its own COMP_ACK from the same port is taken as
  the tracker's, as before the table.
* The wait of an I/O line request for a tracker is not measured, because the
  bridge retries line requests inside the block and the AXI port shows only
  the burst. The saturation target is checked on the caching ports' waits
  under the full load. The load in flight is counted in the models, from a
  request's creation to its last response.
* With a random start state the synchronized reset can be low from time 0, so
  the flops behind it take their reset only at the first clock edge. The
  first edge of the first reset is therefore not checked, and no look-back
  of a checker reads its sample.
* The team simulator also checks at the edge at which the synchronized reset
  is released, whose sample still shows the reset and whose inputs the units
  ignore. A check that starts there takes the handshakes of that sample as
  real. The top-level tests, in which every unit leaves reset at such an
  edge, pass, but no check states that a unit's handshake inputs are idle in
  reset. A unit bench that drives handshakes in reset and releases its reset
  by a write at a clock edge fails the FIFO checkers' count and order checks
  (``a_count_step``, ``a_entry_leaves_in_turn``). No bench does so.
* In Verilator an attempt of a property that spans several cycles is not
  ended by a reset that no clock edge samples. Every unit sees the
  synchronized reset, which is low at two edges at least, and the one
  checker on the reset pin (``ihn_slice_atomic_chk``) has no such property.
* The COMP of a maintenance request carries no home tag, so the model ties
  its snoops to it by home tag and line. Snoops that a back-invalidation of
  the line would also explain (SNP_UNIQUE to an owner for CLEAN_INVALID,
  SNP_INVALID to sharers for MAKE_INVALID) are taken as a back-invalidation,
  whose effect on the entry and memory is the same, and the set of such a
  back-invalidation is not checked. A maintenance request placed only at its
  COMP may come after later writes, so memory at that COMP may hold any value
  written since the request was sent (since its snoop data, where it had
  some).
* Line values that are no data pattern (merged and atomic results) are known
  to the model by their whole image. Two writes that leave the same image
  cannot be told apart, and a read or a memory write of that image is
  matched to the later one.
* A byte of an I/O read that two writes of its line could have made (an 8-bit
  hash collision, or the low half of a word that every whole-line value
  shares) is left out of the byte-level order check. The model prints the
  count of such bytes.
* On a line that an I/O port read or wrote, the reference model no longer
  checks a caching read against the latest value or a memory write against
  the dirty values it expects, because the order of the I/O line requests is
  not seen at any port. The byte-level order check judges those lines
  instead, and a memory write of a merged value clears the dirty values it
  carries. A merged value carries a dirty value when at least 4 of the 32
  id bytes of its words are that value's, or when every byte that is not
  that value's is one that a partial write, write unique or atomic of the
  line wrote. The second rule covers a partial write that enables nearly
  every byte, and it also passes a merge over an older value of the line
  whose other bytes came from such writes.
* The byte-level order check is necessary, not sufficient: it does not rule
  out a write placed between a read's source and the read.
* A line request of the I/O bridge does not carry its AXI ID, and reads of one
  line with different IDs may be sent in either order. ``unit_iobridge``
  therefore takes the ID of a read line request from the bridge's reorder
  slot that its transaction ID names, by hierarchical reference, and the bench
  is tied to that slot array.
* The I/O master checks read order within one ID through the data only (R
  carries no address). A same-ID read returned out of order is caught when its
  bytes do not belong to the expected line, as the planted fault in the
  self-test slave showed.
* I/O writes to a line that memory answers with SLVERR are expected to get
  OKAY, because the specification gives SLVERR only for reads. No test writes
  such a line.
* The behavioural home has no lost sets, so the lost-set rows of the write
  unique, atomic and maintenance flows are checked against the block and the
  reference model only.
* On a line that an I/O port read or wrote, a write unique or an atomic is
  checked byte by byte only, like the I/O writes, and an atomic's result there
  is computed from the old line it returned, not from the model's own copy.
* The inclusion monitor checks the written line only. A victim's holders are
  checked when their back-invalidation takes the line or the limit expires,
  and a line whose entry an uncorrectable error removes is not checked until
  its set is rebuilt.
* ``tb_top_streaming`` and ``tb_top_slow_port`` make no final memory check.
* The exit checks take the sweep's end and the tracker finish from the
  slices, as the last sweep operation in s5 and the cycle the tracker's free
  flag rises. Only the tracker that snooped the leaving port in the round is
  followed. The port's own requests are finished before each round, so none
  of its own trackers is waited for.
* The tests check the start of the sweep only through the whole exit time in
  ``tb_top_exit``.
* The sweep monitor counts a sweep operation for every port whose sweep bit is
  high, so it cannot tell apart the passes of two ports that leave at once.
  The exit tests let one port leave at a time.
* The exit bound counts from the finish of the tracker that expects a
  message from the port, not from the message. When that tracker reads
  memory after the answer, the check allows the acknowledge over 100 cycles
  after the last message. The home lowers it 8 cycles after the answer
  (``tb_top_exit_snoops``, long answer round).
* After a link loss the reference model accepts a lookup that still counts
  the lost port in the domain without a snoop at the port, because the home
  answers such a snoop itself, and it does not check that a back-invalidation
  whose home tag was last used before a forced drop lies in its request's
  set, because the request may have been dropped with the link. This also
  holds for a check that waits for the tracker's next answer. The time
  from the drop to the mask is not checked.
* The reference model accepts any written value for a line whose dirty copy
  was lost with a link, from the drop to the next quiet point.
* The reference model ties a snoop to an I/O line request by its line, port
  and snoop kind, because no answer names the home tag that serves an I/O
  request. The memory ports show the tracker of every memory access in its
  AXI ID, which would tie most I/O requests to their trackers, but the model
  does not see memory reads and does not use that ID. A back-invalidation of a line with an I/O write outstanding can therefore be
  taken for the write's own snoop, and the set check of back-invalidations is
  skipped for it. Both leave the entry invalid.
* An I/O line request that got no snoop passes if the line's entry needed
  none at some time between the acceptance of its burst and its answer, so a
  missing snoop is found only when the entry needed snoops all that time. A
  request whose snoops a caching request of the same line and home tag took
  passes without snoops of its own. Requests of one line and kind are
  interchangeable to the model, so a missing snoop is not tied to the bridge
  whose request lacked it. The byte-level order check still judges the data
  of all of them.
* The GO of an atomic may reach the port ahead of its old line, so the
  top-level tests cannot see whether the home sent GO only after the old
  line was read from its buffer. ``slice_review_atomic_go`` checks that order
  on the slice bench. The reference model prints how many atomics saw GO
  first (``tb_top_random_noncaching`` seed 1: 1,020 of 1,316).
* The I/O bridges issue no atomics, so no top-level test can send an atomic
  from a requester without COMP_ACK. The order of such an atomic's COMP behind
  its old line is checked on the slice bench only (``slice_atomic_comp``).
  At the top level the reference model fails an early COMP of every atomic
  from a port inside or outside the domain (``tb_top_amo``,
  ``tb_top_random_noncaching``), and those ports acknowledge the old line.
* The reference model delays the result of an atomic on a line that memory
  may answer with an error, when GO comes first, until the old line tells
  whether it had an error. No test sends such an atomic to a line whose old
  line comes from a snoop, so that path of the model has not run.
* ``unit_datapath`` treats a line left by a merge or a full-line atomic as
  unknown once the tracker's next write mode or snoop beat arrives, because
  the data path then gives up the spare place that holds one of its beats.
  The trackers never read a line of an earlier flow.
* When the filter's sweep and a lookup find exit errors of different ports
  in one cycle, the slice reports one line for both, the sweep's, so the
  lookup's port may record the sweep's line as its first.
* ``ihn_arb`` (847 lines) and ``ihn_regs`` (746) are longer than the 600
  lines at which the house style splits a module, and have not been split.
* Synthesis finds 2,868 register bits that are constant (for example error
  information bits of the port adapters). They have not been traced, so it is
  not known whether any of them hides a fault.
* Mutant m39, the default of the slice's status word, is waived rather than
  proved. Its proof needs ``ihn_slice`` as the top, and eqy was still
  partitioning the slice when the 900 s limit ended, so a mutant of the
  slice's own logic that no test can kill has no proof within the limit.
  With m14 this uses both waivers that the mutant rules allow.
* Rows m41 to m44 and the checker ``ihn_iobridge_wr_burst_chk`` were made
  against ``ihn_iobridge_wr`` and ``ihn_regs`` before their rework. A row
  whose line is gone must leave the table and be topped up, and the checker
  names the bridge's ``burst_valid_q`` and ``burst_lines_q``.
* The APB access in the first cycle out of reset is a read, in
  ``tb_top_reset_first`` and ``tb_top_short_reset`` (of ``ID``) and in
  ``unit_regs`` (of ``QOS_AGING``). No test writes a register in that
  cycle.
* ``tb_top_link_loss`` seed 1 failed with 17 inclusion errors ("port 1 holds
  line 0xa0df5d in LS_S 4001 cycles after a filter write left out its
  presence bit", from cycle 6700, long before the link is dropped) on two
  intermediate states of the design: the inbound data queues merged without
  the admission rework and the comp-ack table, and the inbound data queues
  with the admission rework. It passed on the filter's six-stage pipeline
  alone and passes on the final design. The failure was not traced, so a
  race between a filter write and a grant that only some timings expose may
  still be in the design.
* The timing fixes of the memory interface, the register block, the data
  path and the atomic ALU, and the layout SDC's virtual clock, are in the
  design. The I/O bridge's part of the same changes is not. An earlier
  merge of all of them made ``tb_top_random_io`` seed 1 leave the
  simulator's two-state trial at its first phase ("differs from the plain
  run") and run on far slower than its time limit. On the present design
  the same test, with and without the bridge's part, passed phase 0 in the
  fast form and gave no such note (``make test TESTS=tb_top_random_io
  SEEDS=ci BUILD=large``). The register whose start value reached behaviour
  in the earlier merge was not found, and which later change took it away
  was not traced.
* Two directed tests that design review rows R6-2 and R6-3 plan are not
  written: a release of a replay's set in the replay's start cycle, and a
  debug read of the set after the sweep pointer. The pipeline model of
  ``make model`` covers the rule of R6-2, and ``unit_arb_hazard`` measures
  the sweep's gap in its random phases. The cases of R6-1 and R6-4 run in
  ``slice_table_release`` and ``tb_top_hot_line``.
* The arbiter checker's bound on both waits is 2A + 10P, so with the age
  limit of 64 in ``slice_flows`` it allows 208 cycles and leaves the
  128-cycle target to ``tb_top_saturation``. Whether a test makes a request
  urgent or a port and class overdue was not counted. ``tb_top_saturation``
  gives the waits listed under Targets, and ``unit_arb_hazard`` seeds 2 and 3 and
  ``unit_arb_hazard_small`` seed 1 made credit grants ahead of class 3 that
  its model had to allow, so the overdue rule is exercised there.
* While the chosen urgent request waits for its set to clear, no other port
  request is taken, so a slice can leave its port slot idle for the
  interlock (up to 5 cycles) and for every rerun of that set. This was found
  by reasoning and was not measured. It happens only after a wait of twice
  the age limit.
* The starvation guard was synthesized with ``ihn_arb`` alone at 1,739 ps
  (``make synth-netlist-large TOP=ihn_arb`` and ``synth-netlist-small``),
  against the design before it in the same runs. The worst slack was
  -246.6 ps against -307.4 ps (large) and -180.9 ps against -160.1 ps
  (small), both on the path from a link-up input through the reservation
  cancel to the reservation total, which the guard does not touch, so the
  spread is the synthesis's own. The worst path to the s0 output was
  -220.2 ps against -221.0 ps (large) and -113.0 ps against -113.2 ps
  (small). The arbiter has 58 flops more in the large build (2,109) and 39
  in the small (1,148).
* An overdue port and class still waits behind every overdue port and class
  older than itself, one grant each, and each of those grants waits until
  its own class is admitted, so its bound in simulation depends on how fast
  the trackers free. ``unit_arb_hazard`` models the overdue rule from its
  own ages, two cycles late as the arbiter sees them.
* ``slice_flows`` seed 3 failed the arbiter checker's admission bound
  (``a_admit_in_time`` of port 7, 32 times from cycle 13,733, in the hot-set
  phase), on the design as merged and before the last round's changes. We
  traced it. A class 0 read once from the I/O port 7 reached the slice input
  in cycle 13,524, while all eight ports waited on the hot set. It was
  promoted after the bench's age limit of 64 cycles and taken in cycle
  13,764, after 240 counted cycles against the bound of A + 18P = 208. In
  the 176 cycles after its promotion 29 ops of its set went ahead of it, one
  per 6 cycles: 9 reruns (woken or replayed requests of the set), 16
  requests of classes 1 to 3 while their class was promoted, and 4 class 0
  requests of ports ahead of it in the class round robin. Ports 0 to 4 were
  taken three or four times each, because a port taken early in the wait
  aged again behind the reruns and promoted a higher class again. Every
  choice keeps the specification's rules (reruns first, promoted classes
  first and the highest of them first, round robin in a class), and the
  bench keeps every restriction under which the checker counts a wait, so
  neither the RTL nor the bench is at fault. The bound allowed one op and
  one rerun per port, which the rules do not give. It now also counts every
  rerun, and every granted re-send or promoted request of a higher class
  from a port already taken, that passes a promoted request. With the
  starvation guard the checker's bound is 2A + 10P plus 6 cycles for each
  rerun that passes an urgent request, with no other per-pass term, and
  seeds 1 to 4 pass under it (``make test TESTS=slice_flows``). A hot set
  with long rerun chains can still hold a low class past the 128-cycle
  target.
* The crossbar's snoop merge has no output register, so the path from a
  slice's snoop queue through the merge and the adapter's snoop map to its
  output register is one cycle. It has not been timed in synthesis of the
  whole design.
* The tracker unit still picks the woken request that it offers to s0 in the
  cycle of the offer, so the path from a tracker entry through the s0 choice
  to the filter RAMs' read registers (-228 ps large, -714 ps small in the
  last whole-build synthesis) is open. A registered offer changed the rerun
  order and failed ``slice_flows`` seed 1 on the arbiter checker's wait
  bound, and it was not kept. An arbiter that chooses the other slots as if
  no rerun went and applies the rerun decision last, the same function, was
  tried next and not kept either. In synthesis of ``ihn_arb`` alone at
  1,739 ps (``make synth-netlist-large TOP=ihn_arb``, 30 % of the period for
  inputs and outputs) its worst slack was -266 ps against -295 ps before,
  but a path report from the rerun offer to the s0 output, run by hand
  outside the make targets, gave -152 ps against -110 ps before. The
  arbiter now keeps every tracker's set from its allocation and decides the
  rerun interlock per tracker from registers (the architecture's timing of
  s0, with ``a_rerun_set_kept`` of ``ihn_arb_chk`` checking that a rerun's
  set is the kept one). Path reports run by hand on the small build's slice
  synthesized alone at 1,739 ps gave -27.7 ps for the worst path from a
  tracker register to a filter RAM's read address register, which now
  starts at the tracker unit's rerun hold flag, against -46.5 ps before,
  whose worst path started at a response queue count. The rerun path
  itself was not reported apart before the change, and the whole builds
  were not synthesized again. The kept sets cost 640 flops in the large
  build: ``make synth-netlist-large TOP=ihn_arb`` gives an area of 2,000
  against 1,587 before, with a worst slack of -292 ps against -295 ps.
* With the inbound data queues, a slice's data input is busy in 71 to 81 %
  of the cycles of ``tb_top_saturation`` seed 1, so one beat per cycle into a
  slice is the next limit of the tracker lifetime. A slice is still idle in
  11 to 16 % of the cycles while a beat for it waits in an adapter's receive
  buffer behind a beat for a full crossbar queue.
* The top-level tests now share one compile per bench and build, so a seed
  draws a different random stream than it did when each test compiled on its
  own, and seeds quoted in older cases do not replay the same traffic. A test
  module that does not compile stops every test of its bench and build.
