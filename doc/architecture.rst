===============================
Knighton-LLC microarchitecture
===============================

Knighton-LLC is built from one distribution unit and sixteen identical slices. The slice hash sends every line address to exactly one slice, and that slice holds all the state of the line: the tag, the data, the pending miss and the outstanding memory writes. So two requests to one line can only meet inside one slice, where the tag pipeline puts them in order, and the distribution unit only has to put responses back into AXI ID order when one burst or one ID touches several slices. The behaviour at the ports and registers is specified in *Knighton-LLC interface*, and this document describes how the design produces it.

.. contents::
   :local:
   :depth: 1

Top level
=========

``kn_top`` contains ``kn_dist``, ``kn_csr`` and ``NUM_SLICES`` instances of ``kn_slice``. Inside a slice sit ``kn_ingress``, ``kn_tagpipe``, ``kn_mshr``, ``kn_repl``, ``kn_data``, ``kn_mem``, ``kn_stash``, ``kn_atomic`` and ``kn_maint``. Slice s owns memory port s.

::

   request ports                                           memory ports

                   +---------+  request net 10x16   +-------------+
   AXI4 port 0 --->|         |=====================>| kn_slice 0  |---> AXI4 memory 0
       ...         | kn_dist |                      |     ...     |
   AXI4 port 9 --->|         |<=====================| kn_slice 15 |---> AXI4 memory 15
                   +---------+  response net 16x10  +-------------+
                                                           ^
   APB4 ---------> kn_csr ---- configuration, status and event buses

   inside kn_slice:

   port FIFOs --> kn_ingress --> kn_tagpipe T1..T5 --> kn_data, 4 banks --> response FIFO
                    ^   ^             |        |
                    |   |          kn_mshr   kn_repl, kn_stash, kn_atomic
           replay queue |             |
                     kn_maint      kn_mem <--> AXI4 memory port

There is one clock, ``clk_i``, with a 2.35 ns period (425 MHz). The reset ``rst_ni`` is asynchronous on assertion and passes through ``kn_reset_sync`` so that it is released synchronously. The APB port is on the same clock and reset.

The line address PA[47:6] is split three ways. The slice index is an XOR fold of the whole line address into log2(``NUM_SLICES``) bits, the set index is the low log2(``NUM_SETS``) bits, and the tag is everything above the set index. Because the tag keeps the bits that also feed the hash, a slice never needs to store or recompute its own index.

Distribution
============

``kn_dist`` holds one front end per request port and the two networks. A front end accepts at most one AR and one AW per cycle. It checks the burst shape and answers the illegal ones itself (FIXED, the reserved burst type 3, more than four beats, AxSIZE above 6, a WRAP of three beats or unaligned, and malformed atomics), so no slice ever sees them. An exclusive write whose bytes span two lines is also answered at the port, with OKAY, and nothing is sent, while such a read is sent as a normal read. A served burst is cut into line requests, one for each run of beats in one line, and each line request is hashed to its slice and sent as one flit. The slice is hashed from the line address of the header as the line request is sent, so the burst queue holds no slice numbers.

Each front end has a 128-slot read reorder buffer (ROB) and a 64-entry write-response tracker. A read burst reserves one ROB slot per line request when its AR is accepted. The AR is accepted only while at least 4 slots are unreserved, the most that one burst can need, so even a one-line burst waits while 1 to 3 are free. A write burst reserves one tracker entry when its AW is accepted, and the AW waits while no entry is free. W beats are taken only for the oldest accepted AW of the port, which keeps the write data path in AW order.

The front end delimits a write burst by AWLEN and does not use WLAST. The bound checker ``kn_dist_chk`` compares the two. Strobes outside a beat's active lanes are dropped before the flit is built, and an atomic's strobes are replaced by its operand lanes. The stash bit of a flit is set only for a plain write (not an atomic) from an I/O port.

Read lines come back into their ROB slots in whatever order the slices produce them. A burst may start on the R channel once every older burst of the same ARID has finished and its own first line has arrived. Each later beat goes out once the line that holds it has arrived, built from that line's slot, so RVALID can fall between the beats of a burst while a later line is still on its way. No other burst starts until its last beat has left. A line's slot is freed, and its reservation returned, as soon as the last beat taken from that line has been issued. The first slot carries the burst itself and is freed with the last beat, so a four-beat INCR burst of 64-byte beats frees its second, third and fourth slots with beats 1, 2 and 3 and its first slot with beat 3 as well. When nothing waits in the ROB, a line that arrives for a burst that may start is written straight into the R output register instead of through the ROB RAM, which saves the RAM read cycle on the hit path (the start pick is described below). A B leaves when every line request of its burst has been acknowledged and every older burst of the same AWID has had its B. The BRESP is the worst line response and BUSER comes from the atomic's acknowledgement. The tracker entry is freed when its B enters the B output register, so it can be reused before BREADY.

The bursts of one ID are chained in arrival order, in the ROB as in the tracker. Each burst has a head bit that is set once every older burst of the ID has left, so the R and B selection only looks at head bits. A new burst finds the youngest live burst of its ID (the tail) by comparing its ID with the IDs of all live tails (128 compares in the ROB, 64 in the tracker) and links behind it. We use the compare rather than a table indexed by ID because such a table needs 256 entries for the 8-bit IDs and a 256-way read and write decoder, while the compare reuses the IDs that the slots hold anyway. In the tracker a tail that leaves in the same cycle is not linked to, and the new burst is then at the head of its ID at once. The ROB links to it all the same, so that the finish stays off the tail compare, and the new burst becomes the successor that the finish registers (see below).

In the ROB one 8-bit field per burst holds the ARID while the burst is a tail and the slot of the next burst once one has linked behind it. Only tails take part in the compare, so the ID is not needed there after the link, and the R channel takes the ARID from the burst's descriptor. The head bit is cleared when the burst starts, which also marks it as started. A burst is incomplete only while its line requests are still being given slots, and at most one burst is, so the ROB holds that burst's slot rather than a flag per slot. The tracker keeps the AWID and the link in separate fields, because a B needs the AWID of a burst that already has a successor. A line acknowledgement updates the line count and the worst response of its tracker entry with logic local to each entry, which is smaller than reading the entry by index and writing it back.

A burst whose first line waits in the ROB starts from one of three candidates, all of them registers. The pick is the round-robin choice among the bursts that may start (head bit set, first line present, every line request given its slot), made in the cycle before and held until it starts. The successor is the next burst of the ID of a burst that finished in the cycle before. The arrival is a burst at the head of its ID whose first line arrived in the cycle before and did not go through the bypass. The pick goes first, then the successor, then the arrival. A line arriving now goes through the bypass only when none of the three can start. The arbiter leaves out the candidate that may start in the same cycle, so a slot is never picked while it starts.

The finish of a burst reads its link field and registers the successor. In the next cycle the successor counts as the head of its ID through that register, for the candidates, the arbiter and the bypass, and its head bit is set from the register at the end of that cycle. A stream of single-line reads on one ID therefore still leaves one burst per cycle, through the bypass or through the successor. For example, with bursts A and B of ID 3 waiting in the ROB, A starts in cycle 10 and finishes there, B is registered as the successor and starts in cycle 11, and its head bit is never set at all.

This keeps the 128-slot round robin and the link read off the path into the head bits. Without the registered candidates that path would run from the incomplete burst through the arbiter, the start and finish slots and the link field into ``head_q`` (*Knighton-LLC design review*, "Timing of the reorder buffer start path"). With them the arbiter ends at the pick register, the link read at the successor register, and the start takes registered candidates. The cost is one cycle in two rare cases, both away from the hit path. A burst that becomes eligible when its last line request gets its slot, and a burst answered at the port, wait one cycle for the arbiter when no other burst is waiting. The unloaded read hit still goes through the bypass, and the later beats of a burst do not wait for the arbiter.

The ROB lines are a 1R1W RAM of 128 x 514 bits, the line data with its RRESP, written when the line arrives and read when a beat from it is issued. Its read register is the R data and RRESP register, and a line that goes through the bypass takes its data and RRESP from a register of its own. The burst descriptors (128 x 44 bits: the ARID, the beat length and the slot of each beat, written with the last line request and read when the burst starts) are a second 1R1W RAM. The atomic results of the tracker (64 x 64 bits) are a 1R1W RAM too, written by the acknowledgement and read when the B is selected. At 4,096 bits it exactly fills one fakeregfile macro, which the ASAP7 RAM wrapper uses from that size on. The other per-slot tables stay in flops because they are read in the cycle they are needed. The ROB's ID-or-link fields (128 x 8 bits) feed the tail compare and are read when a burst finishes, so that its successor is registered in that cycle. A RAM read there would leave a one-cycle gap between two bursts of one ID, which halves a stream of single-line reads on one ID.

Networks and credits
====================

Both networks are crossbars with credit flow control and one register stage each way. A source keeps a credit counter (``kn_credit_cnt``) for each destination buffer it can reach and sends a flit only when it holds a credit, and the destination returns the credit when it pops the entry. Every header and response buffer is at least as deep as the credit round trip, so one source can stream into one destination at a flit per cycle. For example, the response buffer of each (port, slice) pair is 4 deep because that credit loop takes 4 cycles, and one slice can stream one line per cycle to one port. Each slice drains its per-port request buffers with a round-robin arbiter (``kn_rr_arb``). The response buffers are drained by an allocator, described next.

The response buffers sit in ``kn_dist_rsp``, one instance for the data lane and one for the acknowledge lane. Several slices can deliver a line to the same port in one cycle, so the buffers of one port cannot share a RAM. A slice, however, sends at most one flit per cycle on a lane, whatever its port, so all the buffers that one slice fills share one 1R1W RAM. Its rows are grouped by port, 4 per port (``KN_RSP_BUF_DEPTH``), and each (slice, port) pair keeps its own count and read and write pointers. At the full size a slice's data RAM is 40 x 521 bits and its acknowledgement RAM 40 x 72 bits, against 8 x 521 and 8 x 72 in the layout build. In the ASAP7 build the data RAMs tile fakeregfile macros, while the acknowledgement RAMs stay under the size at which the wrapper uses a macro and are flops.

Every cycle each port picks, round-robin, one slice that holds or is just delivering an entry for it, and each slice grants one of the ports that picked it, also round-robin. A port moves its pointer only when its pick is granted, so two ports that picked the same slice try different slices next time. A port therefore takes at most one entry per cycle and a slice RAM is read at most once. The bound checker ``kn_dist_rsp_chk`` asserts both, and that an entry is granted within 16 x 10 + 12 cycles at the full size.

An entry is taken out of a pair in arrival order. Every arriving flit is first registered in the write register of its slice, and a flit that stays in the buffer is written into the RAM from that register in the next cycle, at the pair's write pointer. The RAM pins thus see only the unit's own flops and none of the port timing. This matters in layout, because the macros sit on a later branch of the clock tree than the flops that launch the flits, so a flit taken straight from the port would fail hold at the macro data pins. A flit that arrives for a pair with nothing stored can be granted in its arrival cycle. It then skips the RAM and is delivered from the write register, so the unloaded hit path has the same length as with a flop buffer. A pair that was empty can also be granted in the cycle after its flit arrived, while that flit's write is still pending, and the RAM would then return the row's old contents. We recognize that grant by its read row matching the pending write row, and deliver the entry from a copy of the write register that is taken whenever a write is pending. For example, slice 0 delivers a flit for port 1 in cycle 20 while port 1 takes a line from slice 1. In cycle 21 port 1 picks slice 0, the flit is written into the RAM, and the entry leaves in cycle 22 from the copy. A granted entry reaches its port one cycle after the grant, from the write register, its copy or the RAM output, and the credit goes back to the slice one cycle later. The credit is delayed on purpose so that the credit loop stays at 4 cycles, the depth of the buffers.

The request network carries headers on one lane and write data on another. The header buffers at a slice are its ingress queues, a read FIFO and a write FIFO for each source port. The data of a write, atomic or stash (512 bits and 64 strobes) goes into a two-line data buffer for that port at the slice. When ingress picks the request, its line is copied into the slice's 32-line write-data buffer (WDB) and the data credit goes back. Two lines per port are less than a credit round trip, so one port can only write one slice at half a line per cycle, but several ports together still give the slice one write per cycle. Because only the pick writes it, the WDB has a single writer and can be a RAM.

The response network has a data lane, which carries read lines with their ROB slot and RRESP, and an acknowledge lane, which carries write acknowledgements with their tracker index, BRESP and the 64-bit atomic result. A front end reserved the ROB slot or tracker entry before sending the request, so it can always drain its response buffers, and R or B backpressure never reaches a slice. A slice may still have to wait while other slices are answering the same port, so each slice has a response FIFO of eight lines and eight acknowledgements (``KN_RSP_FIFO_DEPTH``), bypassed when empty. An entry is reserved in T4 and counted free again in the cycle after its response leaves, and T3 decides on the count of the cycle before, so on the hit path one entry serves one response every six cycles (T3, T4, T5 with the issue, access, row and read stages), or seven when the operation waits one cycle in its bank queue. Eight entries therefore let a slice answer one line per cycle and still absorb a cycle or two in which a port has no credit. The acknowledgement FIFO has the same loop for the partial write and atomic hits, which are acknowledged in the read stage, and its seven entries shown to T3 cover it too.

The response FIFO is reserved in T4, but only by operations that are answered without waiting for a fill (hits, acknowledgements of writes, and answers of no-allocate misses served from the array). The fill merge takes an entry at the moment it produces each response, and it waits when the FIFO is full. While it waits, T4 reserves nothing, so hits replay and the merge gets the next free entry. Reserving for fills in T4 would tie up the entries for a whole memory round trip. One acknowledgement entry is kept for the merge, and T3 is shown at most seven. Without it, partial write hits queued behind one locked row can hold all eight entries while a walk waits for one at a merged write, and a walk that waits at a write holds off the WDB reads that those partial writes need to issue, so neither side would move. Read hits never read the WDB, so the line FIFO needs no such entry. The free counts that T3 sees are also capped by the room in the bank queues (see Fills).

Slice pipeline
==============

Ingress
-------

``kn_ingress`` picks at most one operation per cycle for the tag pipeline. Requests come from three queues, each a round-robin over port FIFOs. The read queue holds every port's read FIFO, the write queue holds the core ports' write FIFOs, and the stash queue holds the I/O ports' write FIFOs. The stash queue carries the I/O ports' ordinary writes too, so that the writes of one port stay in AW order. Internal operations have priority, in this order: an empty slot asked for by ``kn_data`` (see Fills), ready replays, invalidations after a fill error, then maintenance, scrub, power and ECC-correction operations. The last group takes turns within a sliding window of 16 slots, which holds at most INTERNAL_SHARE of its picks. Ingress takes 0 to 16 and blocks the group completely at 0, although the register block refuses 0. Replays and fill-error invalidations are never limited. An empty queue costs no cycle, so a request that arrives is picked in the next cycle.

One exception keeps the fill-error invalidations bounded. An invalidation that has waited two cycles goes ahead of ready replays, and it also takes a slot that ``kn_data`` asked to leave empty. The MSHR retirement proof (*Knighton-LLC formal proofs*, section "MSHR and memory ordering") assumes that ingress takes an invalidation within two cycles of its offer, and ``kn_slice_chk`` asserts exactly that at the slice. Without the exception a stream of ready replays or empty-slot requests could hold an invalidation, and with it the MSHR's retirement, for as long as it lasts. An invalidation only rewrites a tag way and never reaches a bank, so a slot it takes stays empty for the fills. Because the MSHR offers one invalidation at a time and only an invalidation two cycles old overtakes, invalidations take at most one slot in three from ready replays.

The empty-slot request comes from a flop in ``kn_data``, and the init and admission flags come from the tag pipe, but all three reach ingress late in the cycle, so they take no part in the choice. Ingress picks the source and drives the operation bus as if the slot were open, and the three signals only cancel the pick: the valid, the FIFO pops, the arbiter pointers, the share window and the age counter. The operation bus into T1 therefore does not wait for them. When they still took part in the choice, a full-size synthesis of ``kn_ingress`` alone missed the clock on that path by 67.6 ps from the empty-slot request and by 62.7 ps from the init flag (``make synth UNIT=kn_ingress SIZE=full``).

Ingress also holds the token buckets of the partition regulators (``kn_regulator``). One bucket is refilled every 4 cycles in turn, so each of the 64 gets RATE tokens once per 256 cycles, capped at BURST. A write of PART_REGULATOR refills the bucket to BURST. The partition table broadcast carries a flag that marks such a write, and ingress passes only flagged broadcasts to the regulator, so a write of the way mask or the quotas leaves the bucket and its debt alone. A request whose partition has no positive balance is not picked, and because a port FIFO keeps its order, the requests behind it in that FIFO wait too. The bucket is charged when a miss commits in T4, so a throttled partition never holds MSHRs while it waits for tokens. The balance can therefore go below zero by the misses already in flight. Rate and burst sit in a 64-entry RAM that is read in the cycle before a bucket is refilled, and one adder and one decrement serve all 64 buckets, since at most one is refilled and one charged in a cycle. A PART_REGULATOR write in the read cycle is forwarded to the refill that follows.

Each operation gets an age, a sequence number, when it is first picked, and it keeps that age through every replay until it commits.

Tag pipeline
------------

``kn_tagpipe`` has five stages and takes one operation per cycle. The top module holds the stage registers and the replay bookkeeping. ``kn_tp_array`` holds the tag and RRIP RAMs with T1 and the T2 forwarding, ``kn_tp_prep`` prepares the decision in T2, ``kn_tp_correct`` and ``kn_tp_decide`` make up T3, ``kn_tp_commit`` drives the T4 commit and the T5 issue, and ``kn_tp_errors`` sends the tag error events.

.. list-table:: Tag pipeline stages
   :header-rows: 1
   :widths: 10 90

   * - stage
     - work
   * - T1
     - read the 16 tag way RAMs, the RRIP RAM and the partition table entry, check and correct every way's tag entry and the copy of its counted fields with SECDED, and clear the error flags of the ways that are off and of the tag writes of the operations in T4 and T5, which T2 would otherwise forward
   * - T2
     - forward older tag and RRIP writes to the same set, compare tags, look up the MSHR (line and set), write-back and write-tracking tables, RMW row locks, replay queue and exclusive monitors and correct them by the commits in T4 and T5, compare occupancy with the capacity quota, find the ways a victim may come from, decode the request and classify stashes (``kn_stash``)
   * - T3
     - correct the lookups by the commit in T4, compare stash occupancy with the stash quota of each way's partition and of the request's own (``kn_repl``), decide hit, miss, no-allocate or hazard, choose the victim (``kn_repl``) and make the exclusive check (``kn_atomic``)
   * - T4
     - commit the tag and RRIP writes, occupancy, MSHR allocation or secondary append, write-back and write-tracking entries, monitor clears, response FIFO reservation, token charge and write acknowledgements
   * - T5
     - issue to the data bank (hit access, victim read, read-modify-write) and to the memory read path

Each of the sixteen tag way RAMs is a 1R1W RAM holding one way of every set, with the tag, valid, dirty, stash bit and partition under one SECDED code. Beside the entry, each word holds a copy of the valid, stash and partition bits (8 bits) under a SECDED code of its own (5 check bits), written with every write of the entry, so the word is 63 bits wide at the layout size and 60 at the full size. The copy is what the occupancy counters read when the entry itself is uncorrectable (see "Data array and ECC"). An operation writes only the ways it changes, so no write mask is needed, and reads never wait for writes. The RRIP state (two bits per way) is one 1R1W RAM without ECC, because a flipped bit only changes which line is replaced.

T3 must see the effect of every older operation. The tables looked up in T2 do not yet hold the updates of the operations then in T3 and T4, which are in T4 and T5 when the lookup reaches T3. The commit record of the operation in T4 is already registered during the lookup, so ``kn_tp_prep`` applies it in T2, by line and set compare against the T2 operation, to the MSHR, write-back and write-tracking answers, the RMW locks, the order rule and the exclusive monitor lookup. The RMW issue of the operation in T5, which is in T6 when the lookup reaches T3, is applied to the locks in the same way. T3 then corrects every lookup by the one record that the lookup could not see, that of the operation now in T4. The tag, RRIP and pending-way writes of that operation are also registered as per-way selects for the set of the operation behind it, so T3 picks its corrected entries with flops instead of a set compare that fans out to every way. For example, an exclusive write in T3 fails if the operation in T4 writes its line, and a read in T2 becomes a secondary of the MSHR that the operation in T4 allocates. The quota compare uses the registered occupancy counters in T2, and the counters are written in T4. ``kn_repl`` reads the counter of the T2 partition through an AND-OR select from a one-hot copy of that partition, which it registers from the pick index, because the pipe never stalls. An increment of the partition in the T4 record is counted as made. Whether the operation in T3 will allocate is not known in T2, because a no-allocate miss, a read that becomes a secondary or a stash hit adds nothing, so T2 compares twice, once with its increment and once without, and registers both flags. T3 then picks one by the increment in that operation's own record, which is in T4 by then, in the same way as it picks the write-back and tracking room. This keeps the compare, the victim choice and the counter update out of one cycle, and T3 adds only a 2:1 select in front of the victim choice. For example, with a quota of 3 and two lines held, a miss right behind a no-allocate miss of its partition still allocates, while a miss right behind an allocating miss finds the partition at its quota.

T2 also prepares the parts of the decision that do not depend on the T4 correction and registers them for T3 as one record (``kn_tp_prep_t``). This record holds the request class, the stash policy, whether the secondary list is full before and after one more append, and the room in the write-back and tracking tables for each case of T3 (an allocation in T4 or not, an entry kept for an older waiter or not). It also holds the walk command and whether the way named by a walk by set and way is in its scope. T3 picks among these flags with the T4 record. It only reads a free count again for the MSHR (see below) and compares a scope again when the operation in T4 writes the named way. The walk command is read in T2, which is safe because ``kn_maint`` holds it from before the first walk operation until the last one has committed. The exclusive check is cut the same way. The T2 lookup applies the update then in the T4 slot, and T3 applies only the update in T4. A pair holds at most one monitor, because a set reuses the pair's own entry, so the entry that a set takes is the pair's entry when there is one and otherwise the first free or the oldest entry, which is found from flops. With this split the T3 cycle reads registered inputs apart from the MSHR free count and the response FIFO counts, and the longest T3 path is the victim choice followed by the decision.

The ways a victim may come from are also found in T2 and registered: allowed for allocation, powered and rewritten, and not pending, where pending includes the allocation of the operation then in T4. In T3 only the way that the operation now in T4 allocates is removed. The power-down mask and the pending ways therefore do not feed the victim choice in the T3 cycle.

The MSHR free count is the one exception to the T2 lookups. T3 reads it in its own cycle and subtracts the allocation in T4, because an entry that retires while a woken miss is in T2 or T3 must be available to that miss on its first pass. The count that ``kn_mshr`` gives T3 already includes an entry that a good merge result retires in that same cycle, because the entry is free for the T4 of the next cycle. Retirements after a failed fill, those that wait their turn behind another retirement, and those of an entry that is held for a tag repair or whose set is in T2 show up one cycle later or more. Without the early count, a miss that reaches T3 in the cycle of a retirement would replay even though its T4 finds the entry free, and with hits mixed into a miss stream this adds more than a cycle to the average MSHR reuse period.

Replay
------

The pipeline never stalls for a hazard. The operation is replayed instead. It leaves T4 without committing anything, enters an 8-entry replay queue together with the event it waits for, and is picked again once that event has happened. These rules keep the order of operations on each line through replays.

1. An operation is replayed for order when an older operation to its line ahead of it in T4 or T5 replays, when an older replay of its line is behind it (in T1, T2 or being picked), or when an older entry for its line is in the replay queue.
2. An operation whose line matches an older replay-queue entry is replayed behind it. Only entries with a smaller age count, so an old operation is never held behind a younger one.
3. Ingress picks a new operation only while the replay queue has a free entry for every pipeline stage.
4. A resource freed while replayed operations wait for it (an MSHR, a secondary slot, a write-back entry) is held for the oldest of them, so a replay cannot starve.
5. Every event that a replay waits for is produced outside the tag pipeline, so a replay cannot deadlock.

A queue entry is ready when it has been woken and no older entry for its line is in the queue. The queue never compares ages. When an entry is pushed, it records in two matrices which of the other entries are older and which of those have its line. A new operation is younger than every entry, because every entry was picked before it. A replayed operation keeps its slot from the pick until T4, where it either commits and frees the slot or goes back into the same slot with its matrix rows unchanged, so it stays ahead of the younger operations to its line however long it waits. While it is in the pipe its slot still holds back the younger entries of its line, and the T2 lookup of rule 2 counts it, so a new operation to its line that is picked shortly before or after it replays. For example, a read that waits 2,100 picks behind a full secondary list still commits before a write to its line that was picked after them. Without the kept slot, a second replay would put the older operation at the tail behind a younger one that could then commit first.

The pick has an age limit. An entry keeps its age through every replay, and an older entry that is pushed back and woken in its push cycle is ready again five cycles after its pick. Five such entries could take every pick and keep a younger woken entry waiting for as long as they replay. To avoid this, each slot counts the pops of other entries while its entry is ready, and the count restarts when the entry is popped or stops being ready. At 16 passes the entry is starved, and while any entry is starved only the starved entries are offered, oldest first. Only ready entries are ever offered, so line order is kept as before. The starved flags and their OR are flops, written from the readiness that each entry will have in the next cycle. A starved entry is therefore always ready, the pick is never empty while an entry is ready, and the pick path gains only a mask in front of the oldest-ready logic.

This gives the pick bound. A ready entry is passed over at most 16 times before it is starved, and after that only older starved entries go ahead of it. Each of them goes ahead at most once, because an entry popped in that time needs 16 new passes to be starved again and the other older entries can give it at most six. With eight slots, a ready entry is passed over at most 16 + 7 = 23 times and leaves with the 24th pop after it became ready. Every cycle in which an entry is ready has an offer, so in cycles the wait is those 24 pops plus the offers that ingress leaves untaken. Ingress takes a ready replay ahead of every source except an empty slot that ``kn_data`` asks for and an invalidation that has waited two cycles (see Ingress). No bound is stated on how many slots in a row the empty-slot requests take, so the queue bounds the pops and not the cycles. For example, with ingress taking every offer, a woken entry behind five older entries that replay and wake at once leaves within 24 cycles.

The replay causes are a full MSHR table, a full secondary list, an MSHR whose fill merge has already closed its list, a write to a line whose no-allocate MSHR has no reserved memory write, full write-back or write-tracking tables, a full response FIFO, a line with a read-modify-write in flight in the data unit, a victim way whose row is locked by a read-modify-write, a line with a tracked memory write that it must wait for, an exclusive access to a pending line (it waits for the line's MSHR to retire), a lookup that found tag errors while the error event FIFO has no free entry for its record, an operation that would update an exclusive monitor, or an exclusive write, whose T2 monitor compares were taken by a deferred monitor update, and an exclusive read or write whose pair has a deferred monitor set pending, and a lookup that leaves an uncorrectable way for a later pass (see ECC). The error FIFO wait and the repair passes wake at once (the repair replay carries the cause code of the error FIFO wait), and the two monitor waits wake at the next MSHR retirement. RMW-locked ways stay victim candidates, and the miss replays only when the choice lands on a locked one. A set whose candidates are all pending is no replay cause, because that miss is served without allocation.

A replayed operation still commits its tag ECC corrections, the invalidation of a way lost to an uncorrectable error and the repair of a pending way. The exceptions are a pass that leaves a pending way for later, which invalidates nothing, and a pass that leaves a lost way for later, which invalidates only the lowest lost way (see ECC). Waits for an MSHR, a write-back entry or a tracking entry are levels taken from the free counts that the tables give the T2 lookup. An MSHR whose fill is accepted good counts as free from that moment, so a miss waiting for one arrives in T4 about when the entry retires. The queue counts these filled entries itself, from the fill (with its response) until the merge of the entry ends good. The free count that T3 reads takes a good merge into account in the cycle of the merge, so the queue drops the entry from its own count in that same cycle, and each entry counts once. An entry whose fill failed counts only from its retirement, through the free count, because it is freed only after its invalidation has been picked and committed. A waiter is woken while the free entries of its resource outnumber the older waiters for it, queued or in the pipe, so a single free entry wakes only the oldest waiter, which rule 4 reserves it for. The queue names that waiter by its slot, from the order matrix over the queued slots and the slots in flight from the pick to T4, and T3 compares the slot of a replayed operation with it. The T3 order corrections take the order of two operations from the same matrix, with no age compare. A replayed operation was first picked at least five cycles before it re-enters, so it is older than every new operation in the pipe with it, new operations are in pick order, and two replayed ones are in the order of the matrix. An age compare modulo 4,096 would go wrong after a wait of more than 2,047 picks: a miss that waited that long for the only free MSHR would find it reserved for a younger waiter, replay, be woken again as the oldest, and never commit. The level is registered and reaches the pick one cycle after the count changes. A full response FIFO is a level as well. Its waiter is woken while the count of the kind it needs (a line for a read, an acknowledgement for a write or an atomic) is positive and no merge holds the FIFO, whatever the older waiters. The counts shown to T3 are capped by the bank queues of ``kn_data``, so they can rise when another bank's queue drains and no entry is freed. The line and set causes (a full or closed secondary list, a no-allocate MSHR, a pending set, a tracked line, an RMW lock) are woken by their events, and a full response FIFO by its freeing event too. A push takes the events of its own cycle and of the two before it, which covers everything since the T2 lookup that chose the cause, so an event cannot slip between the lookup and the queue. The bound checker ``kn_replay_q_chk`` asserts that no entry stays queued for more than 32 cycles while its resource has more free entries than it has older waiters. An event that falls outside that window would still leave its entry waiting forever, so every queued entry has a backstop of 1,024 cycles. A counter per slot counts the cycles since the push in which the entry is neither woken by an event nor up on its level, and when it reaches 1,024 the entry is woken as if its event had come. It replays, and if its cause is still there it goes back into its slot with a new count. The figure is more than ten times the 91-cycle MSHR reuse budget of the miss targets, so it is well above the waits that their traffic needs, and a missed event costs a replay instead of a hang. A wait that is legitimately longer, such as a secondary list waiting for a memory that takes several thousand cycles, replays once every 1,024 cycles. The slice counts backstop wakes for MON_REPLAY_BACKSTOP, and ``kn_replay_q_chk`` asserts that an entry spends at most 1,024 + 32 cycles queued, not counting the cycles in which an older entry of its line holds it back. In both assertions the 32 cycles hold the 24 pops of the pick bound and the cycle of the registered level, and leave seven cycles for offers that ingress leaves untaken, which the queue cannot bound. The checker also asserts the pick bound itself, counted in passes. When the operation in T4 replays and so overturns the tag state that the operation in T3 decided on, the T3 operation replays too if it is in the same set, with an order compare so that the two cannot replay each other forever.

The invalidation that an MSHR sends after a fill error carries the MSHR index. It is exempt from rules 1 to 3 and from the pending check on its own line, because the operations replayed on that line are waiting for the very MSHR that waits for it.

Misses, fills and evictions
===========================

A miss that allocates chooses its victim in T3 and writes the new tag in T4, already marked clean or dirty as the operation will leave it. Its MSHR keeps the line pending until the fill has been written to the data bank. Every later operation on a pending line becomes a secondary of the MSHR (at most 8, kept in arrival order). A write appended to an allocating MSHR marks the pending way dirty. Victim choice leaves out ways holding a pending line, which T2 finds with a set match on the MSHR table. A dirty victim gets a write-back entry and its data is read from the bank in T5, and the fill is written to that way only after that read.

``kn_mshr`` has 64 entries with a line CAM, and the entry index is the memory ARID. A secondary is appended in T4 against the entry state of that same cycle, and the fill merge accepts an append from that cycle before it closes the list, so no secondary can be added after the walk. When the fill arrives, the merge in ``kn_data`` walks the secondaries in order, one per cycle. A write merges its bytes from the WDB, a read is answered with the line as merged so far, and an atomic runs the ALU. The merged line is written to the bank with fresh ECC, and the entry retires only after that write, so a younger hit can never read the bank before the fill. ``kn_mshr`` keeps up to 4 closed lists waiting for the merge. ``kn_data`` may start the next merge in the cycle that pops the last element of the previous list, and merge results retire entries in the order in which their lists closed. The merge takes a fill when the fill queue has a slot for every walk not yet pushed into it. A slot whose line retires in that cycle counts as free, since the new walk pushes its line two cycles later at the earliest. Counted a cycle later, the queue would fill whenever hits delay a fill write by a cycle, and the merge would then hold back R beats. This overlap is what lets fills reach 0.70 lines per cycle.

The secondary lists live in one 512 x 41-bit 1R1W RAM (8 slots per entry), written by the allocation or the append of T4 and read by the walk, one element per cycle. An element appended in the cycle in which the walk wants it bypasses the RAM. The record fields that are searched stay in flops. Every entry compares its line with the T2 lookup in every cycle, and its set with the set of the same lookup a cycle earlier, when the operation is in T1. That set match is taken against the table as it will stand at the start of T2 (the allocation of T4 included, the retirements of that cycle removed) and registered, so it equals a T2 compare and keeps the compare off the repair path. The lookup returns the no-allocate and write-reservation flags of the hit, the pending ways of the set and one repair record. The tag pipeline names its uncorrectable ways in the same cycle, and the record is the tag, partition, stash bit and way of the lowest of them that is pending. We return only what the tag pipeline needs to repair that way and leave the other record fields zero. With one record per lookup the select is a single 64:1 multiplexer. A record for each of the sixteen ways would take sixteen of them, more than half of the unit's cells at the layout size. The same lookup holds every entry of the set whose way it names, so that the entry does not retire before its rebuilt tag is written (see ECC). The readers that take one entry by its index get the record from RAM instead. Each of them has its own copy of the allocation record, a 1R1W RAM of 64 entries written by the allocation in T4, and reads it a cycle before it needs the fields:

.. list-table:: Record copies
   :header-rows: 1

   * - Reader
     - Read issued at
     - Fields used
   * - Fill merge (``mshr_data_info_o``)
     - merge start
     - line, way, no-allocate, partition, write reservation with its write-back and tracking entries
   * - Memory request
     - arbitration grant of a waiting entry
     - line, partition, forward with its write-back entry, write reservation with its tracking entry
   * - Retirement event
     - retirement pick
     - line
   * - Fill-error invalidation
     - invalidation pick
     - line, partition, way
   * - Read error record of ``kn_mem``
     - fill from an R beat
     - line

A request loaded in the cycle of its allocation is taken from the T4 record itself and held in a register, because its copy is written in that same cycle. The secondary count stays in flops, since appends change it during the walk. The copy for the retirement event holds the line alone (64 x 42 bits), and each of the other four holds the whole record (64 x 74 bits). Each copy tiles fakeregfile macros in the ASAP7 build, and the five copies replace the 64-to-1 multiplexers that read the flops at these points. Fill-error invalidations are offered to ingress by the waiting entries in turn, so that no entry waits behind more than 63 others.

``kn_mshr`` itself only connects three modules, each laid out as a block of its own.

.. list-table:: Parts of kn_mshr
   :header-rows: 1

   * - module
     - contents
   * - ``kn_mshr_cam``
     - the searched record fields and valid bits in flops, the T2 line lookup, the set match and pending ways, the repair record and the repair hold, the retirement pick with the retirement copy, both free counts, the allocation index and the line match of completed tracked writes
   * - ``kn_mshr_issue``
     - the entry states, the memory request register with its arbiter, the fill-error invalidation register with its arbiter, and the copies for the request, the invalidation and the read error record of ``kn_mem``
   * - ``kn_mshr_list``
     - the secondary list RAM and its walk, the list counts, the ops that may still append, the copy for the fill merge and the FIFO of closed lists

Every signal between the three leaves a flop or lands in one, so no path crosses two of these blocks in one cycle. The retirement is picked beside the valid bits, because a T2 lookup that names a pending way must block the retirement of the entries of its set in the same cycle. The entry state learns of a retirement from the registered retire port, so a retired entry stays in its retire state for one more cycle with its valid bit clear, and the retirement pick takes the retire state of valid entries only. The allocation index is registered, as the lowest entry that the next valid bits leave free, so in T4 it is the lowest free entry of the valid bits and T3 and T4 read it from a flop. The FIFO of closed lists carries the no-allocate bit of each entry along with its index, since that bit decides whether a failed fill retires at once or first sends its invalidation. The line match of a completed tracked write is registered in ``kn_mshr_cam``, so a parked read becomes ready to be offered again two cycles after the completion. The pending ways of the set are registered at the end of T1 with the set match, so the uncorrectable ways that T2 names pass only through the encoder of the lowest named pending way, the compare of each entry's way with it and the select of the record.

A write waiting in an MSHR keeps its WDB line until the merge, so at most 32 of the 64 misses can be fetch-merge writes. Reads and full-line writes do not have this limit. A full-line write or stash that allocates takes no MSHR and reads no memory. A no-allocate write or stash miss is written around and takes no MSHR either. A no-allocate read miss takes a no-allocate MSHR, answers its readers and retires without installing the line. A no-allocate atomic miss takes a no-allocate MSHR with a memory write entry reserved in T4, and the merge sends the line to that entry. The line is sent even when nothing merged or the fill failed, then with all strobes clear, and ``kn_mem`` sends that write to memory as it is so that both entries are released.

Writes are acknowledged at one of three points. A write that allocates with a fetch, or that joins an MSHR, is acknowledged by the fill merge with the fill's response, like an atomic. A partial write hit is acknowledged after its read-modify-write has checked the ECC, with the response that check gives, from the acknowledgement entry reserved in T4. Full-line write hits and write-arounds are acknowledged in T4. Acknowledging a fetching write in T4 would let the tracker entry be reused before a failing fill sent a second acknowledgement, and acknowledging a partial hit in T4 would report OKAY for a write that finds an uncorrectable granule.

If a fill returns SLVERR or DECERR, every requester of the entry gets that response, the merged writes are dropped, and the MSHR sends an invalidation of the way before it retires. The tag of a pending way belongs to its MSHR, so an uncorrectable error in that tag is repaired from the MSHR's copy instead of invalidating the way and losing writes that were already merged and acknowledged.

Fills
-----

A fill write takes a bank cycle that no tag-pipeline operation uses. Under a steady stream of hits to one bank there might be no such cycle, so a fill that has waited 16 cycles for its bank asks ingress for one empty pick slot. The empty slot reaches the banks six cycles later and the oldest waiting fill takes it. A fill therefore waits at most about 24 cycles for its bank, and this bound is part of the MSHR retirement bound.

A partial write takes two bank cycles and a partial write to a locked row waits for the write before it, so a stream of partial writes to one bank can fill its queue (8 deep) faster than it drains. Two limits keep every queue from overflowing, whatever the response FIFO depth.

* The free response and acknowledgement counts shown to T3 are never larger than the room left in the fullest bank queue once the operations in T4 and T5 have entered it. An operation that T3 admits in cycle n enters its queue by cycle n + 2, so every operation that reserves an entry finds room. A count that T3 could have reserved from in the previous cycle is never shown as 0, because T3 subtracts the reservation in T4 from the count it sees. The checker asserts both.
* Operations that reserve nothing (full-line writes, victim reads, write-arounds, maintenance, scrub and correction operations) are held back by empty pick slots. ``kn_data`` asks for them while any bank queue holds 2 or more operations, and at most six more operations reach the banks before the first empty slot does.

The queue checker asserts that no queue is pushed while full.

Memory ordering
===============

``kn_mem`` is the AXI4 master of the slice. It issues one read per MSHR (64 outstanding) and keeps a 32-entry write-back data buffer for evictions and write-arounds and a 64-entry write-tracking table, whose index is the AWID, that holds each write's line address from AW until B. A data entry is freed as soon as its W beat is accepted. AXI orders nothing across IDs, so two rules keep memory consistent.

1. At most one memory transaction per line is outstanding. A write waits for an older write to the same line, and a read waits while a write to its line is tracked.
2. A miss whose line has write-back entries takes its fill from the youngest of them when that entry holds the whole line with every strobe set and its W has not been accepted yet, and then reads no memory. Otherwise it waits until every write to the line has its B and then reads memory. An entry matched for forwarding is pinned from the T2 match until the copy is done. Its W may be sent meanwhile, but the entry is not freed or reused before the copy.

A memory read error goes back to the requesters as described above. Read errors are logged as ``KN_ERR_MEM_RD`` and write errors as ``KN_ERR_MEM_WR``, both with the line address. A read error is queued in the cycle after its R beat, when ``kn_mshr`` returns the line from its record copy, so an R beat is taken only while the read-error queue (2 deep) has room for it and for the error of the cycle before. A write error is queued in the same way in the cycle after its B (see below).

The write side of ``kn_mem`` is two modules. ``kn_mem_trk`` holds the write-tracking table with its T2 lookup, the read check, the chains of writes to one line, the write issue, the AW queue and the B channel. ``kn_mem_wb`` holds the write-back data entries with their pins, the write-back RAM, the W beat and the forward copies. Each is laid out as a block of its own, so the signals between them start or end at a flop on one side. The data buffer passes its allocation index, its W valid flag and a forward-busy flag, all taken from its flops, and the tracking side passes its decision for the RAM read port, which the data buffer only registers.

The line address of a tracked write stays in flops in the tracking table, because the T2 lookup, the read check and the chain search all compare it every cycle. The two readers that take a line by index read their own RAM copy instead (two 64-entry ``kn_ram_1r1w``, written at allocation alongside the flops). One copy holds the line and partition for AW and is read when a write issues. A slot of the 2-entry AW queue takes its line from that copy in the cycle after the issue, and until then the queue head shows the RAM output, so AW leaves in the cycle after the issue as it would from a queue written at the issue. The other copy holds the line for B and is read at the B handshake. Its output is the freed line of the next cycle, and a write error is queued in that cycle with the line and the registered response, so a B is taken only while the write-error queue (2 deep) has room for it and for the error of the cycle before.

The line data and strobes sit in the write-back RAM. Its one read port serves W and the forward copies, alternating when both wait. The choice is made in ``kn_mem_trk`` next to the issue pick, from the W valid and forward-busy flags of ``kn_mem_wb``. A W beat is shown straight from the RAM's read register, and the next W is read in the cycle in which WREADY takes the beat, so back-to-back writes go out one per cycle with no W queue. A forward copy may take the port while a W beat still waits for WREADY. The beat then moves into a spill register first, so a forward never waits for the memory to accept W. The tracking side keeps the tracking index of the W beat in flight and the data buffer keeps its data entry, and each sets its own sent flag when WREADY takes the beat.

The memory byte counters of the 64 partitions count lines in two 64 x 42-bit RAMs, one for AR and one for AW handshakes, so two events in one cycle never compete for a port. Each handshake is registered, reads its partition's row in the next cycle and writes the row plus one in the cycle after. When the previous event wrote the same row in the cycle of the read, its sum is taken instead of the RAM data. A row that was never written since reset reads as zero, so the RAMs need no clearing. A status read of MEM_BYTES uses both read ports in a cycle in which no event reads, takes the sum written in that cycle where it hits the same row, and returns the two counts added, as bytes, in the cycle after. While a status read waits for its cycle, ``kn_mem`` raises no new ARVALID or AWVALID (one already raised stays), so traffic delays the read by at most a few cycles.

Data array and ECC
==================

``kn_data`` has four banks selected by set[1:0]. Each is a one-port RAM of 576-bit rows holding eight 64-bit granules and their eight check bytes, and each does one access per cycle. Every access is first loaded into the command register of its bank (row, way enables, write enable and write data), and only that register drives the RAM pins, so no queue head, lock compare or fill choice reaches a macro in the cycle in which it is decided. Operations from the tag pipeline execute in issue order within a bank, and fills and scrub reads use the cycles left over.

One operation per cycle is issued into the shared access stage. It comes from the head of a bank queue or, when its bank queue is empty, straight from T5, so that an unloaded read hit loads the command register at the end of T5, reads the bank in the next cycle, is registered at the bank output in the cycle after that and is checked and answered in the third cycle after T5, as the latency budget assumes. The T5 operation only takes a cycle that no queue head can use, and only if it does not read the WDB, so the WDB read port and the choice among the queue heads never wait for the T5 input. An operation that has to wait goes into its bank queue and costs one more cycle. The queue heads are judged on registered state apart from the T5 operation, and only a queue head can read the WDB, so the WDB read request does not depend on the T5 input at all. The WDB port is shared with the fill merge, which has priority, and an issue that reads the WDB waits whenever the merge walk holds a write or an atomic that may read it in that cycle.

The fill write is chosen without looking at the operation issued in the same cycle. The oldest fill whose row is free and whose bank has no write in flight is picked, its line is encoded and loaded as the bank's write data, and the issued operation then only decides whether the write command goes. If the issued operation reads that bank, the fill waits a cycle, even when a younger fill could write another bank. Deciding the pick after the issue put the T5 input, the issue and the 576-bit line multiplexer and encoder in one path, which missed the 2.35 ns clock by 191 ps.

.. list-table:: Data array stages
   :header-rows: 1
   :widths: 14 86

   * - stage
     - work
   * - issue
     - pick the operation (a queue head, the T5 operation or a local correction) and the fill write, and load the bank command registers
   * - access
     - the bank reads the row, and the WDB line of a partial write or write-around arrives
   * - row
     - the row is selected from its way and registered in ``kn_data_bank``, and the WDB line waits in a register beside it
   * - read
     - check and correct the row, answer reads, acknowledge partial write and atomic hits, copy victim and write-around lines toward ``kn_mem``, report errors
   * - modify
     - merge the bytes or run the ALU of a read-modify-write
   * - write
     - encode the row and load the write into the bank command register

Every bank read is registered at the RAM outputs, behind the way select, in the bank's row register, and the SECDED check starts from that register in the next cycle. Hit reads, victim and clean reads, the reads of read-modify-writes, scrub reads and the rereads of ECC corrections all take this path, so they all reach the read stage three cycles after issue. When the check ran in the cycle of the RAM read, one path went from the macros through the way and bank selects, the check and the correction into the response FIFOs, and the bank had too little of the cycle left at its output to close timing in layout. The register costs the unloaded read hit one cycle. The fill merge never reads a bank.

A full-line write reads its WDB line at issue and loads its write in the next cycle. A partial write, an atomic and an ECC correction are read-modify-writes, which read the row, correct it, merge the bytes or run the ALU, encode it and write it back. The row (set and way) is locked from issue until the write stage has loaded the write (the access, row, read, modify and write stages, five cycles), and every access to that row waits in its bank, fills and victim reads included. An access decided in a later cycle reaches the RAM after the write, so a victim read can never fall between the read and the write of an RMW. The locks are reported to T2 together with the RMWs still queued and the one in T5.

Each data granule is a 72-bit SECDED codeword (``kn_secded_enc``, ``kn_secded_dec``). A single-bit error is corrected in the data that is used and then written back by an ECC-correction RMW. The correction rereads the row when it runs, so a write that came in between is kept. A double-bit error returns SLVERR on every beat of the line request and is reported. The granule keeps failing until a write covers all of it. A partial write into it stores the merged bytes with check bits that always decode as uncorrectable (codeword bits 64 and 65 inverted from the correct check bits), so a corrupt granule never gets good ECC by accident. A victim read that finds such a granule writes the line back with that granule's strobes cleared.

Errors are never dropped. A read that can report an error is issued only while the 4-entry event FIFO has an entry for it and for every such read already in the access, row and read stages. A read of a row that stays in the array (a read, a clean or a scrub) can also ask for a correction, and it is issued only while the 4-entry correction FIFO toward ingress and a one-entry local correction slot have room in the same way. Every read hit asks for a correction, so the FIFO needs at least three entries to let a read issue in every cycle while three are in flight, and it has four. Otherwise the read waits at its bank head. A request that finds the FIFO full goes into the local slot, which ``kn_data`` issues itself as an ECC-correction RMW ahead of the bank heads once the row is not locked and the bank is free. The local slot is needed because ingress takes correction requests only in pick slots that ``kn_data`` does not ask to leave empty. With the bank queues filled behind a waiting read, the correction FIFO would otherwise never drain. The checker asserts that no event and no request finds its FIFO full.

Tag entries use the same kind of code over the payload valid, dirty, stash, partition and tag, in that order from bit 0, followed by seven check bits. A correctable tag error is fixed in T1 for the lookup and written back in T4 by the operation that found it. An uncorrectable one makes the operation return SLVERR, invalidates the way and is reported, except in a pending way, which is repaired from its MSHR. The repair is built in T2, one way per pass through the pipeline. T2 names its uncorrectable ways to ``kn_mshr``, which returns the record of the lowest pending one, and T3 receives the rebuilt entry in place of the one read. T3 replaces it only with a write of the operation in T4, and the rebuilt entry is written back in T4 whatever the operation's outcome.

When a lookup finds more than one uncorrectable pending way, its pass rebuilds the lowest and replays at once. It carries only that way's error into T3, so the ways it leaves over are not invalidated, never hit (T2 already keeps an uncorrectable way from hitting) and never victims (they are pending). The uncorrectable ways outside pending lines are also left alone on such a pass, so that they are invalidated and reported by the pass that answers the operation. Each later pass finds the ways written back by the earlier ones corrected and repairs the next. The pass with no pending way left over commits as the operation would have with every pending way repaired at once. For example, with uncorrectable ways 3 and 9 pending and way 5 not pending, the first pass rebuilds way 3 and replays. The second rebuilds way 9, invalidates way 5 and answers the operation with SLVERR. This holds for requests, maintenance operations, scrub steps and ECC corrections alike. A fill-error invalidation checks and names only its own way, so it never has a way left over and never replays.

Uncorrectable ways outside pending lines (lost ways) are invalidated one per pass as well, lowest first, because a commit lowers the occupancy of its partition for one lost way only. Once no pending way is left, a pass that finds two or more lost ways carries only the lowest of them into T3, invalidates and reports it and replays at once. The pass that finds a single lost way answers the operation. With lost ways 5 and 7 and nothing pending, the first pass invalidates way 5 and replays, and the second invalidates way 7 and answers with SLVERR. The choice is made in T2 with the other left-over ways, so T3 gets no new logic.

A lost way must leave the counters by what it really held, but any of its valid, stash and partition bits may be among the flipped ones. The counters therefore read the copy of these fields that sits beside the entry under its own code. T1 checks the copy in parallel with the entry, T2 selects the copy of the lowest lost way (the only one that T3 can invalidate) and registers it for T3, and T3 lowers occupancy of the copy's partition when the copy is valid, and stash occupancy when it is also stashed. For example, a clean-and-invalidate that writes way 2 invalid while a double flip of the valid bit and a tag bit is armed leaves an uncorrectable entry that says valid. The next lookup of the set invalidates way 2 again, and its copy, which says invalid, leaves every counter alone. ECC injection flips bits of the entry's codeword only, never of the copy. An error in the copy of a sound entry is corrected and counted as a correctable error of the entry, so the same operation reports it and writes the entry back, which renews the copy. A copy that is uncorrectable as well reads as invalid, so a way whose entry and copy both fail lowers no counter, and its partition keeps the line in its occupancy until reset. That needs two double-bit errors in one word, beyond what SECDED is meant to cover. ``kn_tp_array_chk`` asserts that every way read without an error holds a copy equal to its entry's fields, and ``kn_tagpipe_chk`` that T3 never invalidates a lost way other than the one whose copy it holds.

``kn_mshr`` holds back the retirement of every entry whose way a T2 lookup names as uncorrectable, until the tag pipe writes that way's rebuilt tag in T4. The tag pipe follows the rebuilt way of each pass to T4 and tells ``kn_mshr`` when its tag write is made, and ``kn_mshr`` follows the entry of the record it returned to the same T4 and releases it there. An entry that is left over for a later pass, or rebuilt by a pass that is then held by the event FIFO, therefore stays pending until a pass writes it back, and that pass rebuilds it from the record. A lookup that names the way again holds the entry anew, and a lookup in the very cycle in which the entry could retire blocks that retirement. The hold cannot deadlock. The rebuilt way is written in T4 whatever the outcome of the pass (only a pass held by the event FIFO writes nothing, and it waits for the error log and not for an MSHR), and the operation that left the way over is replayed at once. If that operation waits behind an older queued operation of its line that in turn waits for the held MSHR to retire, the backstop of the replay queue wakes the older one, whose own lookup rebuilds the way. That case stays on the backstop, because taking it off would need a new wake event from ``kn_mshr`` into the replay queue of ``kn_tagpipe``, or a repair operation that the MSHR injects like its fill-error invalidation, and neither is a small change.

A hold is released only by the repair write of the allocation that it holds. ``kn_mshr_cam`` registers the ways that a T2 lookup names and matches them against the entries of the set in T3, where the match blocks retirement and sets the hold. While the lookup itself is in T2, every entry of its set is kept from retiring if the lookup names any pending way. A write releases the hold together with the namings of the passes behind it, because a pass whose T3 takes the T4 write of the pass ahead writes nothing itself, and its naming would otherwise hold the entry for good. The entry can therefore retire while a younger record of it is still in T3. It is free from the next cycle, when that record is in T4, and the only operation that can allocate it in that cycle is the record's own. For example, when a hit on the held line and a miss of another line of the set look the set up in cycles c and c + 1, the first write releases the entry in cycle c + 2 and the entry retires, and the miss allocates it again in its T4 in cycle c + 3 while carrying the record of the earlier allocation. A release in the cycle of an allocation of its entry is dropped, so that write leaves the new allocation alone. Registering the named ways also keeps the per-entry way select off the named-way input, whose fan-out to the 64 entries would otherwise lie on the path to the repair record. ``kn_mshr_chk`` counts the allocations of every entry, follows the allocation of each record to T4, and asserts at every release that the record's allocation is still the entry's own.

The tag of a pending way can still be lost. When it turns uncorrectable and no lookup of its set runs before its MSHR retires, the way is no longer pending at the next lookup, which invalidates it with any merged writes. Closing this would need a tag check at every fill or retirement, and each of them would take a pick slot.

Error events go from each slice to ``kn_csr`` over one valid and ready port. ``kn_data`` and ``kn_tagpipe`` each hold their events in a 4-entry FIFO, because neither can stall, and an arbiter in ``kn_slice`` passes one event at a time from them and from ``kn_mem``. The tag pipe pushes one record per lookup with errors (the failing ways as masks) in T4 and sends one event per way. T3 replays a lookup with errors when its record would not find a free entry, counting the record pushed from T4, and such a lookup leaves no correction and no invalidation behind, so it finds the same errors when it returns. The FIFO is therefore never full at a push, which the checker asserts. A pass that leaves a way for later records only the way it repairs or invalidates among the uncorrectable ones, and the others are recorded by the pass that repairs or invalidates them. A fill-error invalidation never replays, so it checks only its own way, which it rewrites anyway, and leaves the errors of the other ways to the next lookup of the set. A data read that can report an error issues to its bank only while the event FIFO has an entry kept for it, so that FIFO is never full at a push either. A data event carries set, way, granule and the line address. Its granule is the lowest one with an error of the event's kind, so an uncorrectable event names the lowest uncorrectable granule even when a lower granule has a single-bit error. The line address comes with the operation from T5 and is the line that the way holds when its row is read. For a hit, a read-modify-write or a write-around that is the request's own line, for a victim or clean read it is the victim's line (the same line the memory write gets), and for a scrub or ECC correction, which name only set and way, T5 builds it from the way's tag and the set. The low bits of a line address are its set, so the record takes them from the operation's set, and the bank queues and the stages after them hold only the tag bits.

ECC injection is done at the RAM write ports of the slice named in ECC_INJECT. The mask of bits to flip is XORed into the codeword of the next data-row write (in the chosen granule) or the next tag entry write (in the lowest way written), and the slice tells ``kn_csr`` to clear ARM. ``kn_csr`` holds the request until it has seen that pulse, so the tag pipe and ``kn_data`` arm only on a request they have not yet served and one arming flips exactly one write. A request that falls before its flip is dropped by both. ``kn_csr`` relies on this when a write to ECC_INJECT arrives while ARM reads 1, because it withdraws the armed request for four cycles before the new value takes effect, and the old flip must not land after that. In a data row, bits 0 to 511 are the data (granule g at bits 64g to 64g + 63) and bit 512 + 8g + j is check bit j of granule g. ``kn_csr`` maps the register's GRANULE and bit position onto this numbering, so positions 0 to 63 are data bits of the granule and 64 to 71 its check bits.

Replacement and partitions
==========================

The request policy table is in the interface specification. ``kn_repl`` keeps 2-bit RRIP. The candidates for a victim are the ways in the partition's mask that are powered and not pending. An invalid candidate is taken first, and otherwise the lowest candidate with the highest RRPV, aging only the candidates. Every read or write hit sets RRPV to 0 unless it carries the no-allocate hint, and allocations insert at the RRPV of the allocation hint.

Each slice holds a copy of the 64-entry partition table. ``kn_repl`` keeps the way mask and capacity quota in a small 1R1W RAM, addressed at the pick like the tag RAMs and read out in T1, and every stash quota in flops beside its stash occupancy counter (see Stashing). ``kn_regulator`` keeps the regulator rate, burst and enable. ``kn_csr`` broadcasts a table write to every slice in the cycle in which PREADY is high, after one wait state. ``kn_repl`` takes every broadcast in that cycle, and ``kn_regulator`` only those of a PART_REGULATOR write.

The hit and miss counts of a partition share a 96-bit row of a 64-entry RAM. The row of the operation in T4 is read in T4 and written back incremented in T5, and a second copy of the RAM, written alongside, answers the status bus. A read returns the old row when that row is written in the same cycle, so the last write is kept and forwarded to the next update and to a status answer for its partition. A status read therefore sees every count committed before the request. Both copies are written to zero, one row per cycle, in the first 64 cycles after reset, within the tag initialization. The occupancy and stash occupancy counters stay in flops. One operation can change three partitions at once (its own allocation, its victim and a way lost to a tag error), so a RAM version needs three single-writer parts per counter, each read twice per cycle. At 64 x 16 bits each part stays below the macro size and would be built from flops anyway, with more cells than the 64 counters. The memory-byte counters are in ``kn_mem``.

Quota enforcement needs one more rule. A partition at its quota may only replace its own lines, and replacing one with another does not lower its occupancy, so a lowered quota or a moved mask could leave a partition stuck with lines it can never shed. We therefore let a miss of a partition that is above its quota, or at its quota with none of its lines among the candidates but some in other ways of the set, evict one of its own lines in the set and then be served without allocation. The lowest own line outside the mask goes first, then the lowest inside it, with no aging. A write or atomic served without allocation in that case evicts only a clean own line, because an operation allocates at most one memory write and its write-around already takes it. Occupancy falls by one on each such miss until it reaches the quota.

Stashing
========

``kn_stash`` decides in T2 whether a write is a stash and may allocate (a full line without fetch, a partial line with fetch-merge). The stash quota is applied in T3, because the partition that a stash charges is known only after the hit compare. A stash miss that allocates charges its own partition, and a stash hit charges the partition recorded in the line, which keeps the line. The stash bit is kept in the tag entry, set when a stash writes the line while the charged partition is below its stash quota, and cleared by the first read hit from a core port. A stash to a pending line becomes a secondary like any write and sets no stash bit.

A hit can charge any of the 64 partitions, so we cannot read one quota from the partition RAM at the pick. ``kn_repl`` instead keeps the 64 stash quotas in flops. In T3 it subtracts each partition's stash occupancy from its stash quota, both straight from flops, and flags every partition whose difference (the headroom) is at most the net stash step of the commit in T4 (+1 to -2), which needs only the sign bit and a zero test of the upper bits. ``kn_tp_decide`` selects the flag of each way's partition and takes the hit way's flag for a stash hit and the flag of the request's partition for a stash miss. The partition of a way comes from the registered T3 and T4 entries through the same select as in ``kn_tp_correct``, so the 64:1 selects run beside the hit compare and do not load the corrected entries that the victim choice reads. Every older commit is counted, the one in T4 included, and so are its decrements. For example, partition 2 has a stash quota of 3 and three stashed lines. A core read hit that clears one of their bits is in T4 while a stash hit on a clean line of partition 2 is in T3. The headroom is 0 and the step of the read is -1, so the stash sets its bit. A second such stash right behind it sees a headroom of 1 and the step +1 of the first, and leaves its bit clear.

The stash quota that applies is the one held when the stash is in T3. A table write therefore takes effect for stashes that reach T3 in the cycle after it, including stashes picked before it. Lowering a stash quota clears no stash bit, and the headroom stays negative until stash lines leave or are read by a core port.

Atomics and exclusives
======================

``kn_atomic`` holds the ALU and the exclusive monitors. The ALU does add, swap, compare-and-swap, signed and unsigned minimum and maximum, and, or and xor on 32-bit and 64-bit operands. It sits in the RMW path of ``kn_data`` for hits and in the fill merge for misses, and the old value is returned on the acknowledge lane. The opcode encoding is specified in the interface document.

The 64 monitors of a slice are a small CAM keyed by port and AXI ID holding a line address each. An exclusive read sets the monitor of its pair (replacing the least recently set one when all are in use), and every performed write, atomic or stash clears all monitors on its line. The update of T4 is forwarded into the T3 check, so two exclusive writes to one line on consecutive cycles cannot both succeed. The monitors are compared once per operation, in T2, where every entry's line and pair give one 64-bit line vector and one 64-bit pair vector. The T2 lookup and both vectors are registered inside ``kn_atomic``, so that the retirement inputs, which a deferred update compares in T2 (see below), end at a flop of the unit and never cross it in one cycle. The vectors travel with the operation to T4, and in T3 and T4 the entry that the update of the cycle before took is corrected from a compare of the update's own line and pair, made a cycle ahead. T4 then finds the entries on its line and the entry of its pair from the vectors and the current valid bits, without a second CAM search.

An update that depends on a fill is made only when the fill is good. A hit, a full-line write that allocates and a write-around update the monitors in T4. An exclusive read that misses, and a write, atomic or stash that allocates with a fetch or joins an MSHR, leave a note with the MSHR instead: a set flag with the pair and a clear flag, all in flops. The fill merge reports the fill result by MSHR index, and when a good entry retires the set and then the clear are made in the T4 slot two cycles later. In the retirement cycle the deferred update takes the T2 compares, with the retiring line and the noted pair, and follows the pipe to T4. The operation that was in T2 in that cycle reaches T3 without a monitor lookup, so T3 replays it if it would update a monitor or is an exclusive write, and its T4 slot is the deferred update's. The deferred update in the T4 slot is applied to the T2 lookup like any other update there, so an operation whose T2 lookup fell in the cycle of the update sees it. An exclusive read or write that finds its line pending replays until the MSHR retires, so it is checked and applied only after every update that the fill decides. A write merged into a fill that fails therefore clears nothing, and an exclusive read whose fill fails sets nothing.

A deferred set also holds its pair. The set flag of an MSHR stays pending until the entry retires, whatever the fill outcome, and T2 compares the pair of an operation with the pairs of all pending sets. T3 corrects this with the sets recorded by the allocations now in T4 and T5. An exclusive read or write of a pair with a pending set replays until a retirement, and looks again. Without this, an exclusive read of line X that misses followed by one of line Z that hits would set Z in T4 and then have X's fill set the pair's monitor back to X, although the last exclusive read of the pair was of Z. The checker asserts that the monitor sets of a pair come in the order of the commits of their requests, and that an exclusive write is performed exactly when its pair holds a monitor on its line.

Maintenance
===========

``kn_maint`` turns a command into tag-pipeline operations, one way per operation, so maintenance is ordered against traffic like any request. A range of fewer lines than a slice holds is walked by address. Exactly one line of each aligned group of ``NUM_SLICES`` lines hashes to the slice, so the slice tests one candidate line per group and walks N lines in about N / ``NUM_SLICES`` cycles. A larger range, a partition and all lines are walked by set and way. Such a walk acts only on lines inside the scope of the active command, which the tag pipeline compares with the command held by ``kn_maint``. An operation that meets a pending line or a line with a write-back or tracked write replays. The command completes when every slice has walked its share and every write that was tracked when the command started, or that the command caused, has its B. Without the second condition a clean could complete while a dirty line still sat in the write-back buffer behind memory backpressure. Each slice reports completion as a level that clears when a command starts, and ``kn_csr`` counts rising edges, so a level left high by the previous command is never taken for the current one.

``kn_maint`` runs one job at a time. A power change goes one way at a time, and a command and a power change never overlap. A command started during a power-down flush is queued and runs once the way being flushed is done.

Scrubber
--------

The scrubber in ``kn_maint`` walks the set and way pointer at the programmed interval, skipping pending and powered-down ways. The interval is counted from when a step is presented to ingress. A step is a tag-pipeline operation that checks the set's tags and then reads the data row of its way. It corrects single-bit errors through an ECC-correction RMW and reports everything it finds.

The scrubber and the walker share the one output register of ``kn_maint`` toward ingress. When both have an operation as the register frees, a turn flag gives the register to the walker if the scrubber loaded the last operation, and to the scrubber otherwise, so each gets at least every second internal operation of ``kn_maint``. A fixed priority for the scrubber does not work here. With INTERVAL at most 16 / SLOTS a step is due every time ingress frees the register, and a walk or a power-down flush would never get an operation out. Ingress then picks between ``kn_maint`` and the ECC-correction requests round-robin, so a walk keeps at least one internal pick in four even when both other sources always wait. The checker asserts that a walk operation is never passed over twice in a row.

The other orders among internal sources cannot starve anyone. A command and a power change run as whole jobs, and each waits for at most the job that is running. The rewrite at power-up takes no pick slot. Replays and fill-error invalidations come only from operations picked earlier, so their priority in ingress delays the group but never holds it for good.

Way power-down
--------------

A power-down first removes the way from every allocation in every slice, then cleans and invalidates it set by set, waits for the resulting B responses, and finally deselects its RAMs. A power-up rewrites the way's tags invalid before the way is used again. During the flush the way only leaves the allocation mask, so its lines still hit. The tag pipe counts the way as off from the cycle its tag RAM is deselected, after the flush and its B responses, until one cycle after its rewrite walk has written the last set, and a lookup blanks an off way and reports no error for it. This covers the cycles between the RAMs coming back and the walk starting, in which a lookup would otherwise read the lost contents and report them as tag errors. The extra cycle covers a lookup that reads the last set while the walk writes it, because the tag RAM then returns the old contents. The flush operations are internal operations and take turns with scrub steps like a maintenance walk (see Scrubber). The rewrite at power-up writes one set per cycle from ``kn_tp_array`` and takes no pick slot.

The power-down mask is a register of ``kn_maint``. The data RAMs take it directly, and the tag RAMs take it one cycle later from a register of ``kn_tp_array``. The way-off vector is also a register of ``kn_tp_array``, loaded from the mask and the next state of the walk and cold registers, so it equals the tag RAM gating OR the walk and cold registers in every cycle, and the bound checker asserts this. The way-off vector therefore starts no path in T2. It blanks the error flags already in T1, for the ways that are off in T1 or will be off in T2, and T2 forwards only the T4 tag write into the flags (see the stage table), so the uncorrectable flags reach the repair lookup of ``kn_mshr`` a gate after their flops.

A way thus stays visible to lookups for one cycle after its data RAMs are deselected. We checked that this cycle is harmless. Say ``pwr_down_q`` of way 2 is set in cycle D. The data banks ignore way 2 from D on, while its tag RAM is still on in D and holds what it held in D-1, so a lookup in T2 in D sees way 2 exactly as the lookup in D-1 did. The tag RAM and the way-off register turn off in D+1. No operation that sees way 2 in D can reach its data RAMs:

* the flush has left no valid tag in the way, so nothing hits it and it gives no victim,
* the way has been out of the allocation mask since the power change was requested, so nothing allocates it,
* a scrub step reads a data row only for a valid tag.

An operation reaches the data banks four cycles after its T2, so operations whose T2 fell in D-4 to D-1 already met deselected data RAMs before the way-off vector was registered, and they rest on the same three facts. A tag write that T4 makes to the way in D, such as the correction of an invalid entry by a scrub step, lands in a RAM that is on and about to lose its contents, and the rewrite walk clears it at power-up. From D+1 the tag write enable is masked by the way-off register, and the checker asserts that no tag write reaches a deselected tag RAM. At power-up the tag RAM is on again in the cycle in which ``kn_maint`` raises the init request, two cycles before the first walk write, and the cold register keeps the way off until one cycle after the walk. The power-down tests of the tag pipeline, of ``kn_maint`` and at the top level (``test_power_down_under_traffic``, ``test_power_way_down_up_every_port``, ``test_power_down_dirty_way``) run with this timing.

Register block
==============

``kn_csr`` is the APB4 slave. It holds the registers, the partition table master copy, the error counters and the 8-record error log, and it drives ``irq_o``. Three buses connect it to the slices. The configuration bus broadcasts partition table writes and the maintenance, power, scrub, share and injection settings. The status bus carries one monitor read at a time to the selected slice, and PREADY stays low until the answer returns. The event bus carries error events and completion flags from the slices.

Plain registers answer with no wait state. The master copy of the partition table lives in a 64-entry RAM that is filled with the defaults during the initialization window, and a table write takes one wait state to read, merge and write the entry.

The error log takes slice events in batches. The slices requesting when a batch opens are served one per cycle in slice order before any later request, so the records of one cycle enter the log in slice order and every slice is served within ``NUM_SLICES`` cycles. Each event taken is counted, and its record is dropped with the overflow flag set when the log is full.

Reset and initialization
========================

Control state is reset asynchronously and nothing relies on initial values. After reset each slice writes every tag entry invalid, one set per cycle in all sixteen way RAMs at once (2,048 cycles at the full size, 256 at the layout size), and writes all 64 entries of its partition table copy with the reset values. The partition table is a RAM with no reset, so without this step a slice would start with undefined masks and quotas. The slice returns no request-network credits until both are done, and ``kn_dist`` opens its ready signals one cycle after every slice reports done, so no port accepts a transfer that the logic behind it cannot take. ``kn_csr`` holds APB accesses over the same interval. It takes an access on ``PSEL`` alone, so an access whose setup phase came while the synchronizer still held its reset is decoded in the access phase and held in the same way.

Budgets
=======

Latency
-------

An unloaded read hit, counting from the AR handshake in cycle 0, goes as follows.

.. list-table:: Read hit latency
   :header-rows: 1
   :widths: 14 16 70

   * - cycle
     - unit
     - step
   * - 1
     - dist
     - split, hash, reserve ROB slot, register the flit
   * - 2
     - ingress
     - flit lands in the read FIFO
   * - 3
     - ingress
     - pick, present tag RAM address
   * - 4 to 8
     - tagpipe
     - T1 to T5, bank address registered at the end of T5
   * - 9
     - data
     - bank read
   * - 10
     - data
     - row registered at the bank output
   * - 11
     - data
     - ECC correction, register the response flit
   * - 12
     - dist
     - flit arrives, is granted to its port and lands in the bypass register
   * - 13
     - dist
     - ROB bypass into the R output register, RVALID in cycle 14

This meets the limit of 14 cycles with no margin, so no unit may add a cycle to this path.

Throughput
----------

A hit uses one tag-pipeline slot and one bank access, and the four banks also carry fills and victim reads. A miss uses one tag-pipeline slot, because fills do not enter the pipe. To sustain 0.70 misses per cycle with 64 MSHRs, each entry must be allocated again within 64 / 0.70 = 91 cycles of its previous allocation, including the re-entry of the miss waiting for it. With an 80-cycle memory that leaves 11 cycles for the slice, which is why a waiting miss is woken when the fill arrives. The mshr unit test (``test_mshr_mem[test_reuse_period]``) measures 90 cycles at full load with an 80-cycle memory (*Knighton-LLC system-level cache*, section "Measured results", which names the make target and commit). With every victim dirty at 0.50 misses per cycle, about 0.50 x 90 = 45 writes wait for their B, within the 64-entry tracking table, while each write-back data entry is held for only a few cycles.

For the 2:1 hit mix, a partial write costs two bank accesses, so the four banks see about (2/3 x 1 + 1/3 x 2) / 4 = 0.33 accesses per bank per cycle at one operation per cycle, leaving room for fills.

RAMs
----

.. list-table:: RAMs (per slice unless noted)
   :header-rows: 1
   :widths: 30 45 25

   * - RAM
     - shape
     - type
   * - tag way
     - 16 x (2,048 x 60), layout 16 x (256 x 63)
     - 1R1W
   * - RRIP
     - 2,048 x 32
     - 1R1W
   * - data bank
     - 4 x (8,192 x 576), layout 4 x (1,024 x 576)
     - 1RW
   * - ROB lines with RRESP (per port)
     - 128 x 514
     - 1R1W
   * - ROB burst descriptors (per port)
     - 128 x 44
     - 1R1W
   * - response buffers (``kn_dist``, per slice)
     - 4 x ports x 521 for read lines, 4 x ports x 72 for acknowledgements
     - 1R1W
   * - WDB
     - 32 x 576
     - 1R1W, written at pick
   * - partition table
     - 64 x 48 in ``kn_repl``, 64 x 24 (rate and burst) in ``kn_regulator``
     - 1R1W
   * - hit and miss counts
     - 2 x (64 x 96)
     - 1R1W
   * - write-back data, MSHR secondaries
     - chosen by the designers
     - RAM wrapper where one writer per cycle is enough

Every RAM sits behind ``kn_ram_1rw`` or ``kn_ram_1r1w``. The simulation build uses behavioral models, and the ASAP7 build tiles the platform's fakeram (1RW, no write mask) and fakeregfile (1R1W) macros. The layout build is about 2 x 150,000 cells plus macros, more than one layout run can handle, so ``make pnr`` lays it out unit by unit from one config and SDC with each unit kept under about 40,000 cells. Full-size synthesis keeps the hierarchy so that ``kn_slice`` is synthesized once. Yosys needs more memory than the build machine has to elaborate the full-size top flat, so the elaboration check reads the whole design flattened at the layout size, and at the full size reads ``kn_slice`` once on its own and ``kn_top`` with the sixteen slices as black boxes.
