Implementation
==============

The block is implemented with the stock OpenROAD flow on the ASAP7 platform,
at one clock of 400 MHz. Synthesis and layout read one flow configuration
(``syn/config.mk``) and one constraint file (``syn/constraint.sdc``).
``make synth`` maps and times the design at full size. The full design is far
larger than one layout run can hold, so ``make pnr`` lays it out unit by unit
at reduced sizes.

Constraints
-----------

.. list-table::
   :header-rows: 1

   * - Item
     - Value
   * - Clock ``clk``
     - 2,500 ps
   * - Maximum and minimum input delay
     - The latest and the earliest change of an input in the port timing of
       the interface specification (Mareeba-EMB interface specification,
       Ports), on every input but ``clk``
   * - Maximum output delay
     - The period less the latest change of an output in the port timing
   * - Minimum output delay
     - The negative of the earliest change of an output in the port timing,
       so an output that changes earlier fails hold
   * - Corners
     - WC (slow libraries) and BC (fast libraries)

``make synth`` checks setup at WC and hold at BC only, in every unit report
and in the variant report. ``make pnr`` repairs and checks setup and hold at
both corners, and its layout report gives setup, hold, recovery and removal
at WC and at BC. Every unit run takes the same constraints, so the port
timing stands at each unit's ports as at the block's. The input delays apply
to ``rst_n`` too. In a unit run it stands for the output of the reset
synchronizer, a register, and the layout flow times its recovery and removal
against them.

The one timing exception is a false path to the asynchronous reset pins of
the registers. The reset net has no buffers until placement, so synthesis and
placement leave recovery and removal out. From the clock tree on, the layout
flow removes the exception (``syn/time_resets.tcl``), so recovery and removal
are repaired with the data paths, and the layout report times them on the
routed reset tree at both corners.

Macros
------

The RAM wrappers place every array of more than 4,096 bits on the platform's
macros. ``mrb_ram_sp`` uses ``fakeram7_128x64`` and ``fakeram7_256x256``
(single port, no write mask), and ``mrb_ram_1r1w`` uses ``fakeregfile_32x46``,
``fakeregfile_64x64`` and ``fakeregfile_128x64`` (one read and one write
port). Each macro has a halo of 2 µm (``MACRO_PLACE_HALO``), and the
platform's default power grid connects the macro power pins on M4 to the M5
stripes. ``GDS_ALLOW_EMPTY`` accepts the macros, which have no layout in the
platform's GDS files. The simulation models of the macros are in
``dv/models/``.

``mrb_layout_rams`` (in ``syn/``) is a layout top that holds one array on
every macro above: eight macros driven from a step counter, with their read
data folded into a 32-bit signature. It checks the macro settings of the
flow in a small run, because most units that hold macros are over the layout
limit.

Synthesis
---------

``make synth VARIANT=infer`` (or ``train``) synthesizes a variant at full size
bottom up, in ``build/syn/mrb_<variant>_bottom_up``. The variant is elaborated
once and split into one design per unit, with the parameters the unit has
inside the variant, and a glue design that holds the units as black boxes
(``syn/split_units.tcl``). Each unit is mapped by its own flow run, at most
``SYN_JOBS`` at once. ``repair_design`` then buffers and sizes it for the
library's slew and capacitance limits, ``repair_timing -hold`` inserts delay
buffers on the paths that miss hold at BC, and ``syn/unit_timing.tcl`` writes the
unit's report (``<unit>/report.txt``) with its setup slack at WC, its hold
slack at BC, its worst paths, cells and area. The paths inside a unit are
judged in that report. The glue is mapped flat.

Note that the platform's RAM macros need 50 ps of hold at every input pin,
more than the earliest change of a unit input and more than the clock-to-output
of a flop at BC. A path from a unit input or a flop to a macro pin through
little logic therefore needs delay buffers. The unit run inserts them before
its report, as a synthesis tool does when told to fix hold, and the unit model
is written from that netlist, so the glue run sees the repaired inputs. No
setup repair is done before placement. The layout flow repairs hold again
after the clock tree, on its own netlist.

The variant is timed in OpenSTA from the glue netlist, with a Liberty timing
model of each unit in place of its netlist, because the stitched netlist of a
variant does not fit in 24 GB. ``syn/unit_model.tcl`` writes the models of a
unit at WC and at BC from its repaired netlist (``write_timing_model``), and
``syn/variant_timing.tcl`` times the glue with them under
``syn/constraint.sdc``, setup at WC and hold at BC. The variant's report
(``report.txt`` in the run folder) has the sections of a unit report. Its
summary slacks are the worst of the glue analysis and of the units' own
register-to-register and hold slacks. The glue analysis alone is given as well
(``glue_wns_ps``, ``glue_internal_wns_ps`` and ``glue_hold_wns_ps``), and the
unit table lists each unit instance with the figures of its own run. ``syn/unit_summary.sh`` checks every unit report and
the variant report, and fails on a missing section or a negative slack.

.. list-table:: Unit timing model
   :header-rows: 1

   * - Path in the unit
     - Arc of the model
   * - Input to register
     - Setup and hold check against ``clk``, one value per edge, the worst
       over the paths from that input
   * - Register to output
     - Clock-to-output arc of the longest path, tabled over the output load
       with the driving cell's own table
   * - Input to output
     - Combinational arc of the longest path, tabled over the output load
   * - Register to register
     - None
   * - Reset input
     - None, since the false path to the reset pins stays in force

``write_timing_model`` sets the port delays and loads of the constraints aside
while it writes the model, so the unit's constraints are read unchanged. The
clock keeps its definition, and the model's ``clk`` pin is a clock pin with the
ideal clock's zero insertion delay. Note that the model gives a
clock-to-output or combinational arc the longest path's delay for hold as well
as setup. To avoid passing a short path on hold, the shortest delay into each
output at BC, from a register and from any input, is written beside the model
(``<unit>_hold.txt``) and assigned as the minimum delay of those arcs in the
glue run. An output that is tied inside the unit has no arc, so its value is
written beside the model as well (``<unit>_constants.txt``) and set by case
analysis in the glue run. The checks at a unit input are single values taken
at the ideal input slew of the constraints. The slew of a weak glue driver is
therefore not seen by the first gates inside the unit, and a setup slack
across units can be optimistic by that much.

``make synth VARIANT=infer SYN_RESUME=1`` elaborates and splits the variant
again in the same folder and keeps every unit whose flow settings, timing
scripts and constraints are unchanged and whose split design is identical
to the one its report was made from. It runs every other unit again, remaps
the glue if its split design changed, and times the variant again. Yosys
numbers private names with one counter over the whole variant, names a module
that several units share after the first instance it met, and numbers ports in
the order it found them, so a change in one unit alters all three in the
others. The comparison therefore leaves them out and compares the remaining
lines of both designs as sorted lists. The split designs carry the source
lines of the RTL, so an edit to a package reruns every unit that uses it.

Layout sizes
------------

``make pnr UNIT=name`` elaborates the unit with ``Cfg = MrbLayoutCfg`` from
``mrb_pkg``, passed as a top-level parameter, and runs the flow through
floorplan, placement, clock tree, routing and the final report. The flow
keeps its default floorplan (40% utilization) and places pins on every
track, because a unit laid out alone brings all its ports to the die edge.
A unit whose port bits need a longer die edge than 40% gives is laid out at
the utilization at which every pin has a track on M4 or M5 with 5% to spare
(30% for the 9,369 port bits of ``mrb_fetch_job``, whose layout has not
been run with this rule).
The clock pin is placed on the middle track of the bottom edge, and no other
pin is placed within five tracks of it (``syn/clock_pin.tcl``, set in the ``Makefile``). With port
pins on the next tracks, the router left M5 spacing violations between them
and the clock net in ``mrb_qsched``.
``syn/layout_report.tcl`` then reads the routed design with its extracted
parasitics, and ``syn/layout_summary.sh`` prints one line per unit and fails
on a missing report section, an unparsed line or a failed check. Each layout
also runs the reset check of its synthesized netlist (``make gates``, below)
and fails if that check fails.
``make pnr-report UNIT=name`` repeats that report for a finished layout, and
``make pnr-size UNIT=name`` stops after synthesis and prints the cell count.

Without ``UNIT`` or ``VARIANT``, ``make pnr`` lays out every unit of both
variants. A unit whose RTL is the same in both variants is laid out once,
in ``build/pnr/infer``, and a unit that differs is laid out for each variant.
The units that differ are ``mrb_regs``, ``mrb_fetch_job`` and ``mrb_out``,
which take ``Train``, ``mrb_tblver``, which has three release lanes in
``mrb_train`` (``ReleaseLanes``), ``mrb_axim`` and ``mrb_optim``, which only
``mrb_train`` has. The flow cannot set a type parameter, so the ``mrb_train``
memory port is laid out through ``mrb_layout_axim_train`` (in ``syn/``), which
instantiates ``mrb_axim`` with ``Write`` set and the five-channel types.
``make pnr VARIANT=infer`` (or ``train``) lays out every unit of one variant.
``PNR_JOBS`` layouts run at once, 1 by default, because the detailed routing
of one small unit has taken over 6 GB (below). A failed layout does not stop
the others, and the run ends with the number of layouts that passed and the
list of those that failed or were not laid out, and exits non-zero if there
are any.

.. list-table::
   :header-rows: 1

   * - Field
     - ``MrbDefaultCfg``
     - ``MrbLayoutCfg``
   * - ``num_tables``
     - 64
     - 4
   * - ``num_queues``
     - 16
     - 4
   * - ``read_ids``
     - 256
     - 32
   * - ``slots_per_pipe``
     - 64
     - 2
   * - ``queue_slot_cap``
     - 128
     - 4
   * - ``window_rows`` / ``window_beats``
     - 64 / 256
     - 16 / 64
   * - ``dedup_entries``
     - 64
     - 8
   * - ``cache_sets`` / ``cache_ways`` / ``cache_banks``
     - 256 / 8 / 8
     - 16 / 4 / 2
   * - ``mshrs`` / ``miss_filter``
     - 64 / 16
     - 8 / 4
   * - ``row_locks`` / ``hold_entries``
     - 128 / 1540
     - 34 / 52
   * - ``count_entries``
     - 192 (324 in ``MrbTrainCfg``)
     - 16
   * - ``index_chunks``
     - 256
     - 8
   * - ``write_ids``
     - 64
     - 8
   * - ``optim_rows`` / ``optim_beats``
     - 128 / 1024
     - 2 / 64

``max_burst_beats`` and ``input_fifo_beats`` keep their full values. The row
lock, hold and count pools are the smallest that the sizing rules of
``mrb_rowlock`` and ``mrb_tblver`` allow with two slots per pipe, and the
count pool also holds the entries of ``mrb_train``. The cache keeps four ways
because its data RAMs are split into two groups of ways.

``MrbLayoutCfg`` is sized for layout and keeps a weaker lock promise for
gradient jobs than the specification gives. Its two optimizer tickets
cannot keep one for each of its four queues, and the space kept in the
optimizer rings is the whole ring. Gradient jobs of other queues therefore
go on while the segments of one queue wait for a locked row, but the
waiting segments of two queues take both tickets and stop the rest until a
release.

Every field of the table sets how many copies of an entry a unit holds. None
sets a pipeline depth. The stage counts of the adders and multipliers, the
64 lanes of a pipe, the 512-bit beat and the register stages of each unit are
package constants or fixed in the unit, so they are the same as in the full
design. Note that paths whose depth grows with a count are shorter at the
reduced sizes. These are the picks over slots, the searches over dedup
entries and MSHRs, and ID allocation, and they are timed at full size by
``make synth`` only. An array that falls below 4,096 bits at these sizes is
built from flops instead of a macro, which is why ``mrb_layout_rams`` covers
every macro kind.

Several units stay large at these sizes, because most of their logic is set
by package constants rather than by ``Cfg``: the per-queue state of 16 queues
(``MaxQueues``), which also sets the width of many unit ports, and the 64
lanes and 512-bit beats of each pipe. ``mrb_qsched``, ``mrb_regs`` and
``mrb_regs_queue`` build their per-queue state for ``num_queues`` queues and
their slot maps for ``slots_per_pipe`` slots, and only their per-queue ports
keep 16 entries.

``mrb_dequant`` is set by the beat alone, so it is sized in two parts. Its
lane, ``mrb_dequant_lane``, is a layout top of its own
(``make pnr-size UNIT=mrb_dequant_lane``). The rest of the unit, which holds
the unpacking, the sideband pipeline, the output buffer and the skid, is
sized with its 64 lanes left as black boxes
(``make pnr-size UNIT=mrb_dequant SYNTH_BLACKBOXES=mrb_dequant_lane``). That
run stops in the flow after the cell count, because the timing step does not
read the black-box instances, and it has no layout.

Unit sizes
----------

The cell counts below come from synthesis at ``MrbLayoutCfg``
(``make pnr-size UNIT=name``). A layout run stops after synthesis when the
unit has more than ``PNR_MAX_CELLS`` cells, and ``make pnr`` then fails for
that unit with a message that it was not laid out. The limit guards the
memory of the machine, and ``make pnr`` refuses a limit above the 40,000
cells up to which the specification lays a block out whole. It is 20,000,
because no layout between 20,000 and 40,000 cells has finished here. The
largest peak measured is 6,272 MB, in the detailed routing of ``mrb_qsched``
with three threads, although it has 4,642 cells after synthesis (and 2,936
port bits), where ``mrb_fetch_slots`` (7,624 cells) peaked at 3,283 MB. The
memory of a layout is therefore not set by its cells alone. A
layout of ``mrb_fetch_job`` (29,007 cells) stopped at pin placement, because
its 9,369 port bits did not fit the die edge at 40% utilization, and it has
not been run again since the utilization rule above. The adder and the
multiplier of the pipes (``mrb_fp_add``, ``mrb_fp_mul``) are laid out alone,
because the units built on them are over the limit.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells at ``MrbLayoutCfg``
     - Layout
   * - ``mrb_layout_rams``
     - 1,629
     - run
   * - ``mrb_fp_add``
     - 2,814
     - run
   * - ``mrb_dequant_lane``
     - 3,120
     - not run
   * - ``mrb_qsched``
     - 4,642
     - run, passes
   * - ``mrb_fp_mul``
     - 5,312
     - run
   * - ``mrb_fetch_slots``
     - 7,624
     - run, passes
   * - ``mrb_regs``
     - 11,460
     - not run
   * - ``mrb_tblver``
     - 16,845
     - not run
   * - ``mrb_dedup``
     - 20,487
     - over the limit
   * - ``mrb_dequant`` without its lanes
     - 25,128 (47 macros)
     - over the limit
   * - ``mrb_axim``
     - 47,386
     - over the limit
   * - ``mrb_layout_axim_train`` (``VARIANT=train``)
     - not measured
     - not run
   * - ``mrb_fetch_issue``
     - 61,755
     - over the limit
   * - ``mrb_rowlock``
     - 66,315
     - over the limit
   * - ``mrb_fetch_bags`` (no ``Cfg`` parameter)
     - 69,375
     - over the limit
   * - ``mrb_fetch_job``
     - 29,007
     - over the limit
   * - ``mrb_cache``
     - 170,852
     - over the limit
   * - ``mrb_out``
     - 196,023
     - over the limit
   * - ``mrb_dequant``
     - 198,710
     - over the limit
   * - ``mrb_optim`` (``VARIANT=train``)
     - 372,825
     - over the limit
   * - ``mrb_pool``
     - 628,374
     - over the limit

Layout results
--------------

Every figure below was measured by ``make pnr UNIT=name`` at ``MrbLayoutCfg``
and 2,500 ps. A unit passes when every signal net is routed, the router
reports no DRC violation, and setup, hold, recovery and removal slack are not
negative at either corner. Run times are wall-clock times on a shared
machine with other builds running. The recovery and removal column gives the
worst recovery slack and the worst removal slack over both corners. Peak
memory is the largest resident set of one flow step, which the summary line
of ``make pnr`` prints with the step that reached it.

``mrb_qsched`` and ``mrb_fetch_slots`` have been laid out with the present
constraints and the flow in which the reset exception ends at the clock tree,
so the reset paths are timed and repaired with the data paths from then on.
``mrb_qsched`` was laid out again with the clock pin kept clear of other
pins, with ``PNR_CORES=3`` (``make pnr UNIT=mrb_qsched``), and passes every
check. Its layout before that change routed every net and met every timing
check, but the router ended with two M5 spacing violations at the die edge,
each between a port net (``aux_req[13]``, ``aux_req[117]``) and the clock net.
``mrb_fetch_slots`` passes every check, but its row is from before the clock
pin change. An earlier flow kept the reset exception until the final report,
so nothing repaired the reset paths. In that flow ``mrb_fetch_slots`` missed
removal at WC by 0.028 ps (``rst_n`` to ``weight_addr_q``). The rows of
``mrb_fp_add`` and ``mrb_fp_mul`` are from that flow,
with no record of memory. ``mrb_layout_rams`` was laid out again with the
present flow, clock pin rule and reset check (``make pnr UNIT=mrb_layout_rams``,
``PNR_CORES=2``), and passes every check. ``mrb_fp_add`` and ``mrb_fp_mul`` have no reset
pins, so the change does not affect them.

Detailed routing takes most of the run time and memory of a layout. In
``mrb_qsched`` it took 1,326 s of the 2,262 s and 6,272 MB with three
threads, against at most 531 MB in every other step.

``mrb_tblver``, ``mrb_dedup``, ``mrb_regs`` and ``mrb_fetch_job`` have no
finished layout, and ``mrb_fetch_slots`` has not been laid out again since the
clock pin rule. A layout of
``mrb_regs`` (11,460 cells), with the flow from before the clock pin change,
and one of ``mrb_tblver``, with the present flow but before the last change to
its RTL, were each stopped by the out-of-memory killer of the shared machine in
detailed routing, at 3,887 MB after 32 minutes and at 5,458 MB after 59 minutes
of routing.

The ``mrb_fp_add`` and ``mrb_fp_mul`` rows were measured before the
constraints took the minimum port delays of the port timing. Those runs gave
every input a minimum input delay of 125 ps, 105 ps more hold credit than the
port timing allows, and every output a minimum output delay of +125 ps, under
which no output could fail hold. Their hold and removal figures have not been
measured again. The input hold budget credits none of the clock tree's
insertion delay, so input and reset paths
need hold buffers after the clock tree. Hold repair inserted 140 in
``mrb_qsched`` and 1,230 in ``mrb_fetch_slots``.

.. list-table::
   :header-rows: 1

   * - Unit
     - Routed nets
     - DRC
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
     - Recovery / removal, worst corner (ps)
     - Cells
     - Area (µm²)
     - Run time
     - Peak memory
   * - ``mrb_layout_rams``
     - 2,770 of 2,770
     - 0
     - 1,058.1 / 1,310.3
     - 76.9 / 1.8
     - 1,347.1 / 38.7
     - 1,764 and 8 macros
     - 4,515.1
     - 2,510 s
     - 3,130 MB
   * - ``mrb_fp_add``
     - 2,790 of 2,790
     - 0
     - 800.1 / 1,191.3
     - 47.7 / 49.4
     - no reset pins
     - 2,741
     - 373.5
     - 872 s
     - not recorded
   * - ``mrb_fp_mul``
     - 5,240 of 5,240
     - 0
     - 211.0 / 895.0
     - 59.6 / 49.7
     - no reset pins
     - 5,189
     - 628.4
     - 513 s
     - not recorded
   * - ``mrb_qsched``
     - 5,466 of 5,466
     - 0
     - 204.8 / 367.9
     - 5.0 / 6.0
     - 1,022.6 / 17.6
     - 4,720
     - 570.5
     - 2,262 s
     - 6,272 MB
   * - ``mrb_fetch_slots``
     - 10,055 of 10,055
     - 0
     - 348.5 / 432.2
     - 32.7 / 11.9
     - 876.3 / 27.5
     - 8,842
     - 1,112.3
     - 4,938 s
     - 3,283 MB

Hierarchical layout
-------------------

``make pnr-blocks UNIT=name`` lays out a unit from blocks. ``syn/blocks.mk``
names the blocks of each unit by module name, with the parameters a block has
inside its unit where they are not the unit's ``Cfg``. Each block is laid out
first, from ``syn/config.mk`` and ``syn/constraint.sdc`` with the additions of
``syn/hier_config.mk``, so the constraints of a unit port stand at every block
port. A block must pass the checks of a unit layout (``syn/layout_report.tcl``
and ``syn/layout_summary.sh``). The flow's ``generate_abstract`` step then
writes the LEF of the routed block and a Liberty timing model of it at WC and
at BC, from its extracted parasitics. The unit is synthesized with every block
as a black box, laid out with the blocks as macros under the same
configuration and constraints, and given the report and checks of a unit
layout. A block or a unit of more than ``HIER_MAX_CELLS`` cells (40,000) stops
after synthesis, and the unit is not laid out if a block fails.

A block routes on M2 to M5 under the platform's block power grid (a ring on M4
and M5, with its M5 stripes as pins), and its abstract blocks M1 to M5 over
the whole block. The parent routes over the blocks on M6 and M7. Its grid
(``syn/hier_parent_pdn.tcl``) is the platform's default grid, with the M6
stripes connected to the M5 pins of each block and the M5 stripes to the M4
pins of each RAM macro. The macros of a parent are placed in rows from the
lower left corner of the core, blocks first, with a channel of
``HIER_MACRO_CHANNEL`` (4 µm) between the halos of neighbours
(``syn/hier_macro_place.tcl``). The flow's macro placer had not placed the 111
macros of ``mrb_dequant`` after 30 minutes, and with every macro fixed it
leaves them in place. The parent elaborates every block as a black box and
drops the parameters of its instances (``syn/hier_canonicalize.tcl``), because
Yosys refuses the parameters of an instance of a Liberty cell. After the
parent layout, ``syn/hier_check.tcl`` counts
the block instances and the block inputs without a net, and the run fails if
there is no block or an open input, as a block built at other parameters than
its instance would leave.

Note that the timing model gives a clock-to-output arc the longest path's delay
for hold as well as setup (Unit timing model, above). A hold check in the
parent at a register fed from a block output is therefore judged on the
longest path to that output. The shortest path is checked only in the block's
own layout, against the minimum output delay of the constraints. The check at
a block input is the worst margin over the input's paths for setup and for
hold. The flow's OpenSTA has recovery and removal checks on by default, and
the final constraints of a block no longer hold the reset exception, so the
model of a block with reset pins should carry its reset paths as setup and
hold checks at its reset input. No block with reset pins has been laid out, so
this has not been seen in a model.

``make pnr-blocks-size UNIT=name`` synthesizes a unit with its hierarchy kept
and prints its cells by module, with the cells that the unit keeps once the
blocks of ``syn/blocks.mk`` are laid out apart (``syn/hier_size.py``). A module
kind with several elaborated variants cannot be one block, because each block
is one layout. Hierarchical synthesis optimizes every module alone, so its
counts run above the flat counts of the table above (291,405 cells against
198,710 for ``mrb_dequant``). The table below gives these counts at
``MrbLayoutCfg``. ``syn/blocks.mk`` names blocks for ``mrb_dequant``,
``mrb_axim``, ``mrb_rowlock`` and ``mrb_fetch_bags``. Only the lane block of
``mrb_dequant`` has been laid out to the end, and the layout of
``mrb_dequant`` with its lanes had reached global routing, with no result
yet. The other units have had no hierarchical run.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells, hierarchical
     - Blocks
     - Cells per block
     - Instances
     - Cells left in the unit
   * - ``mrb_dequant``
     - 291,405
     - ``mrb_dequant_lane``
     - 4,162
     - 64
     - 25,037 (47 of them RAM macros)
   * - ``mrb_axim``
     - 46,101
     - ``mrb_axim_resp``
     - 25,863
     - 1
     - 20,238
   * - ``mrb_rowlock``
     - 52,128
     - ``mrb_rowlock_hold``
     - 9,194
     - 2
     - 33,740
   * - ``mrb_fetch_bags``
     - 68,104
     - ``mrb_ram_1r1w`` (512 bits by 4 in flops)
     - 10,363
     - 4
     - 26,652
   * - ``mrb_fetch_issue``
     - 60,807
     - ``mrb_ram_1r1w``
     - 10,363
     - 2
     - 40,081, over the limit; its two ``mrb_fifo`` instances (22,747) are
       two variants
   * - ``mrb_cache``
     - 142,928
     - ``mrb_cache_tags``, ``mrb_cache_mshr``, ``mrb_cache_data``,
       ``mrb_cache_reader``
     - 29,535, 13,744, 12,594, 14,289
     - 1, 1, 1, 2
     - 58,477, over the limit; the two ``mrb_cache_pipe`` instances (41,585
       cells each) are two variants and each is over the limit itself
   * - ``mrb_out``
     - 213,505
     - ``mrb_out_pack``, ``mrb_fp_div``, ``mrb_fifo``
     - 117,095, 10,322, 8,339
     - 1, 1, 1
     - 76,766 in the module itself, over the limit; ``mrb_out_pack`` is over
       it too, with 16 ``mrb_fp_mul``
   * - ``mrb_optim`` (``VARIANT=train``)
     - 461,630
     - ``mrb_fp_mul``, ``mrb_fp_add``, ``mrb_fp_div``, ``mrb_fp_sqrt``,
       ``mrb_fifo`` (of ``mrb_optim_scale``), ``mrb_optim_port``
     - 5,312, 2,748, 11,385, 8,847, 5,530, 28,978
     - 34, 35, 1, 1, 10, 2
     - 51,354, over the limit; ``mrb_optim_scale`` (231,709) and
       ``mrb_optim_engine`` (165,926) are each over it as one block
   * - ``mrb_pool``
     - 749,715
     - ``mrb_fp_mul``, ``mrb_fp_add``
     - 5,237, 2,698
     - 64, 96
     - 155,539, over the limit; ``mrb_pool_acc`` keeps 81,633 cells of its
       own

Every figure below was measured by ``make pnr-blocks UNIT=name`` at
``MrbLayoutCfg`` and 2,500 ps, with ``PNR_CORES=3`` on a shared machine. The
columns are those of the unit layouts above. The block row gives the block's
own layout, and the unit row the layout of the unit with its blocks as
macros, timed with their models.

.. list-table::
   :header-rows: 1

   * - Design
     - Routed nets
     - DRC
     - Setup WC / BC (ps)
     - Hold WC / BC (ps)
     - Cells
     - Area (µm²)
     - Run time
     - Peak memory
   * - ``mrb_dequant_lane`` (block of ``mrb_dequant``)
     - 3,515 of 3,515
     - 0
     - 491.5 / 1,041.4
     - 8.7 / 7.8
     - 3,411 (306 of them hold buffers)
     - 474.1
     - 1,201 s
     - 2,174 MB

The lane has no reset pins. Its worst setup path runs from the input
``quant`` to the product register.

Reset check of the netlist
--------------------------

``make gates UNIT=name`` simulates the unit's synthesized netlist (the
``1_2_yosys.v`` of its ``make pnr`` or ``make pnr-size`` run) in Icarus, with
the platform's cell models (``asap7sc7p5t_*_RVT_TT``) and the macro models of
``dv/models/``. ``syn/reset_bench.py`` writes the testbench from the ports of
the netlist. Every register starts unknown and every input is held at zero.
The clock runs for two cycles with ``rst_n`` high, and then ``rst_n`` is
asserted for eight cycles and released between two clock edges. The check
fails if a control output is unknown at any of the 16 falling clock edges
after the release. The control outputs are the outputs that the unit's RTL
declares as plain ``logic``, which are its handshakes, events and status bits,
and the handshake fields of the bus structs, which the interface
specification holds low through reset (Clocking and reset): PREADY of
``apb_rsp`` (``mrb_regs``), ARVALID and RREADY of ``axi_req`` (``mrb_axim``,
with AWVALID, WVALID and BREADY in ``mrb_layout_axim_train``) and TVALID of
``stream_req`` (``mrb_out``). Slang evaluates the bit position of each field
in ``mrb_pkg``. Other payload ports have named types and are not checked.
The testbench also prints how many control outputs were unknown before
reset, which shows that the simulation started from an unknown state.

Icarus does not parse concurrent assertions, so the build copies of the
macro models leave them out. Icarus also skips the ``ifnone`` edge paths of
the cell models' specify blocks with a warning, which does not change the
logic.

The ``mrb_qsched`` and ``mrb_regs`` rows below come from netlists of the
present RTL, with the handshake fields of the bus structs checked (PREADY
is the eighth control output of ``mrb_regs``). The ``mrb_fetch_job`` and
``mrb_out`` rows also come from the present RTL, and the other rows from
earlier RTL, all of them before the check took the handshake fields, so the
``mrb_out`` and ``mrb_axim`` rows leave out TVALID, ARVALID and RREADY.

.. list-table::
   :header-rows: 1

   * - Unit
     - Control outputs
     - Unknown before reset
     - Unknown after reset
   * - ``mrb_layout_rams``
     - 1
     - 1
     - 0
   * - ``mrb_qsched``
     - 3
     - 2
     - 0
   * - ``mrb_tblver``
     - 3
     - 2
     - 0
   * - ``mrb_dedup``
     - 4
     - 4
     - 0
   * - ``mrb_regs``
     - 8
     - 6
     - 0
   * - ``mrb_fetch_slots``
     - 3
     - 3
     - 0
   * - ``mrb_fetch_bags``
     - 5
     - 5
     - 0
   * - ``mrb_fetch_issue``
     - 7
     - 4
     - 0
   * - ``mrb_fetch_job``
     - 14
     - 7
     - 0
   * - ``mrb_rowlock``
     - 12
     - 11
     - 0
   * - ``mrb_axim``
     - 11
     - 1
     - 0
   * - ``mrb_cache``
     - 9
     - 9
     - 0
   * - ``mrb_out``
     - 14
     - 4
     - 0
   * - ``mrb_optim`` (``VARIANT=train``)
     - 10
     - 10
     - 0

These ran on the netlists of ``make pnr-size`` at ``MrbLayoutCfg``
(``make gates UNIT=name``). The check was not run on ``mrb_pool`` (628,374
cells), ``mrb_dequant`` (198,710 cells) or ``mrb_dequant_lane``.
No top-level test has been run on a synthesized netlist.
