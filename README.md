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

The specification is in doc/: *Knighton-LLC interface* (doc/interface.rst) gives everything seen at the ports and registers, *Knighton-LLC microarchitecture* (doc/architecture.rst) the design, *Knighton-LLC design review* (doc/design_review.rst) the review findings and their fixes, *Protocol models* (doc/protocol_models.rst) the Murphi models, *Knighton-LLC formal proofs* (doc/formal.rst) the SymbiYosys proofs, *Knighton-LLC verification plan* (doc/verification.rst) the test plan and *Synthesis and layout* (doc/physical.rst) the synthesis and layout flow. The register header for software is sw/kn_llc_regs.h.

## Features

| feature | state |
| --- | --- |
| ten request ports, sixteen slices and memory ports, APB4 registers, all live in kn_top | built. CI runs the tests at the layout size (2 ports, 2 slices) and lints and elaborates the full size, whose model builds with kn_slice compiled once. The eleven full-size tests pass on the current RTL (`make test-full`, commits 3314c15 and 3862769). |
| INCR and WRAP bursts of 1 to 4 beats, any AxSIZE, strobes, line splitting, per-ID order across slices | built and tested |
| 5-stage tag pipeline, replay queue with an order matrix, level wakes, a 1,024-cycle backstop and an age limit on its pick, 64 MSHRs with secondaries, write-back buffer and write tracking with read-after-evict forwarding | built and tested |
| four data banks with a registered bank command stage and a bank row register, read-modify-write row locks, 8-entry response FIFOs | built and tested |
| 64 partitions with way masks, capacity and stash quotas, occupancy and hit/miss counters, token-bucket regulators | built and tested |
| I/O stashing, far atomics (10 operations on 32 and 64 bits), 64 exclusive monitors per slice, set and cleared at the fill for misses | built and tested |
| SECDED on tags and data granules, error injection, error log, scrubber | built and tested |
| clean and invalidate by range, partition or all, way power-down and power-up | built and tested |

The test command is `make ci`, which `.ci/run` calls after installing what it needs (section "Running the checks"). All Python packages the requirements name were served by PyPI at the versions they give.

## Measured results

The layout-size figures (2 request ports, 2 slices of 256 sets) come from `make test` in the `.ci/run` of commit 3862769, whose RTL is the current one, and the MSHR reuse period from its unit test run alone on the current RTL. The full-size figures (10 request ports, 16 slices of 2,048 sets) come from `make test-full` on commit 3314c15, whose design RTL is the current one. Its checkers differ from the current ones only in when `kn_chk_reset` turns the checks on before the first reset. The memory models answer reads and writes in 80 cycles with no bandwidth limit unless a row says otherwise.

| figure | target | measured | make target, commit |
| --- | --- | --- | --- |
| read-hit throughput, one slice, 20,000 cycles | >= 0.95 lines/cycle | 1.000 | `make test`, 3862769 (test_read_hits) |
| 2:1 read:write hit mix, strobed writes | >= 0.85 lines/cycle | 0.905 | `make test`, 3862769 (test_hit_mix_strobed) |
| one port, full-line writes | 0.5 lines/cycle | 0.500 | `make test`, 3862769 (test_full_line_write_stream) |
| streaming misses, clean victims | >= 0.70 lines/cycle | 0.718 | `make test`, 3862769 (test_miss_stream_clean) |
| streaming misses, clean victims, hits mixed in | >= 0.70 lines/cycle | 0.708 | `make test`, 3862769 (test_miss_stream_clean_with_hits) |
| streaming misses, dirty victims | >= 0.50 lines/cycle | 0.695 | `make test`, 3862769 (test_miss_stream_dirty) |
| unloaded read-hit latency, AR handshake to first R beat | <= 14 cycles | 14 | `make test`, 3862769 (test_hit_latency) |
| dirty evictions in flight, one slice, memory holding W and then B for 500 cycles | >= 32 | 32 with W held, 64 with B held | `make test`, 3862769 (test_dirty_evictions_in_flight) |
| misses in flight, one slice, memory reads at 400 cycles | 64 | 64 | `make test`, 3862769 (test_misses_in_flight) |
| read-hit throughput, full size, eight core ports into one slice, 20,000 cycles | >= 0.95 lines/cycle | 1.000 | `make test-full`, 3314c15 (test_read_hits_full) |
| 2:1 read:write hit mix, full size, seven reading core ports and one writing | >= 0.85 lines/cycle | 0.901 | `make test-full`, 3314c15 (test_hit_mix_strobed_full) |
| streaming misses, clean victims, full size | >= 0.70 lines/cycle | 0.726 | `make test-full`, 3314c15 (test_miss_stream_clean_full) |
| streaming misses, dirty victims, full size | >= 0.50 lines/cycle | 0.697 | `make test-full`, 3314c15 (test_miss_stream_dirty_full) |
| unloaded read-hit latency, full size, worst of 10 ports and 16 slices | <= 14 cycles | 14 | `make test-full`, 3314c15 (test_hit_latency_full) |
| partition isolation, hit-rate drop | <= 2 points | 0.0 | `make test`, 3862769 (test_partition_isolation) |
| MSHR reuse period at full load, unit test | <= 91 cycles | 90 | `make test` selection run alone, 5816393 (test_mshr_mem[test_reuse_period]) |

## Layout blocks

The layout build (2 request ports, 2 slices of 256 sets) is laid out as 25 blocks, each a module of the design under the 40,000-cell limit of one run (*Synthesis and layout*, "Layout blocks"). Cells (macros included) and synthesis slack, the worst at the slow corner, come from `make synth UNIT=<block> SIZE=layout`, and the layout columns from `make pnr UNIT=<block>`, each on the commit named in its cell. A block signed off on a commit whose RTL of that block is unchanged in the current tree is signed off on the current RTL. The blocks of kn_tagpipe, kn_data, kn_mem and kn_dist route on M2 to M5 under a power grid of their own, so that their parent can read them as macros (*Synthesis and layout*, "Hierarchical layout"), and such a block marked M2-M7 was routed before that rule and must be laid out again before its parent can use it. kn_csr, kn_maint, kn_ingress and the parts of kn_mshr have no parent that is laid out, so they route on M2 to M7. A layout marked "common budgets" was made before its parent's port budgets were measured (*Synthesis and layout*, "Constraints").

| block | holds | cells (macros) | synthesis slack (ps) | layout | setup WC / BC (ps) | hold WC / BC (ps) | unrouted, DRC | layout time, peak memory |
| --- | --- | --- | --- | --- | --- | --- | --- | --- |
| `kn_csr` | `kn_csr_apb`, `kn_csr_regs`, `kn_csr_err_log`, `kn_csr_part` | 7,951 (2) | 692.4 (2014998) | signed off, 2014998, M2-M7 | 339.8 / 814.3 | 21.7 / 20.0 | 0, 0 | 61 min, 3.8 GB |
| `kn_maint` | the whole unit | 4,188 (0) | 813.2 (ebeea57) | signed off, ebeea57, M2-M7 | 575.9 / 895.0 | 29.1 / 27.3 | 0, 0 | 30 min, 2.9 GB |
| `kn_ingress` | `kn_ingress_port`, `kn_wdb`, `kn_regulator` | 30,467 (10) | 264.1 (1022701) | signed off, 1022701, M2-M7 | 15.6 / 489.2 | 42.6 / 25.3 | 0, 0 | 2 h 2 min, 12.5 GB |
| `kn_mshr_cam` | part of `kn_mshr`: line CAM, T2 lookups, repair lookup and hold | 30,391 (1) | 149.9 (3c0f9e9) | not run | | | | |
| `kn_mshr_issue` | part of `kn_mshr`: entry state, memory issue, retirement | 6,056 (6) | 1,138.2 (3c0f9e9) | signed off, 8100042 | 808.9 / 1,241.8 | 26.0 / 17.8 | 0, 0 | 27 min, 3.8 GB |
| `kn_mshr_list` | part of `kn_mshr`: secondary lists | 3,213 (6) | 1,077.2 (3c0f9e9) | signed off, 8100042 | 782.5 / 1,242.6 | 30.8 / 20.9 | 0, 0 | 15 min, 3.1 GB |
| `kn_tp_array` | part of `kn_tagpipe`: `kn_tag_ram` with the tag copies, T1 and T2, way-off register | 25,270 (34) | 606.8 (f32cfd4) | signed off, 3f541a6 | 105.0 / 455.7 | 51.8 / 15.5 | 0, 0 | 1 h 42 min, 18.1 GB |
| `kn_tp_commit` | part of `kn_tagpipe`: T4 commit and T5 issue | 1,500 (0) | 918.6 (0596c0b) | not run on the current RTL | | | | |
| `kn_tp_errors` | part of `kn_tagpipe`: tag error events | 2,310 (0) | 799.9 (0596c0b) | signed off, 6573b7c, M2-M7, common budgets | 547.8 / 764.6 | 13.0 / 18.1 | 0, 0 | 18 min, 2.6 GB |
| `kn_replay_q` | part of `kn_tagpipe`: replay queue | 10,873 (0) | 776.4 (0596c0b) | signed off, 05765c7, M2-M7, common budgets | 313.9 / 649.6 | 33.6 / 22.7 | 0, 0 | 35 min, 5.8 GB |
| `kn_atomic` | part of `kn_tagpipe`: exclusive monitors and their T3 match register | 29,775 (0) | 408.1 (0596c0b) | not run | | | | |
| `kn_repl` | part of `kn_tagpipe`: partition table, counters, stash quotas and victim choice | 37,428 (5) | 60.5 (916c803) | not run | | | | |
| `kn_mem_wb` | part of `kn_mem`: write-back data entries, data RAM, W beat, forward copies | 5,997 (9) | 786.0 (3c0f9e9) | signed off, 8100042, M2-M7, pins on two layers per edge | 670.1 / 1,200.5 | 26.0 / 3.3 | 0, 0 | 23 min, 4.6 GB |
| `kn_mem_trk` | part of `kn_mem`: write tracking, issue and read-port pick, AW queue with RAM copies, B | 29,863 (2) | 204.2 (3c0f9e9) | not run | | | | |
| `kn_mem_stat` | part of `kn_mem`: byte counters | 2,678 (2) | 1,321.9 (8704374) | signed off, f82987d | 1,006.5 / 1,453.4 | 3.3 / 14.8 | 0, 0 | 56 min, 3.6 GB |
| `kn_data_bank` | part of `kn_data`: one bank with its queue, command register and row register | 27,128 (48) | 609.1 (3c0f9e9) | not signed off: stopped in global routing with congestion iterations | not reached | not reached | | |
| `kn_data_issue` | part of `kn_data`: bank issue | 2,600 (0) | 84.8 (3f541a6, the synthesis of `make gls`) | not run on the current RTL | | | | |
| `kn_data_port` | part of `kn_data`: bank commands, `kn_data_row_enc` | 16,779 (0) | 507.9 (0596c0b) | signed off, e506c1c | 134.6 / 498.5 | 44.6 / 32.7 | 0, 0 | 47 min, 10.3 GB |
| `kn_data_read` | part of `kn_data`: read stage, `kn_data_row_dec` | 11,151 (0) | 51.9 (0596c0b) | signed off, 8100042, pins on two layers per edge, budgets of that commit | 50.6 / 677.0 | 29.6 / 21.3 | 0, 0 | 30 min, 8.5 GB |
| `kn_data_rsp` | part of `kn_data`: both `kn_rsp_fifo` | 33,590 (0) | 786.2 (8704374) | not run | | | | |
| `kn_fill_merge` | part of `kn_data`: fill merge with its `kn_amo_alu` | 31,406 (0) | 456.0 (8704374) | not run | | | | |
| `kn_dist_port` | part of `kn_dist`, core port: `kn_dist_rd_split`, `kn_dist_wr_split`, `kn_rob`, `kn_wr_tracker` | 36,358 (11) | 499.7 (3c0f9e9) | not run with the current floorplan | | | | |
| `kn_dist_port_io` | part of `kn_dist`: I/O port, the same modules | 37,051 (11) | 480.6 (3c0f9e9) | not run | | | | |
| `kn_dist_rsp` | part of `kn_dist`: read-line lane | 13,977 (18) | 827.7 (8704374) | signed off, c4c6df4, M2-M7 | 585.7 / 1,121.2 | 6.1 / 1.4 | 0, 0 | 4 h 18 min, 10.3 GB |
| `kn_dist_rsp_ack` | part of `kn_dist`: acknowledgement lane | 8,051 (0) | 1,023.3 (8704374) | signed off, 29c3f44, M2-M7 | 647.2 / 1,176.3 | 3.1 / 8.8 | 0, 0 | 1 h 48 min, 4.5 GB |

The parents hold logic of their own around their blocks (*Synthesis and layout*, "Layout blocks"). `make pnr UNIT=<parent>` lays a parent out with its signed-off blocks as macros (the flow's `BLOCKS`). No parent has been laid out on the current RTL. kn_slice and kn_top are not laid out as parents, because the platform's power grids leave no layer for a third level.

## Known issues

Each line is a test that fails, a target not met, a check not run or a weakness found, with its reason. Figures name the make target and the commit that measured them, and the details are in *Synthesis and layout* (doc/physical.rst), *Knighton-LLC verification plan* (doc/verification.rst) and *Knighton-LLC design review* (doc/design_review.rst).

Timing and synthesis
- The full-size `make synth` and its `make synth-buffered` have not been run on the current RTL, because together they take about four hours here. On commit 96c09ec, the last run, every path within the slew limit met, but after buffering the way power-down path missed by 80.7 ps and the kn_rob start path by 83.0 ps. Neither path is in the current RTL, and at the layout size every path of the current RTL meets 2.35 ns before buffering and after it (`make synth UNIT=kn_top SIZE=layout`, 3314c15, *Synthesis and layout*, "Timing of kn_top"), but no full-size figure of the current RTL exists.
- Each block alone meets 2.35 ns at the layout size with the unit SDC (`make synth UNIT=<block> SIZE=layout`, commits in "Layout blocks"). The slack of kn_repl's and kn_tagpipe's paths from input to output moves by about 150 ps either way with how ABC maps unrelated logic of the unit.

Layout
- Of the 25 layout blocks (table above), 14 are signed off on their current RTL. kn_tp_errors, kn_replay_q and kn_data_read were laid out under older port budgets than their parent's current table, and kn_tp_errors, kn_replay_q, kn_mem_wb, kn_dist_rsp and kn_dist_rsp_ack on M2 to M7, so these must be laid out again before their parents can read them. kn_tp_commit and kn_data_issue were laid out on RTL that has changed since (commits 714789e and 8100042). kn_data_bank was stopped in global routing with congestion on M2 to M5 (*Synthesis and layout*, "Clock tree of kn_data_bank"), and kn_dist_port has not been laid out with its current floorplan. kn_mshr_cam, kn_atomic, kn_repl, kn_mem_trk, kn_data_rsp, kn_fill_merge and kn_dist_port_io have not been laid out.
- A layout spends most of its time in detailed routing, whose time here is set by the load of the shared machine, and router memory grows with the routed die area (*Synthesis and layout*, "Run time of a layout"). Pins stay on M4 and M5, because in kn_data_port two M2 pins beside `clk_i` kept a metal spacing violation through 60 router passes, so the pin-bound dies stay about three times larger than pins on two layers per edge would give.
- No parent has been laid out on the current RTL (`make pnr UNIT=<parent>`). `make pnr UNIT=kn_dist` stops at once, because kn_dist_port_io and kn_dist_rsp_ack are parameter variants of one module and need module names of their own. kn_slice and kn_top are not laid out as parents, because the platform's power grids leave no layer for a third level.
- A block's port delays are referenced to the clock at the first register clock pin that the SDC finds, which in kn_mshr_issue is a RAM macro (84 ps of clock latency) rather than a flop. The hold of a macro's write data pins (50 ps) against the 30 ps minimum input delay is the closest hold path of kn_mshr_list, kn_mshr_issue and kn_mem_wb, and the hold repair aims 20 ps above zero (`HOLD_SLACK_MARGIN`) to keep it after routing.
- Block port budgets measured in the parent (`make port-budgets UNIT=<parent>`, *Synthesis and layout*, "Constraints") cover kn_data and kn_tagpipe. A port whose path runs through logic of another block keeps the common 705 ps, because that block's own build does not hold its logic to the time measured in the parent. The bank commands from kn_data_issue through kn_data_port into kn_data_bank are therefore timed whole only in the kn_data and kn_top syntheses and the parent's layout, where they arrive far later than the 705 ps that the blocks' own builds assume. Any edit of syn/constraint.sdc sends every unit back to synthesis, because the flow ties synthesis to the SDC.
- `make gls-top` has not run on the current RTL, because it takes about four hours here. It passed on commit 96c09ec in 3 h 52 min from a clean clone, with at most 5.1 GB in one process. `make gls` passes on all 25 blocks of the current RTL (commit 3f541a6, *Synthesis and layout*, "Gate-level check").

Verification
- `.ci/run` has not been timed on two cores since commit 923dca8, when its 390 tests passed in 3,774 s (63 min) under `taskset -c 0,1` with an empty HOME while the other six cores carried other runs, inside the 100-minute limit. On the current RTL it passed on commit 3862769 in 47 min 47 s on eight cores that also carried a layout, the full-size tests and the layout-size synthesis of kn_top (*Knighton-LLC verification plan*, "Status").
- The full-size tests (`make test-full`) take hours and stay out of CI, because each ends with a clean of all lines, a walk of 32,768 ways per slice (*Knighton-LLC verification plan*, "Sizes"). On commit 3314c15 ten of the eleven passed in 1 h 47 min with `FULL_JOBS=4`. `test_all_features_full` stopped there at time 0 on a checker that the Verilator hierarchical block of kn_slice had turned on before the first reset, and it passed on commit 3862769, which turns the checks on only at a clock edge inside reset. The other ten were not run again on that commit.
- `make model` passes on the current models, but the kn_tagpipe model stays within its 300 s limit only with a core of its own (*Protocol models*).
- The replay pick has an age limit: a ready entry that has been passed over 16 times goes ahead of younger ones, so it leaves by the 24th pop after it became ready, which the replay proof shows for any ingress behaviour. The interface gives no bound on how long ingress may leave a replay offer untaken for the empty slots that kn_data asks for, so the checkers' 32-cycle allowance after a wake (`a_backstop_bounded`, `a_level_wake_bounded`) is a simulation check and not proved. A wait that is legitimately longer than 1,024 cycles replays once per 1,024 cycles.
- The repair hold of kn_mshr is checked in simulation, not proved, because the MSHR proof names no uncorrectable way. A hold is released only by the repair write of a record read from the entry's current allocation (`kn_mshr_chk.a_hold_release_same_allocation`, `test_mshr_mem[test_repair_hold_reallocated]`), and `test_mshr_mem[test_repair_hold_second_pass_no_write]` checks that a second repair pass that writes nothing does not hold the entry for ever. In one rare case the operation that would repair the way waits behind an older operation of its line that waits for this MSHR, and progress then rests on the 1,024-cycle backstop. Removing that case needs a new wake event from kn_mshr into the replay queue or an injected repair operation, and is left for a later version.
- A way lost to an uncorrectable tag is taken off the counters by a copy of its valid, stash and partition bits under a code of its own. ECC_INJECT cannot reach that copy, so no test places an error in it, and the case of both codewords of one entry uncorrectable (four flipped bits) is untested. In that case no counter is lowered, and the partition counts one line too many until the next reset.
- The MSHR retirement bound that `kn_mshr_chk` asserts (469 cycles after the fill handshake with 64 entries) allows 4 cycles for each pop of a secondary list. Nothing asserts that allowance: a pop waits for a response FIFO entry, and that FIFO drains only as fast as the response network lets the traffic of other slices to the same port through. The bound was found to rest on it by reading, and no test places a case that exceeds it.
- A pending tag that turns uncorrectable with no lookup of its set before its MSHR retires is invalidated by the next lookup, and the writes merged into that line are lost. Closing it needs a tag check at every fill or retirement, which costs a pick slot each. No test places this case.
- Ten findings of *Knighton-LLC design review* have no test of their own (state "no test" there). All ten were found by reading and judged not to be faults.
- `test_partition_isolation` measured a hit rate of 1.000 both alone and beside the stream (`make test`, 3862769), so its 2-point limit is not approached.
- No directed top-level test makes a later exclusive write of another port to the same line go first. That order is allowed by *Knighton-LLC interface*, and the reference model's handling of it is checked by its own self-test.
- The top-level tests `test_read_hit_behind_locked_bank` and `test_exclusive_write_across_retirement` are not known to catch a fault at the ports. The first did not fail on the RTL without the fix of its case, and the second covers a case that is not a fault (*Knighton-LLC design review*, "Review of the pipelined data path and the table changes", cases 3 and 7). Both check the behaviour that *Knighton-LLC interface* requires.
- Mutant row 23 (kn_mem_trk `trk_wsent_q` reset value) survives its test and is proved equivalent in `make mutants-ci` by a SymbiYosys miter with 4 write-back and 4 tracking entries. At the slice's own size (32 and 64 entries) the miter passed on commit 124efb1 in 7 min 44 s, too long for CI. Rows 8 and 9 are waived with their reasons in dv/mutants.tsv.
- The partition ledger follows the random and all-feature tests only on traffic of its own (partitions 6 to 9 on sets that nothing else reaches, `test_random_ledger_layout` and `test_all_features_ledger_layout[14]`). The other seeds keep every line in one home partition and never compare the counters with it. Its traffic waits 64 cycles after a response before the next request to the same set, because *Knighton-LLC interface* ("Victims") gives no bound on how long a fetched line stays pending, and so out of the victim candidates, and leaves the victim choice in its set free meanwhile (*Knighton-LLC verification plan*, "Partition accounting").
- In the all-feature seeds 11 to 13 the stash quota changes of partitions 0 to 3 are not passed to the quota checker, so the stash occupancy of those partitions is never compared with a ceiling there. Only the ledger's partitions 6 to 9 are checked against every stash quota they had.
- The status poll budgets of the top-level tests (dv/top/budget.py, twice the time the interface rules give) count the walk's turns with the scrubber but not ECC corrections. With SLOTS 1, the scrubber at full rate and ECC corrections waiting, a walk gets one pick in 64 cycles, which uses the whole margin, so a test that combines the three could fail its poll without a fault.
- The reorder-buffer order proof is unbounded at 2 and at 4 slots, at 4 slots for bursts of one or two line requests and two IDs. It checks order only: a burst that is never passed the head is caught by the invariants of the 4-slot task, not by the 2-slot task.

Behaviour that *Knighton-LLC interface* allows, and costs
- A filled MSHR whose retirement waits behind another retirement of the same cycle is counted by neither the replay queue nor the free count until it retires, so its waiter can wake a cycle late.
- A deferred exclusive monitor set borrows the T2 monitor compares of its cycle, so the operation then in T2 replays if it needs a monitor, and the least recently set monitor can differ once all 64 are in use.
- A double-bit tag error in a way that is not pending can be reported by more than one lookup before the way reads as invalid.
- A pending way repaired from its MSHR after an uncorrectable tag error is always written back dirty, so a read miss with no merged write costs one unneeded write-back.
- The line address of data error records rides with every data operation through the bank queues and stages, and its tag bits alone take 1,156 flops at the layout size.
- The occupancy and stash occupancy counters of kn_repl stay in flops, because one commit can change three partitions and a RAM version needs three single-writer parts per counter.
- A stash hit is charged to the stash quota of the line's partition, so kn_repl keeps the 64 stash quotas of a slice in flops and compares every partition's stash occupancy with its quota in T3. That costs kn_repl about 11,700 cells at the layout size (`make synth UNIT=kn_repl SIZE=layout`: 36,853 cells on commit c225c0b, 25,109 on commit 8704374 with the stash quotas in the partition RAM). A stash in flight during a partition table write may be decided with either stash quota.
- The bank read row is registered in kn_data_bank and checked a cycle later, so the unloaded read hit takes 14 cycles, the limit, with no cycle to spare (`test_hit_latency`).
- A memory write error is queued one cycle after its B, because kn_mem_trk reads the line from a RAM copy, so while the write-error queue is full BREADY returns one cycle later than it would with the line in flops.
- A read burst that becomes eligible when its last line request gets its slot, and a burst answered at the port, wait one cycle for the reorder buffer's arbiter when no other burst is waiting, because the reorder buffer starts bursts from registered candidates.
- A maintenance or power-down walk and the scrubber take turns for the one output register of kn_maint, so with the scrubber offering a step for every pick slot a walk gets half of the slots that INTERNAL_SHARE allows.
- Each tag way word holds 13 more bits for the copy of the entry's valid, stash and partition under its own code (63 bits at the layout size, 60 at the full size), which still fit the 128 x 64 fakeregfile macros of the tag RAMs.
- A way stays visible to tag lookups for one cycle after its data RAMs are deselected, because the tag RAMs are gated one cycle after kn_maint. The flush has left no valid tag in the way by then (*Knighton-LLC microarchitecture*, way power-down).

## Repository layout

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
| `lint` | Verible format and lint over rtl/, then Verilator `-Wall` and slang on every build listed in the Makefile, side by side (`LINT_JOBS`, default one per core). Waivers are in rtl/lint_waivers.vlt, in rtl/lint_waivers_checkers.vlt for the builds with bound checkers, or inline, each with its reason. A shipped build with checkers is also linted by Verilator without them and their waivers, so that a synchronous use of the reset in the design fails. |
| `test` | every pytest test under dv/ except those marked `full`, in parallel (`TEST_JOBS`, default one per core), the longest first by the previous run's timing log (CPU seconds of every build and run in build/coverage/sim/cpu_times.jsonl), from random initial state with assertions on, on models built with Verilator line coverage so that `coverage` needs no second run. The top-level tests run at the layout size, and a test marked xfail is a known issue. |
| `elab` | Yosys reads each build, side by side, and fails on a latch, a combinational loop, or an undriven or multiply driven net. The whole design is read flattened at the layout size, and at the full size kn_slice is read once on its own and kn_top with the sixteen slices as black boxes. |
| `mutants-ci` | the mutant rows of the units listed in dv/mutants_enabled.txt (every unit) must each be killed by their test or proved equivalent by the eqy or sby proof that their row names, `MUTANT_JOBS` (default one per core) at a time, the longest first |
| `coverage` | runs `test` unless it ran in the same make call, then reports on that run: 90% of the lines and of the branches of rtl/, without the bound checkers and the simulation models, and a hit in every bin of every cover point of the test plan, with the report in build/coverage/report.txt |
| `test-full` | the top-level tests marked `full` at the full size (10 ports, 16 slices of 2,048 sets), one at a time (`FULL_JOBS=1`), on a model with kn_slice as a Verilator hierarchical block. It is not part of CI, because the model takes more than half an hour to build. |
| `mutants` | every row of dv/mutants.tsv |
| `model` | the Murphi models in model/ (not part of CI) |
| `synth` | full-size synthesis of kn_top on ASAP7, mapped unit by unit, timed per unit and as a whole (syn/hier_timing.py), then `synth-buffered`. `UNIT=` and `SIZE=layout` synthesize one unit or block. It needs the OpenROAD flow scripts in `FLOW_HOME`. |
| `synth-buffered` | the paths between the units of slice 0 and between the parts of kn_dist, with the nets buffered by OpenROAD before placement |
| `pnr` | layout and sign-off of one block (`UNIT=`) or of every block in turn |
| `gls` | every block's layout-size netlist in Icarus from X through reset: every control output known |
| `gls-top` | the top-level smoke test on the layout-size kn_top netlist in Verilator |

The tests at each size are listed in *Knighton-LLC verification plan* (doc/verification.rst), section "Tests". At the layout size CI runs every top-level test. At the full size `make test-full` runs the smoke test of every port to every slice, the first cycle after reset, same-ID bursts over all slices, two slices on one port, 4,500 random bursts, the all-feature test, and the read-hit, hit-mix, miss-stream and read-hit latency measurements. `TEST_JOBS` and `FULL_JOBS` set the number of pytest workers of `test` and `test-full`, `ELAB_JOBS` (default 4) the number of Yosys runs of `elab` side by side, and `FORMAL_JOBS` (default 2) the number of SymbiYosys files of `formal`.

`make format` rewrites rtl/ in the house format. A single unit's tests can be run with pytest directly, for example `pytest dv/unit/common`. Setting `KN_BUILD` keeps their Verilator models out of the repository.
