Layout
======

The whole slice is far past 40,000 cells (about 293,000 cells in the small
build and 396,000 in the large one, see `Synthesis <synthesis.rst>`_), so
the release check lays it out unit by unit. Each unit
is synthesized alone with the build's configuration (``rl_pkg::RlCfgSmall``
or ``rl_pkg::RlCfgLarge``) and with ``RL_MACROS`` defined, so its RAM
wrappers pick the same ASAP7 fakeram and fakeregfile macros as in the whole
build. The netlist is then placed and routed by the stock
OpenROAD-flow-scripts flow from one config (``syn/config.mk``) and one set of
constraints (``syn/rl_llc.sdc``), and the routed netlist is proved equal to
the unit's RTL.

Every unit gets the constraints of the whole block. The clock ``clk_i`` has a
period of 3.0 ns with 60 ps of uncertainty, and every input and output port
of the unit has a minimum delay of 100 ps and a maximum delay of 900 ps. The
only exception is the false path from ``rst_ni``. Setup and hold are timed at
the slow corner (WC, SS cells) and the fast corner (BC, FF cells). The macros
have a single typical corner, so their timing is the same at both.

Running the layout
------------------

Run every unit in ``syn/pnr_units.txt`` with::

   make pnr BUILD_DIR=build

or a subset by a regular expression on the ``unit build`` pair::

   make pnr BUILD_DIR=build PNR_ONLY='^rl_regs small$'

The units run one after another, each with ``PNR_CORES`` cores (3 by
default). Separate ``make pnr`` calls with different ``PNR_ONLY`` patterns
can run side by side, because each unit has its own folder. A row of
``syn/pnr_units.txt`` names a unit's top module and the build whose
configuration it takes, and its comment gives the unit's last result. The target prints its progress and a
table of one line per unit, and appends the table to
``build/pnr/summary.txt``.

For each unit the target runs these steps in ``build/pnr/BUILD/UNIT``:

.. list-table::
   :header-rows: 1

   * - Step
     - Output
     - The unit fails if
   * - synthesis at the slow corner
     - ``synth/UNIT.v``, ``synth.log``
     - the step fails or writes no netlist
   * - floorplan, placement, clock tree, routing and finish under the
       stock flow
     - ``flow/results``, ``flow/reports``, ``flow/logs``, ``flow.log``
     - any step of the flow fails
   * - checks of the routed design (``syn/pnr_check.tcl``)
     - ``flow/reports/asap7/UNIT/BUILD/rl_check.rpt``, ``check.log``
     - a figure is missing, a signal net of two or more pins has no wire,
       the router's DRC report is missing, holds a line that is not part of
       a violation or lists a violation, or setup or hold slack is negative
       at either corner
   * - equivalence of ``6_final.v`` with the unit's RTL
     - ``equiv/``, ``equiv.log``
     - the proof does not end with a pass

The checks read the final database, the extracted parasitics
(``6_final.spef``) and the router's DRC report (``5_route_drc.rpt``). The
equivalence proof takes the synthesis stage files as hints and is limited to
``PNR_WALL`` seconds (1,800 by default). The commands of the tools that run
each step are described in ``tools/README.rst``.

The table has these columns:

.. list-table::
   :header-rows: 1

   * - Column
     - Meaning
   * - ``synth_cells``
     - cells in the synthesized netlist
   * - ``cells``, ``macros``, ``area``
     - cells of the routed design without fill and tap cells, of which
       macros, and their area in um2
   * - ``setup_WC``, ``hold_WC``, ``setup_BC``, ``hold_BC``
     - worst slack in ps at each corner
   * - ``drc``, ``unrouted_nets``
     - the router's DRC violations, and signal nets without a wire
   * - ``equivalence``
     - ``proved``, ``not_proved`` or ``not_run``
   * - ``minutes``
     - run time of the unit, all steps

Judging the reports
-------------------

``syn/pnr.py`` judges each unit from its reports alone, after the steps
have run. It reads ``rl_check.rpt`` and ``result.txt`` (synthesized cells,
equivalence and minutes, written by the runner) in the unit's folder, and
the unit fails on any of the following:

* a missing report or a missing figure,
* a line that is not exactly one known name and one value, or a name given
  twice,
* a count or slack that is not a number,
* a router DRC violation or a signal net without a wire,
* negative setup or hold slack at either corner,
* an equivalence result other than ``proved``.

To judge the reports of earlier runs again without running anything, use::

   make pnr-report BUILD_DIR=build

To run only the equivalence proof of a unit that is already laid out, for
example after a proof ran out of time, keep the unit's ``result.txt`` and
use::

   make pnr BUILD_DIR=build PNR_ONLY='^rl_home small$' PNR_WALL=3600 \
     PNR_ARGS=--prove-only

The flow settings
-----------------

``syn/config.mk`` lays out the whole build by default (``RL_UNIT`` unset),
and ``make pnr`` sets ``RL_UNIT``, ``RL_BUILD``, ``RL_SYNTH`` and
``RL_MACROS`` for each unit. A unit's macros are the ones that its
synthesized netlist instantiates. A unit die is sized by
``CORE_UTILIZATION``, 40 % unless the unit's row gives another figure as a
third column. Pins may take every track (``PLACE_PINS_ARGS``), because the
256-bit channels give ``rl_mesh_port`` 2,306 pins, more than a die of its
cell area has positions for at every second track.

Macros are placed by the flow's macro placer with a halo of 2 um
(``MACRO_PLACE_HALO``). The platform's default power grid gives every macro
a grid of its own, which connects the macro's M4 power pins to the M5 straps
that cross it. After the placer, ``syn/pnr_macros.tcl``
(``POST_MACRO_PLACE_TCL``) moves each macro sideways by less than one track,
so that the edge that carries its M4 signal pins lies on an M3 track. Where
that edge fell 9 nm to 18 nm past a track, the router ended the wires to
nearly every pin of the macro a few nm short of it and left a same-net
spacing fault at each, so that one fakeregfile gave some 300 violations.

Hold is repaired with a margin of 20 ps (``HOLD_SLACK_MARGIN``), because the
routed wires took up to 4 ps of hold slack back at the fast corner. The
flow's hold repair after the clock tree stops when it has added buffers for
20 % of the cells, which left hundreds of endpoints failing, so
``syn/pnr_hold.tcl`` runs it again after the clock tree with room for 60 %.
Note that the 60 ps clock uncertainty of the constraints applies to hold as
well as setup. Most hold buffers pad paths of under 75 ps between registers
on one clock leaf at the fast corner, and they more than double the cell
count of the larger units.

Results
-------

The units below were laid out with ``make pnr BUILD_DIR=build``. Slack is in
ps, area in um2 and run time in minutes for all steps of the unit. The cell
counts are those of the synthesized netlist and of the routed design, which
adds the clock tree, hold buffers and repair. Every net of these units is
routed, and each routed netlist was proved equal to the unit's RTL, with the
macros compared at their pins.

.. list-table:: Units that pass, measured by ``make pnr``
   :header-rows: 1

   * - Unit
     - Build
     - Cells, synthesized
     - Cells, routed
     - Macros
     - Area
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - DRC
     - Equivalence
     - Minutes
   * - ``rl_profile``
     - small
     - 3,254
     - 5,262
     - 14
     - 2,026.7
     - 733.6
     - 87.3
     - 945.3
     - 15.9
     - 0
     - proved
     - 1.2
   * - ``rl_mesh_port``
     - small
     - 4,458
     - 10,514
     - 0
     - 1,260.1
     - 942.0
     - 42.0
     - 1,046.9
     - 19.6
     - 0
     - proved
     - 1.1
   * - ``rl_regs``
     - small
     - 12,358
     - 23,019
     - 0
     - 2,959.2
     - 921.5
     - 44.0
     - 1,035.8
     - 16.7
     - 0
     - proved
     - 1.8
   * - ``rl_mem_if``
     - small
     - 18,629
     - 44,832
     - 12
     - 6,244.5
     - 162.1
     - 53.7
     - 687.3
     - 18.7
     - 0
     - proved
     - 2.2
   * - ``rl_migrate``
     - small
     - 24,643
     - 60,435
     - 9
     - 9,252.9
     - 397.3
     - 45.5
     - 785.8
     - 14.2
     - 0
     - proved
     - 2.6
   * - ``rl_binv_buf``
     - small
     - 35,863
     - 66,443
     - 8
     - 10,015.1
     - 151.3
     - 52.4
     - 677.4
     - 14.6
     - 0
     - proved
     - 24.0
   * - ``rl_home``
     - small
     - 68,536
     - 127,436
     - 16
     - 18,361.0
     - 87.1
     - 26.0
     - 614.4
     - 17.1
     - 0
     - proved
     - 60.0 and 8.5
   * - ``rl_profile``
     - large
     - 3,729
     - 6,076
     - 10
     - 3,044.6
     - 856.4
     - 83.3
     - 1,024.1
     - 18.9
     - 0
     - proved
     - 16.0
   * - ``rl_regs``
     - large
     - 17,582
     - 32,622
     - 0
     - 4,123.2
     - 870.8
     - 93.0
     - 1,018.1
     - 17.3
     - 0
     - proved
     - 10.7
   * - ``rl_migrate``
     - large
     - 24,790
     - 56,072
     - 9
     - 8,772.3
     - 425.1
     - 31.9
     - 798.4
     - 18.1
     - 0
     - proved
     - 8.9

The first five rows come from earlier runs with 3 cores on a quiet shared
machine, before the macro alignment of ``syn/pnr_macros.tcl`` was added, and they
were not laid out again with the alignment. ``rl_binv_buf``, ``rl_home`` and the large ``rl_profile``,
``rl_regs`` and ``rl_migrate`` were laid out on the RTL of commit 5438050 with 2 or 3 cores,
on a machine whose load average stood between 25 and 85 on 8 cores, so their
run times are several times those of a quiet machine. The first proof of ``rl_home`` ran out of its 1,800 s after 266 s of
processor time, and a second proof with ``PNR_WALL=3600 PNR_ARGS=--prove-only``
passed in 511 s. Its row gives the minutes of both calls.

Earlier attempts that failed set the settings above. With the flow's single
hold pass ``rl_regs`` ended at -8.4 ps of hold slack at BC. At 40 %
utilization global routing of ``rl_migrate`` stopped on congestion after
about 21,000 hold buffers had been added, so that row sets 25 %.

``rl_binv_buf`` left 716 router DRC violations at 25 % utilization and 725
at 20 %, nearly all same-net M4 spacing faults at the pins of two of its
eight ``fakeregfile_128x64`` macros. Two runs of the flow on the same
netlist, outside ``make pnr``, were stopped during routing: with those two
macros turned from MY to R180 the router still had about 500 violations,
and with a macro halo of 10 um about 900, so neither the orientation nor the
space around the macros was the cause. Of the four macros whose pins face
right, the two faulty ones had their pin edge 9 nm and 18 nm past an M3
track and the two clean ones within 4 nm. With every pin edge moved onto a
track the router finished with no violation. The RTL was not changed. Note
that the alignment is not a complete cure, because the large build's
``rl_binv_buf`` still fails at the pins of its macros (see below).

Units not yet passing
---------------------

.. list-table::
   :header-rows: 1

   * - Unit
     - Build
     - Result
   * - ``rl_tag_pipe``
     - small
     - 176,691 cells and 462 macros in synthesis (288 ``fakeram_256x64``,
       172 ``fakeregfile_128x64``, 2 ``fakeram7_256x32``) on a die of 834 um
       by 834 um at 40 %. The macro placer took 1,487 s. The run then
       stopped, because a hook script that it named was removed while it
       ran, and there was no time to run it again. No layout figure was
       measured.
   * - ``rl_snoop_filter``
     - small
     - 61,945 cells and 120 ``fakeregfile_128x64`` macros in synthesis. The
       macro placer took 498 s, and hold repair added some 45,000 buffers.
       The run was still in its first detailed routing pass 55 minutes
       after it started and did not finish in the time, so no layout figure
       was measured.
   * - ``rl_data_array``
     - small
     - not run
   * - ``rl_binv_buf``
     - large
     - 53,312 cells and 8 ``fakeregfile_128x64`` macros in synthesis. The
       router left 1,197 violations (602 metal spacing, 389 end-of-line, 121
       corner spacing and 78 shorts), all on M4 to M6 at the pin edges of
       three macros, although those edges lay on M3 tracks. The attempt
       took about 10 minutes from its start to the end of routing. A second
       attempt at 20 % utilization did not finish in the time.
   * - ``rl_home``, ``rl_tag_pipe``
     - large
     - not run

Note that ``rl_snoop_filter`` and ``rl_data_array`` are levels inside
``rl_tag_pipe``, not units of ``rl_llc_top``. Their rows lay out the two
largest macro groups of the tag pipeline on their own, with the block's port
delays at their ports, so they do not replace a layout of ``rl_tag_pipe``.

What was not run
----------------

The following parts of the release check were not run:

* ``rl_tag_pipe`` of either build, and ``rl_data_array``, have not been
  laid out, so ``make pnr`` over the whole list does not pass.
* Of the large build, only the units listed above were started. The RTL of
  ``rl_mesh_port`` takes only ``ReqQueueDepth`` from the configuration and
  that of ``rl_mem_if`` only ``NumTrackers`` and ``WbEntries``, which both
  builds share, so these two units are not listed for the large build.
* The five units measured before the macro alignment were not laid out
  again with it.
* The glue logic of ``rl_llc_top`` between the units is not laid out.
* Every row above is for the RTL before the fill booking and the timing
  fixes, which later changed ``rl_home`` and its trackers, reservation and
  queue modules, ``rl_snoop_filter``, ``rl_tag_pipe``, ``rl_data_array``,
  ``rl_mem_if``, ``rl_regs``, ``rl_migrate_window`` and ``rl_profile``.
  Only ``rl_mesh_port`` and ``rl_binv_buf`` (one line) are as they were laid
  out, so every other row must be run again.
* The GDS of each unit is written by the flow with empty macros, and no DRC
  beyond the router's own has been run on it.

Note that every unit takes the block's port delays (100 ps and 900 ps) at
its own ports. These are not budgets derived from the neighbouring units, so
a path between units can still fail where each unit passes on its own.
