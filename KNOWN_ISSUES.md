# Known issues

One line each, with the reason. A test named here as `bench/test@seed` is run by `make test` and reported apart when it fails.

## Host ownership
- A directory parity error can leave the host holding a line untracked. The recall that follows the error cannot wait for a grant of the lost entry, so it can overtake that grant (interface specification, Directory and recalls). The error is reported as uncorrectable for this reason.
- A directory parity error can also send the error recall of the lost entry's line while an older recall of that line is outstanding, because the recall bit was in the lost entry. The slice can then take the older recall's answer for the new one, and the host can end up holding the line untracked. The specification accepts the lines of such a set as no longer coherent but states only the overtaken grant, and says that at most one recall per line is outstanding. The parity proof (hod/dir_parity) and the model's parity run leave the lost line out of those two checks, and no top-level test drives the case.
- Maintenance over lines the host holds: a command acts on the slice's copies only and sends no recall (interface specification, Maintenance), so after DONE a line the host holds exclusive may be newer in the host's cache than in memory. No test covers it.
- Each host test has run on its listed seed only. host_random runs on the default and the small build, not on the mixed build.

## Coverage
- Verilator's line counts are per statement block, not per source line. `make coverage` has not been run on this tree. The points below were missed by the suite before the cover tests were added. Where each stands was found by merging the counters of every top-level test of the default build and every unit-bench test on this tree. The small and mixed builds were not run for it.
- `rtl/pipe/dsy_tag_commit.v` lines 656 to 658, the send-back of a read while a write-back of its line is outstanding, are reached by top/cov_read_behind_clean (a read of missing bytes while a clean's write-back of the line waits for its B). top/cov_miss_behind_wb (a read, an atomic and a compare-swap that miss on a line whose eviction write-back waits for its B) does not reach them.
- `rtl/data/dsy_data_bank.v:801`, the else branch of the scrub age count, is not reached. top/cov_scrub_starve (one corrected word, then 3,200 reads of other rows of its bank from every port) passes and checks the rewrite and the log, but does not reach it.
- `rtl/miss/dsy_wbb.v:381`, the else branch of the load of the write offer, is not reached. top/cov_wb_backpressure (96 dirty evictions with the memory AW and W channels ready in 3% of cycles) passes without reaching it. Whether any stimulus at the ports can reach it has not been decided, so it has no exclusion.
- `rtl/regs/dsy_regs.v:210`, a counter stopping at 0xFFFFFFFF, needs 2^32 events, and no test sets a counter near its top.
- `rtl/pipe/dsy_tag_pipe.v:759` (cond_else) is missed in this merge. The small and mixed builds, which were not run for it, may reach it.
- The two branches of a maintenance range past the top of the address space (`rtl/maint/dsy_maint.v` lines 389 and 436) are reached by top/cov_mnt_range_top.

## Error paths
- The top-level error tests (`err_*` of dv/top/tests_errors.svh) run on the default build only, each on its listed seed.
- A host grant of a line with an uncorrectable word is not specified, because the grant channel carries no poison. The host model skips poisoned words, so no test checks what such a grant carries.
- No top-level test drives a directory parity error met by a copy-engine or host I/O chunk or by a host request. top/dr13_dir_parity drives it from client writes and sys-scope client reads only.
- The order of two error events found in the same cycle is not visible at the ports. top/cov_err_same_cycle sweeps the delay between a malformed request and a correctable data error, and between a correctable data error and a memory read error, and checks the counters and that each event is logged at some step, but it cannot tell which step met in one cycle, so the priority rule of the error log is not checked at the top level.
- The specification does not say whether a maintenance range that runs past the top of the address space counts its lines past the top toward the set-walk threshold (NUM_SETS lines). The slice walks only the lines below the top and walks them line by line (MNT_STATUS.SETWALK 0 for MNT_LINES 0xFFFFFFFF four lines below the top). top/cov_mnt_range_top accepts either walk.

## Proofs and models
- The directory proofs are bounded at depth 5 (4 with a parity error), from reset or from a full set, because PDR and k-induction did not finish within ten minutes here. The directory's sizes are constants, so the decision logic is proved on one 8-way set, not the RAM and its forwarding.
- The parity proof does not check that the error is logged, because the log is outside the directory decision. The top-level test dr13_dir_parity reads the error log after such an error.
- Proof depths were cut to keep `make formal` near five minutes on two cores: MSHR file 17 to 16 cycles, ordering-queue count proof 14 to 12, ingress wait bound 22 to 16. The MSHR proof passed at depth 17 on this RTL once, outside CI, in about eleven minutes.
- The ingress wait bound (eight other admissions with equal weights) has no twin in the ingress checker, because the bound depends on the numbers of sources and partitions and holds only with equal weights.
- The three-partition proof of the fair scheduler did not finish within 20 minutes and is not in the suite.
- The recall-wait pool is left out of both protocol models, because it changes only the queue's quota accounting, which the ingress and ordering-queue proofs cover.

## Mutants
- `make mutants` runs outside CI, because it fails on M11 (MSHR file), which survives. The whole run took 952 s, three rows at a time on eight cores shared with two synthesis runs. Of the 30 rows, 21 were killed by the test in their row, 6 were proved equivalent (M04, M18, M21, M23, M24, M27), 2 are waived (M08, M14) and M11 survived every test of the MSHR bench. No row failed to build.
- M11 builds `credit_seen` for source NUM_SRCS from a select past the end of `rsp_credit`, so the bit is undefined. Read as 0 it gives back the original logic, and read as 1 it lets a half whose deferred answer belongs to source NUM_SRCS be reworked before that source has response space. No port or internal requester uses that source, so no test can reach it. An eqy proof by induction is not enough on its own, because the induction starts from any state, also one where the list of waiting reads or `half_dsrc_q` holds source NUM_SRCS. The invariant that every waiting read in the list and every deferred half names a source below NUM_SRCS must be proved first, and that has not been written. An eqy run with `ma_rd_src` held below NUM_SRCS and the undefined bit set to 1 made 21,152 partitions at full size and was stopped after 18 minutes, with 4,744 proved and none failed. Built with four MSHRs, the partition of `rework_req` failed at once, from a start state with `half_wait_q` set and `half_dsrc_q` at 11 (NUM_SRCS with eight ports), which is the state the invariant would rule out.
- M18 (ordering queue) is proved with the queue built at a depth of eight entries, as its proof file explains. The full 128-entry queue makes about 8,600 partitions and did not finish in 30 minutes.
- Rows that left the table because their lines were rewritten: M01, M06, M07, M26 and M29. M31 to M35 were drawn in their place.

## Synthesis and timing
- Timing at 333 MHz is not met (`make synth`, 1 MiB, slow corner, before placement): worst setup slack -441.1 ps, total -25339 ps over 65 endpoints. Every failing path starts at the ordering queue's issue RAM (`hnq_iss_ram_q`) and ends in the tag pipeline's stage-1 registers (`tp_excl_s1` at -441.1 ps, `tp_repl_wb_s1` at -394.4 ps), through 12 or 13 cells. This is the second full synthesis. The first, on an earlier tree, missed by -4875 ps in the tag pipeline's victim choice, which the restructured tag pipeline and directory writes fixed. No RTL change has been made for the remaining path yet.
- `make synth SYNTH_KIB=128` (the cell count that layout would place) has not finished on this tree.
- The slice is mapped with the ABC area script, because the speed script had not finished the ordering queue's 130,000 gates after 50 minutes. Timing figures are from that mapping.
- Alone, the tag pipeline meets 3.0 ns with +394.6 ps (`make time_unit UNIT=tag_pipe`) and the host unit with +794.0 ps (`make time_unit UNIT=hod`). Their ports get the slice's 30% share of the period, so the paths between units, such as the commit stage's directory write into the directory's forwarding compare and back into the commit stage register, are timed only by `make synth`.
- `make pnr` has not been run.

## Ordering-queue checker
- The pool-share assertion of the ordering-queue checker (a partition enters the recall-wait pool only below its share) was first written with `$past` of a compound expression. Under Verilator it fired in hnq/random@4 and hnq/event_offsets@6 on an entry that the RTL admitted legally (pool count 2 to 3 with a share of 3), and it passes in both when written on registered history, as the proof states it. The rewritten form passes in the whole suite.

## CI time
- `.ci/run` took 1472 s on a clean clone here (eight cores, no other load), inside the half-hour aim, but most of it is the three top-level builds and the longest tests on one core each (top/fair_idle_return, top/fair_share, top/fair_reweight), so a machine with two cores will take well over half an hour. It has not been timed on two cores.

## Design weaknesses found and not yet fixed
- An entry parked on a locked way (WAIT_WAY) wakes only on the free of an MSHR in its set whose way is in its partition's mask, or on a change of that mask. All waiters of one partition and set still wake together, so n of them can spend up to n tag slots per such free, though only one can take the way.
- An allocation whose last own way is held by an older operation still in the tag pipeline is sent back WAIT_NONE and retries once before it can park on WAIT_WAY, because parking on a way that is not yet an MSHR lock could lose the wake-up. So k reads of one set on a one-way partition cost up to k(k-1) send-backs (top/part_locked_ways checks that bound).
- Every data bank has its own atomic ALU, about 7,900 cells each and 63,500 in all. At most one commit a cycle reaches the array, so fewer ALUs shared between banks would keep up with every atomic; that is not done.
- A host request whose own fetch ends in a memory read error is granted with undefined bytes in the restored sectors, because the host channels have no error response (interface specification, Memory read errors). Only the error log reports it. top/err_host_request checks the single fetch, the grant and the log for a one-time error, not for a persistent one.
- A maintenance set step leaves every way that an older operation in flight may rewrite for a repeat, so a set that is written in every cycle holds the walk on that set for as long as the writes go on. Each repeat costs one maintenance slot.
- Way-mask walks run before a waiting maintenance command, so software that keeps removing ways can delay its own command without bound.
- A copy-engine stream of misses reaches 0.859 R beats per cycle with 128 reorder chunks per AXI port (top/part_ce_stream prints it and has no target).
- The data-bank module is about 850 lines, over the 600-line split guideline of the house style.
