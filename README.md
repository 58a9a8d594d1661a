# Isonoe-HN

Isonoe-HN is a sliced directory home node with an inclusive snoop filter. Caching
clusters of two protocol families (MESI and MEI) and AXI4 I/O masters share lines
coherently through four address-hashed slices. A translation table per caching
port maps each cluster's native requests, grants and snoops onto four canonical
states (I, S, UC, UD), so the home node follows a table loaded at boot rather than
a fixed protocol.

```
   MESI/MEI clusters (6)              AXI4 I/O masters (2)         APB
        |  REQ RSP DAT  ^ SNP RSP DAT        |                        |
        v               |                    v                        v
   +-----------+   +-----------+        +-----------+          +-----------+
   | ihn_cport |...| ihn_cport |        |ihn_iobridge|         | ihn_regs  |--> irq
   +-----------+   +-----------+        +-----------+          +-----------+
        \              |                     /          tables, policy, QoS,
         +-------------+--------------------+           errors, counters
                       |   ihn_xbar
         +-------------+-------------+-------------+
         v             v             v             v
   +-----------+ +-----------+ +-----------+ +-----------+
   | ihn_slice | | ihn_slice | | ihn_slice | | ihn_slice |
   |  arb      | |           | |           | |           |
   |  hazard   | |  (same)   | |  (same)   | |  (same)   |
   |  sf s0-s6 | |           | |           | |           |
   |  decide   | |           | |           | |           |
   |  tracker  | |           | |           | |           |
   |  snoop    | |           | |           | |           |
   |  datapath | |           | |           | |           |
   |  memif    | |           | |           | |           |
   +-----------+ +-----------+ +-----------+ +-----------+
         | AXI4        | AXI4        | AXI4        | AXI4
         v             v             v             v
                         memory
```

## Builds

| build | caching ports | I/O ports | slices | filter per slice | trackers per slice |
|---|---|---|---|---|---|
| large | 6 | 2 | 4 | 1,024 sets x 16 ways | 64 |
| small | 3 | 1 | 2 | 512 sets x 16 ways | 32 |

The file lists are `rtl/ihn_large.f` and `rtl/ihn_small.f`, with top `ihn_top`.

## Features

Built and running end to end, from the port adapters and I/O bridges to the
AXI memory models:

- caching ports with six credit links, the link handshake (restarted when a
  cluster drops its acknowledge, held down until nothing of the old session
  is in flight, and never taken from a stale acknowledge after a home reset)
  and the coherence entry and exit handshake
- per-port translation tables (request, grant and snoop maps and policy bits),
  reset to the MESI or MEI table of the port's cluster type and written over
  APB only while the port is outside the domain
- the caching flows: read shared, read unique, read once (snooping the
  requester itself when it owns the line), the non-allocating read under the
  MEI policy, upgrade (answered with data when the copy was lost, and always
  in a lost set), write-back (written only when no snoop cancelled it), evict,
  and silent clean eviction completed in the adapter
- write unique, full and partial, with a partial line merged over dirty snoop
  data in the line buffer, from caching and I/O ports
- far atomics of the RISC-V A extension on 32- and 64-bit operands, computed
  in place by a pipelined ALU in each slice's data path
- the maintenance requests CLEAN_SHARED, CLEAN_INVALID and MAKE_INVALID from
  any port
- an inclusive 16-way snoop filter per slice with (39,32) SECDED, a protected
  set-state word, pseudo-LRU replacement that prefers lines with no holder in
  the domain, back-invalidation of victims, the sticky lost flag with
  broadcast on a miss, init and debug read
- a filter pipeline with the tag RAM read in a stage of its own (s1 read,
  s2 read data register after the row select, s3 SECDED, compare and victim
  choice, s4 decision and launch, s5 write registers, s6 macro write)
- per-line serialization with the pending-line CAM and wait chains, the set
  interlock, locked ways and the all-locked replay
- trackers that free once their last response or data has left the slice,
  with the line kept pending until the requester's COMP_ACK in a comp-ack
  table of the hazard unit, and each tracker's line held once, in the
  pending-line CAM, beside a 31-bit request word
- a snoop-data sink that drops the late beats of an answer to SNP_INVALID
  and holds back the tracker's next snoop to that port until both are in
- QoS classes with tracker reservations, retry with a credit type, and
  credit grants made only from free trackers, so that a granted re-send never
  waits for a tracker; class 3 is granted first and an aged class is
  promoted by one class; a re-send with `granted` set and no credit grant
  held is retried and recorded as a RESEND error, and one that the adapter
  answers itself gives its reservation back to the slice
- a crossbar with one request queue and one inbound data queue per port and
  slice, so that a request or data beat for a busy slice does not hold back a
  port's traffic to the other slices
- multicast snoops with direct cache-to-cache forwarding, and read data that
  never holds the AXI R channel for a busy port
- every inbound data beat checked against its tracker and its source port
  before it is written, and stray beats dropped and recorded; snoop beats
  claimed per beat index with their source port, so that a beat of a target
  that has not answered never holds an index against the owner's beat, and a
  dirty flag kept per beat
- the exit sweep of every slice, interleaved with traffic, exit errors found
  by the sweep and by lookups, and forced completion of every tracker that
  waits on a cluster whose link is lost, with the beats of the lost session
  dropped without an error and write data that arrived whole written
- AXI4 I/O bridges: INCR, WRAP and FIXED bursts of every size split into
  read-once and write-unique line requests (one for a whole FIXED burst),
  write data gathered per line before its request in a data slot of its own
  write entry, a read reorder buffer that keeps AXI ID order and interleaves
  the bursts of different IDs on R at line boundaries, B returned per ID, a
  line held by the same-line rules waiting in its own slot while other lines
  go on, at most 16 read bursts held, and retry handled inside the block
- the APB register map with error records, counters and the interrupt, and
  the register header `include/ihn_regs.h`

The known issues (failing tests, missed targets and weaknesses) are listed in
`doc/verification.rst`.

## Running

The test command is `make ci`, which runs `make lint`, `make test`, `make elab`
and `make mutants` on both builds, then `make coverage` (line, branch and
cover-point coverage of the RTL, measured in Verilator; CI measures the small
build, and `make coverage` outside CI gives both builds' figures)
and `make formal`, the SymbiYosys proofs of the FIFO, round-robin arbiter,
crossbar, snoop engine, credit links and pending-line CAM at small sizes,
and the slice arbiter's progress harness (its admission bound by a bounded
run).
CI runs the first seed of every test, the random tests at 1,500 cycles of
traffic per phase, each directed top-level test that has a small-build twin
on the small build only, and leaves the caching-only saturation test out
(`NAME.ci` and `NAME.ci_plusargs` in `dv/tests.mk`); `make test` runs every
seed, eight of each random test among them, at 6,000 cycles a phase. The
top-level tests of one bench and build share one compile and are chosen at
run time with `+test=NAME` (see the head of `dv/tests.mk`), and in the
simulator the runs of one bench, build and seed go as one batch of one
compile. `.ci/run` runs the targets of `make ci` one after another and
writes each one's time to `build/ci_times.txt`. `tb_top_saturation` and `tb_top_streaming`
print where each request's wait for a tracker and each tracker's lifetime are
spent.
`make model` runs the protocol models,
`make synth` the synthesis and timing run and `make pnr` the layout, its
equivalence proof and the gate-level tests (all outside CI). Which tool runs
each step, and the tool versions, are given in `tools/README.rst`.

## Measured results

| target | required | measured | measured by |
|---|---|---|---|
| unloaded miss, acceptance at the slice to AR valid | at most 6 cycles | 5 cycles, the same on seeds 1 to 8 | `slice_flows`, `tb_top_latency` (`make test` runs seed 1, and seeds 2 to 8 were run with `tb_top_latency.seeds` set on the command line) |
| owned read, acceptance at the slice to its snoop | at most 6 cycles | 5 cycles to the slice output, 6 at the owner's port, the same on seeds 1 to 8 | `slice_flows`, `tb_top_latency` (as above) |
| streaming reads from four ports | 90 % of AXI read bandwidth | missed on every seed: 82.2 % at worst over seeds 1 to 8 (seed 2), 89.5 % at best (seed 7) | `tb_top_streaming` (`make test`) |
| highest QoS class wait for a tracker | at most 32 cycles | missed on every seed: 136 cycles at worst over seeds 1 to 8 (seed 3), and 145 over seeds 1 to 24 (seed 18), from the first send at the port to the allocation of the tracker, with 255 requests in flight on average | `tb_top_saturation` (`make test`; seeds 9 to 24 with `tb_top_saturation.seeds` set on the command line) |
| any request's wait for a tracker | at most 128 cycles | missed: 212 cycles at worst over seeds 1 to 8 (seed 3), and 287 over seeds 1 to 24 (seed 14), counted the same way. Seed 4 alone of the 24 stays within the bound (124 cycles) | `tb_top_saturation` (`make test`; seeds 9 to 24 as above) |
| a slow port beside streaming ports | others keep their rate | 98.8 to 100.4 % of their own rate over seeds 1 to 8 (98.9 to 100.3 % on the small build) | `tb_top_slow_port` (`make test`) |
| one I/O port, four IDs interleaved with a held line | one beat per cycle on R and on W | R missed: 0.919 beats per cycle at worst over seeds 1 to 8 on the large build (seed 4, 0.958 at best) and 0.806 on the small build (seed 2, 0.821 at best). W 1.000 on every seed of both. R interleaves bursts of different IDs at line boundaries, and read data reaches the bridge only as fast as the 16 bursts in flight are answered | `tb_top_io_ids` (`make test`) |
| line and branch coverage of the RTL, cover points | 90 % each, every cover point hit | small build, present RTL: 96.9 % of lines (1,795 of 1,853), 95.0 % of branch arms (1,275 of 1,342), all 9 cover points hit (`make coverage SEEDS=ci`, as CI runs it); large build, earlier RTL and exclusions (not measured again): 96.9 % of lines (1,698 of 1,753) and 94.9 % of branch arms (1,228 of 1,294), all eight runs passing | `make coverage`, `make coverage COVERAGE_BUILDS=large` |
| formal proofs at small sizes | ordering, ownership, nothing lost or duplicated, progress | 21 tasks pass: FIFO, round-robin arbiter, crossbar (with the inbound data queues), snoop engine, credit links and the pending-line CAM in full (with the comp-ack table held empty); the slice arbiter's every-cycle properties in full by induction, its credit bound (2A + 4P admitted cycles) in full for every class, its admission bound (2A + 4P cycles, with the urgent rule) to 36 cycles | `make formal` |
| mutants | 30 drawn, killed or proved | 49 rows (30, 2 of the atomic ALU, 17 for files of more than 150 lines that had no killed or proved row, less 8 whose lines were removed, and their 8 top-ups): 45 killed (m20 on `slice_flows` seed 1), 2 proved equivalent, 2 waived | `make mutants` |
| 575 MHz after layout, slow and fast corners | no negative setup or hold slack, every net routed, no router DRC violation | the small build unit by unit, at the present RTL of each unit: `ihn_cport`, `ihn_xbar`, `ihn_regs`, `ihn_hazard`, `ihn_decide`, `ihn_tracker`, `ihn_snoop` and `ihn_memif` met; `ihn_arb` -4.4 ps setup at WC (15 endpoints, input to output); `ihn_sf` nets unrouted and 4,706 router DRC violations; `ihn_datapath` 824 and `ihn_iobridge` 209 violations, neither timed after routing (missed, see Layout). Whole builds and the large build's units not laid out | `make pnr` |
| routed netlist equal to the RTL | proved | nine of the twelve units of the small build proved (registers free, mode replace); `ihn_sf`, `ihn_datapath` and `ihn_iobridge` not run, because their layouts failed (missed) | `make pnr` |
| synthesized netlist from unknown values | leaves reset with every control output known, passes one top-level test | small build, present RTL: both pass (`gates_reset`, `gates_smoke_small`); large build not run | `make pnr` (or `make pnr-gates`) |
| 575 MHz (1.739 ns) at the slow corner | no negative setup slack | present RTL: large build missed by 31.0 ps, -201.3 ps total over 24 of 411,465 endpoints, the worst between two tracker entries' state registers and from the snoop engine's collection register into its done round robin (missed after five attempts; the figures move by tens of picoseconds with any change of the RTL, see the known issues); small build met with 101.1 ps to spare (0 of 128,010 endpoints failing) | `make synth`, `make synth SYNTH_BUILD=small` |

A clean-clone run of `.ci/run` of commit 1b9f3aa with an empty HOME, held
to 2 cores, passed in 44.9 minutes and took 81.8 minutes of processor time,
within the limit of 120 minutes and the aim of 150: lint 3.6, test 44.0,
elab 0.3, mutants 14.8, coverage 13.5 and formal 5.6 (`build/ci_times.txt`;
see Cost of CI in `doc/verification.rst`). A clean-clone run of d4b6961,
with an empty HOME on all 8 cores while layouts of other jobs shared the
machine (load average about 19), passed in 48.0 minutes and took 124.1
minutes of processor time: lint 4.8, test 70.4, elab 0.5, mutants 27.2,
coverage 14.4 and formal 6.9. It was not held to 2 cores, and its
processor time is inflated by the shared cores.

`make synth` synthesizes a build (`SYNTH_BUILD`, the large one by
default) for ASAP7 with the register-file macros and times the netlist at
the slow corner, outside CI, with ideal clocks and wires estimated by
fan-out. Synthesis builds for 80 % of the period and builds the buffer
trees of wide nets itself (`tools/synth.tcl`), so that the netlist meets
the clock as it is written and not only in synthesis's own estimate of the
layout. The known issues in `doc/verification.rst` list the worst paths and
the register bits that synthesis found constant in an earlier RTL (2,283
in the small build and 4,612 in the large one, traced by unit and not
removed).

| build | cells | area (um2) | of which macros | flops | macros |
|---|---|---|---|---|---|
| large | 1,809,104 | 421,527 | 171,901 | 337,494 | 628 |
| small | 555,598 | 122,094 | 45,956 | 106,767 | 170 |

## Layout

Both builds are past 40,000 cells, so `make pnr` lays out the small build
unit by unit. Each unit of `PNR_UNITS` in the Makefile is synthesized alone
and laid out by the stock OpenROAD-flow-scripts flow for ASAP7, from one
config and SDC (`syn/config.mk`, `syn/ihn_top_layout.sdc`). The final
reports are checked by `syn/check_layout.py`, and the routed netlist is
proved equal to the unit's RTL. The units are `ihn_cport`, `ihn_iobridge`,
`ihn_xbar` and `ihn_regs` of the top, and `ihn_arb`, `ihn_hazard`,
`ihn_sf`, `ihn_decide`, `ihn_tracker`, `ihn_snoop`, `ihn_datapath` and
`ihn_memif` of a slice. Together they hold every module of the design but
the reset synchronizer, and what the top and the slice hold besides them is
wiring and a few gates (the status bits and the ports' pending flags).
`make pnr` then synthesizes the whole small build and runs two tests on
its netlist from unknown flop values: reset alone (`gates_reset`), which
checks every control output after reset, and `tb_top_smoke_small`
(`gates_smoke_small`). Every step runs, and the target fails if any unit
or test failed. `make pnr PNR_TOP="unit .."` lays out the units named, and
`PNR_TOP=ihn_top` the whole build.

Setup and hold are timed at the slow (WC) and fast (BC) corners. A unit laid out alone takes 30 % of the period at each of its
ports. The config repairs hold after the clock tree with a margin of 15 ps
(`HOLD_SLACK_MARGIN`), and a second hold repair with a larger buffer
allowance follows the flow's own (`syn/layout_hold_repair.tcl`), because
the ports are timed against a clock insertion of 150 ps that the tree of a
small unit does not reach. The crossbar's pins take every track, because
the die that its cells need is too small for them at every second track.

Power is the vectorless estimate of the final report. Cell counts leave
out fillers, taps and end caps. Each row below is a full run of `make pnr PNR_TOP=unit`. The units
other than `ihn_tracker` and `ihn_arb` were laid out at commit c6b2e28,
whose RTL of these units is that of the head of main, and `ihn_tracker`
and `ihn_arb` at d4b6961. The counts and utilization of the three units
that did not get through their final report are those of synthesis and
detailed placement.

| `make pnr PNR_TOP=` | RTL | cells | macros | core area (um2) | utilization | setup slack, WC / BC | hold slack, WC / BC | power, WC / BC | routed, router DRC | equivalence |
|---|---|---|---|---|---|---|---|---|---|---|
| `ihn_cport` | c6b2e28 | 16,855 | 0 | 4,455 | 50.3 % | 324.6 / 488.8 ps | 26.2 / 15.0 ps | 3.8 / 6.2 mW | all nets, 0 | proved |
| `ihn_iobridge` | c6b2e28 | 130,643 (synthesis) | 18 | not reported | 47 % (placement) | not timed after routing | not timed after routing | not measured | all nets, 209 (missed) | not run: the final report refused extraction |
| `ihn_xbar` | c6b2e28 | 38,245 | 0 | 9,312 | 53.0 % | 335.0 / 495.2 ps | 20.5 / 14.7 ps | 12 / 20 mW | all nets, 0 | proved |
| `ihn_regs` | c6b2e28 | 11,351 | 0 | 3,317 | 49.5 % | 392.2 / 525.1 ps | 23.1 / 7.0 ps | 2.3 / 3.7 mW | all nets, 0 | proved |
| `ihn_arb` | d4b6961 | 10,016 | 0 | 2,732 | 49.6 % | -4.4 / 323.0 ps (missed) | 29.7 / 7.4 ps | 2.5 / 4.1 mW | all nets, 0 | proved |
| `ihn_hazard` | c6b2e28 | 23,151 | 0 | 6,190 | 47.4 % | 79.1 / 369.4 ps | 57.3 / 6.6 ps | 3.1 / 5 mW | all nets, 0 | proved |
| `ihn_sf` | c6b2e28 | 24,742 (synthesis) | 68 | not reported | 47 % (placement) | not timed after routing | not timed after routing | not measured | nets unrouted, 4,706 (missed) | not run: no routed netlist |
| `ihn_decide` | c6b2e28 | 1,589 | 0 | 258 | 66.0 % | 219.1 / 436.1 ps | 20.9 / 12.3 ps | 0.22 / 0.35 mW | all nets, 0 | proved |
| `ihn_tracker` | d4b6961 | 41,221 | 0 | 10,482 | 48.3 % | 26.6 / 340.1 ps | 15.9 / 14.6 ps | 10 / 17 mW | all nets, 0 | proved |
| `ihn_snoop` | c6b2e28 | 16,538 | 0 | 4,637 | 47.3 % | 172.1 / 411.5 ps | 33.5 / 10.4 ps | 5.2 / 8.6 mW | all nets, 0 | proved |
| `ihn_datapath` | c6b2e28 | 43,152 (synthesis) | 8 | not reported | 47 % (placement) | not timed after routing | not timed after routing | not measured | all nets, 824 (missed) | not run: the final report refused extraction |
| `ihn_memif` | c6b2e28 | 24,970 | 0 | 6,934 | 48.7 % | 402.9 / 807.8 ps | 23.4 / 15.7 ps | 6.2 / 10 mW | all nets, 0 | proved |

`make pnr` fails. Nine units pass every check. `ihn_arb` misses setup by
4.4 ps on paths from its inputs straight to its s0 operation output. The
router leaves violations on M4 at the register-file macros' pin edges in
the three units that hold macros: `ihn_sf` with nets unrouted, and
`ihn_datapath` and `ihn_iobridge`, whose final reports then refuse to
extract the layout. The failing paths and the state of the layout stand in
the known issues of `doc/verification.rst`. The gate-level tests
pass (`gates_reset`, `gates_smoke_small`) on the small build's synthesized netlist of commit d4b6961.
