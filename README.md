# Knighton-LLC system-level cache

Knighton-LLC is a 32 MiB memory-side cache of sixteen slices with sixteen ways each. It sits between ten 512-bit AXI4 request ports (eight core home nodes and two I/O ports) and sixteen 512-bit AXI4 memory ports, and it runs on one clock with a target of 425 MHz on ASAP7. Each line address belongs to exactly one slice, chosen by an XOR hash, so two requests to one line always meet in one slice, and the distribution unit only has to restore AXI ID order across slices.

```
 8 core AXI4 ports --+                                   +-- kn_slice 0  -- AXI4 memory port 0
 2 I/O AXI4 ports  --+-- kn_dist == request net 10x16 ===+   ...
                         kn_dist == response net 16x10 ==+
 APB4 -- kn_csr --- partition table, commands, status ---+-- kn_slice 15 -- AXI4 memory port 15

 kn_slice: kn_ingress -> kn_tagpipe (T1..T5, kn_tp_prep, kn_repl, kn_stash, kn_atomic, replay queue)
           -> kn_mshr / kn_data (4 banks, fill merge) / kn_mem (AXI4 master), kn_maint
```

The specification is in doc/: *Knighton-LLC interface* (doc/interface.rst) gives everything seen at the ports and registers, *Knighton-LLC microarchitecture* (doc/architecture.rst) the design, doc/design_review.rst the review findings and their fixes, doc/protocol_models.rst the Murphi models, doc/verification.rst the test plan and doc/physical.rst the synthesis and layout flow. The register header for software is sw/kn_llc_regs.h.

## Features

| feature | state |
| --- | --- |
| ten request ports, sixteen slices and memory ports, APB4 registers, all live in kn_top | built; the tests run at the layout size (2 ports, 2 slices); the full size is linted and elaborated, and its model builds with kn_slice compiled once; ten of the eleven full-size tests passed on the RTL before the area reduction of kn_tagpipe, kn_mshr, kn_mem and kn_dist_port, and the all-feature test has not completed at the full size (see known issues) |
| INCR and WRAP bursts of 1 to 4 beats, any AxSIZE, strobes, line splitting, per-ID order across slices | built and tested |
| 5-stage tag pipeline, replay queue with an order matrix, level wakes and a 1,024-cycle backstop, 64 MSHRs with secondaries, write-back buffer and write tracking with read-after-evict forwarding | built and tested |
| four data banks with a registered bank command stage, read-modify-write row locks, 8-entry response FIFOs | built and tested |
| 64 partitions with way masks, capacity and stash quotas, occupancy and hit/miss counters, token-bucket regulators | built and tested |
| I/O stashing, far atomics (10 operations on 32 and 64 bits), 64 exclusive monitors per slice, set and cleared at the fill for misses | built and tested |
| SECDED on tags and data granules, error injection, error log, scrubber | built and tested |
| clean and invalidate by range, partition or all, way power-down and power-up | built and tested |

The test command is `make ci`, which `.ci/run` calls after installing what it needs (section "Running the checks"). All Python packages the requirements name were served by PyPI at the versions they give.

## Measured results

The figures come from the layout build (2 request ports, 2 slices of 256 sets), except the rows marked full size (10 request ports, 16 slices of 2,048 sets, measured on the RTL before the area reduction of kn_tagpipe, kn_mshr, kn_mem and kn_dist_port, see known issues), with the memory models at 80 cycles for reads and writes and no bandwidth limit.

| figure | target | measured | make target |
| --- | --- | --- | --- |
| read-hit throughput, one slice, 20,000 cycles | >= 0.95 lines/cycle | 1.000 | `make test-top` (test_read_hits) |
| 2:1 read:write hit mix, strobed writes | >= 0.85 lines/cycle | 0.905 | `make test-top` (test_hit_mix_strobed) |
| one port, full-line writes | 0.5 lines/cycle | 0.500 | `make test-top` (test_full_line_write_stream) |
| streaming misses, clean victims | >= 0.70 lines/cycle | 0.718 | `make test-top` (test_miss_stream_clean) |
| streaming misses, clean victims, hits mixed in | >= 0.70 lines/cycle | 0.707 | `make test-top` (test_miss_stream_clean_with_hits) |
| streaming misses, dirty victims | >= 0.50 lines/cycle | 0.703 | `make test-top` (test_miss_stream_dirty) |
| unloaded read-hit latency, AR handshake to first R beat | <= 14 cycles | 13 | `make test-top` (test_hit_latency) |
| read-hit throughput, full size, eight core ports into one slice, 20,000 cycles | >= 0.95 lines/cycle | 1.000 | `make test-full` (test_read_hits_full) |
| 2:1 read:write hit mix, full size, seven reading core ports and one writing | >= 0.85 lines/cycle | 0.894 | `make test-full` (test_hit_mix_strobed_full) |
| streaming misses, clean victims, full size | >= 0.70 lines/cycle | 0.726 | `make test-full` (test_miss_stream_clean_full) |
| streaming misses, dirty victims, full size | >= 0.50 lines/cycle | 0.697 | `make test-full` (test_miss_stream_dirty_full) |
| unloaded read-hit latency, full size, worst of 10 ports and 16 slices | <= 14 cycles | 13 | `make test-full` (test_hit_latency_full) |
| partition isolation, hit-rate drop | <= 2 points | 0.0 | `make test-top` (test_partition_isolation) |
| MSHR reuse period at full load, unit test | <= 91 cycles | 90 | `make test` (dv/unit/mshr_mem test_reuse_period) |

## Known issues

Each line is a test that fails, a target not met, a check not run or a weakness found, with its reason. Figures name the make target that measured them, and the details are in *Synthesis and layout* (doc/physical.rst) and *Knighton-LLC verification plan* (doc/verification.rst).

- Full-size results are of older RTL. The full-size tests (`make test-full`) last ran on the RTL before the area reduction of kn_tagpipe, kn_mshr, kn_mem and kn_dist_port, and the full-size `make synth` of kn_top last timed that RTL (13,136,836 cells, 11,158 macros, 19.9 mm2). A full-size synthesis of the RTL after that reduction was stopped during its Yosys step to free memory for a layout. Neither has run on the current RTL, which adds the tag-pipeline T2/T3 split, the one-record MSHR repair lookup, the replay backstop, the 2-cycle invalidation bound and the ingress pick change.
- Timing of kn_top on the current RTL is not measured. On the units alone: kn_tagpipe, mapped module by module as kn_top maps it, meets 2.35 ns with 341.3 ps at the layout size (`make synth UNIT=kn_tagpipe SIZE=layout`, with the quota compare fix, before the repair hold) and 305.2 ps at the full size (`SIZE=full`, on the T2/T3 split before the MSHR repair and the backstop were merged), kn_ingress with 389.3 ps and 226.0 ps (`make synth UNIT=kn_ingress`, was -67.6 ps at the full size) while kn_mshr misses (next lines). With the nets between units buffered (`make synth-buffered SIZE=layout`, `repair_design` before placement, no wire RC, so an upper bound), the layout-size kn_top of the RTL before the tag-pipeline T2/T3 split has every path between two units of slice 0 at 206.2 ps or more and between two parts of kn_dist at 515.9 ps or more; the whole run's worst is +8.8 ps inside kn_tagpipe. The full size has not been timed this way.
- Layout. Of the 22 blocks that cover the layout build (*Synthesis and layout*, "Layout blocks"), kn_maint is signed off on the current RTL, kn_csr on the RTL before the MON_REPLAY_BACKSTOP register and kn_ingress on a netlist before the RAM mapping rule and the pick change; both need a new `make pnr`. kn_dist_rsp (read-line lane) is signed off: 0 unrouted nets, 0 DRC, setup 585.7 / 1,121.2 ps and hold 6.1 / 1.4 ps at WC / BC (`make pnr UNIT=kn_dist_rsp`, 4 h 18 min, 10.3 GB on the loaded machine). The kn_data_bank layout failed at clock tree synthesis on hold at the macros' write data pins: the macro placer spreads the 48 macros over the die, so their clock latencies span about 600 ps, and no clock-tree setting tried removed it; a compact macro placement is still to be done. Its read-row setup failure is answered by the read stage's real output budget (1,280 ps in syn/constraint.sdc), shown at synthesis only. The other blocks have not been laid out. kn_mem_wr (49,591 cells) and kn_mshr (40,129) are over the 40,000-cell limit and refused, and the own logic of kn_tagpipe (with kn_tp_correct, kn_tp_decide, kn_tp_prep and kn_stash), kn_data, kn_mem, kn_slice and kn_top lies in no block, because `make pnr` cannot lay a parent out with its blocks as hard macros. Laid out alone with the 30% port budgets, kn_atomic misses by 211 ps (`make synth UNIT=kn_atomic SIZE=layout`, RTL before the T2/T3 split).
- `make gls` passed on all 22 blocks, on their netlists of the RTL before the tag-pipeline T2/T3 split, the one-record MSHR repair, the replay backstop and the ingress pick change; the changed blocks have not been checked again. `make gls-top` has not run on a kn_top netlist: it now builds its Verilator blocks one at a time with split C++, and its only netlist run had been killed for memory.
- kn_mshr misses 2.35 ns by 34.4 ps and is 40,129 cells, 129 over the layout limit (`make synth UNIT=kn_mshr SIZE=layout`), since it holds an MSHR from retiring while a tag repair pass has left its pending way for later. The worst path runs from `tagpipe_mshr_repair_ways_t2_i` through the per-entry way match to `mshr_tagpipe_repair_info_t2_o`. Without the hold it was 37,321 cells with 172.1 ps. A version that registers the named ways first met the clock with 146.6 ps at 41,794 cells but hung three tag-error tests, because a second lookup could set the hold in the cycle of its release, so it was not kept.
- The repair hold is reasoned, not proved: the MSHR proof never names a way, so it covers only entries that are never held, and nothing bounds how long a hold lasts. In one rare case the operation that would repair the way waits behind an older operation of its line that waits for this MSHR, and progress then rests on the 1,024-cycle replay backstop. A repair write could in a very rare case release an entry that was reallocated after its record was returned. syn/gls/kn_mshr.sv still connects the 16-record port that the one-record lookup removed, so `make gls-run GLS_RUN_UNIT=kn_mshr` fails until the wrapper follows the new ports.
- The partition of a way lost to an uncorrectable tag is read from the uncorrectable codeword, so the occupancy of the wrong partition can be decremented (`lost_way_partition_bits_flipped`, expected failure). No codeword-independent source of the partition exists.
- A pending tag that turns uncorrectable with no lookup of its set before its MSHR retires is invalidated by the next lookup, and the writes merged into that line are lost. Closing it needs a tag check at every fill or retirement, which costs a pick slot each.
- No directed top-level test makes a later exclusive write of another port to the same line go first. That order is allowed by *Knighton-LLC interface*, and the reference model's handling of it is checked by its own self-test; at the ports it was seen only once, by the full-size case table of the all-feature test at the layout size, on the RTL before the tag-pipeline T2/T3 split.
- The full-size all-feature test (`test_all_features_full`, seed 21) is now 1,200 operations in six phases with range-only commands and one power change of at most two ways per phase, estimated at about 103,000 cycles (about 2 hours at the rate of the last full-size run). It has not run at the full size and keeps its expected-failure mark.
- Replay waits for a line or a set are woken by events seen in a window of three cycles. Every queued entry is also woken after 1,024 cycles without a wake, so a missed event costs a replay, not a hang, and MON_REPLAY_BACKSTOP counts such wakes; it reads zero after every target measurement. The checker's allowance of 32 cycles for the pick of a woken entry is not proved. A wait that is legitimately longer than 1,024 cycles replays once per 1,024 cycles.
- A filled MSHR whose retirement waits behind another retirement of the same cycle is counted by neither the replay queue nor the free count until it retires, so its waiter can wake a cycle late. Found by reading the design.
- kn_mshr_chk still checks the retirement bound with an invalidation wait of 16 cycles, although kn_ingress now bounds that wait at 2 cycles, which kn_slice_chk asserts and the MSHR retirement proof assumes.
- The full-size tests are not part of CI, because their model takes more than half an hour to build. Every full-size test ends with a clean of all lines, a walk of 32,768 ways per slice, so even the shortest simulates more than 36,000 cycles.
- kn_dist has not been synthesized on its own at the full size. One full-size kn_dist_port is 37,265 cells with 275 ps of slack and the read-line kn_dist_rsp 186,166 cells with 413 ps (`make synth UNIT=kn_dist_port SIZE=full`, `UNIT=kn_dist_rsp`); the acknowledgement lane has not been synthesized at the full size.
- The top-level tests `test_read_hit_behind_locked_bank` and `test_exclusive_write_across_retirement` of the third design review did not reproduce their faults at the ports on the RTL before the fixes, so they show the fixed behaviour without having shown the fault.
- The line address of data error records rides with every data operation through the bank queues and stages; its tag bits alone still take 1,156 flops at the layout size.
- The reorder-buffer order proof is unbounded at 2 and at 4 slots, at 4 slots for bursts of one or two line requests and two IDs (with four-line bursts a 4-slot buffer holds one burst at a time).
- Mutant row 23 (kn_mem_wr `trk_wsent_q` reset value) survives its test and is proved equivalent in `make mutants-ci` by a SymbiYosys miter with 4 write-back and 4 tracking entries. At the slice's own size the same miter passed once, in 26 minutes, too long for CI.
- `.ci/run` has not been timed on a two-core machine. From CPU seconds measured on the shared eight-core machine (test about 4,400, mutants-ci about 1,350, lint 93, elab 335, formal 332), `make ci` needs about 62 minutes on two cores (total CPU time over two, plus the serial steps and installs), but parts of that are extrapolated from a sample of the tests and mutant rows, and the figure also includes the kn_dist unit tests, which CI did not collect before because pytest skips folders named dist by default. On a clean clone of the final RTL with an empty HOME on the eight-core machine, `.ci/run` passed in 36 min (2,161 s): 96.3% of lines and 96.8% of branches, every cover bin hit, every proof passed, 27 of 30 mutant rows killed, 1 proved equivalent and 2 waived. Its test step took 23 min 54 s (388 passed, 1 expected failure) and reported 1,947 CPU seconds in the builds of 44 models and 3,774 in 254 test runs.
- A deferred exclusive monitor set borrows the T2 monitor compares of its cycle, so the operation then in T2 replays if it needs a monitor. This costs a pipe slot on such rare cycles and can change which monitor counts as least recently set once all 64 are in use, which *Knighton-LLC interface* leaves open.
- A double-bit tag error in a way that is not pending can be reported by more than one lookup before the way reads as invalid. *Knighton-LLC interface* allows this.
- A pending way repaired from its MSHR after an uncorrectable tag error is always written back dirty, so a read miss with no merged write costs one unneeded write-back. The data stays correct.
- A stash hit checks the stash quota of the stash's own partition but raises the stash occupancy of the line's partition, so a partition can go over its stash quota through stash hits of other partitions on its lines. The checker assertion `a_stash_within_quota` covers only the stash's own partition. Found by reading the design against *Knighton-LLC interface*.
- The occupancy and stash occupancy counters of kn_repl stay in flops, because one commit can change three partitions and a RAM version needs three single-writer parts per counter.

## Layout

| folder | contents |
| --- | --- |
| rtl/ | the RTL, one module per file, with .f file lists for each build (rtl/kn_top.f for simulation, rtl/kn_top_asap7.f for ASAP7), read after rtl/kn_cfg_full.f or rtl/kn_cfg_layout.f, which set the size of kn_slice |
| rtl/checkers/ | bound checker modules with the concurrent assertions |
| dv/ | the reference model (dv/model), unit tests (dv/unit), top-level tests (dv/top), the test inputs that the project writes (dv/tests/cases, TOML read by dv/kn_cases.py), files taken from elsewhere (dv/tests/fixtures, which holds none) and the mutant table |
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

It runs `lint`, `test`, `elab`, `formal`, `mutants-ci` and `coverage` in that order and stops at the first failure. `.ci/run` installs the Python packages and the system packages (make, g++, ccache) that are missing and then runs `make ci`, whose Verilator models compile through ccache in build/ccache; Verilator 5.052, slang, Yosys with `read_slang` and Verible must already be on PATH.

| target | what it checks |
| --- | --- |
| `lint` | Verible format and lint over rtl/, then Verilator `-Wall` and slang on every build listed in the Makefile, side by side (`LINT_JOBS`, default one per core); waivers are in rtl/lint_waivers.vlt or inline, each with its reason |
| `test` | every pytest test under dv/ except those marked `full`, in parallel (`TEST_JOBS`, default one per core), the longest first by the previous run's timing log (CPU seconds of every build and run in build/coverage/sim/cpu_times.jsonl), from random initial state with assertions on, on models built with Verilator line coverage so that `coverage` needs no second run; the top-level tests run at the layout size; tests marked xfail are known issues |
| `elab` | Yosys reads each build and fails on a latch, a combinational loop, or an undriven or multiply driven net; the whole design is read flattened at the layout size, and at the full size kn_slice is read once on its own and kn_top with the sixteen slices as black boxes; the builds run side by side |
| `mutants-ci` | the mutant rows of the units listed in dv/mutants_enabled.txt (every unit) must each be killed by their test or proved equivalent by the eqy or sby proof that their row names, `MUTANT_JOBS` (default one per core) at a time, the longest first |
| `coverage` | runs `test` unless it ran in the same make call, then reports on that run: 90% of the lines and of the branches of rtl/, without the bound checkers and the simulation models, and a hit in every bin of every cover point of the test plan; report in build/coverage/report.txt |
| `test-full` | the top-level tests marked `full` at the full size (10 ports, 16 slices of 2,048 sets), one at a time (`FULL_JOBS=1`), on a model with kn_slice as a Verilator hierarchical block; not part of CI, because the model takes more than half an hour to build |
| `mutants` | every row of dv/mutants.tsv |
| `model` | the Murphi models in model/ (not part of CI) |

The tests at each size are listed in *Knighton-LLC verification plan* (doc/verification.rst), section "Tests". At the layout size CI runs every top-level test; at the full size `make test-full` runs the smoke test of every port to every slice, the first cycle after reset, same-ID bursts over all slices, two slices on one port, 4,500 random bursts, and the read-hit, hit-mix, miss-stream and read-hit latency measurements. `TEST_JOBS` and `FULL_JOBS` set the number of pytest workers of `test` and `test-full`, `ELAB_JOBS` (default 4) the number of Yosys runs of `elab` side by side, and `FORMAL_JOBS` (default 2) the number of SymbiYosys files of `formal`.

`make format` rewrites rtl/ in the house format. A single unit's tests can be run with pytest directly, for example `pytest dv/unit/common`; set `KN_BUILD` to keep their Verilator models out of the repository.
