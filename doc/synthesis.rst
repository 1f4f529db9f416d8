Synthesis
=========

Each build of the slice is synthesized flat for the ASAP7 platform at its slow
corner (SS, 0.63 V, 100 C, RVT cells) against ``syn/rl_llc.sdc``. The
constraints set one clock ``clk_i`` of 3.0 ns (333 MHz) with 60 ps of
setup uncertainty and 20 ps of hold uncertainty, and separate minimum and
maximum delays on every port (100 ps and 900 ps), ``rst_ni`` included. They
hold no timing exception. Every array of more than 4,096 bits is built from the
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

Reset timing
------------

``rst_ni`` is released synchronously to ``clk_i`` (see the interface
specification, Reset and initialization), so its release must meet recovery
and removal at the clear or set pin of every register with a reset. The
constraints give it the same input delays as every other port and no
exception. In the unit netlists of ``make pnr`` every such register is a
``DFFASRHQNx1``, whose slow-corner Liberty file has recovery and removal arcs
on ``RESETN`` and ``SETN``.

Synthesis times setup and recovery at the slow corner only. It does not time
hold, so removal is not checked here, and it counts the reset net, which
reaches every register with a reset, as buffered without building the tree.
``reset.rpt`` gives the latest path from ``rst_ni``, and the step fails if
that report holds no timed path or a negative slack. The layout builds the
reset tree and checks recovery and removal at both corners (see the Layout
guide, The reset tree).

In the unit syntheses of ``make pnr`` on commit 1feca6b the recovery slack
from ``rst_ni`` at the slow corner was 1,897.8 ps to 2,055.8 ps, in
``rl_profile``, ``rl_mem_if``, ``rl_migrate``, ``rl_data_array``,
``rl_snoop_filter`` and ``rl_tag_pipe``. ``make synth`` of the whole block on
commit 565417d timed it too (see Results).

Results
-------

The tree of commit 565417d was synthesized with ``make synth-small
SYNTH_THREADS=3`` and then ``make synth-large SYNTH_THREADS=3``, once each,
with the reset's release timed, on a loaded machine. The large build meets the
clock in both figures. The small build meets it in the layout estimate but
misses it by 33.4 ps in the static report, on two endpoints, so ``make synth``
fails on the small build. Its RTL is not this tree's. The trackers (the line
hold through sleeps, the turn-back flag and the registered booking flags), the
issue arbiter (the restructured pick and its register copies), the pipeline
decode and the back-invalidation buffer have changed since, and this tree has
not been synthesized.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Registers
     - Area (um2)
     - Macros
     - Slack, layout estimate (ps)
     - Worst slack, static report (ps)
     - Failing endpoints
   * - small
     - 391,750
     - 59,968
     - 312,038
     - 521
     - 56
     - -33.4
     - 2
   * - large
     - 501,604
     - 76,038
     - 1,044,694
     - 841
     - 11
     - 162.4
     - 0

The small build's two failing endpoints are bits 2 and 3 of one tracker's
``phase``. The path starts at the arbiter's ``urgent_q``, whose first gate drives
82 loads, and runs through the oldest-pass search and the
grant into the tracker's next phase. The latest path of the layout estimate
runs from a tracker's ``request`` to the tag pipeline's ``p1_op`` (small) and
to the arbiter's ``last_read`` (large). The reset's latest path ends at a set
pin in the home engine's output arbiter with 1,820.4 ps to spare on both
builds.

On commit 9aed64e, before the completion-sent wait of the trackers and with
the reset untimed, both builds met the clock in both figures: 389,505 cells,
1 ps in the layout estimate and 193.8 ps in the static report (small), and
500,315 cells, 11 ps and 140.5 ps (large).

Before the flags were registered, every failing path started at a tracker's
phase register and ran through the arbiter's search and grant. The decode of
the issue phase and the fresh term drove nets of 36 to 99 loads before the
search began. On commit 08b51a8 the static report gave -223.7 ps (small) and
-294.7 ps (large), with 57 ps and 42 ps in the layout estimate. With one copy
of the fresh flag for each side of the age matrix and the urgent terms still
on the request (commit df6fb75), the small build gave -36.0 ps in the static
report and 3 ps in the layout estimate, and the large build 67.5 ps and 7 ps.

The figures below are those of the release arbiter.

Both builds met the clock in both figures on commit 99ec6e9, whose RTL is
that of the release. It holds the issue hold of the tag pipeline,
the shortened allocation path of the home engine (see below), the issue
arbiter's round-robin pointer for each kind of pass with its kept masks
(``rl_home_issue``), the data-out link's gap for forwarded lines in
``rl_mesh_port`` and the register port's refusal of owner writes past the
build's chunks. Both builds were synthesized once with ``make -k synth
SYNTH_THREADS=2``, one after the other, in about a minute each. A run of a
development tree whose RTL differed only in an assertion and in the names
of two states gave the same figures.

.. list-table::
   :header-rows: 1

   * - Build
     - Cells
     - Registers
     - Area (um2)
     - Macros
     - Slack, layout estimate (ps)
     - Worst slack, static report (ps)
     - Failing endpoints
   * - small
     - 337,474
     - 57,119
     - 305,148
     - 521
     - 35
     - 158.3
     - 0
   * - large
     - 447,570
     - 73,394
     - 1,037,993
     - 841
     - 106
     - 81.4
     - 0

The latest path of the layout estimate runs into the data array's write
queue on the small build and into the back-invalidation buffer's send queue on
the large build. The ten latest paths of the static report end in the
migration window's fill row and the request queue (small), and run from the
request queue to the request credits and the trackers (large). None of them
passes through the issue arbiter or the data-out link. A development tree
with the class pointers but without the forward gap, before the register
file and migration engine were split into more modules, gave 338,623 cells with 36 ps
and 79.1 ps (small) and 447,102 cells with 48 ps and 78.2 ps (large).

A first version of the class pointers (see the design review, Issue arbiter)
chose among the kept, the masked and the other ready passes with two selects
and loaded each pointer through a select on the grant. It met the clock on
the small build, but failed on the large build by -532.6 ps in the static
report, with 475 failing endpoints on the paths from ``held_domain`` through
the pickers to the trackers' phase, the class pointers, the kept masks and
``p1_op``. In the version that was kept, one lowest-bit search runs over the
three sets in priority order, and both candidate pointers are registered
with the choice between them.

On the earlier trees the figures were these. Commit 033ddf7, with one pointer
for every pass, had 54 ps (small) and 72 ps (large) in the layout estimate and
239.6 ps and 117.3 ps in the static report. A development tree that adds
the owner-write refusal to it had 68 ps and 14.0 ps on the small build (334,345
cells), and the large build's netlist was byte for byte that of 033ddf7
(446,206 cells).

The margin is short of the 150 ps that the unit layouts would want in the
layout estimate, which times the netlist with a rough placement and clock
tree, but neither figure is negative. Before the issue hold and the shortened
allocation path, the last tree measured failed by -108 ps (small) and -53 ps
(large), and each build had met the clock only on a different revision. A run
of the tree with the fill booking and without those two changes (``make -k
synth`` at ``SYNTH_THREADS=3``)
gave +32.2 ps (small) and -171.1 ps (large, the allocation path) in the
static report.

The area includes the macros, which take 256,234 um2 of the small build and
972,552 um2 of the large one. Each build took about eight minutes and at most
1.7 GB of memory on a shared machine with 8 cores under heavy load.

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
the clock stays at 3.0 ns.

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
   * - tag and filter writes of the pass at P5 to the next pass's lookup
       at P4 and its action decode
     - the home never issues two passes of one domain in adjacent cycles,
       so the lookup at P4 takes no write of the pass at P5 (which is of
       another domain and writes none of its ways), the LFSRs and marks are
       read at P3, the filter compares its P4 row with the trackers from
       registers, and the back-invalidation count selects between two
       decodes at the very end (see the design review, Issue hold)
   * - ``rl_home_resv`` ``alloc_here_q`` through the pool use and the rule
       select to the request pick and the trackers
     - each queue entry selects its domain's rule terms from registers, the
       last pick's pool use chooses between two registered margin flags,
       the picked request is read through one-hot selects, and the next
       idle tracker is searched for both outcomes of the pick

Remaining paths
---------------

On commit 565417d two endpoints of the small build fail (see Results). On
commit 9aed64e no endpoint failed, and the latest paths of the static report
ended in the memory interface's read queue, none through the issue arbiter.

.. list-table::
   :header-rows: 1

   * - Build
     - Start and end
     - Slack (ps)
   * - small
     - the home engine's ``hold_valid`` to the memory interface's read queue
       ``count``
     - 193.8
   * - large
     - ``rl_migrate_evict`` ``out_pointer_q`` to the memory interface's read
       queue ``count``
     - 140.5
   * - large
     - the tag pipeline's P5 action to ``rl_xlate`` ``owner_q``
     - 171.2

By the layout estimate the latest path of the small build runs from a
tracker's ``request`` through the issue hold's domain compare to the
arbiter's ``held_domain`` (1 ps to spare), and that of the large build from a
tracker's ``request`` to the tag pipeline's ``p1_op`` (11 ps).

The hold costs throughput. A domain alone issues at most one pass every other
cycle, and after a domain's read the next cycle can take only a write-back,
so a cycle stays empty when the only write-backs waiting are of the same
domain. The small build's ``all_hit_mix`` (four domains of two cores)
reaches 3,495 lookups in 4,000 cycles, short of 3,500 (see the known issues
of the README). A hold on the domain and the chunk offset of the last pass
reached 3,500 on both builds and 0.416 in ``miss_rate``, but it was not
taken, because it makes another domain's issue times depend on whether a
domain's consecutive lines share a chunk offset.

Netlist simulation
------------------

Run ``make netlist`` after ``make synth`` to simulate each build's netlist.
It reads ``build/synth/BUILD/rl_llc_BUILD.v`` with the platform's RVT cell
models and without timing, and the RAM macros, which are black boxes in the
netlist, are replaced by the macro models of ``dv/macros/``. Run ``make -k
synth`` first. Synthesis writes the netlist even when it fails on slack, and
the target fails if a netlist is missing. The test plan (Netlist runs)
describes the two checks (reset from unknown values and the test
``smoke_mix``). Both checks passed on both builds, on the netlists of the
results above (commit 99ec6e9), as they had on those of commit 033ddf7 and
of the development trees named above. The runs are untimed, so they show the function and the
reset of the netlist, not its timing.

What was run
------------

Synthesis of both builds at the slow corner was run at the default effort,
with ``make -k synth`` on commit 033ddf7, on four development trees and
on commit 99ec6e9, each time with ``make netlist`` on its netlists. The
development trees are not in the history, so only the runs of 033ddf7 and
99ec6e9 can be repeated.
Synthesis times setup and recovery at one corner only.
Hold, the fast corner and the layout of the whole block were not run, and
the netlist of the whole block was not proved equal to the RTL. The unit
layouts and their equivalence proofs are described in the Layout guide.
