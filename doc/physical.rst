Synthesis and layout
====================

The block is built for ASAP7 with the OpenROAD flow scripts, using the
platform's fakeram and fakeregfile macros for the RAMs. The RAM wrappers
``kn_ram_1rw`` and ``kn_ram_1r1w`` keep arrays of up to 4,096 bits in flops and
tile anything larger from the macros (rtl/common_asap7.f). The full-size design
is synthesized and timed as a whole. The layout build (two slices of 256 KiB
and two request ports) is about 2 x 150,000 cells plus macros, which is more
than one layout run on our machines can take, so ``make pnr`` places and routes
it unit by unit, every unit from the same configuration and SDC.

Flow
----

Every run calls the stock flow with syn/config.mk and syn/constraint.sdc. The
make variables pick the unit and its size, and the build folders are kept
outside the repository in ``../build/syn/<unit>`` (``SYN_BUILD`` moves them).

.. list-table::
   :header-rows: 1

   * - command
     - what it runs
   * - ``make synth``
     - ``kn_top`` at the full size, with the hierarchy kept
   * - ``make synth UNIT=kn_tagpipe``
     - one unit (or a list) at the full size, ``SIZE=layout`` for the layout size
   * - ``make pnr UNIT=kn_ingress``
     - one unit at the layout size, from synthesis to the final report, then the sign-off check
   * - ``make pnr``
     - every unit of the layout build in turn
   * - ``make gls``
     - the reset check of the synthesized layout-size ``kn_csr`` netlist in Icarus

Sources come from the unit's file list, read after rtl/common_asap7.f. The
behavioral RAMs of rtl/common.f and the macro models of rtl/common_asap7_sim.f
are dropped from every synthesis list, and a file listed twice is read once.
Synthesis uses the slang front end and the flow's own mapping (``SYNTH_ARGS =
-noabc`` only removes the generic ABC pass of ``synth``), with no adder map.
``kn_top`` and ``kn_slice`` keep their hierarchy and every other unit is
flattened.

After synthesis a run times the netlist at the slow corner with OpenSTA in
OpenROAD (syn/timing.tcl) and writes ``kn_synth_timing.rpt`` beside the flow's reports:
cells, area, worst slack, and the worst path of each of the three worst
signals (bits of one bus count as one signal), then the worst flop-to-flop
path. Reset pins are not timed at this point because the reset net is not yet
buffered. After a layout run the same script checks sign-off on the routed
design with extracted parasitics and fails the target unless every signal net
is routed, the router reports no DRC violation, and setup, hold, recovery and
removal slack are non-negative at both corners. ``PNR_STAGE=grt`` stops a
layout run after global routing, and such a run always ends in a failure
because it was not signed off. A unit of more than 40,000 cells after
synthesis (``PNR_MAX_CELLS``) is refused before floorplan, because a layout
of about 60,000 cells needs 18 GB, which is all a run can have here.

Configurations
--------------

.. list-table::
   :header-rows: 1

   * - build
     - parameters
     - used by
   * - full size
     - the package defaults (10 ports, 8 core ports, 16 slices, 2,048 sets)
     - ``make synth``
   * - layout
     - ``NUM_PORTS`` 2, ``NUM_CORE_PORTS`` 1, ``NUM_SLICES`` 2, ``NUM_SETS`` 256
     - ``make pnr``, ``make synth SIZE=layout``, ``make gls``

A unit gets those of the four parameters that it declares. The units of the
layout build are ``kn_csr``, ``kn_maint``, ``kn_ingress``, ``kn_tagpipe``
(with ``kn_repl``, ``kn_stash`` and ``kn_atomic`` inside), ``kn_mshr``,
``kn_mem``, ``kn_data`` and ``kn_dist``.

The slow corner (``WC``, 0.63 V, 100 C) drives optimization and both corners
(``WC`` and ``BC``) are checked at sign-off. The macros have one library each,
which is read for both corners. The floorplan uses 40% core utilization, a
placement density of 0.60 and a 2 um halo around every macro.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - constraint
     - value
     - reason
   * - clock ``clk_i``
     - 2,350 ps
     - the 425 MHz target
   * - input and output delay, max
     - 705 ps (30%)
     - most unit boundaries are registered on one side, so the far side gets 30% and a feedthrough keeps 40%
   * - input delay, min
     - 30 ps
     - the fast-corner clock-to-output of an ASAP7 flop (about 32 ps)
   * - output delay, min
     - -30 ps
     - the same promise from the sending side, so both sides of a boundary check hold against one number
   * - ``rst_ni`` in ``kn_top``
     - false path
     - see below

Paths that cross units are timed whole only in the ``kn_top`` synthesis, so a
unit that passes with this budget can still fail there, and that result
decides.

The one exception is the reset port of ``kn_top``. There ``rst_ni`` reaches
only the reset synchronizer, which is cleared asynchronously and releases the
reset two cycles after ``rst_ni`` rises, so the port itself has no timing
relation to the clock and is declared a false path. The synchronizer output is
an ordinary flop output and is timed for recovery and removal at every reset
pin. In a unit build ``rst_ni`` stands for that synchronizer output, so it gets
the port delays of every other input and no exception.

Gate-level check
----------------

``make gls`` synthesizes ``kn_csr`` at the layout size and simulates the
netlist in Icarus with the platform's RVT cell models and the macro models
(syn/gls_tb.sv). Every flop starts at X. The test holds reset for four
cycles, checks that every control output (PREADY, PSLVERR, the interrupt, the
partition write, maintenance start, injection, status request, error ready and
the slice configuration) is known in every cycle from then on, reports the
slices initialized after 272 cycles and reads CONFIG, which must return
0x08020102 as the register map gives it for the layout build. The target fails
unless the test prints ``GLS PASS``. A top-level gate-level test waits for a
``kn_top`` netlist.

Results
-------

Every figure below names the command that measured it. Synthesis figures
come from ``kn_synth_timing.rpt`` at the slow corner, before placement and
without wire load, so high-fanout nets are still unbuffered and the slack is
only a guide. Cells include macros, and the area is standard cells plus
macros.

.. list-table:: Synthesis at the layout size
   :header-rows: 1

   * - unit
     - cells (macros)
     - area (um2)
     - worst slack (ps)
     - worst flop-to-flop slack (ps)
     - measured by
   * - ``kn_csr``
     - 8,030 (2)
     - 1,549
     - 690
     - 1,496
     - ``make synth UNIT=kn_csr SIZE=layout``
   * - ``kn_maint``
     - 4,187 (0)
     - 581
     - 797
     - 1,339
     - ``make synth UNIT=kn_maint SIZE=layout``
   * - ``kn_ingress``
     - 47,611 (9)
     - 8,448
     - 122
     - 1,002
     - ``make synth UNIT=kn_ingress SIZE=layout``
   * - ``kn_tagpipe``
     - 152,932 (34)
     - 31,347
     - -68
     - 342
     - ``make synth UNIT=kn_tagpipe SIZE=layout``
   * - ``kn_mshr``
     - 125,392 (4)
     - 15,570
     - 235
     - 1,154
     - ``make synth UNIT=kn_mshr SIZE=layout SYNTH_MEMORY_MAX_BITS=4736``
   * - ``kn_mem``
     - 86,389 (9)
     - 13,350
     - 212
     - 1,064
     - ``make synth UNIT=kn_mem SIZE=layout``
   * - ``kn_data``
     - 185,751 (192)
     - 319,142
     - -1,864
     - -1,368
     - ``make synth UNIT=kn_data SIZE=layout``
   * - ``kn_dist``
     - 223,283 (18)
     - 36,375
     - 564
     - 567
     - ``make synth UNIT=kn_dist SIZE=layout``

``kn_mshr`` only synthesizes with the flow's memory limit raised, because its
64-entry record table (64 x 74 bits) is an unpacked array that Yosys infers as
a 4,736-bit memory before mapping it to flops. The table is a CAM and belongs
in flops, so the figure above is what the RTL intends. Declaring the array
packed removes the need for the override.

.. list-table:: Layout at the layout size
   :header-rows: 1

   * - unit
     - standard cells
     - core utilization
     - setup slack WC / BC (ps)
     - hold slack WC / BC (ps)
     - unrouted nets, DRC
     - measured by
   * - ``kn_maint``
     - 5,988
     - 48%
     - 725 / 882
     - 7.8 / 12.1
     - 0, 0
     - ``make pnr UNIT=kn_maint``
   * - ``kn_csr``
     - 10,666 and 2 macros
     - 45%
     - 481 / 735
     - 31.9 / 8.4
     - 0, 0
     - ``make pnr UNIT=kn_csr``

The ``kn_maint`` run took 62 minutes on a heavily shared machine with a peak of
3.7 GB, and the ``kn_csr`` run, with its two fakeregfile macros placed, took 43
minutes with a peak of 5.4 GB.

Worst paths
~~~~~~~~~~~

The depth counts cells between the launching flop (or input port) and the
capturing flop (or output port). Ports carry the 705 ps budget of the SDC.

.. list-table::
   :header-rows: 1

   * - unit
     - slack (ps)
     - depth
     - from
     - to
     - logic
   * - ``kn_csr``
     - 690
     - 7
     - ``slice_csr_err_valid_i[0]``
     - ``csr_slice_err_ready_o[1]``
     - error-log arbitration between the slices, valid to ready
   * - ``kn_csr``
     - 885
     - 15
     - ``apb_paddr_i[8]``
     - ``csr_slice_maint_cmd_o`` flop
     - APB address decode into the maintenance command register
   * - ``kn_csr``
     - 913
     - 14
     - ``apb_paddr_i[5]``
     - ``rsp_rdata_q``
     - APB read multiplexer
   * - ``kn_maint``
     - 797
     - 17
     - ``csr_slice_cfg_i[14]`` (way power)
     - ``set_q``
     - way power change detection starting the walker
   * - ``kn_maint``
     - 814
     - 16
     - ``csr_slice_cfg_i[14]``
     - ``ways_left_q``
     - the same, into the way list
   * - ``kn_maint``
     - 864
     - 15
     - ``csr_slice_cfg_i[14]``
     - ``walk_op_q``
     - the same, into the walk operation
   * - ``kn_ingress``
     - 122
     - 16
     - ``data_ingress_bubble_req_i``
     - ``ingress_tagpipe_op_o``
     - fill bubble request through the pick priority and the operation multiplexer, combinational to the tag pipeline
   * - ``kn_ingress``
     - 422
     - 13
     - ``data_ingress_bubble_req_i``
     - ``ingress_maint_ready_o``
     - the same priority into the maintenance ready
   * - ``kn_ingress``
     - 471
     - 12
     - ``data_ingress_bubble_req_i``
     - ``ingress_data_fix_ready_o``
     - the same priority into the ECC-correction ready
   * - ``kn_tagpipe``
     - -68
     - 36
     - ``maint_tagpipe_pwr_down_i[4]``
     - ``entry_t4_q``
     - way power-down mask through the victim candidates, the RRIP victim choice and the T3 decision into the T4 register
   * - ``kn_tagpipe``
     - -40
     - 35
     - ``maint_tagpipe_pwr_down_i[4]``
     - ``dec_t4_q``
     - the same path into the T4 decision register
   * - ``kn_tagpipe``
     - -16
     - 34
     - ``maint_tagpipe_pwr_down_i[4]``
     - ``tagpipe_data_ack_reserve_t4_o`` flop
     - the same path into the acknowledgement reservation
   * - ``kn_mshr``
     - 235
     - 14
     - ``tagpipe_mshr_line_t2_i[16]``
     - ``mshr_tagpipe_idx_t2_o[4]``
     - 64-entry line CAM and index encoder, combinational to T2
   * - ``kn_mshr``
     - 236
     - 15
     - ``tagpipe_mshr_line_t2_i[3]``
     - ``mshr_tagpipe_pending_info_t2_o``
     - set compare and the per-way OR of matching records
   * - ``kn_mshr``
     - 243
     - 13
     - ``tagpipe_mshr_line_t2_i[16]``
     - ``mshr_tagpipe_sec_count_t2_o[3]``
     - line CAM into the secondary count
   * - ``kn_mem``
     - 212
     - 15
     - ``mshr_mem_req_i[55]``
     - ``mem_mshr_req_ready_o``
     - read line against the write-tracking table (one transaction per line), valid to ready
   * - ``kn_mem``
     - 215
     - 13
     - ``tagpipe_mem_line_t2_i[29]``
     - ``mem_tagpipe_wb_fwd_t2_o``
     - write-back buffer compare for read-after-evict forwarding
   * - ``kn_mem``
     - 239
     - 14
     - ``tagpipe_mem_line_t2_i[29]``
     - ``mem_tagpipe_wb_fwd_idx_t2_o``
     - the same compare into the youngest-entry index
   * - ``kn_dist``
     - 564
     - 25
     - ``s_axi_awsize_i[2]``
     - ``u_tracker.pending_q``
     - write burst split into the write-response tracker
   * - ``kn_dist``
     - 567
     - 30
     - ``u_rdata_buf`` read index
     - ``u_rob.tail_valid_q``
     - response buffer pop into the reorder buffer insertion
   * - ``kn_dist``
     - 567
     - 28
     - ``u_rdata_buf`` read index
     - ``u_rob.head_q``
     - the same, into the reorder buffer head
   * - ``kn_data``
     - -1,864
     - 29
     - ``tagpipe_data_ack_reserve_t4_i``
     - bank 0 way 13 macro ``ce_in``
     - T4 reservation through the bank arbitration into the macro enables, with an unbuffered 49-load enable net (1.56 ns of the path)
   * - ``kn_data``
     - -1,343
     - 31
     - ``tagpipe_data_ack_reserve_t4_i``
     - bank 3 way 0 macro ``addr_in``
     - the same arbitration into the macro address
   * - ``kn_data``
     - -1,368
     - 31
     - ``u_merge.slot_line_q``
     - bank 0 way 13 macro ``ce_in``
     - fill merge slot through the bank arbitration into the macro enables (worst flop-to-flop path)

Among the thousand worst endpoints of ``kn_data`` only the two signals above
appear, so its third row is the worst flop-to-flop path.

The ``kn_data`` figures in these tables are those of the version without bank
command registers. Every bank access is now loaded into a register that alone
drives the macro pins, so the three paths above end at flops. The synthesis of
that version (``make synth UNIT=kn_data SIZE=layout``) was started, but it was
stopped after almost two hours in ABC mapping on the shared machine, so its
slack and cell count have not been measured.

Open issues
~~~~~~~~~~~

Two units miss the 2.35 ns clock after synthesis and must be pipelined in the
RTL. ``kn_data`` missed by 1.86 ns, and by 1.37 ns on a flop-to-flop path,
because the bank arbitration drove the macro enables and addresses
combinationally from the tag pipeline and the fill merge. The bank command
registers that remove those paths are in, but not yet measured (above). ``kn_tagpipe``
misses by 68 ps on the victim path from the way power-down input. That input
comes straight from a flop in ``kn_maint``, so the path may pass inside the
slice, but the unit result stands until the ``kn_top`` synthesis shows it.

Only ``kn_csr`` and ``kn_maint`` are under the 40,000-cell layout limit. The
other units are refused by ``make pnr`` until they are split or reduced. The
largest contributors are flop tables that could be RAMs or could be shared:

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - largest contributors
   * - ``kn_dist``
     - 223,283
     - response data buffers (8,336 flops) and the atomic result table of the write tracker (8,192 flops) of the two ports, reorder buffer link state
   * - ``kn_data``
     - 185,751
     - 576-bit datapaths: the read multiplexers over the 16 way RAMs of each bank, the row encoders and decoder, the fill merge line slots (2,408 flops) and the response FIFO (2,100 flops)
   * - ``kn_tagpipe``
     - 152,932
     - per-partition hit, miss and occupancy counters (8,192 flops), the partition table in flops (3,072), the exclusive monitor lines (2,688) and the T2 to T6 operation registers
   * - ``kn_mshr``
     - 125,392
     - the 64-entry record table and the per-way OR of matching records for the pending-way lookup
   * - ``kn_mem``
     - 86,389
     - two copies of the 64 tracked write lines (``u_stat.lines_q`` and ``u_wr.trk_line_q``, 2,688 flops each) and the W FIFO (1,761 flops)
   * - ``kn_ingress``
     - 47,611
     - the per-port two-line data FIFOs (2,304 flops) and the 64 token buckets in flops (2,560)

Not run yet
~~~~~~~~~~~

``make synth`` of the full-size ``kn_top`` was started but was stopped after
85 minutes, still in the coarse synthesis passes, so the full-size figures and the timing of
the paths that cross units are missing. The units were not synthesized at the
full size either. ``make pnr`` has been signed off for ``kn_maint`` and
``kn_csr``, the two units under the layout limit. The gate-level check runs on the
``kn_csr`` netlist, not on ``kn_top``.

Full-size synthesis keeps the hierarchy so that shared units are synthesized
once, but ``kn_slice`` takes its slice index as a parameter (for ``kn_maint``),
which makes sixteen different slice modules. Only the slice glue and
``kn_maint`` are repeated, because the other units have the same parameters in
every slice.
