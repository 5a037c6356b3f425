==========================
Knighton-LLC formal proofs
==========================

We prove with SymbiYosys the properties that simulation finds hardest to break: that a line has at most one MSHR, that memory reads and writes of one line keep their order, that an MSHR retires within a known number of cycles after its fill, that the read reorder buffer returns each AXI ID in order, and that the replay queue wakes every waiting operation and offers every woken one within a bounded number of pops. Each proof runs on a small harness around the real RTL at reduced table sizes. The environment of the unit under proof is played by the harness, free within the rules that *Knighton-LLC interface* and the slice contract give it.

``make formal`` runs every ``.sby`` file under ``formal/`` and fails unless every task ends in PASS. A failed, undecided, crashed or missing task fails the target, so a time-out never counts as a pass. The work folders go to ``build/formal`` (``FORMAL_BUILD`` moves them), and ``formal/Makefile`` prints one line per task with its status and run time.

Results
=======

Run times were measured with ``taskset -c 2,3 make -C formal JOBS=2``, so every task ran on the same two cores of the 8-core build machine, while other jobs kept the machine at a load of about 24. The files ran one after the other and took 20 minutes in all. The CPU column is the time that sby reports for the task, which ``formal/Makefile`` prints, and the wall column is the task's elapsed time, which here includes the waits for the other jobs. Two tasks of one file run side by side. The three ``replay`` rows were measured later, each task alone with ``taskset -c 2-7 sby -f replay.sby`` and the task name, at a machine load of about 30, so their wall times are not comparable with the other rows.

.. list-table::
   :header-rows: 1
   :widths: 16 34 22 12 8 8

   * - job and task
     - property
     - engine
     - depth
     - CPU
     - wall
   * - ``mshr`` line
     - one MSHR per line
     - abc pdr
     - unbounded
     - 186 s
     - 479 s
   * - ``mshr`` order
     - no read passes a tracked write to its line, no write passes an older write or an outstanding read of its line
     - smtbmc (yices), 2-induction
     - unbounded
     - 67 s
     - 134 s
   * - ``mshr`` retire
     - an MSHR retires within 153 cycles of its fill handshake, not counting the cycles in which it is held for a tag repair
     - smtbmc, 14-induction (base case on bitwuzla, step on yices)
     - unbounded
     - 375 s
     - 595 s
   * - ``mshr`` cover
     - the harness reaches the cases the proofs are about
     - smtbmc (yices)
     - cover, 24 cycles
     - 33 s
     - 54 s
   * - ``kn_rob`` prove
     - per-ID order, 2 slots, single-line bursts of 1 to 4 beats
     - abc pdr
     - unbounded
     - 47 s
     - 86 s
   * - ``kn_rob`` prove4
     - per-ID order, 4 slots, bursts of one or two line requests
     - smtbmc (bitwuzla), 1-induction
     - unbounded
     - 16 s
     - 46 s
   * - ``replay`` backstop
     - an operation spends at most 1,024 cycles queued in which it is neither offered, held back by an older operation of its line, nor passed over for an older or a starved operation, at the real backstop of 1,024
     - smtbmc (yices), 1-induction
     - unbounded
     - 233 s
     - 1,407 s
   * - ``replay`` pick
     - a ready operation is passed over by at most 23 pops of other operations, with ingress free to leave any offer untaken
     - smtbmc (bitwuzla), 1-induction
     - unbounded
     - 76 s
     - 214 s
   * - ``replay`` cover
     - the harness reaches the backstop cases, at a backstop of 4
     - smtbmc (bitwuzla)
     - cover, 16 cycles
     - 52 s
     - 261 s

MSHR and memory ordering
========================

``formal/mshr/kn_mshr_formal.sv`` instantiates ``kn_mshr`` with 4 entries and ``kn_mem`` with 2 write-back entries and 4 write-tracking entries. Requests use 4 line addresses, so up to four MSHRs, chained writes and forwards all meet on a few lines. The defines ``KN_LINE``, ``KN_ORDER`` and ``KN_RETIRE`` select the property, ``KN_INVARIANTS`` adds the invariants that the induction needs, and ``KN_COVER`` the cover points.

The harness plays the following neighbours:

* The tag pipeline looks a line up in T2, corrects the answer in T3 against the commits in T4 and T5, and commits in T4. A miss allocates an MSHR when one was free, a hit appends to the list unless the list looked full or merging, or took an append since T2, and an eviction allocates a memory write only when no MSHR holds the line. An op that would replay is dropped, because a replay comes back as a new lookup, which the harness can offer in any cycle anyway.
* The fill merge takes a fill in the cycle its walk starts, as ``kn_fill_merge`` does, with at most four lists between walk start and bank write. Each offered list element is popped within ``POP_WAIT_MAX`` cycles, and the oldest closed list gets its bank write within ``BANK_WAIT_MAX`` cycles. Whether a merge fails is a free choice.
* Ingress takes a fill-error invalidation within ``INVAL_ACCEPT_MAX`` cycles, and the invalidation commits in T4 ``INVAL_COMMIT_MAX`` cycles later.
* The memory takes AR, AW and W whenever it likes, sends R only for a read it has outstanding (with OKAY or SLVERR) and B only for a write whose AW and W it has taken.

.. list-table:: Environment bounds of the harness
   :header-rows: 1
   :widths: 30 12 58

   * - parameter
     - value
     - meaning
   * - ``POP_WAIT_MAX``
     - 2
     - cycles an offered list element waits for its pop
   * - ``FILL_SLOTS``
     - 4
     - lists between walk start and bank write
   * - ``BANK_WAIT_MAX``
     - 24
     - cycles the oldest closed list waits for its bank write
   * - ``INVAL_ACCEPT_MAX``
     - 2
     - cycles from invalidation offer to acceptance by ingress
   * - ``INVAL_COMMIT_MAX``
     - 4
     - cycles from acceptance to the T4 commit (fixed in the harness, as in the slice)

Properties
----------

*One MSHR per line.* A table of valid entries and their lines is built from the T4 allocation port and the retirement port. An entry counts until its retirement is reported, which is what the tag pipeline sees. No two valid entries may hold the same line.

*Memory order.* The harness keeps its own table of tracked writes (from T4 allocation to B) with, for each write, the set of older writes to the same line still tracked, and a table of outstanding reads (AR to R). An AR must not find a tracked write to its line, and an AW must find neither an older tracked write to its line nor an outstanding read of it.

*Bounded retirement.* A counter per entry runs from the fill handshake until the retirement is reported, and it must never exceed ``RETIRE_BOUND``. The bound is the sum of three parts:

.. list-table::
   :header-rows: 1
   :widths: 22 34 10 34

   * - part
     - formula
     - value
     - what it covers
   * - ``WALK_MAX``
     - 2 + 8 (``POP_WAIT_MAX`` + 1)
     - 26
     - the list walk, with the tail held for up to two cycles while ops in T3 and T4 may still append
   * - ``CLOSED_MAX``
     - ``FILL_SLOTS`` (``BANK_WAIT_MAX`` + 1)
     - 100
     - bank writes of the closed lists ahead, in walk order
   * - ``POST_MAX``
     - 2 + ``INVAL_PICK_MAX`` + ``INVAL_ACCEPT_MAX`` + ``INVAL_COMMIT_MAX`` + 1 + ``RETIRE_WAIT_MAX``
     - 27
     - after a failed fill, the wait for the invalidation register (``INVAL_PICK_MAX`` = (``INVAL_ACCEPT_MAX`` + 1) + 3 (``INVAL_ACCEPT_MAX`` + 2) = 15), its acceptance and commit, then the retirement pick (``RETIRE_WAIT_MAX`` = 3)

so ``RETIRE_BOUND`` is 153 cycles at these sizes.

The bound leaves out the cycles in which ``kn_mshr`` holds an entry back for a tag repair (*Knighton-LLC microarchitecture*, section "Data array and ECC"). Their number depends on when the repair pass comes back through the replay queue, not on the MSHR. The harness names no uncorrectable way and reports no repair write, and invariants state that no entry is ever held and no named way is registered for the T3 match, so the proof covers entries that are never held and says nothing about the length of a hold. ``kn_mshr_chk`` stops its counter in every cycle in which an entry's retirement is blocked by the hold, so in simulation an entry retires within ``RETIRE_BOUND`` cycles of its fill plus the cycles it was held.

Induction
---------

Plain induction fails on states that the RTL never reaches, so the harness asserts the invariants that rule them out. They are proved in the same run as the property they support:

* every entry state matches the structure that holds the entry: the request register, the AR queue or the outstanding-read table, the forward copy in ``kn_mem_wb``, the walk, the queue of closed lists, the invalidation register and its commit;
* an entry is valid exactly when its state is not free, except in the cycle in which the retire port names it, when it is no longer valid and still in its retire state, and the registered allocation index is the lowest free entry;
* the request copy of the record in RAM holds, for every valid entry, the fields that a request reads from it (line, partition, forward, forward entry and own tracking entry);
* the T3 stage of the harness agrees with the table: a line with a valid MSHR was a T2 hit or was allocated by the op in T5, the write-back and tracking free counts seen in T2 are still there, the MSHR free count that T3 reads live (as the slice does) leads the table by at most the retirement of that cycle, and an op in T4 that allocates finds no MSHR for its line;
* the holders that keep a list tail open (``hit_t3_q``, ``hit_t4_q``, ``alloc_d1_q``, ``alloc_d2_q``) match the ops of the harness pipeline, and an append always finds an open list with room;
* a line that an MSHR reads from memory has no tracked write, and the lines of all records carry zeros above the two harness bits;
* the tracking table equals the harness copy, both RAM copies of its lines hold the line of every valid entry, the AW queue (whose newest slot may still show the RAM output) and the W beat hold only issued, live writes, and the writes of a line form a chain: a waiting write names a live older write of its line as predecessor, its older set is the predecessor's plus the predecessor, any two writes of a line are ordered, and exactly the newest is marked youngest.

For retirement we also assert, for every filled entry, that the counter plus the cycles the entry can still need is at most ``RETIRE_BOUND``. During the walk the cycles left are computed from the list position, the pop wait and the holders, and in the closed queue from the queue position and the bank wait. After the merge a second counter runs, with a tighter limit in each step of the invalidation. The wait for the invalidation register is the one part that no state function bounds. A lower entry can be served ahead of a waiting entry only once, and that holds only because a served entry needs several cycles (reallocation, memory read, walk and merge) before it can wait again. The induction therefore looks back 14 cycles, enough to cover that wait (12 cycles is not).

Cover points show that the assumptions leave the interesting cases reachable within 24 cycles: a read parked behind a tracked write, a forward from the write-back buffer, a write waiting for an older write when that write completes, a fill-error invalidation commit, a list of two elements closing, two closed lists waiting, and entry 3 retiring.

What the harness leaves out
---------------------------

* Data. Lines and fills carry zero data, and write-back entries carry either all or one strobe, which is enough for the full-line forwarding rule.
* List contents. Every secondary is a read, so no entry turns dirty, and no stash or atomic reaches the MSHR.
* No-allocate entries and the write entry that such an entry reserves for its merged bytes (``wr_reserved``, ``own_trk``) are never allocated.
* Way, set and partition fields, the pending-ways lookup, error records and byte counters.
* The failure of a merge is free and not tied to the response of its fill. Write responses are always OKAY.
* Replays, the replay queue and ingress order. A replayed op is simply a later lookup.

The retirement bound depends on the invalidation bound. ``kn_mshr`` offers the entries waiting in ``StInval`` in turn (``kn_rr_arb``), so an entry waits for at most the other 63 invalidations, each of which ingress accepts within ``INVAL_ACCEPT_MAX`` cycles. The proof is run with ``INVAL_ACCEPT_MAX`` = 2, and no other value has been run.

The slice gives exactly this bound. ``kn_ingress`` lets an invalidation that has waited two cycles go ahead of ready replays and of an empty slot that ``kn_data`` asked for (*Knighton-LLC microarchitecture*, section "Ingress"), and ``kn_slice_chk`` asserts in every slice simulation that an offered invalidation waits at most ``INVAL_ACCEPT_MAX`` = 2 cycles and commits in T4 exactly ``INVAL_COMMIT_MAX`` = 4 cycles after its pick. The two environment assumptions about ingress and the tag pipeline are thereby checked properties of the slice. The assumptions about the fill merge (``POP_WAIT_MAX``, ``BANK_WAIT_MAX``) are not checked at these values in the slice.

Read reorder buffer
===================

``formal/dist/kn_rob_formal.sv`` drives ``kn_rob`` with two AXI IDs. The harness plays the read split and the slices: bursts of legal shape reserve and allocate slots as ``kn_dist_rd_split`` does, some are answered at the port, and every line is answered once in any order. One burst, chosen freely, is watched: its lines carry data 1 and all others data 0. Every older burst of its ID must have left before its first beat, no other beat may come between its beats, its beats come out once with RLAST on the last, and no beat leaves for an ID with nothing outstanding. Because the watched burst is arbitrary, this is per-ID order for every burst.

Two tasks prove this without a bound. ``prove`` runs abc pdr at two slots with single-line bursts and needs no help. ``prove4`` runs at four slots with bursts of one or two line requests. The harness accepts a burst only while as many slots are free as the longest burst can take, as ``kn_dist_rd_split`` does, so two-line bursts at four slots let three bursts be live at once, while four-line bursts would admit only one and leave nothing to order. At this size pdr does not converge in reasonable time. For that task the harness (with ``KN_INVARIANTS``) keeps ghost state and asserts invariants strong enough that the properties are 1-inductive, and smtbmc proves base case and step. The ghost state holds, for every slot, the burst it belongs to and its line index, and for every live burst its shape and its sequence number within its ID. The invariants say:

* every allocated slot belongs to a live burst, the line indices of a burst are distinct and within its line count, and the free slots minus the lines still to allocate equal the reservation count;
* a slot is present exactly when it has been answered, an answered slot of a burst without error holds its watch bit and OKAY in the line RAM, and the watch bit of a slot is set exactly when it belongs to the live watched burst;
* the sequence numbers of the live bursts of an ID are distinct and lie between the finished and created counts, the tail bit marks the youngest, whose ID-or-link field holds its ID, each burst that is not the tail links to the burst with the next sequence number, a burst with its head bit set is the oldest and has not started, and the oldest burst that has not started has its head bit set or is the successor that the last finish registered;
* the successor is a live burst that is the oldest of its ID and is held only while no burst is on the R channel, and the pick and the arrival candidate are bursts that may start;
* a complete burst's descriptor holds its ID, its beat count and, for each beat whose line still has beats to send, a slot of the burst with the beat's line index, while the burst being allocated is the one the ROB holds as incomplete and its earlier slots sit in the split's line register;
* the burst on the R channel is the oldest of its ID, is complete, has its head bit clear, holds no slot of a line whose beats have all left, has every slot it still holds for a beat before the current one answered, and its descriptor is the one in the read register;
* the R output register holds a beat of the current burst, or the last beat of a finished one, and its ID (from the descriptor read register), data, response, beat number and RLAST agree with the watched burst's counters, and the count of older bursts that the watch keeps equals the live older bursts of its ID plus a last beat still waiting in the R register.

Two IDs are enough for the order argument, since the bursts of other IDs only compete for slots and the R channel, which a second ID already does. Data beyond the watched bit and the response network are left out.

Replay queue backstop and pick
==============================

``formal/replay/kn_replay_q_formal.sv`` drives ``kn_replay_q`` at its own size of eight slots. The harness plays T4, ingress and the units that send the free counts and wake events. It follows the replay rules of *Knighton-LLC microarchitecture*, section "Replay", and takes nothing else from the slice:

* A new operation reaches T4 only while the queue has a free slot (rule 3).
* When a popped operation comes back to T4, which the queue tracks itself, it either commits, which frees its slot, or goes back into the same slot as the same operation (kind, by-way flag and line) with any cause.
* Ingress pops only an offered operation, and it may leave an offer untaken in any cycle, as it does for an empty slot that ``kn_data`` asks for or for an invalidation that overtakes.
* The free counts take any value up to the size of their table, and every wake event (MSHR retirement, fill, merge end, freed tracking entry, RMW end, freed response entry) can come in any cycle with any line or set.

*Property.* A counter per slot runs from the push for as long as the operation is queued. It counts the cycles in which the operation is neither offered, nor held back by an older operation of its line, nor passed over because the queue offers an older or a starved operation. The proof shows that the counter never exceeds ``BACKSTOP``. The queue offers the oldest woken operation that no older operation of its line holds back, or the oldest starved one while any is starved, so a counted cycle is one in which the operation is not woken, and the backstop wakes it after ``BACKSTOP`` such cycles. This is the part of the backstop bound that the queue gives by itself.

The proof runs at the real ``BACKSTOP`` of 1,024, and no reduced value is needed. With the invariants below the property is 1-inductive, so the step looks at a single cycle whatever the counter holds, and the base case only has to check the reset state. The invariants are:

* every slot on its way from the pick to T4 is in the flight state and in one pipe stage only;
* the order that the harness keeps from the pushes is a strict total order of the live slots and equals the order matrix of the queue, and the line matrix of the queue holds exactly the older live slots of the same line;
* the line and by-line flag that the harness keeps for a slot are those of the stored operation;
* the starved flags mark ready slots only, and the registered OR equals their OR;
* for a queued slot that is not yet woken, the backstop counter is below ``BACKSTOP`` and the property's counter is at most the backstop counter.

*Pick property.* An operation is ready when it is queued, woken (by an event, its level or the backstop) and not held back by an older operation of its line. A counter per slot counts the pops of other operations while the operation is ready, and it restarts when the operation is popped or stops being ready. The proof shows that the counter never exceeds ``STARVE_PASSES`` + 7 = 23, the pick bound of *Knighton-LLC microarchitecture*, section "Replay". Ingress stays free to leave any offer untaken, so the bound is in pops and needs no assumption about ingress. The architecture states no limit on how long ingress may hold back ready replays for the empty slots that ``kn_data`` asks for, so no bound in cycles is proved. The pick task keeps the invariants above except the two on the backstop counters, which it does not need, and adds these, and the property is then 1-inductive:

* the queue's pass count of a slot equals the property's counter cut at ``STARVE_PASSES``, and a slot is starved exactly when it is ready at that count;
* the harness records, for a starved slot, the slots popped ahead of it since it was starved. It never records itself, and the counter equals ``STARVE_PASSES`` plus the number recorded (no record below ``STARVE_PASSES``);
* a recorded slot that still holds an older operation has a pass count no larger than the counter of the starved slot minus ``STARVE_PASSES``, so it is never starved again while the starved slot waits.

With the old pick, which offered the oldest ready operation only, the same property fails. A bounded run of the pick property on that RTL (abc bmc3, kept out of ``make formal``) with ingress taking every offer, lines kept to four values, the stored-only fields at zero and fills and merge ends held off found a woken operation passed over 24 times at step 31.

The cover task runs at a backstop of 4, so that the full count is reached in a few cycles. Within 16 cycles it reaches an operation offered after the full count, also one with an older operation in the queue, a backstop wake of an operation that is not the oldest, and two backstop wakes.

What is not proved
------------------

``kn_replay_q_chk`` also asserts (``a_backstop_bounded``) that an operation spends at most 1,024 + 32 cycles queued, not counting the cycles in which an older operation of its line holds it back, and (``a_level_wake_bounded``) that an operation whose resource is free is popped within 32 cycles. The proofs bound the cycles in which the operation is not woken and the pops that go ahead of it once it is ready, but not the offers that ingress leaves untaken, because the architecture states no bound for them. The 32 cycles cover the 24 pops of the pick bound and the registered level with seven cycles to spare, so both assertions hold whenever ingress leaves at most seven offers untaken in that window. Neither has a formal twin, and they stay in the checker as checks of the slice simulations.

Before the age limit the pick offered the oldest ready operation only, and the 32-cycle allowance did not hold for the queue alone. An older operation keeps its age through every replay, and when it is pushed back and woken in its push cycle it is ready again five cycles after its pick. A bounded run of the harness with a repeated-state check added found five such operations taking every pick while a younger woken operation was never offered, and a simulation of that pattern failed ``a_backstop_bounded`` after 1,057 queued cycles. The age limit removes this pattern, and the unit test ``test_replay_pick`` replays it against the pick bound.

Checker twins
=============

Each formal property is also written as concurrent SVA in a bound checker, so every simulation with assertions on checks it too. The checkers keep the same ghost tables as the harnesses.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - property
     - checker assertion
   * - one MSHR per line
     - ``kn_mshr_chk.a_one_mshr_per_line``
   * - no read passes a tracked write to its line
     - ``kn_mem_chk.a_read_after_write``
   * - no write passes an older write to its line
     - ``kn_mem_chk.a_write_after_write``
   * - no write passes an outstanding read of its line
     - ``kn_mem_chk.a_write_after_read``
   * - bounded retirement
     - ``kn_mshr_chk.a_bounded_retirement``
   * - fill-error invalidation taken within ``INVAL_ACCEPT_MAX`` cycles (assumed by the harness)
     - ``kn_slice_chk.a_inval_accept``
   * - invalidation committed in T4 ``INVAL_COMMIT_MAX`` cycles after its pick (assumed by the harness)
     - ``kn_slice_chk.a_inval_commit``
   * - per-ID order of the reorder buffer
     - ``kn_rob_chk.a_id_order``
   * - the queue's own backstop bound
     - ``kn_replay_q_chk.a_backstop_wake``
   * - the pick bound of a ready operation
     - ``kn_replay_q_chk.a_pick_bounded``

``kn_mshr_chk`` computes ``RETIRE_BOUND`` with the same formula as the harness. It takes the invalidation hand-off as proved and as ``kn_slice_chk`` asserts it (``INVAL_ACCEPT_MAX`` = 2 and ``INVAL_COMMIT_MAX`` = 4), and a looser ``POP_WAIT_MAX`` of 4 than the harness. At the 64 entries of a slice that gives ``INVAL_PICK_MAX`` = 255, ``POST_MAX`` = 327 and ``RETIRE_BOUND`` = 469 cycles, so its bound is still not the proved one. ``kn_mshr_chk`` and ``kn_slice_chk`` each hold the value 2 as a parameter default, because the checker file lists have no package that both read.

``a_backstop_bounded`` and ``a_level_wake_bounded`` of ``kn_replay_q_chk`` have no formal twin, because their allowance also covers offers that ingress leaves untaken (see "What is not proved" above).
