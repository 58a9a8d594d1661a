Isonoe-HN architecture
======================

Isonoe-HN is built as port adapters in front of a crossbar and a row of
identical slices. A caching-port adapter or an I/O bridge turns what its port
receives into canonical line requests. The crossbar sends each request to the
slice that owns its line, by the address hash of the interface specification,
and brings snoops, responses and data back to the ports. Each slice owns the
snoop filter for its lines, serializes the work on each line in its trackers
and reads and writes memory through its own AXI4 master. The register block
holds the translation tables and everything software sees.

The design takes three ideas from the directory controller described in
"BlackParrot Deep Dive", page 18: requests, snoops and responses travel as
separate message classes, pending bits allow one transaction per line, and the
controller follows a table loaded at boot rather than a fixed protocol. The
same source notes that sharding the directory makes its tag SRAMs too wide and
answers it with sequential tag readout ("BlackParrot Deep Dive", page 17). We
keep the 16 ways in separate banks that are read in parallel instead, because
sequential readout would cost the lookup latency that the block is built for.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 18 12 70

   * - module
     - instances
     - job
   * - ``ihn_cport``
     - per caching port
     - credit links, link handshake, request, grant and snoop maps of the
       translation table, protocol checks, completion of silent evictions.
       It holds ``ihn_cport_rx`` and ``ihn_cport_tx`` (one inbound or
       outbound credit link each) and ``ihn_cport_owed`` (owed give-back
       counts and their offer to the crossbar)
   * - ``ihn_iobridge``
     - per I/O port
     - AXI4 slave, bursts split into line requests, write data gathered per
       line, retry inside the block, read reorder buffer
   * - ``ihn_xbar``
     - one
     - requests to slices by address hash, responses and data to slices by
       home tag, outbound channels of each port served from the slices in
       round robin
   * - ``ihn_arb``
     - per slice
     - pipeline stage s0: slot choice between reruns, register operations,
       the sweep and port requests, set interlock, retry, RAM read address.
       It holds ``ihn_arb_port`` (class priority, round robin, input aging),
       ``ihn_arb_pool`` (class admission, allocation index),
       ``ihn_arb_credit`` (retried requests, reservations, their aging, the
       next credit grant) and ``ihn_arb_sweep`` (exit sweep)
   * - ``ihn_hazard``
     - per slice
     - pending-line CAM, comp-ack table and wait chains, the one place where
       line releases and new links are decided
   * - ``ihn_sf``
     - per slice
     - way banks and set-state RAM, stages s1 to s3, SECDED, tag compare,
       victim choice, init, the s5 write
   * - ``ihn_decide``
     - per slice
     - stage s4: the canonical action, grant state, memory read and snoop
       launch, the filter write of s5
   * - ``ihn_tracker``
     - per slice
     - one entry per tracker running one flow, victim slot, outbound response
       queues
   * - ``ihn_snoop``
     - per slice
     - snoop multicast, response collection per tracker
   * - ``ihn_datapath``
     - per slice
     - line buffers and read buffers (``ihn_datapath``), inbound beats with
       byte merge and the far-atomic ALU (``ihn_dp_inbound``), send queues,
       outbound data queues and direct forwarding (``ihn_dp_outbound``)
   * - ``ihn_memif``
     - per slice
     - AXI4 master, read data to the ports or the read buffer, writes from the
       line buffer
   * - ``ihn_regs``
     - one
     - APB, tables, slice configuration, coherence handshakes, error records,
       counters, interrupt
   * - ``ihn_slice``, ``ihn_top``
     - per slice, one
     - instantiate and connect only

The library units in ``rtl/lib`` are the RAM wrapper ``ihn_ram_1r1w``, the
reset synchronizer, FIFOs, round-robin arbiters, a first-set finder, a
round-robin pick over wide vectors (``ihn_rr_pick``, searched in groups of
16 so that no carry chain spans the vector) and the SECDED encoder and
decoder.

Slice pipeline
--------------

Every filter access passes one six-stage pipeline, which takes one operation
per cycle. The tag RAM read has a stage of its own (s2), and SECDED
correction, the compare and the victim choice take the next (s3).

.. list-table::
   :header-rows: 1
   :widths: 12 16 72

   * - stage
     - unit
     - work
   * - s0
     - ``ihn_arb``
     - pick a woken request, an internal operation or a port request, allocate
       or reserve its tracker or answer RETRY, record the line in the CAM,
       check the set interlock, load the set into the RAM read registers
   * - s1
     - ``ihn_sf``, ``ihn_hazard``
     - read address from the read registers to the macros, which read at the
       end of s1, CAM compare of the line against every allocated tracker
       and every comp-ack table entry
   * - s2
     - ``ihn_sf``, ``ihn_tracker``
     - macro output and row select into the read data register, mask of the
       ways locked by running trackers and comp-ack table entries
   * - s3
     - ``ihn_sf``
     - SECDED correction of 16 entries and the set-state word, 16-way tag
       compare, hit way, victim choice among the unlocked ways, all into the
       lookup register with the corrected entries and the hit and victim
       ways one-hot
   * - s4
     - ``ihn_decide``, ``ihn_sf``
     - hit and victim entries picked from the registered entries, decision
       and grant state from the lookup and the policy bits, memory read and
       snoop launch into inputs that always accept, sweep and repair of the
       set
   * - s5
     - ``ihn_decide``, ``ihn_sf``, ``ihn_tracker``
     - ECC encode of the one entry write and the set-state write, corrected
       and invalidated ways, all loaded into the RAM write registers, victim
       recorded in the CAM, tracker start, error reports
   * - s6
     - ``ihn_ram_1r1w``
     - RAM write from the write registers. No other work is done here, and no
       unit sees the operation in s6

The filter RAMs register their inputs inside the wrapper, one register set
per row of macro tiles, so every macro pin is driven by a flop of its own row
and no net of the pipeline fans out to all tiles of a RAM. The read registers
load at the end of s0 and the macros read at the end of s1. In s2 the macro
output passes the row select (an AND-OR of 8 rows in the large build and 4 in
the small build) into the read data register, so s2 holds nothing but the
macros' output delay and that select. The write registers load at the end of
s5 and the macros write at the end of s6. A row's address and data registers
load only when that row is accessed, which saves power. Its read and write
enables are registered in every cycle and are low when the row is not
accessed, so a row never repeats a write. Synthesis still merges the
read-address registers of one row across the 17 RAMs of a slice, so each of
them drives the same pin of 17 macros. The flop arrays of the simulation
build keep the same cycle counts.

In s3 the hit and victim ways are registered one-hot beside the 16 corrected
entries, and the two entries are picked from those registers at the start of
s4, because SECDED correction, the compare or the victim choice and a 16-way
select do not fit in one cycle. In s5 the entry that decide writes is encoded
once, ahead of the way select, and the encoder takes the overall parity
straight from the data bits. The filter synthesized alone then meets the
clock at the slow corner with 2.4 ps to spare and no failing endpoint (``make
synth-large TOP=ihn_sf SYNTH_DIR=build/synth_sf``, ideal clocks, with the
SDC's 30 % budgets on the unit's ports), against -80.1 ps on the write data
registers and -61.2 ps on the lookup register before.

The read stage costs one cycle of lookup latency against a split in which the
macros' output delay and the row select shared a stage with SECDED and the
compare. The unloaded miss stays within its limit with it, and the owned read
wins the cycle back between the snoop engine and the port (see Budgets).

The rules that keep it coherent:

* **Set interlock.** An operation leaves s0 only if no operation to the same
  set is in s1 to s5. There is no bypass. The read is at the end of s1 and the
  write at the end of s6, so an operation that leaves s0 in the cycle after
  the previous operation of its set left s5 reads one cycle after that write,
  and every lookup reads what the previous lookup of its set wrote. Two
  operations of one set therefore leave s0 at least six cycles apart, and no
  two operations of one set are in s1 to s6 at once.
* **One write per request.** The entry is written once, in s5, with a state
  that covers every outcome the snoop responses can bring. The presence vector
  may be a superset of the final holders, and an outcome that may be UC or UD
  is written as UD. No response ever sends a request back through the
  pipeline.
* **Pending lines.** The tracker is allocated when its operation leaves s0,
  past the interlock, and its line is recorded in the CAM in that cycle, so no
  younger request of the set is in the CAM while an older one is in s1 to
  s5. In s1 the CAM compares the line with the line and victim of every
  allocated tracker, running, sleeping or woken, and with the line of every
  entry of the comp-ack table. On a hit the request writes nothing and
  sleeps at the tail of the line's wait chain. When the head finishes,
  ``ihn_hazard`` hands the line to the next request, which looks up again
  without a CAM check because it already owns the line. Releases and links
  are decided in the same unit, so a head that finishes in the cycle a
  request links behind it wakes that request directly. A victim leaves the
  CAM in the cycle its chain is handed on. A line whose tracker has freed
  while its comp-ack is still due stays in the comp-ack table, chain
  included, until the comp-ack arrives (see "Comp-ack table" below).
* **Locked ways.** A way that holds the line or victim of an active tracker is
  never chosen as a victim. The mask is read in s2 and registered beside the
  read data, three stages before the tracker starts in s5. Every source of
  the mask (running trackers, a released tracker's way held for one more
  cycle, comp-ack table entries and the register of a table release) is
  compared with the set of the one operation in the mask stage, so a lock
  that ends in cycle ``t`` is still seen by the operation whose mask is read
  in ``t``. When all 16 ways are locked the request replays after a tracker
  of that set finishes. A replay also counts the releases of its set from
  the cycle after its s0 to its start in s5, both included (five cycles),
  so it cannot wait for a release that has already happened. It sees every
  later release directly. A release in its s0 cycle
  needs no count, because by the time its mask is read that way is either
  free or locked by the woken request, whose own release comes later.
* **Lock hand-over.** A woken request reruns without a CAM check, so between
  its wake-up and its rerun another request of the set could pick its line as
  a victim. The way lock of the releasing tracker or comp-ack table entry
  therefore passes to the woken request until its rerun leaves s0.

A woken or replayed request wins s0 over a new one, and internal operations
(debug read, lost-flag clear, exit sweep) get at least one slot in four. An
internal operation that has seen three other operations leave s0 while it
waited stops every other operation until it leaves itself. After reset the
filter is written invalid one set per cycle, all ways in parallel, before the
first request is taken. The last init write leaves the write registers in
the cycle after the engine reports done, one cycle before the first read
can reach the macros.

Admission and credit grants. A new request of class ``c`` takes a tracker when
the free trackers, less the trackers reserved for credit grants, outnumber the
reservations of the classes above ``c`` (the floor of ``c``). Otherwise it is
answered with RETRY and counted per port and class. A credit grant is made by
the same rule, from the same pool of free trackers. Trackers that still wait
for a comp-ack are never counted, because the tracker unit frees a tracker
when its last message to the requester has gone and keeps the line pending
until the comp-ack in the hazard unit. A tracker left allocated because the
comp-ack table was full frees only on its comp-ack, a round trip to its port.

A grant reserves a number, not a tracker. The arbiter keeps a reservation
count per port and class and their total. Because a grant and a new request
are admitted only while the free trackers exceed the reservations, the free
trackers never fall below the reservations held, and a granted re-send finds
a free tracker in the cycle it reaches the slice input. The pool counts come
from registers two cycles old, less the trackers taken since, so they can
understate the free trackers but never overstate them. A granted re-send is
therefore never retried and never waits for a tracker. It waits at the slice
input for the set interlock (0 to 5 cycles behind each operation of its set
that left s0 before it, with the interlock over s1 to s5), for reruns, which
win s0 over port requests, for an overdue internal operation or sweep step,
for other granted re-sends, which win the port slot ahead of every new
request, and for an urgent request (see Starvation guard). The slice input never holds a request that waits for a tracker. A request that cannot have one is answered with RETRY in the
cycle it wins the slot.

Give-back. A re-send with ``granted`` set that the adapter answers itself (an
unmapped opcode, a caching request from outside the domain, a malformed
atomic, a silent EVICT) would otherwise keep its reservation until the port's
link next falls. Enough of them would leave an idle slice that admits no
request of a low class. The adapter therefore also sends such a re-send to
the slice its address selects, with ``give_back`` set, and takes it from its
receive buffer only when both its local answer queue and the crossbar have
room. At the slice input a give-back whose port and class hold a
reservation competes as a granted re-send. One whose port and class hold
none competes as a new request of its class, so that give-backs without a
reservation cannot hold the port slot from the other ports. When a give-back
with a reservation wins, it uses up one reservation of its port and class
like a granted re-send, but takes no tracker, launches nothing into s0 and sends nothing to
the port. The free trackers it leaves reach the pool with the used
reservation, one cycle late through the reservation total, so the pool is
understated for that cycle and never overstated. A give-back for which its
port and class hold no reservation is dropped and recorded as RESEND, with
no RETRY, since the adapter has already answered the request. The give-back
waits for no set interlock, because it opens no line. The crossbar counts
the give-backs in each of its request queues, and leaves them out of the
port's waiting requests that the register block takes for the LINK rule,
because the cluster has seen its re-send answered.

Owed give-backs. A re-send with ``granted`` set that the REQ receiver drops
because the cluster held no REQ credit (a CREDIT error) never enters the
buffer, so it cannot travel as a give-back itself. The adapter counts such
drops instead, one count per slice and class: the slice that the dropped
request's address selects and the class in its ``qos``. A drop is counted
only in a cycle in which the LINK_UP flop is set and the acknowledge is high.
In the link's first cycle the port holds no grant, because every grant of
the port was forgotten at its last fall. The offer register clears at the
end of the cycle in which the acknowledge is first low, and the counts read
as zero from the next cycle, when the LINK_UP flop is clear. The count flops
themselves clear a cycle later, which nothing can see, because they are read
through the flop. The register offers nothing while the flop is clear. Nothing is lost, because the
slice returns every reservation of the port at the fall. While a count is
nonzero, the register offers one give-back of that slice and class to the
crossbar, ahead of the buffer head, and the count falls by one when the
crossbar takes it. The register is loaded from the counts of the next cycle,
in round robin over slices and classes, so a count is never offered twice
and no count waits for more than one give-back of each other. The owed
give-back has ``granted`` and ``give_back`` set, the class in ``qos``, the
port as source, ``txn`` 0, ``size`` 0, ``amo`` SWAP, the operation
READ_SHARED and the byte address 64 times the slice number, whose line the
hash maps to that slice on both builds. The adapter answers nothing for it, since the cluster has already
been refused, and does not count it in ``CNT_REQ``, since the port's request
was never taken. At the slice it is an ordinary give-back. A count stops at
``NUM_TRK``, the most reservations a port and class can hold at one slice, so
it never wraps. A cluster that sends more re-sends without a credit than it
holds grants has the excess recorded as RESEND at the slice while its count
is below ``NUM_TRK``. A drop at a full count is recorded as CREDIT only,
unless the crossbar takes an owed give-back of the same slice and class in
that cycle, in which case the count stays full and the drop is kept. The
owed give-back is offered like a head of the buffer, so the buffer head
waits behind it. That costs one cycle when the crossbar queue of its slice
has room, and as long as that queue is full otherwise. Drops happen only
when the cluster breaks the credit rule, and only its own requests wait. The
counts take 16 counters of 7 bits per caching port on the large build (8 of
6 bits on the small).

The price is the idle time of a reservation. From the CREDIT leaving the slice
to the re-send reaching the slice input the reserved tracker does nothing.
The round trip is the crossbar response register (1 cycle), the adapter's
output register (1), the link and the port's turn-around (2 or more), the
adapter's request buffer and slice queue (2) and the crossbar queue (1), so at
least 7 cycles. Grants must therefore stay rare under streaming, and they do
when the reservations are small. The reset values
are 2, 2 and 4 trackers for classes 1, 2 and 3 (``QOS_RESERVE``), so class 0
is held back from 8 of the 64 trackers of a large slice (4 of 32 in the small
build), against 16 before.

Credit grants go by class. Class 3 is granted first, then the oldest aged
port and class, then classes 2, 1 and 0, with round robin between the ports
of one class. Class 3 is passed only by an overdue port and class (see
Aging), so its wait for a grant is the wait for a tracker beyond the
reservations already held, plus at most one grant to each overdue port and
class.

Aging. A port and class with retried requests ages from the slice-input
cycle of its oldest waiting request and starts again only when every retried
request of it has a credit grant. Once it has aged ``QOS_AGING.LIMIT`` cycles
(reset 48) it is promoted by one class, to at most class 2. It is admitted by
the floor of the class it is promoted to and takes the next grant after
class 3, the oldest aged port and class first. A grant never passes over the
oldest aged port and class when its floor does not admit it yet. Until the
free trackers admit it, no other port and class below class 3 gets a grant
and new requests below class 3 are answered with RETRY, so the trackers that
free build up to its floor. A full response path of its port does not hold
the others back, since that would leave admitted trackers idle. An aged class 0 thus takes class 1's reservation but never those
of classes 2 and 3, and an aged class 1 or 2 never takes class 3's. Other
aged ports and classes, of any class below 3, wait behind the oldest one
until the releases reach its floor, which is at most the sum of the
reservations of classes 2 and 3 above what their own floor needs (6
trackers with the reset values).

Class 3 goes first in normal operation, so a port that keeps a class 3 type
retried could take every admitted cycle that an aged lower class needs. To
bound that, a port and class that has aged twice ``QOS_AGING.LIMIT`` cycles
(255 at most) is overdue, and an overdue oldest port and class goes ahead of
class 3 at its next admitted cycle. The overdue flag is a second registered
compare of the next age beside the first, and it travels through the age tree
with the age, so the choice gains no compare. We use the age rather than a
count of admitted cycles because the age is already kept per port and class
and is never below the admitted cycles, so the bound in admitted cycles
follows, and no counter is added. Class 3 keeps its priority for as long as
the lower class took to age. An overdue port and class then waits for the
overdue ones older than itself, one grant each. The age tree
has two register stages, so the oldest aged port and class is two cycles old
when it is used. A stale choice only costs a cycle, because the grant checks
that the port and class still has retried requests and admission.

At the slice input, new requests are chosen after granted re-sends. A request
that has waited ``QOS_AGING.LIMIT`` cycles at the input promotes its class,
promoted classes go first, and then the highest class wins, with round robin
between the ports of a class.

Starvation guard. Granted re-sends and promoted higher classes can pass a
promoted request for as long as other ports keep sending them (see below), so
a request that has waited twice ``QOS_AGING.LIMIT`` cycles (255 at most)
becomes urgent. One urgent port at a time, in round robin, takes the port
slot ahead of granted re-sends and every new request. While it waits for its
set to clear, no other port request is taken, so no new op of its set
reaches the interlock. Reruns and internal operations keep their turns. Its
wait is then at most twice the limit, plus the interlock, the reruns of its
set, the internal operations and one turn of each other urgent port. We
chose twice the limit rather than the limit plus a fixed count because the
limit is the software's choice of how long a request may wait, and the
guard should scale with it (96 cycles with the reset value, which leaves
room within the 128-cycle target). The guard stops the port slot only in the
rare cycles in which an urgent request waits. The age of a request reaches the slice as its
wait at the slice input. Its wait in the adapter and the crossbar is not
seen by any slice (see Crossbar).

After its promotion, a request loses at most two turns to each other port
before that port ages again, one to a promoted request of a higher class and
one to a port ahead of it in its class's round robin. Other ops can pass it
again and again, and their number is not bounded by the ports. Reruns win s0
over every port, granted re-sends win over new requests, and a port that was
taken early in the wait can age again and promote a higher class, which then
goes first. In a hot set the woken requests of long chains take many of the
set's slots, each closing the set for the interlock, and the ports taken
early age again behind them. Without the starvation guard the wait at the
slice input would grow with these ops without bound. With it, the wait ends
at twice the limit plus the interlock, one turn of each other urgent port,
and the reruns, which still win s0 and which the arbiter checker counts one
by one in its bound.

Timing of s0. The pool counts and the first free trackers, the credit counts
and flags and the aged port and class reach the slot choice from registers.
The urgent flags are registered compares of each port's next wait, and the
urgent port is chosen a cycle ahead into a one-hot register, so the port
choice gains one two-way mux at its end and no compare.
The oldest aged port and class leaves a tree of compares over every port and
class, which is cut by a register after two of its levels. The woken request
that the tracker unit offers (``trk_arb_rerun_valid``, its index and request)
is not registered yet. The arbiter therefore keeps the set of every
tracker's request from its allocation, because a woken or replayed request
keeps its line, and it compares every tracker's set with the set in s1 and
the sweep's window from registers. Those of s1 to s5 are the arbiter's own:
the filter's pipeline moves in every cycle and passes each op's valid bit
and set on unchanged, so the arbiter shifts the valid bit and set of the op
that it sends into five registers of its own, which hold what the filter
holds in s1 to s5. No compare of the interlock reads the filter's stages,
and no path runs from them through the arbiter to its s0 op. The bound
checks compare the copy with the filter's stages in every cycle. The pipeline moves in every cycle, so s2
to s5 hold the ops that were in s1 in the four cycles before. Each tracker
keeps its s1 compares of those four cycles in a shift register, which is set
whole at its allocation. That blocks nothing that the tracker's own op, then
in s1 to s4, would not block as well. The compares against s2 to s5 then
stay off the offer's path, and there are a fifth as many of them as with a
compare per tracker and stage. The offered index then selects
one interlock flag and one set, and neither the offered request nor a
compare lies on the path from a tracker entry through the rerun choice to
the filter RAMs' read registers. That path still holds the tracker unit's
choice of the offer and the arbiter's slot choice. It closes once the
tracker unit offers the woken request from registers, held until it is
taken. Port requests, register operations and sweep steps are compared
with the copy of s1 to s5 as they arrive.
The port choice ranks every pair of ports by their grant flags, promoted
classes, classes and round-robin pointers before eligibility is known, so
eligibility only masks ports out of a fixed order. The tracker, RETRY and
block terms are worked out for every port, and the winner's one-hot flag
selects them. The slot choice's go signals are exclusive, and
the op select takes the late ones last. The port grant chooses between its
own op and that of the register operation or sweep step, whose go sets only
the valid bit, and the offered rerun chooses last.

Exit sweep. Each arbiter has one sweep engine, a set pointer that steps
through every set and sends one ``PK_SWEEP`` operation per set through s0 to
s5 under the set interlock. A port joins the sweep one cycle after the
register block raises its sweep bit with the port already masked out of the
domain, so the mask is in force in s4 before the first sweep operation gets
there. From then on the port counts ``NUM_SETS`` sweep operations, which is a
full pass from wherever the pointer stands. A second port that joins during a
pass runs its own count, so the two passes overlap and the second one ends
later. A port's done flag rises the cycle after the last operation of its
pass has left s5 with its write.

The sweep uses the slots that nothing else wants and takes at least one slot
in four. Two rules keep it from being held up by the set interlock:

* New requests and reruns wait while their set is one of the five sets ahead
  of the pointer, one for each stage that the interlock covers.
* A debug read or lost-flag clear waits while its set is the pointer's set
  or the one after it, and the sweep may take a slot that such an operation,
  once overdue, cannot use. With only the pointer's set closed, a register
  operation of the next set one cycle ahead of the sweep would hold the next
  sweep operation back for five cycles.

With these rules, consecutive sweep operations are at most four cycles apart
under any load, and the first one of a pass is at most nine cycles after the
port joins, so a pass takes about 4,100 cycles in the large build and 2,060
in the small build against the specification's 8 cycles per set.
``unit_arb_hazard`` seed 1 measured 4 cycles as the longest gap under random
traffic with register operations, with the interlock over s1 to s5.

In s4 the filter takes the swept ports (``sweep & ~domain`` of the slice
configuration, registered in s3) and, in every valid way, clears their presence bits. A way
left with no presence becomes I. Every way bank has its own write port, so
the swept ways, the corrected ways and the invalidated ways are all written in
the one s5 write, together with the set-state word when the lookup found an
error there. An entry that still named a swept port whose ``silent_evict``
policy bit is clear is an exit error, unless the set's lost flag was already
set. The filter reports the errors per port and the line of the first of them
in s5.

The victim always shares its requester's set, so the tracker keeps only its
tag, state and presence. The back-invalidation snoops every holder of the
victim, the requester included when it holds the victim line, because
otherwise the filter would lose a line that a cluster still holds. The tracker back-invalidates it in parallel with its
own memory read and writes dirty victim data from its line buffer, which is
free because memory read data never enters it.

Errors in the filter are handled without a second pass. A correctable error is
corrected in s3 and written back by the s5 write, since each way bank has its
own write port. An uncorrectable entry invalidates its way and sets the set's
sticky lost flag in the set-state word, which has its own check bits. An
uncorrectable set-state word sets the flag and resets the pseudo-LRU bits.
Hardware never clears the flag. Software does, over APB, after it has cleaned
and invalidated the caches.

Registers and power
-------------------

A port's coherence handshake lives in ``ihn_regs_port``. When the cluster
lowers its request the port leaves the domain at once, and the sweep bit rises
in the next cycle and stays up through EXITING. The acknowledge falls after
every slice has reported the sweep done and no slice has reported the port
busy for four cycles. That is 6 cycles after the last sweep operation
leaves s5 (5 after its write reaches the RAM), or 5 cycles after the last
busy tracker finishes, whichever is later,
against the specification's 16.
A link lost while the port is entering, in or leaving the domain runs the same
cleanup in the DOWN state, records PERR LINK and holds the adapter's link
request low until the sweep is done and no slice counts the port busy. The
register block sees the adapter's LINK_UP flop fall one cycle after the
acknowledge, which is the cycle in which the adapter, now in LINK_DOWN,
decides whether to raise its request again, so the hold is taken in that
cycle from the fall itself and not from the cleanup flop a cycle later. A
slice counts it busy from the allocation of each of its requests until the
tracker has sent the last response or data, while a write data beat, a
comp-ack (in a tracker or the comp-ack table), a snoop answer or snoop data
is expected from it, and while a message for it is still queued, so nothing
of the lost session reaches the next one. In the slices a fallen link also forgets the port's retried requests and
gives its credit reservations back to the pool. The arbiter gives back the
reservations of one port per cycle. A link can be down for as little as
three cycles, fewer than the turns of six ports, so a port stays dropped
until its turn has come even when its link is up again, and a request of
the new link waits at the slice input meanwhile.

Requests that no slice counts busy are reported by the adapter and the
crossbar: the adapter counts every RETRY it sends until the matching re-send
arrives, and adds its own request and local answer queues and the crossbar
messages waiting for it, and the crossbar reports a non-empty request queue of
the port. A link that falls with any of these, taken in the last cycle of the
link or the first one after it, is a LINK error. A request that the arbiter
took just before the fall shows up only as busy a few cycles later, so the
register block also takes busy seen while the lost link is still down as the
LINK error of that loss, once. A port that leaves cleanly never sees busy in
that time, because nothing of its own is in flight and no snoop targets it
outside the domain.

A port outside the domain may drop its acknowledge in the cycle after its last
COMP_ACK. That COMP_ACK is then still in the adapter's receive buffer or the
crossbar's response register, and the tracker or comp-ack table entry that
waits for it shows the port busy until the cycle after it reaches the slice.
The adapter and the crossbar therefore report, per port, whether they hold a
COMP_ACK that they have taken and not yet delivered, and the LINK check in the
cycle of the drop leaves busy out while one is held. Requests in the adapter
and the crossbar are still checked in that cycle, and busy that outlasts the
drop is still the late LINK error. A tracker that owes the port something
other than that COMP_ACK and is answered for at the drop is missed when a
COMP_ACK is held in the same cycle, because the slices report busy per port
and not per reason.

The error records add up what the slices report each cycle. Exit errors of
all slices add into the port's saturating ``EXERR`` count, and the line of the
lowest slice that reported one is kept as the first. A slice reports five
kinds of protocol error apart: COMP_ACK tag errors from the trackers and snoop
answers from the snoop engine (TAG, or SNOOPRSP for flags out of rule), each
as a port vector with every port's home tag, and the one data beat of the
beat check, the one HELD error of the decide stage in s4 and the one RESEND
error of the arbiter that a cycle can have, with their ports and messages.
The arbiter raises RESEND, registered, when the port winner it answers with
RETRY has ``granted`` set, which happens only when its port and class hold no
credit grant, and passes the request's port, ``txn`` and canonical request.
The register block turns them into five error events per slice for each
port, so a port with errors of several kinds in one cycle counts each. I/O
ports count their AR and AW handshakes in ``CNT_REQ`` and record AXI rule
breaks as PERR AXI, a read's and a write's as two events of the same cycle
when both bursts were handshaken in one cycle, the read first.

Trackers and snoops
-------------------

Each tracker runs one flow from s4 until its line is released or moved to the
comp-ack table, and every event
it waits for (memory read data, memory write response, snoop responses, write
data, comp-ack) is a bit in its entry. The tracker never has two data
transfers into its line buffer at once, so a broadcast miss in a lost set
drains its snoop data before it back-invalidates its victim.

Request store
~~~~~~~~~~~~~

A tracker's line is held once, in its entry of the pending-line CAM in
``ihn_hazard`` (``main_set_q`` and ``main_tag_q``), and its victim's tag once,
in the CAM's victim entry (``victim_tag_q``). The CAM writes the line at the
end of s0, at the edge at which the arbiter allocates the tracker, and the
victim tag at the end of s5, at the edge at which the tracker starts
(``dec_haz_victim_*_s5`` and ``dec_trk_start_s5``). The tracker reads the
victim tag only from the cycle after its start and until it hands the victim
back.

The words stay inside ``ihn_hazard``. The tracker unit presents the index of
each pick, and ``ihn_hazard`` returns the line in the same cycle from a read
by index: the rerun offer, the memory read, the memory write (own or victim
line), the victim snoop, the release and the set of a replay's recheck. The
compares that every tracker makes in parallel come back as one bit per
tracker: its set against the set whose locked ways are read, against the set
of a release and against the set of a comp-ack table release, and its line
against the released line and against the table's released line. That is
six reads (five lines of 34 bits and one set) and five vectors of 64 bits,
500 output bits in the large build. The CAM entries keep their words after a
release or a move to the comp-ack table, and a tracker index is handed out
again only after the tracker has freed, so the words a tracker reads are its
own for as long as it is allocated.

The rest of the request stays in the tracker, one word per tracker in flops,
written at allocation and never changed.

.. list-table::
   :header-rows: 1
   :widths: 30 10 60

   * - field
     - bits
     - read by
   * - ``op``
     - 4
     - the rerun request
   * - line offset (address bits 5:0)
     - 6
     - the rerun request, the write mode of an atomic
   * - ``src``
     - 3
     - every tracker in parallel (room, COMP_ACK and beat checks), the
       response and release picks
   * - ``txn``
     - 8
     - the rerun request, the response, send and forward records
   * - ``qos``
     - 2
     - the rerun request, the response record
   * - ``granted``
     - 1
     - the rerun request
   * - ``size``, ``amo``
     - 3, 4
     - the rerun request, the write mode

The word is 31 bits, so the request array is 1,984 bits in the large build
(64 trackers) and 992 bits in the small build, against 4,160 and 2,080
before. The CAM's line words are 32 bits (1,024 sets, 22 tag bits) and 33
bits (512 sets, 24 tag bits), which gives 2,048 and 1,056 bits, and its
victim tags 1,408 and 768 bits. The CAM is compared in parallel, and the
tracker also reads it by index, so each of these arrays is held to the
4,096-bit limit as well, and each is under it.

The flow state of a tracker (``ctl_q`` of ``ihn_tracker_entry``, 68 bits in
the large build) is not counted as such an array. It is each tracker's own state machine, read
whole only by that tracker's logic, and the picks select the records built
from it (send, response, snoop and memory requests), never the word. Over 64
trackers it is 4,352 bits, so a stricter reading of the limit would take it
in.

No field moves into a store behind ``ihn_ram_1r1w``. The wrapper builds an
array of 4,096 bits or less from flops in both builds, so a request store
behind it would be the same flops with one more read cycle, and every reader
above (the rerun offer to s0, the response and send picks and the forward in
the cycle of beat 0's check) would take that cycle on its path or queue its
message a cycle after the pick. Keeping the word in flops leaves every reader
as it was. No new macro model is needed.

Other units keep line copies of their own, read by index, which this change
leaves as they are: the memory interface's parked reads (``rd_line_q``,
64 x 34 bits) and write slots (``wr_line_even_q`` and ``wr_line_odd_q``,
64 x 34 bits each, read together by one index, so 4,352 bits), and the snoop
engine's pending snoops (``pend_req_q``, 64 x 48 bits). The write slots are
over the 4,096-bit limit.

A first build of this change handed the three CAM arrays to the tracker unit
whole and rebuilt every line in the tracker. It gave ``ihn_hazard`` 3,456
more output bits, and the equivalence proof of mutant m16, which partitions
each output bit on its own, was stopped at its 900 s limit with 3,309 of
5,573 partitions proved. The reads and compares above replace those outputs,
and ``ihn_hazard`` with them has 2,455 partitions. m16 was proved on this
design in 759 s of its 900 s (``make mutants``, on a machine with other
jobs), and an earlier run of the same proof at a load average of 30 to 47 on
8 cores was stopped at its limit, so the proof's time depends on the load as
much as on the partitions.

Comp-ack table
~~~~~~~~~~~~~~

A tracker frees when its last message to the requester has left it: its data
has been read out of the line or read buffer (or forwarded from R) and its
last response has entered the response queue, so only the requester's
COMP_ACK is still due. The line itself must stay pending until that COMP_ACK
arrives, because a later snoop of the line could otherwise reach the
requester ahead of the data. ``ihn_hazard`` therefore keeps such lines in a
comp-ack table of ``NUM_TRK / 4`` entries (16 in the large build, 8 in the
small build), apart from the trackers' own CAM entries.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - field
     - meaning
   * - ``valid``, ``acked``
     - the entry holds a line, and its COMP_ACK has arrived (or was taken as
       received)
   * - ``port``
     - the requester, always a caching port
   * - ``trk``
     - the tracker index that the COMP_ACK's home tag names
   * - ``set``, ``tag``
     - the line, compared in s1 like a tracker's line
   * - ``lock``, ``way``
     - the way lock that the tracker held, still in force
   * - ``linked``, ``next``
     - the wait chain behind the line, as in a tracker's entry

A table entry behaves as the head of its line in every rule of the pending
lines: a new request that matches it in s1 sleeps behind it, its locked way
is never chosen as a victim, and its release wakes the next request of the
chain and hands the way lock on to it.

**Move.** A tracker is ack-only when its flow runs, a COMP_ACK is due and
nothing else is: no snoop, memory access, send, response, write data, rerun
or replay, and any victim already handed back. An ack-only tracker requests
a release, and the release arbiter may pick it while the table shows room.
The room flag is registered and is set only when at least one entry is free
after the cycle's move and table release, and at most one move happens per
cycle, so a picked move always finds an entry. A move is signalled as a
release with ``trk_haz_release_ack`` set, together with the requester port,
the way lock and ``trk_haz_release_acked``. In that cycle ``ihn_hazard``
writes the lowest free table entry with the tracker's line, its chain (a
request that links behind the tracker in the same cycle is carried over),
the port, the way lock and the tracker index, and clears the tracker's main
entry without waking anyone. The tracker clears itself and is free from the
next cycle, together with its line-buffer and read-buffer entries. A
COMP_ACK that reaches the tracker in the cycle of its move sets
``trk_haz_release_acked``, and the entry is written as acknowledged. A move
and a tracker's ordinary release share the release arbiter, so there is at
most one of them per cycle, and a tracker's lifetime ends at either.

**Table full.** While the table shows no room, an ack-only tracker is not
moved. It stays allocated, takes its COMP_ACK itself and then releases, as
every tracker did before the table existed.

**Routing of a COMP_ACK.** The tracker index is reused at once, so a COMP_ACK
whose home tag names tracker ``n`` may belong to the line in the table or to
a new request in tracker ``n``. The table is searched first. Each port's
COMP_ACK is compared with every entry that is valid and not yet
acknowledged, on the port and the tracker index. A hit marks that entry
acknowledged. A COMP_ACK that hits no entry goes to tracker ``n``, which takes
it as before, only if it waits for a COMP_ACK and its requester is that
port. A COMP_ACK that matches neither is dropped and recorded as a TAG error
with its home tag, so a stray or duplicate COMP_ACK is recorded as before.

The search is exact only if no two COMP_ACKs of one port under one tag can be
due at once. While an unacknowledged table entry names tracker ``n``, tracker
``n`` therefore holds back every message that a COMP_ACK would answer (a
data send from the buffers, a forward from R and a GRANT), and only those.
The hold comes from ``haz_trk_ack_held``, a registered vector of the
tracker indices named by unacknowledged entries. The tracker unit's send and
response picks read it registered once more, so that it reaches neither the
send nor the write mode in the cycle it changes. It rises two cycles after a
move, and a reused index cannot have a send or a GRANT that soon, so the
later copy only holds such a message one cycle longer after the COMP_ACK.
The forward check reads it unregistered. Without it, a requester that
received the new GRANT of tracker ``n`` (on RSP) before the old line's data
(on DAT) could acknowledge the GRANT first, and the old line would be
released while its data was still on the way. The hold lasts at most one
COMP_ACK round trip of the old line, and it arises only when the index is
handed out again before that COMP_ACK is in. The table then holds at most
one unacknowledged entry per tracker index.

**Release.** Acknowledged entries release one per cycle, picked in round
robin, in the same cycle as any release of a tracker or victim. A release
clears the entry and wakes the next request of its chain with the registered
wake vector, and a request that links behind the entry in the cycle of its
release is woken directly, as for a tracker. ``ihn_hazard`` also registers
the release (``haz_trk_ack_rel_valid``, with the set, the tag and the way
lock) for the tracker unit. The entry's way is locked for the mask stage up
to the cycle of the release, and the register keeps it locked for the mask
stage in the next cycle, in which the woken request takes the lock over, as
after a tracker's release. The register also counts as a release in the set
for requests that wait to replay. Because it comes one cycle after the
release, the replay window of table releases is one cycle later, like the
lock it follows. A move is not a release in the set, because the way stays
locked in the table.

**Victims and locks.** A tracker moves only after its victim has been handed
back, so the table never holds a victim and the victim chains are not
changed. A victim chosen in s3 can never be a line of the table, because the
entry keeps the line's way locked until its release.

**Link loss and exit.** An entry whose port's link is down is marked
acknowledged in the next cycle, as a tracker takes a lost requester's
COMP_ACK as received. An unacknowledged entry counts its port busy
(``haz_trk_busy``, merged into the slice's busy vector by the tracker unit),
so a port that exits or restarts its link is held until its pending
COMP_ACKs are in, exactly as when the trackers held them.

Registered offers. The tracker unit offers one victim back-invalidation to
the snoop engine from a register that holds the tracker index and the
message. The next one is picked in round robin from a registered copy of the
trackers' ready flags, leaving out the one on offer, and is loaded when the
offer is taken or empty, so a back-invalidation reaches the snoop engine two
cycles after it is ready. A tracker whose back-invalidation is ready keeps it
ready until it is taken. The rerun offer to s0 is still picked in the cycle
it is offered, from the trackers' rerun flags, and held until taken. A
registered rerun offer, loaded with the next pick in the cycle the current
one is taken, changed the order of the reruns enough that ``slice_flows``
seed 1 failed the arbiter checker's admission bound in its hot-set phase
(see the known issues), so it is not merged. The free vector given to the
arbiter is the trackers' valid flops.

The send to the data path is picked a cycle ahead into a register that
holds the tracker index, and the data path's send ready reaches only that
pick. An offer goes out while its tracker still wants the send, and its
record is read from the tracker by the registered index, because a link loss
can take the snoop data away between the pick and the offer. The pick leaves
out the port of the send on offer, since that send may fill the port's
queue, so every offer finds room and is taken in its cycle. A port thus gets
at most one send every other cycle. Its queue empties no faster, because an
engine takes a port's next line only after both beats of the last one are
read, and a send leaves one cycle after it is ready.

The memory read is picked by the grouped search of ``ihn_rr_pick``, in the
same round-robin order as the other picks, because its index reads the line
out of the pending-line CAM on the way into the memory interface's AR queue
in the same cycle.

The snoop engine takes a tracker index, a canonical snoop and a target vector,
registers the snoops to every target in one cycle and collects the answers
against the expected vector. Its queue heads feed the crossbar's snoop merge,
which has no register, and the adapter registers the snoop after its snoop
map, so a snoop is valid at the port one cycle after it leaves the slice. It hands the tracker a summary (ports that had
the line, ports that kept it, data, dirty) when the last answer is in, with
the ports that answered with data. Snoop data goes to the tracker's line
buffer and is forwarded from there.

Write unique (``FLOW_WRITE``). The decide stage sends SNP_INVALID to the other
holders, or SNP_UNIQUE for a partial write to an owned or lost line, and
writes the entry I on a hit. The tracker queues GO once every snoop has
answered and any snoop data is in the line buffer, and the write mode leaves
for the data path in the same cycle: merge when dirty snoop data is in the
buffer, plain otherwise. The memory write starts after both write beats are in
the buffer, and COMP follows its write response. Dirty snoop data is never
written on its own here, because the merged line carries it.

Atomic (``FLOW_ATOMIC``). The old line is gathered as for a read (SNP_INVALID
with a parallel memory read, or SNP_UNIQUE and a read only if no data came)
and sent to the requester with grant I. GO waits until both beats of that send
have left, because the data path then computes the new value in place in the
line buffer. The write mode names the source of the old line (read buffer or
line buffer) and asks for a full-line write when the old line came dirty from
a snoop. The memory write, COMP and the release follow as for a write, and
the line is released only after COMP_ACK as well.

Maintenance (``FLOW_MAINT``). CLEAN_SHARED snoops an owner with SNP_CLEAN and
writes nothing to the filter. CLEAN_INVALID and MAKE_INVALID snoop every other
holder with SNP_UNIQUE or SNP_INVALID and write the entry I. Dirty snoop data
is written to memory, and COMP waits for its write response, or, without a
write, for the last snoop answer and any clean data beats.

Self-owned read once. A READ_ONCE whose entry is UC or UD and names the
requester alone among the ports of the domain sends SNP_CLEAN to the requester
itself, and the read flow then reads memory only if no data came. It is the
one case where the requester is snooped.

Exit errors on lookups. The decide stage compares every hit entry and every
victim with the domain. A bit of a port outside the domain whose clean
evictions reach the filter is counted in the slice status with the line, one
per entry and port. Every filter write is masked with the domain, so the bit
is dropped whether or not the port is silent.

Forced completion. When a port's link goes down, the snoop engine marks every
answer it still expects from that port as received without data. A tracker
whose snoop data was owed by ports that are all down gives it up, and a read
or atomic then reads memory. A tracker whose requester is down takes its
acknowledge as received and its write data as cancelled. A write-back then
completes without a write, and a write or atomic writes only the dirty snoop
data already in its buffer. Write data whose last beat lands in the tracker
in the first cycle of the loss is whole, and its write goes on with one COMP
after the write response. Messages to the port are still sent, and the port
adapter drops them. The comp-ack table does the same for its entries.
``busy`` covers snoop answers, snoop data owed by a port, and write data and
acknowledges still due from the requester, in a tracker or in the table.

Inbound beat check. Before the data path writes a beat into the line buffer,
the trackers judge it from its tracker, kind, beat index and source port.
Snoop data is taken only from a port that was snooped and may still owe
data, write data only from the requester after GO, and each beat only while
its index is open (below). Other beats are dropped and reported as tag
errors, with three exceptions. A beat reaches the check four cycles after it
enters the slice, and the adapter and crossbar drop a port's beats from the
first cycle its link is down, so a beat of a caching port whose link was down
in the cycle of its check or any of the four before was sent in a lost
session. The tracker unit keeps that history of the link state and drops such
a beat without a tag error, whatever the tracker still expects. I/O ports
have no link and are never in this case. The beats of data after SNP_INVALID
are sunk by the snoop engine, from a target that has not answered or that
answered with data, until the tracker's next snoop, so they are dropped
without a tag error and the answer is recorded as SNOOPRSP. A snoop beat that
is owed but finds its index closed is dropped without a tag error as well. The check also
names the place that a taken beat is written to (below).

Snoop data landing. Snoop data may reach the slice before its answer, and in
a lost-set broadcast every port of the domain is a target, so a beat can
come from a port that then answers without data. Such a port breaks the
protocol, but its beat must not cost the owner's line, because the home
cannot tell the two apart until they answer. Each beat index therefore has
two places in the line buffer, the tracker's own entry and the matching
entry of its spare line. Per index the entry keeps a place bit and two
claims, the kept beat in the place that the bit names and a second beat in
the other place. Each claim holds the source port, a landed flag and a dirty
flag. The entry also collects the ports that answer its snoop with data
while the snoop is out. The tracker unit decodes those answers from the
response channel beside the COMP_ACKs, and registers the answers without
data, which reach the entries a cycle later.

* A beat that passes the check claims its index and records its port. It
  lands a cycle later, when the data path writes it, and its own dirty flag
  replaces the one of the beat before it in that place.
* The check gives the beat its place, and the claim is made on the claims
  as they stand after that cycle's forgets, promotions and the snoop's end.
  A beat checked in the cycle in which its index loses its kept beat, with
  no second beat to promote, becomes the kept beat in the place that it was
  given, and the place bit is set to that place.
* The first beat of an index is the kept beat. A later beat of the same port
  replaces its own claim in the same place. A beat of another port becomes
  the second beat, in the other place, so that neither copy is written over
  while neither port has answered.
* A beat of a third port, while both places hold beats of two other ports
  that have not answered, replaces the second beat. Only one target may
  send data, so two of the three ports have broken the protocol. The
  owner's beat then survives if it came first or last, and the home
  tolerates one such port per snoop in any order.
* An index is closed once either of its beats comes from a port that has
  answered with data, and a write beat closes its index when it is claimed.
* In the cycle after a port answers without data, and while its link is
  down, the entry forgets that port's beats, unless the port has already
  answered with data (a repeated answer must not cost the owner's beats).
  If the kept beat goes and the second stays, the second becomes the kept
  beat and the place bit flips. The snoop engine already refuses the port's
  later beats in the cycle of the answer, and a snoop ends no earlier than
  the cycle after its last answer.
* When the snoop ends with data, the kept beat stays if its port answered
  with data, and otherwise a second beat of such a port becomes the kept
  beat. Every other claim is dropped.
* Dirty snoop data goes to memory once the line is whole and both kept beats
  come from ports that answered with data, which may be before the last
  answer is in. Its dirty flags are then cleared, so it is written once.

A beat of a port that then answers without data is forgotten without an error,
because it could not be judged when it came. A later beat of that port is
refused by the check and recorded as a TAG error. The place bits go to the
data path, which reads every beat of the line from its kept place (sends,
memory writes and the old beat of a merge or an atomic). Write data is written
to the kept place as well, plain beats and atomic results included, except the
first write beat of a merge or a full-line atomic (below). Claims are empty
after GO, so a write beat's claim leaves the place bit as it is. The bits are
cleared when the flow starts and kept across GO, because the write data is
merged over the kept beats. Because the dirty flag is kept per beat and per
claim, a forgotten dirty beat leaves no dirty line behind.

Data path and memory interface
------------------------------

Tracker ``n`` of a slice owns entries ``2n`` and ``2n+1`` of two RAMs: the
line buffer, written only by inbound data (snoop data and write data), and the
read buffer, written only by memory read data. It also owns a spare line of
the line buffer, entries ``2n`` and ``2n+1`` after the entries of every
tracker, which doubles the line buffer to 256 entries in the large build and
128 in the small one. Each beat index has one byte mask in flops, written by
every beat of that index in either place, which becomes the strobes of its
memory write. A snoop beat sets every bit of the mask whatever its
``byte_en``, because snoop data is always a whole line and a beat in the
other place must not narrow the strobes of the kept beat. Memory read
data either goes straight to the requester (below) or has a place in the read
buffer, so ``hn_mem_r_ready`` never falls after reset and a slow port never
holds R for the other ports.

Inbound beats cannot be stalled, so every beat takes the same five-stage
pipeline and is written in its last stage. That keeps the line buffer's one
write port free of conflicts.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - stage
     - work
   * - i0
     - beat registered from the crossbar, the tracker's write mode looked up,
       the old beat of a merge or an atomic read from the line or read buffer
   * - i1
     - merge by byte enables, or the operand and old beat handed to the ALU
   * - i2, i3
     - ALU stages. In i3 the beat is offered to the trackers
       (``dp_trk_dat_check``), which answer in the same cycle
   * - i4
     - line-buffer write and byte mask, then the ``dp_trk_dat`` event
       (nothing of this for a refused beat)

A beat is checked in the cycle in which the beat ahead of it reports its
event, so the tracker's answer must already count that event. Otherwise a
duplicate beat right behind its first copy would be taken.

The event carries the beat's tracker slot twice, as the index and as a
one-hot (``dp_trk_dat_hit``) that is decoded from the index in i3 and
registered beside the beat. Every tracker entry, and each held-beat and
byte-mask register of i4, reads its own bit, because comparing the index in
each of them would put the index's fan-out to every tracker on the path into
the trackers' state. The check in i3 still selects the tracker by its index.

Inbound reads win the RAM read ports, so a send or a memory write waits a
cycle when they collide. A read in i0 cannot see the writes of the four beats
ahead of it. A merge therefore takes the write of i4 and the write just done
in i1, and the later ones in i2 and i3 (only the bytes not in its write data
are replaced). An atomic takes its old word in i1, so only the i4 and
just-done writes are forwarded to it, and not those of the two beats in i2
and i3. No request can bring a write of the operand's entry that close. Only
the tracker's own beats write its entries, and the operand is write data,
which is taken only after GO. An atomic's GO waits until every snoop has
answered, any snoop data is written and both beats of the old line have left,
and snoop data is refused after GO. The other beat of the write data has
another entry and is never written. A duplicate of the operand beat would
read the old word without the first copy's result, but the trackers refuse
it in i3, so it is never written. The inbound checker asserts that no operand
beat that reaches i4 followed a write of its entry by the beat one or two
ahead.

The tracker sends each write mode (``trk_dp_wr_cfg``) no later than its GO:

- Plain. Beats are written as they come, and their byte enables become the
  strobes. Snoop data is always plain, with every strobe set.
- Merge. The write data is merged over the dirty line already in the line
  buffer, and the strobes are all ones.
- Atomic. The operand beat is run through the ALU with the old line from the
  read buffer or the line buffer, and the result is written into the line
  buffer. The other beat of the write data is never written. With a full-line
  write both beats are strobed whole, which needs the old line in the line
  buffer. Otherwise only the operand's bytes are strobed. Both beats report
  their event from i4, so a memory write started after both events reads the
  result.

A merge or a full-line atomic writes over dirty snoop data, which memory still
needs if the requester's link is lost before its second write beat. The first
write beat to reach i4 is therefore written to the place of its index that
does not hold the kept snoop beat, and the second one over its kept beat.
Per tracker, flops record which write beats have been written and which beat
sits in the other place. Once both are in, every read of that beat (memory
write or send) is taken from the other place, and before that from the kept
place, which still holds the snooped beat.
The next write mode or snoop beat of the tracker clears the record. The
forwarding into i1, i2 and i3 compares the tracker and beat index, whichever
place the write used, so neither the record nor the place bits are looked up
on the path into the ALU. A write to the other place can only meet a later
beat of the same index if that beat is a duplicate.

Bytes of a memory write beat whose strobe is low are driven as zero.

The ALU takes one operation per cycle, with its result three cycles after its
operands. Stage 1 selects the operand's 64-bit word and, for a 32-bit operand,
its half, moved to the low half with the sign extended for MIN and MAX. Stage
2 forms the sum of each 16-bit chunk for both carries in, and compares each
chunk on its own (signed in the top chunk for MIN and MAX). Stage 3 passes the
carry along the four chunks by selecting their sums, combines the compares
from the top chunk down and selects the result. No stage holds an add wider
than 16 bits. With 32-bit adds in stage 2 the small build's synthesis
estimate missed the clock by 243 ps.

Each slice has an outbound data queue of four beats per port, fed by tracker
send commands from either RAM and by direct forwarding. The crossbar serves
each port's outbound DAT link from the heads of the slices' queues.

Direct forwarding. A line of memory read data goes from R straight into the
requester's outbound queue when the tracker would send it at once. Each
tracker raises a forward flag while it runs a read (``FLOW_READ``) whose
memory read is out, whose send is still to do, with no own snoop outstanding
and no snoop data in the line buffer. The grant is fixed at the start, so the
send record is complete by then. The memory interface registers each R beat
at its edge (stage r0) and once more (stage r1). A line is forwarded when, in
the cycle its beat 0 is in r1:

- the beat's tracker raises the forward flag,
- beat 1 of the same ID is in r0 in that cycle, and both beats are OKAY,
- the send queue of the requester's port is empty, no engine is filling its
  outbound queue, and the queue has room for both beats.

Beat 0 is pushed in that cycle and beat 1 in the next, the port is kept from
the engines until beat 1 is in, and neither beat is written to the read
buffer. With beat 1 the tracker sees its read done and its send done in the
same cycle (``dp_trk_fwd_done_valid``), and it then waits for COMP_ACK as
after a send from the buffer. Every other line takes the read buffer and the
tracker's send as before, so R is still taken in every cycle. The rules
behind the check:

- The line is decided whole at beat 0, so its two beats never take different
  paths and reach the port in order and back to back. Every data beat carries
  the error flag, and both R responses are known at beat 0.
- Room for both beats is taken in the check cycle, and nothing else pushes
  into that queue until beat 1 is in, so the queue cannot fill between the
  check and the write.
- A line passes only an empty send queue, so a forward never overtakes or
  starves the lines queued for the same port.
- An atomic keeps its old line in the read buffer for the ALU, and a read
  whose snoop may still bring data or whose invalidations are still out waits
  for them, so neither forwards.

A link that goes down changes nothing here. The beats are sent, and the port
adapter drops them, as it does for a send from the buffer. An unloaded miss
has beat 1 in its outbound queue 3 cycles after the R handshake of beat 0,
against 7 cycles through the read buffer (cycle counts of the RTL, not a
measurement).

The memory interface issues reads straight from s4 and takes writes from the
trackers. The tracker index is the AXI ID, so reads of different trackers may
return in any order. A tracker has at most two writes out, answered in order,
so the interface keeps two line addresses per tracker and reports an error on
B with its line. An error on B in the cycle of one on R is reported with it as
a second error of that cycle, and the slice's record sets ``OVERFLOW``.

Every AXI channel is registered at the edge of the interface, so that no
input of the memory port reaches logic beyond one flop:

- AR leaves a two-entry queue that is itself the output register. A read
  goes into it in the cycle the AR register took it before, and the queue's
  room comes from its own count, so ``mem_hn_ar_ready`` reaches only the
  queue's pointers and never the pending reads.
- A read that finds the queue full, or meets another read or a pending one,
  waits as its tracker's pending bit. The pending bits are picked in round
  robin, and the mask of trackers after the last one taken is decoded when a
  pick loads and kept in flops, so the pick runs from flops to flops. The
  pending bits load on a new read or on the pick's load, not on a reduction
  of the one-hot grant.
- AW and W leave their queues, whose room also comes from their counts.
- R is registered in r0 and r1 (above), and B once, so the trackers see a
  write done, and the error record its line, a cycle after the B handshake.
- The address handshakes reach the traffic counters a cycle late.

For the error record, each tracker keeps the lines of its two writes in
flight in two slots used in turn. A write's line is written into its slot a
cycle after the tracker's request, so the write pick does not reach the slots
of every tracker in the same cycle. The write's B comes at least three cycles
after the request, so the slot is always written before it is read.

Crossbar
--------

The caching-port adapter keeps the requests of its link in one buffer in
arrival order, as deep as the link's 8 request credits, and offers its head
to the crossbar. Its receivers take and check messages from the first cycle
of the link, the one in which the request and the acknowledge are both high,
a cycle before the adapter's LINK_UP flop is set. Both sides start with no
credit, so a message in that cycle is a CREDIT error and is dropped, while the
credit pulses of that cycle are counted. A head whose crossbar queue is full holds back the requests
behind it, whatever their class. One queue per slice in the adapter, each as
deep as the credits, with the head chosen by class and then age among the
heads whose crossbar queue has room, was built and measured and is not
kept (see the verification plan's known issues). A
slice queue held behind a busy set or a starved lower-class head took all 8
credits of the link in turn, so the port stalled as before, and with more of
its requests queued inside the block.

Each port has one request queue per slice in the crossbar, two entries deep,
and a request enters the queue of the slice that its address hash names. The
head of every queue is offered to its slice from the cycle after it enters,
so a request that waits for a busy slice never holds back the same port's
requests to the other slices once they are in the crossbar. Requests of one
port to one slice keep their order, and the order between slices is free. The
port sees ready when the queue of its request's slice has room, so a port
may offer another request in the next cycle in place of one that was not
taken (the adapter puts an owed give-back ahead of a waiting head), and the
crossbar keeps no state of an offer that it did not take. The I/O
bridge keeps its own request queue in order,
and a request that waits there for a busy slice can hold back the bridge's
requests to other slices.

Inbound responses go to the slice named in their home tag through one
register per port.

Inbound data beats take the same shape as requests. Each port has one data
queue per slice in the crossbar, two beats deep (one line), and a beat enters
the queue of the slice that its home tag names. The port sees ready when the
queue of its head beat's slice has room, and that room is a register, so a
beat for a busy slice holds back the port's later beats only while its own
queue is full. Each slice merges the heads of its queues in round robin into
one register and takes one beat per cycle from it, so a beat reaches its
slice two cycles after it leaves the port when its slice is idle, one cycle
later than a single merge of the port heads. We accept that cycle because a
merge of the port heads leaves a slice idle while the beat it needs waits
behind another slice's beat in the port's receive buffer. The queues hold
64 beats of about 300 bits in the large build (16 in the small one), all in
flops.

* Beats of one port to one slice keep their order, so the two beats of a
  line arrive in order. Beats of one port to different slices, and beats of
  different ports to one slice, may pass each other, because every beat
  carries its home tag and the port it came from.
* Slices sink every inbound beat, so a queue waits only for its turn at its
  slice's merge, and every head is taken within one turn of the ports.
* While a caching port's link is down its data queues are emptied and
  nothing enters them, as with the adapter's receive buffer, because a
  tracker gives up the data of a lost port and a beat of the lost session
  must not reach the tracker's next transaction.
* The adapter returns a DAT credit when a beat leaves its receive buffer for
  the crossbar, as before. The crossbar queues are not covered by credits,
  since the crossbar takes a beat only into a queue with room.

Outbound snoops, responses and data of each
port are merged from the slices in round robin, and the two beats of a line
from one slice go out back to back. Responses and data are registered in the
crossbar. Snoops are not, because the snoop queues of the slices are
registers already and the adapter registers the snoop again.

I/O bridge
----------

Each I/O port has an ``ihn_iobridge``, which holds a read side
(``ihn_iobridge_rd``), a write side (``ihn_iobridge_wr``), the store of
retried line requests and the request queue to the crossbar. The burst
arithmetic is in ``ihn_io_pkg``. A line request carries the bridge's port as
``src`` and a transaction ID that names its buffer entry: bit 7 clear and a
reorder slot (bits 6:0) for reads, bit 7 set and a write entry (bits 5:0) for
writes. Every response
and data beat from the slices is taken in the cycle it arrives.

Read side:

* AR is registered at the port in a two-entry edge queue. The head of the
  queue takes one of 16 burst entries and joins the split queue. Bursts that
  break the AXI rules leave the split queue unsplit and are answered with
  SLVERR beats only. Such a burst counts as split once it has left the split
  queue, and it is answered only after that. If it were answered earlier, its
  entry could be freed and taken by a new burst while the old entry number
  still waited in the queue, and the new burst would be split twice.
* A register counts the bursts accepted and not yet answered, each from its
  AR handshake to the R handshake of its last beat, and its next value is
  compared with 16 into a second register. ``ARREADY`` is low while that
  flag is set, so the bridge never holds more than 16 read bursts, and the
  port's ready depends on flops only. The read slots do not hold ``ARREADY``
  low. A burst whose lines find no free slot waits in the split queue.
* The splitter fetches the head burst from its entry into a fetch register,
  loads it into the split registers with its line count, and then takes one
  line per cycle into a free slot picked a cycle ahead. The fetch holds the
  next burst while one is split, so bursts follow each other without a gap.
  There are 128 reorder slots (two RAM entries, one per beat). The slots of
  one burst are chained in split order, and the last line of a wrap points
  back at the first. The splitter never waits for a line's issue.
* A FIXED burst makes one line request, and every beat of the burst is read
  from that line's slot. No beat of a FIXED burst leaves its line, so the
  slot is kept to the last beat, as the first slot of a wrap is. All beats of the burst return the same data, which a
  master cannot tell from beats that read the location one after another with
  no write between them.
* The issue logic (``ihn_iobridge_issue``) sends the lines as READ_ONCE. A
  line whose ID and line match a slot that has not yet got both beats waits
  in its own slot for that one. Every other slot that is ready may go, picked
  in round robin from the ready slots of the cycle before into a one-entry
  issue stage.
* The R engine serves one burst at a time and interleaves bursts of
  different IDs at line boundaries. It starts the oldest burst that is the
  oldest of its ID and whose next line is in. That burst is picked a cycle
  ahead, and the done flag of the current line and the slot of the next line
  are kept in registers, so the R handshake needs no slot lookup. A burst
  still being split starts only when no older burst is left, because its
  later lines may need the slots that older bursts hold. The burst returns
  one beat per cycle through a three-entry output queue, each beat once both
  beats of its line are in, and frees a slot when its beats leave the line.
  The first slot of a wrap is kept to the last beat.
* When the active burst reaches a line that is not in yet, and a fully split
  burst of another ID can go, the active burst parks. Its next beat address,
  beats left and current slot are written back to its burst entry, it keeps
  all its slots, and R goes to the held pick if that has been a fully split
  burst of another ID since the cycle before, or else to a new pick two
  cycles later. A parked burst stays
  the oldest of its ID, so no later burst of that ID starts before it ends,
  and it is picked again like any other burst once its line is in. The hint
  that another ID can go is registered, so a park depends on flops only. A
  line is never left half sent, because its done flag only rises, except the
  first line of a WRAP burst that starts inside it, whose part before the
  wrap and part after it may be split by a park, as the interface allows. A
  burst that breaks the rules never parks.

Write side:

* An accepted AW takes one of eight burst entries, which remember the ID and
  the order of acceptance, and joins a two-entry queue that the walker
  follows. Bursts that break the rules and exclusive writes have their beats
  taken and dropped.
* The walker follows the head burst beat by beat and merges each beat's
  strobed bytes into a line register. The line closes on the beat that leaves
  it or on the last beat. Every beat of a FIXED burst stays in one line, so
  its beats are merged in beat order, a later beat's strobed bytes replacing
  an earlier one's, and the burst makes one line request on its last beat.
  A closed line with a strobe set takes one of 64 entries and one of 64 data
  slots (one RAM per beat, with the beat's byte enables beside its data,
  written whole in one cycle). Each entry has the slot of its own index, so
  a line that waits behind a write of its line holds no slot that another
  line needs. A wrap that starts inside a line holds that
  line aside until its last beat. WREADY waits for a free slot and entry
  only on a beat that closes a line.
* A closed line is written into its entry and data slot in the cycle after
  its last beat (the close stage). Its address, class and kind wait in close
  registers, and its data stays in the line register, which the next beat
  does not read because it starts a new line. The close stage adds one cycle
  between the last W beat of a line and its write request. The burst's line
  count and the flag that all its beats are in are both updated in the close
  stage, so B never finds a burst complete before its last line is counted.
* The entry of the next closed line is picked a cycle ahead from the free
  entries and held in flops. The close stage takes the held entry and loads
  the next pick, which leaves the held entry out.
* A counter of free entries sets a room flag one cycle ahead, and WREADY on a
  closing beat reads that flag. A closing beat needs one free entry, or two
  while the close stage takes the held one, so the 64 entries still all fill
  and W keeps one beat per cycle.
* The walker finds the end of a line from the low six address bits of the
  beat and its size: a beat closes its line when its aligned offset plus its
  size reaches the line end (INCR, and WRAP when the wrap spans more than one
  line), or on the last beat. Because a burst that keeps the rules stays in
  its 4 KiB page, the walker steps only the page offset, and the line held
  aside for a wrap is matched on its three low line address bits.
* The issue logic sends the entries as WRITE_FULL or WRITE_PARTIAL. An entry
  waits in place while an older entry of the same line is in flight, so the
  bridge never has two writes to one line in flight and writes of one line
  keep AW order. Other entries pass it.
* GO queues the entry with its home tag. The sender reads beat 0 and beat 1
  from the data RAMs on consecutive cycles and frees the slot after beat 1.
  The beats go out as WRITE_DATA with ``dirty`` set and the strobes as byte
  enables. COMP or ERR frees the entry and counts down the burst's lines.
* B goes out for a burst whose beats are all in and whose lines have all
  completed, once no older burst of the same ID is left, so B of one ID keeps
  AW order while other IDs pass.

Both sides share ``ihn_iobridge_issue``. Each slot or entry has a key (ID and
line for reads, line for writes) and a tail flag that marks the latest slot
of its key. A slot is compared with every other slot one cycle after it is
taken (for writes, one cycle after the close stage), and slots are compared
in the order they are taken, so the compare finds at most one tail. The new
slot then waits for that tail, if it is not yet done, and becomes the tail
itself. A waiting slot watches only its blocker's done flag, and no wide
compare sits in the cycle of the split or of the issue. The ready slots are
picked in round robin by ``ihn_rr_pick``, the grouped search that the memory
interface also uses for its pending reads. On the write side every input of
the issue logic comes from flops. With no other line waiting, a write
request is valid in the fifth cycle after its line's last W beat: the close
stage, the compare, the ready register, then the pick into the issue stage.

The 128 reorder slots and the 64 write entries each hold a line for about
130 cycles at a memory latency of 100 cycles. The read side is therefore
sized for one 32-byte beat per cycle (a line every two cycles), which needs
about 65 lines in flight. The measured rate is lower (see the known issues).
Writes need a line's entry and slot only from the beat that closes it, and
the slot is free again once the line's data has gone out after GO.

RETRY marks the transaction and records its slice and class. Each CREDIT
counts up its slice and class, and a marked transaction whose count is not
zero is re-sent with ``granted`` set, ahead of new lines. The re-send is
picked one cycle ahead among the 192 transactions, leaving out the one being
sent, and a picked transaction whose count has fallen to zero meanwhile waits
for the next pick. New reads and writes
take turns. The bridge reports AR and AW handshakes on ``io_regs_status``
one cycle later. Each side keeps a register of the rule fields of its last
handshaken AR or AW, judges the rules on it in the next cycle and reports a
rule break two cycles after the handshake, so no AR or AW input reaches the
status register and a read and a write of one cycle arrive together.

The bridge was synthesized alone for the small build at 1,739 ps, one
synthesis per part (``make synth-netlist-small TOP=<part>
SYNTH_DIR=build/synth_<part>``, slow corner, with the SDC's 30 % budgets on
the part's ports). The parts do not add up exactly, because each is
optimized on its own.

.. list-table::
   :header-rows: 1
   :widths: 40 30 15 15

   * - part
     - top
     - cells
     - flops
   * - whole bridge, 18 macros
     - ``ihn_iobridge``
     - 128,688
     - 21,256
   * - read side, with its issue logic, 8 macros
     - ``ihn_iobridge_rd``
     - 79,073
     - 12,819
   * - write side, with its issue logic, 10 macros
     - ``ihn_iobridge_wr``
     - 39,698
     - 7,476
   * - write issue logic (64 entries)
     - ``ihn_iobridge_issue``
     - 10,711
     - 816

The whole bridge less its two sides, about 10,400 cells, is the store of
retried requests with its re-send pick and the request queue. By the
synthesis tool's own rough count, 16 % of the read side's gates are the
release of waiting slots in its issue logic (each of the 128 slots selects
its blocker's done flag from 128), 11 % are the slots' line registers and
5 % the key compares. The split queue is a 16-entry queue of 4-bit burst
numbers and was not synthesized apart. The 128 read slots stay, because
the throughput case holds 16 bursts of eight lines in flight, which is 128
lines, and a burst takes 267 cycles on average from AR to its last R beat
(``tb_top_io_ids``). Fewer slots would cap R below what the burst limit
allows.

The write issue logic used to miss the clock by up to 389 ps (write side
alone), because the search of the free entries and the beat that closed a
line reached its registers in one cycle. The close stage, the entry picked a
cycle ahead, the room flag and the line-end test from the low address bits
take those paths apart, at the cost of one cycle on each write request. The
write side alone now meets the clock with 70.9 ps to spare. The whole bridge,
synthesized with the close stage and before R interleaving, misses it by
63.0 ps on 4 endpoints, 3 of them the read side's R start pick
(``next_idx_q``) and one the re-send pick, and the synthesis tool's estimate
of its layout meets the clock with 6 ps to spare. The read side alone with R
interleaving has a worst setup slack of 35 ps by ideal clocks, on the R
engine's pick of the next burst, and 23 ps by the estimate of the layout.
Parking added about 1,900 cells and 470 flops to it, most of them the
position and slot of every burst entry. The table's figures of the read
side are those with R interleaving.

RAMs
----

Every RAM sits behind ``ihn_ram_1r1w``, one read and one write port. In the
ASAP7 flow an array larger than 4,096 bits is tiled from the platform's
register-file macros, with the tiling of least area. The wrapper can register
its read inputs and its write inputs, once per row of tiles, and its read
data after the row select. The filter's way banks and set-state RAM use all
three, so their read data is in the read data register three cycles after
the read is presented and their write lands one cycle after it is presented.
The buffers use none of them. The tile counts below
follow from that rule. They are not a layout result.

.. list-table::
   :header-rows: 1
   :widths: 28 18 18 18 18

   * - RAM, per slice
     - large build
     - macros
     - small build
     - macros
   * - filter way bank (16 per slice), 32 data and 7 check bits
     - 1,024 x 39
     - 8 x 128x64
     - 512 x 39
     - 4 x 128x64
   * - set state, 15 pseudo-LRU bits, lost flag, 6 check bits
     - 1,024 x 22
     - 8 x 128x64
     - 512 x 22
     - 4 x 128x64
   * - line buffer
     - 256 x 256
     - 8 x 128x64
     - 128 x 256
     - 4 x 128x64
   * - read buffer
     - 128 x 256
     - 4 x 128x64
     - 64 x 256
     - 4 x 64x64

That is 148 macros per slice and 592 in the large build, 76 per slice and 152
in the small build. Each I/O bridge adds a read data RAM of 256 x 256 (8
macros of 128x64) and two write data RAMs of 64 x 288, one per beat with
its byte enables beside the data (5 macros of 64x64 each). The way banks use 39 of every 64 macro bits. The large
build's entry is a 22-bit tag, two state bits and six presence bits, padded to
32 bits for the (39,32) code. Trackers, the CAM, byte masks, outbound queues
and the tables are flops.

Budgets
-------

The clock target is 575 MHz (1.739 ns) on ASAP7. The paths below are the
design's cycle counts, and the results are those of ``make test`` (the tests
are named in the verification plan).

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - target
     - path
     - result
   * - unloaded miss, slice accept to AR valid, at most 6 cycles
     - accept and s0 (cycle 0), s1 (1), s2 (2), s3 (3), s4 launch (4),
       memory interface AR queue, which is the output register, AR valid (5).
       The edge registers of the memory interface add no cycle here
     - 5 cycles (``slice_flows``, ``tb_top_latency``)
   * - owned read, slice accept to snoop, at most 6 cycles
     - s0 (0) to s4 launch (4), snoop engine register (5), crossbar merge
       and adapter output register, SNP valid (6)
     - 5 cycles to the slice output (``slice_flows``), 6 at the port
       (``tb_top_latency``)
   * - streaming reads from four ports at 90% of AXI read bandwidth
     - 0.45 lines per cycle per slice are needed, 64 trackers held about 120
       cycles give 0.53, and one lookup per cycle per slice
     - missed, 87.5 % on the final design (``tb_top_streaming``, seed 1)
   * - highest class waits at most 32 cycles for a tracker, every request at
       most 128
     - grants backed by free trackers, class 3 granted first, aging by one
       class with the oldest first, trackers freed at their last message,
       inbound data queued per port and slice, load held at 256
       transactions in flight (budget below)
     - missed. From the first send at the port to the allocation of the
       tracker, highest class 79, 113 and 107 cycles, overall 179, 251 and
       239 cycles on seeds 1 to 3 on the final design (``tb_top_saturation``)
   * - 575 MHz at the slow and fast corners
     - RAM address and write word registered per row of tiles, macro read at
       the end of s1, its data out and row select in s2, SECDED and compare
       in s3
     - missed at synthesis after two attempts, slow corner only: worst
       setup slack -243 ps on the large build, in the I/O bridge, and -714 ps
       on the small build, from s0 into the filter RAMs' read registers
       (``make synth``). After the third attempt the memory interface, the
       register block, the I/O bridge and the atomic ALU meet the clock when
       synthesized alone on both builds, and the data path misses by
       10.3 ps on the large build (``make synth-large TOP=unit``). The whole
       builds were not synthesized again (see the known issues). Layout and
       the fast corner are not run on the whole builds

"Accepted at the slice" is the handshake at the slice's request input.

The wait for a tracker runs from the first send at the port to the allocation
of the tracker. We split it into five parts, and the budget below gives each
part's cycles in the design, with the reset values of ``QOS_RESERVE`` and
``QOS_AGING``.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - part
     - class 3
     - any class
   * - adapter queue, link to crossbar
     - 1, plus the requests of the port ahead of it in the buffer, each of
       which waits for room in its own crossbar queue
     - same
   * - crossbar queue
     - 1, plus one request of the port to the same slice
     - same
   * - slice input, arrival to tracker or RETRY
     - 0 to 5 for the set interlock per operation of its set ahead of it,
       plus reruns and granted re-sends ahead of it
     - the same, plus ``QOS_AGING.LIMIT`` until promoted, then up to two
       turns lost to each other port, and one op more for each port of a
       higher class that ages again meanwhile, but never past twice
       ``QOS_AGING.LIMIT`` plus the interlock, the reruns and one turn of
       each other urgent port
   * - RETRY to credit grant
     - the wait for a tracker beyond the reservations held, at about one
       release per 2 cycles per slice, shared by round robin among the ports
       with class 3 waiting
     - 1 to count the retry, ``QOS_AGING.LIMIT`` (48) to age, then the aged
       queue, oldest first, and ahead of class 3 once it has aged twice
       ``QOS_AGING.LIMIT``
   * - credit grant to allocation
     - at least 7 for the round trip, then 0 to 5 at the slice input
     - same

For class 3 the parts add up to 2 to 7 cycles when a tracker is free, no
other operation of its set is ahead and no request of its port waits ahead
of it in the adapter's buffer. The adapter's buffer has no bound of its own,
since each request in it waits for room in its own crossbar queue, so a port
with a request behind a hot set stalls its class 3 requests to every slice.
When class 3 is retried, the sum is 1 + 1 + 5 plus the grant round trip plus
5 plus the wait for a release. The round trip is at least 7 cycles, was
8.0 to 10.4 cycles on average in ``tb_top_streaming`` and also passes the
adapter's buffer, so the bound of 32 cycles holds only while class 3 is
rarely retried. In ``tb_top_saturation`` it was never retried. Requests of one set queue
behind each other at the interlock, 6 cycles apart. When more than five
requests of one set reach the slice input together (a lock line shared by six
ports, say), the sixth is allocated 30 cycles after it arrives and 32 after
its send, which uses up the class 3 bound without any retry. We state
this as a limit of the bound rather than widen the pipeline. For every
class, 2 cycles to the slice, 49 to age and about 11 for the round trip leave
66 cycles for the aged queue within the 128. Retries of classes 0 to 2 end earlier than that when a
tracker frees above their floor before they age.

The saturation load of the tracker-wait target is 32 line requests
outstanding on every one of the eight ports, the two I/O ports included,
which is the 256 transactions in flight that the block is sized for. An I/O
bridge may hold up to 128 read and 64 write line requests, and we do not cap it
to 32, because that would cost I/O bandwidth when the caching ports are quiet.
A larger I/O load is therefore allowed, but the 128-cycle bound is not
promised for it. By Little's law no arbitration can keep every request under
128 cycles once the ports keep far more than 256 requests outstanding,
because the mean wait is the excess over 256 divided by about 2.1 tracker
releases per cycle. With both bridges full (576 requests) that is about 152
cycles of mean wait alone.

``tb_top_saturation`` holds every port at 32 (256 in flight), and
``tb_top_saturation_caching`` holds the six caching ports alone at 32 each
(192 in flight).

Streaming reads need a mean read latency of at most 142 cycles at the port,
because four ports with 64 reads outstanding each must keep 1.8 lines per
cycle in flight over the four slices. ``ihn_tb_life_mon`` measures each
tracker from its allocation (``arb_trk_alloc_valid``) to its release
(``trk_haz_release_valid``) over the measure window of ``tb_top_streaming``.
Seed 1 gave a mean of 124.2, 124.8, 124.4 and 125.3 cycles in slices 0 to 3,
with a longest lifetime of 186 cycles. Before credit grants could count
trackers that wait for their comp-ack, the same test gave 124.0 to 129.8
cycles. These figures were measured while a read's tracker still
waited for its COMP_ACK. A move to the comp-ack table is a release on
``trk_haz_release_valid``, so the monitor now ends a read's lifetime when its
data has left the slice, and the line's wait for its COMP_ACK is spent in the
table. With the table, seed 1 gave a mean of 116.1, 116.0, 116.5 and 118.7
cycles in slices 0 to 3, with a longest lifetime of 187 cycles, and 83.2 % of
the AXI read bandwidth (``tb_top_streaming``). ``tb_top_saturation`` seed 1
gave a highest-class wait of 103 cycles and an overall wait of 210 cycles,
with mean tracker lifetimes of 94.6 to 98.9 cycles. The lifetime is therefore under the 142 cycles, and it is not what
misses the target. The rest of the port latency is spent without a tracker:
RETRY and the credit round trip of the requests that the class reservations
keep out (mostly class 0), and the wait of a granted re-send at the slice
input, 0.9 to 1.4 cycles on average and at most 27 cycles in the same run.

Measured wait and lifetime
~~~~~~~~~~~~~~~~~~~~~~~~~~

The accounting monitors (``ihn_tb_acct_*``, hooked to unit ports in
``ihn_tb_acct_bind.sv``) split the wait of every caching request into the five
parts of the budget above, and the life of every tracker into the parts of its
flow. Every cycle goes to exactly one part, so the parts add up to the total.
A tracker cycle with nothing outstanding goes to whatever the tracker does
next. A credit grant is matched to the port's granted re-sends of its slice
and class in order, since grants of one type cannot be told apart.
``tb_top_saturation`` and ``tb_top_streaming`` print both splits per class,
for the mean and for the worst request. The figures below are seed 1 of
``make test TESTS=tb_top_saturation`` and ``make test TESTS=tb_top_streaming``
on the RTL before the reworked request path and tracker release. Both tests
still fail on the targets.

Wait for a tracker in ``tb_top_saturation`` (cycles, mean and worst request):

.. list-table::
   :header-rows: 1
   :widths: 16 12 12 12 16 16 16

   * - class
     - adapter
     - crossbar
     - slice input
     - RETRY to grant
     - grant to allocation
     - total
   * - 3 mean
     - 7.1
     - 1.9
     - 0.1
     - 0
     - 0
     - 9.1
   * - 3 worst
     - 121
     - 27
     - 0
     - 0
     - 0
     - 148
   * - 0 mean
     - 7.2
     - 2.0
     - 4.4
     - 16.2
     - 14.0
     - 43.8
   * - 0 worst
     - 33
     - 39
     - 45
     - 21
     - 157
     - 295

Classes 1 and 2 lie between (22.1 and 12.3 mean, worst 251 and 197). The
worst request of class 0 spent 93 of its 157 grant-to-allocation cycles with
its re-send in the adapter and crossbar again. The mean re-send takes 3.1
cycles from the grant to the port, 1.3 to 2.2 in the cluster, 7.9 to 10.1 in
the adapter and crossbar and 0.4 to 5.8 at the slice input. Most of the
highest class's wait is therefore spent in the port adapter's queue behind
the port's other requests, and in the crossbar queue (the worst class 3
request was held at the adapter output for 26 of its 121 adapter cycles). A
retried request takes 13 to 21 cycles on average from its grant to its
allocation, against the budget's 7 plus the slice input, mostly for the
re-send's second pass through the adapter and crossbar.

Tracker lifetime in ``tb_top_saturation`` (cycles, mean over all classes,
which differ by less than 3 cycles):

.. list-table::
   :header-rows: 1
   :widths: 20 10 10 10 10 10 10 10 10 10

   * - flow
     - pipeline
     - sleep
     - memory
     - snoops
     - send
     - comp-ack
     - data before the port
     - data from the port
     - total
   * - read (16,702)
     - 4.0
     - 3.8
     - 36.9
     - 6.0
     - 5.0
     - 5.5
     - 33.6
     - 8.1
     - 103.9
   * - write-back (30)
     - 5.0
     - 7.5
     - 7.4
     - 0
     - 4.0
     - 0
     - 72.5
     - 15.0
     - 111.8

A write unique (1,621 trackers, most of them from the I/O bridges) lives 58.8
cycles, 33.2 of them waiting for its write data. That wait is not split,
because a bridge's data does not pass a caching port. Inbound data is the
largest part after memory. A read that snoops an owner waits 34 cycles on
average before the owner's first beat reaches the port, and the adapters hold
their DAT output for the crossbar in 45 to 50 % of the cycles in which they
offer a beat, so their DAT credits return late. The longest lifetimes (491 to
591 cycles) are sleeps of 248 to 392 cycles behind a pending line plus 150 to
202 cycles of inbound data.

In ``tb_top_streaming`` (81.0 % of the AXI read bandwidth) every tracker runs
a read: 4.0 cycles of pipeline, 106.9 of memory, 12.1 of send, 2.4 of
comp-ack and 0.3 else, 125.8 in all, which is under the 142 cycles. The wait
for a tracker is 6.9 cycles for class 3 and 19.3, 36.6 and 55.2 for classes
2, 1 and 0, of which 5.2, 18.4 and 30.8 are RETRY to grant and 6.3, 10.3 and
14.4 grant to allocation. A granted re-send takes 12.5 to 16 cycles from the
grant to its allocation (3.5 to the port, 1.5 to 2 in the cluster, 6.7 to 8.2
in the adapter and crossbar, 0.3 to 2.3 at the slice input), and its reserved
tracker idles meanwhile. The port round trip is 149.6 to 151.9 cycles on average
against the 142 allowed. It is 141.8 to 146.5 for slices 2 and 3 and 151.7 to
161.5 for slices 0 and 1, which wait 30.9 to 40.3 cycles for a tracker.
