# Known issues

One line each, with the reason. A test named here as `bench/test@seed` is run by `make test` and reported apart when it fails.

## Host ownership
- A directory parity error can leave the host holding a line untracked. The recall that follows the error cannot wait for a grant of the lost entry, so it can overtake that grant (interface specification, Directory and recalls). The error is reported as uncorrectable for this reason. top/host_parity_grant_overtaken drives this at the top level and checks that the host ends holding the line with no directory entry.
- A directory parity error forgets the line of the lost entry when the operation that meets it names another line, so the host may keep that line with no entry (interface specification, Directory and recalls). This is specified, and it is why the parity proof and the model's parity run leave such a line out of their exact checks.
- Each host test has run on its listed seed only. host_random runs on the default and the small build, not on the mixed build.
- Before a set pass handled each way at most once, `top/host_maint_random` on the small build did not finish the first command of seed 77 within 400,000 cycles. That run has not been repeated, and host_maint_random has run on the default build only (seeds 72, 74 and 75).
- By the specification, maintenance acts on the slice's copies only and sends no recall (interface specification, Maintenance), so after DONE a line the host holds exclusive may be newer in the host's cache than in memory. top/host_maint_held checks that every command over held lines finishes without a recall, writes back and drops only the slice's copies, leaves the directory tracking the host's copies, and that the host's data reach memory once they are recalled. top/host_maint_random runs every kind and scope under GPU and host traffic.
- host_reset, dr5_dir_set_pair and host_recall_cross_evict run on a second seed, and host_random also on the mixed build and on a second seed of the small build. The other host tests are directed and run on their listed seed only. The ten host lines added to the test list took 308 s of simulation in all on a loaded machine, 117 s of it in the two that fail.

## Coverage
- The covergroups of the test plan (Functional coverage) are in the suite, and `make coverage` fails on a missed bin that this section does not list. In the two-core `.ci/run` of commit d548a14, over all 376 passing tests of the three top-level builds and the unit benches, 486 of 494 bins were hit: cg_atomic_fp 36/36, cg_atomic_int 75/75, cg_dir_gpu 34/34, cg_dir_host 16/20, cg_error_log 8/8, cg_error_path 12/12, cg_maint 54/54, cg_operation 85/85, cg_reconfig 9/9, cg_sendback 119/123, cg_wait 38/38. Every one of the 8 bins missed is listed below with its reason. `cg_dir_host.x_state_request.parity_x_read_shared`, listed below as not driven, was hit in that run, by a test that was not traced. By build, measured earlier over 135 of the top-level lines: the small build alone hits no fp atomic, error-log or reconfiguration bin, because its tests of those kinds run on the default build only.
- Verilator's line counts are per statement block, not per source line, so the 100.0% of lines of `make coverage` is of 1,898 blocks (commit d548a14, 376 passing tests). Two of 1,340 branches are missed (`rtl/data/dsy_data_bank_scrub.v:120` and `rtl/regs/dsy_regs.v:210`, below), and one line is excluded (`rtl/miss/dsy_wbb.v:601`, below).
- Tests added after that run reach three of its missed bins, each measured with the counters of its own run only (default build, listed seed), not in a coverage run of the whole suite: top/fcov_hio_read_full reaches cg_sendback.x_chunk_reason.hio_read_x_mshr and cg_operation.x_read_result.hio_read_x_fill_in_flight (4 records each), and top/fcov_ways_grow reaches cg_reconfig.cp_change.ways_grow (2 mask writes). top/fcov_wait_sweep did not reach the host I/O bins, because its host I/O read queued behind 40 client reads of the half, same-line operations leave the ordering queue in arrival order, and so the read was issued only after the miss had ended. The four tests of dv/top/tests_cover2.svh run on the default build only, and were run on their listed seeds and on seeds 1, 2 and 3 (2.4 to 6.1 CPU seconds each).
- top/fcov_hio_bank_none reaches cg_sendback.cp_hio_write_reason.none and cg_sendback.x_chunk_reason.hio_read_x_none, which earlier full runs hit only by chance. Its host I/O reads and writes hit lines of a bank that atomics of every port keep busy while the client ports take responses in a fifth of the cycles. Measured with the counters of its own run only (default build), it reached them with 44 and 31, 43 and 47, 35 and 51, and 38 and 56 records (read chunks and writes) at seeds 99, 1, 2 and 3, in 3.2 to 3.9 CPU seconds. It has not run on the small or mixed build.
- The else branch of the scrub age count (`rtl/data/dsy_data_bank_scrub.v:105`, a scrub that has waited its full age) was missed in that run and is reached by top/cov_scrub_aged, where a corrected word's scrub waits behind 320 atomics of every port to other rows of its bank. The branch was taken in 14 cycles of that test alone (default build, seed 84). top/cov_scrub_starve does not reach it, because a plain read holds its bank for one cycle, so the bank queue runs empty often enough for the scrub to issue before it ages.
- `rtl/miss/dsy_wbb.v:601`, the else branch of the load of the write offer (`if (wr_load)`), cannot be taken in a shipped build. The offer register loads whenever it is empty or the memory scheduler is ready, and that ready is the scheduler's port-open flag, which does not depend on the memory channels and is low only while the synchronized reset is asserted and at the first clock edge after it. The write-back buffer is reset by the same synchronized reset, so at that edge the offer register is still empty and loads anyway. This is why top/cov_wb_backpressure (memory AW and W ready in 3% of cycles) does not reach it, and the wbb unit bench, which uses the real scheduler, cannot either. The line is excluded in `dv/coverage/exclusions.txt` with this reason, which also takes out its if branch, which is hit.
- `rtl/data/dsy_data_bank_scrub.v:120`, a correctable read of a row whose scrub is already queued (the queued scrub takes the new read's line), was reached in one earlier coverage run and not since. No test aims at it, so it was reached by chance.
- `rtl/regs/dsy_regs.v:210`, a counter stopping at 0xFFFFFFFF, needs 2^32 events, and no test sets a counter near its top.
- The covergroups cost about 5 to 8% of the CPU time of a long test: top/fair_share@31 took 223.3 and 211.6 CPU seconds with `+fcov_off` (sampling off) and 234.2 and 228.6 with the covergroups sampling, in two pairs of runs of one default build on a machine loaded well past its cores. On top/random_mix@21 the difference (18.7 and 19.0 s off, 18.1 and 18.5 s on) is within the spread of the runs. No build without the covergroup module was timed.
- Functional coverage bins that no test can reach, each named in backquotes so that `make coverage` accepts them as missed:
  - A write never fetches (interface specification, Memory read errors), so it takes no MSHR and is never sent back MSHR_RES (`cg_sendback.x_chunk_reason.write_full_x_mshr_res`, `cg_sendback.x_chunk_reason.write_partial_x_mshr_res`, `cg_sendback.x_chunk_reason.ce_write_x_mshr_res`, `cg_sendback.cp_hio_write_reason.mshr_res`). These four bins can be taken out of the crosses.
- The host agent requests ReadShared only for lines it does not hold, and ReadUnique only for lines it does not hold exclusive, so no test sends a request that meets an exclusive entry or a ReadShared that meets a pending grant, which the host ownership protocol does not forbid (`cg_dir_host.cp_state.exclusive`, `cg_dir_host.x_state_request.exclusive_x_*`, `cg_dir_host.x_state_request.grant_pending_x_read_shared`).
- The host agent requests ReadShared only for lines it does not hold, so a ReadShared meets a bad directory entry only when the entry is another line's, and that line is then forgotten with the host still holding it (interface specification, Directory and recalls). The host reference model does not follow a forgotten line, so no test drives it (`cg_dir_host.x_state_request.parity_x_read_shared`). ReadUnique meets its own line's bad entry in top/host_parity_sources.
- The interface specification (Send-back reasons) had an operation sent back NONE whenever an operation of its set just ahead of it was sent back, which is broader than the slice. The commit stage sends it back only when the operation just ahead was to replace its line (an allocation whose victim is the way of the line, or a maintenance step that drops it), because everything else that operation did in flight is either a held way, covered by its own rule, or changes only the younger operation's victim. The specification now states that narrower rule. The control messages that top/fcov_wb_ctl_behind first sent right behind atomics and writes of their set commit as that rule says, since those operations keep the message's line. The test now also sends CleanEvicts right behind a partition 0 miss that is sent back MSHR_RES while partition 0's only way holds the host's line, and those are sent back NONE (6, 9, 5 and 7 of 24 rounds at seeds 96, 1, 2 and 3), so both control-message send-back bins are reached. The test passes on those four seeds on the default build and has not run on the small or mixed build.
- The error log does not tell a client read from a fill merge, a write-back, an atomic or a scrub that found a DATA error (register specification, Error log), so a correctable DATA error is counted only as DATA in cg_error_log, and the requesters are counted by the poison or error they receive at their ports, in cg_error_path.

## Error paths
- The top-level error tests (`err_*` of dv/top/tests_errors.svh) run on the default build only, each on its listed seed.
- The tests of dv/top/tests_poison.svh (host channel poison, persistent fetch errors under host requests and atomics, and directory parity met by every source) run on the default build only, each on its listed seed.
- The reference model does not track which bytes of a sector are valid. In a grant after a failed fetch that put a sector back to partial, it accepts for each word of that sector either a mark or the image's data. top/host_fetch_persistent checks in the test itself that every word of a failing half is marked, which holds in its cases because each such word has an invalid byte.
- A directory parity error met by an operation of another line of the set, which forgets the line of the lost entry, is driven at the top level only by top/host_parity_recall_open with client writes. The copy-engine, host I/O and host request cases of top/host_parity_sources name the line of the bad entry.
- The order of two error events found in the same cycle is not visible at the ports. top/cov_err_same_cycle sweeps the delay between a malformed request and a correctable data error, and between a correctable data error and a memory read error, and checks the counters and that each event is logged at some step, but it cannot tell which step met in one cycle, so the priority rule of the error log is not checked at the top level.
- A maintenance range that runs past the top of the address space counts only its lines below the top toward the set-walk threshold (NUM_SETS lines), as the interface specification (Maintenance) now states from the slice's behaviour (MNT_STATUS.SETWALK 0 for MNT_LINES 0xFFFFFFFF four lines below the top). top/cov_mnt_range_top still accepts either walk, so the rule is not checked by a test.

## MSHR repairs and late readers
- top/r8_1_repair_late_half, top/r8_1_repair_one_half and top/r8_2_read_after_close (design review record, rows R8-1 and R8-2) failed on the MSHR file before its per-half repairs and its pending reopened halves, on both builds at their listed seeds and at seeds 1, 2 and 3, and pass on this RTL at their listed seeds. On this RTL the second fetch joined after the first half's data at 161 of 247 offsets on the default build (82 of them after the first REPAIR record) and 158 (80) on the small build, and 2 reads on the default build and 9 on the small build joined a half after its close. At seeds 1, 2 and 3 all three pass on both builds of this RTL as `make soak` builds them (without the coverage counters), with the same counts of late fetches and late readers as at their listed seeds, in 11.6 to 32.7 CPU seconds each.
- top/r8_2_read_after_close counts a read as joining after the close from the cycle of its half's fill event on, as the MSHR checker sees it. A merge one cycle before that event, if the slice has one, is counted as joining the pending fill. The test's modes and offsets are calibrated against the first read's answer in each mode, and the held-port phase did not make the late read's own answer wait for response space, because the late read comes from port 1, whose responses are taken.
- top/r8_1_repair_late_half and top/r8_1_repair_one_half require at least one offset whose fetch of half 1 joins the MSHR of half 0 after half 0's data came back, which the test reads from ARID on the memory port. An RTL that sent such a read back until the entry is freed would meet the specification and fail that reach check.
- The MSHR proof (depth 16) reaches the case of row R8-1 only because its memory may answer a read in the cycle of the request, which the slice's memory port never does. With the memory a cycle later at the earliest, the repair property first failed at step 17 of a depth-20 run (766 s) on the MSHR file before the per-half repairs, with the pending property taken out. With the same-cycle answer that file fails the repair property at step 15 (87 s) and, with the pending property in, the pending property at step 14 (29 s), and this RTL passes (117 s). The file before the mend was run as a copy outside the tree. The rule is also checked in simulation by the MSHR checker, mshr/error_late_half and top/r8_1_repair_late_half.
- mshr/error_late_half@15 reaches 2 second repairs, and mshr/late_merge_write@16 2 to 5 writes that waited on a reopened half, per seed (seeds 16, 1, 2 and 3 of the second). Both ran on their listed seeds only in the test list.
- A merge that reopens a half makes both of its sectors pending again, including a sector that the joining read does not read, so a write to that sector waits (sent back MSHR) until the half closes again. This costs only time.

## Soak
- top/soak (`make soak`) does not read the error log or the interrupt, because its random memory read errors and the data errors that several sources find overlap in the counters. The `err_` tests check the log event by event.
- By default the soak leaves out memory write errors and disabled partitions, so that its listed seeds keep their stimulus, and `+soak_wide` adds both (test plan, Soak). It always leaves out malformed client requests, unsupported AXI bursts and words the host marks poisoned, each of which has its directed test, and it never disables partition 0, whose enable the specification does not relate to the host's requests.
- The maintenance check cannot see which write-backs a command waited for (interface specification, Maintenance, Done), so it requires ERROR only when one of the command's own write-backs got an error B, and accepts ERROR whenever any memory write got one between acceptance and DONE. A command that ends with ERROR for a write-back it did not wait for is therefore not caught. A directory parity error in the soak is always met first by an operation of the bad entry's own line, because the host reference model does not follow a line that an operation of another line makes the slice forget.
- In the soak, a partition command with a way mask is checked by its records and counters only, and one without a mask by its records and by memory for the soak's pool of lines that only that partition touches. Commands over the whole cache and over ranges are checked against memory for every line in scope.
- Data and tag errors are injected only while no command and no way-mask walk runs, on lines that no other source touches, so a walk meets such an error only when it was left in place before the command. No soak action flips a bit while its line is moving.
- The write-back check accepts, for 2,000 cycles after each host data half, a memory write of that half carrying the image from before it, because the testbench cannot see whether the line was cached at the half's record. A write-back that lost the data of a host half written into a cached line within that time would therefore pass.
- The soak's completion bound is an allowance, not a figure of the specification, which bounds no end-to-end latency. It is 10,000 cycles plus a drain term that each quota write can raise for the rest of the phase (test plan, Soak). The drain term assumes that every queued operation may need an MSHR for 400 cycles, twice the memory latency, where the traced misses held theirs for about 230. It does not allow for write-back entries that maintenance steps keep from a partition, and the soak's limit on a maintenance command allows only for the spacing of the steps, so a walk under a write-back quota of 1 can run past both (below). With all floating-point atomics of the soak on one line, a copy-engine read of that line waited 7,042 cycles behind the atomics queued on it (seed 1003, default build), with none of its chunks sent back, so the soak spreads those atomics over four lines. The interface specification states that behind its own line an admitted chunk waits only for the chunks and host requests of that line admitted before it (Ordering and visibility, Waiting behind other operations), which the ordering queue's order proof and checker assert. The soak does not measure that wait on its own.
- A seed's outcome can depend on the build, because the random initial state of a build with the coverage counters, as `make test` builds it, differs from that of the soak's own build without them. top_small/soak@1008 passed in the `.ci/run` of commit 0e5e1b1 and failed on the soak's build of the same RTL, and top_small/soak@1030 did the opposite. In the two-core `.ci/run` of commit 494d14a, whose RTL is that of commit a43e1ed, all 20 small-build soak lines then in the test list passed, top_small/soak@1012, top_small/soak@3017 and top_small/soak@3051 among them, although those three fail on the soak's build of commit a43e1ed (below). A soak line of the test list takes about 5 to 19 CPU seconds in `make test`. A failing small-build seed stops at its failure after 3 to 16 CPU seconds, and a whole one takes 10 to 20. Only some of the failing seeds found are in the test list, to keep `.ci/run` within its time on two cores.
- `top_small/soak@1012` fails the bound checker of the reservation rule (`dv/sva/wb_rsv_sva.sv`, a reserving write-back channel half with no record 12 cycles after its room) on the soak's small build of commit a43e1ed at cycle 26,431 (simulation time 52,863), as it did on commit 2071925. It was traced on commit a43e1ed. Half 0 of a RecallAckData of line 0x1402 was sent back WBB_RES at cycle 26,415 while the maintenance step of set 0x2c held the other reservation (from its WBB_RES record at 26,358), and its room showed on `wb_host_avail` at 26,418. The write-back buffer raises the early room flag `wb_host_next` only while no step holds a reservation, so the half was offered in the cycle of its room and not the cycle before, and a copy-engine write of line 0x1402 that the queue picked in that cycle issued first (at 26,419, sent back RECALL at 26,423). The half issued at 26,427 and was recorded at 26,431, 13 cycles after its room. No repair and no maintenance step of the line went ahead of it. This is the case of row R7-1 of the design review record, still open while a step holds a reservation, and the interface specification (Write-back entry reservations) makes no exception for it, so the RTL breaks the bound. Raising the flag while a step holds a reservation too, with the step's entry counted when the step is ahead of the half as `wb_host_avail` counts it, looks like the mend, and it has not been built.
- Seeds 6032, `top_small/soak@7016` and 7022 (the last two with `+soak_wide`) and 8009 (with `+soak_extra=35`) of the small build, and seed 7013 of the default build with `+soak_wide`, fail the same checker on the soak's builds of commit a43e1ed. These are the checker's first failures on the default build. All five were traced on the half's line and show one case. The host writes back a line that is not cached, and a half of it waits WBB_RES for partition 0's entry. Once the checker sees room (cycle f), a queue operation of the same line (a client read or write, a host ReadUnique, a host I/O read) is recorded at f+5 and sent back RECALL, and the half is recorded at f+13, one cycle past the bound. With the fix of row R7-1 such an operation is recorded at f+4 at the latest and the half at f+12, so these halves look captured in cycle f instead of f-1, as the half of seed 1012 was. That was not checked in the RTL. Run with `+verilator+error+limit+1000`, each of the five passes to its end. Only 7016 is in the test list.
- Earlier failures of the same checker pass on later RTL. top_small/soak@1048 failed it on the soak's first tree (commit bc16ccd), as row R5-3 of the design review record predicts for a half of a set held for an allocation, and has passed since completions pass the allocation hold (`.ci/run` of commit a296abd). top_small/soak@1044 and seed 1036 failed it on the merged tree of commit 7df3f96 and again with the derived bound of commit 676e35b, at cycles 8,162 and 29,060. Both were traced to row R7-1. A client operation of the half's own line, which the queue had picked in the cycle the half was offered again, went first, and the half was recorded 14 cycles after its room. The write-back buffer now gives the half its room one cycle ahead (`wb_host_next`), and both seeds passed on the soak's build of commit b9dd963 (10.3 and 11.3 CPU seconds) and in `make soak SEEDS=50` of commit 2071925. Seed 1036 was not among the seeds run on the RTL of commit a43e1ed, and top_small/soak@1044 passes on the soak's build of commit a43e1ed. Seed 3073, top_small/soak@3052 and top_small/soak@3062, and with `+soak_wide` seeds 4025 and 4027, failed it on the RTL of commit 6d82ed2, before that flag, and pass on the soak's small build of commit a43e1ed (run by hand with the plusargs of `scripts/run_soak.sh`, 10 to 14 CPU seconds each). Seeds 3073, 4025 and 4027 are not in the test list.
- With partition 0's write-back quota at 1, a maintenance command that writes lines back takes that one entry again and again, because each of its steps takes the write-back entry reservation at its first WBB_RES record after the previous one ended. The partition's other WBB_RES waiters then wait until the walk has no more lines to write back, and the walk's own write-backs set its length. The interface specification allows both waits and bounds neither (Write-back entry reservations, and Maintenance, which gives no upper bound for a walk that writes back), and neither the soak's completion allowance nor its command limit allows for them. top_small/soak@3017, top_small/soak@3051 and seeds 6008 and 7018 fail on the soak's builds of commit a43e1ed for this reason. Every such wait traced in top/soak_drain ended, so these are long waits and not hangs.
- `top_small/soak@3017` fails on the soak's build of commit a43e1ed, as on commit 2071925, because a CLEAN_INVALIDATE of partition 0, the only partition, accepted at cycle 7,532 with partition 0's write-back and MSHR quotas at 1, is not done within the soak's command limit of 17,680 cycles (test plan, Soak) and the soak stops at cycle 25,216. In top/soak_drain, which runs the same stimulus without that limit, the command was done 18,962 cycles after its acceptance, and with every source stopped at cycle 25,216 it was done 1,292 cycles after the stop and everything drained in 7,573. Stopped at cycle 15,000, halfway through the walk, it was done at 26,377, only 131 cycles earlier than with traffic running. The walk wrote back 493 lines through partition 0's one write-back entry, and all 495 memory writes of its time were of its own lines, so traffic took no entry from it (with an MSHR quota of 1, traffic committed only 273 operations meanwhile). A write-back took 38 cycles on average, about 26 from the entry free to the reserving step's record and 13 from that record to the next free. The walk's records were 835 commits, 2,315 WBB_RES send-backs and one NONE, and the step checker of the reservation bound (2N + 24, 32 cycles at MNT_INTERVAL 4) saw a longest counted wait of 18 cycles over the 552 reservations of the run. A command limit that adds about 64 cycles for every line that can be written back at a write-back quota of 1 would cover this case.
- `top_small/soak@3051` fails the derived bound on the soak's build of commit a43e1ed, as on commit 2071925, with a copy-engine write burst to 0xA1180 (line 0x1423), accepted at cycle 21,283 and open 16,221 cycles at 37,504 (bound 16,166). In top/soak_drain, with every source stopped at cycle 37,504, the write was answered 132 cycles after the stop and everything drained in 1,066. Stopped at cycle 25,000, inside the way-mask walk below, the write was answered at 30,166, after the walk's last write-back. At cycle 21,008 the soak set partition 0's write-back quota to 1, its MSHR quota to 12 and its queue quota to 28, while the partition held about 120 queue entries and a way-mask walk (from cycle 19,992) was writing lines back. The copy-engine port admitted nothing from cycle 20,993 to 30,056, because the partition's entries fell only to 31 (by cycle 21,877), above its queue quota, and from 21,902 to 29,785 no queue operation of the partition had a record. Twenty of them waited WBB_RES, and the walk's steps took the reservation one after another, so every entry that became free was kept for a step (the walk wrote back 317 lines, and 195 of the 203 memory writes from the quota write to the walk's end were of its lines). The burst's first chunk was admitted at 30,743, sent back WBB_RES at 30,748 and 31,169, and committed at 37,625, after a partition INVALIDATE accepted at 31,152 had written back 150 lines in the same way (151 of the 154 memory writes of its time). The interface specification also allows the wait in the port and does not bound it (Ordering and visibility, Waiting behind other operations), and the queue's waiters are not woken for a kept entry (Write-back entry reservations). On the RTL of commit 6d82ed2 the seed failed the 10,000-cycle allowance on a host ReadShared instead, which was not traced.
- Seed 6008 of the small build fails the soak's maintenance limit (a command not done 16,400 cycles after acceptance), and seed 7018 with `+soak_wide` the completion allowance (a host ReadShared sent back WBB_RES at cycle 30,857 had no record for 16,201 cycles, bound 16,166), on the soak's build of commit a43e1ed. In both, partition 0's write-back quota is 1 while a command walks the cache. By its MAINT records the walk of seed 6008 did not stop. In those 16,400 cycles it committed 726 steps, 47 of them with nothing to do, was sent back WBB_RES 2,486 times and reached set 96 of 128, so its steps took partition 0's one entry in turn. Neither seed is in the test list.
- Earlier waits of this kind pass on this RTL. On the soak's first tree (commit bc16ccd, the RTL before the write-back reservation lasted to commit and completions passed the allocation hold), with partition 0's write-back quota at 1, a client atomic of top_small/soak@1008 and a host ReadShared of top_small/soak@1001 sent back WBB_RES were not issued again while a maintenance walk ran, 6,274 cycles in the first case, although memory took writes all the while. Both passed on the merged tree (`.ci/run` of commit a296abd, 14.0 and 18.9 CPU seconds), and whether the changes removed the cause or only moved the timing was not traced. With the derived bound (commit 676e35b) seed 1008 failed again on the soak's build, with a copy-engine read open 15,297 cycles at cycle 26,816 (bound 15,285). Partition 0's write-back quota was 1 from cycle 9,135 while two maintenance commands ran one after the other (a clean-invalidate of a range longer than NUM_SETS, 9,482 cycles with 206 write-backs, then another from cycle 19,148). The read's chunk of line 0x1418 waited in its port from its AR at cycle 11,519 until 19,910 behind the partition's 11 queued operations, was sent back WBB_RES at 19,915, and was then the oldest entry in the queue while the walk's steps were sent back WBB_RES every few cycles. Its test-list line passed there on the build with the coverage counters (15.5 CPU seconds, oldest answer 3,548 cycles). On the soak's build of commit b9dd963, whose soak still had the fixed allowance of 10,000 cycles, seed 1008 failed with a client read open 10,025 cycles at cycle 19,072. On the RTL of commit 6d82ed2, top_small/soak@3000, top_small/soak@3013 and top_small/soak@3017, and seed 4014 with `+soak_wide`, failed the 10,000-cycle allowance. A client read (3000, 3017 and 4014) and a host I/O write (3013), sent back WBB_RES just after a maintenance command was written, had no record for 8,000 to 10,000 cycles while the command walked, and because host I/O writes issue in arrival order the whole port waited in 3013. Seeds 1001, 1008, 3000, 3013 and 4014 pass on the soak's builds of commits 2071925 and a43e1ed.
- top_small/soak@3024 and top_small/soak@3033 failed on the RTL of commit 6d82ed2, 3024 on a copy-engine write and 3033 on a client atomic, neither of which was traced. They pass on the soak's build of commit a43e1ed, with oldest answers of 6,064 and 12,681 cycles against derived bounds of 12,312 and 34,666. Traced in top/soak_drain, the slowest wait of 3033 there is the case of seed 3051. A host ReadShared of line 0x5E0401 was sent back WBB_RES at cycle 9,691, just after a CLEAN of the whole cache was accepted with partition 0's write-back quota at 1, and had no record until 19,146, while the walk wrote back 285 lines (285 of the 287 memory writes). Seed 3024 was not traced.
- A rule that made a maintenance walk take turns with its partition's write-back waiters (a step takes no second entry of a partition while the partition's traffic waits, and only a woken waiter takes a freed entry) was built and run outside this tree. It bounded the waiters of a partition behind a walk in a directed test, but top/r6_3_rsv_full_buffer then missed its stress case and more small-build soak seeds ran past the completion allowance (1012, 1019, 1040 and 1048 on the soak's build), so it was not taken.
- With partition 0's MSHR quota at 1, MSHR_RES waiters had no record for about 10,000 cycles in top_small/soak@1030 (a client atomic still open 10,056 cycles after acceptance, on the soak's first tree of commit bc16ccd) and, against the 10,000-cycle allowance on the RTL of commit 6d82ed2, in top_small/soak@3004 (an atomic), top_small/soak@3042 (a host ReadShared among many client reads), seed 3063 (a copy-engine read) and seed 4013 with `+soak_wide` (a host I/O read of a floating-point line behind many waiting reads and writes). This may be overload of the one MSHR, and it was not traced. Seed 1030 passed with the derived bound (commit 676e35b) on the soak's build, and on the build with the coverage counters it failed there at the reservation rule's bound checker instead (cycle 25,199). All five pass on the soak's small build of commit a43e1ed, and seeds 3063 and 4013 are not in the test list.
- top_small/soak@1031 and top_small/soak@1026 failed the soak's earlier fixed completion bound of 10,000 cycles on the merged tree of commit 7df3f96, and both were traced in the commit stream and at the ordering queue and the copy-engine and host I/O ports. The read was not held behind operations of its own line, and it was not passed over, apart from the one miss noted with the MSHR_RES and WBB_RES wake-ups (Design weaknesses found and not yet fixed). In seed 1031, partition 0 (the only partition) held 123 queue entries, most of them misses, when the soak lowered its queue quota to 28 and its MSHR quota to 2 at cycle 3,567. A copy-engine read of a shared-pool line with no atomics on it (AR address 0xA1080, cycle 3,582) waited in its port until the occupancy fell below 28. Its first chunk was admitted at cycle 9,782, sent back MSHR_RES at 9,787 behind about 24 older waiters, which took the MSHRs in admission order, and committed at 12,732. The burst's second line queued the same way, so the burst was still open at 13,632. Seed 1026 is the same case on the host I/O port, with queue quota 11 and MSHR quota 3 (quota write at cycle 21,529, AR at 21,612, MSHR_RES at 28,555, commit at 29,143). Under the bound derived from the quotas (test plan, Soak, commit 676e35b) both passed on the soak's build, with oldest answers of 13,416 and 14,569 cycles against bounds of 47,000 and 84,000, and on the build with the coverage counters (14.4 and 15.6 CPU seconds, oldest answers 13,209 and 4,999 cycles). On the soak's build of commit b9dd963, whose soak still had the fixed bound, seed 1031 failed it again with the same read (open 10,050 cycles at cycle 13,632). Both seeds are in the test list and pass on the soak's build of commit a43e1ed.
- On the RTL of commit 6d82ed2, top_small/soak@3068, top_small/soak@3016 and seed 3070, and with `+soak_wide` seeds 4029 and 4011, failed the 10,000-cycle allowance with partition 0's queue quota at 1 to 4. A host I/O write (3068, 3070), a host I/O read (3016) and copy-engine reads (4029, 4011) had no record on their line for about 9,000 cycles, and in 4029 a host I/O write of the same line accepted later committed first. The specification bounds no end-to-end latency, and whether admission under a full queue quota should bound such a wait was not traced. All five pass on the soak's small build of commit a43e1ed, and seeds 3070, 4029 and 4011 are not in the test list.
- `make soak SEEDS=50` on the merged tree (commit 7df3f96, the forward-progress fixes before the per-half list-full flag of the MSHR file) passed 145 of 150 seeds, 8,902,914 cycles and 3,134 CPU seconds in all (default 50 of 50, mixed 50 of 50, small 45 of 50). The five small-build failures (seeds 1008, 1026, 1031, 1036 and 1044) failed again on the soak's build of commit e198dd6, where seeds 1001, 1030 and 1048 passed.
- With the derived bound (commit 676e35b, the soak's own builds), `make soak SEEDS=20` passed 59 of 60 seeds (default 20 of 20, mixed 20 of 20, small 19 of 20, 3,638,622 cycles and 1,435 CPU seconds), and seeds 1020 to 1049 of the small build, run the same way, passed 28 of 30 (412 CPU seconds). The small build failed seeds 1008, 1036 and 1044 (above). Only seeds 1026 and 1031 had an answer slower than 10,000 cycles (14,569 and 13,416). The slowest answers were 5,492 cycles on the default build and 2,437 on the mixed build.
- On the soak's builds of commit b9dd963 (the early room flag, with the soak's fixed allowance of 10,000 cycles, run by hand with the flags of `scripts/run_soak.sh`), seeds 1000 to 1049 of the small build passed 48 of 50, with 1,970,357 cycles in the passing seeds and 648 CPU seconds in all, and seeds 1000 to 1019 of the default and mixed builds passed 20 of 20 each (1,277,073 and 1,538,898 cycles, 582 and 501 CPU seconds). Seeds 1020 to 1049 of those two builds were not run there. No seed failed a bound checker, and small seeds 1031 and 1008 failed the allowance (above). An earlier version of the fix, which also ended the in-flight table's count of a busy line at the queue's feedback (see the progress proof under Proofs and models), failed seeds 1012, 1029, 1038 and 1043 on the same allowance instead (10,026 to 10,047 cycles: a copy-engine read that had not issued, a client read and an atomic sent back WBB_RES and MSHR_RES, and a host request sent back MSHR_RES), while 1008, 1026 and 1031 passed there. The four passed on the RTL before the fix. The allowance failures of the small build therefore moved between seeds with small changes of timing, and they were not traced further.
- On the RTL of commit 2071925, which is also that of commit d548a14, the `.ci/run` of commit d548a14 (builds with the coverage counters) passed the listed seeds 1030, 1044, 3000, 3004, 3013, 3016, 3024, 3033, 3042, 3051, 3052, 3062 and 3068. On the soak's build of commit 2071925 every one of the 21 seeds from 3000 to 4029 named in this section passed except top_small/soak@3017 and top_small/soak@3051, and `make soak SEEDS=50` failed only top_small/soak@1012 (README, Measured results).
- On the RTL of commit a43e1ed, `make soak SEEDS=10 SOAK_FIRST=5000` passed all 30 new seeds (commit 113af24, 1,860,253 cycles, 578 CPU seconds). On the soak's builds of commit a43e1ed every `top_small soak` line then in the test list (20) was run with its plusargs, and so were seeds 3063, 3070 and 3073 and, with `+soak_wide`, seeds 4011, 4013, 4014, 4025, 4027 and 4029. top_small/soak@1012, top_small/soak@3017 and top_small/soak@3051 failed, each with the same message at the same cycle as on the soak's build of commit 2071925 (above), and the other 17 listed seeds and the nine others passed, in 7.9 to 20.7 CPU seconds each.
- Seeds 6000 to 6039 of the three builds, seeds 7000 to 7029 of each with `+soak_wide`, and seeds 8000 to 8009 of each with `+soak_extra=35` (44 actions a phase instead of 11, which gave 2.6 times the cycles of a seed of the usual length on average) were run by hand on the soak's builds of commit a43e1ed with the flags of `scripts/run_soak.sh`, and 230 of 240 runs passed (default 78 of 80, small 72 of 80, mixed 80 of 80), 18,251,088 cycles and 6,264 CPU seconds in all, counting each failing run to its failure. Three of the ten failures were faults of the testbench, mended since (the next three lines), and the other seven are the reservation rule's bound checker (seeds 6032, 7016, 7022, 8009 and 7013) and the write-back quota of 1 under a walk (seeds 6008 and 7018), above.
- Seed 6024 of the default build (top/soak@6024 in the test list) failed with an atomic on a poisoned word answered OK. The soak flipped two bits of the word three cycles after the write of its line was acknowledged, before the write's data reached the bank, and the write then replaced the flip. When a committed write's data reach the array is not seen at the ports (interface specification, Ordering and visibility), so the soak now waits until the word holds the written value before it flips bits. The seed passes with that wait.
- Seed 6012 of the small build (top_small/soak@6012 in the test list) failed the write-back check on line 0x1400. A host data half of the line was written into the cached line at cycle 24,803, and a second one at 25,629 found the line just evicted, so the eviction's memory write carried the data from before the second half, as a host half of an absent line allows (interface specification, Host ownership channels). The testbench kept only the image from before the first half, and the check failed. It now keeps the image from before every host data half (test plan, Soak), and the seed passes.
- Seed 8003 of the small build with `+soak_extra=35` stopped at the host half checker of the reservation rule (a reserving half sent back for an entry after room was kept for it). The soak lowered partition 0's write-back quota from 2 to 1 two cycles after the half's WBB_RES record, and the half was sent back WBB_RES again. The reservation bounds hold only while no write-back quota is lowered (interface specification, Write-back entry reservations), which the step checker allowed for and the half checker did not. The half checker now starts its wait again at a quota write, and the seed passes.

## Proofs and models
- The directory proofs are bounded at depth 5 (4 with a parity error), from reset or from a full set, because PDR and k-induction did not finish within ten minutes here. With the recall record, the parity proof passed once at depth 5 outside CI in 280 s on a loaded machine, and the ownership proof at depth 7 in 135 s. The directory's sizes are constants, so the decision logic is proved on one 8-way set, not the RAM and its forwarding.
- The parity proof does not check that the error is logged, because the log is outside the directory decision. The top-level test dr13_dir_parity reads the error log after such an error.
- Proof depths were cut to keep `make formal` near five minutes on two cores: MSHR file 17 to 16 cycles, ordering-queue count proof 14 to 12, ingress wait bound 22 to 16. On this RTL the MSHR proof passed at depth 17 outside CI in 694 s, and in 121 s with a harness memory that answers a cycle after the request at the earliest, each beside one other proof at a load average near 8. `make formal JOBS=2` on this tree proved all eleven proofs in 151 s of wall time and 298 CPU seconds, with the MSHR proof the longest at 150 s. In the two-core `.ci/run` of commit 494d14a the proofs took 66 s, so the `.ci/run` of this tree is expected to take about a minute and a half longer. It has not been timed.
- The ordering-queue progress proof (hnq_progress_bmc13) passes at depth 16 on this queue, in a run outside CI of a copy of its `.sby` with the depth raised (10,002 s with abc bmc3, 9,997 s of them in the last frame, beside one other proof at a load average near 8), and `make formal` keeps it at depth 13 for time. On the queue of commit 6d82ed2, before the plain give-back turn, it failed at step 13 at depth 16, where a woken way waiter that had not been able to issue for three cycles gave no way back in the third. Ending the in-flight table's count of a busy line at the queue's feedback, tried for row R7-1 of the design review record, brought that failure to step 12 on that queue and was left out. It has not been tried on this queue.
- The ingress wait bound (eight other admissions with equal weights) has no twin in the ingress checker, because the bound depends on the numbers of sources and partitions and holds only with equal weights.
- The three-partition proof of the fair scheduler did not finish within 20 minutes and is not in the suite.
- The recall-wait pool is left out of both protocol models, because it changes only the queue's quota accounting, which the ingress and ordering-queue proofs cover.

## Mutants
- `make mutants` runs in `.ci/run` after `make formal`. In the two-core run of commit aab4f8f it took 732 s at two rows at a time, 1,449 CPU seconds.
- M11 (MSHR file) is proved equivalent at 32 MSHRs, the lower end of the range, and a proof at the default 128 has not been tried. The proof assumes that every read the MSHR file stores comes from a source below NUM_SRCS. The MSHR checker asserts that in every simulation, but no proof covers the commit stage that drives those reads. That assertion holds in the whole `make test`.
- A row is found by its text only where that text is unique in its file. The texts of M02 (ordering queue, twice) and M10 (commit stage, three times) are not, so their line numbers are kept exact by hand whenever lines above them move.
- M18 (ordering queue) is proved with the queue built at a depth of eight entries, as its proof file explains. The full 128-entry queue makes about 8,600 partitions and did not finish in 30 minutes.
- The ordering queue's issue side and occupancy counts moved into dsy_hnq_issue and dsy_hnq_count. M02 moved from line 993 to 988 of dsy_hnq.v and M18 from 249 to 245, with their texts unchanged, and M18.eqy reads the two new files as library cells beside the others. Run alone (`MUTANTS="M02 M18" scripts/run_mutants.sh`), M02 is killed by hnq/smoke@1 (33 CPU seconds) and M18 is proved equivalent (102 CPU seconds). No other row is on a line that moved.
- Rows that left the table because their lines were rewritten: M01, M06, M07, M26 and M29. M31 to M35 were drawn in their place.
- M10 moved from line 751 to 765 of dsy_tag_commit.v with the stage registers of the hand-over of row R7-3, its text unchanged, and `MUTANTS=M10 scripts/run_mutants.sh` kills it with tag_pipe/smoke@1 (30 CPU seconds).
- `make mutants` at `JOBS=2` with an empty compiler cache, on eight cores shared with other jobs (load average about 23): before the shared builds (commit ee57218), the whole table took 2,788 CPU seconds and 3,730 s, and its seven proof rows 1,325 of them (M27 392, M21 248, M11 194, M18 188, M24 167, M23 71, M04 66). After them, a run of the 21 rows that build a bench took 1,015 CPU seconds and 1,145 s, against 1,462 for the same rows in the run before, with every row killed by its test. A whole-table run after the change was stopped after ten minutes for lack of time, so the whole-table figure after it is not measured. The proof rows run the same commands as before.
- The data-array bench is rebuilt by nine rows. Those rows took 644 CPU seconds before (60 to 90 each) and 267 after (158 for the first, 12 to 15 for each other), and the three port rows 105 and 84. The compiler cache served 1,422 of 1,837 compiles in the run after the change, and 257 of 598 in the whole-table run before it.
- Two copies of the data-array bench (M33 and M34) built one after the other from relative paths, with the flags of `make test`, shared only the 5 runtime-library compiles of 29 (88 and 74 CPU seconds). Verilator inlines every module into one class and numbers its temporaries across the design, so the model files of any two mutants differ. Built with `-fno-inline -fno-dfg`, the first copy took 157 CPU seconds and the second 16, with 147 of 149 compiles served by the cache. The unmutated data-array and port benches built that way pass every listed test (29 of 29 and 10 of 10), run by hand and not in CI.
- Most rows name a short test of their bench (smoke@1, basic@1 and the like), and only M17 was tried against shorter tests. The MSHR tests basic@1, merge@2, credit@4, poison@6 and stream@9 pass on its mutated copy, and fetch_only@11 kills it at cycle 10,521, so the row keeps its test. No test column was changed.
- The proof rows were not made cheaper. eqy proves each partition in a Yosys run of its own, and the partitions number 2,835 (M21), 1,914 (M24), 1,598 (M18), 797 (M04), 732 (M27) and 603 (M23), about 0.1 CPU seconds each. M27 spends most of its time in the one partition proved by PDR. For M11, boolector had not finished the induction step after seven minutes, where bitwuzla took three and a half, so bitwuzla stays. Other PDR or induction engines for M27 and smaller scopes for the eqy rows were not tried.

## Synthesis and timing
- Every tile port gets 30% of the period for the logic on its other side, so a path from a register of one tile to a register of the next is allowed 70% of the period in each tile run, up to 140% together. Setup across tile boundaries is therefore timed only by `make synth`, before placement. The wiring between tiles, including the synchronized reset's route to each tile, is timed nowhere, and the 150 ps that the hold budget between tiles leaves for clock skew is not measured, because the slice is never laid out whole.
- `make synth` times the release of the synchronized reset as an ideal net, between 5% and 30% of the period after the clock, because nothing buffers it before placement (README, Synthesis and timing). Its recovery and removal figures therefore check the flops' own recovery and removal times against that window, and the reset tree is timed only in the tiles.
- An output must hold for 150 ps and an input counts on 100 ps of that, so a path from an input straight to an output needs 50 ps at the fast corner, and every output driven straight from a register needs hold buffers for 150 ps. On `axi_port_ce`, whose read data outputs come from registers, this took the tile from 26,721 cells (commit 6d82ed2) to 33,928 (commit bad28b0), and to 40,619 at global route in a run whose inputs took no hold credit at all. Tiles run with that earlier budget (README, Results by tile) met a stricter input hold check than the constraints now set.
- `make pnr` lays the slice out unit by unit, and it does not pass. Under the present constraints, which time the reset release at every flop and keep the hold budget between tiles on the driving side, thirteen tiles meet sign-off: `hod_req`, `hod_rcl`, `regs`, `maint`, `hod_gnt`, `mshr_fetch`, `ingress`, `axi_port_ce`, `axi_port_hio`, `hod_wb`, `mshr_answer`, `data_bank` and `data_rsp_join` (README, Tiles with the reset release and hold budget timed). These tiles miss after two attempts or more, with their best figures in the README (Place and route, Results by tile): `client_port` (global route overflow around its 25 response-queue RAMs at 40% and 30%), `hod_dir` (-1788.6 ps of setup slack at WC after the clock tree on an input-to-output path through the directory view's write forwarding, then global route overflow) and `tag_pipe16` (below). `tag_pipe` failed global route on congestion twice when it was built at 16 ways (commits 1f821a2 and 8271fe9), and at its present 8 ways it has not been run. `hnq` (40 entries, commit a43e1ed) was run through global route only, because a detailed route of 52,867 cells already needs more than this machine's 23 GB: after the clock tree it had 84,765 cells and -3.8 ps of setup slack at WC (TNS -6.5 ps, from the `rsp_credit[0]` input into the occupancy count, on placement estimates), and global route stopped with 124 tracks overflowing (GRT-0116). That is its first attempt. The plain give-back turn of the queue is therefore timed after placement only within that run, and not on extracted parasitics. `mem_sched` missed on its first run by 3.7 ps of hold at BC (TNS -8.0 ps), on the read data that passes from `m_rdata` straight to `mr_data`, where a repair to 20 ps past zero on the global-route estimate gave 46.3 ps of the 50 ps such a path needs on extracted parasitics. Its second run, with hold repaired 40 ps past zero as in the data bank, has not been made. `data_mop` and `mshr_fill` have not been run. `wbb` (commit a43e1ed, its first run) passed global route and was in its detailed route, with 237 violations left in a later repair pass, when these figures were written, so it has no result. A tile without a report fails the target.
- The ordering-queue tile is built at 40 of its 128 entries (71,661 cells), the data array's miss-operation table at 4 of its 8 slots (37,900 cells), and the MSHR file's own table and round-robin pickers (about 27,800 cells) not at all. Their full-size paths are timed only before placement, by `make synth`.
- The ordering-queue tile is built at 40 of its 128 entries because the unit bench passes all 39 lines there (commit 13af6c9). At 32 entries `alloc_hold_mix@30` and `@31` fail its throughput check behind a stalled source (486 and 487 operations of the other sources finished against 500), and at 36 `wake_hold@37` fails the maintenance-hold assertion. On the RTL before the forward-progress changes (commit 2197a53) 32 entries passed all 33 lines of that list, and 24 and 16 failed throughput checks only.
- No bench runs the miss-operation table at 4 slots, because the data array fixes its slot count at 8.
- The ordering-queue tile at 40 entries is 71,661 cells, larger than anything routed on these machines so far (41,319 cells in 16.7 GB), so its memory figure in `syn/tiles.list` (22 GB) is an estimate, and it may not route here at all. It has not been run.
- Every tile takes its port delays from the clock pin of one of its own registers, as the slice constraints do. The tiles routed on this RTL (`regs`, `hod_rcl` and `ingress`) have no hold violation at either corner, and the clock-port reference that gave thousands of hold violations in the first data-bank run is no longer used anywhere.
- Before placement the small build meets 333 MHz by +52.7 ps only (synthesis of the small build, commit d9b84e8). The worst path runs from the tag pipeline's commit-stage host check through each data bank's issue logic to its RAM row register, and about 840 ps of it is one unbuffered gate driving 32 macro inputs. `scripts/timing_report.py` stops with an error on this netlist after its unit and path tables, because synthesis flattened the small build's ingress and ordering-queue schedulers and its scheduler report finds no pins.
- The data RAMs at 128 KiB use 75% of their macro bits (three 32-bit columns for a 72-bit word). The 512x8 macro that would fit exactly fails the power grid, being narrower than the strap pitch.
- The data-bank tile (128 KiB) meets sign-off under the present constraints on commit 755ee26, with hold repaired 40 ps past zero (`syn/data_bank/config.mk`): routed with no router DRC violation, and no negative setup, hold, recovery or removal slack at WC or BC on extracted parasitics (+453.6 ps setup at WC, +10.3 ps hold at BC). With the 20 ps margin of the other tiles (commit a43e1ed, the same RTL) it missed hold at BC by 6.5 ps (TNS -6.6 ps) on the `mop_take` output, whose path came out about 27 ps faster on extracted parasitics than on the global-route estimate that hold repair works from. The earlier sign-off of commit 8271fe9 was under constraints that did not time the reset release or the hold between tiles.
- The tag-pipeline tile is not laid out. At 40% core utilization (commit 1f821a2) its global route failed on congestion (GRT-0116) after 2 hours 54 minutes, with 7,544 overflowing tracks, 4,117 of them on M6. At 30% (commit 8271fe9, `syn/tag_pipe/config.mk`) global route had not cleared the overflow after two rounds of 30 congestion iterations and 3 hours 20 minutes, and it did not finish. After these two attempts its best figures are those of its clock tree step at 30%: setup +0.1 ps at WC on an input-to-output path through the commit stage's host check (`dir_rr_ptr[0]` to `dw_entry[35]`), and hold -23.1 ps at BC (TNS -186.8 ps), on placement estimates (`syn/pnr_sta.tcl` and `scripts/pnr_report.py` run by hand on `4_cts.odb`). The congestion was among the mask and tag RAMs' read data.
- The 16-way tag pipeline (`make pnr_unit UNIT=tag_pipe16`) does not route on this machine, and after three attempts it is a listed miss. On this tree's RTL (commit a43e1ed, 30% with a 4 um halo) it passed global route with no overflowing track (52,867 cells, 48 macros, 849,384 um of wire, setup +25.0 ps at WC and hold +16.4 ps at BC on global-route estimates), and its detailed route was killed by the kernel's out-of-memory handler at 22.1 GB, 40% into its first pass, with only test builds and another tile's placement beside it. Its second attempt (commit 31af897) was stopped at 21 GB halfway through its first pass, and its first (commit d12fba0) stopped in the clock tree step, where two leaf clock buffers found no legal site between the macros (DPL-0036). The router's memory does not fall with fewer threads here (the data bank peaked at 16.0 GB on two threads and 16.7 GB on four), so routing the tile needs a machine with more memory or a smaller routing problem, such as fewer and larger tag and mask RAMs. Every register-file macro also has its 64 write-mask pins tied high, which the flow serves with one tie cell a pin (3,331 TIEHI cells in the placed 16-way tile of commit 31af897), right in the channels between the macros.
- The gate-level run of the data array (`make gls`) passes on the routed data-bank tile of commit 755ee26 (15 of 15, bench of commit a43e1ed, 6 min 30 s and 4.3 GB), and passed earlier on the tile of commit 8271fe9, on that tile's netlist after global route and on its synthesized netlist.
- The data-array bench of `make gls` covers the data-bank tile at 128 KiB, without delays, and leaves out the scrub and throughput tests. No gate-level test of the whole slice netlist has been run, and no netlist of the slice exists on this RTL, so its reset check from X has not been tried either. The data-array bench on the tile netlist took 345 s and 3.9 GB in Verilator's front end and 722 s in all, and the small build has 963,066 cells, about 23 times the tile's 41,319, so at that rate its front end would need far more memory than this machine's 23 GiB. It was not attempted.
- The reset check of `make gls` passes on the routed netlists of the thirteen tiles that meet sign-off, and on that of `mem_sched`. Every other tile fails it until it is routed. It checks that control outputs are known from the last reset cycle on with every input idle, and says nothing about data outputs or about behaviour under traffic.
- The tag pipeline's routed netlist has not been run under its unit bench at gate level. The tile is not routed, and the bench reads signals inside the commit stage (`dut.cs_valid` and others) that a netlist does not keep, so the bench needs those checks made optional first.
- `make synth` at 1 MiB (commit ecb5cbb) and `make synth SYNTH_KIB=128` (commit a43e1ed) have run on this tree's RTL and meet the clock before placement (README, Measured results). The README's breakdown of the small build is from the synthesis step of `make pnr` on commit d9b84e8.
- The data bank split into its issue, read, merge, scrub and event modules was checked against the earlier bank with Yosys's equivalence commands (every one of 10,462 equivalence points proved, flattened, at the default parameters), and eqy on the same netlists proved 1,442 of 1,451 partitions and failed on nine that sit on ports with two names for one net.
- The first two full syntheses missed the clock: -4875 ps in the tag pipeline's victim choice, fixed by the restructured tag pipeline and directory writes, and then -441.1 ps from the ordering queue's issue select into the tag pipeline's first stage, where one payload mux drove the set into every way's tag RAM address pins. The queue now sends the set in one copy per way.
- The slice is mapped with the ABC area script, because the speed script had not finished the ordering queue's 130,000 gates after 50 minutes. Timing figures are from that mapping.
- Alone, the tag pipeline meets 3.0 ns with +408.1 ps on commit fd375c3, with the write-back entry reservations and the recall-room waiter count in its commit stage (`make time_unit UNIT=tag_pipe`), and the host unit with +641.3 ps on commit e7a8fca (`make time_unit UNIT=hod`). Their ports get the slice's 30% share of the period, so the paths between units are timed only by `make synth`. The write-back buffer's reservations and the ordering queue's allocation hold are in no unit that is timed alone.

## Ordering-queue checker
- The pool-share assertion of the ordering-queue checker (a partition enters the recall-wait pool only below its share) was first written with `$past` of a compound expression. Under Verilator it fired in hnq/random@4 and hnq/event_offsets@6 on an entry that the RTL admitted legally (pool count 2 to 3 with a share of 3), and it passes in both when written on registered history, as the proof states it. The rewritten form passes in the whole suite.

## CI time
- The two-core `.ci/run` of commit 0d61b97 passed in 3,418 s (57.0 minutes): lint 36 s, elaboration 9 s, test 2,506 s with 400 passed and the four listed tests failed, coverage 13 s, proofs 143 s, mutants 711 s, with 6,800 CPU seconds in all (`time`, user and system), on two cores of their own while layout flows ran on the other six. The margin to the 60-minute target is three minutes. Against the run of commit 494d14a (3,000 s), the tests took 243 s more, with thirteen new test lines and the soak's wait for a stored word, and the proofs 77 s more, because the MSHR proof's memory may now answer in the cycle of the request (Proofs and models). The listed soak seeds top_small/soak@1012, @3017, @3051 and @7016 passed in that run, as they do in the builds with the coverage counters, and top/hang_host_wb_reserve@209, top/r7_1_half_line_busy@702, top/wb_bound_repair@901 and top/wb_bound_mnt_step@902 failed as listed.
- `.ci/run` of commit aab4f8f on a clean clone, with an empty HOME, under `taskset -c 0,1` on two cores kept free of other work, passed in 3,061 s (51 minutes): lint 37 s, elaboration 13 s beside it, test 2,219 s with 320 of 320 passed, coverage 9 s, proofs 51 s beside coverage, mutants 732 s, with 6,080 CPU seconds in all (`time`, user and system). The commits after it change the maintenance engine's slot order and add one short unit test, and they have not been timed on two cores again (their `.ci/run` on eight free cores took 673 s). The margin to the 60-minute target is small, and the other six cores of the machine were busy with layout and other runs, which share its memory bandwidth. An earlier run of commit 70f5442, before the functional coverage, the forward-progress rules and their tests, passed in the same way in 2,982 s (lint 37 s, elaboration 11 s beside it, test 1,991 s with 301 of 301 passed, coverage 8 s, proofs 52 s beside coverage, mutants 883 s), with 5,830 CPU seconds in all. The tree of commit 0e5e1b1, with the forward-progress fixes and 36 more tests, has not been timed on two cores: its `.ci/run` on eight cores shared with two layout flows and two synthesis runs took 1,387 s and about 6,300 CPU seconds (builds 2,505, tests 1,947, proofs 135, mutants 1,618), against 6,080 for aab4f8f. Scaled from that run, a two-core run would take about 53 to 58 minutes, so the margin to the 60-minute target is now very small.
- On two free cores a job takes about half the CPU seconds it took on the eight shared cores of the earlier runs (13,170 CPU seconds for the run of commit 70ce597), because those were loaded well past their count. Most of the saving came from the testbench: the MSHR checker compared every pair of the 128 entries in 256 assertions each cycle, and the APB tasks, which Verilator copies into every call site, left about 7,400 nonblocking-assignment flags that every cycle checked. Both are rewritten with the same checks and the same bus timing, and on one shared machine they took top/fair_share@31 from 227.7 to 125.1 CPU seconds, top/fair_idle_return@33 from 286.8 to 159.4 and mshr/fetch_only@11 from 277.2 to 46.9. top/r3_3_way_pass_mask sets MNT_INTERVAL to 1, so its way-mask walks run four times faster (214.9 to 26.7). The client port's identifier allocator, which Verilator settled as circular logic, is now built one vector per tree level (proved equivalent to the old tree with Yosys's equivalence commands, 146 of 146 points). The 100,000-cycle fair-share window and the 300,000-cycle idle return are as before.
- The three top-level builds are the longest jobs (573, 542 and 505 CPU seconds in the run of commit 70f5442), so on two cores the first 20 minutes go mostly to building. The ordering queue's field updates loop over 128 entries with nonblocking writes to array elements, which Verilator queues at run time (3% of the samples of top/fair_share), and are unchanged.
- The run time of the coverage counters (`--coverage-line --coverage-user`, in every build) has been measured on the mshr bench only, where the bench without them was slower (mshr/fetch_only@11 43.6 and 46.7 CPU seconds with them, 60.0 and 67.1 without), which was not looked into.

## Design weaknesses found and not yet fixed
- `top/wb_bound_repair@901` fails at the slice checker of the reservation bound (interface specification, Write-back entry reservations): a write-back channel half of an absent line whose room comes while MSHR repairs wait for the completion class is not recorded within 12 cycles, because `dsy_hod` gives the class to a repair whenever one is offered and no operation holds it, so the half waits for every queued repair, about 3 cycles each (round 0 has 12 failed fetches and the room at cycle 11,918, and in a run with the checkers off the half was recorded at 11,946, after 9 repairs). The specification gives no order between repairs and write-back channel messages and no exception to the bound, so the RTL breaks it. It also fails at seeds 1 and 2, run outside the test list.
- `top/wb_bound_mnt_step@902` fails at the slice checker of the reservation bound: a maintenance line step of the half's own line, taken into the in-flight table while an allocation holds their set, holds the half behind it after its room, because the table orders a completion after every older slot of its line and the step does not issue while the set is held (in round 0 the room came at cycle 20,965, the allocation's record ended the hold at 20,968, and in a run with the checkers off the step was recorded at 20,976 and the half at 20,984). The interface specification (Send-back reasons) states that completions pass the allocation hold so that a half keeps this bound, so the RTL breaks it. It also fails at seeds 1 and 2, run outside the test list.
- The slice gives room from a B two cycles after the B handshake, while the interface specification (Write-back entry reservations) frees a slot in the cycle its B arrives, so a write-back channel half whose room comes from a B can be recorded up to 14 cycles after f against the bound of 12. This was found with B delayed 20 to 60 cycles (`+mem_b_delay_min=20 +mem_b_delay_max=60`), where top/r7_1_half_line_busy fails at seeds 701, 1 and 2 on the default build with the coverage counters (13, 14 and 13 cycles), and the case is listed as `top/r7_1_half_line_busy@702`, with those plusargs. At seed 701 the half of line 0x5dc537 was sent back WBB_RES at cycle 48,372 with partition 0's entry free and both its slots for writes awaiting B taken, the B at cycle 48,383 gave it room, and its next record came at 48,396, where 48,395 at the latest was expected. The slice's `wb_host_avail` rose at 48,385, and the slice checker of the reservation bound counts from that rise, so it did not fire. For the same reason the slice sent a half back WBB_RES in the cycle after a B that, by the specification, had given it room, once in each of seeds 1 and 2 (of 32 and 30 reservations), and its room output rose in the cycle after that record. The microarchitecture document frees a table slot in the cycle after the B handshake (Host agent and directory), and the room outputs follow the registered counts (MSHR file, write-back buffer, memory scheduler). The same tests at the listed B delays of 1 to 8 cycles pass, and no room came from a B in them. top/fprog_host_wb_quota passes with the longer B delays at seed 401 (8 cycles at most), and so do top/fprog_maint_wb_quota, top/fprog_mnt_rsv_none, top/fprog_alloc_hold_compl and top/r6_2_rsv_turn at their listed seeds, run on a build that also printed the room outputs. Those runs are not in the test list, because each adds about 22 CPU seconds.
- A write-back channel half also misses its 12-cycle bound when its room comes while a maintenance step holds the other reservation, because the write-back buffer then does not raise its early room flag (row R7-1 of the design review record, traced in top_small/soak@1012, Soak).
- The MSHR_RES and WBB_RES wake-ups choose among the waiters only. An operation that was never sent back for the resource and reaches commit between a free and the woken waiter's commit takes the freed MSHR or write-back entry, and the waiter is sent back again (interface specification, Send-back reasons). The wait of such a waiter is therefore not bounded by the number of waiters ahead of it, and a stream of new misses timed to the frees could hold it back without end. This was found by reading the commit stage, whose MSHR and write-back checks (`tp_ms_ok`, `tp_wb_ok`) take only the partition's free count. top/res_wake_mshr and top/res_wake_wbb drive it on the default and small builds and pass, because the specification allows it (listed seeds and seeds 1 to 3, with the same figures at every seed, 2.2 to 9.1 CPU seconds with the coverage counters). With partition 0's MSHR or write-back quota at 1, a read miss or evicting write of another port that was recorded 3 to 9 cycles after the holder's first response beat (MSHR) or 2 to 8 cycles after the B that freed a slot (write-back entry) took the free every time, so the waiter lost all eight frees of a round at 6 or 7 of the 23 offsets swept and waited up to 604 cycles from its first send-back to its commit, against 38 to 59 cycles in the rounds where it lost none. It took the next free only because the test sends eight newcomers a round. At the first offset of each window the newcomer took most frees before the waiter was issued again, so the waiter has no record for them. In soak seed 1031 of the small build, of the 25 MSHR-taking records between the copy-engine read's MSHR_RES record and its commit, 24 were the retries of older waiters in admission order and one was a read miss of another line that had never been sent back (cycle 9,996). Whether that miss took a new MSHR or joined one was not checked. Gating the resource as recall room is gated, so that only the woken waiter can take a freed MSHR or entry while any waits, would close the gap.
- A NONE send-back ends an operation's wait for a write-back entry or an MSHR, so a waiter that meets NONE at its retry (a bank without credit, say) is queued again as a new waiter and loses its place. The interface specification (Send-back reasons) does not say whether a waiter's bound survives a NONE, and no test drives it.
- Only one maintenance step holds a write-back entry reservation at a time (interface specification, Write-back entry reservations). Another step sent back WBB_RES meanwhile waits without priority and gets the reservation only at a WBB_RES record after the first one ends. The holder's own wait is bounded, but the reservation then goes to whichever waiting slot is issued first, so a given step has no stated bound of its own beyond the end of the walk, although ready slots take turns. No test measures it. The walk's wait for write-back room and the partition's other waiters behind a walk are under Soak.
- A step that holds its set gives the hold up at a WBB_RES send-back. If that record gives it the write-back entry reservation, it waits without issuing and takes the hold again once its entry is free. Otherwise it takes the hold again at its next NONE send-back, so under traffic that keeps its partition's write-back entries busy, while another step holds the reservation, the set is held for one step round trip in each turn. No test measures it. A step that holds the reservation keeps its hold while it waits for the entry of its line's new owner, which can stop the set's traffic for as long as that partition's write-backs take.
- A maintenance set step sent back WAY waits for a free of any MSHR of its set, not of the MSHR that holds its way, because the pipeline does not give that MSHR's index. With several MSHRs in the set it is issued again after each free, one maintenance slot each time, until its own ways are free.
- An allocation sent back NONE for own ways held in flight takes a hold on its set from its second such send-back (interface specification, Send-back reasons). The bound allows one more such send-back after each record with another reason, NONE for a bank without credit included, and after each loss of the ability to issue, so under bank-credit pressure or a port that keeps stalling the retries are bounded by those events and not by a constant. No test measures that case.
- Only one set is held for an allocation at a time. An allocation that asks while another set is held waits for it without issuing, so with many allocations asking at once their waits add up, one hold each, from its grant until its holder's next record. No test measures waits behind other holds.
- Completions pass an allocation hold (interface specification, Send-back reasons), so the holder's retry can meet a way held in flight by a completion of its set issued just ahead of it, and each such retry allows one more NONE send-back. Under a stream of write-back channel messages to one set, the allocation's send-backs are bounded by that stream and not by a constant. hnq/alloc_hold_cpl drives completions into held sets with the bench's own commit model, and top/wb_bound_mnt_step drives a write-back channel half into a set held for an allocation, with a maintenance step of the half's line waiting in the in-flight table (above).
- Woken WAY waiters that cannot issue are bounded by their turn (interface specification, Send-back reasons), not by a number of cycles. The queue checker and the progress proof state the turn rule. Operations admitted while a waiter waits can take a turn ahead of it, so its wait is not bounded by the 128 queue entries alone. This was found by reasoning, and no test drives it.
- While an operation waits WAIT_RCL_FULL, every other operation that needs a recall is sent back and goes through the one-at-a-time wake-up, even with room (interface specification, Send-back reasons). So while a waiter of a port that holds its responses stays parked, new recalls are sent one wake-up round trip apart instead of one per cycle. That rate has not been measured.
- A host DirtyEvict or RecallAckData half still waits for an MSHR in two cases: its line is cached with a fill pending on that half (for example a gpu-scope read of a host-exclusive line that was not cached has fetched it), or its line is absent and an MSHR holds it after a tag parity error. An MSHR is freed only once its reads are answered, so the half, and the recall answers of every partition behind it on the write-back channel, wait as long as the client of such a read holds its response channel. This dependency between partitions is kept and bounded by the response rule (interface specification, Client ports, Response acceptance), so it becomes a hang only for a client that never takes its responses. Halves of absent lines no longer wait for a way of partition 0, because they go to memory through the write-back buffer. top/rsp_hold_fill and top/rsp_hold_parity measure it (Forward-progress bounds).
- The two host slots pass about two absent lines per memory write round trip, because the second half of a line waits for the B of the first (design review record, row R4-4). The slot count stays at two, as more slots gain nothing while partition 0's write-back quota and the per-line write chain limit the same halves (microarchitecture document, write-back buffer). The per-half chain that would fix it is not built. top/r4_4_host_wb_stream@440 measures 9.01 lines per 1,000 cycles at a B latency of 200 cycles, against the 10 that two slots of one round trip each allow, and RecallAck waits of up to 444 cycles behind three DirtyEvicts. It passes on the default build, at seeds 440, 1, 2 and 3 with the same figures, because its timing does not depend on the seed. Its floor on the rate and its bound on a RecallAck's wait rest on allowances of the test's own, since the specification gives no figure for them: 32 cycles from a host half's WRITE record, or from the BVALID of the write it is chained behind, to its W beat, and 12 cycles from one write-back channel record to the next where the message needs no room. It runs one B latency (200 cycles) and took 9 to 11 CPU seconds with the coverage counters on a machine loaded past its cores. A copy of the test with partition 0 at one write-back entry, so that one half at a time holds the only room, failed as it should: 4.50 lines per 1,000 cycles against the floor of 6.81, no WBB_RES record with two halves in flight, and a RecallAck wait of 682 cycles against 642. On the small build it passed at seed 440 with the same figures in 7.6 CPU seconds and is not listed, and the mixed build has not been run.
- A host request that finds its directory set full and no victim to pick (every entry pending, unacknowledged or under recall) waits for the next write-back channel message of the set, and at that message another request of the set can still pick the entry that became a victim first (interface specification, Directory and recalls). The answer of a directory eviction hands its entry to the request that sent it (row R7-3), so this is the only window left, and it stays open only while the host keeps every entry of the set busy, for example by holding back its GrantAcks. It was found by reasoning, and no test drives it. The specification gives no bound on it.
- A host request whose line the host already holds (a ReadUnique of a shared line) keeps that line's entry as it is while it fetches, so the entry can still be picked as a directory victim then (interface specification, Directory and recalls). After that recall the request takes a pending entry at its next fetch, so this adds at most one recall, but no test drives it.
- The MSHR file reports a half's list of waiting reads full from its state in the lookup cycle, and answers given between the lookup and the commit are not seen. A read can therefore be sent back MSHR at commit with three reads of its half still waiting, once the line's data has arrived and the list is draining. The interface specification (Ordering and visibility) does not say in which cycle the four reads are counted. No test measures how often this happens. top/r6_4_answer_backlog counts the reads waiting at the commit and found no such send-back.
- A scrub logs its event with the line of the latest read that queued it. If the row is given to another line before the scrub runs and a word the scrub rereads has meanwhile gone uncorrectable, the event names the old line, for a word that may no longer be valid in the new one. No test drives it.
- The commit stage ignores the failed-fetch marks of a host request whose line was replaced in its last eight commits, which covers a request picked before the replacement reached the queue only because the pipeline from pick to commit has a fixed length. No assertion checks that length against the history. The tag_pipe bench drives no host request, so the replacement event and the grant's mask by half are checked in the tag pipeline at the top level only (top/r3_1_fetch_err_evict), and the queue's side by hnq/fetch_err.
- Every data bank has its own atomic ALU, about 7,900 cells each and 63,500 in all. At most one commit a cycle reaches the array, so fewer ALUs shared between banks would keep up with every atomic, and that is not done.
- A copy-engine stream of misses reaches 0.859 R beats per cycle with 128 reorder chunks per AXI port (top/part_ce_stream prints it and has no target).
- The register specification (Error log) does not say whether a way with a tag parity error is logged once or at every lookup that finds it. In top/rsp_hold_parity the way stays in error because the host half that meets it does not allocate, and ERR_CORR counts 2 (the half's send-back and its commit) or 3 (with a sys-scope read of the line first), so the test accepts any nonzero count of correctable TAG events.
- top/err_fill_sources failed at seeds 1 to 6 (round 3, 4 or 5, "the half was not fetched again after the error") because of a race in the test, not in the RTL. Its client read and its partial write come from different ports, whose order is free, so in those runs the write reached the tag pipeline first and the client read came in only after the REPAIR record. That read was a new miss, fetched the half again without error and left it valid, so the reads after the error hit, which the interface specification (Memory read errors) states. The test now holds the failing memory beat until all three reads have joined the miss and, from round 3 on, the write has been sent back MSHR, and it requires all three reads to wait for the failed fill. That relies on a miss holding four reads of a half, which the specification gives (Ordering and visibility). It passes at seeds 71 and 1 to 8. No test drives on purpose a read that its port accepted before the fetch failed and that commits after the repair.
- top/err_host_request marks the half whose fetch fails once as undefined in the reference model, so it does not check the poison of that grant. top/host_fetch_persistent checks the grant poison under persistent errors.
- The ordering-queue proofs drive `cmt_way_held` freely (only with a send-back without a reason), so the allocation hold is inside their progress and order properties, but no proof states the bound on send-backs for held ways. The proof hnq_cpl_pass_bmc13 shows that a completion passes the hold, and the first hold is reached only at step 12, so no proof reaches the record of a retry under the hold. The bound is asserted per entry by the allocation hold checker in every unit and top-level test, and hnq/alloc_hold, hnq/alloc_hold_cpl and tag_pipe/way_retry check it against their own models.
- The ordering-queue proofs drive no set hold (the hold inputs are tied low in the proof wrapper). The hold is checked by hnq/set_hold and the hold checker's assertions in simulation only.
- The ordering-queue proofs check that recall-room waiters are woken, and hnq_rcl_order_bmc10 that each wake-up goes to the waiter admitted first among those that can issue, whatever the order of their RCL_FULL records (8 entries, depth 10, a wake-up past a younger waiter recorded first is reached at step 9 in a cover run done by hand). No proof states the count of the recall-room bound, and none covers the commit stage's rule that room goes to the waiters first. The queue checker asserts the order and the count of the bound (interface specification, Send-back reasons) in every unit and top-level test (a_rcl_wake_oldest, a_rcl_room_bound). The rest is checked in simulation only: hnq/rcl_order and hnq/rcl_full check the order of wake-ups against the bench's model, and the tag pipeline checker's assertions (a_rcl_wake_mark, a_rcl_push_first, a_rcl_room_kept) run in every top-level test. The tag_pipe bench drives no directory, so the commit stage's side is exercised at the top level only (top/prog_rcl_priority, and the host tests).
- The no-lost-wake-up argument for the way pass (microarchitecture document, Commit feedback) is not proved. hnq/way_one checks that woken way waiters parked again never outnumber the frees, and the watchdogs of the hnq and tag_pipe benches check that way waiters are woken, but the ordering-queue proofs leave the way pass out of their properties.
- The unit bench tag_pipe drives no maintenance step, so the wait of a miss for the write-back B of a step that cleaned its line is checked at the top level only (top/mnt_miss_behind_clean, each of a read, an atomic and a host request behind a clean-invalidate and behind a clean, and top/host_maint_random).
- The rule that a set pass handles each way once is checked by the unit bench maint against its own model of the commit stage. top/mnt_atomic_under_walk has 201 of 1,400 atomics fetch their line during a whole-cache invalidate and passes, but it has not been shown to reach the livelock that the rule removes, which only top/host_maint_random is known to reach.
- Most of the logic added for the forward-progress and host rules has been timed only before placement, with the whole slice in `make synth` at 1 MiB (commit ecb5cbb) and at 128 KiB (commit a43e1ed), both on the RTL of this tree, which meet 333 MHz with +283.9 ps and +213.4 ps (README, Measured results). At 1 MiB the worst path inside a unit (+297.2 ps) runs from the allocation hold's set register into the ordering queue's fair scheduler, the tightest margin of the slice before placement. That logic is the allocation hold's set compare over every queue entry and its busy OR feeding the holder's readiness, the way give-back's turn pointer (a mask from the pointer, a first-one search, the encoders of the giver and of a freed position, a compare and a decrement), the MSHR file's per-half repair marks, the write-back buffer's two host slots, its W-data select and its reservation logic (busy counts, room for one to four more writes, the selects by the reservations ahead, and ``wb_rsv_room``), the maintenance engine's wait for that room and priority for the hold, and in the commit stage the count of recall-room waiters and the gate on `rcl_room`, the new host-half outcome and the zero-quota partition pick for a maintenance write-back, the compare of a host request's line with its eight last replaced lines, the pending-entry write (the fetch term of the directory write and the state select of `dsy_tag_host`, which add one 2-bit select to the grant's entry and use the commit stage's existing fire signal) and the hand-over of row R7-3 (a request tag of 30 bits and a valid bit in each of the 16 recall-record slots, a second 41-bit compare per slot in the compare stage beside the first, a one-hot select of the tag into the mask-read stage, 32 flops of the commit stage register, and one more input to the entry select of a recall answer). Earlier, the buffer's reservation logic and the engine's wait met the clock in the slice's 128 KiB synthesis of commit daa4dbc (+225.9 ps, none of the twenty worst paths through them), and the tag pipeline alone at 1 MiB, with its ports at 30% of the period, met it with +412.0 ps (`make time_unit UNIT=tag_pipe`) on commit aab4f8f, whose worst path does not pass through the recall-room count, and on commit e7a8fca, which has the replaced-line compare. Like the allocation, the reservation records arrive late in the commit cycle and only select among results worked out ahead. If the replaced-line compare misses 333 MHz after placement, it can move to the stage before, with the replacement of the commit cycle compared there too. Only the maintenance engine's part is also in a tile that meets sign-off (maint), because the ordering queue, the tag pipeline, the write-back buffer and the MSHR file's table are in none (Synthesis and timing).
- The rules added since the design review (outcomes of memory read errors, way wake-ups and the way pass, the recall record and the recall-room wait, set passes and held sets, host-channel poison and scrub logging) were read by an independent reviewer from the documents alone. The five findings and their fixes are rows R3-1 to R3-5 of the design review record. The fixes of R3-1 to R3-4 are in the RTL, and R3-5 is closed by a register rule that keeps a way and a write-back entry in partition 0. Of the three lesser points of that review, the two on bad directory entries are decided in the specification as the RTL already behaved (an entry met under WAIT_RCL_FULL is logged once, when it is dropped, and write-back channel messages neither drop nor log a bad entry), and no test checks either at the top level. The third, the scrub's logged line, is the scrub item above.

## Forward-progress bounds
- top/r8_3_wake_through_hold (design review record, row R8-3) failed on every listed line and at seeds 1, 2 and 3 at the queue checker's former 64-cycle bound (797 to 26,743 cycles into the traffic) on the queue before the plain give-back turn. It passes on this RTL at its listed lines, with 5 (default build) and 7 to 12 (small build) held passes of a hot set that had three or more WAY waiters parked over 64 cycles or more, and at seeds 1, 2 and 3 every listed line passes on both builds of this RTL as `make soak` builds them, with 4 to 6 such passes on the default build (12.0 to 13.0 CPU seconds) and 7 to 11 on the small build (4.0 to 4.4). Its reach (a step of a hot set sent back WAY, or NONE a second time, with three or more WAY waiters of its set parked and 64 cycles or more to the step's last record of the set) is read from the commit stream, because a hold is not seen at the ports, so it can overstate how long the set was held.
- hnq/alloc_hold_mix first ran with every line in four sets and maintenance holds in 3% of cycles, and both seeds failed the bench's check that other sources finish at least 500 operations while source 0 stalls (364 and 308 done), because one held set stops a quarter of all traffic and allocation holds of the four sets queue behind each other. With the lines spread over 16 sets and holds in 2% of cycles, both seeds pass (767 and 582). The cost of queued allocation holds under such crowding has not been measured beyond this. hnq/alloc_hold_mix@31 once failed the queue checker's former 64-cycle bound on a woken way waiter, when two older way waiters each alone in its set took turns giving back and a younger one in a held set was never reached. Give-backs now go in plain turn by position, and a waiter counts from its first cycle not ready, which is what the progress proof needed (design review record, row R8-3), and the test passes.
- hnq/wake_hold has not been run again at the reduced queue depths since its bench and the maintenance-hold checker were corrected. Before that, 4 of seeds 1 to 40 failed at 32 and at 36 entries and 5 at 40, and the failures seen at 128 entries were all in the bench or the checker. At 128 entries every one of seeds 1 to 40 passes.
- The review tests top/r3_1_fetch_err_evict@301, top/r3_2_rcl_room_stall@302, top/r3_2_way_pass_stall@303, top/r3_3_way_pass_mask@304, top/r3_4_mnt_hold_stall@305, top/r3_5_host_part0_empty@306 and top/prog_recall_flood@201 passed in the `.ci/run` of commit 05496b2. r3_1, r3_2_way_pass_stall, r3_3 and r3_5 failed on the RTL before their fixes. There the port 2 waiter of way 3 in r3_2_way_pass_stall was not answered within 6,000 cycles while port 1 held its responses (R3-2), because single wake-ups did not yet go only to waiters that can issue, and Q in r3_3 was not answered within 8,000 cycles with the mask write 9 cycles after the fill (R3-3), because the way pass did not yet go on past a mask change. r3_2_rcl_room_stall and r3_4_mnt_hold_stall have not been run on the RTL before the fixes since their reach checks were added. r3_3 took 304 s at 24 offsets, so it was cut to 12 offsets, which took 295 CPU seconds in the `.ci/run` of commit 05496b2. They run on the default build only.
- top/prog_maint_hot_set@202 reaches the maintenance hold and passes (also on seeds 1 and 2): in the first command the steps of two of its four hot sets are sent back NONE twice, and one client write of each set commits while it is held. It reaches the hold through timing measured on this RTL, because with one write of a line in flight at a time a step is sent back NONE twice only when its retries come at a multiple of that line's write period (16 cycles against 8 at MNT_INTERVAL 6). At MNT_INTERVAL 2, 8 and 16 it was sent back NONE at most once per set pass in eight commands. If either period changes, the test can stop reaching the hold, and it then fails its reach check. On the RTL from before the hold (commit 565fbee, built with this testbench less the tests and checkers of later RTL and with the two poison ports of the host channels left unconnected) the same seed failed the bound: the first clean-invalidate under the hot sets was still running 40,967 cycles after acceptance against a bound of 10,240, and it finished only at 42,120, once the hot writes had stopped.
- tag_pipe/way_retry fails on the RTL before the allocation hold (commit ee57218 with this bench, which sees no held-ways report there): the allocation under 40 hits went back 39 times against the bound of 2. With the hold it goes back twice, both for held ways. hnq/alloc_hold@28 fails on that RTL at cycle 41 (an op sent back for held ways three times in a row) and passes on the new one, where the most in a row is 2.
- top/fprog_way_hits@404 passes, at seeds 404, 1, 2, 3, 4 and 5. Partition 3, whose one own way of a set holds a line that six ports keep hitting, allocates another line of the set, first with a read miss and then with a full-half write. The read is sent back NONE twice and answered after 244 cycles (bound 416), as the allocation hold of the interface specification (Send-back reasons) bounds it. The hits are recorded every 8 cycles, and an allocation meets the held way only when it is recorded 1 to 4 cycles after one, so attempt n sends its allocation 300 + n cycles after the hits start and the eight attempts meet every phase of the period. Write attempts 0 and 1 took the way on their first pass, as fast as with no hits (9 cycles), and attempt 2 was sent back NONE twice and answered after 33 cycles (34 at seeds 1, 2 and 4, bound 201). With a fixed wait of 300 cycles for every attempt, each write was recorded 5 or 6 cycles after a hit, because a full-half write takes one cycle more than a read from the port to issue (its second data beat), and none of the eight was sent back NONE, so the test's reach check for writes failed. On the RTL before the hold (commit ee57218) the read was sent back NONE 802 times and not answered while the hits went on (6,000 cycles, bound 416), at seeds 404, 1 and 2. That run had the fixed wait, which is also the wait of the read's first attempt now, and it was not repeated with the new wait. The six seeds differ only in that write's latency (33 or 34 cycles), so the seed changes little in this test.
- top/prog_rcl_priority@209 fails on the RTL before freed recall room went to the RCL_FULL waiters first (commit ee57218, built with this test and the earlier checkers): X's recall was the fifth sent after the record filled, against the first. With the rule it is the first, and the 25 WAIT_RCL_FULL send-backs are one for each of the 25 writes that met the full record or the waiter. It runs on the default build only. hnq/rcl_order@26 fails on that RTL at cycle 605 (a waiter of partition 1 woken ahead of an older waiter of partition 4) and passes on the new one.
- top/fprog_recall_room@403 fails on the RTL before freed recall room went to the RCL_FULL waiters first (commit ee57218): one recall of a new write was taken ahead of the parked write's at the first freed room (also at seeds 1 and 2), though the parked write was answered within the latency bound (1,993 cycles against 2,632), because the answers come in one burst. It passes with the rule, at seeds 403, 1 and 2.
- Rows R5-3 to R5-5 of the design review record are fixed in the interface specification (Send-back reasons, Held sets), and R5-3 also in the queue, whose completions pass an allocation hold. hnq/alloc_hold_cpl@32 and @33 fail on the queue before that change (commit 2197a53, run with the new bench and checkers), where a completion of a held set was not taken within 6 cycles with its line idle (cycles 52 and 50), and pass on the new queue. The proof hnq_cpl_pass_bmc13 fails on the old queue at step 12 and passes on the new one. hnq/rcl_adm_order@34 and @35 and hnq/wake_hold@36 and @37 pass on the old queue too, with the same cycle counts, because the queue already woke recall-room waiters by admission and already took a wake-up back from a waiter whose set was held. Only the specification changed there, and its Held sets rule had said the opposite of the queue for woken waiters. A write-back channel half in a set held for an allocation still misses its bound behind a maintenance line step of its line (top/wb_bound_mnt_step, Design weaknesses found and not yet fixed). The six new hnq lines took 5.0 and 5.5 (alloc_hold_cpl), 10.3 and 10.2 (rcl_adm_order) and 7.2 and 6.2 (wake_hold) CPU seconds, 44 in all, and the two new proofs 6 and 8, on a machine loaded to about three times its cores. The whole hnq bench (39 lines) took 370 CPU seconds there.
- top/fprog_rcl_late_waiter@407 and top/fprog_held_wakeup@408 pass on the RTL before the rules of rows R5-4 and R5-5 (commit 2197a53). The recall-room bound is stated by admission order, which that RTL already followed: write A, admitted before write B but sent back RCL_FULL after it, had its recall taken first, as the bound now says and the earlier text, which gave B the first room, did not. The specification gives no figure for the time from a wake-up to the issue, so top/fprog_held_wakeup allows 32 cycles from each room, which is longer than an allocation hold. It therefore checks that no room waits for a hold of the waiters' set, but cannot tell a waiter that gives its wake-up back from one that keeps it for one short hold, and it cannot place a hold between a wake-up and its issue from the ports.
- top/fprog_alloc_hold_compl@406 fails on the RTL before completions passed the allocation hold (commit 2197a53), at the slice checker of the reservation bound (a reserving host half with no record 12 cycles after its room), before the test's own checks run. Its hold windows are taken from the commit stream (an allocation's second NONE record in a row to its next record), so they can include cycles in which the set was not held, and a NONE record for an operation ahead that was sent back counts toward them too.
- A write-back entry reservation ends only at its holder's commit or at a send-back for an MSHR or a way, and the holding step issues only with its entry free and its set held (design review record, row R5-1). maint/rsv_hold fails on the engine before the change at its first reservation (the holder was issued again at once, before its entry was free and without its set held) and passes on the new one. wbb/wb_rsv_room and wbb/wb_rsv_full check the room output to the engine, the second with partition quotas that sum above the buffer (row R6-3), and both fail on the buffer before the reservation changes only because that output is missing there. At the top level the case of row R5-1 itself is driven by top/fprog_mnt_rsv_none (below).
- top/fprog_mnt_rsv_none@405 fails on the RTL before the write-back reservation was kept through NONE send-backs (commit 2197a53): the step of set 178 was sent back WBB_RES at cycle 14398, the entry it had kept freed 6 cycles later, and the step was sent back WBB_RES again three times after that free while three partition 1 writes went to memory ahead of its write-back. It fails there at seeds 1 and 2 too, each with one such WBB_RES record, and in every case the clean itself was done within its bound (about 2,650 cycles against 6,400). An earlier version of the test, whose hot steps met the writes at one phase only, failed there at seeds 405 and 2 with a step sent back WBB_RES 343 and 59 times, and its clean took 9,637 cycles against 5,420 at seed 405, but it passed at seed 1. The test's check of each record of the holder against the free (2N + 24 cycles) relies on no other set being held for a step and no completion issuing in that time, which the commit stream cannot show, so the hot sets are 57 sets apart and the test fails if two hot steps overlap. A step's NONE send-backs under its hold for a bank without credit have no bound in the specification, so the clean's bound allows two NONE issues per hot line only.
- top/fprog_mnt_rsv_none@405, top/fprog_alloc_hold_compl@406, top/fprog_rcl_late_waiter@407 and top/fprog_held_wakeup@408 pass on the merge of the two sets of fixes (reservations at commit d207ec9, ordering queue at commit 941ffc0), at their listed seeds and at seeds 1 and 2, on the default build with the coverage counters, and take about 9, 4.5, 3 and 3.5 CPU seconds there. On the reservation fixes alone (commit 143dbbf) an earlier version of top/fprog_mnt_rsv_none passed and top/fprog_alloc_hold_compl failed at the slice checker as before, and on the ordering-queue fixes alone (commit 74053b0) top/fprog_alloc_hold_compl passed (the 12 halves' next records came at most 8 cycles after their frees) and the earlier top/fprog_mnt_rsv_none failed. The small and mixed builds were not run.
- The maintenance engine picked the lowest ready slot, so steps sent back WBB_RES without priority could keep the slot that holds the reservation from issuing (row R5-2). Ready slots now issue again in turn, except that the holder of the reservation goes first once its entry is kept and its set held. maint/rsv_turn passes on the engine before and after the change, so it does not show the starvation, and the change rests on the case of row R5-2.
- The holder's set step is issued on the way it was charged for only, and the set is issued once more afterwards for its other ways (design review record, row R6-1), which costs one maintenance slot for each reservation of a set step. The commit stage passes that way to the engine in the MSHR field of the step's WBB_RES record. maint/rsv_hold makes a lower way dirty under the hold. No unit test frees an MSHR of the set during the hold, and top/r6_1_rsv_lower_way did so at the top level on the RTL before the fix (next line).
- top/r6_1_rsv_lower_way@601 fails on the RTL before the fix of row R6-1: a set step that held the write-back entry reservation was sent back WBB_RES three times in one reservation (cycles 36,686, 36,794 and 36,974), because the MSHRs of two lower ways were freed under its hold and it acted on each in turn, moving the reservation from partition 1 to 2 to 3. It passed in the `.ci/run` of commit a296abd, where the holder acts first on the way it was charged for, with three reservations of one WBB_RES record each. The DirtyEvict into a lower clean way that the row also names is not driven.
- top/r6_2_rsv_turn@602 and top/r6_3_rsv_full_buffer@603 pass. r6_2 leaves out of the bound the cycles in which an earlier holder's set is held, from its entry free to its set's last commit, which it takes from the commit stream because the hold is not seen at the ports. With the fix of R6-1 the previous holder keeps its set held through its repeat step, and one record came 189 cycles after its free, 57 of them with that set held (bound 152 without them). In r6_3 the step and the half waited with the buffer full and then with the table of writes awaiting B full, and took room that another partition's write freed, as the fix of row R6-3 gives it.
- The r6 tests run on the default build, each on its listed seed, and top/r6_5_pending_entry also on the small build. r6_1 to r6_5_dir_entry_steal took 10.1, 11.7, 5.4, 3.0 and 5.6 CPU seconds on a machine loaded past its cores, and top/r6_5_pending_entry@606 took 4.3 to 5.7 in three runs. It also passes at seeds 1 and 2, run outside the test list. r6_5_dir_entry_steal needs two partitions and does not run on the small build.
- top_small/r6_5_pending_entry@606 failed before the test dropped the held lines from the cache, and the cause was the test's limit, not a wait of the slice. A directory set falls in one cache set (the 2,048 directory sets and the 128 cache sets of the small build are both indexed by the low line bits), so the seven held lines, B and A of a round share one set of 8 ways. In round 0 A's fill evicted B, whose dirty data went to memory in the same cycles, and B's request then recalled a victim and fetched its line at the test's memory latency of 1,500 cycles, so it could not be granted within the 1,500 cycles that the test allows while A's fetch is in flight. The test now drops the held lines with a clean-invalidate each where a cache set has fewer ways than a round's lines, which leaves the directory as it is, and it passes on the small build (2.5 CPU seconds) and still on the default build, where nothing is dropped. It passed the same way on the small build of the RTL before the hand-over of row R7-3, so the test's change alone made it pass.
- top/r7_3_answer_window@701 fails on the RTL before the hand-over of row R7-3 (seeds 701, 1 and 2 on the default build, seed 701 on the small build), where C1 to C3 were granted before A and A was sent back RECALL four times in round 0. It passes with it, at seeds 701, 1 and 2 on the default build (4.2 to 5.3 CPU seconds) and at seed 701 on the small build (2.8), with C's first record between the answer's COMPL record and A's retry in all six rounds on both builds. It has not run on the mixed build. The timing of C rests on latencies that the test measures in its first round, so a change of the port or write-back channel latency moves C, but the test reports and requires that C falls in the window in at least two rounds.
- top/r7_1_half_line_busy@701 fails on the RTL before the early room flag of the write-back buffer (commit 6d82ed2) at the slice checker of the reservation bound, near cycle 32,700, and so do seeds 1 and 2. It passes with the flag at seeds 701, 1 and 2, where 7, 8 and 6 of the 42 halves met a read of their own line between their room and their record, and the longest time from an entry free on the memory port to a half's record was 12, 12 and 11 cycles against the bound of 12. It took 20.4, 21.2 and 19.3 CPU seconds on a machine loaded to about three times its cores, on the default build without the coverage counters, and 9.0 to 9.4 on the RTL before the fix, where it stops at the checker. It runs on the default build only, and the phase of the looping reads against the room is left to the traffic, so how often a half meets a read picked in the cycle before its room is not controlled. With B delayed 20 to 60 cycles it fails on this RTL (Design weaknesses found and not yet fixed).
- When the write-back entry reservations were added, they were run on the default build only: the unit benches wbb (14 tests), tag_pipe (22), hnq (27) and maint (17) passed, and so did the 59 top-level tests whose names start with hang_, host_, mnt_, prog_, r3_ and err_ and the new top/hang_host_wb_reserve, each on its listed seed, built without coverage counters. The small and mixed builds, the rest of the suite, coverage, the proofs and the mutants were not run on that RTL, and the slice checker's 12-cycle bound was then reached only in hang_host_wb_reserve. wbb/wb_reserve@13 and tag_pipe/host_reserve@22 fail on the RTL before the reservations with its new ports tied off, first on the reservation outputs and records, and in a copy of each bench with those checks left out on the behaviour (a host half sent back WBB_RES again after room was kept for it at cycle 88, and 27 partition 0 writes taking the entry of a waiting half). M24's equivalence proof compares the buffer's reservation outputs too.
- `top/hang_host_wb_reserve@209` fails its own setup check in the `.ci/run` of commit d548a14 and again in that of commit 494d14a, whose RTL is that of this tree. Neither half of the host's evict of an absent line was sent back WBB_RES (halves written 11 and 19 cycles after the evict), so the case it was written for, a half that waits for partition 0's one write-back entry under an eviction stream, was not reached, and none of its bounds was shown broken. It passed on the RTL before the early room flag of the write-back buffer, the quiet fills of the MSHR file and the host directory's pending entry and hand-over, and which of those moved its timing was not traced. On the RTL before the reservations it failed: a host half under the clean's steps was sent back WBB_RES 43 times in a row and written 746 cycles after the evict, against 2 records and 41 cycles with the reservations. Its first round, with the evict under partition 0's writes only, passed on both, because parked writes are woken one at a time and the half wins that race, so it does not tell the two apart. top/fprog_host_wb_quota does not show that loss either (next line), while the unit tests wbb/wb_reserve and tag_pipe/host_reserve do (above).
- top/fprog_host_wb_quota@401 passes with and without the reservations (also at seeds 1 and 2), so its stimulus does not show the loss of row R4-1 of the design review record. Each of its 13 reservations of host halves started while a partition 0 write waited WBB_RES, and every half's next record came at most 8 cycles after the entry free.
- top/fprog_maint_wb_quota@402 fails on the RTL before the write-back entry reservations (commit ee57218): a step sent back WBB_RES was sent back WBB_RES again at an issue after the next free of partition 1's only entry, which a partition 1 eviction took first (one such reservation of 23 at seed 402, one at seed 1 and four at seed 2), though the clean finished within its bound (409 cycles against 1,656). It passes with the reservations, at seeds 402, 1 and 2.
- The maintenance reservation is checked by the wbb bench (wb_reserve and wb_rsv_room, whose step is the bench's own model of the commit stage and the engine), by the maint bench (rsv_hold, with its own model of the commit stage and the buffer) and by the write-back buffer checker in every run. The tag_pipe bench drives no maintenance step, so the commit stage's match of the holding step by its set (``tp_rsv_set_q``), its use of ``wb_mnt_avail`` and its end of a step's reservation run only at the top level, where the slice checker of the step's bound (2 x MNT_INTERVAL + 24 cycles from the free, interface specification, Write-back entry reservations) runs in every test. The checker's exclusions (cycles with another set held for a step, or a completion issued) are wide. No listed top-level test drives an owner change of the holder's line, and NONE send-backs of the holder are driven by top/fprog_mnt_rsv_none. Of the 21 default-build tests whose names start with hang_, prog_, fprog_ and mnt_, nine took step reservations (4 to 65 each, 340 in all), each holder's next record came after its room, and the longest wait from the room to that record was 35 cycles (top/mnt_back_to_back@43), where the checker's bound depends on the test's MNT_INTERVAL (26 cycles at 1, 56 at 16).
- The fprog tests 401 to 404 read write-back entry frees off the memory port, which holds only because every write of their window belongs to the one partition under test. A step is judged by its issue, taken four cycles before its record (microarchitecture, Hit latency budget). The time bounds of top/fprog_recall_room and top/fprog_way_hits, and the time allowed from a free to a step's record in top/fprog_maint_wb_quota, add allowances of the test's own (a wake-up of 32 cycles, 200 cycles for an answer's trip through the write-back channel, 64 cycles a retry), because the specification states no figure for them.
- The forward-progress tests take f of the interface specification (Write-back entry reservations), the first cycle after a WBB_RES record with room for the waiter, from the memory port (`fp_free_after` and `fp2_free_after_lines`, both on `fp_room_from` of dv/top/tests_fprog.svh, used by top/fprog_host_wb_quota, top/fprog_maint_wb_quota, top/fprog_mnt_rsv_none, top/fprog_alloc_hold_compl, top/r6_2_rsv_turn and top/r7_1_half_line_busy). A write holds a slot for writes awaiting B from its allocation to its B and its entry until its last W beat, and the record shows that the partition had no room, so the entries busy at the record follow from the writes then awaiting B. The entry frees when its last beat enters the memory port's four-beat W queue (interface specification, Write-back entry reservations), which the function cannot see, so it takes the entry as free at that beat's W handshake, and its f can be up to four beats late, or early while the queue is full. The 12-cycle and 2 x MNT_INTERVAL + 24 bounds of these tests and of top/r6_3_rsv_full_buffer are checked against that f. It follows host slots only through partition 0's entries, which is exact for a quota of one or two, and `fp_reservations` fails on host halves with a higher quota. In those six tests, at their listed seeds on the default build with the coverage counters, none of the 87 reservations started while its partition had twice its quota of writes awaiting B, and no room came from a B, because the memory there answers B within 8 cycles. A build that also printed the slice's own room outputs (`wb_host_avail` for a half, `wb_rsv_room` for a step) showed them rising in the cycle the function returned for all 87. With B delayed 20 to 60 cycles (`+mem_b_delay_min=20 +mem_b_delay_max=60`, run outside the test list), 14 of the 24 reservations of top/fprog_host_wb_quota at seed 401 and 21 of the 36 of top/r7_1_half_line_busy at seed 701 started with the slots full, the function returned the next B for them, and the slice's room output rose two cycles after that B in every one (Design weaknesses found and not yet fixed). Because the function takes the record as showing no room, it returns a late f for a half that the slice sends back WBB_RES in the cycle after a B that gave room. It then waits for the next W beat, which came 29 and 28 cycles after the slice's own room in the two such reservations seen.
- The eight fprog tests run on the default build only, each on its listed seed. The extra seeds of the first four (401 to 404) were run outside the test list, on builds without the coverage counters, except those of top/fprog_way_hits, which ran on the default build with the counters, as make test builds it. On commit b9dd963 the eight, top/r6_1_rsv_lower_way, top/r6_2_rsv_turn, top/r6_3_rsv_full_buffer, top/rsp_hold_fill and top/rsp_hold_parity passed at their listed seeds on the default build without the coverage counters, and the two rsp_hold tests also on the small build. The wbb unit bench passed its 16 lines there, and the hnq unit bench was not run again, because none of its sources had changed.
- top/hang_wbb_quota_zero fails on the RTL before maintenance write-backs of a partition with a write-back quota of zero were charged to partition 0 (commit 1f821a2): the first walk, a range clean of 24 dirty lines, was not done 6,121 cycles after acceptance against a limit of 6,112 (cycle 16,494 of seed 207). With the rule it passes: the four walks were done 233, 2,150, 2,150 and 2,452 cycles after they started and wrote back all 24 lines each. The unit bench maint models the commit stage, so it cannot show that charge, and the wbb bench checks the zero flags that the commit stage uses. On the RTL that first charged those write-backs to partition 0, together with the host halves written to memory, the maint (17 tests), wbb (13) and tag_pipe (21) unit benches passed, and of the eighteen maintenance tests of the default top-level build (top/mnt_*, top/host_maint_held, top/host_maint_random, top/err_mnt_write, top/cov_mnt_range_top, top/prog_* and top/r3_4_mnt_hold_stall, each on its listed seed, compiled at -O1) sixteen passed and two failed (top/prog_mask_walk_order@203 and top/prog_maint_hot_set@202, at the same cycles as before). The hnq unit bench, the small and mixed builds, the rest of the suite, the proofs and `make synth` were not run on that RTL. The second case of top/prog_mask_walk_order was then rewritten, because its window was shorter than the two walks the specification lets a waiting command wait for, and it passed at seeds 203, 1 and 2 (default build, model code at -O1).
- top/hang_host_wb_stall fails on the RTL before host halves of absent lines went straight to memory (commit 1f821a2): with every partition 0 way of the set held by MSHRs of a port that holds its responses, partition 1's sys-scope read of another host-held line was not answered within 3,000 cycles (cycle 15,990 of seed 208). With the change it passes: the read was answered after 44 cycles (DirtyEvict) and 42 cycles (RecallAckData) with the port held, both halves of the absent line reached memory while the port was held, and its first fetch came after the first B of those writes. Host halves written to memory (interface specification, Host ownership channels) are also tested in the unit benches wbb (wb_host, wb_host_tight) and tag_pipe (host_direct, and completions in random). The change was read again from the documents alone, with the findings in rows R4-1 to R4-4 of the design review record.
- top/rsp_hold_fill@410 and top/rsp_hold_parity@411 hold the last port's response channel for 20,000 cycles (19,924 to 19,932 of them with a beat offered and not taken) while an MSHR of a host-held line and 12 other MSHRs wait to answer it, with a DirtyEvict and with a RecallAckData of that line, and pass on the default and the small build. Both halves were recorded 50 and 58 cycles after the release, and the sys-scope accesses behind them were answered 85 to 104 cycles after it, against about 2,000 cycles for the halves by the bound (T_RSP + 512 from the fill, whose stalled cycles began about 1,500 cycles before the fill) and 200 cycles more of the test's own for the accesses. Reads at gpu scope by another partition took at most 228 cycles during the hold. Each test took about 12 CPU seconds on the default build and 9 on the small one, on a machine loaded past its cores. Seeds 1 and 2 of an earlier version of the two tests, without the 12 other misses, gave the same figures as the listed seeds on the default build, because the case is directed. One port is held with no other load, every fetch returns OKAY and no set is held, so the part of the 512 cycles meant for a port with 128 responses owed is not reached. A write behind a pending fill, a maintenance step sent back WAY and an allocation sent back WAY are not measured against the bound, and the mixed build has not been run.
- top/r6_4_answer_backlog@604 passes. A read beat no longer waits for an answer slot (design review record, row R6-4), so R was offered and not taken in 30 cycles, never two in a row, and 749 reads still waited when the evicted line's data arrived (the test needs 512). The DirtyEvict halves were recorded 759 and 767 cycles after the data, against 1,261 from the R handshake and 1,389 from RVALID. On the RTL before the change, rebuilt with this bench, the test fails its stress check with R not taken in 698 cycles and 84 reads waiting. It took 3.3 CPU seconds, gave the same figures within a cycle at seeds 1, 2 and 3 (run outside the test list), and runs on the default build only, because it needs 128 MSHRs.
- The R bound of the interface specification (Memory port, RREADY low in at most 128 consecutive cycles while RVALID is high) is derived by hand in the microarchitecture document (MSHR file) from the data array's fill table, whose head is issued within FILL_WAIT + 32 cycles. That figure is asserted by the fill table's checker in simulation and is not proved. The slice checker `dv/sva/mem_r_sva.sv` asserts the 128 cycles in every top-level test, but in the tests run on the change of row R6-4 R was held back only in top/r6_4_answer_backlog, one cycle at a time, so no test holds R back through the data array and the bound has not been approached. The RTL before that change meets the 128 cycles as well (longest wait 3 cycles in top/r6_4_answer_backlog, rebuilt with this bench), because it held R in short stretches at the pace of the answers, one beat for every four reads in that test. What changed is that pace. It is checked by the MSHR file's checker (a waiting beat is loaded whenever the fill job register is free, with at most one deferred answer between two beats), which fails on the RTL before the change in mshr/backlog, by mshr/backlog itself (128 beats taken in 440 cycles before the change, 140 after) and by the stress check of top/r6_4_answer_backlog.
- A fill that finds every answer slot taken is written to the array without answering, and each such half costs one more data-array read later for its answers. The MSHR free bound of the interface specification (T_RSP + 512 + A from the R handshake) is checked for this case only by top/r6_4_answer_backlog, on one line of one seed.
- The upper bound of an idle set walk with nothing to do (interface specification, Maintenance) was derived by reading the engine and the ordering queue, and measured once (top_small/mnt_clean_all@38: 778 cycles to the interrupt at MNT_INTERVAL 4, against 776 to DONE). No test checks it, and the walks at MNT_INTERVAL 2 or less, whose steps are 4 cycles apart, were not measured.
