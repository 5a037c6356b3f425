==========================
Knighton-LLC design review
==========================

The plan was reviewed before design work by reviewers who had no part in it and worked only from the requirements and the plan. They walked concrete cases through it, recomputed its budgets, and reported only faults they could demonstrate. Every finding of the two reviews was fixed in the plan, and no requirement was relaxed. The fixes are described in *Knighton-LLC microarchitecture* and their visible effects in *Knighton-LLC interface*. None of the tests in the last column had been written when the plan was fixed. Later reviews of the RTL and the findings of design work use the same tables.

The state column says whether a finding is fixed, open (with the reason) or not a fault, and "no test" where no test places the case. The last column names each covering test by its pytest name, the unit tests in the form ``test_<file>[<case>]``, and *Knighton-LLC verification plan*, section "Tests", gives what each test checks, its size and the target that runs it. The result of every named test in the CI run is in *Knighton-LLC verification plan*, section "Tests", and the figures of the performance tests are in its section "Performance". None of the named tests is marked as an expected failure.

First review
============

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 24 12 20

   * - #
     - failing case
     - severity
     - fix
     - state
     - covering test or run
   * - 1
     - Two misses to the same line arrive one cycle apart. The younger one looks up the MSHR table in T2 before the older one has allocated in T4, so both allocate and the line ends up in two ways. Write-back, RMW-lock and replay-queue lookups have the same gap.
     - data corruption
     - T3 corrects every T2 lookup by comparing line and set with the operations in T4 and T5.
     - fixed
     - ``test_tagpipe[pairs_same_line_and_set]`` (every same-line and same-set pair of reads, writes, atomics and stashes at distances 1 to 5, each commit checked against the unit reference model); the pipeline Murphi model of ``make model`` (*Protocol models*)
   * - 2
     - A secondary decided in T3 while its MSHR's fill merge is ending is appended in T4 after the walk has passed. It is never answered, its ROB slot never fills and its ARID hangs.
     - hang
     - The append uses the entry state of its own cycle, and the merge takes a same-cycle append before it closes the list.
     - fixed
     - ``test_mshr_mem[test_secondary_at_fill]`` (a third requester swept over 20 offsets across the fill, every response checked against the reference); the ``mshr`` retire proof of ``make formal``, within its stated assumptions (*Knighton-LLC formal proofs*)
   * - 3
     - A partial write hits dirty line X in way w, and the next miss in the set evicts w (one-way mask). The victim read falls between the RMW read and write, so memory gets X without the write and the write lands in the new line.
     - data corruption
     - The RMW locks its row (set and way), and any access to the row waits in the bank until the RMW write is done.
     - fixed
     - ``test_rmw_then_evict`` (one-way partition, partial write hit to a dirty line, then an evicting miss at spacings 0 to 5, checked by the model and the final memory compare); ``test_data[test_rmw_lock_victim]``
   * - 4
     - Exclusive writes to one line from two ports on consecutive cycles. The second checks its monitor in T3 before the first clears it in T4, so both get EXOKAY.
     - protocol violation
     - The T4 monitor clear is forwarded into the T3 check.
     - fixed
     - ``test_exclusive_race`` (exactly one EXOKAY at spacings 0 to 5); ``test_tagpipe[exclusive_two_ports]``
   * - 5
     - A read miss matches write-back entry e for forwarding in the cycle that e's W is accepted. The entry is freed and refilled by the next eviction, and the read copies the wrong line.
     - data corruption
     - An entry matched for forwarding stays pinned until the copy is done.
     - fixed
     - ``test_mshr_mem[test_forward_during_w]`` (asserts that a forward met its entry's W in the same cycle, random W backpressure); ``test_read_of_evicted_line_during_w``
   * - 6
     - A partition throttled by its token bucket fills all 64 MSHRs with misses waiting for tokens. Other misses replay, the full replay queue closes ingress, and the hits of every partition stop.
     - hang, isolation loss
     - Tokens are taken when a miss commits, and ingress picks no request of a partition whose balance is not positive.
     - fixed
     - ``test_regulator_isolation`` (committed misses within BURST + RATE x T / 256 + 16, and the other partition served at least 90% of its offered hits); ``test_regulator_throttles_beside_hits`` (the miss bound only); ``test_ingress[test_regulator]``
   * - 7
     - Two partial write-arounds to line A, the second held behind the first's B. A read of A forwards from the second entry, whose other bytes were never written.
     - data corruption
     - Forward only from the youngest entry and only when it holds the whole line with every strobe set, otherwise wait for every B and read memory.
     - fixed
     - ``test_partial_writearound_read``; ``test_evicted_uncorrectable_granule``; ``test_mshr_mem[test_write_arounds_then_read]`` (the read is issued after the last B and never forwards)
   * - 8
     - A fill returns SLVERR with eight secondaries and a ninth request replayed on the line. The MSHR's invalidation is replayed behind that request, which waits for the MSHR, which waits for the invalidation.
     - hang
     - The invalidation carries its MSHR index and is exempt from replay rules 1 to 3 and from the pending check on its own line.
     - fixed
     - ``test_fill_error_full_secondaries`` (14 requesters of a failing fill, SLVERR and then DECERR, each gets the fill's response); ``test_mshr_mem[test_fill_error_full_secondaries]``
   * - 9
     - A partial write miss is acknowledged in T4 and its tracker entry is reused. The fill then fails and the slice sends a second acknowledgement, which completes the new burst early and silently loses the first write.
     - protocol violation, lost write
     - A write that allocates with a fetch or joins an MSHR is acknowledged by the fill merge with the fill's response.
     - fixed
     - ``test_write_miss_fill_error`` (SLVERR for the failing partial write, and one B in ID order for each of 100 more writes on the same IDs, checked by the model)
   * - 10
     - A dirty line waits in the write-back buffer behind memory backpressure when a clean by range starts. The walk finds no tag and the command completes while memory is stale.
     - stale memory after completion
     - A command completes only when every write tracked at its start or caused by it has its B, and an address walk replays on a tracked line.
     - fixed
     - ``test_clean_with_backpressure`` (memory compared right after completion); ``test_maint[completion_waits_for_tracked-s4_i2]`` and ``test_maint[completion_waits_for_tracked-layout_i1]``
   * - 11
     - An uncorrectable error in the tag of a pending way invalidates the way and drops secondary writes that were already merged and acknowledged.
     - lost write
     - The tag of a pending way is repaired from its MSHR's copy.
     - fixed; open for a pending tag that fails with no lookup of its set before its MSHR retires, because closing it needs a tag check at every fill or retirement; no test for that case
     - ``test_tag_double_pending`` (flip applied, the uncorrectable tag events logged with their set and way, the merged writes read back); ``test_tag_double_pending_then_read`` (flip applied, then three reads of the line); ``test_tag_double_several_pending_ways`` (two and three pending ways of one set, each counted in ERR_CNT_TAG_UNCORR). No test places the open case.
   * - 12
     - With the MSHR table full of streaming misses, a freed entry sits idle while the waiting miss comes back through the pipe, which gives 64 / 96 = 0.67 lines per cycle against 0.70.
     - target miss
     - The budget is 91 cycles from one allocation of an entry to the next, and waiting misses are woken when the fill arrives.
     - fixed
     - ``test_miss_stream_clean`` (target 0.70); ``test_mshr_mem[test_reuse_period]`` (mean reuse period at most 91 cycles)
   * - 13
     - Each port owns only 3 WDB slots against a slot round trip of 9 to 11 cycles, so one port reaches 0.82 on the 2:1 strobed hit mix. Ten ports writing the WDB directly would need ten writes per cycle.
     - target miss, infeasible RAM
     - A two-line data buffer per port at the slice, data credit returned at pick, and one WDB write per cycle at pick. At most 32 of the 64 misses can be fetch-merge writes.
     - fixed
     - ``test_hit_mix_strobed`` (one writing port, target 0.85); ``test_full_line_write_stream`` (target 0.5)
   * - 14
     - Occupancy read, quota compare, victim choice and counter update in one T3 cycle take about 2.8 ns against 2.35 ns.
     - timing failure
     - The quota compare moves to T2 on registered counters, counting same-partition allocations in T3 and T4 as made, and the update is done in T4.
     - fixed; the slice is not timed on the current RTL
     - ``test_quota_back_to_back``; ``make synth UNIT=kn_tagpipe SIZE=layout``, which met the clock on the RTL that *Synthesis and layout*, section "Results", names
   * - 15
     - Port p is answered by slice A (fills) and slice B (hits) at once. B runs out of credits to p while its bank keeps producing lines with nowhere to go.
     - lost data or forbidden stall
     - Each slice has a response FIFO of eight lines and eight acknowledgements, reserved in T4, bypassed when empty, and a full FIFO is a replay cause.
     - fixed
     - ``test_two_slices_one_port`` (layout size); ``test_two_slices_one_port_full`` (full size, ``make test-full``, passed on commit 3314c15 as *Knighton-LLC verification plan*, section "Status", records)
   * - 16
     - The layout build is about 300,000 cells, far more than one layout run on the available machine can take.
     - build infeasible
     - ``make pnr`` lays the build out unit by unit from one config and SDC, each unit under about 40,000 cells, with the WDB and partition table in RAM.
     - open: 14 of the 25 blocks are signed off on their current RTL (*Knighton-LLC system-level cache*, section "Layout blocks"), no block is over the cell limit, and no parent has been laid out on the current RTL
     - ``make pnr`` (*Synthesis and layout*, sections "Layout blocks" and "Results")

Second review
=============

The second review walked the amended plan again. The plan held all six faults below, and each was fixed.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 24 12 20

   * - #
     - failing case
     - severity
     - fix
     - state
     - covering test or run
   * - 1
     - Operation A to line X is replayed and younger B to X queues behind it. A is picked, meets a new hazard and is replayed again, now entering the queue behind B. B is ready first and commits before A, so a write and a read of X are applied out of order.
     - data corruption
     - Every operation keeps the age it got at its first pick until it commits. Replay rule 2 matches only older queue entries, and an entry is ready only when no older entry for its line is queued.
     - fixed
     - ``test_tagpipe[storm_full_tables]`` and ``test_tagpipe[pairs_same_line_and_set]``, which check per-line age order at every commit; the pipeline Murphi model
   * - 2
     - A fill only gets bank cycles that the pipeline leaves free. A steady hit stream to its bank gives it none, so the MSHR never retires and the misses behind it starve.
     - hang
     - A fill that has waited 16 cycles asks ingress for one empty pick slot, which reaches the banks 6 cycles later and serves the oldest waiting fill. Fills wait at most about 24 cycles, and this enters the retirement bound.
     - fixed
     - ``test_data[test_bank_flood_fill]`` (the fill waits at most the starvation bound plus 8 cycles); ``kn_data_chk.a_starved_fill_written`` in the data unit and top-level tests. The ``mshr`` retire proof of ``make formal`` assumes a bank wait of at most 24 cycles (``BANK_WAIT_MAX``) and does not prove it.
   * - 3
     - A partition's quota is lowered, or its mask moved, while it holds lines. At its quota it may only replace its own lines, which keeps occupancy level, and lines outside the new mask are never its candidates. Occupancy never falls and its lines stay in ways it no longer owns.
     - isolation loss
     - A miss of a partition above its quota, or at its quota with no own line among the candidates but own lines elsewhere in the set, evicts one of its own lines (outside the mask first) and is served without allocation.
     - fixed
     - ``test_quota_shrink_mask_move``; ``test_tagpipe[quota_shrink_and_mask_move]``
   * - 4
     - T4 reserves response FIFO entries for every response an operation will produce, misses included. Four pending misses hold all four entries for a memory round trip, so further misses and every hit replay.
     - target miss
     - T4 reserves entries only for operations answered without a fill. The fill merge takes an entry as it produces each response and waits when the FIFO is full, and meanwhile T4 reserves nothing, so the merge gets the next free entry.
     - fixed
     - ``test_miss_stream_clean_with_hits`` (target 0.70); ``test_data[test_rsp_full_merge_wait]``
   * - 5
     - A partial write hit is acknowledged OKAY in T4, and its read-modify-write then finds an uncorrectable granule under its bytes. The port sees OKAY for a write stored with a failing granule.
     - protocol violation
     - A partial write hit is acknowledged after the ECC check of its RMW, with the resulting response, from an entry reserved in T4. Full-line write hits and write-arounds are still acknowledged in T4.
     - fixed
     - ``test_partial_write_uncorrectable`` (a partial write into a double-bit granule gets SLVERR); ``test_data[test_ecc]``
   * - 6
     - The slices' partition table copies are RAMs without reset. After reset they hold undefined masks, quotas and regulator settings until software writes every entry, so early traffic allocates in arbitrary ways and can be throttled at random.
     - data corruption, hang
     - During tag initialization every slice writes all 64 partition entries with the reset values before it returns any credit.
     - fixed
     - ``test_tagpipe[basic_policy]`` (from random initial state, every victim of partition 0 checked against the reference, which holds the reset entry); ``test_first_cycle_after_reset`` (requests in the first cycle after initialization, data checked by the model). Neither reads a slice's partition entry directly.

Found during design
===================

Unit design, the proofs and the first top-level runs found the faults below. Each was fixed in the RTL, and where the plan itself was wrong, in the specification too. Cases 9 to 12 were found later by directed tests and a sweep of the scrubber interval, and fixed. Case 13 is the open case 12 of the review of the one-record MSHR repair lookup, which was later shown at the ports and then fixed, and case 14 was found by reading the fix of case 13.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 24 12 20

   * - #
     - failing case
     - severity
     - fix
     - state
     - covering test or run
   * - 1
     - Five operations to one line meet in the tag pipeline while the MSHR table is full. Replay rule 1 as first written replays every younger operation to the line behind a replayed one, so each replay causes the next and the five replay one another forever.
     - hang
     - An operation replays for order only if an older operation to its line ahead of it in T4 or T5 replays, an older replay of its line is behind it (in T1, T2 or being picked), or an older entry for its line is in the replay queue.
     - fixed
     - ``test_tagpipe[storm_full_tables]`` (asserts that order replays and a full MSHR table were reached and that a secondary list reached 8 entries, and every operation commits)
   * - 2
     - Random read hits to one slice, one offered per cycle. A response FIFO entry is held from the T3 decision until the response leaves, five to six cycles later, so four entries carry at most about 0.8 lines per cycle against the 0.95 target.
     - target miss
     - The FIFOs hold eight lines and eight acknowledgements. The free counts shown to the tag pipe are capped by the room left in the fullest bank queue, counting the operations in T4 and T5, so an operation that reserves an entry never overflows a bank queue at any FIFO depth, which the checker asserts.
     - fixed
     - ``test_read_hits`` (target 0.95); ``test_data[test_rsp_full_merge_wait]``; ``test_data[test_hit_throughput]``
   * - 3
     - Four MSHRs whose fills fail while ingress takes three cycles to accept each fill-error invalidation. The invalidations were offered lowest index first, so entry 3 waited forever while entries 0 to 2 failed again and again.
     - hang
     - Waiting invalidations are offered round-robin.
     - fixed
     - ``test_mshr_mem[test_fill_errors_round_robin]`` (twelve lines whose fills fail again as soon as their entries retire, with ingress taking each invalidation in the third cycle of its offer and then one cycle in four at random; every failure is offered once before its entry retires, each offer is the first waiting entry after the one offered before it, and no entry waits while another is offered twice). On a copy of the RTL whose invalidation arbiter never moves its pointer, so that the lowest index always goes first, it fails through ``kn_mshr_chk.a_bounded_retirement`` (MSHR 11 not retired 469 cycles after its fill), while ``test_mshr_mem[test_fill_error_full_secondaries]`` passes there. The ``mshr`` retire proof of ``make formal`` assumes an invalidation taken within 2 cycles, which ``kn_slice_chk.a_inval_accept`` asserts in every top-level test and ``test_ingress[test_inval_bound]`` checks at ingress.
   * - 4
     - A memory that holds its AR, AW and W ready high. The memory master popped its request queues on ready alone, so empty queues were popped and requests were lost or repeated.
     - lost request
     - The queues pop on the handshake only.
     - fixed
     - ``test_smoke_every_port_every_slice`` (memory models without stalls hold ready high, as in most top-level tests)
   * - 5
     - A fill-merge walk of one element whose pop falls in the cycle the next walk starts. The merge info switched to the new entry in that cycle, so the first fill was written into the second entry's row.
     - data corruption
     - The merge info always shows the entry being walked.
     - fixed
     - ``test_data[test_fill_merge]`` (back-to-back fills whose walks start at most 2 cycles apart, every merged line checked in the bank); ``test_bursts[bursts_strobes]`` and ``test_errors[errors_reset_mid_traffic]``, where the timing of the walks is not recorded
   * - 8
     - The register block holds an ECC injection request until the slice reports it applied, one cycle after the flip. The data unit re-armed on the held request, so one request flipped bits in every data write until the register block dropped it, and a second injection landed on the wrong line.
     - test escape
     - Applying a flip clears the armed flag, and the same request cannot arm it again until it is dropped.
     - fixed
     - ``test_data[test_inject_held_once]``; ``test_tagpipe[inject_request_held]``; ``test_csr[inject_during_flip-layout]`` and ``test_csr[inject_during_flip-full]``; ``test_partial_write_uncorrectable``
   * - 6
     - A write in T4 replays on a full response FIFO after the operation in T3, to another line of the same set, has already decided on the tag state that the write would have left. That operation evicts a line the way never held and writes stale data to memory.
     - data corruption
     - When T4 overturns its commit, the operation in T3 in the same set replays too, with an age compare so that the two cannot replay each other forever. In the RTL a decision is final once it is registered into T4 and the response FIFO entry it counted on is kept for it, so the overturn cannot arise.
     - fixed
     - the pipeline Murphi model (``make model``); ``test_tagpipe_models[t4_replay_overturns_t3]``
   * - 7
     - A miss waiting for an MSHR replays in the cycle after the fill that should wake it, and no later event comes, so it waits forever.
     - hang
     - Waits for an MSHR, a write-back entry or a tracking entry are levels taken from the free counts, and a waiter is woken while the free entries outnumber the older waiters for the resource. The line and set causes are woken by events, and a push takes the events of its own cycle and the two before it, which covers the time since the T2 lookup.
     - fixed
     - the pipeline Murphi model (``make model``); ``test_tagpipe_models[mshr_wake_after_fill]`` (the miss swept across every offset from the fill)
   * - 9
     - A clean by range of one dirty line whose granule has a double-bit error, with no other traffic and the scrubber off. The tag pipe marks the clean as a victim read so that its record takes the line from the memory write, and the bank issue then reads the row twice, once as a victim read and once as the clean. ERR_CNT_DATA_UNCORR counts two events and the log holds two equal records, where *Knighton-LLC interface*, section "ECC at the ports", gives one event for the one access. A single-bit error is counted twice in the same way, and each such clean costs one extra bank read.
     - wrong register value
     - A clean keeps the victim flag, which gives its records the line of the memory write, but the bank issue gives it no victim phase, because its own read already takes the line to the write-back buffer.
     - fixed
     - ``test_clean_uncorrectable_counted_once``, which failed before the fix with two events and two records and passes with it. Both records named the line correctly before the fix too (``test_uncorrectable_line_logged_address``).
   * - 10
     - A regulated partition (PART_REGULATOR 0x8004_0001: ENABLE, BURST 4, RATE 1) streams read misses into one slice while software rewrites its own row unchanged every 200 cycles, alternating PART_QUOTA and PART_WAY_MASK. The register block broadcast the whole row for a write of any field, and the regulator took every broadcast as a regulator write, which set the balance to BURST and forgave its debt. The slice committed 232 misses in 5,715 cycles, where the bound of *Knighton-LLC interface*, section "Regulator", allows 43.
     - isolation loss
     - The broadcast carries a flag that marks a PART_REGULATOR write, and ingress writes the regulator only for a flagged broadcast. ``kn_repl`` still takes every broadcast, and the table row is unchanged.
     - fixed
     - ``test_ingress[test_regulator_table_writes]``, which failed before the fix (22 misses in a window of 106 cycles against a bound of 21); ``test_csr[partition_broadcast-layout]`` and ``[partition_broadcast-full]`` for the flag; ``kn_ingress_chk.a_balance_rises_on_refill_or_write``; at the ports ``test_regulator_bound_mask_quota_rewrites``, which failed before the fix with 241 misses in a window of 5,808 cycles against a bound of 43
   * - 11
     - ``rst_ni`` is released between two rising edges, and the APB master starts a read of ID with its setup phase at the first or second edge after the release. The register block is still held in reset by the reset synchronizer when the setup phase is sampled, and its state machine noticed an access only by its setup phase. It never answered the access phase that followed, and the bus hung until the next reset. A write started the same way hung too.
     - hang
     - The register block takes an access in its idle state on ``PSEL`` alone, so an access whose setup phase fell in reset is held over initialization like any other and decoded in its access phase. The request ports and the memory ports need no change, because their readies stay low in reset and until initialization is done (request ports) or until the cycle after reset (memory R and B), and AXI holds VALID until READY.
     - fixed
     - ``test_csr[access_at_reset_release-layout]`` and ``test_csr[access_at_reset_release-full]`` (a read of ID and a write of MAINT_SIZE with the setup phase at the first, second and third edge after the release, each from its own reset), which failed before the fix with no ``PREADY``; ``kn_csr_chk.a_access_answered``; at the ports ``test_apb_access_at_reset_release[1]``, ``[2]`` and ``[3]``, of which ``[1]`` and ``[2]`` failed before the fix with no ``PREADY``
   * - 12
     - The scrubber at INTERVAL 2 with INTERNAL_SHARE at its reset value 4, then a clean by range of four lines, or a WAY_POWER write that clears a bit. The scrubber had fixed priority for the one output register of ``kn_maint``, and ingress takes at most SLOTS internal operations in 16 cycles, so with INTERVAL at most 16 / SLOTS a step was due every time the register freed and the walker never got an operation out. STATUS.MAINT_BUSY or STATUS.POWER_BUSY stayed 1 for as long as the scrubber setting stood.
     - hang
     - The walker and the scrubber take turns for the register when both have an operation, so a walk gets at least every second internal operation of ``kn_maint``, which ``kn_maint_chk.a_walker_not_passed_twice`` asserts. The other fixed orders among internal sources were checked for the same fault and have none (*Knighton-LLC microarchitecture*, section "Scrubber").
     - fixed
     - ``test_maint_scrub_share[<case>-s4_i2]`` and ``[<case>-layout_i1]`` for the cases ``slots1_interval1``, ``slots1_interval2``, ``slots4_interval1``, ``slots4_interval2`` and ``slots4_interval2_burst``, which fail at their cycle bound on the RTL before the fix and pass with it; at the ports ``test_walks_beside_scrubber`` at INTERVAL 1 and 2 with SLOTS 1 and 4, which failed before the fix at every point with STATUS.MAINT_BUSY still 1 past the bound of the range clean
   * - 13
     - A way lost to an uncorrectable tag leaves the occupancy counters by the valid, stash and partition bits of its own codeword, any of which may be flipped. At the layout size with assertions off, a clean-and-invalidate that writes line x of partition 3 invalid takes a double flip of bits 0 (valid) and 30, so the entry reads as valid, and the read of another line of the set then lowers the occupancy of partition 0 from 0 to 65,535. Flips of bits 0 and 31 on a write hit leave the lost line counted in partition 5, bits 2 (stash) and 33 lower the stash occupancy of partition 6 from 0 to 65,535, and bits 4 and 40 lower partition 3 instead of partition 1. Partition 0 at 65,535 is above every quota and never allocates in that slice again until reset.
     - wrong register value, quota error
     - Each word of a tag way RAM holds a copy of the entry's valid, stash and partition (8 bits) under a SECDED code of its own (5 bits), written with every write of the entry and checked in T1 beside it. T2 registers the copy of the lowest lost way, the only one that T3 can invalidate, and T3 lowers occupancy and stash occupancy by that copy. The word grows from 50 to 63 bits at the layout size and from 47 to 60 at the full size, and still fits the 128 x 64 fakeregfile macros, so ``kn_tp_array`` keeps its 34 macros at the layout size. ECC_INJECT does not reach the copy. An error in the copy of a sound entry is corrected and reported as TAG_CORR of its way, and a way whose entry and copy both fail lowers no counter. ``kn_tp_array_chk.a_copy_matches_entry`` compares the copy with the entry on every error-free read, and ``kn_tagpipe_chk.a_lost_way_has_copy`` asserts that T3 invalidates no lost way but the one whose copy it holds.
     - fixed. ``kn_tp_array`` meets the clock by 606.8 ps at 25,270 cells and 34 macros (``make synth UNIT=kn_tp_array SIZE=layout``, f32cfd4), and it is signed off in layout (``make pnr UNIT=kn_tp_array``, 3f541a6, *Synthesis and layout*, section "Floorplan of kn_tp_array"). No test places an error in the copy, which ECC_INJECT cannot reach
     - ``test_tagpipe_repair[lost_way_invalid_entry_valid_bit]``, ``[lost_way_valid_bit_flipped]``, ``[lost_way_stash_bit_flipped]`` and ``[lost_way_partition_bit_1_flipped]`` (the four cases on the tag-pipe testbench, counters read over the status bus and compared with the unit reference model) and ``[lost_way_partition_bits_flipped]``, all five failing on the RTL before the fix at ``kn_tagpipe_chk.a_occupancy_matches_tags`` or ``a_stash_occupancy_matches_tags`` and passing with it; at the ports ``test_tag_lost_way[lost_invalid_way]``, ``[lost_valid_line]``, ``[lost_unstashed_line]`` and ``[lost_line_partition_bits]`` (the four cases with the counters read over APB and compared with the partition ledger), which stopped at the same assertions before the fix
   * - 14
     - A walk by set and way reaches a way whose tag took a double flip of two tag bits, so the codeword still reads valid and dirty (a clean-and-invalidate of all lines, or the flush of a way power-down). The maintenance branch of T3 took the line, the dirty bit and the partition from that codeword: it counted the line off twice, once by the codeword's partition and once by the copy of case 13, and wrote the line back to memory under its corrupt tag, to an address that no request wrote.
     - data corruption
     - An operation by set and way acts on its way only when that way's entry is sound. A lost way of its own is left to the invalidation that every lookup applies, which counts it by its copy and writes nothing back (*Knighton-LLC interface*, section "ECC at the ports").
     - fixed
     - ``test_tag_lost_way[lost_dirty_line_walk]`` and ``test_tag_lost_way[lost_dirty_line_power_down]``, which stopped at ``kn_tagpipe_chk.a_occupancy_matches_tags`` on the RTL before the fix and pass with it

Review of the pipelined data path and the table changes
=======================================================

A third review walked the later changes to *Knighton-LLC microarchitecture* and *Knighton-LLC interface* against the requirements. It covered the bank command stage and the read, modify and write stages of the data unit with their row lock, the eight-entry response and acknowledgement FIFOs with the bank-queue cap, the error and correction FIFO rules with the local correction slot, the replay queue's level wakes, order matrix and new causes, the deferred monitor updates, the hit, miss, byte and regulator RAMs, the way power state and the ECC_INJECT hold. Findings 1 and 6 describe the plan text, not the RTL, which already behaves as the fix asks; the plan now says so. Finding 7 turned out to be met by the RTL as well. Findings 2, 3, 4 and 5 are fixed. Every row also has a top-level test at the ports (*Knighton-LLC verification plan*), and those of findings 2, 4 and 5 failed on the earlier RTL. No fault could be shown in the ECC_INJECT hold, the regulator RAM, the byte counter RAMs or the order matrix.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 24 12 20

   * - #
     - failing case
     - severity
     - fix
     - state
     - covering test or run
   * - 1
     - WAY_POWER clears bit 3 while way 3 of set s holds dirty line X. The tag pipe counts way 3 as off from the first cycle of the power-down and a lookup blanks an off way, so a read of X that looks up set s before the flush has reached it misses. It allocates X in another way and returns the older bytes from memory, and the flush later writes the dirty copy, so X lives in two ways and the cached copy is stale. The interface specification says the line still hits until the flush reaches its set.
     - data corruption
     - The RTL already does this. ``kn_maint`` raises the way's power-down only after the flush and its B responses, and the tag pipe counts the way as off from then until its rewrite walk has written the last set. During the flush the way only leaves the allocation mask. The plan text was loose and now says so.
     - fixed in the plan text; the RTL already behaved so
     - ``test_power_down_dirty_way`` (asserts that reads of the way's lines hit the dirty copy before the flush reached them and that the flush wrote the way's lines to memory, data checked by the model and the final memory compare); ``test_maint[power_down_and_up-s4_i2]`` and ``test_maint[power_down_and_up-layout_i1]``
   * - 2
     - The MSHR table is full of streaming read misses and six more misses wait in the replay queue. The memory answers a run of these fills with DECERR. Each failed entry counts as free from the moment its fill is accepted, so all six waiters are woken, but a failed entry retires only after its fill-error invalidation has been picked. Each woken miss finds no free MSHR in T3, replays and is ready again about five cycles after its pick, so the six take every pick slot. Ready replays outrank fill-error invalidations, so no invalidation is picked, no entry retires and the slice hangs.
     - hang
     - The replay queue counts a filled entry as free for the wake only when the fill is accepted good, and drops it at retirement only for an entry whose merge ended good. A failed entry counts only from its retirement, through the MSHR free count.
     - fixed
     - ``test_tagpipe[fill_errors_with_mshr_table_full]`` (eight MSHRs, 24 misses, every fill failing, every operation committed), which hung on the earlier RTL; ``test_fill_errors_mshr_full`` (64 DECERR reads among 96 to 128 misses, misses waiting while 64 memory reads are outstanding); ``kn_slice_chk.a_inval_accept``
   * - 3
     - Eight partial write hits to one row of bank 0 each wait for the row write before them, so bank 0's queue is full and the line count shown to T3 is capped to 0 while the line FIFO holds nothing. A read hit to bank 1 from another port sees no free line in T3 and replays on a full response FIFO. That cause is woken only when an entry is freed, and no line entry is held, so the read stays queued after the writes have drained until some later read of the slice is answered. When no further read comes, its ROB slot never fills and its ARID hangs.
     - hang
     - A full response FIFO wait is also a level. Its waiter is woken while the shown count of the kind it needs (line or acknowledgement) is positive and no merge holds the FIFO.
     - fixed
     - ``test_tagpipe[response_count_raised_without_free]``, which hung on the earlier RTL; ``kn_replay_q_chk.a_level_wake_bounded`` (32 cycles); ``test_read_hit_behind_locked_bank``, which did not reproduce the hang on the earlier RTL
   * - 4
     - Partial write hits to one row of bank 0 hold all eight acknowledgement entries, reserved in T4, while each waits in the queue for the row write before it. A fill merge walk has answered a read secondary and reaches a write secondary just as the row lock is released. The walk waits for an acknowledgement entry, and because it holds a write that may read the WDB, the partial write at the bank head may not issue. Only those partial writes can free an acknowledgement entry, so the merge and the bank wait for each other for good.
     - hang
     - One acknowledgement entry is kept that only the fill merge may take, so T3 is shown at most seven, which the checker asserts. The line side needs no reserve because read hits do not read the WDB.
     - fixed
     - ``test_data[test_ack_reserve_merge]`` (merge walks started at twelve offsets over the lock period, every request answered within a 400-cycle watchdog), which hangs without the fix; ``test_merge_walk_beside_locked_row``, which hung on the earlier RTL
   * - 5
     - Port 0 makes an exclusive read with ARID 1 of line X, which misses, and then one of line Z in the same slice, which hits. Z sets the pair's monitor in T4, and when X's MSHR retires with a good fill its deferred set moves the monitor back to X. An exclusive write of Z with AWID 1, sent after both reads have returned, gets OKAY and writes nothing, and an exclusive write of X would get EXOKAY and be performed, although the last exclusive read of the pair was of Z.
     - protocol violation
     - The pair of each deferred set is kept in flops with a pending flag per MSHR, and T3 replays an exclusive read or write of a pair that has a deferred set pending in the slice (in the table, T4 or T5) until a retirement.
     - fixed
     - ``test_tagpipe[exclusive_deferred_set_then_hit]``, which failed on the earlier RTL; ``kn_tagpipe_chk.a_monitor_sets_in_order``; ``test_exclusive_miss_then_hit_same_id``, which failed on the earlier RTL
   * - 6
     - After reset the hit and miss count RAM of a slice and its status copy hold whatever their cells came up with, because initialization writes only the tag entries and the partition table copy. A read of MON_HITS or MON_MISSES for a partition with no traffic since reset returns that value instead of 0, and every later count is added to it.
     - wrong register value
     - The RTL already does this. ``kn_repl`` writes every row of both copies to zero in the first 64 cycles after reset, within the tag initialization. The plan text did not say so and now does.
     - fixed in the plan text; the RTL already behaved so
     - ``test_monitor_counts_after_reset`` (MON_HITS and MON_MISSES of all 64 partitions of every slice before any traffic and after a short stream, after the first reset and after a reset in mid-traffic, checked against the model)
   * - 7
     - Port 1 holds a monitor on line X, X is evicted, and a partial write from port 2 misses on X and allocates an MSHR with a deferred clear. The MSHR retires with a good fill in cycle r and the clear is made in the T4 slot of cycle r + 1. An exclusive write of X from port 1, picked in cycle r - 1, looks up the monitors in T2 in cycle r + 1 before the clear is written and finds X no longer pending. In cycle r + 2 its T3 check is corrected against the operations in T4 and T5, and neither of them is the deferred update, so the write gets EXOKAY and is performed after a write from another port, where the specification requires it to fail. A deferred set leaves the same one-cycle hole and makes an exclusive write fail that should succeed.
     - protocol violation
     - The RTL already does this. ``kn_atomic`` copies the update made in the T4 slot into its T5 record whether it is the operation's own or the deferred one, and the T3 check of cycle r + 2 corrects against that record.
     - not a fault; the RTL already behaved so
     - ``test_tagpipe[exclusive_write_across_deferred_update]`` (first lookups at r + 1 and r + 2 among other offsets, r - 2 to r not reached); ``kn_tagpipe_chk.a_excl_write_performed_with_monitor`` and ``a_excl_write_failed_without_monitor``; ``test_exclusive_write_across_retirement``, which did not show the fault on the earlier RTL

Review of the fault fixes and the data path timing change
=========================================================

A fourth review walked the RTL changes made after the third review against *Knighton-LLC interface* and *Knighton-LLC microarchitecture*. It covered the replay queue's wakes after failed fills and on the response counts, the deferred monitor set held per MSHR with its pair replay, the reservations and T3 order corrections taken from the order matrix, the T3 free count of ``kn_mshr`` with the entry retiring in that cycle, the retiring head of the fill queue, the acknowledgement entry kept for the fill merge, the fill pick from registered state with the bank write data loaded on every pick, the queue heads judged apart from the T5 operation, the tag-only line address in the bank queues and stages, and the unit constraint that references the port delays to a register's clock pin. The cases below were walked cycle by cycle through the RTL as merged, and none of them gave a fault, so no change here waits for a fix and the README lists none. No synthesis, layout, proof or mutant run was made for this review. The constraint change was read only, and whether its single reference pin stays within the 30 ps minimum delay depends on the skew of a clock tree that has not been built for the units concerned. One behaviour changed without a fault: a miss that replays on a full MSHR table for the first time reaches the reservation one cycle later than it did with ages, so a younger miss can take an entry freed in that cycle, and the waiter keeps the next one. No new test was written, because no case failed. On the merged RTL the throughput and latency tests of ``test_perf`` met every target (``pytest dv/top/test_perf.py -k "not full"``: 1.000 lines per cycle for read hits, 0.905 for the hit mix, 0.718 for clean-victim misses, 0.707 with hits mixed in, 0.695 for dirty-victim misses and 13 cycles of read-hit latency), and the top-level tests of the third review's cases 2, 4 and 5 (``test_fill_errors_mshr_full``, ``test_merge_walk_beside_locked_row``, ``test_exclusive_miss_then_hit_same_id``), then still marked as expected failures, passed. Runs of the random tests on seeds outside the test list also passed on the merged RTL: ``all_features`` at the layout size on seeds 41, 42 and 43, ``random_hot_lines`` on seed 42 and ``random_long`` on seed 44.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 24 12 20

   * - #
     - case walked
     - severity if it failed
     - outcome
     - state
     - covering test or run
   * - 1
     - The merge of entry 5 ends good in cycle c while entry 2 waits to retire, so only entry 2 retires in c and entry 5 retires later. T3 counted entry 5 as free in c. If the count were too high by one, the miss allocating in T4 in cycle c + 1 would take a live entry.
     - data corruption
     - None needed. A good merge result always makes a retirement in its cycle, whichever entry is picked, so the registered count of cycle c + 1 equals what T3 saw, and the allocation takes the lowest free entry (entry 2 here).
     - not a fault; no test
     - found by reading only. ``kn_mshr_chk.a_alloc_free`` (no allocation of a live entry) is bound in every MSHR unit and top-level test, but no test is known to place the case.
   * - 2
     - The fill queue is full and its head retires in cycle c, in which a new walk starts. If the walk could push before the slot is free, a queued line would be overwritten.
     - data corruption
     - None needed. The walk pops its first secondary in c + 1 and pushes its line in c + 2 at the earliest, and the slot is free from c + 1.
     - not a fault; no test
     - found by reading only. ``kn_fill_merge_chk.a_push_free_slot`` and ``a_room`` are bound in the data unit and top-level tests, but no test is known to place the case.
   * - 3
     - The merge takes an acknowledgement entry when two are free, so one is left. The count shown to T3 is held at one while T3 could have reserved in the cycle before, and a partial write hit in T3 then takes the entry kept for the merge. If the partial writes could hold all eight entries this way, the hang of the third review's case 4 would return.
     - hang
     - None needed. The count is held at one only right after a merge take, and the merge's own entry is freed when its acknowledgement is sent, so T3 holds at most seven entries. Once the merge waits, the count is not held and the next free entry goes to the merge.
     - not a fault; no test
     - found by reading only. ``test_data[test_ack_reserve_merge]`` runs merges beside partial write hits that hold the acknowledgement entries, with ``kn_data_chk.a_ack_merge_reserve`` and ``a_ack_shown_leaves_merge_entry`` bound; whether the held count occurred is not recorded.
   * - 4
     - A fill of bank 1 is picked in a cycle in which the issued operation reads bank 1, so the fill loads the bank's write data register but does not write. If a write command of another source relied on that register later, it would write the fill's line.
     - data corruption
     - None needed. The register drives only the command loaded in the same cycle, and every write source (read-modify-write, full-line write, fill) loads it in the cycle it is picked.
     - not a fault; no test
     - found by reading only
   * - 5
     - The oldest fill waits for bank 0, which a stream of read hits reads in every cycle, while a younger fill of bank 1 could be written. The younger fill now waits behind it.
     - lost throughput
     - None needed. Every waiting fill counts its own wait, and the oldest starved fill takes its bank ahead of the reads, so the younger fill waits at most until the older one has written, which is within the bound of about 24 cycles, or starves and takes its own bank. The miss stream and hit mix figures are unchanged.
     - not a fault
     - the performance tests ``test_miss_stream_clean``, ``test_miss_stream_clean_with_hits``, ``test_miss_stream_dirty``, ``test_hit_mix_strobed``, ``test_read_hits`` and ``test_hit_latency``, whose figures are in *Knighton-LLC verification plan*, section "Performance"
   * - 6
     - Entry 7 retires after a good fill with a deferred set for pair (port 0, ID 1) and is allocated in the same cycle by an exclusive read miss of pair (port 1, ID 3). If the allocation lost to the retirement, or the retirement read the new pair, the monitor would be set for the wrong pair and pair (port 1, ID 3) would not replay its exclusive accesses.
     - protocol violation
     - None needed. ``kn_atomic`` applies the allocation after the retirement, and the deferred update is registered from the flags and pair of the old entry.
     - not a fault; no test
     - found by reading only. ``test_tagpipe[exclusive_deferred_set_then_hit]`` runs deferred sets, but no test allocates a retiring entry to another pair in the same cycle.
   * - 7
     - An exclusive write finds its pair's deferred set pending and replays as a monitor wait, which is woken only by a retirement. If the retirement came before the push's event window, the write would never be woken.
     - hang
     - None needed. The pending flag is read in T2 one cycle before T3, so the retirement falls no earlier than that cycle, which is the oldest cycle of the window that the push in T4 takes.
     - not a fault
     - ``test_tagpipe[exclusive_deferred_set_then_hit]``, which asserts that exclusive accesses waited for a deferred set and that every operation commits
   * - 8
     - The replay queue's flag of a good merge per MSHR is not cleared when the entry is allocated again. If a later life of the entry retired on the stale flag after a failed fill, the count of filled entries would drop below zero and wake MSHR waiters for good.
     - hang
     - None needed. Every retirement follows a merge result of the same life, which rewrites the flag, and the fill and the merge result carry the same response.
     - not a fault
     - ``test_fill_errors_mshr_full``, where entries of good fills are reused by a run of 64 failing fills, with ``kn_replay_q_chk.a_filled_no_underflow`` bound
   * - 9
     - The error record of a victim read or a clean takes the low bits of its line from the operation's set. If that set differed from the line's own set bits, the record would name another line.
     - wrong register value
     - None needed. T4 builds the data line from the tag and the set of the operation, or takes the operation's line, and the set is always the low bits of that line.
     - not a fault
     - ``test_uncorrectable_line_logged_address`` (in both slices a clean by range and an eviction of dirty lines with a double-bit granule, each record read over APB with ERR_LOG_ADDR equal to the line's PA[47:6], ERR_LOG_ADDR_HI not zero, and slice, set, way and granule checked). The clean logs each record twice, which is case 9 of "Found during design".

Review of the one-record MSHR repair lookup
===========================================

A later change replaced the sixteen pending-way records that ``kn_mshr`` gave the tag pipeline with one repair record per lookup. T2 names its uncorrectable ways, ``kn_mshr`` takes the set match a cycle early and returns the record of the lowest uncorrectable pending way, and a lookup that leaves another such way replays at once to repair it on a later pass. We walked the cases below cycle by cycle through ``kn_mshr``, ``kn_tagpipe`` (T2 rebuild and the left-over ways), ``kn_tp_correct``, ``kn_tp_decide``, ``kn_tp_errors`` and the immediate wake of ``kn_replay_q`` as merged, against *Knighton-LLC interface*, section "ECC at the ports", and *Knighton-LLC microarchitecture*. The cases with a new unit test were run on the tag-pipe testbench, whose reference model predicts each commit. That testbench answers the MSHR lookup from a Python table, so the RTL of ``kn_mshr`` is exercised only by the MSHR unit tests and at the top level, where the new test ``test_tag_double_several_pending_ways`` puts two and then three uncorrectable pending ways into one set. A repair replay is ready in the cycle after its push and is picked there unless an older replay is ready or an older entry of its line is queued, which gives the five cycles between passes that the tests measured. Three cases fail on the merged RTL, and their tests are kept as expected failures. Case 8 comes from the change, while cases 11 and 12 come from the occupancy update of lost ways, which the change left as it was. On the merged RTL, seven new tag-pipe tests gave four passes and the three expected failures. The 21 earlier tag-pipe tests, the two replay-queue tests, the eight MSHR unit tests and the top-level tests ``test_tag_double_several_pending_ways`` and ``test_tag_double_pending_then_read`` passed, each on its one listed seed. No RTL was changed for the review itself, and no synthesis, layout, proof or mutant run was made for it. Cases 8 and 11 were then fixed (see their rows), and their tests pass. Case 12 was fixed later as case 13 of "Found during design", and its test passes. With the fix of case 8, ``kn_mshr`` missed the clock by 34.4 ps on the repair path from the named ways to the repair record (``make synth UNIT=kn_mshr SIZE=layout``). Case 14 was found later by reading the hold, and was fixed when ``kn_mshr`` was split into three layout blocks. After the split ``kn_mshr`` meets the clock by 131.9 ps at 37,826 cells and its largest part, ``kn_mshr_cam``, by 149.9 ps at 30,391 cells.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 24 12 20

   * - #
     - case walked
     - severity if it failed
     - outcome
     - state
     - covering test or run
   * - 1
     - A read miss finds ways 0 and 1 of its set uncorrectable, each holding a pending line. In T2 of cycle c, ``kn_mshr`` returns the record of way 0, which is rebuilt, and only way 0's error goes on to T3. T3 replays the read (cause code of the error FIFO wait), and T4 writes back way 0 and pushes a record that names only way 0. The read is woken at once and looks up the set again in cycle c + 5, finds way 0 clean and rebuilds way 1.
     - lost write
     - None needed. The second pass commits as a miss that allocates, and each way is reported once.
     - not a fault
     - ``test_tagpipe[tag_errors_two_pending_ways]`` (one replay, events in way order); ``test_tag_double_several_pending_ways``
   * - 2
     - As in case 1 with three pending ways 0, 1 and 2, found by a partial write to the line in way 1. On the first pass way 1 cannot hit, because T2 removes every uncorrectable way from the hit, and the pass replays before any append.
     - lost write
     - None needed. The second pass rebuilds way 1 and hits it, and the third commits the write as a secondary of way 1's MSHR.
     - not a fault
     - ``test_tagpipe[tag_errors_three_pending_ways]`` (writes the line of way 1, two replays); ``test_tag_double_several_pending_ways``
   * - 3
     - Pending ways 1 and 2 are uncorrectable, and so is way 0, which holds no pending line. A pass that leaves way 2 over carries only way 1's error into T3, so way 0 is neither invalidated nor reported nor removed from occupancy on that pass.
     - lost write, wrong register value
     - None needed. The last pass invalidates way 0, reports it and answers the read with SLVERR.
     - not a fault
     - ``test_tagpipe[tag_errors_pending_and_lost_ways]``; ``test_tagpipe_repair[repair_passes_with_event_fifo_full]``
   * - 4
     - The read of case 3 arrives while the error log is not ready and the correctable errors found by four earlier reads hold the event path, so its passes find the FIFO full. The FIFO wait is taken ahead of the left-over way, so a held pass writes nothing and replays with the same cause until the log drains.
     - lost error event, hang
     - None needed. After the log drains, the passes go on, every way is reported exactly once and the read gets SLVERR.
     - not a fault
     - ``test_tagpipe_repair[repair_passes_with_event_fifo_full]``
   * - 5
     - An operation in T3 has way 1 left over while the operation in T4 writes way 1 of the same set. An older repairing pass cannot be that writer, because it saw no error that the younger one does not also see and so rebuilds the same lowest way. Only the fill invalidation of way 1's MSHR can write it.
     - lost write
     - None needed. T3 takes the entry written in T4 and drops its error. The registered left-over flag still makes the operation replay, which costs one extra pass.
     - not a fault; no test
     - found by reading only
   * - 6
     - Ways 0 and 1 are uncorrectable and pending, and the fill of way 1 fails. Its invalidation checks only way 1. The MSHR still holds the entry and returns its record, so way 1 is rebuilt, which takes its partition from the MSHR, and is invalidated without a replay. The invalidation reports nothing.
     - wrong register value, hang
     - None needed. A later read miss in the set repairs way 0 in one pass, reports it once and allocates, and occupancy matches the tags. The reference model drops every error of the set at a fill invalidation, so this test checks the events itself.
     - not a fault
     - ``test_tagpipe_repair[repair_fill_invalidation_beside_pending_way]``
   * - 7
     - A scrub step of way 2 in a set whose ways 0 and 1 are uncorrectable and pending.
     - lost write
     - None needed. The step replays once, repairs both ways, reports both and then commits. Maintenance walks by line take the same path, which was read and not run.
     - not a fault; maintenance walks by line not run
     - ``test_tagpipe_repair[repair_passes_scrub_step]``
   * - 8
     - Ways 0 and 1 are uncorrectable and pending, and a read miss of another line in the set looks them up in T2 in cycle 41. The first pass repairs way 0. In the test, way 1's MSHR is then given its fill at once and retires in cycle 43, and the second pass looks up the set in cycle 46, where way 1 is no longer pending. That pass invalidates way 1 with the writes merged into its line and answers the read with SLVERR. *Knighton-LLC interface* promises the outcome that the read would have had with both ways repaired at once, which is a miss that allocates with both lines kept. The window is five cycles with no other replay waiting and longer behind older replays. The exposure before any lookup, which *Knighton-LLC microarchitecture* names, is a different case (a pending tag that fails and is never looked up before its MSHR retires).
     - lost write, wrong response
     - Fixed. ``kn_mshr`` holds back the retirement of every entry whose way a T2 lookup names as uncorrectable, the rebuilt one and those left over, and releases it when the tag pipe writes the rebuilt way of the entry's record in T4. A lookup in the cycle of the retirement blocks it at once. Held cycles are not counted by the retirement bound of ``kn_mshr_chk``, and the proof harness names no uncorrectable way, so the proved bound of 153 cycles holds only for entries that are never held (see *Knighton-LLC microarchitecture*, section "Data array and ECC"). In the test, way 1's MSHR is ready to retire in cycle 43 and retires in cycle 48, in the T4 of the second pass, and the read allocates. The exposure before any lookup is not closed. It would need a tag rewrite or check at every fill or retirement, each of which takes a pick slot, so a miss stream of 0.70 lines per cycle in a slice would need 1.4 picks per cycle.
     - fixed; no proof bounds the length of a hold
     - ``test_tagpipe_repair[repair_retire_between_passes]`` (way 1's MSHR is ready to retire between the passes and retires after the second one); ``test_mshr_mem[test_repair_hold]`` runs the hold in the RTL of ``kn_mshr``. Before the split of ``kn_mshr`` the hold missed the layout targets (40,129 cells and -34.4 ps). After it, ``make synth UNIT=kn_mshr SIZE=layout`` gives 37,826 cells and 131.9 ps, and ``make synth UNIT=kn_mshr_cam SIZE=layout`` 30,391 cells and 149.9 ps, whose worst path runs from the named ways through the repair select to the record.
   * - 9
     - The set match of ``kn_mshr`` is registered at the end of T1. We checked it in a cycle with an allocation in T4 and a retirement, and in the first cycles after reset. The allocated entry takes its match from the allocation record and a retiring entry drops out through its next valid bit. The allocation index is never a retiring entry, because it is taken from entries that are free at the start of the cycle. The T2 operation is always the T1 operation of the cycle before, and the match flops and valid bits reset to zero.
     - lost write
     - None needed. The registered match equals the T2 compare of the table in every cycle.
     - not a fault; no test
     - ``kn_mshr_chk.a_pending_ways`` in the MSHR unit tests, whose lines fall in different sets, so no set there holds two pending ways
   * - 10
     - Two MSHRs hold the same set and way, so the repair select would merge two tags.
     - lost write
     - None needed. A victim is never a pending way (the ways pending in T2, with the way allocated in T4), and a failed entry keeps its way pending until it retires, which is no earlier than the cycle its invalidation commits.
     - not a fault; no test
     - found by reading only. ``kn_mshr_chk.a_repair_record`` checks that one entry owns the record.
   * - 11
     - Two full-line writes allocate ways 0 and 1 of set 5 and both tags then take double-bit flips in the tag field. A read of a third line in the set finds both, gets SLVERR and invalidates both. ``kn_tp_decide`` has one decrement for a lost way, taken from the lowest, so the occupancy of partition 0 falls by one while its lines fall by two.
     - wrong register value, quota error
     - Fixed. T2 keeps only the lowest lost way in the errors it passes to T3 and replays at once while another lost way is left, like a left-over pending way. Each pass then invalidates, reports and counts one lost way, and the last one answers the read with SLVERR.
     - fixed
     - ``test_tagpipe_repair[two_lost_ways_occupancy]``
   * - 12
     - A full-line write of partition 0 allocates way 0 of set 5, and the tag takes a double-bit flip at codeword bits 5 and 21, so partition bit 2 is inverted. The read that finds the way invalidates it, but the decrement takes the partition from the uncorrectable codeword. By reading, partition 4 is decremented, and the test shows that partition 0 keeps the line in its count.
     - wrong register value, quota error
     - Fixed. This behaviour comes from before the change. An uncorrectable codeword gives no partition that can be trusted, so each tag entry now keeps a copy of its valid, stash and partition under a code of its own, and the decrement of a lost way takes them from the copy (case 13 of "Found during design").
     - fixed
     - ``test_tagpipe_repair[lost_way_partition_bits_flipped]``, which failed on the RTL before the fix at ``kn_tagpipe_chk.a_occupancy_matches_tags`` and passes with it
   * - 13
     - Forward progress of the immediate wakes under many errors. Every pass that is not held by the event FIFO writes back the way it rebuilds, and forwarding and the T4 correction only remove errors. The uncorrectable pending ways of the set therefore fall by one on each such pass. A held pass waits for the log, and only a new error can add a way. An operation takes at most one pass per such way plus its held passes, so no operation can livelock.
     - hang
     - None needed. In the test, six reads of other lines in a set with three such ways, picked back to back, all committed within 14 cycles, with four repair replays among them.
     - not a fault
     - ``test_tagpipe_repair[repair_passes_many_readers]``
   * - 14
     - Way w of set s is uncorrectable and pending in entry e, which is held and ready to retire. A hit on e's line looks up s in T2 in cycle c and a read miss of another line of s in cycle c + 1, and both get the record of e. The first write, in T4 of cycle c + 2, releases e, and e retires in that cycle because no lookup names it then. The miss allocates e again in its own T4 in cycle c + 3 while carrying the record of e's earlier allocation, and the hold took that write's release by entry index. The allocation's own clear of the hold came first in that cycle, so nothing went wrong at the ports, but nothing tied a release to its allocation, and a release that reached a held new allocation would let it retire before its way is rebuilt.
     - lost write (as case 8)
     - Fixed. A release in the cycle of an allocation of its entry is dropped. A record can name only an entry that is valid in T2, the lookup keeps every entry of its set from retiring in T2, and the registered match of its named ways does so in T3 unless a write releases the entry, so the entry of a record is free at the earliest when the record is in T4, where only the record's own operation can allocate it. Keeping the entry allocated instead until the second write would hang it when the second pass writes nothing, because its T3 takes the first write, so a write still releases the namings of the passes behind it. ``kn_mshr_chk`` counts the allocations of every entry and asserts that a release comes from the write of a record read from the entry's current allocation (``a_hold_release_same_allocation``) and that a hold ends only by its release or by a new allocation (``a_hold_ended``).
     - fixed
     - ``test_mshr_mem[test_repair_hold_reallocated]``, which fails on the RTL before the fix at ``a_hold_release_same_allocation`` and passes after it; ``test_mshr_mem[test_repair_hold_second_pass_no_write]`` (the second pass writes nothing and the entry must retire)

Review of the tag-pipeline T2/T3 split
======================================

A fifth review walked the split of the tag pipeline's T3 work into T2 (``kn_tp_prep`` with its ``kn_tp_prep_t`` record, the correction by the T4 commit only in ``kn_tp_correct``, the T2 monitor lookup with the update of the T4 slot in ``kn_atomic``, the victim choice by presence flags and OR trees in ``kn_repl`` and ``kn_tp_decide``, ``kn_stash`` in T2 and the walk command read in T2) against *Knighton-LLC interface* and *Knighton-LLC microarchitecture*. The cases below were walked cycle by cycle through the RTL as merged, comparing each flag that T2 now registers with what the earlier T3 computed from the same records one cycle later. Where no test placed the case, a directed tag-pipe unit test was written with its expected values from the unit reference model, and two top-level tests were written for the walk scope. No synthesis, timing, layout, proof or mutant run was made, so the T3 timing budget was not recomputed. By reading, T3 takes live inputs from the MSHR free count, the response FIFO counts and also the allocation index of ``kn_mshr``, which is found from the MSHR valid flags in the same cycle, as it was before the split.

No fault was found in the split itself. Cases 16b and 16c are faults of the quota compare in T2, which counts every operation of the partition in T3 as an allocation whatever that operation then decides. They are older than the split, because their tests fail in the same way on the RTL before it. Both were fixed after the review. T2 now makes the compare for both outcomes of the operation in T3 and T3 selects by that operation's own increment in the T4 record, as ``kn_tp_prep`` already does for the write-back and tracking room, and their tests pass.

On the merged RTL ``pytest dv/unit/tagpipe`` gave 32 passes and the two expected failures, and the top-level tests ``test_maint_invalidate_drops_dirty_lines`` and ``test_maint_under_traffic`` passed at the layout size along with the two new ones. The other top-level tests, the random tests and the performance tests were not run for this review.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 24 12 20

   * - #
     - case walked
     - severity if it failed
     - outcome
     - state
     - covering test or run
   * - 1
     - A read miss of line X allocates in T4 while a read of X is in T3. Its T2 lookup missed the MSHR table, so if T3 did not take the allocation with the index that ``kn_mshr`` gives in that cycle, the read would allocate too and X would get two ways.
     - data corruption
     - No fault. ``kn_tp_correct`` sets the MSHR hit, the index and a list of one entry from the registered same-line flag and the T4 record, and the read appends in T4. ``kn_mshr`` keeps the list open for the two younger operations behind an allocation.
     - not a fault
     - ``test_tagpipe[pairs_same_line_and_set]`` (every pair of reads, writes, atomics and stashes on one line and one set at distances 1 to 5, line absent, clean, dirty or pending)
   * - 2
     - The same two reads at distance 2, where the allocation is in T4 during the T2 lookup and in T5 when the read reaches T3.
     - data corruption
     - No fault. ``kn_tp_prep`` applies the allocation with the index that the T5 record will carry, and the list counts one entry, so the next append leaves it open.
     - not a fault
     - ``test_tagpipe[pairs_same_line_and_set]``
   * - 3
     - A secondary list holds 6 or 7 entries and requests to its line append at distances 1 and 2. If the flags of full and full after one more append were off by one, a ninth entry would be written past the list.
     - data corruption
     - No fault. T2 turns the table count into both flags and moves them by one for an append in T4, and T3 takes the second flag when the operation in T4 appends. With 7 entries the first request makes 8 and the second replays. With 6 entries both append and the third replays.
     - not a fault
     - ``test_tagpipe_overlap[secondary_list_limit_back_to_back]`` (lists of 5, 6 and 7 entries, three requests on consecutive cycles); ``test_tagpipe[storm_full_tables]``
   * - 4
     - Operations to one line and set at distances 3 to 5. The tables must hold the older commit, and the lock of an RMW issued in T5 is applied both by ``kn_tp_prep`` and by the data unit's lock answer.
     - data corruption
     - No fault. From distance 3 the T2 lookup reads the commit from the tables. Both sources only set the same lock bit, so applying it twice changes nothing.
     - not a fault
     - ``test_tagpipe[pairs_same_line_and_set]`` (partial writes and atomics at distances 3 to 5)
   * - 5
     - A miss evicts dirty line V at distance 1 or 2 ahead of a miss to V. If the younger miss did not see V's new write-back entry, it would read memory before the write-back lands or forward from an older entry.
     - data corruption
     - No fault. The memory write of the T4 record sets the write-back and tracking hits and drops forwarding, in T2 for distance 2 and in T3 for distance 1, so the miss waits for V's B. The unit testbench never offers forwarding, so the dropped forward was checked by reading only.
     - not a fault; forwarding not run
     - ``test_tagpipe_overlap[dirty_victim_then_miss_to_it]`` (one-way and two-way masks, distances 1 to 3). The unit testbench never offers forwarding.
   * - 6
     - The write-back or tracking table has one free entry and two operations allocate at distances 1 and 2, with and without an entry kept for an older waiter.
     - data corruption, hang
     - No fault. ``kn_tp_prep`` subtracts the allocation in T4 from the registered count and compares the rest for the four cases, and T3 picks one with the T4 record and its reservation. The result equals the earlier T3 compare against T4 and T5.
     - not a fault
     - ``test_tagpipe_overlap[memory_write_room_back_to_back]``; ``test_tagpipe[storm_full_tables]``
   * - 7
     - An older operation to a line replays from T4 while a younger one to the line is in T2 or T3, also with both replayed and ordered by the replay queue.
     - data corruption
     - No fault. The flag that the operation in T4 is older is found in T2 from the queue's order matrix by the same expression as before, and ``kn_tp_prep`` applies it with the replay of the T4 record. T3 keeps its check against T4.
     - not a fault
     - ``test_tagpipe[storm_full_tables]`` (age order of every line checked at each commit, order replays seen)
   * - 8
     - Ports 1 and 2 hold monitors on line X. A write of X from port 0 is followed by their exclusive writes at distances 1 and 2.
     - protocol violation
     - No fault. The clear of the write in T4 empties the T3 check at distance 1 and the T2 lookup at distance 2, so both writes fail and clear nothing.
     - not a fault
     - ``test_tagpipe_overlap[exclusive_writes_behind_plain_write]``; ``test_tagpipe[exclusive_two_ports]``
   * - 9
     - One pair reads lines X and Y exclusively at distance 1 or 2. If the younger read missed the entry the older one took, the pair would hold two monitors, and a set that reuses the pair's entry without a search would take the wrong one.
     - protocol violation
     - No fault. The pair vector of the younger read is corrected in T3 and T4 by the entry that the older read took, so it takes the same entry. ``kn_tagpipe_chk`` asserts one monitor per pair.
     - not a fault
     - ``test_tagpipe_overlap[exclusive_pair_two_lines]``, with ``kn_tagpipe_chk.a_monitor_one_per_pair`` bound
   * - 10
     - All 64 monitors are valid and a new pair's exclusive read takes the oldest entry while the exclusive write of the pair that owned it follows at distance 1, 2 or 3.
     - protocol violation
     - No fault. With every entry valid the spare entry is the one of rank 0, found from flops. The T3 check, and a T2 lookup behind it, remove the taken entry from the write's match, so the write fails.
     - not a fault
     - ``test_tagpipe_overlap[monitors_full_oldest_replaced]``
   * - 11
     - A deferred monitor update reaches the T4 slot while an operation is in T2, and the operation displaced at the retirement replays. Two retirements on consecutive cycles were walked as well.
     - protocol violation
     - No fault. The T2 lookup applies the update of the T4 slot, deferred or not, with its line compared against the item in T2, and the displaced operation replays in T3 when it depends on the monitors.
     - not a fault
     - ``test_tagpipe[exclusive_write_beside_deferred_update]``; ``test_tagpipe[exclusive_write_across_deferred_update]``
   * - 12
     - A miss allocates way w of set s in T4 while another miss of s is in T3. The pending way, tag entry and RRIP vector of the allocation must reach the younger miss's victim choice.
     - data corruption
     - No fault. The registered per-way selects give T3 the T4 entry, RRIP vector and allocated way, and ``kn_repl`` removes that way from the candidates. The highest RRPV from presence flags and the lowest way from ``kn_first_way`` give the same victim and RRIP vector as the earlier priority loops.
     - not a fault
     - ``test_tagpipe_overlap[full_set_misses_back_to_back]`` (victims and RRIP state checked); ``test_tagpipe[pairs_same_line_and_set]``
   * - 13
     - A walk by set and way reaches way w while T4 writes w, with a range scope (inside, outside, and a range that wraps past the top of the address space) and a partition scope.
     - stale memory, lost line
     - No fault. The scope of the walk's way is compared in T2 on the forwarded entry and again in T3 from the T4 entry when T4 writes that way. ``kn_in_range`` gives the earlier offset compare for every base and length. A range that runs past PA 2^48 is refused at MAINT_CMD, so a wrapping range cannot reach the slice. ``kn_maint`` changes its command only when idle, after every walk operation has committed.
     - not a fault; the 1 and 2 cycle distances were not measured
     - ``test_invalidate_range_walked_by_way`` and ``test_invalidate_partition_beside_other_partition`` (layout size). Traffic completes during the walk in both, but whether a write of the walked way fell 1 or 2 cycles ahead of the walk operation was not measured. The unit testbench ties the walk command to scope ALL, and the other top-level range commands are shorter than a slice and walk by address.
   * - 14
     - A fill-error invalidation of a pending way meets other operations of its set at distances 1 and 2.
     - hang, lost line
     - No fault. It rebuilds and checks only its own way in T2 and T3, has no order or resource hazard and is not held by a full error FIFO, so it never replays, which ``kn_tagpipe_chk`` asserts.
     - not a fault
     - ``test_tagpipe_overlap[fill_error_invalidation_in_busy_set]``; ``test_tagpipe[maintenance_and_fill_error]``
   * - 15
     - A correctable tag error is fixed by the operation in T4 in the same set, and an uncorrectable tag of a pending way is rebuilt in T2 and repaired at distance 1.
     - lost write, wrong error count
     - No fault. A T4 tag write of the way replaces the entry and clears its error flags in T3, and the T2 forwarding does the same for the older writes. A pending way is rebuilt in T2 from its MSHR's copy (pending ways include the allocation in T4), and a repair in T4 reaches T3 through the same selects.
     - not a fault; no test
     - found by reading only. No unit test places a tag error 1 or 2 cycles from its fix.
   * - 16
     - A stash of partition p at its stash quota while stashes of p allocate in T3 and T4, and a core read hit behind a stash hit that sets the stash bit.
     - wrong stash occupancy
     - No fault. T2 counts the stash in T3 and the increment in T4, which is exact when both allocate. The stash bit written in T4 reaches the read at distance 1 through the T4 selects, and the read clears it.
     - not a fault
     - ``test_tagpipe_overlap[stash_quota_with_allocations_in_flight]``
   * - 16b
     - Partition 1 has a stash occupancy of 1 and a stash quota of 2. A stash hit on a line that already carries the stash bit is in T3 while a stash miss of partition 1 to another line is in T2. The hit changes no occupancy, so the interface specification has the miss allocate with the stash bit. T2 counts the stash in T3 as an increment, the miss sees its partition at the quota and is written around. At distances 2 and 3 it allocates.
     - policy deviation
     - Fault, older than the split. Fixed. ``kn_repl`` compares the stash occupancy in T2 with and without one more stashed line, and ``kn_stash`` decides with the compare without it. When the record now in T4 shows that the operation ahead raised the stash occupancy of the same partition, T3 takes the compare with it, and ``kn_tp_decide`` withdraws the allocation or the new stash bit. The stash hit raises nothing, so the miss allocates with the stash bit at every distance. Because a stash hit raises the count of the line's partition, not the stash's, a stash of partition 1 that sets the bit on a line of partition 2 one cycle ahead of a stash miss of partition 2 was not counted at all before the fix, and that miss allocated beyond the stash quota of partition 2. T3 now compares the partition of the increment, so this case is covered too.
     - fixed; the stash hit that is charged to another partition was left open and is case 16d
     - ``test_tagpipe_overlap[stash_quota_behind_stash_hit]`` and ``test_tagpipe_overlap[stash_quota_behind_other_partition_stash_hit]``, both failing on the RTL before the fix. ``kn_repl_chk.a_stash_within_quota`` checks the stash's own partition only.
   * - 16c
     - Partition 1 holds 2 lines of set 5 and has a quota of 3. A read with the no-allocate hint that misses is in T3 while a miss of partition 1 in set 5 is in T2. The occupancy is below the quota, so the specification has the miss allocate in the lowest invalid way (way 2). T2 counts the no-allocate miss as an allocation, the miss is treated as at its quota and replaces an own line (way 0). A read that joins the allocation in T4 ahead of it gives the same result, because T2 judges it by its uncorrected hit.
     - policy deviation
     - Fault, older than the split. Fixed as for 16b, with the occupancy increment of the T4 record. The second compare in T2 counts every port operation of the partition in T3, hit or not, and the victim choice reads the flag that T3 picks by ``occ_inc``. The miss allocates way 2 behind both the no-allocate miss and the secondary.
     - fixed
     - ``test_tagpipe_overlap[quota_behind_non_allocating_miss]``
   * - 16d
     - Partition 2 is at its stash quota of 3. A stash of partition 1, which is below its own stash quota, hits a clean line of partition 2. T2 compares the stash occupancy and quota of partition 1, so the hit sets the stash bit and partition 2 holds 4 stashed lines. Each further stash of another partition onto its lines raises it again. ``kn_repl_chk.a_stash_within_quota`` checked the stashing partition only and stayed silent.
     - stash quota exceeded
     - Fault, found by reading the RTL against *Knighton-LLC interface*. Fixed. A stash is charged to the partition that owns the line after it, its own on a miss that allocates and the line's on a hit, and only that partition's stash quota counts. ``kn_repl`` keeps the 64 stash quotas in flops instead of the partition RAM and flags in T3 every partition at its stash quota, with the net stash step of the commit in T4 counted. ``kn_tp_decide`` selects the flag of each way's partition and takes the hit way's flag for a stash hit and the request partition's flag for a stash miss. The T2 stash compare is gone. ``kn_repl_chk.a_stash_within_quota`` now checks every partition: its stash occupancy rises only from below the stash quota that its T3 decision saw. ``kn_tagpipe_chk.a_stash_occupancy_matches_tags`` compares every stash occupancy counter with the stash bits in the tags.
     - fixed
     - ``test_repl[stash_hits_onto_full_partition]`` (stashes of partitions 1 and 3 onto the lines of partition 2 at spacings 0 to 4, occupancy sampled every cycle), which failed on the RTL before the fix with partition 2 at 5 stashed lines against a quota of 3. The tag-pipe testbench now checks the stash increment of every commit against the unit reference in all its tests. ``make synth UNIT=kn_repl SIZE=layout`` gave 36,853 cells and 115.7 ps of slack on commit c225c0b, against 25,109 cells and 54.1 ps before the fix.
   * - 17
     - An MSHR retires while a miss woken for it, or for a free entry, is in T3.
     - data corruption, hang
     - No fault. A miss of the retiring line saw the entry merging in T2 and replays, and the retirement falls in the event window of its push, so it is woken at once. A miss woken for a free entry reads the live free count, which counts the retiring entry, and allocates it in T4. The T2 pending ways still hold the retiring way, which narrows the victims of one operation only.
     - not a fault; no test
     - found by reading only. The unit testbench never retires an entry within three cycles of a lookup of its line.

Timing of the way power-down path
=================================

After its nets between units were buffered, the layout-size ``kn_top`` had one path between slice-0 units that missed 2.35 ns, from the way power-down register of ``kn_maint`` to ``prep_t3_q[0]`` of ``kn_tagpipe`` (-143.0 ps, ``make synth-buffered SIZE=layout``). We traced it at the slow corner with ``report_checks`` in OpenROAD on that netlist (the ``make synth UNIT=kn_top SIZE=layout`` netlist of the RTL before the replay pick's age limit), with the same libraries, constraints and ``repair_design`` as ``make synth-buffered``. The netlist of the RTL just before the fix gives the same -143.0 ps from ``pwr_down_q[2]``. The fix below is in the RTL, and the figures after it were measured on the RTL with and without it.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 26 10 20

   * - #
     - failing case
     - severity
     - fix
     - state
     - covering test or run
   * - 1
     - With its nets between units buffered, the layout-size ``kn_top`` misses 2.35 ns by 143.0 ps from the way power-down register of ``kn_maint`` to ``prep_t3_q[0]`` of ``kn_tagpipe``. The way-off vector was formed in the cycle and blanked the T2 uncorrectable flags, which go to the repair lookup of ``kn_mshr`` and come back into the T2 rebuild and the walk-scope compare. The T5 forward flag ``fwd5_t2_q`` reaches the same endpoint at -76.1 ps, so a fix of the power-down register alone would not do.
     - timing failure
     - The way-off vector is a register of ``kn_tp_array`` (``way_off_q``), the tag RAMs take the power-down mask one cycle after ``kn_maint``, and the T2 error flags are settled in T1, leaving only the T4 forward in T2 with a flag of its own.
     - fixed; the full-size ``make synth`` has not been run on the current RTL
     - ``make synth UNIT=kn_top SIZE=layout`` with its ``make synth-buffered SIZE=layout`` on commit 3314c15, where every path between slice-0 units met after buffering, those from ``kn_maint`` by 1,361.9 ps (*Synthesis and layout*, "Buffered paths between units"); ``make synth UNIT=kn_tagpipe SIZE=layout`` and ``make synth UNIT=kn_tp_array SIZE=layout`` (table below); ``kn_tp_array_chk.a_way_off_register``, ``a_tag_gating_delayed`` and ``a_no_write_to_gated_way``; ``test_power_down_under_traffic``, ``test_power_way_down_up_every_port``, ``test_power_down_dirty_way``, ``test_tagpipe[way_power_cycle_under_traffic]`` and ``test_tagpipe[tag_error_corrected_ahead_of_lookup]``

The path runs through two units and back within T2. The uncorrectable flags of the sixteen ways go from ``kn_tp_array`` to the repair lookup of ``kn_mshr``, whose repair record comes back into the T2 rebuild of ``kn_tagpipe`` and from there into the walk-scope compare of ``kn_tp_prep``. Bit 0 of ``kn_tp_prep_t`` is ``maint_in_scope``, which takes the entry of the operation's own way and compares it with the range of the walk command. The flag of a way was cleared for an off way, and the way-off vector was formed in the cycle, as the OR of ``pwr_down_q`` of ``kn_maint`` with the walk and cold registers of ``kn_tp_array``. The table follows the worst bit, ``pwr_down_q[2]``, through the units. Arrivals are in ps from the clock edge.

.. list-table::
   :header-rows: 1
   :widths: 40 15 15 15

   * - point on the path
     - unbuffered
     - buffered
     - added
   * - ``pwr_down_q[2]`` of ``kn_maint`` and its inverter and buffer, leaving ``kn_maint``. The register drives 14 logic inputs: the gating of the four data banks, two gates of ``kn_maint``, three of ``kn_tp_array`` and five of ``kn_tag_ram``.
     - 177.1
     - 188.7
     - 11.6
   * - way-off gate of way 2 in ``kn_tp_array``, which drives 138 logic inputs through a buffer tree of ten levels, four of them on this path
     - 234.5
     - 235.8
     - 1.3
   * - T2 uncorrectable flag of way 2
     - 513.3
     - 535.2
     - 20.6
   * - repair-ways output of ``kn_tagpipe``, entering ``kn_mshr`` (67 logic inputs)
     - 610.8
     - 649.6
     - 16.9
   * - per-entry way match and repair record select of ``kn_mshr``, leaving it
     - 1,444.9
     - 1,646.2
     - 162.5
   * - T2 rebuild of ``kn_tagpipe``, entering ``kn_tp_prep``
     - 1,595.4
     - 1,839.8
     - 43.1
   * - own-way entry and range compare of ``kn_tp_prep`` at ``prep_t3_q[0]``
     - 2,185.9
     - 2,474.5
     - 44.2
   * - slack against 2,331.5 ps
     - 145.6
     - -143.0
     - 288.6

Two things make the path miss. Its start is late, because the way-off vector settles 234.5 ps into the cycle and its tree takes another 279 ps to reach the error flag. The registered flag ``ue_t2_q``, which feeds the same gate directly, leaves the endpoint 300.5 ps after buffering. Buffering then adds 288.6 ps, and most of it (162.5 ps) inside ``kn_mshr``, where each level of the fan-out trees of the repair ways and of the record select gains a buffer stage. The way-off tree itself adds only 20.6 ps. The power-down register is the worst start only because its tree is the deepest. After buffering, the T5 forward flag ``fwd5_t2_q`` of ``kn_tp_array`` reaches the same endpoint through the error flags with -76.1 ps, and the next starts (the T5 and T6 commit records, the walk and cold registers and ``fwd6_t2_q``) have 0.6 to 69.6 ps. A fix of the power-down register alone would therefore leave the endpoint failing. The kn_tagpipe-internal paths are not among the inter-unit lines of ``make synth-buffered``, whose summary line reports only the worst path of the whole design. The same buffering leaves 256 more endpoints failing, inside ``kn_rob`` of both ``kn_dist`` ports (``burst_q`` to ``head_q``, -101.3 ps), with and without the fix below. They were not analysed.

The fix keeps every stage and moves the slow terms of the error flags out of T2.

* The way-off vector is a register of ``kn_tp_array`` (``way_off_q``), loaded from the power-down mask and the next state of the walk and cold registers. It drives the T2 blanking of the entries, ``kn_tp_prep``, the way-off and victim registers of T3 and the mask of the T4 tag writes. The tag RAMs take the power-down mask one cycle after ``kn_maint`` (``tag_pwr_down_q``), so RAM gating and way-off agree in every cycle. The data RAMs keep the timing of ``kn_maint``. A way therefore stays visible to lookups for one cycle after its data RAMs are deselected. This is harmless, because in that cycle the tag RAM still holds what it held in the cycle before, the flush has left no valid tag in the way, the way is out of the allocation mask and a scrub step reads data only for a valid tag. Operations whose T2 fell in the four cycles before the deselection reach the data banks after it in any case, and the RTL before the fix already relied on the same facts for them. *Knighton-LLC microarchitecture*, section "Way power-down", gives the argument cycle by cycle. After a power-up the tag RAMs are on again in the cycle in which ``kn_maint`` raises the init request, two cycles before the first walk write, and the cold register keeps the way off until one cycle after the walk, as before.
* The T2 error flags are settled in T1. The flags registered into T2 are blanked for the ways that are off in T1 or will be off in T2 (``way_off_q | way_off_d``), and cleared for the tag writes that will be forwarded from T5 and T6, whose records are in T4 and T5 during T1. Only the T4 forward is left for T2. It takes a per-way flag of its own (``fwd4_err_t2_q``), set where the T4 set compare hits and T1 found an error in the way, so each flag has its own input and synthesis keeps it apart from ``fwd4_t2_q``, which drives every forwarded entry bit. The entry forwarding is unchanged. The uncorrectable flags now leave ``kn_tp_array`` one AND gate after their flops.
* The bound checker ``kn_tp_array_chk`` asserts that the way-off register equals the RAM gating OR the walk and cold registers (``a_way_off_register``), that the RAM gating is the power-down mask of the cycle before (``a_tag_gating_delayed``), and that no tag write reaches a deselected tag RAM (``a_no_write_to_gated_way``).

The unit figures are from ``make synth UNIT=<unit> SIZE=layout``, the RTL before the fix being an untouched copy of the same branch. The buffered figures are from ``make synth-buffered SIZE=layout HIER_NETLIST=...`` on one ``kn_top`` layout netlist (``make synth UNIT=kn_top SIZE=layout`` of the RTL before the fix) whose kn_tagpipe modules were replaced by those of the ``kn_tagpipe`` unit run of each RTL, so both columns share the mapping of every other unit. The lines for single start and end points come from ``report_checks`` added after the same buffering.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - figure
     - before the fix
     - with the fix
     - measured by
   * - cells, area and worst slack of ``kn_tagpipe``
     - 116,240 (39 macros), 26,669.8 um2, 402.6 ps
     - 116,163 (39 macros), 26,706.9 um2, 378.6 ps
     - ``make synth UNIT=kn_tagpipe SIZE=layout``
   * - cells and worst slack of ``kn_tp_array``
     - 22,595 (34 macros), 341.4 ps
     - 22,685 (34 macros), 392.7 ps
     - ``make synth UNIT=kn_tp_array SIZE=layout``
   * - latest arrival at ``tagpipe_mshr_repair_ways_t2_o`` from a register of ``kn_tagpipe``, unbuffered
     - 555.7 ps (541.7 ps from ``fwd5_t2_q``)
     - 338.6 ps, from ``t2_op_q``, and no path from ``fwd5_t2_q`` or ``maint_tagpipe_pwr_down_i``
     - ``report_checks`` in OpenSTA on the ``kn_tagpipe`` unit netlist
   * - worst path from ``kn_maint`` and from ``kn_tagpipe`` to the other slice-0 units, buffered
     - -91.5 ps (from ``pwr_down_q[11]`` to ``prep_t3_q[0]``) and 701.5 ps
     - 1,419.0 ps and 807.3 ps
     - ``make synth-buffered SIZE=layout HIER_NETLIST=...``
   * - worst path between slice-0 units, buffered
     - -91.5 ps, the power-down path
     - 270.9 ps, ``kn_mshr`` to ``kn_data``
     - as above
   * - worst path into ``prep_t3_q[0]``, buffered
     - -91.5 ps, from ``pwr_down_q[11]``
     - 233.7 ps, from ``t2_op_q``
     - ``report_checks`` after the same buffering
   * - worst path from ``pwr_down_q`` of ``kn_maint`` and from ``fwd5_t2_q``, buffered
     - -91.5 ps and -23.2 ps, both to ``prep_t3_q[0]``
     - 2,009.7 ps to ``ce_t2_q`` and 1,256.0 ps to ``prep_t3_q[0]``
     - as above

The worst slack of the ``kn_tagpipe`` unit run moved from 402.6 to 378.6 ps. Before the fix the worst path was the ``kn_atomic`` path from the MSHR retirement index to the T3 monitor match (see the next section), and the T3 path from ``set_tag_we_t4_q`` through ``kn_tp_correct``, ``kn_repl`` and ``kn_tp_decide`` to ``set_alloc_way_t4_q`` had 423.1 ps. With the fix that T3 path is the worst, at 378.6 ps. None of its modules was changed. Their mapping shifts with a change elsewhere in the unit, and we have not found out how. The netlist of the same RTL one step earlier, without the reset of the monitor match register of ``kn_atomic``, gave 291.9 ps on that path, and the first timing of this fix gave 271.0 ps. With the fix the power-down path is no longer among the failing paths after buffering, and the worst path of the buffered layout-size ``kn_top`` is inside ``kn_rob`` of a ``kn_dist`` port (``burst_q`` to ``head_q``, -101.3 ps), one of the 256 endpoints that fail there with and without the fix.

These tests pass on the RTL with the fix: ``dv/unit/tagpipe`` (47 passed and the strict expected failure ``test_tagpipe_repair[lost_way_partition_bits_flipped]``), ``dv/unit/maint`` (10 passed) and the 20 top-level power, exclusive and atomic tests (``pytest dv/top -k "power or exclusive or atomic"``), among them ``test_power_down_under_traffic``, ``test_power_way_down_up_every_port`` and ``test_power_down_dirty_way``. Mutant row 19 sits on the T4 forward clear of the error flags. With the flags settled in T1 only a tag error on the way that the T4 write replaces reaches it, so its row names ``test_tagpipe[tag_error_corrected_ahead_of_lookup]``, which kills it and passes on the RTL before and after the fix. ``make lint-format lint-verible lint-tagpipe lint-kn_top lint-kn_top_asap7 elab-tagpipe elab-kn_top`` passes, and the mutant rows of the tag pipeline (15, 16, 17, 19 and 34) are killed by their tests. Layout, ``make gls-top``, the gate-level runs of the blocks other than ``kn_atomic``, the proofs and the full-size synthesis were not run with the fix.

Feedthrough of kn_atomic
========================

A block laid out on its own gets the common port budgets of the unit SDC, 705 ps at each end, so a path that crosses it from an input to an output keeps 940 ps for its own logic. The boundary of a layout block should therefore have a flop on at least one side of every port. ``kn_atomic`` broke this on its T2 monitor match, which ``kn_tagpipe`` only registered for T3 and handed back as ``match_t3_i``. The fix moves that register into ``kn_atomic``, so the lookup never leaves the block and no cycle is added. The lookup, the update of the T4 slot applied to it and the T3 check with the forwarded T4 clear are the same logic as before.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 26 10 20

   * - #
     - failing case
     - severity
     - fix
     - state
     - covering test or run
   * - 1
     - Laid out alone, ``kn_atomic`` misses 2.35 ns by 246.1 ps from ``retire_idx_i`` to ``match_t2_o``. When a retiring MSHR has a deferred update, its set and clear flags and its pair are selected by the retirement index among 64 entries, the T2 compares switch to the retiring line and pair, and the 64 line and pair compares give the match, all in the cycle of the retirement. Inside ``kn_tagpipe`` the same path met the clock with 402.6 ps, because only one port budget applies there.
     - timing failure of a layout block
     - The T3 register of the match (``match_t3_q``) is in ``kn_atomic``, reset like the control state because the T3 check is read from it, and the ports ``match_t2_o`` and ``match_t3_i`` are gone. The retirement inputs now end at flops of the block. The ports left without a flop inside the block (``excl_ok_t3_o``, ``pair_busy_t3_o``) are driven from the T4 record registers of ``kn_tagpipe`` through a few gates and meet the common budgets, so no port budget of its own is needed.
     - fixed
     - ``make synth UNIT=kn_atomic SIZE=layout`` on commit 028e5e8, with the common budgets: 29,775 cells and 471.0 ps (29,973 cells and -246.1 ps before), worst path ``set_t4_i`` to ``excl_ok_t3_o`` at depth 10, and the retirement path to ``match_t3_q`` at 472.3 ps; ``make gls-run GLS_RUN_UNIT=kn_atomic``, whose wrapper now checks the T3 result, since the match no longer leaves the block; the exclusive and atomic tests of ``dv/unit/tagpipe`` and ``dv/top``

Victim choice of kn_repl
========================

Once every block port that its parent drives through its own logic took the budget measured in the parent with the wire allowance (*Synthesis and layout*, section "Constraints"), ``kn_repl`` missed its own synthesis on the victim choice. The T3 entries reached it after ``kn_tp_correct`` had applied the tag writes of T4, and the corrected entries also fed the 64:1 selects of ``kn_tp_decide``, so they arrived late at a port with no flop on either side.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 26 10 20

   * - #
     - failing case
     - severity
     - fix
     - state
     - covering test or run
   * - 1
     - ``make synth UNIT=kn_repl SIZE=layout`` on commit 0596c0b with the measured budgets: ``entry_t3_i`` arrives at 383.8 ps plus the wire allowance, and the victim path to ``way_t3_o``, which has 735.5 ps of decision logic behind it in ``kn_tagpipe``, misses 2.35 ns by 29.3 ps.
     - timing failure of a layout block
     - ``kn_repl`` takes the registered T3 entries and RRPVs with the T4 tag and RRIP writes and the way-off vector, and forms the corrected entries itself. The logic is the same as in ``kn_tp_correct``, which keeps its copy for the decision. ``kn_tagpipe_chk.a_repl_entries_match_decision`` checks that both copies agree in every T3 cycle.
     - fixed
     - ``make synth UNIT=kn_repl SIZE=layout`` on commit 916c803: 37,428 cells and 60.5 ps (worst from ``tag_we_t4_i`` to ``way_t3_o``), with ``entry_t3_i`` now measured at 105.9 ps (``make port-budgets UNIT=kn_tagpipe``); ``dv/unit/tagpipe`` (48 passed and the strict expected failure) with the new assertion

Paths across the data array blocks
==================================

The first layouts of the data array blocks missed setup on paths that run through two or three blocks of ``kn_data`` in one cycle, where the block build times each end with a port budget that the real driver or receiver does not need. The boundary of a hardened block should have a flop on at least one side, and where it cannot without a cycle that a target cannot pay, the port gets the budget that ``make synth UNIT=kn_data SIZE=layout`` measures for it (*Synthesis and layout*, section "Constraints"). The three paths below were fixed that way. The figures are from the runs named in the last column on the RTL with the fixes, and none of the blocks has been laid out again.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 26 10 20

   * - #
     - failing case
     - severity
     - fix
     - state
     - covering test or run
   * - 1
     - A read hit in the read stage. The row went from the bank macros through the way select of ``kn_data_bank``, the bank select of ``kn_data``, the SECDED check and correction of ``kn_data_read`` and into the response FIFOs of ``kn_data_rsp`` in one cycle. The bank was given a 1,280 ps output budget on ``rdata_o`` for it and its first layout still missed by 170.6 ps there after clock tree synthesis.
     - timing failure
     - ``kn_data_bank`` registers the row behind the way select, and the check runs from that register in a new row stage between the access and read stages. Every bank read takes that path (hits, victim and clean reads, RMW reads, scrub reads and the rereads of ECC corrections), and the fill merge reads no bank. The row lock covers the row stage, five stages in all, the event and correction FIFO room counts the reads in it, and the correction FIFO grows from two to four entries so that a read can still issue in every cycle. The unloaded read hit takes 14 cycles instead of 13, and a response FIFO entry is held for six cycles instead of five, which the eight entries still cover. The 1,280 ps budget of ``rdata_o`` is removed.
     - fixed; not laid out again
     - ``make synth UNIT=kn_data_bank SIZE=layout`` (609.1 ps of slack at 27,128 cells); ``test_data[test_hits]`` (answer four cycles after T5); ``test_data[test_rmw_lock_victim]`` and ``kn_data_chk.a_row_lock_row_stage``; ``test_hit_latency`` (14 cycles); ``test_read_hits`` (1.000 lines per cycle) and ``test_hit_mix_strobed`` (0.905); ``make gls-run GLS_RUN_UNIT=kn_data_bank``
   * - 2
     - The feedthrough of ``kn_data_read`` from its row inputs through the granule decode to the acknowledgement outputs. The block build gave it 940 ps between the two common port budgets, synthesis met that by 22.5 ps, and the first layout left 68 ``ack_o`` outputs at -135.2 ps after clock tree synthesis.
     - timing failure
     - The row now comes from a register (fix 1). A register at either end of the read stage would add a cycle to the read hit, which has none left, so the read-stage inputs get the arrivals measured in ``kn_data`` (``make port-budgets UNIT=kn_data``) with 235 ps for the wires: 411.0 ps for ``row_i``, which also crosses the bank select, and at most 237.3 ps for the record, write data, valid and fill-queue flags. The outputs keep the common budget.
     - fixed; not laid out again
     - ``make synth UNIT=kn_data_read SIZE=layout`` (51.9 ps of slack, from ``row_i`` to ``ack_o``); ``make synth UNIT=kn_data SIZE=layout``; ``make gls-run GLS_RUN_UNIT=kn_data_read``
   * - 3
     - The row lock compares of ``kn_data_issue``. Its second layout missed by 1.3 ps at the slow corner on three ``bank_read_o`` outputs, whose paths start at ``lock_set_i`` and ``lock_way_i``. The block build times those with the 705 ps input budget, but ``kn_data`` drives them from its stage registers.
     - timing failure
     - ``lock_set_i``, ``lock_way_i`` and ``lock_valid_i`` get their arrivals in ``kn_data`` (116.8, 113.6 and 237.4 ps from ``make port-budgets UNIT=kn_data``) with 235 ps for the wires. Registering them inside the block would need a copy of the five lock stages fed from its own issue, so the budget is the cheaper fix, and the lock logic is unchanged.
     - fixed; not laid out again
     - ``make synth UNIT=kn_data_issue SIZE=layout`` (85.1 ps of slack on commit 0596c0b, from ``head_op_i`` to ``issue_rec_o``); ``make gls-run GLS_RUN_UNIT=kn_data_issue``

Timing of the reorder buffer start path
=======================================

After its nets between units are buffered (``make synth-buffered``), ``kn_top`` had 256 failing endpoints inside ``kn_rob`` of both ``kn_dist`` ports, all into the head bits: -83.0 ps at the full size (depth 63) and -101.3 ps at the layout size (depth 60). The unit synthesis of the port met the same path only because nothing there is buffered. We traced it on the ``make synth UNIT=kn_dist_port SIZE=layout`` netlist with ``report_checks`` in OpenROAD at the slow corner, as it came from synthesis and again after the ``repair_design -pre_placement`` that ``make synth-buffered`` runs, and then changed the RTL.

.. list-table::
   :header-rows: 1
   :widths: 4 30 10 24 12 20

   * - #
     - failing case
     - severity
     - fix
     - state
     - covering test or run
   * - 1
     - A burst finishes while another burst is still being given its slots. In one cycle the path runs from the slot of the incomplete burst (``burst_q``) through the eligible vector, the 128-slot round robin, the start slot, the finish slot and the link field of the finishing burst into the head bit of its successor (``head_q``). With the nets buffered it misses 2.35 ns.
     - timing failure
     - A burst held in the ROB starts from registered candidates: the round-robin pick of the cycle before, the successor that the last finish registered, and the head whose first line arrived in the cycle before. The successor counts as the head through its register for one cycle, and its head bit is set from that register. A new burst may link to a tail that finishes in the same cycle and then becomes the registered successor, so the finish no longer reaches the tail compare. The bypass, and with it the unloaded read-hit latency, is unchanged.
     - fixed
     - ``make synth UNIT=kn_dist_port SIZE=layout`` and ``UNIT=kn_dist_port_io`` (figures below); the ``dist`` proof of ``make formal`` with the invariants of the candidates; ``test_dist_stream``, ``test_dist_stream_two_ports`` and ``test_dist_latency``; ``test_read_hits``, ``test_hit_mix_strobed``, ``test_hit_latency`` and ``test_bursts``; ``make synth UNIT=kn_top SIZE=layout`` with its ``make synth-buffered SIZE=layout`` on the current RTL, where every path meets after buffering and the worst (247.7 ps) runs inside ``kn_rob`` from ``chain_slot_q`` to ``pick_slot_q`` (README, "Known issues"). The full-size ``make synth-buffered`` has not been run on the changed RTL.

In the buffered unit netlist the path arrived at 1,984 ps. It spent about 980 ps from ``burst_q`` through the decoder of the incomplete burst and the arbiter (the priority search and the encoder of the grant), about 750 ps in the fan-out of the start and finish slots and the 128-way select of the link field, and the rest in the decoder of the successor and the head-bit logic. Each of those nets reaches every slot, so buffering stretched the path from 35 to 48 cells in the unit netlist, and in ``kn_top`` to 60 and 63. After the change the arbiter ends at the pick register and the link read at the successor register, and the start takes only registered candidates. The head bits now take only the start slot, the successor register and the tail compare of a new burst. The table gives the figures of the two port blocks, before the change (the RTL of the last results) and after it.

.. list-table:: Reorder buffer paths of the port blocks, slow corner
   :header-rows: 1

   * - figure
     - ``kn_dist_port`` before
     - ``kn_dist_port`` after
     - ``kn_dist_port_io`` before
     - ``kn_dist_port_io`` after
   * - cells (macros)
     - 36,126 (11)
     - 36,358 (11)
     - 35,966 (11)
     - 37,051 (11)
   * - worst slack of the block
     - 336.7 ps, depth 29
     - 499.7 ps, depth 24
     - 366.6 ps, depth 28
     - 480.6 ps, depth 27
   * - ``burst_q`` to ``head_q``
     - 588.8 ps, depth 35
     - 1,355.2 ps, depth 20
     - 704.2 ps, depth 34
     - 1,391.7 ps, depth 20
   * - ``burst_q`` to ``head_q``, buffered
     - 332.1 ps, depth 48
     - 1,225.7 ps, depth 29
     - 455.2 ps, depth 46
     - 1,256.7 ps, depth 29
   * - worst path into ``head_q``
     - 336.7 ps, depth 29, from the arriving slot
     - 826.8 ps, depth 18, from the arriving slot
     - 366.6 ps, depth 28, from the arriving slot
     - 809.5 ps, depth 19, from the arriving slot
   * - worst path into ``head_q``, buffered
     - 250.8 ps, depth 35
     - 724.9 ps, depth 25
     - 319.2 ps, depth 34
     - 693.8 ps, depth 27
   * - worst register-to-register path of ``kn_rob``
     - 588.8 ps, depth 35, ``burst_q`` to ``head_q``
     - 793.7 ps, depth 29, ``chain_slot_q`` to the arbiter pointer
     - 704.2 ps, depth 34, ``burst_q`` to ``head_q``
     - 834.1 ps, depth 27, ``chain_slot_q`` to the arbiter pointer
   * - the same, buffered
     - 332.1 ps, depth 48
     - 538.6 ps, depth 43
     - 455.2 ps, depth 46
     - 630.3 ps, depth 40

"Buffered" is the same netlist after ``repair_design -pre_placement``, as in ``make synth-buffered`` but without the rest of ``kn_top``. The worst path of each block after the change runs from the slot of an arriving line (``rsp_port_rdata_i``, timed with the 705 ps input budget) through the bypass check, the start and the link read into ``chain_slot_q``. It is the path that ended in ``head_q`` before, one decoder shorter. The next register-to-register path of ``kn_rob`` runs from the successor register through its present bit and the candidate mask into the arbiter, which now ends at the pick and its pointer. In the layout-size ``kn_top`` runs before the change the path into ``head_q`` had 482.8 ps less than in the unit run without buffering (106.0 against 588.8 ps) and 433.4 ps less with it (-101.3 against 332.1 ps), from the different mapping of the flattened ``kn_dist``. If the new paths lose as much, the arbiter path keeps about 100 ps after buffering and every path into ``head_q`` about 290 ps, but this is an estimate and not a run. The cell counts moved by up to 1,700 between runs of intermediate versions of the change that differed in a few gates (the core port gave 35,508, 37,250 and 36,358 cells, the I/O port 36,530, 36,624 and 37,051), so the difference against the earlier RTL is within the spread of the mapping.

The change costs one cycle in two rare cases and none on the hit path. A burst that becomes eligible when its last line request gets its slot, and a burst answered at the port, wait one cycle for the arbiter when no other burst is waiting. A line arriving for a burst that may start goes through the bypass only when no candidate can start, and otherwise starts from the RAM as the arrival candidate in the next cycle, which keeps the R channel busy. The unit stream tests measured 1.000 lines per cycle on one ID and on two ports, as before, and the unit latency test the same two cycles on each side of the slice. On the changed RTL ``pytest dv/unit/dist`` passed all 10 tests and the ``dist`` proof passed both tasks (``prove`` in 47 s, ``prove4`` in 8 s). The 13 top-level tests of ``test_bursts``, ``test_smoke`` (layout size) and ``test_perf`` (``read_hits``, ``hit_mix_strobed`` and ``hit_latency``) passed too, with 1.000 lines per cycle for read hits, 0.905 for the hit mix and 13 cycles of read-hit latency, the figures of the RTL before the change. Four faults planted into copies of ``kn_rob`` made the proof fail. Three (the successor started without its line present, the pick not masked by the candidate that starts, and the successor's head bit set after the start clear instead of before) failed both tasks. The fourth (a new burst linked to a finishing tail but not registered as its successor) failed ``prove4`` only, because it stalls the ID rather than reorders it, and only the invariants of ``prove4`` notice a burst that never becomes the head. Mutant rows 26 and 29 are still killed (``scripts/mutants.py run 26 29``).

Decisions
=========

The plan was silent or loose on the points below, and the specification settles them as listed.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - topic
     - decision
   * - WRAP bursts
     - A WRAP of 1, 2 or 4 beats aligned to AxSIZE is served. A WRAP of 3 beats, an unaligned WRAP and AxSIZE above 6 get SLVERR at the port like FIXED. A burst is split into runs of beats in one line, so a WRAP can give two line requests to one line.
   * - write data
     - W beats are accepted only after their AW. Strobes outside a beat's active bytes are ignored. Each R beat carries its whole line on all lanes.
   * - same-port order
     - Writes of one port to one line take effect in AW order whatever their IDs, which the shared port queue gives for free.
   * - read and write overlap
     - Order is free, and each line request is applied as one step, so a read never sees a mix of old and new bytes from one write line request.
   * - exclusive monitors
     - A new exclusive read replaces its pair's monitor in the same slice only. Only performed writes clear monitors, and maintenance never does. The oldest-set monitor is replaced when all 64 are used.
   * - hints
     - The no-allocate hint overrides the stash hint. Atomics follow the allocation rules of partial writes, so a no-allocate atomic miss writes its result to memory.
   * - regulator
     - Balance in whole tokens. The buckets are refilled in turn, one every 4 cycles, so each gets RATE tokens (1 to 256) once per 256 cycles, capped at BURST tokens (1 to 4,095). One token is charged per counted miss at commit, nothing is picked while the balance is not positive, and every write of PART_REGULATOR refills the bucket to BURST, while writes of the way mask and quotas leave it alone.
   * - counters
     - Hit or miss is decided by tag match (pending lines are hits) at commit and counted once per line request. Memory bytes count 64 per transaction at the address handshake, fills and write-arounds for the requester and write-backs for the line's owner.
   * - uncorrectable pattern
     - Check bits of the merged data with codeword bits 64 and 65 inverted, which always decode as a double error.
   * - tag codeword
     - Valid, dirty, stash, partition, then tag from bit 0 up, followed by 7 check bits (47 bits at the full size, 50 at the layout size).
   * - error reporting
     - One data event per row read with the worst kind, one tag event per failing way per lookup, ECC corrections report nothing. Counters are exact, and the 8-record log drops records when full and sets its overflow flag.
   * - uncorrectable tag
     - Any uncorrectable tag in the looked-up set, outside a pending way, gives SLVERR even if another way hits. This keeps the rule simple at the cost of one extra failed request.
   * - scrubber and share
     - The scrubber is off after reset with an interval of 1,024 cycles, counted from the cycle a step is offered. Internal operations get at most INTERNAL_SHARE picks (reset 4) in any 16 consecutive cycles, whether or not requests wait.
   * - power changes
     - A WAY_POWER write is refused while a change is in progress. Partition masks are not changed by power changes.
   * - initialization bound
     - Initialization ends within ``NUM_SETS`` + 64 cycles after reset is released.
