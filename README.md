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
| ten request ports, sixteen slices and memory ports, APB4 registers, all live in kn_top | built; the tests run at the layout size (2 ports, 2 slices); the full size is linted and elaborated, and its model builds with kn_slice compiled once; ten of the eleven full-size tests passed on the RTL before the latest area changes, and the all-feature test was stopped after three of its six phases (see known issues) |
| INCR and WRAP bursts of 1 to 4 beats, any AxSIZE, strobes, line splitting, per-ID order across slices | built and tested |
| 5-stage tag pipeline, replay queue with an order matrix and level wakes, 64 MSHRs with secondaries, write-back buffer and write tracking with read-after-evict forwarding | built and tested |
| four data banks with a registered bank command stage, read-modify-write row locks, 8-entry response FIFOs | built and tested |
| 64 partitions with way masks, capacity and stash quotas, occupancy and hit/miss counters, token-bucket regulators | built and tested |
| I/O stashing, far atomics (10 operations on 32 and 64 bits), 64 exclusive monitors per slice, set and cleared at the fill for misses | built and tested |
| SECDED on tags and data granules, error injection, error log, scrubber | built and tested |
| clean and invalidate by range, partition or all, way power-down and power-up | built and tested |

The test command is `make ci`, which `.ci/run` calls after installing what it needs (section "Running the checks"). All Python packages the requirements name were served by PyPI at the versions they give.

## Measured results

The figures come from the layout build (2 request ports, 2 slices of 256 sets), except the rows marked full size (10 request ports, 16 slices of 2,048 sets, measured on the RTL before the latest area changes, see known issues), with the memory models at 80 cycles for reads and writes and no bandwidth limit.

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

Each line is a test that fails, a target not met, a check not run or a weakness found, with its reason.

- Area: four units of the layout build are still over the 40,000 cells that one layout run can take after two rounds of reduction, so `make pnr` refuses them (`make synth UNIT=<unit> SIZE=layout`, figures in *Synthesis and layout*): kn_tagpipe (108,827 cells, 134,051 before this round), kn_mshr (67,218, was 102,434), kn_mem (53,957, was 89,135) and kn_data (225,345). kn_data is laid out as its replicated part kn_data_bank (26,526 cells and 48 macros) and kn_dist as kn_dist_port (36,126 cells, was 42,547) and kn_dist_rsp (13,977 cells and 18 macros for the read-line lane). What keeps the four over the limit: in kn_tagpipe the 128 occupancy counters of kn_repl with their adders, the exclusive monitor lines and their ranks, the SECDED and T2 forwarding of kn_tp_array and the tag copies of T3 to T6; in kn_mshr the 16-way by 64-entry pending-way lookup that the tag pipeline reads whole in T2 for its tag repair (about 36,000 of its cells: a `make synth UNIT=kn_mshr SIZE=layout` of a copy with those repair outputs tied to zero gave 31,019 cells, so returning one entry index per way and repairing one uncorrectable pending way per pass would bring the unit under the limit; that is not built); in kn_mem the write-tracking table with three line compares per entry; in kn_data the four banks, the fill merge and the line response FIFO. A version of kn_mshr that encoded the pending entry of each way and read its fields through one mux per way synthesized larger (145,950 cells, -151 ps) and was not kept.
- Layouts on the current RTL: kn_csr and kn_maint are signed off, and kn_ingress was signed off on the netlist from before its regulator configuration moved into a macro under the RAM mapping rule (39,715 to 30,957 cells after synthesis), so it needs a new run. kn_data_bank, kn_dist_port and the registered-write kn_dist_rsp are not signed off. The first kn_data_bank layout (`make pnr UNIT=kn_data_bank`, 26,526 cells and 48 macros, 3 h 40 min and 1.9 GB on a machine loaded by full-size simulations and syntheses) stopped at clock tree synthesis: hold repair reached its buffer limit after 10,481 buffers with 420 ps of hold violation left at the write data pins of the way RAM macros, which the bank command register drives directly (778 ps before repair, with 2,041 endpoints violating), and setup repair left -482 ps on `rdata_o`, from the macro outputs through the way multiplexer to the port. Such hold figures point at the clock reaching the 48 macros much later than the command register; the cause has not been analysed further. The second layout of kn_dist_rsp, on the registered-write RTL, passed clock tree synthesis with no setup violation and 2,879 hold buffers (970 hold endpoints before repair, none left) and was in detailed routing when these results were collected, so it has no sign-off. kn_dist_port has not been laid out. The first layout of kn_dist_rsp (8,525 cells with 18 macros) had stopped in global routing after hold repair added 1,770 buffers and still left 85 ps of hold violation at the write data pins of its RAM macros, which then took the arriving flit straight from the ports against the macros' 50 ps hold time; its RAM writes are now registered inside the unit, with the delivery and credit timing unchanged. kn_ingress needed a second layout: the first, with the ports timed from the ideal clock edge, stopped at clock tree synthesis after 8,855 hold buffers.
- kn_dist at the full size has not been synthesized on its own; one full-size kn_dist_port is 37,265 cells (11 macros) with 275 ps of slack at the slow corner (`make synth UNIT=kn_dist_port SIZE=full`), down from 43,983 before its reorder buffer, write tracker and splits were reduced. Its response buffers are now one 1R1W RAM per slice and lane in kn_dist_rsp, shared by the ports, because a slice sends at most one flit per cycle on a lane while a port can receive from every slice at once. The read-line RAM of a slice (40 x 521 bits) tiles nine fakeregfile_64x64 macros, and the acknowledgement RAM (40 x 72 bits, mostly the 64-bit atomic result) now tiles two, where it was 46,080 bits of flops over the 16 slices under the earlier ASAP7 mapping rule (*Synthesis and layout*, section "RAM mapping"). The read-line part alone (`make synth UNIT=kn_dist_rsp SIZE=full`) is 186,166 cells with 144 macros and meets the clock with 413 ps. It was 139,626 cells before its RAM writes were registered, and the difference is mostly the copy of each slice's write register that a pop of the row being written reads, with the enable multiplexers of both registers. The acknowledgement lane has not been synthesized at the full size.
- The occupancy and stash occupancy counters of kn_repl stay in flops: one commit can change three partitions (its allocation, its victim and a way lost to a tag error), and a RAM version needs three single-writer parts per counter, each under the macro size.
- Timing after synthesis at the slow corner: kn_data, synthesized with its hierarchy kept, meets 2.35 ns with 153 ps (`make synth UNIT=kn_data SIZE=layout`), and kn_tagpipe with 278 ps (`make synth UNIT=kn_tagpipe SIZE=layout`). kn_mshr meets it with 177 ps (`make synth UNIT=kn_mshr SIZE=layout`) and kn_mem with 206 ps (`make synth UNIT=kn_mem SIZE=layout`). Three paths between units (the T5 issue into the bank command registers, the T4 reservation into the WDB read through the merge pop, and the fill-queue retirement into the MSHR free count that T3 reads) are timed only in a kn_top synthesis, by its run with slice 0 in gates (*Synthesis and layout*, "Timing kn_top"). On the layout-size kn_top netlist of the current RTL they have 1,087.3 ps, 1,513.0 ps and 1,165.8 ps of slack (syn/hier_timing.py with the arguments of `make synth UNIT=kn_top SIZE=layout`).
- `make synth` of kn_top now stops after Yosys and times the hierarchical netlist in OpenSTA unit by unit, with the slices' units as timing models in the kn_top runs, because OpenROAD's flat link of the 117 MB full-size netlist was killed at 18 GB (*Synthesis and layout*, "Timing kn_top"). A run on an earlier state of the RTL (before the fault fixes, the data path timing change and the kn_dist response RAMs) finished Yosys in 2 h 32 min with a peak of 1.7 GB: 14.8 million cells, of them 11,014 macros (6,144 fakeram7_256x256, 4,506 fakeregfile_128x64, 364 fakeregfile_64x64), and 20.1 mm2 of cells and macros, 18.2 mm2 of it macros (`make synth`, synth_stat.txt). The timing step has run on that netlist only, with its kn_dist left out (*Synthesis and layout*, "Timing of kn_top"; about 50 minutes, at most 3.6 GB in one run): the worst path of slice 0 misses 2.35 ns by 10.4 ns, because synthesis maps each unit on its own and leaves the nets between units unbuffered, so that one AO21x1 of kn_ingress drives bit 54 of the operation into 275 inputs of kn_tagpipe. Its slice run counts 14,132 pins over the 320 ps slew limit. Layout buffers such nets, so that figure says little about the clock. Within the slew limit the worst path is that RTL's kn_tagpipe T4 decision path (-125.2 ps). On the layout-size netlist of the current RTL the whole step ran in 36 minutes (at most 3.0 GB): 1,307,657 cells, worst slack -0.8 ps, on a kn_tagpipe T4 path (dec_t4_q to entry_t4_q, depth 54) that its own flat synthesis meets with 253 ps, because the kn_top build maps its parts as separate modules. The replay path through kn_ingress that failed on the earlier RTL has 70.9 ps there. On the full-size netlist of the RTL before the latest area changes (Yosys 2 h 39 min, 2.1 GB; timing 47 min, at most 7.1 GB in one run) the design is 13,136,836 cells with 11,158 macros and 19.9 mm2, and it misses 2.35 ns: within the slew limit by 100.0 ps on the same kn_tagpipe T4 decision path (depth 56), and kn_ingress on its own by 67.6 ps from `data_ingress_bubble_req_i` into its operation output (379.8 ps inside kn_top); over all paths by 10.1 ns on the unbuffered operation bus into T1 as above. kn_dist meets the clock in kn_top with 190.7 ps. The full-size step has not run on the current RTL. The T4 decision path of kn_tagpipe is the one to pipeline or restructure next: it meets the clock only when kn_tagpipe is mapped flat. Synthesis flattens kn_slice, kn_csr, kn_dist_port and, on the current RTL, kn_dist into their parents, so they are reported from their instance paths in the kn_top runs, not timed alone. The full-size units synthesized on their own are kn_csr, kn_maint, kn_dist_port and the read-line kn_dist_rsp (*Synthesis and layout*).
- `make gls` passes for kn_csr, kn_maint, kn_ingress, kn_dist_rsp and kn_data_bank (*Synthesis and layout*, section "Gate-level check"). `make gls-top` (the top-level smoke test on the layout-size kn_top netlist) has not passed. Its one run on that netlist converted the cells to their Liberty functions in 12 minutes (6.4 GB, 3.19 million gates), and then the kernel killed its Verilator build for lack of memory at 6.3 GB, while other builds shared the machine, so the smoke test did not run. The same route passed the eleven kn_csr unit tests on the kn_csr netlist, and syn/gls_top.py passes with the RTL kn_top standing in for the netlist.
- The full-size top-level tests (`make test-full`) are not part of CI, because their model alone takes more than half an hour to build. kn_slice takes its sizes from kn_cfg_pkg, so Verilator 5.052 builds the full-size model with kn_slice as one hierarchical block, about 126 MB of C++ instead of about 350 MB. It built in 2,185 s with four compile jobs on the loaded machine (at most 0.63 GB in one process), where the flat build had taken about two and a half hours. The block is called through a generated wrapper at every change of a slice input, so the model runs more slowly than a flat one: at the layout size the hierarchical build ran the smoke test four to six times slower. Verilator also applies a bind on kn_slice to that wrapper, where kn_slice_chk samples undriven nets and fails when reset ends, so the full build binds the checker to kn_mshr (*Knighton-LLC verification plan*, section "Sizes"). The full-size results are from one run of `make test-full` (five workers) on the RTL before this round's area changes (the kn_tagpipe monitor compares, the kn_mshr record copies, the kn_mem W path, the kn_dist_port reduction, the registered kn_dist_rsp writes and the RAM mapping rule), on the loaded machine at 6 to 30 simulated cycles per second. These passed, each with its final clean of all lines, memory compare and the reference model's response checks: the smoke test of every port to every slice (40,628 cycles, 2,004 s), the first cycle after reset (37,042 cycles, 1,164 s), two slices on one port (36,390 cycles, 5,549 s), 4,500 random bursts to hot lines in every slice (41,286 cycles, 5,867 s), the unloaded read-hit latency at 13 cycles, the worst of 10 ports and 16 slices (53,540 cycles, 1,751 s), the eight-port read hits at 1.000 lines per cycle (56,990 cycles, 2,680 s), the hit mix of seven reading ports and one writing at 0.894 lines per cycle (59,214 cycles, 6,784 s), the clean-victim miss stream at 0.726 lines per cycle (125,203 cycles, 4,455 s), the dirty-victim miss stream at 0.697 lines per cycle (147,494 cycles, 10,224 s) and same-ID bursts over all slices (35,209 cycles, 1,461 s). The all-feature test was stopped (next line). The full-size tests have not run on the RTL with this round's area changes. Every full-size test ends with a clean of all lines, a walk of 32,768 ways per slice, so even the shortest simulates more than 36,000 cycles.
- The full-size variant of the all-feature random test (`test_all_features_full`, seed 21, 6,000 operations in six phases) keeps its expected-failure mark, because no run of it has finished. The one run, on the RTL named in the line above, had passed every check of its first three phases, up to cycle 151,839, after 2 h 50 min, and was stopped after 3 h 5 min to free the machine for CI. At the full size its maintenance walks and way power changes cover 32,768 ways per slice, and at that rate the six phases take about six hours on the loaded machine. The layout variant passes on seeds 11, 12 and 13. Seed 12 had failed on a partial core write to a line whose memory reads fail, which the design wrote around with OKAY because no way was an allocation candidate during a power change. *Knighton-LLC interface* allows that, so the reference model now accepts OKAY or the fill's error for any write to such a line except an atomic. The response of a write merged into a failing fill is therefore no longer checked by its BRESP alone; the later reads and the final memory compare still check its bytes.
- The faults of the third design-review table (*Design review*, "Review of the pipelined data path and the table changes") are fixed, or for the deferred monitor update seen in T5 were already met by the RTL, each with a unit test that hangs or fails on the earlier RTL. Each also has a top-level test at the ports (`test_fill_errors_mshr_full`, `test_read_hit_behind_locked_bank`, `test_merge_walk_beside_locked_row`, `test_exclusive_miss_then_hit_same_id`, `test_exclusive_write_across_retirement`). Cases 2, 4 and 5 failed at the ports on the earlier RTL and pass now. The sweeps of `test_read_hit_behind_locked_bank` and `test_exclusive_write_across_retirement` did not reproduce the response FIFO wait or the monitor lookup hole on the earlier RTL either, so they show the fixed behaviour without having shown the fault.
- Replay waits for a line or a set (a full or closed secondary list, a no-allocate MSHR, a pending set, a tracked line, an RMW lock) are still woken by events, with a window of the push cycle and the two before it; the waits for an MSHR, a write-back entry, a tracking entry and response FIFO space are levels. A level for the others needs per-entry status that the tag pipe's ports do not carry. An exclusive access of a pair with a deferred monitor set pending is woken by any MSHR retirement and may replay more than once.
- The replay queue counts an MSHR as available from its fill until it sees the retirement event, and the free count that T3 reads now includes an entry in the cycle it retires, so one entry counts twice toward the MSHR waiters for two cycles instead of one. A waiter woken on that count can replay once more, which costs a pipe slot but no correctness. Found by reading the design, not measured.
- The MSHR retirement proof assumes that ingress accepts a fill-error invalidation within 2 cycles. The slice gives it no bound (ready replays and the data unit's empty-slot requests go first), and the slice checker `kn_slice_chk` checks 16 cycles in simulation. The commit latency the proof assumes is now the slice's own (4 cycles).
- The reorder-buffer order proof is unbounded at 2 and at 4 slots, at 4 slots for bursts of one or two line requests and two IDs (with four-line bursts a 4-slot buffer holds one burst at a time).
- Mutant row 23 (kn_mem_wr `trk_wsent_q` reset value) survives its test and is proved equivalent in `make mutants-ci` by the SymbiYosys miter formal/equivalence/kn_mem_wr_wsent.sv with 4 write-back and 4 tracking entries (under two minutes). At the slice's own size (32 and 64 entries) the same miter passed once, in 26 minutes on the loaded machine, which is too long for CI, so CI checks the smaller size only.
- `make ci` takes 37 to 41 minutes, above the half hour it aims at. On a clean clone with an empty HOME (`.ci/run`, 2,443 s, while a layout shared the 8 cores): test 1,219 s (every test once, on the line coverage models, 8 workers; 347 passed), mutants-ci 834 s (30 rows, 8 at a time: 27 killed, 1 proved equivalent, 2 waived), and lint, elab, formal and the coverage report about 6 minutes together. An earlier run of the same day with three full-size simulations and three syntheses beside it took 2,239 s. The test step is most of it, and the top-level tests with their final memory compares are most of that. In that run every one of the 41 cover points of the test plan had every bin hit, and Verilator counted 96.2% of the lines and 96.8% of the branches of rtl/. The count now includes kn_asap7_ram_pkg, whose shape functions run only at elaboration and so show 0 of 106 lines.
- A deferred exclusive monitor set, applied when its MSHR retires, borrows the T2 monitor compares of that cycle, so the operation then in T2 loses its lookup and replays from T3 if it would update a monitor or is an exclusive write. This costs a pipe slot on such rare cycles. Sets of different pairs may therefore reach the monitors in another order than before, which changes only which monitor counts as least recently set once all 64 are in use; *Knighton-LLC interface* does not fix that order.
- In the all-feature test the wait for a way power change to settle polls STATUS with no bound, and a maintenance command may be polled 2,000,000 times. The testbench's cycle watchdog counts every APB access as progress, so a hung power change or maintenance command would not be caught by the watchdog, and such a run would go on until it is stopped. Found by reading the testbench.
- A double-bit tag error in a way that is not pending can be reported by more than one lookup before the way reads as invalid. *Knighton-LLC interface* allows this.
- A pending way repaired from its MSHR after an uncorrectable tag error is always written back dirty, so a read miss with no merged write costs one unneeded write-back. The data stays correct.
- The line address that data error records carry rides with every data operation through the bank queues and the access and read stages. Only its tag bits are held there now, because the set bits equal the operation's set, which saved 272 flops and 1,074 cells at the layout size (`make synth UNIT=kn_data SIZE=layout`). The tag bits still take 34 registers of 34 bits at that size, 1,156 flops.

## Layout

| folder | contents |
| --- | --- |
| rtl/ | the RTL, one module per file, with .f file lists for each build (rtl/kn_top.f for simulation, rtl/kn_top_asap7.f for ASAP7), read after rtl/kn_cfg_full.f or rtl/kn_cfg_layout.f, which set the size of kn_slice |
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
| `test` | every pytest test under dv/ except those marked `full`, in parallel (`TEST_JOBS`, default `auto`), from random initial state with assertions on, on models built with Verilator line coverage so that `coverage` needs no second run; the top-level tests run at the layout size; tests marked xfail are known issues |
| `elab` | Yosys reads each build and fails on a latch, a combinational loop, or an undriven or multiply driven net; the whole design is read flattened at the layout size, and at the full size kn_slice is read once on its own and kn_top with the sixteen slices as black boxes; the builds run side by side |
| `mutants-ci` | the mutant rows of the units listed in dv/mutants_enabled.txt (every unit) must each be killed by their test or proved equivalent by the eqy or sby proof that their row names, `MUTANT_JOBS` (default 8) at a time |
| `coverage` | runs `test` unless it ran in the same make call, then reports on that run: 90% of the lines and of the branches of rtl/, without the bound checkers and the simulation models, and a hit in every bin of every cover point of the test plan; report in build/coverage/report.txt |
| `test-full` | the top-level tests marked `full` at the full size (10 ports, 16 slices of 2,048 sets), one at a time (`FULL_JOBS=1`), on a model with kn_slice as a Verilator hierarchical block; not part of CI, because the model takes more than half an hour to build |
| `mutants` | every row of dv/mutants.tsv |
| `model` | the Murphi models in model/ (not part of CI) |

The tests at each size are listed in *Knighton-LLC verification plan* (doc/verification.rst), section "Sizes". At the layout size CI runs every top-level test; at the full size `make test-full` runs the smoke test of every port to every slice, the first cycle after reset, same-ID bursts over all slices, two slices on one port, 4,500 random bursts, and the read-hit, hit-mix, miss-stream and read-hit latency measurements. `TEST_JOBS` and `FULL_JOBS` set the number of pytest workers of `test` and `test-full`, `ELAB_JOBS` (default 4) the number of Yosys runs of `elab` side by side, and `FORMAL_JOBS` (default 2) the number of SymbiYosys files of `formal`.

`make format` rewrites rtl/ in the house format. A single unit's tests can be run with pytest directly, for example `pytest dv/unit/common`; set `KN_BUILD` to keep their Verilator models out of the repository.
