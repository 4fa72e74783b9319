# Known issues

One line each, with the reason. A test named here as `bench/test@seed` is run by `make test` and reported apart when it fails.

## Features not built yet
- Recall-wait pool of the ordering queue (interface specification, Recall waits and queue quotas; review finding R2-5): not built. An entry parked on a recall stays in its partition's queue quota, so a partition whose requests wait on a slow host can fill its quota and stop admitting its gpu-scope traffic to other lines.
- Atomic ALU (dsy_atomic_alu): not built. Every well-formed atomic is answered with ERR at commit and changes no state; the data array's modify stage passes data through.
- Maintenance engine (dsy_maint): not built. No clean, invalidate or clean-invalidate command and no way-mask shrink walk; the maintenance issue class of the ordering queue is tied off.
- Coverage target: not built yet (it joins once every unit runs at the top level).

## Checks not yet in CI
- Mutants: the table of 30 is drawn and committed, but the first run was stopped after 13 mutants: 8 killed (M01, M02, M03, M05, M07, M10, M12, M13) and 5 survived (M04 axi_port, M06 data_array, M08 ingress, M14 client_port, M15 data_array), 17 not run. The survivors need new tests or an equivalence proof, so no unit's share is in CI yet; `make mutants` runs all 30.
- Formal proofs (`make formal`) run outside CI. On the final tree the three ordering-queue proofs and both ingress proofs were rerun and passed; the MSHR proof and the two-partition scheduler proof passed before the last changes and were not rerun. They are bounded for the ordering queue (9, 13 and 14 cycles), the MSHR file (17 cycles) and the ingress wait bound (22 cycles), and the three-partition proof of the fair scheduler did not finish and is not in the suite.
- `make synth` and `make pnr` have not been run on the slice; the configuration in `syn/` is untested. Only `dsy_wfq` was synthesized alone (ASAP7 slow corner, no layout).

## Targets missed
- Streaming misses reach 0.873 of the memory R bandwidth against the 0.90 target (`make test`, top/target_stream): every partition streams at its reset MSHR quota of 16 entries; the cause of the remaining gap is not yet found.

## Tests waiting for unbuilt parts
- Host ownership top-level tests on the directory RTL: host_smoke, host_recall_before_grant_ack, host_directory_set_race, host_request_under_recall, host_recall_cross_evict, host_sys_read and host_write_shared pass. `top/host_dir_evict@56` fails: the tag pipeline's assertion that every unit request comes from a commit (a_req_commit) fires at the first directory eviction.
- `top/r2_5_recall_pool@60`: the recall-wait pool is not built yet, so sys-scope reads parked on a slow host hold their partition's queue quota.
- Host tests not yet run against the directory RTL: `top/dr5_dir_set_pair@59`, `top/host_reset@61`, `top/host_random@62`, `top/host_random@63`, `top/dr13_dir_parity@65`, and `top_small/host_random@64`, which also waits for the test runner to take a build name in the test list.
- R2-4 (maintenance done only after earlier write-backs reach memory): needs the maintenance engine.
- Fair-share target (4:2:1:1 partitions within 2% over 100,000 cycles): not measured at the top level yet; the unit benches of the ingress and memory scheduler measure their shares. The isolation target is measured with a partition hammering one line with writes instead of atomics (top/dr10_bank_isolation: 0.72 cycles of added hit latency against 4).

## Design weaknesses found and not yet fixed
- A partition whose every way in a set is locked by MSHRs is sent back WAIT_NONE and retries, spending its own tag slots, because no event names the way's release.
- The data array drops a second ECC event or scrub request on a bank while one is pending (the next read finds the error again), and a single flipped bit on top of a poison codeword can decode as correctable.
- The AXI reorder buffer has 64 chunk slots per port, which limits copy-engine streaming of misses to about a third of the port's bandwidth.
- Timing at 333 MHz is estimated per unit (gate levels, Yosys and ABC) but not closed: the ordering queue's grant cycle (about 2.5 ns estimated), the MSHR allocate path and its 256-wide round-robin pickers are the tightest.
- Host ownership: a grant carries a word that is uncorrectable in the array as read, because the grant channel has no poison field; the data array logs the error.
- Host ownership: a host request whose line is evicted again between its fill and its retry fetches it again, so under heavy thrashing of its set a request can be delayed repeatedly.
- Host ownership: a GPU chunk that needs a new recall while the slice's recall queue (8) is full is sent back WAIT_NONE and retries, spending its partition's tag slots until the host takes recalls.
