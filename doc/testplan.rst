Test plan
=========

The top-level testbench drives the block through its ports only and checks
it against the reference model and the interface specification. Tests are
listed by name, build and seed in ``dv/tests/tests.txt`` and run with
``make test`` or ``dv/run_tests.py``.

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
runs of ``make test`` and ``make test-verilator`` are unchanged. A failure seen
only with the macro models is listed in ``dv/tests/known_failures.txt`` with
the qualifier ``@macros``.

The testbench's backdoor tasks reach the stored words through the macro models
as well as through the behavioural arrays. ``backdoor_access`` and the
error-injection tests (``ecc_*``, ``flush_uncorrectable_logged`` and
``corrected_writeback_victim``) therefore flip the same bits with both kinds of
model. Note that under ``RL_MACROS`` the backdoor expects the LLC tag, filter
and data arrays to be tiled from macros, which holds on both builds.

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
