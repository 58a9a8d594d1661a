Mutants
=======

We check the testbench by breaking the RTL on purpose. A mutant is one line of
one RTL file with one operator changed. Every mutant is applied to a copy of
``rtl/`` under ``build/mutants/ID/`` and run against the one test that must
catch it. These faults are deliberate, exist only in those copies and are never
part of the product.

The block carries 30 mutants, half of them in control logic, and the atomic
ALU, a unit added after the shares were set, carries 2 more. Every file of
``rtl/slice`` and ``rtl/port`` with more than 150 lines of logic (lines that
hold code once comments are removed) must also hold at least one mutant that
a test kills or that is proved equivalent, so each such file that the first
draws had missed became a unit of its own, with 17 more rows. Each unit holds
a share, listed with its files in ``mutants/shares.tsv``. A unit's share is
drawn once, in the landing where the unit's own tests first pass, so mutants do not
wait for the top level. Every drawn row is kept in ``mutants/table.tsv`` with
the old line, the new line and the test that must catch it.

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - unit
     - mutants
     - drawn
   * - ``ihn_regs``, ``ihn_tracker``
     - 4 each
     - yes
   * - ``ihn_cport``, ``ihn_xbar``, ``ihn_arb``, ``ihn_hazard``, ``ihn_sf``,
       ``ihn_decide``, ``ihn_snoop``, ``ihn_datapath``, ``ihn_memif``
     - 2 each
     - yes
   * - library (``rtl/lib``)
     - 2
     - yes
   * - ``ihn_iobridge``, ``ihn_amo_alu``
     - 2 each
     - yes
   * - ``ihn_arb_credit``, ``ihn_dp_inbound``, ``ihn_slice``,
       ``ihn_iobridge_wr``, ``ihn_regs_top`` (one file each)
     - 2 each
     - yes
   * - ``ihn_datapath_top`` (``ihn_datapath.sv`` alone)
     - 1
     - yes
   * - ``ihn_iobridge_issue``, ``ihn_arb_pool`` (one file each)
     - 2 each
     - yes
   * - ``ihn_iobridge_top`` (``ihn_iobridge.sv`` alone)
     - 1
     - yes
   * - ``ihn_arb_port`` (one file)
     - 1
     - yes

A one-file unit is named after its module, or after the module with ``_top``
where the module's name is already that of a larger unit. Its file stays in
the larger unit's list too, and a top-up of either unit draws only lines that
were never drawn. ``ihn_datapath.sv`` has three candidate lines, all control,
so its share is one. The two one-file units of the I/O bridge's write side and
of the register block were drawn last, while both files were being reworked,
so their rows must be checked against the reworked files: a row whose line is
gone leaves the table and is topped up. ``ihn_iobridge_issue.sv`` was split
out of the bridge's sides after their units were drawn and was in no unit's
file list, and the only row of
``ihn_arb_pool.sv`` (m14) is waived, so both files became units of their own
last. The only row of ``ihn_iobridge.sv`` (m30) left the table with its line,
and the unit's top-up was drawn from the read side, so that file became a
unit of its own too. ``ihn_arb_port.sv`` was split out of the arbiter after
its unit was drawn, is in no unit's file list and has grown past 150 lines of
logic, so it became a unit of its own with a share of one, m56. With these
units the table holds 49 rows, 26 of control and 23 of data. The line of m56
left with the port choice's rework, and its top-up is m57.

The files of more than 150 lines of logic, counted with the comment
stripping of ``mutants/draw``, and their rows:

.. list-table::
   :header-rows: 1
   :widths: 40 20 40

   * - file
     - lines of logic
     - rows
   * - ``rtl/port/ihn_cport.sv``
     - 585
     - m05, m06
   * - ``rtl/port/ihn_iobridge.sv``
     - 337
     - m55
   * - ``rtl/port/ihn_iobridge_issue.sv``
     - 154
     - m50, m51
   * - ``rtl/port/ihn_iobridge_rd.sv``
     - 696
     - m45, m54
   * - ``rtl/port/ihn_iobridge_wr.sv``
     - 616
     - m42, m46
   * - ``rtl/port/ihn_regs.sv``
     - 639
     - m44, m48
   * - ``rtl/port/ihn_regs_dbg.sv``
     - 158
     - m09
   * - ``rtl/port/ihn_regs_perr.sv``
     - 152
     - m10
   * - ``rtl/port/ihn_regs_port.sv``
     - 473
     - m11
   * - ``rtl/port/ihn_regs_slice.sv``
     - 206
     - m12
   * - ``rtl/port/ihn_xbar.sv``
     - 258
     - m08, m29
   * - ``rtl/slice/ihn_amo_alu.sv``
     - 206
     - m32, m33
   * - ``rtl/slice/ihn_arb.sv``
     - 521
     - m13
   * - ``rtl/slice/ihn_arb_credit.sv``
     - 366
     - m34, m35
   * - ``rtl/slice/ihn_arb_pool.sv``
     - 158
     - m14 (waived), m52, m53
   * - ``rtl/slice/ihn_arb_port.sv``
     - 174
     - m57
   * - ``rtl/slice/ihn_datapath.sv``
     - 186
     - m38
   * - ``rtl/slice/ihn_decide.sv``
     - 426
     - m17, m18 (proved)
   * - ``rtl/slice/ihn_dp_inbound.sv``
     - 380
     - m36, m37
   * - ``rtl/slice/ihn_dp_outbound.sv``
     - 404
     - m25, m26
   * - ``rtl/slice/ihn_hazard.sv``
     - 417
     - m15, m16 (proved)
   * - ``rtl/slice/ihn_memif.sv``
     - 409
     - m28
   * - ``rtl/slice/ihn_sf.sv``
     - 494
     - m03, m04
   * - ``rtl/slice/ihn_slice.sv``
     - 686
     - m39 (waived), m47
   * - ``rtl/slice/ihn_snoop.sv``
     - 349
     - m23, m24
   * - ``rtl/slice/ihn_tracker.sv``
     - 712
     - m19, m20
   * - ``rtl/slice/ihn_tracker_entry.sv``
     - 669
     - m21, m22

Apart from ``ihn_cport_owed.sv``, the other files of the two folders hold 69
to 140 lines of logic each (``ihn_cport_rx`` 79, ``ihn_cport_tx`` 75,
``ihn_io_pkg`` 140, ``ihn_regs_io`` 121, ``ihn_xbar_merge`` 98,
``ihn_arb_sweep`` 110, ``ihn_rsp_queue`` 69, ``ihn_sf_victim`` 69 and
``ihn_trk_pkg`` 73).
``ihn_cport_owed.sv`` was split out of ``ihn_cport.sv`` after the adapter's
rows were drawn. It holds 149 lines of logic, so it needs no row of its own,
and it is listed with the adapter's files in ``mutants/shares.tsv``.

Drawing a unit
--------------

``mutants/draw UNIT TEST`` draws the unit's share and adds its rows to the
table. A plain ``TEST`` is used for every row. ``NAME=TEST`` sets the test for
the lines of one file, by its base name, which is how the library gets one
test per module. The script refuses a unit that already has rows, and
``mutants/draw --list UNIT`` prints the candidate lines without drawing.

A candidate line is a code line of one of the unit's files to which a fault of
the list below applies. These are never candidates:

* comments, blank lines and preprocessor lines
* declarations of parameters, ports, signals and types, with any expression
  they hold and the lines they continue on
* loop headers, whose bounds are parameters
* code under ```ifndef SYNTHESIS``, assertions, properties and sequences,
  lines that call ``$error``, ``$fatal``, ``$warning``, ``$info`` or
  ``$display``, and an ``if`` whose body is such a call
* lines holding a string or a tab

A candidate is a control line if its statement begins with an ``if``,
``else if`` or ``case`` condition, or if it assigns a signal (or drives a port)
whose name has one of these words between underscores: valid, ready, en,
enable, push, pop, advance, state, grant, req, ack, done, found, full, empty,
busy, stall, sleep, wake, retry, hit, err, rst, reset, credit, lock, locked.
The suffixes ``_q``, ``_d``, ``_n`` and ``_sN`` are dropped first. Every other
candidate is a data line.

The candidates are listed as ``file:line`` in the order of the share's files
and shuffled once with ``shuf --random-source=<(yes UNIT)``. The draw takes,
in shuffled order, the first half of the share from control lines and the
other half from data lines (an odd share gives control the extra one). The
draw depends only on the unit's name, its files and these rules, so it can be
repeated. Rows are numbered on from the highest id in the table.

Each drawn line gets the first fault of this list that applies to it, at its
leftmost place on the line:

.. list-table::
   :header-rows: 1
   :widths: 8 42 50

   * - order
     - fault
     - example
   * - 1, 2
     - ``==`` to ``!=``, ``!=`` to ``==``
     - ``(count_q != '0)`` becomes ``(count_q == '0)``
   * - 3, 4
     - ``&&`` to ``||``, ``||`` to ``&&``
     - ``in_valid && in_ready`` becomes ``in_valid || in_ready``
   * - 5, 6
     - drop a logical ``!`` or a bitwise ``~``
     - ``if (!rst_n)`` becomes ``if (rst_n)``
   * - 7
     - ``<`` to ``<=``, ``<=`` to ``<``, ``>`` to ``>=``, ``>=`` to ``>``
       (never a nonblocking assignment)
     - ``(syndrome <= LAST_POSITION)`` becomes ``(syndrome < LAST_POSITION)``
   * - 8
     - binary ``+`` to ``-`` and back, outside an index
     - ``count_q + COUNT_W'(1)`` becomes ``count_q - COUNT_W'(1)``
   * - 9
     - ``++`` to ``--`` and back
     - ``seen++`` becomes ``seen--``
   * - 10
     - ``<<`` to ``>>`` and back
     - ``>> check_index`` becomes ``<< check_index``
   * - 11
     - binary ``&`` to ``|`` and back
     - ``req & above_mask_q`` becomes ``req | above_mask_q``
   * - 12
     - ``^`` to ``~^``
     - ``^code`` becomes ``~^code``
   * - 13
     - reduction ``|`` to ``&`` and back
     - ``|vec`` becomes ``&vec``
   * - 14, 15
     - ``1'b0`` and ``1'b1`` swapped, ``'0`` and ``'1`` swapped
     - ``above_mask_q <= '1`` becomes ``above_mask_q <= '0``
   * - 16
     - an ``if`` condition negated
     - ``if (entry_en)`` becomes ``if (!entry_en)``
   * - 17
     - a single index plus one, never on the target of an ``assign``
     - ``word_q[rd_addr]`` becomes ``word_q[rd_addr + 1]``

The table is committed before any run. Later draws only add rows. A row leaves
the table only when its mutant does not build or its line is gone, and it is
then moved to ``mutants/removed.tsv`` with the reason. ``mutants/draw --top-up
UNIT TEST`` replaces such rows: it draws as many lines of each class as left,
from lines never drawn, with the random source ``UNIT/top-up/N``.

Running
-------

``make mutants`` runs every row, ``JOBS`` at a time. For each row it copies
``rtl/`` with its file lists to ``build/mutants/ID/``, points the copied lists
at the copy, checks that the row's line still reads the old text, replaces it
with the new text and runs the row's test with its first seed. The test runs
through the rules of ``make test``, with ``RTL_ROOT`` naming the copy, so it
is built and judged exactly as in the test suite, except that the simulator
stops the run at its first error, which already fails the test. A run that
reports an error and would then have hung is therefore killed rather than
timed out. Its log stays in the mutant's folder. An edit above a row's line moves the line, so a line that no
longer stands at its number is looked up by its text, and it is used when that
text occurs exactly once in the file.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - outcome
     - meaning
   * - killed
     - the test failed, a testbench cycle watchdog included
   * - SURVIVED
     - the test passed
   * - SURVIVED (wall-clock time-out)
     - the test ran past its time limit with no failure of its own, so the
       testbench lacks a watchdog for this fault
   * - does not build
     - the simulator refused the mutated sources
   * - line gone
     - the line no longer holds the old text
   * - not run
     - no result was left, for example because the copy could not be made

The target prints one line per mutant and a summary. It fails on any outcome
other than killed, except for a survivor listed in ``mutants/waivers.tsv``
with its reason, or one proved equivalent. At most two survivors may be
waived. A survivor otherwise gets a new test, or a proof with eqy that the
mutant is equivalent to the design. A row of ``mutants/proofs.tsv`` names the
module to compare: when its test passes, the target writes an eqy job that
reads that module from ``rtl/`` and from the mutant's copy and compares them,
and the row counts as proved equivalent when eqy passes. The design is never
changed to kill a mutant.

Results
-------

Every row of the table (m01 to m57, without m07, m27, m30, m31, m40, m41,
m43 and m56) is run by ``make mutants`` on the committed design, in the team
simulator. The outcomes below are those of ``make mutants JOBS=3`` on the
design with the fixes to the link, RESEND, rule-break and memory-ready rules
and row m54's checker assertion, on a machine shared with other jobs: 48
rows, 44 killed, m16 and m18 proved equivalent, m14 and m39 waived. Row m56
was drawn after that run and was run alone (see the last table). The
clean-clone CI run of commit e572be7 ran all 49 rows with the same outcome
for each of the 48 and m56 killed, and that of commit 1b9f3aa ran the 49
rows of the present table with m57 in place of m56: 45 killed, 2 proved
equivalent and 2 waived. Row m07
left the table
because the crossbar's per-slice request queues removed its line, and m29 is
its top-up. The line of m13 (``if (!rst_n) begin`` in ``ihn_arb``) moved when
the sweep was added, and its text is no longer unique, so its line number was
set to where the same statement now stands. When the arbiter was split into
modules, m13 was set to its statement's new line, and the register of m14
(the index of the tracker taken in the previous cycle, which only selects
between the two registered free trackers while its valid flop is set) moved
into ``ihn_arb_pool`` as ``taken_idx_q``. After that move ``unit_arb_hazard``
seed 1 kills m13, and m14 survives as waived. When reservations became counts
again, the register was named ``alloc_idx_q`` and both rows were set to their
statements' new lines. The mutants were not run again after that change.
When the arbiter gained the fifth interlock stage, m13's statement moved down
one line and was set to its new line, and when the tracker's ack-only input
left the arbiter it moved back up to line 79. The RESEND outputs of the
arbiter moved it to line 83, where it now stands.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - outcome
     - rows
   * - killed
     - 44: m01 to m06, m08 to m13, m15, m17, m19 to m26, m28, m29, m32 to
       m38, m42, m44 to m55
   * - proved equivalent by eqy
     - m16 (the lint sink of ``ihn_hazard``, which has no fanout) and m18 (a
       default of the decide stage's filter write that is overwritten field by
       field in the same block)
   * - waived
     - m14 (the reset value of the arbiter's allocation index, which is read
       only while its valid flop is set; that flop resets to zero, and an
       equivalence proof cannot show it because the reset states differ) and
       m39 (the default of the slice's status word, whose every field is then
       assigned in the same block; its proof would need the whole slice, and
       eqy was still partitioning it when the 900 s limit ended)

Two survivors gained tests before these results. Mutant m02 made the RAM
wrapper pick a larger tiling, which stores data correctly, so
``unit_ram_asap7`` now also compares the chosen tiling with the least-area
one. Mutant m11 flagged a normal coherence entry as an error, so ``unit_regs``
now checks that a clean entry and exit record no protocol error.

Rows m34 to m44 were drawn for the files of more than 150 lines of logic that
had no row, and each was run alone with ``make build/mutants/ID/done``, in the
team simulator on a machine shared with other jobs. The older rows were not
run again with them. Each row's test is the cheapest bench that reaches its
line: the unit bench where one exists, the short review case of the slice
bench for m39, whose outcome cannot depend on the test, and the full slice
bench for m40, because only its tag-error case sees the field. The processor
time covers the build and run of the test (user and system time of the make
target).

.. list-table::
   :header-rows: 1
   :widths: 8 34 22 22 14

   * - row
     - line
     - test
     - outcome
     - processor time
   * - m34
     - ``ihn_arb_credit`` round-robin request of the next class
     - ``unit_arb_hazard``
     - killed (round-robin checker)
     - 1.6 s
   * - m35
     - ``ihn_arb_credit`` age counting down
     - ``unit_arb_hazard``
     - killed (credit aging)
     - 7.6 s
   * - m36
     - ``ihn_dp_inbound`` atomic width from the wrong size bit
     - ``unit_datapath``
     - killed (ALU checker)
     - 2.3 s
   * - m37
     - ``ihn_dp_inbound`` stage i1 valid negated
     - ``unit_datapath``
     - killed (buffer model)
     - 1.3 s
   * - m38
     - ``ihn_datapath`` line buffer read enable
     - ``unit_datapath``
     - killed (buffer model)
     - 1.5 s
   * - m39
     - ``ihn_slice`` status default
     - ``slice_review_relink``
     - survived, waived
     - 6.6 s
   * - m40
     - ``ihn_slice`` tag error data flag
     - ``slice_flows``
     - killed (tag errors)
     - 37.8 s
   * - m41
     - ``ihn_iobridge_wr`` AW ready before init
     - ``unit_iobridge``
     - killed (AW ready during init)
     - 15.2 s
   * - m42
     - ``ihn_iobridge_wr`` reset value of a burst's line count
     - ``unit_iobridge``
     - killed (burst slot checker)
     - 0.5 s
   * - m43
     - ``ihn_regs`` reset branch negated
     - ``unit_regs``
     - killed (PREADY in reset)
     - 0.6 s
   * - m44
     - ``ihn_regs`` link interrupt from every port's event
     - ``unit_regs``
     - killed (LINK interrupt)
     - 0.6 s

Mutant m42 first survived ``unit_iobridge``: a burst slot's line count is
reset when the slot is taken and read only while the slot is valid, so a wrong
reset value was never seen. The bound checker ``ihn_iobridge_wr_burst_chk``
now asserts that a free slot counts no lines, and it kills m42 at once. The
rows of ``ihn_iobridge_wr`` and ``ihn_regs`` (m41 to m44) were run on those
files as they stood before their rework.

The rework of the I/O bridge, the error records and the data path removed the
lines of m31 and m41 (the bridge's burst loading and AW ready), m40 (the
slice's tag error flag, now reported apart from the other error sources) and
m43 (a reset branch of the register block, whose text is no longer unique).
They moved to ``mutants/removed.tsv``, and the top-ups m45 and m46 (bridge),
m47 (slice) and m48 (register block) were drawn for them. Only the alignment
of m38's line changed, so its row follows the statement to its new line. The
table then holds 43 rows, 22 of control and 21 of data. A run of ``make
mutants`` in a clean clone of the merged design, before m40 and m43 left the
table, killed 36 rows, proved m16 and m18 equivalent, left m14 and m39 as
waived survivors and found the lines of m38, m40 and m43 gone. The rows m38,
m47 and m48 were then run alone (``make build/mutants/ID/done``), and all
three are killed.

The timing work on the memory interface removed the line of m27 (a pending
read's clear, now done by group), and the top-up m49 was drawn for it from
the memory interface's new grouped pick. That pick then moved, unchanged,
into the library module ``ihn_rr_pick``, which the bridge's write issue
logic uses too, so m49's row follows its text there and its fault now
reaches both users. The row keeps its unit and its test, and it is still
killed by ``slice_flows``. m20, the lock of a released way in the cycle
after its release, survived ``slice_flows`` seed 1 on the merged design,
whose traffic puts no victim choice of that set into that cycle, and seed 2
killed it through ``a_victim_new_line`` of the hazard checker. With the
second place per beat index and the arbiter's starvation guard the traffic
of both seeds changed: seed 2 no longer kills m20, and seed 1 kills it
again through the same assertion (``slice_flows`` seeds 1, 3 and 4 kill it,
``slice_table_release`` does not). ``mutants/mutants.mk`` therefore runs it
on the test's first seed like every other row. Its kill rests on the random
traffic of one seed, not on a directed case.

The bridge's two rule-break events removed the line of m30 (the AW hold
behind a write error that waited for a read error of the same cycle). It
moved to ``mutants/removed.tsv``, and its top-up m54 was drawn from the read
side. m54 resets the first-line flags of the read burst table to ones.
Every freed burst entry keeps that flag set, so the mutant's reset state is
one the design reaches anyway, and m54 first survived ``unit_iobridge``.
``ihn_iobridge_rd_chk`` now asserts that every flag of the burst table is
clear in the first cycle out of reset, which kills it. With m30 gone,
``ihn_iobridge.sv`` had no row, so it became the one-file unit
``ihn_iobridge_top`` with one row, m55, which the bench kills.

Rows m50 to m53 were drawn for ``ihn_iobridge_issue`` and ``ihn_arb_pool``
and run alone (``make build/mutants/ID/done``), in the team simulator. Two of
them first survived. m51 sets a slot's wait flag when the slot is taken, one
cycle before its key compare overwrites the flag, and a slot that is not yet
compared is never ready, so no output changes. m53 resets the pool's
admission limits to all ones, which lasts one cycle after reset, while the
free count is still zero and nothing can be admitted. Neither difference can
be proved by eqy, whose partitions cut at the flag and at the limits and so
compare them directly. The bound checkers now assert the invariants that the
two rows break: a slot waits only after its compare
(``ihn_iobridge_issue_chk``), and every admission limit stays within three
reserves of the largest count plus a take of 3 (``ihn_arb_pool_chk``). Both
rows are killed with them.

.. list-table::
   :header-rows: 1
   :widths: 8 34 22 22 14

   * - row
     - line
     - test
     - outcome
     - processor time
   * - m50
     - ``ihn_iobridge_issue`` reset branch of the ready register negated
     - ``unit_iobridge``
     - killed (traffic does not drain)
     - 7.9 s
   * - m51
     - ``ihn_iobridge_issue`` wait flag set when a slot is taken
     - ``unit_iobridge``
     - killed (slot waits before its compare)
     - 1.2 s
   * - m52
     - ``ihn_arb_pool`` allocation index enable negated
     - ``unit_arb_hazard``
     - killed (tracker allocated while busy)
     - 2.9 s
   * - m53
     - ``ihn_arb_pool`` reset value of the admission limits
     - ``unit_arb_hazard``
     - killed (limit out of range)
     - 2.1 s
   * - m54
     - ``ihn_iobridge_rd`` reset value of the first-line flags of the burst
       table
     - ``unit_iobridge``
     - killed (burst table not clear out of reset)
     - not recorded
   * - m55
     - ``ihn_iobridge`` read and write opcodes of the line request swapped
     - ``unit_iobridge``
     - killed
     - not recorded
   * - m56
     - ``ihn_arb_port`` class request of a port set for every class but its
       own
     - ``unit_arb_hazard``
     - killed (class 0 served ahead of class 3 without aging)
     - 6.8 s
   * - m57
     - ``ihn_arb_port`` order of two ports with the same above flag taken as
       if the flags differed
     - ``unit_arb_hazard``
     - killed
     - not recorded

Row m56 was drawn for ``ihn_arb_port`` once its file had passed 150 lines of
logic, and run alone with ``make build/mutants/m56/done`` in the team
simulator, on the RTL as it now stands. The
bench's class order check fails at cycle 632 of seed 1. The other rows were
not run again with it. The port choice now ranks every pair of ports before
eligibility, so the class requests of its round robins, and m56's line, are
gone. m56 moved to ``mutants/removed.tsv``, and ``mutants/draw --top-up
ihn_arb_port unit_arb_hazard`` drew m57 in its place. m57 and the other
rows of the arbiter's units (m13, m14, m34, m35, m52 and m53) were run alone
with ``make build/mutants/ID/done`` on the reworked arbiter: m57 and all but
m14 are killed, and m14 survives as its waiver says.
