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
| ten request ports, sixteen slices and memory ports, APB4 registers, all live in kn_top | built; top-level tests pass at the layout size (2 ports, 2 slices) |
| INCR and WRAP bursts of 1 to 4 beats, any AxSIZE, strobes, line splitting, per-ID order across slices | built and tested |
| 5-stage tag pipeline, replay queue with age order, 64 MSHRs with secondaries, write-back buffer and write tracking with read-after-evict forwarding | built and tested |
| 64 partitions with way masks, capacity and stash quotas, occupancy and hit/miss counters, token-bucket regulators | built and tested |
| I/O stashing, far atomics (10 operations on 32 and 64 bits), 64 exclusive monitors per slice | built and tested |
| SECDED on tags and data granules, error injection, error log, scrubber | built and tested |
| clean and invalidate by range, partition or all, way power-down | built and tested |

The test command is `make ci`, which `.ci/run` calls after installing what it needs (section "Running the checks"). All Python packages the requirements name were served by PyPI at the versions they give.

## Measured results

The figures come from the layout build (2 request ports, 2 slices of 256 sets), with the memory models at 80 cycles for reads and writes and no bandwidth limit.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| read-hit throughput, one slice, 20,000 cycles | >= 0.95 lines/cycle | 0.799 (missed) | `make test-top` (test_read_hits) |
| 2:1 read:write hit mix, strobed writes | >= 0.85 lines/cycle | 0.892 | `make test-top` (test_hit_mix_strobed) |
| one port, full-line writes | 0.5 lines/cycle | 0.500 | `make test-top` (test_full_line_write_stream) |
| streaming misses, clean victims | >= 0.70 lines/cycle | 0.698 (missed) | `make test-top` (test_miss_stream_clean) |
| streaming misses, clean victims, hits mixed in | >= 0.70 lines/cycle | 0.692 (missed) | `make test-top` (test_miss_stream_clean_with_hits) |
| streaming misses, dirty victims | >= 0.50 lines/cycle | 0.689 | `make test-top` (test_miss_stream_dirty) |
| unloaded read-hit latency, AR handshake to first R beat | <= 14 cycles | 13 | `make test-top` (test_hit_latency) |
| partition isolation, hit-rate drop | <= 2 points | 0.0 | `make test-top` (test_partition_isolation) |
| MSHR reuse period at full load, unit test | <= 91 cycles | 90 | `make test` (dv/unit/mshr_mem test_reuse_period) |

## Known issues

Each line is a test that fails, a target not met, a check not run or a weakness found, with its reason.

- Read hits reach 0.799 lines per cycle against 0.95 (`test_read_hits`, kept as an expected failure). A response FIFO entry is held from the T3 decision until the response leaves, five to six cycles later, so the four entries of each slice carry about 0.8 lines per cycle. With eight entries the test measured 1.000, but two data-unit tests then failed (a bank queue overflow under a stream of partial writes, and a merge-wait case that no longer fills the FIFO), so the FIFO stays at four until the bank queue throttle is reworked.
- Clean-victim miss streaming reaches 0.698 and 0.692 lines per cycle against 0.70 (`test_miss_stream_clean`, `test_miss_stream_clean_with_hits`, kept as expected failures). The tag pipe decides on the MSHR free count of T2 and does not re-check it in T4, so a miss woken by a fill can replay once more.
- The tag pipe's error injection keeps the set-wins-over-clear arming that the data unit had (a held request could flip more than one write); the data unit is fixed, the tag pipe is not yet checked for it. A new ECC_INJECT write in the one or two cycles between a flip and the register block clearing ARM is lost.
- `way_power_cycle_under_traffic` (tag-pipe unit test) fails: a way powered up under traffic reports tag errors. The cause is not found yet.
- kn_data and kn_tagpipe drop error events when their event FIFOs are full, so the error counters can undercount bursts of errors; kn_data also drops ECC-correction requests then (the scrubber finds the row again).
- A replay-queue entry waiting for an MSHR is woken by fill and retirement events remembered for three cycles, not by a level as *Protocol models* asks; the directed test passes because a retirement follows every fill, but the wake is not a level.
- The replay queue compares 12-bit ages, which goes wrong if an entry waits more than 2,047 picks.
- Exclusive monitors are set and cleared when an operation commits in T4, so a failing fill still sets the monitor of an exclusive read and clears monitors for a write merged into it, against the rules in *Knighton-LLC interface*.
- Data error records carry set, way and granule but no line address, and the granule is the lowest with any error rather than the lowest of the record's kind.
- Mutants: rows 14, 19, 22, 23 and 24 of dv/mutants.tsv (tag pipe and MSHR/memory master) survive, so those two units are not yet in `make mutants-ci`. Rows 14 and 23 change reset values that are never read and are equivalent by argument; the two waivers allowed are already used by rows 8 and 9.
- The MSHR retirement proof holds under its stated harness assumptions (an invalidation accepted within 2 cycles and committed in 1), not at the slice's own latencies. The reorder-buffer order proof is unbounded at 2 slots and bounded to 10 cycles at 4.
- Verilator lints the shipped builds at the layout size (slang checks the full size). Yosys reads the whole design flattened at the layout size only. At the full size `make elab` reads kn_slice once on its own (57 s of CPU, 0.9 GB peak) and kn_top with its sixteen slices as black boxes (76 s of CPU, 1.2 GB peak), so a combinational loop that runs through a slice's ports is looked for at the layout size only. Read in one piece, the full size holds sixteen flattened slices and ran out of the machine's memory before.
- The full-size top-level tests (`make test-full`) have not run, so kn_top at 10 ports and 16 slices is linted and elaborated and its distribution unit is tested at that size, but the whole top has only been simulated at the layout size. Its Verilator model comes to about 350 MB of C++ in 265 files, because Verilator 5.052 generates the logic of each of the sixteen kn_slice instances separately (about 17 MB each, with the slice's inputs folded into per-instance selects of the top's buses) and shares only part of it. Generating the C++ takes 3 to 9 minutes and up to 3.2 GB, and compiling it with 8 jobs on the loaded machine had not finished after two and a half hours (269 of the object files done). Verilator's hierarchical mode would compile kn_slice once, but this version folds every hierarchical block that has parameters back into the top, and kn_slice has four. The full-size tests are not part of CI.
- `make coverage` has not completed a run. On the loaded machine with 2 workers it had finished 190 of the 271 tests (66 simulation runs with data, every layout-size top-level test among them) after 87 minutes, so the time of a whole run, and whether CI stays within 30 minutes with it, is not known. Over those runs rtl/ reached 98.0% of its lines (3,058 of 3,122) and 97.8% of its branches (1,272 of 1,301). The lowest files were the SECDED package, encoder and decoder (0%, 27% and 37% of their lines) and kn_tp_decide (95.5% of lines, 93.6% of branches); the unit tests of the SECDED code and of the ASAP7 RAM tiling had not run yet, and the tiling had no data. The test plan's cover points miss the port and slice bins above the layout size and about half of the burst shapes.
- Timing after synthesis at the slow corner misses 2.35 ns in two units (`make synth UNIT=<unit> SIZE=layout`): kn_data by 1,864 ps, because the tag pipe's T5 issue and the fill merge drive the bank macros through the bank arbitration without a register, and kn_tagpipe by 68 ps, on the path from the way power-down mask through victim choice into the T3 decision. Neither is pipelined yet. Details are in *Synthesis and layout* (doc/physical.rst).
- Six of the eight units of the layout build exceed the 40,000 cells that one layout run can take, so `make pnr` refuses them; only kn_maint and kn_csr are laid out and signed off. The largest contributors are tables held in flops (per-partition counters and the partition table in kn_tagpipe, the tracked write addresses held twice in kn_mem, the response buffers and atomic results in kn_dist).
- The full-size `make synth` of kn_top did not finish (stopped after 85 minutes in Yosys's early passes). SLICE_IDX is a parameter of kn_slice, so the full size has sixteen different slice modules instead of one.
- kn_mshr synthesizes only with `SYNTH_MEMORY_MAX_BITS=4736`, because its 64-entry record table is an unpacked array that Yosys takes for a memory.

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

It runs `lint`, `test`, `elab`, `formal`, `mutants-ci` and `coverage` in that order and stops at the first failure. `.ci/run` installs the Python packages and system packages that are missing and then runs `make ci`; Verilator 5.052, slang, Yosys with `read_slang` and Verible must already be on PATH.

| target | what it checks |
| --- | --- |
| `lint` | Verible format and lint over rtl/, then Verilator `-Wall` and slang on every build listed in the Makefile; waivers are in rtl/lint_waivers.vlt or inline, each with its reason |
| `test` | every pytest test under dv/ except those marked `full`, in parallel, from random initial state with assertions on; the top-level tests run at the layout size; tests marked xfail are known issues |
| `elab` | Yosys reads each build and fails on a latch, a combinational loop, or an undriven or multiply driven net; the whole design is read flattened at the layout size, and at the full size kn_slice is read once on its own and kn_top with the sixteen slices as black boxes |
| `mutants-ci` | the mutant rows of the units listed in dv/mutants_enabled.txt must each be killed by their test |
| `coverage` | the tests of `test` again on models built with Verilator line coverage; 90% of the lines and of the branches of rtl/, without the bound checkers and the simulation models; report in build/coverage/report.txt |
| `test-full` | the top-level tests marked `full` at the full size (10 ports, 16 slices of 2,048 sets), one at a time (`FULL_JOBS=1`); not part of CI |
| `mutants` | every row of dv/mutants.tsv |
| `model` | the Murphi models in model/ (not part of CI) |

The tests at each size are listed in *Knighton-LLC verification plan* (doc/verification.rst), section "Sizes". At the layout size CI runs every top-level test; at the full size `make test-full` runs the smoke test of every port to every slice, the first cycle after reset, same-ID bursts over all slices, two slices on one port, 4,500 random bursts, and the read-hit, hit-mix, miss-stream and read-hit latency measurements. `COVERAGE_JOBS` and `FULL_JOBS` set the number of pytest workers of `coverage` and `test-full`.

`make format` rewrites rtl/ in the house format. A single unit's tests can be run with pytest directly, for example `pytest dv/unit/common`; set `KN_BUILD` to keep their Verilator models out of the repository.
