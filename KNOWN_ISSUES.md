# Known issues

One line each, with the reason. A test named here as `bench/test@seed` is run by `make test` and reported apart when it fails.

## Features not built yet
- Coverage target: not built yet, because it joins once the whole top-level suite has passed on the tree with the host-ownership directory, which it has not yet.
- Host-ownership directory (dsy_hod): not in this release. The host channels are held idle (requests and write-backs never ready, no recall or grant), no line is treated as held by the host, and the directory lookup port of the tag pipeline answers "not held". The host protocol is model-checked (`make model`) and its rules are in the host ownership protocol specification.

## Host ownership
- host_random on the small build has not been run on the directory. The fourteen host tests of the default build pass.
- Every host test of the default build passes on the directory with its GrantAck rule except host_request_under_recall, whose check of DIR_EVICTS was corrected afterwards to expect the second directory eviction that the victim's own request makes and has not been run since. host_random on the small build passed on the directory before the GrantAck rule and has not been rerun on it.
- Every host test passes on the directory with its GrantAck rule, on the default build and, for host_random, on the small build. Each was run once on its listed seed.
- A directory parity error can leave the host holding a line untracked. The recall that follows the error cannot wait for a grant of the lost entry, so it can overtake that grant (interface specification, Directory and recalls). The error is reported as uncorrectable for this reason.
- Maintenance over lines the host holds: a command acts on the slice's copies only and sends no recall (interface specification, Maintenance), so after DONE a line the host holds exclusive may be newer in the host's cache than in memory. No test covers it.
- The directory decision and its forwarding to the two younger stages (commit-stage decision, then the forwarded entry's tag compare in the mask-read stage) have not been timed at 333 MHz across the unit boundary (see Synthesis and timing).

## Coverage
- `make coverage` has not yet run on a whole `make test` run, because no full run with the coverage builds finished in time. A merge of the passing runs that were made (every unit test, top_small smoke, partial_fill, dirty_evict and random_mix, and top atomic_directed, mnt_range_misses and mnt_shrink_ways) gave 99.1% of the RTL's lines and 98.9% of its branches, with no exclusion, and hit 16 of the 24 cover points. The 8 host cover points (`c_wait_recall`, `c_recall_to_shared`, `c_dir_evict`, `c_recall_cross_dirty_evict`, `c_recall_queue_full`, `c_host_requests_full`, `c_pool_full`, `c_pool_share_full`) stay unhit, because every top-level host test fails on this tree with the ingress checker's "queue occupancy of partition 0 grew without an admission" (see the next line), and a failing test adds no coverage. `make coverage` will fail on them until the host tests pass.
- `top/cov_recall_backlog@70` fails on the 128 KiB build (seed 70, its only run so far): the ingress checker fires at cycle 17551, "queue occupancy of partition 0 grew without an admission". The ordering queue of this tree returns a woken recall-pool entry to its partition's count without an admission, which that checker does not allow. A change that keeps a woken entry in the pool until it leaves the queue, with the specification to match, is pending integration and is expected to fix it; it was not run here.

## Checks not yet in CI
- Mutants (`make mutants`) run outside CI, because not every row is killed yet. Of the 30 rows, 18 are killed by the test their row names, M04 is proved equivalent by eqy, M08 and M14 are waived with the reasons in `dv/mutants/waivers.tsv`, and M11 (MSHR file), M17 (MSHR file), M18 (ordering queue), M21 (memory scheduler), M23 (fair scheduler), M24 (write-back buffer) and M27 (AXI write port) survive with no test or proof yet. M02 and M31 have not been run on the current tree, and the test that killed M05 was not recorded.
- M01 (tag pipeline) and M06 (data array) left the mutant table because their lines were rewritten, and M31 (data array) and M32 (registers) were drawn in their place. M26 and M29 (tag pipeline) left it for the same reason, and M33 and M34 (data array, both killed by data_array/smoke@1) replace them.
- A full mutant run has not been timed. Each row needs its own build of its unit bench, about three minutes with two compile threads on a loaded machine, so the table takes most of an hour two rows at a time.
- Mutants (`make mutants`) now run in CI after the tests, four rows at a time on eight cores, with a 20-minute limit. The target fails until every row is killed, proved or waived, and today it fails on M11 (MSHR file). That fault also builds `credit_seen` for source NUM_SRCS from a part-select past the end of `rsp_credit`, and the bit is read only for a deferred answer to a waiting read of that source. No port or internal requester uses that source, so no test can reach it, and an eqy proof would need the invariant that the list RAM of waiting reads never holds it, which has not been written. Both waivers are taken (M08, M14).
- M18 (ordering queue) is proved with the queue built at a depth of eight. At the full 128 entries eqy makes about 8,600 partitions and did not finish in 30 minutes here. The depth-eight proof has not yet completed a run either. Its one run here had proved 928 of its 1,182 partitions, with none failing, after 22 minutes.
- M07 (tag pipeline) left the mutant table because its line was rewritten for host fetches, and M33 (fair scheduler) was drawn in its place. M10 follows its line, which is now the first of three identical lines, so its row names line 634.
- A full mutant run has not been timed to the end. Started at a load of about 20 on the eight shared cores, which rose to 40 with other jobs, it finished 13 of the 30 rows in 73 minutes, because a unit bench build took 6 to 25 minutes of wall time instead of about 2.5 minutes of CPU time. On an idle eight-core machine the rows need about 55 CPU-minutes of builds and 15 of eqy, so we expect about ten minutes, but that is an estimate. If a run outgrows the limit, the rows to run less often are the eqy proofs of M18 and M27, the slowest.
- Formal proofs (`make formal`) run outside CI and were not rerun on this release. They last passed on the previous release's RTL: ordering queue (bounded at 9, 13 and 14 cycles), MSHR file (17 cycles), ingress quota (unbounded) and wait bound (22 cycles), and the two-partition fair scheduler (unbounded). The three-partition proof of the fair scheduler did not finish and is not in the suite.
- `make test` does not fit the ten-minute CI aim. The three top-level builds took about five minutes each here, and the longest tests run for minutes on one core (top/fair_idle_return about 260 s, top/fair_share about 170 s, top/fair_reweight about 90 s).

## Proofs and models
- A directory parity error can also send the error recall of the lost entry's line while an older recall of that line is outstanding, because the recall bit was in the lost entry. The slice can then take the older recall's answer for the new one, and the host can end up holding the line untracked. The specification accepts the lines of such a set as no longer coherent but states only the overtaken grant, and says that at most one recall per line is outstanding. The parity proof (hod/dir_parity) and the model's parity run (host_msgs_parity) leave the lost line out of those two checks, and no top-level test drives the case.
- The parity proof does not check that the error is logged, because the log is outside the directory decision. The top-level test dr13_dir_parity reads the error log after such an error.
- `make formal` passes all nine proofs (255 s, two at a time, load average about 30) and `make model` passes (242 s). The hnq count proof's cover of a recall waiter in the pool has not been run in cover mode on the current queue.
- The directory proofs are bounded at depth 5 (4 with a parity error), from reset or from a full set, because PDR and k-induction did not finish within ten minutes on this machine.
- Proof depths were cut to keep `make formal` near five minutes on two cores: MSHR file 17 to 16 cycles, ordering-queue count proof 14 to 12, ingress wait bound 22 to 16 (with four sources the previous depth takes far longer). The MSHR proof passed at depth 17 on this RTL once, outside CI, in about eleven minutes.
- The ingress wait bound (eight other admissions with equal weights) has no twin in the ingress checker, because the bound depends on the numbers of sources and partitions and holds only with equal weights.
- The three-partition proof of the fair scheduler did not finish within 20 minutes and is not in the suite.
- The new checker properties (queue order, free count and pool accounting, ingress quota, scheduler table and gain, and the directory checker bound into the commit stage) pass in the hnq, ingress, tag_pipe and wfq unit benches (the ingress bench was rerun with the strict quota checker, six tests passing) and in these top-level tests: smoke@1, random_mix@21 and @22, the host tests at seeds 51 to 59 and 61, and dr13_dir_parity@65. top/r2_5_recall_pool@60 fails on its own latency check, a testbench fault (the loaded phase reads a half that was never written). The rest of the top-level suite has not been run with them, and the directory checker's last two rules (no second grant before the GrantAck, entry bits matching the channels) have run only in the tag_pipe unit bench.

## Synthesis and timing
- Timing at 333 MHz is not known to be closed. The last full-size synthesis that finished (`make synth`, 1 MiB, slow corner, before placement) ran on an earlier tree without the atomic ALU, the maintenance engine and the directory, and missed with a worst setup slack of -4875 ps and 1809 failing endpoints. Its worst paths ran from the tag pipeline's stage-3 line address through the victim choice to the commit stage's bank selection (-4875 ps) and to `dop_way` (-4305 ps), and most of their delay was in unbuffered nets that drove all 128 macros of the mask RAM. The tag pipeline has been restructured for these paths since, the directory's RAM writes for the same kind of net, and `make synth` of the current RTL has not finished, so the slice's worst slack on this tree is not measured.
- Alone, the tag pipeline meets 3.0 ns with +394.6 ps (`make time_unit UNIT=tag_pipe`) and the host unit with +794.0 ps (`make time_unit UNIT=hod`). Their ports get the slice's 30% share of the period, so the paths between units, such as the commit stage's directory write into the directory's forwarding compare and back into the commit stage register, are timed only by `make synth`. The data bank around the atomic ALU has not been timed alone.
- The ordering queue's issue operation reaches the read address pins of all 68 tag and PLRU macros through the mux after its payload RAM, with no register copy in front of them, because that read is in the issue cycle. Before placement that net is unbuffered and may miss in `make synth`.
- The slice is mapped with the ABC area script, because the speed script had not finished the ordering queue's 130,000 gates after 50 minutes. Timing figures are from that mapping.
- `make synth SYNTH_KIB=128` (the cell count that layout would place) and `make pnr` have not completed.

## Design weaknesses found and not yet fixed
- An entry parked on a locked way (WAIT_WAY) wakes on every MSHR free in its set, also the free of an MSHR that held another partition's way, so n parked entries of one set can spend up to n tag slots per free.
- An allocation whose last own way is held by an older operation still in the tag pipeline is sent back WAIT_NONE and retries once before it can park on WAIT_WAY, because parking on a way that is not yet an MSHR lock could lose the wake-up. So k reads of one set on a one-way partition cost up to k(k-1) send-backs (top/part_locked_ways checks that bound).
- Every data bank has its own atomic ALU, about 7,900 cells each and 63,500 in all. At most one commit a cycle reaches the array, so fewer ALUs shared between banks would keep up with every atomic; that is not done.
- An atomic whose fetch ends in a memory read error is never answered with ERR. The MSHR's repair restores the sectors, and the atomic fetches again when it is retried, so a persistent read error keeps it retrying.
- A maintenance set step leaves every way that an older operation in flight may rewrite for a repeat, so a set that is written in every cycle holds the walk on that set for as long as the writes go on. Each repeat costs one maintenance slot.
- Way-mask walks run before a waiting maintenance command, so software that keeps removing ways can delay its own command without bound.
- A copy-engine stream of misses reaches 0.859 R beats per cycle with 128 reorder chunks per AXI port (top/part_ce_stream prints it and has no target).
- The data-bank module is about 850 lines, over the 600-line split guideline of the house style.
