Test plan
=========

The top-level testbench drives the block through its ports only and checks
it against the reference model and the interface specification. Tests are
listed by name, build and seed in ``dv/tests/tests.txt`` and run with
``make test`` or ``dv/run_tests.py``. A test that has rows of one build at
several seeds gets one run for each, named with its seed (for example
``top/small/mig_fold_min_partition/seed11/sim``).

A test that fails today stays in the suite and has a row in
``dv/tests/known_failures.txt``: its name, the failure that it shows as a
pattern between slashes, and the reason. The runner reports such a run as a
known failure, which does not fail ``make test``, only when the run ended by
itself and every failure line of its log matches the pattern, apart from the
closing lines of the testbench and the simulator. A listed test that times
out, fails to build or fails another check is reported as a failure.

RAM models
----------

By default the testbench is built with the behavioural arrays of the RAM
wrappers. Synthesis reads the RTL with ``RL_MACROS`` defined, and every
wrapper of more than 4,096 bits is then tiled from the platform's macros. You
can run the top-level tests on that mapping with ``make test-macros``, or by
giving ``dv/run_tests.py`` the option ``--ram-models macros``. The testbench is
then built with ``RL_MACROS`` and the macro models of ``dv/macros/``, so each
wrapper picks the same macro kind and tiling as in synthesis. Smaller arrays
keep their behavioural model.

With the macro models, every top-level test of ``dv/tests/tests.txt`` and
``dv/tests/protocol.txt`` runs on the build of its row, and its job and log
names carry the build as ``large-macros`` or ``small-macros``. The option
``--ram-models behavioral,macros`` runs both kinds in one call. The default
runs of ``make test`` and ``make coverage`` are unchanged. A failure seen
only with the macro models is listed in ``dv/tests/known_failures.txt`` with
the qualifier ``@macros``.

The testbench's backdoor tasks reach the stored words through the macro models
as well as through the behavioural arrays. ``backdoor_access`` and the
error-injection tests (``ecc_*``, ``flush_uncorrectable_logged`` and
``corrected_writeback_victim``) therefore flip the same bits with both kinds of
model. Note that under ``RL_MACROS`` the backdoor expects the LLC tag, filter
and data arrays to be tiled from macros, which holds on both builds.

The table gives two runs of the 139 top-level tests of both builds in the
simulator, on the same tree and with two jobs each. The behavioural run was
started with ``dv/run_tests.py --simulators none --top-simulators sim --jobs
2``, and the macro run with ``make test-macros JOBS=2``. The machine's 8 cores
were shared with other work at a load average of 40 to 85, so the times are
high and their ratio is approximate. A test took about 1.3 times as long with
the macro models, and the longest one (``hv_resize`` on the large build) took 91
seconds. All 166 ``MEASURE`` figures of the two runs are identical.

.. list-table:: Top-level suite in the simulator
   :header-rows: 1

   * - RAM models
     - Passed
     - Sum of test times (s)
     - Wall time (s)
   * - behavioural
     - 139 of 139
     - 2,024
     - 1,012
   * - macros
     - 139 of 139
     - 2,663
     - 1,332

A later run of ``make test-macros JOBS=2`` took all 167 runs of the two
lists on a later tree, with every test added since the runs in the table.
All 167 passed, in 2,844 seconds of wall time and 5,682 seconds of
test time at a load average of 50 to 90. The longest run was
``noninterference`` on the large build (304 seconds). No behavioural run was
made beside it, so its ``MEASURE`` figures were not compared. ``smoke_mix``,
which was added after it, passed with the macro models on both builds in a
run of its own (``dv/run_tests.py --ram-models behavioral,macros --only
smoke_mix``).

On commit 99ec6e9, whose RTL is that of the release, ``make test-macros
JOBS=3`` ran 229 runs in 2,006 seconds of wall time, at a load
average of 40 to 80 on the 8 cores. 225 passed and the 4 listed known
failures failed as listed (``all_hit_mix`` and ``all_hit_mix_din_loop`` on
the small build, ``hold_turn_kept`` on both). The figures of the known
failures are those of the behavioural runs, except that the small build's
``all_hit_mix`` and ``all_hit_mix_din_loop`` reached 3,492 lookups in 4,000
cycles with the macro models in both runs. The reference model's single
placement count and the later changes of ``reservation_hold``,
``hold_turn_kept``, ``miss_under_hit_stream`` and ``owner_index_range`` came
after that commit. ``make test-macros JOBS=5`` on commit a060bed, which holds
them, ran the same 229 runs in 572 seconds at a load average of 15 to 25,
with the same result: 225 passed and the same 4 known failures.

Netlist runs
------------

You can run the synthesized netlist of each build in the simulator with
``make netlist``, after ``make synth`` has written
``build/synth/BUILD/rl_llc_BUILD.v``. The target is not run in CI. It reads
the netlist with the platform's RVT cell models, untimed, and with the macro
models of ``dv/macros/`` in place of the RAM macros, which the netlist keeps
as black boxes. It runs two checks on each build, the small build first, and
fails if a check fails, a netlist or cell model file is missing, or the
simulator cannot start. ``NETLIST_BUILDS`` narrows the builds and
``NETLIST_JOBS`` sets how many checks run at once (1 by default). The logs
are written to ``build/netlist``.

.. list-table::
   :header-rows: 1

   * - Check
     - Testbench
     - What it checks
   * - ``reset_x``
     - ``dv/netlist/tb_reset_x.sv``
     - Every input, ``rst_ni`` included, is unknown for 4 cycles. Then
       ``rst_ni`` is held low for 16 cycles with the valids, credits and
       APB select low, the AXI ready inputs high and every payload left
       unknown, and released. In every cycle the credits, the mesh valids,
       the AXI valids and ready outputs, PREADY and ``irq_o`` must be known,
       and low in reset, and the issue valid and block-closed flags of
       ``obs_o`` must be known. The check runs until the 16 request, 8
       completion-in and 4 data-in credits have been handed out and for 512
       cycles after that. It fails if they are not all handed out within the
       sweep plus 4,096 cycles.
   * - ``smoke_mix``
     - ``dv/tb/tb_top.sv``
     - The top-level test ``smoke_mix`` with its checks unchanged.

``smoke_mix`` is in ``dv/tests/tests.txt`` and also runs on the RTL. Domain 1
owns column 0 of chunk 0 for logical chunk 0, and column 1 of the same chunk
as the destination. A read miss must be granted E with one memory read, a
second reader S, and a third read must hit without a memory read. A line is
then taken with RD_UNIQUE and written back. One LLC MIGRATE moves logical
chunk 0 to column 1, and its window must last the build's constant. Both
lines must then hit in the new column without a memory read. The reference
model checks the data of every grant.

The testbench reaches the netlist through ``dv/netlist/tb_netlist_dut.sv``,
which the runner names with ``RL_TB_DUT``. A netlist has no RAM hierarchy,
so with ``RL_NETLIST`` defined every backdoor task fails its test.
``smoke_mix`` uses none. A netlist run also leaves out the RTL's own
assertions and the proof properties that ``dv/tb/files.f`` binds into the
units, because they read the units' internal signals.

The results below were printed by ``make netlist BUILD_DIR=build`` on the
netlists of ``make synth BUILD_DIR=build SYNTH_THREADS=3``.

.. list-table:: Netlist runs
   :header-rows: 1

   * - Build
     - ``reset_x``
     - ``smoke_mix``
   * - small
     - passed, 28,242 control bits checked, first credit 1,025 cycles
       after release and the last at 1,040
     - passed, LLC window of 1,296 cycles, read hits at 9 cycles
   * - large
     - passed, 46,674 control bits checked, first credit 2,049 cycles
       after release and the last at 2,064
     - passed, LLC window of 1,296 cycles, read hits at 9 cycles

``window_hold`` was also run on each build's netlist, outside
``make netlist``, with ``dv/run_netlist.py --checks test --test window_hold``.
It passed on both, in 316 seconds on the small build and 263 on the large one,
with every LLC window at 1,296 cycles and the filter window at 528.

Each check took 20 to 40 seconds and the whole target 128 seconds, one
check at a time, at a load average near 60. To show that the checks see the
netlist, two faults were planted in copies of the small build's
netlist and run with ``dv/run_netlist.py``. With the reset pin of the request-credit
register tied high, ``reset_x`` failed because ``req_credit_o`` was unknown in
the first reset cycle. With bit 5 of the data-out flit driven from bit 3,
``smoke_mix`` failed because the data of the first read matched no value of
the line.

Hypervisor driver
-----------------

The testbench's hypervisor driver (``dv/tb/rl_tb_hv.svh``) resizes the LLC
and snoop-filter partitions of up to four resident domains with the profile,
resize and remap algorithms of "ElaCache: Fine-Grain Dynamic Partitioning of
LLCs and Coherence Directories in Multiprocessors" (sections 4.3 to 4.5, and
section 4.7 for the directory). It reaches the block only through the
register port, under the names of ``sw/rl_llc_regs.h``.
The testbench copy of those names, ``dv/tb/rl_tb_regs_map.svh``, is generated
by ``dv/tb/gen_regs_map.py``. Run ``dv/tb/gen_regs_map.py --check`` after
you change the header.

Each managed domain spreads its working set over eight logical chunks in
each array. The share of ways of a logical chunk is four times the domain's
columns in its physical chunk, divided by the logical chunks mapped there. The
driver writes the class of that share into the map entry as the profile group,
so the four group counts sample the miss curve at four partition sizes.

The LLC counts come from ``SNAP[d][0..9]``. The block counts no filter
lookups, so for the filter the driver reads the cores' own event counters
instead, by filter logical chunk: the reads that a core sends, and the lines
that a BACK_INV snoop takes from it while it holds them. These lost lines are
the filter's misses. The driver sums the counts of each domain's cores since
its previous step and adds them up by the group that the filter map entry
holds at the step. The count includes lines lost to the driver's own filter
migrations of the step before.

.. list-table:: Profile groups
   :header-rows: 1

   * - Group
     - Ways of the logical chunk
   * - 0
     - 8 or more
   * - 1
     - 4 to 8
   * - 2
     - 2 to 4
   * - 3
     - fewer than 2

A group's share is given when the driver maps or moves the logical chunk. A
share that changes because another logical chunk joined or left its physical
chunk keeps its old group, because a live map changes only through migration
commits. The fit therefore takes each group's size from the logical chunks
that carry the group at the end of the interval.

At each interval interrupt the driver runs one step. It reads the counts and
``BUDGET[d]`` of each managed domain, and then plans and moves first the LLC
and then the filter, each with its own constants (see the table below). Both
arrays draw on the one budget of each domain. A test chooses the arrays that
the driver manages (``hv_managed``), and ``hv_resize`` and ``hv_passive``
leave the filter partitions as they were set up. For each array:

#. For each group with mapped logical chunks and accesses, it forms a point
   of the miss curve. The size is the mean share of the group's logical
   chunks scaled to the whole domain, in blocks (eight logical chunks times
   the mean ways, divided by four). The misses are the group's misses scaled
   by eight over the group's logical chunks.
#. It fits misses = k / size + b by least squares in 1 / size. With one point
   it takes b as zero.
#. A domain is insensitive if its interval had fewer than ``HvFewMisses``
   misses, if k is not positive, or if k / size at its current size is below
   ``HvFlatShare`` of its misses. It is given ``HvMinPartition`` blocks, or
   ``HvPassivePartition`` in passive profiling (see below).
#. The other blocks of the managed domains are shared among the sensitive
   domains in proportion to the square root of k. Rounded-down shares are
   topped up by largest remainder, and a domain below the minimum that is not
   in passive profiling is raised at the cost of the largest.
#. A domain loses at most ``HvMaxLoss`` blocks in one step.
#. Blocks move one at a time, from the domain with the largest remaining loss
   to the one with the largest remaining gain (ties go to the lower domain).
   A donor whose budget cannot pay for the move is skipped.

.. list-table:: Driver constants
   :header-rows: 1

   * - Constant
     - LLC
     - Filter
     - Meaning
   * - ``HvLchunks``
     - 8
     - 8
     - logical chunks of each managed domain
   * - ``HvMinPartition``, ``HvSfMinPartition``
     - 2 blocks
     - 2 blocks
     - size of an insensitive domain, and the least that any domain keeps
       outside passive profiling
   * - ``HvMaxLoss``, ``HvSfMaxLoss``
     - 2 blocks
     - 1 block
     - most blocks that a domain loses in one step
   * - ``HvFewMisses``, ``HvSfFewMisses``
     - 64
     - 32
     - misses (lost lines for the filter) in an interval below which a domain
       is insensitive
   * - ``HvFlatShare``, ``HvSfFlatShare``
     - 0.1
     - 0.1
     - share of misses that k / size must reach for the curve not to be flat
   * - ``HvPassivePeriods``
     - 3
     - not used
     - insensitive steps in a row after which a domain enters passive
       profiling
   * - ``HvPassivePartition``
     - 1 block
     - not used
     - size of a domain in passive profiling
   * - ``HvPassiveJump``
     - 4
     - not used
     - change of misses, as a factor, that ends passive profiling

The filter keeps a lower miss threshold and loses at most one block a step,
because each lost filter entry takes a line out of a core's private cache,
which costs that core a miss of its own. A filter resize also displaces the
entries of the cores that still hold their lines, so a slower shrink keeps
those back-invalidations few.

Passive profiling applies to the LLC only. It is switched on by
``hv_passive_mode`` and is off in ``hv_resize`` and ``hv_resize_filter``. A
domain found insensitive in ``HvPassivePeriods`` steps in a row enters it in
the third of those steps and is given ``HvPassivePartition`` blocks, within
the loss limit. From then on the driver fits no curve for it. It compares the
domain's total misses (``SNAP[d][1]``) with those of the previous step, both
counted as at least ``HvFewMisses``. When they rise or fall by a factor of
``HvPassiveJump`` or more, the domain leaves passive profiling and is
profiled as a normal domain in the same step. The filter has no profiling
remaps to save, because its counts come from the cores, so it has no passive
mode.

A donor gives up one block of its least dense physical chunk, where density
is the number of mapped logical chunks per owned column. Ties go to the chunk
with more columns and then to the lower chunk. The donor moves the block as
follows:

* A block of a chunk without mapped logical chunks never held a line, so an
  owner write gives it to the receiver.
* In a chunk where the donor owns several columns, one MIGRATE per mapped
  logical chunk gathers the lines from the highest column into the lowest.
* In a chunk where the donor owns one column, one MIGRATE per mapped logical
  chunk moves it to the donor's least dense other chunk.

The last MIGRATE of a donation releases the block with ``NEW_OWNER`` set to
the receiver. Each MIGRATE, of either array, costs its domain one budget
unit. Filter donations use filter MIGRATE commands (``CMD_CTRL.SF`` set) and
the filter owner table in the same way.

If the receiver already owns a column of the new block's chunk, the block
only adds ways there. Otherwise the receiver moves one logical chunk into it,
from its densest chunk that holds two or more logical chunks in a single
column, for one budget unit. A chunk where the receiver owns several columns
cannot give up a logical chunk to another chunk (``CmdErrColumns``), so it is
passed over even when it is the densest. If no chunk qualifies, or the
receiver has no budget left, the block stays spare until a later step donates
it.

Hypervisor tests
----------------

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``hv_resize``
     - four domains whose working sets swap between large and small after the
       third of six intervals. The test reads the snapshots and the tables
       itself and recomputes the fit, the sensitivity, the targets and the
       loss limit, and checks the donor's and receiver's chunks, the sizes
       after each step, the tables against the driver's intent and each
       budget. It then forces a donation with a zero budget, which must be
       rejected with ``CmdErrBudget``, logged and change nothing. The
       reference model checks every grant, and all lines are read back. The
       driver pushes each command's three registers back to back, with no
       idle cycle between the APB accesses.
   * - ``hv_resize_filter``
     - the driver resizing both arrays of four domains. The cores of domains
       1 and 2 hold up to 48 lines each from working sets of eight lines a
       logical set, and those of domains 3 and 4 hold 4 lines from one line a
       logical set. The roles swap after the third of six intervals, which
       follow one warm-up interval. Every step is recomputed for both arrays
       as in ``hv_resize``, with the filter counts that the driver read and
       their group sums checked. After the third step domains 3 and 4 must
       each hold fewer filter blocks than at the start, and domains 1 and 2
       more between them. After the sixth step domains 3 and 4 must each hold
       more than after the third, and domains 1 and 2 fewer between them. A filter
       donation forced with a zero budget must be rejected with
       ``CmdErrBudget``, logged at offset 0x0050 and change nothing. Each
       window of either array must last its constant. At the end another core
       of the same domain takes every line that a core holds with RD_UNIQUE
       or UPGRADE, and the first core must have lost its copy. All written
       lines are then read back through the reference model.
   * - ``hv_passive``
     - passive profiling of the LLC, through the register port only. Domains
       3 and 4 read 64 lines, which fit in one block, and domains 1 and 2
       large working sets. Domains 3 and 4 must enter passive profiling at the
       third of eight steps and hold ``HvPassivePartition`` blocks from the
       fourth. Before the sixth step domain 4 switches to a large working
       set, and it must leave passive profiling at that step and grow past
       ``HvMinPartition``, while domain 3 stays passive. The driver may shrink
       it again in a later step, as its curve fit decides. The test recomputes every step, the mode
       changes included. The reference model checks every access, and all
       written lines are read back.
   * - ``prof_counts``
     - the ten counters of each domain against the test's own count of its
       requests (a line that the LLC never held misses), errors not counted,
       interval lengths, ``PROF_STATUS``, the interrupt, a new interval
       length taking effect at the next interval, reads of one counter back
       to back across the snapshot swap, a request stream counted exactly
       once across two interval ends, and the timer reload when profiling is
       switched off and on. A last interval of random traffic is compared
       with the reference model's counts.
   * - ``prof_interval``
     - four domains whose LLC map entries carry different profile groups.
       Profiling runs in intervals of 1,000 cycles, first under the all-hit
       mix of ``all_hit_mix`` and from the ninth interval with half of the
       cores sending clean misses. After each interval end the test reads the
       ten counters of every domain, and ``PROF_STATUS`` must show that no
       further interval ended during the reads and that none was missed.
       Domain 4 sends nothing in the fifth and the eleventh interval, and the
       traffic stops after the eleventh, so those intervals of domain 4 and
       the last two of every domain must read zero. The counts summed over all
       intervals are compared with the reference model, accesses exactly and
       misses within the lookups whose outcome the ports do not show. The test
       prints the mean lookups a cycle of the intervals in which every domain
       ran the all-hit mix throughout
       (``MEASURE prof_interval_lookups_per_cycle``).
   * - ``budget_reject``
     - budget zero after reset, one unit per committed MIGRATE whatever it
       moves, the budget check ahead of the owner check, the rejected command
       changing no window, map, owner or ``HOLD``, the log entry and the error
       interrupt, a budget raised while the command waits in the queue, and
       FLUSH_DOMAIN taking no budget.
   * - ``cmd_log_fields``
     - the ``ErrRegister`` log of commands rejected by the budget, owner and
       column checks: domain, the source chunk's first set, the source
       column's first way, and offset 0x0050 for a budget rejection.
   * - ``owner_write_rules``
     - owner writes of empty blocks, refusals of blocks that hold or once held
       a line (with the log entry), occupancy cleared by a release and by
       FLUSH_DOMAIN, an owner write waiting for a running command, and a map
       read waiting for the window's commit.
   * - ``map_save_restore``
     - a context switch through the register port: maps saved, the slot given
       to another domain, map writes refused while the slot is resident or
       for chunks that the domain owns no column of, an LLC MIGRATE of the
       domain while it is not resident, and the restore into another slot,
       after which every line of the domain hits.
   * - ``tracker_reservation``
     - the sum of reservations kept at or below 48 (refused and logged), and
       a domain with a reservation of 8 that keeps its queue wait short while
       domains 2 and 3 flood the pool with read misses from alternate cores.
       One domain alone cannot hold the pool, because it issues at most one
       pass every other cycle. A request holds a tracker at least from its
       first issue to its grant. Without the reservation the flood must be
       seen to hold more than 40 trackers together (42 on the large build,
       43 on the small), and with it at most 40 (37 and 40 seen), and domain
       1's longest queue wait must fall (48 to 10 cycles large, 44 to 13
       small) and stay within 64 cycles of its wait alone.

Flush time bound
----------------

The interface specification bounds the time of FLUSH_DOMAIN by
T = 64 + 4 x (F + L) + 547 x n\ :sub:`f` + 1,315 x n\ :sub:`l` + W, where W
is the time spent waiting on work that was in flight when the domain was
closed. The tests that measure a flush compute W from the latencies of the
testbench's models (``flush_bound`` in ``dv/tb/rl_tb_tests.svh``), so a
flush that waits longer than the models can explain fails. The allowance
holds only for these conditions, which every flush test keeps:

* no command ran before the flush, so the eviction buffer and the migration
  reserve are empty when it starts,
* the mesh links and the memory apply no backpressure,
* the memory model answers a read after 80 cycles and a write after 20
  cycles, and a core answers a snoop within 3 cycles.

A noted tracker needs at most two passes (its first pass and one after its
snoops), one snoop round, one memory read behind a write of the same line,
one write-back buffer entry for a dirty victim, and its completion and
CompAck. By the specification, each grant of the completion link, the memory
read requests and the write-back buffer that it needs waits behind at most
one grant of each of the other 47 trackers. Each of its passes issues within
the pass-issue term of its kind (Interface specification, FLUSH_DOMAIN): 229
cycles, 1,179 for the first pass of a read or upgrade, which books data-out
cycles, and 5,221 for a fill, snoop-data or write-back pass, which books
room. The allowance counts each term from the cycle in which the pass became
ready, so it does not cover a noted pass that an older overtaken pass keeps
back, which the specification lets wait for that pass as well. The memory
model returns due reads in random order, and the allowance lets a read wait
for every other outstanding read once. In the table, C is
the number of cores of the flushed domain and P the number of its lines that
can hold filter entries.

.. list-table:: Terms of the in-flight allowance W
   :header-rows: 1

   * - Term
     - Cycles
     - Reason
   * - booking pass issue
     - 1,179
     - the first pass, which books data-out cycles
   * - room pass issue
     - 5,221
     - the fill or snoop-data pass after the snoops, or a write-back's
       pass, which book room
   * - snoop round
     - (48 + 16) x C + 3 + 4
     - one round of every tracker and shared back-invalidation entry ahead
       on the snoop link at one snoop a cycle, the core's answer delay, the
       answer and two data beats
   * - write-back buffer entry
     - 2 x 47 + 20 + 16 = 130
     - one write of every other tracker at two W beats each, the write
       latency, and the responses of the 16 entries
   * - memory read
     - 130 + 47 + 80 + 2 x 48 = 353
     - the write of the same line, one AR of every other tracker, the read
       latency, and two read beats of every tracker
   * - completion
     - 47 + C + 10 + 20
     - one completion of every other tracker, the CompAck behind the
       domain's other cores, the data beats, and the forward of the
       tracker's own fill (below)
   * - back-invalidation answers
     - P x (C + 2) + (n\ :sub:`f` + 1) x 7
     - every entry of the domain listing all C cores with one dirty answer
       of two beats, and the answer delay and flit at each of the
       n\ :sub:`f` + 1 waits
   * - eviction buffer
     - n\ :sub:`l` x (2 x (4 + 16) + 20 + 16)
     - before each LLC block, the previous block's last four lines behind
       the 16 write-back buffer writes, then the write response
   * - result
     - 16
     - the register read that sees the posted result

The room term assumes a write-back buffer that is not full. In the flush
tests memory answers every write after 20 cycles, and the write-back buffer
entry term above covers that wait. The bound has no exception: a noted pass
that its own domain's new requests keep holding is overtaken by at most
K + 1 = 48 of them, and after that they are kept back.

A fill that is sent to its requester starts within 9 cycles once the block
holds two data-out credits beyond those of the reads already issued
(Interface specification, Transfer rules). A read holds its credits until its
beats leave, at most 10 cycles after its issue, and the mesh model returns
each credit one cycle after its beat. So no read issued before the fill was
ready holds a credit 11 cycles later, and a read booked while the fill waits
leaves two credits free. The forward of a fill therefore takes at most
11 + 9 = 20 cycles.

A tracker's chain is the sum of a booking pass issue, a room pass issue, the
snoop round, the memory read, the write-back buffer entry and the
completion. For
``flush_under_traffic`` and ``flush_request_storm`` the flushed domain owns
two blocks of each array and has a pool of 64 lines, which gives these
figures:

.. list-table:: Flush bound of the traffic tests
   :header-rows: 1

   * - Build
     - C
     - Trackers
     - Answers
     - Evictions and result
     - W
     - T
   * - large
     - 16
     - 8,007
     - 1,173
     - 168
     - 9,348
     - 14,160
   * - small
     - 4
     - 7,227
     - 405
     - 168
     - 7,800
     - 11,972

Flush, credit loop and owner range tests
----------------------------------------

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``flush_under_traffic``, ``flush_request_storm``
     - FLUSH_DOMAIN of a domain whose cores keep sending (30 % and 100 % of
       cycles), against the bound above. Afterwards the domain has no slot
       or blocks, and every line reads back with its latest data. The count
       of ``ErrWbNonResident`` must equal the domain's refused WRITEBACKs,
       and a refused line whose data the flush's BACK_INV took from the
       core's write-back buffer must read back with that data. In both tests
       no WRITEBACK of the domain is refused, because none waits for a
       tracker until the CAM clear, so ``flush_wb_after_clear`` makes that
       case.
   * - ``flush_wb_after_clear``
     - core 0 of domain 1 holds line X modified. Domain 2's read misses take
       every tracker while memory answers reads after 30,000 cycles, and core
       0 then sends WRITEBACK X. FLUSH_DOMAIN of domain 1 must end while the
       write-back still waits for a tracker and has not been pulled, and the
       flush's BACK_INV must have taken X's data from the core's write-back
       buffer. Once the reads are answered, the write-back must be pulled
       once and refused, and ``ErrWbNonResident`` must count one event with
       domain 1 and X's line address. With domain 1 resident again, X must
       read back with the data that core 0 wrote.
   * - ``flush_deferred_filter_update``
     - a read hit of domain 1 whose filter set is full while every shared
       back-invalidation entry is held by domain 2's victims, whose cores
       hold their BACK_INV answers. The read must return its data at the
       fixed latency. FLUSH_DOMAIN of domain 1 starts at once and must still
       be running when the answers are released 2,000 cycles later, because
       the deferred update has to be made before the tracker retires. Domain
       2 then competes for the entries with a stream of filter victims, and
       domain 3 runs the all-hit mix throughout. The interface specification
       (FLUSH_DOMAIN) states that such a flush can last as long as other
       domains' cores take to answer, so the flush must end within the hold
       plus the bound above (C of domain 1, P = 5). Afterwards no
       core of domain 1 holds a line of it, the target is in memory with its
       latest data, domains 2 and 3 keep their slots and blocks and got no
       error, and every line reads back.
   * - ``all_hit_mix_din_loop``
     - ``all_hit_mix`` with the mesh stop sending each data-in beat 2 cycles
       after the credit that it uses, the latest that the interface allows.
       The test checks that the block returns each credit 2 cycles after its
       beat, that the shortest loop seen at the ports is 4 cycles, and the
       target of 0.875 lookups a cycle.
   * - ``all_hit_mix_din_loop_long``
     - the same with the credit used 4 cycles after it arrives (a loop of 6
       cycles), longer than the interface allows. This is a characterization
       run. It reports the lookup rate without checking the target, and it
       still checks data, coherence, the read-hit latency and the credit
       return.
   * - ``all_hit_mix_two_domains``
     - ``all_hit_mix`` with two domains, each given enough chunks for one own
       line per set (four on the large build). It reports the lookup rate
       without a target and checks that no access misses. The large build
       reached 3,500 first lookups in 4,000 cycles (0.875) and the small
       build too, in the simulator and in Verilator.
   * - ``owner_write_range``
     - owner writes of both tables. The lowest and highest domains of the
       build and FREE are taken. On the small build, domains 16, 17 and 63
       are refused with PSLVERR at the wait of a plain register write, leave
       the entry, ``TBL_DATA`` and ``TBL_INDEX`` as they were, and log one
       ``ErrRegister`` event each at the offset of ``TBL_DATA`` with
       ``IRQ_STATUS.ERROR`` set. FREE is taken whatever the domain bits
       hold. A refusal completes at once inside a migration window and
       during FLUSH_DOMAIN, and the owning domain still places and hits
       lines in a block whose write was refused. The large build's field
       names no domain past its 64, so there only the accepted writes are
       checked.
   * - ``owner_index_range``
     - owner and map writes that name a chunk past the build's count, as
       ``CFG_SETS`` and ``CFG_WAYS`` give it. On the small build the LLC owner
       table is written at ``INDEX`` 32, 37, 40 and 127 and the filter owner
       table at 64, 69, 72 and 127, which fold by their low bits onto a block
       of domain 2, a free block, another block of domain 2 and the last
       block. Each write gives the block to domain 3 and must complete with
       PSLVERR after two wait states, close no block (``llc_any_closed`` and
       ``sf_any_closed`` stay low), leave ``TBL_DATA`` and ``TBL_INDEX`` as
       they were, log one ``ErrRegister`` event at the offset of ``TBL_DATA``
       and leave the folded block's owner. An in-range owner write right
       after each refusal must be taken and close its block. Map writes of
       slot 1 with physical chunks past the count (the same four values of
       each array, domain 2 restoring) must complete with PSLVERR, close no
       block and log one ``ErrRegister`` event, with ``TBL_DATA`` holding the
       written data, and an in-range map write after each must be taken. The
       table refuses a map write in its migration slot, so each refused map
       write must complete after 8 to 15 wait states, the wait of a table
       access in the interface specification (Register map, Wait states),
       and not after the two of an owner refusal. Each refused map write
       starts one cycle later in the frame than the one before, so the eight
       of the small build must reach both 8 and 15. Every owner entry
       of the build is read back before and after, and every map entry after the map writes, and
       compared with what the test wrote. The ``TBL_INDEX`` write that
       precedes an owner write past the count must itself be refused, because
       the table refuses the read of a chunk out of range. The large build's fields name no chunk past its 128, so
       there only the in-range writes and the two owner sweeps are checked.

Tracker timing tests
--------------------

These tests measure the invalidation time and the reservation change of the
interface specification (Invalidation time, Trackers and reservations) and
check that a reservation holds while the others change. Every request of
them is checked by the reference model.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``invalidate_all_sharers``
     - every core of the build reads one line, so that each holds it S, and
       core 0 sends UPGRADE. Then the line is written back, shared by every
       core again, dropped silently by core 0, and core 0 sends RD_UNIQUE,
       whose data comes from the LLC. The cores answer each snoop in the
       next cycle (d = 1). Each request must send one SNP_INV to each of the
       other k cores and get one answer from each, its snoops must leave at
       least one every two cycles, and its grant (GRANT, or beat 0 of the
       data) must follow its flit on the request link within
       36 + 2 (k - 1) + d cycles.
   * - ``reservation_change_latency``
     - domain 3 has a reservation of 8, and domain 1 holds 32 trackers with
       read misses that memory answers after 6,000 cycles, so 16 trackers
       are free. ``RESERVE[2]`` is raised from 0 to 8, which the 8 free
       trackers beyond domain 3's reservation cover. No request can wait
       for such a raise, because domain 2 could take a tracker before it,
       so one read of domain 2 and then four of domain 1 are sent after the
       write's PREADY. Domain 2's credit must come within 8 cycles of
       PREADY, or within the read's own flit-to-credit time (measured on
       domain 1's first read) after its flit if that is later, and domain
       1's reads must get no tracker. Domain 2 then takes its other 7
       reserved trackers. ``RESERVE[3]`` is lowered to 0, and domain 1's
       four waiting reads must take trackers, the first credit within 8
       cycles. Last, ``RESERVE[2]`` is raised to 13 with 4 trackers free,
       and domain 2 sends 5 reads and domain 1 4 more. No request may get a
       tracker for at least 400 cycles and until the first CompAck, domain
       2's read must issue before any of domain 1's, the first credit must
       come within 8 cycles of the CompAck that retires the last of domain
       1's 36 trackers, and all 9 reads must get trackers.
   * - ``reservation_hold``
     - domain 3 keeps a reservation of 8 and at most 6 requests open, and
       sends RD_UNIQUE of its own lines, which hit, and WRITEBACK of lines
       granted at least 64 cycles before. Domain 1 keeps 40 read misses open
       with a 600-cycle memory, and domain 2 reads its own lines, which hit,
       with 8 requests open. The reservations of domains 1, 2 and the idle
       domain 4 are then changed 40 times through the register port, each
       lowering written before the raise that it pays for: a part of one
       domain's reservation moved to another, every spare tracker given to
       domain 4 and taken back, and the sequence of row T1 of the design
       review (domain 2 raised to every spare tracker, a burst of domain 2's
       read misses, and while they take trackers domain 2 lowered twice and
       domain 1 raised by what domain 2 gave up). Every WRITEBACK and read of
       domain 3 must wait no longer than the bound below, and domain 1 must
       wait more than 100 cycles on average for its first issue, which shows
       that the pool was exhausted.

Each WRITEBACK of domain 3 in ``reservation_hold`` is measured from its flit
on the request link to its WB_PULL on the completion link, and each read
from its flit to its first issue. The bound is derived from the interface
specification as follows:

#. The request enters the 16-entry request queue. Domain 3 holds fewer
   trackers than its reservation, so a tracker is free for it whatever the
   other reservations are, and the request is eligible from its arrival.
   The queue hands out one tracker a cycle, oldest eligible request first,
   so at most the 15 older requests of the queue go first.
#. A write-back's tracker then sends WB_PULL. The completion link is granted
   round-robin among the trackers (Interface specification, FLUSH_DOMAIN),
   and in this test only domain 3's own write-backs use it, because domains
   1 and 2 send only reads, whose grants travel with their data. At most 5
   other requests of domain 3 are open, so at most 5 completions go first.
#. A read's tracker issues its first pass. The issue slots are granted
   within the wait bound of the interface specification (FLUSH_DOMAIN), and
   the first pass of a read books data-out cycles, so the pass waits at most
   1,179 cycles, the booking pass-issue term.
#. The rest is the latency of the same request on the idle block, W0 = 8
   cycles from the flit to WB_PULL and R0 = 5 from the flit to the first
   issue on both builds. The test measures both first, with domain 3 alone
   and one request at a time, and fails if either is longer, so a slower
   idle path cannot widen the bounds.

The bounds are therefore W0 + 15 + 5 for a WRITEBACK and R0 + 15 + 1,179 for
a read.

.. list-table:: Tracker timing figures (simulator and Verilator)
   :header-rows: 1

   * - Figure
     - Bound
     - Large
     - Small
   * - ``invalidate_all_sharers``: UPGRADE, request to GRANT
     - 97 large, 49 small
     - 88
     - 39
   * - ``invalidate_all_sharers``: RD_UNIQUE, request to beat 0
     - 97 large, 49 small
     - 87
     - 40
   * - ``invalidate_all_sharers``: first to last snoop
     - 2 (k - 1)
     - 60
     - 12
   * - ``reservation_change_latency``: covered raise, PREADY to the
       credit of a read sent after PREADY (flit 2 cycles after PREADY)
     - 8
     - 6
     - 6
   * - ``reservation_change_latency``: lowering, PREADY to the credit
     - 8
     - 5
     - 5
   * - ``reservation_change_latency``: waiting raise, first CompAck to
       the first credit
     - none given
     - 11
     - 11
   * - ``reservation_hold``: longest WRITEBACK wait of domain 3
     - W0 + 20 = 28
     - 19
     - 19
   * - ``reservation_hold``: longest read wait of domain 3
     - R0 + 1,194 = 1,199
     - 45
     - 50

The step bounds of the invalidation time and the 8 cycles of a reservation
change were written into the interface specification 3 cycles above the
figures first measured, which the table repeats, except for the covered
raise, whose figure is measured on a read sent after PREADY. The interface
specification gives no bound from the retirement of a tracker to the effect of
a waiting raise, so the test checks the spec's bound of the last retirement of
the trackers held beyond the reservations and reports the time from the first
CompAck. The rows of
``reservation_hold`` were measured again on commit 99ec6e9. In
``reservation_hold`` domain 1 waited 245 cycles on average
for its first issue on the large build and 195 on the small build. With
domain 3's reservation set to 0 in a copy of the test, its write-backs waited
up to 170 cycles on the small build and the test failed, so the check sees a
domain that gets no reserved tracker. The test does not show whether the T1
sequence opened the window of row T1, because the reservations in use cannot
be seen at the ports, and the longest write-back wait of domain 3 stayed 8
cycles below its bound on the large build and 7 on the small build.

Same-set pipeline tests
-----------------------

These tests send passes of one physical LLC set into the tag pipeline as
close together as the issue hold allows. The home never issues two passes of
one domain in adjacent cycles, so passes of one domain to one set are counted
two cycles apart, where the write of the first at P5 has reached the arrays
when the second looks up at P4, and passes of two domains to one set are
counted in adjacent cycles. The testbench takes the pairs from the
observation port, which names the requester of every pass, by the kinds of
the two passes. Every test also counts the pairs of one domain's tracker
passes in adjacent cycles, whatever their sets, and fails if there is one. The
reference model checks every grant, the mesh stop model checks that every
read hit returns its first beat 9 cycles after its issue, and every line is
read back at the end.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``same_set_back_to_back``
     - domain 1 owns two columns of chunk 0 (8 ways), and every core sends
       random reads, upgrades, write-backs, silent drops and stores on lines
       of one set: 1,500 requests on 8 lines, 1,500 on 12 lines, and 1,500
       on 16 lines of which each core takes only its own unique and writes
       them back. There must be at least 100 read hits and 50 memory reads,
       and at least 20 pairs two cycles apart each of a read and a
       write-back, of a fill with another pass and of a fill and a
       write-back, and at least 5 each of a
       snoop-data pass (RD_SHARED of a modified line, which writes the
       filter and the LLC) and of an UPGRADE with another pass.
   * - ``same_set_folded_chunks``
     - logical chunks 0 and 1 of domain 1 are both mapped to chunk 0 in both
       arrays, and lines of the two with the same tag and chunk offset are
       used. The second chunk's line must miss after the first chunk's is
       placed, and 16 reads of the two, sent in pairs back to back, must all
       hit. Even cores then work on 6 lines of logical chunk 0 and odd cores
       on the 6 lines of logical chunk 1 with the same tags (3,000
       requests), with at least 100 pairs of passes of the two logical
       chunks two cycles apart and at least 100 read hits.
   * - ``same_set_two_domains``
     - domains A and B own different columns of chunk 0, and all lines of
       both lie in one physical set (A has 4 ways and 8 lines, B 8 ways and
       12 lines). A's fixed trace of 300 steps, one request at a time as in
       ``noninterference``, runs alone and then while B's cores send
       requests on B's lines at 70 % of cycles. A's outcome of every request,
       its memory reads in order and the lines it wrote to memory must be
       the same in both runs, with at least 100 pairs of A's and B's passes
       back to back and at least 100 read hits.
   * - ``same_set_own_window``
     - domain 1 owns columns 0 and 1 of chunk 0 and column 0 of chunk 1. 32
       lines of logical chunk 0, half of them dirty, are moved from column 0
       to column 1 by an LLC MIGRATE while every core sends random requests
       on three lines at each offset of logical chunk 1 in chunk 1. The
       window must hold for 1,296 cycles, at least 200 passes of domain 1
       must enter the pipeline during it, at least 50 of its reads must be
       hits during it, each at exactly 9 cycles, at least 20 pairs of its
       passes to one set must be two cycles apart, and no pass of logical
       chunk 1 may be issued twice. The moved lines must hit afterwards
       without a memory read.

The figures below were measured on commit 0fd7555. They are the same in the
simulator and in Verilator, because the stimulus comes from the tests' own
generators.

.. list-table:: Same-set figures
   :header-rows: 1

   * - Test
     - Figure
     - At least
     - Large
     - Small
   * - ``same_set_back_to_back``
     - pairs of a read and a write-back, two cycles apart
     - 20
     - 847
     - 882
   * - ``same_set_back_to_back``
     - pairs of a fill and a write-back, two cycles apart
     - 20
     - 45
     - 42
   * - ``same_set_folded_chunks``
     - pairs of the two logical chunks, two cycles apart
     - 100
     - 3,159
     - 4,184
   * - ``same_set_two_domains``
     - pairs of A and B, adjacent
     - 100
     - 347
     - 351
   * - ``same_set_two_domains``
     - A's requests in its 300 steps, alone and beside B, every outcome
       equal
     - equal
     - 164 and 164
     - 156 and 156
   * - ``same_set_own_window``
     - passes of domain 1 during its window, read hits among them
     - 200, 50
     - 648, 92
     - 648, 107
   * - ``same_set_own_window``
     - pairs of domain 1 in one set, two cycles apart
     - 20
     - 54
     - 41
   * - all four
     - pairs of one domain's passes in adjacent cycles
     - none allowed
     - 0
     - 0

Every read hit of the four tests returned its first beat after 9 cycles.

Issue hold tests
----------------

The home never issues two passes of one domain in adjacent cycles, and a held
pass keeps its age (Microarchitecture, Home and pipeline). These
tests check the rule and its consequences at the ports. Each of them, and each
of the two protocol tests below, also watches the observation port for the
whole run and fails if it sees two passes of one domain in adjacent cycles
(``MEASURE same_domain_adjacent_passes``).

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``hold_single_domain``
     - domain 1 alone owns column 0 of chunks 0 and 1, and every core runs the
       traffic of ``all_hit_mix`` on lines of its own, 32 lines in 32 sets
       (one a core on the large build, four on the small). Once every line is
       placed and after 1,000 cycles of steady state, the test counts the
       passes of 500 whole frames (4,000 cycles). The count must lie between
       the floor and the ceiling below, no pass may follow another in the next
       cycle, reads and write-backs must be within a factor of two of each
       other, and at least 500 reads must hit in the window, each with its
       first beat at 9 cycles, and none may miss.
   * - ``hold_address_independent``
     - two pairs of runs of domains A and B, each run from reset with the same
       partitions, generator seeds and start cycle. A's four cores take their
       eight lines with RD_UNIQUE and write them back in a fixed sequence, one
       step every 4 cycles for 1,440 steps, and every access hits. In one run of a pair all of
       A's lines have chunk offset 5, and in the other each has an offset of
       its own, so that consecutive lines differ in it. B's other cores read,
       store and write back their own lines at 70 % of cycles, and B's first
       lines lie in the physical sets of A's offset-5 lines. In the first pair
       A owns column 0 of chunks 0 and 1 and B the other columns. In the
       second pair A's logical chunks 0 and 1 are folded onto its columns 0
       and 1 of chunk 0, so A's offset-5 lines share one physical set and its
       other lines lie in different sets of that chunk, and B owns columns 2
       and 3 of chunk 0 and all of chunk 1. Within a pair, every request,
       pass, completion, snoop, data beat (with its data) and memory access
       of B must come in the same cycle in both runs, and so must A's, without
       addresses and data. Each run needs at least 100 passes of B issued
       right after a pass of A, in the offset-5 runs at least 50 of them in
       A's physical set, and at most one pair in ten of A's consecutive
       passes may share the offset in the other runs.
   * - ``hold_turn_kept``
     - domain 1 (every fourth core) has a reservation of 3 trackers and works
       on at most 3 of its 8 lines at a time, all at chunk offset 5. It takes
       a line with RD_UNIQUE or RD_SHARED and writes it back, and sends each
       request 12 cycles after the previous one of the line completed, so
       that it finds a tracker at once and takes the place of the one that
       retired. Domains 2 to 4 run the all-hit mix with up to 44 requests
       open, so that every request gets a tracker when it arrives. After 9,000
       cycles FLUSH_DOMAIN of domain 1 runs beside the traffic and must end
       within the flush bound of the test plan (C the domain's cores, P = 8,
       two blocks of each array), and the domain must then have no slot or
       blocks and every line must read back. For each first pass of domain 1
       the test takes the cycle from which it could issue: for a read the
       cycle in which its request credit came back plus 2, and for a
       write-back the second pulled beat plus 4. These are the delays to the
       pass on the idle block, which the test measures first with the domain
       alone and fails if either is longer. From that cycle to its issue,
       the passes of other trackers are counted, and there must be at most
       95 of them. The ports do not show the block's room, and the test does
       not follow the data-out credits, so every slot is counted, which is
       stricter than the bound. The wait of a write-back must stay within
       the room pass-issue term of 5,221 cycles, and that of a read within
       the booking pass-issue term of 1,179 cycles. At least 200 first passes must be checked, and at
       least 20 of them must have waited through the cycle after a pass of
       their own domain. No pass may issue in the cycle after a pass of its
       own domain.
   * - ``adjacent_pass_same_set``
     - case 14 of the pipeline protocol model. Domain 1 has one LLC column of
       chunk 0. In each of 12 sets line A is placed by a write-back of its
       unchanged value (only a write-back leaves a line that no filter entry
       lists, so A is dirty with its memory value), then three more lines, so
       that A is the least recently used way. Core 1 misses on line B of the
       set, and core 0's RD_SHARED A is sent so that its first pass is ready
       from 2 cycles before to 1 cycle after B's fill issues, from the delays
       measured on the idle block. A's first pass must never issue next to
       the fill, and in a round in which it was ready by the cycle after the
       fill and issued after it, it must issue at least 2 cycles after the
       fill. Core 0 must read A's memory value and another core B's. At least
       one round must have A ready beside the fill that replaced it.
   * - ``adjacent_other_domain_row``
     - case 15. Domains 1 and 2 own columns 0 and 1 of chunk 0. In each of 14
       sets core 2 of domain 2 reads line E, which the LLC then holds clean,
       and stores to it, core 0 of domain 1 misses on line A of the same set,
       and core 2's WRITEBACK of E is timed so that its pass issues from 3
       cycles before to 3 cycles after A's fill. The backdoor must then find
       A's way clean and E's way dirty. Domain 2 then reads five more lines of
       the set, and if E has been evicted, memory must hold core 2's value. E
       must read back with that value and A with its memory value. At least
       one round must have the fill in the cycle after the write-back pass,
       one in the cycle before it, and one in which E was evicted.

One domain gets at most 4 passes in any 8 consecutive cycles. Slot 7 carries
no home pass, and the other 7 cycles fall into at most two runs, in each of
which no two of the domain's passes are adjacent. The floor of
``hold_single_domain`` follows from the rest of the rule. The arbiter is
work-conserving and a held pass can issue in the next cycle, so while a pass of
the domain waits in every cycle the domain issues in slots 0, 2, 4 and 6 of
every frame. Slot 0 is never held, because slot 7 issues no home pass. The
test keeps a pass waiting in every cycle, with up to 32 requests open against
at most 4 passes a frame, so the floor equals the ceiling: 2,000 passes in the
500 frames, 0.5 lookups a cycle.

The figures below were printed by ``dv/run_tests.py`` with ``--only`` naming
these five tests, as ``make test`` runs it, on the tree with the issue hold.
They are the same in the simulator and in Verilator, because the stimulus
comes from the tests' own generators. The rows of ``hold_address_independent``
were measured again on commit 99ec6e9, which holds the class pointers and
kept masks of the issue arbiter, the forwards of the data-out link and the
booking pass issue term. Those of ``hold_turn_kept`` were measured in
Verilator on commit 0fd7555, whose arbiter gives every cycle that could book
to a read.

.. list-table:: Issue hold figures
   :header-rows: 1

   * - Test
     - Figure
     - Target
     - Large
     - Small
   * - ``hold_single_domain``
     - lookups a cycle (reads and write-backs a cycle)
     - 0.5
     - 0.500 (0.250, 0.250)
     - 0.500 (0.250, 0.250)
   * - ``hold_address_independent``
     - B's events in each run of a pair, all equal
     - equal
     - 14,374 and 14,374 in both pairs
     - 9,882 and 9,882 in both pairs
   * - ``hold_address_independent``
     - passes of B right after a pass of A, and in A's set (two chunks;
       folded chunk)
     - 100, 50
     - 892, 190; 892, 66
     - 619, 312; 619, 316
   * - ``hold_turn_kept``
     - first passes of domain 1 checked, and the most passes of other
       trackers while one of them waits
     - 200, 95
     - 885, 55
     - 900, 36
   * - ``hold_turn_kept``
     - longest wait of a first pass of domain 1, write-back and read (cycles)
     - 5,221, 1,179
     - 63, 11
     - 41, 23
   * - ``hold_turn_kept``
     - first passes that waited through the cycle after a pass of their
       domain, and the longest wait among them
     - 20, 5,221
     - 234, 63
     - 355, 41
   * - ``hold_turn_kept``
     - FLUSH_DOMAIN time (cycles)
     - the flush bound
     - 4,815 of 12,568
     - 4,115 of 11,490
   * - ``adjacent_pass_same_set``
     - rounds with A ready beside the fill that replaced it
     - 1
     - 3
     - 3
   * - ``adjacent_other_domain_row``
     - rounds with the fill one cycle after and one cycle before the
       write-back pass
     - 1, 1
     - 1, 3
     - 1, 3

No test saw two passes of one domain in adjacent cycles, and every read hit
returned its first beat after 9 cycles.

The home unit testbench checks the wait bound of the issue arbiter in two
more tops, which drive the arbiter through the home engine and see every
grant with its tracker on the issue port. A tracker pass is ready from the
release of the held port, or from 2 cycles after its turned-back pass
reached P5. A back-invalidation pass is ready from its first valid cycle.
For every tracker grant, and for every pass still waiting at the end, the
testbench counts the issue slots from the ready cycle to the grant in which
the pass has its resources (every slot for a pass that books no data-out
cycles, and a slot with the data-out credit flag for one that does). The
testbench keeps room high, so a write-back has its resources in every slot
and no room waits enter its term. In those slots it counts the grants as
follows:

.. list-table:: Wait bound of the unit tops
   :header-rows: 1

   * - Count
     - Limit
   * - grants of other trackers
     - (N - 1) + (K + 1) = 95
   * - grants of each other tracker whose pass was ready by the ready cycle
     - 1
   * - grants of tracker or back-invalidation passes ready from the ready
       cycle on, or with no known ready cycle
     - K + 1 = 48
   * - slots with the resources
     - 2 (N + K + 1) + 1 = 193
   * - cycles of a pass that books no data-out cycles
     - 229

A grant whose ready cycle equals that of the waiting pass counts both as
waiting before it and as younger, which makes both limits stricter. Each top
also fails when no pass waited behind a grant of another tracker.

``unit/home_turn`` keeps the case of design review row A6. Two write-backs
of domains 2 and 3 first run to completion. Write-backs of domain 1 then take
trackers 0 and 1, and eight of domains 2 and 3 take trackers 2 to 9. Every
line is closed and the commit stays high for 300 cycles, so each pass is
turned back and its tracker asks again. The first tracker of domain 1 must be
granted at least 10 times, and the second must at least once wait through
the cycle after a grant of the first.

``unit/home_slots`` keeps the cases where back-invalidation passes and the
issue hold meet. The testbench drives the back-invalidation port itself. It
offers each queued pass from a given cycle, but never in the cycle after a
pass is taken, because the buffer reloads its output for a cycle. The results
of these passes are not returned to the home. Each run starts after a reset,
parks its passes behind the held port and releases the port at slot 0. The
first two runs park two write-backs of domains 2 and 1, a read of domain 0,
a read of domain 1 and two reads of domain 3, with back-invalidation passes
of domain 0 and of domain 1 (first run) or 4 (second run). The third run
keeps the case of design review row A8. Two read hits of domains 5 and 1 find
no free back-invalidation entry, so their trackers wait with filter updates,
and reads of domains 1, 6 and 7 take trackers 2 to 4. Back-invalidation
passes of domains 9, 1 and 12 are queued, and the data-out credits are
withheld in slot 0 only. Every pass must be granted within the 24 cycles of
the run, and in the third run both updates must issue as filter updates.
Each run prints how many passes of the waiting pass's own domain issued
ahead of it.

``unit/home_issue`` drives ``rl_home_issue`` of the small build alone, with no
home engine around it. The testbench plays the trackers and the
back-invalidation buffer by the arbiter's input rules: a waiting pass keeps
asking with its domain and kind, a tracker loads its pass at least a cycle
before it asks and does not ask in the cycle after its grant, all four fresh
copies are equal, and no pass books both data-out cycles and room. Each case
starts after a reset. A pass of domain 1 waits without its resources while
younger filter updates of its domain are granted 47 times, which makes it
urgent, and the case then checks the cycle in which that pass is held. The
migration slot's ``op_ready_i`` gap is driven during these grants and not
in the checked cycles.

.. list-table:: Cases of ``unit/home_issue``
   :header-rows: 1

   * - Case
     - Held pass and what holds it in cycle n + 1
     - Expected in cycle n + 1
     - Expected in cycle n + 2
   * - a
     - the urgent write-back, after an older read of its domain that is
       granted in cycle n when credits and room come
     - a write-back of domain 2 or 3, which book room and wait with room
     - the urgent write-back
   * - b
     - the write-back, after a back-invalidation pass of its domain
     - no room booking
     - the urgent write-back
   * - c
     - the urgent read, after an older urgent write-back of its domain that
       is granted in cycle n when room comes
     - the filter update of domain 4 and no read of domains 2 and 3, with
       credits
     - the urgent read, with a booking

An urgent pass keeps back every younger pass of its domain, so case b makes
the write-back urgent with 46 grants of its domain and a 47th overtake by a
read of domain 4, granted while the write-back has room. The
back-invalidation pass is offered beside that read. The overtake is counted
a cycle late, so the pass issues in cycle n, before the write-back turns
urgent, and holds it in its first urgent cycle. A case that does not reach
its held cycle in this way fails.

In every cycle of every case (case d) the testbench checks that at most one
pass is granted and only to a tracker that asks, that ``op_o`` is the granted
pass, that ``book_o`` is raised exactly with an issued read and only with
``can_book_i``, that no two bookings and no two passes of one domain issue in
adjacent cycles, and that a pass that books room issues only with ``room_i``.
Each case prints its cycles and grants. Case a fails on an arbiter whose
held urgent pass keeps back every younger room booking.

Miss latency under hit traffic
------------------------------

``miss_under_hit_stream`` checks that a domain's misses and write-backs
complete within a bound while every other core keeps the pipeline full of
hits. Domains 1 to 4 each own two blocks of both arrays, and domain 1 sends
from the cores with core % 4 = 0 (8 cores on the large build, 2 on the
small) and has a reservation of 8 trackers. The other cores (24 on the large
build, 6 on the small) run the traffic of ``all_hit_mix`` on lines of their
own, 4 lines a core on the large build and 16 on the small, so each core keeps
as many reads open as its lines and its 8 transactions allow. The hit
traffic runs in two phases of 8,000 cycles. In the first phase the cores read
their lines with RD_SHARED as ``all_hit_mix`` does in its read-only part, and
each line is dropped once granted, so it is read again at once. A RD_UNIQUE
hit is granted M, which the core can give up only with a WRITEBACK, so the
first phase has no RD_UNIQUE. In the second phase the cores run the all-hit
mix of reads and write-backs. Throughout both phases domain 1 keeps 4
requests open: a WRITEBACK of a line that it holds modified, or else an
RD_SHARED or RD_UNIQUE (one in two) of a line that no core has read before,
which misses to the 80-cycle memory. A read granted E is dropped, and one
granted M is stored to and later written back.

Each request of domain 1 is timed from its flit on the request link to its
completion at the core (the second data beat of a read, WB_DONE of a
write-back). It must complete without error, a read with the reference
model's data and state E for RD_SHARED or M for RD_UNIQUE (no core holds the
line). Every line must read back its latest value at the end. The bound adds
the waits that the interface specification allows on each step
(FLUSH_DOMAIN, Transfer rules, Per-address order and Limits of isolation) to
the fixed times of the pipeline and of the testbench's models:

.. list-table:: Bound of a request of domain 1
   :header-rows: 1

   * - Step
     - Cycles
     - Reason
   * - request queue
     - 16
     - domain 1 holds fewer trackers than its reservation, so its request is
       eligible on arrival and waits at most for the 15 older requests of
       the queue, one a cycle
   * - first pass of a read
     - 1,179 + 11 = 1,190
     - the booking pass-issue term (FLUSH_DOMAIN) and the stages P0 to P10
   * - memory read
     - 47 + 80 + 2 x 48 = 223
     - one AR of every other tracker, the read latency, and two read beats of
       every tracker (the line was never written, so no write goes first)
   * - forward of the fill
     - 11 + 9 = 20
     - the credits of the reads issued before the fill was ready, and the
       fill's own wait of at most 9 cycles to its beat 0 (Transfer rules, and
       Flush time bound above)
   * - beat 1 of the fill
     - 1
     - the two beats of a line go in consecutive cycles (Transfer rules), and
       the forward term ends with beat 0
   * - line held before a WRITEBACK
     - 5,232 + S + 240 + 130
     - the read that granted the line holds it until its fill pass has
       placed it (Per-address order), and that pass waits the room
       pass-issue term of 5,221 cycles and the stages. A filter victim of domain 1's own misses can
       then make a back-invalidation entry of the line, which the WRITEBACK
       waits behind before its WB_PULL (Per-address order). The entry takes
       the snoop round S = (48 + 16) x C + 3 + 4 of the flush bound with C
       the domain's cores, a pass for the core's data (the pass-issue term
       of 229 cycles and the stages), and a write-back
       buffer entry (130, as in the flush bound) for the write to memory,
       because the specification does not say whether the entry ends before
       that write
   * - WB_PULL or WB_DONE
     - 47 + 1 = 48
     - one completion of every other tracker on the completion link, which
       is granted round-robin among the trackers (FLUSH_DOMAIN), and its own
   * - pulled beats of a write-back
     - 2 x N + 4
     - the mesh model sends the pulled lines of the cores in turn, so one
       line of every core (N of them) and the data-in credit loop
   * - pass of a write-back
     - 5,221 + 11 = 5,232
     - the room pass-issue term and the stages P0 to P10
   * - links
     - 2
     - the request flit into the queue, and the last beat or WB_DONE to the
       core

A read miss needs its first pass, the memory read and the forward of its
fill. Its grant travels with the fill, which goes to the requester before the
fill pass, so no completion flit is added. The forward term counts from the
last read beat, which the bound takes as the cycle in which the block has
the line ready, because the specification gives no delay between them.
Domain 1 reads only lines that no core has read before, so no tracker or
back-invalidation entry holds the line ahead of the read. Its bound is
16 + 1,190 + 223 + 20 + 1 + 2 = 1,452 cycles on both builds. A WRITEBACK
waits for its line, then needs WB_PULL, its pulled beats, its pass and
WB_DONE. No other core requests domain 1's lines, so only the read that
granted the line and one back-invalidation entry can hold it. With C = 8
(S = 519) and N = 32 the bound is
16 + 6,121 + 48 + 68 + 5,232 + 48 + 2 = 11,535 cycles on the large build, and
with C = 2 (S = 135) and N = 8 it is
16 + 5,737 + 48 + 20 + 5,232 + 48 + 2 = 11,103 on the small build. The wait for a request credit
comes before the flit and is not bounded, because the credits come back as
the other domains' requests get trackers. The test reports it. When the
traffic stops, the test waits for the larger of the two bounds and then fails
for each request of domain 1 that has not completed. It also fails when fewer than 5
requests of any kind complete in a phase, or when the cycle watchdog ends
the run.

``miss_under_hit_stream`` passes on both builds in the simulator and in
Verilator, which print the same figures, at the suite's seeds 90 and 5. On
the idle block a miss took 106 cycles (RD_SHARED) and 105 (RD_UNIQUE) and a
WRITEBACK 27, from the request to its completion. No request of domain 1 went
over its bound or was left open at the end.

.. list-table:: Longest request of domain 1 beside the hits, seed 90 (seed 5), on commit 0fd7555
   :header-rows: 1

   * - Phase
     - Build
     - RD_SHARED
     - RD_UNIQUE
     - WRITEBACK
     - Bound (read, write-back)
   * - read hits
     - large
     - 187 (187)
     - 187 (187)
     - 25 (25)
     - 1,452, 11,535
   * - read hits
     - small
     - 187 (187)
     - 191 (191)
     - 33 (31)
     - 1,452, 11,103
   * - all-hit mix
     - large
     - 171 (169)
     - 150 (183)
     - 124 (146)
     - 1,452, 11,535
   * - all-hit mix
     - small
     - 155 (175)
     - 159 (139)
     - 98 (100)
     - 1,452, 11,103

At seed 90 a request waited at most 87 cycles (large) and 15 (small) for its
request credit, and the block granted 0.459 requests a cycle over both phases
on the large build and 0.458 on the small build. Before the arbiter with
ages, the test was also run in the simulator and in Verilator at seeds 2 to
22 on the small build and 2 to 10 on the large build, and every run passed
with the same figures in both. The longest read took 234 cycles (small, seed 18) and
225 (large, seed 10), and the longest WRITEBACK 86 and 120. Before the
forward rule of the data-out link, a miss whose first pass had issued could
wait until the hit traffic stopped, more than 8,000 cycles, because read hits
issued every other cycle booked every link cycle and the fill never found two
free ones (design review, Data-out forwards).

Write-queue race tests
----------------------

Cases 11 and 12 of the pipeline protocol model need a line's data to wait in
the data array's write queue while a later operation reads its way. The queue
drains in every P5 without a data access (Microarchitecture, Room bookings),
and the close and row-read slots of a window leave the data port free, so
both tests keep the port busy and place other entries in the queue ahead of
the raced one. They count the rounds in which the race really happened, and
use the backdoor to see it: the data RAM of the way is read every cycle, and
the race happened when the way's tag changed again before the RAM held the
queued value.

Domain 1 sends from the cores with core % 4 = 0, each of which may hold 16
requests and 16 write-backs, and has a reservation of 12 trackers. Domains 2
to 4 run the traffic of ``all_hit_mix`` on the other cores below 8, with 12
lines a core, from 300 cycles before each race until it ends, and the
remaining cores of the large build are idle. A core holds at most four
write-backs, so it needs more lines than that to go on reading while its
write-backs wait. In the same cycles two cores of domain 1 (one in the small
build), other than the one that sends the raced lines, read, store and write
back one line each of logical chunk 1 at offsets 8 to 13, so that domain 1's
own slots carry data accesses too. Before each round, one pusher line of
domain 1 is held modified out of the LLC in each of six sets of logical chunk
1 (offsets 1 to 6) that hold four dirty lines. Every pusher line must read
back its latest value after the round. Both tests also fail if the
observation port shows two passes of one domain in adjacent cycles.

The raced passes are lined up on the data-in link, so that their timing does
not depend on where the other domains' read hits and write-backs fall. Domain
1's own hits pause, and once its cores have no write-back open, the mesh model
holds the data-in lines of domain 1's cores while the other domains' lines go
on. The pushers' WRITEBACKs are sent, then the raced ones, each once the one
before it has been pulled, so that every core's lines stand in the order in
which they were sent. The other domains' lines are held 12 cycles before domain
1's go, so that their write-back passes have issued by then. Domain 1's lines
then go with the link's round robin at core 0, one line of each core in turn.
Their passes issue about two cycles apart in the order sent, with the other
domains' read hits between them, and each pusher allocates over a dirty victim
and leaves its entry in the queue ahead of the raced entry. The other domains'
lines go again once the last raced line has left its core, and their
write-back hits then keep the data port busy. Domain 1's hits resume at the
same time.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``window_takes_queued_write``
     - case 11. Domain 1's logical chunk 0 is moved by MIGRATE between
       column 0 of LLC chunks 0 and 1, one way and then back, in 16 rounds. In
       each round a core takes the target line with RD_UNIQUE, and four dirty
       lines are then placed in the source set at offset 0, which pushes the
       target out of the LLC. Ways 1 to 3 are read in that order, so that
       way 0 is the least recently used. Six pushers go ahead of the
       target's WRITEBACK, which then allocates way 0 over a dirty victim and
       queues its data. The blocks close in a migration slot, so CMD_CTRL is
       written in the cycle of the 8-cycle frame in which a calibration
       MIGRATE at the start wrote it, and the blocks then close as long after
       it as they did then. The held lines are let go so that the target's
       pass comes 2, 3, 4 or 5 cycles ahead of the close, in turn, aimed with
       the median delay from the release to that pass in the earlier rounds
       (20 cycles in the first round). The move read of way 0 is the first of
       the window. The source way must never take the target's value after
       the move read, the window must hold for 1,296 cycles, the target and
       the three other lines must read back their latest values, and memory
       must hold the latest value of the target's victim. At least one round
       must have the target's data still queued when the move read came.
   * - ``allocation_busy_way``
     - case 12. In each of 16 sets of domain 1's one LLC column, a core takes
       lines Z and W with RD_UNIQUE, and four dirty lines are then placed in
       the set, which pushes Z and W out of the LLC. The lines of ways 1 to 3
       are taken with RD_UNIQUE in that order, so that way 0 is the least
       recently used. Six pushers go ahead of Z's WRITEBACK, which then
       allocates way 0 over a dirty victim, and the lines of ways 1 to 3 are
       written back behind it, which makes way 0 the least recently used
       again, because a victim pick never offers the way that its column used
       last. W's WRITEBACK follows, right behind the last of them in even
       rounds. In odd rounds W's line is held for 7 or 9 cycles once the third
       line has left its core, while the other domains' lines use the link.
       W must take way 0. Memory must hold Z's value and that of its victim,
       and every line must read back its latest value. At least one even and
       one odd round must have Z's data still queued when W's pass picked the
       way.

The figures below were printed by the simulator at the suite's seed of each
test (63 and 64) and at seeds 5 and 17. Verilator printed the same figures
for ``window_takes_queued_write`` at seed 63.
Each count is of 16 rounds, 8 of them even and 8 odd in
``allocation_busy_way``.

.. list-table:: Write-queue race figures (suite seed, seed 5, seed 17)
   :header-rows: 1

   * - Test
     - Figure
     - Target
     - Large
     - Small
   * - ``window_takes_queued_write``
     - rounds with the target's data still queued at the move read
     - 1
     - 3, 3, 3
     - 3, 2, 5
   * - ``allocation_busy_way``
     - rounds with Z's data still queued at W's pass, W right behind
     - 1
     - 8, 8, 8
     - 8, 6, 6
   * - ``allocation_busy_way``
     - rounds with Z's data still queued at W's pass, W later
     - 1
     - 5, 4, 6
     - 6, 3, 5
   * - ``allocation_busy_way``
     - rounds with the five write-back passes in order, in which W took Z's
       way
     - none
     - 16, 16, 16
     - 16, 16, 16

Both tests pass on both builds at these seeds, and every line read back its
latest value and memory held what the reference model expects in every
round. Before the passes were lined up, the write-backs were sent two cycles
apart while the link ran freely. The pushers' passes then spread over up to
50 cycles around the raced pass, the other domains' write-backs came between
them, and the raced pass fell anywhere from 14 cycles before to 22 after the
close. At the suite's seeds only 2 window rounds raced on the large build
and none on the small build in Verilator, where the test failed, and
``allocation_busy_way`` raced in 2 and 3 rounds (large) and 1 and 2 (small).

Fill retention tests
--------------------

The reference model expects a memory fill to stay in the LLC unless its
block was closed by a migration or an owner write, its domain was being
flushed, or its read came with an AXI error. Whether the write-back buffer
or the write queue has room does not matter. The model counts a placement
when the observation port shows the pass that writes the line (a fill,
RD_SHARED snoop data or a write-back), not when the memory read or the snoop
answer is seen, because a fill pass can issue hundreds of cycles after its
read. Each waiting line is counted once. The port names a pass by its
requester's core and ``txn`` but not by its line, and a core can reuse the
``txn`` while an older line still waits, so the model gives each pass to one
line of that ID. It must be a line whose data the block holds (a fill after
its second read beat, snoop data once it has arrived) and that has not had a
pass yet, and the line of the request open under the ID goes before the
oldest. A pass that finds no such line is taken as a pass that a closed block
turned back and issues again, and it counts nothing. A line is therefore
counted at its first pass, which can come up to a window before the pass that
places it. A line stops waiting when its pass issued while no LLC block was
closed and none closed in the 16 cycles after, or when the next request of
the line issues. Each test prints the placements counted this way and the
passes that found no line.
The model marks a fill as kept once both its grant and its first pass have
been seen, if no placement of the domain in the same physical set since that
pass could have evicted a line. A placement can evict only when the domain's
placements in the set exceed the free ways that it was given there. A later
memory read of a kept line, by a request that only that domain has open, is
an error. Injected ECC errors switch this check off for the rest of the
test, because they can make ways unusable.

A read hit is accepted only on a line that the domain may have placed. For
each domain the model keeps the newest version of a line that the LLC holds
or will hold dirty, taken from the owner's write-back or from RD_SHARED snoop
data even while a command of the domain is near. It drops the line only when
memory is written with that version, so an older dirty copy that a window
writes to memory while a newer one waits in its tracker leaves the line in
place.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``noninterference_full_buffers``
     - domain A runs a fixed sequence of 120 steps on 32 lines of 4
       physical sets that give it 4 ways each. In each step one core reads a
       line, drops it, a second core reads it, and the first takes it with
       RD_UNIQUE and writes it back, so every miss after the first few has a
       dirty victim. Each request waits for its completion. The sequence runs
       alone, and again while domain B keeps the write-back buffer full with
       its own dirty victims and write-backs, with write responses 2,000
       cycles late and AXI ready held low 40 % of the time. B's pool is four
       times its 64 ways, each of B's cores takes RD_UNIQUE only of its own
       share of the pool, so no read of B is served by a snoop, and a core
       writes a modified line back before it holds a third. B keeps at most
       24 requests open, because its passes that wait for room share the room
       with A's. A's outcome of
       every request (state, version and memory reads), its memory reads in
       order and the lines and versions it wrote to memory must be the same
       in both runs, and at least 10 of A's fills must arrive while 15
       writes are open. The reference model checks every grant.
   * - ``fill_retry_full_buffers``
     - a read miss of domain A into a set of four dirty lines while domain
       B's dirty victims hold 15 writes open and their responses are 3,000
       cycles late. The data must reach the requester within 300 cycles of
       the memory latency. Once the writes are answered, exactly one of the
       four dirty lines must have been written to memory, once and with its
       latest version. A second core's read of the filled line must find it
       in the LLC, a third core's read must be a plain hit at the fixed
       latency, the three other dirty lines must hit and the victim must
       come back from memory.
   * - ``fill_retry_queued_read``
     - the same full buffers, with write responses 1,500 cycles late, and
       two reads of one new line of A sent back to back from two cores. The
       first must be served within 300 cycles of the memory latency. The
       second waits for the fill's tracker and must then be granted S from
       the LLC, so A reads memory once, and exactly one dirty line of A must
       reach memory.
   * - ``fill_retry_window``
     - the same full buffers, and A's miss into its full set. Once the data
       has reached the requester, with 15 writes still open, A pushes a
       MIGRATE of the line's logical chunk to another chunk. The command must
       commit, its window must hold for 1,296 cycles, and the new line and
       the four dirty lines must read back with their latest data. The fill
       may be placed before the close or dropped by it.
   * - ``ecc_snoop_data_marked``
     - core 1 of domain 1 takes a line in M, and write-backs of other lines
       of its set push the line out of the LLC. Core 2 then reads it with
       RD_SHARED. The snoop to core 1 is held at the mesh stop, and in that
       time two check bits of every tag that the domain owns in the set are
       flipped through the backdoor. Core 2 must get core 1's data without a
       memory read, the data must be written to memory exactly once, the
       uncorrectable tags must be logged for that set and raise the
       interrupt, and a later read of the line must complete with ERROR,
       which also shows that the tracker retired. After FLUSH_DOMAIN the line
       must read its latest version from memory. The model's victim count is
       switched off once the tags are broken, because it takes the snoop data
       for a dirty LLC line.
   * - ``corrected_writeback_victim``
     - in each of 16 sets, a dirty line of domain 1 with one flipped data bit
       is read while a miss of domain 1 fills the same set, whose other
       three ways are taken. The read is aimed so that the fill pass issues
       two cycles after the corrected read, the closest that the issue hold
       allows, and at least one round must reach that timing. No round may
       have the two passes in adjacent cycles. Both lines must read back with
       their latest data, and 16 corrected data reads must be logged.
   * - ``window_own_fill_timing``
     - domain A owns column 0 of chunks 0 and 1, and four clean lines of
       logical chunk 1 fill its ways of chunk 1 at one offset. A reads a line
       of logical chunk 0 at that offset and, 70 cycles after the memory read
       is issued, pushes a MIGRATE of logical chunk 0 into column 0 of chunk
       1. A dirty line at the next offset of the source block must move with
       the window. The test runs once alone and once while domain B's
       RD_SHARED stream holds 16 to 21 memory reads open, with the read
       latency raised to 600 cycles and AXI valid and ready held low 60 % of
       the time, because the memory model's latency does not grow with load.
       In each run the window must hold for 1,296 cycles, every line must
       read its latest data, and either the fill was placed before the close
       and displaced by the window (all four lines of logical chunk 1 kept)
       or it was placed after the commit over one of them (three kept, and
       the new line hits). The backdoor tells which, and each run reports it
       in ``MEASURE`` lines. The outcomes are not compared, because the
       interface specification lists this among the limits of isolation.
       In the simulator (behavioural and macro RAM models) and in Verilator,
       on both builds, the alone run places the fill before the close and
       the loaded run after the commit.

The first three tests pass because a pass that can place a line books its
buffer room at issue. ``noninterference_full_buffers`` finds A's 120 steps
equal alone and beside B on both builds, and 31 of A's 71 fills on the large
build and 43 on the small build complete while 15 writes are open, in the
simulator and in Verilator (seed 72). Before B read only its own share of the pool, most of B's reads on
the large build were served by snoops of B's other cores, and only 8 fills
met a full buffer there.
``fill_retry_window`` guards the hold time when a fill waits for room. The port
shows at most 15 writes open when the 16-entry write-back buffer is full, as
``wbb_full`` also finds, so the tests take 15 open writes as a full buffer.
The write queue cannot be seen at the ports, and the tests do not show that
it was full.

Register field and per-address order tests
------------------------------------------

A monitor of the top-level testbench checks per-address order at the ports in
every test. It fails a grant (the first data beat or a dataless GRANT) of a
line while a BACK_INV of that line has been sent and not yet answered, and a
snoop of a line to a core between a grant of that line to that core and its
COMP_ACK. For every WB_DONE and ERROR it also fails a BACK_INV of the line, or
a grant of the line to another core, sent after the request's last pass on the
observation port.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``reg_reserved_bits``
     - after the sweep, 0xFFFFFFFF written to ``CMD_SRC`` and ``CMD_DST`` and
       0xFCC0C1F2 (FLUSH_DOMAIN of domain 1, not resident) to ``CMD_CTRL``.
       Each must read back only its field bits, 0x007F037F, 0x0000037F and
       0x00000102, taken from the field masks of the C header.
   * - ``reg_refused_index_data``
     - small build only, because the large build's fields name no slot or
       chunk past its tables. With ``TBL_DATA`` at 0x40 after a CAM write,
       ``TBL_INDEX`` writes of CAM slot 8, LLC map slot 8, LLC map chunk 32,
       filter map chunk 64 and LLC owner chunk 33 must complete with PSLVERR
       and leave ``TBL_DATA`` at 0x40.
   * - ``wb_done_holds_line``
     - the mesh stop keeps back completion credits so that the block holds
       one. Core A writes back line X, the WB_PULL takes the last credit and
       WB_DONE waits, and core B sends RD_SHARED or RD_UNIQUE of X 0 to 21
       cycles after A's beats. B must get no data for 400 cycles, and after
       the credits come back its data must follow A's WB_DONE. Eight lines,
       cores and delays are tried.
   * - ``flush_error_before_binv``
     - the block gets no completion credit. Cores 0 to 3 hold 64 lines of
       domain 1, and once FLUSH_DOMAIN of the domain has sent its first
       BACK_INV, other cores read the lines that it reaches last. Their ERROR
       completions wait for 2,000 cycles and the order monitor must see no
       BACK_INV of a line between such a read's pass and its ERROR.
   * - ``binv_after_started_request``
     - domain 1 fills filter columns 0 and 1 of chunk 0, and line X in column
       1 is shared by three cores. A RD_UNIQUE or UPGRADE of X makes its
       first pass and snoops the sharers, which answer once a filter MIGRATE
       with release, gathering column 1 into column 0, has closed the blocks.
       After the commit the request needs a filter way for X. In the way
       sleep cases the four column 0 lines of X's set have active trackers
       (reads whose snoops core 0 holds back), and in the entry sleep cases
       every shared back-invalidation entry is held by the victims of 16
       reads made before the window. The ways or entries are freed 1,500
       cycles after the window, and the sharers hold their BACK_INV answers
       1,500 cycles longer. Each sleep is run with a RD_UNIQUE and an UPGRADE
       that find X in the LLC, and with a RD_UNIQUE after four lines of
       logical chunk 1 (which shares the LLC chunk but not the filter chunk)
       have pushed X out of the LLC. The test fails unless the request
       snooped before the close, made a pass after the commit that it issued
       again, made its last pass after the release, and read X from memory
       exactly in the LLC miss cases. Besides the monitor, it fails a BACK_INV
       of X between the request's first pass and its COMP_ACK, and one that a
       later pass of the request follows. The request must be granted M.
   * - ``recheck_read_across_commit``
     - filter column 1 of chunk 0 is full at the line's offset, so a filter
       MIGRATE of column 0 into column 1 displaces the entry of line X. The
       mesh stop keeps back data-out credits until the block holds none, and
       core 0 then sends its request for X, whose first pass cannot issue.
       The other holders keep the entry's BACK_INV unanswered for 300 cycles
       after the credits come back. Four rounds are run: RD_SHARED with core
       1 holding X in E, RD_UNIQUE with core 1 holding it in M and the
       request sent inside the window, UPGRADE with cores 0 and 2 sharing X
       (offsets 15, 15 and 5, credits back after the commit), and a RD_SHARED
       at offset 5 whose credits come back inside the window, so that the
       closed block turns its pass back. The test fails unless the request
       credit came back before the BACK_INV and the first pass followed both
       the BACK_INV and the credits' return (after the commit slot in the
       first three rounds, before it in the last). Besides the reference
       model's holder and data checks and the order monitor, it fails a
       grant to core 0 while a BACK_INV of X is unanswered, and a later read
       from core 3 must return the newest version of X.
   * - ``recheck_flush_writeback``
     - core 1 holds X in M and sends WRITEBACK. The mesh stop holds core 1's
       data-in beats after WB_PULL, and core 1 keeps the BACK_INV of X
       unanswered for 300 cycles after the beats have gone. In two rounds
       the WRITEBACK is sent 100 cycles after FLUSH_DOMAIN of domain 1 was
       pushed, and its beats go 0 or 600 cycles after the flush's BACK_INV of
       X. In two more a filter MIGRATE into a column that is full at X's
       offset (15) is pushed after the WB_PULL, and the beats go 8 or 568
       cycles after the BACK_INV, inside the window or after the commit. The
       test fails unless WB_PULL came before the BACK_INV and the write-back
       made a pass after its beats were released (after the commit slot in
       the 568-cycle round). It fails a WB_DONE or ERROR while a BACK_INV of
       X that was sent before the write-back's first pass is unanswered.
       After the flush, memory must hold the version that core 1 wrote back,
       and once the domain is resident again, or after the MIGRATE, a read
       from core 3 must return it.
   * - ``binv_second_entry``
     - the first round of ``binv_after_started_request`` (way sleep,
       RD_UNIQUE, LLC hit), in which the last core is granted X in M while
       the migration entry of X waits. Once that entry has sent its BACK_INV
       to the three old sharers, which keep them unanswered, the other cores
       read eight new lines of X's filter set (twice the ways of a column),
       so that X's new filter entry becomes a victim and a second entry of X
       is made (Per-address order). The test fails a BACK_INV of X after the
       first round while any earlier BACK_INV of X is unanswered, and fails
       unless the requester gets a BACK_INV of X after the old sharers are
       let answer. A read of X from core 1 must then return the newest
       version.
   * - ``push_filter_read_shared``, ``push_filter_read_unique``
     - filter column 1 of chunk 0 is full at offset 0, so each filter MIGRATE
       of column 0 into column 1 displaces the entry of line X (offset 0),
       which core 1 holds in M. The mesh stop keeps back data-out credits
       until the block holds none. In 41 rounds core 0 sends RD_SHARED (or
       RD_UNIQUE) of X 0 to 40 cycles after the window shows on the
       observation port, so its order check falls before or after the push
       of X's entry. The credits come back after the window, and core 1
       answers its BACK_INV 120 cycles later. The rounds run without a reset,
       because core 0's new entry of X lands in column 0 again. Besides the
       reference model's holder and data checks and the order monitor, a
       round fails without a BACK_INV of X, with a first pass before the
       credits' return, with a grant while a BACK_INV of X is unanswered or a
       BACK_INV of X between the grant and its COMP_ACK, or unless core 0 is
       granted E (M for RD_UNIQUE) with core 1's version. A later read from
       core 3 must return that version. The sweep fails unless some rounds
       issued the first pass twice (turned back) and some once.
   * - ``push_filter_close``
     - the same filter MIGRATE with the block's data-out credits free. In 41
       rounds core 0 sends RD_SHARED or RD_UNIQUE of X 0 to 40 cycles after
       the command, so its first pass issues before the close slot, and its
       snoop of core 1 and its later passes wait across the window, or the
       pass is turned back by the closed block. The mesh stop holds the
       completion-in link for 40 cycles after each grant. A round fails with
       a BACK_INV of X between the grant and its COMP_ACK, without a BACK_INV
       of X, or unless core 0 is granted M for RD_UNIQUE, and S for RD_SHARED
       when the grant came before the first BACK_INV (E after it), with core
       1's version. The sweep fails unless some reads were granted before the
       window's end and some after it.
   * - ``push_flush_writeback``, ``push_flush_writeback_held``
     - core 1 holds X (offset 6) in M and core 2 holds Y, a line of the same
       row, in E. A first round finds the cycle *b* of the flush's BACK_INV of
       X after FLUSH_DOMAIN of domain 1 is pushed. In 41 more rounds core 1
       sends WRITEBACK of X *b* - 36 to *b* + 4 cycles after the command, and
       core 0 sends RD_SHARED of Y in the same cycle, so the write-back's
       check and its pass fall before, around and after the flush's push of
       X. In ``push_flush_writeback_held`` core 1's data-in beats wait at the
       mesh stop for 16 cycles after WB_PULL or after a DATA answer. Core 1
       answers each BACK_INV 120 cycles after it arrives, and the domain is
       set up again after each flush. Besides the order monitor, a round
       fails with WB_DONE while a BACK_INV of X sent before the write-back's
       first pass is unanswered, with ERROR for the write-back or a second
       WB_PULL, with a read of Y that does not end with ERROR, or unless the
       flush completes with ``CmdOk`` and memory then holds the version that
       core 1 wrote back. The sweep fails unless some rounds issued the
       write-back's pass twice and some once.
   * - ``push_llc_read``
     - domain 1 owns LLC columns 0 and 1 and filter column 0 of chunk 0, and
       core 1 holds X (offset 0) in M. In 41 rounds an LLC MIGRATE moves
       column 0 into column 1 or back, and core 0 sends RD_SHARED or
       RD_UNIQUE of X 0 to 40 cycles after the command, so its first pass
       falls before or after the close slot. An LLC window displaces no
       filter entry, so any BACK_INV of X fails. Core 0 must be granted S
       (M for RD_UNIQUE) with core 1's version, a later read from core 3 must
       return it, and the sweep fails unless some reads were granted before
       the window's end and some after it.
   * - ``all_hit_random_windows``
     - four domains of 64 lines each (two logical chunks, 16 offsets, two
       tags), each line owned by one core of its domain, read, modified and
       written back first. The mesh stop keeps requests queued, each for a
       random line: WRITEBACK if its core holds it modified, RD_UNIQUE if it
       holds no copy. 31 data-out credits come back the cycle after each
       beat, the data-in credit loop is 3 cycles, snoop answers and COMP_ACK
       take one cycle and memory 20. After 2,000 cycles, four windows of
       4,000 cycles must each count 3,500 first lookups on the observation
       port, with no memory read. It runs at three seeds on each build.
   * - ``all_hit_random_full_queue``
     - the lines, owners, placement, credits and latencies of
       ``all_hit_random_windows``, with the request queue kept full instead:
       whenever the mesh stop holds a request credit, a request is waiting
       for it. Each request picks a random core and then a random line of
       that core, WRITEBACK if the core holds it modified and RD_UNIQUE if
       it holds no copy, and the cores' own limits on open requests and
       write-backs are lifted. The four windows must each count 3,500 first
       lookups with no memory read. The test also fails if the mesh stop
       held a request credit at the end of any counted cycle, or if a
       WB_PULL's first beat waited while the data-in link was free. It
       prints the requests sent and the first lookups of each kind.
   * - ``all_hit_random_shared``
     - the traffic of ``all_hit_random_full_queue``, with each read chosen
       at random as RD_SHARED or RD_UNIQUE. No other core holds a line, so
       an RD_SHARED must be granted E. When a request next picks a line
       that its core holds E, the core stores to it without a message and
       sends WRITEBACK as for an M line. The test has the checks of
       ``all_hit_random_full_queue``, 3,500 first lookups in each window
       included. It also fails unless 45 % to 55 % of the reads sent in the
       windows are RD_SHARED, unless every RD_SHARED granted in the windows
       is granted E, and unless some lines were stored from E and written
       back in the windows.

The ports show neither the push of a back-invalidation entry nor a pass that
is turned back. The push tests therefore count a round as turned back when
the request made two passes before its grant or completion, and they place a
push only by its BACK_INV, which follows it by a few cycles when no tracker
holds the line. Whether a push one cycle before a first pass sets the flag
cannot be told apart at the ports, so these tests check only that either
outcome keeps the order.

Turn-back unit tops
-------------------

``unit/home_push`` and ``unit/home_push_twice`` run the home engine with the
back-invalidation buffer itself in place of the stand-in, and check the
turn-back rule of the microarchitecture (Trackers) at exact cycles. The
testbench makes the buffer's migration pushes. Each push lists one core that
holds no copy and answers its BACK_INV with no data, so no dirty-data pass is
made. A read finds its line in the LLC without a filter entry, and a
write-back comes from the line's exclusive owner. Each case sends its request
in slot 0 with the completion links steady, so that its check is answered in
a planned cycle *c*, and opens the issue port in a planned cycle *g*. A
calibration case of each kind measures the delays, and *g* is then 3 cycles
(read) or 2 cycles (write-back) after the earliest grant, moved off the
migration slot.

``unit/home_push`` pushes the line once in every cycle from *c* - 2 to
*g* + 3. ``unit/home_push_twice`` pushes it twice, at *c* and *c* + 2, at
*c* + 1 and *g* - 1, at *g* - 2 and *g*, and at *g* - 1 and *g* + 1. Every
case fails on any of the following:

* a check of the line that misses an entry pushed in its cycle or before and
  not yet answered, or a pass granted after a check that found an entry
* a pass whose flag is not set exactly when a push fell in the cycles from
  its check + 1 to its grant - 2
* a pass before the last that is not turned back with ``ResRecheck``, or a
  last pass that is
* a last pass checked before the answer of an entry pushed by that check's
  cycle, or a BACK_INV offered while the tracker is active for an entry
  pushed in the cycle before the last pass's grant or later
* a first pass whose outcome differs from the one below for the earliest
  push, or one not held back that is not granted in cycle *g*
* a push without exactly one BACK_INV to the listed core, a second entry's
  BACK_INV before the answer to the first, an error completion, or a
  written-back line missing from the LLC

.. list-table:: First pass by the cycle of the earliest push
   :header-rows: 1

   * - Push
     - First pass
   * - *c* or earlier
     - held back until the entry is answered
   * - *c* + 1 to *g* - 2
     - issued with the flag and turned back, then held back
   * - *g* - 1 or later
     - issued without the flag, with the entry's BACK_INV after the
       tracker's retirement

Coverage
--------

Coverage is collected in the Verilator runs of ``make test``. The runner
builds every Verilator model, the unit testbenches and the top level of both
builds, with line, branch and user coverage, and each Verilator run writes its
own data file to ``build/coverage/data``. When the suite ends, the runner
writes the list of those runs there (``runs.txt``), with the result of each
and whether the suite was run whole or narrowed by ``--only`` or ``--builds``.
The simulator runs collect no coverage, because the simulator counts no lines
or branches. Each top-level test still runs in both.

``make coverage`` reports from that data. It runs ``make test`` first only
when the folder holds no data at all. A narrowed ``make test`` (with
``TEST_ARGS``) replaces the data, so ``make coverage`` then fails until the
whole suite has run again. The report merges the
data of the runs that passed and prints the RTL's lines and branches for each
file and in total, every line never run and every branch never taken, the bins
of each covergroup and every bin never hit. A failed run, known failures
included, is named and left out of the merge. Merged data and annotated
sources are left in ``build/coverage/report``.

.. list-table:: Checks of ``make coverage``
   :header-rows: 1

   * - Check
     - Fails when
   * - RTL lines
     - fewer than 90 % of the lines that are not excluded were run
   * - RTL branches
     - fewer than 90 % of the branches that are not excluded were taken
   * - Cover points
     - a bin of a covergroup was never hit and is not excluded, or a cover
       point of the table below is absent from the data
   * - Exclusions
     - an exclusion matches no line, branch or bin in the data
   * - Data
     - the run list is missing or cut short, the suite was narrowed, a
       passing run wrote no data file, a line of the data cannot be parsed,
       or ``verilator_coverage`` fails

Coverage makes the Verilator models larger and slower, and leaves the
simulator runs, which take most of the suite's time, as they were. The C++ of
the small build's top-level testbench grows from 38.2 MB to 50.4 MB, and
``all_hit_mix`` on that build runs 4.55 billion instructions instead of 2.76
billion (1.65 times, counted with callgrind). ``make test JOBS=3`` took
3,815 s with coverage and 2,928 s without it, and both passed 360 of 360
tests. The two runs shared the 8 cores with other work at load averages of 10
to 90, and the Verilator builds and runs of the second met the highest load,
so the ratio of 1.3 is rough. ``make test`` has not been timed at ``JOBS=8``
on a quiet machine. ``make coverage`` on that data took 13 s.

Verilator places a coverage point on each block of procedural code and on
each arm of an ``if``, an else-if chain, a ``case`` and a conditional operator
(``?:``). A line counts as run when a point on it, or a point whose block
holds it, was reached, as in Verilator's own annotation. Every arm is a
branch, whether Verilator types it as a line or a branch point. Conditional
operators are counted in continuous assignments as well as in procedural code,
but a continuous assignment without one has no point and is not measured. A
line or branch is counted once, however many instances, parameter values,
builds and testbenches contain it, and it counts as covered when any of them
reached it.

Expression and toggle coverage
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Continuous assignments are not measured, because no cheap Verilator option
measures them. Expression coverage (``--coverage-expr``) does count the terms
of a continuous assignment, but it nearly triples the C++ of a model. Toggle
coverage (``--coverage-toggle``) counts the changes of every signal bit, which
shows whether a net moved but not which terms of its assignment were
exercised, and it adds half as much C++ again. Both were tried on the small
build's top-level testbench, built outside the runner with the runner's
options.

.. list-table:: C++ of the small build's top-level testbench
   :header-rows: 1

   * - Coverage options
     - C++ (MB)
     - Result
   * - none
     - 38.2
     - built in 220 s on 2 jobs
   * - ``--coverage-line --coverage-user`` (as in ``make test``)
     - 50.4
     - built in 615 s on 2 jobs
   * - the same and ``--coverage-expr``
     - 143.6
     - Verilator took 7 minutes, and the compiler was then killed for lack
       of memory after 20 minutes
   * - the same as ``make test`` and ``--coverage-toggle``
     - 75.2
     - Verilator took 160 s, against 39 s with line and user coverage
       alone, and the C++ was not compiled

The times were taken on the shared 8-core machine at load averages between
14 and 90, so only the sizes compare well.

Exclusions
~~~~~~~~~~

Every exclusion is a line of ``dv/coverage_exclusions.txt``, with its kind, its
fields and then its reason. Quote a field that holds spaces. The report lists
each exclusion with the number of points that it matched and how many of those
were hit, so you can see one that is no longer needed.

.. list-table:: Exclusion kinds
   :header-rows: 1

   * - Kind and fields
     - Leaves out
   * - ``ifndef GLOB MACRO``
     - the lines and branches from each ```ifndef MACRO`` to its own
       ```endif``, in the RTL files that match ``GLOB``
   * - ``line FILE TEXT``
     - the lines of ``FILE`` that contain ``TEXT``, with their branches
   * - ``branch FILE TEXT NAME``
     - the branches called ``NAME`` (``if``, ``else``, ``elsif``, ``case``,
       ``cond_then`` or ``cond_else``, as the report lists them) on the lines
       of ``FILE`` that contain ``TEXT``
   * - ``bin GROUP.POINT.BIN``
     - one bin of a cover point

The file holds one exclusion. The lines between ```ifndef SYNTHESIS``
and its ```endif`` are left out, because they hold the RTL's simulation-only
checks and backdoor tasks, and the failure branch of a check runs only when
the check fails. No cover-point bin is excluded.

Cover points
~~~~~~~~~~~~

The covergroups are sampled in a monitor of the top-level testbench
(``dv/tb/rl_tb_cover.svh``). It watches the ports and ``obs_o`` at the
falling clock edge, and it reads the state of the core models and the
reference model to tell cases apart that the ports alone cannot. The names
in the table are the covergroup and its coverpoint as they appear in the
report. A cross is used only where the pair itself matters.

.. list-table::
   :header-rows: 1

   * - Cover point
     - Bins
     - Sampled at
   * - ``cg_coherence.row``
     - each row of the reads, upgrades and write-backs tables. A read row
       is split by where the data came from (LLC, memory, or the snooped
       owner's DATA), and an UPGRADE by whether the requester was listed and
       whether others were snooped. Write-backs have the owner's, the
       snooped and the refused row.
     - the first data beat, GRANT, WB_DONE or ERROR of the request. Snoops
       and memory reads of a line are charged to the oldest open request of
       that line, which per-address order makes the one being served.
   * - ``cg_error.cause``
     - each cause of ERROR for reads and for write-backs: no resident slot,
       invalid map entry, no owned column, domain being flushed (reads
       only), uncorrectable mark, and a domain ID outside the build
     - ERROR on the completion link, with the cause taken from the tables
       that the reference model mirrors. An ERROR that none of the table
       causes or a running flush explains is counted as the mark.
   * - ``cg_snoop.answer``
     - each snoop kind with each answer that the snoop-answer table allows,
       and the DATA answer from a write-back buffer for each kind
     - the answer on the completion-in link, paired with its snoop by core
       and ``home_id``
   * - ``cg_llc.outcome``
     - read hit, miss into a free way, miss with a clean victim, dirty
       victim written to memory
     - the first data beat of a read that sent no snoop. A miss has a clean
       victim when the model's placements in the set exceed the domain's
       ways and the model holds no dirty line of the domain there. A dirty
       victim is counted when the model matches a memory write to a
       domain's dirty line.
   * - ``cg_command.kind``
     - MIGRATE, MIGRATE with release (source freed or given to a new owner)
       of each array, and FLUSH_DOMAIN
     - a read of ``CMD_RESULT`` with ``VALID`` set
   * - ``cg_command.outcome``
     - each status that a check can give to each kind of command
     - the same read
   * - ``cg_window.kind``, ``cg_window.traffic``, ``cg_window.kind_traffic``
     - LLC and filter windows, with and without release, and FLUSH_DOMAIN,
       each with and without passes of other domains during it
     - the end of ``llc_blocks_closed`` or ``sf_blocks_closed`` on
       ``obs_o``, with the kind taken from the oldest open MIGRATE of that
       array that has had no window yet. A flush sweep leaves its block open, so it shows no window on
       ``obs_o``. A flush is therefore sampled when its committed result is
       read, and it counts as having traffic if another domain's pass was
       issued between its push and that read.
   * - ``cg_register.cause``
     - each row of the refused accesses table, with the table writes split
       by table and the owner write split into a domain out of range and an
       occupied block
     - an APB access that completes with PSLVERR
   * - ``cg_ecc.kind``
     - each error log kind, a poisoned data-out beat, and an AXI read and
       write error response
     - a read of ``ERR_COUNT[k]`` that returns a count above zero, and the
       beats and responses at the ports
   * - ``cg_reset.requests``, ``cg_reset.memory_port``,
       ``cg_reset.register_port``, ``cg_reset.window``,
       ``cg_reset.repeated_reset``
     - a reset asserted while requests are open, while AXI transactions are
       open, during an APB access, during a window, and a reset after the
       first one
     - the falling edge of ``rst_ni``, from the state of the cycle before
   * - ``cg_first_access.kind``
     - the first APB access after reset in the first cycle or later, and the
       first request within two cycles of the first request credit or later
     - the first access of each kind after every reset
   * - ``cg_backpressure.link``
     - a sender held back on each mesh link (no credit while a message
       waits, or fewer than two data-out credits), AW, W and AR held by
       READY low, and read beats of different IDs interleaved
     - every cycle. For the outbound links the block's credits are counted
       at the ports, and a link counts as held while a request is open.
   * - ``cg_interval.pending``, ``cg_interval.lookup``
     - an interval that ends with ``IRQ_STATUS.PROF_INTERVAL`` still set or
       clear, and with or without a pass entering the pipeline in that cycle
     - each interval end, timed from the write that sets ``ENABLE`` and the
       programmed ``CYCLES``
   * - ``cg_meet.meet``
     - the rows of the requests that meet table that the ports can show: a
       second request to an open line, one behind a fill, a read behind a
       WRITEBACK, a snoop against a write-back, BACK_INV against a pulled
       write-back and against an UPGRADE, passes of the migrating domain and
       of other domains in a window, a table access in a window, an owner
       write refused for an occupied block, a command pushed behind another,
       a CAM write with requests open, an interval end with a lookup, a read
       of a line within 256 cycles of its write, and a pass issued again
     - the event itself, at the ports

The data array's write queue against reads cannot be seen at the ports, so
that row of the requests that meet table has no cover point here.

Inbound backpressure
~~~~~~~~~~~~~~~~~~~~

The block returns each inbound credit a fixed number of cycles after the
flit or beat that used it, so with a short credit loop the 8 completion-in
and 4 data-in credits never run out. ``inbound_link_hold`` holds one inbound
link for 400 cycles while DATA answers and their beats are due, and no
message waits for a credit there. ``inbound_credit_delay`` makes the credit
pulses take 24 cycles to reach the mesh stop model, which the specification
allows (only the throughput targets assume a short loop). Completion-in
flits and data-in beats then wait for credits, which reaches
``cg_backpressure.link.completion_in`` and ``cg_backpressure.link.data_in``.
``cg_coherence.row.upgrade_listed`` is reached by ``upgrade_sole_sharer``.

Coverage tests
~~~~~~~~~~~~~~

These tests reach cover points that the other tests leave open.

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``axi_error_response``
     - a read miss whose memory read gets SLVERR. The data reaches the
       requester with ``poison`` set on both beats, ``ErrAxiResponse`` is
       counted once with the line address, and the next read of the line
       from another core goes to memory again because the LLC did not keep
       it. A dirty line whose write to memory gets SLVERR during
       FLUSH_DOMAIN is written exactly once (no retry), the count rises to
       2 and the log keeps the first event.
   * - ``axi_read_interleave``
     - random traffic of two domains while the memory interleaves the read
       beats of different IDs. The reference model checks every grant, and
       the test checks that beats were in fact interleaved.
   * - ``reset_in_window``
     - a reset in the middle of an LLC window, while another domain sends
       traffic and a table access is held on the register port. A request
       queued before the first credit is answered with ERROR, no window is
       open, ``CMD_STATUS``, ``STATUS``, ``BUDGET[1]``, the CAM entry, the
       owner entry and ``irq_o`` are back at their reset values, and the
       same partition and MIGRATE then give a window of the build's
       constant. Every line reads back through the reference model.
   * - ``reg_refusals``
     - ``TBL_INDEX`` with ``SEL`` 5 to 7 and, on the small build, a slot past
       the build's 8, and ``CMD_CTRL`` with ``KIND`` 3. Each is refused with
       PSLVERR and logged once at its own offset, and the refused push
       leaves ``CMD_STATUS`` at zero. ``TBL_INDEX`` must read back its old
       value after a refused ``SEL`` and the new one after a refused slot,
       as the reference model holds it, and a ``TBL_DATA`` write through
       that index must be refused. FLUSH_DOMAIN commands of a domain
       without a slot are then pushed until one is refused. Exactly 16 must
       be accepted (8 results and 8 queued), ``STATUS`` shows the full
       queue, 9 ``ErrRegister`` events are counted, and the 16 results come
       back in tag order with ``CmdErrSlot``.
   * - ``cmd_checks``
     - every command check of each array with the status that the check
       order gives: no budget, no slot (owner check for an LLC MIGRATE),
       destination not owned, source equal to destination, another chunk
       while two columns of the source chunk are owned, an invalid map entry
       and, on the small build, a new owner out of range. Then a MIGRATE
       inside the chunk, a release that frees the source and a release that
       gives it to domain 2 must commit, with the owner table read back.
       FLUSH_DOMAIN of a domain without a slot and, on the small build, out
       of range is rejected, and FLUSH_DOMAIN of domain 1 commits.
   * - ``link_credit_starve``
     - random traffic of two domains, with lines shared among the cores,
       while the mesh stop hands out one snoop credit, one completion credit
       and two data-out credits. The reference model checks every grant,
       and all lines read back at the end.
   * - ``wb_map_invalid``
     - a core holds a line modified, and the domain is then made resident
       again with the line's LLC map entry invalid. Its WRITEBACK must be
       pulled, answered with ERROR and logged once as ``ErrRequest`` with
       the line address.
   * - ``wb_no_column``
     - a core holds a line of logical chunk 0 modified, and a MIGRATE with
       release then moves logical chunk 2 off the same physical chunk and
       frees the domain's only LLC column there. The WRITEBACK must be
       pulled, answered with ERROR and logged once as ``ErrRequest``, and a
       read of the chunk must get ERROR.
   * - ``upgrade_sole_sharer``
     - two cores share a line and one drops its copy silently. The other's
       UPGRADE must still snoop it with SNP_INV, because a silent drop leaves
       it listed. After a write-back clears the entry, the line is read back
       E from the LLC and upgraded from E, which the UPGRADE row allows for
       an exclusive entry. That UPGRADE must get GRANT without data, send no
       snoop and read no memory, and the value written after it must reach
       another core. The core model sends UPGRADE from E only in this test.
   * - ``inbound_link_hold``
     - half of the cores hold four lines each modified, and the other half
       read them, while the mesh stop holds the data-in link for 400 cycles
       and then, in a second round, the completion-in link. No read may be
       served while its snoop data is held back. Once released, every read
       must be served with the latest data and every inbound credit must
       come back. The test reports the cycles in which a message waited for
       a credit, which stay at zero (see `Inbound backpressure`_).
   * - ``inbound_credit_delay``
     - random traffic of two domains (3,000 requests) while every inbound
       credit pulse takes 24 cycles to reach the mesh stop model. A
       completion-in flit and a data-in beat must each wait for a credit at
       least once, every inbound credit must come back, and every line must
       match the reference model.
