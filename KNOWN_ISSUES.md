# Known issues

One line each, with the reason. A test named here as `bench/test@seed` is run by `make test` and reported apart when it fails.

## Features not built yet
- Coverage target: not built yet, because it joins once the whole top-level suite has passed on the tree with the host-ownership directory, which it has not yet.

## Host ownership
- A directory parity error can leave the host holding a line untracked. The recall that follows the error cannot wait for a grant of the lost entry, so it can overtake that grant (interface specification, Directory and recalls). The error is reported as uncorrectable for this reason.
- Maintenance over lines the host holds: a command acts on the slice's copies only and sends no recall (interface specification, Maintenance), so after DONE a line the host holds exclusive may be newer in the host's cache than in memory. No test covers it.
- The directory decision and its forwarding to the two younger stages (commit-stage decision, then the forwarded entry's tag compare in the mask-read stage) have not been synthesized or timed at 333 MHz.

## Checks not yet in CI
- Mutants (`make mutants`) run outside CI, because not every row is killed yet. Of the 30 rows, 18 are killed by the test their row names, M04 is proved equivalent by eqy, M08 and M14 are waived with the reasons in `dv/mutants/waivers.tsv`, and M11 (MSHR file), M17 (MSHR file), M18 (ordering queue), M21 (memory scheduler), M23 (fair scheduler), M24 (write-back buffer) and M27 (AXI write port) survive with no test or proof yet. M02 and M31 have not been run on the current tree, and the test that killed M05 was not recorded.
- M01 (tag pipeline) and M06 (data array) left the mutant table because their lines were rewritten, and M31 (data array) and M32 (registers) were drawn in their place.
- A full mutant run has not been timed. Each row needs its own build of its unit bench, about three minutes with two compile threads on a loaded machine, so the table takes most of an hour two rows at a time.
- Formal proofs (`make formal`) run outside CI and were not rerun on this release. They last passed on the previous release's RTL: ordering queue (bounded at 9, 13 and 14 cycles), MSHR file (17 cycles), ingress quota (unbounded) and wait bound (22 cycles), and the two-partition fair scheduler (unbounded). The three-partition proof of the fair scheduler did not finish and is not in the suite.
- `make test` does not fit the ten-minute CI aim. The three top-level builds took about five minutes each here, and the longest tests run for minutes on one core (top/fair_idle_return about 260 s, top/fair_share about 170 s, top/fair_reweight about 90 s).

## Synthesis and timing
- Timing at 333 MHz is not closed (`make synth`, 1 MiB, slow corner, before placement): worst setup slack -4875 ps with 1809 failing endpoints. The worst paths run from the tag pipeline's stage-3 line address (set bit 0) through victim choice to the commit stage's bank selection (-4875 ps) and to `dop_way` (-4305 ps). Most of their delay is in two unbuffered nets of 131 and 135 loads (1.1 ns and 4.1 ns), and the same paths have about 1.6 ns of logic, so a buffered netlist is expected to meet them, but that was not measured and no RTL change was made for them yet. The worst path into every other unit meets (ordering queue +1078 ps, ingress +686 ps, memory scheduler +1461 ps, MSHR file +540 ps, data array +619 ps, write-back buffer +1592 ps, client port +987 ps, AXI ports +568 ps, registers +1505 ps).
- That synthesis ran on an earlier tree, without the atomic ALU, the maintenance engine, the MSHR file's restructured pickers and the 1R1W wrappers that now map arrays from 2,048 bits to register-file macros. The current RTL has not been synthesized whole. The atomic ALU alone reaches 1.82 ns (`make synth_unit UNIT=atomic_alu`), and the data bank around it has not been timed.
- The slice is mapped with the ABC area script, because the speed script had not finished the ordering queue's 130,000 gates after 50 minutes. Timing figures are from that mapping.
- `make synth SYNTH_KIB=128` (the cell count that layout would place) and `make pnr` have not been run.

## Design weaknesses found and not yet fixed
- The worst unloaded hit latency measured by top/target_hit_latency is 14 cycles (mean 12.38), at the limit of the 14-cycle target, where the previous release measured 12. The cause of the two extra cycles on some reads has not been analysed.
- An entry parked on a locked way (WAIT_WAY) wakes on every MSHR free in its set, also the free of an MSHR that held another partition's way, so n parked entries of one set can spend up to n tag slots per free.
- An allocation whose last own way is held by an older operation still in the tag pipeline is sent back WAIT_NONE and retries once before it can park on WAIT_WAY, because parking on a way that is not yet an MSHR lock could lose the wake-up. So k reads of one set on a one-way partition cost up to k(k-1) send-backs (top/part_locked_ways checks that bound).
- Every data bank has its own atomic ALU, about 7,900 cells each and 63,500 in all. At most one commit a cycle reaches the array, so fewer ALUs shared between banks would keep up with every atomic; that is not done.
- An atomic whose fetch ends in a memory read error is never answered with ERR. The MSHR's repair restores the sectors, and the atomic fetches again when it is retried, so a persistent read error keeps it retrying.
- A maintenance set step leaves every way that an older operation in flight may rewrite for a repeat, so a set that is written in every cycle holds the walk on that set for as long as the writes go on. Each repeat costs one maintenance slot.
- Way-mask walks run before a waiting maintenance command, so software that keeps removing ways can delay its own command without bound.
- A copy-engine stream of misses reaches 0.859 R beats per cycle with 128 reorder chunks per AXI port (top/part_ce_stream prints it and has no target).
- The data-bank module is about 850 lines, over the 600-line split guideline of the house style.
