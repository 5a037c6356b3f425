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
paths between its parts as the full design has them. ABC does not finish on a flattened ``kn_data`` within an hour, while its
modules mapped one by one take a fraction of that. In a hierarchical build the front end runs with instance caching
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

A flop table costs about 0.75 um2 and five to six cells per bit with its
write enables and read multiplexer, so the bare-flop comparison is
conservative. The clause for large arrays keeps shallow wide RAMs in macros.
The 8-row read-line RAM of ``kn_dist_rsp`` at the layout size (8 x 521 bits)
fills nine fakeregfile_64x64 macros to 11%, and with the three rules alone it
would go into flops and put the part over the 40,000-cell layout limit. Flop
arrays therefore never exceed the flow's limit of 4,096 bits for memories, and
they are written as one register per row, so synthesis does not infer a
memory at all. These RAMs of fewer than 4,096 bits are in macros under the
rule:

.. list-table::
   :header-rows: 1

   * - RAM
     - depth x width
     - macros
   * - ``kn_repl`` partition table (the stash quotas are in flops)
     - 64 x 32
     - one fakeregfile_64x64
   * - ``kn_mem_stat`` lines, one per memory channel
     - 64 x 42
     - one fakeregfile_64x64 each
   * - ``kn_regulator`` rate and burst configuration
     - 64 x 24
     - one fakeregfile_64x64
   * - ``kn_dist_rsp`` acknowledgement lane, full size
     - 40 x 72
     - two fakeregfile_64x64 per slice

A macro's clock-to-output is about 220 ps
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
full-size ``kn_top`` netlist was killed at 18 GB (commit c03633c). A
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

The blocks and the modules each holds are listed with their results in
*Knighton-LLC system-level cache*, section "Layout blocks". Every module of the layout build with cells lies in exactly one
block, except the logic of each parent outside its blocks, below. The cell
counts are those of the flow's Yosys step at the layout size with the
parent's blocks as black boxes (``SYNTH_BLACKBOXES``) and the rest mapped
flat, from its statistics, without the block instances, with the commit of
the run.

.. list-table:: Logic of each parent outside its blocks
   :header-rows: 1

   * - module
     - logic outside its blocks
     - cells
   * - ``kn_tagpipe``
     - the pipe registers from T2 to T6 with the lookup corrections, the admission count and the replay reservations, and the T3 logic, which has no clock of its own: ``kn_tp_prep``, ``kn_tp_correct``, ``kn_tp_decide`` and ``kn_stash``
     - not measured on the current RTL
   * - ``kn_data``
     - the access, row, read, modify and write stage registers, the row locks, the write-data buffer port and the ``kn_amo_alu`` of the modify stage
     - not measured on the current RTL
   * - ``kn_mem``
     - the AR queue, the fill port with the forward copy register, and the error queues
     - 2,891 (1e9ec8e)
   * - ``kn_slice``
     - the error arbiter toward the register block
     - 336 (38bfa21)
   * - ``kn_dist``
     - none, one tie cell
     - 1 (38bfa21)
   * - ``kn_top``
     - the reset synchronizer and the AND of the slices' initialization
     - 7 (38bfa21)

``kn_dist`` and ``kn_dist_port`` hold no such logic, because ``kn_dist`` only
wires its ports and response lanes to the networks and ``kn_dist_port`` is a
block as a whole. The logic of each parent is laid out in the layout of that
parent, with its blocks as hard macros (section "Hierarchical layout").

A replicated block stands for every instance of its module: ``kn_data_bank``
for the four banks, and every block of a slice for both slices. ``kn_mshr`` is laid out as its three parts,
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
and the SDC has no line for these ports. The line and partition that AW and
B read by index come from two 64-entry RAM copies instead of 64-to-1
multiplexers over the flop table, which stays for the compares.

A part laid out on its own gets the unit SDC at its ports, so a path that
runs through it from input to output, which was internal to the unit, gets a
705 ps budget at each end and 940 ps for its own logic. Such paths set the
worst slack of most blocks (section "Worst paths"). A block boundary should
therefore have a flop on at least one side of every port. For example, the
T3 register of the monitor match (``match_t3_q``) sits inside ``kn_atomic``,
so the path from the MSHR retirement index through the monitor compares ends
at a flop of the block (*Knighton-LLC design review*, "Feedthrough of
kn_atomic").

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
of about 22 x 22 um, and ``kn_data_port`` (3,990 pins, 1,885 um2) gets a die
of 125 um, where 40% utilization would give about 71 um (pin counts and areas
from ``make synth UNIT=<block> SIZE=layout`` on commit 0596c0b). ``kn_data_bank`` keeps its own die for the macro array.

Pins on two layers per edge (M2 and M4, M3 and M5) would give about 24
positions per um, and with 0.0625 um per pin the pin-bound blocks would keep
their utilization dies. The pins stay on M4 and M5, because in a layout of
``kn_data_port`` with pins on two layers (commit 90239b4) two M2 input pins
next to ``clk_i`` at the left die edge kept a metal spacing violation through
60 router passes. Two layers can come back once the clock pin is kept off M2
and a run shows the rule clean.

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

The flow's macro placer can take a block's pins off the parent's tracks: a
block's pins sit on its own tracks, and its width is in general no multiple of
the M3 and M5 pitches, so a mirrored placement leaves them off the grid (in a
trial of ``kn_mem`` on commit 1e9ec8e the placer stopped with MPL-0005 for
that reason, we expect, but we have not checked it). A parent therefore places
its blocks by script (syn/kn_parent_macros.tcl), unturned, in rows from the
lower left corner of the core, with each block's origin on a 2.16 um grid from
the die origin (a multiple of the M2 to M5 pitches and of the row height), so
that its pins stay on the parent's tracks. The ring of the parent grid does
not fit the flow's 1 um core margin either, so a parent keeps 5 um. No parent
has been laid out on the current RTL.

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
``logs/asap7/<block>/layout/`` of the build folder), and a signed-off run
keeps the flow's table of them as ``kn_elapsed.rpt``. The table below is of
``make pnr UNIT=kn_mem_stat`` on commit f82987d (2,678 cells, a 47 um die,
the block rules of section "Hierarchical layout"), with the machine at a load
between 32 and 65 on its 8 cores.

.. list-table:: Steps of make pnr UNIT=kn_mem_stat, commit f82987d
   :header-rows: 1

   * - step
     - time
     - peak memory
   * - synthesis (Yosys and the odb)
     - 40 s
     - 0.30 GB
   * - floorplan, tap cells, power grid
     - 77 s
     - 0.32 GB
   * - placement with pin placement
     - 8 min 8 s
     - 0.42 GB
   * - clock tree
     - 71 s
     - 0.35 GB
   * - global routing with its repair
     - 5 min 19 s
     - 0.45 GB
   * - detailed routing, six passes
     - 37 min 53 s
     - 3.6 GB
   * - fill, merge and final report
     - 1 min 53 s
     - 0.44 GB
   * - whole run
     - 56 min
     -

Its router used 838 CPU seconds in its 38 minutes, 0.36 of one core although
it had three threads, so about two thirds of the elapsed time of detailed
routing was spent waiting for a core. The elapsed time of a layout here
therefore depends on the load of the machine far more than on its cell count,
and each run is limited to three threads (``NUM_CORES``) so that it adds few
runnable threads and little router memory to that load.

The router's memory grows with the part of the die it has routed, by about
260 MB per percent of the first pass on the 125 um pin-bound die of
``kn_data_port``, so a block with many pins and a large die needs far more
memory than its cell count suggests. Pins on two layers per edge would shrink
those dies about threefold, but they stay on M4 and M5 (section "Layout
blocks").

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
hold at every input and against setup at every output, and on ``kn_ingress``
(about 300 ps of insertion delay) hold repair runs out of its buffer
allowance on the port FIFOs. The reference moves the budget the other way for input
setup and output hold by the same amount, so nothing is gained for free. The
tree's skew between the reference pin and the other registers is left to the
30 ps minimum delay. ``kn_top`` keeps the ideal edge at its ports.

The read row of a data bank leaves the row register of ``kn_data_bank``, which
loads it behind the way select in the cycle after the RAM read, and the SECDED
check and correction of ``kn_data_read`` run from that register in the next
cycle. ``rdata_o`` therefore has the common output budget. With the check,
the correction and the writes into the response FIFOs in the cycle of the RAM
read, the bank would need most of the period behind ``rdata_o``
(*Knighton-LLC design review*, "Paths across the data array blocks"). The register costs every bank read one cycle, and the unloaded read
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

Two ports keep the common budget because their path in the parent runs
through logic of another block, whose own build does not hold that logic to
the time it has in the parent.

* ``issue_rec_o`` of ``kn_data_issue``. Behind it, ``kn_data`` takes the row
  and way of a read through the command select of ``kn_data_port`` into the
  command registers of the four banks, which decode the way into way enables,
  and the rest of the record into the access stage register. The block build
  of ``kn_data_port`` gives ``read_row_i`` and ``read_way_i`` the common
  705 ps, so only the ``kn_data`` synthesis and ``kn_top`` time this path
  whole.
* ``slot_wb_i`` of ``kn_data_read``. ``kn_fill_merge`` drives it from its
  slot registers through one AND (slot valid, not complete, write-back kind).

A parent's synthesis keeps every one of its blocks as a module
(``SYNTH_KEEP_MODULES``, syn/config.mk), and the script stops if a block has
no module of its own, so that no block's logic is counted as the parent's.

The tables are measured on the layout-size synthesis of the parent. On
commit 5b8947c ``make port-budgets UNIT=kn_data`` qualifies 31 block ports,
and on commit 916c803 ``make port-budgets UNIT=kn_tagpipe`` qualifies 105, all
of the latter at registers of the parent. The ``kn_tagpipe`` inputs arrive by
97.6 to 357.2 ps, and the ``kn_data`` inputs by 100.6 to 411.0 ps, the last
being ``row_i`` of ``kn_data_read``, which also crosses the bank select. The
outputs of the ``kn_tagpipe`` blocks that feed the parent's T2 and T3 logic
(``kn_tp_prep``, ``kn_tp_correct`` and ``kn_tp_decide``) have long logic
behind them, and every output measured above 470 ps has a budget tighter than
the common 705 ps: ``busy_t3_o``, ``excl_ok_t3_o`` and ``pair_busy_t3_o`` of
``kn_atomic``, ``alloc_t3_o``, ``evict_t3_o``, ``stash_full_t3_o`` and
``way_t3_o`` of ``kn_repl``, ``flight_slot_o`` of ``kn_replay_q``,
``entry_t2_o`` and ``way_off_o`` of ``kn_tp_array`` and ``full_t3_o`` of
``kn_tp_errors``. The figures are those of syn/budgets/<parent>.tcl, which
names the registers that the walk reached for each port.

The other ports of the two parents keep the common budget: ports of the
parent itself, which ``kn_top`` times whole, and ports whose path runs through
logic of another block, such as the bank commands from ``kn_data_issue``
through ``kn_data_port`` into ``kn_data_bank``. ``make port-budgets`` prints
each of them with the reason and the time it has in the parent, which for the
second kind can be far from the common budget. Such paths are timed whole only
in the parent's synthesis, in ``kn_top`` and in the parent's layout.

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

``make gls`` from a clean clone of commit 3f541a6, whose RTL is the current
one, synthesized every block anew and passed on all 25 in 33 min 18 s, on two
cores beside a layout. The flow synthesizes a block only when its netlist is
missing or older than its sources, so most of a first run is synthesis.

.. list-table:: Gate-level reset check of every block, make gls, commit 3f541a6
   :header-rows: 1

   * - block
     - cycles after reset
     - result
   * - ``kn_csr``
     - 276
     - pass
   * - ``kn_maint``
     - 501
     - pass
   * - ``kn_ingress``
     - 121
     - pass
   * - ``kn_mshr_cam``
     - 124
     - pass
   * - ``kn_mshr_issue``
     - 122
     - pass
   * - ``kn_mshr_list``
     - 123
     - pass
   * - ``kn_tp_array``
     - 292
     - pass
   * - ``kn_tp_commit``
     - 101
     - pass
   * - ``kn_tp_errors``
     - 122
     - pass
   * - ``kn_replay_q``
     - 151
     - pass
   * - ``kn_atomic``
     - 111
     - pass
   * - ``kn_repl``
     - 110
     - pass
   * - ``kn_mem_wb``
     - 150
     - pass
   * - ``kn_mem_trk``
     - 150
     - pass
   * - ``kn_mem_stat``
     - 118
     - pass
   * - ``kn_data_bank``
     - 124
     - pass
   * - ``kn_data_issue``
     - 201
     - pass
   * - ``kn_data_port``
     - 112
     - pass
   * - ``kn_data_read``
     - 201
     - pass
   * - ``kn_data_rsp``
     - 124
     - pass
   * - ``kn_fill_merge``
     - 124
     - pass
   * - ``kn_dist_port``
     - 95
     - pass
   * - ``kn_dist_port_io``
     - 95
     - pass
   * - ``kn_dist_rsp``
     - 122
     - pass
   * - ``kn_dist_rsp_ack``
     - 122
     - pass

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

``make gls-top`` has not run on the current RTL. On commit 96c09ec it passed
as one command from a clean clone, with ``KN_BUILD_JOBS=1``, in 3 hours 52
minutes with at most 5.1 GB in one process (``/usr/bin/time -v``), on a
machine shared with other runs. Of that, the synthesis of ``make synth
UNIT=kn_top SIZE=layout`` with its timing steps took most of the time (Yosys
alone 2 hours 12 minutes), the Verilator runs of the 15 hierarchical blocks
and the C++ compile 48 minutes, and the smoke test 191 s.

Results
-------

Every figure below names the make target and the commit that measured it.
Synthesis figures come from ``kn_synth_timing.rpt`` at the slow corner, before
placement and without wire load, so high-fanout nets are still unbuffered and
the slack is only a guide. Cells include macros, and the area is standard
cells plus macros. The cells, synthesis slack and layout results of every
layout block are given once, in *Knighton-LLC system-level cache*, section
"Layout blocks".

.. list-table:: Synthesis of the units at the layout size
   :header-rows: 1

   * - unit
     - cells (macros)
     - area (um2)
     - worst slack (ps)
     - worst flop-to-flop slack (ps)
     - measured by
   * - ``kn_mshr``
     - 37,826 (13)
     - 8,478
     - 131.9
     - 812.8
     - ``make synth UNIT=kn_mshr SIZE=layout``, commit fe988dc, mapped flat across its three parts
   * - ``kn_mem``
     - 41,315 (13)
     - 9,030
     - 194.3
     - 968.9
     - ``make synth UNIT=kn_mem SIZE=layout``, commit 4cb32c6
   * - ``kn_tagpipe``
     - 133,186 (39)
     - 28,743
     - 344.0
     - 344.0
     - ``make synth UNIT=kn_tagpipe SIZE=layout``, commit 58cd79b, its blocks kept as modules
   * - ``kn_data``
     - 230,671 (192)
     - 318,682
     - 37.9
     - 524.3
     - ``make synth UNIT=kn_top SIZE=layout``, commit 3314c15, the unit's own run in it with the common port budgets
   * - ``kn_dist``
     - not run on the current RTL
     -
     -
     -
     - ``make synth UNIT=kn_dist SIZE=layout``

The worst path of ``kn_data`` runs from ``mshr_data_sec_valid_i`` to
``data_ingress_wdb_rd_o``, depth 21, an input-to-output path that the common
budgets time with 705 ps at each end. The worst path of ``kn_tagpipe`` runs from the T4 tag write enables through
the T3 decision of ``kn_tp_decide`` back to the T4 allocation way, depth 40.
The worst flop-to-flop path of ``kn_mem`` crosses its two write-side blocks,
from the valid flags of the tracking table through the issue pick to the read
address of the write-back RAM.

Worst paths
~~~~~~~~~~~

The worst path of each block in its own synthesis (``make synth UNIT=<block>
SIZE=layout``) is given below where it was recorded, with the commit of that
run. Most of them run from an input to an output of the block, where the two
port budgets leave the least time (section "Layout blocks").

.. list-table::
   :header-rows: 1

   * - block
     - worst path
     - commit
   * - ``kn_csr``
     - ``slice_csr_err_valid_i`` to ``csr_slice_err_ready_o``, the error-log arbitration from valid to ready, depth 7
     - 2014998
   * - ``kn_ingress``
     - ``csr_slice_cfg_i`` (the internal share) to ``ingress_tagpipe_op_o``, through the share count and the pick, depth 17
     - 1022701
   * - ``kn_maint``
     - ``csr_slice_cfg_i`` (way power) to ``set_q``, way power change detection starting the walker, depth 16
     - ebeea57
   * - ``kn_mshr_cam``
     - the named uncorrectable ways through the repair select to the repair record
     - 3c0f9e9
   * - ``kn_tp_array``
     - ``dec_t6_i`` to ``entry_t2_o``, depth 9
     - f32cfd4
   * - ``kn_tp_commit``
     - ``mem_trk_idx_t4_i`` to ``mem_wr_alloc_info_t4_o``
     - 0596c0b
   * - ``kn_tp_errors``
     - ``ce_t4_i`` to ``full_t3_o``
     - 0596c0b
   * - ``kn_replay_q``
     - ``state_q`` to ``out_op_o``
     - 0596c0b
   * - ``kn_atomic``
     - ``valid_o`` register to ``excl_ok_t3_o``, depth 10
     - 0596c0b
   * - ``kn_repl``
     - ``tag_we_t4_i`` to ``way_t3_o``, the victim choice
     - 916c803
   * - ``kn_data_bank``
     - ``lock_set_i`` to ``lock_ways_o``
     - 0596c0b
   * - ``kn_data_port``
     - ``full_data_i`` to ``bank_wdata_o``
     - 0596c0b
   * - ``kn_data_read``
     - ``row_i`` to ``ack_o``, through the granule decode
     - 0596c0b
   * - ``kn_data_rsp``
     - ``rsp_reserve_i`` to ``merge_rsp_avail_o``
     - 0596c0b
   * - ``kn_fill_merge``
     - ``sec_i`` to ``start_o``
     - 0596c0b

Timing of kn_top
~~~~~~~~~~~~~~~~

The layout size of ``kn_top`` has been synthesized and timed on the current
RTL, the full size on older RTL.

.. list-table:: kn_top timing runs
   :header-rows: 1

   * - figure
     - layout size, ``make synth UNIT=kn_top SIZE=layout``, commit 3314c15
     - full size, ``make synth``, commit 96c09ec
   * - cells (macros), area
     - 1,062,653 (576), 0.77 mm2
     - 10,941,131 (11,424), 19.67 mm2
   * - worst path within the slew limit
     - 379.8 ps, from the secondary list of ``kn_mshr`` (``merge_idx_q``) to the bank command register of ``kn_data`` (depth 42)
     - 38.6 ps, the way power-down path of *Knighton-LLC design review*, section "Timing of the way power-down path" (depth 51)
   * - worst path over all paths
     - 150.4 ps, from the replay queue through the pick of ``kn_ingress`` into the T3 record of ``kn_tagpipe`` (depth 35)
     - -10,469.7 ps, from ``share_slots_q`` of ``kn_csr``, whose unbuffered net reaches all sixteen slices
   * - least slack of a unit instance in ``kn_top``, within the slew limit
     - ``kn_data``, 379.8 ps
     - ``kn_tagpipe``, 38.6 ps
   * - run time, peak memory
     - 1 h 55 min in all with the buffered run, on a machine that also carried a layout and the full-size tests (Yosys 31 min, largest timing run 79 s and 2.5 GB)
     - Yosys 70 min, timing step 1 h 49 min (largest run 426 s, 5.4 GB)

At the layout size every path meets the clock before buffering. At the full
size the worst path over all paths misses for want of buffering on a net
between separately mapped modules, which layout buffers (next section).

The RTL of both lanes of ``kn_dist_rsp`` has not changed since commit
96c09ec, so their full-size figures from that run still hold. The full-size
figures of every other unit are of older RTL and are not given.

.. list-table:: Units of the full-size make synth of commit 96c09ec whose RTL is current
   :header-rows: 1

   * - unit
     - cells (macros) of one instance
     - slack alone / in ``kn_top`` within the slew limit (ps)
   * - ``kn_dist_rsp``, read-line lane
     - 186,455 (144)
     - 375.3 / above 539.7
   * - ``kn_dist_rsp``, acknowledgement lane
     - 37,333 (32)
     - 652.6 / above 539.7

"Alone" is the unit's own run with the common port budgets, and "in kn_top"
the worst endpoint of the unit's instance in the ``kn_top`` runs ("above"
where the run reports no path under that figure). The full-size read-line lane of
``kn_dist_rsp`` holds sixteen slice RAMs of 40 x 521 bits, and its read row is
an AND-OR of the grant one-hot, because a row encoded from the grant after
both arbiters does not meet the clock.

Buffered paths between units
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``make synth-buffered`` (section "Timing kn_top") gave these figures on the
netlists of the table above.

.. list-table:: Buffered runs
   :header-rows: 1

   * - figure
     - layout size, ``make synth-buffered SIZE=layout``, commit 3314c15
     - full size, ``make synth-buffered``, commit 96c09ec
   * - worst path of the run
     - 167.0 ps, from the secondary list of ``kn_mshr`` to the bank command register of ``kn_data`` (``merge_idx_q`` to ``cmd_way_en_q``, depth 56)
     - -83.0 ps, inside ``kn_rob`` of a ``kn_dist`` port (``burst_q`` to ``head_q``, depth 63)
   * - paths between slice-0 units, worst
     - 167.0 ps, the same path (from ``kn_maint`` 1,361.9 ps, from ``kn_tagpipe`` 820.5 ps)
     - -80.7 ps, the way power-down path (depth 66)
   * - paths between ``kn_dist`` parts, worst
     - 700.8 ps
     - 339.6 ps, read-line lane to a reorder buffer
   * - run time, peak memory
     - 7 min, 3.6 GB
     - 26 min, 7.8 GB

Neither path that missed at the full size is in the current RTL. The way-off
vector is a register of ``kn_tp_array``, and the reorder buffer starts
bursts from registered candidates (*Knighton-LLC design review*, sections
"Timing of the way power-down path" and "Timing of the reorder buffer start
path"). Buffering here knows no wire lengths, so the buffered slack is an
upper bound for what layout can reach.

Open issues
~~~~~~~~~~~

The state of every block is in *Knighton-LLC system-level cache*, section
"Layout blocks". The blocks that are
not signed off on their current RTL are these.

* ``kn_data_bank`` was stopped in global routing with congestion iterations on
  M2 to M5 (section "Clock tree of kn_data_bank").
* ``kn_dist_port`` places the RAM macros of its port as facing pairs in the
  middle of the core, after its layout with the macro placer was stopped in
  global routing with congestion iterations, and has not been laid out with
  that floorplan.
* ``kn_tp_commit`` and ``kn_data_issue`` were laid out on RTL that has
  changed since.
* ``kn_mshr_cam``, ``kn_atomic``, ``kn_repl``, ``kn_mem_trk``,
  ``kn_data_rsp``, ``kn_fill_merge`` and ``kn_dist_port_io`` have not been
  laid out.
* Blocks routed on M2 to M7, or under port budgets older than their parent's
  table, must be laid out again before their parent reads them.

No parent has been laid out on the current RTL, ``make pnr UNIT=kn_dist``
waits for module names of its own for ``kn_dist_port_io`` and
``kn_dist_rsp_ack`` (section "Hierarchical layout"), and ``kn_slice`` and
``kn_top`` are not laid out as parents.

Clock tree of kn_data_bank
~~~~~~~~~~~~~~~~~~~~~~~~~~

TritonCTS gives the 48 way RAM macros of a bank a clock tree of their own and
the flops a second one, and it balances the two trees only in their mean
latency. The command register, whose flops drive the macro write data pins
directly, sits in the flop tree at about that mean, so every macro that the
clock reaches late captures its write data after the register has already
launched the next row. With the flow's macro placer the macros of a bank were
spread over the die, and the macro clock latency ranged from 345 to 957 ps at
the slow corner (commit c559e99), more than hold repair could cover. The fix
is in the floorplan.

The bank has a macro placement of its own (syn/kn_data_bank_macros.tcl, which
the flow runs as ``MACRO_PLACEMENT_TCL``) and a fixed die (syn/config.mk). A
way RAM is three fakeram7_64x256 macros, one for each 256-bit column of the
576-bit row, and the way multiplexer and the write data of one column take the
same bits from all sixteen ways. Each column therefore gets a vertical channel
of standard cells 24 um wide, with ways 0 to 7 stacked on its left and ways 8
to 15 on its right, and every macro turned so that its pins face the channel.
The three column groups stand side by side with the 2 um halo between all
macros, which makes an array of 279.5 x 402.4 um. Every second row is flipped
upside down. The clock pin is at a top corner of the macro, so the clock pins
then meet in twelve groups of four, one group across each channel for every
two rows, on a regular grid of about 95 x 102 um. The die is 310 x 433 um, 61%
utilized by cells and macros, with 10 um of rows around the array for the
logic that does not belong to a channel. The clock tree step builds the macro
tree from exactly the twelve groups of four (12 leaf buffers, three buffers on
the path to every macro).

``make pnr UNIT=kn_data_bank`` on commit 533cbff, with the registered row,
met setup by 1.8 ps at WC after the repair of clock tree synthesis and hold by
20 ps after 3,426 hold buffers, and was stopped in global routing with
congestion iterations. In global placement the flow's routability mode finds
routing demand above capacity in the busiest part of the grid and inflates
cells over more than twenty iterations. Where that congestion lies has not
been looked at yet. ``make pnr UNIT=kn_data_bank`` writes ``kn_clock.rpt``
beside ``kn_signoff.rpt`` (syn/kn_data_bank_clock.tcl): the earliest and
latest clock arrival at the macros and at the flops at both corners, the worst
hold slack at the macro inputs and the worst setup slack on ``rdata_o``.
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

The flow's macro placer packs the 34 macros into blocks of columns with only
the two halos between them and turns every macro the same way, so each one
faces the back of its neighbour and its pins have no standard cell within
4 um. Global routing then does not converge: in a route of that floorplan on
commit bdd4416, 83% of the gcells over capacity lay over a macro or within
4 um of a pin edge, and under 1% in the standard cell area.

The macros are therefore placed by script (syn/kn_tp_array_macros.tcl, run as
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

``make pnr UNIT=kn_tp_array`` on commit 3f541a6, whose tag words carry the
copies of valid, stash and partition (63 of the 64 bits of each macro), with
the port budgets measured in ``kn_tagpipe``, converged in global routing
after 15 extra iterations, with 678,174 um of wire, and signed off with
every net routed and no DRC violation. Setup slack is 105.0 ps at WC and
455.7 ps at BC, hold slack 51.8 ps at WC and 15.5 ps at BC, after 418 hold buffers
for 554 endpoints under the 20 ps margin. The run took 1 h 42 min with only ``make gls``
beside it, and detailed routing peaked at 18.1 GB, the most of any block, so
it has to run with no other large layout beside it.

Not run yet
~~~~~~~~~~~

These runs have not been made on the current RTL:

* the full-size ``make synth`` with its ``make synth-buffered``, which take
  about four hours together,
* ``make synth UNIT=<unit> SIZE=layout`` of ``kn_data`` and ``kn_dist`` (the
  figures of ``kn_data`` in "Results" come from its own run inside the
  ``kn_top`` synthesis),
* ``make pnr`` of the blocks listed under "Open issues" and of every parent,
* ``make gls-top``.
