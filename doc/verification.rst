===============================
Knighton-LLC verification plan
===============================

The block is verified at the top level by a cocotb testbench that drives every request port, plays every memory, programs the registers and checks every response against a transaction-level reference model. The model and the tests are written from *Knighton-LLC interface* and the register header alone. Where they disagree with the design, the specification decides which one is fixed.

Testbench
=========

``dv/top/kn_tb_top.sv`` instantiates ``kn_top`` with its four parameters and breaks the packed port arrays out into flat signals: ``s0_axi_awvalid`` to ``s9_axi_rlast`` for the request ports, ``m0_axi_awvalid`` to ``m15_axi_rlast`` for the memory ports and ``apb_*`` for the register port. Ports beyond ``NUM_PORTS`` or ``NUM_SLICES`` are tied off. The wrapper also gives one handshake vector per channel (``mon_s_ar_fire`` and so on), so the monitor reads one signal per channel and cycle.

The Python side lives in ``dv/top``:

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - file
     - contents
   * - ``env.py``
     - ``KnTb``: clock, reset, bus models, the bus monitor that feeds the model, the watchdog and the end-of-test checks
   * - ``ports.py``
     - request-port driver on cocotbext-axi's AW, W and AR sources, with random RREADY and BREADY
   * - ``memory.py``
     - ``KnMemory``, an ``AxiRam`` with pipelined read and write engines, programmable latency and jitter, random gaps on every channel, held AW or W, and SLVERR or DECERR per line, and ``MemoryPortRecorder``, which records the handshakes of one memory port for the tests that time them
   * - ``regs.py``
     - register access by header name, offsets and fields parsed from ``sw/kn_llc_regs.h``, and the maintenance and way power polls (see Status polls)
   * - ``budget.py``
     - the cycle budgets of those polls
   * - ``coverage.py``
     - cocotb-coverage cover points and the observer that infers the line-level ones from port and memory traffic
   * - ``cover_report.py``
     - merges the cover databases of a run and lists every bin with its hits (see Cover points)
   * - ``ledger_traffic.py``
     - ``LedgerTraffic``, random requests on partitions and sets of their own that the partition ledger follows, with the partition table writes and counter reads of those partitions (see Partition accounting)
   * - ``runner.py``
     - builds ``kn_tb_top`` from ``rtl/kn_cfg_<size>.f``, ``rtl/kn_top.f``, ``rtl/kn_checkers.f`` and the wrapper through ``dv/kn_sim.py``, and at the full size with ``kn_slice`` as a hierarchical block (``kn_slice_hier.vlt``, ``kn_slice_hier_binds.sv``)
   * - ``cocotb_*.py``, ``test_*.py``
     - cocotb tests and the pytest functions that run them

Request ports are driven with cocotbext-axi's channel sources rather than its ``AxiMaster``, because ``AxiMaster`` builds its own bursts from a byte range: it cannot send sparse strobes, and it places WRAP data on the wrong lanes when the wrap block is smaller than the bus. ``smoke_axi_master`` runs the stock ``AxiMaster`` on every port for INCR traffic, so the block is also seen working with it. The memories are ``AxiRam`` objects whose read and write engines are replaced, on the same channel objects and backing store, by engines that accept every address at once and answer each one when its latency has passed. A read latency of 80 means the R handshake can happen 80 edges after the AR handshake, and the miss tests check that the memory answered in exactly that time. Lines that were never written hold a pattern made from the seed and the line address, so a read of untouched memory is checked too.

Every test builds with assertions on and from random initial state (``--x-assign unique --x-initial unique`` and ``+verilator+rand+reset+2``), runs on a fixed seed, and starts with a reset followed by the ``NUM_SETS`` + 64 cycles of initialization. The bound checkers start at the first clock edge inside a reset (``kn_chk_reset``), so they never check the random state from before it. Most tests run on the layout build (2 ports, 2 slices, 256 sets), and the tests that need many ports run on the full size.

What every test checks
----------------------

The monitor samples every handshake at the clock edge and reports it to the model with its cycle number, so every response is checked as it arrives:

* every R beat and B response belongs to the oldest outstanding request of its ID on its port, beats of different bursts never interleave, RLAST closes each burst at its length, and a B never comes before the last W of its burst,
* RRESP, BRESP and BUSER are among the responses the specification allows for that request,
* every R beat carries the whole line of its address, and each byte is a value the line could hold (see Free ordering),
* no W beat is accepted before its AW,
* every memory request is a single-beat, line-aligned INCR of 64 bytes to a line of its own slice, with IDs and lines unique among the port's outstanding transactions,
* the watchdog fails the test when requests are outstanding and no handshake happens for 4,000 cycles (20,000 in the long runs), unless a maintenance command or way power change is running within its budget (see Status polls).

A completed register access counts as progress for the watchdog only while no request is outstanding at the request ports, and a read of STATUS never counts. Otherwise a test that keeps polling STATUS, or keeps reading monitors beside a lost response, would hold the watchdog off for ever.

Status polls
------------

Every wait for a maintenance command (STATUS.MAINT_BUSY) or a way power change (STATUS.POWER_BUSY) has a cycle budget taken from *Knighton-LLC interface*, and ``Regs`` checks it on every STATUS read. A read that still finds the bit set after the budget has run out fails the test with the name of the poll, the command or power change, its start cycle and its budget. For example, a clean of all lines that hangs ends with ``maintenance wait: STATUS.MAINT_BUSY still 1 at cycle ... for maintenance clean of all lines started at cycle ..., past its budget of ... cycles``. The watchdog honours the same budget, so it neither fires during a long walk nor lets a hung one run on.

The budget is counted from the write that starts the work and is twice the time the rules allow:

* A walk is one internal operation per way of the slice (``NUM_SETS`` x 16) for the partition and all scopes, at most MAINT_SIZE.LINES operations for a range, and ``NUM_SETS`` operations for each way that a WAY_POWER write changes.
* A slice picks at most SLOTS internal operations in 16 cycles (INTERNAL_SHARE), and an enabled scrubber takes 16 / INTERVAL of them (at least 1), so each operation is given 16 / (SLOTS - scrub slots) cycles, or the time the memory takes for one write at its stall rate if that is longer. The walk keeps at least one pick in 16 cycles, and at SLOTS 1 one in 32, because it takes turns with the scrubber for the one slot.
* The work then waits for its last memory writes, and lines with a fill or a write in flight wait for the memory first, so two memory round trips (the longest programmed latency plus jitter) are added, and 600 cycles for the longest time a test holds a memory channel.
* A command started while a power change runs waits for the way being changed, so its budget gets one more way. The power change is held up by the command, so its budget grows by the command's budget, and a power change written during a command waits for the rest of the command's budget.
* A lower INTERNAL_SHARE, or a scrubber turned on, while work runs stretches the rest of its budget by the same ratio.
* 200 cycles are added for the STATUS reads themselves.

For example, a clean of all lines at the layout size with INTERNAL_SHARE 4, no scrubber and memory latencies of 40 cycles gets 2 x (4,096 x 4 + 2 x 40 + 600) + 200 = 34,328 cycles. The ``cocotb_allfeature`` run logs every command and power change with the cycles it took against its budget (``build/all_features/steps_seed<seed>.json``). With a budget of 100 cycles, in a copy of the testbench only, ``test_maint_walk_internal_share`` and ``test_power_down_under_traffic`` fail at the first STATUS read after the budget ran out, well before the watchdog, for example with ``maintenance wait: STATUS.MAINT_BUSY still 1 at cycle 864 for maintenance clean of all lines started at cycle 762, past its budget of 100 cycles``.

At the end the test waits until every request is answered, sets INTERNAL_SHARE to 16, starts a clean of all lines through MAINT_CMD, waits for it, and compares every line that the memories hold with the model. Bytes of granules with an uncorrectable error are left out, as the specification says. A memory line that no request wrote must still hold its pattern. The clean reads STATUS every 256 cycles through the same budgeted wait. The share is raised because this flush is no test of it, and at the full size a walk at the reset value would take at least 131,072 cycles. ``test_maint_walk_internal_share`` checks the share itself. ``KN_TB_FINAL_CLEAN=touched`` cleans by range only the lines that the model saw a request touch, when those ranges cost less than the walk of all ways. It is meant for quick local runs, because a fault that leaves a line under a wrong address is seen only after a clean of all lines, so CI and ``make test-full`` keep the clean of all lines. ``KN_TB_CLEAN_ALL=0`` leaves the clean and the compare out for builds without maintenance commands. The test then logs that the compare did not run and records ``not run`` in ``build/<test>/checks_seed<seed>.json``.

Test inputs
-----------

The inputs that the tests read are kept apart from the code in ``dv/tests/cases``, one TOML file per test module or theme: the seeds of the random tests, the sizes and parameters that the unit tests run at, the tables of burst shapes, strobes, offsets and bit flips of the directed tests, the WAY_POWER sequences, and the pools that the all-feature test draws from. The tests read them with the standard ``tomllib`` through ``dv/kn_cases.py``, so a missing file or key fails the test. ``dv/tests/fixtures`` is for inputs taken from outside the project, and there are none.

A test that runs one stimulus per parameter set has the seed of each set written out. Values that the design or the specification fixes, such as widths, the 64 MSHRs or the replay backstop of 1,024 cycles, stay in the test code.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - file
     - contents
   * - ``top_seed.toml``
     - the seed of every top-level test that does not name its own
   * - ``top_allfeature.toml``
     - seeds, operations and phases of both sizes of the all-feature test and of its case with the ledger traffic, the partitions, sets and entry pools of that traffic, its WAY_POWER sequence, the shapes that the ports answer themselves, the order of the ECC steps, and the pools of hints, partition settings, regulator settings, INTERNAL_SHARE slots, backpressure, memory latencies and scrub intervals
   * - ``top_random.toml``
     - seeds and burst counts of the random tests, and the ledger traffic of ``test_random_ledger_layout``
   * - ``top_bursts.toml``
     - the strobes and the port-error shapes of the burst tests
   * - ``top_power.toml``
     - the WAY_POWER sequences of the directed power tests
   * - ``top_perf.toml``
     - slice, sets, tags, memory latencies, hold time and miss counts of the two in-flight measurements
   * - ``top_replay.toml``
     - the seed, memory latency and reads of the replay backstop test at the ports
   * - ``top_corner.toml``
     - the meeting window and the W offsets of the read of an evicted line during its write-back
   * - ``top_ecc_repair.toml``
     - the tag bit pairs flipped in the pending ways
   * - ``top_review3.toml``
     - the gaps between the two exclusive reads of the miss-then-hit case
   * - ``top_stash.toml``
     - the two partitions, stash quotas, lines and spacing of the stash test on another partition's lines
   * - ``top_internal_share.toml``
     - the scrubber intervals and INTERNAL_SHARE slots of the walks beside the scrubber, the range, the dirty lines of the clean of all lines, and the WAY_POWER masks and set of the power change
   * - ``top_tag_lost_way.toml``
     - slice, set, tags, partitions, flipped codeword bits and the tag write that takes the flip, for each case of a way lost to a double-bit tag error
   * - ``unit_common.toml``
     - parameter tables of the shared primitives and the seed of each random test by build name
   * - ``unit_csr.toml``
     - the two sizes of ``kn_csr`` and the seed of each test
   * - ``unit_dist.toml``
     - sizes, burst counts and seeds of the ``kn_dist`` runs
   * - ``unit_tagpipe.toml``
     - sets, the seed of every tag-pipeline and replay-queue test, the tag bit flips and the set of the pending-way tests, and the filler picks and older entries of the replay-queue tests
   * - ``unit_data.toml``, ``unit_ingress.toml``, ``unit_maint.toml``, ``unit_mshr_mem.toml``
     - sizes, parameter tables and per-test seeds of the other unit tests

Reference model
===============

``dv/model`` is a pure Python package with no simulator dependency, and ``dv/model/test_model.py`` tests it with pytest alone. It takes the handshakes of the request ports (``ar``, ``r``, ``aw``, ``w``, ``b``) with their cycle numbers and raises ``ModelError`` on the first response that no allowed order explains.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - module
     - contents
   * - ``config.py``
     - configurations, the slice hash, set and tag, and helpers that find lines of one set of one slice
   * - ``axi.py``
     - AxUSER fields, beat addresses of INCR and WRAP bursts, the split into line requests (one per run of beats in one line), and the requests answered at the port
   * - ``store.py``
     - the byte memory with its allowed values under free ordering
   * - ``llc.py``
     - per-port and per-ID response order, responses, ECC outcomes, memory errors and the atomic results
   * - ``exclusive.py``
     - the exclusive monitors of every slice as timed events
   * - ``atomic.py``
     - the atomic ALU
   * - ``quota.py``
     - partition accounting checks on monitor samples
   * - ``ledger.py``
     - ``PartitionLedger``, the lines, ways, partitions and stash bits of the traffic it follows, with the exact counters they give, and ``LedgerBranches``, every ledger state that requests in flight across a partition table write can leave
   * - ``memport.py``
     - the rules of the memory ports

Allocation and replacement only change timing, so the model keeps no tags and its read data never depends on them. The one thing it tracks about the cache is whether a line could be in it. A line that no allocating request has touched since reset is certainly missing, so a memory read error on it must reach the requester. Once some request could have allocated it, both the hit and the error are allowed. A plain write is the exception. When its set has no allocation candidate or its partition is held at its quota, it is written around to memory and answered OKAY, and without tags the model cannot tell when that happens. So a write to a failing line may get OKAY (and is then performed) or the fill's error (and is dropped). An atomic served without allocation still fetches, so it gets the error.

Free ordering
-------------

Requests of different ports, and of different IDs of one port, are not ordered against each other while they overlap in time, so the model checks reads against the set of values each byte may hold. Each write line request becomes a record with its issue time (AW handshake) and its completion time (B handshake). A read line request issued at cycle ``i`` whose beat is sampled at cycle ``s`` may return the byte of a write ``w`` when both of these hold:

* ``w`` was issued no later than ``s``, so it could be ordered before the read,
* no other performed write ``x`` to that byte lies certainly between ``w`` and the read, where "certainly" means that ``x`` took effect before ``i`` and is certainly after ``w``.

A write ``x`` took effect before ``i`` when its B came before ``i``, or when an earlier read already returned its value. ``x`` is certainly after ``w`` when ``x`` was issued after ``w`` took effect, when both come from one port (one port's writes to a line take effect in AW order, whatever their IDs), or when a read saw ``x`` while ``w`` was already certainly in place. The value memory had before any write counts as a write that took effect at the start.

For example, two ports write 0x11 and 0x22 to one byte and their B responses come back before a read is issued. Either value may come back. Once a read has returned 0x22, every later read must return 0x22 too, because the read has shown that 0x22 was written last.

Three more rules make the check sharper. Each line request is applied as one step, so a read that shows one byte that only write ``w`` explains must not show, in another byte of ``w``, a value that only writes certainly older than ``w`` explain. All beats of one read line request carry the same line. A write whose value is not known yet (an atomic or an exclusive write before its B, whose outcome decides what is stored) defers the check of every read that could see it until its B arrives, and the end of the test fails if any check still waits. Writes that may be lost in memory, because memory answered an error, never count as certainly in place, so every value ever written to that line stays allowed. So does the content that memory held when its errors on the line began, because a refused write-back leaves it there for the next miss, even when the writes it held had already been dropped as overwritten.

Records that no later read can see are dropped as the run goes on, which keeps long runs fast. A record is dropped only when every byte of it is overwritten by writes that completed after it did and before the oldest outstanding read was issued, so dropping never makes the check stricter.

Outcomes
--------

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - case
     - model
   * - FIXED, more than 4 beats, AxSIZE 7, WRAP of 3 beats, unaligned WRAP
     - SLVERR on ARLEN+1 beats with zero data; SLVERR B, nothing written
   * - malformed atomic
     - SLVERR, BUSER 0, nothing written
   * - atomic
     - the old value in BUSER is checked like a read sample at the B; the new value is the ALU result of that old value and becomes a write
   * - exclusive read in one line
     - EXOKAY on every beat; sets the monitor of (port, ARID) in the line's slice. Exclusive reads of one (port, ARID) take effect in AR order, because reads of one ID are ordered, so the later one holds the monitor once both have returned
   * - exclusive read whose fill fails
     - the memory's response; no monitor is set. After any other error response the monitor may or may not be set
   * - exclusive write
     - EXOKAY and written, or OKAY and not written; the monitor history decides which outcomes are allowed, and an outcome that depends on the order of overlapping requests allows both
   * - exclusive access across two lines
     - OKAY, no monitor, nothing written
   * - double-bit data error in a line
     - SLVERR on every beat of that line; a partial write into the granule gets SLVERR and stores its bytes; a write covering the granule heals it; an atomic on it gets SLVERR
   * - single-bit data error
     - no visible effect; counted
   * - memory read error on a line
     - the memory's response for reads, atomics and fetching partial writes of a line that is certainly missing; the writes are dropped; either outcome once the line could be cached
   * - memory write error on a line
     - OKAY at the port; every value ever written to the line stays allowed, and so does the memory's content when the errors began
   * - double-bit tag error injected in a set (``inject_tag_error``)
     - any lookup of the set may get SLVERR, and a write or atomic that gets it is not performed and clears no monitor. The test then names the line that was lost with its way
   * - reset
     - every transaction in flight is abandoned and the model restarts from the memories' content
   * - invalidation and eviction of an uncorrectable granule
     - the affected bytes restart from the memories' content

Partition accounting
--------------------

``QuotaChecker`` checks monitor samples. Occupancy never exceeds the capacity quota, except after the quota is lowered, when it may never grow while it is above the quota. Occupancy of a partition in a slice is at most the number of distinct lines that its requests could have allocated there. After traffic stops, MON_HITS plus MON_MISSES equals the line requests of the partition that the model counted, and the memory byte counter of a slice that only one partition used equals 64 times the handshakes on its memory port.

Stash occupancy follows the same ceiling against the stash quota, and it never exceeds occupancy. The ceiling holds whichever partition sent the stash, because a stash sets a line's stash bit only while the stash occupancy of the partition that owns the line after the stash is below that partition's stash quota. On a miss that allocates this is the stash's own partition. On a hit it is the partition recorded in the line, which keeps its partition and way, so a stash of partition A onto a line of partition B is checked against B's stash quota and raises B's stash occupancy. A stash hit on a line whose stash bit is already set changes no counter.

Where a test needs the counters exactly, it attaches a ``PartitionLedger`` to the model, which then gets every line request as the monitor reports it. The ledger applies the requests in that order, so the test keeps requests that can meet on a line or a quota apart in time or on one port. It allocates as section "Victims" of *Knighton-LLC interface* says, as long as that needs no RRIP state, and raises ``LedgerLimit`` when a miss would have to choose a victim among two or more valid candidates by their RRPVs, or when a request meets an exclusive monitor, a memory error or an uncorrectable error. For every slice and partition it then gives occupancy, stash occupancy, hits and misses. A test that loses a way to a double-bit tag error tells the ledger which way of which set went (``tag_lost``). The line that the way really held leaves the occupancy of its own partition, and its stash occupancy only if it was stashed, whatever the corrupt codeword says, and a way that held no line changes nothing.

The random and all-feature tests follow the ledger under traffic with ``LedgerTraffic``. Partitions 6 to 9, which no other request of these tests carries, get way masks, capacity quotas and stash quotas drawn from their case table, and their requests go to ten sets of every slice that no other step of the test reaches, two lines per set. Core and I/O reads, core writes, I/O writes, stashes and 64-bit atomic adds, full and partial, with every hint and any of the four partitions, run from every port, up to four at a time. A stash of one partition therefore often lands on a line that another partition owns. Two requests in flight together never share a set, nor the counters of a partition in a slice (their own partition and every partition that owns a line of their set), so the order in which a slice applies them changes no counter, and each is applied to the ledger when its response arrives. With two lines per set a miss never chooses among valid candidates by RRPV. A miss that fetches keeps its line pending until the fill is written, a little after its response, and a pending way is no victim candidate. *Knighton-LLC interface* leaves the victim choice in a set free while a line filled in it may still be pending, so the next request to a set waits 64 cycles after the last response in it.

The entries of these partitions are rewritten under traffic. A request in flight while its entry is written may be decided with the old or the new one (*Knighton-LLC interface*, sections "Partition table" and "Stashing"). ``LedgerBranches`` therefore applies it once with every entry that was current at some cycle between its AR or AW handshake and its response, for its own partition and for the partition that owns its line, and keeps every state that results, merging equal ones. After each such write, once none of the ledger's requests is in flight, the test reads MON_OCCUPANCY, MON_STASH_OCCUPANCY, MON_HITS and MON_MISSES of the four partitions in every slice, keeps the states that give those values and fails when none does. Only the ledger's own requests change these counters, so the read is exact while the rest of the traffic runs. The same samples go through the capacity and stash ceilings of ``QuotaChecker``. A maintenance command or way power change first waits until none of the ledger's requests is in flight, and those requests then wait until it has completed. The ledger drops or cleans the lines in the command's scope, or drops the lines of the ways powered down. A reset restarts the ledger from the reset entries. Under the key ``ledger`` the random test writes to its ``checks_seed<seed>.json``, and the all-feature test to its ``steps_seed<N>.json``, the number of requests, table writes, counter reads and requests that forked the ledger, and how often each victim and stash rule decided an outcome.

Tests
=====

Every test is a pytest function. ``python3 -m pytest --collect-only -q`` at the top of the repository, with its ``pytest.ini``, collects 462 tests under ``dv/``, and ``-m full`` selects the 11 full-size ones among them. A top-level test runs the cocotb test of the same name without ``test_`` on ``kn_tb_top``. A unit test runs the cocotb test named in its brackets on the unit's own testbench, and a parameter in the brackets names the size or case it runs at. The netlist test in ``syn/gls_top.py`` lies outside the folders that pytest collects.

.. list-table::
   :header-rows: 1
   :widths: 24 18 10 24 24

   * - kind
     - folder
     - tests
     - size
     - run by
   * - reference model self-tests
     - ``dv/model``
     - 151
     - no simulator
     - ``make test`` (CI)
   * - unit tests
     - ``dv/unit``
     - 194
     - the unit sizes listed below
     - ``make test`` (CI)
   * - top-level tests
     - ``dv/top``
     - 106
     - layout
     - ``make test`` (CI)
   * - top-level tests marked ``full``
     - ``dv/top``
     - 11
     - full
     - ``make test-full``
   * - netlist smoke test
     - ``syn/gls_top.py``
     - 1
     - layout-size ``kn_top`` netlist
     - ``make gls-top``

``make test`` runs ``pytest -m "not full" dv``. There is no ``make test-long``. The long random runs (``test_random_long_layout`` and the all-feature tests at the layout size) are part of ``make test``. The results of the last runs are under Status.

Sizes
-----

The top-level tests run on two builds of ``kn_tb_top``. The layout build has 2 request ports (1 core port), 2 slices and 256 sets per slice, and it is what CI runs (``make test`` and ``make coverage``). The full build has 10 request ports (8 core ports), 16 slices and 2,048 sets per slice. Tests marked ``full`` run on it with ``make test-full``, one at a time and outside CI, because its Verilator model alone takes longer to build than the CI budget allows. A full-size test runs the cocotb test of the layout test with the same name and keeps its results in ``build/<test>_full/``.

``python3 -m pytest --collect-only -q`` with the marker of each target selects the top-level tests below, 106 at the layout size (``-m "not full"``, ``make test``) and 11 at the full size (``-m full``, ``make test-full``). The reference model self-tests and the unit tests are all in ``make test`` too, the unit tests at their own sizes (see Unit tests). The ``-full`` cases of ``test_csr`` run ``kn_csr`` alone with the full-size parameters and are not marked ``full``.

.. list-table::
   :header-rows: 1
   :widths: 16 56 28

   * - file
     - layout size, ``make test``
     - full size, ``make test-full``
   * - ``test_allfeature.py``
     - ``test_all_features_layout[11]``, ``test_all_features_layout[12]``, ``test_all_features_layout[13]``, ``test_all_features_full_table_layout``, ``test_all_features_ledger_layout[14]``
     - ``test_all_features_full``
   * - ``test_bursts.py``
     - ``test_bursts[bursts_every_shape]``, ``test_bursts[bursts_strobes]``, ``test_bursts[bursts_same_id_across_slices]``, ``test_bursts[bursts_wrap_split_behind_read]``, ``test_bursts[bursts_port_errors]``
     - ``test_bursts_same_id_across_slices_full``
   * - ``test_corner.py``
     - ``test_read_miss_of_dirty_victim_in_writeback``, ``test_rmw_then_evict``, ``test_read_of_evicted_line_during_w``, ``test_partial_writearound_read``, ``test_fill_error_full_secondaries``, ``test_write_miss_fill_error``, ``test_two_slices_one_port``, ``test_write_back_buffer_full``, ``test_replay_backstop_slow_memory``
     - ``test_two_slices_one_port_full``
   * - ``test_ecc_pending.py``
     - ``test_tag_double_pending_then_read``
     - none
   * - ``test_ecc_repair.py``
     - ``test_tag_double_several_pending_ways``
     - none
   * - ``test_errors.py``
     - ``test_errors[errors_memory_read]``, ``test_errors[errors_memory_write]``, ``test_errors[errors_reset_mid_traffic]``, ``test_errors[errors_reset_during_init]``, ``test_errors_memory_read_logged``, ``test_errors_memory_write_logged``
     - none
   * - ``test_exclusive.py``
     - ``test_exclusive_read_sets_monitor``, ``test_exclusive_read_failed_fill_sets_no_monitor``, ``test_exclusive_cleared_by_performed_access``, ``test_exclusive_failed_write_clears_nothing``, ``test_exclusive_tag_rejected_write_clears_nothing``, ``test_exclusive_write_merged_into_failed_fill_clears_nothing``, ``test_exclusive_least_recently_set_replaced``, ``test_exclusive_pair_in_two_slices``, ``test_power_way_down_up_every_port``
     - none
   * - ``test_features.py``
     - ``test_exclusive_pairs``, ``test_exclusive_race``, ``test_atomics_every_operation``, ``test_atomics_racing_adds``, ``test_atomics_malformed``, ``test_atomics_and_exclusives_racing_range_flush``, ``test_stash_allocation_and_quota``, ``test_stash_to_pending_miss_with_secondaries``, ``test_partition_quota_and_counters``, ``test_quota_back_to_back``, ``test_quota_shrink_mask_move``, ``test_partition_mask_shrunk_under_traffic``, ``test_regulator_isolation``, ``test_partition_isolation``, ``test_partial_write_uncorrectable``, ``test_evicted_uncorrectable_granule``, ``test_uncorrectable_line_logged_address``, ``test_clean_uncorrectable_counted_once``, ``test_tag_double_pending``, ``test_tag_single_hit_way_during_fill``, ``test_ecc_scrubber_corrects``, ``test_clean_with_backpressure``, ``test_maint_invalidate_drops_dirty_lines``, ``test_maint_under_traffic``, ``test_maint_walk_internal_share``, ``test_power_down_under_traffic``, ``test_atomics_reserved_opcodes``, ``test_regulator_throttles_beside_hits``
     - none
   * - ``test_internal_share.py``
     - ``test_walks_beside_scrubber[scrub_interval1_slots1]``, ``test_walks_beside_scrubber[scrub_interval2_slots1]``, ``test_walks_beside_scrubber[scrub_interval1_slots4]``, ``test_walks_beside_scrubber[scrub_interval2_slots4]``
     - none
   * - ``test_perf.py``
     - ``test_read_hits``, ``test_hit_mix_strobed``, ``test_full_line_write_stream``, ``test_miss_stream_clean``, ``test_miss_stream_clean_with_hits``, ``test_miss_stream_dirty``, ``test_hit_latency``, ``test_dirty_evictions_in_flight``, ``test_misses_in_flight``
     - ``test_read_hits_full``, ``test_hit_mix_strobed_full``, ``test_miss_stream_clean_full``, ``test_miss_stream_dirty_full``, ``test_hit_latency_full``
   * - ``test_random.py``
     - ``test_random_hot_lines_layout``, ``test_random_long_layout``, ``test_random_ledger_layout``
     - ``test_random_hot_lines_full``
   * - ``test_regulator.py``
     - ``test_regulator_bound_mask_quota_rewrites``, ``test_regulator_bound_every_window``
     - none
   * - ``test_reset_release.py``
     - ``test_apb_access_at_reset_release[1]``, ``test_apb_access_at_reset_release[2]``, ``test_apb_access_at_reset_release[3]``
     - none
   * - ``test_review3.py``
     - ``test_power_down_dirty_way``, ``test_fill_errors_mshr_full``, ``test_read_hit_behind_locked_bank``, ``test_merge_walk_beside_locked_row``, ``test_exclusive_miss_then_hit_same_id``, ``test_monitor_counts_after_reset``, ``test_exclusive_write_across_retirement``
     - none
   * - ``test_smoke.py``
     - ``test_smoke_every_port_every_slice``, ``test_first_cycle_after_reset``, ``test_smoke_axi_master``, ``test_smoke_registers``, ``test_replay_backstop_after_reset``
     - ``test_smoke_every_port_every_slice_full``, ``test_first_cycle_after_reset_full``
   * - ``test_stash.py``
     - ``test_stash_hit_quota_of_line_partition``
     - none
   * - ``test_tag_lost_way.py``
     - ``test_tag_lost_way[lost_invalid_way]``, ``test_tag_lost_way[lost_valid_line]``, ``test_tag_lost_way[lost_unstashed_line]``, ``test_tag_lost_way[lost_line_partition_bits]``, ``test_tag_lost_way[lost_dirty_line_walk]``, ``test_tag_lost_way[lost_dirty_line_power_down]``
     - none
   * - ``test_walk_scope.py``
     - ``test_invalidate_range_walked_by_way``, ``test_invalidate_partition_beside_other_partition``
     - none

A build reads the ``kn_cfg_pkg`` of its size (``rtl/kn_cfg_layout.f`` or ``rtl/kn_cfg_full.f``) ahead of the design and gives ``kn_tb_top`` the same four parameters. At the full size Verilator compiles ``kn_slice`` once as a hierarchical block (``--hierarchical`` with ``dv/top/kn_slice_hier.vlt``) and runs the sixteen slices through one library, which keeps the generated C++ at about 126 MB (103 MB for the top with ``kn_dist``, 23 MB for the slice) where a flat build generates every slice on its own (about 350 MB). The price is run time, because every change at a slice input calls into the library: the layout smoke test ran four to six times slower as a hierarchical build than as a flat one.

Verilator also applies a bind on ``kn_slice`` to the wrapper that stands for the block in the enclosing model. There ``kn_slice_chk`` samples undriven nets and fails when reset ends, so the full build binds it to ``kn_mshr`` instead (``dv/top/kn_slice_hier_binds.sv``), whose ports carry the same five nets. Every other checker is bound to a unit inside the slice and runs inside the block as usual. The testbench reads only the ports of ``kn_tb_top``, so it does not need to see into the block.

Every full-size test ends with a clean of all lines and a memory compare. The clean walks the 32,768 ways of every slice at about one way per cycle, so even the shortest test simulates more than 35,000 cycles. The results of the last ``make test-full`` are under Status.

Top-level tests
---------------

Every top-level test also makes the checks of every test (see What every test checks), so the last column lists only what the test adds. Layout-size tests run in ``make test``, full-size ones in ``make test-full``. The result column gives the outcome in the ``.ci/run`` of commit 3862769 (see Status).

.. list-table::
   :header-rows: 1
   :widths: 30 9 49 12

   * - test
     - size
     - checks
     - result
   * - ``test_smoke_every_port_every_slice``
     - layout
     - a full-line write and a read-back on the next port for every port and slice pair
     - passed
   * - ``test_smoke_every_port_every_slice_full``
     - full
     - a full-line write and a read-back on the next port for each of the 160 port and slice pairs
     - see Sizes
   * - ``test_first_cycle_after_reset``
     - layout
     - a write, a read and an APB read of ID presented as reset ends: the first AR or AW ready comes within ``NUM_SETS`` + 64 cycles, no memory request is made before it, all three are answered; then a second reset with a write from every port in flight and the same again. After each reset the reset values of PART_WAY_MASK, PART_QUOTA and PART_REGULATOR of partitions 0, 31 and 63 are read, and partition 0's monitors after the first write and read show occupancy 1, stash occupancy 0, one hit and one miss, as the model's two line requests give. That nothing is taken earlier is asserted by ``kn_ingress_chk`` (``a_no_port_pick_before_init``), not by the test.
     - passed
   * - ``test_first_cycle_after_reset_full``
     - full
     - initialization of 2,048 sets within ``NUM_SETS`` + 64 cycles, and writes from all ten ports in flight at the second reset
     - see Sizes
   * - ``test_apb_access_at_reset_release[1]``, ``[2]``, ``[3]``
     - layout
     - ``rst_ni`` is released between two rising edges, a read waits on port 0, and an APB read of ID is driven by hand so that the first, second or third rising edge after the release samples its setup phase. The read must be held and complete one cycle after the AR handshake of port 0, which must come within ``NUM_SETS`` + 64 cycles of the release, with 0x4B4E4C43 and PSLVERR 0. After a reset of its own, a write of MAINT_BASE_LO set up at the same edge must do the same and read back. An access still waiting 300 cycles past the bound counts as lost and is ended by the next reset (``test_reset_release.py``, ``cocotb_reset_release.py``, ``top_reset_release.toml``).
     - passed (3)
   * - ``test_smoke_axi_master``
     - layout
     - the stock ``AxiMaster`` on every port, unaligned INCR writes and reads to every slice, data read back
     - passed
   * - ``test_smoke_registers``
     - layout
     - reset values from the header of ID, VERSION, CONFIG, STATUS.INIT_DONE, three partitions' entries, IRQ_STATUS, IRQ_ENABLE, ERR_CNT_DATA_CORR, ERR_LOG_STATUS and ECC_INJECT, PSLVERR on a write to ID and on reads of a misaligned and an unmapped offset, IRQ_ENABLE written and read back
     - passed
   * - ``test_replay_backstop_after_reset``
     - layout
     - MON_REPLAY_BACKSTOP of every slice reads its reset value 0 with MON_SELECT.PARTITION 0 and 63
     - passed
   * - ``test_bursts[bursts_every_shape]``
     - layout
     - every legal INCR and WRAP shape at every AxSIZE, aligned and unaligned INCR starts, random strobes, written and read back on another port
     - passed
   * - ``test_bursts[bursts_strobes]``
     - layout
     - empty, full, sparse and single-byte strobes, a 4-byte beat with all strobes set, strobes that change by beat
     - passed
   * - ``test_bursts[bursts_same_id_across_slices]``
     - layout
     - one ID streams reads and writes over every slice with memory jitter and some hits, order checked by the model
     - passed
   * - ``test_bursts_same_id_across_slices_full``
     - full
     - the same over 16 slices
     - see Sizes
   * - ``test_bursts[bursts_wrap_split_behind_read]``
     - layout
     - a WRAP burst whose two lines are in two slices behind a same-ID read miss, at spacings 0 to 5, completion order asserted
     - passed
   * - ``test_bursts[bursts_port_errors]``
     - layout
     - FIXED, 5 to 256 beats, AxSIZE 7, WRAP of 3 and 16 beats and an unaligned WRAP: SLVERR on every beat and on the B, beat counts asserted, zero data and no write checked by the model
     - passed
   * - ``test_random_hot_lines_layout``
     - layout
     - 4,500 random bursts of every legal shape and the four hints, partitions 0 to 3, from every port to 24 hot lines, at backpressure 0, 0.3 and 0.6 on every channel with memory jitter
     - passed
   * - ``test_random_hot_lines_full``
     - full
     - 4,500 random bursts from ten ports to hot lines in every slice
     - see Sizes
   * - ``test_random_long_layout``
     - layout
     - 20,000 random bursts in eight phases over 64 hot lines and 24 lines of one set, memory latencies drawn from 10 to 200 cycles and backpressure per phase
     - passed
   * - ``test_random_ledger_layout``
     - layout
     - 400 random bursts of partitions 0 to 3 to hot lines at backpressure 0 and 0.4, beside 240 requests of the ledger traffic of partitions 6 to 9 (see Partition accounting). Every 50 to 250 cycles a way mask, capacity quota or stash quota of one of those partitions is rewritten under traffic and their counters in every slice are compared with the ledger, and again at the end of each level with nothing in flight
     - passed
   * - ``test_errors[errors_memory_read]``
     - layout
     - SLVERR and DECERR fills in every slice: a read miss, a no-allocate read miss, a partial write miss and a group of requesters of one failing fill, and a full-line write that needs no fill, with every response checked by the model
     - passed
   * - ``test_errors[errors_memory_write]``
     - layout
     - memory refuses a partial I/O write-around and the write-back of an evicted dirty line, in two sets: both port writes are answered OKAY
     - passed
   * - ``test_errors[errors_reset_mid_traffic]``
     - layout
     - reset at three points of random traffic with backpressure, then traffic again
     - passed
   * - ``test_errors[errors_reset_during_init]``
     - layout
     - reset while the tags are being initialized, then traffic
     - passed
   * - ``test_errors_memory_read_logged``
     - layout
     - as ``errors_memory_read``, then ERR_CNT_MEM_READ grew by at least the failed fills, IRQ_STATUS.MEM_ERR is set and the last record has kind MEM_READ and a line-aligned address
     - passed
   * - ``test_errors_memory_write_logged``
     - layout
     - a refused write-around and three refused write-backs of a clean: OKAY at the port, ERR_CNT_MEM_WRITE exactly 4, IRQ_STATUS.MEM_ERR set, and exactly four MEM_WRITE records with SLVERR, each with the slice, set and address of its failing line; their order follows the memory's B order and is not checked
     - passed
   * - ``test_read_miss_of_dirty_victim_in_writeback``
     - layout
     - dirty lines evicted while the memory holds AW and W, then read back while their write-backs wait
     - passed
   * - ``test_rmw_then_evict``
     - layout
     - design review case 3: a one-way partition, a partial write hit to a dirty line and then an evicting miss at spacings 0 to 5
     - passed
   * - ``test_read_of_evicted_line_during_w``
     - layout
     - design review case 5: reads of freshly evicted lines with the write-back's W handshake placed -2 to 11 cycles from the read's AR handshake (memory W held), every offset from 3 to 9 required, data checked by the model; a read whose W was accepted at or before its AR reads memory after the B. Offsets up to 4 read memory and 5 or more were forwarded in the CI run
     - passed
   * - ``test_partial_writearound_read``
     - layout
     - design review case 7: two partial I/O write-arounds to one line, then a read inside their 200-cycle write window, for 8 lines
     - passed
   * - ``test_fill_error_full_secondaries``
     - layout
     - design review case 8: 14 requests to a line whose fill fails (SLVERR, then DECERR), each answered with the fill's response
     - passed
   * - ``test_write_miss_fill_error``
     - layout
     - design review case 9: a partial write miss gets SLVERR from its failing fill while its port issues 100 more writes on the same IDs, each answered once and in order
     - passed
   * - ``test_two_slices_one_port``
     - layout
     - design review case 15: one port interleaves 256 misses to one slice with 256 hits to the other
     - passed
   * - ``test_two_slices_one_port_full``
     - full
     - the same with 16 slices in the response network
     - see Sizes
   * - ``test_write_back_buffer_full``
     - layout
     - 40 partial no-allocate write misses to one slice while every memory holds W for 1,500 cycles, so that the write-arounds fill the write-back buffer
     - passed
   * - ``test_replay_backstop_slow_memory``
     - layout
     - twelve reads of one line of slice 1 with a memory read latency of 3,500 cycles, so that three of them wait behind a full secondary list for longer than the replay backstop: MON_REPLAY_BACKSTOP of slice 1 reads at least (3,500 - 100) / (1,024 + 32) = 3 after the reads, that of slice 0 reads 0, and the data is checked by the model
     - passed, slice 1 read 3
   * - ``test_tag_double_pending_then_read``
     - layout
     - a double-bit tag flip, checked as applied, on the pending way of a read miss in every slice, partial writes merged from both ports, every response OKAY, then three reads of the line; in every slice one to four uncorrectable tag events with records of the right slice, set and way, IRQ_STATUS.UNCORR set and no other counter moved
     - passed
   * - ``test_tag_double_several_pending_ways``
     - layout
     - double-bit tag flips on two and then three pending ways of one set, partial writes into the middle line and a read of a further line of the set: every response OKAY, every line read back, ERR_CNT_TAG_UNCORR grown by at least the number of ways
     - passed
   * - ``test_exclusive_read_sets_monitor``
     - layout
     - in every slice, an exclusive read that misses and one that hits: the pair passes with EXOKAY and a second write of the pair gets OKAY
     - passed
   * - ``test_exclusive_read_failed_fill_sets_no_monitor``
     - layout
     - an exclusive read whose fill gets SLVERR or DECERR returns that response, and an exclusive write on its ID then gets OKAY
     - passed
   * - ``test_exclusive_cleared_by_performed_access``
     - layout
     - monitors of two ports and two IDs on one line, then a write, an atomic, a stash, a write-around or a passing exclusive write, on a line that misses and on one that hits: the exclusive writes of the other pairs then fail
     - passed
   * - ``test_exclusive_failed_write_clears_nothing``
     - layout
     - exclusive writes of another port and another ID fail, and the pair that holds the monitor then passes
     - passed
   * - ``test_exclusive_tag_rejected_write_clears_nothing``
     - layout
     - a write rejected with SLVERR for a double-bit tag error in its set, reads that return OKAY once the way with the error is invalidated, and then the pair passes
     - passed
   * - ``test_exclusive_write_merged_into_failed_fill_clears_nothing``
     - layout
     - a monitored line is cleaned out, a read miss of it gets a failing fill and a partial write joins that miss: both get SLVERR and the pair still passes
     - passed
   * - ``test_exclusive_least_recently_set_replaced``
     - layout
     - in every slice, 64 monitors, the first set again, then a 65th: only the least recently set one fails
     - passed
   * - ``test_exclusive_pair_in_two_slices``
     - layout
     - one (port, ID) holds a monitor in every slice and each exclusive write passes, in both orders
     - passed
   * - ``test_power_way_down_up_every_port``
     - layout
     - every port streams reads and writes while WAY_POWER goes through six masks (several ways per write, down and up in one write): POWER_BUSY after each write, POWER_DONE, WAY_POWER read back, the occupancy of each slice within its powered ways, every line read back at the end
     - passed
   * - ``test_exclusive_pairs``
     - layout
     - a pair passes, its second write fails, another port's write clears the monitor, a locked access across two lines gets OKAY, the oldest of 65 monitors is replaced
     - passed
   * - ``test_exclusive_race``
     - layout
     - design review case 4: exclusive writes of two ports to one line at spacings 0 to 5, exactly one EXOKAY
     - passed
   * - ``test_atomics_every_operation``
     - layout
     - every opcode at both operand sizes, INCR and WRAP, CAS that swaps and that does not, all OKAY, and the CAS example of *Knighton-LLC interface* with its BUSER values
     - passed
   * - ``test_atomics_racing_adds``
     - layout
     - 50 ADDs from every port to one doubleword: distinct old values and the final sum
     - passed
   * - ``test_atomics_malformed``
     - layout
     - opcodes 11 and 15, AWLEN 1, FIXED, wrong AWSIZE for ADD and CAS, misaligned, AWLOCK: SLVERR with BUSER 0
     - passed
   * - ``test_atomics_and_exclusives_racing_range_flush``
     - layout
     - 40 rounds of an atomic and an exclusive pair on one line while 12 clean-and-invalidate commands by range run on it
     - passed
   * - ``test_stash_allocation_and_quota``
     - layout
     - a full-line stash reads no memory, a partial stash reads once, stash occupancy 2, a core read hit clears a stash bit, over its stash quota a stash is written around and allocates nothing
     - passed
   * - ``test_stash_to_pending_miss_with_secondaries``
     - layout
     - a full or partial stash joins a pending read miss with five merged writes, then a read of the line
     - passed
   * - ``test_stash_hit_quota_of_line_partition``
     - layout
     - partition A stashes from the I/O port onto lines that the core port wrote for partition B, in both slices: with B one below and at its stash quota, spaced and back to back, on a line already stashed, after a core read hit has cleared a stash bit, with A at its own stash quota of 0 while B has room, A's own stash misses under and at its quota, and B's stash quota lowered below its stash occupancy. After every step MON_OCCUPANCY, MON_STASH_OCCUPANCY, MON_HITS and MON_MISSES of A and B in every slice are compared with the ledger (``test_stash.py``, ``cocotb_stash.py``, ``top_stash.toml``), and every line is read back before the final clean and memory compare
     - passed
   * - ``test_partition_quota_and_counters``
     - layout
     - occupancy sampled under traffic against a quota of 24 and then a lowered quota of 8, MON_HITS and MON_MISSES against the model, MON_MEM_BYTES equal to 64 bytes per memory handshake of the slice
     - passed
   * - ``test_quota_back_to_back``
     - layout
     - design review case 14: four rounds of 64 back-to-back misses of one partition at a quota of 16 from both ports, occupancy at most 16
     - passed
   * - ``test_quota_shrink_mask_move``
     - layout
     - second review case 3: 96 lines of one partition, then quota 32 and a mask moved to ways 12 to 15, and three rounds of misses: occupancy sampled after every miss and at most 32 at the end
     - passed
   * - ``test_partition_mask_shrunk_under_traffic``
     - layout
     - the masks of partitions 0 and 4 shrunk during random traffic, lines left in forbidden ways
     - passed
   * - ``test_regulator_isolation``
     - layout
     - design review case 6: misses of a regulated partition (RATE 16, BURST 8) stay within BURST + RATE x T / 256 + 16 over 4,000 cycles while the other partition is served at least 90% of the hits it offers every other cycle
     - passed
   * - ``test_regulator_throttles_beside_hits``
     - layout
     - 200 misses against 128 + T / 256 tokens in 2,000 cycles stay within the same bound; at least 986 of the other partition's 1,000 reads are served in the window (a bound derived in the test from the regulator settings, since the interface gives no figure), and its hits plus misses equal the model's 1,032 line requests with at most 64 misses
     - passed
   * - ``test_regulator_bound_mask_quota_rewrites``
     - layout
     - PART_REGULATOR of partition 20 at ENABLE, BURST 4 and RATE 1, and port 0 offers a read of a new line of partition 20 in slice 0 in every cycle for 6,000 cycles, with memory answering in 30 cycles. Every 200 cycles PART_QUOTA or PART_WAY_MASK of the partition, in turn, is written with the value it holds. The memory reads of slice 0 are the partition's misses, because nothing else runs, and over every window between two of them the count stays within BURST + RATE x (T / 256 + 1) + 16. MON_MISSES must equal the reads offered and the memory reads, with no hit (``test_regulator.py``, ``cocotb_regulator.py``, ``top_regulator.toml``)
     - passed
   * - ``test_regulator_bound_every_window``
     - layout
     - the same stream without the rewrites
     - passed: 28 misses in 5,107 cycles, and every window stays at least 12 misses below its bound
   * - ``test_partition_isolation``
     - layout
     - the isolation target (see Performance)
     - passed
   * - ``test_partial_write_uncorrectable``
     - layout
     - second review case 5: a single-bit data flip corrected and counted once (the correction done), a double-bit flip gives SLVERR on both beats of a read, a partial write into the granule gets SLVERR and a covering write heals it; the log records are checked in order (DATA_CORR granule 5, then DATA_UNCORR granule 2 for the read, the partial write and the covering write, which reads the row before merging, and nothing after the healed read), and the counters end at 1 corrected and 3 uncorrectable
     - passed
   * - ``test_evicted_uncorrectable_granule``
     - layout
     - design review case 7: a line with a double-bit granule is evicted, memory keeps its old bytes in that granule, and a read of the line is OKAY
     - passed
   * - ``test_uncorrectable_line_logged_address``
     - layout
     - fourth review case 9: in each slice two lines written in full (dirty, way 0 of a fresh set) take a double-bit flip; a clean by range of the first and an eviction of the second by 16 misses to its set each log only DATA_UNCORR records that name the line (ERR_LOG_ADDR_HI and ERR_LOG_ADDR_LO equal to PA[47:6], with the high half not zero) with its slice, set, way 0 and the flipped granule, the eviction exactly one; memory gets each line with the flipped granule's older bytes
     - passed
   * - ``test_clean_uncorrectable_counted_once``
     - layout
     - a clean by range of a dirty line with a double-bit granule, with no other traffic and the scrubber off, counts one DATA_UNCORR event and logs one record, in each slice (case 9 found during design)
     - passed
   * - ``test_tag_double_pending``
     - layout
     - design review case 11: a double-bit tag flip armed before a read miss, four partial writes joining it, every response OKAY; the flip is checked as applied (ECC_INJECT.ARM reads 0), one to four uncorrectable tag events with records of the right slice, set and way 0, IRQ_STATUS.UNCORR set, no other counter moved, and the line reads back with the merged writes
     - passed
   * - ``test_tag_lost_way[lost_invalid_way]``, ``[lost_valid_line]``, ``[lost_unstashed_line]``, ``[lost_line_partition_bits]``, ``[lost_dirty_line_walk]``, ``[lost_dirty_line_power_down]``
     - layout
     - two clean lines of one set sit in ways 0 and 1, and a double-bit flip goes into the next tag write of way 0: the valid bit and bit 30 into the invalid entry that a clean-and-invalidate by range of the line of partition 3 writes, beside a line of partition 4 (slice 1); the valid bit and bit 31 into a write hit of one of two lines of partition 5 (slice 1); the stash bit and bit 33 into a write hit of an unstashed line of partition 6 (slice 1); partition bit 1 (codeword bit 4) and bit 40 into a write hit of a line of partition 1 (slice 0). The read of the other line gets SLVERR, one TAG_UNCORR event is counted with one record of the slice, set and way 0, and IRQ_STATUS.UNCORR is set. MON_OCCUPANCY and MON_STASH_OCCUPANCY of all 64 partitions and MON_HITS and MON_MISSES of the cases' partitions in both slices are compared with the ledger, which drops the line that way 0 really held, before the flip, after the read, after both lines are read again and after a clean-and-invalidate of all lines, when every occupancy must read 0 In the last two cases the flip goes into two tag bits of a dirty line of partition 7 or 8, which no read finds: a clean-and-invalidate of all lines or the flush of a power-down of way 0 reaches the way, which must be invalidated and counted off once, by the partition that held it, with no memory write of the lost line.
     - passed (6)
   * - ``test_tag_single_hit_way_during_fill``
     - layout
     - a single-bit tag flip on the hit way while a fill targets the same set, reads of the line, ERR_CNT_TAG_CORR at least 1
     - passed
   * - ``test_ecc_scrubber_corrects``
     - layout
     - the scrubber finds an injected single-bit error: a log record with SCRUB set and ERR_CNT_DATA_CORR at least 1
     - passed
   * - ``test_clean_with_backpressure``
     - layout
     - design review case 10: a clean by range of 32 dirty lines with the memories holding AW and W for 600 cycles, memory compared with the model right after completion
     - passed
   * - ``test_maint_invalidate_drops_dirty_lines``
     - layout
     - invalidate by partition discards 16 dirty lines, occupancy 0 afterwards, reads return memory's data
     - passed
   * - ``test_maint_under_traffic``
     - layout
     - clean and clean-and-invalidate of all lines and of a partition, and a clean-and-invalidate by range, during random traffic
     - passed
   * - ``test_maint_walk_internal_share``
     - layout
     - a clean of all lines with no traffic at INTERNAL_SHARE 4 takes at least 4 x 4,096 cycles
     - passed
   * - ``test_power_down_under_traffic``
     - layout
     - WAY_POWER 0x00FF, 0x000F and 0xFFFF during random traffic, POWER_DONE after each
     - passed
   * - ``test_walks_beside_scrubber[scrub_interval1_slots1]``, ``[scrub_interval2_slots1]``, ``[scrub_interval1_slots4]``, ``[scrub_interval2_slots4]``
     - layout
     - the scrubber at INTERVAL 1 or 2 with INTERNAL_SHARE 1 or 4, so that it wants every pick slot, while a clean of four dirty lines of one 4-line range runs, then a clean of all lines (at INTERVAL 1 and SLOTS 4 only, because at SLOTS 1 it takes 131,072 cycles), then WAY_POWER 0xFF7F with a dirty line in way 7 of one set of each slice and WAY_POWER 0xFFFF. A walk and the scrubber take turns for the pick slots (*Knighton-LLC interface*, "Scrubber and internal share"), so each step must end within 1.25 x (operations + 1) x 32 / SLOTS cycles plus two memory write latencies, 128 cycles and one STATUS poll interval (4 or 32 cycles), with 4 operations for the range, 4,096 for all lines and 256 for a way. Memory must hold the model's data of the range, of every line after the clean of all lines, and of the lines flushed from way 7. With the scrubber at INTERVAL 1,024 instead, the same steps end within these bounds on the current RTL (clean of the range 44 and 56 cycles against 222 and 372, clean of all lines 16,458 against 41,170, power-down 1,056 and 4,184 against 2,770 and 10,480)
     - passed (4)
   * - ``test_atomics_reserved_opcodes``
     - layout
     - every reserved opcode (11 to 15) with AWSIZE 2 and 3, each SLVERR with BUSER 0
     - passed
   * - ``test_read_hits``, ``test_hit_mix_strobed``, ``test_full_line_write_stream``, ``test_miss_stream_clean``, ``test_miss_stream_clean_with_hits``, ``test_miss_stream_dirty``, ``test_hit_latency``
     - layout
     - the throughput and latency targets, and MON_REPLAY_BACKSTOP 0 in every slice after the measurement (see Performance)
     - passed (7)
   * - ``test_dirty_evictions_in_flight``
     - layout
     - 64 sets of slice 0 filled with dirty lines, then read misses that each evict one of them while memory holds W for 500 cycles, and again while it holds B: at least 32 dirty evictions in flight in both phases, every memory write a full-strobe write-back of a distinct dirty line, one per miss, and MON_REPLAY_BACKSTOP 0 (see Performance)
     - passed
   * - ``test_misses_in_flight``
     - layout
     - 320 read misses to slice 0 from both ports with a 400-cycle memory: 64 memory reads in flight and never more, the memory's read latency checked as 400 cycles, and MON_REPLAY_BACKSTOP 0 (see Performance)
     - passed
   * - ``test_read_hits_full``
     - full
     - read hits from the eight core ports into slice 0, one offered per cycle, over 20,000 cycles, against 0.95
     - see Sizes
   * - ``test_hit_mix_strobed_full``
     - full
     - seven core ports reading and one writing, all hits in slice 0, against 0.85
     - see Sizes
   * - ``test_miss_stream_clean_full``, ``test_miss_stream_dirty_full``
     - full
     - the miss streams over the 32,768 lines of one full-size slice, against 0.70 and 0.50
     - see Sizes
   * - ``test_hit_latency_full``
     - full
     - the unloaded read-hit latency from each of the ten ports to each of the sixteen slices, worst case against 14 cycles
     - see Sizes
   * - ``test_power_down_dirty_way``
     - layout
     - third review case 1: eight sets of every slice filled with 16 dirty lines, way 3 and then way 12 powered down while their lines are read and partly written until POWER_BUSY falls; asserts that some reads hit the dirty copy before the flush reached it and that the flush wrote lines of the way
     - passed
   * - ``test_fill_errors_mshr_full``
     - layout
     - third review case 2: 96 to 128 read misses to one slice at memory latencies of 300, 200 and 120 cycles with a run of 64 DECERR fills: exactly 64 reads get DECERR and misses waited while 64 memory reads were outstanding
     - passed
   * - ``test_read_hit_behind_locked_bank``
     - layout
     - third review case 3: 8 to 12 partial writes from both ports to one line of bank 0, then one or three read hits in bank 1 at offsets 0 to 13 cycles and nothing after; asserts that some read met 8 waiting writes
     - passed
   * - ``test_merge_walk_beside_locked_row``
     - layout
     - third review case 4: a read miss with one or two read secondaries and a partial-write secondary, while both ports send 12 partial write hits each to one line of bank 0 from 6 to 39 cycles before the fill; asserts that some fill met 8 waiting writes with the write secondary joined
     - passed
   * - ``test_exclusive_miss_then_hit_same_id``
     - layout
     - third review case 5: exclusive reads on one ID of a missing line X and then, 0 to 40 cycles later, of a hitting line Z, from each port; the exclusive write of Z gets EXOKAY and that of X OKAY, in both orders
     - passed
   * - ``test_monitor_counts_after_reset``
     - layout
     - third review case 6: MON_HITS and MON_MISSES of all 64 partitions of every slice before any traffic and after a short stream, after the first reset and after a reset in mid-traffic, against the model
     - passed
   * - ``test_exclusive_write_across_retirement``
     - layout
     - third review case 7: a monitor on line X, a partial write miss of X from the other port, read hits to X's bank, and the exclusive write of X swept from 6 cycles before to 24 cycles after the fill; outcomes checked by the model, and asserts that the sweep crossed the retirement
     - passed
   * - ``test_invalidate_range_walked_by_way``
     - layout
     - an invalidate by a range longer than a slice (a walk by set and way) with dirty lines just inside and outside both ends and writes of outside lines in the same sets during the walk: inside lines read memory's data, outside lines keep theirs
     - passed
   * - ``test_invalidate_partition_beside_other_partition``
     - layout
     - an invalidate of one partition while dirty lines of another share its sets and are written during the walk: only the first partition's lines go
     - passed
   * - ``test_all_features_layout[11]``, ``[12]``, ``[13]``
     - layout
     - the all-feature random test (see Invariants)
     - passed (3)
   * - ``test_all_features_full_table_layout``
     - layout
     - the full-size case table of the all-feature test on seed 21 at the layout size (see Size of the full-size run)
     - passed
   * - ``test_all_features_ledger_layout[14]``
     - layout
     - the all-feature test with the ledger traffic beside it (see All-feature random test)
     - passed
   * - ``test_all_features_full``
     - full
     - the all-feature test at the full size
     - see Sizes

Unit tests
----------

The unit tests run a unit, or a few units together, on a testbench of its own. Each builds the unit from its file list with its bound checkers, from random initial state with assertions on, on a fixed seed from ``dv/tests/cases``. Expected values come from a reference model in the test folder (the tag-pipe reference ``tagpipe_ref.py``, the data-array model ``data_model.py``, the reference inside ``mshr_mem_env.py``, ``secded_ref.py`` and ``ram_map_ref.py``), from the burst rules of ``dv/model`` (``kn_dist``) or from the register tables of *Knighton-LLC interface* (``kn_csr``). The tag-pipe testbench compares every commit with its reference, its stash increment included, and the MSHR testbench every response, whatever the test adds. Every unit test runs in ``make test``. The result column gives the outcome in the ``.ci/run`` of commit 3862769 (see Status).

.. list-table::
   :header-rows: 1
   :widths: 30 16 42 12

   * - test
     - size
     - checks
     - result
   * - ``test_secded[64]``, ``[40]``, ``[47]``
     - DATA_W 64, 40, 47
     - encoder and decoder against the reference code: 32 clean words, then every single and every double flip of the codeword (corrected, or flagged as double)
     - passed (3)
   * - ``test_fifo[16-4-0]``, ``[8-5-1]``, ``[8-1-0]``, ``[4-1-1]``
     - WIDTH-DEPTH-FALL_THROUGH
     - ``kn_fifo`` against a queue model in fill, drain and balanced phases with resets in traffic: count, full, empty and head every cycle, bypass of the fall-through build
     - passed (4)
   * - ``test_rr_arb[5]``, ``[1]``
     - N 5, 1
     - ``kn_rr_arb`` against a round-robin model: random held requests wait at most N - 1 grants, saturated grants rotate evenly, a grant without accept stays
     - passed (2)
   * - ``test_credit_cnt[4]``, ``[1]``, ``[7]``
     - DEPTH 4, 1, 7
     - count and available flag every cycle under random sends and late returns, reset in traffic
     - passed (3)
   * - ``test_ram[behavioral-1rw-64-32]``, ``[behavioral-1r1w-100-40]``, ``[asap7-1rw-2048-70]``, ``[asap7-1rw-300-40]``, ``[asap7-1rw-64-48]``, ``[asap7-1r1w-256-47]``, ``[asap7-1r1w-100-130]``, ``[asap7-1r1w-32-64]``, ``[asap7-1rw-600-80]``, ``[asap7-1r1w-300-100]``, ``[asap7-1r1w-64-24]``, ``[asap7-1r1w-40-72]``, ``[asap7-1r1w-8-521]``, ``[asap7-1r1w-64-12]``, ``[asap7-1rw-16-80]``, ``[asap7-1r1w-16-256]``, ``[asap7-1r1w-16-257]``
     - build-kind-DEPTH-WIDTH
     - the behavioral models and the ASAP7 wrappers on macros and flops under random reads, writes and power-down windows: every defined read against the written rows, read-write collisions reached
     - passed (17)
   * - ``test_ram_mapping[1rw-2048-70]``, ``[1rw-300-40]``, ``[1rw-64-48]``, ``[1r1w-256-47]``, ``[1r1w-100-130]``, ``[1r1w-32-64]``, ``[1rw-600-80]``, ``[1r1w-300-100]``, ``[1r1w-64-24]``, ``[1r1w-40-72]``, ``[1r1w-8-521]``, ``[1r1w-64-12]``, ``[1rw-16-80]``, ``[1r1w-16-256]``, ``[1r1w-16-257]``
     - kind-DEPTH-WIDTH
     - the ASAP7 wrapper maps to flops or to macros as the reference rule says, and for macros the shape, rows and columns of the tiling
     - passed (15)
   * - ``test_reset_sync[2]``, ``[3]``
     - STAGES 2, 3
     - assertion reaches the output without a clock edge, release takes exactly STAGES edges
     - passed (2)
   * - ``test_clk_gate``
     - one build
     - clock pulses follow the enable sampled in the low phase, test enable, no glitch on an enable change in the high phase
     - passed
   * - ``test_csr[reset_values_and_access-layout]``, ``[reset_values_and_access-full]``
     - layout, full
     - every register's reset value, partition entries, refused writes to read-only registers, writable and reserved bits, write-only and W1C registers
     - passed (2)
   * - ``test_csr[held_until_init-layout]``, ``[held_until_init-full]``
     - layout, full
     - an APB access in the first cycle after reset is held until every slice has initialized and answered right after, later accesses without wait states
     - passed (2)
   * - ``test_csr[access_at_reset_release-layout]``, ``[access_at_reset_release-full]``
     - layout, full
     - with the block's reset released at the second edge after the top-level reset, as the reset synchronizer releases it, a read of ID and a write of MAINT_SIZE with the setup phase at the first, second and third edge after the release, each from its own reset, are held over initialization and complete with the values of the register table (the write read back)
     - passed (2)
   * - ``test_csr[slave_errors-layout]``, ``[slave_errors-full]``
     - layout, full
     - PSLVERR and no effect for unmapped and unaligned addresses, partial strobes, illegal SCRUB_CTRL, INTERNAL_SHARE, MON_SELECT, ECC_INJECT, MAINT_CMD, range past 2^48, a command or WAY_POWER write while busy, illegal quota and regulator values
     - passed (2)
   * - ``test_csr[partition_broadcast-layout]``, ``[partition_broadcast-full]``
     - layout, full
     - partition register writes broadcast to every slice with index and fields, and only a PART_REGULATOR write carries the regulator flag
     - passed (2)
   * - ``test_csr[injection-layout]``, ``[injection-full]``
     - layout, full
     - ECC_INJECT fields reach the selected slice as a flip request, which is held until applied and then clears ARM
     - passed (2)
   * - ``test_csr[inject_during_flip-layout]``, ``[inject_during_flip-full]``
     - layout, full
     - a write of ECC_INJECT around the flip of the armed request is neither lost nor applied twice
     - passed (2)
   * - ``test_csr[error_log-layout]``, ``[error_log-full]``
     - layout, full
     - error events of every slice and kind: the 8-record log in order, counters, overflow, the IRQ bits, record fields and pop
     - passed (2)
   * - ``test_csr[interrupts-layout]``, ``[interrupts-full]``
     - layout, full
     - IRQ_STATUS set by events and cleared by writing one, ``irq_o`` following IRQ_ENABLE
     - passed (2)
   * - ``test_csr[monitor_read-layout]``, ``[monitor_read-full]``
     - layout, full
     - every monitor register read from the selected slice over the status bus, PREADY only after the slice answers, MON_MEM_BYTES_HI from the register block
     - passed (2)
   * - ``test_csr[maintenance-layout]``, ``[maintenance-full]``
     - layout, full
     - MAINT_CMD decoded to every slice, MAINT_BUSY until the last slice is done, MAINT_DONE
     - passed (2)
   * - ``test_csr[way_power-layout]``, ``[way_power-full]``
     - layout, full
     - WAY_POWER to every slice, POWER_BUSY until the last slice has switched, POWER_DONE, SCRUB_CTRL fields to the slices
     - passed (2)
   * - ``test_data[test_hits]``
     - NUM_SETS 16
     - full-line writes, then read hits across banks and ways with their data and EXOKAY; a read hit answers three cycles after its T5 issue
     - passed
   * - ``test_data[test_partial_writes]``
     - NUM_SETS 16
     - partial write hits merge their bytes and are acknowledged after the ECC check, full-line overwrites in order, WDB lines released
     - passed
   * - ``test_data[test_atomics]``
     - NUM_SETS 16
     - every atomic at 32 and 64 bits on a hit: old value returned, new value stored, CAS with match and mismatch
     - passed
   * - ``test_data[test_rmw_lock_victim]``
     - NUM_SETS 16
     - first review case 3: a victim read of the row right behind a partial write hit carries the write, and the row shows locked in T2 until the RMW write is done
     - passed
   * - ``test_data[test_ecc]``
     - NUM_SETS 16
     - single errors in data and check bits corrected and reported with a correction request, double errors give SLVERR and an event, a partial write into a double-error granule stores its bytes and answers SLVERR, a victim read clears that granule's strobes, a covering write heals it
     - passed
   * - ``test_data[test_fill_merge]``
     - NUM_SETS 16
     - fills with 8 mixed secondaries: reads see the line merged so far, writes and atomics acknowledged with the fill's response and old value, the merged line in the bank, back-to-back walks at most 2 cycles apart, a no-allocate entry's bytes to its write-back entry
     - passed
   * - ``test_data[test_fill_error]``
     - NUM_SETS 16
     - a SLVERR fill: every requester gets SLVERR, writes dropped and their WDB lines freed, the bank keeps its line
     - passed
   * - ``test_data[test_rsp_full_merge_wait]``
     - NUM_SETS 16
     - second review case 4: with the port's credits held, hits fill the response FIFO and the merge waits for an entry, nothing lost
     - passed
   * - ``test_data[test_bank_flood_fill]``
     - NUM_SETS 16
     - second review case 2: a bank flooded with read hits in every slot while its fill waits; the fill completes within the starvation bound plus 8 cycles
     - passed
   * - ``test_data[test_hit_throughput]``
     - NUM_SETS 16
     - random hits in every pick slot: read hits at 0.95 lines per cycle or more and a 2:1 mix with partial write hits at 0.85 or more, at the slice
     - passed
   * - ``test_data[test_scrub_and_fix]``
     - NUM_SETS 16
     - a scrub read reports with SCRUB set and asks for a correction, after which a second scrub and a read find the row clean; a double error is reported as uncorrectable
     - passed
   * - ``test_data[test_correction_silent]``
     - NUM_SETS 16
     - an ECC correction reports no event of its own
     - passed
   * - ``test_data[test_heal_then_clean]``
     - NUM_SETS 16
     - a partial write covering a double-error granule heals it, so a later clean or victim read carries every strobe, also right after the healing write
     - passed
   * - ``test_data[test_inject_held_once]``
     - NUM_SETS 16
     - found during design case 8: a held CSR request flips exactly one row write
     - passed
   * - ``test_data[test_inject_withdrawn]``
     - NUM_SETS 16
     - a request withdrawn before any row write flips nothing, nor does a tag request that replaces it, and the next data request flips exactly one write
     - passed
   * - ``test_data[test_err_granule_rule]``
     - NUM_SETS 16
     - a data error record names the lowest granule of its own kind
     - passed
   * - ``test_data[test_err_record_line]``
     - NUM_SETS 16
     - a read's data error record carries the line address that the tag pipe passed
     - passed
   * - ``test_data[test_error_burst_backpressure]``
     - NUM_SETS 16
     - a burst of reads that find errors while the event and correction ports are held: no event lost or duplicated, every single error corrected
     - passed
   * - ``test_data[test_ack_reserve_merge]``
     - NUM_SETS 16
     - third review case 4: partial write hits queued behind a row lock hold the acknowledgement entries while a merge walk of a read and a write secondary starts at twelve offsets; every request answered within a 400-cycle watchdog
     - passed
   * - ``test_dist_random[p2s2-1]``, ``[p2s2-2]``, ``[p3s4-1]``
     - ports and slices 2 and 2, 3 and 4
     - 1,500 random bursts per port with out-of-order slices and R and B backpressure, then all bursts on one ID: line requests, headers, data and strobes, and every R and B against the burst split of ``dv/model``
     - passed (3)
   * - ``test_dist_shapes[p2s2]``, ``[p3s4]``
     - 2 and 2, 3 and 4
     - every INCR and WRAP shape of one to four beats at edge offsets from every port, reads and writes
     - passed (2)
   * - ``test_dist_reset``
     - 3 and 4
     - reset in mid-traffic and a one-cycle reset with the masters waiting, then traffic from the first open cycle; no ready before initialization
     - passed
   * - ``test_dist_stream``
     - 2 and 2
     - one port's single-line reads of one ID to one slice at 0.95 lines per cycle or more, and 0.5 with two response credits
     - passed
   * - ``test_dist_latency``
     - 2 and 2
     - an unloaded read adds exactly 2 cycles on the request side and 2 on the response side
     - passed
   * - ``test_dist_full``
     - 10 ports, 16 slices
     - 60 random bursts per port at the full size
     - passed
   * - ``test_dist_stream_two_ports``
     - 2 and 2
     - two ports stream reads over both slices in opposite order, each at 0.95 lines per cycle or more
     - passed
   * - ``test_ingress[test_unloaded_and_init]``
     - 4 ports, 2 core
     - nothing is picked and no credit returns before initialization, then a landed flit is picked in the next cycle
     - passed
   * - ``test_ingress[test_pick_priority]``
     - 4 ports, 2 core
     - replays first and regardless of admit, then fill-error invalidations, then maintenance and ECC corrections, then ports; an empty-slot request leaves the slot empty
     - passed
   * - ``test_ingress[test_inval_bound]``
     - 4 ports, 2 core
     - a fill-error invalidation is picked in its third cycle behind ready replays, and an empty-slot request holds back everything but an invalidation at its bound
     - passed
   * - ``test_ingress[test_fairness]``
     - 4 ports, 2 core
     - with every port saturated the three queues and the ports of a queue take turns
     - passed
   * - ``test_ingress[test_full_buffers]``
     - 4 ports, 2 core
     - with admit low the FIFOs fill and the source stops for credits, nothing lost, order per port, every credit returned
     - passed
   * - ``test_ingress[test_wdb_allocation]``
     - 4 ports, 2 core
     - writes take free WDB lines at the pick, a full WDB stops writes but not reads, lines read back as written
     - passed
   * - ``test_ingress[test_maint_share]``
     - 4 ports, 2 core
     - maintenance and ECC corrections take at most their share of picks in any 16 slots and get them while ports are busy
     - passed
   * - ``test_ingress[test_regulator]``
     - 4 ports, 2 core
     - a regulated partition whose requests all miss is admitted at RATE per 256 cycles while another keeps its share
     - passed
   * - ``test_ingress[test_regulator_table_writes]``
     - 4 ports, 2 core
     - a regulated partition (RATE 1, BURST 4) whose requests all miss while its unchanged row is broadcast as a mask or quota write every 61 or 68 cycles for 2,560 cycles: every window of T cycles between commits holds at most BURST + RATE x (T / 256 + 1) + 16 misses. A PART_REGULATOR write of BURST 40 then gives at least 40 misses within 200 cycles. ``kn_ingress_chk`` asserts in every test that a balance rises only in its refill slot or with a regulator write
     - passed
   * - ``test_maint[range_walk-s4_i2]``, ``[range_walk-layout_i1]``
     - 4 slices of 64 sets (slice 2), 2 of 256 (slice 1)
     - five ranges walked by address: exactly the lines of the slice in the range, in order, with the right operation
     - passed (2)
   * - ``test_maint[set_way_walks-s4_i2]``, ``[set_way_walks-layout_i1]``
     - as above
     - a long range, a partition and all scopes walk every set and way in order
     - passed (2)
   * - ``test_maint[completion_waits_for_tracked-s4_i2]``, ``[completion_waits_for_tracked-layout_i1]``
     - as above
     - a command completes only after the writes tracked at its start (held up to 1,200 cycles) and those it caused have their B
     - passed (2)
   * - ``test_maint[power_down_and_up-s4_i2]``, ``[power_down_and_up-layout_i1]``
     - as above
     - power-down leaves the allocation mask at once, flushes the way set by set, then powers it down; power-up rewrites it before it can be allocated
     - passed (2)
   * - ``test_maint[scrub_cadence-s4_i2]``, ``[scrub_cadence-layout_i1]``
     - as above
     - scrub steps exactly INTERVAL cycles apart in set and way order, one per accepted slot at interval 1, powered-down ways skipped
     - passed (2)
   * - ``test_maint_scrub_share[<case>-s4_i2]``, ``[<case>-layout_i1]``, cases ``slots1_interval1``, ``slots1_interval2``, ``slots4_interval1``, ``slots4_interval2``, ``slots4_interval2_burst``
     - as above
     - with the scrubber at INTERVAL 1 or 2 and ingress taking SLOTS 1 or 4 internal operations in 16 cycles (spread evenly, or in a burst in the last case), a clean of 16 lines, a clean of all lines and a way power-down each finish within 16 x (ceil((2n + 1 + s) / SLOTS) + 1) + s + 200 cycles for n walk operations and s lines of other slices stepped over, and walk and scrub operations alternate; power-up within 56 cycles
     - passed (10)
   * - ``test_mshr_mem[test_read_miss_dirty_victim]``
     - 64 MSHRs, 32 write-back and 64 tracking entries
     - a read of an evicted line whose whole line waits in the write-back buffer is forwarded without a memory read; a read issued at the eviction, before the victim data is in, reads memory only after the B
     - passed
   * - ``test_mshr_mem[test_forward_during_w]``
     - as above
     - forwarding in the cycle the memory accepts that entry's W, with random W backpressure (first review case 5)
     - passed
   * - ``test_mshr_mem[test_write_arounds_then_read]``
     - as above
     - two partial write-arounds, then a read that is issued only after the last B and never forwards (first review case 7)
     - passed
   * - ``test_mshr_mem[test_fill_error_full_secondaries]``
     - as above
     - a SLVERR fill with eight requesters and more queued: every requester gets SLVERR, the error is logged, the next read is good
     - passed
   * - ``test_mshr_mem[test_fill_errors_round_robin]``
     - as above
     - twelve lines whose fills fail, each read again as soon as it is answered, so that low entries fail again while others wait; ingress takes each invalidation in the third cycle of its offer, then one cycle in four at random with a fill merge that pops at 0.6. Every failure gets one offer naming its way before its entry retires, each offer is the first waiting entry after the previous offer's index (an entry that failed in the two cycles before is not yet counted), and no entry waits while another is offered twice, which keeps every wait within the 63 others of *Knighton-LLC microarchitecture*. At least 8 entries must fail and 4 wait at once. Run on its own with pytest, it gave 763 and 609 failed fills on 12 entries, with at most 7 and 11 entries waiting and at most 11 and 10 offers before an entry's own
     - passed
   * - ``test_mshr_mem[test_secondary_at_fill]``
     - as above
     - a secondary swept across the merge start and end, with full and half pop rates (first review case 2)
     - passed
   * - ``test_mshr_mem[test_random_mix]``
     - as above
     - random reads, writes, evictions and write-arounds on few lines with backpressure, reservations and forwards reached
     - passed
   * - ``test_mshr_mem[test_reuse_period]``
     - as above
     - 2,500 misses with an 80-cycle memory: the mean period from one allocation of an entry to the next is at most 91 cycles
     - passed
   * - ``test_mshr_mem[test_byte_counters]``
     - as above
     - memory byte counters per partition under traffic, read over the status bus, never above or below the bytes moved
     - passed
   * - ``test_mshr_mem[test_repair_hold]``
     - as above
     - an entry whose way a lookup names as uncorrectable stays pending after its fill until a later lookup returns its record and its write is reported in T4, then retires
     - passed
   * - ``test_mshr_mem[test_repair_hold_reallocated]``
     - as above
     - two lookups in consecutive cycles name the way of a held entry, a hit on its line and then a miss of another line of the set; the first repair write releases the entry, which retires and is allocated again by the miss while the second record is in T3, and the second repair write must not act on the new allocation (``kn_mshr_chk.a_hold_release_same_allocation``)
     - passed
   * - ``test_mshr_mem[test_repair_hold_second_pass_no_write]``
     - as above
     - two lookups in consecutive cycles name the way of a held entry and only the first writes the rebuilt way; that write releases the entry for both and it retires
     - passed
   * - ``test_repl[hit_miss_counts]``
     - NUM_SETS 16
     - random traffic of four partitions with monitor reads at every spacing, every count against the reference
     - passed
   * - ``test_repl[stash_hits_onto_full_partition]``
     - NUM_SETS 16
     - stashes of partitions 1 and 3 hit the lines of partition 2 at its stash quota, back to back at spacings 0 to 4, then behind a core read that frees one place; the stash occupancy of every partition is sampled each cycle against its quota and each commit's stash increment against the reference
     - passed
   * - ``test_replay_q[long_wait_keeps_line_order]``
     - NUM_SETS 16
     - a read waits while more than 2,047 new operations are picked, and a younger write to its line still commits after it
     - passed
   * - ``test_replay_q[mshr_waiter_after_long_wait]``
     - NUM_SETS 16
     - after such a wait the freed MSHR goes to the older of two waiting misses
     - passed
   * - ``test_replay_q[backstop_wakes_lost_event]``
     - NUM_SETS 16
     - a miss whose RMW-done event is lost is woken by the backstop BACKSTOP cycles after its push, commits, and the slice counts one backstop wake
     - passed
   * - ``test_replay_pick``
     - kn_replay_q alone
     - five older entries replay and are woken again at once while a younger entry is woken: the younger entry is offered before it has been passed over more than 23 times (the bound of *Knighton-LLC microarchitecture*, section "Replay"); it fails on the oldest-first pick without the age limit
     - passed
   * - ``test_tagpipe[basic_policy]``
     - NUM_SETS 16
     - reads, full and partial writes, atomics, an I/O write, a stash and no-allocate requests on a few lines, every commit against the reference, then the occupancy counters
     - passed
   * - ``test_tagpipe[pairs_same_line_and_set]``
     - NUM_SETS 16
     - every pair of reads, full and partial writes, atomics and stashes on one line or one set at distances 1 to 5, the line absent, clean, dirty or pending, per-line age order at every commit, no tag error event
     - passed
   * - ``test_tagpipe[storm_full_tables]``
     - NUM_SETS 16
     - 2,500 random operations on 8 lines with 3 MSHRs, 2 write-back, 3 tracking and 2 response entries: order replays and a full MSHR table reached, a secondary list reaches 8
     - passed
   * - ``test_tagpipe[exclusive_two_ports]``
     - NUM_SETS 16
     - exclusive reads from two ports, then exclusive writes at spacings 0 to 5, line absent or present
     - passed
   * - ``test_tagpipe[quota_shrink_and_mask_move]``
     - NUM_SETS 16
     - a partition above its quota and one whose mask moved evict their own lines without allocating
     - passed
   * - ``test_tagpipe[tag_errors_with_fill]``
     - NUM_SETS 16
     - single and double tag errors on the hit way while a fill targets the set, events of the right kind
     - passed
   * - ``test_tagpipe[tag_error_corrected_ahead_of_lookup]``
     - NUM_SETS 16
     - a single and a double tag error, each found by a read that writes the way back, with a read of another line of the set behind it at distances 1 to 5, each error reported once as the reference gives
     - passed
   * - ``test_tagpipe[maintenance_and_fill_error]``
     - NUM_SETS 16
     - clean and invalidate by line and by way, and a fill-error invalidation, each commit against the reference
     - passed
   * - ``test_tagpipe[way_power_cycle_under_traffic]``
     - NUM_SETS 16
     - an empty way outside the mask powered down and up under traffic looks empty afterwards, no tag error reported
     - passed
   * - ``test_tagpipe[inject_request_held]``
     - NUM_SETS 16
     - one arming flips exactly one tag write however long the request is held
     - passed
   * - ``test_tagpipe[inject_withdrawn]``
     - NUM_SETS 16
     - a withdrawn request flips nothing, the one that replaces it exactly one write
     - passed
   * - ``test_tagpipe[tag_error_events_backpressure]``
     - NUM_SETS 16
     - more tag errors than the event FIFO holds while the log is not ready, each reported once, the FIFO full reached
     - passed
   * - ``test_tagpipe[exclusive_read_fill_error]``
     - NUM_SETS 16
     - an exclusive read whose fill fails sets no monitor, one with a good fill sets it when the fill is done
     - passed
   * - ``test_tagpipe[exclusive_write_merged_into_fill]``
     - NUM_SETS 16
     - a write merged into a failing fill clears no monitor, one merged into a good fill clears its line's monitors when the fill is done
     - passed
   * - ``test_tagpipe[fill_errors_with_mshr_table_full]``
     - NUM_SETS 16
     - 8 MSHRs, 24 misses whose fills all fail: one invalidation per miss, misses waited for an MSHR, every operation commits (third review case 2)
     - passed
   * - ``test_tagpipe[response_count_raised_without_free]``
     - NUM_SETS 16
     - hits replayed on response counts capped to zero commit once the caps lift with no entry freed (third review case 3)
     - passed
   * - ``test_tagpipe[exclusive_deferred_set_then_hit]``
     - NUM_SETS 16
     - exclusive reads of a missing line X and then of a hitting line Z on one pair: the monitor ends on Z, exclusive accesses waited for the deferred set (third review case 5)
     - passed
   * - ``test_tagpipe[exclusive_write_across_deferred_update]``
     - NUM_SETS 16
     - an exclusive write at every offset around the retirement of an MSHR with a deferred clear or set, first lookups at offsets 1 and 2 reached (third review case 7)
     - passed
   * - ``test_tagpipe[exclusive_write_beside_deferred_update]``
     - NUM_SETS 16
     - exclusive reads and writes of a hitting line while another line's deferred set retires; an exclusive write lost its lookup to the update and replayed
     - passed
   * - ``test_tagpipe[tag_errors_two_pending_ways]``, ``[tag_errors_three_pending_ways]``, ``[tag_errors_pending_and_lost_ways]``
     - NUM_SETS 16
     - two or three uncorrectable pending ways in one set, with a lost way in the third: repairs in way order, one replay per extra pass, every event against the reference
     - passed (3)
   * - ``test_tagpipe_models[t4_replay_overturns_t3]``
     - NUM_SETS 16
     - pipeline-model counterexample: a full-line write miss replays in T4 on a full acknowledgement FIFO while a miss to its set is in T3
     - passed
   * - ``test_tagpipe_models[mshr_wake_after_fill]``
     - NUM_SETS 16
     - pipeline-model counterexample: a miss waiting for the only MSHR reaches T4 at every offset around the fill and retirement, and completes
     - passed
   * - ``test_tagpipe_overlap[secondary_list_limit_back_to_back]``
     - NUM_SETS 16
     - lists of 5, 6 and 7 entries and three more requests on consecutive cycles: the ninth request replays
     - passed
   * - ``test_tagpipe_overlap[dirty_victim_then_miss_to_it]``
     - NUM_SETS 16
     - a miss to an evicted dirty line at distances 1 to 3 waits for its B and does not forward, one-way and two-way masks
     - passed
   * - ``test_tagpipe_overlap[memory_write_room_back_to_back]``
     - NUM_SETS 16
     - write-arounds at distances 1 and 2 with one free write-back entry, with and without an older waiter
     - passed
   * - ``test_tagpipe_overlap[full_set_misses_back_to_back]``
     - NUM_SETS 16
     - misses to a full set at distances 1 to 3: a pending way is not the next victim, RRIP state carried over
     - passed
   * - ``test_tagpipe_overlap[exclusive_writes_behind_plain_write]``
     - NUM_SETS 16
     - exclusive writes of two monitor holders at distances 1 and 2 (and 2 and 3) behind a plain write both fail
     - passed
   * - ``test_tagpipe_overlap[exclusive_pair_two_lines]``
     - NUM_SETS 16
     - one pair reads two lines exclusively at distances 1 to 4 and keeps one monitor, on the second
     - passed
   * - ``test_tagpipe_overlap[monitors_full_oldest_replaced]``
     - NUM_SETS 16
     - with all 64 monitors valid a new read takes the oldest while its owner's write follows at distances 1 to 3 and fails
     - passed
   * - ``test_tagpipe_overlap[fill_error_invalidation_in_busy_set]``
     - NUM_SETS 16
     - a fill-error invalidation among operations of its set at distances 1 and 2 on both sides never replays
     - passed
   * - ``test_tagpipe_overlap[stash_quota_with_allocations_in_flight]``
     - NUM_SETS 16
     - stash misses at distances 1 and 2 one and two below the stash quota, and a core read hit clearing the stash bit behind a stash hit
     - passed
   * - ``test_tagpipe_overlap[stash_quota_behind_stash_hit]``
     - NUM_SETS 16
     - a stash miss behind a stash hit that raises no occupancy allocates with the stash bit at distances 1 to 3
     - passed
   * - ``test_tagpipe_overlap[stash_quota_behind_other_partition_stash_hit]``
     - NUM_SETS 16
     - a stash hit of partition 1 raises partition 2 to its stash quota, and a stash miss of partition 2 at distances 1 to 3 is written around
     - passed
   * - ``test_tagpipe_overlap[quota_behind_non_allocating_miss]``
     - NUM_SETS 16
     - a miss one below the quota behind a miss that does not allocate takes the lowest invalid way
     - passed
   * - ``test_tagpipe_repair[repair_retire_between_passes]``
     - NUM_SETS 16
     - two uncorrectable pending ways, the MSHR of the second filled between the passes: it retires only after the second pass, the read allocates and the line still hits
     - passed
   * - ``test_tagpipe_repair[two_lost_ways_occupancy]``
     - NUM_SETS 16
     - two lost ways found by one read: SLVERR, both invalidated, occupancy falls by two
     - passed
   * - ``test_tagpipe_repair[lost_way_partition_bits_flipped]``
     - NUM_SETS 16
     - a lost way whose flip hits its partition field: partition 0 must lose the line from its occupancy
     - passed
   * - ``test_tagpipe_repair[lost_way_invalid_entry_valid_bit]``
     - NUM_SETS 16
     - a clean-and-invalidate of a line of partition 3 writes its entry invalid with the valid bit and a tag bit flipped, and a read of a line of partition 4 in the set gets SLVERR: no counter may change, and after a clean-and-invalidate of the second line the occupancy of partitions 0, 3 and 4 is that of the reference
     - passed
   * - ``test_tagpipe_repair[lost_way_valid_bit_flipped]``, ``[lost_way_stash_bit_flipped]``, ``[lost_way_partition_bit_1_flipped]``
     - NUM_SETS 16
     - two clean lines of one partition (5, 6 and 1) in a set, and a write hit on the first flips its valid bit, its stash bit or partition bit 1 together with a tag bit. The read of the second gets SLVERR, and occupancy and stash occupancy of the partition (and of partitions 0 and 3) must fall by the lost line as the reference has it, before and after a clean-and-invalidate of the second line
     - passed (3)
   * - ``test_tagpipe_repair[repair_passes_with_event_fifo_full]``
     - NUM_SETS 16
     - repair passes that find the event FIFO full replay without a repair, and after the log drains every way is reported once
     - passed
   * - ``test_tagpipe_repair[repair_passes_many_readers]``
     - NUM_SETS 16
     - six readers of a set with three uncorrectable pending ways all commit within a bound
     - passed
   * - ``test_tagpipe_repair[repair_passes_scrub_step]``
     - NUM_SETS 16
     - a scrub step in such a set repairs both ways, replays once and commits
     - passed
   * - ``test_tagpipe_repair[repair_fill_invalidation_beside_pending_way]``
     - NUM_SETS 16
     - a fill-error invalidation of one pending way beside another: invalidated without a replay, the other repaired by a later read
     - passed

Reference model self-tests
--------------------------

``dv/model/test_model.py`` tests the model with pytest alone, on hand-written sequences of handshakes whose outcome follows from *Knighton-LLC interface*, and the name of each test states what it checks. Every one runs in ``make test``. All 151 passed in the ``.ci/run`` of commit 3862769 (see Status).

.. list-table::
   :header-rows: 1
   :widths: 18 8 74

   * - area
     - tests
     - tests and what they check
   * - slice hash and sets
     - 3
     - The slice hash at two and sixteen slices, lines of one set in one slice: ``test_slice_hash_two_slices_is_line_parity``, ``test_slice_hash_sixteen_slices_folds_nibbles``, ``test_lines_in_set_land_in_one_slice_and_set``
   * - bursts
     - 40
     - Beat addresses of INCR and WRAP bursts and their split into line requests in beat order: ``test_incr_aligned_beats_are_contiguous`` (28 cases), ``test_incr_unaligned_start_covers_rest_of_first_beat``, ``test_narrow_unaligned_incr``, ``test_wrap_four_by_32_splits_into_two_lines_in_beat_order``, ``test_wrap_two_by_64_stays_in_128_bytes``, ``test_wrap_four_beats_every_size`` (7 cases), ``test_wrap_must_be_aligned``
   * - requests answered at the port
     - 4
     - The shapes answered SLVERR at the port, zero read data, nothing written: ``test_port_errors``, ``test_fixed_read_returns_every_beat_as_zero_slverr``, ``test_long_read_error_data_must_be_zero``, ``test_long_write_gets_slverr_and_writes_nothing``
   * - byte memory and free ordering
     - 11
     - The values a read may return under the free ordering rules, strobes and lanes, one line request applied as one step: ``test_unwritten_line_reads_initial_pattern``, ``test_read_after_completed_write_must_see_it``, ``test_read_during_write_may_see_old_or_new``, ``test_overlapping_writes_either_order_then_reads_agree``, ``test_one_port_writes_to_a_line_take_effect_in_aw_order``, ``test_strobes_merge_bytes``, ``test_narrow_write_uses_its_lanes_and_read_beats_carry_the_line``, ``test_beats_of_one_line_request_carry_one_image``, ``test_a_read_never_sees_half_a_write``, ``test_wrap_write_then_incr_read_across_two_lines``, ``test_deferred_check_waits_for_an_unsettled_exclusive_write``
   * - AXI response order
     - 7
     - Errors the model must raise on responses no order explains, per-ID order, finish with requests outstanding: ``test_b_with_nothing_outstanding_is_an_error``, ``test_b_before_last_w_is_an_error``, ``test_w_accepted_before_its_aw_is_an_error``, ``test_r_bursts_never_interleave``, ``test_rlast_must_close_the_burst``, ``test_same_id_reads_answer_in_order_and_ids_may_pass``, ``test_unanswered_requests_fail_finish``
   * - exclusive monitors
     - 14
     - Outcomes of exclusive pairs, races, monitor replacement, per-slice monitors, failed fills and refused accesses: ``test_exclusive_pair_must_pass``, ``test_exclusive_write_without_monitor_fails_and_writes_nothing``, ``test_write_between_clears_the_monitor``, ``test_racing_write_allows_either_outcome``, ``test_exclusive_write_issued_first_may_lose_to_a_later_one``, ``test_later_exclusive_read_of_one_id_replaces_the_monitor``, ``test_exclusive_reads_of_one_id_in_flight_leave_the_write_open``, ``test_exclusive_read_gets_exokay_unless_it_spans_lines``, ``test_exclusive_write_across_two_lines_is_okay_and_writes_nothing``, ``test_monitors_are_per_slice_and_key``, ``test_exclusive_read_with_failed_fill_sets_no_monitor``, ``test_exclusive_read_with_failed_fill_then_write_fails``, ``test_exclusive_read_refused_for_a_poisoned_line_leaves_the_monitor_open``, ``test_failed_atomic_clears_no_monitor``
   * - atomics
     - 5
     - The ALU, old values in BUSER, serialization of racing atomics, malformed atomics: ``test_alu_operations``, ``test_atomic_add_returns_old_value_and_updates_memory``, ``test_atomic_sequence_is_checked_through_reads``, ``test_racing_atomics_may_serialize_either_way``, ``test_malformed_atomic_is_slverr_with_zero_buser_and_no_change``
   * - ECC
     - 6
     - Poisoned granules, healing, invisible single errors, eviction of a poisoned granule, tag errors: ``test_double_bit_error_poisons_only_its_line``, ``test_partial_write_keeps_poison_and_full_granule_write_heals``, ``test_single_bit_error_is_invisible``, ``test_atomic_on_poisoned_granule_is_slverr``, ``test_evicted_poisoned_granule_takes_memory_bytes``, ``test_tag_error_allows_slverr_and_drops_the_write``
   * - memory errors
     - 8
     - Fill and write errors, certain and uncertain lines, write-arounds of failing lines: ``test_fill_error_on_untouched_line_is_certain``, ``test_partial_write_with_failed_fill_is_dropped``, ``test_full_line_write_installs_so_hit_or_error_are_both_allowed``, ``test_io_partial_write_goes_around_a_failing_line``, ``test_core_partial_write_may_be_written_around_a_failing_line``, ``test_atomic_on_a_failing_line_never_in_the_cache_gets_the_error``, ``test_write_errors_make_the_line_uncertain``, ``test_write_error_keeps_what_memory_held_after_older_writes_were_dropped``
   * - reset and memory compare
     - 2
     - The memories' content after a reset, the memory compare after a clean: ``test_reset_takes_memory_content``, ``test_memory_compare_after_clean``
   * - partition accounting
     - 4
     - QuotaChecker: the ceiling after a lowered quota, occupancy bounded by the lines a partition could allocate, no-allocate requests install nothing: ``test_quota_ceiling_follows_a_lowered_quota``, ``test_occupancy_bounded_by_lines_the_partition_touched``, ``test_no_allocate_reads_do_not_count_as_installs``, ``test_no_allocate_atomic_does_not_install``
   * - stash quotas and the partition ledger
     - 14
     - A stash hit is checked against the stash quota of the line's partition and charges that partition, below and at that quota, a hit on a stashed line changes no counter, a stash miss over its own quota is written around, a lowered stash quota keeps its bits until core read hits make room, invalidation returns stash occupancy, the ledger's victim rules and its limit, the ledger fed from handshakes, and the stash ceiling of QuotaChecker: ``test_stash_hit_below_line_partition_quota_charges_the_line_partition``, ``test_stash_hit_at_line_partition_quota_is_written_without_the_bit``, ``test_stash_hit_on_a_stashed_line_changes_no_counter``, ``test_stash_miss_over_its_own_quota_is_written_around``, ``test_lowered_stash_quota_keeps_bits_until_core_reads_make_room``, ``test_ledger_invalidation_returns_stash_occupancy``, ``test_ledger_refuses_a_victim_choice_by_rrpv``, ``test_ledger_follows_the_victim_rules_at_the_capacity_quota``, ``test_model_feeds_the_ledger_from_handshakes``, ``test_stash_ceiling_follows_a_lowered_stash_quota``, and the ledger under traffic: a single candidate is replaced whatever its RRPV, a way power-down drops its lines, a stash in flight across a stash quota write forks the states and a counter read keeps those that agree, a request that ended before a write saw the old entry only: ``test_ledger_takes_the_only_candidate_whatever_its_rrpv``, ``test_ledger_power_down_drops_the_lines_of_the_way``, ``test_ledger_branches_fork_on_a_stash_quota_written_in_flight``, ``test_ledger_branches_keep_the_states_a_counter_read_allows``
   * - memory ports
     - 1
     - The memory-port checker refuses a write to a line with a read outstanding, a line of another slice and an address that is not line-aligned: ``test_memory_port_rules``
   * - random runs
     - 30
     - Random serializations of reads, writes and atomics are accepted (seeds 0 to 19), and the same runs with one corrupted read byte raise ModelError (seeds 0 to 9): ``test_random_serializations_are_accepted`` (20 cases), ``test_random_corruption_is_caught`` (10 cases)

Netlist test
------------

``syn/gls_top.py`` holds ``test_smoke_every_port_every_slice_netlist``, which runs the cocotb test ``smoke_every_port_every_slice`` on the synthesized layout-size ``kn_top`` netlist in Verilator, with the checkers left out because the netlist has none of their signals. ``make gls-top`` synthesizes the netlist, builds the model and runs it (*Synthesis and layout*, section "Gate-level check", where its last result is). The per-block netlist checks from X in Icarus (``make gls``) are runs of the flow, not pytest tests, and are described there too.

Invariants
==========

.. list-table::
   :header-rows: 1
   :widths: 45 55

   * - invariant
     - where and how it is checked
   * - every read returns a value the specification allows for each byte
     - model, every R beat of every test
   * - responses leave in request order per AXI ID, none lost or duplicated
     - model, every R and B; ``finish`` fails on anything outstanding
   * - a line lives in one slice
     - memory-port checker: every memory request of slice s is for a line that hashes to s
   * - a line lives in at most one way, and occupancy equals the tag contents
     - probe count at every quiet point of the all-feature test (below)
   * - after a full clean memory equals the model
     - clean of all lines and memory compare at the end of every test (a clean-and-invalidate of all lines in the all-feature test)
   * - lines of a clean's scope that nothing wrote since it started are in memory when it completes
     - the all-feature test, after every clean and clean-and-invalidate under traffic
   * - at most one memory transaction per line, single-beat whole-line transfers
     - memory-port checker
   * - occupancy never exceeds the quota after an allocation, and never exceeds what the partition could have allocated
     - ``QuotaChecker`` in the partition tests, after every maintenance command and at every quiet point of the all-feature test
   * - the slice holds no more lines than its powered ways, and stash occupancy stays within occupancy
     - the all-feature test and ``test_power_way_down_up_every_port``
   * - an invalidate leaves its scope empty
     - the all-feature test reads MON_OCCUPANCY of the partition (partition scope) or of every partition (all) after it
   * - no port accepts anything before initialization ends, and initialization ends in time
     - ``test_first_cycle_after_reset`` for the end of initialization, ``kn_ingress_chk`` (``a_no_port_pick_before_init``, ``a_no_credit_before_init``) in every test for the rest
   * - progress
     - watchdog in every test

Tags cannot be read from the ports, so we count them with reads. At a quiet point (every request answered, no command or power change running) the test reads MON_OCCUPANCY of all 64 partitions of each slice and adds them up. It then reads every line that any request could have left in the cache once, from an I/O port with the no-allocate hint and partition 63, which no other request uses. Such a read changes no line (no allocation, no RRPV update, no stash bit cleared) and is counted in partition 63 as a hit or a miss. The hits of each slice must equal the sum of its occupancy counters, and hits plus misses must equal the probes sent to it. A line held in two ways counts twice in occupancy but hits once, a counter that lost an update differs from the hits, and a valid line that no request could have allocated adds occupancy that no probe finds. After the final clean-and-invalidate of all lines, every occupancy counter must read 0.

All-feature random test
-----------------------

``test_all_features_layout`` (seeds 11, 12 and 13, 1,000 operations in three phases each) and ``test_all_features_full`` (seed 21, 1,200 operations in six phases, ``make test-full``) run ``cocotb_allfeature.py`` with the tables of ``dv/tests/cases/top_allfeature.toml``. Every port runs its own stream at once, with up to 32 requests in flight: reads and writes of every legal burst shape with random strobes, about 6% of shapes that the ports answer themselves, stash hints on full and partial lines (honoured on I/O ports and ignored on core ports), atomics of every operation and operand size with 12% malformed ones and 20% with the no-allocate hint, a SWAP followed by a CAS of the stored value, and exclusive pairs on their own IDs, sometimes spanning two lines and mostly on three lines per slice so that pairs of both ports meet. Every request carries one of the four hints. Each pool line has a home partition (0 to 3) that every request to it carries, and pool lines lie at least eight lines apart, so each line is allocated by one partition and the scope of a partition command is known exactly. The run starts by sending every shape that the ports answer themselves and every kind of malformed atomic once.

In each phase the memories get new latencies and the ports and memories random backpressure on every channel, two lines of each slice answer reads with SLVERR or DECERR and two answer writes with an error, and the scrubber runs in every other phase. One phase fills the MSHR table of a slice with 96 read misses at a memory latency of 300 cycles, followed by a failing fill with a dozen requests joined to it and one more request sent as the fill returns. Another fills the write-back buffer and the write tracking with dirty evictions while the memory holds W for 400 cycles and then answers B after 300. Meanwhile a controller works the registers every 50 to 250 cycles, taking these events in random order: a clean or clean-and-invalidate (every operation and scope in turn) followed by the scope check and an occupancy sample, a way-mask or quota change of a traffic partition, a way power-down or power-up, an occupancy sample, a regulator window that checks BURST + RATE x (T / 256 + 1) + 16 against MON_MISSES, and an INTERNAL_SHARE change. The middle phase ends with a reset at a random point of its traffic instead.

After each phase the test waits for every response and the power change, clears the memory errors and checks the quotas and the probe count. It then runs an invalidate with nothing in flight, by range, partition or all in turn, after which the model takes the memories' content for the lines of the scope, the next clean of the rotation (with nothing in flight every line of its scope must then be in memory), the next way power change, and two ECC steps. ECC flips are armed only with the traffic stopped, because a flip goes into the next write of the slice, which under traffic could be any line. Each step writes a fresh line that takes the flip and checks the outcome: a corrected data error, a double-bit data error read, used by an atomic, partly written and then healed, a corrected tag error, a double-bit tag error in another way (SLVERR until the way is invalidated, line lost), a double-bit data error cleaned out of the cache (memory keeps the old granule), a single-bit error that the scrubber finds, and last a double-bit tag error in a pending way (repaired, every request OKAY, the line still there). The error log is emptied before and after each step. A step whose flip was not taken is counted and run again, three misses in a row fail the test, and the run must have checked each of the ten outcomes at least once (at both sizes); the counts of each run go to ``steps_seed<N>.json`` in its build folder. The run ends with the quota and probe checks, a clean-and-invalidate of all lines, the memory compare and every occupancy counter at 0.

The ledger case (``test_all_features_ledger_layout``, seed 14, table ``layout_ledger``) runs the same test with the ledger traffic of Partition accounting as one more stream of every phase, 150 requests in each. Its controller also takes six table writes of partitions 6 to 9 in every round of its events, each followed by the counter read against the ledger, and the ledger's counters are compared once more at the final quiet point. Its maintenance commands under traffic and its way power changes wait for the ledger's requests and hold them until they complete, as described there, and the reset of the second phase restarts the ledger. The pool, the failing fill, the regulator window and the ECC steps keep out of the ledger's sets, and the test checks that the storms do. To add less than a minute of CPU to ``make test``, the case runs 400 operations in two phases, the second cut short by the reset, checks the quotas and the probe count at the end only, and runs its quiet invalidate and quiet clean by range only. The other cases draw the same random numbers as before, because their pool and their random sets then have nothing to avoid.

On commit ec555ec, run with ``KN_COVERAGE=1`` as ``make test`` runs them, ``test_random_ledger_layout`` took 12,154 cycles and 17.9 CPU seconds, with 240 ledger requests, 18 table writes under traffic, 20 counter reads and 6 requests that forked the ledger, and ``test_all_features_ledger_layout[14]`` took 26,845 cycles and 31.9 CPU seconds, with 214 ledger requests, 6 table writes under traffic, 7 counter reads and 4 forking requests. Both runs include stash hits on lines of other partitions that set the stash bit and that found the owner at its stash quota, stash misses written around at their own stash quota, core read hits clearing stash bits, and misses served without allocation. The all-feature run also drops ledger lines by way power-downs. The ledger traffic leaves the cycles of the other random and all-feature cases unchanged.

We checked on commit ec555ec that the counter reads can fail, in a copy of the testbench only. A ledger that checks the stash quota of the stashing partition on a stash hit, instead of the line's partition, fails ``test_random_ledger_layout`` at a counter read (slice 0, partition 9 read stash occupancy 2 where that ledger allows 1) and fails ``test_stash_hit_quota_of_line_partition``. A ledger that decides every request with the entry current at its response, without forking, fails ``test_all_features_ledger_layout[14]`` (slice 1, partition 6 read occupancy 3 where that ledger allows 2), so the design did decide a request in flight across a table write with the older entry, which the interface allows.

Size of the full-size run
-------------------------

At the full size a walk of the whole cache is 32,768 operations in every slice, so one such command takes at least 32,768 cycles at INTERNAL_SHARE 16 and 131,072 at 4, and a power change takes 2,048 operations per way. With the operations and rotation of the layout run, the six phases would take about six hours on the shared machine.

The full-size case table keeps all six phases and every kind of step and traffic of the layout run, with these differences:

* 1,200 operations, 20 per port and phase,
* maintenance commands under traffic, the quiet clean and the quiet invalidate by range only, so that the one walk of the whole cache is the final clean-and-invalidate of all lines,
* one WAY_POWER write per phase, as the phase's traffic starts, changing at most two ways, and none in the reset phase: unchanged, one way down, the same way up, one way down, one down and one up,
* the quota and probe checks once at the end instead of after every phase, because each reads the occupancy of 16 x 64 partitions.

The partition and all scopes of the commands and of the quiet invalidate therefore run only at the layout size, and the full size runs the all scope once, in the final clean-and-invalidate.

The estimate below takes every step from a run of the full-size case table at the layout size (seed 21, 23,851 cycles on commit 067a505, run outside ``make`` with ``KN_TB_CASE=full``), which passed with the power masks in another order (one way down, one down and one up, one up, unchanged, one down). The estimate scales each one by what grows with the size: walks and power changes with the ways per slice (x 8), register sweeps with the slices (x 8, about 3 cycles per APB access), initialization with ``NUM_SETS``, and probes with the lines the run touched (about x 1.8). A step whose power change outlasts its traffic takes the time of the power change.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18 18

   * - step
     - layout size, cycles (measured)
     - full size, cycles (estimated)
     - scaling
   * - initialization and the port-error sweep
     - 777
     - 2,600
     - ``NUM_SETS`` + 64
   * - six phases of traffic with the controller, the storms, the reset and the power changes
     - 10,470
     - 25,000
     - power changes x 8, register sweeps x 8
   * - quiet invalidates and cleans by range, with their occupancy samples
     - 1,572
     - 5,000
     - register sweeps x 8
   * - the ten ECC steps of phases 0, 1, 3, 4 and 5
     - 1,968
     - 2,800
     - as at the layout size
   * - the two ECC steps of phase 2, one of them the scrubber's search for its flipped granule
     - 803
     - 15,500 (31,500 at worst)
     - half a pass of the scrubber over the powered ways (a whole pass at worst)
   * - final occupancy of every partition, probes of every touched line
     - 3,490
     - 14,500
     - x 8 and x 1.8
   * - final clean-and-invalidate of all lines
     - 3,982
     - 31,900
     - x 8
   * - final occupancy counters at 0
     - 777
     - 6,200
     - x 8
   * - total
     - 23,851
     - about 103,000 (119,000 at worst)
     -

On commit 71483bd ``test_all_features_full`` took 94,044 cycles and 2,617 CPU seconds, and passed.

Cover points
============

The cover points are cocotb-coverage points sampled in every top-level test. Each test writes its database to ``build/<test>/coverage_<test>_seed<seed>.yml`` and its percentages to ``build/<test>/checks_seed<seed>.json``. ``python3 dv/top/cover_report.py <folder or files>`` merges every ``coverage_*.yml`` it finds, prints each cover point with the hits of every bin, and exits with 1 when any bin has no hit (2 when it finds no database). ``--out merged.yml`` also writes the merged counts. The port and slice bins follow the build that ran, so a layout run is not charged for ports it does not have.

The points below the request points are about events inside the block, which the tests cannot see. They are inferred from what the ports, the memories and the registers show, as the last column says. They record that the stimulus made the condition that causes the event, not that the design took that path.

The result column gives the bins hit and the fewest hits of any bin of the point, with that bin, from the ``make coverage`` of the ``.ci/run`` on commit 3862769 named under Status. The counts are those of ``build/coverage/cover_points.yml``, which sums the databases of the 106 layout-size top-level tests, and ``python3 dv/top/cover_report.py build/coverage/sim`` prints them again bin by bin. The full-size tests are not part of ``make coverage``, so they add no hits, and a failing test writes no database. The run reported exactly the 41 points below and hit all 318 of their bins. Three bins were hit once: ``throttled`` of ``top.regulator`` and ``6_regulated_misses_beside_hits`` of ``top.hazard.review_case``, both by ``test_regulator_throttles_beside_hits``, and ``11_tag_error_pending_way`` of ``top.hazard.review_case``, which ``test_tag_double_pending`` samples after it has checked the responses, the applied flip and the logged events. Two were hit twice: ``write_back_buffer_full`` of ``top.replay.condition``, once by ``test_write_back_buffer_full`` and once by ``test_dirty_evictions_in_flight``, and ``unchanged`` of ``top.power.change``, by ``test_all_features_layout[11]`` and ``test_all_features_full_table_layout`` (seed 21).

.. list-table::
   :header-rows: 1
   :widths: 20 26 36 18

   * - cover point
     - bins
     - observed from
     - result
   * - ``top.request.kind``
     - read, write (2)
     - AR and AW handshakes
     - 2 of 2 hit, fewest 46,578 (write)
   * - ``top.request.length``
     - 0, 1, 2, 3, long (5)
     - AR and AW, AxLEN (long is more than four beats)
     - 5 of 5 hit, fewest 460 (long)
   * - ``top.request.size``
     - 0, 1, 2, 3, 4, 5, 6 (7)
     - AR and AW, AxSIZE
     - 7 of 7 hit, fewest 5,279 (1)
   * - ``top.request.burst``
     - FIXED, INCR, WRAP (3)
     - AR and AW, AxBURST
     - 3 of 3 hit, fewest 479 (FIXED)
   * - ``top.request.unaligned``
     - False, True (2)
     - AR and AW, start address against AxSIZE
     - 2 of 2 hit, fewest 7,638 (True)
   * - ``top.request.line_requests``
     - 0, 1, 2, 3, 4 (5)
     - AR and AW, split by the model's burst rules (0 for a burst answered at the port)
     - 5 of 5 hit, fewest 1,085 (0)
   * - ``top.request.wrap_revisits_line``
     - False, True (2)
     - AR and AW, a WRAP burst that visits one line twice
     - 2 of 2 hit, fewest 390 (True)
   * - ``top.request.slices``
     - 0, 1, 2 (3)
     - AR and AW, slices touched by the burst (0 for a burst answered at the port)
     - 3 of 3 hit, fewest 1,085 (0)
   * - ``top.request.port``
     - 0, 1 (2)
     - AR and AW, the ports of the build
     - 2 of 2 hit, fewest 46,379 (1)
   * - ``top.request.slice``
     - 0, 1 (2)
     - AR and AW, the slice of the first line, the slices of the build
     - 2 of 2 hit, fewest 31,024 (1)
   * - ``top.request.hint``
     - 0, 1, 2, 3 (4)
     - AR and AW, AxUSER hint
     - 4 of 4 hit, fewest 8,130 (2)
   * - ``top.request.exclusive``
     - False, True (2)
     - AR and AW, AxLOCK
     - 2 of 2 hit, fewest 1,514 (True)
   * - ``top.request.stash``
     - False, True (2)
     - AW, stash hint
     - 2 of 2 hit, fewest 518 (True)
   * - ``top.request.atomic``
     - 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15 (16)
     - AW, atomic opcode 0 to 15, 11 to 15 reserved
     - 16 of 16 hit, fewest 4 (12)
   * - ``top.request.shape``
     - burst (3) x length (5) x size (7), 105 bins
     - the cross of burst, length and size
     - 105 of 105 hit, fewest 10 (('FIXED', 'long', 1))
   * - ``top.read.resp``
     - DECERR, EXOKAY, OKAY, SLVERR (4)
     - R beats
     - 4 of 4 hit, fewest 280 (DECERR)
   * - ``top.write.resp``
     - DECERR, EXOKAY, OKAY, SLVERR (4)
     - B responses
     - 4 of 4 hit, fewest 36 (DECERR)
   * - ``top.memory.read_resp``
     - DECERR, OKAY, SLVERR (3)
     - memory R
     - 3 of 3 hit, fewest 32 (SLVERR)
   * - ``top.memory.write_resp``
     - DECERR, OKAY, SLVERR (3)
     - memory B
     - 3 of 3 hit, fewest 11 (DECERR)
   * - ``top.memory.strobes``
     - full, none, partial (3)
     - memory W strobes
     - 3 of 3 hit, fewest 143 (none)
   * - ``top.id.outstanding``
     - 1, 2, 3, 4, 5, 6, 7, 8 (8)
     - AR, reads then outstanding on the ID in the model
     - 8 of 8 hit, fewest 425 (7)
   * - ``top.line.read_kind``
     - answered_at_port, behind_memory_write, fill_error, hit, miss, secondary (6)
     - memory traffic of the line between AR and the last R: a memory read started in that window is a miss, one already outstanding at the AR a secondary, an outstanding memory write a wait behind it, an error response while the line's fill failed a fill error, and no memory read a hit
     - 6 of 6 hit, fewest 325 (fill_error)
   * - ``top.line.write_kind``
     - answered_at_port, fetch_merge, fill_error, full_line_no_read, joined_miss, partial_no_read, write_around (7)
     - as for reads, between AW and B; a write-around is a memory W whose strobes equal the request's bytes of the line
     - 7 of 7 hit, fewest 56 (fill_error)
   * - ``top.replay.condition``
     - fill_merge_closing, line_rmw_in_flight, mshr_table_full, response_fifo_pressure, secondary_list_full, tracked_memory_write, victim_row_rmw_locked, write_back_buffer_full, write_behind_no_allocate_read, write_tracking_full (10)
     - the condition that forces the replay: a 64th memory read of a slice while a request of that slice waits for a line with no read, a ninth request joining one fill, a request within 3 cycles of its line's memory R, a write while a fill started by a no-allocate read is outstanding, 32 memory AWs of a slice waiting for W, 32 no-allocate write-arounds of a slice held at once or 32 dirty evictions held while memory holds W (``test_dirty_evictions_in_flight``), 64 memory writes of a slice outstanding, a read while the port has reads in two slices and RREADY is throttled, a request within 8 cycles of a partial write to its line, a request to another line of the set within 8 cycles of a partial write, and a request while a memory write of its line is outstanding
     - 10 of 10 hit, fewest 2 (write_back_buffer_full)
   * - ``top.hazard.review_case``
     - 10_clean_with_memory_writes_outstanding, 11_tag_error_pending_way, 14_misses_at_quota, 15_one_port_two_slices, 1_same_line_misses, 3_partial_write_then_evicting_miss, 4_exclusive_writes_two_ports, 5_read_of_line_during_write_back, 6_regulated_misses_beside_hits, 7_read_in_write_around_window, 8_fill_error_many_requesters, 9_partial_write_miss_fill_error (12)
     - 1: a request within 5 cycles of its line's memory AR; 3: a miss in the set of a partial write within 8 cycles; 4: exclusive writes of two ports to one line within 5 cycles; 5 and 7: a read while a memory write of its line (full line, or a write-around of part of it) is outstanding; 6: a regulator window that reached its bound while the other partition was served; 8: a failing fill with 8 or more requesters; 9: a partial write answered with its failing fill's error; 10: a maintenance command started while memory writes are outstanding; 11: the directed pending-way tag error; 14: an occupancy sample at the quota; 15: a read while the port has reads in two slices and one of them misses
     - 12 of 12 hit, fewest 1 (11_tag_error_pending_way)
   * - ``top.atomic.op``
     - ADD, AND, CAS, OR, SMAX, SMIN, SWAP, UMAX, UMIN, XOR (10)
     - B of an atomic
     - 10 of 10 hit, fewest 62 (OR)
   * - ``top.atomic.operand_bits``
     - 32, 64 (2)
     - B of an atomic
     - 2 of 2 hit, fewest 472 (32)
   * - ``top.atomic.outcome``
     - cas_kept, cas_swapped, error_response, malformed, okay (5)
     - B of an atomic, CAS compared with BUSER
     - 5 of 5 hit, fewest 17 (error_response)
   * - ``top.atomic.op_by_size``
     - operation (10) x operand bits (2), 20 bins
     - the cross of operation and operand size
     - 20 of 20 hit, fewest 27 (('OR', 64))
   * - ``top.atomic.malformed``
     - alignment, burst, length, lock, opcode, size (6)
     - B of a malformed atomic, by its first flaw
     - 6 of 6 hit, fewest 14 (length)
   * - ``top.exclusive.outcome``
     - read_across_lines, read_error, read_exokay, write_across_lines, write_exokay, write_failed (6)
     - R and B of locked requests
     - 6 of 6 hit, fewest 7 (read_error)
   * - ``top.stash.outcome``
     - full_line_no_read, ignored_on_core_port, no_allocate, partial_fetch_merge, partial_hit, written_around (6)
     - B and memory traffic of stash-hinted writes
     - 6 of 6 hit, fewest 22 (no_allocate)
   * - ``top.ecc.event``
     - data_double_atomic, data_double_evicted, data_double_healed, data_double_partial_write, data_double_read, data_single_read, data_single_scrub, tag_double_other_way, tag_double_pending_way, tag_single_lookup (10)
     - the injecting test, after it checked the response
     - 10 of 10 hit, fewest 5 (data_single_scrub)
   * - ``top.ecc.log_kind``
     - data_corr, data_uncorr, mem_read, mem_write, tag_corr, tag_uncorr (6)
     - every valid ERR_LOG_INFO read
     - 6 of 6 hit, fewest 6 (tag_corr)
   * - ``top.ecc.log_scrub``
     - False, True (2)
     - every valid ERR_LOG_INFO read, SCRUB field
     - 2 of 2 hit, fewest 6 (True)
   * - ``top.maint.op``
     - clean, clean_invalidate, invalidate (3)
     - MAINT_CMD writes
     - 3 of 3 hit, fewest 20 (invalidate)
   * - ``top.maint.scope``
     - all, partition, range (3)
     - MAINT_CMD writes
     - 3 of 3 hit, fewest 13 (partition)
   * - ``top.maint.under_traffic``
     - False, True (2)
     - MAINT_CMD writes, with requests outstanding or not
     - 2 of 2 hit, fewest 29 (True)
   * - ``top.maint.command``
     - operation (3) x scope (3), 9 bins
     - the cross of operation and scope
     - 9 of 9 hit, fewest 3 (('invalidate', 'all'))
   * - ``top.power.change``
     - down, down_and_up, unchanged, up (4)
     - WAY_POWER writes against the previous mask
     - 4 of 4 hit, fewest 2 (unchanged)
   * - ``top.regulator``
     - enabled, throttled (2)
     - PART_REGULATOR writes (enabled); a window whose misses reached BURST + RATE x T / 256 with misses still waiting (throttled)
     - 2 of 2 hit, fewest 1 (throttled)

Cases 2, 12, 13 and 16 of the design review are about the MSHR append, throughput budgets and layout, which the unit tests, the performance tests and ``make pnr`` cover, so they have no cover point here.

Code coverage
=============

``make test`` builds every unit and top-level model with Verilator's ``--coverage-line`` (``KN_COVERAGE=1`` in ``dv/kn_sim.py``, into model folders ending in ``_cov`` under ``build/coverage/sim``) and has each run write its own ``coverage.dat``. Line coverage only adds counters, so the models keep their assertions and the tests and their expected-failure marks run exactly as without it. ``make coverage`` runs ``make test`` first unless it has already run in the same ``make`` call, and then reports on that run without simulating anything: ``scripts/coverage.py --report-only`` merges the files with ``verilator_coverage`` and counts over the SystemVerilog files under ``rtl/``. A coverage report therefore always belongs to a complete run of the CI tests, and ``make ci`` runs the tests once.

Verilator places one point on each statement block and one on each arm of a decision. A line counts once per file if any point covers it, in any instance and any build, and it is hit if any of those points was reached. A branch is one arm of an ``if``, ``else``, ``else if``, ``case`` item or ``?:`` operator, counted once per source location. An ``if`` without ``else`` has an implicit ``else`` arm, so a condition that is never false shows up as a missed branch.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - left out of the count
     - reason
   * - ``rtl/checkers/``
     - bound checker modules, which hold assertions and their helpers rather than design logic
   * - ``rtl/common/kn_ram_1rw.sv``, ``rtl/common/kn_ram_1r1w.sv``
     - behavioral RAM models for simulation; the ASAP7 build replaces them with the macro tiling
   * - ``rtl/common/asap7/sim/``
     - simulation models of the ASAP7 macros

The target fails when lines or branches are below 90%, when any bin of any cover point has no hit, when the top-level tests wrote no cover database, when pytest fails or left no status, when a run left no ``coverage.dat`` (every run leaves a marker in its folder first, so a crashed run is seen), or when a file under ``rtl/`` that holds a module was read by no coverage build. A module of continuous assignments and instances only (``kn_top``, ``kn_dist``) has no point of its own and is listed as such. Its outputs are in ``build/coverage/``: ``report.txt`` and ``report.json`` (per file and total, the exclusions, the runs without data and the test time), ``merged.dat``, ``merged.info`` (lcov format), ``annotated/`` (the sources with their counts) and ``cover_points.yml``, the hits of every bin summed over the top-level tests' databases as ``dv/top/cover_report.py`` sums them. The report lists every cover point with its bins hit and names each bin without a hit.

Mutants
=======

``dv/mutants.tsv`` holds 30 one-line faults drawn across the units by ``scripts/mutants.py draw``. Each row gives the file, the line, the old and the new text and the one test that must fail when the new text replaces the old in a copy of ``rtl/``. ``make mutants-ci`` runs the rows of the units listed in ``dv/mutants_enabled.txt``, every unit now, each in its own folder under ``build/mutants`` (``MUTANT_JOBS`` at a time). A row is killed when its test fails. A build error, a line that is gone and a wall-clock time-out fail the run.

A mutant that no test can kill needs a proof or a written waiver, and the table holds at most two written waivers. A proof is named in the waiver column and runs again in every ``make mutants-ci`` against the mutant copy, after the row's test has passed. ``eqy TOP`` proves TOP equivalent with eqy. ``sby TOP HARNESS NAME=VALUE ...`` runs a SymbiYosys miter from ``formal/equivalence`` with those parameters. The miter instantiates TOP from the repository and ``TOP_gate``, which is the mutant copy of TOP renamed. It proves equal outputs by 1-induction with smtbmc and bitwuzla, from a first cycle in reset and the same power-up contents in every flop without a reset.

Row 23 sets the reset value of ``trk_wsent_q`` in ``kn_mem_trk`` to all ones. Every read of the flag is gated by the valid bit of its tracking entry, and the allocation that sets valid clears the flag, so the mutant is equivalent. Its miter ``formal/equivalence/kn_mem_trk_wsent.sv`` runs with 4 tracking entries (``WB_DEPTH`` 4 sizes only the index of the data entries). The induction needs every flop of the two sides equal, except that the sent flags need only agree for valid entries. The argument above does not depend on the number of entries. At the slice's own size (``WB_DEPTH`` 32, ``TRK_DEPTH`` 64) the miter passed on commit 124efb1 in 7 min 44 s on a machine loaded about six times over, which is too long for CI, so the row keeps the small size.

Performance
===========

The measurements run in ``dv/top/test_perf.py`` (and ``test_partition_isolation``) with the rest of the top-level tests under ``make test``, or alone with ``pytest -m top dv/top/test_perf.py``. Each prints its figure and writes it to ``build/<test>/figures.json``. A missed target fails the test. The figures of the last run are in *Knighton-LLC system-level cache*, section "Measured results", with the full-size measurements of ``make test-full``.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - test
     - measurement
     - target
   * - ``test_read_hits``
     - random read hits to one slice, one offered per cycle, lines returned per cycle over 20,000 cycles
     - at least 0.95
   * - ``test_hit_mix_strobed``
     - the same with two reads to one write, half of the writes strobed, from one writing port
     - at least 0.85
   * - ``test_full_line_write_stream``
     - one port writing whole lines to one slice
     - at least 0.5
   * - ``test_miss_stream_clean``
     - read misses to one slice, every victim clean, memory 80 cycles, lines per cycle
     - at least 0.70
   * - ``test_miss_stream_clean_with_hits``
     - the same with a hit to the same slice and port every fourth miss
     - at least 0.70
   * - ``test_miss_stream_dirty``
     - read misses to one slice, every victim dirty, memory 80 cycles
     - at least 0.50
   * - ``test_hit_latency``
     - unloaded read hit, AR handshake to first R beat, worst port and slice
     - at most 14 cycles
   * - ``test_partition_isolation``
     - hit-rate drop of an 8-way partition at 75% of its ways while another partition streams misses
     - at most 2 points
   * - ``test_dirty_evictions_in_flight``
     - dirty evictions of one slice in flight at once, while memory holds W and then B for 500 cycles, memory 80 cycles otherwise
     - at least 32
   * - ``test_misses_in_flight``
     - memory reads of one slice in flight at once, memory 400 cycles
     - 64

The miss streams first fill the slice with resident lines (clean or dirty) and then read new lines with the retain hint, which inserts them at RRPV 0, so every victim of the stream is a resident line.

The two in-flight tests count at the memory port of slice 0. A memory read is in flight from its AR handshake to its R handshake, and 64 is also the most that a memory port may have (*Knighton-LLC interface*, section "Memory ports"), so ``test_misses_in_flight`` requires exactly 64. It also records in ``build/misses_in_flight/checks_seed<seed>.json`` how many cycles had 64 reads out between the first such cycle and the last memory read (1,349 of 1,633, 62.75 on average, on commit 9351b4d). ``test_dirty_evictions_in_flight`` fills the sets with dirty lines at RRPV 2, so every miss evicts one of them, and an eviction is in flight from the miss until the B of its write-back. While W is held the slice presents only one write-back on AW and keeps the others in its write-back buffer, so the count of evictions started is the larger of the misses answered and the write-back AWs accepted. The W phase thus counts evictions while only one memory write is visible at the port, and the B phase counts memory writes in flight. The test samples the ``write_back_buffer_full`` cover bin when the W phase reaches 32, because the port observer cannot see that buffer fill with evictions.

MON_REPLAY_BACKSTOP counts the replay-queue entries of the selected slice that were woken by the replay backstop rather than by their event, and in the traffic of these targets it must stay at 0 (*Knighton-LLC interface*, section "Monitors"). Each of the ten tests above therefore reads MON_REPLAY_BACKSTOP of every slice right after its measurement, before the final clean, records the counts in ``build/<test>/checks_seed<seed>.json`` and fails when any count is not 0. ``test_replay_backstop_after_reset`` checks that the register reads 0 after reset, and ``test_replay_backstop_slow_memory`` that it counts the retries of a request held longer than the backstop, so a count that never moves is not mistaken for a pass. The testbench takes the register from the header and fails when the header's offset or fields differ from those of the specification.

Status
======

The last ``.ci/run`` ran on commit 3862769, whose RTL and tests are the current ones. The full-size tests ran on that commit and on commit 3314c15, whose design RTL is the same. The netlist smoke test is of older RTL, as the table says.

.. list-table:: Last runs
   :header-rows: 1
   :widths: 30 12 58

   * - run
     - commit
     - result
   * - ``.ci/run`` with an empty HOME on a clean clone, eight cores of a machine that also carried a layout, the full-size tests and the layout-size synthesis of ``kn_top``
     - 3862769
     - passed in 47 min 47 s. ``make test``: 451 tests in 1,984 s, all passed. ``make formal``: all nine tasks. ``make mutants-ci``: 27 of the 30 rows killed, row 23 proved equivalent, rows 8 and 9 left to their waivers. ``make coverage``: 96.4% of the lines (3,908 of 4,053) and 96.8% of the branches (1,607 of 1,660) against 90%, and every one of the 318 bins of the 41 cover points hit, merged from 106 top-level databases. The test results in the tables under Tests and the cover-point counts under Cover points are those of this run
   * - ``make test-full FULL_JOBS=4``
     - 3314c15
     - ten of the 11 full-size tests passed in 1 h 47 min. ``test_all_features_full`` stopped at time 0 on ``kn_slice_chk.a_inval_commit_picked`` in slice 15, before the first reset, because the hierarchical block of ``kn_slice`` had turned its checks on from the random initial state. Their figures are in *Knighton-LLC system-level cache*, section "Measured results"
   * - ``test_all_features_full`` alone (``python3 -m pytest -m full dv/top/test_allfeature.py``)
     - 3862769
     - passed in 1 h 0 min, with the checks turned on only at a clock edge inside reset (``kn_chk_reset``)
   * - ``make gls-top``
     - 96c09ec
     - passed (*Synthesis and layout*, section "Gate-level check")
   * - ``make gls``
     - 3f541a6
     - passed on all 25 blocks (*Synthesis and layout*, section "Gate-level check")
   * - ``make model``
     - 5fcae80, whose models are the current ones
     - passed (*Protocol models*)

Three directed tests reach cover bins that would otherwise be hit only by random traffic or the all-feature test: ``test_write_back_buffer_full`` (a full write-back buffer), ``test_atomics_reserved_opcodes`` (opcodes 12 to 14) and ``test_regulator_throttles_beside_hits`` (the throttled regulator and design review case 6).
