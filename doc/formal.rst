==========================
Knighton-LLC formal proofs
==========================

We prove with SymbiYosys the properties that simulation finds hardest to break: that a line has at most one MSHR, that memory reads and writes of one line keep their order, that an MSHR retires within a known number of cycles after its fill, and that the read reorder buffer returns each AXI ID in order. Each proof runs on a small harness around the real RTL at reduced table sizes. The environment of the unit under proof is played by the harness, free within the rules that *Knighton-LLC interface* and the slice contract give it.

``make formal`` runs every ``.sby`` file under ``formal/`` and fails unless every task ends in PASS. A failed, undecided, crashed or missing task fails the target, so a time-out never counts as a pass. The work folders go to ``build/formal`` (``FORMAL_BUILD`` moves them), and ``formal/Makefile`` prints one line per task with its status and run time.

Results
=======

Run times were measured with ``make formal`` on the 8-core build machine, shared with other jobs. The tasks of one ``.sby`` file run in parallel and the files run one after the other, which took 7.6 minutes in total on a machine loaded about five times over by other jobs (4.8 minutes when it was quiet, before the invalidation commit latency of the harness went from 1 to 4 cycles).

.. list-table::
   :header-rows: 1
   :widths: 16 34 22 16 12

   * - job and task
     - property
     - engine
     - depth
     - run time
   * - ``mshr`` line
     - one MSHR per line
     - abc pdr
     - unbounded
     - 59 s
   * - ``mshr`` order
     - no read passes a tracked write to its line, no write passes an older write or an outstanding read of its line
     - smtbmc (yices), 2-induction
     - unbounded
     - 99 s
   * - ``mshr`` retire
     - an MSHR retires within 153 cycles of its fill handshake
     - smtbmc, 14-induction (base case on bitwuzla, step on yices)
     - unbounded
     - 475 s
   * - ``mshr`` cover
     - the harness reaches the cases the proofs are about
     - smtbmc (yices)
     - cover, 24 cycles
     - 54 s
   * - ``kn_rob`` prove
     - per-ID order, 2 slots, single-line bursts of 1 to 4 beats
     - abc pdr
     - unbounded
     - 133 s
   * - ``kn_rob`` bmc
     - per-ID order, 4 slots, bursts of up to two line requests
     - abc bmc3
     - bounded, 10 cycles from reset
     - 43 s

MSHR and memory ordering
========================

``formal/mshr/kn_mshr_formal.sv`` instantiates ``kn_mshr`` with 4 entries and ``kn_mem`` with 2 write-back entries and 4 write-tracking entries. Requests use 4 line addresses, so up to four MSHRs, chained writes and forwards all meet on a few lines. The defines ``KN_LINE``, ``KN_ORDER`` and ``KN_RETIRE`` select the property, ``KN_INVARIANTS`` adds the invariants that the induction needs, and ``KN_COVER`` the cover points.

The harness plays the following neighbours:

* The tag pipeline looks a line up in T2, corrects the answer in T3 against the commits in T4 and T5, and commits in T4. A miss allocates an MSHR when one was free, a hit appends to the list unless the list looked full or merging, or took an append since T2, and an eviction allocates a memory write only when no MSHR holds the line. An op that would replay is dropped, because a replay comes back as a new lookup, which the harness can offer in any cycle anyway.
* The fill merge takes a fill in the cycle its walk starts, as ``kn_fill_merge`` does, with at most four lists between walk start and bank write. Each offered list element is popped within ``POP_WAIT_MAX`` cycles, and the oldest closed list gets its bank write within ``BANK_WAIT_MAX`` cycles. Whether a merge fails is a free choice.
* Ingress takes a fill-error invalidation within ``INVAL_ACCEPT_MAX`` cycles, and the invalidation commits in T4 ``INVAL_COMMIT_MAX`` cycles after that, as in the slice (the pick, then T1 to T4). A later invalidation can be taken while an earlier one is still on its way to T4.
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
     - cycles from acceptance to the T4 commit, the latency of the slice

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

Induction
---------

Plain induction fails on states that the RTL never reaches, so the harness asserts the invariants that rule them out. They are proved in the same run as the property they support:

* every entry state matches the structure that holds the entry: the request register, the AR queue or the outstanding-read table, the forward copy in ``kn_mem_wr``, the walk, the queue of closed lists, the invalidation register and its commit;
* the T3 stage of the harness agrees with the table: a line with a valid MSHR was a T2 hit or was allocated by the op in T5, the free counts seen in T2 are still there, and an op in T4 that allocates finds no MSHR for its line;
* the holders that keep a list tail open (``hit_t3_q``, ``hit_t4_q``, ``alloc_d1_q``, ``alloc_d2_q``) match the ops of the harness pipeline, and an append always finds an open list with room;
* a line that an MSHR reads from memory has no tracked write, and the lines of all records carry zeros above the two harness bits;
* the tracking table equals the harness copy, the AW and W queues hold only issued, live writes, and the writes of a line form a chain: a waiting write names a live older write of its line as predecessor, its older set is the predecessor's plus the predecessor, any two writes of a line are ordered, and exactly the newest is marked youngest.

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
* Ingress takes an invalidation within 2 cycles in the harness. The slice does not bound that wait by construction, because ingress picks ready replays first and gives the data unit its empty pick slots, so ``kn_slice_chk`` checks a bound of 16 cycles in simulation instead (see below).

The retirement bound depends on the invalidation bound. ``kn_mshr`` offers the entries waiting in ``StInval`` in round-robin order, so an entry waits for at most ``NUM`` - 1 other invalidations. With the pick of the lowest-numbered entry first, which an earlier version had, a bounded run with ``INVAL_ACCEPT_MAX`` = 3 showed an entry waiting forever while lower entries whose fills kept failing were served in turn. The proof is run with ``INVAL_ACCEPT_MAX`` = 2. Larger values have not been run, because the induction has to look back over the whole wait for the invalidation register.

Read reorder buffer
===================

``formal/dist/kn_rob_formal.sv`` drives ``kn_rob`` with two AXI IDs. The harness plays the read split and the slices: bursts of legal shape reserve and allocate slots as ``kn_dist_rd_split`` does, some are answered at the port, and every line is answered once in any order. One burst, chosen freely, is watched: its lines carry data 1 and all others data 0. Every older burst of its ID must have left before its first beat, no other beat may come between its beats, its beats come out once with RLAST on the last, and no beat leaves for an ID with nothing outstanding. Because the watched burst is arbitrary, this is per-ID order for every burst.

The unbounded proof uses two slots and single-line bursts. The bounded run uses four slots and bursts of up to two line requests, and it covers 10 cycles from reset only. Data beyond the watched bit, more than two IDs and the response network are left out.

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
   * - per-ID order of the reorder buffer
     - ``kn_rob_chk.a_id_order``

``kn_mshr_chk`` computes ``RETIRE_BOUND`` with the same formula as the harness. Its defaults describe the slice rather than the harness (64 entries, ``POP_WAIT_MAX`` = 4, ``INVAL_ACCEPT_MAX`` = 16 and ``INVAL_COMMIT_MAX`` = 4, giving 1,379 cycles). With an invalidation acceptance of 16 cycles that bound is not proved.

The two harness assumptions about the invalidation are kept by ingress and the tag pipeline, so ``kn_slice_chk``, bound to ``kn_slice``, states them at the latencies of the slice and every top-level simulation checks them:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - assumption of the proof
     - checker assertion
   * - ingress takes an invalidation within ``INVAL_ACCEPT_MAX`` cycles (2 in the proof, 16 in ``kn_mshr_chk`` and ``kn_slice_chk``)
     - ``kn_slice_chk.a_inval_accept``
   * - the invalidation commits in T4 exactly 4 cycles after its pick, with its own MSHR index
     - ``kn_slice_chk.a_inval_commit``
   * - no invalidation commits without a pick 4 cycles before
     - ``kn_slice_chk.a_inval_commit_picked``

The commit latency of the proof is the latency of the slice. The acceptance bound is not. Ingress serves ready replays and the data unit's requests for empty slots before an invalidation, so with eight ready replays queued an invalidation already waits 8 cycles, and we have not derived a bound for the slice at all. ``a_inval_accept`` reports any simulation in which the wait passes 16 cycles.
