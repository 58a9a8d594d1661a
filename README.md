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
| line and branch coverage of the RTL, cover points | 90 % each, every cover point hit | small build, present RTL: 96.8 % of lines (1,778 of 1,836), 94.7 % of branch arms (1,261 of 1,332), all 9 cover points hit (`make coverage SEEDS=ci`, as CI runs it); large build, earlier RTL and exclusions (not measured again): 96.9 % of lines (1,698 of 1,753) and 94.9 % of branch arms (1,228 of 1,294), all eight runs passing | `make coverage`, `make coverage COVERAGE_BUILDS=large` |
| formal proofs at small sizes | ordering, ownership, nothing lost or duplicated, progress | 21 tasks pass: FIFO, round-robin arbiter, crossbar (with the inbound data queues), snoop engine, credit links and the pending-line CAM in full (with the comp-ack table held empty); the slice arbiter's every-cycle properties in full by induction, its credit bound (2A + 4P admitted cycles) in full for every class, its admission bound (2A + 4P cycles, with the urgent rule) to 36 cycles | `make formal` |
| mutants | 30 drawn, killed or proved | 49 rows (30, 2 of the atomic ALU, 17 for files of more than 150 lines that had no killed or proved row, less 8 whose lines were removed, and their 8 top-ups): 45 killed (m20 on `slice_flows` seed 1), 2 proved equivalent, 2 waived | `make mutants` |
| 575 MHz after layout, slow and fast corners | no negative setup or hold slack, every net routed, no router DRC violation | whole builds not laid out (missed after two attempts, stopped by the out-of-memory killer in global placement). Ten units of the small build, each at the present RTL and config: `ihn_cport`, `ihn_regs`, `ihn_memif`, `ihn_hazard` and `ihn_snoop` met; `ihn_arb` -0.9 ps and `ihn_tracker` -67.5 ps setup at WC; `ihn_decide` -11.1 ps hold at BC; `ihn_sf` left with 6,413 router DRC violations and nets unrouted and `ihn_iobridge` with 1,546 violations, neither timed after routing (missed, see Layout) | `make pnr PNR_BUILD=small PNR_TOP=unit` |
| routed netlist equal to the RTL | proved | eight of the ten units laid out proved (registers free, mode replace); `ihn_sf` and `ihn_iobridge` have no final netlist of the present RTL; whole builds not laid out (missed) | `make pnr PNR_BUILD=small PNR_TOP=unit` |
| synthesized netlist from unknown values | leaves reset with every control output known, passes one top-level test | small build, present RTL: both pass (`gates_reset`, `gates_smoke_small`); large build not run | `make pnr-gates` |
| 575 MHz (1.739 ns) at the slow corner | no negative setup slack | present RTL, small build: -126.9 ps worst, -36,553 ps total over 1,292 of 127,492 endpoints, the worst between two tracker entries' state registers; large build: -201.1 ps worst, -700,371 ps total over 17,338 of 410,247 endpoints, the worst from the snoop engine's expected-answer register into its done round robin (missed after four attempts; the figures move by tens of picoseconds with any change of the RTL, see the known issues). Alone, at an earlier RTL: `ihn_iobridge_wr` +70.9 ps, `ihn_sf` +2.4 ps, `ihn_regs` +64.2 ps, `ihn_memif` +28.7 ps (large) | `make synth SYNTH_BUILD=small`, `make synth SYNTH_BUILD=large`, `make synth-large TOP=unit` |

A clean-clone run of `.ci/run` of commit 1b9f3aa with an empty HOME, held
to 2 cores, passed in 44.9 minutes and took 81.8 minutes of processor time,
within the limit of 120 minutes and the aim of 150: lint 3.6, test 44.0,
elab 0.3, mutants 14.8, coverage 13.5 and formal 5.6 (`build/ci_times.txt`;
see Cost of CI in `doc/verification.rst`).

`make synth` synthesizes a build for ASAP7 with the register-file macros and
times it at the slow corner, outside CI. The slack above is that of the
synthesized netlist, before the buffers of wide nets that synthesis leaves to
layout. The known issues in `doc/verification.rst` list the worst paths and
the register bits that synthesis found constant in an earlier RTL (2,283
in the small build and 4,612 in the large one, traced by unit and not
removed).

| build | cells | area (um2) | of which macros | flops | macros |
|---|---|---|---|---|---|
| large | 1,756,083 | 418,044 | 171,901 | 336,276 | 628 |
| small | 539,962 | 121,142 | 45,956 | 106,249 | 170 |

## Layout

`make pnr` synthesizes a build, lays it out with the stock
OpenROAD-flow-scripts flow for ASAP7 (`syn/config.mk`,
`syn/ihn_top_layout.sdc`), checks the final reports with
`syn/check_layout.py` and proves the routed netlist equal to the RTL. It
then runs two tests on the synthesized netlist of the small build, from
unknown flop values: reset alone (`gates_reset`), which checks every
control output after reset, and `tb_top_smoke_small` (`gates_smoke_small`).
Setup and hold are timed at the slow (WC) and fast (BC) corners. Both
builds are past 40,000 cells, so `make pnr` may lay them out unit by unit
(`PNR_TOP=unit`) from the same config and SDC. The whole small build was
tried and did not get through global placement on the shared machine (see
the known issues), and ten units of the small build have been laid out.

Ten units of the small build are laid out at the present RTL and config,
one at a time: `ihn_arb` at commit 30b91fb, `ihn_tracker` at 1b9f3aa and
the other eight at 056712d, where the RTL of each is that of the head of
main. The config repairs hold
after the clock tree with a margin of 15 ps (`HOLD_SLACK_MARGIN`), because
the flow leaves out the repair after global routing and the extracted clock
tree reaches the flops a few picoseconds earlier than its estimate. No ECO
was made, so no ECO script or patch exists, and every row below is a full
run.

`ihn_cport`, `ihn_regs`, `ihn_memif`, `ihn_hazard` and `ihn_snoop` pass
every check. `ihn_arb` misses setup by 0.9 ps on 3 endpoints, from its
request inputs to its s0 operation output, and `ihn_tracker` by 67.5 ps
from the data path's send ready to its send outputs, both input to output
through the unit alone with 30 % of the period at each end. `ihn_decide`
misses hold at the fast corner by 11.1 ps on the outputs
`dec_trk_start_s5`, driven straight from flops, where the hold repair
stopped at its buffer limit (276 buffers). The router left `ihn_sf` with
6,413 DRC violations and nets unrouted, and `ihn_iobridge` with 1,546
violations, after which the final report refused to extract the layout.
Neither was timed after routing, and neither has a routed netlist that was
proved equal to the RTL. The failing paths are listed in the known issues.

Power is the vectorless estimate of the final report. Cell counts leave
out fillers, taps and end caps. The counts of `ihn_sf` and `ihn_iobridge`
are those of synthesis, and their utilization is that of detailed
placement, because neither final report ran.

| `make pnr PNR_BUILD=small PNR_TOP=` | RTL | cells | macros | core area (um2) | utilization | setup slack, WC / BC | hold slack, WC / BC | power, WC / BC | routed, router DRC | equivalence |
|---|---|---|---|---|---|---|---|---|---|---|
| `ihn_cport` | 056712d | 16,556 | 0 | 4,458 | 49.5 % | 166.1 / 414.3 ps | 54.0 / 4.9 ps | 3.2 / 5.3 mW | all nets, 0 | proved |
| `ihn_regs` | 056712d | 11,257 | 0 | 3,295 | 49.5 % | 331.5 / 496.8 ps | 21.2 / 7.8 ps | 2.3 / 3.8 mW | all nets, 0 | proved |
| `ihn_memif` | 056712d | 24,098 | 0 | 6,974 | 47.4 % | 368.4 / 788.9 ps | 31.7 / 4.8 ps | 6.2 / 10.1 mW | all nets, 0 | proved |
| `ihn_arb` | 30b91fb | 9,186 | 0 | 2,528 | 49.0 % | -0.9 / 322.0 ps (missed) | 34.9 / 8.9 ps | 2.3 / 3.7 mW | all nets, 0 | proved |
| `ihn_tracker` | 1b9f3aa | 41,617 | 0 | 10,499 | 48.6 % | -67.5 / 286.8 ps (missed) | 18.5 / 13.5 ps | 10.7 / 17.5 mW | all nets, 0 | proved |
| `ihn_hazard` | 056712d | 22,807 | 0 | 6,055 | 47.8 % | 71.0 / 363.9 ps | 54.0 / 8.9 ps | 3.0 / 4.8 mW | all nets, 0 | proved |
| `ihn_decide` | 056712d | 1,543 | 0 | 242 | 68.6 % | 89.7 / 375.6 ps | 37.0 / -11.1 ps (missed) | 0.19 / 0.31 mW | all nets, 0 | proved |
| `ihn_snoop` | 056712d | 16,547 | 0 | 4,604 | 47.8 % | 42.2 / 365.2 ps | 39.7 / 8.7 ps | 5.4 / 8.8 mW | all nets, 0 | proved |
| `ihn_sf` | 056712d | 24,575 | 68 | not reported | 47 % | not timed after routing | not timed after routing | not measured | nets left unrouted, 6,413 DRC violations (missed) | not run: no routed netlist |
| `ihn_iobridge` | 056712d | 132,014 | 18 | not reported | 46 % | not timed after routing | not timed after routing | not measured | 1,546 DRC violations (missed) | not run: no final netlist |

The gate-level tests pass on the small build's synthesized netlist of the
present RTL (`make synth-netlist-small`, then `make pnr-gates`). Units
not yet laid out, and the whole top, stand in the known issues.
