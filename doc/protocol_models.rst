Protocol models
===============

We checked the slice's line protocol with two small Murphi models before writing its RTL.
The message model (``model/kn_line_msgs.m``) follows requests, MSHRs, write-back and
write-tracking entries and memory, with the tag pipeline taken as one atomic step. The
pipeline model (``model/kn_tagpipe.m``) runs the tag pipeline cycle by cycle with its
tables, the replay queue, the data bank and the response FIFO. Both are checked with rumur
(Debian package ``rumur``, version 2025.02.02), whose generated C is built with
``cc -O2 -mcx16``.

Running the models
------------------

``make model`` runs ``make -C model``, which generates, builds and runs both verifiers.
A model fails when rumur reports an error, when its log lacks the verdict line, or when it
runs past five minutes. Generated files go to ``model/build`` (set ``BUILD`` to move them).

.. list-table:: Results of ``make model``
   :header-rows: 1

   * - Model
     - Size
     - States
     - Rules fired
     - Run time
   * - ``kn_line_msgs``
     - 2 lines in one set of one way, 2 MSHRs with 2 list entries, 2 write-back entries,
       2 tracking entries, a core port with 2 requests and an I/O port with 3
     - 2,449,200
     - 8,096,423
     - 64 s
   * - ``kn_tagpipe``
     - 2 lines in one set of one way plus a read-only line in a second set, 4 requests,
       1 MSHR with 2 list entries, 1 write-back entry, 1 tracking entry, a 3-entry replay
       queue, a 2-entry response FIFO, one bank
     - 2,117,720
     - 12,379,386
     - 118 s

The times come from one ``make model`` on a clean clone of main, run on two cores
(``taskset -c 0,1``) while the other six cores of the build machine carried synthesis and
simulation. It passed in 213 s, compilation included, and needed 160 MB. On the same
machine under a heavier load the ``kn_tagpipe`` model once took 508 s and failed the
five-minute limit, so the limit holds only where the model gets a core of its own. We also
ran the message model once with three core requests instead of two. It explored
24,905,234 states in 413 s and found no error. That
run is too long for ``make model`` and is not part of it.

Message model
-------------

A core port issues reads, full-line writes and partial writes, and an I/O port issues
reads, no-allocate reads and I/O writes (a write-around on a miss). A line has two granules
so that merges and forwards can mix old and new bytes. Partial core writes cover granule 0
and I/O writes granule 1. Each write carries a value unique to the request.

The slice takes the request at the head of a port in one step. That step covers a hit, a
secondary append, a write-around, an allocation without fetch and a miss with a dirty
victim. A miss that finds the way pending is served without allocation, so a read takes a
no-allocate MSHR and a write goes around to memory. A request that would replay waits at the
head of its port instead, because the replay queue belongs to the pipeline model. Memory
answers each read with data or an error in any order, and accepts each write and returns
its B in any order. A message that the receiving entry does not expect (a fill for an MSHR
that is not waiting, a B for a write that is not outstanding, a response for a request that
is not waiting) is an error.

The model checks the following.

* One MSHR per line, and a line is never both in the way and in a no-allocate MSHR.
* Every read returns the latest write to its line in one serialization order. Requests
  attached to an MSHR take effect at the fill merge in list order, all others when the
  slice takes them.
* Requests of one port to one line take effect in issue order.
* At most one memory transaction per line is outstanding.
* Once everything drains, memory holds the latest value of every line that is not dirty
  in the cache.
* No deadlock, by rumur's check for a state without a successor and by an invariant that
  some rule can fire while work remains. Every rule moves a request or an entry forward,
  and new work only comes with a new request, so the only cycle in the state graph is the
  drained state's own. Every request is therefore answered whenever no state is stuck.

It leaves out the pipeline timing and replays, ECC and the masked granules of an
eviction, atomics and exclusives, stashing, partitions and quotas, maintenance, write
errors from memory (they are only logged), more ways and sets, and fill starvation at the
bank.

Pipeline model
--------------

One rule is one clock cycle. Its parameters say whether ingress offers a new request (and
what it is), whether memory returns the fill (data or error), accepts the write or returns
B, and whether the port drains the response FIFO. The five stages form a shift register.
T2 looks up the tag, the MSHR, the write-back and tracking entries, the RMW locks and the
replay queue. T3 corrects those lookups against the operations in T4 and T5 and decides.
T4 checks the resources that can change under it (the MSHR state for an append, free
entries, the response FIFO) and commits or replays. T5 issues to the bank and to memory.
Fills, the fill merge, W acceptance, B and the bank run beside the pipe. The fill merge
walks one list entry per cycle. After a fill error the MSHR injects an invalidation, which
travels the pipe and is exempt from replay rules 1 to 3.

Requests form one stream in age order, so every pair of requests to a line must keep its
order. This is stricter than per-ID order and covers the same pick sequences as several
ports. A miss that finds the way pending is served without allocation, as in the message
model, and a write to a line held by a no-allocate MSHR replays. A third line sits in
another set of the same bank. It stays resident and is only read, so its hits can meet a
fill merge at the response FIFO and use the bank in the idle cycle of a read-modify-write.
Data is one value per line, and a partial write differs from a full-line write only in
taking the read-modify-write or fetch path and in not being forwardable once written
around.

The model checks ownership (an allocation never evicts a pending way or allocates a line
twice, a pending line is owned by its MSHR and way, and a no-allocate MSHR is for a line
outside the cache), data (every read, from the bank or the fill merge, returns the latest
write), order (no request commits while an older request to its line is still in the pipe
or the queue), that no queue overflows, and memory after draining. A state that can only
repeat itself is reported as a deadlock. For livelock a watchdog counts replays in cycles
where memory and the port held nothing back and nothing else progressed. Any progress
clears it, and five such replays in a row are an error.

It leaves out more ways (so the victim choice and RRIP), a second MSHR, more than one
write-back and tracking entry, the overlap of fill merges, no-allocate atomics and their
reserved memory write, the replay of a miss whose victim row is RMW-locked (the model
relies on the bank's row lock alone), the split of the response FIFO into lines and
acknowledgements, exclusive monitors, quota counters, maintenance, ECC corrections, the
fill-starvation slot, quota shrink, and the response FIFO bypass, which changes only
latency. Replay rule 3 is in the model but cannot be broken at this size. One of the four
requests always holds what the others wait for, so at most three are ever queued. The
invalidation's exemption from the set replay (decision 4 below) is never exercised with
one way per set.

Decisions for the RTL
---------------------

1. A write appended as a secondary to an allocating MSHR sets the dirty bit of the pending
   way in its T4 tag write. The fill merge does not write tags. (Counterexample 1.)
2. The T2 lookup of the replay queue also compares against the operation in T1, because
   it may have left the queue in the previous cycle. An older operation to the same line
   in T1 replays the T2 operation behind it. (Counterexample 2.)
3. When T4 replays an operation that T3 had decided to commit (because of the response
   FIFO, a full table or a refused append), the operation in T3 is replayed too if it is in
   the same set, whatever its line, since its correction assumed that commit. An operation
   that T3 had already decided to replay does not trigger this. (Counterexample 3.)
4. The injected invalidation takes no T3 correction and is never replayed by decision 3.
5. The T3 correction treats a replaying operation in T4 as a reason to wait only when that
   operation is older, and rule 1 replays only younger operations. Pipe position does not
   give age, because a replay can re-enter behind a younger operation.
6. Every wake condition of the replay queue is a level evaluated each cycle, not an event.
   A miss waiting for an MSHR is ready when an MSHR is free or has accepted its fill, so it
   may reach T4 before the retire, replay, and be ready again at once. A secondary refused
   by a full list or a fill merge is ready once that MSHR no longer holds its line closed.
   (Counterexample 4.)
7. A queued operation is ready only when no older entry for its line is queued. Ingress
   picks the oldest ready replay first, then an injected invalidation, then a new request.
8. In the model, ingress admits a new request while the free replay entries cover every
   operation in T1 to T4 plus the new one. The full-size rule (five free entries of
   eight) is stricter, so it is also safe.
9. A freed MSHR or write-back entry is kept for the oldest queued operation waiting for it,
   and the reservation ends when that operation commits.
10. A secondary is appended against the MSHR state in its T4 cycle. A fill accepted in that
    cycle still takes it, and once the merge has started the append replays.
11. The fill merge takes a response FIFO entry before T4 in the same cycle. T4 reserves
    only what is left, so hits replay while the merge waits.
12. The forwarding pin is derived from the pipe. It holds while the T2 operation's line
    matches a forwardable entry, while T3 holds a forward lookup, while T4 or T5 holds a
    forward decision, and while the MSHR copies. No counter is needed.
13. When the operation in T4 or T5 evicts the line of the T3 operation, or writes it
    around, T3 treats the new write-back entry as not forwardable and replays on the
    tracked write until its B.
14. A miss that cannot forward and finds a tracked write to its line replays without taking
    an MSHR, and reads memory only after the last B of the line.
15. Tracking entries of a line form a chain. Each entry records the line's previous
    youngest entry, and its AW waits for that entry's B. The youngest write-back entry for
    forwarding is the one whose tracking entry is the line's youngest.
16. The line stays pending until its MSHR retires, and after a fill error that is when the
    injected invalidation commits.
17. The bank runs tag-pipeline accesses in issue order. The victim read is queued before
    the allocating write, and a fill write runs only when no access is queued and no RMW
    is pending, so it always follows the victim read. The RMW lock holds only its row, so
    another row may use the bank in the RMW's idle cycle.

Counterexamples
---------------

Each trace is the shortest that rumur found with the fix taken out, cut to the cycles that
matter. Lines A and B share a set of one way, and F is the read-only line of the other set.

**1. A secondary write leaves the pending tag clean** (message model, decision 1).

::

   step 1  read of A misses, an MSHR is allocated, the way holds A pending and clean
   step 2  full-line write of A is appended to the MSHR
   step 3  fill of A returns, the merge answers the read and merges the write
   step 4  A is written to the bank and the MSHR retires, with the tag still clean
   drained memory holds the old A, and an eviction of A would drop the write

The fix is decision 1, which the architecture specification has since taken up.
Directed test: a read miss to A, a full-line write to A before the fill returns, then a miss
that evicts A under a one-way partition mask; after a clean, memory must hold the write.

**2. A replay re-enters behind a younger request to its line** (pipeline model, decision 2).

::

   cycle  7  read o2 of B in T4 finds the response FIFO full and replays,
             read o3 of B is picked from ingress, the port drains one entry
   cycle  8  o2 is ready and is picked from the queue
   cycle  9  o2 in T1, o3 in T2 finds no older queue entry for B
   cycle 11  o3 commits in T4 while the older o2 is in T3

Had o2 been a write, o3 would have returned B without it. The fix is decision 2, which
matches the architecture specification's rule 1 ("an older replay of its line behind
it"). Directed test: with the response FIFO held full, a write replays and a read of its
line is picked one cycle before the write re-enters; the read must return the write's data.

**3. T3 trusts a commit that T4 then overturns** (pipeline model, decision 3).

::

   cycles 1-7  two reads of F fill the response FIFO (the port does not drain)
   cycle  9    full-line write o2 of B in T4 had decided to allocate the empty way,
               read o3 of A in T3 corrects its lookup against o2 and decides a miss
               that evicts B as a dirty victim, then o2 finds the FIFO full and replays
   cycle 10    o3 commits and queues a write-back of B from a way that never held B,
               which would overwrite B in memory with whatever the row holds

Rule 1 does not catch this because o3 is on another line. This trace was found with the
check against evicting a clean way turned off. With it on, the shortest trace has the same
shape and ends in a write-back of a clean line. The fix is decision 3. The obvious
form, which replays the T3 operation on every T4 replay, livelocks. Two reads of A end up
out of age order (the shape of counterexample 2), the younger replays because the older is
behind it, the older in T3 is replayed with it, and both re-enter in the same order every
five cycles. Decision 5 and the restriction in decision 3 remove that loop. Directed test:
with the response FIFO held full, a full-line write miss to B into an empty way replays in
T4 while a read miss to A of the same set is in T3; no write-back of B may reach memory
before the write to B commits, and both lines must end correct after a clean.

**4. An edge-triggered wake is lost** (pipeline model, decision 6).

::

   cycles 5-6  read o0 of B misses and takes the only MSHR, partial write o1 of B is
               appended
   cycle  7    the fill of B is accepted, the event a waiting miss would be woken by
   cycle  8    read o3 of A is picked
   cycle 12    o3 in T4 finds the MSHR still busy with the fill write and replays,
               the MSHR retires in the same cycle, and no further fill will wake o3

The architecture specification says that a miss waiting for an MSHR is woken when a fill
is accepted. Read as an event, that wake is lost whenever the miss replays after the fill,
and the fix is decision 6. Directed test: a miss that finds every MSHR busy reaches T4 after
the fill of the MSHR it waits for was accepted but before that MSHR retires (a merge slowed
by secondaries and a busy bank); it must complete without the cycle watchdog firing.
