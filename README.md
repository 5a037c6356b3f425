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
- The register block no longer loses an ECC_INJECT write that arrives while a flip is applied: it withdraws the armed request for four cycles first (`inject_during_flip` in dv/unit/csr). That relies on a slice dropping an armed request whose level falls before it is applied, and kn_data does not yet: its armed flag stays set when the request is withdrawn, so a write of ARM 0, or a replacing tag request, still lets the old data flip happen (found by reading kn_data, not by a test).
- kn_data and kn_tagpipe drop error events when their event FIFOs are full, so the error counters can undercount bursts of errors; kn_data also drops ECC-correction requests then (the scrubber finds the row again).
- A replay-queue entry waiting for an MSHR is woken by fill and retirement events remembered for three cycles, not by a level as *Protocol models* asks; the directed test passes because a retirement follows every fill, but the wake is not a level.
- The replay queue compares 12-bit ages, which goes wrong if an entry waits more than 2,047 picks.
- Exclusive monitors are set and cleared when an operation commits in T4, so a failing fill still sets the monitor of an exclusive read and clears monitors for a write merged into it, against the rules in *Knighton-LLC interface* (`test_exclusive_read_failed_fill_sets_no_monitor` and `test_exclusive_write_merged_into_failed_fill_clears_nothing`, kept as expected failures).
- The all-feature random test (`test_all_features_layout[11]` to `[13]`, `test_all_features_full`) is kept as an expected failure. In the layout run, seed 11 went through every phase and failed in its last step, on a double-bit tag error in a pending way; seed 12 failed at cycle 9,935 on the monitor issue above (an exclusive write after an exclusive read whose fill failed got the fill's SLVERR instead of OKAY); seed 13 stopped at cycle 28,373 on the tag pipe checker's `a_occupancy_matches_tags`, after WAY_POWER went from 0x0F0F to 0xF0F0. That run predates the tag pipe's single-flip injection and the way that stays off until its rewrite walk ends, which made `test_tag_double_pending_then_read` and `test_power_way_down_up_every_port` pass; the all-feature test has not been run again since. In a local run with the pending-way step left out and the exclusive pairs kept off failing lines, seed 11 passed. The full-size variant has not run.
- The cover point `top.replay.condition` bin `write_back_buffer_full` is not reached: it counts memory AWs waiting for their W, and the eviction storm, with the memory holding W for 400 cycles, saw at most 3 at once, so the slice does not send AWs that far ahead of W and this observation cannot see the 32-entry buffer fill. It needs another observation.
- A double-bit tag error in a way that is not pending can be found by more than one lookup: two writes to the set, the second sent after the first one's B, both got SLVERR before the way read as invalid. *Knighton-LLC interface* allows an error to be reported by every access that finds it before it is corrected, so the tests accept this, but it is worth a look.
- Data error records carry set, way and granule but no line address, and the granule is the lowest with any error rather than the lowest of the record's kind.
- Mutants: rows 14, 19, 22, 23 and 24 of dv/mutants.tsv (tag pipe and MSHR/memory master) survive, so those two units are not yet in `make mutants-ci`. Rows 14 and 23 change reset values that are never read and are equivalent by argument; the two waivers allowed are already used by rows 8 and 9.
- The MSHR retirement proof holds under its stated harness assumptions (an invalidation accepted within 2 cycles and committed in 1), not at the slice's own latencies. The reorder-buffer order proof is unbounded at 2 and at 4 slots, but at 4 slots only for bursts of one or two line requests (with four-line bursts a 4-slot buffer holds one burst at a time), and with two IDs.
- Verilator lints the shipped builds at the layout size (slang checks the full size), and Yosys elaborates the whole design at the layout size only: at the full size it ran out of the machine's memory after 15 minutes.
- The full-size top-level tests (`make test-full`) have not run: their Verilator model did not finish building within 50 minutes on the loaded machine, so kn_top at the full size (10 ports, 16 slices) is linted and its distribution unit is tested at that size, but the whole top has only been simulated at the layout size. They are not part of CI.
- Line and branch coverage (the 90% target) is not collected yet. The test plan's cover points are sampled in every top-level test and `python3 dv/top/cover_report.py <build folder>` merges and reports them, but no complete layout run of every top-level test has been merged, so the cover point target has not been measured.
- Timing after synthesis at the slow corner misses 2.35 ns in two units (`make synth UNIT=<unit> SIZE=layout`): kn_data by 1,864 ps, because the tag pipe's T5 issue and the fill merge drive the bank macros through the bank arbitration without a register, and kn_tagpipe by 68 ps, on the path from the way power-down mask through victim choice into the T3 decision. Neither is pipelined yet. Details are in *Synthesis and layout* (doc/physical.rst).
- Six of the eight units of the layout build exceed the 40,000 cells that one layout run can take, so `make pnr` refuses them; only kn_maint and kn_csr are laid out and signed off, and the kn_csr layout predates its split into four modules and has not been run again. kn_dist is laid out as its replicated part kn_dist_port (`make pnr UNIT=kn_dist_port`), which has not run yet. The largest contributors are tables held in flops (per-partition counters and the partition table in kn_tagpipe, the tracked write addresses held twice in kn_mem, the response buffers and atomic results in kn_dist).
- The full-size `make synth` of kn_top has not finished, so there are no full-size figures for the top, and of the units only kn_csr and kn_maint have been synthesized at the full size (`make synth UNIT=<unit> SIZE=full`, in *Synthesis and layout*). With the slice index a port, the slang front end still copied every instance (sixteen kn_slice modules with all their units), and a `make synth` of that spent 61 minutes reading the design. Hierarchical builds now turn on the front end's instance caching, with which the front end reads the full size with kn_slice and each unit once; a full run with it has not been made. Such a run will also stop at the flow's 4,096-bit memory check on kn_mshr's record table (64 x 74 bits, an unpacked array that the front end infers as a memory), the only inferred memory over the limit when the full size is read, unless the table is declared packed or the run is given `SYNTH_MEMORY_MAX_BITS=4736` as the kn_mshr unit build is.
- `make gls` checks only kn_csr and kn_maint, the two units that are laid out. `make gls-top` (the top-level smoke test on the layout-size kn_top netlist with the cell models) has not run: the layout-size kn_top synthesis it needs has not been made. Its parts were tried on their own: Verilator with the cell models ran a kn_csr unit test on the kn_csr netlist, and with the RTL kn_top standing in for the netlist, syn/gls_top.py and the generated wrapper passed the smoke test, and the wrapper stops the build at another size.
- kn_dist is to be laid out as its replicated part kn_dist_port, but one port is 96,077 cells at the layout size (`make synth UNIT=kn_dist_port SIZE=layout kn_dist_port_LISTS=rtl/dist.f HIERARCHICAL_UNITS=kn_dist_port`, worst slack 288 ps), against the 40,000-cell limit. The reorder buffer logic is 27,162 cells, the 64 x 64 atomic result table 22,061 (at exactly 4,096 bits the ASAP7 RAM wrapper keeps it in flops), and the two 4-line response data buffers 21,650. These buffers stay in flops at the depth of the credit loop (*Knighton-LLC microarchitecture*, Networks and credits). At the full size a port has 16 such buffers, so kn_dist would be far larger. The full-size `make synth UNIT=kn_dist` has not been run.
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
| syn/ | the ASAP7 flow configuration and constraints, and the gate-level testbenches (`make gls`, `make gls-top`) |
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

`python3 dv/top/cover_report.py <build folder>` merges the cover databases that the top-level tests write under the build folder, lists every cover point with the hits of each bin, and exits non-zero when a bin has no hit.

`make format` rewrites rtl/ in the house format. A single unit's tests can be run with pytest directly, for example `pytest dv/unit/common`; set `KN_BUILD` to keep their Verilator models out of the repository.
