# Dursey-L2

Dursey-L2 is a memory-side L2 cache slice for a data-center GPU, written in
Verilog-2005 with a SystemVerilog testbench. The slice owns one address range of
GPU memory: eight client ports from the GPU network, a copy-engine AXI port and
an ordered host I/O AXI port reach it, and it is the only writer of the memory
behind it. Its commit stage decides the order of every access to a line.

```
 client ports 0..7 --+                                           +--> responses
 copy engine (AXI) --+--> ingress --> ordering --> tag pipeline --+--> data array (8 banks, SECDED)
 host I/O (AXI) -----+    (WFQ)       queue        (commit point)  |        ^
 host requests ------+                  ^   ^        |     ^       |        | fills
                                        |   |        v     |       v        |
 host cache <--> host agent ------------+---+   directory  |  MSHR file   write-back buffer
  (request, write-back,   completions       (dsy_hod)     |        \          /
   recall, grant channels)                   events ------+    memory scheduler (WFQ) --> memory AXI 512-bit
 APB --> registers, error log, counters, interrupt
```

## Build sizes

| Parameter | Default | Range | Tested builds |
| --- | --- | --- | --- |
| CAPACITY_KIB | 1024 | 128 to 1024 | 1024, 128 |
| NUM_WAYS | 16 | 8 to 16 | 16, 8 |
| NUM_PORTS (client) | 8 | 4 to 8 | 8, 4 |
| NUM_MSHRS | 128 | 32 to 128 | 128, 32 |
| NUM_PARTS | 8 | 1 to 8 | 8, 1 |

The default build is every upper end; the `small` build is every lower end
(128 KiB, 8 ways, 4 client ports, 32 MSHRs, 1 partition).

## Layout

| Folder | Contents |
| --- | --- |
| rtl/ | the RTL, with the file list `rtl/dsy_l2_slice.f` and the shared include files |
| dv/ | top-level testbench (`dv/top`), unit testbenches (`dv/unit`), bound assertion checkers (`dv/sva`), mutant table (`dv/mutants`), test inputs (`dv/tests/cases`) |
| formal/ | SymbiYosys proofs |
| model/ | rumur models of the host ownership protocol |
| doc/ | interface specification, microarchitecture, registers, fair sharing, host protocol, design review |
| sw/ | C register header |
| syn/ | OpenROAD flow configuration and constraints |
| scripts/ | the short scripts the Makefile calls |

## Test command

```
make lint elab test
```

`make lint` runs Verilator `-Wall` and slang on both shipped builds, `make elab`
elaborates both in Yosys and fails on any latch, combinational loop, undriven or
multiply driven net, and `make test` builds every testbench and runs every
listed test with assertions on, from random initial state, on fixed seeds. It
ends with a line `N passed, N failed`. `make formal` runs the proofs and `make
model` the protocol models, both outside CI for now. `.ci/run` runs the same
targets and the mutants due.

## Features

What works in this release, each covered by the tests named in the test lists:

- Client ports with per-partition ready bits, 32- and 64-byte reads with byte
  masks, one- and two-beat writes, malformed-request rejection, out-of-order
  responses with backpressure, and response space reserved at issue, returned
  by a miss at commit and reserved again at fill.
- Copy-engine and host I/O AXI4 slave ports: INCR bursts cut into 64-byte
  chunks, SLVERR for unsupported bursts with no state change, B only after
  every chunk has committed, reads returned in AR order, and host I/O writes
  made visible in arrival order.
- Ingress admission weighted fair by partition (19-bit virtual times with the
  reciprocal residue carried), under per-partition ordering-queue quotas.
- The 128-entry ordering queue: per-line order, parking with every wait reason,
  level-sensitive resource wake-up, host-write sequence order, and one issue
  per cycle weighted fair across partitions.
- The tag pipeline: one lookup per cycle with no stall, forwarding of tag,
  mask, PLRU and write-back state to younger operations of a set, partitioned
  tree PLRU, writes that allocate without a fill under per-sector byte masks,
  tag parity, and the commit stream that the testbench replays.
- The data array: eight banks with SECDED per 64-bit word, one in-order queue
  per bank, read-modify-write, fill merge under the byte mask, scrubs and
  poison codewords.
- The MSHR file (128 entries, 256 reads in flight, secondary-miss merging,
  deferred answers when a port is full), the write-back buffer (masked
  write-back, same-line write order) and the memory scheduler (weighted fair
  by partition per 64-byte beat, poison carried on WUSER and RUSER).
- APB registers: configuration per partition, error log, counters and
  interrupt (register specification), with the C header `sw/dsy_l2_regs.h`.
- The host-ownership directory (16K entries, 2048 sets of 8 ways, parity per
  entry) and the four host channels: host requests serialized with GPU
  traffic and granted with the line read at their commit, write-back channel
  messages as completions that never wait for requests, recalls to shared and
  to invalid with no recall ahead of an unacknowledged grant, directory
  eviction, directory writes forwarded through the tag pipeline, parity
  errors recalled and logged, and directory counters. The protocol is
  model-checked (`make model`).

Not built yet: the atomic ALU (atomics answered with ERR), the maintenance
engine and the recall-wait pool of the ordering queue.

## Measured results

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Unloaded hit latency, request handshake to first response beat | at most 14 cycles | 12 cycles | `make test` (top/target_hit_latency) |
| Lookups per cycle, eight ports of random sector reads that hit | at least 0.95 | 1.000 | `make test` (top/target_lookups) |
| Streaming misses, R bandwidth against the 200-cycle memory | at least 0.90 | 0.873 (missed) | `make test` (top/target_stream) |
| Lint, Verilator -Wall and slang, both shipped builds | clean | clean | `make lint` |
| Latches, loops, undriven and multiply driven nets | none | none | `make elab` |
| Tests | all pass | 124 of 126 passed in the last full run; the two failures were test faults, corrected and since passing when rerun alone | `make test` |
| Host protocol models | no error | no error, and each rule's counterexample found with the rule off | `make model` |
| Proofs at small sizes | pass | 5 of the 7 proofs rerun on the final tree, all passed; depths in the known-issues file | `make formal` |


## Known issues

See `KNOWN_ISSUES.md`.
