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

The harnesses of the window and ownership proofs share ``rl_fv_engine``,
which holds reset for the first cycle, counts the slot frame, keeps a
register-port request stable until it is taken and drives ``rl_migrate`` with
the free inputs of its harness.

Every checker is written twice. The proof form, under ``FORMAL``, is one
clocked expression per property, because the proof tool reads no sequences or
implications. The simulation form is a concurrent assertion. The top-level
testbench compiles the checkers and ``dv/formal/rl_formal_bind.sv``, which
binds them into ``rl_migrate`` and ``rl_llc_top`` of the large and small
builds. The lookup-path checker compares two copies, so its simulation form
runs in a unit testbench of its own instead.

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
   * - ``lookup_ni.sby``
     - non-interference of the lookup path and the filter
     - ``rl_fv_lookup_ni``, ``rl_check_lookup_ni``
     - smtbmc (yices)
     - bounded to 37 steps, not finished (34 steps passed)
     - stopped after 59 min
   * - ``repl_ni.sby``
     - non-interference of victim picks
     - ``rl_fv_repl_ni``, ``rl_check_repl``
     - abc pdr
     - proved unbounded
     - 1 min 2 s
   * - ``own.sby``
     - block ownership
     - ``rl_fv_own``, ``rl_check_own``
     - abc bmc3
     - bounded to 80 steps
     - 6 min 32 s
   * - ``regs_owner.sby``
     - owner writes of the register file
     - ``rl_fv_regs``
     - abc pdr
     - proved unbounded
     - 7 s
   * - ``moves.sby``
     - line conservation
     - ``rl_fv_window``, ``rl_check_moves``
     - abc bmc3
     - bounded to 120 steps
     - 3 min 55 s
   * - ``window.sby``
     - constant window
     - ``rl_fv_migrate``, ``rl_check_window``
     - abc pdr
     - proved unbounded
     - 2 min 54 s

Run times are wall-clock times of one ``make formal`` run on a shared machine
at a load average of 40 to 75, which took 16 minutes 20 seconds for all six
jobs, except for the conservation proof. Its bound was raised from 40 to 120
steps after that run, and its time is from a run of the job alone. A step is
one clock cycle from reset.

The ownership and conservation proofs use the bit-level bounded engine of
abc, because the SMT engines had not passed 70 steps (ownership) and 33
steps (conservation) after five minutes. abc pdr had not converged on the
ownership proof after 5 minutes 38 seconds of engine time (13 minutes of
wall-clock time, at frame 77), nor on the conservation proof after 3 minutes
56 seconds of engine time (15 minutes of wall-clock time, at frame 16). With
the bound of the ownership proof raised to 110 steps, abc bmc3 passed 86
steps in 8 minutes 39 seconds and had not finished step 87 three minutes
later.

The lookup-path proof uses the SMT bounded engine. The attempts to prove it
unbounded are described in `Non-interference of the lookup path`_.

Non-interference of the lookup path
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The harness ``rl_fv_lookup_ni`` holds two copies of ``rl_tag_pipe`` as the
block is built: the translation unit, the LLC tag array with its replacement
unit, the filter array with its replacement unit and the decode. Domain A is
domain 0, and domain B stands for every other domain. Only the data array is
cut from the proof. The job reads ``dv/formal/rl_fv_data_cut.sv`` in its
place, a module with the ports of ``rl_data_array`` whose answers (busy ways,
free write-queue entries, bubbles, read valid and error flags) are a free
value of each copy. The proof tool gives an undriven net a value that the
harness cannot name in an assumption, so the cut module takes its answers
from the low bits of the written line, which the harness drives with that
free value (``cut_i``). Line data therefore take no part in the proof.

A run has two phases:

* The setup. From reset until a free point after the sweeps, each copy's
  migration slot takes the same free operation: an owner write, a commit or a
  register-port table access, with any owner below ``NumDomains``. Any table
  layout that the translation unit accepts can therefore be built, with A and
  B in any slots and any blocks of both arrays. No pass enters.
* The traffic. In each slot either a pass of A enters both copies, the same
  in each, or each copy takes its own free pass of a domain other than A, or
  nothing enters. A pass of A enters only in a slot where both copies are
  ready. Each copy's migration slot takes its own free operation of B.

An operation of B may be a close, open, row read, move read, move write, row
write, commit, owner write, domain close or domain clear, each with a
register-port table access beside it. It keeps these rules, which the
migration engine and the register file enforce:

.. list-table::
   :header-rows: 1

   * - Field
     - Rule
   * - domain
     - below ``NumDomains`` and not A
   * - named blocks
     - not owned by A in that copy
   * - new owners (commit, owner write)
     - free, or a domain below ``NumDomains`` other than A
   * - map write of a commit
     - not to A's slot
   * - ways of a move, row read or row write
     - not in a column that A owns in that chunk
   * - table writes (CAM, maps)
     - not to A's slot, and no CAM entry naming A

The kind, address, flags and requester of every pass are free. Tags are
narrowed to two bits, and the fields that the pipeline only carries (home ID,
transaction ID) are zero. The back-invalidation room and the active trackers
at P4 are free, the same in both copies for A's pass. The write-back buffer
room is free in each copy, and its answer to A's pass is assumed to be the
same in both, because the buffer is shared (see the interface
specification, section Limits of isolation).

The write queue's room and the busy-way mask are handled in one of two ways,
chosen by the define ``RL_FV_FREE_QUEUE``:

.. list-table::
   :header-rows: 1

   * - Task
     - Write queue at A's lookup
     - Expected on the present RTL
   * - ``equal`` (default)
     - the same room and busy ways in both copies
     - pass
   * - ``free``
     - free in each copy
     - counterexample

``rl_check_lookup_ni`` asserts for every pass of A:

* at P5, the same operation, lookup and decoded action. The lookup fields
  are compared as the pass may use them: hit way and dirty bit only on a
  hit, victim way, valid and dirty bits and address only with a victim, in
  both arrays. The shared-buffer answers are inputs and are not compared.
* at P5, the same filter victim push and the same tag and filter error
  events,
* at P7, the same victim write-back (address and domain),
* at P8, the same data-out request (core, transaction, grant and home ID).

Line data and poison at P7 and P8 are compared in the simulation form only.

The harness also asserts a relational invariant, which the attempts at an
unbounded proof below rely on:

* both copies run the same sweeps and frame count,
* every valid CAM entry and every owned block names a domain below
  ``NumDomains``, because a larger number would index A's LFSR and marks,
* during the setup, both copies hold the same tables, arrays, replacement
  rows, LFSRs and marks,
* after the setup, both copies agree on which blocks and slots are A's, and
  hold the same closed bits of A's blocks, A's map entries, A's closing bit,
  A's marks and LFSRs in both arrays, and A's columns of the tag, filter and
  replacement arrays.

Results
^^^^^^^

The job has four tasks. ``make formal`` runs the default one (``equal``), and
you run the others by name, for example::

   sby -f -d build/formal/lookup_ni_free dv/formal/lookup_ni.sby free

.. list-table::
   :header-rows: 1

   * - Task
     - Mode and depth
     - Result
     - Run time
   * - ``equal``
     - bounded, 37 steps
     - not finished: steps 0 to 33 passed, step 34 still open
     - stopped after 59 min
   * - ``free``
     - bounded, 34 steps
     - counterexample at step 23
     - 1 min 48 s (1 min 27 s of processor time)
   * - ``cover``
     - cover, 40 steps
     - every cover statement reached
     - 9 min 17 s (4 min 17 s of processor time)
   * - ``induction``
     - k-induction, depth 10
     - undecided
     - stopped after 48 min

The times are wall-clock times on the shared machine at a load average of 40
to 90. A step is one clock cycle from reset. The sweeps end at step 9, and
the migration slots at steps 16 and 24 take the two setup operations that a
layout needs (owner, map and CAM writes for A in both arrays). The first pass
of A in the cover traces enters at step 25 and is at P5 at step 30. The tool
reports an assertion or a cover statement one step after the cycle it
describes, because it samples the expression at the clock edge, so the tables
give the reported steps.

The cover task reaches every cover statement within the bound of the
``equal`` task:

.. list-table::
   :header-rows: 1

   * - Cover statement (a pass of A at P5)
     - Reached at step
   * - LLC fill into a victim way
     - 31
   * - LLC hit
     - 32
   * - LLC fill that evicts a valid line
     - 36
   * - filter hit
     - 32
   * - filter allocation that evicts a valid entry
     - 33

The bound of 37 steps checks every assertion up to step 36, so it takes in
the P5 comparison of the pass that evicts a valid line of A in the LLC, which
is the last of the five. The victim write-back of that pass at P7 falls two
steps outside it. The run has not reached that bound. Steps 30 to 33 took 1
min 46 s, 3 min 28 s, 6 min 57 s and 16 min 26 s, each about twice the one
before, and step 34 had not finished after 14 min 29 s when the run was stopped.
The 34 steps that passed take in the LLC fill (step 31), the hits in both
arrays (step 32) and the filter eviction (step 33), but not the LLC eviction.
The job therefore counts as failed, and it cannot finish in the time that
``make formal`` has for it.

The proof is not unbounded. Two attempts were made:

* k-induction of depth 10 with the SMT engine, on the invariant without the
  rule on table domains, ended in an induction counterexample. A CAM entry of
  copy 1 named domain 32, which the register port never writes, and a pass of
  that domain stepped A's LFSR, because the replacement unit indexes its LFSRs
  with the low bits of the domain. The rule was added to the invariant.
* With the rule, k-induction of depth 10 had not finished its last induction
  step after 31 minutes (48 minutes in all) when it was stopped, and one of
  depth 12 was stopped after 35 minutes, three steps short of its end. abc
  pdr, on the harness before the rule was added, had not converged after 5
  minutes 13 seconds of engine time (frame 15) when it was stopped.

The ``induction`` task holds the depth-10 form of the second attempt, so that
it can be repeated on a less loaded machine.

The ``free`` task shows how the write queue still changes what A sees on the
present RTL. Its first counterexample is a pass of A that ends with
``ResErrMap`` in both copies, because A's map entry for that chunk is
invalid. The action is the same, but the LLC victim flag at P5 differs,
because the busy-way mask of one copy covers both ways of A's column and that
of the other leaves one free. The checker compares the victim flag of every
pass, so it reports this lookup. An earlier run of the task, in which the
harness's divergence flag (meant for the testbench only) had switched the
checker off, ran to step 32 (32 min 20 s) and found a difference in the
outcome itself. At P4 of a fill of A, the busy-way mask of copy 0 marks both
ways of A's column in that set, and that of copy 1 marks one of them. The fill
ends with ``ResNoWay`` and writes nothing in copy 0, while in copy 1 it
allocates the free way, touches the PLRU row and steps A's LFSR, and the
relational invariant reported A's LFSRs differing. The proof form now keeps
the checker on. A change of the fill flow that keeps the write queue from
changing A's outcome must make this task pass, or must show that the victim
flag of a pass that writes nothing is not used.

The simulation form runs in ``dv/unit/lookup_ni``, which ``make test`` runs in
the simulator and in Verilator. The testbench drives the same harness with the
real data array, so it also compares A's lines. It writes the tables with
owner and register-port table writes (A owns column 0 and B column 1 of every
chunk in both arrays, and B's map is rotated by one chunk) and then sends
passes of every kind for A and clean reads and fills for B, while B's
migration slot takes table reads, map writes, row reads, closes and opens of
B's own blocks. The checker is disabled from the first pass of A for which
the write queue or the write-back buffer answers differ between the copies,
and the round ends there. The testbench fails when fewer than 200 hits of A
or no line of A were compared.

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
and leaves every other input free: commands, register-port requests (held
until taken), the rows and lines that the pipeline returns, owner rows, CAM entries, trackers,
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

The harness drives the register-port requests itself and assumes that an
owner write names a domain of the build or FREE. The register file refuses
any other owner write with PSLVERR and never sends it to the tables, and
``regs_owner.sby`` proves that of ``rl_regs`` (see `Owner writes of the
register file`_). Without the assumption the proof finds an owner write that
gives a block to domain 8 of a two-domain build.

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

A window from start to commit takes 29 steps, so the 120-step bound covers
every window that starts in the first 91 cycles after reset, with any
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
case. The lookup-path proof checks this, because it compares the whole action
decoded for each of domain A's passes.

In simulation, ``rl_check_repl`` is bound into every ``rl_repl`` and checks
the single-copy property that the two-copy proof rests on: a row write
changes only the touched column against a mirror of the row RAM, and a pick
reads the latest row.

Owner writes of the register file
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

``rl_fv_regs`` drives ``rl_regs`` of the proof build with free APB requests
and free engine, profiling and error inputs, and asserts that a table request
that writes an owner table names FREE or a domain below ``NumDomains``. This
is the guarantee that the ownership harness assumes. A cover statement shows
that an owner write giving a block to a domain is reached (step 10). The
simulation form is the concurrent assertion at the end of ``rl_regs``.
