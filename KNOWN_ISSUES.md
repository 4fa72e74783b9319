# Known issues

One line each, with the reason. A test named here as `bench/test@seed` is run by `make test` and reported apart when it fails.

## Features not built yet
- Host-ownership directory (dsy_hod): not built. The host channels are held idle (requests and write-backs never ready, no recall or grant), no line is treated as held by the host, and the directory lookup port of the tag pipeline answers "not held".
- Atomic ALU (dsy_atomic_alu): not built. Every well-formed atomic is answered with ERR at commit and changes no state; the data array's modify stage passes data through.
- Coverage target: not built yet (it joins once every unit runs at the top level).

## Checks not yet in CI
- Mutants: the table of 30 is drawn and committed, but the first run was stopped after 13 mutants: 8 killed (M01, M02, M03, M05, M07, M10, M12, M13) and 5 survived (M04 axi_port, M06 data_array, M08 ingress, M14 client_port, M15 data_array), 17 not run. The survivors need new tests or an equivalence proof, so no unit's share is in CI yet; `make mutants` runs all 30.
- Formal proofs (`make formal`) run outside CI. On the final tree the three ordering-queue proofs and both ingress proofs were rerun and passed; the MSHR proof and the two-partition scheduler proof passed before the last changes and were not rerun. They are bounded for the ordering queue (9, 13 and 14 cycles), the MSHR file (17 cycles) and the ingress wait bound (22 cycles), and the three-partition proof of the fair scheduler did not finish and is not in the suite.
- `make test` does not fit the ten-minute CI aim on two cores. Single-core run times measured on a loaded machine: top/fair_share 196 s, top/fair_idle_return 264 s, top/fair_reweight 91 s, the maintenance tests 14 to 39 s each, and the mixed build's fair_share about as long as the default's; each top-level build takes 15 to 35 minutes there, most of it compiling the testbench module, and the mixed build adds a third.
- `make synth` and `make pnr` have not been run on the slice; the configuration in `syn/` is untested. Only `dsy_wfq` was synthesized alone (ASAP7 slow corner, no layout).

## Targets missed
- Streaming misses reach 0.873 of the memory R bandwidth against the 0.90 target (`make test`, top/target_stream): every partition streams at its reset MSHR quota of 16 entries; the cause of the remaining gap is not yet found.

## Tests waiting for unbuilt parts
- Host protocol counterexample cases in dv/tests/cases (`host_recall_before_grant_ack.txt`, `host_directory_set_race.txt`, `host_request_under_recall.txt`): no directed test runs them until the directory exists.
- DR-5, DR-13 and second-reading cases R2-3 and R2-5: need the directory; rules are in the specification, tests wait.
- Maintenance and host-held lines: a command acts on the slice's copies only and sends no recall (interface specification, Maintenance), so after DONE a line the host holds exclusive may be newer in the host's cache than in memory. No test covers a command over host-held lines until the directory exists.
- Isolation target: measured with a partition hammering one line with writes instead of atomics until atomics exist (top/dr10_bank_isolation: 0.72 cycles of added hit latency against 4).

## Tests failing or not yet rerun
- `top_mixed/fair_share@31` failed its memory share at the mixed build (32 MSHRs, quotas 16:8:4:4): partition 3 got 0.1223 against 0.1250 (2.2% low) because with 4 MSHRs and the memory accepting a command in one cycle in five it could not keep reads waiting, so it was held back by its own quota (design review DR-8). The test now paces the memory in proportion to NUM_MSHRS (one cycle in twenty at 32 MSHRs) and has not been rerun at that build. Its tag-slot shares were exact.

## Design weaknesses found and not yet fixed
- A maintenance set step leaves every way that an older operation in flight may rewrite for a repeat, so a set that is written in every cycle holds the walk on that set for as long as the writes go on; each repeat costs one maintenance slot. Reads that are sure to hit do not hold it.
- Way-mask walks run before a waiting maintenance command, so software that keeps removing ways can delay its own command without bound.
- A partition whose every way in a set is locked by MSHRs is sent back WAIT_NONE and retries, spending its own tag slots, because no event names the way's release.
- `top/part_locked_ways@34` fails on that weakness: four misses of a one-way partition to one set are sent back 168 times where at most 12 are expected (each read retried once per MSHR freed in its set, plus once while the winning allocation is in flight). The MSHR file's WAIT_WAY wait is meant to fix it and has not been run with this test yet.
- `top_small/part_locked_ways@34` fails for the same reason at the small build (168 send-backs against at most 12).
- The data array drops a second ECC event or scrub request on a bank while one is pending (the next read finds the error again), and a single flipped bit on top of a poison codeword can decode as correctable.
- The AXI reorder buffer has 64 chunk slots per port, which limits copy-engine streaming of misses to part of the port's bandwidth: top/part_ce_stream measures 0.558 R beats per cycle (of 1.0) with 4 KiB reads of cold lines and the partition's MSHR quota at 128. The test prints the figure and has no target.
- Timing at 333 MHz is estimated per unit (gate levels, Yosys and ABC) but not closed: the ordering queue's grant cycle (about 2.5 ns estimated), the MSHR allocate path and its 256-wide round-robin pickers are the tightest.
