# Dursey-L2

Dursey-L2 is a memory-side L2 cache slice for a data-center GPU, written in
Verilog-2005 with a SystemVerilog testbench. The slice owns one address range of
GPU memory: eight client ports from the GPU network, a copy-engine AXI port and
an ordered host I/O AXI port reach it, and it is the only writer of the memory
behind it. Its commit stage decides the order of every access to a line.

```
 client ports 0..7 --+                                         +--> responses
 copy engine (AXI) --+--> ingress --> ordering --> tag pipeline --+--> data array (8 banks, SECDED)
 host I/O (AXI) -----+    (WFQ)       queue        (commit point)  |        ^
                                        ^               |          |        | fills
                                        | events        v          v        |
                                        +---------- MSHR file   write-back buffer
                                                        \          /
                                                    memory scheduler (WFQ) --> memory AXI 512-bit
 host ownership channels <--> host directory (16K entries, read and written by the tag pipeline)
 APB --> registers, error log, counters, interrupt
```

## Build sizes

| Parameter | Default | Range | Tested builds |
| --- | --- | --- | --- |
| CAPACITY_KIB | 1024 | 128 to 1024, a power of two | 1024, 128 |
| NUM_WAYS | 16 | 8 or 16 | 16, 8 |
| NUM_PORTS (client) | 8 | 4 to 8 | 8, 4 |
| NUM_MSHRS | 128 | 32 to 128 | 128, 32 |
| NUM_PARTS | 8 | 1 to 8 | 8, 1 |

The default build is every upper end; the `small` build is every lower end
(128 KiB, 8 ways, 4 client ports, 32 MSHRs, 1 partition), and the `mixed`
test build takes 8 ways and 32 MSHRs with 1 MiB, 8 ports and 8 partitions.
Every top-level test but the soak runs on the default build, and the random
mixed test and some of the directed feature tests also run on the small and
mixed builds. A
line of `dv/top/tests.list` names its build (`top`, `top_small` or
`top_mixed`), and the builds are in `dv/top/configs.list`.

## Layout

| Folder | Contents |
| --- | --- |
| rtl/ | the RTL, with the file list `rtl/dsy_l2_slice.f` and the shared include files |
| dv/ | top-level testbench (`dv/top`), unit testbenches (`dv/unit`), bound assertion checkers (`dv/sva`), mutant table (`dv/mutants`), test inputs (`dv/tests/cases`) |
| formal/ | SymbiYosys proofs |
| model/ | rumur models of the host ownership protocol |
| doc/ | interface specification, microarchitecture, registers, fair sharing, host protocol, formal proofs, design review |
| sw/ | C register header |
| syn/ | OpenROAD flow configuration and constraints |
| scripts/ | the short scripts the Makefile calls |

## Test command

```
make lint elab test coverage formal mutants
```

`make lint` runs Verilator `-Wall` and slang on both shipped builds, `make elab`
elaborates both in Yosys and fails on any latch, combinational loop, undriven or
multiply driven net, and `make test` builds every testbench and runs every
listed test with assertions on, from random initial state, on fixed seeds. It
ends with a line `N passed, N failed`. The same builds count lines, branches
and cover points, and `make coverage` merges the counts of every passing test
and fails under 90% of the RTL's lines or branches, on a cover point that was
never hit, or on a covergroup bin that was never hit and is not listed with
its reason in `KNOWN_ISSUES.md` (test plan, sections Coverage and Functional
coverage). `make formal` runs the SymbiYosys
proofs described in the formal proofs document, one per core, prints a line
per proof and a tally, and fails on any failed or undecided proof. `make
mutants` runs the mutant table (`dv/mutants/mutants.tsv`, deliberate
test bugs, each a one-line RTL fault). It applies each row to a copy of the tree, builds the row's bench in
the copy, from relative paths and with the flags of `make test`, and runs the test, or the eqy or SymbiYosys
equivalence proof, that the row names. It prints one line a row and a tally,
and fails on a row that survives, does not build or is not decided, and on
more than two waivers. `.ci/run` runs these six targets in this order, with
elaboration beside lint and the proofs beside the coverage merge, and prints
the time of each step.

`make test`, `make formal` and `make mutants` each hand their jobs to one make
with as many job slots as the machine has cores (`JOBS`, from `nproc`). The
C++ compiles of every Verilator build take their slots from that make too, so
a build never adds its own parallel jobs on top of running tests. Jobs can
start longest first, by the CPU seconds listed in `dv/costs.txt`, and a job
that the file does not list starts before all others, so a new long test
cannot be left to the end. Unit benches compile their C++ at -O0. The top-level and
ordering-queue benches compile the model's evaluation code at -O1 and their
testbench coroutines at -O0 (`dv/verilator_opt.mk`), because gcc spends most
of the build on the coroutines and the simulation time goes to the model.
Every build, test, proof and mutant row prints its wall and
CPU time, each target writes the CPU seconds of its jobs to
`build/<target>/costs.txt`, and `make costs` gathers them into `dv/costs.txt`.
When ccache is installed, the Verilator runtime library is compiled once and
shared between the builds of `make test` and the mutant copies. The model
files of two builds rarely match, even where only one module differs, because
Verilator numbers its temporaries across the whole design and every model file
includes one precompiled header of all modules. So a bench that three or more
mutant rows rebuild (the data array and the ports) is built for those rows
without module inlining and without dataflow temporaries (`-fno-inline
-fno-dfg`). Its first row fills the cache, and the other rows wait for it and
then recompile only the files of the mutated module. `.ci/run` installs ccache and keeps its cache under
`build/`, so a clean clone starts with an empty cache.

`make model` runs the protocol models, outside CI.

`make soak SEEDS=N` runs the randomized soak, also outside CI. It builds the
default, small and mixed builds once, as `make test` does but without the
coverage counters, and runs top/soak on seeds 1000 to 1000+N-1 of each, two at
a time. A seed runs every source at once under the reference model: all client
ports with reads, writes and every integer and floating-point atomic, the copy
engine, host I/O and the host agent, while maintenance commands of every kind
and scope, way-mask, quota and weight changes, injected data, tag, directory
and memory read errors and new backpressure settings follow each other, with a
reset of the slice, the memory and the host agent between its two phases (test
plan, section Soak). Every request must be answered within 10,000 cycles,
plus the time that the soak's quota writes let a partition's queued operations
take to drain (test plan, section Soak), and at the end every source is
drained and memory and the host's copies are compared with the order after a
whole-cache clean-invalidate. The script
prints one line a seed (build, seed, PASS or FAIL, cycles, wall and CPU
seconds) and a tally per build and in all, and fails on any failure.
`make soak SOAK_ARGS=+soak_wide` adds memory write errors and partitions
disabled under traffic to the actions. The soak does not check the error log,
and it leaves out malformed requests, unsupported bursts and host-poisoned
words (`KNOWN_ISSUES.md`, section Soak).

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
  per bank, read-modify-write, fill merge under the byte mask, poison
  codewords, every ECC event counted, the scrub's included, and every
  corrected word scrubbed through a four-deep scrub queue per bank.
- Far atomics in the data banks, one pipelined ALU per bank after the
  correct stage: int32 and int64 add, signed and unsigned min and max, and,
  or, xor, exchange and compare-swap, and fp32, fp16 and bf16 add, min and
  max with round to nearest even and subnormals kept. An atomic's result is
  forwarded to a read or atomic of its row that follows closely, an atomic
  that misses fetches its half and runs when the fill is in, and an atomic on
  an uncorrectable word leaves the poison codeword and answers poison. An
  atomic whose own fetch ends in a memory read error answers ERR and changes
  nothing. The ALU is checked against vectors from
  Berkeley SoftFloat (`scripts/gen_atomic_vectors.py`), alone and through a
  data bank.
- The MSHR file (128 entries, 256 reads in flight, secondary-miss merging,
  deferred answers when a port is full, allocations that park on the release
  of a locked way), the write-back buffer (masked
  write-back, same-line write order) and the memory scheduler (weighted fair
  by partition per 64-byte beat, poison carried on WUSER and RUSER).
- APB registers: configuration per partition, error log, counters and
  interrupt (register specification), with the C header `sw/dsy_l2_regs.h`.
- Maintenance: clean, invalidate and clean-invalidate by address range, by
  partition with a way mask, or for the whole cache, walked line by line or
  set by set at one issue slot in every MNT_INTERVAL cycles alongside
  traffic, done only once the write-backs outstanding at the end of the walk
  are acknowledged, with status, progress and counters. A set walk handles
  each way of a set at most once, so traffic that refills a set cannot hold
  the walk there, and a set step that traffic sends back twice holds its set
  in the ordering queue until it is done. Way-mask writes that remove ways
  clean and invalidate the partition's lines there, taking turns with a
  waiting command.
- Forward progress under contention: a write-back channel half of an absent
  line or a maintenance step sent back for want of a write-back entry reserves
  the next one its partition frees and keeps it until it commits or waits for
  an MSHR or a way, and the holding step issues only with its entry free and
  its set held. Freed recall room goes to the operations waiting for it,
  oldest first by admission, and an allocation sent back twice because
  operations in flight hold its ways takes a hold on its set, which
  completions pass, so its retry meets no held way (interface specification,
  Send-back reasons and Write-back entry reservations). The bounds of the
  reservations, the allocation hold and the recall room are asserted by bound
  checkers in every top-level test. A client that
  holds its response channel delays other partitions only for the time it
  holds it (interface specification, Response acceptance).
- Partitions: way masks, quotas and weights change under traffic, and the
  4:2:1:1 fair-share target is met at the top level for tag slots and memory
  bandwidth.
- Host ownership: a 16K-entry, 8-way directory of the lines the host CPU
  caches, read in the tag pipeline's RAM stage and decided at commit, with
  ReadShared and ReadUnique requests serialized by line with GPU traffic,
  grants carrying the line's data with a poison bit per word, a write-back
  channel that always accepts evicts and recall answers and stores the words
  the host marks poisoned as poison, recalls for sys-scope reads of exclusive lines,
  for writes and atomics to held lines and for directory evictions, a
  directory entry that a host request takes at the fetch that brings its line
  in, or at the answer of the directory eviction it sent, and keeps until its
  grant, so no other request can take it, a
  recall-wait pool that keeps recall waiters out of their partition's queue
  quota, and directory parity errors logged as uncorrectable. A record of the
  outstanding recalls, kept apart from the directory RAM, holds recalls to one
  per line even when a parity error loses an entry. The protocol is
  model-checked (`make model`) and the directory decision is proved at one set
  (`make formal`).

## Synthesis and timing

`make synth` runs the OpenROAD flow's Yosys synthesis on the full 1 MiB build
with the configuration and constraints in `syn/`, and `make synth SYNTH_KIB=128`
runs the 128 KiB build with the other parameters at their defaults. RAM wrappers
over 4,096 bits, and 1R1W wrappers of 16 rows or more from 2,048 bits, are built
from the platform's fakeram7 and fakeregfile macros. The target fails when a macro view is missing,
when the flow infers any other array over 4,096 bits, or when the flow stops.
OpenSTA then times the netlist at the slow corner (`syn/sta.tcl`), with
recovery and removal checked at every flop that the synchronized reset clears.
This is done before placement, when nothing buffers a net, so the synchronized
reset is timed as an ideal net, as the clock is before its tree: its release
reaches every flop between 5% and 30% of the period after the clock. Its tree
is timed in the tiles, and the buffering of other high-fanout nets is left to
layout. `scripts/timing_report.py`
prints the cells and area of every top-level unit, the macros, the worst setup,
recovery and removal slack, the twenty worst paths grouped by start and end unit and the worst path
into each fair scheduler. It fails on a missing or unparsed report and when
timing is not met.

Nothing buffers a net before placement, so a net that reaches many macro pins
is slow there however little logic is in front of it. The mask RAM's
addresses, the write addresses of the tag and PLRU RAMs, and the directory's
addresses and write data therefore come straight from registers, most of them
with one copy per way. The tag and PLRU RAMs read the set of the operation in
its issue cycle, straight from the ordering queue's payload RAM, so the queue
sends the set in one copy per way, each behind its own select register. `make time_unit UNIT=tag_pipe` (or
`hod`) synthesizes one unit with its files in `syn/<unit>/` and times it the
same way, with every port given the slice's 30% share of the period.

### Cells and area by unit

The table gives every unit of the small build (128 KiB, 8 ways, 4 client ports,
32 MSHRs, 1 partition) as `scripts/timing_report.py` printed it for the
synthesis of the small build on commit d9b84e8, when `make pnr` still laid the
slice out whole. The macros are 192
fakeram7_256x32, 206 fakeregfile_128x64, 135 fakeregfile_32x46 and one
fakeregfile_64x64. Before placement the worst setup slack at the slow corner is
+52.7 ps with no failing endpoint. The worst paths run from the commit stage's
host check in the tag pipeline (`u_tag_pipe/u_commit/tp_dir_match_s4`) through
each bank's issue logic to the row register of its data RAMs. About 840 ps of
that path is one unbuffered gate that drives 32 macro inputs, which placement
will buffer. The script exits with an error after its unit and path tables on
this netlist, because synthesis flattened the small build's ingress and
ordering-queue schedulers into their units and the scheduler report finds no
pins by name. The scheduler figures are therefore only those of `make synth`
below. A breakdown by unit at 1 MiB has not been measured on this RTL.

| Unit | Cells | Area (um2) |
| --- | ---: | ---: |
| data array, 8 banks (`u_data_array`) | 435,381 | 121,257.1 |
| host directory (`u_hod.u_dir`) | 16,942 | 37,127.5 |
| ordering queue (`u_hnq`) | 180,052 | 25,786.6 |
| 4 client ports (`g_client[*].u_port`) | 49,592 | 15,507.9 |
| MSHR file (`u_mshr`) | 75,481 | 11,495.1 |
| tag pipeline (`u_tag_pipe`) | 25,945 | 10,633.9 |
| copy-engine port (`u_ce_port`) | 23,126 | 8,129.6 |
| host I/O port (`u_hio_port`) | 23,153 | 8,117.3 |
| memory scheduler (`u_mem_sched`) | 42,053 | 5,626.3 |
| write-back buffer (`u_wbb`) | 20,270 | 4,689.8 |
| host write-back channel (`u_hod.u_wb`) | 24,495 | 3,302.7 |
| host grant channel (`u_hod.u_gnt`) | 20,752 | 3,206.3 |
| host recall channel (`u_hod.u_rcl`) | 7,273 | 1,050.7 |
| ingress (`u_ingress`) | 5,322 | 815.8 |
| maintenance (`u_maint`) | 5,732 | 720.6 |
| registers (`u_regs`) | 5,167 | 652.2 |
| top level and reset synchronizer | 2,330 | 223.4 |
| total | 963,066 | 258,342.8 |

The same build on commit 565fbee, with two fakeram7_256x256 a data word, was
916,552 cells and 362,830.1 um2, of which the data array was 229,658.9 um2.
Since then the ordering queue has grown by 32,486 cells, the tag pipeline by
1,511 and maintenance by 511.

## Place and route

The slice is too large to lay out whole on these machines. Its small build
synthesizes to 963,066 cells (commit d9b84e8), and the flow routes about
30,000 cells an hour here. `make pnr` therefore lays it out unit by unit: each
unit of the small build (128 KiB, 8 ways, 4 client ports, 32 MSHRs, 1
partition) is a tile that goes through the whole stock flow, from synthesis to
detailed route, the router's DRC check and extraction. Every tile takes the
shared configuration `syn/unit.mk` and the slice's constraints
`syn/constraint.sdc`, and its own `syn/<tile>/config.mk` holds only what differs
(the top module, its parameters and, where needed, the die size). The tiles are
listed in `syn/tiles.list`. Identical instances are laid out once, so one client
port stands for all four and one data bank for all eight. The two AXI ports
differ in their source number and get a tile each.

The clock is 333 MHz at the slow (WC) and fast (BC) corners. Every port gets the
slice's budget of 30% of the period as its maximum delay. For hold, an output
must stay unchanged for 5% of the period (150 ps) after the clock, and an input
counts on 100 ps of that (minimum delay 100 ps), so the hold of a path between
two tiles is checked on both sides of the boundary, with 50 ps left for the
clock skew between the tiles. These delays are taken from the clock's arrival at one of the
tile's own registers, because the blocks around a tile hang off the same clock
tree. Taken from the clock port, every input would have to make up the whole
insertion delay with hold buffers, and the first data-bank run stopped at the
resizer's buffer limit that way. A tile's reset input is the output of the
slice's reset synchronizer, a register on the same clock, so it gets the port
delays of any other input, and recovery and removal are timed at every flop it
clears, through the reset tree that the tile's own flow builds. Only the slice's
external reset, which reaches the synchronizer alone, is a false path. Hold is
repaired to 20 ps past zero, because the fast corner moves by about that much
from placement estimates to extracted parasitics.

Because the slice is never laid out whole, some paths are timed nowhere: the
wiring between tiles, including the synchronized reset's route to each tile,
and clock skew between tiles beyond 50 ps. A path that crosses from one tile
into the next is also timed against 30% of the period on each side, which
leaves up to 140% of the period for the two tiles' own logic together, so
setup across tile boundaries is timed only by `make synth`, before placement.

A tile meets sign-off when every net is routed, the router reports no DRC
violation, and neither corner has negative setup or hold slack on extracted
parasitics. After a tile's flow, `syn/pnr_sta.tcl` loads the last step reached
and `scripts/pnr_report.py` prints its figures (cells, macros, area,
utilization, worst slack and TNS of setup and hold and the worst recovery and
removal slack at each corner, wire length,
DRC count, worst path, and the flow's wall time and peak memory summed and taken
over its step logs). Timing uses extracted parasitics after route and placement
estimates before. `make pnr` runs the tiles two at a time at most, fewer when
the machine has under six cores or too little memory for the figures in
`syn/tiles.list`, and then prints one row a tile. It fails when a tile's report
is missing or cannot be parsed, and passes only when every tile meets sign-off.
`make pnr_unit UNIT=<tile>` runs one tile.

### Tiles and the units they stand for

Most units fit a tile whole. Three are too large for these machines, and they
are laid out smaller or in parts, as described below the table.

| Tile | Unit of the small build | Laid out |
| --- | --- | --- |
| `ingress` | ingress arbiter | whole |
| `hnq` | ordering queue | 40 of its 128 entries |
| `tag_pipe` | tag pipeline, 8 ways | whole |
| `tag_pipe16` | tag pipeline at the default 16 ways, 128 KiB | whole |
| `data_bank` | one of the 8 data banks, with its atomic ALU and data RAMs | whole, at 128 KiB with the other parameters at their defaults |
| `data_mop` | miss-operation table of the data array | 4 of its 8 slots |
| `data_rsp_join` | response join of the data array | whole |
| `mshr_fill`, `mshr_fetch`, `mshr_answer` | the MSHR file's fill, fetch and answer units | whole |
| `client_port` | one of the 4 client ports | whole |
| `axi_port_ce`, `axi_port_hio` | copy-engine and host I/O ports | whole |
| `mem_sched` | memory scheduler | whole |
| `wbb` | write-back buffer | whole |
| `hod_dir`, `hod_req`, `hod_gnt`, `hod_wb`, `hod_rcl` | host directory and host channels | whole |
| `maint` | maintenance engine | whole |
| `regs` | registers and error log | whole |

The cell counts below are of the small build's synthesis (commit d9b84e8) for
whole units, and of synthesis-only runs on the RTL of commit 2197a53 for the
tiles, the whole MSHR file and the 8-slot miss-operation table.

The ordering queue is 180,052 cells at its 128 entries, so its tile builds it
with `HNQ_DEPTH=40`, which is 71,661 cells after synthesis (commit 13af6c9).
Forty entries is the shortest queue of those tried that its unit bench passes.
The bench takes the depth as a parameter, and built with `-GHNQ_DEPTH=40` it
passed all 39 lines that `dv/unit/hnq/tests.list` had at that commit. At 32
entries (about 57,000 cells) `alloc_hold_mix@30` and `@31` failed their throughput check behind a
stalled source, with 486 and 487 operations of the other sources finished
against the 500 the test asks for, because a short queue leaves too few entries
to the others. At 36 entries `wake_hold@37` failed the maintenance-hold
assertion (known issues, Design weaknesses). Each entry is a row of the same
collapsing array at any depth, so an entry's own paths are those of the full
queue. What grows with depth is the search across the entries for the oldest
ready one and for a line already queued, about six levels deep at 40 entries
and seven at 128, and those paths of the full queue are timed only before
placement, by `make synth`. At 71,661 cells the tile is larger than anything
routed here so far, and it needs the machine to itself.

The MSHR file is 77,133 cells at 32 MSHRs, the lower end of its range, so it is
split at its sub-unit boundaries. The fill unit with its beat FIFO and keep-mask
RAMs (39,624 cells), the fetch unit (5,875) and the answer unit (3,801) are
tiles of their own, built with the parameters the file gives them. The file's
own table and its round-robin pickers, about 27,800 cells, can be built only
around the three sub-units and are not a tile. Their paths are timed by
`make synth`.

The data array's logic outside the banks is the miss-operation table and the
response join, each a tile, and the array's own glue, which `make synth` times
with the rest of the slice. The array builds the table with 8 slots, 79,585
cells alone, because each of the eight banks has its own pick over every slot's
sectors. Its tile builds it with 4 slots (37,900 cells), where each slot is the
same row and each bank's pick is 4:1 instead of 8:1. The array fixes the slot
count, so no bench runs the table at 4 slots.

### Results by tile

The table gives every tile run so far, as `scripts/pnr_report.py` printed it
for the last step each flow reached. Each run is `scripts/run_flow.sh unit`, the
command of `make pnr_unit UNIT=<tile>` and of each tile of `make pnr`, two tiles
at once on a machine shared with other work, from commit 2197a53 unless the row
names another. Slack is in
picoseconds, with extracted parasitics after route and placement estimates
before. Wall time and peak memory are those of the whole flow, as
`/usr/bin/time -v` measured them (the largest single process for memory).

| Tile | Last step reached | Cells, macros | Utilization | Setup WC | Hold WC | Setup BC | Hold BC | DRC | Wall time | Peak memory | Sign-off |
| --- | --- | --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- |
| `regs` | final | 6,486 | 45% | +672.6 | +84.1 | +964.1 | +37.7 | 0 | 22 min | 4.0 GB | met |
| `ingress`, 10% | final | 11,038 | 15% | +742.3 | +91.0 | +1405.5 | +40.7 | 0 | 138 min | 7.0 GB | met |
| `hod_rcl` | final | 7,408 | 42% | +544.1 | +96.8 | +911.6 | +48.5 | 0 | 47 min | 3.5 GB | met |
| `client_port` | clock tree (global route overflow) | 16,301, 25 | 43% | +765.3 | +83.6 | +1074.0 | +0.6 | - | 23 min | 0.8 GB | missed |
| `client_port`, 30%, second attempt, commit 80254b3 | clock tree (global route overflow) | 16,573, 25 | 33% | +868.5 | +83.6 | +1065.7 | -2.4 | - | 38 min | 0.9 GB | missed |
| `hod_req` | floorplan (pin placement) | 1,556 | 56% | +1081.2 | +88.9 | +1143.0 | +41.5 | - | 2 min | 0.3 GB | missed |
| `hod_req`, 25% with pins one track apart, commit 31af897 | final | 998 | 23% | +1006.8 | +92.9 | +1112.9 | +42.2 | 0 | 5 min | 1.4 GB | met |
| `hod_dir` | placement (detailed placement) | 28,590, 128 | 41% | +816.9 | +66.9 | +1012.8 | +28.3 | - | 31 min | 1.2 GB | missed |
| `tag_pipe16`, 30%, commit d12fba0 | placement (clock tree's detailed placement) | 41,669, 48 | 31% | -41.7 | +55.1 | +541.9 | +0.9 | - | 18 min | - | missed |
| `tag_pipe16`, 30% with a 4 um halo, second attempt, commit 31af897 | detailed route, stopped by hand at 21 GB halfway through its first pass | 43,951, 48 | 32% | +33.8 | +17.2 | +610.8 | -0.2 | - | - | 21 GB when stopped | not run to the end |
| `hod_gnt` | detailed route, stopped by hand in its first repair iteration to leave memory for the `tag_pipe16` route | - | - | - | - | - | - | - | - | 7.4 GB | not run to the end |
| `hod_dir`, 35% with a 4 um halo, second attempt, commit 6d82ed2 | clock tree (global route stopped by hand in its fourth round of overflow repair after 85 minutes) | 51,677, 128 | 41% | -1788.6 | +28.2 | -1030.7 | +0.8 | - | 142 min | 3.0 GB | missed |
| `maint`, commit 6d82ed2 | final | 6,672 | 43% | +1540.0 | +80.9 | +1824.7 | +37.1 | 0 | 56 min | 3.4 GB | met |
| `axi_port_ce`, commit 6d82ed2 | final | 26,721, 18 | 42% | +858.7 | +74.3 | +1050.3 | +36.9 | 0 | 66 min | 10.9 GB | met |
| `axi_port_hio`, commit 6d82ed2 | detailed route, stopped by hand at 60% of its first pass to leave memory for a timed CI run | - | - | - | - | - | - | - | 35 min | 8.9 GB when stopped | not run to the end |
| `mshr_fetch`, commit e360fbc | final | 7,191 | 46% | +1407.9 | +104.0 | +1804.4 | +50.5 | 0 | 13 min | 3.3 GB | met |
| `hod_rcl`, commit e360fbc (with the requester tag of the recall record) | final | 10,818 | 41% | +358.3 | +84.8 | +804.2 | +37.6 | 0 | 20 min | 4.4 GB | met |
| `mshr_answer`, commit e360fbc (with the quiet fills) | final | 5,488, 14 | 44% | +809.4 | +81.2 | +1024.2 | +25.1 | 0 | 11 min | 3.1 GB | met |
| `data_rsp_join` | global route (detailed route killed) | 40,434 | 42% | +1071.4 | +100.3 | +1596.4 | +48.5 | - | 67 min | 9.0 GB | missed |
| `data_bank`, commit 8271fe9 | final | 41,319, 24 | 41% | +516.9 | +65.8 | +881.1 | +7.7 | 0 | 72 min of detailed route | 16.7 GB | met |
| `tag_pipe`, commit 8271fe9 (16 ways then), 30% | clock tree (global route did not converge) | 45,253, 48 | 32% | +0.1 | +1.2 | +619.5 | -23.1 | - | over 3 h 20 min | - | missed |

The worst setup path of `regs` runs from `apb_paddr[6]` to `mnt_ways_wr` and
that of `hod_rcl` from `done_line[5]` to `line_rcl_shared`, both from an input
to an output, which leaves 40% of the period after the two port budgets.

`client_port` failed in global route at 40% utilization (GRT-0116), with 135
tracks left overflowing, spread over M2 to M7, around its 25 response-queue RAMs
(fakeregfile_32x46). Its configuration now asks for 30%. `hod_req` stopped at
pin placement (PPL-0024), because 803 port bits need a 77 um die perimeter and
1,556 cells at 40% gave 66 um. At 25% it stopped there again (784 sites for
803 pins), and with its pins one track apart, as in the ingress tile, it met
sign-off. The second attempt of `client_port`, at 30%, failed global route
again, so after two attempts its best figures are those of the first run's
clock tree above. `hod_dir` and the 16-way tag pipeline on its grouped mask
read (commit d12fba0) both failed detailed placement with cells that found no
legal site in the 4 um channels between their macros (DPL-0036, two buffers of
a RAM's read data in `hod_dir`, two leaf clock buffers after the clock tree in
`tag_pipe16`). The 16-way tile's slack figures are those of its placement,
before timing repair. Both now ask for a 4 um halo (and `hod_dir` for 35%),
and their second attempts were then started (`tag_pipe16`, below) or configured and not run (`hod_dir`).
The second attempt of the 16-way tile passed the clock tree and, for the first
time, global route, with no overflowing track on any layer (17.6% of the
routing resource used). Its slack after global route, on placement estimates,
is +33.8 ps for setup at WC and -0.2 ps for hold at BC, which the repair after
detailed route is there to take up. Its detailed route reached 21 GB halfway
through its first pass, beside another tile's route on this 23 GB machine, and
was stopped before the kernel's out-of-memory handler took it, so the tile
needs the machine to itself for its route.

The second attempt of `hod_dir` (35%, 4 um halo, commit 6d82ed2) placed its
cells and passed the clock tree, but its worst setup slack after the clock
tree was -1788.6 ps at WC (TNS -488,784.3 ps), on the path from the `wr_set`
input through the write forwarding of the directory view to `view_entries`,
an input-to-output path that the two port budgets leave 40% of the period.
Global route then left tracks overflowing and was still in its fourth of 30
rounds of overflow repair after 85 minutes, at about 20 minutes a round, and it
was stopped. After two attempts `hod_dir` is a listed miss. Its best figures
are those of the first attempt's placement (+816.9 ps setup at WC), which
stopped at detailed placement. In the slice the same path runs from the
commit stage's register to its directory check, and `make synth` times it
there (Synthesis).

`maint` (commit 6d82ed2) met sign-off in 56 minutes at 3.4 GB, with its
worst setup path from `mn_pres_slot_q[0]` to the `mnt_op` output.
`hod_gnt` met it in 88 minutes at 7.5 GB, and `axi_port_ce` in 66 minutes at
10.9 GB, its worst setup path from the `s_rready` input into a read-reorder
RAM. The two AXI ports are one module with different source numbers, so
`axi_port_hio` is laid out as well. Its run was stopped in detailed route at
8.9 GB, beside the `axi_port_ce` route at 10 GB, to leave the memory that a
timed CI run needed.

The ingress tile is pin-bound, with 6,053 port bits against 853 um2 of cells.
At 40% its first run stopped at pin placement, so its die is sized for its pins
(10% utilization, pins one track apart). At 10%, routability-driven global
placement went back to its snapshot at each of 18 rounds and was still at 57%
overflow after 5,000 iterations, and it took 21 minutes. Its configuration now
turns the routability rounds off for the next run. The run at 10% went on to
meet sign-off. Its detailed route had 6,985 violations after the first pass,
most of them M2 end-of-line keep-outs beside the pin ring, and none after 84
minutes of repair at 7.0 GB.

`data_rsp_join` passed global route, and its detailed route was killed by the
kernel's out-of-memory handler after 27 minutes of its first pass, at 9.0 GB,
while the ingress route (6.5 GB) and other work shared the machine. Its second
attempt, on commit a43e1ed with no other route beside it, met sign-off
(Tiles with the reset release and hold budget timed).

The data-bank and tag-pipeline rows are from the earlier runs described in the
known issues (Synthesis and timing). The data bank's detailed route took 72 minutes on four
threads at 16.7 GB. The tag pipeline failed global route on congestion at 40%
(7,544 overflowing tracks, 4,117 on M6, mostly among the mask and tag RAMs'
read data), and at 30% it had not cleared the overflow after 3 hours 20
minutes, so its figures are those of its clock tree step. The other tiles have
not been run.

The tag-pipeline runs above picked the line's mask in the commit stage, from
the read data of all 16 ways. The masks are now read a stage earlier and picked per group of
four ways (microarchitecture document, Hit latency budget). To see what that
does to routing demand, we ran the 16-way tile at 30% (`syn/tag_pipe16/`)
through placement on the RTL before the change (commit 2197a53) and after it
(commit fd375c3). The table gives the placer's own routing estimate for its
best routability iteration, and the worst slack after detailed placement on
placement estimates, before any timing repair.

| Figure | Mask picked at commit | Mask picked per group |
| --- | ---: | ---: |
| Cells after synthesis | 34,741 | 36,439 |
| Placement HPWL | 821,673 um | 660,200 um |
| Overflowing routing tiles | 5,125 (3.00%) | 2,971 (1.71%) |
| Total routing overflow | 380.6 | 242.8 |
| Weighted routing congestion | 1.168 | 1.154 |
| Worst setup slack, WC | -15.6 ps | -41.7 ps |

Both worst paths are the input-to-output path through the commit stage's host
check above. A wire-density map of the placed nets (each net's length spread
over its bounding box) shows where the demand is. Before the change the hot
spots were in the open core just beside the largest block of macros, where the
2,048 bits of mask read data met. After it they lie along the pin edges of the
macros, where each macro brings all its pins out on one side into the 4 um
channel between neighbours. With a 4 um halo (8 um channels) the best iteration
left 2,668 tiles (1.53%) overflowing, with a total of 263.7 and a higher
weighted congestion (1.181), so the tile kept the 2 um halo at first. Placement
is only an estimate here. The tile's later runs, with a 4 um halo after its
first attempt failed detailed placement, are in the table above.

An earlier `make pnr`, which laid the slice out whole, reached the floorplan
with all 534 macros placed and the power grid (commit d9b84e8). Its placement
needs 10 GB or more beside the tile routes, and it was not taken further.

### Tiles with the reset release and hold budget timed

The constraints above time the release of the synchronized reset at every
flop of a tile and keep the hold budget between tiles on the driving side.
The runs in the table above predate that: their reset input was a false path,
and their outputs were checked for hold against any arrival after -150 ps.
Their sign-off therefore stands only under the earlier constraints. The tiles
whose earlier runs met sign-off were laid out again with the present
constraints, two at a time, each with `scripts/run_flow.sh unit` as `make
pnr_unit` runs it. The runs of commits a56e5b4 and c777eac gave inputs no hold
credit at all (minimum input delay 0), which is stricter than the 100 ps that
the constraints now give, and their RTL is the same as this tree's.
`mshr_answer` stopped at the clock tree's hold repair with that budget,
because every input bit of its 14 write-data RAMs needed about 90 ps of
buffers at BC and the resizer reached its buffer limit (RSZ-0060), so it
ran again on commit bad28b0 with the 100 ps input budget. `axi_port_ce` was
stopped twice in detailed route by the kernel's out-of-memory handler with
that earlier budget (40,619 cells at global route, 12.2 and 10.3 GB), beside
other routes and test builds, and then met sign-off on commit bad28b0 at
33,928 cells, with a peak of 13.0 GB. `hod_wb` (commit 078ff80, the same RTL
and constraints as bad28b0) had not been laid out before, and met sign-off on
its first run. Recovery
and removal are the worst slack of each check at that corner, on extracted
parasitics.

`axi_port_hio` (commit a43e1ed, the RTL and constraints of bad28b0) met
sign-off on its first run to the end, and so did `data_rsp_join` (commit
a43e1ed), whose detailed route had been killed for lack of memory in its only
earlier run and needed 12.9 GB with no other route beside it. The data bank was laid out again with
these constraints. Its first run (commit a43e1ed) missed hold at BC by 6.5 ps
on the `mop_take` output, whose path from the scrub's age register through the
issue logic came out about 27 ps faster on extracted parasitics than on the
global-route estimate that hold repair works from. The bank's tile now repairs
hold to 40 ps past zero (`syn/data_bank/config.mk`), and its second run
(commit 755ee26, the same RTL) met sign-off, with 1,777 more cells. Its
detailed route took 80 minutes on two threads and peaked at 16.0 GB, against
16.7 GB on four threads in the earlier run, so on these tiles the router's
memory hardly depends on its thread count.

The 16-way tag pipeline (commit a43e1ed, 30% with a 4 um halo) passed global
route with no overflow, and its detailed route was killed by the kernel's
out-of-memory handler at 22.1 GB, 40% into its first pass, with only test
builds and another tile's placement beside it. The router reported 2,158 MB
at the start of the pass and 9,902, 17,961 and 20,793 MB at 10, 20 and 30%. Its global
route left 849,384 um of wire, against 323,160 um routed in the data bank.
This was its third attempt, and the tile is a listed miss (`KNOWN_ISSUES.md`,
Synthesis and timing).

The ordering-queue tile (40 entries, commit a43e1ed, with the plain give-back
turn) was run through global route only, because its detailed route would
need more memory than the 16-way tag pipeline's. It grew from 71,661 cells
after synthesis to 84,765 after placement and the clock tree, where its worst
setup slack at WC was -3.8 ps (TNS -6.5 ps), from the `rsp_credit[0]` input
into the occupancy count, on placement estimates. Hold and the reset release
had positive slack at both corners. Global route then left 124 tracks
overflowing (6 on M2 to 38 on M6) after its 30 extra rounds and
stopped (GRT-0116), after 20 minutes at 2.4 GB. That is its first attempt.

The memory scheduler (commit a43e1ed, its first run) routed with no DRC
violation and missed hold at BC by 3.7 ps (TNS -8.0 ps), on the read data
that passes from its `m_rdata` inputs straight to its `mr_data` outputs. Such
a path must be 50 ps long at the fast corner, and its four hold buffers gave
46.3 ps on extracted parasitics, after a repair to 20 ps past zero on the
global-route estimate. A second run with hold repaired 40 ps past zero, as
the data bank now has it, was not made, because its global route (44
minutes, with timing repair) and detailed route (57 minutes) did not fit in
the time left beside the other route. Its routed netlist passes the reset check of
`make gls`.

| Tile | Last step reached | Cells, macros | Utilization | Setup WC | Hold WC | Recovery / removal WC | Setup BC | Hold BC | Recovery / removal BC | DRC | Wall time | Peak memory | Sign-off |
| --- | --- | --- | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | ---: | --- |
| `hod_req`, commit a56e5b4 | final | 1,546 | 35% | +626.7 | +39.6 | +2013.7 / +55.7 | +934.8 | +15.6 | +2057.8 / +25.5 | 0 | 3 min | 1.2 GB | met |
| `hod_rcl`, commit a56e5b4 | final | 12,079 | 44% | +90.6 | +45.8 | +1859.5 / +47.0 | +696.2 | +12.3 | +1973.3 / +27.2 | 0 | 20 min | 4.2 GB | met |
| `regs`, commit a56e5b4 | final | 8,449 | 54% | +316.1 | +44.9 | +1508.6 / +68.7 | +799.1 | +10.6 | +1826.6 / +34.0 | 0 | 15 min | 4.0 GB | met |
| `maint`, commit c777eac | final | 9,404 | 54% | +1388.1 | +45.5 | +1622.8 / +45.5 | +1759.9 | +10.4 | +1856.6 / +25.5 | 0 | 12 min | 2.6 GB | met |
| `hod_gnt`, commit c777eac | final | 27,393 | 48% | +622.4 | +54.3 | +1935.9 / +78.7 | +1383.4 | +5.3 | +2030.3 / +33.7 | 0 | 49 min | 7.8 GB | met |
| `mshr_fetch`, commit c777eac | final | 7,632 | 48% | +1402.2 | +55.2 | +1918.7 / +75.6 | +1791.4 | +11.4 | +2018.0 / +32.9 | 0 | 13 min | 2.5 GB | met |
| `ingress`, 10%, commit c777eac | final | 18,992 | 22% | +664.3 | +38.8 | +1895.0 / +46.2 | +1358.6 | +6.9 | +1996.6 / +17.7 | 0 | 80 min | 7.4 GB | met |
| `axi_port_ce`, commit bad28b0 | final | 33,928, 18 | 44% | +771.2 | +72.5 | +1562.4 / +94.4 | +1006.9 | +10.7 | +1813.7 / +100.8 | 0 | 41 min | 13.0 GB | met |
| `hod_wb`, commit 078ff80 | final | 31,164 | 48% | +676.7 | +94.6 | +2039.8 / +98.3 | +958.0 | +5.2 | +2072.1 / +92.8 | 0 | 44 min | 8.3 GB | met |
| `mshr_answer`, commit bad28b0 | final | 5,863, 14 | 44% | +747.8 | +64.3 | +1938.8 / +73.3 | +996.7 | +15.4 | +2014.3 / +77.2 | 0 | 24 min | 2.7 GB | met |
| `axi_port_hio`, commit a43e1ed | final | 33,388, 18 | 44% | +695.4 | +74.4 | +1493.6 / +176.9 | +996.2 | +9.1 | +1785.6 / +142.8 | 0 | 54 min | 11.7 GB | met |
| `data_bank`, commit a43e1ed | final | 46,216, 24 | 42% | +527.0 | +68.6 | +1923.8 / +78.0 | +887.8 | -6.5 | +1996.8 / +86.3 | 0 | 110 min | 15.8 GB | missed (hold at BC) |
| `data_bank`, hold repaired 40 ps past zero, second attempt, commit 755ee26 | final | 47,993, 24 | 42% | +453.6 | +79.8 | +1924.8 / +79.8 | +854.8 | +10.3 | +1999.0 / +87.7 | 0 | 108 min | 16.0 GB | met |
| `data_rsp_join`, commit a43e1ed | final | 46,819 | 45% | +938.1 | +99.7 | +1899.5 / +113.4 | +1480.9 | +6.1 | +2010.7 / +101.1 | 0 | 121 min | 12.9 GB | met |
| `mem_sched`, commit a43e1ed | final | 53,720, 1 | 47% | +709.3 | +34.6 | +1405.4 / +162.8 | +952.3 | -3.7 | +1760.8 / +120.1 | 0 | 114 min | 13.1 GB | missed (hold at BC) |
| `hnq`, 40 entries, commit a43e1ed | clock tree (global route left 124 tracks overflowing after its 30 extra rounds) | 84,765, 32 | 44% | -3.8 | +43.7 | +1303.6 / +54.8 | +1051.8 | +17.1 | +1669.6 / +63.1 | - | 53 min | 2.3 GB | missed |
| `tag_pipe16`, 30% with a 4 um halo, third attempt, commit a43e1ed | global route (detailed route killed at 22.1 GB, 40% into its first pass) | 52,867, 48 | 34% | +25.0 | +19.7 | +1412.4 / +60.8 | +619.5 | +16.4 | +1720.7 / +37.6 | - | 47 min | 22.1 GB | missed |

Every output now holds 150 ps after the clock, so the flow adds hold buffers
behind every output that a register drives: `regs` grew from 6,486 cells to
8,449, `maint` from 6,672 to 9,404 and `ingress`, with its 6,053 port bits,
from 11,038 to 18,992. The setup figures are those of the
core clock's paths, and the worst of them are still input-to-output paths
(`hod_rcl` from `done_line[35]` to `line_rcl_for_tag[17]`, +90.6 ps at WC).
The reset check of `make gls` passes on every routed netlist above
(`DSY_GLS_PARTS=reset` with these tiles).

### Data RAM macros

Each 72-bit codeword of a bank sits in a RAM of its own, so that a word is
written without a read, because the platform's one-port macros have no write
mask. The wrapper picks the macro by depth. At 1 MiB a bank has 4,096 rows and
at 128 KiB it has 512.

| Build | Macro | Macros a word (rows by columns) | Macros in the slice | Macro area | Macro bits holding data |
| --- | --- | --- | --- | --- | --- |
| 1 MiB | fakeram7_2048x39 | 2 by 2 | 128 | 429,294 um2 | 92% |
| 128 KiB | fakeram7_256x32 | 2 by 3 | 192 | 66,045 um2 | 75% |

Areas are the macros' Liberty areas. The counts are those of `make synth`
(1 MiB) and of the data-bank tile (24 macros, 8,255.6 um2, `make pnr_unit
UNIT=data_bank`). The 128 KiB build used two 256-bit macros a word before,
176,120 um2 for the same data. The 8-bit macro of 512 rows would fit the data
exactly, but at 4.18 um it is narrower than the 5.4 um pitch of the power
straps, and the power grid generator fails on it.

### Gate-level simulation

`make gls` runs two kinds of gate-level checks on the routed netlists (the
flow's `6_final.v` of each tile, found under `DSY_FLOW_DIR`).

The reset check takes every tile of `syn/tiles.list` in Icarus, with the
platform's RVT cell models and the macro models of `dv/gls/asap7_macros.v`,
whose read data is unknown until written. The netlist starts from X, and a short
harness per tile (`dv/gls/reset/<tile>.v`) drives only the clock and reset. Every
input is held at zero, which is the idle value of each valid, ready and request
field, and the harness gives the configuration inputs legal values (weights of
1, every way enabled). After four reset cycles the tile runs for 200 cycles, or
longer where it clears its RAMs after reset (1,000 for the tag pipeline and
3,000 for the host directory). Every control output must be known in the last
reset cycle and in every cycle after it. Each harness says which of its outputs
are control (valids, readies, handshakes, credits, availability and error
flags) and which are data, which are left unchecked because they mean something
only beside a valid. The port declarations and the tile instance are generated
from the netlist by `scripts/run_gls.sh`. A tile without a routed netlist or a
harness fails the check. `DSY_GLS_TILES` picks some of the tiles and
`DSY_GLS_PARTS=reset` leaves out the data-array bench.

The data-array bench runs with all eight banks taken from the data-bank tile's
routed netlist (or the netlist given in `DSY_GLS_NETLIST`). Yosys reads the
netlist with the cell functions from the slow-corner Liberty files, flattens it
and writes it out for Verilator. The shim `dv/gls/dsy_data_bank_gl.v` puts each
bank's number into the two event-address bits that the tile, laid out as bank
0, holds at zero. The bench injects its ECC errors into the macro models and
checks every result against the same reference model as at RTL. The 15 tests of
`dv/gls/tests.list` cover reads, writes, victims, fill merges, single and double
errors, poison, reset in traffic and atomics. The run has no timing (cells
without delays and no SDF), and the bank's bound assertions are left out because
the netlist has none of their signals (the array's own assertions still run).
It covers the 128 KiB tile only, and not the scrub and throughput tests.

The reset check (`scripts/run_gls.sh`, as `make gls` calls it, with
`DSY_GLS_PARTS=reset` and the tiles in `DSY_GLS_TILES`) passes on the routed
netlists of the thirteen tiles that meet sign-off under the present
constraints, in a few seconds to a few minutes each. Their data outputs may
stay unknown (889 bits of `axi_port_hio` and 843 of `data_bank` after 200
cycles). The other tiles have no routed netlist, so `make gls` fails on them.
The harnesses of `client_port`, `hnq` (32 entries, and 40 on commit 13af6c9),
`data_mop` (4 slots) and `data_rsp_join` were also built and run once on
synthesized netlists (`1_2_yosys.v`), where all passed with between 531 and
3,270 data output bits still unknown, which shows only that those harnesses
match their tiles' ports.

The data-array bench passes all 15 tests on the routed `6_final.v` of the
data-bank tile of commit 755ee26 with the bench of commit a43e1ed (6 min 30 s,
4.3 GB). It passed them earlier on the routed tile of commit 8271fe9, on that
tile's netlist after global route and on its synthesized netlist
(`1_2_yosys.v`).

The tag pipeline's routed netlist has not been run under its unit bench,
because the tile is not routed, and the bench also reads signals inside the
commit stage (`dut.cs_valid` and others) that a netlist does not keep by name.
The same reset check of the whole slice runs by hand only, with
`DSY_GLS_PARTS=slice` (harness `dv/gls/reset/l2_slice.v`), on the synthesized
small-build netlist of `make synth SYNTH_KIB=128`, bounded at one hour and a
memory allowance (`DSY_GLS_SLICE_KB`, 8 GB by default). Its one try, on the
netlist of commit daa4dbc (about 1.2 million cells), did not get past Icarus's
compile: `iverilog` ran out of its 8 GB allowance after 4 min 33 s and
stopped, on a machine whose other 15 GB were taken by two place-and-route runs
and test builds. The check has therefore not run on the slice.

## Measured results

The figures of `make test`, `make coverage`, `make formal` and `make mutants`
below are from one `.ci/run` of commit 494d14a on a clean clone with an empty
HOME and two cores of its own (`taskset -c 0,1`), beside layout flows and a
synthesis pinned to the other six cores. It passed in 3,000 s. Of its 393
tests, 392 passed and the listed top/hang_host_wb_reserve@209 failed its setup
check. The commits since change only documents and the layout constraints,
which CI does not read. Figures from other commits name theirs.

| Figure | Target | Measured | Make target |
| --- | --- | --- | --- |
| Unloaded hit latency, request handshake to first response beat | at most 14 cycles | 12 cycles on every read | `make test` (top/target_hit_latency) |
| Lookups per cycle, eight ports of random sector reads that hit | at least 0.95 | 0.999 | `make test` (top/target_lookups) |
| Streaming misses, R bandwidth against the 200-cycle memory | at least 0.90 | 1.000 | `make test` (top/target_stream) |
| Added mean hit latency of a quiet partition beside one that hammers a line with atomics and thrashes its own ways | at most 4 cycles | 0.66 cycles | `make test` (top/target_isolation) |
| Fair share of tag slots, partitions 0 to 3 at 4:2:1:1 with quotas in proportion, mixed hits and misses, 100,000 cycles | each within 2% of its weight's share | 0.5000, 0.2500, 0.1250, 0.1250 | `make test` (top/fair_share) |
| Fair share of memory beats, the same partitions with the memory paced to be the bottleneck, 100,000 cycles | each within 2% of its weight's share | 0.4998, 0.2500, 0.1251, 0.1251 | `make test` (top/fair_share) |
| Lint, Verilator -Wall and slang, both shipped builds | clean | clean | `make lint` |
| Latches, loops, undriven and multiply driven nets | none | none | `make elab` |
| Atomic ALU alone, longest register-to-register path, slow corner, before placement, commit b47e400 | at most 3.0 ns | 1.82 ns | `make synth_unit UNIT=atomic_alu` |
| Host protocol models, with and without one directory parity error | no error | no error, and each rule's counterexample found with the rule off | `make model` |
| Synthesis at 1 MiB, cells and area, commit ecb5cbb (the RTL of this tree) | none | 1,255,636 cells, 716,140 um2 (macros: 128 fakeram7_2048x39, 394 fakeregfile_128x64, 231 fakeregfile_32x46); largest units: data array 428,786 cells, ordering queue 223,842, MSHR file 173,142, tag pipeline 59,419; 44 min and 4.5 GB on a shared machine | `make synth` |
| Worst setup, recovery and removal slack at 333 MHz, slow corner, before placement, same run | at least 0 ps | setup +283.9 ps, no failing endpoint; the worst path runs from the host I/O port's `hio_rready` input into its read side, and the worst inside a unit (+297.2 ps) from the ordering queue's allocation-hold set register into its fair scheduler. Recovery +2112.5 ps and removal +107.2 ps, with the synchronized reset as an ideal net released between 5% and 30% of the period (Synthesis and timing) | `make synth` |
| Fair-scheduler loop, worst path into each scheduler, same run | at least 0 ps | ingress +770.3 ps, ordering queue +297.2 ps, memory port +1546.0 ps | `make synth` |
| Synthesis at 128 KiB (other parameters at their defaults), cells and area, commit a43e1ed (the RTL of this tree) | none | 1,230,467 cells, 307,686 um2 (macros: 192 fakeram7_256x32, 198 fakeregfile_128x64, 48 fakeregfile_64x64, 231 fakeregfile_32x46); largest units: data array 430,373 cells, ordering queue 220,091, MSHR file 173,392, memory scheduler 54,591, ingress 38,077, tag pipeline 36,054; 59 min and 4.5 GB on a machine shared with two layout flows | `make synth SYNTH_KIB=128` |
| Worst setup, recovery and removal slack at 333 MHz, slow corner, before placement, same run | at least 0 ps | setup +213.4 ps, no failing endpoint; the worst paths run from the commit stage's host check (`u_tag_pipe/u_commit/tp_dir_match_s4`) to the data RAMs' row registers in every bank. Recovery +2112.5 ps and removal +107.2 ps. Worst path into each fair scheduler: ingress +761.4 ps, ordering queue +257.4 ps (from the commit stage's host check), memory port +1526.0 ps | `make synth SYNTH_KIB=128` |
| Tag pipeline alone at 1 MiB, worst setup slack at 333 MHz, slow corner, before placement, ports at 30% of the period, commit fd375c3 | at least 0 ps | +408.1 ps, from an input through the commit stage's host check to an output | `make time_unit UNIT=tag_pipe` |
| Host unit alone (directory and host channels), the same, commit e7a8fca | at least 0 ps | +641.3 ps | `make time_unit UNIT=hod` |
| Data-bank tile at 128 KiB, routed, DRC and worst setup, hold, recovery and removal slack at WC and BC on extracted parasitics, commit 755ee26 (the RTL of this tree) | every net routed, no DRC violation, at least 0 ps | routed, 0 DRC violations, setup +453.6 ps (WC), hold +10.3 ps (BC), removal +79.8 ps (WC) | `make pnr_unit UNIT=data_bank` |
| Tag-pipeline tile at 128 KiB and 16 ways, 30% utilization with a 4 um halo, commit a43e1ed | routed, no DRC violation, at least 0 ps | not met: global route with no overflow (setup +25.0 ps at WC, hold +16.4 ps at BC on estimates), detailed route killed by the out-of-memory handler at 22.1 GB, 40% into its first pass | `make pnr_unit UNIT=tag_pipe16` |
| Data array with all eight banks from the routed data-bank tile (`6_final.v`), gate level, tile of commit 755ee26, bench of commit a43e1ed | every test passes | 15 of 15 | `make gls` |
| Tiles of the small build through route, DRC and worst setup, hold, recovery and removal slack at WC and BC on extracted parasitics, with the reset release and the hold budget between tiles timed (commits a56e5b4, c777eac, bad28b0, 078ff80, a43e1ed and 755ee26, RTL of this tree) | every tile routed, no DRC violation, at least 0 ps | `hod_req`, `hod_rcl`, `regs`, `maint`, `hod_gnt`, `mshr_fetch`, `ingress`, `axi_port_ce`, `axi_port_hio`, `hod_wb`, `mshr_answer`, `data_bank` and `data_rsp_join` met (0 DRC violations, worst hold at BC +15.6, +12.3, +10.6, +10.4, +5.3, +11.4, +6.9, +10.7, +9.1, +5.2, +15.4, +10.3 and +6.1 ps, worst removal +17.7 ps). The other tiles have not met it (Place and route, Results by tile, and `KNOWN_ISSUES.md`) | `make pnr`, one tile at a time with `make pnr_unit` |
| Routed tiles from X through reset, every control output known | every tile passes | the thirteen tiles above pass on their routed netlists under the present constraints; the other tiles have no routed netlist on them | `make gls` (reset check) |
| Small build, worst setup slack at 333 MHz, slow corner, before placement, commit d9b84e8 | at least 0 ps | +52.7 ps, no failing endpoint | synthesis of the small build, then the first step of `make pnr` |
| Mutants killed or proved equivalent, at most two waived | all 30 | 21 killed by the test in their row, 7 proved equivalent (M04, M11, M18, M21, M23, M24, M27), 2 waived (M08, M14), 711 s at two job slots | `make mutants` |
| `.ci/run` on a clean clone, two cores of its own, empty HOME, commit 0d61b97 | under 60 minutes | 3,418 s (57.0 minutes), passed: lint 36 s, elaboration 9 s, test 2,506 s (400 passed, the four listed tests failed), coverage 13 s, proofs 143 s, mutants 711 s | `taskset -c 6,7 bash .ci/run` |
| Proofs at small sizes | pass | 11 of 11 proved (ordering queue, ingress, MSHR file, fair scheduler, directory decision) | `make formal` |
| RTL lines and branches reached by the passing tests (Verilator line and branch counts) | at least 90% each | 100.0% of lines (1,898 statement blocks), 99.9% of branches (1,338 of 1,340), one line excluded with its reason (`dv/coverage/exclusions.txt`) | `make coverage` |
| Cover points of the test plan | every one hit | 24 of 24 | `make coverage` |
| Covergroup bins of the test plan (11 covergroups, all three builds) | every bin hit or listed with its reason | 486 of 494 hit, the other 8 listed in `KNOWN_ISSUES.md` (Coverage) | `make coverage` |
| Soak, seeds 1000 to 1049 of each build (commit bc16ccd, failing seeds run again on the corrected reference model) | no failure | 137 of 150 passed (8,622,023 cycles, 2,562 CPU s, about 21, 9 and 21 CPU s a seed on the default, small and mixed builds). Nine of the 13 failures came from three rules of the reference model and pass since they were corrected. Four seeds of the small build still fail (`KNOWN_ISSUES.md`, section Soak) | `make soak SEEDS=50` |
| Soak on the merged tree, seeds 1000 to 1049 of each build, commit 7df3f96 | no failure | 145 of 150 passed (8,902,914 cycles, 3,134 CPU s): default and mixed 50 of 50, small 45 of 50. The five small-build failures (an AXI read past the then fixed 10,000-cycle bound, seeds 1008, 1026 and 1031, each queued behind the operations its partition held when the soak lowered its quotas, and the 12-cycle bound of a reserving write-back channel half, seeds 1036 and 1044) are listed in `KNOWN_ISSUES.md` (Soak) | `make soak SEEDS=50` |
| Soak with the completion bound derived from the quotas, commit 676e35b, seeds 1000 to 1019 of each build and 1020 to 1049 of the small build | no failure | 87 of 90 passed: default and mixed 20 of 20, small 47 of 50. Seed 1008 waits for write-back entries behind maintenance steps past the bound, and seeds 1036 and 1044 fail the reservation rule's bound checker, all three listed in `KNOWN_ISSUES.md` (Soak) | `make soak SEEDS=20`, then the small build alone on seeds 1020 to 1049 |
| Soak after the early room flag of the write-back buffer, commit b9dd963, each build as `make soak` builds it | no failure | 88 of 90 passed: small seeds 1000 to 1049 48 of 50 (1,970,357 cycles in the passing seeds, 648 CPU s), default and mixed seeds 1000 to 1019 20 of 20 each (1,277,073 and 1,538,898 cycles, 582 and 501 CPU s). Small seeds 1008 and 1031 fail the 10,000-cycle completion allowance, and no seed fails a bound checker (`KNOWN_ISSUES.md`, section Soak) | seeds run by hand with the flags of `make soak` |
| Soak of the RTL of commit 6d82ed2 on new seeds: 3000 to 3038 on the default build with that commit's bench, 3000 to 3079 (small) and 3000 to 3026 (mixed) with the bench of commit e543db3 | no failure | 130 of 146 passed (7,392,784 cycles, 2,793 CPU s): default 38 of 39, small 65 of 80, mixed 27 of 27. The default failure (seed 3025) was a reference-model rule, corrected since. The 15 small-build failures are listed in `KNOWN_ISSUES.md` (Soak) | `make soak SEEDS=N SOAK_FIRST=3000` |
| Soak with `+soak_wide` (memory write errors and disabled partitions), seeds 4000 to 4039 (small), 4000 to 4020 (mixed) and 24 seeds from 4000 to 4039 (default), bench of commit e543db3 (for the default build, without the reference-model correction of commit e3d519c) | no failure | 79 of 85 passed (5,248,798 cycles, 2,079 CPU s): default 24 of 24, small 34 of 40, mixed 21 of 21. The six small-build failures are listed in `KNOWN_ISSUES.md` (Soak) | `make soak SEEDS=N SOAK_FIRST=4000 SOAK_ARGS=+soak_wide` |
| Soak of the RTL before the per-half repairs and the give-back turn, seeds 1000 to 1049 of each build, commit 2071925, each build as `make soak` builds it | no failure | 149 of 150 passed (8,906,719 cycles, 3,540 CPU s): default 50 of 50 (3,135,758 cycles), mixed 50 of 50 (3,745,440 cycles), small 49 of 50. Small seed 1012 fails the reservation rule's bound checker (a reserving write-back channel half with no record 12 cycles after its room), listed in `KNOWN_ISSUES.md` and in the test list | `make soak SEEDS=50` |
| Soak of the RTL with the per-half repairs and the give-back turn, new seeds 5000 to 5009 of each build, commit 113af24, each build as `make soak` builds it | no failure | 30 of 30 passed (1,860,253 cycles, 578 CPU s): default, small and mixed 10 of 10 each | `make soak SEEDS=10 SOAK_FIRST=5000` |
| Soak of this tree's RTL (commit a43e1ed) on new seeds, each build as `make soak` builds it: 6000 to 6039 of each build, 7000 to 7029 of each with `+soak_wide`, and 8000 to 8009 of each at 44 actions a phase instead of 11 (`+soak_extra=35`) | no failure | 230 of 240 passed (18,251,088 cycles, 6,264 CPU s): default 78 of 80, small 72 of 80, mixed 80 of 80. Three failures were testbench faults, fixed in this tree (an error flip made before a written word reached its bank, a host half's prior image, and the half reservation checker across a quota write). Five small and default seeds fail the reservation rule's 12-cycle bound and two small seeds wait for write-back entries behind maintenance walks (known issues, Soak) | the builds of `make soak`, seeds run by hand with its command per seed |
| Hit latency of a partition's gpu-scope reads with 16 of its sys-scope reads parked on a host that answers after 5,000 cycles | unloaded latency | 12 cycles worst, as unloaded | `make test` (top/r2_5_recall_pool) |

The streaming test also prints where the miss path spends its cycles (MSHR
life from allocation to free, memory latency, fill and answer times, stalls and
send-backs), taken by the bound monitor `dv/top/dsy_miss_stats.sv`.

A client that holds its response channel stops its own port, and it also
keeps open every MSHR with one of its reads waiting, because an MSHR is freed
only once its reads are answered. Other partitions meet this on the host
write-back channel, where a DirtyEvict or RecallAckData half of a line with
such a fill pending waits for the MSHR, and every recall answer behind it
waits too. We keep that dependency and require every client to take its
responses within a bounded time, T_RSP (interface specification, Response
acceptance). The table gives what one port held for 20,000 cycles over such
a half cost the other ports (`make test`, top/rsp_hold_fill and
top/rsp_hold_parity, run with its flags on commit a0598fb). The held port
also had 12 other misses and 48 hits waiting for room.

| Build | Halves of the held line recorded after the release | Sys-scope accesses from other ports answered after the release | Worst gpu-scope read from port 0 during the hold |
| --- | --- | --- | --- |
| default | 50 and 58 cycles | 85 to 104 cycles | 228 cycles (a miss) |
| small (one partition) | 50 and 58 cycles | 87 to 99 cycles | 227 cycles (a miss) |

A held port therefore cost another partition's sys-scope accesses to
host-held lines the length of the hold plus about 100 cycles, against the
specification's bound of T_RSP + 512 cycles from the fill, and cost its
gpu-scope traffic nothing.


## Known issues

See `KNOWN_ISSUES.md`.
