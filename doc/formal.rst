Formal proofs
=============

The proofs run on the proof build (``rl_pkg::RlCfgProof``): four chunks of
two sets, two columns of two ways, two domains and two resident slots. Each
proof is a SymbiYosys job in ``dv/formal/``. Its harness instantiates the
units under proof with free inputs, and a checker module holds the property.
The RAM wrappers elaborate their behavioural models, because the proof build
has no macro.

You run every proof with::

   make formal BUILD_DIR=build

Each job writes its folder and log to ``build/formal/``. The target fails
when any job ends in anything but a pass, so a failed, undecided or timed-out
proof and a proof that cannot run all fail it.

Every checker is written twice. The proof form, under ``FORMAL``, is one
clocked expression per property, because the proof tool reads no sequences or
implications. The simulation form is a concurrent assertion. The top-level
testbench compiles the checkers and ``dv/formal/rl_formal_bind.sv``, which
binds them into ``rl_migrate`` and ``rl_llc_top`` of the large and small
builds.

Proofs
------

.. list-table::
   :header-rows: 1

   * - Job
     - Property
     - Harness and checker
     - Engine
     - Result
     - Run time
   * - ``window.sby``
     - constant window
     - ``rl_fv_migrate``, ``rl_check_window``
     - abc pdr
     - proved unbounded
     - 45 s, 52 s
   * - ``own.sby``
     - block ownership
     - ``rl_fv_own``, ``rl_check_own``
     - abc bmc3
     - bounded to 80 steps
     - 2 min 50 s, 4 min 31 s
   * - ``moves.sby``
     - line conservation
     - ``rl_fv_window``, ``rl_check_moves``
     - abc bmc3
     - bounded to 40 steps
     - 2 min 35 s, 6 min 12 s
   * - ``repl_ni.sby``
     - non-interference of victim picks
     - ``rl_fv_repl_ni``, ``rl_check_repl``
     - abc pdr
     - proved unbounded
     - 2 min 5 s, 29 s

Run times are wall-clock times of two runs each on a shared machine, the
second by ``make formal`` at a load average of about 150, which took 12
minutes for all four jobs. A step is
one clock cycle from reset. The two bounded proofs use the bit-level bounded
engine of abc, because the SMT engines had not passed 70 steps (ownership)
and 33 steps (conservation) after five minutes, and abc pdr had not
converged on either after four.

Constant window
~~~~~~~~~~~~~~~

A window's close and its commit are the migration-slot operations that name
both blocks (``block_b_valid`` set). Owner writes and flush frees name one
block, so they are not counted. The checker counts migration slots from the
close and asserts three things:

* a commit comes exactly ``llc_window_slots`` or ``sf_window_slots`` slots
  after its close, counting both,
* the slot at that count holds the commit, so a window never runs long,
* no close comes while a window is open.

Because the frame has eight cycles and the migration slot is the last, the
hold from close to commit is the same number of cycles for every window of
an array. The harness drives ``rl_migrate`` with a free-running frame count
and leaves every other input free: commands, register-port requests, the
rows and lines that the pipeline returns, owner rows, CAM entries, trackers,
the back-invalidation reserve and memory backpressure. The property therefore
holds for empty, full-clean, full-dirty and destination-full blocks and for
any traffic.

The proof leaves out the tag pipeline's frame counter, which the harness
models as a free-running count from reset. The simulation form in
``rl_migrate`` runs against the real one.

Block ownership
~~~~~~~~~~~~~~~

The harness connects ``rl_xlate`` to ``rl_migrate`` as the tag pipeline does:
the migration operation reaches P1 of the translation unit one cycle after
the migration slot, and table responses, owner rows and CAM entries go back
to the engine. The frame count runs 0, 1, 2, 7, skipping the counts that the
engine does not use, so that a window takes half the steps. A table write in
the slot still reaches the tables before the engine's check at count 2, and a
table response still returns before the next slot. Commands, register-port requests, home lookups and occupancy
sets are free. The checker asserts:

* every block of both owner tables is free or held by one domain below
  ``NumDomains``,
* one cycle after a migration ends with ``CmdOk``, the destination block is
  held by the command's domain and the source block by that domain, by
  ``src_new_owner`` or by nobody, as the command asks,
* one cycle after a FLUSH_DOMAIN ends with ``CmdOk``, no block of either
  array is held by the flushed domain.

At 80 steps the proof covers register-port owner writes, CAM and map
accesses, rejected commands and the start of a window. A migration that
completes from reset needs more steps, because the domain must first get
both blocks by owner writes and the window then takes 14 slots, so the
second property is checked in simulation only.

The harness assumes that a register-port owner write names a domain of the
build or FREE. The RTL does not refuse such a write today, and without the
assumption the proof finds an owner write that gives a block to domain 8 of
a two-domain build.

The proof leaves out the chunk maps. That every map entry points to a chunk
that its domain owns rests on software rules (restore a map as it was saved,
never remove a domain's last column of a mapped chunk, release a source
block only when no other map entry of the domain uses it), and the proof does
not model them. It also leaves out the tag array, so that no domain's line
sits in another's block is not proved here.

Line conservation
~~~~~~~~~~~~~~~~~

The harness runs ``rl_migrate_window`` alone on LLC windows and gives every
slot to the window. The window needs only that a row or line read comes back
before the next slot, so the harness shortens the frame to two cycles and
returns rows and lines one cycle after their slot, where the tag pipeline
returns them at P4 and P7 of an eight-cycle frame. Row contents, line data and
the command (migrate, release or sweep of blocks in range, two distinct ones
for a migrate, held for the window) are free, except that tags are narrowed
to two bits, line data to one byte and sharers to zero to keep the proof
short. The checker follows every way of every offset of the source block
through the window and asserts, at the commit:

* each way is read for a move at most once, and its line is written to the
  destination or pushed to the eviction buffer at most once,
* a dirty line of the migrated logical chunk is written to the destination
  or pushed, exactly once,
* a line of another logical chunk is not read unless the window releases or
  sweeps the block, and then a dirty one (every one for a sweep) is pushed
  exactly once.

The checker also asserts at every slot that a move write follows its read
and carries the line that the read returned and the source way's entry, that
a push carries the line's address, and that a destination way is filled at
most once and only when its row read found it free. A clean line of the
migrated chunk that finds no free way is dropped, which the memory copy
allows.

A window from start to commit takes 29 steps, so the 40-step bound covers
every window that starts in the first eleven cycles after reset, with any
data and command.

The proof leaves out filter windows (their row writes and back-invalidation
pushes), the eviction buffer's drain to memory, and the tag pipeline itself.

Non-interference of victim picks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The harness holds two copies of ``rl_repl`` of the proof build and a model
of the pipeline stages that drive it (row read at P2, pick at P4, touch and
LFSR step at P5). Each cycle either an operation of domain 0 enters both
copies, the same in each, or each copy takes its own free operation of
domain 1, or nothing. Column owners are free but fixed for the run, and
every operation's eligible ways, free ways and touched way lie in its own
domain's columns. The proof asserts that every pick of domain 0 gives the
same result in both copies: whether there is a victim and, if there is, its
way.

The way is not compared when there is no victim, because ``victim_way_o``
then follows the tree of a column that the picking domain may not own. The
tag pipeline must not use the way, or anything read through it, in that
case, and no proof covers that.

The proof covers only the replacement unit. A full lookup-path proof needs
two copies of ``rl_tag_pipe`` with ``rl_xlate`` and the tag array, fed the
same operations of one domain, with hits, misses, victims and data compared,
and it does not exist yet.

In simulation, ``rl_check_repl`` is bound into every ``rl_repl`` and checks
the single-copy property that the two-copy proof rests on: a row write
changes only the touched column against a mirror of the row RAM, and a pick
reads the latest row.
