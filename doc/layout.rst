Layout
======

The whole slice had about 392,000 cells in the small build and 502,000 in the
large one on commit 565417d (see `Synthesis <synthesis.rst>`_). A block past
40,000 cells is laid out unit by unit, so this one is. Each unit is
synthesized alone with a configuration of ``rl_pkg`` and with ``RL_MACROS``
defined, so its RAM wrappers pick ASAP7 fakeram and fakeregfile macros by the
same rule as in the whole build. The netlist is then placed and routed by the
stock OpenROAD-flow-scripts flow from one config (``syn/config.mk``) and one
set of constraints (``syn/rl_llc.sdc``), and the routed netlist is proved
equal to the unit's RTL with the same configuration.

Every unit except the tag pipeline and its two array levels is laid out at
its build's full size (``RlCfgSmall`` or ``RlCfgLarge``). The timing of the
whole block at full size is the one that ``make synth`` reports.

Layout configurations
---------------------

The tag pipeline (``rl_tag_pipe``) and its levels ``rl_snoop_filter`` and
``rl_data_array`` are mostly array. At full size the small build's tag
pipeline alone holds 462 macros, and an earlier layout of it at that size
did not get past macro placement within its time limit. These three units are therefore
laid out at a layout configuration of their build, ``RlCfgLayoutSmall`` or
``RlCfgLayoutLarge``, which has 256 sets in the LLC and in the filter and
every other field equal to the build's. The tag pipeline is laid out whole,
with the address translation, replacement, decode and all its levels.

.. list-table:: Tag pipeline sizes
   :header-rows: 1

   * - Configuration
     - LLC sets
     - Filter sets
     - LLC, filter chunk bits
     - Macros in synthesis
   * - ``RlCfgSmall``
     - 512
     - 1,024
     - 5, 6
     - 288 ``fakeram_256x64``, 172 ``fakeregfile_128x64``, 2
       ``fakeram7_256x32``
   * - ``RlCfgLayoutSmall``
     - 256
     - 256
     - 4, 4
     - 144 ``fakeram_256x64``, 52 ``fakeregfile_128x64``
   * - ``RlCfgLarge``
     - 2,048
     - 2,048
     - 7, 7
     - 242 ``fakeram7_2048x39`` and 544 ``fakeregfile_128x64`` by the
       wrappers' rule (not synthesized as a unit)
   * - ``RlCfgLayoutLarge``
     - 256
     - 256
     - 4, 4
     - 144 ``fakeram_256x64``, 64 ``fakeregfile_128x64`` by the wrappers'
       rule

A layout configuration keeps the 16 ways, the domains, the resident map
slots, the cores and so the sharer vector, the trackers, the block of 16 sets
by 4 ways and the window schedule of its build. The stored tag entry and the
tag compare keep their width too, because a shorter set index moves its bits
from the logical chunk into the tag. The following change with the set count:

* The logical chunk field is 4 bits wide instead of 5 to 7, and the tag is
  wider by as much, so the compare of tag and chunk is as wide as in the
  build.
* The chunk maps hold 16 chunks for each slot, so the map arrays of the
  address translation are smaller.
* The PLRU arrays (256 sets by 12 bits) and the chunk maps fall under the
  RAM wrappers' 4,096-bit threshold and are built from registers, where the
  full-size builds use macros for all but the small build's LLC map. At
  ``RlCfgLayoutSmall`` these four arrays take 7,936 bits of registers, and
  the tag pipeline has 190,619 cells in synthesis.
* The large build's data banks take ``fakeram_256x64`` instead of
  ``fakeram7_2048x39``. Every macro kind of the platform has the same timing
  in its Liberty file (218 ps from clock to output, 50 ps of setup), so the
  change moves only the wires around the macros.

The data array uses no field that differs between the two layout
configurations, so its RTL is the same in both and it is laid out once, on
the small build's row.

Constraints
-----------

Every unit gets the constraints of the whole block.

.. list-table::
   :header-rows: 1

   * - Constraint
     - Value
   * - clock ``clk_i``
     - 3.0 ns
   * - clock uncertainty, setup
     - 60 ps
   * - clock uncertainty, hold
     - 20 ps
   * - input and output delay, minimum and maximum, on every port
     - 100 ps and 900 ps, from the clock at a register of median latency
       in the unit once the clock tree is built
   * - timing exceptions
     - none

Hold has a smaller uncertainty than setup because period jitter does not
apply to a hold check, which compares two paths on the same clock edge. Setup
and hold are timed at the slow corner (WC, SS cells) and at the fast corner
(BC, FF cells), and so are recovery and removal of ``rst_ni`` (see `The
reset tree`_). The macros have a single typical corner, so their timing is
the same at both.

Note that every unit takes the block's port delays at its own ports. These
are not budgets derived from the neighbouring units, so a path between units
can still fail where each unit passes on its own.

Port delays and the clock tree
------------------------------

A port delay stands for a register of a neighbouring unit, whose clock comes
through a tree as long as the unit's own. Until the clock tree is built the
delays count from the ideal edge at ``clk_i``, as in synthesis. After it,
``syn/pnr_ports.tcl`` finds the register clock pin whose latency at the slow
corner is the median of the unit's register clock pins, and states every port
delay again with that pin as its reference (``set_input_delay
-reference_pin``). The 900 ps and 100 ps are kept. An input then changes
900 ps (at the latest) after the clock reaches that pin, and an output must
be valid 900 ps before the clock reaches it one period later, at each corner
and for early and late arrivals alike. A register whose clock comes earlier
than the reference has less time from an input, and one whose clock comes
later has less time to an output.

A latency on a virtual clock would have served at one corner only, because
it is one figure for both, while the tree takes little more than half as long
at the fast corner as at the slow one (491 ps against 826 ps at the reference
pin of the routed large tag pipeline). A slow-corner figure would ask for hold
buffers of about that difference on every output at the fast corner, and a
fast-corner figure for the same on every input at the slow corner.

The flow repairs setup and hold straight after building the tree, before any
hook can change the constraints, so ``syn/config.mk`` sets
``SKIP_CTS_REPAIR_TIMING`` and ``syn/pnr_cts.tcl`` (``POST_CTS_TCL``) runs
``syn/pnr_ports.tcl``, the flow's own repair and the second hold pass of
``syn/pnr_hold.tcl`` in that order. Each later step reads the reference pin
from the SDC that the step before it wrote (``4_cts.sdc`` to
``6_final.sdc``). The checks of the routed design fail if a port delay in
``6_final.sdc`` has no reference pin, and they write the worst input and
output paths of each corner in full to ``rl_ports.rpt``. The log of the
clock-tree step (``4_1_cts.log``) names the reference pin and the range of
latencies, for example::

   ports: 182 port delays count from remaining_q[8]$_DFFE_PN0P_/CLK, 220.3 ps at the slow corner (median of 465 clock pins, 109.6 ps to 225.0 ps)

The reset tree
--------------

``rst_ni`` is released synchronously to ``clk_i`` (see the interface
specification, Reset and initialization), so its release is timed like any
other input, with the same port delays. Every register with a reset in the
unit netlists is a ``DFFASRHQNx1``, whose slow and fast Liberty files have recovery and removal
arcs from ``CLK`` to ``RESETN`` and ``SETN``. Recovery is checked against the
next rising edge, as setup is, and removal against the same edge, as hold is.
The pin that a register does not use is driven by a tie cell and has no
check.

The flow buffers the reset net as it does any net of high fan-out. Global
placement puts a buffer on the ``rst_ni`` port, and ``repair_design`` then
builds a tree of buffers behind it to meet the slew and load limits of the
register pins. The repair of setup and hold after the clock tree
(``syn/pnr_cts.tcl``) treats recovery and removal as it treats setup and
hold. In the small tag pipeline it raised the worst recovery slack at WC from
275.2 ps to 520.2 ps. The log of the clock-tree step (``4_1_cts.log``) gives
the worst recovery and removal slack at each corner before and after that
repair, in a table with two ``asynchronous`` rows (removal first, then
recovery).

Note that the input delays of ``rst_ni`` count from the reference pin once
the clock tree is built (see `Port delays and the clock tree`_), so the reset
leaves its port 900 ps (at the latest) and 100 ps (at the earliest) after the
clock reaches a register of median latency. Recovery then has the rest of the
period for the tree, less the recovery time and the setup uncertainty.
Removal is the tighter check. It needs the earliest release to reach each
register after that register's own clock, plus the removal time and the hold
uncertainty, so a register whose clock comes late in the tree is the one at
risk, and the reset tree itself pads removal.

The checks of the routed design record the number of timed register pins and
the worst recovery and removal slack at each corner, and write those four
paths in full to ``rl_reset.rpt``. They fail if a register's set or clear pin
is neither timed nor tied off.

Running the layout
------------------

Run every unit in ``syn/pnr_units.txt`` with::

   make pnr BUILD_DIR=build

or a subset by a regular expression on the ``unit build`` pair::

   make pnr BUILD_DIR=build PNR_ONLY='^rl_regs small$'

The units run one after another, each with ``PNR_CORES`` cores (3 by
default). Separate ``make pnr`` calls with different ``PNR_ONLY`` patterns
can run side by side, because each unit has its own folder.

A row of ``syn/pnr_units.txt`` gives the unit's top module, its build, the
core utilization in percent (40 if left out) and the ``rl_pkg``
configuration (the build's own if left out). The comment after the row gives
the unit's last result. The target prints its progress and a table of one
line per unit, and appends the table to ``build/pnr/summary.txt``.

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
     - ``flow/reports/asap7/UNIT/BUILD/rl_check.rpt``, ``rl_ports.rpt``,
       ``rl_reset.rpt``, ``check.log``
     - a figure is missing, a port delay of ``6_final.sdc`` has no
       reference pin, a signal net of two or more pins has no wire, the
       router's DRC report is missing, holds a line that is not part of a
       violation or lists a violation, a register's set or clear pin is
       neither timed nor tied off, or setup, hold, recovery or removal slack
       is negative at either corner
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
   * - ``recovery_WC``, ``removal_WC``, ``recovery_BC``, ``removal_BC``
     - worst slack in ps at the register set and clear pins at each corner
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
* negative setup, hold, recovery or removal slack at either corner,
* an equivalence result other than ``proved``.

To judge the reports of earlier runs again without running anything, use::

   make pnr-report BUILD_DIR=build

To run only the equivalence proof of a unit that is already laid out, for
example after a proof ran out of time or after a change of assertions only,
keep the unit's ``result.txt`` and use::

   make pnr BUILD_DIR=build PNR_ONLY='^rl_home small$' PNR_WALL=3600 \
     PNR_ARGS=--prove-only

The flow settings
-----------------

``syn/config.mk`` lays out the whole build by default (``RL_UNIT`` unset),
and ``make pnr`` sets ``RL_UNIT``, ``RL_BUILD``, ``RL_SYNTH`` and
``RL_MACROS`` for each unit. A unit's macros are the ones that its
synthesized netlist instantiates. A unit die is sized by
``CORE_UTILIZATION``, 40 % unless the unit's row gives another figure. Pins
may take every track (``PLACE_PINS_ARGS``), because the 256-bit channels give
``rl_mesh_port`` 2,306 pins, more than a die of its cell area has positions
for at every second track.

Macros are placed by the flow's macro placer with a halo of 2 um
(``MACRO_PLACE_HALO``). The platform's default power grid gives every macro
a grid of its own, which connects the macro's M4 power pins to the M5 straps
that cross it. The macro placer puts the pins of each macro on M4 tracks.
After it, ``syn/pnr_macros.tcl`` (``POST_MACRO_PLACE_TCL``) moves each macro
sideways by less than 0.15 um, so that the router can reach its pins (see
`Pin access of the macros`_).

Hold is repaired with a margin of 20 ps (``HOLD_SLACK_MARGIN``), because the
routed wires took up to 4 ps of hold slack back at the fast corner. Setup is
repaired with a margin of 20 ps as well (``SETUP_SLACK_MARGIN``), and the
second hold pass below keeps that margin, because the hold buffers on input
paths take setup slack at the slow corner. The first layout of the small data
array ended 0.24 ps short of setup on such a path without it (see `The large
tag pipeline`_). The margin changes only how far the repair aims, not the
constraints or the checks. The flow's hold repair after the clock tree stops
when it has added buffers for 20 % of the cells, which left hundreds of
endpoints failing, so
``syn/pnr_hold.tcl`` runs it again with room for 60 %. Both passes run from
``syn/pnr_cts.tcl`` after the port delays have been moved onto the clock tree
(see `Port delays and the clock tree`_), and both pad removal at the reset
pins as they pad hold.
Most hold buffers pad short paths between registers on one clock leaf at the
fast corner.

Pin access of the macros
------------------------

Every macro of the platform has its signal pins on M4 along one side edge.
Each pin is 24 nm wide, and the macro's M4 power rails begin 24 nm inside the
edge, which is exactly the M4 spacing. The router reaches a pin in one of two
ways, and each needs the macro at a particular offset from the tracks:

* An M4 wire from outside ends on an M3 track. If the outer edge of the pins
  lies between two M3 tracks, the wire stops a few nm short of the pin. This
  was the cause of some 300 violations at one ``fakeregfile_128x64`` in an
  earlier layout of the small ``rl_binv_buf``.
* A via from an M5 track lands on M4 23 nm to either side of the track, so
  the landing is wider than the pin. Unless the M5 track lies 3 nm to 19 nm
  outside the outer edge of the pins, the landing comes within spacing of the
  power rails beside the pins. The router takes this way where the space in
  front of the pins is crowded.

The M3 pitch is 36 nm and the M5 pitch 48 nm, so for pins that face left only
one position in 144 nm meets both conditions, and for pins that face right
two do. ``syn/pnr_macros.tcl`` moves each macro to the nearest such position
and fails if a macro has none within reach.

The large ``rl_binv_buf`` had failed twice in earlier runs with 1,197 and
more router violations, although its pin edges lay on M3 tracks. Its first
run here (commit d28f082), with the M3 alignment only, left 319 violations,
all at one of its eight ``fakeregfile_128x64`` macros. That macro faced
left, between two other macros, with its pin edge 9 nm past an M5 track, and
the router had placed M5 vias on nearly every one of its pins. The seven
other macros lay at clean positions by chance and had no violation. The
small ``rl_binv_buf`` on the same settings (commit d647d65) left 294
violations in the same way, all at one left-facing macro whose edge was 9 nm
past an M5 track. With both alignments (commit c080a99) both builds routed
with no violation. The clock, the utilization, the halo and the macros'
orientation were left as they were, and the RTL was not changed.

Results
-------

The units whose RTL did not change in the release were laid out with ``make
pnr`` on commit 1feca6b, whose RTL is that of commit 7b85306, with the release
of ``rst_ni`` timed (see `The reset tree`_), the port delays counted from the
clock tree (see `Port delays and the clock tree`_) and the setup margin (see
`The flow settings`_). The tag pipeline, filter and data array ran at their
layout configuration. The units ran two at a time with ``PNR_CORES=3``, the
tag pipelines and filters one after another, on a shared machine. ``make
pnr-report`` judged all 10 as passing. The tag pipeline and the filter were
laid out again on this tree (see `Units laid out on this tree`_).

Slack is in ps, area in um2 and run time in minutes for all steps of the
unit. The cell counts are those of the synthesized netlist and of the routed
design, which adds the clock tree, the reset tree, hold buffers and repair.
Every net of these units is routed, the router left no DRC violation, no
setup, hold, recovery or removal slack is negative at either corner, and each
routed netlist was proved equal to the unit's RTL, with the macros compared
at their pins.

.. list-table:: Unit layouts, measured by ``make pnr``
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
     - 3,984
     - 5,070
     - 14
     - 2,041.2
     - 764.9
     - 60.0
     - 1,016.1
     - 20.1
     - 0
     - proved
     - 1.3
   * - ``rl_mem_if``
     - small
     - 18,587
     - 24,454
     - 12
     - 4,483.7
     - 621.1
     - 46.5
     - 879.9
     - 20.5
     - 0
     - proved
     - 2.3
   * - ``rl_migrate``
     - small
     - 24,666
     - 34,299
     - 9
     - 6,824.1
     - 408.0
     - 66.3
     - 788.0
     - 20.0
     - 0
     - proved
     - 1.5
   * - ``rl_data_array``
     - small
     - 59,734
     - 99,005
     - 144
     - 113,624.9
     - 525.7
     - 21.6
     - 1,271.3
     - 19.3
     - 0
     - proved
     - 3.9
   * - ``rl_snoop_filter``
     - small
     - 71,077
     - 98,361
     - 28
     - 18,732.2
     - 164.7
     - 62.6
     - 670.8
     - 19.2
     - 0
     - proved
     - 5.0
   * - ``rl_tag_pipe``
     - small
     - 180,240
     - 254,947
     - 196
     - 147,410.1
     - 440.0
     - 20.8
     - 820.3
     - 16.4
     - 0
     - proved
     - 9.5
   * - ``rl_profile``
     - large
     - 4,509
     - 5,561
     - 10
     - 3,028.9
     - 747.1
     - 55.6
     - 1,023.4
     - 21.1
     - 0
     - proved
     - 0.8
   * - ``rl_migrate``
     - large
     - 24,847
     - 34,656
     - 9
     - 6,847.8
     - 457.9
     - 45.8
     - 807.2
     - 19.8
     - 0
     - proved
     - 2.2
   * - ``rl_snoop_filter``
     - large
     - 83,797
     - 120,716
     - 40
     - 24,791.1
     - 139.9
     - 53.6
     - 651.0
     - 19.7
     - 0
     - proved
     - 3.8
   * - ``rl_tag_pipe``
     - large
     - 212,826
     - 279,645
     - 208
     - 154,754.0
     - 528.9
     - 17.6
     - 882.7
     - 14.0
     - 0
     - proved
     - 9.8

The second table gives the release of ``rst_ni``. A register pin is a set or
clear pin that ``rst_ni`` reaches, and the pins that are tied off are left
out. The buffers and the reset delay are those of the worst recovery path at
WC in ``rl_reset.rpt``, from the ``rst_ni`` port to the register pin, port
buffer included.

.. list-table:: Reset release, measured by ``make pnr``
   :header-rows: 1

   * - Unit
     - Build
     - Register pins
     - Buffers, WC path
     - Reset delay, WC
     - Recovery WC
     - Removal WC
     - Recovery BC
     - Removal BC
   * - ``rl_profile``
     - small
     - 449
     - 4
     - 324.1
     - 1,727.8
     - 68.9
     - 1,887.2
     - 77.1
   * - ``rl_mem_if``
     - small
     - 1,903
     - 6
     - 517.8
     - 1,530.6
     - 125.9
     - 1,795.8
     - 98.2
   * - ``rl_migrate``
     - small
     - 5,455
     - 9
     - 767.8
     - 1,279.2
     - 157.6
     - 1,664.0
     - 118.5
   * - ``rl_data_array``
     - small
     - 76
     - 3
     - 202.3
     - 1,811.0
     - 92.9
     - 1,920.7
     - 74.5
   * - ``rl_snoop_filter``
     - small
     - 1,426
     - 12
     - 790.2
     - 1,210.5
     - 151.7
     - 1,643.7
     - 111.9
   * - ``rl_tag_pipe``
     - small
     - 4,594
     - 37
     - 1,445.4
     - 580.3
     - 236.5
     - 1,333.4
     - 150.1
   * - ``rl_profile``
     - large
     - 551
     - 3
     - 213.1
     - 1,808.3
     - 55.6
     - 1,918.7
     - 68.1
   * - ``rl_migrate``
     - large
     - 5,457
     - 8
     - 632.1
     - 1,418.2
     - 155.8
     - 1,738.5
     - 113.5
   * - ``rl_snoop_filter``
     - large
     - 3,346
     - 18
     - 1,039.1
     - 1,014.4
     - 159.2
     - 1,550.3
     - 113.6
   * - ``rl_tag_pipe``
     - large
     - 8,232
     - 34
     - 1,274.8
     - 750.5
     - 176.1
     - 1,354.5
     - 114.0

Recovery is met with at least 580.3 ps to spare, and removal with at least
55.6 ps. The reset tree is shallow in the smaller units, but in the tag
pipelines the worst path runs through a chain of 34 (large) and 37 (small)
buffers, 1.27 ns and 1.45 ns long at WC, because ``repair_design`` buffers
the long wires of the net one after another for slew rather than building a
balanced tree. Removal is met even at registers whose clock comes late,
because the tree delays the earliest release. No unit's worst setup path is
a reset path, since each setup figure at WC is below its recovery figure.

The same units had been laid out on commit 8a3680a, with the same RTL and the
reset untimed. Against those runs the worst setup slack at WC moved by
-116.8 ps (small ``rl_profile``, whose worst path runs from the input
``prof_interval_i`` to ``remaining_q``) to +40.5 ps (small
``rl_data_array``), and the routed cells by -1.6 % to +5.3 %. The run times
are shorter, because the machine was less loaded.

The tag pipeline contains the filter and the data array, so these two also
pass inside it. They were laid out alone as well, to see their own figures.

Units laid out on this tree
---------------------------

The units whose RTL changed after their last layout (``rl_home``,
``rl_binv_buf``, and ``rl_tag_pipe`` and ``rl_snoop_filter`` with the new field
of the pass and the decode's turn-back) were laid out on both builds with
``make pnr`` on commit f83cd31. Its synthesized RTL is that of this tree,
whose later RTL changes are in simulation-only assertions. The flow and
settings are those of the units above, the tag pipeline and filter at their
layout configuration. The units ran two or three at a time with
``PNR_CORES=2``, beside a CI run and synthesis, on a machine whose load
average stood between 14 and 72 on 8 cores, so the run times are long.
``make pnr-report`` judged all eight as passing. Every net is routed, the
router left no DRC violation, no setup, hold, recovery or removal slack is
negative at either corner, and each routed netlist was proved equal to the
unit's RTL. The small ``rl_home``, which missed setup by 114.0 ps at WC on
commit 565417d, now meets it with 211.8 ps, since the restructured issue
arbiter takes the urgent terms, the trackers' fresh flags and the data-out
credits off its pick.

.. list-table:: Units laid out on commit f83cd31, measured by ``make pnr``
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
     - Recovery WC
     - Removal WC
     - Recovery BC
     - Removal BC
     - Minutes
   * - ``rl_binv_buf``
     - small
     - 50,669
     - 57,913
     - 8
     - 9,656.3
     - 337.5
     - 32.3
     - 752.8
     - 20.2
     - 1,457.3
     - 177.3
     - 1,756.2
     - 122.9
     - 24.1
   * - ``rl_home``
     - small
     - 141,224
     - 171,947
     - 16
     - 25,426.9
     - 211.8
     - 49.2
     - 673.8
     - 19.6
     - 698.4
     - 228.6
     - 1,403.3
     - 156.7
     - 61.4
   * - ``rl_snoop_filter``
     - small
     - 70,915
     - 94,552
     - 28
     - 18,684.9
     - 155.2
     - 53.4
     - 671.5
     - 19.6
     - 1,219.5
     - 156.2
     - 1,653.6
     - 114.1
     - 8.0
   * - ``rl_tag_pipe``
     - small
     - 179,960
     - 251,013
     - 196
     - 147,057.1
     - 471.3
     - 23.7
     - 818.0
     - 16.4
     - 893.4
     - 204.5
     - 1,482.7
     - 126.2
     - 17.3
   * - ``rl_binv_buf``
     - large
     - 66,751
     - 77,214
     - 8
     - 12,609.3
     - 381.6
     - 48.9
     - 777.6
     - 20.1
     - 1,065.7
     - 96.0
     - 1,572.0
     - 91.4
     - 34.3
   * - ``rl_home``
     - large
     - 159,352
     - 191,352
     - 16
     - 27,712.0
     - 265.6
     - 44.4
     - 682.4
     - 19.9
     - 749.4
     - 250.3
     - 1,390.4
     - 176.1
     - 50.9
   * - ``rl_snoop_filter``
     - large
     - 84,003
     - 110,404
     - 40
     - 24,824.8
     - 147.5
     - 40.8
     - 656.3
     - 18.7
     - 1,206.1
     - 83.5
     - 1,592.3
     - 90.5
     - 15.5
   * - ``rl_tag_pipe``
     - large
     - 206,196
     - 270,653
     - 208
     - 154,292.2
     - 464.4
     - 21.9
     - 846.4
     - 16.6
     - 879.5
     - 277.6
     - 1,478.5
     - 162.3
     - 20.5

The number of timed reset pins was 2,199 and 6,039 (``rl_binv_buf``, small
and large), 15,392 and 16,216 (``rl_home``), 1,426 and 3,346
(``rl_snoop_filter``) and 4,599 and 8,236 (``rl_tag_pipe``). These rows
replace those of the same units in the tables above and below.

Units changed in this release
-----------------------------

``rl_mesh_port``, ``rl_regs``, ``rl_binv_buf`` and ``rl_home`` were laid out
with the same flow and settings as the units above. ``rl_mesh_port`` and
``rl_regs`` ran on commit 90fa3c1 and ``rl_binv_buf`` and ``rl_home`` on
commit 565417d. The RTL of ``rl_mesh_port`` and ``rl_regs`` is that of this
tree. ``rl_binv_buf`` and ``rl_home`` changed later and were laid out again
(see `Units laid out on this tree`_), so their rows below are history. Every
net is routed, the router left no DRC violation, and each routed netlist was
proved equal to its RTL. Every figure passed except the setup slack of the
small ``rl_home`` at WC, which missed by 114.0 ps on a path from a tracker's
``request`` register through the issue arbiter to the output ``op_o``, whose
900 ps output delay leaves the unit about 2.1 ns. Its earlier layout on commit
08b51a8, with the arbiter's fresh term still decoded from the phase, missed by
134.7 ps.

.. list-table:: Units changed in this release, measured by ``make pnr``
   :header-rows: 1

   * - Unit
     - Build
     - Cells, synthesized
     - Cells, routed
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Recovery WC
     - Removal WC
     - Recovery BC
     - Removal BC
     - Minutes
   * - ``rl_mesh_port``
     - small
     - 4,461
     - 7,133
     - 930.2
     - 62.6
     - 1,036.8
     - 19.7
     - 1,797.2
     - 125.8
     - 1,919.1
     - 98.8
     - 1.7
   * - ``rl_regs``
     - small
     - 12,577
     - 14,758
     - 989.6
     - 62.0
     - 1,064.8
     - 20.0
     - 1,414.1
     - 147.9
     - 1,740.6
     - 115.8
     - 2.3
   * - ``rl_regs``
     - large
     - 17,522
     - 20,292
     - 1,032.7
     - 53.1
     - 1,083.2
     - 20.0
     - 1,275.7
     - 141.7
     - 1,662.9
     - 109.0
     - 2.7
   * - ``rl_binv_buf``
     - small
     - 35,835
     - 40,390
     - 368.0
     - 42.2
     - 764.4
     - 19.8
     - 1,655.3
     - 93.4
     - 1,851.8
     - 91.5
     - 4.6
   * - ``rl_binv_buf``
     - large
     - 53,090
     - 61,000
     - 436.9
     - 63.4
     - 795.6
     - 19.7
     - 964.8
     - 203.0
     - 1,514.1
     - 144.3
     - 7.3
   * - ``rl_home``
     - small
     - 134,768
     - 170,458
     - -114.0
     - 38.9
     - 461.0
     - 19.4
     - 623.3
     - 412.3
     - 1,350.4
     - 213.3
     - 29.5
   * - ``rl_home``
     - large
     - 150,458
     - 181,909
     - 34.9
     - 29.9
     - 550.2
     - 19.8
     - 640.0
     - 201.9
     - 1,343.8
     - 146.8
     - 41.8

The number of timed reset pins was 1,021 (``rl_mesh_port``), 2,212 and 3,272
(``rl_regs``, small and large), 2,119 and 5,959 (``rl_binv_buf``) and 12,771
and 13,595 (``rl_home``).

Units laid out before the reset was timed
-----------------------------------------

``rl_home``, ``rl_mesh_port``, ``rl_binv_buf`` and ``rl_regs`` were laid out
before their changes in this release, as below. The table above replaces
these figures. Those layouts ran with ``make pnr`` on commit 8a3680a, before the release
of ``rst_ni`` was timed, so they have no recovery or removal figures. They
ran two at a time, ``rl_home`` and the large ``rl_regs`` with
``PNR_CORES=3`` and the others with ``PNR_CORES=1``, on a shared machine
whose load average stood between 6 and 32 on 8 cores.

.. list-table:: Unit layouts on commit 8a3680a, measured by ``make pnr``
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
   * - ``rl_mesh_port``
     - small
     - 4,470
     - 7,133
     - 0
     - 964.1
     - 978.3
     - 61.8
     - 1,057.7
     - 19.6
     - 0
     - proved
     - 1.8
   * - ``rl_regs``
     - small
     - 13,044
     - 15,085
     - 0
     - 2,298.9
     - 1,035.6
     - 58.4
     - 1,087.2
     - 19.9
     - 0
     - proved
     - 4.9
   * - ``rl_binv_buf``
     - small
     - 35,835
     - 41,112
     - 8
     - 7,789.8
     - 399.4
     - 30.9
     - 786.9
     - 19.9
     - 0
     - proved
     - 5.1
   * - ``rl_home``
     - small
     - 76,769
     - 93,173
     - 16
     - 15,461.1
     - 165.8
     - 51.9
     - 650.0
     - 19.3
     - 0
     - proved
     - 9.6
   * - ``rl_regs``
     - large
     - 18,385
     - 21,212
     - 0
     - 3,191.2
     - 1,007.8
     - 57.0
     - 1,074.3
     - 18.5
     - 0
     - proved
     - 5.1
   * - ``rl_binv_buf``
     - large
     - 53,090
     - 60,806
     - 8
     - 10,726.1
     - 458.1
     - 42.5
     - 808.3
     - 19.9
     - 0
     - proved
     - 6.3
   * - ``rl_home``
     - large
     - 93,699
     - 110,832
     - 16
     - 17,438.2
     - 131.1
     - 49.9
     - 636.0
     - 19.8
     - 0
     - proved
     - 7.1

These rows were an early check of the port delays from the clock tree on
the release RTL. Since then ``rl_home`` has a new issue arbiter and
``rl_mesh_port`` has lost the data-out gap rule for a pending second beat.
The small ``rl_home`` was laid out once on commit 08b51a8 with ``make pnr
PNR_CORES=2``: 133,613 cells synthesized and 168,082 routed, every net
routed, no DRC violation, and the routed netlist proved equal to the RTL, but
setup misses at WC by 134.7 ps (hold 44.0 ps at WC and 18.7 ps at BC, setup
412.7 ps at BC), in 23.4 minutes on a loaded machine. The large ``rl_home``
and ``rl_mesh_port`` were not laid out again.

The large tag pipeline
----------------------

The large build's ``rl_tag_pipe`` at ``RlCfgLayoutLarge`` missed setup at the
slow corner in three attempts whose port delays counted from the clock at
``clk_i``. The fourth, with the port delays counted from the clock tree (see
`Port delays and the clock tree`_), met every target, and so did the fifth,
with the release of ``rst_ni`` timed as well.

.. list-table::
   :header-rows: 1

   * - Attempt
     - Utilization
     - Clock tree latency, WC
     - Result
   * - 1 (commit 35e9bb6, no setup margin)
     - 40 %
     - 620 ps to 970 ps, 24 levels, 38,183 sinks
     - every net routed, no DRC violation, 372,433 routed cells and 208
       macros in 162,822 um2; setup -110.7 ps at WC (total -675.7 ps) and
       854.0 ps at BC, hold 11.8 ps at WC and 15.1 ps at BC; not proved
   * - 2 (a commit that is not in the history, whose tag pipeline RTL and
       ``rl_pkg`` are those of 35e9bb6, setup margin 20 ps)
     - 30 %
     - 640 ps to 1,073 ps, 27 levels
     - stopped after the clock tree with setup -349.1 ps at WC on 707
       endpoints, worse than attempt 1 at that stage (-99.7 ps on 208)
   * - 3 (commit a060bed, setup margin 20 ps)
     - 40 %
     - up to 960 ps, 2,567 clock buffers
     - every net routed, no DRC violation, 382,188 routed cells and 208
       macros in 163,555 um2; setup -85.5 ps at WC and 853.2 ps at BC, hold
       6.6 ps at WC and 16.2 ps at BC; routed netlist proved equal to the RTL
       (33.4 minutes on 4 cores)
   * - 4 (commit 8a3680a, setup margin 20 ps, port delays from the tree)
     - 40 %
     - 622 ps to 970 ps, 2,567 clock buffers, 38,183 sinks
     - every net routed, no DRC violation, 282,797 routed cells and 208
       macros in 155,100 um2; setup 522.3 ps at WC and 864.2 ps at BC, hold
       23.3 ps at WC and 16.5 ps at BC; routed netlist proved equal to the
       RTL (21.1 minutes on 3 cores, all steps)
   * - 5 (commit 1feca6b, as 4 with the reset timed)
     - 40 %
     - see `Results`_
     - every net routed, no DRC violation, 279,645 routed cells and 208
       macros in 154,754 um2; setup 528.9 ps at WC and 882.7 ps at BC, hold
       17.6 ps at WC and 14.0 ps at BC, recovery 750.5 ps at WC and 1,354.5
       ps at BC, removal 176.1 ps at WC and 114.0 ps at BC; routed netlist
       proved equal to the RTL (9.8 minutes on 3 cores, all steps)

The failing paths of attempt 1 run from registers of the data array and the
LLC level to the output ports (``unbook_o``, ``err_data_o``,
``mig_line_o``). The output delay of 900 ps was measured from the clock at
``clk_i``, while the launching registers see up to 970 ps of the unit's own
clock tree, so these paths had about 1.1 ns left for their logic and wires.
The small tag pipeline, with 460 ps to 770 ps of latency, met setup with
48.2 ps to spare. Attempt 1's detailed routing finished, but the disk filled
while the routed database was written, so the flow was run again from its
global routing database with the same settings and finished there. Its hold
repair added about 78,000 buffers after the clock tree, and its worst hold
endpoints were the data array's write-queue registers behind input ports.

The failing path of attempt 3 runs the other way, from the input port
``lbuf_rd_data_i`` through a chain of buffers into the data input of a data
array macro. Its 900 ps input delay was also measured from the clock at
``clk_i``, while the macro's clock arrives about 600 ps later through the
unit's tree, so hold repair lengthened the path until it missed setup.
Attempts 1 and 3 failed on the two sides of one cause, port delays that took
no account of the unit's own clock latency.

In attempt 4 the port delays count from the clock pin of a map register of
the address translation, whose latency at the slow corner was 948.2 ps after
the clock tree (the median of 38,119 register clock pins), and 783.3 ps to
826.1 ps at WC and 464.3 ps to 491.0 ps at BC in the routed design. The
repair after the clock tree added 15,832 hold buffers and the repair after
global routing 11,694, far fewer than attempt 1. The worst setup path at WC
runs from a P4 register to ``unbook_o``, one of the outputs that failed in
attempt 1, with 522.3 ps to spare, and the worst path from an input port
(``owner_query_chunk_i``, through to ``owner_query_row_o``) has 585.4 ps.

The first layout of the small ``rl_data_array`` (commit 35e9bb6, no setup
margin) was routed with no DRC violation and proved equal, but ended 0.24 ps
short of setup at WC on a path from ``wr_set_i`` through 8 hold buffers into
the write queue. The second, with the setup margin (commit 99ec6e9), passed
with 34.1 ps, and the third, with the port delays from the tree (commit
8a3680a), passed with 485.2 ps.

What was not run
----------------

* The glue logic of ``rl_llc_top`` between the units is not laid out.
* The RTL of ``rl_mesh_port`` takes only ``ReqQueueDepth`` from the
  configuration and that of ``rl_mem_if`` only ``NumTrackers`` and
  ``WbEntries``, which both builds share, so these two units are laid out for
  the small build only.
* The GDS of each unit is written by the flow with empty macros, and no DRC
  beyond the router's own has been run on it.
* The routed netlist of the large tag pipeline's first attempt was not
  proved. Those of the third and fourth were.
* Every unit takes the block's port delays at its own ports rather than
  budgets from its neighbours, so a path between units is timed only by
  ``make synth``. Counting them from a register of median latency assumes
  that the neighbours' registers see about the same clock latency.
* The units other than ``rl_home``, ``rl_binv_buf``, ``rl_tag_pipe`` and
  ``rl_snoop_filter`` were laid out on earlier commits whose RTL of those
  units is that of this tree. The data array, laid out alone on commit
  1feca6b, is also inside the tag pipeline laid out on this tree.
* The synthesis of every unit in ``make pnr`` on commit 1feca6b read the
  constraints without a constraint warning, and its ``reset.rpt`` gave 1,897.8
  ps to 2,055.8 ps of recovery slack from ``rst_ni`` at the slow corner.
  ``make synth`` of the whole block timed the reset on commit f83cd31, whose
  synthesized RTL is that of this tree (see Synthesis).
* The reset tree is the one that ``repair_design`` builds for slew and load.
  No balanced tree was tried, so the long chains of the tag pipelines are
  left as they are while recovery is met.
* Each unit's reset is timed from its own ``rst_ni`` port. The reset tree of
  the whole block, from one port to every register, is not laid out.
