Isonoe-HN protocol models
=========================

We check the coherence protocol and the slice pipeline with two Murphi models
before their RTL is written. ``model/ihn_msg.m`` is the protocol at the level
of messages, and ``model/ihn_pipe.m`` is one slice's lookup pipeline cycle by
cycle. Both are as small as they can be while requests still collide, and
both follow the interface specification (sections "Flows", "Victims and
back-invalidation", "Retry, credit grants and quality of service" and "Rules
a cluster must keep") and the architecture (sections "Slice pipeline" and
"Comp-ack table").
``make model`` runs them with rumur outside CI. A model passes when rumur
reports no error, which includes every invariant, every cover point and
deadlock detection.

Message model
-------------

The model has two MESI ports (0 and 1), one MEI port (2) and an I/O writer,
two lines and a snoop filter of one entry, so that the second line always
takes the first as a victim. The home has two trackers, so two transactions
to different lines can run at once. Ports use the reset
tables. Port 0 drops clean lines silently, while ports 1 and 2 send EVICT.
The MEI shared-read policy (unique grant with invalidations, or
non-allocating read) is a parameter of the start state, so one run covers
both.

* **Ports.** Each cluster cache holds one line and has one request
  outstanding. It reads shared or unique from I, upgrades from S, evicts a
  clean line, writes back from M and stores from E. It answers snoops as the
  cluster rules say, from its write-back buffer while the write-back waits
  for GO. Any message that a port does not expect is an error.
* **Home.** The lookup and the single filter write follow the flow tables
  for READ_SHARED, READ_UNIQUE, CLEAN_UNIQUE, WRITE_BACK, EVICT and
  WRITE_FULL, with lookups none, shared, owned and lost. A victim is
  back-invalidated in parallel with the requester's memory read, and after
  the broadcast has drained in a lost set. Memory reads in parallel with the
  snoops only where no snoop can return data.
* **Hazards.** A line is pending while a tracker holds it as its line or as
  its victim, and the one way is locked while its line belongs to a tracker.
  A request that finds a free tracker but a pending line, or that would
  allocate while the way is locked, is held at its port until the hazard
  clears. The RTL sleeps such a request in its tracker, and the wait chains
  and the all-locked replay are checked in the pipeline model.
* **Retry.** A request that finds no free tracker, or only trackers owed to
  retried ports, is retried. The port keeps it until a credit grant, and the
  re-sent request always gets the reserved tracker. A credit grant to a
  request that would be held waits for the hazard to clear.
* **Lost set.** An uncorrectable error can strike once, at any time. It sets
  the lost flag and drops the entry, even when the line is held dirty.
* **Channels.** Requests and snoops travel on their own channels and may be
  delivered in any order. The snoops of the two trackers to one port are
  separate messages. The write-back COMP is also delivered late, so a
  port can wait for it while other transactions run.

Data is one bit per copy (memory, caches, write-back buffers, the line buffer
and the read buffer), which is set while the copy holds the last written
value. Every write clears it on all other copies.

Checks:

* one writer or many readers, over the cluster states of each line
* every valid copy holds the last written value, and so does the data of
  every grant that lets the requester hold the line
* every memory read returns the last written value
* memory is stale only while a dirty copy exists, or while a full-line write
  to the line is in progress
* every valid copy has its presence bit in the filter, in the victim slot or
  in an outstanding snoop, unless the set is lost
* an owner entry names one port, and every outstanding request is accounted
  for (in a tracker, in a completion in flight, or counted as retried)
* deadlock, by rumur's default detection, and progress: from every state a
  state with both trackers free can be reached (rumur ``liveness``). With two
  trackers a stuck transaction no longer stops the other line, so deadlock
  detection alone would miss it.

Eleven cover points show that the run reaches the cases the model is for: a
retried request served on a credit, a write-back cancelled by a snoop, an
upgrade that lost its copy, a line dirty in the MEI port back-invalidated
while a request to it waits, a dirty line left untracked by a lost set, a
lost-set broadcast holding its victim, a non-allocating read snooping the
owner, an I/O write meeting a dirty owner, two transactions to different
lines running at once, a request held on a pending line and a request held
on the locked way.

The model leaves out several things:

* More than two trackers, and requests that wait inside a tracker. Wait
  chains and replays are in the pipeline model.
* Atomics, READ_ONCE, WRITE_PARTIAL, the maintenance requests and the port
  tables with ``unshared_uc`` clear.
* Coherence entry and exit, link resets, QoS classes and more than one slice.
* Caches of more than one line, and a cluster with a read and a write-back
  outstanding at once.
* Beats, byte enables and the order of RSP and DAT within one snoop answer.

Pipeline model
--------------

The model runs s0 to s6 of one slice on one set of two ways, with four lines,
two trackers and a comp-ack table of one entry. Each cycle it may take one
port request (a read that allocates and is acknowledged, or an evict that
frees its way), one main-flow event (the last message of a running flow, or
the COMP_ACK of a read that found the table full), one victim completion and
one COMP_ACK of the table entry. The choices of victim way and of woken
request are free. It holds the mechanisms of the architecture and no other
stall or bypass:

* the set interlock over s1 to s5, with no bypass, the macro read at the end
  of s1 and the macro write at the end of s6
* the pending-line CAM over the line and victim line of every tracker whose
  request has passed s1 and over the table entry, wait chains in arrival
  order, woken requests that look up again without a CAM check, and the
  direct wake of a request that links to a head leaving in the same cycle
* the move of a read whose last message has gone into the table, chain
  included, while the registered room flag allows, the read that finds the
  table full and keeps its line until its COMP_ACK, and the table release,
  which wakes its chain through the registered wake vector one cycle later
* the victim chain, woken when the victim completes
* locked ways in the mask of s2: running and ack-waiting trackers, the table
  entry, the register of a table release for one cycle, and the lock
  hand-over to a woken request until its rerun leaves s0
* the all-locked replay, which counts the releases of its set from its mask
  cycle to its start cycle, a table release through its register
* victim choice in s3, tracker start and victim hand-off in s5, the filter
  write in s6

Every stage decides from the state at the start of the cycle.

Checks:

* the filter never holds a line twice, and a read never meets a write of its
  set
* at most one lookup of a set in s1 to s6
* one transaction per line, none on a line whose back-invalidation is in
  flight and none on a line that waits in the table for its COMP_ACK
* a victim line is not in the filter once its write is done, is not
  allocated again while its back-invalidation is in flight, and is never a
  line of the table
* a line that waits for its COMP_ACK stays in the filter
* requests to one line start in the order in which they reached s1
* a sleeping request has a live predecessor (tracker, victim or table
  entry), and a replaying request has a tracker or entry to wait for
* every request completes (rumur ``liveness``: from every state a state with
  every tracker free can be reached)

Ten cover points show two sleepers on one line, a sleeper on a victim chain,
a sleeper behind the table entry, a read that finds the table full, the
direct wake, a table entry released in the link cycle, a mask read in the
cycle after a table release, the all-locked replay, a replay that sees a
release after its lock sample, and a victim taken while another line has a
chain.

The model leaves out the flows themselves, retry (a port request arrives only
when a tracker is free), internal operations, SECDED, more than one set, the
routing of COMP_ACKs by home tag and the hold of a reused tracker's messages
(both are about messages, not the pipeline), and the later move of a read
that found the table full, which keeps its line until its COMP_ACK. A
tracker release hands its lock to the woken request at once, which stands
for the one-cycle hold of the released way. With one set, every lookup waits
on the interlock, so lookups of different sets never overlap in the
pipeline.

Results
-------

The figures were measured by running the models with rumur 2025.02.02 as
``make model`` does (C compiled by gcc 12 with ``-O2 -mcx16``, eight
threads), on a shared eight-core machine. The last column repeats the run on
two cores.

.. list-table::
   :header-rows: 1
   :widths: 16 16 18 14 14 22

   * - model
     - states
     - rules fired
     - time
     - two cores
     - result
   * - ``ihn_msg``
     - 3,969,831
     - 16,482,738
     - 171 s
     - not run
     - no error, 11 covers hit, liveness proved
   * - ``ihn_pipe``
     - 7,006
     - 276,536
     - 24 s
     - 27 s
     - no error, 10 covers hit, liveness proved

Times vary with the load of the machine by more than a factor of two. The
message model took 171 s (57 s to explore, the rest to prove liveness) while
the machine's load fell from about 40 to 10, and 180 s in a second run of
both models. Earlier, at a load of 60 to 100,
the same run passed the 300 s limit of ``make model`` in the liveness proof,
and the one-tracker model took 95 to 164 s. Most of the pipeline model's time
goes to the liveness proof too. Its row was measured with
``make model MODELS=model/ihn_pipe.m`` at a load of about 35, and the message
model was not run again for it.

Decisions
---------

* **Two trackers in the message model.** A version in which a request to a
  pending line sleeps in its tracker, as in the RTL, had not finished after
  10.9 million states and 15 minutes on four threads. Requests are therefore
  held at their port while a hazard lasts. A request that finds no tracker
  is retried before its line is checked, as the arbiter does. Held any
  earlier, every request to two pending lines waits at its port and no retry
  is ever reached. Nothing else can reach a pending line, so
  we merged steps whose timing nothing can observe. A
  grant reaches its requester in the step it is sent, and its comp-ack comes
  back at once. The go-ahead and its write data take one step, and so do the
  snoop answer, its data and their arrival at the home. A read from an empty
  cache reaches the home in the step it is sent, and so does a credit grant
  with the re-sent request. An I/O write is issued only when a tracker can
  take it, because the bridge retries inside the block. Upgrades, write-backs
  and evicts keep their time in flight, because the races depend on it, and
  so does the write-back COMP.
* **Channel order.** The model delivers requests and snoops in any order. The
  only order it relies on is that a CREDIT follows its RETRY on the response
  channel, which the specification states.
* **Data.** A fresh bit per copy replaces data values. It finds every stale
  read that values would find and does not multiply the states.
* **Non-allocating reads.** The owner keeps a writable copy after SNP_CLEAN
  and may write the line before the requester has the data. Such a read is
  ordered at the snoop or memory read that produced its data, not at its
  arrival. We check it there, and the consistency checker must order it the
  same way.
* **Silent eviction.** It is on for port 0 only, so one run covers both
  settings and their mix, including a hit on an owner entry that names the
  requester, which the flows treat as lookup none.
* **Sizes of the pipeline model.** With the comp-ack table, three trackers
  and four lines gave about 54,000 states, and three trackers and three lines
  about 44,000, and we stopped both liveness proofs unfinished after 7 and
  9 minutes at a load of 30 to 50. Two
  trackers are enough, because the table entry holds a line as a third
  party: a line in the table, a request sleeping behind it and a lookup of
  another line meet with two trackers, and so do two sleepers on one line
  and the all-locked replay. Four lines cost only 511 states more than
  three. The earlier reason for a fourth line (a replay that loses its last
  lock to a victim completion in its start cycle) no longer arises, since a
  read whose victim completes moves into the table or waits for its
  COMP_ACK, and neither frees its way.

Findings
--------

Each finding is a counterexample that a model produced while a rule was
missing. The last column names the rule that removes it and the directed test
that must reproduce the sequence on the RTL. F1 to F3 are removed by rules
that the specification and the architecture now state, and the RTL keeps
them. F4 is a fault in the architecture's text that the RTL does not have: the
arbiter records a line in the CAM only when its operation leaves s0, past the
interlock, so no younger request of the set is in the CAM while an older one
is in s1 to s4. The directed tests run at the top level, where the cluster
and memory models set the timing, so each one walks its critical request
across the cycles in which the race can happen and counts the rounds that
met it. F6 is a fault in the architecture's text found before the RTL of
the comp-ack table.

.. list-table::
   :header-rows: 1
   :widths: 5 55 40

   * - id
     - failing sequence
     - rule, test
   * - F1
     - Port 2 (MEI) reads line A unique, writes it and sends WRITE_BACK. The
       home sends GO, the port sends WRITE_DATA with ``cancel`` 0, memory is
       written and COMP to port 2 is delayed. An I/O WRITE_FULL of A finds no
       entry and writes memory. An uncorrectable error marks A's set lost.
       Port 0 reads A shared. The lookup is lost and snoops ports 1 and 2. Port
       2, still waiting for COMP, answers from its write-back buffer with the
       data from before the I/O write, and the home forwards it to port 0 and
       writes it to memory.
     - Once the write data has been sent, the port answers snoops to the line
       as I (cluster rule 4). Port 0 then gets the I/O data from memory.
       ``tb_top_f1`` (both builds): port 2's COMP is held in its receive
       buffer for 0 to 440 cycles over 12 rounds, while a full-line I/O
       write, an uncorrectable error in another way of the set and port 0's
       read run. The test fails if no round had the read snoop port 2
       before its COMP.
   * - F2
     - Reads A to line X and B to line Y fill both ways and run. Read C to
       line Z finds both ways locked in s1. B finishes in the cycle C spends
       in s3, and A in the cycle C spends in s4. C starts waiting for a
       release in s4, and none is left.
     - A replay counts the releases of its set from its s1 cycle to its s4
       cycle, and a counted release replays it at once. On the RTL, 16
       running reads fill the set.
       ``tb_top_f2``: 16 reads fill the set, and the read of a 17th line
       is sent 90 to 130 cycles later, so its lookup meets the finishing
       reads in every stage. The test fails if no round had the whole set
       running.
   * - F3
     - Read A of line X runs in way 0, and an evict B of X sleeps behind it.
       Read C of line Y fills way 1 and finishes. Read D of line Z moves to s1
       in the cycle A finishes and B is woken. D samples no lock on way 0,
       takes X as its victim and starts its back-invalidation. B reruns
       without a CAM check, misses X and starts a transaction on X while the
       back-invalidation is in flight. A read in B's place would allocate X
       again.
     - A release hands its way lock to the woken request until its rerun
       leaves s0. D then takes way 1 and B hits X.
       ``tb_top_f3``: a full set of idle lines, a read of a shared line X
       with an EVICT of X behind it, and a read of a new line of the set
       sent at 31 offsets around the read's finish.
   * - F4
     - Read A of line X enters s0 in cycle 0 and s1 in cycle 1, when request
       B to X is allocated in s0 and its line recorded in the CAM. A's CAM
       compare matches B and A sleeps behind B. B waits in s0 behind A on the
       interlock, reaches s1 in cycle 6 and matches A, which is now the tail of
       X's chain. A and B wait on each other and neither runs. With a third
       read of X in s0 the CAM finds two tails.
     - The s1 compare must skip a request that has not yet passed s1. Because
       the interlock keeps every other request of the set out of s1 to s4,
       that is the request held in s0. The architecture says that s1
       compares against every allocated tracker, and must be changed.
       ``tb_top_f4`` (both builds): two or three ports send requests for
       one line in the same cycle, so the slice takes them in consecutive
       cycles, 60 rounds.
   * - F6
     - Read A of line X has moved into the comp-ack table with X in way 0,
       and an evict B of X sleeps behind the entry. Line Y is in way 1 and
       its read has released. Read C of line Z is in s1 when A's COMP_ACK
       releases the entry. In the next cycle C reads its mask in s2: the
       entry is gone, the release register locks X only for the op in s1,
       and B takes the lock over only a cycle later. C takes X as its victim.
       B reruns without a CAM check, misses X and starts on X while its
       back-invalidation is in flight (a read in B's place would read
       memory under a dirty holder). This was the architecture's text after
       the filter's mask moved to s2.
     - Every source of the mask, the table's release register included, is
       compared with the op in the mask stage. Planned: a slice-level case
       with a table release in the cycle before another op of the set reads
       its mask, every way shared so that pseudo-LRU can pick the released
       way.

A wider variant of the pipeline model (one set of three lines, two ways,
three trackers and three requesters, with a cache-inclusion check), run while
the RTL existed and not kept in the repository, found one more case in the
RTL rather than in the plan:

* F5. The RTL holds a released way locked for one more cycle. A way released in
  the s0 cycle of a request C therefore still reads locked in C's s1, C
  replays, and the release is older than the four cycles of releases that a
  replay checks, so C waits for a release that already happened. With 16 ways
  it cannot hang, since the other locked ways belong to trackers that release
  later, but it costs a needless wait. The replay now checks five cycles of
  releases, from its own s0 cycle. ``tb_top_f2`` covers it: its offsets put
  a release in the late read's s0 cycle, and it fails if no round had
  exactly one of the 16 reads finished.

Two more points came out of the runs. Neither is a fault:

* A CLEAN_UNIQUE that hits its entry in a lost set sends SNP_UNIQUE to every
  port of the domain. With the broadcast limited to the entry's holders the
  message model still passes every check. A hit is exact even in a lost set,
  because a line has one entry. What matters is that the upgrade gets data
  and never a GRANT.
* The direct wake of a request whose tail leaves in its link cycle is needed.
  Without it a request sleeps behind a freed tracker 8 cycles after reset
  (evict A of X runs, read B of X reaches s1 in the cycle A finishes). The
  test is ``top_dr01_head_done_at_link``.

Rules the models depend on
--------------------------

We removed one rule at a time from a copy of a model to confirm that the
model notices. The pipeline model's rows were run again on its six-stage
version with the comp-ack table. Each row gives the first property that failed. The tests of the
design review cover these cases.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - rule removed
     - first failure
   * - write-back data is written only when ``cancel`` is 0
     - a non-cancelled write-back carries a stale value
   * - an upgrade in a lost set runs as a read unique
     - dataless grant to a port that lost its copy
   * - an upgrade without its presence bit runs as a read unique
     - dataless grant to a port that lost its copy
   * - a victim owner gets SNP_UNIQUE (SNP_INVALID instead)
     - memory stale with no dirty copy left
   * - a lost-set miss reads memory only after the snoops
     - a memory read returns a stale value
   * - a lost-set miss drains its buffer before the victim
     - two snoops to one port at once
   * - a MEI shared read under the unique policy invalidates the sharers
     - two writers of one line
   * - an owner that can hold S stays in the entry after SNP_SHARED
     - a valid copy without its presence bit
   * - the set interlock over s1 to s5 (s1 to s4 instead)
     - a read meets a write of its set, once the invariant that states the
       interlock is removed as well
   * - the CAM compares victim lines
     - a transaction on a line whose back-invalidation is in flight
   * - the CAM compares the line of the comp-ack table entry
     - a transaction on a line that waits for its COMP_ACK
   * - the table's release register locks its way in the mask stage
     - a transaction on a line whose back-invalidation is in flight (F6)
   * - a request that allocates waits while the way holds another tracker's
       line (message model)
     - a valid copy without its presence bit
   * - a request waits while its line is another tracker's victim (message
       model)
     - a valid copy that holds a stale value
