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
   |  sf s0-s4 | |           | |           | |           |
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

See `doc/verification.rst` for the known-issues list, which names every feature
that is not built yet.

## Running

The test command is `make ci`, which runs `make lint`, `make test` and `make elab`
on both builds. `make model` runs the protocol models (outside CI). Which tool
runs each step, and the tool versions, are given in `tools/README.rst`.

## Measured results

No figure has been measured yet.
