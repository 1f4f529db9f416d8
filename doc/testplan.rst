Test plan
=========

The top-level testbench drives the block through its ports only and checks
it against the reference model and the interface specification. Tests are
listed by name, build and seed in ``dv/tests/tests.txt`` and run with
``make test`` or ``dv/run_tests.py``.

Hypervisor driver
-----------------

The testbench's hypervisor driver (``dv/tb/rl_tb_hv.svh``) resizes the LLC
partitions of up to four resident domains as the partitioning scheme of
"ElaCache: Fine-Grain Dynamic Partitioning of LLCs and Coherence Directories
in Multiprocessors" describes it (sections 4.2, 4.5 and 5). It reaches the
block only through the register port, under the names of ``sw/rl_llc_regs.h``.
The testbench copy of those names, ``dv/tb/rl_tb_regs_map.svh``, is generated
by ``dv/tb/gen_regs_map.py``. Run ``dv/tb/gen_regs_map.py --check`` after
you change the header.

Each managed domain spreads its working set over eight logical chunks. The
share of ways of a logical chunk is four times the domain's columns in its
physical chunk, divided by the logical chunks mapped there. The driver writes
the class of that share into the LLC map entry as the profile group, so the
four group counters sample the miss curve at four partition sizes.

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

At each interval interrupt the driver runs one step:

#. It reads ``SNAP[d][0..9]`` and ``BUDGET[d]`` of each managed domain.
#. For each group with mapped logical chunks and accesses, it forms a point
   of the miss curve. The size is the mean share of the group's logical
   chunks scaled to the whole domain, in blocks (eight logical chunks times
   the mean ways, divided by four). The misses are the group's misses scaled
   by eight over the group's logical chunks.
#. It fits misses = k / size + b by least squares in 1 / size. With one point
   it takes b as zero.
#. A domain is insensitive if its interval had fewer than ``HvFewMisses``
   misses, if k is not positive, or if k / size at its current size is below
   ``HvFlatShare`` of its misses. It is given ``HvMinPartition`` blocks.
#. The other blocks of the managed domains are shared among the sensitive
   domains in proportion to the square root of k. Rounded-down shares are
   topped up by largest remainder, and a sensitive domain below the minimum
   is raised at the cost of the largest.
#. A domain loses at most ``HvMaxLoss`` blocks in one step.
#. Blocks move one at a time, from the domain with the largest remaining loss
   to the one with the largest remaining gain (ties go to the lower domain).
   A donor whose budget cannot pay for the move is skipped.

.. list-table:: Driver constants
   :header-rows: 1

   * - Constant
     - Value
     - Meaning
   * - ``HvLchunks``
     - 8
     - logical chunks of each managed domain
   * - ``HvMinPartition``
     - 2 blocks
     - size of an insensitive domain, and the least that any domain keeps
   * - ``HvMaxLoss``
     - 2 blocks
     - most blocks that a domain loses in one step
   * - ``HvFewMisses``
     - 64
     - misses in an interval below which a domain is insensitive
   * - ``HvFlatShare``
     - 0.1
     - share of misses that k / size must reach for the curve not to be flat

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
the receiver. Each MIGRATE costs the donor one budget unit.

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
   * - ``prof_counts``
     - the ten counters of each domain against the test's own count of its
       requests (a line that the LLC never held misses), errors not counted,
       interval lengths, ``PROF_STATUS``, the interrupt, a new interval
       length taking effect at the next interval, reads of one counter back
       to back across the snapshot swap, a request stream counted exactly
       once across two interval ends, and the timer reload when profiling is
       switched off and on. A last interval of random traffic is compared
       with the reference model's counts.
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
       another domain floods the pool. A request holds a tracker at least
       from its first issue to its grant, so the flood is seen to hold at
       most 40 trackers only if the block keeps the reservation.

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
CompAck. By the specification, each grant that it needs waits behind at most
one grant of each of the other 47 trackers. The memory model returns due
reads in random order, and the allowance lets a read wait for every other
outstanding read once. In the table, C is the number of cores of the flushed
domain and P the number of its lines that can hold filter entries.

.. list-table:: Terms of the in-flight allowance W
   :header-rows: 1

   * - Term
     - Cycles
     - Reason
   * - pass issue
     - 4 x 47 + 8 = 196, twice
     - one pass of every other tracker with a back-invalidation pass between
       each, at most one booked pass in two cycles, and one frame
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
     - 47 + C + 10
     - one completion of every other tracker, the CompAck behind the
       domain's other cores, and the data beats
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

A tracker's chain is the sum of two issues, the snoop round, the memory read,
the write-back buffer entry and the completion. For ``flush_under_traffic``
and ``flush_request_storm`` the flushed domain owns two blocks of each array
and has a pool of 64 lines, which gives these figures:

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
     - 1,979
     - 1,173
     - 168
     - 3,320
     - 8,132
   * - small
     - 4
     - 1,199
     - 405
     - 168
     - 1,772
     - 5,944

Flush, credit loop and owner range tests
----------------------------------------

.. list-table::
   :header-rows: 1

   * - Test
     - What it checks
   * - ``flush_under_traffic``, ``flush_request_storm``
     - FLUSH_DOMAIN of a domain whose cores keep sending (30 % and 100 % of
       cycles), against the bound above. Afterwards the domain has no slot
       or blocks, and every line reads back with its latest data.
   * - ``flush_deferred_filter_update``
     - a read hit of domain 1 whose filter set is full while every shared
       back-invalidation entry is held by domain 2's victims, whose cores
       hold their BACK_INV answers. The read must return its data at the
       fixed latency. FLUSH_DOMAIN of domain 1 starts at once and must still
       be running when the answers are released 2,000 cycles later, because
       the deferred update has to be made before the tracker retires. Domain
       2 then competes for the entries with a stream of filter victims, and
       domain 3 runs the all-hit mix throughout. The flush must end within
       the hold plus the bound above (C of domain 1, P = 5). Afterwards no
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
