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
default). A row of ``syn/pnr_units.txt`` names a unit's top module and the
build whose configuration it takes. The target prints its progress and a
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
       the router's DRC report is missing or lists a violation, or setup or
       hold slack is negative at either corner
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
     - ``proved`` or ``not proved``
   * - ``minutes``
     - run time of the unit, all steps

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

The units below were laid out from the small build with ``make pnr
BUILD_DIR=build`` on the current RTL, one at a time with 3 cores on a
shared machine with 8 cores. Slack is in ps, area in um2 and run time in minutes for all steps of
the unit. The cell counts are those of the synthesized netlist and of the
routed design, which adds the clock tree, hold buffers and repair.

.. list-table:: Units that pass, measured by ``make pnr``
   :header-rows: 1

   * - Unit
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

Every net of these units is routed, and each routed netlist was proved
equal to the unit's RTL in under a minute, with the macros compared at their
pins. Earlier attempts that failed set the settings above. With the flow's
single hold pass ``rl_regs`` ended at -8.4 ps of hold slack at BC. At 40 %
utilization global routing of ``rl_migrate`` stopped on congestion after
about 21,000 hold buffers had been added, and the router left 505 DRC
violations in ``rl_binv_buf``, so both rows set a lower utilization.

``rl_binv_buf`` does not pass on the current RTL (35,863 cells in
synthesis). At 25 % utilization the router left 716 DRC violations and at
20 % it left 725, and in both cases extraction then refused the layout, so
no slack or equivalence figure was measured. Most of the violations are
metal spacing and end-of-line spacing. The flow added about 23,700 hold
buffers in the run at 20 %. An earlier revision of the unit (35,649 cells)
passed at 25 %, with 65,923 cells routed, setup slack of 243.4 ps at WC,
hold slack of 17.6 ps at BC, no DRC violation, and its routed netlist
proved equal to its RTL.

What was not run
----------------

The following parts of the release check were not run:

* ``rl_home`` and ``rl_tag_pipe`` have not been laid out. The home engine
  alone came to about 72,000 cells in synthesis on an earlier revision, past
  40,000 cells, so it needs to be split into its own
  units or laid out at a reduced size. ``rl_tag_pipe``, which holds the
  arrays, was not synthesized alone. Their rows stay in
  ``syn/pnr_units.txt``, so ``make pnr`` over the whole list does not pass
  until they do.
* No unit of the large build was laid out.
* The glue logic of ``rl_llc_top`` between the units is not laid out.
* The synthesized netlist of the whole block has not been run through a
  top-level test, and no check has been run that it leaves reset with every
  control output known when it starts from X.
* The GDS of each unit is written by the flow with empty macros, and no DRC
  beyond the router's own has been run on it.

Note that every unit takes the block's port delays (100 ps and 900 ps) at
its own ports. These are not budgets derived from the neighbouring units, so
a path between units can still fail where each unit passes on its own.
