Synthesis
=========

Each build of the slice is synthesized flat for the ASAP7 platform at its slow
corner (SS, 0.63 V, 100 C, RVT cells) against ``syn/rl_llc.sdc``. The
constraints set one clock ``clk_i`` of 3.0 ns (333 MHz) with 60 ps of
uncertainty, separate minimum and maximum delays on every port (100 ps and
900 ps), and a false path from ``rst_ni``, which is released by a synchronizer
outside the block. Every array of more than 4,096 bits is built from the
platform's fakeram and fakeregfile macros, because the design is read with
``RL_MACROS`` defined and the RAM wrappers then instantiate the macros.

Running synthesis
-----------------

Run both builds with::

   make synth BUILD_DIR=build

or one build with ``make synth-small`` or ``make synth-large``. The step stops
at the first build that fails, so run ``make -k synth BUILD_DIR=build`` to get
the reports of both. ``SYNTH_THREADS`` sets the number of threads (all cores
by default). A build takes two to twelve minutes on a machine with 8 cores,
depending on its load, and needs about 2 GB of memory.

The results are written to ``build/synth/small`` and ``build/synth/large``:

.. list-table::
   :header-rows: 1

   * - File
     - Contents
   * - ``rl_llc_small.v``, ``rl_llc_large.v``
     - flat gate netlist
   * - ``results.rpt``, ``area.rpt``, ``cells.rpt``
     - cell and register counts, area, cell usage
   * - ``macros.rpt``
     - cell count and macro count by kind
   * - ``slack.rpt``, ``paths.rpt``, ``timing.rpt``
     - worst and total negative setup slack, the ten worst endpoints and their
       paths
   * - ``failing.rpt``
     - every endpoint with negative setup slack
   * - ``groups.rpt``, ``groups_full.rpt``
     - the failing endpoints grouped by start and end register, and the worst
       path of each group in full
   * - ``estimate.rpt``
     - the latest paths by the layout estimate
   * - ``synth.log``
     - the log of the run

The synthesis tool gives two setup figures. The layout estimate times the
netlist with a rough placement, wire loads, a clock tree and port buffers. The
static report times it with ideal clocks and wire loads by fan-out, before the
router repairs slew and load, and it names every failing endpoint. The step
fails if either figure is negative, if a constraint cannot be applied, or if a
report is missing. The reports are written in every case, so you can read the
failing paths. The commands and options of the tool are described in
``tools/README.rst``.

Set ``SYNTH_KEEP_UNITS`` to a list of module names to keep those modules as
levels of the netlist. The paths then show the units that they cross.

The synthesis tool is deterministic. The same sources, constraints and
options give the same netlist, byte for byte, at any number of threads, so
``SYNTH_THREADS`` changes only the run time and the target needs no seed.
Any change of the RTL, even far from a path, makes the tool place the gates
in another order, and the slack of unrelated paths can then move by tens of
picoseconds. Compare figures only between runs of the same tree.

Results
-------

Both builds were synthesized whole, twice on the same tree, with ``make
synth-small`` and ``make synth-large`` (the two targets of ``make synth``) at
``SYNTH_THREADS=3``, the two builds side by side. The two runs gave the same
netlists, byte for byte, and the same figures. Neither build meets the clock
in the static report on the final tree.

.. list-table::
   :header-rows: 1

   * - Build
     - Run
     - Cells
     - Registers
     - Area (um2)
     - Macros
     - Slack, layout estimate (ps)
     - Worst slack, static report (ps)
     - Failing endpoints
   * - small
     - 1
     - 337,986
     - 57,087
     - 305,618
     - 521
     - 37
     - -108
     - 62
   * - small
     - 2
     - 337,986
     - 57,087
     - 305,618
     - 521
     - 37
     - -108
     - 62
   * - large
     - 1
     - 446,329
     - 73,265
     - 1,038,112
     - 841
     - 3
     - -53
     - 148
   * - large
     - 2
     - 446,329
     - 73,265
     - 1,038,112
     - 841
     - 3
     - -53
     - 148

Each build met the clock in both figures on an earlier revision of the
changes listed below, but the two builds never did on the same revision. The
large build gave +50 ps in the static report and +79 ps by the layout
estimate on a revision without the last three changes (the full compare of
the line written at P5, the profile adders, and the idle tracker load with
the pool use from registers). The small build gave +96 ps and +10 ps on a
revision without the last four (the migration plan copy as well). Each later
change moved the failing paths to other units, as the note on determinism
above explains. These are the best figures of the attempts made.

The area includes the macros, which take 256,234 um2 of the small build and
972,552 um2 of the large one. Each build took six to twelve minutes and about
1.6 GB of memory on a shared machine with 8 cores under heavy load.

.. list-table:: Macros by kind
   :header-rows: 1

   * - Macro
     - Small
     - Large
   * - ``fakeram7_2048x39``
     - 0
     - 242
   * - ``fakeram_256x64``
     - 288
     - 0
   * - ``fakeram7_256x32``
     - 2
     - 0
   * - ``fakeregfile_128x64``
     - 180
     - 552
   * - ``fakeregfile_64x64``
     - 25
     - 35
   * - ``fakeregfile_32x46``
     - 26
     - 12

Paths shortened in the RTL
--------------------------

Earlier runs of both builds failed by up to 325 ps in the static report.
The paths below were shortened in the RTL. No timing exception was added, and
the clock stays at 3.0 ns. The only exception in ``syn/rl_llc.sdc`` is still
the false path from ``rst_ni``.

.. list-table::
   :header-rows: 1

   * - Path
     - Change
   * - ``dout_credit_i`` and the issue arbiter to ``obs_o``
     - ``obs_o`` is registered, so each field shows the cycle before the one
       in which it is seen (see the interface specification)
   * - APB inputs to the command queue's budgets, entries and count
     - the access is registered in its first cycle and answered from the
       registers, which adds a wait state, and the queue checks the budget
       of its head a cycle before it offers or rejects the command
   * - request pick to the reservation counts of ``rl_home_resv``
     - the allocation is registered and counted a cycle later, and the rule
       is registered for each of its three outcomes, so that the pick starts
       one gate from registers
   * - issue arbiter booking to the data-out credit count
     - the booking is counted a cycle later and added back from a register
   * - write-queue oldest-entry search to the data macros
     - the queue order is kept in an age matrix
   * - ``rl_binv_buf`` round-robin picks over 80 entries
     - prefix logic of log depth, and entries read through one-hot selects
   * - profile counter row select to the counter macros
     - the bypass and interval-tag choices are made a stage earlier
   * - read issue to the read-address table of ``rl_mem_if``
     - the address is noted a cycle after the issue
   * - elaboration warnings of reads past the end of 80- and 48-entry arrays
     - the behavioral 1R1W RAM pads its reads to a power of two, and the
       back-invalidation entries are read through one-hot selects
   * - tag and filter writes at P5 to the P4 lookup and the P5 action
     - the set match of P5 and P4 is registered a stage early, the written
       ways are carried from P4 as one-hot masks, the stored entries and each
       entry that the write may carry are compared side by side, and the
       bypass is selected after the compares
   * - migration slot (``p5_mig``) to the LLC tag write
     - the kind of the migration operation is decoded at P4 and registered
   * - PLRU write at P5 to the victim pick
     - the tree way of each column is found for the stored, kept and touched
       row, and the touch is selected last with a flag registered a stage
       early
   * - victim pick to the victim's entry
     - the replacement unit gives the victim as a one-hot mask, which selects
       the entry through AND-OR logic
   * - filter victim to the active-tracker check
     - every way of the row is compared with the lines of the active trackers
       at P3, and P4 keeps only the tracker's active bit, the tracker that
       started since P3 and the pass at P5 (see "Trackers" in the
       Microarchitecture guide), so the victim pick only selects the answer
   * - filter victim to the action decode
     - the action is decoded for each outcome of the filter victim (none, a
       free way, a valid way) and selected by the victim's ok and valid bits
   * - migration window plan to the filter row write
     - the window unit sends the destination row of the filter from a
       register, since the row and its plan do not change between the last
       row read of an offset and the next migration slot
   * - migration row write at P5 to the filter lookup at P4
     - the ways that a row write covers are found at P3 and registered, so
       the row write's flag no longer selects the P4 bypass
   * - migration window plan to the slot register (``op_q``)
     - the body operations are sent from a registered copy of the plan
   * - tracker ``snoop_todo`` through the snoop arbiter to the trackers'
       snoop lists
     - each tracker offers its snoop from a register and applies the grant a
       cycle later, so a tracker sends a snoop every other cycle at most
   * - ``rl_home_resv`` ``pending_domain`` to the reservation rule
     - the change that a pending reservation makes to the unused total is
       registered a cycle before it is applied, and the rule is formed for
       both choices
   * - tracker phase to the request queue's ``wait_tracker``
     - the new request's match with the trackers is encoded with an OR tree,
       because a line has one tracker at most
   * - register file domain select (``reg_domain``) to the APB response and
       the error log
     - the domain's reservation is read in the setup phase

Remaining paths
---------------

The failing groups of the final tree are listed below. Every one is within
110 ps of the clock. The same paths met the clock on some earlier revisions
and failed on others.

.. list-table::
   :header-rows: 1

   * - Build
     - Start and end
     - Slack (ps)
   * - small
     - ``p5_action`` to ``p5_action``, through the filter's P5 bypass, the
       P4 compare and the action decode
     - -108
   * - small
     - ``rl_home_resv`` ``alloc_here_q`` to a tracker's ``pass_kind``,
       through the allocation rule and the request pick
     - -59
   * - small
     - ``p5_action`` to ``p5_allow``
     - -27
   * - large
     - ``rl_home_resv`` ``alloc_here_q`` to a tracker's ``pass_kind``
     - -53
   * - large
     - ``rl_home_resv`` ``alloc_here_q`` to itself
     - -47
   * - large
     - ``rl_home_resv`` ``alloc_here_q`` to the home's ``alloc_index``
     - -44
   * - large
     - ``p5_mig`` to ``p5_allow``
     - -25
   * - large
     - ``rl_home_resv`` ``alloc_here_q`` to a tracker's ``request``
     - -10

The allocation paths run from the registered allocation through the pool
use (an OR over the domains), the rule select, the request queue's age pick
and the request select to every idle tracker. Registering the pick before
the trackers would take them off, at the cost of a cycle before a request
gets its tracker. The tag pipeline paths close the loop from the write at P5
to the lookup at P4, which the bypass needs in one cycle.

The filter's tracker check no longer sits on the P4 to P5 path, but it is
not smaller. It still compares 16 ways with 48 trackers, now at P3. The
large build grew from 429,056 cells (``make synth-large`` on the tree before
these changes) to 446,329 over all of them. The latest path of the layout
estimate runs from ``row_write`` through the filter's P3 bypass into
``p4_busy_q`` in the small build (37 ps to spare), and from ``p4_op`` to
``p5_action`` in the large build (3 ps).

``make elab`` passes with one new warning: the P4 part of the filter's
tracker check reads ``tracker_active_i`` by the registered tracker number,
which the tool sees can pass the last of the 48 trackers. The number is the
encoding of a match vector that an assertion keeps to one bit at most, so it
never passes 47, but the read should be padded to 64 entries. The padding
was left out of this tree because any RTL change draws the cells anew.

Netlist simulation
------------------

Run ``make netlist`` after ``make synth`` to simulate each build's netlist.
It reads ``build/synth/BUILD/rl_llc_BUILD.v`` with the platform's RVT cell
models and without timing, and the RAM macros, which are black boxes in the
netlist, are replaced by the macro models of ``dv/macros/``. Run ``make -k
synth`` first. Synthesis writes the netlist even when it fails on slack, and
the target fails if a netlist is missing. The test plan (Netlist runs)
describes the two checks (reset from unknown values and the test
``smoke_mix``) and their results. Both checks passed on both builds. The runs are untimed,
so they show the function and the reset of the netlist, not its timing.

The netlists simulated came from one run of ``make synth BUILD_DIR=build
SYNTH_THREADS=3`` on a later tree than the results above. Both builds failed
that step on the static report.

.. list-table:: Netlists simulated
   :header-rows: 1

   * - Build
     - Cells
     - Registers
     - Macros
     - Slack, layout estimate (ps)
     - Worst slack, static report (ps)
     - Worst failing path, static report
   * - small
     - 328,153
     - 56,670
     - 521
     - 11
     - -76.5
     - ``p5_allow`` to ``p5_action`` in the tag pipeline
   * - large
     - 429,056
     - 72,899
     - 841
     - 42
     - -296.2
     - tracker ``snoop_todo`` to ``snoop_wait``

What was run
------------

Synthesis of both builds at the slow corner was run at the default effort,
with ``make synth-small`` and ``make synth-large`` at ``SYNTH_THREADS=3``.
The final tree was synthesized twice and the netlists and reports of the two
runs compared. They were identical. Synthesis times setup at one corner
only. Hold, the fast corner, the layout, and the equivalence check of the
netlist against the RTL were not run. The layout
settings are in ``syn/config.mk``, which reads the netlist from
``build/synth/BUILD`` (``RL_BUILD``, small by default). Both slack figures
are estimates before placement.
