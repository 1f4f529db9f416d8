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

Results
-------

Both builds were synthesized with ``make synth`` (default thread count) on a
clean clone of commit 857c0b1, with the reset's release timed. Both meet the
clock by the layout estimate and in the static report, with no failing
endpoint.

.. list-table:: Synthesis at the slow corner, measured by ``make synth`` on commit 857c0b1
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
     - 416,719
     - 62,956
     - 315,577
     - 521
     - 356
     - 179.0
     - 0
   * - large
     - 523,525
     - 79,118
     - 1,048,130
     - 841
     - 357
     - 284.3
     - 0

The area includes the macros, which take 256,233 um2 of the small build and
972,552 um2 of the large one by their Liberty areas and the counts below.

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

Synthesis margin
----------------

The synthesis tool spends any time to spare on area, by its layout estimate.
That estimate counts the wide nets that it leaves to the router as buffered,
while the static report times them unbuffered and by fan-out. A build aimed at
the full period therefore met the clock by its estimate and still missed it
in the static report wherever a near-critical path crossed such a net: on the
tree before this margin, by 29.4 ps (small) and 92.3 ps (large), from the
issue arbiter and the home request queue through nets of 40 to 80 loads to
the trackers. Synthesis therefore aims at 90 % of the period (2.7 ns), which
gives the estimate a margin of about 300 ps for the difference. The
constraints are unchanged, and both reports time the full 3.0 ns. The
setting is described in ``tools/README.rst``. The unit layouts of ``make pnr``
are synthesized with the same margin.

Critical paths
--------------

In the static report the small build's latest paths run from the issue
arbiter's registered grant (``gnt_copy_q``) into the trackers' ``phase``
registers, and the next ones from its issue hold copies
(``held_domain_copy_q``) into its ``last_read`` and ``binv_after_read``
registers. The large build's latest paths run from the home request queue
into the trackers' ``books_room_q`` and ``books_data_q`` registers, which a
tracker loads with its request.

By the layout estimate the latest path of both builds runs from the issue
arbiter's waiting flags through its pick, on the small build into
``last_read`` and on the large build into the issue hold
(``held_domain_copy_q``). Each has about 56 ps to spare against the aim of
2.7 ns.

The latest path from ``rst_ni`` ends at a set pin in the home engine's output
arbiter, with 1,820.4 ps to spare on both builds.

Paths shortened in the RTL
--------------------------

The paths below were shortened in the RTL so that both builds meet the
3.0 ns clock without a timing exception.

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
   * - tracker phase through the issue arbiter's age search and grant to
       the trackers' phase
     - each tracker sends its fresh flag from four register copies
       (``IssueFreshCopies``), which feed the two halves of the age matrix's
       rows and of its columns, and the terms of the urgent passes come from
       registers of the waiting passes' fields. The issue hold and the
       registered grant are kept in four copies, each for a quarter of the
       trackers. The pick is made for both values of ``room_i``, which
       selects between them at the end, and the data-out credits enter only
       where a cycle is opened to bookings

The issue hold costs throughput. A domain alone issues at most one pass every
other cycle, and after a domain's read the next cycle can take only a
write-back, so a cycle stays empty when the only write-backs waiting are of
the same domain. A hold on the domain and the chunk offset of the last pass
would leave fewer empty cycles, but it is not used, because another domain's
issue times would then depend on whether a domain's consecutive lines share a
chunk offset.

Netlist simulation
------------------

Run ``make netlist`` after ``make synth`` to simulate each build's netlist.
It reads ``build/synth/BUILD/rl_llc_BUILD.v`` with the platform's RVT cell
models and without timing, and the RAM macros, which are black boxes in the
netlist, are replaced by the macro models of ``dv/macros/``. Run ``make -k
synth`` first. Synthesis writes the netlist even when it fails on slack, and
the target fails if a netlist is missing. The test plan (Netlist runs)
describes the two checks (reset from unknown values and the test
``smoke_mix``). Both checks pass on both builds with the netlists of commit
857c0b1 (``make netlist``). The runs are untimed, so they show the function
and the reset of the netlist, not its timing.

What was not run
----------------

Synthesis times setup and recovery at the slow corner only. Hold, the fast
corner and the layout of the whole block were not run, and the netlist of the
whole block was not proved equal to the RTL. The unit layouts and their
equivalence proofs are described in the Layout guide.
