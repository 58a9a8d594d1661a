Isonoe-HN design review
=======================

The plan was reviewed before any design work by reviewers who had only the
requirements and the plan, and a second time, on paper, after the first fixes.
Each row is a fault they showed with a concrete case, the fix we took, and the
test or run that covers it. The tests are those of ``dv/tests.mk``, described
in the verification plan, and "passes" means that every seed of the test
passes in ``make test``. A row marked "planned" has no test yet and names what
the test needs.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - DR1
     - Three reads of one line: the first wakes the second, whose new lookup
       hits the third in the CAM, and the two sleep behind each other. A head
       that finishes in the cycle a new request links behind it never wakes
       that request.
     - high
     - A new request matches every allocated tracker on its line and joins the
       tail. A woken request owns the line and looks up without a CAM check.
       Releases and links are decided in one place, and a head finishing in
       the link cycle wakes the new request directly. A victim leaves the CAM
       when its chain is handed on.
     - ``unit_arb_hazard`` (directed three-requester chain, a head finishing
       in the link cycle on a line chain and on a victim chain, a woken request
       that does not match its own chain) and ``slice_flows``, both pass. The
       pipeline model ``model/ihn_pipe.m`` of ``make model``, outside CI
   * - DR2
     - The home resets while a cluster holds credits, dirty lines and an
       outstanding read. The cluster overflows the home's buffers, keeps a
       dirty line with no filter entry, and an old memory response reaches a
       new request with the same AXI ID.
     - high
     - Memory and I/O ports are reset with the block. Each caching port has a
       link handshake: the home holds its request low in reset and init, the
       cluster discards credits and transactions, invalidates its cache and
       leaves coherence, and credits restart from zero.
     - ``tb_top_home_reset`` and ``tb_top_reset``, both pass
   * - DR3
     - A per-set count of lost entries returns to zero through a set-state
       upset, a fourth lost way, or a decrement before the broadcast's answers
       are in. A later miss reads stale memory while a cluster holds the line
       dirty.
     - high
     - A sticky lost flag per set, in a set-state word with its own check
       bits. An uncorrectable set-state word also sets the flag. Only software
       clears it, after cleaning and invalidating the caches.
     - ``unit_sf`` (an uncorrectable error in a UD way and in the set-state
       word, lookups, clear) and ``tb_top_lost_owner``, both pass
   * - DR4
     - A broadcast miss in a full lost set needs the owner's dirty line and the
       dirty victim in one line buffer, and forwards memory data before the
       owner's dirty copy arrives.
     - high
     - Memory is read only after every snoop that may return data has
       answered without data. A tracker never has two data transfers into its
       buffer at once, so the broadcast drains before the victim is
       back-invalidated, with the victim kept locked.
     - ``slice_flows`` (a lost-set broadcast miss in a full set with a dirty
       victim) and ``tb_top_lost_owner``, both pass
   * - DR5
     - Two slices hold read data for one port at the head of R while other
       ports idle. The crossbar behaves as a head-of-line blocked switch, at
       about two thirds of the read bandwidth.
     - high
     - An outbound data queue per slice and destination port. Memory data
       lands in a per-tracker read buffer, so R is never held for a port.
     - ``tb_top_streaming`` fails its bandwidth target (a known issue of the
       verification plan). ``tb_top_slow_port`` passes
   * - DR6
     - With 64 requests outstanding per port, 512 requests compete for 256
       trackers, and by Little's law the mean wait already exceeds the
       128-cycle bound under any policy.
     - high
     - The saturation test holds the block at its 256 transactions in flight,
       32 outstanding per port, and the architecture states why a larger
       excess cannot meet the bound.
     - ``tb_top_saturation`` fails its target (a known issue of the
       verification plan)
   * - DR7
     - Two sharers upgrade. The first invalidates the second and writes the
       line. The second's upgrade then gets ownership without data, and the
       first one's write is lost.
     - high
     - An upgrade whose requester is not present in an S entry runs as a read
       unique, so an upgrade can be answered with data.
     - ``tb_top_upgrades`` and ``slice_flows`` (two racing upgrades), both
       pass. The races with a back-invalidation, a MEI read and an I/O write
       are planned, the last needs the I/O bridge
   * - DR8
     - Two I/O bridges send write requests to two slices in opposite orders.
       Each slice gives the go-ahead to a different bridge, and neither AXI
       write stream can be reordered to supply it.
     - high
     - A bridge sends a write line request only when all of that line's write
       beats are in its own buffer.
     - planned, needs the I/O bridge
   * - DR9
     - A port exits holding a dirty line. A read reaches the line before the
       sweep, gets stale memory and rewrites the entry, so no error is raised.
       A silent-evicting port with conservative entries is reported although
       it did nothing wrong.
     - medium
     - The decide stage checks every hit and victim as the sweep does. An entry
       still naming an exited port is an exit error only for a port whose clean
       evictions reach the filter. Silent ports are cleared without an error.
     - planned, needs the exit sweep
   * - DR10
     - 64 trackers with two 34-bit line addresses give 4,352 CAM bits, over the
       4,096-bit limit for flop arrays.
     - none
     - Not a fault. The limit is for arrays read by address, and the CAM is
       compared in parallel. The victim is stored as a tag, since it shares
       its requester's set.
     - none needed

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - R2-1
     - In a lost set, presence cannot tell a valid write-back from a stale
       one. If the write-back of the only dirty copy is dropped, the data is
       lost. If it is accepted, an earlier write-back re-sent after a retry can
       overwrite a newer value written back by another port.
     - high
     - The cluster marks write-back data cancelled when a snoop has
       invalidated the line or taken its dirty data since the request. The
       home writes write-back data by that mark alone, in every set.
     - ``tb_top_lost_writeback``, ``slice_flows`` (a write-back crossing a
       snoop) and ``tb_top_wb_race``, all pass
   * - R2-2
     - Two sharers upgrade a line whose entry was lost. The first runs as a
       broadcast read unique and the allocation records every port, so the
       second finds its bit set and is granted ownership without data.
     - high
     - While the set's lost flag is set, every upgrade runs as a read unique
       that snoops every other port in the domain and returns data. A dataless
       grant also needs an S entry with the requester present.
     - ``tb_top_lost_upgrade`` and ``slice_flows`` (a lost-set upgrade), both
       pass
   * - R2-3
     - A cluster is powered off or reset alone after leaving coherence. Its
       credit counters restart at zero while the home still counts the old
       credits, so the port can never send again.
     - high
     - When a link acknowledge falls, the home lowers that port's link request,
       clears its credits both ways and repeats the handshake. The acknowledge
       may fall only outside coherence with nothing outstanding, and doing
       otherwise is a recorded protocol error with forced completion.
     - ``unit_cport`` (a cluster reset alone, repeated in mid-traffic) and
       ``tb_top_reset``, both pass. The forced completion is not built yet
       (a known issue of the verification plan)
   * - R2-4
     - After a home reset, a big cluster still invalidates its cache with its
       acknowledge high when init ends. The home takes the old acknowledge as
       the new one and grants credits the cluster discards.
     - high
     - The home keeps each link request low until init is done and it has
       sampled that port's acknowledge low. Only a later rise brings the link
       up.
     - ``unit_cport`` (a stale high link acknowledge after a home reset),
       passes
   * - R2-5
     - Two same-ID I/O reads of one line: the first is retried, the second
       gets a tracker and reads the old value, a cluster then writes, and the
       re-sent first read returns the new value ahead of the old one.
     - high
     - The bridge holds back a read line request while an earlier read with
       the same ID to the same line is outstanding.
     - planned, needs the I/O bridge (the rule is in the specification)
   * - R2-6
     - A slow port's full outbound queue holds the shared R channel, so every
       other port's read data waits behind it.
     - medium
     - Memory read data always lands in a per-tracker read buffer, separate
       from the line buffer, and R is never held for a port.
     - ``tb_top_slow_port``, passes. The read buffer rules it out by design

Review of the exit sweep, write unique, atomics and the I/O bridge
------------------------------------------------------------------

This review covered the exit sweep and its register side, forced completion
after a lost link, exit errors on lookups, write unique, far atomics, the
maintenance requests, the self-owned READ_ONCE, the data path's inbound
pipeline and beat check, the I/O bridge and the crossbar's per-slice request
queues. Cases were worked against the specification and the RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - R3-1
     - Port 1 sends CLEAN_INVALID for a line that port 2 owns, and port 2
       holds its snoop answer. Port 1 then drops its link acknowledge. No
       tracker expects a message from port 1, so no slice reports it busy,
       the home raises the link request again after one cycle and records no
       LINK error. When port 2 answers, the COMP of the lost session reaches
       port 1 in its new session, where a new request may carry the same
       ``txn``. A WRITE_FULL, a WRITE_PARTIAL or an atomic whose memory write
       is outstanding does the same. The specification says such responses
       are dropped, but it releases the link on messages expected from the
       port only.
     - high
     - Fixed. A slice counts a caching port busy from the allocation of each
       of its requests until the tracker has sent the port its last response
       or data and expects nothing more from it, and while a response or beat
       for the port is still in the slice's outbound queues. The link stays
       down until no slice counts the port busy, and the port drops what
       reaches it meanwhile. A loss while the port is busy, a request still
       waiting for its answer included, is a LINK error. The specification
       states the rule under the link handshake and in the errors table.
     - ``slice_review_relink`` (CLEAN_INVALID held on the owner's snoop,
       WRITE_FULL and atomic with the memory write outstanding) and the
       checker's busy assertions on every response and send
   * - R3-2
     - An I/O port sends an atomic to a line no cache holds while its
       outbound data channel is stalled. The old line's two beats enter the
       slice's outbound queue, the send counts as done, and GO leaves on the
       response channel and reaches the port before the old line. The
       specification sends GO only once both beats have left the home.
     - low
     - Fixed in the specification. GO is sent once both beats of the old line
       have been read from the home's buffer, which is what the home computes
       in place needs, and GO and the old line may reach the port in either
       order. An atomic's COMP now also waits for the COMP_ACK of the old
       line, so it never overtakes the old line. An I/O port sends no
       COMP_ACK, so its atomic's COMP waits until the second beat of the old
       line has left the slice's outbound queue.
     - ``slice_review_atomic_go`` (GO with the port's data held, never before
       the second beat is queued for the port), and the same check on every
       atomic of ``slice_flows``. ``slice_atomic_comp`` holds the I/O port's
       data past the memory write, and ``tb_top_amo_comp`` slows the data
       link of a port outside the domain
   * - R3-3
     - Every port saturates, as the saturation target asks. The caching
       ports keep 32 requests each, but each I/O bridge takes up to 64 read
       and 64 write line requests, so 448 requests compete for 256 trackers.
       With about 2.1 releases per cycle the mean wait alone is
       (448 - 256) / 2.1, about 91 cycles, so no request can be kept under
       128. The saturation test has no I/O port and does not see it.
     - high
     - The bridge is not capped. The saturation load is stated as 32 line
       requests outstanding on every port, the I/O ports included (256 in
       flight), and the architecture and the verification plan say that a
       larger I/O load can exceed the 128-cycle bound.
     - ``tb_top_saturation`` holds both I/O ports at 32 line requests each
       beside the caching ports (255 in flight on average). At that load the
       128-cycle bound is still missed (146 to 189 cycles on three seeds), a
       listed known issue

Review of forwarding, credit grants, the RAM input registers and the tracker stores
------------------------------------------------------------------------------------

This review read the architecture text of four changes before their RTL was
merged: direct forwarding of memory read data, credit grants against trackers
that wait only for their comp-ack, the registered inputs of the filter RAMs,
and the tracker request stores behind the RAM wrapper. Cases were worked
against the requirements, the specification and the architecture, not the
RTL.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - R4-1
     - A credit grant promised one tracker that waited only for a slow
       port's comp-ack. The granted re-send then waited at the slice input
       for that one acknowledge, 32 to 56 cycles behind the slow port's
       backlog, while other trackers freed and went to other requests, and
       the re-sender's requests to every slice queued behind it.
     - high
     - A grant now reserves a count per port and class, not a tracker. Grants
       are admitted while the free and ack-only trackers exceed the
       reservations and the class floor, new requests only while the free
       trackers alone exceed them, and a granted re-send takes any free
       tracker. A re-send can still wait at the slice input until some
       tracker of the slice frees, which is listed as a weakness.
     - ``unit_arb_hazard`` (ack-only trackers in the random phases, grants
       checked against the free and ack-only pool), ``tb_top_slow_port``. A
       directed slow-port retry test is planned
   * - R4-2
     - Holding half of the class 1 and 2 reservations back from an aged
       class put the aged floor above class 2's own, so under class 2
       overload an aged class 0 request was never admitted.
     - high
     - The hold-back was dropped after measurement, and an aged class takes
       the floor of class 2 as before.
     - ``tb_top_saturation`` on three seeds (known issue for its wait
       targets)
   * - R4-3
     - The saturation test ended a request's wait at its last re-send at the
       port, so a granted re-send's wait at the slice input, and the time
       behind the crossbar, were not counted.
     - medium
     - The test now takes the wait to the allocation of the request's
       tracker and prints the port's own figure beside it. Both saturation
       runs now miss their targets on every seed.
     - ``tb_top_saturation``, ``tb_top_saturation_caching`` (both known
       issues)
   * - R4-4
     - With the RAM read inputs registered, the macros sample the set at the
       end of s1, so their output delay and the row select fall in s2 in
       front of SECDED and the compare, against the requirements' stage
       plan.
     - medium
     - Fixed in the stage plan. The macro output and the row select end in a
       read data register in s2, and SECDED, the compare and the victim
       choice take s3. The set interlock covers s1 to s5 and the sweep window
       five sets. The owned-read snoop wins the extra cycle back because the
       crossbar's snoop merge lost its register. The s3 lookup register
       still misses the clock in the filter's own synthesis (a known issue).
     - ``unit_sf`` seeds 1 to 3, ``slice_flows`` seeds 1 to 4 and
       ``tb_top_latency`` seed 1 (5 cycles to AR valid, 6 to the snoop at
       the owner's port) passed. ``make synth-large TOP=ihn_sf``: the s2
       read data registers meet the clock, the s3 lookup register misses by
       up to 61 ps
   * - R4-5
     - The text said a row's registers load only when the row is accessed.
       A held write enable would repeat the last write every cycle and meet
       the next read of the set.
     - low
     - The RTL registers a row's read and write enables every cycle, and the
       architecture now says so.
     - ``unit_ram_asap7``, ``unit_sf`` (the RAM model returns unknown data
       for a read that meets a write of its word)
   * - R4-6
     - The exit acknowledge was still given as 6 cycles after the last sweep
       write, which is now one cycle after s4.
     - low
     - The architecture gives it against the operation leaving s4.
     - ``tb_top_exit``
   * - R4-7
     - The verification plan named the data path checker that forwarding
       replaced, and none of its new checkers.
     - low
     - The plan lists the three new checkers and the forward's properties.
     - none beyond the document
   * - R4-10
     - The specification admitted a new request on the free trackers less
       those reserved, while the architecture counted free trackers not
       promised, and the two differ once grants rest on ack-only trackers.
     - medium
     - The specification counts every reservation, and a reservation
       cancelled by a lost link returns to the pool.
     - ``unit_arb_hazard``
   * - R4-8
     - The forward check needs the transaction of the beat's tracker in the
       cycle beat 0 is checked, but the tracker store change gave the send
       store one read port, owned by the data send arbiter.
     - medium
     - The request store (see the architecture) keeps the request word (31 bits a tracker, 1,984 bits in
       the large build) in flops and takes the line from the CAM, so
       no store has a single read port. The forward reads the send record of
       the beat's tracker in the cycle of beat 0's check, beside the send
       pick, as in the merged design.
     - ``slice_fwd_send`` (memory data forwarded to a port as a line-buffer
       send to it is picked)
   * - R4-9
     - With a tracker's response queued a cycle after its pick, a RETRY or
       CREDIT of the arbiter to the same port could take the last place of
       a shared queue and lose a message.
     - medium
     - The response queue of a port has separate room for the trackers and
       for the arbiter, so they never share a place. The architecture of the
       tracker store change says so.
     - ``unit_arb_hazard`` (full response queue). A case with both in one
       cycle is planned
   * - R4-11
     - With a tracker's last message queued a cycle after its pick, the slice
       counted the port idle for that cycle, so after a lost link a message
       of the old session could reach the new one.
     - high
     - The request store queues every message of a tracker
       in the cycle of its pick, as the merged design does, so there is no
       cycle between the pick and the queue in which the port could count as
       idle.
     - ``slice_review_relink``

Review of the I/O bridge holds, the spare line-buffer entries and the protocol error records
--------------------------------------------------------------------------------------------

This review read, on paper, the changes to the architecture and the
specification made for held I/O line requests with B per ID, for the data
path's spare line-buffer entries and atomic error rules, and for the new
protocol error kinds and LINK errors. Each row is a fault shown with a
concrete case, or a suspicion worked through and found to hold, and the RTL
and tests of the changes were read or run only to confirm a case.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - R5-1
     - A FIXED read of ID 0, 16 beats on line A, then a one-line read of
       ID 1 on line B. Both first lines are in after about 110 cycles and
       the R engine starts ID 0, but each later line of A is sent only once
       the one before it is in, so R stays with ID 0 for about 15 round trips
       (about 1,650 cycles) and B waits with it. The specification says that
       a slow burst holds back only the later bursts of its own ID. Any slow
       line of a started burst, a retried one for example, does the same.
       ``tb_top_io_ids`` seed 1 on the change shows it: every R gap (8 to 56
       cycles) waits for a line of the started burst that was sent 3 cycles
       after its split and was not in 130 to 220 cycles later, while lines of
       other bursts came in. Why those lines were slow was not traced.
     - high
     - A FIXED read burst makes one line request, and its data answers every
       beat (no master can tell this from reads back to back). Fixed for
       every burst type: R interleaves bursts of different IDs at line
       boundaries. A burst whose next line is not in parks in its burst
       entry with its slots, and R goes to a fully split burst of another ID
       whose line is in. Bursts of one ID keep their order, and ``RLAST``
       marks each burst's own last beat.
     - ``unit_iobridge`` case ``fixed_read_other_id`` (16-beat FIXED read of
       ID 0, then a read of ID 1, memory at 100 cycles) gives R of ID 1 22
       cycles after its data, and 1,595 cycles on the bridge before the one
       line request. Case ``held_later_line_other_id`` (R8-5) gives 10
       cycles, and 296 on the bridge before interleaving, where it fails.
       Both pass, as does ``unit_iobridge_small``. ``tb_top_io_ids`` still
       fails on its rate, R at 0.958 beats per cycle (0.815 on the small
       build), because read data reaches the bridge no faster (a known
       issue)
   * - R5-2
     - A FIXED write of ID 0, 16 beats on line A, then writes of ID 1. Every
       FIXED beat closes a line and takes a data slot, and lines 2 to 16 each
       wait, with their slots, for the COMP of the one before. Only line 1's
       slot turns over, so the writes of every ID go at one line per GO
       latency (about a tenth of the rate), and the other slots come back one
       per write round trip of about 130 cycles, for about 2,000 cycles.
       Sixteen waiting lines of any IDs do the same.
     - medium
     - Give each of the 64 write entries its own data slot (two RAMs of
       64 x 256, 4 macros of 64x64 each), so a waiting line holds only its
       entry. Merging a waiting line into the unsent line of its own burst
       before it would also keep a FIXED burst to two slots.
     - Fixed. Every write entry has a data slot of its own (two RAMs of
       64 x 256), and the beats of a FIXED write merge into one line
       request, sent on the last beat. ``unit_iobridge`` case
       ``fixed_write_other_id`` (16-beat FIXED write of ID 0, then four
       8-line writes of ID 1, COMP 100 cycles after the data) has every B
       in 197 cycles against its limit of 280, and 1,815 cycles on the
       bridge before the change, where it fails. Case
       ``waiting_lines_other_id`` (two 16-line writes of ID 0 to the same
       lines, then two 8-line writes of ID 1) takes the 32 W beats of ID 1
       in 32 cycles against its limit of 48
   * - R5-3
     - The write budget was recomputed. By the architecture's own figure of
       about 130 cycles per line, 64 write entries carry 0.49 lines per cycle,
       just under one beat per cycle, and the held line of the throughput
       case takes an entry for a second round trip.
     - not a fault
     - None. The run below measured W at exactly one beat per cycle, so the
       entries are held for less than 128 cycles. The architecture should
       give the measured hold time instead.
     - ``tb_top_io_ids`` (W at 1.000 beats per cycle, 770 beats, seed 1 on
       the change)
   * - R5-4
     - The spare entry was worked for a full-line atomic with the operand in
       either beat, and for a refused beat between the two write beats. With
       the operand first it goes to the spare entry, the other beat is not
       written, and reads take the spare entry once both beats are seen. With
       the other beat first nothing is written and the operand is written in
       place, so the spare entry is never named. A refused beat makes no i4
       event and leaves the record alone.
     - not a fault
     - None
     - ``slice_cancel_merge`` (one beat, then the loss), ``tb_top_amo``
       (both beats)
   * - R5-5
     - An atomic from a requester that sends no COMP_ACK holds its COMP until
       the old line has left the slice. Only I/O ports send no COMP_ACK, and
       the I/O bridges issue no atomics, so no top-level run can reach this
       branch.
     - low
     - Fixed as proposed. The hold is kept, ``a_atomic_from_cport`` of
       ``ihn_slice_atomic_chk`` asserts at the top level that no slice
       receives an atomic on an I/O port's request input, and the branch is
       excluded from coverage with that reason in ``dv/cover/exclusions.txt``.
       The slice bench drives atomics from its I/O ports on purpose, so the
       assertion is bound into the top level only.
     - ``slice_atomic_comp`` at slice level only, the assertion in every
       top-level test
   * - R5-6
     - A port outside the domain sends READ_ONCE, gets its data and sends
       COMP_ACK in cycle t. It drops its link acknowledge in cycle t+1, which
       the cluster rules allow. The COMP_ACK is still in the adapter and the
       crossbar, so its tracker counts the port busy while the link is down,
       and the register block records PERR LINK for a clean leave. The
       architecture says that a clean leave never sees busy.
     - medium
     - The adapter and the crossbar count the COMP_ACKs of a port that they
       have taken and not yet delivered. The LINK check leaves out busy that
       is only a tracker waiting for one of those. Fixed: the LINK check in
       the cycle of the drop leaves out all busy of the port while one is
       held, which also misses other busy of trackers answered for at the drop
       (see the architecture's LINK rules).
     - ``unit_cport`` and ``unit_xbar`` check the held counts every cycle.
       ``tb_top_link_pending_ack(_small)`` drops the acknowledge in the cycle
       after the last COMP_ACK and expects no PERR. It failed in every round
       before the fix and passes on both builds with it (seed 1)
   * - R5-7
     - Tracker 5 serves a WRITE_FULL of line A, and port 1 answers its
       SNP_INVALID with ``data`` set but holds the two beats. The tracker
       finishes without them and is taken by a READ_UNIQUE of line B, owned
       by port 1, whose SNP_UNIQUE ends the sink. The held beats of A then
       arrive, are taken as port 1's data for B and reach the requester as
       line B. The true beats of B become TAG errors.
     - low
     - Fixed. The snoop engine counts the beats it sinks per tracker and
       port, and the sink of a port ends only when both beats are in, or
       when the port loses its link or leaves the domain. While it is set,
       a snoop of that tracker that names the port waits in its slot, and
       the port's snoop beats to that tracker are dropped, also once the
       collection has ended and the tracker waits for other data. A port
       that never sends its beats therefore holds back that tracker's later
       snoops to it, and containment of such a port is later work.
     - ``tb_top_snoop_rules`` seeds 1 and 2 and ``tb_top_snoop_rules_small``
       seed 1 pass with the fix. Seed 1 counted one error too many before,
       and seed 2 passed in a run with a 1,800 s limit after reaching the
       600 s limit once on a machine with a load of 30. ``tb_top_stray_late``
       (ports that answer SNP_INVALID with data whose beats come late) passes seed 1 on both builds with the closed data
       check, run on this design with that test before its merge (344 and 97
       late pairs, none released by a later snoop of its tag)
   * - R5-8
     - A HELD error was sought for a port whose copy a snoop had just
       invalidated and that then writes the line. Its WRITE_FULL meets the
       pending line and sleeps, and the check runs only on a lookup that
       goes ahead, after the snoop's filter write. A port that re-enters
       after an exit has no stale presence bit, because the exit acknowledge
       waits for the sweep.
     - not a fault
     - None
     - ``tb_top_held``

Review of the comp-ack table, the reworked request path and the filter's read stage
-----------------------------------------------------------------------------------

This review read, on paper, the architecture text of three changes written
before their RTL: trackers that free at their last message while the line
waits for its COMP_ACK in a comp-ack table, the request path with grants
backed by free trackers only, class 3 granted first, aging by one class and
adapter queues per slice (later given up for one buffer in arrival order,
which R6-7 and R6-8 read), and the filter's tag RAM read in a stage of its
own with the set interlock over s1 to s5. Cases were worked step by step through
the merged text, cycle by cycle where the pipeline matters, and the RTL was
read only to see what the text describes. The pipeline model was brought to
the new stage plan and the comp-ack table and run (``make model``, see the
model notes). No simulation was run for this review, and the tests named
below were not run by it.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - R6-1
     - Entry E of the comp-ack table holds line L in way w of set X, and R2
       sleeps behind it. E releases in cycle t. Op M of another line of X is
       in s2 in t+1, where the locked-way mask is now read. E is gone, the
       release register keeps w locked only for the op in s1, and R2 holds
       the handed-over lock only from t+2, so M sees w unlocked, takes L as
       its victim in s3 and back-invalidates its dirty holder. R2 reruns
       without a CAM check, misses L and reads stale memory.
     - high
     - The architecture of the change now compares every source of the
       mask (running trackers, a released tracker's way held one more cycle,
       table entries and the table's release register) with the op in the
       mask stage, and gives s3 for the victim choice. Not merged yet.
     - ``model/ihn_pipe.m`` holds the rule and finds the case without it
       (F6 of the model notes). ``unit_arb_hazard`` checks the table's lock
       vector every cycle on the change. ``slice_table_release``: the
       release swept over 16 cycles around another op of the full set, whose
       ways are dirty in one port rather than shared
   * - R6-2
     - Op R of set X leaves s0 in cycle 0, reads every way locked in s2 and
       starts waiting to replay in s5. A tracker of X releases in cycle 5.
       The text counts releases in the four cycles before the start, and the
       waiting entry sees releases only from cycle 6, so R waits for a later
       release of X, up to a tracker lifetime.
     - low
     - The architecture of the changes now counts the releases from the
       cycle after the op's s0 to its start in s5, both included (five
       cycles), and those of the table one cycle later with their lock. The
       RTL keeps five cycles. Not merged yet.
     - ``model/ihn_pipe.m`` (the replay counts releases from its mask cycle
       to its start cycle). Planned: a ``unit_arb_hazard`` case with a
       release of the set in the replay's start cycle, which must rerun
       without a further release
   * - R6-3
     - The sweep pointer is at set p, and a debug read of set p+1 leaves s0
       in cycle t, which the rules allow. The sweep op of p leaves in t+1,
       and that of p+1 waits until the debug read is out of s5, so it leaves
       in t+6, five cycles after the one before, against the stated four.
       The 4-cycle figure was measured with the interlock over s1 to s4.
     - low
     - A debug read or lost-flag clear now also waits while its set is the
       one after the pointer's, with an assertion in the arbiter checker.
       Not merged yet.
     - ``unit_arb_hazard`` seed 1 on the change (longest gap 4 cycles).
       Planned: a directed case with a debug read of the pointer's next set
       one cycle before the sweep op, and the gap limit of its monitor at 4
       (it checks the specification's 8)
   * - R6-4
     - Six caching ports send a class 3 read of one line of slice 0 in the
       same cycle, with trackers free. With the interlock over s1 to s5 two
       ops of one set leave s0 six cycles apart, so the sixth is allocated
       30 cycles after it reaches the slice and 33 after its send, over the
       32 of the highest class. The budget gives 0 to 4 cycles for the
       interlock in all and leaves out reruns, internal ops and the sweep
       window. A retried class 3 request adds up to 20 cycles plus the
       release wait with the table's own terms, not about 15.
     - medium
     - Not a design fix. The budget of the change gives 0 to 5 cycles per op
       of the set ahead, names reruns, internal ops and the sweep, adds up a
       retried class 3 request to 20 cycles plus the release wait (see
       R6-8), and states the hot set as a limit of the class 3 bound. Not
       merged yet.
     - ``tb_top_hot_line``: six ports of class 3 on one line, against the
       32-cycle figure. On seed 1, before the merge of the adapter and
       snoop engine fixes, the longest wait from first send to allocation
       was 32 cycles over 16 rounds, so the case of the row (33 cycles) was
       not met
   * - R6-5
     - Ports 1 to 6 keep 32 class 2 reads each outstanding to slice 0, and
       port 7's class 0 read there is retried and ages. With the reset
       reservations an aged class 0 needs 7 unreserved free trackers and a
       class 2 grant 5. If a grant passes over an oldest aged entry that is
       not admitted, every release goes to a class 2 port and port 7 waits
       without bound. If it does not, aged class 2 waits behind port 7 for
       7 free trackers. The text says that no class waits behind an unbounded
       stream of another.
     - medium
     - A grant never passes over the oldest aged port and class. Until the
       free trackers reach its floor, no other grant below class 3 is made
       and new requests below class 3 are retried. The text now says that a
       stream of class 3 can hold every lower class back without bound, and
       that the 128-cycle bound assumes class 3 leaves releases to the
       others. Not merged yet.
     - The change's ``unit_arb_hazard`` checks that no grant passes over the
       oldest aged entry (its directed aging phase and a checker). Planned: a
       phase with this load, checking port 7's grant against the stated
       bound
   * - R6-6
     - Slice 0 has a retried class 3 request of port 1 and an aged class 0 of
       port 2 when one tracker frees above the reservations. The
       specification grants port 2 (an aged class first, at the floor of
       class 2), the architecture grants port 1. The specification also keeps
       the old reset values (``QOS_AGING`` 64, ``QOS_RESERVE`` 4, 4 and 8),
       while the budget is computed with 48 and 2, 2 and 4.
     - medium
     - The specification of the change gives the architecture's rules and
       the reset values ``QOS_AGING`` 0x30 and ``QOS_RESERVE`` 0x04020200
       (large) and 0x02010100 (small). Not merged yet.
     - ``unit_regs`` (reset values) and ``unit_arb_hazard`` (grant order) on
       the change
   * - R6-7
     - The request path keeps the adapter's request buffer in arrival order.
       Ports 0 to 5 read one lock line of slice 0 together, and port 0's read
       leaves s0 sixth, 30 cycles after it reaches the slice. Two more
       requests of port 0 to slice 0 fill its crossbar queue and the adapter
       head. Port 0's next request, class 3 to slice 1 with trackers free,
       waits behind them and is allocated about 34 cycles after its send,
       over 32, though nothing of its set or slice is busy. The class 3 sum
       of the budget counts no request of the port ahead of it, and the
       hot-set limit names only the requests of the hot set.
     - medium
     - Not a design fix. The budget now states the class 3 sum only for a
       port with no request waiting ahead of it in the adapter's buffer, and
       says that a port with a request behind a hot set stalls its class 3
       requests to every slice. Listed as a known issue. Not merged yet.
     - ``tb_top_hot_line_behind``: the case of R6-4 with a class 3 read of
       port 0 to another slice behind its hot read. Seed 1 passes, with 2
       cycles for that read, because the test does not fill port 0's
       crossbar queue and adapter head with two more requests to slice 0, so
       the case of the row is not met
   * - R6-8
     - The retried class 3 sum of the budget, 2 + 1 + 5 + 7 + 5 = 20 cycles
       plus the release wait, takes the grant round trip at its minimum of
       7. The re-send passes the port's in-order adapter buffer again, and
       the time from grant to allocation on the RTL before the change, whose
       adapter path the change keeps, was 14 to 20 cycles on average
       (``make test`` of ``tb_top_saturation`` and ``tb_top_streaming``,
       seed 1, with request-path monitors not yet merged; 14.6 in the
       streaming run). With 14.6 the sum is 27.6, which leaves about 2
       releases of wait within the 32.
     - medium
     - Not a design fix. The budget now gives the round trip as a term
       with no bound of its own, since it passes the adapter's buffer, and
       says that the 32-cycle bound holds only while class 3 is rarely
       retried. Listed as a known issue. Not merged yet.
     - planned: a check of the grant to allocation time in
       ``tb_top_saturation`` against the budget's figure, once the
       request-path monitors are merged

Review of the inbound data queues and the timing changes
--------------------------------------------------------

This review read, on paper, the architecture and interface text of two
changes: the crossbar's per-slice inbound data queues, and the edge registers
of the memory interface with the register block's registered decode, write
stage and event stages. Cases were worked cycle by cycle through the text, and
the RTL of the two branches was read to confirm each case. No simulation or
synthesis was run for this review. The timing changes of the memory
interface and the register block were merged into the design afterwards,
with the fixes of rows R7-1 and R7-2. Row R7-3 concerns the I/O bridge's
part of the changes.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - R7-1
     - Slice 0 has an AR handshake in cycle N-1 and another in cycle N, and
       ``CNT_CTRL.CLEAR`` is written with its access phase in cycle N. The
       memory interface now registers the handshake once, and the register
       block registers the slice status once more, so the handshake of N-1
       reaches the counter in N+1, the cycle in which the clear lands, and is
       lost. The handshake of N reaches it in N+2 and is counted.
       ``CNT_MEM_READ`` reads 1 after the clear, where the rule that an event
       in the cycle of a clear is lost gives 0. ``CNT_MEM_WRITE`` and
       ``CNT_CTRL.ENABLE`` are shifted by the same cycle. Every other counter
       has its event registered once and still matches the rule.
     - low
     - Fixed. The memory read and write events go to the counters past the
       register block's status register, as they leave flops of the memory
       interface already.
     - ``unit_regs`` (both builds), ``test_clear_edges``: the memory events at
       the register block's port in the access cycle and the cycle after it
       (the handshakes of the cycle before the access and of the access),
       ``CNT_MEM_READ`` and ``CNT_MEM_WRITE`` expected 0. Fails on the RTL
       before the fix (1 each). The bench drives the memory interface's flop
       output, not the handshake itself
   * - R7-2
     - An I/O port's AXI rule error is in ``io_regs_status`` in cycle N-1
       only, and ``PERR_INFO`` is cleared with its access phase in cycle N.
       The register block registers ``io_regs_status`` once more (on the
       ground that the I/O events feed counters only, which ``axi_err`` does
       not), and the error record has its own event stage, so the error
       reaches the record in N+1 with the clear and starts the new record.
       The record reads VALID with that error, where the clear, taken as if
       in cycle N, leaves it empty. Slice errors and the caching ports'
       errors pass one stage and match the rule.
     - low
     - Fixed. The AXI rule error goes to the I/O port's record from
       ``io_regs_status`` directly, which is a flop in the bridge, and only
       the AR and AW events are registered.
     - ``unit_regs`` (both builds), ``test_clear_edges``: ``axi_err`` in the
       setup cycle of the clearing write, ``PERR_INFO`` expected 0 (0xB1 on
       the RTL before the fix), and in its access cycle, expected 0xB1
   * - R7-3
     - An I/O master sends 18 one-line read bursts back to back, and memory
       answers after 100 cycles. Bursts 1 to 16 take the 16 burst entries.
       ``ARREADY`` now follows only the room of the new two-entry edge queue,
       so bursts 17 and 18 are accepted while every entry is taken, and the
       bridge holds 18 accepted bursts that are not answered. The interface
       states at most 16, with ``ARREADY`` low while the limit is reached.
       The architecture's text on the read side still describes the bridge
       without the edge queue and the splitter's fetch stage.
     - low
     - Fixed. A register counts the read bursts accepted and not yet
       answered (to the last beat on R), and ``ARREADY`` is low while a
       registered flag says that 16 are held. The architecture describes the
       edge queue and the fetch stage.
     - ``unit_iobridge`` case ``read_burst_limit`` (18 one-line reads with
       their data held, 16 accepted), and the bound assertion
       ``ihn_iobridge_chk.a_read_burst_limit`` counts the bursts at the port

We found no fault in the inbound data queues. The cases worked were these:

* Two beats of one transfer from port A to slice 0, with a beat of port B
  for slice 0 merged between them. A's beats keep their order in A's queue,
  and the tracker's check counts A's first beat before it judges the second,
  so B's beat changes nothing and at most two beats are taken, in order.
* Write data for slice 0 and snoop data for slice 1 from one port. The snoop
  data may pass write data that waits for a full queue. The interface lets
  beats of different transfers interleave, and beats of one line never leave
  their queue out of order.
* A full queue of port A while slice 0 takes port B. Port A waits at most one
  turn of the ports, because the slice's merge register is drained in every
  cycle and no inbound beat waits for outbound room, so the home still sinks
  every inbound data message.
* A link that drops with two beats queued for a slice. Their heads are hidden
  from the merge in the first cycle of the loss and both are gone two cycles
  later, before the link sequence can bring the link up again. The beats
  already in the merge register and the inbound pipeline are as many as
  before the change. The credits of the link are cleared with it, and the
  queues are outside the credit loop, so no credit is lost or counted twice.
* The extra cycle of inbound data. No figure of the requirements holds it,
  and GO still waits for both beats of snoop data, so a merge always finds
  the snoop data in the line buffer.

The cases of the timing change that held were these:

* The unloaded miss. The decide stage pushes the read into the AR queue in
  cycle 4, and the queue's valid is its count, so AR is valid in cycle 5,
  within the 6 cycles of the requirement.
* Read data a cycle later. The forwarding check sees beat 0 in r1 and beat 1
  in r0, the same pair as before one cycle later, and the tracker sees its
  read and send done together with beat 1. Atomics and reads waiting for
  snoop data still do not forward. A read holds its tracker one cycle longer,
  which leaves about 0.53 lines per cycle per slice against the 0.45 needed
  for streaming.
* A write response a cycle later. The tracker sees its write done and
  releases the line a cycle later, never earlier, so a read of that line
  that follows still issues its AR after the B handshake. The slot of a
  tracker's third write is written only after the tracker has seen a write
  done, so the line of an error on B is still read from the right slot.
* APB writes a cycle late. A write with its access in cycle N lands in N+1,
  and the next access, no earlier than N+2, reads the new value. The refusal
  checks use the state of the access cycle, and the coherence state machine
  stays in OUT for the access cycle of a port write, so an accepted table
  write lands before ENTERING.
* The debug read and the lost-flag clear. ``BUSY`` covers the cycle of the
  registered capture, so a read that sees ``BUSY`` clear sees the results,
  and a second write in the capture cycle is refused.
* Clears that meet an event. ``IRQ_STATUS``, the slice records, ``CE_COUNT``,
  the protocol error records of the caching ports and every counter other
  than the memory counters have one stage on their events and land the
  clear one cycle late, so they keep or lose the same event as before.
* The ALU's chunked add and compare, for 64-bit signed and unsigned operands
  and for sign- and zero-extended 32-bit ones, and the line buffer's read
  address, which selects the same entry as before.

Review of the tracker request store and the I/O bridge's read limit and FIXED bursts
------------------------------------------------------------------------------------

This review read, on paper, the text of two changes written before their
RTL. The first is the tracker request store (commit ``a8655a1``): the
"Request store" part of the architecture, which keeps each tracker's line in
the pending-line CAM only, the victim's tag in the CAM's victim entry and a
31-bit request word per tracker in flops, and its new text for rows R4-8 and
R4-11. The second is the I/O bridge change (commit ``f278ff4``): the read
side, write side and limits in the architecture's I/O bridge section and the
interface's I/O ports section, with a registered limit of 16 read bursts, one
line request per FIXED burst and the beats of a FIXED write merged in beat
order. Cases were worked through the text against the rest of the
architecture, the interface and the requirements. The RTL of the design
before both changes (``ihn_hazard``, ``ihn_tracker``,
``ihn_tracker_entry``, ``ihn_decide``, ``ihn_snoop``, ``ihn_memif``,
``ihn_iobridge_rd`` and ``ihn_ram_1r1w``) was read to see what the text
changes and what it leaves.

Both texts moved while they were read, and the rows give the state of each
fault in the later versions too. For the request store, commits ``7317214``
(the store marked as not built) and ``f4c0e33`` (the CAM read by pick inside
``ihn_hazard``, the victim tag written in s5, and the line copies of other
units) were read. For the I/O bridge, commit ``5684015`` (the change built,
with the burst count kept to the last beat on R and a data slot per write
entry), ``356b074`` (no change to the text) and ``ad2c90c`` (the byte
enables kept beside the data in the write RAMs) were read, the last being the
I/O bridge section as it stood at 15:40 UTC, and the RTL of ``5684015`` was
read where a row names it. ``unit_iobridge`` was run once, on all three seeds, on
``5684015`` and passed. No other simulation, proof or synthesis was run for
this review, and none of the other tests named below was run by it.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - R8-1
     - The request store says that a tracker's line is held once, in the
       CAM, and rebuilt from it for every line the tracker sends. Tracker 9
       of a large slice parks its memory read in the memory interface and
       later gets SLVERR on the B of its victim's write-back. The memory
       interface takes the AR line and both error addresses from copies of
       its own: ``rd_line_q`` (64 x 34 bits, read by tracker index for a
       parked read and for an error on R) and ``wr_line_even_q`` and
       ``wr_line_odd_q`` (64 x 34 bits each, read by the B ID and the slot
       bit). The snoop engine keeps every pending snoop with its line in
       ``pend_req_q`` (64 x 48 bits, read by index at issue). That is 8,704
       bits of line copies per slice beside the CAM's 2,048, and the two
       write slots, read together by one index, are 4,352 bits. The text
       counts none of them, so neither "the line in the CAM alone" nor "no
       flop array read by index over 4,096 bits" follows from it.
     - medium
     - Partly taken. Commit ``f4c0e33`` names the copies and says that the
       write slots are over the limit, and leaves them. Still open: its first
       sentence still says that the line is held once, and the known issues
       list only the 4,160-bit request store, not the 4,352 bits of write
       slots. A line is released and a victim handed back only after their
       write responses, so the tracker is still allocated at the B of either
       write and the B error address could be rebuilt from the CAM.
     - planned: on the change, a slice case with SLVERR on R of a parked
       read and on B of a victim write-back, checking the line in ``MERR``,
       and a list of the flop arrays read by index with their sizes from the
       elaborated design
   * - R8-2
     - The text has the CAM write the victim tag in s4, at the edge where the
       tracker starts, and lets the tracker read it any time after s4. The
       stage table puts the victim record and the tracker start in s5, and
       the slice connects ``dec_haz_victim_*_s5`` to the hazard unit's
       ports named ``_s4``. A tracker that read the victim tag in s5, as the
       text allows, would get the word of the index's previous victim,
       because the entry is written at the end of s5.
     - low
     - Fixed in ``f4c0e33``: the victim tag is written at the end of s5 and
       read from the cycle after the tracker's start.
     - the hazard and tracker checkers on the change, with a victim
       back-invalidation issued by the tracker in the first cycle it can
   * - R8-3
     - Rows R4-8 and R4-11 now give as their fix "the rebuilt change", in
       the present tense, while the same commit says that the RTL still
       holds the whole request in every tracker entry. R4-11 names
       ``slice_review_relink`` "on the rebuilt change", a run that cannot
       have been made.
     - low
     - Fixed in ``7317214``: the rows say that the change is not built and
       that their tests passed on a build of it that is not merged.
     - none
   * - R8-4
     - An I/O master sends 19 one-beat reads (``ARLEN`` 0, one line each) back
       to back and holds ``RREADY`` low. Bursts 1 to 16 are taken and the
       registered flag drops ``ARREADY`` from cycle 16. At about cycle 110
       the first line is in. Bursts 1, 2 and 3 each send their beat into the
       output stage and queue (three places) on consecutive cycles, and each
       frees its burst entry as it does (the text keeps the present rule,
       which frees an entry when its last beat enters the output stage), so
       the count falls to 13 and bursts 17, 18 and 19 are taken. The bridge
       then holds 19 bursts accepted and not answered, against the
       interface's limit of 16. The read line limit (128 lines whose data has
       not gone out on R) is passed by three in the same way, because a slot
       is freed as the last beat of its line enters the stage.
     - low
     - Fixed for bursts: the count keeps a burst until the R handshake of
       its last beat, and the bound assertion
       ``ihn_iobridge_chk.a_read_burst_limit`` counts the bursts at the port
       in every bench. The line part is stated in the interface (128 lines
       beside the R output queue of three beats). The planned case with
       ``RREADY`` low was not written; ``unit_iobridge`` case
       ``read_burst_limit`` runs with ``RREADY`` high.
     - planned: a ``unit_iobridge`` case with ``RREADY`` low and 20
       one-beat reads, with a checker that counts bursts accepted and not
       answered (no checker counts them today)
   * - R8-5
     - ID 0 reads two lines, A and B, in one INCR burst, and the slice holds
       B's data for 400 cycles. ID 1 reads line C, whose data is in at about
       cycle 110. By the architecture, R starts ID 0 with A's beats and holds
       R until B is in, so C's beats wait about 400 cycles. The interface
       still says that a slow burst holds back only the later bursts of its
       own ID, so C must not wait. Row R5-1 asked either that R interleave
       bursts of different IDs at line boundaries or that the specification
       state the hold. The change does neither: the specification and the
       architecture now disagree. The one line request of a FIXED read
       closes R5-1's FIXED case only.
     - high
     - Fixed as in R5-1: R interleaves bursts of different IDs at line
       boundaries. The interface now states where R may switch between IDs,
       and the I/O master of the top-level testbench and the unit bench check
       that a burst gives R up only after a beat that leaves its line.
     - ``unit_iobridge`` case ``held_later_line_other_id`` (ID 0 reads two
       lines with the second held 400 cycles, ID 1 reads one line, then ID 0
       reads one more) gives R of ID 1 10 cycles after its data and keeps
       the later read of ID 0 behind the held burst. It passes, and fails on
       the bridge before the change with 296 cycles
   * - R8-6
     - A 4-beat FIXED read of line A, ``ARSIZE`` 5, with ``RREADY`` low
       between beats. The text says that every beat is read from the one
       line's slot but not when that slot is freed. The R engine now counts
       every FIXED beat as leaving its line: a beat that leaves its line goes
       only once the next slot of the burst is known, and frees its slot as
       it goes. With one line per burst there is no next slot, so beat 0
       waits for ever. If only that wait is dropped, beat 0 frees the slot,
       the slot is split to a later line, and beats 1 to 3 return that
       line's data.
     - medium
     - Fixed. The RTL counts no line change within a FIXED burst and frees
       its slot on the last beat, and the architecture now says so. The
       planned case with ``RREADY`` throttled was not written; the random
       phases of ``unit_iobridge`` throttle ``RREADY`` with FIXED reads
       among their bursts.
     - planned: a ``unit_iobridge`` FIXED read of 16 beats with ``RREADY``
       throttled and reads of other lines split behind it
   * - R8-7
     - Row R5-2 is closed for a FIXED write, which now closes one line on its
       last beat and takes one data slot. It stays open for every other
       burst: a line that waits behind an earlier write of its line keeps
       its data slot, as the change says, and R5-2's fix (a data slot per
       write entry) is not taken. The known issues of the verification plan
       and rows R5-1 and R5-2 still give the 16-beat FIXED read and write
       as their cases, which the change removes, so they no longer describe
       a case that the design has.
     - low
     - Fixed. Every write entry has a data slot of its own, and the R5 rows
       and the known issues give the cases that stay.
     - the ``unit_iobridge`` cases planned in R5-1 and R5-2, rewritten
       without FIXED bursts
   * - R8-8
     - IDs 0 and 1 each read 4 KiB from a page boundary (INCR, 128 beats of
       32 bytes, 64 lines each), and memory is slow. After about 130 cycles
       of splitting the 128 reorder slots are taken, so the read line limit
       is reached, and ID 2 then sends a one-line AR. The interface says that
       ``ARREADY`` stays low while the burst or read line limit is reached.
       The architecture now says that ``ARREADY`` is low only while the burst
       count flag is set, and the count is 2, so the AR is taken. The
       interface also speaks of a read burst of more than 128 lines, which
       the 4 KiB rule rules out (64 lines at most).
     - low
     - Fixed in the text. The interface now says that ``ARREADY`` follows
       the burst limit only and that a burst whose lines find no free slot
       waits inside the bridge, and the burst of more than 128 lines is
       gone. The planned case was not written.
     - planned: a ``unit_iobridge`` case with two 4 KiB reads, slow slices
       and a third AR, expecting it to be taken

The argument that no field of the request store needs to move behind the RAM
wrapper holds. The wrapper maps an array to macros only above 4,096 bits and
otherwise builds it from flops with registered read data, so a 1,984-bit
store behind it is the same flops with the data a cycle later. The wrapper
also has one read port, while the word is read in one cycle by the rerun
offer, the response pick, the send pick, the forward and the release pick,
and its ``src`` field by every tracker at once, so a store behind it would
need a copy per reader, the fault of R4-8. Keeping the word in flops meets
the requirement that RAMs sit behind wrappers. It does not meet the aim of
moving the fields read by index into stores behind the wrapper, which the
text declines in so many words. The line is not kept in the CAM alone
(R8-1). The later text of ``f4c0e33`` also states that the trackers' flow
state (69 bits a tracker, 4,416 bits) is not counted as an array read by
index, and that a stricter reading of the limit would count it. We read it
the same way: the picks select records built from it, never the word.

The cases of the request store that held were these:

* Release. The released line is read from the releasing tracker's CAM entry
  in the cycle of the release and registered for the lock hand-over, while
  that tracker is still allocated.
* Move to the comp-ack table. The table copies the set and tag from the main
  entry in the cycle of the move, and every later reader of that line (the
  s1 compare, the way lock, the registered table release) reads the table's
  copy, so a reuse of the index cannot change it.
* Tracker reuse. The free vector comes from the trackers' valid flops, so an
  index is allocated again at the earliest one cycle after its release or
  move, and its new line is written at the same edge as its request word.
* Rerun and replay. A woken or replayed request reads its own line, and its
  CAM entry is written only at its allocation.
* The comp-ack table's hold on a reused index. The table names the index and
  port only, the held vector is in place by the cycle after the move, and
  the new request of that index starts no earlier than five cycles after its
  allocation, so no message of it can pass the hold.
* Link loss. A forced completion sends the same messages with the same
  lines, and the table's entries need no line of a tracker.
* Back-invalidation of a victim. The victim snoop and write issued by the
  tracker read the victim tag and the tracker's set while the victim entry
  is valid, and the hand-back waits for the victim's write response.
* The reads by pick of ``f4c0e33``. Six reads (five lines of 34 bits and
  one 10-bit set) and five compare vectors of 64 bits give the 500 output
  bits stated, and every reader that the tracker had of its own line
  (rerun, memory read and write, victim snoop, release, replay recheck,
  lock mask, release sets and the two released lines of the lock
  hand-over) is among them.
* Widths. The word is 31 bits (4 + 6 + 3 + 8 + 2 + 1 + 3 + 4), the line words
  are 32 and 33 bits (tags of 22 and 24 bits), and the array sizes in the
  text follow from them. The slice bits are rebuilt exactly, because the
  slice hash is an XOR of the line's low bits with the tag's low bits.

The cases of the I/O bridge change that held were these:

* The registered limit with an AR and a burst release in the same cycle. The
  flag is the next count compared with 16, so it equals "count is 16" in
  every cycle, and an AR taken at 15 with a release in the same cycle leaves
  the count at 15 and ``ARREADY`` high. The split queue is 16 deep, so the
  head of the edge queue always finds room.
* A FIXED read of memory. One line request answers every beat with one
  snapshot of the line, which no master can tell from reads back to back
  with no write between them, because AXI orders no beat of a burst against
  a write on the other channel. Narrow beats take the lanes of their
  address in the same half of the line. An error on the line makes every
  beat SLVERR, as for every beat of an errored line today. A later same-ID
  read of the line waits for it by the order rule.
* A FIXED write of memory. The merged line holds the last strobed value of
  every byte, which is what the beats written one after another leave in
  memory. The burst writes at most 32 bytes, so it is always WRITE_PARTIAL,
  a burst with no strobe set makes no request, and later writes of the line
  keep AW order by the write hold.
* A data slot per write entry (``5684015`` and ``ad2c90c``). A waiting line
  holds the slot of its own entry only, so the 64 entries bound the write
  lines as before and no waiting line takes a slot from another. The write
  RAMs of 64 x 288 bits (data and byte enables of one beat) are over 4,096
  bits and go to macros, and the wrapper's least-area tiling gives 5 macros
  of 64x64 each, as the text says. A line is written whole once it closes,
  so the macros' lack of a write mask does not matter.

Review of R interleaving, snoop beat claims and the write close stage
---------------------------------------------------------------------

This review read, on paper, three changes made on their own branches. The
first interleaves read bursts of different IDs on R at line boundaries in the
I/O bridge (the interface's I/O ports and meeting table, the architecture's
I/O bridge read side, rows R5-1 and R8-5 and the test plan, read at
``aa4c530`` and again at ``c552b2c``, whose changes are a rule-break term of
the start pick and new synthesis figures and leave the cases below as
they were). The second claims snoop data beats per index with their source
port in the tracker entry, closes an index once its port has answered with
data, keeps a dirty flag per beat and writes dirty snoop data to memory once
the line is whole from ports that answered with data (the architecture's
inbound beat check and snoop data landing, and the test plan and its
weaknesses, read at ``a177c76`` and again at ``6b10217``, which changes a
comment only). The third picks the bridge's next free write entry a cycle
ahead, writes a closed line to its entry and data slot in a close stage one
cycle after its last beat, finds the end of a line from the low address bits
of the beat, and moves the grouped round-robin pick of the memory interface
and the bridge's issue logic into one library module (RTL read at
``989352c``, which had no text, and the architecture's write side and
synthesis figures read at ``5fd9335``). All three changes were merged into
the design while they were read, the first at ``a9294c3``, and the merged
text was read at ``8d2fedb``. Cases were worked through
the text against the rest of the architecture, the interface and the
requirements, and the RTL of each change (``ihn_iobridge_rd``, ``ihn_tracker``,
``ihn_tracker_entry``, ``ihn_snoop``, ``ihn_iobridge_wr``, ``ihn_rr_pick``)
was read where the text leaves a case open. ``slice_stale_owner`` was run
twice on a copy of ``a177c76``: unchanged, it passed, and with its second
case changed so that the owner's answer is held until after port 2's answer,
it failed (row R9-3). ``unit_iobridge`` seed 1 was run on a copy of
``aa4c530`` with the two cases of rows R9-1 and R9-2 added after
``held_later_line_other_id``, and passed, printing the outcomes given in
those rows. No other simulation, proof or synthesis was run for this review,
and none of the other tests named below was run by it.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - R9-1
     - ID 0 reads a 4-beat WRAP burst (``ARSIZE`` 5) that starts at byte 32
       of line X, so its beats are X1, Y0, Y1 and X0, and line Y is held.
       After X1 the next beat lies in another line, so the burst parks and
       R goes to a read of ID 1 whose line is in. X0 then follows Y1, and
       beats of ID 1 lie between the two beats of line X. The interface says
       that no beat of another ID comes between two beats of one line of a
       burst, and the architecture that a line is never left half sent.
       Both are false for the first line of a wrap. The rule that R changes
       ID only after a beat whose next beat lies in another line holds, and
       that is what the harness checks.
     - low
     - The interface and the architecture now state that the first line of
       a wrap that starts inside it may be split around a park. No master is
       harmed, because each beat carries its ID.
     - run: that WRAP read with its second line held 400 cycles and a
       one-line read of ID 1 behind it, added to ``unit_iobridge`` on a copy
       of ``aa4c530``. ID 1 is answered 125 cycles into the hold, after one
       beat of the wrap and before its other three, and the bench passes.
       Planned: the case kept in ``unit_iobridge``, with the interface's
       rule as it is then written
   * - R9-2
     - IDs 0 and 2 each read 4 KiB from a page boundary (INCR, 128 beats of
       32 bytes, 64 lines), and the slices hold the second line of each for
       400 cycles. The two bursts take all 128 reorder slots. ID 0 sends
       its first line and stalls, parks once ID 2 is split and its first
       line is in, and ID 2 sends its first line and stalls, which frees two
       slots. ID 1 then reads four lines. Two of them take the free slots and
       get their data about 110 cycles later, and the other two wait for
       slots. A burst still being split starts only when no older burst is
       left and is never a park target, so ID 1's R waits about 400 cycles
       for the held lines of IDs 0 and 2. The interface still says that a
       slow burst holds back only the later bursts of its own ID. Without
       the slot limit the same rule delays another ID only until its burst
       is split, at most 64 cycles.
     - low
     - Open. The interface's order rule says that while the read line limit
       is reached, a burst that has not found a slot for every line also
       waits for R of every older burst. The rule that a burst still being
       split waits for older bursts is needed, because its later lines may
       need the slots those bursts hold.
     - run: the two 4 KiB reads with their second lines held and, 200
       cycles later, a four-line read of ID 1, added to ``unit_iobridge`` on
       a copy of ``aa4c530``. ID 1 is not answered in the 400 cycles of the
       hold, and is answered 271 cycles after the release. Planned: the
       case kept in ``unit_iobridge``, with the expectation that the
       interface then states
   * - R9-3
     - A lost-set read broadcasts to the owner, port 1, and to port 2, which
       holds nothing. Port 1 sends beat 0 of its dirty line before its
       answer, which the interface allows, because SNP_RESP and snoop data
       may arrive in either order. Port 2 then sends a beat 0, which breaks
       the protocol. Neither port has answered with data, so index 0 is not
       closed and port 2's beat replaces port 1's in the line buffer and in
       the claim. Port 2 answers without data, the snoop engine names index
       0 (its last beat came from port 2), and the entry forgets it. Port 1
       then answers with data and sends beat 1, and beat 0 never comes
       again, so the read and its line wait for ever. The same happens when
       port 1 answers first but in the cycle in which port 2's beat is
       checked, because the check reads the answers collected up to the
       cycle before. The change lists this as a weakness and says that the
       owner's answer normally comes first because beats take the five
       inbound stages. The interface does not order the two channels, and a
       port whose response credits are used up sends its data first.
     - medium
     - Fixed. Each beat index has a second place, the matching entry of
       the tracker's spare line (the spare entry became a line), and a beat
       of a second port that has not answered is written there, so neither
       copy is written over. When a port answers without data its beats are
       forgotten a cycle later, and a second beat whose kept beat goes
       becomes the kept beat. The data path reads each beat from its kept
       place. A third port's beat replaces the second, so two false targets
       can still lose the owner's beat (see the verification plan's known
       issues). It was rated above R5-7, whose hang also needs a port that
       breaks the protocol, because this change exists to tolerate such a
       port and the owner's part of the case is legal.
     - ``slice_stale_owner_swap``: the case above with the owner's answer
       after port 2's, the owner's and port 2's whole lines in both orders,
       and two false targets ahead of the owner's beat. Before the fix its
       first case failed ("the read did not finish within 3000 cycles",
       cycle 4,109), as did the whole-line case with the owner's line first.
       The review's own run was ``slice_stale_owner`` on a copy of
       ``a177c76`` with case ``STALE_AFTER_OWNER`` changed in the same way.
       The tracker alone (``make synth-large TOP=ihn_tracker
       SYNTH_DIR=build/synth_trk`` and ``synth-small``) gives -334.3 ps and
       81,869 cells in the large build and -178.1 ps and 37,079 cells in the
       small one, against -390.0 ps and 68,703 cells, and -157.9 ps and
       32,357 cells, before the fix. The worst paths start at the comp-ack
       table inputs and end in the release pick and the response queues,
       outside the new logic. A change of one gate in the entry moved the
       large build's figure by 43 ps
   * - R9-4
     - Port 1 answers a lost-set read with data and sends beat 0 twice while
       port 2 has not answered. The second copy is still owed by the check,
       finds index 0 closed by port 1's own beat, and is dropped without a
       TAG error. A stale beat of port 2 after port 1's beat is dropped the
       same way. The interface says that a data beat with a home tag that
       expects nothing from the port is a TAG error, and names the beats
       after SNP_INVALID as the only snoop beats that are not. The change
       lists this as a weakness.
     - low
     - Open. The tracker can tell the duplicate apart, because the closed
       index holds a beat of the same port, which has answered with data, so
       that beat can be reported as TAG. The stale beat of a port that has not
       answered cannot be judged yet, and the interface's error table says
       that it is dropped without a report.
     - planned: a slice case in which the owner sends beat 0 twice after its
       answer, expecting one TAG error and the owner's line
   * - R9-5
     - Up to ``989352c`` the write close stage had no text, and the
       architecture's write side and synthesis paragraph described the
       bridge before it. ``5fd9335`` describes the close stage, the entry
       picked a cycle ahead, the room flag, the line end from the low
       address bits and the shared pick, and gives new synthesis figures
       (the whole bridge misses the clock by 63.0 ps on 4 endpoints, 3 of
       them the R engine's start pick). That figure was measured without R
       interleaving, which adds about 1,900 cells to the read side and works
       on the same start pick, and the R interleaving branch carried its own
       figures for the same table and a sentence naming the free search as
       the worst path, which the close stage removes.
     - low
     - Partly fixed. The merge of R interleaving (``a9294c3``) keeps the
       close stage's text, gives the read side's figures with R
       interleaving and says that the whole bridge was synthesized before
       it, and ``6ec5e7b`` names the new write checks in the checker list.
       Still open: the whole bridge is synthesized with both changes.
     - ``unit_iobridge`` with ``ihn_iobridge_wr_chk`` (``a_free_count``,
       ``a_room_has_entry``, ``a_close_stage_entry_free``), and planned: a
       synthesis of ``ihn_iobridge`` alone with both changes

The cases of R interleaving that held were these:

* Two IDs with INCR bursts of several lines where ID 0's second line is
  late. The park test is made in every cycle while the active burst waits at
  its line boundary, so a read of ID 1 whose line comes in after ID 0
  stalled still takes R. When ID 1 in turn reaches a missing line and ID 0's
  line is in, ID 1 parks and ID 0 resumes.
* Two bursts of one ID where the first is parked. The parked burst stays
  valid and older, so the second is never eligible, and a held pick of the
  same ID is dropped and the pick redone when the active burst parks.
* A burst being split never parks. It starts only when no older burst is
  left, and bursts are split in AR order, so no other burst is fully split
  while it is active.
* A FIXED burst never leaves its line and a burst that breaks the rules
  never parks. Both may be the burst that takes R from a parked one.
* An error line. A line answered with ERR is marked as in with both beats,
  and a line with a memory error is in once both beats are, so every beat of
  it goes out SLVERR as before and no park depends on the error.
* ``RREADY`` low for long. A park happens only after the beat that leaves
  its line has entered the output stage, and the queue keeps beat order, so
  R shows the switch at a line boundary however long the master stalls.
* The 16-burst limit. A parked burst keeps its entry and is counted until
  the handshake of its last beat, so 16 parked bursts hold ``ARREADY`` low,
  and each resumes when its line comes in.
* A reset of the I/O port in mid-traffic clears the burst valid flags and
  the active flag. The parked position and slot are data flops that are
  written before they are read.
* The hand-over to the held pick in the park cycle. The flag that allows it
  is registered from the same held pick and is cleared by every load of the
  pick, so the burst started is always the one tested, of another ID and
  fully split.

The cases of the snoop beat claims that held were these:

* The stale beat before the owner's beat of its index, and between the
  owner's two beats when the owner has answered. The owner's beat replaces
  the stale one, or the stale one finds the index closed and is dropped,
  and the later answer of the stale port names no index, because the last
  beat of the index came from the owner.
* Both beats from the owner and a stale beat. Once the owner has answered
  with data, both indexes are closed and the stale beat is dropped.
* A dirty stale beat beside a clean owner line. The stale beat's dirty flag
  is its index's own, and is forgotten with the beat, so the clean line is
  not written.
* Two false targets. Each later beat of an index replaces the earlier one
  until the owner's beat lands, and the two no-data answers name no index
  whose last beat was the owner's.
* The owner answering without data. The snoop ends without data, every
  claimed beat is dropped in that cycle, a beat landing in it is refused,
  and the read goes to memory.
* Link loss of the false target in the middle. Its forced answer counts as
  an answer without data, and its landed beat is forgotten as above.
* A stale beat that lands in the cycle of its own port's answer without
  data is kept by the entry, which keeps a landing over a void, but it is
  dropped when the snoop ends, because its port is not among those that
  answered with data.
* Dirty snoop data written before the last answer. Both indexes are closed,
  no later beat lands in them, and the dirty flags are cleared, so the line
  is written once and the buffer does not change under the write.
* An answer with data after SNP_INVALID enters the entry's collected ports
  while the snoop is out, though the snoop engine counts it as an answer
  without data. No beat of that port is claimed, and the end of the snoop
  replaces the collected ports, so nothing follows from it.

The cases of the write close stage that held were these:

* Back-to-back single-beat write bursts. The close stage writes the first
  line from the line register in the cycle in which the second beat starts a
  new line without reading it, and the close registers hold the first
  burst's line, class and burst number.
* A burst that ends a line in its last beat closes one line, and the burst
  is counted and closed in the same close stage cycle, so B never sees it
  closed before its last line is counted.
* A 16-beat FIXED write merges every beat in the line register and closes
  once on the last beat.
* ``WLAST`` with a partial line. The burst ends on its ``AWLEN`` count, and
  its last line closes with the strobes it has, as before.
* A write that waits behind an earlier write of its line. The new entry is
  compared one cycle after the close stage writes it, in the order entries
  are taken, so it finds the tail of its line as before.
* The free-entry count is exact. A closing beat right after another needs
  two free entries, one of which the close stage is taking, so ``WREADY``
  falls exactly when 64 lines are held, as the interface's limit states.
* The line end from the low address bits agrees with the line compare for
  INCR with unaligned and narrow beats, for a WRAP within one line, and for a
  WRAP over several lines, whose wrap point is at a line end. The held wrap
  line is told apart by the low three bits of its line, which are the only
  bits in which the lines of a wrap of at most 512 bytes differ, and the
  hold is cleared on the wrap's last beat.
* The shared pick module is the search that the memory interface and the
  issue logic had, and every use has a width that is a multiple of 16 or at
  most 16.

Review of the second place for snoop beats
------------------------------------------

This review read, on paper, the change that gives every beat index of a
tracker a second place in the line buffer (commit ``e905ba9``): the
architecture's inbound beat check, snoop data landing, the data path's line
buffer and merge paragraphs and the RAM table, together with row R9-3 and the
known failing test ``slice_stale_owner_swap`` added for it (``4e5531b``).
Cases were worked through the text, cycle by cycle where order matters,
against the interface's rules for snoop answers and snoop data (channel
order, the rules a cluster must keep, forced completion and the error
table) and rows R9-1 to R9-5. The RTL of the design before the change
(``ihn_tracker_entry``, ``ihn_dp_inbound`` and ``ihn_dp_outbound``) was read
to see what the text keeps and what it leaves to the builder. The reference
document (BlackParrot Deep Dive, the "Interfaces" slide and the slide on the
programmable coherence controller) returns a dirty line in the response to
the command itself, so it has no order between an answer and its data to
compare with. The free order of SNP_RESP and snoop data is our own. The
change is text only, and no simulation, proof or synthesis was run for this
review.

The fix and test columns were later brought up to the RTL of the change
(``16933f3`` to ``b43e9e0``). Rows R10-1 and R10-3 do not apply to it, and
each has a slice test that shows so. R10-2 and R10-7 are fixed, R10-6 is
closed by a synthesis of the data path, and R10-4 (in part) and R10-5 stay
open.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - R10-1
     - The text names the place of a snoop beat and of the first write beat
       of a merge or a full-line atomic, and reads every beat from its kept
       place, but it names no place for a plain write beat or for the result
       of an atomic that is not full-line. Today both are written to the
       tracker's own entry. A WRITE_PARTIAL to a line of a lost set sends
       SNP_UNIQUE to every port. Port 2, which holds nothing, sends beat 0
       first (kept, own entry), and the owner, port 1, which holds the line
       clean, sends its beat 0 (second beat, spare entry). Port 2 answers
       without data, so the owner's beat becomes the kept beat and the place
       bit of index 0 flips. Port 1 answers with clean data, so the write
       mode is plain. Write beat 0 lands in the own entry, and the memory
       write reads beat 0 from the spare entry with the write's byte enables
       as strobes, so the written bytes never reach memory and COMP is sent.
       An ATOMIC in the same case with its operand in beat 0 takes its old
       line from the line buffer (clean snoop data), computes from the kept
       beat, writes the result to the own entry and writes the old value to
       memory. With two ports that break the protocol, a flipped bit also
       outlives a snoop that ends without data, and the memory write of a
       plain write then takes a forgotten beat under the write's strobes.
     - medium
     - Does not apply to the RTL (``16933f3`` and later). A write beat takes
       its place from the check as a snoop beat does, and with the claims
       empty after GO that is the kept place of its index, so plain write
       beats and atomic results are written where every read takes them.
       The first beat of a merge or a full-line atomic goes to the other
       place. A write beat's claim sets the place bit to the place it was
       given, which is the bit's own value, so a stale bit is harmless. The
       architecture now says so.
     - ``slice_stale_swap_write``: the case above with port 7's
       WRITE_PARTIAL and port 6's ADD with its operand in beat 0, checking
       memory, the old line and that the owner's beat 0 was promoted. It
       passes. On a copy of the data path whose write beats always go to
       the own entry, both cases fail ("beat 0 holds the wrong bytes", "memory
       is not the owner's line with the result")
   * - R10-2
     - There is one byte mask per index for both places, and a snoop beat
       writes it with its own ``byte_en`` (snoop data is plain). The
       interface does not say what ``byte_en`` holds on SNOOP_DATA, and every
       bench sends all ones. In the R9-3 order, the dirty owner's beat 0 is
       kept with a mask of all ones, and port 2's beat 0 lands second with
       ``byte_en`` zero and sets the mask of index 0 to zero. Port 2 answers
       without data and its claim is forgotten, but the mask stays. The
       owner answers with data and the line is written with no strobe on
       beat 0, so memory keeps the old beat 0 while the requester and the
       owner hold the line as clean. Before the change this order hung the
       read. After it, the line is sent right and the memory copy is
       silently wrong. A mask per place would be 8,192 bits of flops, over
       the limit for flop arrays.
     - medium
     - Fixed. A snoop beat writes an all-ones mask whatever its
       ``byte_en`` (stage i4 of ``ihn_dp_inbound``), and the interface
       states that ``byte_en`` is ignored on SNOOP_DATA. The one mask per
       index is then right for every beat that can be forgotten.
     - ``slice_stale_mask``: the R9-3 order with port 2's beat 0 carrying
       ``byte_en`` zero after the dirty owner's, and the same order with the
       dirty owner's own beats carrying ``byte_en`` zero, each checking that
       memory holds the owner's whole line. Before the fix both cases failed
       their memory check (cycles 1,143 and 1,253)
   * - R10-3
     - The text drops the old rule that kept a beat landing in the cycle in
       which its index was forgotten, and gives none for a beat checked in
       the cycle in which the entry forgets a kept beat or the snoop ends. A
       lost-set READ_SHARED broadcasts to ports 1 and 2. Cycle 0: the owner,
       port 1, answers with data (legal before its beats). Cycle 1: port 2's
       beat 0 is checked. Index 0 is open, because no beat of it comes from
       port 1, and port 2's beat becomes the kept beat. Cycle 5: port 2
       answers without data, the last answer. Cycle 6: the entry forgets port
       2's beat, the snoop ends with data (the earliest cycle the text
       allows), and the owner's beat 0 is checked.
       The check reads the claims as they stood, finds port 2's beat kept
       and makes the owner's beat the second beat in the other place. The
       end keeps a kept beat of a port that answered with data, or promotes a
       second beat of such a port, and drops every other claim. If it acts
       on the claims that stood before cycle 6 and the new claim is written
       after it, as the present RTL orders them, index 0 is left with no kept
       beat and a second beat of the owner. No later rule promotes it, the
       line is never whole and the read hangs, as in R9-3. When another
       port still has to answer, the same collision leaves the index
       without a kept beat until the snoop ends, which then promotes it.
     - medium
     - Does not apply to the RTL (``16933f3`` and later). The entry makes
       the claim on the claims as they stand after that cycle's forgets,
       promotions and the snoop's end, so in the case above the owner's beat
       finds index 0 empty and becomes the kept beat in the place that the
       check gave it (the other place), and the place bit is set to that
       place. No lookup was added to the check. The architecture now states
       the order.
     - ``slice_stale_collision``: port 2's beat 0 first and the owner's beat
       0 let go from 8 cycles before to 8 cycles after port 2's answer
       without data, with that answer last and with port 3 still to answer
       (34 reads). The bench counts the claims made in the cycle of a
       forget, and each variant hits it once, at the snoop's end and before
       it. Every read finishes with the owner's line. On a copy of the entry
       that makes the claim on the claims of the cycle before, the case at
       -3 hangs ("the read did not finish within 3000 cycles", cycle 4,692)
   * - R10-4
     - Two ports that hold nothing, ports 1 and 2, each send beat 0 of a
       lost-set read before they answer, and the owner, port 3, sends its
       beat 0 third. Both places hold beats of ports that have not answered,
       so port 3's beat is refused and recorded as a TAG error of port 3.
       Ports 1 and 2 answer without data and are forgotten, port 3 answers
       with data and never sends beat 0 again, so the read hangs and port 3
       counts busy until its link goes down. The error names the one port
       that kept the protocol. The same refusal happens when a place holds a
       beat of a port whose answer without data is still in its register,
       one cycle before the place frees. The text states the limit of one
       breaking port per snoop, but the interface's error table does not,
       and no known issue lists the hang.
     - low
     - Open in part. Since ``4431c42`` a third port's beat replaces the
       second beat instead of being refused, so the case above (the owner's
       beat third) ends with the owner's line and no TAG error. The owner's
       beat is still lost when it is the second of the three, and the read
       then waits until the owner's link goes down. The interface's error
       table does not state this limit, and the verification plan lists the
       hang as a known issue.
     - ``slice_stale_owner_swap``, case ``STALE_TWO_FALSE``, for the owner's
       beat third. Planned: ``slice_stale_two_targets`` with the owner's
       beat between the two false targets' beats, as a known failing test
   * - R10-5
     - The error outcome of a snoop beat from a target that answers without
       data depends on when the beat reaches the check, not on when the port
       sent it. A beat checked before the answer is forgotten without an
       error, and one checked in or after the answer's cycle is refused as
       TAG. Beats take five inbound stages and answers fewer, so a beat 0
       that port 2 sends one cycle before its SNP_RESP with ``data`` 0 is
       checked after the answer and reported, while one sent ten cycles
       before it is forgotten. A testbench cannot tell from the interface
       which to expect. The interface's error table has no row for either
       case. Its only snoop beats without a report are the beats after
       SNP_INVALID, and row R9-4's reading that the table drops such a beat
       without a report does not match the table.
     - low
     - Open. The interface states the outcome. We would report every such
       beat as TAG, at the answer for a beat that the answer forgets and at
       the check for a beat refused after it, so that the outcome does not
       depend on the arrival order. ``slice_stale_owner`` then expects one
       TAG error of port 2 per stale beat instead of none.
     - planned: the expectations of ``slice_stale_owner`` and
       ``slice_stale_owner_swap`` with the stated outcome, and a case in
       which port 2's beat follows its answer by 0 to 3 cycles
   * - R10-6
     - The text says only that the place bits go to the data path. The
       outbound side can use them as it uses the record of held write beats
       today, looked up in parallel with the send pick. The inbound side
       cannot: the old beat of a merge or an atomic is read in i0 from an
       address that is the beat's own index today, and with the change its
       place bit must be looked up by tracker and beat from a 128-bit vector
       on the path into the line buffer's read address, beside the lookup
       of the write mode. The write to the other place in i4 needs the same
       bit. No timing figure covers either path.
     - low
     - Closed without a change. The write in i4 takes its place from the
       check in i3, registered with the beat (``trk_dp_dat_spare``), so it
       needs no lookup. The read in i0 selects the bit of the beat's tracker
       and index from the trackers' vector (``trk_dp_lb_spare``) on the path
       into the line buffer's read address, but that path is not near the
       worst, even with the vector timed as an input that arrives at 30 % of
       the period. The write mode can still carry the two place bits, which
       are final in the cycle after the snoop's end, if a later change makes
       the path critical.
     - ``unit_datapath`` runs every write mode, merges and full-line
       atomics included, with random place bits. ``make synth-large
       TOP=ihn_datapath SYNTH_DIR=build/synth_dp`` gives +36.8 ps and 72,157
       cells, against +33.1 ps and 71,991 cells on the design before the
       change (``879870b``). The worst path ends at the line buffer's read
       enable, and its read address pins are not among the 200 worst
       endpoints (the last of which has +255.9 ps)
   * - R10-7
     - The text describes a design that is not built in the present tense.
       The RTL has one claim per index and one spare entry per tracker, so
       the spare line, the place bits and the refusal of a third port exist
       only on paper. Row R9-3 still gives its fix as open, and the known
       issues still describe a line buffer of 192 entries that is not a
       power of two and a data path that gives up a spare entry. The
       sentence on forwarding into i1, i2 and i3 still speaks of the beat's
       own entry, which now has two places.
     - low
     - Fixed. The change is built (``16933f3`` and later), row R9-3 gives
       its fix and test, the known issues no longer speak of a buffer of
       192 entries or of a data path that gives up a spare entry, and the
       text on forwarding now says that it compares the tracker and beat
       index whichever place they use.
     - none

The cases that held were these:

* The R9-3 case. The owner's beat 0 is kept in the own entry, and port 2's
  beat 0 becomes the second beat in the spare entry. Port 2's answer without
  data forgets only port 2's claim a cycle later, the owner's answer closes
  index 0, and beat 1 lands kept. The owner's line is sent and written from
  the own entries.
* The owner answering in the cycle of port 2's check. The check still reads
  the owner as not answered and makes port 2's beat the second beat, which
  costs nothing, because the kept beat is not written over. Index 0 closes in
  the next cycle. A beat of port 2 checked in the cycle of its own answer is
  refused by the snoop engine, so no claim is made after the answer.
* The owner sending both beats before any answer and port 2 sending both
  after them. Both indexes keep the owner's beats in the own entries and
  port 2's in the spare line. When the owner answers first, its dirty line
  is written before port 2 answers, from the kept places and with the dirty
  flags of the kept claims only, and port 2's second claims can never become
  kept, because the owner has answered with data.
* Port 2's beats first and the owner's second. The owner's answer closes
  each index through its second beat, but the early memory write waits,
  because the kept beats are not of a port that answered with data. Port 2's
  answer flips both place bits, or the end of the snoop promotes the
  owner's beats. Mixed orders per index give mixed place bits, and every
  read takes its own index's bit. The send waits for the snoop's end,
  which the tracker sees registered, so it reads the bits after the flip.
* Link loss. A port that has not answered and whose link is down has its
  beats forgotten in every cycle while it is down, so a beat claimed after
  the fall is forgotten too, and a second beat of the other port is
  promoted. A port that answered with data keeps its landed beats, and snoop
  data that it still owes is given up, and the read goes to memory as the
  interface says.
* A merge over dirty snoop data. The first write beat goes to the other
  place of its index and the second over its kept beat, both merged over the
  kept beats. If the requester's link falls between them, the memory write
  reads the kept places and holds the snooped line alone. A write beat that
  comes before GO, and so before the snoop is answered, is refused by the
  check, is not written and leaves the record of held beats as it was.
* A full-line atomic. The other beat of the write data is not written, and
  the record marks a held beat only for a beat that is written, as the RTL
  does today (the text's first write beat to reach i4 must be read as the
  first one written). If the other beat comes first, the operand beat is
  written over its kept beat with both beats already in, so no link loss can
  fall between them.
* Dirty flags. A dirty beat of a port that answers without data is forgotten
  with its claim, so a clean owner line is not written. A promoted beat
  brings its own dirty flag.
* Place bits across GO, a reused tracker and a victim. The bits are final
  in the cycle after the snoop's end and are kept across GO for the merge. A
  tracker is freed only after its last read of the line buffer, and its new
  flow clears the bits. The victim snoop of a lost-set miss starts after the
  broadcast's line has left, and its claims start empty, so its beats use
  the bits that the broadcast left for both write and read.

The cost of the change is small. The line buffer grows from 192 to 256
entries in the large build and from 96 to 128 in the small one, but 192 and
96 entries already fill two rows and one row of 128x64 tiles, so both builds
keep 8 and 4 tiles, and the address widths (8 and 7 bits) do not change.
The spare line's address becomes the place bit above the tracker and beat
index. The byte masks stay at 4,096 bits of flops per slice. The claims grow
from 12 to 26 bits a tracker (two claims of a valid flag, three port bits,
landed and dirty per index, and a place bit), 896 flops per slice in the
large build. We found no cheaper scheme that keeps every legal owner's beat
in every case. One spare entry per tracker, as before, is not enough when
both ports send both beats before answering. The read buffer is idle while
such a snoop is out, but its write port belongs to R in every cycle. The
second claims could be held in a small pool per slice that only a lost-set
broadcast takes, which saves under 900 flops at the cost of a wait at the
snoop's issue and a second mechanism, and we do not recommend it.

Review of the link hold, the first link cycle, RESEND and the bridge's rule breaks
----------------------------------------------------------------------------------

This review read, on paper, the architecture text of commit ``ff69c6d``: the
hold of a lost link taken from the fall itself, the adapter's receivers from
the first cycle of a link, RESEND as a fifth slice error, and the bridge's
rule breaks reported two cycles after the handshake. Cases were worked cycle
by cycle against the requirements, the rest of the architecture and the
interface's link handshake, links and credits, retry rules, the ``PERR_INFO``,
``PERR_MSG`` and ``PERR_COUNT`` text with the protocol error kinds, the I/O
ports' rule-break sentences and the memory ports' row of the reset table, and
the verification plan was read for the tests that it names. The RTL was not
read, and no simulation, proof or synthesis was run. In the cases below the
acknowledge is first low in cycle ``F``, and ``U`` is the first cycle in which
the request and the acknowledge are both high. These cases were worked and
held:

* A fall in ENTERING, IN or EXITING with requests, snoops or a COMP_ACK
  outstanding, and an acknowledge that falls in ``F`` and is high again in
  ``F+1`` while the port is in the domain. The hold comes from the fall in
  ``F+1`` and from the cleanup from ``F+2``, and the sweep of thousands of
  cycles covers the few cycles by which busy lags a request taken in ``F``.
  If the acknowledge is still high from ``F+1`` when the sweep ends, the
  relink is the case of row R11-2. A loss in EXITING after the exit's sweep
  has ended holds only if the DOWN cleanup keeps the exit's four cycles
  without busy, which "the same cleanup" implies.
* A message on REQ, on RSP and on DAT in ``U``, with and without credit
  pulses in ``U``. Each is a CREDIT error of its own adapter source and is
  dropped, so none enters a buffer or a LINK check, and ``PERR_COUNT`` counts
  three. The cluster's pulses in ``U`` are counted, so the home's first
  message can go in ``U+1``. A pulse of the home in ``U`` cannot serve a
  message of the same cycle. No outbound message of the new session exists
  in ``U``, because the port has no request and is outside the domain.
* A link that comes up while a sweep of an earlier loss still runs. The
  request stays low until the sweep is done, a loss outside the domain
  starts no sweep, and another port's pass does not hold this one.
* Two RESEND errors of one port from two slices in one cycle (two events,
  slice 0's first, ``PERR_COUNT`` up by two), and a RESEND in the cycle of
  a HELD error of the same slice and port. The two belong to different
  requests, since a retried request never reaches s4, and HELD is recorded
  first. Both messages carry the ``txn`` and the canonical request.
* A granted re-send whose grant is given back because the link fell. The
  crossbar drops the queued requests of a lost link and the arbiter takes
  none until the link is up (the crossbar proof and the arbiter bench of the
  verification plan), so the re-send is neither answered nor recorded. A
  re-send taken in ``F`` gets a tracker if the reservations are given back
  from ``F+1``, like the other effects of the fall, which the text does not
  state in cycles (row R11-1 when the port is outside the domain).
* A granted re-send between grant and use. The reservation is counted at
  the grant, at least 7 cycles before the re-send can reach the slice, and
  pool counts that understate the free trackers never retry it, so RETRY
  with ``granted`` set means that no grant is held, as the interface defines
  RESEND.
* An AR rule break and an AW rule break in consecutive cycles (reported in
  ``t+2`` and ``t+3``, the earlier one first) and in one cycle (both in
  ``t+2``, the read first). A slice finds no data tag error of an I/O port
  while the bridge keeps the protocol, because the bridge sends write data
  only after GO, with its home tag, and has no link to lose.
* A rule break in the last cycle before a reset. The bridge, the register
  block and the I/O master are reset together, so the burst and its error go
  with the reset, and no AR or AW is taken in reset or init, so the rule
  register holds nothing old when handshakes start again.
* The memory port's readies across a reset of the home with memory answers
  in flight. The memory controller shares the home's reset, the readies are
  low in reset and high from the first cycle after it, and no request is
  issued before init ends, so no answer can arrive without a read. The
  change does not touch this port.
* The cycle counts of the text: the fall is seen in ``F+1`` and the adapter
  decides in ``F+1`` for its request in ``F+2``, the LINK_UP flop is set in
  ``U+1``, and a rule-field register loaded at the handshake's edge and
  judged in the next cycle gives a report two cycles after the handshake.

Row R11-3 predates the change and was met while working the RESEND cases.
It is closed. R11-2 is open and stands in the known issues of the
verification plan.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - R11-1
     - Port 3 is outside the domain, and its only request, a READ_ONCE,
       is at the head of its crossbar queue for slice 0. Its acknowledge
       falls in ``F``, which is a LINK error, and slice 0 takes the read in
       s0 in ``F``, the last cycle of the link. The tracker is allocated at
       the end of ``F``, but the text says that such a request shows up as
       busy only a few cycles later, so in ``F+1``, when the adapter
       decides, the register block sees no busy. The text takes the hold
       from the fall only for a loss in the domain, whose sweep covers the
       lag. Outside the domain busy alone holds the request, so it rises in
       ``F+2``, and a cluster that answers at once brings the link up in
       ``F+2`` or ``F+3``. About 100 cycles later the read's data reaches
       the port in its new session under a ``txn`` that the cluster may
       have reused. The interface says that a request on its way to a
       tracker keeps the link down. The exit, by contrast, lowers its
       acknowledge only once no slice has reported the port busy for four
       cycles.
     - high
     - After every loss, in the domain or outside it, keep the request low
       from the fall until no slice has reported the port busy for four
       cycles, as the exit does, or count the port busy in the slice from
       the s0 cycle of the take. The architecture should give the cycles
       from a take to busy at the register block, so that the window can be
       checked against them.
     - ``tb_top_loss_outside(_small)`` passes: the fall is swept over the
       eleven cycles around the read's send, with a cluster that answers the
       request one cycle after it rises, and in the try where the slice took
       the read in ``F`` the request stayed low until 6 cycles after the
       read's last R beat and no beat reached the port. The RTL holds the
       link, so the fault is one of the text, which still does not give the
       cycles from a take to busy at the register block (open)
   * - R11-2
     - Port 2 is outside the domain and idle. Its acknowledge is low in
       ``F`` only, because the cluster's reset lasts one cycle and, having
       seen the request still high in ``F``, it raises its acknowledge in
       ``F+1``. The home lowers its request in ``F+1``, nothing holds it, and
       it rises in ``F+2``, where the acknowledge is still high. The home
       sampled the acknowledge low at the end of ``F``, so step 1 of the
       handshake is met as written, and the link is up in ``F+2`` on an
       acknowledge that answered the old request. The cluster saw the
       request low in ``F+1``, so it must discard its credits and drop its
       acknowledge, and it may do so many cycles later while the home grants
       it credits. The link then falls again and comes back. Nothing is lost
       and no error is recorded, but this is the stale acknowledge that step
       1 excludes, and the text does not say whether ``F+2`` is a link cycle.
     - low
     - The adapter raises its request only after it has sampled the
       acknowledge low in a cycle in which its own request was low
       (``F+1`` or later), and step 1 of the interface says so. When the
       acknowledge stays low in ``F+1``, as it does for every cluster that
       keeps the handshake, the request still rises in ``F+2``.
     - planned: ``unit_cport`` with an acknowledge low for one cycle and then
       high for 20 cycles after the request falls. No link may come up until
       the acknowledge has been sampled low with the request low
   * - R11-3
     - Port 2 is outside the domain, and its READ_ONCE is answered with
       RETRY by slice 1. Software then rewrites ``REQ_MAP`` of port 2, which
       it may do in OUT, and leaves that native opcode unmapped. Slice 1
       grants a credit, which reserves a tracker for port 2 and the read's
       class, and the cluster re-sends the read with ``granted`` set. The
       adapter refuses it with ERR (OPCODE), so it never reaches the slice,
       and the reservation is held until port 2's link next falls. Each
       repeat takes one more tracker of slice 1 away from every new request,
       and repeats can leave the slice no tracker for new requests of any
       port. A cluster that exits, against the rules, with a retried caching
       request does the same through DOMAIN. RESEND sees only re-sends that
       reach a slice, so nothing shows the lost reservation.
     - medium
     - Fixed. The adapter passes a re-send that it answers itself, with
       ``granted`` set, to its slice as a give-back, which uses up one
       reservation of its port and class and takes no tracker (see the
       review of the give-back below). Forbidding table writes while the
       port has retried requests would not do, because software cannot see
       them.
     - ``tb_top_give_back(_small)``: the case above with OPCODE, DOMAIN and
       ATOMIC refusals, once and 56 times (28 on the small build), then a
       class 0 request of another port admitted on the idle slice (failed
       before the fix). ``unit_cport`` and ``unit_arb_hazard`` give-back
       cases

Review of the give-back of a refused granted re-send
----------------------------------------------------

This review read, on paper, the text of commit ``9f9cc99``, which answers
row R11-3: the give-back paragraph under admission and credit grants in the
architecture, and the interface's new rule for the port and its new row in
the table of meeting requests. Cases were worked, cycle by cycle where the
text gives cycles, against the interface's retry and quality-of-service
rules, link handshake, protocol error table and table of meeting requests,
and against the architecture's admission, aging, starvation guard, exit
sweep, link-loss cleanup and crossbar text and the verification plan's
arbiter proof. The RTL was not read, and no simulation, proof or synthesis
was run. The canonical request already has the flag (``4a71505``), and
every source drives it low, so nothing of the give-back is built yet. These
cases were worked and held:

* A give-back racing its own CREDIT. The reservation is counted at the
  grant and the per-port count follows one cycle later, while the re-send's
  round trip is at least 7 cycles, so a give-back always finds it.
* The pool at the class floor. With the reset values, 9 free trackers and
  one reservation of port 2, class 0, admit no class 0 request. The total
  drops a cycle after the give-back wins, and no cycle counts the tracker
  both free and reserved away.
* Several give-backs from several ports in one cycle. A slice takes one port
  request per cycle, so at most one reservation is used per slice per cycle,
  as with granted re-sends.
* A give-back queued in the adapter or the crossbar when its port's link
  falls. It is dropped with the port's messages, and the loss returns every
  reservation of the port. One taken in the last cycle of the link uses its
  reservation as a granted re-send taken then would.
* A give-back whose address selects another slice than its CREDIT named.
  A re-send repeats a request that its slice retried, and the hash is
  fixed, so only a cluster that re-sends something else gets there. It can
  use only its own port's reservations, and the CREDIT's reservation is
  held as if the CREDIT were never used, which the home allows anyway.
* Aging, promotion and the starvation guard. A give-back changes no retried
  count, so no age starts again. It passes a promoted request only as a
  granted re-send does, and an urgent request goes ahead of it, so the
  guard's bound (twice the limit, 96 cycles with the reset value, plus the
  interlock, the reruns and one turn of each other urgent port) and the
  6 trackers of the aged queue do not change. The credit bound of 2A + 4P
  counts admitted cycles, which a give-back can only add. The arbiter's
  harness offers no give-back, so its proofs neither cover nor restrict
  one.
* A full local answer queue or a full crossbar queue. The give-back stays
  at the head of the receive buffer until both have room, and both drain,
  because the cluster sinks responses and the slice input never holds a
  request that waits for a tracker. The port's later requests and the ERR
  itself wait meanwhile.
* Exit and reset. A give-back makes no slice count its port busy, so it
  holds no exit, and a DOMAIN refusal in EXITING gives back as in OUT. A
  reset of the block clears it with everything else.
* Counters. A give-back is neither a lookup nor a retry, so ``CNT_LOOKUP``
  and both ``CNT_RETRY`` are unchanged. The architecture does not say where
  a caching port's ``CNT_REQ`` is counted, so whether a give-back is counted
  again there was not worked.

Rows R12-1 to R12-4 are closed.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - R12-1
     - Port 2 is outside the domain, and its class 0 READ_ONCE is answered
       with RETRY by slice 1. Software unmaps the opcode, slice 1 grants a
       credit and the cluster re-sends. In cycle ``t`` the adapter takes the
       re-send, queues ERR (OPCODE) and puts the give-back into its crossbar
       queue for slice 1. From ``t+1`` slice 1 takes no port request,
       because an urgent request of port 0 waits up to 5 cycles for its set,
       or because reruns win s0. ERR passes the adapter's output register
       and reaches port 2 a cycle or two after ``t``. The cluster now has
       nothing outstanding, resets itself and drops its acknowledge in
       ``t+3``, which the link handshake allows outside the domain. In the
       last cycle of the link and the first one after it the crossbar still
       reports a non-empty request queue of port 2, so the home records a
       second protocol error (LINK) and ``PERR_COUNT`` reads 2. The
       interface's LINK rule names requests in the adapter or the
       crossbar, but a cluster cannot see a give-back whose request it has
       seen answered.
     - low
     - Fixed. The crossbar counts the give-backs in each request queue and
       leaves them out of the port's waiting requests (the adapter's own
       report already ends with the answer), and the interface says that a
       re-send answered without a slice is no longer outstanding. The
       crossbar still drops a queued give-back at the fall, and the loss
       returns its reservation.
     - ``tb_top_giveback_link(_small)``: the case above with a hot set
       keeping slice 1's port slot busy and the acknowledge dropped 1 to 8
       cycles after ERR arrives (1 to 4 in CI). Expected: ``PERR_COUNT`` 1
       with ``KIND`` OPCODE, no LINK error, and the reservation back after
       every round. It failed on the adapter's give-back before the
       crossbar left queued give-backs out
   * - R12-2
     - Port 3 is a MEI port in the domain with ``SILENT_EVICT`` set. It sends
       EVICT with ``granted`` set for slice 0, class 0, while it holds no
       credit grant there. The adapter answers COMP and sends a give-back,
       which slice 0 drops without a RESEND record, on the ground that the
       adapter has recorded the request's own error. A silent EVICT is no
       error, so a request with ``granted`` set and no credit grant goes
       unrecorded, where the interface's rule for the port and its error
       table give RESEND. If port 3 instead holds one reservation of slice 0,
       class 0, for a retried READ_ONCE, the EVICT's give-back uses it, the
       READ_ONCE's re-send is answered RETRY, and the RESEND record names the
       READ_ONCE, which kept the rules. No retried EVICT can exist at a port
       that evicts silently and keeps the rules, because ``SILENT_EVICT``
       changes only in OUT or DOWN, which the port reaches only with its
       requests completed or forgotten with the link. The interface also
       leaves open whether an EVICT of a silent port outside the domain gets
       COMP or ERR (DOMAIN).
     - low
     - Fixed differently. The adapter already answers an EVICT from outside
       the domain with ERR (DOMAIN) ahead of the silent EVICT, and the
       interface now says so. A slice records RESEND for every give-back that
       finds no reservation, with no RETRY, so the silent EVICT without a
       credit grant is recorded, and a refused re-send without one counts a
       second error behind its own. The variant with a held reservation
       stands: reservations count per port, slice and class, and which
       retried request of a type is re-sent is the port's choice.
     - ``tb_top_resend_refused(_small)``: an unmapped opcode re-sent with
       ``granted`` set and no credit grant (ERR, OPCODE recorded first,
       PERR_COUNT 2), an EVICT of a silent port outside the domain (ERR,
       DOMAIN), a silent EVICT re-sent with no credit grant (COMP and one
       RESEND naming EVICT), and a silent EVICT re-sent on the grant held
       for a retried READ_ONCE (COMP with no error, then RETRY and RESEND
       for the READ_ONCE's re-send, which is served on its next grant)
   * - R12-3
     - Port 1 holds a credit grant of slice 0, class 0, and its receive
       buffer is full, because its head waits for a full crossbar queue.
       The cluster sends the re-send without a REQ credit. The adapter drops
       it and records CREDIT, and nothing gives its reservation back, so the
       reservation is held until port 1's link falls, as in row R11-3, and
       each repeat holds one more tracker of slice 0 from new requests of
       every port. The interface's new row in the table of meeting requests
       says that a re-send refused before it reaches a slice uses up its
       grant and returns its reservation, while its rule for the port gives
       that only for re-sends answered with ERR or COMP. A test written from
       the table expects the reservation back.
     - low
     - Fixed, with the changes of rows R13-1 to R13-8. The adapter counts
       every granted re-send that its REQ
       receiver drops for want of a credit, per slice and class, and offers
       one owed give-back per count to the crossbar ahead of its buffer
       head (see Owed give-backs in the architecture). The interface's rule
       for the port and the error table's CREDIT row now say that such a
       re-send uses up its credit grant and returns its reservation
     - ``unit_cport(_small)``, credit errors: a granted re-send sent without
       a REQ credit is recorded as CREDIT on REQ and brings one give-back of
       its slice and class, once and many times, and none after the link
       falls. ``tb_top_credit_give_back(_small)``: the retried READ_ONCE's
       re-send sent without a REQ credit, once and 56 times (28 on the small
       build), then a class 0 request of another port admitted on the idle
       slice
   * - R12-4
     - Found while the give-back was built, not on paper. Every caching port
       of the large build holds a credit grant of slice 0, and all six lose
       their links in one cycle and are back three cycles later, the least a
       link can be down. The arbiter gives back the reservations of one
       dropped port per cycle, so the fifth and sixth ports are up again
       before their turn, and their reservations are held for good. Later
       class 0 and 1 requests are retried while trackers stand free.
     - medium
     - Fixed. A port stays dropped at the slice until the credit unit has
       given its reservations back, and a request of the new link waits at
       the slice input meanwhile.
     - ``unit_arb_hazard(_small)``, link loss of all ports: every caching
       link dropped for three cycles with a credit grant held by each port,
       and every reservation back afterwards (failed before the fix with 2
       trackers still reserved)

Review of the owed give-back of a dropped granted re-send
---------------------------------------------------------

This review read, on paper, the text of commit ``5c29170``, which changes
the fix of row R12-3: the paragraph on owed give-backs under admission and
credit grants in the architecture, the interface's rule for the port under
retry, credit grants and quality of service, the CREDIT row of its error
table, and row R12-3 itself. Cases were worked, cycle by cycle where the text
gives cycles, against the interface's link handshake, links and credits,
retry and arbitration rules, coherence exit, ``PERR_MSG`` rules, counters and
error table, against the architecture's admission, credit grants, aging,
starvation guard, give-back, crossbar and link-loss text and row R12-4, and
against the verification plan's tests and weaknesses. For context we read
the present RTL of the adapter and its receiver, the crossbar, the slice
arbiter with its credit and port units, the register block's error paths,
the adapter's checker and ``slice_of`` in the package. No RTL of the change
was read, and no simulation, proof or synthesis was run. Below, ``t`` is the
cycle of a drop, ``F`` the first cycle in which the acknowledge is low (the
LINK_UP flop is still set and is clear from ``F+1``), and ``U`` the first
cycle in which the request and the acknowledge are both high. These cases
were worked and held:

* One drop, then many drops of one slice and class. A count rises by at most
  one per cycle, because the REQ channel carries one message per cycle, and
  falls by at most one. The register is loaded from the counts of the next
  cycle, so a drop in ``t`` is offered from ``t+1``, and a count taken in
  ``t`` is not offered again in ``t+1``. For a cluster that keeps the grant
  rule every count stands for a reservation of its slice that is still held,
  so a count plus the give-backs of its type on their way never exceeds the
  reservations of that port and class, which are at most ``NUM_TRK``. The
  stop therefore loses no give-back that the cluster is owed. Seven bits
  hold 64 and six bits hold 32.
* Drops of several slices and classes in one burst. Each type has its own
  count and each count is offered once. The order between classes does not
  matter to the pool, because every reservation counts against the free
  trackers alike.
* A drop beside the adapter's own give-back of a locally answered re-send of
  the same type. Whichever goes first, each uses one reservation, and the
  head's ERR leaves with its own give-back, because the head leaves only when
  both sides take it.
* A drop beside a head for the same slice whose crossbar queue is full. Both
  wait, the owed give-back goes first when the queue has room and the head
  follows. With the head's queue full and the owed give-back's queue free,
  the owed give-back goes in ``t+1``. The reverse case is row R13-3.
* A drop in ``F-1``. The crossbar may take the give-back in ``F``, but it
  empties the port's queues from ``F+1`` and offers nothing of the port to
  a slice from then, and the fall returns every reservation of the port, so
  the lost give-back costs nothing. A give-back that a slice takes in ``F``
  uses its reservation before the cancel counts the rest.
* A drop in ``U``. It is not counted and needs no count, because no CREDIT
  of the new link can exist yet (the cluster's first RSP credit comes in
  ``U`` at the earliest) and the cluster has discarded the old link's
  grants.
* A count pending across a fall and a relink three cycles later, with the
  arbiter's cancel window of row R12-4. The counts start at zero in the new
  link, and the earliest drop of the new link is counted in ``U+1``. Its
  give-back waits at the slice input with the port's requests while the
  port is still dropped there, then finds no reservation and is recorded as
  RESEND, which that cluster has earned. The old link's reservations go back
  whole. This needs the clear of row R13-2.
* The address. With a line address equal to the slice number, the bits that
  ``slice_of`` folds in from above the set are zero, so the hash gives that
  slice on both builds (line 0 to 3 in the large build, 0 and 1 in the
  small). The set is 0, and a give-back opens no line, so neither the
  interlock nor the sweep window stops it.
* The RESEND record. TAG 0 and OPCODE 0 follow the ``PERR_MSG`` rule, since
  they are the give-back's ``txn`` and canonical request, and READ_SHARED is
  code 0. The RESEND reaches the record in ``t+3`` at the earliest (register
  in ``t+1``, slice input in ``t+2``, the arbiter's registered error in
  ``t+3``), and the CREDIT error in ``t+2`` when no other adapter error
  waits. When others wait they are recorded first anyway, so the RESEND is
  seen ahead of its CREDIT only when software clears ``PERR_INFO`` between
  them, as the plan already lists for the refused re-send. Such a record
  cannot be told from the RESEND of a READ_SHARED re-send with ``txn`` 0.
  When a CREDIT of the same type reaches the slice before the owed
  give-back of a re-send that had no grant, the give-back uses the new
  reservation and the later correct re-send is the one answered with RETRY
  and recorded, as in row R12-2. Only the offending port is affected.
* Exit and reset. A give-back makes no slice count the port busy, so it holds
  up neither EXITING nor the relink. The drop happens before the request
  map, so no DOMAIN check applies, and at the slice the give-back takes no
  tracker, so READ_SHARED from a port in OUT is neither a DOMAIN nor a HELD
  case. A reset of the block clears the counts with the rest of the control
  state.
* Counters. The owed give-back is neither a lookup nor a retry, so
  ``CNT_LOOKUP`` and both ``CNT_RETRY`` are unchanged. ``CNT_REQ`` is row
  R13-6.
* Aging and the starvation guard. A give-back changes no retried count, and
  an urgent request goes ahead of it, so the guard's bound holds for a
  cluster that keeps the credit rule. The owed give-back is never held back
  by its own buffer, since it goes ahead of the head.

Rows R13-1 to R13-9 are closed, each with its test.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - R13-1
     - Port 0 holds no credit grant and no REQ credit, and sends 256 REQ
       messages with ``granted`` set for slice 0, 64 of each class. Each is
       a CREDIT error, and each is counted, so the four counts of slice 0
       reach 64. The owed give-backs then reach slice 0 one per cycle for
       about 256 cycles. Each finds no reservation and is dropped with
       RESEND, but at the slice input every give-back competes as a granted
       re-send, whether its port and class hold a reservation or not, so it
       wins the port slot over every new request. A class 3 READ_SHARED of
       port 1 at slice 0 waits until it turns urgent, 96 cycles with the
       reset limit, against the 32-cycle bound for the top class, and the
       other ports' requests there wait the same way. The error table says
       that a message without a credit is dropped, with no outcome for the
       other ports. The priority of a give-back without a reservation dates
       from the give-back of a refused re-send, where the cluster needed REQ
       credits for it. The counts now let a cluster without credits do it
       and keep it going after it has stopped sending.
     - medium
     - Fixed. A give-back goes ahead of new requests only when its port
       and class hold a reservation, as a granted re-send does. One without
       a reservation competes as a new request of its class and, when it
       wins, is dropped with RESEND and no RETRY. The architecture's
       give-back paragraph says so
     - ``unit_arb_hazard(_small)``: port 0 offers give-backs without a
       reservation in every cycle for 300 cycles while port 1 sends class 3
       requests to the same slice. Expected: port 1's wait at the slice
       input within 32 cycles, and one RESEND per give-back (failed before
       the fix with a wait of 96 cycles)
   * - R13-2
     - The acknowledge falls in ``F``. The REQ receiver still checks messages
       in ``F``, because the LINK_UP flop is set, and a granted re-send
       without a REQ credit in ``F`` (or any count still nonzero in ``F``)
       leaves a count of 1 at the end of ``F``. The text counts a drop while
       the flop is set and clears the counts "when the flop falls", but does
       not say which wins at the end of ``F``. If the clear follows the
       flop, as the adapter's own retry and COMP_ACK counts do, the register
       is loaded at the end of ``F`` and offers the give-back in ``F+1`` with
       the flop clear. The crossbar drops it, but the adapter check
       ``a_quiet_xbar`` fails. If the clear is a pulse at the fall, the count
       of ``F`` outlives the fall, and its give-back reaches the slice in the
       next link and records a RESEND there.
     - low
     - Fixed as proposed. A drop is counted only while the LINK_UP flop is
       set and the acknowledge is high, and the counts and the offer
       register clear at the end of the acknowledge's first low cycle
     - ``unit_cport(_small)``: a granted re-send without a REQ credit in
       ``F-1``, in ``F`` and in ``U``, each with the crossbar ready and not
       ready. Expected: no request to the crossbar from ``F+1`` on, and none
       in the next link until its own drops
   * - R13-3
     - The text says that the owed give-back costs the head one cycle per
       drop. The crossbar's ready follows the slice of the request that the
       adapter offers, so while the owed give-back's queue is full, the head
       waits even when its own queue has room. Port 1's head is for slice 2,
       whose queue is empty, and its owed give-back is for slice 0, where
       both entries of port 1's queue wait behind an urgent port and a hot
       set. The head then waits as long as that queue stays full, up to the
       starvation bound of its head and more, and a cluster that keeps
       dropping re-sends holds its own head back for as long as it does so.
       Only the offending port loses time.
     - low
     - Fixed in the text as proposed. The owed give-back is offered like a
       head of the buffer, and the architecture gives the head's wait
     - ``unit_cport(_small)``: a drop for slice 0 with slice 0's crossbar
       queue held full and the head's queue free. Expected: the head waits
       until slice 0's queue has room, then follows the give-back
   * - R13-4
     - Port 2 holds a class 3 grant of slice 3 and its re-send is dropped,
       so count (3, 3) is 1. Port 2 also sends a granted message for slice 0,
       class 0, without a credit in every cycle, while reruns leave slice 0
       a port slot only every other cycle. Count (0, 0) climbs to 64 and
       stays nonzero. Because the register is loaded lowest slice and class
       first, it never offers (3, 3), and a class 3 reservation of slice 3
       is held from every port's admission for as long as port 2 goes on.
     - low
     - Fixed. The offer register is loaded in round robin over slices and
       classes from the counts of the next cycle
     - ``unit_cport(_small)``: one type refilled by a drop in every cycle
       and a second type with a count of 1. Expected: the second type is
       offered within 16 (large) or 8 (small) offers
   * - R13-5
     - The text gives the owed give-back ``txn`` 0, READ_SHARED and an
       address, but not its other fields. The arbiter records RESEND only
       for a winner with ``granted`` set, and the crossbar leaves a request
       out of the LINK rule only with ``give_back`` set. An owed give-back
       built with ``granted`` clear would lose the re-send's priority, and
       one that finds no reservation would be dropped without a RESEND.
       "The line address of its slice number" can also be read as a byte
       address equal to the slice number, which ``slice_of`` maps to slice 0
       for every slice.
     - low
     - Fixed as proposed. The owed give-back has ``granted`` and
       ``give_back`` set, the class, the port, ``txn`` 0, READ_SHARED and the
       byte address 64 times the slice number
     - ``unit_cport(_small)``: every field of each owed give-back, for each
       slice and class. ``tb_top_credit_give_back(_small)``: one owed
       give-back per slice, each taken by its own slice
   * - R13-6
     - The adapter's ``CNT_REQ`` event is its take from the receive buffer,
       and ``CNT_REQ`` counts requests taken from the port, which a dropped
       message is not. The adapter's checker asserts that every request
       taken by the crossbar is counted (``a_req_counted``), that every
       give-back taken by the crossbar goes with a local answer of a granted
       re-send (``a_give_back_answered``), and that a local answer is taken
       with a crossbar request exactly when it is granted
       (``a_give_back_with_answer``). All three fail on the owed give-back,
       the last when an ungranted refused request is answered in the cycle
       the owed give-back is taken. Counting it to satisfy the first check
       would raise ``CNT_REQ`` by requests that the port never had taken.
     - low
     - Fixed. The owed give-back is not counted in ``CNT_REQ``, the
       architecture says so, and the three checks leave it out
     - ``unit_cport(_small)``: ``CNT_REQ`` event count unchanged by drops
       and their give-backs, with the three checks on
   * - R13-7
     - The adapter counts every RETRY it sends until a granted re-send is
       taken from its buffer, for the LINK rule. A dropped re-send is never
       taken, so the count stays up for the rest of the link. Port 1's
       retried READ_ONCE gets its CREDIT, the re-send is dropped for want of
       a REQ credit, and the owed give-back returns the reservation. Port 1
       is in OUT with nothing else outstanding and drops its acknowledge.
       The home records LINK. The interface says that a re-send answered
       without a slice is no longer outstanding, but says nothing of one
       dropped for a credit, so a test written from it cannot tell whether
       LINK is expected.
     - low
     - Fixed in the interface as proposed: the request of a re-send dropped
       for want of a REQ credit stays outstanding for the LINK rule until
       the link falls. The adapter already keeps its retry count
     - ``tb_top_credit_give_back(_small)``: the acknowledge dropped in OUT
       after the owed give-back has returned the reservation. Expected: one
       LINK error
   * - R13-8
     - The text says that a cluster that sends more re-sends without a
       credit than it holds grants has the excess recorded as RESEND at the
       slice. A drop while its count stands at ``NUM_TRK``, a drop in ``U``
       and, with row R13-2, a drop in ``F`` are not counted, so they are
       recorded as CREDIT only. A second CREDIT error of the REQ source
       while the first still waits is lost as well. The tests of row R12-3
       stop at 56 drops (28 on the small build), so the stop at ``NUM_TRK``
       is never reached.
     - low
     - Fixed in the text as proposed. A drop at a full count is recorded
       as CREDIT only
     - ``unit_cport(_small)``: ``NUM_TRK`` + 3 drops of one type with the
       crossbar not ready. Expected: exactly ``NUM_TRK`` give-backs once it
       is ready
   * - R13-9
     - Row R12-3 reads "Fixed" and its section calls it closed, while no RTL
       or test of the owed give-back exists. The verification plan still
       lists among its weaknesses that a granted re-send sent without a REQ
       credit keeps its reservation until the link falls, "as the
       specification says", which the interface no longer says. Neither the
       new ``unit_cport`` cases nor ``tb_top_credit_give_back`` are in the
       plan's test lists.
     - low
     - Fixed. Row R12-3 reads fixed with the RTL and its tests, the plan no
       longer lists the weakness, and it describes the new tests
     - none, a documentation fix

Read-through of the owed give-back RTL
--------------------------------------

A reviewer with no part in the owed give-back read the adapter's and the
arbiter's RTL against the design text and worked the cases of the text
through it on both builds, with a bench of its own and two faults planted
on copies. No case broke a rule of the block. The findings are about the
text and the checks. Rows R13-10 to R13-13 are closed, each with its test.

.. list-table::
   :header-rows: 1
   :widths: 5 30 8 32 25

   * - id
     - failing case
     - severity
     - fix
     - test or run
   * - R13-10
     - A count of 1 and a drop in ``F``. The count flop takes the drop at
       the end of ``F`` and clears at the end of ``F+1``, while the text
       said that the counts clear at the end of ``F``. Nothing outside can
       see it, because the counts are read through the LINK_UP flop, but
       for the same reason ``a_owed_link_down`` holds for any flop value,
       and a flop that never cleared would be caught only after a relink
     - low
     - Fixed. The text says that the counts read as zero from ``F+1`` and
       the flops clear a cycle later. The adapter checker asserts that
       every count flop is zero from the second cycle with the LINK_UP flop
       clear
     - ``unit_cport(_small)`` with ``a_owed_flops_clear``. A copy of the
       owed unit whose count flops never clear fails it on seed 1 in both
       simulators, while the link is still down in the team simulator
   * - R13-11
     - Small build, 33 drops of slice 0 class 3 with the crossbar not ready,
       so the count stops at 32, then two drops of the same type, each in a
       cycle in which the crossbar takes that type. The count sees the step
       up and the step down together and stays full, so both drops are
       kept and 34 give-backs leave, where the text said that a drop at a
       full count is lost
     - low
     - Fixed in the text, which now says that such a drop is kept when a
       give-back of its type is taken in the same cycle, in the
       architecture and in the CREDIT rule of the interface
     - ``unit_cport(_small)``, drops at a full count: lost with nothing
       taken and when another type is taken, kept when their own type is
       taken, and the total of give-backs ``NUM_TRK`` plus one plus the
       kept drops. A copy that loses the kept drops fails it
   * - R13-12
     - The head is for slice 1, whose queue is full, so it is offered and
       not taken in ``t``, and a drop for slice 0 comes in ``t``. In
       ``t+1`` the adapter offers the owed give-back in place of the head,
       which comes back in ``t+2``. The crossbar's ready follows the slice
       of the offered request in the same cycle and a queue takes a request
       only with valid and ready, so nothing is lost, but no text allowed a
       port to replace a request that was not taken
     - low
     - Fixed in the text. The crossbar section says that a port may offer
       another request in place of one that was not taken, and that the
       crossbar keeps no state of an untaken offer
     - ``unit_cport(_small)``: the owed give-back ahead of a head whose
       queue is full (row R13-3). The crossbar's request proof
       (``ihn_xbar@requests``) assumes no stability of a port's request
   * - R13-13
     - The plan said that the arbiter's formal harness offers no give-back.
       The harness leaves ``give_back`` free, and a cover on a copy of it
       reached a give-back without a reservation taken in step 3 and one
       with a reservation in step 6
     - low
     - Fixed. The plan says that the proofs run with give-backs offered and
       that no property bounds the wait behind give-backs without a
       reservation
     - none, a documentation fix
