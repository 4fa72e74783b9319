# Known issues

One line each, with the reason. A test named here as `bench/test@seed` is run by `make test` and reported apart when it fails.

## Features not built yet
- Coverage target: not built yet (it joins once every unit runs at the top level).

## Checks not yet in CI
- Mutants: the table of 30 is drawn and committed, but the first run was stopped after 13 mutants: 8 killed (M01, M02, M03, M05, M07, M10, M12, M13) and 5 survived (M04 axi_port, M06 data_array, M08 ingress, M14 client_port, M15 data_array), 17 not run. The survivors need new tests or an equivalence proof, so no unit's share is in CI yet; `make mutants` runs all 30.
- Formal proofs (`make formal`) run outside CI. On the final tree the three ordering-queue proofs and both ingress proofs were rerun and passed; the MSHR proof and the two-partition scheduler proof passed before the last changes and were not rerun. They are bounded for the ordering queue (9, 13 and 14 cycles), the MSHR file (17 cycles) and the ingress wait bound (22 cycles), and the three-partition proof of the fair scheduler did not finish and is not in the suite.
- `make synth` and `make pnr` have not been run on the slice; the configuration in `syn/` is untested. Only `dsy_wfq` and `dsy_atomic_alu` were synthesized alone (ASAP7 slow corner, no layout). The data bank around the ALU, whose correct stage now also forwards an atomic's result, has not been timed.
- `make pnr` has not been run on the slice, and `make synth SYNTH_KIB=128` (the cell count that layout would place) has not been run either, because one synthesis of the slice takes about 45 minutes on a loaded machine.
- `make synth` at 1 MiB was run once, before 1R1W wrappers of 2,048 to 4,096 bits were moved from flops to register-file macros. That change takes twelve flop arrays of about 22,000 cells each (the client ports' response metadata and the MSHR file's keep masks) out of the netlist and has not been synthesized yet.
- The slice is mapped with the ABC area script, because the speed script had not finished the ordering queue's 130,000 gates after 50 minutes. Timing figures are from that mapping.
- `make test` does not fit the ten-minute CI aim on two cores. Single-core run times measured on a loaded machine: top/fair_share 196 s, top/fair_idle_return 264 s, top/fair_reweight 91 s, the maintenance tests 14 to 39 s each, and the mixed build's fair_share about as long as the default's; each top-level build takes 15 to 35 minutes there, most of it compiling the testbench module, and the mixed build adds a third.

## Targets missed

## Tests waiting for unbuilt parts
- R2-4 (maintenance done only after earlier write-backs reach memory): needs the maintenance engine.
- Fair-share target (4:2:1:1 partitions within 2% over 100,000 cycles): not measured at the top level yet; the unit benches of the ingress and memory scheduler measure their shares. The isolation target is measured with atomics by top/target_isolation.

## Error paths
- The register specification does not say which address a tag parity error logs. The slice logs the address rebuilt from the stored tag, which is wrong when a tag bit flipped, so top/err_tag_parity checks only the set bits in that case.
- The register specification does not say whether memory read and write errors are correctable or uncorrectable events. The slice counts them as uncorrectable, and top/err_memory expects that.
- Two correctable errors that one read finds in one cycle are counted once, as the register specification allows (one event per source and cycle), so top/err_two_events accepts a count of one there and checks that both words are repaired.

## Top-level tests on the merged tree
- The top-level testbench has not yet been run since the directory, the host agent and the host tests joined atomics and maintenance; the unit benches pass. Before that merge, on the directory RTL alone, host_smoke, host_recall_before_grant_ack, host_directory_set_race, host_request_under_recall, host_recall_cross_evict, host_sys_read, host_write_shared, dr5_dir_set_pair and host_random passed. `top/host_dir_evict@56` stopped on the tag pipeline checker, which did not then allow the victim reads of a host request parked on its fetch (now allowed, as for an atomic). `top/r2_5_recall_pool@60` failed with "a parked read finished before the host answered", not yet analysed.

## Design weaknesses found and not yet fixed
- Timing at 333 MHz is estimated per unit (gate levels, Yosys and ABC) but not closed: the ordering queue's grant cycle (about 2.5 ns estimated) is the tightest. The MSHR file's free-entry search and lookup no longer wait for the commit decision of the same cycle and its pickers search in parallel, but no synthesized path confirms the MSHR file at 3.0 ns yet.
- An entry parked on a locked way (WAIT_WAY) wakes on every MSHR free in its set, also the free of an MSHR that held another partition's way, so n parked entries of one set can spend up to n tag slots per free.
- An allocation whose last own way is held by an older operation still in the tag pipeline is sent back WAIT_NONE and retries once before it can park on WAIT_WAY, because parking on a way that is not yet an MSHR lock could lose the wake-up. So k reads of one set on a one-way partition cost up to k(k-1) send-backs, not k(k-1)/2 + k (reasoned; the top-level test that counts them is on another branch).
- The copy-engine streaming rate with 128 reorder chunks per AXI port is derived from the round trip, not measured: no top-level test streams misses through an AXI port at its full rate.
- Every data bank has its own atomic ALU, about 7,900 cells each and 63,500 in all (`make synth_unit UNIT=atomic_alu`). At most one commit a cycle reaches the array, so fewer ALUs shared between banks would keep up with every atomic; that is not done.
- `top/err_poison_flip@45`: a poison codeword with one more flipped bit decodes as a correctable error, so the read returns data without poison. The poison check pattern has weight two, and one flipped bit on top of it can look like a single-bit error.
- An atomic whose fetch ends in a memory read error is never answered with ERR. The MSHR's repair restores the sectors, and the atomic fetches again when it is retried, so a persistent read error keeps it retrying.
- R2-4 (maintenance done only after earlier write-backs reach memory) and the maintenance half of DR-1 (writes into ways freed by a clean-invalidate): the engine is built and its unit bench checks the done rule, but the top-level maintenance tests are not in `dv/top/tests.list` yet.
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
- The AXI reorder buffer has 64 chunk slots per port, which limits copy-engine streaming of misses to about a third of the port's bandwidth.
- Timing at 333 MHz is not closed (`make synth`, 1 MiB, slow corner, before placement): worst setup slack -4875 ps with 1809 failing endpoints. The worst paths run from the tag pipeline's stage-3 line address (`tp_op_s3`, set bit 0) through victim choice to the commit stage's bank selection (`tp_bank_op_s4`, `tp_bank_vic_s4`, -4875 ps, 32 cells) and to `dop_way` (-4305 ps). Most of their delay is in two unbuffered nets of 131 and 135 loads (1.1 ns and 4.1 ns), which ABC cannot buffer because their loads sit in other modules. The same path has about 1.6 ns of logic, so a buffered netlist is expected to meet it, but that was not measured. No RTL change was made for timing yet. The worst path into the flops of every other unit (up to three hierarchy levels below it) meets: ordering queue +1078 ps, ingress +686 ps, memory scheduler +1461 ps, MSHR file +540 ps, data array +619 ps, write-back buffer +1592 ps, client port +987 ps, AXI ports +568 ps, registers +1505 ps. Paths into macro pins and deeper flops were not listed one by one.
- The fair schedulers meet 333 MHz in the same run: the worst path into the ingress scheduler has +686 ps, the ordering queue's +1078 ps and the memory port's +1516 ps.
- The AXI reorder buffer has 64 chunk slots per port, which limits copy-engine streaming of misses to part of the port's bandwidth: top/part_ce_stream measures 0.558 R beats per cycle (of 1.0) with 4 KiB reads of cold lines and the partition's MSHR quota at 128. The test prints the figure and has no target.
- Timing at 333 MHz is estimated per unit (gate levels, Yosys and ABC) but not closed: the ordering queue's grant cycle (about 2.5 ns estimated), the MSHR allocate path and its 256-wide round-robin pickers are the tightest.
- Host ownership: a grant carries a word that is uncorrectable in the array as read, because the grant channel has no poison field; the data array logs the error.
- Host ownership: a host request whose line is evicted again between its fill and its retry fetches it again, so under heavy thrashing of its set a request can be delayed repeatedly.
- Host ownership: a GPU chunk that needs a new recall while the slice's recall queue (8) is full is sent back WAIT_NONE and retries, spending its partition's tag slots until the host takes recalls.
- Recall-wait pool: younger chunks of a line that waits for a recall stay in their partition's queue quota, so many chunks to one recalled line can still fill the quota.
- Recall-wait pool: the reset queue quotas (16 per partition at 8 partitions) add up to all 128 entries, not to the 112 that the pool rule assumes, so with every partition at its quota the pool competes for physical entries and the ingress waits on the free count.
- Host ownership timing is not estimated: the directory write of the commit cycle is forwarded through the tag compare of the directory view into the commit stage register, after the commit decision that gates it, and the write-back channel buffer and grant buffers are 4,096 bits of flops each.
