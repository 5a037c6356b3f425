# Knighton-LLC system-level cache

Knighton-LLC is a 32 MiB memory-side cache of sixteen slices with sixteen ways each. It sits between ten 512-bit AXI4 request ports (eight core home nodes and two I/O ports) and sixteen 512-bit AXI4 memory ports, and it runs on one clock with a target of 425 MHz on ASAP7. Each line address belongs to exactly one slice, chosen by an XOR hash, so two requests to one line always meet in one slice, and the distribution unit only has to restore AXI ID order across slices.

```
 8 core AXI4 ports --+                                   +-- kn_slice 0  -- AXI4 memory port 0
 2 I/O AXI4 ports  --+-- kn_dist == request net 10x16 ===+   ...
                         kn_dist == response net 16x10 ==+
 APB4 -- kn_csr --- partition table, commands, status ---+-- kn_slice 15 -- AXI4 memory port 15

 kn_slice: kn_ingress -> kn_tagpipe (T1..T5, kn_repl, kn_stash, kn_atomic, replay queue)
           -> kn_mshr / kn_data (4 banks, fill merge) / kn_mem (AXI4 master), kn_maint
```

The specification is in doc/: *Knighton-LLC interface* (doc/interface.rst) gives everything seen at the ports and registers, *Knighton-LLC microarchitecture* (doc/architecture.rst) the design, doc/design_review.rst the review findings and their fixes, doc/protocol_models.rst the Murphi models, doc/verification.rst the test plan and doc/physical.rst the synthesis and layout flow. The register header for software is sw/kn_llc_regs.h.

## Features

| feature | state |
| --- | --- |
| ten request ports, sixteen slices and memory ports, APB4 registers, all live in kn_top | built, unit-tested; top-level tests being brought up |
| INCR and WRAP bursts of 1 to 4 beats, any AxSIZE, strobes, line splitting, per-ID order across slices | built in kn_dist |
| 5-stage tag pipeline, replay queue with age order, 64 MSHRs with secondaries, write-back buffer and write tracking with read-after-evict forwarding | built, unit-tested |
| 64 partitions: way masks, capacity and stash quotas, occupancy and hit/miss counters, token-bucket regulators | built, unit-tested |
| I/O stashing, far atomics (10 ops, 32 and 64 bits), 64 exclusive monitors per slice | built, unit-tested |
| SECDED on tags and data granules, error injection, error log, scrubber | built, unit-tested |
| clean and invalidate by range, partition or all, way power-down | built, unit-tested |

## Measured results

| figure | target | measured | make target |
| --- | --- | --- | --- |
| read-hit throughput, one slice | >= 0.95 lines/cycle | not measured at the top yet | `make test-top` (test_perf) |
| 2:1 read:write hit mix | >= 0.85 lines/cycle | not measured at the top yet | `make test-top` (test_perf) |
| streaming misses, clean victims | >= 0.70 lines/cycle | not measured at the top yet | `make test-top` (test_perf) |
| streaming misses, dirty victims | >= 0.50 lines/cycle | not measured at the top yet | `make test-top` (test_perf) |
| unloaded read-hit latency | <= 14 cycles | not measured at the top yet | `make test-top` (test_perf) |

## Known issues

Each line is a test that fails, a target not met or a feature not yet built, with its reason.

- The top-level tests (`make test-top`) do not all pass yet, so CI runs lint, the unit tests, elab and the mutants of the units whose tests pass, and the top-level tests run outside CI.

## Layout

| folder | contents |
| --- | --- |
| rtl/ | the RTL, one module per file, with .f file lists for each build (rtl/kn_top.f for simulation, rtl/kn_top_asap7.f for ASAP7) |
| rtl/checkers/ | bound checker modules with the concurrent assertions |
| dv/ | the reference model (dv/model), unit tests (dv/unit), top-level tests (dv/top), test inputs (dv/cases, dv/fixtures) and the mutant table |
| formal/ | SymbiYosys proofs |
| model/ | Murphi models of the line protocol (`make model`) |
| doc/ | the specification in reStructuredText |
| syn/ | the ASAP7 flow configuration and constraints |
| sw/ | the register header |

## Running the checks

The checks that CI runs are started with one command from the top of the repository:

```
make ci
```

It runs `lint`, `test`, `elab` and `mutants-ci` in that order and stops at the first failure. `.ci/run` installs the Python packages and system packages that are missing and then runs `make ci`; Verilator 5.052, slang, Yosys with `read_slang` and Verible must already be on PATH.

| target | what it checks |
| --- | --- |
| `lint` | Verible format and lint over rtl/, then Verilator `-Wall` and slang on every build listed in the Makefile; waivers are in rtl/lint_waivers.vlt or inline, each with its reason |
| `test` | every pytest test under dv/, in parallel, from random initial state with assertions on; tests marked xfail are known issues |
| `elab` | Yosys reads each build and fails on a latch, a combinational loop, or an undriven or multiply driven net |
| `mutants-ci` | the mutant rows of the units listed in dv/mutants_enabled.txt must each be killed by their test |
| `mutants` | every row of dv/mutants.tsv |
| `model` | the Murphi models in model/ (not part of CI) |

`make format` rewrites rtl/ in the house format. A single unit's tests can be run with pytest directly, for example `pytest dv/unit/common`; set `KN_BUILD` to keep their Verilator models out of the repository.
