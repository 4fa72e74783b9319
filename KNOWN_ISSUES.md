# Known issues

One line each, with the reason. A test named here as `bench/test@seed` is run by `make test` and reported apart when it fails.

## Features not built yet
- Host-ownership directory (dsy_hod): not built. The host channels are held idle (requests and write-backs never ready, no recall or grant), no line is treated as held by the host, and the directory lookup port of the tag pipeline answers "not held".
- Maintenance engine (dsy_maint): not built. No clean, invalidate or clean-invalidate command and no way-mask shrink walk; the maintenance issue class of the ordering queue is tied off.
- Coverage target: not built yet (it joins once every unit runs at the top level).

## Checks not yet in CI
- Mutants: the table of 30 is drawn and committed, but the first run was stopped after 13 mutants: 8 killed (M01, M02, M03, M05, M07, M10, M12, M13) and 5 survived (M04 axi_port, M06 data_array, M08 ingress, M14 client_port, M15 data_array), 17 not run. The survivors need new tests or an equivalence proof, so no unit's share is in CI yet; `make mutants` runs all 30.
- Formal proofs (`make formal`) run outside CI. On the final tree the three ordering-queue proofs and both ingress proofs were rerun and passed; the MSHR proof and the two-partition scheduler proof passed before the last changes and were not rerun. They are bounded for the ordering queue (9, 13 and 14 cycles), the MSHR file (17 cycles) and the ingress wait bound (22 cycles), and the three-partition proof of the fair scheduler did not finish and is not in the suite.
- `make synth` and `make pnr` have not been run on the slice; the configuration in `syn/` is untested. Only `dsy_wfq` was synthesized alone (ASAP7 slow corner, no layout).

## Targets missed
- Streaming misses reach 0.873 of the memory R bandwidth against the 0.90 target (`make test`, top/target_stream): every partition streams at its reset MSHR quota of 16 entries; the cause of the remaining gap is not yet found.

## Tests waiting for unbuilt parts
- Host protocol counterexample cases in dv/tests/cases (`host_recall_before_grant_ack.txt`, `host_directory_set_race.txt`, `host_request_under_recall.txt`): no directed test runs them until the directory exists.
- DR-5, DR-13 and second-reading cases R2-3 and R2-5: need the directory; rules are in the specification, tests wait.
- R2-4 (maintenance done only after earlier write-backs reach memory): needs the maintenance engine.
- Fair-share target (4:2:1:1 partitions within 2% over 100,000 cycles): not measured at the top level yet; the unit benches of the ingress and memory scheduler measure their shares. The isolation target is measured with atomics by top/target_isolation.

## Error paths
- The register specification does not say which address a tag parity error logs. The slice logs the address rebuilt from the stored tag, which is wrong when a tag bit flipped, so top/err_tag_parity checks only the set bits in that case.
- The register specification does not say whether memory read and write errors are correctable or uncorrectable events. The slice counts them as uncorrectable, and top/err_memory expects that.
- Two correctable errors that one read finds in one cycle are counted once, as the register specification allows (one event per source and cycle), so top/err_two_events accepts a count of one there and checks that both words are repaired.

## Design weaknesses found and not yet fixed
- `top/err_poison_flip@45`: a poison codeword with one more flipped bit decodes as a correctable error, so the read returns data without poison. The poison check pattern has weight two, and one flipped bit on top of it can look like a single-bit error.
- An atomic whose fetch ends in a memory read error is never answered with ERR. The MSHR's repair restores the sectors, and the atomic fetches again when it is retried, so a persistent read error keeps it retrying.
- A partition whose every way in a set is locked by MSHRs is sent back WAIT_NONE and retries, spending its own tag slots, because no event names the way's release.
- The data array drops a second ECC event or scrub request on a bank while one is pending (the next read finds the error again), and a single flipped bit on top of a poison codeword can decode as correctable.
- The AXI reorder buffer has 64 chunk slots per port, which limits copy-engine streaming of misses to about a third of the port's bandwidth.
- Timing at 333 MHz is estimated per unit (gate levels, Yosys and ABC) but not closed: the ordering queue's grant cycle (about 2.5 ns estimated), the MSHR allocate path and its 256-wide round-robin pickers are the tightest.
