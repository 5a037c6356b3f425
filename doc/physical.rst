Synthesis and layout
====================

The block is built for ASAP7 with the OpenROAD flow scripts, using the
platform's fakeram and fakeregfile macros for the RAMs. The RAM wrappers
``kn_ram_1rw`` and ``kn_ram_1r1w`` tile an array from the macros wherever they
hold it in less area than flops would, or wherever it has more than 4,096
bits, and keep the other arrays in flops (rtl/common_asap7.f, section "RAM
mapping" below). The full-size design
is synthesized as a whole with its hierarchy kept and timed module by module
(see "Timing kn_top"). The layout build (two slices of 256 KiB
and two request ports) is about 2 x 150,000 cells plus macros, which is more
than one layout run on our machines can take, so ``make pnr`` places and routes
it block by block, every block from the same configuration and SDC. A unit
under the layout limit is one block, and a unit over it is laid out as its
parts (section "Layout blocks").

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
     - one block of the layout build (section "Layout blocks"), from synthesis to the final report, then the sign-off check
   * - ``make pnr``
     - every block of the layout build in turn
   * - ``make gls``
     - the reset check from X of every block's layout-size netlist in Icarus
   * - ``make gls-top``
     - the top-level smoke test on the layout-size ``kn_top`` netlist in Verilator

Sources come from the unit's file list, read after rtl/common_asap7.f. The
behavioral RAMs of rtl/common.f and the macro models of rtl/common_asap7_sim.f
are dropped from every synthesis list, and a file listed twice is read once.
Synthesis uses the slang front end and the flow's own mapping (``SYNTH_ARGS =
-noabc`` only removes the generic ABC pass of ``synth``), with no adder map.
``kn_top``, ``kn_slice``, ``kn_data`` and ``kn_tagpipe`` keep their
hierarchy and every other unit is flattened. ``kn_tagpipe`` is mapped module
by module because ``kn_top`` maps it that way, so its own synthesis times the
paths between its parts as the full design has them. ABC did not finish on ``kn_data`` flattened (185,751 cells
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
``kn_data`` and ``kn_tagpipe`` also keep each of their layout blocks as a
module whatever its size (``SYNTH_KEEP_MODULES``, whose module names
syn/config.mk reads from the run's canonical netlist), so that their netlists
have the block boundaries of the layout (section "Constraints"). The flow
keeps nothing inside a block kept that way, so each block is mapped flat as
in its own build, while ``kn_top`` keeps the larger submodules of a block
(``kn_tag_ram``, for example).

After synthesis a run times the netlist at the slow corner with OpenSTA in
OpenROAD (syn/timing.tcl) and writes ``kn_synth_timing.rpt`` beside the flow's reports:
cells, area, worst slack, and the worst path of each of the three worst
signals (bits of one bus count as one signal), then the worst flop-to-flop
path. For ``kn_data`` it adds a line per module (one bank, the issue, the
bank port, the read stage, the fill merge, the response FIFOs and the
ALU) with the cells, macros and area of the module's first instance and the
worst slack of any path ending in any of its instances, taken from the 20,000
worst endpoints. The netlist is timed flat, so paths between modules are timed
whole. ``kn_top`` is timed differently, as the next section describes. Reset pins are not timed at
this point because the reset net is not yet buffered. After a layout run the same script checks sign-off on the routed
design with extracted parasitics and fails the target unless every signal net
is routed, the router reports no DRC violation, and setup, hold, recovery and
removal slack are non-negative at both corners. ``PNR_STAGE=grt`` stops a
layout run after global routing, and such a run always ends in a failure
because it was not signed off. A unit of more than 40,000 cells after
synthesis (``PNR_MAX_CELLS``) is refused before floorplan, because a layout
of about 60,000 cells needs 18 GB, which is all a run can have here.

Every OpenROAD step runs with three threads (``NUM_CORES`` in syn/config.mk,
which a command line can change), where the flow would take every core of
the machine. A signed-off run ends with the flow's table of the elapsed time
and peak memory of each step, which is also kept as ``kn_elapsed.rpt`` beside
``kn_signoff.rpt`` (section "Run time of a layout"). Note that the flow
synthesizes a unit again whenever syn/constraint.sdc is newer than its
synthesis, so an edit of the SDC sends every block back to Yosys and through
every step after it.

RAM mapping
-----------

The ASAP7 wrappers decide for each instance, from its depth and width alone,
whether the array is built from flops or tiled from macros. ``kn_ram_1r1w``
tiles fakeregfile macros (one read and one write port) and ``kn_ram_1rw``
tiles fakeram7 macros (one port). An array goes into macros when all of these
hold:

* it has at least 1,024 bits,
* it has at least 32 rows,
* some macro shape tiles it in no more area than its bits take as bare flops,
  counting each macro with its 2 um halo on every side and each bit as one
  DFFHQNx1 (0.2916 um2).

An array of more than 4,096 bits goes into macros in any case, on the
cheapest shape of all if none qualifies.

The third rule works as a bit-use threshold of each shape. A
fakeregfile_64x64 (396 um2 with its halo) qualifies from 1,358 used bits, a
third of its bits, a fakeregfile_128x64 from a fifth and a fakeregfile_32x46
from half. The comparison leaves out the write enables and the read
multiplexer that a flop array also needs, so a table that qualifies is clearly
smaller in macros. Among the shapes that qualify, the wrapper takes the one
with the least halo area plus 500 um2 per macro, an allowance for the
placement and routing effort that each macro brings. The tiling pads the last
row and column of macros, enables only the row of macros addressed and
selects the read data with a register of the row read last. The
``kn_asap7_ram_pkg`` package holds the shapes, their halo areas and the rule.

The three tables that moved at the layout size show what a flop table really
costs. Each had taken about 0.75 um2 and five to six cells per bit in flops, with the
write enables and the read multiplexer (the area and cells that their units
lost, below), so the bare-flop comparison is conservative. The clause for large arrays keeps
shallow wide RAMs in macros. The 8-row read-line RAM of ``kn_dist_rsp`` at the
layout size (8 x 521 bits) fills nine fakeregfile_64x64 macros to 11%, and
with the three rules alone it went into flops. ``make synth UNIT=kn_dist_rsp
SIZE=layout`` then gave 50,451 cells and 7,444 um2 with 1,107 ps of slack,
against 8,525 cells (18 macros) and 5,354 um2 before, which put the part over
the 40,000-cell layout limit. Flop arrays therefore never exceed the flow's
limit of 4,096 bits for memories, and they are written as one register per
row, so synthesis does not infer a memory at all. Compared with the earlier
rule (macros from 4,096 bits on), these RAMs changed:

.. list-table::
   :header-rows: 1

   * - RAM
     - depth x width
     - before
     - now
   * - ``kn_repl`` partition table (the stash quotas are in flops)
     - 64 x 32
     - flops
     - one fakeregfile_64x64
   * - ``kn_mem_stat`` lines, one per memory channel
     - 64 x 42
     - flops
     - one fakeregfile_64x64 each
   * - ``kn_regulator`` rate and burst configuration
     - 64 x 24
     - flops
     - one fakeregfile_64x64
   * - ``kn_dist_rsp`` acknowledgement lane, full size
     - 40 x 72
     - flops
     - two fakeregfile_64x64 per slice

Every other RAM keeps its tiling. A macro's clock-to-output is about 220 ps
against about 50 ps for a flop, so a table that moved into macros reads later
in its cycle. The timing seen at the wrapper ports does not change. Read data
arrives one cycle after the read and holds until the next read, and a read of
the row written in the same cycle returns the old contents, as in the
behavioral models. The unit test ``test_ram`` (dv/unit/common) runs random
traffic on both mappings against a model of the rows, and ``test_ram_mapping``
checks the choice of flops or macros, the shape and the number of macros
against a reference of the rule written from this section.

Timing kn_top
-------------

OpenROAD links a netlist into one flat database, and the link of the
full-size ``kn_top`` netlist (14.8 million cells) was killed at 18 GB. A
``kn_top`` synthesis therefore stops after Yosys, before the flow's synth
target writes the netlist into an OpenROAD database, and its timing step uses
OpenSTA on its own without ever linking the whole chip (syn/hier_timing.py,
which runs syn/hier_timing.tcl once per step). It reads the hierarchical netlist that
Yosys writes, where instances with the same parameters share one module named
after its first instance (``kn_data$kn_top.g_slice[0].u_slice.u_data``), and
works in three steps.

#. Every unit module is linked on its own and timed with syn/constraint.sdc,
   as in ``make synth UNIT=<unit>``: ``kn_ingress``, ``kn_tagpipe``,
   ``kn_mshr``, ``kn_mem``, ``kn_data``, ``kn_maint`` and ``kn_dist``, and
   ``kn_slice``, ``kn_dist_port``, ``kn_dist_rsp`` and ``kn_csr`` where
   synthesis kept them as modules. The run of a slice unit also writes a
   Liberty timing model of the unit with OpenSTA's ``write_timing_model``. The
   model holds the setup and hold margin from each input to the registers
   behind it, the clock-to-output delay of each output as a function of its
   load, and the delay of each combinational path from an input to an output.
#. ``kn_top`` is linked with slice 0 and ``kn_csr`` in gates and the units of
   the other slices replaced by their models. ``kn_dist`` is a black box where
   synthesis kept it as one module, and in gates otherwise, because the glue
   that synthesis flattens into ``kn_top`` has no name to select it by. This
   run times every path inside slice 0 in gates, including the paths between
   its units that no unit build sees.
#. ``kn_top`` is linked again with ``kn_dist`` and ``kn_csr`` in gates and the
   units of all slices replaced by their models. This run times ``kn_dist``
   and the paths between it, the slices and ``kn_csr``.

Every path of the design is timed in at least one of these runs, either in
gates or through a model at one or both ends. A path inside one unit is timed
in gates in the unit's own run, with its port budget where it reaches a port.
The largest run is the second one, which holds one slice in gates.

Synthesis maps every kept module on its own, so the nets between modules are
not buffered. A unit output driven by one small gate can fan out to hundreds
of inputs in the next unit (before placement nothing limits this), and
OpenSTA then computes slews and delays of several nanoseconds for that stage.
Floorplan repair buffers such nets, so their slack after synthesis says little.
The step therefore marks every reported path at its first pin over the
libraries' 320 ps slew limit and gives each worst slack twice: over all paths,
and over the paths with no pin over the limit (``limited``). It also counts
the pins over the slew limit and the drivers over their maximum capacitance.

To see what the paths between units need once their nets are buffered,
``make synth-buffered`` (syn/buffered_timing.py with
syn/buffered_timing.tcl, which ``make synth`` runs after the steps above)
times them again in OpenROAD. It links ``kn_top`` flat with slice 0,
``kn_dist`` and ``kn_csr`` in gates and the units of the other slices
replaced by empty modules, reads syn/constraint.sdc with the slow-corner
libraries and runs ``repair_design -pre_placement`` with the flow's list of
cells not to use. Before placement the resizer knows no wire lengths, so it
buffers and sizes every net for its pin loads alone (gain-based buffering),
inside the units as well as between them. Wire resistance and capacitance
are not estimated, so a long net between units is faster here than it will
be after placement, and the buffered slack is an upper bound for what layout
can reach.

The paths are grouped by their start and end. A register or macro belongs
to the part whose instance path its name starts with (``HIER_BUFFER_GROUPS``
in syn/flow.mk): in the slice group the six units of slice 0, and in the
``kn_dist`` group every port, the two response buffers and the rest, which
holds the networks. For every part the step reports the worst path from its
registers and macros to those of the other parts of its group, and for each
group the worst path into the other group, each with its slack, depth,
start and end, before buffering and after. It also reports the worst path
of the whole run and the pins still over the slew limit. A path that leaves
a unit and comes back into it through another (the replay queue of
``kn_tagpipe`` through the pick of ``kn_ingress`` back into T1, for
example) counts as a path of that unit, so only the worst path of the whole
run covers it. Paths into or out of the other slices are not timed in this
step, because their units are empty, and the chip's ports keep the budget
of the SDC. The step writes
``kn_buffered_timing.rpt`` beside ``kn_synth_timing.rpt`` and fails if
OpenROAD exits with an error, its report lacks a section, or a group has no
register. ``HIER_NETLIST`` names a ``kn_top`` netlist made elsewhere, which
is then timed instead of the one of ``SIZE``.

``kn_slice``, ``kn_csr``, ``kn_dist_port`` and, on the current RTL,
``kn_dist`` hold little logic of their own besides their parts, and synthesis
flattens every module under about 1,000 NAND2 equivalents of its own into its
parent, so in the netlists made so far they are not modules. Such a unit is reported from the path of its first
instance. Its cells are those of the modules and named cells under that path,
and its slack is that of the worst endpoint under it in the ``kn_top`` runs.
Glue cells that synthesis left in ``kn_top`` without a name are counted in the
total only.

The step writes ``kn_synth_timing.rpt`` beside the flow's reports, and the
runs' own reports, logs and models into its ``hier`` folder. A unit run whose
netlist, SDC, script and settings have not changed since it passed is kept,
so a failed ``kn_top`` run can be repeated without making the models again.

.. list-table::
   :header-rows: 1

   * - line
     - contents
   * - ``top``
     - cells, macros and area of the design (every module counted once per instance) and the worst slack of the two ``kn_top`` runs, over all paths and within the slew limit
   * - ``unit``
     - per unit module that synthesis kept, its instance count, the cells, macros and area of one instance and of all of them, and its worst slack when timed alone
   * - ``instance``
     - per unit of ``HIER_UNITS`` (syn/flow.mk), by the path of one instance, the cells, macros and area under that path and the worst slack of the endpoints under it in the ``kn_top`` runs
   * - ``<unit> path``, ``<unit> internal``, ``<unit> overloaded``
     - the worst path of each of the three worst signals of the unit's own run, its worst flop-to-flop path, and its pins over the slew limit
   * - ``kn_top slice0``, ``kn_top dist``
     - the same for the two ``kn_top`` runs, split into paths with both ends in slice 0 (``inside``) and the others (``outside``), the worst slack under each instance path (``region``) and, in the first run, the named paths (below)
   * - ``run``
     - wall-clock time and peak memory of each OpenSTA run

The named paths are the paths between units of slice 0 that the unit builds
cannot time. Each is the worst path through two groups of unit pins.

.. list-table::
   :header-rows: 1

   * - name
     - path
     - through
   * - ``t5_issue``
     - T5 issue into the bank command registers
     - ``u_data`` T5 inputs, then any pin of a data bank
   * - ``t4_wdb_read``
     - T4 reservation into the WDB read through the merge pop
     - ``u_data`` reservation inputs, then its WDB read outputs
   * - ``retire_free_count``
     - fill-queue retirement into the MSHR free count that T3 reads
     - ``u_mshr`` merge-done input, then its T3 free count output

The target fails if an OpenSTA run exits with an error, a report lacks one of
its sections, a named path finds no pin or no constrained path, a unit's
cell count in OpenSTA differs from the netlist's, or the netlist holds no
slice. The models are taken with an ideal transition
at each input and carry one setup margin per input, so a path through a model
is timed a few picoseconds optimistically at the model's input. Before clock
tree synthesis the clock is ideal, so the model needs no clock latency.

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
rtl/kn_cfg_full.f or rtl/kn_cfg_layout.f according to its size.

Layout blocks
~~~~~~~~~~~~~

``make pnr`` lays the layout build out block by block (``LAYOUT_UNITS`` in
syn/flow.mk), every block from the same configuration and SDC. A block is a
module of the design as it stands. It is synthesized on its own, from the
unit file list that holds its module, with those of the layout build's
parameters that it declares and its own defaults for the rest, so any module
can be named in ``UNIT``. A unit under the 40,000-cell limit is one block. A
unit over it is laid out as its clocked parts, and a module that is small or
has no clock of its own stays with the logic of its parent. Two blocks are a
module under other parameters than its defaults, and they get names of their
own: ``kn_dist_port_io`` is the I/O request port (``IO_PORT`` set, which only
adds the stash bit of the write split), and ``kn_dist_rsp_ack`` is the
acknowledgement lane of the response buffers (``WIDTH`` of the
acknowledgement entry, where the default is the read-line lane).

The blocks and the modules each holds are listed with their results under
"Results". Every module of the layout build with cells lies in exactly one
block, except the logic of each parent outside its blocks, below. The cell
counts are those of the flow's Yosys step at the layout size with the
parent's blocks as black boxes (``SYNTH_BLACKBOXES``) and the rest mapped
flat, from its statistics, without the block instances.

.. list-table:: Logic of each parent outside its blocks
   :header-rows: 1

   * - module
     - logic outside its blocks
     - cells
   * - ``kn_tagpipe``
     - the pipe registers from T2 to T6 with the lookup corrections, the admission count and the replay reservations, and the T3 logic, which has no clock of its own: ``kn_tp_prep``, ``kn_tp_correct``, ``kn_tp_decide`` and ``kn_stash``
     - 24,249
   * - ``kn_data``
     - the access, row, read, modify and write stage registers, the row locks, the write-data buffer port and the ``kn_amo_alu`` of the modify stage
     - 19,815 before the row stage
   * - ``kn_mem``
     - the AR queue, the fill port with the forward copy register, and the error queues
     - 2,891
   * - ``kn_slice``
     - the error arbiter toward the register block
     - 336
   * - ``kn_dist``
     - none, one tie cell
     - 1
   * - ``kn_top``
     - the reset synchronizer and the AND of the slices' initialization
     - 7

``kn_dist`` and ``kn_dist_port`` hold no such logic, because ``kn_dist`` only
wires its ports and response lanes to the networks and ``kn_dist_port`` is a
block as a whole. The logic of each parent is laid out in the layout of that
parent, with its blocks as hard macros (section "Hierarchical layout").

A replicated block stands for every instance of its module: ``kn_data_bank``
for the four banks, and every block of a slice for both slices. No block
is over the cell limit any more. ``kn_mshr`` is laid out as its three parts,
``kn_mshr_cam``, ``kn_mshr_issue`` and ``kn_mshr_list``, and has no logic of
its own. Every signal between the three leaves a flop or lands in one, so
the common port budgets hold at their boundaries and the SDC has no budget of
its own for them.

The write side of ``kn_mem`` is two blocks, ``kn_mem_wb`` (the write-back
data entries, their RAM, the W beat and the forward copies) and
``kn_mem_trk`` (the tracking table, its lookups, the write issue, AW and B).
No path runs through both of them combinationally. The data buffer passes
its W valid flag and a forward-busy flag straight from its flops, and its
next free entry through a priority pick over its entry flags (about 690 ps
after the clock in its own synthesis, inside the 705 ps that the far side
assumes). The tracking side picks the data RAM read port for a W beat or a
forward copy next to its issue arbiter and passes that pick with the data
entry of the issued write, which the data buffer takes through a few gates
into its flops and the RAM address. The common port budgets therefore hold
and the SDC has no line for these ports. Before the split
``kn_mem_wr`` held both at 49,591 cells (9 macros). The line and partition
that AW and B read by index now come from two 64-entry RAM copies instead of
64-to-1 multiplexers over the flop table, which stays for the compares.

A part laid out on its own gets the unit SDC at its ports, so a path that
runs through it from input to output, which was internal to the unit, gets a
705 ps budget at each end and 940 ps for its own logic. Such paths set the
worst slack of most parts in the table "Layout blocks at the layout size".
``kn_atomic`` used to miss by 246.1 ps on one of them, from the MSHR
retirement index (``retire_idx_i``) to the T2 monitor match
(``match_t2_o``), which ``kn_tagpipe`` registered. The match register now
sits inside ``kn_atomic`` (``match_t3_q``), so that path ends at a flop of
the block and meets the clock in the block's own build by 472.3 ps
(*Knighton-LLC design review*, "Feedthrough of kn_atomic").

The slow corner (``WC``, 0.63 V, 100 C) drives optimization and both corners
(``WC`` and ``BC``) are checked at sign-off. The macros have one library each,
which is read for both corners. The floorplan uses 40% core utilization, a
placement density of 0.60 and a 2 um halo around every macro.

A block with many ports for its logic gets a larger die than 40% utilization
gives, because the pins must fit on its edge. The pin placer puts a pin on
every other routing track of M4 on the left and right edges and of M5 on the
top and bottom, 96 nm apart, and keeps the corners free, which gives about 10
positions per um of die perimeter (1,192 on the 30 um die of ``kn_tp_errors``).
``make pnr`` counts the port bits of the synthesized netlist and allows
0.125 um of die perimeter per pin, about 80% of those positions. Where the
utilization die would be smaller, the block gets a square die of that perimeter
with a 5 um core margin (syn/config.mk). For example, ``kn_tp_commit`` has
1,632 pins and 162 um2 of cells, so it is laid out on a 51 x 51 um die instead
of about 22 x 22 um, where its first run had found only 856 pin positions.
``kn_data_read`` (3,663 pins, 1,360 um2 of cells) and ``kn_data_port`` (3,990
pins, 1,885 um2) get dies of 115 and 125 um, where 40% utilization would give
about 60 and 71 um (pin counts and areas from ``make synth UNIT=<block>
SIZE=layout``). ``kn_data_bank`` keeps its own die for the macro array.

Pins on two layers per edge (M2 and M4, M3 and M5) would give about 24
positions per um, and with 0.0625 um per pin ``kn_data_port`` and
``kn_data_read`` would keep their utilization dies. The second
``kn_data_port`` layout ran that way (section "Run time of a layout"), and
its router finished the first pass more than twice as fast, but two M2
input pins next to ``clk_i`` at the left die edge kept a metal spacing
violation from the fifth pass to the 58th, so the pins stay on M4 and M5
until the clock pin is kept off M2 and a run shows the rule clean.

Hierarchical layout
-------------------

``make pnr UNIT=<parent>`` lays out a parent with its blocks as hard macros,
from the same configuration and SDC as the blocks, and signs it off as a
block. The parents are ``kn_tagpipe``, ``kn_data``, ``kn_mem`` and
``kn_dist`` (``PARENT_UNITS`` in syn/flow.mk, each with its blocks in
``<parent>_BLOCKS``), and ``make pnr`` without ``UNIT`` runs them after the
blocks. A run goes through four steps.

#. Every block runs ``make pnr UNIT=<block>`` in turn, in the block's own
   build folder. A block laid out before is not laid out again, because the
   flow finds its steps up to date, and only its synthesis timing report and
   its sign-off check are repeated.
   After the check passes, the flow's ``generate_abstract`` target writes the
   abstract of the routed block beside its results: a LEF view with the
   outline, the pins and an obstruction on every layer the block uses, and a
   Liberty timing model per corner (``<block>_WC.lib``, ``<block>_BC.lib``)
   from the extracted parasitics and the propagated clock. The parent stops
   if a block is not signed off.
#. The parent names its blocks in the flow's ``BLOCKS``, which adds each
   block's views to the LEFs and libraries and its GDS to the final merge.
   The flow looks for them in ``results/asap7/<parent>_<block>/`` of the
   parent's folder, and make links them there from the block's own run: the
   LEF, the WC model as the typical and slow views, the BC model as the fast
   view and the final GDS (syn/config.mk reads the slow views at WC and the
   fast views at BC). We do not let the flow build a missing block itself,
   because its rule lays the block out a second time in the parent's folder,
   without our die size and sign-off check, and expects typical, fast and
   slow views where an abstract of our two corners has WC and BC views.
#. The parent is synthesized with the blocks as black boxes
   (``SYNTH_BLACKBOXES``), and its own logic is mapped flat, ``kn_data`` and
   ``kn_tagpipe`` included, since without the blocks it is small. The flow
   would also take every module that a library names as a black box, but the
   slang front end puts the generate loop variables of a black-box module on
   its instances as parameters (``ch`` of ``kn_mem_stat``), which the
   library cell does not have, so the Yosys step runs without the block
   libraries. Yosys keeps these parameters and the real ones in the netlist,
   which OpenROAD's Verilog reader rejects, so make removes them from the
   block instances before the flow reads the netlist with the abstracts.
   The parent layout has a build variant of its own (``layout_blocks``),
   apart from the flat netlist of ``make synth UNIT=<parent> SIZE=layout``.
#. The parent goes through floorplan, placement, clock tree, routing and the
   sign-off check like a block. Each block instance counts as one cell
   against the 40,000-cell limit. The macro placer places the blocks with
   the 2 um halo, and the flow gives a parent with ``BLOCKS`` the platform's
   parent power grid, whose M5 and M6 stripes cover the die and whose M6
   stripes connect to the M5 grid of every block.

A block that a parent reads is always laid out for it, whether it runs alone
or inside its parent, so both runs are the same run. It routes on M2 to M5
under the platform's block power grid, with its power pins on M5 and nothing
above, and its RAM macros are connected from M4 to M5 as in the default grid
(syn/kn_block_pdn.tcl). The parent's grid then crosses the block on M6 and
its signals pass over the block on M6 and M7. This holds for every block of
the layout build except ``kn_csr``, ``kn_maint``, ``kn_ingress`` and
``kn_mshr``, whose parents are not laid out, so the blocks that were signed
off on M2 to M7 under the default grid have to be laid out again before a
parent can read them.

``PNR_BLOCK_STAGE`` stops the blocks of a parent run at an earlier step
(``place`` or later, since the pins are placed in placement) and takes their
abstracts from that step, for a trial of the parent. A block that is
already routed from its current netlist is finished and checked all the
same. Such a run is never a sign-off, and the next full run of the block
writes its abstract again from the routed design.

The mechanism has been run on ``kn_mem`` as a trial (``make pnr
UNIT=kn_mem PNR_STAGE=place PNR_BLOCK_STAGE=place PNR_MAX_CELLS=50000``),
with ``kn_mem_stat`` signed off as a block and ``kn_mem_wr``, which is over
the cell limit, placed but not routed. Both abstracts were written and
linked, the parent's Yosys step left 2,891 cells of its own and two block
instances, and OpenROAD read the netlist with the two LEF views and timed it
with their models: 2,893 cells with the blocks, 25,167 um2 of which 24,821
are the blocks, and -52.6 ps at WC on a path from ``mshr_mem_req_i`` through
``kn_mem_wr`` to ``mem_mshr_req_ready_o``, a path that the block build times
with a port budget at each end. In the first floorplan the macro placer
stopped (MPL-0005), because it could not put a pin of ``kn_mem_wr`` on M5
onto the parent's M5 tracks. The pins of a block sit on its own tracks, and
its 150.296 um width is no multiple of the M3 and M5 pitches, so we expect
that a mirrored placement took them off the grid, but we have not checked
this. A parent therefore places its blocks by script
(syn/kn_parent_macros.tcl), unturned, in rows from the lower left corner of
the core, with each block's origin on a 2.16 um grid from the die origin (a
multiple of the M2 to M5 pitches and of the row height), so that its pins
stay on the parent's tracks. The ring of the parent grid did not fit the
flow's 1 um core margin either, so a parent keeps 5 um. With both changes
the floorplan of ``kn_mem`` placed the two blocks and the power grid added
a grid over each of them, and global and detailed placement placed the
parent's own cells around them (16 minutes for the whole command with the
blocks' checks, 0.9 GB). Clock tree, routing and the sign-off of a parent
have not been run yet.

Two cases are not handled yet. A block that is a module under other
parameters than its defaults (``kn_dist_port_io``, ``kn_dist_rsp_ack``) has
the name of its module in its abstract, so ``kn_dist`` would see two
different abstracts of ``kn_dist_port`` and of ``kn_dist_rsp``, and
``make pnr UNIT=kn_dist`` stops with a message before it lays anything out.
The variants need a module name of their own. ``kn_slice`` and ``kn_top``
are not parents here, because a parent that is itself a block would have to
stay under M5, where its own blocks already have their grids, and the
platform's grids leave no layer for a third level.

Run time of a layout
--------------------

A layout spends most of its time in detailed routing, and on our shared
machine most of that time waiting for a processor. Every step writes its
elapsed time, CPU time and peak memory at the end of its log (under
``logs/asap7/<block>/layout/`` of the build folder), and the figures below
come from those logs. The machine ran other syntheses, simulations and
compiles at the same time, with a load average between 32 and 65 on its 8
cores.

.. list-table:: Steps of two layout runs
   :header-rows: 1

   * - step
     - ``kn_data_port``, first run: time, peak memory
     - ``kn_mem_stat``: time, peak memory
   * - synthesis (Yosys and the odb)
     - 51 s, 0.36 GB
     - 40 s, 0.30 GB
   * - floorplan, tap cells, power grid
     - 25 s, 0.41 GB
     - 77 s, 0.32 GB
   * - placement with pin placement
     - 2 min 42 s, 0.80 GB
     - 8 min 8 s, 0.42 GB
   * - clock tree
     - 37 s, 0.62 GB
     - 71 s, 0.35 GB
   * - global routing with its repair
     - 2 min 48 s, 0.94 GB
     - 5 min 19 s, 0.45 GB
   * - detailed routing
     - stopped after 13 min 30 s at 20% of its first pass, 7.7 GB
     - 37 min 53 s, 3.6 GB
   * - fill, merge and final report
     - not reached
     - 1 min 53 s, 0.44 GB
   * - whole run
     - not finished
     - 56 min

``kn_data_port`` (16,779 cells, 3,990 pins) ran on the 125 um die that the
old pin rule gave it, with three threads. Every step up to global routing
took 7 minutes 23 seconds in all. Detailed routing then needed 4 minutes 35
seconds and 3.7 GB for the first 10% of its first pass and 8 minutes 13
seconds and 6.3 GB for 20%, and it was stopped at 7.7 GB, because at that
rate the first pass alone would have taken about 40 minutes and over 20 GB.
The router's memory grew with the part of the die it had routed, by about
260 MB per percent. We repeated the first 10% of that pass on the same
global route with the router alone, and it reached 3.3 to 3.5 GB by 10%
with the flow's arguments, without the maze log that they ask for and with
glibc held to two malloc arenas alike. ``kn_mem_stat`` (2,678 cells, a 47 um die, the block rules of
section "Hierarchical layout") was signed off in 56 minutes, 38 of them in
detailed routing: six passes, the first of 12 minutes 53 seconds with 606
violations left, the second of 9 minutes 52 seconds with 69, and the last
with none.

The CPU time of the same steps shows where the time goes. The router of
``kn_mem_stat`` used 838 CPU seconds in its 38 minutes, 0.36 of one core
although it had three threads, and that of ``kn_data_port`` 0.52 of a core,
while its placement, clock tree and global routing got between 1.2 and 1.6
cores. So about two
thirds or more of the elapsed time of detailed routing was spent waiting for
a core, and the elapsed time of a layout here depends on the load of the
machine far more than on its cell count. Before this configuration the flow
gave every OpenROAD step all 8 cores of the machine, which added 8 runnable
threads per layout to that load and, with the router, memory for every
thread.

Two more runs show the other costs. The second ``kn_data_port`` run, on
its 71 um utilization die and routed on M2 to M5 as a block of ``kn_data``,
finished the first pass of detailed routing in 14 minutes 10 seconds with
5.2 GB, where the first run had done 20% of it in 8 minutes 13 seconds with
6.3 GB, and left 5,220 violations to the following passes (pins on M2 to M5,
``IO_PLACER_H = M2 M4``, ``IO_PLACER_V = M3 M5``). Its steps up to
global routing took 34 minutes this time against 7 minutes in the first run
(Yosys alone 457 seconds against 45 for the same netlist), which is the load
of the machine again. In a trial run of ``kn_mem_wr`` up to placement, the
macro placer took 24 minutes for the block's nine RAM macros, longer than
all of its placement (17 minutes for 49,591 cells), where the two macros of
``kn_mem_stat`` took 20 seconds.

The configuration now gives each run three threads, and a block that a
parent reads routes on M2 to M5 only, which leaves M6 and M7 to the parent.
The smaller dies of two-layer pins are not taken yet (section "Layout
blocks"). The second ``kn_data_port`` run shows a further cost: its router
was down to 2 violations after five passes and then kept them, at the same
two M2 pins, up to its limit of 64 passes. The first four passes took
34 minutes and the next 54 passes another 21 minutes, all for two
violations that the router could not remove. The earlier runs of ``kn_csr`` (2 hours 53
minutes), ``kn_dist_rsp`` (4 hours 18 minutes) and ``kn_ingress`` (2 hours
51 minutes and 16 GB) left no step logs, so how their time and memory split
over the steps is not known beyond their notes that most of it was detailed
routing. By the growth measured here, the router's memory on the large die
of a block with many pins and eight threads would account for the 16 GB of
``kn_ingress``, but that is not measured.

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
   * - input delay, max, of a block input that the parent drives from registers only
     - the arrival measured in the parent, plus 235 ps
     - syn/budgets/<parent>.tcl, see below
   * - output delay, max, of a block output that the parent takes to registers only
     - the delay measured behind it in the parent, plus 235 ps
     - syn/budgets/<parent>.tcl, see below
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

The read row of a data bank leaves the row register of ``kn_data_bank``, which
loads it behind the way select in the cycle after the RAM read, and the SECDED
check and correction of ``kn_data_read`` run from that register in the next
cycle. ``rdata_o`` therefore has the common output budget. It used to have
1,280 ps, because the check, the correction and the writes into the response
FIFOs followed the RAM read in the same cycle, and the first layout of
``kn_data_bank`` still missed by 170.6 ps on ``rdata_o`` after clock tree
synthesis. The register costs every bank read one cycle, and the unloaded read
hit takes 14 cycles, the limit of *Knighton-LLC interface*, section
"Performance".

Ports that the parent connects to registers take their budget from the
parent. ``make port-budgets UNIT=<parent>`` times the parent's layout-size
netlist with OpenSTA (syn/port_budgets.tcl) and writes the table
syn/budgets/<parent>.tcl, which is generated and must not be edited by hand.
It runs for ``kn_data`` and ``kn_tagpipe``, whose synthesis keeps the
hierarchy. For every bit of every block port the script walks the netlist
from the pin, against the signal from an input and with it from an output,
through the parent's own logic, which includes the submodules that the
parent keeps (``kn_tp_decide`` or ``kn_amo_alu``, for example). The port
qualifies when every path ends at a register of the parent or at a register
of another block that sits right at that block's port, with at most buffers
and inverters between. The row register of ``kn_data_bank`` behind
``rdata_o`` and the slot registers of ``kn_fill_merge`` behind
``slot_set_o`` are such registers, and no build of those blocks can make
their time longer. A port of the parent, the logic of another block, a path
back into the same block or the clock or reset pin of a register ends the
walk, and the port then keeps the common budget. An input gets the latest
arrival at its driver, and an output gets the period less the earliest
required time at its loads outside the block, which is the logic behind it
with the setup time. Ports of a replicated block take the worst of its
instances, and a port with a bit that does not qualify is left out. The
table gives with each figure the registers that the walk reached (``parent``
or the blocks). The SDC adds 10% of the period (235 ps) to every figure for
the wires between the blocks, which the synthesis does not have, so a port
can end up with more or with less than the common 705 ps. A path that
enters a block and leaves it again pays the allowance at both ends. A table
is measured again whenever the parent's RTL changes, and a block whose table
is newer than the copy of the SDC in its build folder takes a fresh copy and
runs again from ``1_synth``.

Two ports had budgets of their own before and now keep the common budget,
because their path in the parent runs through logic of another block, whose
own build does not hold that logic to the time it has in the parent.

* ``issue_rec_o`` of ``kn_data_issue``. Behind it, ``kn_data`` takes the row
  and way of a read through the command select of ``kn_data_port`` into the
  command registers of the four banks, which decode the way into way
  enables, and the rest of the record into the access stage register. It had
  334 ps, the logic behind it in the ``kn_data`` synthesis without wires.
  That figure counts the select of ``kn_data_port`` as that synthesis maps
  it, while the block's own build gives ``read_row_i`` and ``read_way_i``
  the common 705 ps although they arrive at up to 1,435.6 ps in the same
  synthesis, and it has no room for the two crossings of wires on the
  path. For this path only the ``kn_data`` synthesis and ``kn_top`` time
  the whole. ``kn_data_issue`` meets the clock with the
  common budget, by 85.1 ps on a path from ``head_op_i`` to
  ``issue_rec_o``.
* ``slot_wb_i`` of ``kn_data_read``. ``kn_fill_merge`` drives it from its
  slot registers through one AND (slot valid, not complete, write-back
  kind), and it had 236 ps. Its paths in ``kn_data_read`` are short, and
  the block's worst slack is the same with either figure.

A parent's synthesis keeps every one of its blocks as a module
(``SYNTH_KEEP_MODULES``, syn/config.mk), and the script stops if a block has
no module of its own. Before that, ``kn_data`` flattened ``kn_data_rsp``,
which is below the size at which the flow keeps a module, and the first
``kn_data`` table counted its logic and registers as the parent's. It gave
``count_o`` of ``kn_data_bank`` and ``ack_take_o``, ``rsp_take_o`` and
``starve_o`` of ``kn_fill_merge`` budgets that end in that logic, although
the build of ``kn_data_rsp`` times its inputs with the common 705 ps. Those
ports now keep the common budget.

``make port-budgets UNIT=kn_data`` qualifies 31 of the 179 block ports and
``make port-budgets UNIT=kn_tagpipe`` 100 of 179, all of the latter at
registers of the parent. The 75 ``kn_tagpipe`` inputs arrive by 97.6 to
383.8 ps, and the outputs are listed below.

.. list-table:: Port budgets of the kn_data blocks from the kn_data synthesis
   :header-rows: 1

   * - block
     - port
     - direction
     - measured (ps)
     - registers
   * - ``kn_data_bank``
     - ``fill_set_i``, ``fill_way_i``
     - input
     - 145.4, 134.4
     - ``kn_fill_merge``
   * - ``kn_data_issue``
     - ``busy_next_i``, ``busy_now_i``, ``lock_set_i``, ``lock_valid_i``, ``lock_way_i``
     - input
     - 290.1, 223.0, 116.8, 237.4, 113.6
     - parent
   * - ``kn_data_issue``
     - ``err_room_i``, ``fix_room_i``
     - input
     - 343.8, 389.7
     - parent and ``kn_data_read``
   * - ``kn_data_issue``
     - ``fix_set_i``, ``fix_valid_i``, ``fix_way_i``
     - input
     - 105.2, 135.8, 100.6
     - ``kn_data_read``
   * - ``kn_data_issue``
     - ``slot_head_i``, ``slot_set_i``, ``slot_starved_i``, ``slot_way_i``
     - input
     - 216.7, 145.4, 137.9, 134.4
     - ``kn_fill_merge``
   * - ``kn_data_issue``
     - ``issue_bank_o``, ``issue_full_o``
     - output
     - 82.2, 62.8
     - parent
   * - ``kn_data_port``
     - ``full_i``, ``full_valid_i``, ``wr_i``, ``wr_valid_i``
     - input
     - 111.4, 130.1, 112.8, 121.5
     - parent
   * - ``kn_data_read``
     - ``rd_i``, ``rd_valid_i``, ``wdata_i``
     - input
     - 116.8, 237.3, 104.8
     - parent
   * - ``kn_data_read``
     - ``row_i``
     - input
     - 411.0
     - parent (bank select) and ``kn_data_bank``
   * - ``kn_data_read``
     - ``slot_head_i``
     - input
     - 216.7
     - ``kn_fill_merge``
   * - ``kn_data_read``
     - ``data_o``, ``double_o``
     - output
     - 79.4, 76.0
     - parent
   * - ``kn_data_rsp``
     - ``merge_wait_i``
     - input
     - 102.6
     - ``kn_fill_merge``
   * - ``kn_data_rsp``
     - ``queue_count_i``
     - input
     - 165.5
     - ``kn_data_bank``

.. list-table:: Outputs of the kn_tagpipe blocks measured in the kn_tagpipe synthesis
   :header-rows: 1

   * - block
     - outputs (delay behind, ps)
   * - ``kn_atomic``
     - ``busy_t3_o`` 514.3, ``excl_ok_t3_o`` 683.4, ``pair_busy_t3_o`` 686.4
   * - ``kn_repl``
     - ``above_quota_t2_o`` 19.5, ``alloc_t3_o`` 559.7, ``at_quota_t2_o`` 20.3, ``evict_t3_o`` 557.9, ``part_rd_row_t1_o`` 18.3, ``rrip_t3_o`` 120.2, ``stash_full_t3_o`` 820.8, ``way_t3_o`` 735.5
   * - ``kn_replay_q``
     - ``backstop_count_o`` 75.7, ``flight_slot_o`` 729.9, ``lookup_match_t2_o`` 49.1, ``older_o`` 366.5, ``out_cause_o`` 57.5, ``pick_slot_o`` 278.9, ``rsv_slot_o`` 37.1, ``rsv_valid_o`` 34.5
   * - ``kn_tp_array``
     - ``ce_t2_o`` 18.9, ``entry_t2_o`` 782.5, ``hit_t2_o`` 21.1, ``rrip_t2_o`` 19.5, ``way_off_o`` 759.8
   * - ``kn_tp_errors``
     - ``full_t3_o`` 670.6

The outputs of the ``kn_tagpipe`` blocks that feed the parent's T2 and T3
logic (``kn_tp_prep``, ``kn_tp_correct`` and ``kn_tp_decide``) have long
logic behind them, and every output measured above 470 ps has a tighter
budget than the common 705 ps. The other ports of the two parents keep the
common budget: ports of the parent itself, which ``kn_top``
times whole, and ports whose path runs through logic of another block,
such as the bank commands from ``kn_data_issue`` through ``kn_data_port``
into ``kn_data_bank``. ``make port-budgets`` prints each of them with the
reason and the time it has in the parent. For the second kind that time can
be far from the common budget. In the ``kn_data`` synthesis the command
inputs of ``kn_data_bank`` (``wdata_i``, ``way_i``, ``row_i``, ``write_i``
and ``access_i``) arrive at 1,599.8 to 1,827.6 ps and those of
``kn_data_port`` from ``kn_data_issue`` at up to 1,444.7 ps, against the
705 ps that the builds of these blocks assume. Such paths are timed whole
only in the parent's synthesis (171.8 ps of worst slack for ``kn_data``,
without wires between its blocks), in ``kn_top`` and in the parent's layout.

.. list-table:: Worst slack of each block with the budgets (make synth UNIT=<block> SIZE=layout)
   :header-rows: 1

   * - block
     - with the earlier budgets (ps)
     - with the measured budgets (ps)
     - worst path with the measured budgets
   * - ``kn_data_issue``
     - 45.6
     - 85.1
     - ``head_op_i`` to ``issue_rec_o``
   * - ``kn_data_read``
     - 285.9
     - 51.9
     - ``row_i`` to ``ack_o``
   * - ``kn_data_bank``
     - 609.1
     - 609.1
     - ``lock_set_i`` to ``lock_ways_o``
   * - ``kn_data_port``
     - 471.8
     - 507.9
     - ``full_data_i`` to ``bank_wdata_o``
   * - ``kn_data_rsp``
     - 786.2
     - 786.2
     - ``rsp_reserve_i`` to ``merge_rsp_avail_o``
   * - ``kn_fill_merge``
     - 456.0
     - 456.0
     - ``sec_i`` to ``start_o``
   * - ``kn_tp_array``
     - 817.9
     - 606.8
     - ``dec_t6_i`` to ``entry_t2_o``
   * - ``kn_tp_commit``
     - 918.6
     - 918.6
     - ``mem_trk_idx_t4_i`` to ``mem_wr_alloc_info_t4_o``
   * - ``kn_tp_errors``
     - 991.8
     - 799.9
     - ``ce_t4_i`` to ``full_t3_o``
   * - ``kn_replay_q``
     - 776.4
     - 776.4
     - ``state_q`` to ``out_op_o``
   * - ``kn_atomic``
     - 472.3
     - 408.1
     - ``valid_o`` register to ``excl_ok_t3_o``
   * - ``kn_repl``
     - 150.0
     - -29.3
     - ``entry_t3_i`` to ``way_t3_o``

The earlier budgets are those of the hand-written figures and the first
``kn_data`` table for the data blocks, and of the first ``kn_tagpipe``
table, which did not walk through the parent's kept submodules, for the
tag-pipeline blocks. ``kn_data_read`` loses most of its slack because its
read-stage inputs now carry the wire allowance, which the hand-written
figures did not have. ``kn_repl`` misses by 29.3 ps on its victim path
from the T3 entries (``entry_t3_i``, 383.8 ps in the parent) to the victim
way (``way_t3_o``, 735.5 ps of T3 decision logic behind it). In ``make
synth UNIT=kn_tagpipe SIZE=layout`` the worst path of the unit runs through
that victim choice, from the T4 tag write enables through ``kn_tp_correct``,
``kn_repl`` and ``kn_tp_decide`` back into them, and meets the clock by
401.0 ps, which is less than the two wire allowances (470 ps) that it
crosses. The budget is kept as measured, and the path is a known issue.

The signed-off layouts of ``kn_data_issue`` and ``kn_data_read`` in the
table "Layout blocks at the layout size" were made under the earlier
budgets and have not been repeated with these.

The one exception is the reset port of ``kn_top``. There ``rst_ni`` reaches
only the reset synchronizer, which is cleared asynchronously and releases the
reset two cycles after ``rst_ni`` rises, so the port itself has no timing
relation to the clock and is declared a false path. The synchronizer output is
an ordinary flop output and is timed for recovery and removal at every reset
pin. In a unit build ``rst_ni`` stands for that synchronizer output, so it gets
the port delays of every other input and no exception.

Gate-level check
----------------

``make gls`` synthesizes every block of the layout build at the layout size
(``GLS_UNITS``, which is ``LAYOUT_UNITS`` unless given) and simulates its
netlist in Icarus with the platform's RVT cell models and the macro models.
The testbench syn/gls/kn_gls_tb.sv is the same for every block. Every flop
starts at X, reset is held for four cycles, and every control output of the
block must be known at every rising edge from the first one in reset to the
end of the run. A wrapper per block, syn/gls/<block>.sv, ties the block's
inputs to idle values, names its control outputs and runs a short sequence of
its own after reset. A block that is a module under other parameters takes
its module's wrapper unless it has one of its own, so ``kn_dist_port_io`` runs
that of ``kn_dist_port`` and ``kn_dist_rsp_ack`` that of ``kn_dist_rsp``. The
block's own parameters reach the wrapper as Verilog macros
(``<block>_GLS_DEFINES`` in syn/flow.mk), and ``KN_GLS_ACK_LANE`` gives the
``kn_dist_rsp`` wrapper the width of the acknowledgement entry. The target
fails unless every block prints ``GLS PASS``, and a block without a wrapper
fails.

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
     - 100 idle cycles, then one flit from each slice to the other slice's port, each delivered once with the data it was sent with and one credit returned to its slice, and the netlist must have the entry width of its lane
   * - ``kn_data_bank``
     - the head valid, the queue count, the RMW lock ways and the fill conflicts
     - 100 idle cycles with an empty queue, then an RMW, a read and a full-line write pushed to three rows. The RMW must lock its own way of its set and nothing in another set, each fill slot must conflict exactly with a queued access to its row, and the three must pop in order with the low line bits given back from the set. Four rows in four ways (two of them at one row address) are then written through the command register and read back.
   * - ``kn_dist_rsp_ack``
     - as ``kn_dist_rsp``
     - as ``kn_dist_rsp``, with acknowledgement entries
   * - ``kn_dist_port``, ``kn_dist_port_io``
     - AWREADY, WREADY, BVALID, ARREADY, RVALID, RLAST and the request valids to every slice
     - 50 cycles without the slices' initialization, in which no ready may rise, then one single-beat read, which must leave as one request flit to one slice, and the slice's answer into the flit's reorder buffer slot, which must leave as one R beat with its ID, data and RLAST
   * - ``kn_tp_array``
     - initialization and its count, the way rewrite done and power state, and the injection done
     - the tag initialization must end within 400 cycles, then 32 sets are picked one per cycle, and every T2 lookup must show no hit and no error
   * - ``kn_tp_commit``
     - every commit and issue valid
     - 100 cycles with an empty T4, in which nothing may be committed or issued
   * - ``kn_tp_errors``
     - the T3 full flag and the error valid
     - 100 idle cycles, then one T4 event with a correctable error in two ways, which must give two log events of that kind and line
   * - ``kn_replay_q``
     - the output valid, the T2 line match, the free count, the reservations and the backstop count
     - 100 idle cycles, after which all eight entries must be free and nothing reserved, then 50 lookups of random lines, none of which may match, and no backstop wake
   * - ``kn_atomic``
     - the T2 matches, the T3 exclusive result and busy flags, and the monitor valids
     - 100 idle cycles with no monitor, then an exclusive read in T4, which must set one monitor that the next T2 lookup of its pair matches, then a write to its line, which must clear it
   * - ``kn_repl``
     - the T2 quota flags, the T3 stash quota flags, allocation, eviction and way, and the status valid
     - 100 idle cycles, then three allocations counted for one partition, whose quota flags must follow quotas of 3, 4 and 2, then a victim choice among invalid ways of a mask, which must take the lowest way of the mask
   * - ``kn_mem_wb``
     - the next free entry and the free count, the forward busy and valid flags, WVALID and the freed pulse
     - 100 idle cycles, then 50 cycles in which every entry must be free, the first one offered, and nothing may be forwarded, sent or freed
   * - ``kn_mem_trk``
     - the T2 hits, the free count, the line check, both read-port grants, AWVALID, BREADY, the freed pulse, the write error and the tracked lines
     - 100 idle cycles, then 50 random lines, for which every entry must be free and nothing may hit, block, be granted or be sent, with BREADY high
   * - ``kn_mem_stat``
     - the AR and AW hold and the status valid
     - 100 idle cycles, then reads and writes counted back to back for two partitions, whose byte counts and that of an untouched partition must read back exactly
   * - ``kn_mshr_cam``
     - the T2 hit, the list flags and count, the pending ways, the repair flag, both free counts, the allocation index, the retirement and the parked-read releases
     - 100 idle cycles, after which all 64 entries must be free and the allocation index 0, then one allocation in T4 with a list of one, after which a lookup of its line (with its set a cycle ahead) must hit with a count of one and show its way pending, no repair, one entry fewer free and the allocation index moved to 1
   * - ``kn_mshr_issue``
     - the merging and retire states of every entry, the fill-error invalidation and the memory request valid
     - 100 idle cycles with nothing requested, then one allocation of entry 0 in T4, which must send exactly one memory request and leave no entry merging or retiring
   * - ``kn_mshr_list``
     - every list count and the secondary valid
     - 100 idle cycles with every count 0 and nothing offered, then one allocation of entry 0 and the start of its fill merge, after which its list of one must be offered as the last element with the requester's ID
   * - ``kn_data_issue``
     - the bank pushes, pops and reads, the correction take, the issue valids, the fill pick and write, and the slot row checks
     - 200 cycles with empty queues, no fill and nothing in T5, in which nothing may be pushed, issued or picked
   * - ``kn_data_port``
     - the injection done and the bank access, write and load
     - 100 idle cycles without a bank command, then a single-bit injection armed and one fill row written, which must command its bank only and take the injection once
   * - ``kn_data_read``
     - the response, acknowledgement, write-back, error, correction and local valids and the error and correction counts
     - 200 cycles with nothing read, in which nothing may leave
   * - ``kn_data_rsp``
     - the merge availabilities, both free counts, the freed pulse, both output valids, both FIFO counts and the bubble request
     - 100 idle cycles, after which every response entry must be shown free and no more acknowledgement entries than that, then one reserved read response, which must leave once with its own contents and give its entry back
   * - ``kn_fill_merge``
     - the fill ready, start, pop and done, the response takes, the waits, the WDB read, both output valids, the fill slot states and the starvation flag (the error flag of a done is checked with its done pulse only, because it is a field of the fill slot)
     - 100 idle cycles, then one fill with a single read secondary, which must be started once, popped once and answered once with the fill line

Every block passes on the current RTL of main, which has the tag-pipeline
T2/T3 split, the one-record MSHR repair with its repair hold, the replay
backstop, the ingress pick change and the quota compare for both outcomes of
T3, and ``kn_replay_q`` ran again after the age limit of its pick. Each ran on the netlist of its synthesis in the table "Layout blocks at
the layout size". ``make gls`` over all 22 blocks passed in 13 minutes with
the netlists in place, most of it the timing report that each block's
synthesis step writes again, and no process went above 0.62 GB (peak resident
size from ``/usr/bin/time -v``). On the current RTL ``make gls`` ran again from
a clean clone, with every block synthesized anew, on two cores of the loaded
machine (``taskset -c 0,1``), and every block passed in 53 minutes with a peak
of 0.6 GB. The flow
synthesizes a block only when its netlist is missing or older than its
sources, so most of a first run is synthesis. The three parts of ``kn_mshr``
took the place of the ``kn_mshr`` block after those runs, and ``kn_mem_wb``
and ``kn_mem_trk`` that of ``kn_mem_wr``. Each of them, and each block whose
RTL changed since (``kn_data_bank``, ``kn_data_read``, ``kn_data_issue``,
``kn_repl``, ``kn_atomic``, ``kn_tp_array``, ``kn_dist_port``,
``kn_dist_port_io``), passed alone (``make gls-run
GLS_RUN_UNIT=<block>``) on the netlist of its own synthesis. ``make gls``
over all 25 blocks has not been run on the current RTL.

.. list-table:: Gate-level reset check of every block
   :header-rows: 1

   * - block
     - netlist cells (macros)
     - cycles after reset
     - result
     - measured by
   * - ``kn_csr``
     - 8,034 (2)
     - 276
     - pass
     - ``make gls-run GLS_RUN_UNIT=kn_csr``
   * - ``kn_maint``
     - 4,219 (0)
     - 501
     - pass
     - ``make gls-run GLS_RUN_UNIT=kn_maint``
   * - ``kn_ingress``
     - 31,243 (10)
     - 121
     - pass
     - ``make gls-run GLS_RUN_UNIT=kn_ingress``
   * - ``kn_mshr_cam``
     - 30,391 (1)
     - 124
     - pass
     - ``make gls-run GLS_RUN_UNIT=kn_mshr_cam``
   * - ``kn_mshr_issue``
     - 6,056 (6)
     - 122
     - pass
     - ``make gls-run GLS_RUN_UNIT=kn_mshr_issue``
   * - ``kn_mshr_list``
     - 3,213 (6)
     - 123
     - pass
     - ``make gls-run GLS_RUN_UNIT=kn_mshr_list``
   * - ``kn_tp_array``
     - 22,595 (34)
     - 292
     - pass
     - ``make gls-run GLS_RUN_UNIT=kn_tp_array``
   * - ``kn_tp_commit``
     - 1,500 (0)
     - 101
     - pass
     - ``make gls-run GLS_RUN_UNIT=kn_tp_commit``
   * - ``kn_tp_errors``
     - 2,310 (0)
     - 122
     - pass
     - ``make gls-run GLS_RUN_UNIT=kn_tp_errors``
   * - ``kn_replay_q``
     - 10,873 (0)
     - 151
     - pass
     - ``make gls-run GLS_RUN_UNIT=kn_replay_q``
   * - ``kn_atomic``
     - 29,973 (0)
     - 111
     - pass
     - ``make gls-run GLS_RUN_UNIT=kn_atomic``
   * - ``kn_repl``
     - 36,853 (5)
     - 110
     - pass
     - ``make gls-run GLS_RUN_UNIT=kn_repl``
   * - ``kn_mem_wb``
     - 5,997 (9)
     - 150
     - pass
     - ``make gls-run GLS_RUN_UNIT=kn_mem_wb``
   * - ``kn_mem_trk``
     - 29,863 (2)
     - 150
     - pass
     - ``make gls-run GLS_RUN_UNIT=kn_mem_trk``
   * - ``kn_mem_stat``
     - 2,678 (2)
     - 118
     - pass
     - ``make gls-run GLS_RUN_UNIT=kn_mem_stat``
   * - ``kn_data_bank``
     - 26,526 (48)
     - 120
     - pass
     - ``make gls-run GLS_RUN_UNIT=kn_data_bank``
   * - ``kn_data_issue``
     - 2,231 (0)
     - 201
     - pass
     - ``make gls-run GLS_RUN_UNIT=kn_data_issue``
   * - ``kn_data_port``
     - 16,779 (0)
     - 112
     - pass
     - ``make gls-run GLS_RUN_UNIT=kn_data_port``
   * - ``kn_data_read``
     - 10,797 (0)
     - 201
     - pass
     - ``make gls-run GLS_RUN_UNIT=kn_data_read``
   * - ``kn_data_rsp``
     - 33,590 (0)
     - 124
     - pass
     - ``make gls-run GLS_RUN_UNIT=kn_data_rsp``
   * - ``kn_fill_merge``
     - 31,406 (0)
     - 124
     - pass
     - ``make gls-run GLS_RUN_UNIT=kn_fill_merge``
   * - ``kn_dist_port``
     - 36,126 (11)
     - 95
     - pass
     - ``make gls-run GLS_RUN_UNIT=kn_dist_port``
   * - ``kn_dist_port_io``
     - 35,966 (11)
     - 95
     - pass
     - ``make gls-run GLS_RUN_UNIT=kn_dist_port_io``
   * - ``kn_dist_rsp``
     - 13,977 (18)
     - 122
     - pass
     - ``make gls-run GLS_RUN_UNIT=kn_dist_rsp``
   * - ``kn_dist_rsp_ack``
     - 8,051 (0)
     - 122
     - pass
     - ``make gls-run GLS_RUN_UNIT=kn_dist_rsp_ack``

The syntheses behind these netlists ran as three ``make synth UNIT=...
SIZE=layout`` runs over lists of blocks, side by side, on a machine with a
load of 22 to 35 on its 8 cores. Yosys took from 19 seconds (``kn_tp_errors``)
to 20 minutes (``kn_dist_port``) per block, each of the three runs took at
most 52 minutes, and no process went above 0.62 GB.

``make gls-top`` runs the top-level smoke test ``smoke_every_port_every_slice``
(dv/top/cocotb_smoke.py) on the layout-size ``kn_top`` netlist in Verilator,
through syn/gls_top.py, with the same reference model and random initial
state as the RTL test. It synthesizes ``kn_top`` at the layout size first,
unless ``GLS_TOP_NETLIST`` names an existing netlist, which must then have the
layout build's port widths. The netlist's top module is renamed
``kn_top_netlist`` and wrapped in a ``kn_top`` that make generates from the
ports and parameters of rtl/top/kn_top.sv, so the testbench
dv/top/kn_tb_top.sv instantiates it unchanged. The wrapper stops at
elaboration if the testbench asks for another size. The bound checkers are
left out because the netlist has none of their signals.

The layout-size netlist has over a million cells, which is far more than
Verilator builds comfortably from the platform's cell models. Those models
are UDPs with timing checks, and on the ``kn_ingress`` netlist they gave 53 MB
of C++ against 14 MB for the same netlist as plain gates. So Yosys first
replaces every standard cell by the function in its Liberty file
(syn/gls/cell_functions.tcl). The netlist's own modules are kept, and so are
the macros, which run on their simulation models. Flops become plain
registers with their asynchronous set and reset, and a set or reset pin tied
inactive is dropped. Each module is then written to a file of its own, which
Verilator finds by name, and every module of at least 20,000 gates
(``GLS_TOP_BLOCK_CELLS``) is built as a hierarchical block, so that each
block is optimized and compiled in a Verilator run of its own. The modules get short names on the way
(``kn_data_bank_g8``, for example), because Verilator replaces a long escaped
name such as ``kn_data_bank$kn_top.g_slice[0]...`` by a hash and then cannot
find its file. Only the testbench's signals are public
(syn/gls/kn_tb_top_public.vlt), because a public netlist keeps every gate
output as a variable, and the model is compiled at -O0, which took a third of
the compile time of -Os on ``kn_ingress`` and ran four times slower.

The build is trimmed for memory in syn/gls_top.py. Verilator links every
module that a module it has read names, so every block run reads the whole
netlist again, and the first run waits with the whole netlist in memory
while the block runs go. Verilator 5.052 starts the block runs through make
with ``--build-jobs`` as its job limit (``--verilate-jobs`` and
``--hierarchical-threads`` do not limit them), so ``--build-jobs`` is 1 and
the block runs go one at a time. The C++ is split into files of at most
10,000 statements and functions of at most 2,000 (``--output-split`` and
``--output-split-cfuncs``, against Verilator's default of 20,000 for both),
so that no compiler run is large. Verilator would otherwise concatenate the
files of each model again into as many files as ``--build-jobs`` gives
(two files per block here, 38 MB for the largest), so ``--output-groups 0``
keeps them apart. They are compiled at -O0 with two jobs unless ``KN_BUILD_JOBS`` says
otherwise. The converted netlist is kept while the netlist and
syn/gls/cell_functions.tcl are unchanged, so a repeated build starts at
Verilator (``make gls-top-gates`` runs the conversion alone).

We checked the conversion on a smaller netlist. The eleven unit tests of
``kn_csr`` pass on its layout-size netlist after the same conversion,
in Verilator from random initial state. On the layout-size ``kn_data``
netlist (225,345 cells) the conversion took 3 minutes and 1.6 GB. Verilator
then took 4 minutes and 2.9 GB for the whole netlist in one run, and
10 minutes with at most 1.5 GB in one process with four hierarchical blocks,
two of them at a time. The -O0 compile of that hierarchical model (73 MB of
C++) took 14 minutes with two jobs and 1 GB, and the model ran 5,000 cycles
with its inputs idle in 18 seconds.

On the current RTL ``make gls-top`` ran as one command from a clean clone,
with ``KN_BUILD_JOBS=1``, on the machine shared with the full-size synthesis,
the full-size tests, CI runs and layouts. It passed in 3 hours 52 minutes with
at most 5.1 GB in one process (``/usr/bin/time -v``). Of that, the synthesis
of ``make synth UNIT=kn_top SIZE=layout`` with its timing steps took most of
the time (Yosys alone 2 hours 12 minutes), the Verilator runs of the 15
hierarchical blocks and the C++ compile 48 minutes (2,865 s), and the smoke
test 191 s. The run before it, on the RTL before the age limit of the replay
pick, is kept below for the figures of each step.

On the RTL before the age limit of the replay pick (the one later change,
inside ``kn_replay_q``) the smoke test passes on the layout-size ``kn_top``
netlist. ``make gls-top`` first ran its synthesis (Yosys 56 minutes with a
peak of 1.3 GB, then the timing steps of section "Timing of kn_top"). While
the timing steps were still running, the gate-level part was run on the
netlist just made, first ``make gls-top-gates`` and then ``make gls-top``
with ``GLS_TOP_NETLIST`` set to it, so its figures were taken on a machine
shared with those steps and with other builds.

.. list-table:: make gls-top on the layout-size kn_top netlist, RTL before the replay pick age limit
   :header-rows: 1

   * - step
     - time
     - peak memory
     - result
   * - conversion to cell functions (``make gls-top-gates``)
     - 6 min
     - 5.0 GB
     - 2,587,306 gates with both slices counted, 1,071,522 in its 49 modules counted once, 15 modules of at least 20,000 gates as hierarchical blocks
   * - Verilator, first run and 15 block runs one at a time
     - 35 min
     - 7.8 GB in all (first run 5.0 GB, each block run up to 3.7 GB)
     - 274 MB of C++ in 708 files
   * - C++ compile at -O0, four jobs (``KN_BUILD_JOBS=4``)
     - 13 min
     - 2.0 GB in all, 1.2 GB in one compiler run
     - the model
   * - ``smoke_every_port_every_slice``
     - 227 s
     - 0.1 GB
     - pass, 46,780 ns simulated, as in the RTL run of the same test and seed

The whole ``make gls-top`` with the converted netlist kept took 52 minutes,
with at most 5.1 GB in one process (``/usr/bin/time -v``). The RTL model of
the same test (``pytest dv/top/test_smoke.py``, layout size, seed 1) runs the
same 46,780 ns in 16 s.

Two settings of syn/gls_top.py had to change on the way. With the compile
job count as ``--build-jobs``, Verilator started three block runs at once
next to the first run, the shared machine fell to 1.4 GB free within two
minutes, and the build was stopped. The next build ran the block
runs one at a time, but Verilator had concatenated the C++ of every model
into two files (38 MB for the largest block), so its compile was stopped
too. The earlier run on the netlist of older RTL, which the kernel
killed at 6.3 GB in its first Verilator run, had most likely started its
block runs side by side in the same way.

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
     - 4,219 (0)
     - 587
     - 837
     - 1,375
     - ``make synth UNIT=kn_maint SIZE=layout``
   * - ``kn_ingress``
     - 31,243 (10)
     - 6,500
     - 389.3
     - not read
     - ``make synth UNIT=kn_ingress SIZE=layout``, with the pick cancelled by the late signals
   * - ``kn_tagpipe``
     - 129,668 (39)
     - 28,321
     - 401.0
     - 401.0
     - ``make synth UNIT=kn_tagpipe SIZE=layout``, with each layout block kept as a module and mapped flat inside (114,930 cells and 341.3 ps on earlier RTL, when the flow still kept the larger submodules of the blocks)
   * - ``kn_mshr``
     - 37,826 (13)
     - 8,478
     - 131.9
     - 812.8
     - ``make synth UNIT=kn_mshr SIZE=layout``, mapped flat across its three parts, with the repair hold tied to its allocation and the named ways registered for the T3 match (40,129 cells and -34.4 ps before the split)
   * - ``kn_mem``
     - 41,315 (13)
     - 9,030
     - 194.3
     - 968.9
     - ``make synth UNIT=kn_mem SIZE=layout``, with the write side in ``kn_mem_wb`` and ``kn_mem_trk`` and the AW and B lines in RAM copies (53,957 cells and 206 ps before)
   * - ``kn_data``
     - 229,227 (192)
     - 325,785
     - 171.8
     - 451.2
     - ``make synth UNIT=kn_data SIZE=layout``, with each layout block kept as a module and mapped flat inside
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
   * - ``kn_data_bank`` (one bank)
     - 26,526 (48)
     - 77,326
     - 604
     - 1,586
     - ``make pnr UNIT=kn_data_bank``, synthesis step
   * - ``kn_dist_rsp`` (read-line lane)
     - 13,977 (18)
     - 6,046
     - 828
     - 1,504
     - ``make synth UNIT=kn_dist_rsp SIZE=layout``

The rows of ``kn_tagpipe`` and ``kn_data`` were measured on the current RTL
after the parents began to keep their layout blocks as modules (section
"Flow"). The rows of ``kn_mshr`` and ``kn_mem`` were measured on the
RTL with the smaller monitor compares, the MSHR record copies and the RAM
mapping of section "RAM mapping" together, runs side by side (26 and 6
minutes, peaks of 0.80 and 0.63 GB). The rows of ``kn_ingress``,
``kn_csr`` and ``kn_maint`` were measured with the same mapping one run at a
time on a machine loaded about four times over (14, 6 and 4 minutes, peaks of
0.51, 0.35 and 0.33 GB). ``kn_dist_port`` tiles the same macros under the
rule and was not synthesized again with it. ``kn_dist_rsp``
keeps its 18 macros, and a run under the rule gave the same figures as its row
(2 minutes, peak 0.36 GB).

The ``kn_mem`` row was measured again after its write side was split, with
``kn_mem_wb`` and ``kn_mem_trk`` synthesized beside it on a machine loaded
five to eight times over (Yosys 10.5 minutes for ``kn_mem``, 4.5 for
``kn_mem_trk`` and 0.5 for ``kn_mem_wb``, none above 0.45 GB). Its worst
flop-to-flop path (968.9 ps) is the one that crosses the two blocks, from
the valid flags of the tracking table through the issue pick to the read
address of the write-back RAM.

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
     - 186,166 (144)
     - 57,287
     - 413
     - 1,052
     - ``make synth UNIT=kn_dist_rsp SIZE=full``
   * - ``kn_dist_port`` (one port)
     - 37,265 (11)
     - 8,138
     - 275
     - 570
     - ``make synth UNIT=kn_dist_port SIZE=full``
   * - ``kn_ingress``
     - 105,682 (10)
     - 17,165
     - 226.0
     - not read
     - ``make synth UNIT=kn_ingress SIZE=full``
   * - ``kn_tagpipe``
     - 140,362 (277)
     - 95,580
     - 305.2
     - not read
     - ``make synth UNIT=kn_tagpipe SIZE=full``, mapped module by module, on the T2/T3 split before the one-record MSHR repair and the replay backstop were merged

The ``kn_ingress`` row is of the pick that the empty-slot request, the
initialization flag and the admit flag only cancel. Before that change its
worst path ran from ``data_ingress_bubble_req_i`` through the pick into the
operation output and missed the clock by 67.6 ps, and with the empty-slot
request alone taken out of the pick by 62.7 ps from
``tagpipe_ingress_init_done_i``. Its worst path now runs from the
configuration input ``csr_slice_cfg_i`` into the operation output (depth 17).
The ``kn_tagpipe`` run with the parts mapped as separate modules had 208.7 ps
on the RTL before the T2/T3 split, so the misses of its T4 decision path
(-100.0 ps at the full size and -0.8 ps at the layout size) were seen only in
the ``kn_top`` runs. The worst path of the split is from ``set_tag_we_t4_q``
to ``set_tag_we_t4_q`` (depth 47), and at the full size its worst T3 path
spends about 0.24 ns in ``kn_tp_correct``, 0.9 ns in ``kn_repl`` for the
victim choice and 0.77 ns in ``kn_tp_decide``.

At the full size the worst path of ``kn_csr`` is the error-log arbitration
over sixteen slices, from ``slice_csr_err_valid_i[12]`` to
``csr_slice_err_ready_o[11]`` (depth 12). It is a feedthrough from valid to
ready and still has 339 ps of slack after the 705 ps budget at each port. Both runs together took 3 minutes with a
peak of 380 MB. Every unit was timed at the full size on the current RTL
within the full-size ``make synth`` of ``kn_top`` (section "Timing of kn_top").

The full-size ``kn_dist_rsp`` of the read-line lane holds sixteen slice RAMs of
40 x 521 bits (nine fakeregfile_64x64 macros each), the write register of each
slice with its copy, and the port crossbar. Its worst path runs from the port
field of an arriving flit (``slice_rsp_port_i``, with the 705 ps input budget)
through the port and slice arbiters and the compare of the read row with the
pending write row into the forward flag of a slice (depth 18). The read row is
an AND-OR of the grant one-hot, because a read row encoded from the grant
after both arbiters missed the clock by 150 ps. Registering the RAM writes
took the unit from 139,626 to 186,166 cells, for the 16 x 521-bit copy
registers, the enable multiplexers of both registers and the third input of
the slice output multiplexer. The run took 27 minutes with a peak of 1.5 GB. The
full-size ``kn_dist_port`` differs from
the layout one only in the request-side credits and valids of sixteen slices,
and its run took 49 minutes with a peak of 0.5 GB on a machine loaded about three times over. The acknowledgement lane of
``kn_dist_rsp`` has been timed at the full size only within ``kn_top``
(section "Timing of kn_top").

The searched fields of the ``kn_mshr`` records are a packed array of flops and
the fields read by index come from five ``kn_ram_1r1w`` copies. Its run took
15 minutes with a peak of 0.8 GB on a machine loaded about four times over,
and the ``kn_mem`` run took 8 minutes with a peak of 0.8 GB. ``kn_mem`` grew from 86,389 cells when
its byte counters moved from one 64 x 42-bit flop table into two RAMs, one
per channel: each RAM is under the 4,096 bits that the ASAP7 wrapper maps to
macros, so both are flops, twice the bits of the old table.

.. list-table:: Layout blocks at the layout size
   :header-rows: 1

   * - block
     - unit
     - contents
     - cells (macros) after synthesis
     - worst slack after synthesis (ps)
     - setup slack WC / BC (ps)
     - hold slack WC / BC (ps)
     - unrouted nets, DRC
     - layout run time, peak memory
     - measured by
   * - ``kn_csr``
     - ``kn_csr``
     - ``kn_csr_apb``, ``kn_csr_regs``, ``kn_csr_err_log``, ``kn_csr_part``
     - 8,034 (2)
     - 692.4
     - 435.8 / 780.6
     - 13.0 / 8.7
     - 0, 0
     - 2 h 53 min, 4.8 GB
     - ``make synth UNIT=kn_csr SIZE=layout``, ``make pnr UNIT=kn_csr``
   * - ``kn_maint``
     - ``kn_maint``
     - the unit
     - 4,219 (0)
     - 836.9
     - 622 / 894
     - 19.3 / 24.3
     - 0, 0
     - 31 min, 5.4 GB
     - ``make synth UNIT=kn_maint SIZE=layout``, ``make pnr UNIT=kn_maint``
   * - ``kn_ingress``
     - ``kn_ingress``
     - ``kn_ingress_port``, ``kn_wdb``, ``kn_regulator``
     - 31,243 (10)
     - 389.3
     - 12.9 / 479, older netlist
     - 26.1 / 16.3, older netlist
     - 0, 0, older netlist
     - 2 h 51 min, 16 GB
     - ``make synth UNIT=kn_ingress SIZE=layout``, ``make pnr UNIT=kn_ingress``
   * - ``kn_mshr_cam``
     - ``kn_mshr``
     - line CAM with the T2 lookups, repair record and hold, retirement, free counts and allocation index
     - 30,391 (1)
     - 149.9
     - not run
     - not run
     - not run
     - not run
     - ``make synth UNIT=kn_mshr_cam SIZE=layout``
   * - ``kn_mshr_issue``
     - ``kn_mshr``
     - entry states, memory request and fill-error invalidation
     - 6,056 (6)
     - 1,138.2
     - 808.9 / 1,241.8 (second run; the first missed hold by 0.3 ps at WC and 4.3 ps at BC)
     - 26.0 / 17.8
     - 0, 0
     - 27 min, 3.8 GB
     - ``make pnr UNIT=kn_mshr_issue``
   * - ``kn_mshr_list``
     - ``kn_mshr``
     - secondary lists with their walk and the closed-list FIFO
     - 3,213 (6)
     - 1,077.2
     - 782.5 / 1,242.6 (second run; the first missed hold by 0.2 ps at BC)
     - 30.8 / 20.9
     - 0, 0
     - 15 min, 3.1 GB
     - ``make pnr UNIT=kn_mshr_list``
   * - ``kn_tp_array``
     - ``kn_tagpipe``
     - ``kn_tag_ram``, T1 and T2, way-off register
     - 22,685 (34)
     - 606.8
     - not signed off: with the macros in stacks around channels, global routing on M2 to M5 converged after 12 extra iterations, and the setup estimate after its repair was 20.1 at WC (section "Floorplan of kn_tp_array"); detailed routing not run yet
     - not reached
     - not reached
     - 32 min to global routing, 1.4 GB
     - ``make pnr UNIT=kn_tp_array PNR_STAGE=grt``
   * - ``kn_tp_commit``
     - ``kn_tagpipe``
     - T4 commit and T5 issue
     - 1,500 (0)
     - 918.6
     - 841.6 / 893.4
     - 0.0 / 0.0
     - 0, 0
     - 21 min, 3.3 GB
     - ``make synth UNIT=kn_tp_commit SIZE=layout``, ``make pnr UNIT=kn_tp_commit``
   * - ``kn_tp_errors``
     - ``kn_tagpipe``
     - tag error events
     - 2,310 (0)
     - 799.9
     - 547.8 / 764.6
     - 13.0 / 18.1
     - 0, 0
     - 18 min, 2.6 GB
     - ``make synth UNIT=kn_tp_errors SIZE=layout``, ``make pnr UNIT=kn_tp_errors``
   * - ``kn_replay_q``
     - ``kn_tagpipe``
     - replay queue
     - 10,873 (0)
     - 776.4
     - 313.9 / 649.6
     - 33.6 / 22.7
     - 0, 0
     - 35 min, 5.8 GB
     - ``make synth UNIT=kn_replay_q SIZE=layout``, ``make pnr UNIT=kn_replay_q``
   * - ``kn_atomic``
     - ``kn_tagpipe``
     - exclusive monitors and their T3 match register
     - 29,775 (0)
     - 408.1
     - not run
     - not run
     - not run
     - not run
     - ``make synth UNIT=kn_atomic SIZE=layout``
   * - ``kn_repl``
     - ``kn_tagpipe``
     - partition table, counters, stash quotas and victim choice
     - 36,853 (5)
     - -29.3, under the measured budgets (a known issue, section "Constraints")
     - not run
     - not run
     - not run
     - not run
     - ``make synth UNIT=kn_repl SIZE=layout``
   * - ``kn_mem_wb``
     - ``kn_mem``
     - write-back data buffer: entries and pins, data RAM, W beat, forward copies
     - 5,997 (9)
     - 786.0
     - 670.1 / 1,200.5 (M2 to M7, pins on two layers per edge)
     - 26.0 / 3.3
     - 0, 0
     - 23 min, 4.6 GB
     - ``make pnr UNIT=kn_mem_wb``
   * - ``kn_mem_trk``
     - ``kn_mem``
     - write tracking: table, T2 lookup, read check, chains, issue and read-port pick, AW queue with the RAM copies, B
     - 29,863 (2)
     - 204.2
     - not run
     - not run
     - not run
     - not run
     - ``make synth UNIT=kn_mem_trk SIZE=layout``
   * - ``kn_mem_stat``
     - ``kn_mem``
     - byte counters
     - 2,678 (2)
     - 1,321.9
     - 1,006.5 / 1,453.4
     - 3.3 / 14.8
     - 0, 0
     - 56 min, 3.6 GB (three threads, routed on M2 to M5 under the block power grid, pins on M4 and M5)
     - ``make synth UNIT=kn_mem_stat SIZE=layout``, ``make pnr UNIT=kn_mem_stat``
   * - ``kn_data_bank``
     - ``kn_data``
     - one bank with its queue, command register and row register
     - 27,128 (48)
     - 609.1
     - not signed off: the third run, the first with the registered row, met setup by 1.8 at WC after the repair of clock tree synthesis and hold by 20 after 3,426 hold buffers, and was stopped in global routing with congestion iterations (the second run had ``rdata_o`` at -170.6 there)
     - not reached
     - not reached
     - stopped in global routing
     - ``make pnr UNIT=kn_data_bank``
   * - ``kn_data_issue``
     - ``kn_data``
     - bank issue
     - 2,535 (0)
     - 85.1
     - 22.2 / 513.4 (current RTL, earlier budgets)
     - 32.8 / 29.3
     - 0, 0
     - 8 min, 1.9 GB
     - ``make pnr UNIT=kn_data_issue``
   * - ``kn_data_port``
     - ``kn_data``
     - bank commands, ``kn_data_row_enc``
     - 16,779 (0)
     - 507.9
     - 134.6 / 498.5 (third run, pins on M4 and M5; the second, with pins on M2 to M5, kept 2 metal spacing violations at M2 pins beside ``clk_i`` through 58 router passes; the first, on the 125 um die, was stopped in routing at 7.7 GB)
     - 44.6 / 32.7
     - 0, 0
     - 47 min, 10.3 GB
     - ``make pnr UNIT=kn_data_port``
   * - ``kn_data_read``
     - ``kn_data``
     - read stage, ``kn_data_row_dec``
     - 11,151 (0)
     - 51.9
     - 50.6 / 677.0 (pins on two layers per edge, earlier budgets)
     - 29.6 / 21.3
     - 0, 0
     - 30 min, 8.5 GB
     - ``make pnr UNIT=kn_data_read``
   * - ``kn_data_rsp``
     - ``kn_data``
     - both ``kn_rsp_fifo``
     - 33,590 (0)
     - 786.2
     - not run
     - not run
     - not run
     - not run
     - ``make synth UNIT=kn_data_rsp SIZE=layout``
   * - ``kn_fill_merge``
     - ``kn_data``
     - fill merge with its ``kn_amo_alu``
     - 31,406 (0)
     - 456.0
     - not run
     - not run
     - not run
     - not run
     - ``make synth UNIT=kn_fill_merge SIZE=layout``
   * - ``kn_dist_port``
     - ``kn_dist``
     - core port: ``kn_dist_rd_split``, ``kn_dist_wr_split``, ``kn_rob``, ``kn_wr_tracker``
     - 36,358 (11)
     - 499.7
     - not signed off: its first run on the current RTL was stopped in global routing with congestion iterations
     - not reached
     - not reached
     - stopped in global routing
     - ``make synth UNIT=kn_dist_port SIZE=layout``, ``make pnr UNIT=kn_dist_port``
   * - ``kn_dist_port_io``
     - ``kn_dist``
     - I/O port, the same modules
     - 37,051 (11)
     - 480.6
     - not run
     - not run
     - not run
     - not run
     - ``make synth UNIT=kn_dist_port_io SIZE=layout``
   * - ``kn_dist_rsp``
     - ``kn_dist``
     - read-line lane
     - 13,977 (18)
     - 827.7
     - 585.7 / 1,121.2
     - 6.1 / 1.4
     - 0, 0
     - 4 h 18 min, 10.3 GB
     - ``make synth UNIT=kn_dist_rsp SIZE=layout``, ``make pnr UNIT=kn_dist_rsp``
   * - ``kn_dist_rsp_ack``
     - ``kn_dist``
     - acknowledgement lane
     - 8,051 (0)
     - 1,023.3
     - 647.2 / 1,176.3
     - 3.1 / 8.8
     - 0, 0
     - 1 h 48 min, 4.5 GB
     - ``make synth UNIT=kn_dist_rsp_ack SIZE=layout``, ``make pnr UNIT=kn_dist_rsp_ack``

The synthesis columns are of the current RTL of main (``kn_replay_q`` with the
age limit of its pick), measured by ``make
synth UNIT=<block> SIZE=layout`` on the netlists that the table "Gate-level
reset check of every block" checks. The layout columns are filled where a
layout is signed off. ``kn_dist_rsp``
was signed off on the registered-write RTL, which the later changes did
not touch: 21,649 instances without fill cells (2,142 flops, 18 macros, 1,350
tap cells) at 44% utilization, after clock tree synthesis added 2,879 hold
buffers for the 970 endpoints that violated hold before repair. It ran with
eight threads beside other layouts, syntheses and simulations, most of the
time in detailed routing (3 h 30 min). ``kn_csr`` was laid out again on the
current RTL, with the MON_REPLAY_BACKSTOP register, and is signed off: setup
435.8 / 780.6 ps and hold 13.0 / 8.7 ps at WC / BC, no unrouted net and no DRC
violation (``make pnr UNIT=kn_csr``, 2 h 53 min with a peak of 4.8 GB, most of
it in detailed routing, on a machine loaded about three times over). The
``kn_maint`` layout is of the current RTL too. The ``kn_ingress`` layout is of
a netlist before the ingress pick change and before the mapping rule of section
"RAM mapping", under which its regulator configuration RAM is a
fakeregfile_64x64 macro, and has not been repeated, because its last run needed
16 GB. After layout ``kn_maint`` has 5,422 standard cells at 45% core
utilization and ``kn_ingress`` 44,222 and 9 macros at 42%. ``kn_maint`` took 31
minutes of flow steps with a peak of 5.4 GB. An earlier ``kn_csr`` layout, with
the ports timed from the ideal clock edge, needed 1,162 hold buffers at clock
tree synthesis where the reference-pin runs need a handful. ``kn_replay_q``
was laid out on the current RTL (with the age limit of its pick) and is signed
off: its detailed routing took 21 of its 35 minutes. The first ``kn_data_read``
layout, on the 115 um die of the pin rule, left 68 ``ack_o`` outputs at -135.2 ps
after the setup repair of clock tree synthesis (-196.1 ps before placement
repair). The paths run from the row inputs (``row_i``) through the granule
decode into the acknowledgement, a feedthrough that the common budgets give
940 ps and synthesis met by 22.5 ps. The run was stopped in detailed routing.

Worst paths
~~~~~~~~~~~

The depth counts cells between the launching flop (or input port) and the
capturing flop (or output port). Ports carry the 705 ps budget of the SDC,
except the ports of data blocks that have budgets of their own (see
"Constraints").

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
     - 837
     - 18
     - ``csr_slice_cfg_i[1]`` (way power)
     - ``set_q``
     - way power change detection starting the walker
   * - ``kn_maint``
     - 846
     - 17
     - ``csr_slice_cfg_i[1]``
     - ``ways_left_q``
     - the same, into the way list
   * - ``kn_maint``
     - 855
     - 16
     - ``csr_slice_cfg_i[1]``
     - ``maint_tagpipe_cmd_o``
     - the same, into the walk command to the tag pipeline
   * - ``kn_ingress``
     - 244
     - 16
     - ``data_ingress_bubble_req_i``
     - ``ingress_tagpipe_op_o``
     - fill bubble request through the pick priority and the operation multiplexer, combinational to the tag pipeline
   * - ``kn_ingress``
     - 450
     - 11
     - ``data_ingress_bubble_req_i``
     - ``ingress_maint_ready_o``
     - the same priority into the maintenance ready
   * - ``kn_ingress``
     - 451
     - 11
     - ``data_ingress_bubble_req_i``
     - ``ingress_data_fix_ready_o``
     - the same priority into the ECC-correction ready
   * - ``kn_tagpipe``
     - 304
     - 30
     - ``maint_tagpipe_cmd_i[42]``
     - ``dec_t4_q``
     - range scope of a maintenance walk (line minus base, compared with the length) through the T3 decision into the T4 decision register
   * - ``kn_tagpipe``
     - 307
     - 30
     - ``maint_tagpipe_cmd_i[42]``
     - ``entry_t4_q``
     - the same path into the T4 tag entries
   * - ``kn_tagpipe``
     - 500
     - 37
     - ``u_atomic.apply_q``
     - ``u_atomic.rank_q``
     - deferred monitor update through the monitor pick and the rank update (worst flop-to-flop path)
   * - ``kn_mshr``
     - 177
     - 15
     - ``tagpipe_mshr_line_t2_i[34]``
     - ``mshr_tagpipe_wr_reserved_t2_o``
     - 64-entry line CAM into the write-reservation flag of the hit, combinational to T2
   * - ``kn_mshr``
     - 187
     - 14
     - ``tagpipe_mshr_line_t2_i[34]``
     - ``mshr_tagpipe_sec_count_t2_o[3]``
     - the same CAM into the secondary count
   * - ``kn_mshr``
     - 200
     - 14
     - ``tagpipe_mshr_line_t2_i[15]``
     - ``mshr_tagpipe_sec_full_t2_o``
     - the same CAM into the full flag of the secondary list
   * - ``kn_mem``
     - 225
     - 14
     - ``tagpipe_mem_line_t2_i[0]``
     - ``mem_tagpipe_wb_fwd_idx_t2_o[2]``
     - write-tracking compare for read-after-evict forwarding into the youngest-entry index
   * - ``kn_mem``
     - 254
     - 14
     - ``tagpipe_mem_line_t2_i[34]``
     - ``mem_tagpipe_wb_fwd_t2_o``
     - write-back line compare for read-after-evict forwarding into the forward flag
   * - ``kn_mem``
     - 269
     - 13
     - ``mshr_mem_req_i[21]``
     - ``mem_mshr_req_ready_o``
     - read check of the MSHR request against the tracked lines into the request ready
   * - ``kn_dist_port``
     - 500
     - 24
     - ``rsp_port_rdata_i[516]``
     - ``u_rob.chain_slot_q``
     - slot of an arriving line through the bypass check, the start of its burst and the finishing burst's link into the successor register
   * - ``kn_dist_port``
     - 550
     - 24
     - ``rsp_port_rdata_i[516]``
     - ``u_rob.chain_valid_q``
     - the same start through the tail flag of the finishing burst and the tail compare of a burst allocated in that cycle
   * - ``kn_dist_port``
     - 563
     - 21
     - ``u_wr_split.u_queue.read_index_q``
     - ``s_axi_wready_o``
     - head of the AW queue through the line address, the slice hash and the credit check into WREADY
   * - ``kn_dist_rsp``
     - 828
     - 10
     - ``slice_rsp_valid_i[1]``
     - ``forward_q[1]``
     - valid of an arriving flit through the port and slice arbiters and the compare of the read row with the pending write row into the forward flag of slice 1
   * - ``kn_dist_rsp``
     - 1,008
     - 8
     - ``slice_rsp_valid_i[1]``
     - slice 1 RAM ``raddr_in``
     - the same arbiters into the read address of the slice RAM
   * - ``kn_data``
     - 172
     - 19
     - ``mshr_data_sec_valid_i``
     - ``data_ingress_wdb_rd_o``
     - the merge walk's WDB request through the WDB port priority into the read request, a path from input to output that both port budgets share
   * - ``kn_data``
     - 198
     - 18
     - ``mshr_data_sec_valid_i``
     - ``data_ingress_wdb_free_o``
     - the same path into the line release
   * - ``kn_data``
     - 472
     - 45
     - ``u_merge.slot_line_q``
     - bank 0 ``cmd_wdata_q``
     - set of a waiting fill through the bank queue's row search, the fill pick, the slot line multiplexer and the row encoder into the bank write data (worst flop-to-flop path)

Before the fill pick was made independent of the issue, ``kn_data`` with its
bank command registers missed the clock by 191 ps from ``tagpipe_data_op_t5_i``
through the issue and the fill pick into the bank write data, and by 42 ps on
the flop-to-flop path above. The read path after the macro (way and bank
multiplexers, SECDED correction and the response or acknowledgement build)
met the clock in the same cycle with 625 ps to spare in the synthesis of
``kn_data``, but not in the layouts of ``kn_data_bank`` and ``kn_data_read``,
so the row is now registered in the bank and checked in the next cycle, and
the unloaded read hit takes 14 cycles. The ``kn_data`` rows above are from
``make synth UNIT=kn_data SIZE=layout`` on that RTL (229,702 cells with 192
macros, 171.8 ps of worst slack).

Timing of kn_top
~~~~~~~~~~~~~~~~

The current RTL was synthesized and timed at both sizes from clean clones of
main. At the full size ``make synth`` took 70 minutes in Yosys and the timing
step (syn/hier_timing.py) 1 hour 49 minutes, most of it in the ``kn_data``
run (5,314 s, 1.5 GB), because the other unit runs went side by side with it
under the same inputs. The largest run, ``kn_top`` with slice 0 in gates,
took 426 s with 5.4 GB. At the layout size the synthesis of ``make gls-top``
(``make synth UNIT=kn_top SIZE=layout``) took 2 hours 12 minutes in Yosys on
a machine loaded about three times over.

.. list-table:: kn_top timing on the current RTL (``make synth`` at the full size, the synthesis of ``make gls-top`` at the layout size)
   :header-rows: 1

   * - unit or figure
     - full size: cells (macros) of one instance
     - full size: slack alone / in kn_top within the slew limit (ps)
     - layout size: cells (macros) of one instance
     - layout size: slack alone / in kn_top within the slew limit (ps)
   * - ``kn_top``, whole design
     - 10,941,131 (11,424), 19.67 mm2
     - worst 38.6 within the slew limit, -10,469.7 over all paths
     - 1,054,306 (574), 0.76 mm2
     - worst 106.0 within the slew limit, -448.3 over all paths
   * - ``kn_ingress``
     - 105,841 (10)
     - 155.4 / 516.6
     - 30,441 (10)
     - 326.0 / 654.1
   * - ``kn_tagpipe``
     - 137,205 (277)
     - 269.1 / 38.6
     - 116,050 (39)
     - 330.4 / 107.4
   * - ``kn_mshr``
     - 41,990 (14)
     - 40.0 / above 539.7
     - 40,622 (14)
     - 35.9 / 698.7
   * - ``kn_mem``
     - 54,999 (11)
     - 232.3 / above 539.7
     - 55,793 (11)
     - 226.2 / 881.3
   * - ``kn_data``
     - 299,773 (384)
     - 207.5 / 429.1
     - 225,886 (192)
     - 130.5 / 420.7
   * - ``kn_maint``
     - 4,253 (0)
     - 911.8 / above 539.7
     - 4,317 (0)
     - 829.8 / 952.1
   * - ``kn_dist`` (all ports and both lanes)
     - 619,209 (286)
     - 93.2 in kn_top
     - 98,947 (40)
     - 106.0 in kn_top
   * - ``kn_dist_rsp``, read-line lane
     - 186,455 (144)
     - 375.3 / above 539.7
     - 13,994 (18)
     - 826.2 / above 1,082.8
   * - ``kn_dist_rsp``, acknowledgement lane
     - 37,333 (32)
     - 652.6 / above 539.7
     - 8,627 (0)
     - 1,010.2 / above 1,082.8
   * - ``kn_csr`` (flattened into kn_top)
     - 10,746 (2)
     - 528.9 in kn_top
     - 7,783 (2)
     - 709.1 in kn_top

"Alone" is the unit's own run with the common port budgets, and "in kn_top"
the worst endpoint of the unit's instance in the ``kn_top`` runs, counting
only paths within the slew limit ("above" where the run reports no path
under that figure). Every path within the slew limit meets 2.35 ns at both
sizes. At the full size the worst such path is the way power-down path of
*Knighton-LLC design review*, section "Timing of the way power-down path",
from ``maint_data_pwr_down_o[2]`` of ``kn_maint`` into ``prep_t3_q[0]`` of
``kn_tagpipe`` (38.6 ps, depth 51), and within ``kn_dist`` the reorder
buffer of a port (93.2 ps). Over all paths the worst at the full size starts
at ``share_slots_q`` of ``kn_csr``, whose unbuffered net reaches all sixteen
slices, and at the layout size at the replay queue through the pick of
``kn_ingress`` as below. Both miss for want of buffering on nets between
separately mapped modules.

With those nets buffered (``make synth-buffered``, section "Buffered paths
between units") the current RTL gives these figures. The full-size run took
26 minutes with a peak of 7.8 GB, and the layout-size run 10 minutes with
3.5 GB.

.. list-table:: Buffered paths on the current RTL
   :header-rows: 1

   * - figure
     - full size (``make synth-buffered``)
     - layout size (``make synth-buffered SIZE=layout``)
   * - worst path of the run
     - -83.0 ps, inside ``kn_rob`` of a ``kn_dist`` port, ``burst_q`` to ``head_q`` (depth 63)
     - -143.0 ps, the way power-down path
   * - way power-down path, ``maint_data_pwr_down_o`` to ``prep_t3_q[0]``
     - -80.7 ps (depth 66)
     - -143.0 ps (depth 67)
   * - other paths between slice-0 units, worst
     - 297.7 ps, ``kn_mshr`` to the bank command of ``kn_data``
     - 270.9 ps, the same path
   * - paths between ``kn_dist`` parts, worst
     - 339.6 ps, read-line lane to a reorder buffer
     - 399.1 ps, the same path
   * - paths between slice 0 and ``kn_dist``, worst
     - 1,136.9 ps
     - 1,573.3 ps

The power-down path and its proposed fix are in *Knighton-LLC design review*,
section "Timing of the way power-down path". The reorder-buffer paths stay
inside one unit, so the inter-unit lines of the report do not show them. At
the layout size the same buffering leaves 256 endpoints inside ``kn_rob`` at
-101.3 ps. ``kn_dist_port`` met the clock in its own synthesis (336.7 ps at
the layout size), so the miss comes from buffers that ``repair_design``
inserts before placement on the high-fanout nets of the reorder buffer. These
figures are of the RTL before the reorder buffer took its start from
registered candidates, which removes the path (*Knighton-LLC design review*,
section "Timing of the reorder buffer start path"). With that change the
unit netlist has 1,225.7 ps from ``burst_q`` to ``head_q`` after the same
buffering, against 332.1 ps before, but ``make synth`` and ``make
synth-buffered`` have not been run on it.

The first figures with the tag-pipeline T2/T3 split, the MSHR repair with its
hold and the replay backstop were of the layout size, on the RTL before the age
limit of the replay pick, and are kept for their path details. They
come from the synthesis that ``make gls-top`` runs first, which is the same
run as ``make synth UNIT=kn_top SIZE=layout``. Yosys took 56 minutes with a
peak of 1.3 GB and the timing step 89 minutes with at most 2.4 GB in one run,
both on a machine loaded about three times over. The design is 1,051,078
cells with 574 macros and 763,919 um2.

.. list-table:: kn_top timing at the layout size, RTL before the replay pick age limit (``make gls-top``, the synthesis of ``make synth UNIT=kn_top SIZE=layout``)
   :header-rows: 1

   * - unit
     - cells (macros), one instance
     - instances
     - worst slack alone, all / limited (ps)
     - worst slack in ``kn_top``, all / limited (ps)
   * - ``kn_data``
     - 225,886 (192)
     - 2
     - 130.5 / 130.5
     - 420.7 / 420.7
   * - ``kn_tagpipe``
     - 115,351 (39)
     - 2
     - 330.4 / 330.4
     - -413.4 / 107.4
   * - ``kn_mem``
     - 55,474 (11)
     - 2
     - 211.6 / 211.6
     - 639.8 / 867.2
   * - ``kn_mshr``
     - 40,622 (14)
     - 2
     - 35.9 / 35.9
     - 698.7 / 698.7
   * - ``kn_ingress``
     - 29,851 (10)
     - 2
     - 364.9 / 364.9
     - 654.1 / 654.1
   * - ``kn_maint``
     - 4,317 (0)
     - 2
     - 829.8 / 829.8
     - 945.3 / 945.3
   * - ``kn_slice`` (flattened)
     - 471,504 (266)
     - 2
     - not a module
     - -413.4 / 107.4
   * - ``kn_dist`` (flattened)
     - 98,935 (40)
     - 1
     - not a module
     - 106.0 / 106.0
   * - ``kn_dist_port`` (flattened, core port)
     - 38,039 (11)
     - 1
     - not a module
     - 106.0 / 106.0
   * - ``kn_dist_port`` (flattened, I/O port)
     - 38,275 (11)
     - 1
     - not a module
     - 106.0 / 106.0
   * - ``kn_dist_rsp`` read lines
     - 13,994 (18)
     - 1
     - 826.2 / 970.7
     - 1,423.3 / 1,570.1
   * - ``kn_dist_rsp`` acknowledgements
     - 8,627 (0)
     - 1
     - 1,010.2 / 1,010.2
     - 1,607.3 / 1,607.3
   * - ``kn_csr`` (flattened)
     - 7,783 (2)
     - 1
     - not a module
     - 709.1 / 709.1

Within the slew limit every path meets the clock. The worst is 106.0 ps in
the reorder buffer of core port 0, from ``burst_q`` to ``head_q`` (depth 44),
and inside slice 0 it is 107.4 ps, from the way power-down of ``kn_maint``
(``maint_data_pwr_down_o``) into ``prep_t3_q`` of ``kn_tagpipe`` (depth 46).
Alone, ``kn_mshr`` has the least slack, 35.9 ps from
``tagpipe_mshr_repair_ways_t2_i`` to ``mshr_tagpipe_repair_info_t2_o``
(depth 16), which is the repair path of the hold.

Over all paths one path family misses. The worst path of the design runs
from the replay queue state of ``kn_tagpipe`` (``u_replay_q`` ``state_q[5]``)
through the pick of ``kn_ingress`` back into T3 of ``kn_tagpipe``
(``prep_t3_q[94]``), with -413.4 ps at depth 27. Its logic is fast: the
replay queue output leaves ``kn_tagpipe`` at 661 ps and the last gate of
``kn_ingress`` starts at 978 ps. That gate, an AO221x1 driving bit 52 of
``ingress_tagpipe_op``, carries 36 inputs of ``kn_tagpipe`` (171 fF) and
takes 1,135 ps with a slew of 2,420 ps, and the XNOR that receives the slow
edge adds 350 ps. The net is one that synthesis leaves unbuffered between two
modules, so the path is slow for want of buffering, not for its logic. The
same loop through the models (slice 1 in the first ``kn_top`` run, both
slices in the second) gives -129.4 ps on the same bit over the same limit,
and a second path from
the replay queue, through another unbuffered gate of ``kn_ingress`` into
``tagpipe_mshr_set_t1_o``, misses by 6.3 ps. The slice run counts 12,163 pins
over the slew limit and 42 drivers over their maximum capacitance, and the
``kn_dist`` run 3,446 pins. "Buffered paths between units" below times the
same netlist with such nets buffered.

.. list-table:: Named paths on the layout-size kn_top netlist, RTL before the replay pick age limit (``make gls-top``)
   :header-rows: 1

   * - name
     - slack (ps)
     - depth
     - from
     - to
   * - ``t5_issue``
     - 1,150.6
     - 22
     - ``u_tagpipe.u_commit`` ``data_op_t5_o[86]``
     - ``u_data`` bank 1 ``cmd_way_en_q[4]``
   * - ``t4_wdb_read``
     - 1,523.0
     - 15
     - ``u_tagpipe`` ``dec_t4_q[102]``
     - ``u_ingress.u_wdb`` macro read address (over the slew limit inside ``kn_data``)
   * - ``retire_free_count``
     - 1,198.2
     - 22
     - ``u_data.u_merge`` ``slot_complete_q[1]``
     - ``u_tagpipe`` ``set_alloc_way_t4_q[6]``

The unit runs took 2,461 s for ``kn_data`` with 1.1 GB, 433 s for
``kn_mshr``, 429 s for ``kn_tagpipe``, 264 s for ``kn_mem``, 200 s for
``kn_ingress`` and about 100 s each for the two ``kn_dist_rsp`` lanes and
``kn_maint``, each of these under 0.7 GB. The ``kn_top`` run with slice 0 in
gates took 937 s with 2.4 GB, and the run with the slices as models 220 s
with 0.6 GB.

An earlier full-size timing run was made on the RTL before the
latest area changes (the ``kn_tagpipe`` monitor compares, the ``kn_mshr``
record copies, the ``kn_mem`` W path, the ``kn_dist_port`` reduction, the
registered ``kn_dist_rsp`` writes and the RAM mapping rule). Yosys took 2 hours
39 minutes with a peak of 2.1 GB, and the timing step 47 minutes with at most
7.1 GB in one run (the ``kn_top`` run with slice 0 and ``kn_dist`` in gates).
The design is 13,136,836 cells, 11,158 of them macros, and 19.9 mm2.

.. list-table:: kn_top timing at the full size, RTL before the latest area changes
   :header-rows: 1

   * - unit
     - cells (macros), one instance
     - instances
     - worst slack alone, all / limited (ps)
     - worst slack in ``kn_top``, all / limited (ps)
   * - ``kn_data``
     - 300,032 (384)
     - 16
     - 207.5 / 207.5
     - 439.9 / 439.9
   * - ``kn_tagpipe``
     - 157,635 (276)
     - 16
     - -100.0 / -100.0
     - -10,149.3 / -100.0
   * - ``kn_ingress``
     - 112,781 (9)
     - 16
     - -279.0 / -67.6
     - 374.4 / 379.8
   * - ``kn_mshr``
     - 101,006 (4)
     - 16
     - 112.6 / 112.6
     - above 573.7
   * - ``kn_mem``
     - 89,302 (9)
     - 16
     - 233.7 / 233.7
     - above 573.7
   * - ``kn_maint``
     - 4,201 (0)
     - 16
     - 861.5 / 861.5
     - 484.9 / 484.9
   * - ``kn_slice`` (flattened)
     - 764,960 (682)
     - 16
     - not a module
     - -10,149.3 / -100.0
   * - ``kn_dist`` (flattened)
     - 880,531 (244)
     - 1
     - not a module
     - 190.7 / 190.7
   * - ``kn_dist_port`` (flattened, core and I/O)
     - 46,277 (10)
     - 10
     - not a module
     - 190.7 / 190.7
   * - ``kn_dist_rsp`` read lines
     - 138,512 (144)
     - 1
     - 98.2 / none found within the limit
     - above 573.7
   * - ``kn_dist_rsp`` acknowledgements
     - 279,306 (0)
     - 1
     - 441.9 / 441.9
     - above 573.7
   * - ``kn_csr`` (flattened)
     - 10,793 (2)
     - 1
     - not a module
     - 528.9 / above 573.7

Within the slew limit the worst path of the full-size design is the
``kn_tagpipe`` T4 decision path from ``dec_t4_q`` to ``dec_t4_q`` (-100.0 ps,
depth 56), the one that the layout-size ``kn_top`` run below misses by 0.8 ps
and that the flat unit synthesis meets with 278 ps, because there the parts of
``kn_tagpipe`` are mapped together. ``kn_ingress`` on its own misses by
67.6 ps within the limit, from ``data_ingress_bubble_req_i`` into the
operation it sends, which its own port delays bound and which has 379.8 ps in
``kn_top``. Over all paths the worst is again the unbuffered operation bus
from ``kn_ingress`` into T1 of ``kn_tagpipe`` (-10,149.3 ps, 37,591 pins over
the slew limit in that run), which layout buffers. The read-line
``kn_dist_rsp`` has no path within the limit among those searched, because the
arriving port field fans out unbuffered to the sixteen RAM read addresses.
``kn_dist`` meets the clock in ``kn_top`` with 190.7 ps. The acknowledgement
RAMs of ``kn_dist_rsp`` were still flops in that run (279,306 cells); they are
two macros per slice under the RAM mapping rule.

The first run of the step on a full-size netlist was on the earlier RTL
described under "Not run yet" (before the fault fixes, the data path timing
change and the ``kn_dist`` response RAMs). For that run the
body of its ``kn_dist`` module was removed, because that ``kn_dist`` (2.5
million cells with response buffers in every port) has since been replaced.
The run therefore times the slices, ``kn_csr`` and the paths between them,
and not ``kn_dist``. Its figures show the method and the kind of path it
finds. They are not those of the current RTL.

.. list-table:: kn_top timing at the full size, earlier RTL without kn_dist
   :header-rows: 1

   * - unit
     - cells (macros), one instance
     - instances
     - worst slack alone, all / limited (ps)
     - worst slack in ``kn_top``, all / limited (ps)
   * - ``kn_data``
     - 301,548 (384)
     - 16
     - -170.0 / -170.0
     - -123.2 / -123.2
   * - ``kn_tagpipe``
     - 156,630 (276)
     - 16
     - -125.2 / -125.2
     - -10,412.3 / -125.2
   * - ``kn_ingress``
     - 110,946 (9)
     - 16
     - -89.0 / 3.2
     - 544.0 / 544.0
   * - ``kn_mshr``
     - 100,038 (4)
     - 16
     - 172.5 / 172.5
     - 836.2 / 836.2
   * - ``kn_mem``
     - 88,604 (9)
     - 16
     - 221.0 / 221.0
     - 664.8 / 954.0
   * - ``kn_maint``
     - 4,366 (0)
     - 16
     - 865.4 / 865.4
     - 565.5 / 565.5
   * - ``kn_slice`` (flattened)
     - 762,135 (682)
     - 16
     - not a module
     - -10,412.3 / -125.2
   * - ``kn_csr`` (flattened)
     - 10,797 (2)
     - 1
     - not a module
     - 528.9 / 766.4

The cell counts of the netlist agree with Yosys's statistics (14,752,274
cells and 20,087,591 um2 for the whole design with ``kn_dist``). The worst
path of slice 0 misses the clock by 10.4 ns. It runs from the replay queue
state in ``kn_tagpipe`` through the pick of ``kn_ingress`` back into T1 of
``kn_tagpipe`` and arrives at 1.41 ns at the last gate of ``kn_ingress``, an
AO21x1 that drives bit 54 of ``ingress_tagpipe_op`` into 275 inputs (1,362 fF)
of ``kn_tagpipe``. That one stage takes 8.7 ns. The slice run counts 14,132
pins over the slew limit and 2,591 drivers over their maximum capacitance,
most of them on such nets between units. Within the slew limit the worst path
of the design is the ``kn_tagpipe`` path of that RTL from ``dec_t4_q`` to
``dec_t4_q`` (-125.2 ps, depth 51). Through the models, the worst path
between units is the secondary valid from ``kn_mshr`` into ``kn_data``
(-117.3 ps). The named paths of that RTL have slack: ``t5_issue`` 386.8 ps
(depth 41, from ``u_commit.data_op_t5_o`` to bank 0 ``cmd_wdata_q``) and
``t4_wdb_read`` 1,516.8 ps (depth 15, into the WDB macro read address, over
the slew limit inside ``kn_data``). That RTL has no T3 free count output, so
``retire_free_count`` was left out of that run.

The runs took, on a machine with a load of about 30: ``kn_data`` 1,078 s with
a peak of 1.5 GB (most of it in ``write_timing_model``), ``kn_ingress`` 301 s,
``kn_mshr`` 218 s, ``kn_tagpipe`` 204 s, ``kn_mem`` 82 s and ``kn_maint``
23 s (0.5 to 0.9 GB each), the ``kn_top`` run with slice 0 in gates 671 s
with a peak of 3.6 GB, and the run with the slices as models 399 s with
0.7 GB. The runs are made one after the other.

The step was then started on the layout-size ``kn_top`` netlist of an
earlier state of the RTL, in which synthesis kept ``kn_dist_rsp`` as a module and flattened
``kn_dist`` into ``kn_top``. The whole step took 36 minutes, most of it the
``kn_data`` model, and at most 3.0 GB in one run (the ``kn_top`` run with
slice 0 in gates, 189 s). The design is 1,307,657 cells with 544 macros and
789,685 um2. Its worst slack is -0.8 ps, over all paths and within the slew
limit, on the ``kn_tagpipe`` path below.

.. list-table:: Unit runs on the layout-size kn_top netlist, earlier RTL
   :header-rows: 1

   * - unit
     - cells (macros)
     - worst slack alone, all / limited (ps)
     - worst flop-to-flop slack (ps)
     - run
   * - ``kn_data``
     - 225,789 (192)
     - 235.7 / 235.7
     - 525.5
     - 1,107 s, 1.1 GB
   * - ``kn_tagpipe``
     - 135,385 (38)
     - -0.8 / -0.8
     - -0.8
     - 197 s, 0.7 GB
   * - ``kn_mshr``
     - 102,261 (4)
     - 204.0 / 204.0
     - 1,011.9
     - 210 s, 0.6 GB
   * - ``kn_mem``
     - 89,623 (9)
     - 233.4 / 233.4
     - 767.0
     - 93 s, 0.5 GB
   * - ``kn_ingress``
     - 38,867 (9)
     - 62.1 / 168.7
     - 978.6
     - 70 s, 0.4 GB
   * - ``kn_dist_rsp`` (read lines)
     - 8,535 (18)
     - 696.2 / 1,185.4
     - 1,397.4
     - 13 s, 0.4 GB
   * - ``kn_dist_rsp`` (acknowledgements)
     - 7,185 (0)
     - 1,100.7 / 1,100.7
     - 1,691.7
     - 14 s, 0.4 GB
   * - ``kn_maint``
     - 4,231 (0)
     - 868.7 / 868.7
     - 1,381.1
     - 18 s, 0.4 GB

``kn_tagpipe`` misses the clock by 0.8 ps here, from ``dec_t4_q[240]`` to
``entry_t4_q[187]`` (depth 54), where its own synthesis (``make synth
UNIT=kn_tagpipe SIZE=layout``) met it with 253 ps. In the ``kn_top`` build
its parts (``kn_tp_decide``, ``kn_tp_correct`` and the others) are mapped as
separate modules, so the T4 path is not optimized across them.

In the ``kn_top`` runs the worst endpoint of ``kn_data`` has 469.7 ps, of
``kn_ingress`` 707.9 ps, of ``kn_mshr`` 881.8 ps, of ``kn_mem`` 758.7 ps, of
``kn_dist`` (and of both ports) 281.9 ps, on a path of the reorder buffer from
``complete_q`` to ``head_q`` (depth 44), and of ``kn_csr`` 781.6 ps. The
replay queue path through ``kn_ingress`` into T1, which missed by 10.4 ns on
the earlier RTL, has 70.9 ps here, still through a pin over the slew limit.
The slice run counts 12,639 pins over the slew limit.

.. list-table:: Named paths on the layout-size kn_top netlist, earlier RTL
   :header-rows: 1

   * - name
     - slack (ps)
     - depth
     - from
     - to
   * - ``t5_issue``
     - 1,087.3
     - 27
     - ``u_tagpipe.u_commit`` ``data_op_t5_o[78]``
     - ``u_data`` bank 2 ``cmd_way_en_q[4]``
   * - ``t4_wdb_read``
     - 1,513.0
     - 15
     - ``u_tagpipe`` ``dec_t4_q[102]``
     - ``u_ingress.u_wdb`` macro read address (over the slew limit inside ``kn_data``)
   * - ``retire_free_count``
     - 1,165.8
     - 24
     - ``u_data.u_merge`` ``slot_complete_q[1]``
     - ``u_tagpipe`` ``entry_t4_q[187]``

These figures were taken by running syn/hier_timing.py with the arguments of
``make synth UNIT=kn_top SIZE=layout`` on the netlist of that target's Yosys
step, which had been made separately.

On the RTL before the tag-pipeline T2/T3 split, the one-record MSHR repair and the replay backstop ``make synth UNIT=kn_top SIZE=layout`` gives 1,105,981
cells with 574 macros and 769,752 um2. Over all paths its worst slack is
-556.5 ps, from the replay queue state of ``kn_tagpipe`` through a gate of
``kn_ingress`` over the slew limit into ``behind_older_t3_q`` (depth 36),
and within the slew limit it is 195.3 ps, the ``kn_tagpipe`` T4 path from
``u_atomic`` ``apply_q`` to ``dec_t4_q[96]`` (depth 48). The slice run
counts 11,832 pins over the slew limit. Alone, ``kn_data`` has 143.4 ps,
``kn_ingress`` 129.3 ps (237.4 ps within the limit), ``kn_mshr`` 199.5 ps,
``kn_tagpipe`` 195.3 ps and ``kn_mem`` 253.5 ps. The named paths have
1,172.4 ps (``t5_issue``), 1,532.2 ps (``t4_wdb_read``) and 1,248.0 ps
(``retire_free_count``). The kn_top runs took 136 s with a peak of 2.6 GB
(slice 0 in gates) and 28 s with 0.6 GB, with the unit runs kept from a run
of the same step that had been stopped.

Buffered paths between units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

On that RTL ``make gls-top`` ran ``make synth-buffered SIZE=layout``
as the last step of its synthesis, on the netlist of "Timing of kn_top".
With slice 1's units empty the run links 579,577 cells, of which 12,134 pins
are over the slew limit. ``repair_design -pre_placement`` added 95,148
buffers on 87,811 nets and left no pin over the limit.

Buffering clears the replay queue loop. Before it, the worst path of the run
is the -413.4 ps path from the replay queue state through the pick of
``kn_ingress`` into ``prep_t3_q[94]``, and the worst paths from
``kn_ingress``, ``kn_mshr``, ``kn_maint`` and ``kn_data`` to the other units
end in the same register. After it, the worst path from ``kn_ingress`` into
``prep_t3_q[94]`` has 839.5 ps.

One path misses after buffering, and it is the worst of the run: from the
way power-down output of ``kn_maint`` (``maint_data_pwr_down_o[2]``) to
``prep_t3_q[0]`` in T3 of ``kn_tagpipe``, -143.0 ps at depth 67. The same
path family had 107.4 ps at depth 46 in the unbuffered ``kn_top`` run (from
``maint_data_pwr_down_o[1]``). Buffering changes no logic, so the 21 extra
cells are most likely buffers that gain-based buffering put on it without
regard to its slack. The resizer runs here without wire lengths and without
timing repair, so this run cannot tell whether layout will meet the path,
and it has to be timed again after placement. Apart from this path, every path
between two units of slice 0 has at least 270.9 ps after buffering, and
every path between two parts of ``kn_dist`` at least 399.1 ps.

The run took 34 minutes with a peak of 3.5 GB. It ran at a lower priority
(``nice``) on a machine loaded about three times over, and it was held for
5 minutes during the link while the Verilator build of ``make gls-top`` had
its largest memory. Without that pause the link took 15 minutes, the paths
before buffering 5 minutes, buffering 5 minutes and the paths after it
3 minutes.

.. list-table:: Worst path from each part to the other parts of its group, layout size, RTL before the replay pick age limit (``make gls-top``, ``make synth-buffered SIZE=layout``)
   :header-rows: 1

   * - from
     - slack before buffering (ps)
     - slack after buffering (ps)
     - depth after
     - worst path after buffering
   * - ``u_maint``
     - 53.6
     - -143.0
     - 67
     - ``maint_data_pwr_down_o[2]`` to ``u_tagpipe`` ``prep_t3_q[0]``
   * - ``u_mshr``
     - 20.7
     - 270.9
     - 52
     - ``info_idx[1]`` to bank 1 ``cmd_way_en_q[2]`` of ``u_data``
   * - ``u_data``
     - 56.3
     - 679.3
     - 43
     - ``u_merge`` ``slot_line_q[1][589]`` to ``u_ingress.u_wdb`` ``free_q[25]``
   * - ``u_tagpipe``
     - 789.9
     - 731.6
     - 41
     - ``u_array`` ``fwd4_t2_q`` to ``u_mshr`` ``state_q[67]``
   * - ``u_ingress``
     - -318.8
     - 839.5
     - 36
     - port 0 read FIFO ``read_index_q[0]`` to ``u_tagpipe`` ``prep_t3_q[94]``
   * - ``u_mem``
     - 1,019.3
     - 928.8
     - 30
     - ``u_wr`` ``trk_busy_o[1]`` to ``u_tagpipe.u_replay_q`` ``level_q[3]``
   * - slice glue (``u_err_arb``)
     - 1,749.4
     - 1,698.3
     - 15
     - ``priority_mask_q[2]`` to ``u_tagpipe.u_errors``
   * - ``u_dist.u_rdata_rsp``
     - 324.8
     - 399.1
     - 50
     - ``forward_q[0]`` to port 1 ``u_rob`` ``head_q[114]``
   * - ``u_dist.g_port[0].u_port``
     - 1,459.3
     - 1,405.3
     - 22
     - ``accept_en_q`` to port 1 ``u_rob`` ``rsv_count_q[5]``
   * - ``u_dist.u_ack_rsp``
     - 1,596.2
     - 1,510.1
     - 22
     - ``bypass_q[0]`` to port 0 ``u_tracker`` ``pending_q[188]``
   * - ``u_dist.g_port[1].u_port``
     - none
     - none
     -
     - no path to another part of ``kn_dist``
   * - slice 0 to ``kn_dist``
     - 1,490.1
     - 1,573.3
     - 18
     - ``u_data.u_rsp.u_ack_fifo`` ``data_o[72]`` to ``u_dist.u_ack_rsp`` ``rdata_o[17]``
   * - ``kn_dist`` to slice 0
     - 1,929.1
     - 1,878.0
     - 11
     - port 0 ``u_wr_split`` ``split_slice_wr_valid_o[0]`` to ``u_ingress`` port 0 write FIFO

On the RTL before the tag-pipeline T2/T3 split, the one-record MSHR repair and
the replay backstop, the same step gave 8.8 ps as the worst of the run after
buffering (inside ``kn_tagpipe``, from ``same_set_t4_q`` to ``dec_t4_q[96]``,
depth 64), at least 206.2 ps between two units of slice 0 and at least
515.9 ps between two parts of ``kn_dist``. It took 17 minutes with a peak of
3.7 GB.

The full-size netlist has not been timed this way. The full-size synthesis
of that RTL finished its Yosys step, but its timing steps, which run before
this one, were stopped unfinished (section "Timing of kn_top"), and the RTL has changed
since.

Open issues
~~~~~~~~~~~

``kn_data`` meets the 2.35 ns clock after synthesis with 153 ps to spare. Its
layout is still refused for its size.
``kn_tagpipe`` used to miss by 68 ps on the victim path from the way power-down
input. The ways a victim may come from are now registered in T2, and with the
count RAM, the injection and power-up changes and the fixes of the third review
the unit met the clock with 253 ps to spare. With one set of monitor compares
shared by T2 to T4, the pending-way repair moved to T2 and one add per occupancy
counter it was 127,022 cells with 304 ps, and with its partition table in a
macro under the RAM mapping rule it is 108,827 cells and meets the clock with
278 ps.

Only ``kn_csr``, ``kn_maint``, ``kn_ingress`` and the response buffer part
``kn_dist_rsp`` are under the 40,000-cell layout limit, and so is
``kn_dist_port`` at 36,126 cells (a run of 55 minutes with a peak of 0.5 GB on
a machine loaded about three times over). ``kn_dist_port`` has not been laid
out yet. The second layout of ``kn_dist_rsp``, on the registered-write RTL,
passed clock tree synthesis with no setup violation, where hold repair cleared
all 970 hold endpoints with 2,879 buffers, and it is signed off (table
"Layout blocks at the layout size"). The first layout of
``kn_data_bank`` (``make pnr UNIT=kn_data_bank``, 3 hours 40 minutes on a
loaded machine, peak 1.9 GB) stopped at clock tree synthesis. Hold repair reached its
buffer limit after 10,481 buffers and left 420 ps of hold violation at the
write data pins of the way RAM macros, which the bank command register drives
directly (778 ps and 2,041 violating endpoints before repair). Setup repair
left -482 ps on ``rdata_o``, from the macro outputs through the way
multiplexer to the port. The clock tree behind both faults is described in
"Clock tree of kn_data_bank" below. It is not fixed yet. A second layout,
with the macros placed as one array, was stopped in the setup repair after
clock tree synthesis (same section). The other units are
laid out as their blocks (section "Layout blocks"), of which ``kn_mshr`` is
still refused for its size. The largest contributors of
laid out as their blocks (section "Layout blocks"), of which ``kn_mem_wr``
is still refused for its size. The largest contributors of
the units over the limit are flop tables that could be RAMs or could be shared:

.. list-table::
   :header-rows: 1

   * - unit
     - cells
     - largest contributors
   * - ``kn_data``
     - 225,345
     - four banks of 26,484 cells each (the read multiplexer over the 16 way RAMs, the 8-entry queue with its row searches and the 576-bit command register), the fill merge (32,383, with its 2,408 line slot flops), the line response FIFO (29,402 for 8 x 521 bits and the output register), the bank port with its three row encoders (16,997), the read stage with the decoder (11,223) and the ALU of the modify stage (6,062)
   * - ``kn_tagpipe``
     - 108,827
     - 14,442 flops. The breakdown that follows was measured on an earlier state of 161,684 cells, before the hit and miss counts moved to a RAM, with 24,233 flops: per-partition hit, miss and occupancy counters (8,192), the partition table in flops (3,120, now a macro), the exclusive monitor lines (2,688), the tag entries of T3 to T6 (4 x 816, of which 8 tag bits per way are always zero and are now dropped at the T4 copy, because the forwarding loop hid that from synthesis), the replay queue (960) and the pair table of deferred monitor sets (780, then a 64-entry ``kn_ram_1r1w`` below the macro size and now plain flops, because every entry is compared in T2)
   * - ``kn_mem``
     - 41,315
     - 6,138 flops, each with its enable logic: the tracked write lines (``u_trk.trk_line_q``, 2,688 flops, held once) with three line compares per entry, the forward copy register (520 flops) and the W spill register (576 flops). The unit is laid out as ``kn_mem_wb``, ``kn_mem_trk`` and ``kn_mem_stat``, each under the limit. The lines and partitions that AW and B read by index moved from 64-to-1 multiplexers over the flop table into two fakeregfile_64x64 copies, which took the write side from 49,591 cells in ``kn_mem_wr`` to 35,860 in its two blocks (the unit measured 53,957 cells before, with the same byte counters in two macros)
   * - ``kn_ingress``
     - 30,957
     - the per-port two-line data FIFOs (2,304 flops) and the 64 bucket balances (1,024 flops), of 4,811 flops in all. The buckets share one refill adder and one decrement. The regulator's rate and burst RAM is one fakeregfile_64x64.

Clock tree of kn_data_bank
~~~~~~~~~~~~~~~~~~~~~~~~~~

TritonCTS gives the 48 way RAM macros of a bank a clock tree of their own and
the 1,338 flops a second one, and it balances the two trees only in their mean
latency. The command register, whose flops drive the macro write data pins
directly, sits in the flop tree at about that mean, so every macro that the
clock reaches late captures its write data after the register has already
launched the next row.

In the first layout the flow's macro placer spread the macros over a die of
442 um at 40% utilization, in seven rows up to y = 355 um, with the three
macros of one way as far apart as x = 77, 152 and 405 um. The macro tree
stopped after one H-tree level and hung 18 clusters of up to four macros off
long leaf wires. On the placements of that run the macro clock latency ranged
from 345 to 957 ps at the slow corner, and the skew from register to macro was
-278 ps before hold repair. That layout stopped at clock tree synthesis with 420 ps of hold
violation at the macro write data pins after 10,481 hold buffers, and with
-482 ps of setup slack on ``rdata_o``. We tried ``-balance_levels``, macro
clusters of two within 40 um, three static layers and one tree for all sinks
on its placements, and none brought the macro spread under about 560 ps. The
cause is the placement, so the fix is in the floorplan.

The bank now has a macro placement of its own (syn/kn_data_bank_macros.tcl,
which the flow runs as ``MACRO_PLACEMENT_TCL``) and a fixed die
(syn/config.mk). A way RAM is three fakeram7_64x256 macros, one for each
256-bit column of the 576-bit row, and the way multiplexer and the write data
of one column take the same bits from all sixteen ways. Each column therefore
gets a vertical channel of standard cells 24 um wide, with ways 0 to 7 stacked
on its left and ways 8 to 15 on its right, and every macro turned so that its
pins face the channel. The three column groups stand side by side with the
2 um halo between all macros, which makes an array of 279.5 x 402.4 um. Every
second row is flipped upside down. The clock pin is at a top corner of the
macro, so the clock pins then meet in twelve groups of four, one group across
each channel for every two rows, on a regular grid of about 95 x 102 um. The die
is 310 x 433 um, with 10 um of rows around the array for the logic that does
not belong to a channel.

.. list-table:: Floorplan of kn_data_bank
   :header-rows: 1

   * - figure
     - first layout (macro placer)
     - macro array
   * - die
     - 442 x 442 um
     - 310 x 433 um
   * - utilization, standard cells and macros
     - 40%
     - 61%
   * - macros
     - seven rows across the die
     - three channels of 2 x 8 macros
   * - macro clock latency, slow corner
     - 345 to 957 ps
     - not measured yet
   * - hold at the macro write data pins
     - -420 ps after 10,481 hold buffers
     - not measured yet
   * - setup slack on ``rdata_o``, slow corner
     - -482 ps
     - -330 ps before repair, -171 ps when stopped in repair

The floorplan figures come from ``make pnr UNIT=kn_data_bank
PNR_STAGE=floorplan``, which places all 48 macros from the script (the macro
placer then finds none left to place), cuts the rows around them and inserts
384 tap cells and 3,132 end caps. In global placement the flow's routability
mode found routing demand above capacity in the busiest part of the grid (a
weighted congestion of 1.61 in its first iteration, where 1 is full) and
inflated cells over more than twenty iterations, which brought it to 1.12. We
have not yet seen where that congestion lies.

The full layout with the array, ``make pnr UNIT=kn_data_bank``, was stopped
during the timing repair of clock tree synthesis, so the macro clock latency,
the hold slack and the routing are not measured yet. Its clock tree step built
the macro tree from exactly the twelve groups of four (12 leaf buffers, three
buffers on the path to every macro) and added no delay buffers to balance the
two trees. Setup repair after the tree then started with all 576 ``rdata_o``
endpoints failing, the worst by 330 ps at the slow corner with parasitics
estimated from the placement, and it had reached -171 ps when the run was
stopped. The setup fault on ``rdata_o`` is therefore still there with the
macros in one array. Whether the clock at the macros or the read path itself
causes it is not known yet. ``make pnr UNIT=kn_data_bank`` writes
``kn_clock.rpt`` beside ``kn_signoff.rpt`` (syn/kn_data_bank_clock.tcl): the earliest and latest
clock arrival at the macros and at the flops at both corners, the worst hold
slack at the macro inputs and the worst setup slack on ``rdata_o``.
syn/config.mk keeps the flow's CTS arguments.

Floorplan of kn_tp_array
~~~~~~~~~~~~~~~~~~~~~~~~

``kn_tp_array`` holds the 32 tag way macros and the two RRIP macros of a
slice, all fakeregfile_128x64 (8.36 x 33.6 um), beside 2,915 um2 of standard
cells. Every signal pin of the macro is on its left edge on M4, about 200 of
them on 33.6 um, because the unused data bits and the 64 write mask bits are
tied off pin by pin. A block that its parent reads routes on M2 to M5, and the
global router then treats a macro as a blockage on every one of those layers:
M2 to M4 are obstructed inside it, and M5 above it is closed as well, because
it can be reached neither from M4 below nor from M6, which is outside the
layer range. No wire of the block can cross a macro.

In the first run the flow's macro placer packed the 34 macros into two blocks
of five columns, 12.36 um apart, which leaves only the two 2 um halos between
columns. All macros of a block were turned the same way, so each one faced
the back of its neighbour and the pins of a column had no standard cell within
4 um. That run was stopped in global routing after 75 minutes, with about
18,000 gcells still over capacity after 30 extra iterations. We routed the
placed design of that floorplan again by hand, without the clock tree
(OpenROAD's ``global_route`` with five extra iterations on the ``3_place.odb``
of ``make pnr UNIT=kn_tp_array PNR_STAGE=place``, outside make), and sorted
the 18,674 gcells that ended over capacity by where they lie.

.. list-table:: Overflow of the first kn_tp_array floorplan
   :header-rows: 1

   * - where
     - gcells
     - share of the overflow
   * - over a macro, where the router has no capacity
     - 13,496
     - 70%
   * - within 4 um of the pin edge of a macro
     - 2,551
     - 13%
   * - within 5 um of the die edge, at the block pins
     - 1,781
     - 13%
   * - other gaps beside a macro
     - 570
     - 3%
   * - standard cell area
     - 276
     - 1%

The overflow is therefore the wiring of the macro pins, which had no room
beside the pins and was pushed over the macros. The power grid is not the
cause: the block grid has no strap over a macro, M5 holds 4% of the overflow,
and the standard cells fill under 10% of the core. Neither is utilization, since the
macros with their halos cover half of the core and the rest was mostly empty.

The macros are now placed by script (syn/kn_tp_array_macros.tcl, run as
``MACRO_PLACEMENT_TCL``) on a fixed die of 205.2 x 190.08 um (syn/config.mk).
A way keeps its two macros one above the other, and two ways make a stack of
four. The stacks stand back to back in pairs, so every macro turns its pin edge
toward a 16 um channel of standard cells between two pairs, or toward the core
edge. Every second row is flipped, which puts the clock and address pins of
both macros of a way into the gap between them. The two RRIP macros form a
short pair in the middle, and the free space above and below it lets wires
cross the array there as well as through the gaps between rows (5.28 um, the
rows are on a 2.16 um grid so that the M4 pins stay on their tracks) and the
bands of about 15 um above and below the array.

The first run of this floorplan (``make pnr UNIT=kn_tp_array
PNR_STAGE=grt``, with the port budgets measured in ``kn_tagpipe``) converged
in global routing. It had 5,022 gcells over capacity after 5 extra
iterations, 140 after 10 and none after 12, on every layer from M2 to M5, with
621,499 um of wire against 720,746 um in the route of the first floorplan.
The overflow that the iterations removed was horizontal, over the outer pairs
of stacks, where the wires between the block pins on the left and right edges
and the inner channels cross the array. The run took 32 minutes (global
routing with its repair 18 minutes) with a peak of 1.4 GB. Setup repair after
global routing started from -129.6 ps at the write address of an RRIP macro and
ended at +20.1 ps at the slow corner, and hold repair inserted 190 buffers for
979 endpoints under the 20 ps margin. These figures are estimates from global
routing, not a sign-off.

Not run yet
~~~~~~~~~~~

The full-size ``make synth`` of ``kn_top`` reads the design with
``kn_slice`` and each unit once and maps the module variants one by one. A run
on the RTL before the fault fixes, the data path timing change and the
``kn_dist`` response RAMs finished Yosys in 2 hours 32 minutes with a peak of
1.7 GB, most of it in ABC: 14.8 million cells, 11,014 of them macros (6,144
fakeram7_256x256, 4,506 fakeregfile_128x64 and 364 fakeregfile_64x64), and
20.1 mm2 of cells and macros, of which 18.2 mm2 are macros. OpenROAD then
linked the 117 MB netlist into one flat database, and that step was killed at
18 GB. The timing step of "Timing kn_top" replaces that link, and its run on the
current RTL is described under "Timing of kn_top".

``make pnr`` is signed off for ``kn_maint``, ``kn_csr``, ``kn_tp_commit``,
``kn_tp_errors``, ``kn_replay_q``, ``kn_mem_stat`` and both lanes of ``kn_dist_rsp`` (the
read-line ``kn_dist_rsp`` and ``kn_dist_rsp_ack``) on the current RTL. The
``kn_dist_rsp_ack`` layout took 1 hour 48 minutes while the machine ran at a
load of about 21 on eight cores, most of it in detailed routing. ``kn_tp_commit`` has 1,632
pins and about 1,500 cells, so its first run stopped at pin placement (a die
from 40% utilization has a perimeter of about 88 um with room for 856 pins). It
was signed off on a 50 x 50 um die at 13% utilization, with hold met at
exactly 0.0 ps at both corners after repair, and the pin rule of section
"Layout blocks" now gives it 51 x 51 um. The first ``kn_dist_rsp`` layout stopped in
global routing, where detailed placement found no site for one of 267 more hold
buffers at the write data pins of the slice RAM macros, which then took the
arriving flit straight from the ports. The fakeregfile macros need 50 ps of
hold at every input, while an input port promises only its 30 ps minimum delay.
We now register the write enable, row and data inside the unit (*Knighton-LLC
microarchitecture*, "Networks and credits"), so the macro pins are driven by
the unit's own flops, and the port timing, the delivery cycle and the credit
cycle stay as they were. The layout of that RTL is the signed-off one.
``make pnr`` has not run for ``kn_dist_port`` (36,126 cells, under the
limit), nor for any other block whose row in the table "Layout blocks at the layout
size" says not run. The first ``kn_ingress`` layout stopped at clock
tree synthesis, where hold repair ran out of its buffer allowance after 8,855
buffers with the ports timed from the ideal clock edge. The second, with the
reference pin, found no hold violation there and is signed off (2 hours 51
minutes on a loaded machine, peak 16 GB). ``make gls-top`` passes on the
current RTL (*Gate-level check*).
