# Known issues

One line each, with the reason. A test named here as `bench/test@seed` is run by `make test` and reported apart when it fails.

## Features not built yet
- Host-ownership directory (dsy_hod): not built. The host channels are held idle (requests and write-backs never ready, no recall or grant), no line is treated as held by the host, and the directory lookup port of the tag pipeline answers "not held".
- Atomic ALU (dsy_atomic_alu): not built. Every well-formed atomic is answered with ERR at commit and changes no state; the data array's modify stage passes data through.
- Maintenance engine (dsy_maint): not built. No clean, invalidate or clean-invalidate command and no way-mask shrink walk; the maintenance issue class of the ordering queue is tied off.
- Coverage target: not built yet (it joins once every unit runs at the top level).

## Checks not yet in CI
- Mutants: the table of 30 is drawn and committed, but the first run was stopped after 13 mutants: 8 killed (M01, M02, M03, M05, M07, M10, M12, M13) and 5 survived (M04 axi_port, M06 data_array, M08 ingress, M14 client_port, M15 data_array), 17 not run. The survivors need new tests or an equivalence proof, so no unit's share is in CI yet; `make mutants` runs all 30.
- Formal proofs (`make formal`) run outside CI. On the final tree the three ordering-queue proofs and both ingress proofs were rerun and passed; the MSHR proof and the two-partition scheduler proof passed before the last changes and were not rerun. They are bounded for the ordering queue (9, 13 and 14 cycles), the MSHR file (17 cycles) and the ingress wait bound (22 cycles), and the three-partition proof of the fair scheduler did not finish and is not in the suite.
- `make synth` and `make pnr` have not been run on the slice; the configuration in `syn/` is untested. Only `dsy_wfq` was synthesized alone (ASAP7 slow corner, no layout).

## Targets missed

## Tests waiting for unbuilt parts
- Host protocol counterexample cases in dv/tests/cases (`host_recall_before_grant_ack.txt`, `host_directory_set_race.txt`, `host_request_under_recall.txt`): no directed test runs them until the directory exists.
- DR-5, DR-13 and second-reading cases R2-3 and R2-5: need the directory; rules are in the specification, tests wait.
- R2-4 (maintenance done only after earlier write-backs reach memory): needs the maintenance engine.
- Fair-share target (4:2:1:1 partitions within 2% over 100,000 cycles): not measured at the top level yet; the unit benches of the ingress and memory scheduler measure their shares. The isolation target is measured with a partition hammering one line with writes instead of atomics (top/dr10_bank_isolation: 0.72 cycles of added hit latency against 4).

## Design weaknesses found and not yet fixed
- Timing at 333 MHz is estimated per unit (gate levels, Yosys and ABC) but not closed: the ordering queue's grant cycle (about 2.5 ns estimated) is the tightest. The MSHR file's free-entry search and lookup no longer wait for the commit decision of the same cycle and its pickers search in parallel, but no synthesized path confirms the MSHR file at 3.0 ns yet.
- An entry parked on a locked way (WAIT_WAY) wakes on every MSHR free in its set, also the free of an MSHR that held another partition's way, so n parked entries of one set can spend up to n tag slots per free.
- An allocation whose last own way is held by an older operation still in the tag pipeline is sent back WAIT_NONE and retries once before it can park on WAIT_WAY, because parking on a way that is not yet an MSHR lock could lose the wake-up. So k reads of one set on a one-way partition cost up to k(k-1) send-backs, not k(k-1)/2 + k (reasoned; the top-level test that counts them is on another branch).
- The copy-engine streaming rate with 128 reorder chunks per AXI port is derived from the round trip, not measured: no top-level test streams misses through an AXI port at its full rate.
