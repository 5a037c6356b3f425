Synthesis and layout
====================

The block is built for ASAP7 with the OpenROAD flow scripts, using the
platform's fakeram and fakeregfile macros for the RAMs. The RAM wrappers
``kn_ram_1rw`` and ``kn_ram_1r1w`` keep arrays of fewer than 4,096 bits in flops and
tile anything larger from the macros (rtl/common_asap7.f). The full-size design
is synthesized and timed as a whole. The layout build (two slices of 256 KiB
and two request ports) is about 2 x 150,000 cells plus macros, which is more
than one layout run on our machines can take, so ``make pnr`` places and routes
it unit by unit, every unit from the same configuration and SDC. A unit that
stays over the layout limit is laid out as its replicated part instead, from
the same configuration and SDC.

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
     - one unit or replicated part at the layout size, from synthesis to the final report, then the sign-off check
   * - ``make pnr``
     - every unit of the layout build in turn
   * - ``make gls``
     - the reset check from X of every laid-out unit's layout-size netlist in Icarus
   * - ``make gls-top``
     - the top-level smoke test on the layout-size ``kn_top`` netlist in Verilator

Sources come from the unit's file list, read after rtl/common_asap7.f. The
behavioral RAMs of rtl/common.f and the macro models of rtl/common_asap7_sim.f
are dropped from every synthesis list, and a file listed twice is read once.
Synthesis uses the slang front end and the flow's own mapping (``SYNTH_ARGS =
-noabc`` only removes the generic ABC pass of ``synth``), with no adder map.
``kn_top``, ``kn_slice`` and ``kn_data`` keep their hierarchy and every other
unit is flattened. ABC did not finish on ``kn_data`` flattened (185,751 cells
before its bank command registers) within an hour, while its modules mapped one
by one took 14 to 25 minutes of Yosys time on the loaded machine. In a hierarchical build the front end runs with instance caching
(``--disable-instance-caching=false``), so instances with the same parameters
share one module. Without it the slang front end copies every instance, and
the full-size ``kn_top`` read as sixteen slices with all their units. With it
a read of the full-size design with the synthesis front end holds
``kn_slice`` and each unit inside it once and ``kn_dist_port`` once per port
kind. Modules larger than about 1,000
NAND2 equivalents keep their hierarchy (the platform's
``SYNTH_MINIMUM_KEEP_SIZE``) and smaller ones are flattened into their parent.

After synthesis a run times the netlist at the slow corner with OpenSTA in
OpenROAD (syn/timing.tcl) and writes ``kn_synth_timing.rpt`` beside the flow's reports:
cells, area, worst slack, and the worst path of each of the three worst
signals (bits of one bus count as one signal), then the worst flop-to-flop
path. For ``kn_top`` it adds a line per unit with the cells, macros and area of
the unit's first instance and the worst slack of any path ending in any of its
instances, taken from the 20,000 worst endpoints, and for ``kn_data`` a line of
the same kind per module (one bank, the issue, the bank port, the read stage,
the fill merge, the line response FIFO and the ALU). The netlist is timed flat
in both cases, so paths between modules are timed whole. Reset pins are not timed at
this point because the reset net is not yet buffered. After a layout run the same script checks sign-off on the routed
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

A unit gets those of the four parameters that it declares. ``kn_slice``
declares none and takes its sizes from ``kn_cfg_pkg``, so a run also reads
rtl/kn_cfg_full.f or rtl/kn_cfg_layout.f according to its size. The units of the
layout build are ``kn_csr``, ``kn_maint``, ``kn_ingress``, ``kn_tagpipe``
(with ``kn_repl``, ``kn_stash`` and ``kn_atomic`` inside), ``kn_mshr``,
``kn_mem``, ``kn_data`` and ``kn_dist``.

``kn_dist`` holds its ports and the two response buffer units
``kn_dist_rsp``, one for read lines and one for acknowledgements, and the
wiring between them and the networks. It is laid out as one ``kn_dist_port``
(``make pnr UNIT=kn_dist_port``): a core port with its burst split, reorder
buffer, write tracker and network source side. The I/O port differs from it
only in the stash bit of its write split. ``kn_dist_rsp`` is a part of its own
whose default width is that of the read-line lane (``make synth
UNIT=kn_dist_rsp``), and it is laid out on its own (``make pnr
UNIT=kn_dist_rsp``). A replicated part is synthesized with the
parameters of the layout build that it declares and its own defaults for the
rest, and it is built from the unit file list that holds its module, so any
module can be named in ``UNIT``. ``kn_data`` is meant to be laid out as one
data bank with its stages in the same way once that part is a module of its
own.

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
   * - reference of the port delays in a unit build
     - the clock at one of the unit's registers
     - the units on both sides of a port hang off one balanced tree, see below
   * - ``rst_ni`` in ``kn_top``
     - false path
     - see below

Paths that cross units are timed whole only in the ``kn_top`` synthesis, so a
unit that passes with this budget can still fail there, and that result
decides.

In a unit build the port delays are given with a reference pin, the clock pin
of one of the unit's own registers. Before clock tree synthesis the clock is
ideal and the reference adds nothing. After it, an input is launched and an
output captured at the clock's arrival at that pin, as they would be by the
flops of the neighbouring unit, which sit on the same balanced tree. Timed
from the ideal edge instead, the unit's whole insertion delay counts against
hold at every input and against setup at every output: on ``kn_ingress``
(about 300 ps of insertion delay) hold repair ran out of its buffer allowance
after 8,855 buffers on the port FIFOs, and ``kn_csr`` took 1,162 hold
buffers at its inputs. The reference moves the budget the other way for input
setup and output hold by the same amount, so nothing is gained for free. The
tree's skew between the reference pin and the other registers is left to the
30 ps minimum delay. ``kn_top`` keeps the ideal edge at its ports.

The one exception is the reset port of ``kn_top``. There ``rst_ni`` reaches
only the reset synchronizer, which is cleared asynchronously and releases the
reset two cycles after ``rst_ni`` rises, so the port itself has no timing
relation to the clock and is declared a false path. The synchronizer output is
an ordinary flop output and is timed for recovery and removal at every reset
pin. In a unit build ``rst_ni`` stands for that synchronizer output, so it gets
the port delays of every other input and no exception.

Gate-level check
----------------

``make gls`` synthesizes every unit of ``GLS_UNITS`` at the layout size and
simulates its netlist in Icarus with the platform's RVT cell models and the
macro models. These are the units that ``make pnr`` lays out. The testbench
syn/gls/kn_gls_tb.sv is the same for every unit. Every flop starts at X, reset
is held for four cycles, and every control output of the unit must be known at
every rising edge from the first one in reset to the end of the run. A wrapper
per unit, syn/gls/<unit>.sv, ties the unit's inputs to idle values, names its
control outputs and runs a short sequence of its own after reset. The target
fails unless every unit prints ``GLS PASS``. A unit that joins the layout
build gets a wrapper and an entry in ``GLS_UNITS``. The wrappers of
``kn_ingress`` and ``kn_dist_rsp`` passed on the netlists of their layout runs
with the same Icarus command, run by hand, and on the RTL in Verilator; the
whole ``make gls`` has not been run since they joined.

.. list-table::
   :header-rows: 1

   * - unit
     - control outputs
     - sequence after reset
   * - ``kn_csr``
     - PREADY, PSLVERR, the interrupt, the partition write, the slice configuration, maintenance start, injection, status request and error ready
     - the slices report initialization after 272 cycles, then CONFIG is read and must return 0x08020102, the layout build's value in the register map
   * - ``kn_maint``
     - maintenance done, way power, the ingress valid, the allocation ways, tag and data power-down and way initialization
     - 300 idle cycles, after which every way must be powered and nothing offered to ingress, then 200 cycles with the scrubber on at an interval of 8, which must offer at least one scrub read
   * - ``kn_ingress``
     - the read, write and data credits, the replay pop, the tag-pipe valid, and the ready of fill-error invalidations, maintenance and ECC corrections
     - 100 idle cycles with nothing issued and no credit, then eight scrub operations offered once the tag initialization is reported done, each of which must be picked and issued
   * - ``kn_dist_rsp``
     - the credits to every slice and the valid of every port
     - 100 idle cycles, then one flit from each slice to the other slice's port, each delivered once with the data it was sent with and one credit returned to its slice

``make gls-top`` runs the top-level smoke test ``smoke_every_port_every_slice``
(dv/top/cocotb_smoke.py) on the layout-size ``kn_top`` netlist in Verilator
with the same cell and macro models, through syn/gls_top.py. The netlist's
top module is renamed ``kn_top_netlist`` and wrapped in a ``kn_top`` that
make generates from the ports and parameters of rtl/top/kn_top.sv, so the
testbench dv/top/kn_tb_top.sv instantiates it unchanged. The wrapper stops at
elaboration if the testbench asks for another size. The bound checkers are
left out because the netlist has none of their signals.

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
     - 7,866 (2)
     - 1,536
     - 692
     - 1,480
     - ``make synth UNIT=kn_csr SIZE=layout``
   * - ``kn_maint``
     - 4,187 (0)
     - 581
     - 797
     - 1,339
     - ``make synth UNIT=kn_maint SIZE=layout``
   * - ``kn_ingress``
     - 39,715 (9)
     - 7,412
     - 16
     - 1,072
     - ``make synth UNIT=kn_ingress SIZE=layout``
   * - ``kn_tagpipe``
     - 134,051 (38)
     - 29,090
     - 253
     - 404
     - ``make synth UNIT=kn_tagpipe SIZE=layout``
   * - ``kn_mshr``
     - 102,434 (4)
     - 12,991
     - 209
     - 1,216
     - ``make synth UNIT=kn_mshr SIZE=layout``
   * - ``kn_mem``
     - 89,135 (9)
     - 14,202
     - 198
     - 907
     - ``make synth UNIT=kn_mem SIZE=layout``
   * - ``kn_data``
     - 225,345 (192)
     - 324,503
     - 153
     - 493
     - ``make synth UNIT=kn_data SIZE=layout``
   * - ``kn_dist``
     - 223,283 (18)
     - 36,375
     - 564
     - 567
     - ``make synth UNIT=kn_dist SIZE=layout``, not rerun since the ROB and tracker dropped their ID-indexed tail tables, nor since the response buffers moved into ``kn_dist_rsp``
   * - ``kn_dist_port`` (one port)
     - 36,126 (11)
     - 7,985
     - 337
     - 589
     - ``make synth UNIT=kn_dist_port SIZE=layout``
   * - ``kn_dist_rsp`` (read-line lane)
     - 8,525 (18)
     - 5,354
     - 755
     - 1,406
     - ``make synth UNIT=kn_dist_rsp SIZE=layout``

.. list-table:: Synthesis at the full size
   :header-rows: 1

   * - unit
     - cells (macros)
     - area (um2)
     - worst slack (ps)
     - worst flop-to-flop slack (ps)
     - measured by
   * - ``kn_csr``
     - 11,308 (2)
     - 1,883
     - 339
     - 1,424
     - ``make synth UNIT=kn_csr SIZE=full``
   * - ``kn_maint``
     - 4,129 (0)
     - 580
     - 878
     - 1,332
     - ``make synth UNIT=kn_maint SIZE=full``
   * - ``kn_dist_rsp`` (read-line lane)
     - 139,626 (144)
     - 51,050
     - 461
     - 1,071
     - ``make synth UNIT=kn_dist_rsp SIZE=full``
   * - ``kn_dist_port`` (one port)
     - 37,265 (11)
     - 8,138
     - 275
     - 570
     - ``make synth UNIT=kn_dist_port SIZE=full``

At the full size the worst path of ``kn_csr`` is the error-log arbitration
over sixteen slices, from ``slice_csr_err_valid_i[12]`` to
``csr_slice_err_ready_o[11]`` (depth 12). It is a feedthrough from valid to
ready and still has 339 ps of slack after the 705 ps budget at each port. Both runs together took 3 minutes with a
peak of 380 MB. The other units and ``kn_top`` have not been synthesized at
the full size.

The full-size ``kn_dist_rsp`` of the read-line lane holds sixteen slice RAMs of
40 x 521 bits (nine fakeregfile_64x64 macros each), the 16 bypass registers
and the port crossbar. Its worst path runs from the port field of an arriving
flit (``slice_rsp_port_i``, with the 705 ps input budget) through the port and
slice arbiters into the read enable of a slice RAM (depth 20). The read row is
an AND-OR of the grant one-hot and the write row takes the arriving flit's own
port field, because a read row encoded from the grant after both arbiters
missed the clock by 150 ps. The run took 25 minutes with a peak of 1.2 GB. The
full-size ``kn_dist_port`` differs from
the layout one only in the request-side credits and valids of sixteen slices,
and its run took 49 minutes with a peak of 0.5 GB on a machine loaded about three times over. The acknowledgement lane of
``kn_dist_rsp`` has not been synthesized at the full size.

The record table of ``kn_mshr`` is a packed array, so the unit synthesizes
with the flow's stock memory limit. Its run took 81 minutes with a peak of
1.0 GB on a machine loaded about five times over, and the ``kn_mem`` run
took 16 minutes with a peak of 0.8 GB. ``kn_mem`` grew from 86,389 cells when
its byte counters moved from one 64 x 42-bit flop table into two RAMs, one
per channel: each RAM is under the 4,096 bits that the ASAP7 wrapper maps to
macros, so both are flops, twice the bits of the old table.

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
     - 5,422
     - 45%
     - 622 / 894
     - 19.3 / 24.3
     - 0, 0
     - ``make pnr UNIT=kn_maint``
   * - ``kn_csr``
     - 9,487 and 2 macros
     - 43%
     - 328 / 777
     - 11.3 / 4.6
     - 0, 0
     - ``make pnr UNIT=kn_csr``
   * - ``kn_ingress``
     - 44,222 and 9 macros
     - 42%
     - 12.9 / 479
     - 26.1 / 16.3
     - 0, 0
     - ``make pnr UNIT=kn_ingress``

All three runs are of the current RTL (``kn_csr`` split into ``kn_csr_apb``,
``kn_csr_regs`` and ``kn_csr_part``) with the port delays referenced to a
register's clock pin. ``kn_csr`` took 48 minutes and ``kn_maint`` 31 minutes
of flow steps, one after the other on a shared machine, with a peak of 5.4 GB.
The earlier ``kn_csr`` layout, with the ports timed from the ideal clock
edge, needed 1,162 hold buffers at clock tree synthesis where this one needed
2, and ended with 10,666 standard cells.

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
     - 866
     - 15
     - ``apb_paddr_i[11]``
     - ``u_regs.maint_size_o`` flop (the MAINT_SIZE register)
     - APB address decode into the MAINT_SIZE register
   * - ``kn_csr``
     - 867
     - 14
     - ``apb_paddr_i[11]``
     - ``u_regs.scrub_interval_q`` flop
     - the same decode into SCRUB_CTRL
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
     - 16
     - 19
     - ``data_ingress_bubble_req_i``
     - ``ingress_tagpipe_op_o``
     - fill bubble request through the pick priority and the operation multiplexer, combinational to the tag pipeline
   * - ``kn_ingress``
     - 317
     - 14
     - ``data_ingress_bubble_req_i``
     - ``ingress_maint_ready_o``
     - the same priority into the maintenance ready
   * - ``kn_ingress``
     - 300
     - 15
     - ``data_ingress_bubble_req_i``
     - ``ingress_data_fix_ready_o``
     - the same priority into the ECC-correction ready
   * - ``kn_tagpipe``
     - 253
     - 31
     - ``maint_tagpipe_cmd_i[42]``
     - ``entry_t4_q``
     - range scope of a maintenance walk (line minus base, compared with the length) through the T3 decision into the T4 tag entries
   * - ``kn_tagpipe``
     - 269
     - 30
     - ``maint_tagpipe_cmd_i[42]``
     - ``dec_t4_q``
     - the same path into the T4 decision register
   * - ``kn_tagpipe``
     - 404
     - 41
     - ``u_atomic.apply_q``
     - ``u_atomic.rank_q``
     - deferred monitor update through the monitor pick and the rank update (worst flop-to-flop path)
   * - ``kn_mshr``
     - 209
     - 13
     - ``tagpipe_mshr_line_t2_i[15]``
     - ``mshr_tagpipe_sec_count_t2_o[3]``
     - 64-entry line CAM into the secondary count, combinational to T2
   * - ``kn_mshr``
     - 211
     - 14
     - ``tagpipe_mshr_line_t2_i[13]``
     - ``mshr_tagpipe_idx_t2_o[2]``
     - the same CAM into the index encoder
   * - ``kn_mshr``
     - 258
     - 14
     - ``tagpipe_mshr_line_t2_i[15]``
     - ``mshr_tagpipe_sec_full_t2_o``
     - the same CAM into the full flag of the secondary list
   * - ``kn_mem``
     - 198
     - 15
     - ``tagpipe_mem_line_t2_i[13]``
     - ``mem_tagpipe_wb_fwd_idx_t2_o[0]``
     - write-tracking compare for read-after-evict forwarding into the youngest-entry index
   * - ``kn_mem``
     - 210
     - 14
     - ``tagpipe_mem_line_t2_i[13]``
     - ``mem_tagpipe_wb_fwd_t2_o``
     - the same compare into the forward flag
   * - ``kn_mem``
     - 220
     - 13
     - ``tagpipe_mem_line_t2_i[13]``
     - ``mem_tagpipe_trk_hit_t2_o``
     - the same compare into the tracked-line hit
   * - ``kn_dist_port``
     - 337
     - 29
     - ``rsp_port_rdata_i[516]``
     - ``u_rob.head_q``
     - slot of an arriving line through the bypass check, the start of its burst and the finishing burst's link into the head bit of the next burst of the ID
   * - ``kn_dist_port``
     - 392
     - 25
     - ``u_wr_split.u_queue.read_index_q``
     - ``s_axi_wready_o``
     - head of the AW queue through the line address, the slice hash and the credit check into WREADY
   * - ``kn_dist_port``
     - 491
     - 26
     - ``rsp_port_rdata_i[516]``
     - ``u_rob.link_q``
     - the same start as the first row into the ID-or-link field of a burst allocated in that cycle
   * - ``kn_dist_rsp``
     - 675
     - 8
     - ``slice_rsp_port_i[1]``
     - slice 1 RAM ``raddr_in``
     - port of an arriving flit through the port and slice arbiters into the read address of the slice RAM
   * - ``kn_data``
     - 153
     - 21
     - ``mshr_data_sec_valid_i``
     - ``data_ingress_wdb_rd_o``
     - the merge walk's WDB request through the WDB port priority into the read request, a path from input to output that both port budgets share
   * - ``kn_data``
     - 179
     - 20
     - ``mshr_data_sec_valid_i``
     - ``data_ingress_wdb_free_o``
     - the same path into the line release
   * - ``kn_data``
     - 493
     - 41
     - ``u_merge.slot_line_q``
     - bank 1 ``cmd_wdata_q``
     - set of a waiting fill through the bank queue's row search, the fill pick, the slot line multiplexer and the row encoder into the bank write data (worst flop-to-flop path)

Before the fill pick was made independent of the issue, ``kn_data`` with its
bank command registers missed the clock by 191 ps from ``tagpipe_data_op_t5_i``
through the issue and the fill pick into the bank write data, and by 42 ps on
the flop-to-flop path above. The read path after the macro (way and bank
multiplexers, SECDED correction and the response or acknowledgement build)
meets the clock in the same cycle with 625 ps to spare, so it needs no stage of
its own and the unloaded read hit stays at 13 cycles.

Open issues
~~~~~~~~~~~

``kn_data`` meets the 2.35 ns clock after synthesis with 153 ps to spare. Its
layout is still refused for its size.
``kn_tagpipe`` used to miss by 68 ps on the victim path from the way power-down
input. The ways a victim may come from are now registered in T2, and with the
count RAM, the injection and power-up changes and the fixes of the third review
the unit meets the clock with 253 ps to spare. That run took 60 minutes with a
peak of 1.1 GB on a loaded machine.

Only ``kn_csr``, ``kn_maint``, ``kn_ingress`` and the response buffer part
``kn_dist_rsp`` are under the 40,000-cell layout limit, and ``kn_ingress`` and
``kn_dist_rsp`` have not been laid out yet. ``kn_dist_port`` came under it
at 36,126 cells, in a run of 55 minutes with a peak of 0.5 GB on a machine
loaded about three times over, and has not been laid out yet. The other
units are refused by ``make pnr`` until they are split or reduced. The
largest contributors are flop tables that could be RAMs or could be shared:

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - largest contributors
   * - ``kn_data``
     - 225,345
     - four banks of 26,484 cells each (the read multiplexer over the 16 way RAMs, the 8-entry queue with its row searches and the 576-bit command register), the fill merge (32,383, with its 2,408 line slot flops), the line response FIFO (29,402 for 8 x 521 bits and the output register), the bank port with its three row encoders (16,997), the read stage with the decoder (11,223) and the ALU of the modify stage (6,062)
   * - ``kn_tagpipe``
     - 134,051
     - 18,385 flops. The breakdown that follows was measured on an earlier state of 161,684 cells, before the hit and miss counts moved to a RAM, with 24,233 flops: per-partition hit, miss and occupancy counters (8,192), the partition table in flops (3,120), the exclusive monitor lines (2,688), the tag entries of T3 to T6 (4 x 816, of which 8 tag bits per way are always zero but kept, because the forwarding loop hides that from synthesis), the replay queue (960) and the pair table of deferred monitor sets (780, then a 64-entry ``kn_ram_1r1w`` below the macro size and now plain flops, because every entry is compared in T2)
   * - ``kn_mshr``
     - 101,894
     - the per-way OR of the repair fields of pending entries (16 ways of 64 entries of 41 bits) with 18,134 buffers on the record bits, the 64 records (most of the 4,784 flops), and the multiplexers that read a record by index for the merge, the memory request, the invalidation, the retirement and the error record
   * - ``kn_mem``
     - 89,135
     - the tracked write lines (``u_wr.trk_line_q``, 2,688 flops, held once) with three line compares per entry, the per-partition byte counters (two 64 x 42-bit RAMs, 5,376 flops, because the ASAP7 wrapper keeps arrays under 4,096 bits in flops) and the W FIFO (1,761 flops)
   * - ``kn_ingress``
     - 39,715
     - the per-port two-line data FIFOs (2,304 flops), the regulator's rate and burst RAM (1,536 bits, below the macro size, so flops) and the 64 bucket balances (1,024 flops). The buckets share one refill adder and one decrement.

Not run yet
~~~~~~~~~~~

The full-size ``make synth`` of ``kn_top`` reads the design with
``kn_slice`` and each unit once and maps the module variants one by one. A run
on the RTL before the fault fixes, the data path timing change and the
``kn_dist`` response RAMs finished Yosys in 2 hours 32 minutes with a peak of
1.7 GB, most of it in ABC: 14.8 million cells, 11,014 of them macros (6,144
fakeram7_256x256, 4,506 fakeregfile_128x64 and 364 fakeregfile_64x64), and
20.1 mm2 of cells and macros, of which 18.2 mm2 are macros. OpenROAD then
links the 117 MB netlist into one flat database, and that step was killed at
18 GB, so the full-size timing and the paths that cross units are still
missing. Apart from ``kn_csr``, ``kn_maint``, ``kn_dist_port`` and the
read-line ``kn_dist_rsp`` the units were not synthesized at the full size on
their own.

``make pnr`` is signed off for ``kn_maint`` and ``kn_csr``. The first
``kn_dist_rsp`` layout stopped in global routing, where detailed placement
found no site for one of 267 more hold buffers (``make pnr UNIT=kn_dist_rsp``,
50 minutes of flow steps, peak 0.9 GB). Clock tree synthesis had already added
1,503 hold buffers and left 85 ps of hold violation at the write data pins of
the slice RAM macros, which take the arriving flit straight from the ports.
The macro clock pins sit on their own branch of the tree and see a later
clock than the register that the port delays refer to, so that pin alone does
not describe them. ``make pnr`` has not run for ``kn_dist_port``, which is
still over the cell limit. The first ``kn_ingress`` layout stopped at clock
tree synthesis, where hold repair ran out of its buffer allowance after 8,855
buffers with the ports timed from the ideal clock edge. The second, with the
reference pin, found no hold violation there and is signed off (2 hours 51
minutes on a loaded machine, peak 16 GB). ``make gls-top`` has not run,
because the layout-size ``kn_top`` synthesis it needs has not been made. Its
parts were run on their own: Verilator with the cell and macro models ran the
``reset_values_and_access`` unit test of the register block on the
``kn_csr`` netlist, and with the RTL ``kn_top`` standing in for the netlist
(renamed and given the layout parameters), syn/gls_top.py with the generated
wrapper passed ``smoke_every_port_every_slice`` in 10 minutes. The wrapper
stopped the Verilator build when the testbench asked for another size.
