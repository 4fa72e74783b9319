# Dursey-L2

Dursey-L2 is a memory-side L2 cache slice for a data-center GPU, written in
Verilog-2005 with a SystemVerilog testbench. The slice owns one address range of
GPU memory: eight client ports from the GPU network, a copy-engine AXI port and
an ordered host I/O AXI port reach it, and it is the only writer of the memory
behind it. Its commit stage decides the order of every access to a line.

```
 client ports 0..7 --+                                         +--> responses
 copy engine (AXI) --+--> ingress --> ordering --> tag pipeline --+--> data array (8 banks, SECDED)
 host I/O (AXI) -----+    (WFQ)       queue        (commit point)  |        ^
                                        ^               |          |        | fills
                                        | events        v          v        |
                                        +---------- MSHR file   write-back buffer
                                                        \          /
                                                    memory scheduler (WFQ) --> memory AXI 512-bit
 APB --> registers, error log, counters, interrupt
```

## Build sizes

| Parameter | Default | Range | Tested builds |
| --- | --- | --- | --- |
| CAPACITY_KIB | 1024 | 128 to 1024 | 1024, 128 |
| NUM_WAYS | 16 | 8 to 16 | 16, 8 |
| NUM_PORTS (client) | 8 | 4 to 8 | 8, 4 |
| NUM_MSHRS | 128 | 32 to 128 | 128, 32 |
| NUM_PARTS | 8 | 1 to 8 | 8, 1 |

The default build is every upper end; the `small` build is every lower end
(128 KiB, 8 ways, 4 client ports, 32 MSHRs, 1 partition).

## Layout

| Folder | Contents |
| --- | --- |
| rtl/ | the RTL, with the file list `rtl/dsy_l2_slice.f` and the shared include files |
| dv/ | top-level testbench (`dv/top`), unit testbenches (`dv/unit`), bound assertion checkers (`dv/sva`), mutant table (`dv/mutants`), test inputs (`dv/tests/cases`) |
| formal/ | SymbiYosys proofs |
| model/ | rumur models of the host ownership protocol |
| doc/ | interface specification, microarchitecture, registers, fair sharing, host protocol, design review |
| sw/ | C register header |
| syn/ | OpenROAD flow configuration and constraints |
| scripts/ | the short scripts the Makefile calls |

## Test command

```
make lint elab test
```

`make lint` runs Verilator `-Wall` and slang on both shipped builds, `make elab`
elaborates both in Yosys and fails on any latch, combinational loop, undriven or
multiply driven net, and `make test` builds every testbench and runs every
listed test with assertions on, from random initial state, on fixed seeds. It
ends with a line `N passed, N failed`. `make formal` runs the proofs and `make
model` the protocol models, both outside CI for now. `.ci/run` runs the same
targets and the mutants due.

## Features

RESULTS_PLACEHOLDER

## Known issues

See `KNOWN_ISSUES.md`.
