# Known issues

One line each, with the reason. A test named here as `bench/test@seed` is run by `make test` and reported apart when it fails.

## Host ownership
- A directory parity error can leave the host holding a line untracked. The recall that follows the error cannot wait for a grant of the lost entry, so it can overtake that grant (interface specification, Directory and recalls). The error is reported as uncorrectable for this reason.
- A directory parity error forgets the line of the lost entry when the operation that meets it names another line, so the host may keep that line with no entry (interface specification, Directory and recalls). This is specified, and it is why the parity proof and the model's parity run leave such a line out of their exact checks.
- No top-level test drives the overtaken grant after a directory parity error (test case host_parity_recall_over_grant.txt). It is checked by the parity proof and the model's parity run. top/host_parity_recall_open drives a parity error on an entry whose recall is outstanding, from client writes and sys-scope reads.
- The recall record holds 16 recalls. An operation that needs a new recall while 16 are outstanding is sent back WAIT_NONE and retried, spending a tag slot each time, as it does when the queue of 8 recalls not yet taken is full.
- Each host test has run on its listed seed only. host_random runs on the default and the small build, not on the mixed build.
- `top/host_parity_recall_open@73` fails on this RTL. A directory parity error met by an operation whose line has a recall outstanding sends a second recall of that line (the tag pipeline's checker fires "second recall ... while one is outstanding"). The rule the test checks is that the older recall stands, the error is logged once, and the operation waits for the older recall's answer (interface specification, Directory and recalls). The test passes on RTL that keeps its own record of outstanding recalls beside the directory. The parity proof (hod/dir_parity) and the model's parity run leave the lost line out of their checks.
- Before a set pass handled each way at most once, `top/host_maint_random` on the small build did not finish the first command of seed 77 within 400,000 cycles. That run has not been repeated, and host_maint_random has run on the default build only (seeds 72, 74 and 75).
- By the specification, maintenance acts on the slice's copies only and sends no recall (interface specification, Maintenance), so after DONE a line the host holds exclusive may be newer in the host's cache than in memory. top/host_maint_held checks that every command over held lines finishes without a recall, writes back and drops only the slice's copies, leaves the directory tracking the host's copies, and that the host's data reach memory once they are recalled. top/host_maint_random runs every kind and scope under GPU and host traffic.
- host_reset, dr5_dir_set_pair and host_recall_cross_evict run on a second seed, and host_random also on the mixed build and on a second seed of the small build. The other host tests are directed and run on their listed seed only. The ten host lines added to the test list took 308 s of simulation in all on a loaded machine, 117 s of it in the two that fail.

## Coverage
- Verilator's line counts are per statement block, not per source line, so the 100.0% of lines of `make coverage` is of 1,706 blocks. Three of 1,228 branches are missed, and none has an exclusion.
- `rtl/data/dsy_data_bank_scrub.v:98`, the else branch of the scrub age count (a scrub that has waited its full age), is not reached. top/cov_scrub_starve (one corrected word, then 3,200 reads of other rows of its bank from every port) passes and checks the rewrite and the log, but does not reach it.
- `rtl/miss/dsy_wbb.v:381`, the else branch of the load of the write offer, is not reached. top/cov_wb_backpressure (96 dirty evictions with the memory AW and W channels ready in 3% of cycles) passes without reaching it. Whether any stimulus at the ports can reach it has not been decided, so it has no exclusion.
- `rtl/regs/dsy_regs.v:210`, a counter stopping at 0xFFFFFFFF, needs 2^32 events, and no test sets a counter near its top.

## Error paths
- The top-level error tests (`err_*` of dv/top/tests_errors.svh) run on the default build only, each on its listed seed.
- A host grant of a line with an uncorrectable word is not specified, because the grant channel carries no poison. The host model skips poisoned words, so no test checks what such a grant carries.
- No top-level test drives a directory parity error met by a copy-engine or host I/O chunk or by a host request. top/dr13_dir_parity drives it from client writes and sys-scope client reads only.
- The order of two error events found in the same cycle is not visible at the ports. top/cov_err_same_cycle sweeps the delay between a malformed request and a correctable data error, and between a correctable data error and a memory read error, and checks the counters and that each event is logged at some step, but it cannot tell which step met in one cycle, so the priority rule of the error log is not checked at the top level.
- The specification does not say whether a maintenance range that runs past the top of the address space counts its lines past the top toward the set-walk threshold (NUM_SETS lines). The slice walks only the lines below the top and walks them line by line (MNT_STATUS.SETWALK 0 for MNT_LINES 0xFFFFFFFF four lines below the top). top/cov_mnt_range_top accepts either walk.

## Proofs and models
- The directory proofs are bounded at depth 5 (4 with a parity error), from reset or from a full set, because PDR and k-induction did not finish within ten minutes here. With the recall record, the parity proof passed once at depth 5 outside CI in 280 s on a loaded machine, and the ownership proof at depth 7 in 135 s. The directory's sizes are constants, so the decision logic is proved on one 8-way set, not the RAM and its forwarding.
- The parity proof does not check that the error is logged, because the log is outside the directory decision. The top-level test dr13_dir_parity reads the error log after such an error.
- Proof depths were cut to keep `make formal` near five minutes on two cores: MSHR file 17 to 16 cycles, ordering-queue count proof 14 to 12, ingress wait bound 22 to 16. The MSHR proof passed at depth 17 on this RTL once, outside CI, in about eleven minutes.
- The ingress wait bound (eight other admissions with equal weights) has no twin in the ingress checker, because the bound depends on the numbers of sources and partitions and holds only with equal weights.
- The three-partition proof of the fair scheduler did not finish within 20 minutes and is not in the suite.
- The recall-wait pool is left out of both protocol models, because it changes only the queue's quota accounting, which the ingress and ordering-queue proofs cover.

## Mutants
- `make mutants` runs in `.ci/run` after `make formal`. In the landed run it took 748 s at four rows at a time on eight cores.
- M11 (MSHR file) is proved equivalent at 32 MSHRs, the lower end of the range, and a proof at the default 128 has not been tried. The proof assumes that every read the MSHR file stores comes from a source below NUM_SRCS. The MSHR checker asserts that in every simulation, but no proof covers the commit stage that drives those reads. That assertion holds in the whole `make test`.
- A row is found by its text only where that text is unique in its file. The texts of M02 (ordering queue, twice) and M10 (commit stage, three times) are not, so their line numbers are kept exact by hand whenever lines above them move.
- M18 (ordering queue) is proved with the queue built at a depth of eight entries, as its proof file explains. The full 128-entry queue makes about 8,600 partitions and did not finish in 30 minutes.
- Rows that left the table because their lines were rewritten: M01, M06, M07, M26 and M29. M31 to M35 were drawn in their place.

## Synthesis and timing
- Timing at 333 MHz is met before placement only (`make synth`, 1 MiB, slow corner, +391.9 ps on the landed RTL). The netlist has no buffering of high-fanout nets and no placement, and `make pnr` has not been run, so hold, the reset tree, wires and both corners after layout are unknown.
- The data bank split into its issue, read, merge, scrub and event modules was checked against the earlier bank with Yosys's equivalence commands (every one of 10,462 equivalence points proved, flattened, at the default parameters), and eqy on the same netlists proved 1,442 of 1,451 partitions and failed on nine that sit on ports with two names for one net.
- The 128 KiB figures (`make synth SYNTH_KIB=128`) are of the RTL before the recall record, the failed-fetch outcomes and the exact way wake-ups.
- The first two full syntheses missed the clock: -4875 ps in the tag pipeline's victim choice, fixed by the restructured tag pipeline and directory writes, and then -441.1 ps from the ordering queue's issue select into the tag pipeline's first stage, where one payload mux drove the set into every way's tag RAM address pins. The queue now sends the set in one copy per way.
- The slice is mapped with the ABC area script, because the speed script had not finished the ordering queue's 130,000 gates after 50 minutes. Timing figures are from that mapping.
- Alone, on the landed RTL, the tag pipeline meets 3.0 ns with +395.1 ps (`make time_unit UNIT=tag_pipe`) and the host unit with +629.6 ps (`make time_unit UNIT=hod`). Their ports get the slice's 30% share of the period, so the paths between units are timed only by `make synth`.

## Ordering-queue checker
- The pool-share assertion of the ordering-queue checker (a partition enters the recall-wait pool only below its share) was first written with `$past` of a compound expression. Under Verilator it fired in hnq/random@4 and hnq/event_offsets@6 on an entry that the RTL admitted legally (pool count 2 to 3 with a share of 3), and it passes in both when written on registered history, as the proof states it. The rewritten form passes in the whole suite.

## CI time
- `.ci/run` has not been timed to the end on two cores. A run on a clean clone with an empty HOME (`taskset -c 0,1 bash .ci/run`), while other jobs kept all eight cores of the machine loaded (load average 12 to 30), took 145 s for lint and 170 s for elaboration beside it. After 69 minutes of its test step it had built 10 of the 13 unit benches and the default top-level build, and had run no test yet.
- The Verilator builds are the largest cost measured. With an empty compiler cache the default top-level build took 2,043 CPU seconds, and the unit benches took mshr 822, data_array 275, ingress 208, hnq 180, maint 120, ports 72, atomic_alu 46, hod 37, regs 32 and tag_host 7. That is 3,842 CPU seconds for 11 of the 16 builds, before the small and mixed top-level builds, whose cost was not measured. If those two cost about as much as the default one, the builds alone fill about an hour of two cores. The wfq bench took 73 CPU seconds to build with an empty cache and 32 with the runtime library already in it.
- The costs of the small and mixed top-level builds, of the tests, of coverage and of most mutant rows were not recorded, so `dv/costs.txt` is not committed and the schedulers start every job in list order. A mutant row that builds a unit bench took 96 to 297 CPU seconds in a partial run on the same loaded machine (M02 234, M03 297, M05 96), and the eqy row M04 took 91.
- The cycle counts of the long top-level tests (top/fair_idle_return, top/fair_share, top/fair_reweight) are unchanged, and every mutant row keeps the test it had.

## Design weaknesses found and not yet fixed
- An entry parked on a locked way (WAIT_WAY) wakes only on the free of an MSHR in its set whose way is in its partition's mask, or on a change of that mask. All waiters of one partition and set still wake together, so n of them can spend up to n tag slots per such free, though only one can take the way.
- An allocation whose last own way is held by an older operation still in the tag pipeline parks on WAIT_WAY at once only when that operation has taken a new MSHR for the way. Behind a write that allocates the way, or a hit on the line in it, it is sent back WAIT_NONE and retries, because parking on a way that is not an MSHR lock could lose the wake-up.
- Every data bank has its own atomic ALU, about 7,900 cells each and 63,500 in all. At most one commit a cycle reaches the array, so fewer ALUs shared between banks would keep up with every atomic; that is not done.
- The outcomes of memory read errors for atomics and host requests (interface specification, Memory read errors), the exact wake-up of way waiters and the way locks taken since the lookup have not been through an independent design review, and the design review record does not list them as findings.
- A host request whose own fetch ends in a memory read error is granted with undefined bytes in the restored sectors, because the host channels have no error response (interface specification, Memory read errors). Only the error log reports it. top/err_host_request checks the single fetch, the grant and the log for a one-time error, not for a persistent one.
- No top-level test injects a persistent memory read error under an atomic or a host request yet. The error commit of an atomic after its failed fetch is covered by the unit tests tag_pipe/atomic_err and hnq/fetch_err only.
- A miss right behind a maintenance step that cleaned its line (read, atomic or host request) now waits for the step's write-back B, and a host request on a present line waits for any outstanding write-back of it before fetching. Only top/host_maint_random@74 reaches the first case, where memory saw the write of a line while its read was outstanding. No directed test covers either, and the unit bench tag_pipe drives no maintenance step.
- The rule that a set pass handles each way once is checked by the unit bench maint against its own model of the commit stage, and the livelock it removes is reached only by top/host_maint_random. No directed test has an atomic that misses under an invalidating walk.
- A maintenance set step leaves every way that an older operation in flight may rewrite for a repeat, so a set that is written in every cycle holds the walk on that set for as long as the writes go on. Each repeat costs one maintenance slot.
- Way-mask walks run before a waiting maintenance command, so software that keeps removing ways can delay its own command without bound.
- A copy-engine stream of misses reaches 0.859 R beats per cycle with 128 reorder chunks per AXI port (top/part_ce_stream prints it and has no target).
- A scrub reports no ECC event, while the register specification (Error log) counts every bank access that finds an error. The words a scrub rewrites were counted by the read that queued it, but a word that gains a second flipped bit between that read and its scrub is rewritten as the poison codeword without an event and is counted only at its next read. This was found by reading the RTL and no test drives it.
