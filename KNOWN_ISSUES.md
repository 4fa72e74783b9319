# Known issues

One line each, with the reason. A test named here as `bench/test@seed` is run by `make test` and reported apart when it fails.

## Features not built yet
- Host-ownership directory (dsy_hod): not built. The host channels are held idle (requests and write-backs never ready, no recall or grant), no line is treated as held by the host, and the directory lookup port of the tag pipeline answers "not held".
- Atomic ALU (dsy_atomic_alu): not built. Every well-formed atomic is answered with ERR at commit and changes no state; the data array's modify stage passes data through.
- Maintenance engine (dsy_maint): not built. No clean, invalidate or clean-invalidate command, no way-mask shrink walk; the maintenance issue class of the ordering queue is tied off.
- Coverage, formal and mutant targets are not yet in CI as a whole; only the mutants of units whose tests pass run there.

## Tests waiting for unbuilt parts
- Host protocol counterexample cases in dv/tests/cases (`host_recall_before_grant_ack.txt`, `host_directory_set_race.txt`, `host_request_under_recall.txt`): no directed test runs them until the directory exists.
- DR-5, DR-13 and second-reading cases R2-3 and R2-5: need the directory; rules are in the specification, tests wait.
- R2-4 (maintenance done only after earlier write-backs reach memory): needs the maintenance engine.
- Fair-share target (4:2:1:1 partitions within 2% over 100,000 cycles) and isolation target (atomic hammer, quiet partition's hit latency within 4 cycles): not measured at the top level yet.
