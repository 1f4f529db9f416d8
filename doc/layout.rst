Layout
======

The slice is laid out unit by unit, because either build is far past the
40,000 cells at which a block is split (see `Synthesis <synthesis.rst>`_,
Results). Each unit is synthesized alone with a configuration of ``rl_pkg``
and with ``RL_MACROS`` defined, so its RAM wrappers pick ASAP7 fakeram and
fakeregfile macros by the same rule as in the whole build. The netlist is then
placed and routed by the stock OpenROAD-flow-scripts flow from one config
(``syn/config.mk``) and one set of constraints (``syn/rl_llc.sdc``), and the
routed netlist is proved equal to the unit's RTL with the same configuration.

Every unit except the tag pipeline and its two array levels is laid out at
its build's full size (``RlCfgSmall`` or ``RlCfgLarge``). The timing of the
whole block at full size is the one that ``make synth`` reports.

Layout configurations
---------------------

The tag pipeline (``rl_tag_pipe``) and its levels ``rl_snoop_filter`` and
``rl_data_array`` are mostly array. At full size the small build's tag
pipeline alone holds 462 macros. To keep macro placement and routing short,
these three units are laid out at a layout configuration of their build,
``RlCfgLayoutSmall`` or ``RlCfgLayoutLarge``, which has 256 sets in the LLC
and in the filter and every other field equal to the build's. The tag pipeline
is laid out whole, with the address translation, replacement, decode and all
its levels.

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
  ``RlCfgLayoutSmall`` these four arrays take 7,936 bits of registers.
* The large build's data banks take ``fakeram_256x64`` instead of
  ``fakeram7_2048x39``. Every macro kind of the platform has the same timing
  in its Liberty file (218 ps from clock to output, 50 ps of setup), so the
  change moves only the wires around the macros.

The data array uses no field that differs between the two layout
configurations, so its RTL is the same in both. It is still laid out on a row
of each build.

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
at the fast corner as at the slow one. A slow-corner figure would ask for hold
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
latencies in a line of this form::

   ports: COUNT port delays count from PIN, LATENCY ps at the slow corner (median of PINS clock pins, MIN ps to MAX ps)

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
hold. The log of the clock-tree step (``4_1_cts.log``) gives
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

``repair_design`` buffers the long wires of the reset net one after another
for slew rather than building a balanced tree, so in the larger units the
worst recovery path runs through a long chain of buffers. The chain delays
the earliest release as well, which is why removal is met at registers whose
clock comes late.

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
default), and the whole list takes about one and a half hours on a machine
with 8 cores. Separate ``make pnr`` calls with different ``PNR_ONLY`` patterns
can run side by side, because each unit has its own folder. Note that a unit
keeps every database of its flow, about 9 GB for a tag pipeline and about
50 GB for the whole list, so leave that much free disk space. A flow step
that runs out of space fails the unit.

A row of ``syn/pnr_units.txt`` gives the unit's top module, its build, the
core utilization in percent (40 if left out) and the ``rl_pkg``
configuration (the build's own if left out). The comment after the row gives
the unit's current record as listed in `Results`_. The target prints its progress and a table of one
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
``rl_mesh_port`` more than 2,000 pins, more than a die of its cell area has
positions for at every second track.

The small build's tag pipeline is laid out at 38 %. At 40 % the global router
found no route past two filter macros at the die edge. At 30 %, 33 % and
35 % the routing finished, but the data array's paths from a macro through
one gate to its read-hold registers ended 26.4, 28.4 and 6.7 ps short of hold
at the slow corner. The macros have a single timing corner, so at the slow
corner their output comes no later while the clock tree to the registers
grows slower. In the 35 % run the hold repair after global routing ended
with 14.1 ps on them, short of its 20 ps margin, and detailed routing took
the rest.

Macros are placed by the flow's macro placer with a halo of 2 um
(``MACRO_PLACE_HALO``). The platform's default power grid gives every macro
a grid of its own, which connects the macro's M4 power pins to the M5 straps
that cross it. The macro placer puts the pins of each macro on M4 tracks.
After it, ``syn/pnr_macros.tcl`` (``POST_MACRO_PLACE_TCL``) moves each macro
sideways by less than 0.15 um, so that the router can reach its pins (see
`Pin access of the macros`_).

Hold is repaired with a margin of 20 ps (``HOLD_SLACK_MARGIN``), because the
routed wires take back some of the hold slack that the repair gave at the
fast corner. Setup is repaired with a margin of 20 ps as well
(``SETUP_SLACK_MARGIN``), and the second hold pass below keeps that margin,
because the hold buffers on input paths take setup slack at the slow corner.
Without the margin the small ``rl_data_array`` ended 0.24 ps short of setup
at WC on such a path (``make pnr`` on commit 35e9bb6). The margin changes only
how far the repair aims, not the constraints or the checks.

The flow's hold repair after the clock tree stops when it has added buffers
for 20 % of the cells, which can leave hundreds of endpoints failing, so
``syn/pnr_hold.tcl`` runs it again with room for 60 %. Both passes run from
``syn/pnr_cts.tcl`` after the port delays have been moved onto the clock tree
(see `Port delays and the clock tree`_), and both pad removal at the reset
pins as they pad hold. Most hold buffers pad short paths between registers on
one clock leaf at the fast corner.

Pin access of the macros
------------------------

Every macro of the platform has its signal pins on M4 along one side edge.
Each pin is 24 nm wide, and the macro's M4 power rails begin 24 nm inside the
edge, which is exactly the M4 spacing. The router reaches a pin in one of two
ways, and each needs the macro at a particular offset from the tracks:

* An M4 wire from outside ends on an M3 track. If the outer edge of the pins
  lies between two M3 tracks, the wire stops a few nm short of the pin.
* A via from an M5 track lands on M4 23 nm to either side of the track, so
  the landing is wider than the pin. Unless the M5 track lies 3 nm to 19 nm
  outside the outer edge of the pins, the landing comes within spacing of the
  power rails beside the pins. The router takes this way where the space in
  front of the pins is crowded.

The M3 pitch is 36 nm and the M5 pitch 48 nm, so for pins that face left only
one position in 144 nm meets both conditions, and for pins that face right
two do. ``syn/pnr_macros.tcl`` moves each macro to the nearest such position
and fails if a macro has none within reach.

Results
-------

A unit is signed off when ``make pnr`` and ``make pnr-report`` pass it, that
is when all of the following hold:

* every signal net of two or more pins is routed, and the router's DRC report
  lists no violation,
* setup and hold slack are not negative at WC or at BC,
* recovery and removal slack of the ``rst_ni`` release are not negative at WC
  or at BC, and every set or clear pin of a register is timed or tied off,
* every port delay of ``6_final.sdc`` counts from the reference pin,
* the routed netlist is proved equal to the unit's RTL, with the macros
  compared at their pins.

Every unit of ``syn/pnr_units.txt`` passes in one run of ``make pnr`` (no
options) on a clean clone of commit a31de1d, whose RTL, constraints, flow
settings and synthesis script are those of this tree. The table gives the
record of each unit and build. The tag pipeline, the filter and the data
array are laid out at their layout configuration. Cells are those of the routed design
without fill and tap cells, which includes the clock tree, the reset tree,
the hold buffers and the repair. Slack is given in ps, and the run time in
minutes for all steps of the unit. The run time depends on the machine's
load and on the number of units laid out beside it.

.. list-table:: Unit layouts, measured by ``make pnr``
   :header-rows: 1

   * - Unit
     - Build
     - Cells
     - Setup WC
     - Setup BC
     - Hold WC
     - Hold BC
     - Recovery WC
     - Recovery BC
     - Removal WC
     - Removal BC
     - DRC
     - Equivalence
     - Minutes
   * - ``rl_profile``
     - small
     - 5,091
     - 789.2
     - 985.2
     - 54.5
     - 20.1
     - 1,737.2
     - 1,888.6
     - 62.3
     - 73.2
     - 0
     - proved
     - 1.7
   * - ``rl_mesh_port``
     - small
     - 7,129
     - 864.0
     - 1,003.5
     - 64.8
     - 19.4
     - 1,658.2
     - 1,849.9
     - 112.7
     - 95.1
     - 0
     - proved
     - 1.5
   * - ``rl_regs``
     - small
     - 14,502
     - 1,034.5
     - 1,087.5
     - 61.3
     - 19.3
     - 1,561.2
     - 1,810.6
     - 128.5
     - 104.9
     - 0
     - proved
     - 3.0
   * - ``rl_mem_if``
     - small
     - 24,409
     - 658.2
     - 899.2
     - 38.6
     - 20.3
     - 1,648.5
     - 1,845.2
     - 95.2
     - 90.0
     - 0
     - proved
     - 4.4
   * - ``rl_migrate``
     - small
     - 33,668
     - 521.3
     - 837.7
     - 33.5
     - 19.6
     - 1,046.8
     - 1,552.5
     - 163.6
     - 120.7
     - 0
     - proved
     - 4.9
   * - ``rl_binv_buf``
     - small
     - 59,112
     - 332.1
     - 756.3
     - 39.9
     - 20.1
     - 1,231.0
     - 1,637.9
     - 93.6
     - 94.7
     - 0
     - proved
     - 7.1
   * - ``rl_home``
     - small
     - 170,320
     - 241.7
     - 682.9
     - 51.8
     - 19.4
     - 760.8
     - 1,416.4
     - 220.8
     - 147.6
     - 0
     - proved
     - 25.4
   * - ``rl_data_array``
     - small
     - 104,347
     - 575.4
     - 1,283.4
     - 21.4
     - 19.3
     - 1,828.7
     - 1,933.5
     - 40.7
     - 52.5
     - 0
     - proved
     - 19.9
   * - ``rl_snoop_filter``
     - small
     - 89,646
     - 152.5
     - 676.7
     - 52.7
     - 18.3
     - 1,434.6
     - 1,713.1
     - 73.3
     - 79.7
     - 0
     - proved
     - 8.3
   * - ``rl_tag_pipe``
     - small
     - 256,155
     - 336.3
     - 831.6
     - 9.6
     - 16.4
     - 661.4
     - 1,327.5
     - 106.2
     - 89.0
     - 0
     - proved
     - 14.6
   * - ``rl_profile``
     - large
     - 5,565
     - 786.3
     - 1,017.1
     - 58.1
     - 21.0
     - 1,823.6
     - 1,940.0
     - 133.1
     - 99.6
     - 0
     - proved
     - 1.3
   * - ``rl_mesh_port``
     - large
     - 7,129
     - 864.0
     - 1,003.5
     - 64.8
     - 19.4
     - 1,658.2
     - 1,849.9
     - 112.7
     - 95.1
     - 0
     - proved
     - 1.1
   * - ``rl_regs``
     - large
     - 19,965
     - 991.3
     - 1,062.5
     - 51.9
     - 19.0
     - 1,298.2
     - 1,678.7
     - 106.2
     - 92.7
     - 0
     - proved
     - 1.9
   * - ``rl_mem_if``
     - large
     - 24,409
     - 658.2
     - 899.2
     - 38.6
     - 20.3
     - 1,648.5
     - 1,845.2
     - 95.2
     - 90.0
     - 0
     - proved
     - 2.1
   * - ``rl_migrate``
     - large
     - 34,340
     - 486.0
     - 826.7
     - 46.9
     - 19.8
     - 1,224.6
     - 1,654.1
     - 135.9
     - 111.4
     - 0
     - proved
     - 2.4
   * - ``rl_binv_buf``
     - large
     - 76,390
     - 361.3
     - 770.5
     - 35.5
     - 19.6
     - 933.1
     - 1,504.5
     - 112.2
     - 98.3
     - 0
     - proved
     - 5.0
   * - ``rl_home``
     - large
     - 189,851
     - 182.3
     - 659.5
     - 46.1
     - 20.0
     - 803.9
     - 1,424.8
     - 88.7
     - 85.0
     - 0
     - proved
     - 13.2
   * - ``rl_data_array``
     - large
     - 104,347
     - 575.4
     - 1,283.4
     - 21.4
     - 19.3
     - 1,828.7
     - 1,933.5
     - 40.7
     - 52.5
     - 0
     - proved
     - 7.2
   * - ``rl_snoop_filter``
     - large
     - 108,612
     - 157.8
     - 662.4
     - 38.8
     - 19.4
     - 712.0
     - 1,393.7
     - 93.8
     - 91.8
     - 0
     - proved
     - 6.5
   * - ``rl_tag_pipe``
     - large
     - 281,737
     - 403.2
     - 792.6
     - 21.1
     - 14.3
     - 477.7
     - 1,254.0
     - 492.2
     - 287.8
     - 0
     - proved
     - 14.7

The tag pipeline contains the filter and the data array, so these two pass
inside it as well. They are also laid out alone to give their own figures.

What was not run
----------------

* The glue logic of ``rl_llc_top`` between the units (the line-buffer
  select, the error gather and the observation registers) is not laid out.
  It is timed by ``make synth`` only.
* The GDS of each unit is written by the flow with empty macros, and no DRC
  beyond the router's own has been run on it.
* Every unit takes the block's port delays at its own ports rather than
  budgets from its neighbours, so a path between units is timed only by
  ``make synth``. Counting them from a register of median latency assumes
  that the neighbours' registers see about the same clock latency.
* The reset tree is the one that ``repair_design`` builds for slew and load.
  No balanced tree was tried, so the long chains of buffers are left as they
  are while recovery and removal are met.
* Each unit's reset is timed from its own ``rst_ni`` port. The reset tree of
  the whole block, from one port to every register, is not laid out.
