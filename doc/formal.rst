Formal proofs
=============

The proofs run on the proof build (``rl_pkg::RlCfgProof``): four chunks of
two sets, two columns of two ways, two domains and two resident slots. Each
proof is a SymbiYosys job in ``dv/formal/``. Its harness instantiates the
units under proof with free inputs, and a checker module holds the property.
The RAM wrappers elaborate their behavioural models, because the proof build
has no macro.

You run every proof with::

   make formal BUILD_DIR=build FORMAL_JOBS=3

The target runs ``FORMAL_JOBS`` jobs at a time (3 by default) and prints a
line when a job starts, a progress line with the step or frame that it has
reached every minute, and its result and time when it ends. Each job writes
its folder and log to ``build/formal/`` and gets a wall-clock limit of
``FORMAL_LIMIT`` seconds (600 by default), after which it is stopped. The
target fails when any job ends in anything but a pass, so a failed, undecided
or timed-out proof, a limit reached and a job that cannot run all fail it.
The last lines give the count of passed and failed jobs and each job's
result.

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
runs in a unit testbench of its own instead. The ownership harness also
asserts the map and line invariants itself, in the proof only.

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
     - bounded to 33 steps
     - 13 min 17 s
   * - ``repl_ni.sby``
     - non-interference of victim picks
     - ``rl_fv_repl_ni``, ``rl_check_repl``
     - abc pdr
     - proved unbounded
     - 1 min 2 s
   * - ``own.sby``
     - block ownership, map entries and lines
     - ``rl_fv_own``, ``rl_check_own``
     - abc bmc3
     - bounded to 10 steps from any state that meets the invariants
     - 3 min 39 s
   * - ``own_cover.sby``
     - a migration commit and a flush are reached
     - ``rl_fv_own``
     - btormc
     - both reached, at steps 71 and 55
     - 3 min 41 s
   * - ``regs_owner.sby``
     - owner writes of the register file
     - ``rl_fv_regs``
     - abc pdr
     - proved unbounded
     - 5 s
   * - ``moves.sby``
     - line and entry conservation
     - ``rl_fv_window``, ``rl_check_moves``
     - abc bmc3
     - bounded to 45 steps
     - 55 s
   * - ``moves_cover.sby``
     - an LLC and a filter window commit
     - ``rl_fv_window``
     - smtbmc (yices)
     - both reached, at steps 42 and 30
     - 3 s
   * - ``window.sby``
     - constant window
     - ``rl_fv_migrate``, ``rl_check_window``
     - abc pdr
     - proved unbounded
     - 14 min 43 s

Run times are wall-clock times from one ``make formal`` run with
``FORMAL_JOBS=3`` on a shared machine of eight cores at a load average of 40
to 50, with the limit raised to 2,700 seconds so that every job could end.
The run took 24 minutes 13 seconds. The ownership cover still ran
smtbmc (yices) then, which had not passed step 55 after 20 minutes, so it
was stopped and the job was moved to btormc. Its time is from a run of that
job alone. The constant-window proof took 2 minutes 54 seconds in an earlier
run and 14 minutes 43 seconds in this one, so at this load it passes only
with the raised limit. The rows of the lookup-path and victim-pick proofs keep their
own figures. A step is one clock cycle from reset, or from the start state in
the ownership jobs.

The ownership and conservation proofs use the bit-level bounded engine of
abc. Two attempts were made at an unbounded form of each. For the ownership
proof, abc pdr had not converged after 20 minutes of wall-clock time (10
minutes 38 seconds of engine time, at frame 13), and k-induction with smtbmc
(yices) at depth 4 passed its base case but failed its induction step on the
line invariant, from an engine state outside the sequencer's state encoding.
Induction would need invariants of the whole engine. For the conservation proof, abc pdr had
not converged after 15 minutes of wall-clock time (4 minutes 51 seconds of
engine time, at frame 10), and k-induction with smtbmc (yices) at depth 30
passed its base case but failed its induction step at a commit reached from a
window that had been in its body for all 30 steps with no start, so the
checker's counts were free. Both proofs therefore stay bounded.

The window cover uses smtbmc (yices). The ownership cover uses btormc,
because smtbmc had not passed step 55 after 20 minutes, where btormc reached
both covers in 3 minutes 41 seconds.

A step of the ownership proof costs far more than a step from reset, because
every step must show the invariants again over any table contents. In the
runs made while the bound was chosen, at a load average of 50 to 65, abc
bmc3 and smtbmc (yices) both took about a minute a step from step 4 on, so a
migration (71 steps from the start state in the cover, 56 of them in
the window) does not fit a bound that CI can run. The cover job shows that
the start states reach both a migration commit and the end of a flush, and
the owners after each command are checked in simulation by every top-level
test.

The lookup-path proof uses the SMT bounded engine. The attempts to prove it
unbounded are described in `Non-interference of the lookup path`_.

Non-interference of the lookup path
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The harness ``rl_fv_lookup_ni`` holds two copies of ``rl_tag_pipe`` as the
block is built: the translation unit, the LLC tag array with its replacement
unit, the filter array with its replacement unit and the decode. Domain A is
domain 0, and domain B stands for every other domain. Only the data array is
cut from the proof. The job reads ``dv/formal/rl_fv_data_cut.sv`` in its
place, a module with the ports of ``rl_data_array`` whose answers (free
write-queue entries, room for one or two booked passes, bubbles, read valid
and error flags) are a free value of each copy. The proof tool gives an
undriven net a value that the harness cannot name in an assumption, so the
cut module takes its answers from the low bits of the written line, which the
harness drives with that free value (``cut_i``). Line data therefore take no
part in the proof.

A run has two phases:

* The setup. From reset until a free point after the sweeps, each copy's
  migration slot takes the same free operation: an owner write, a commit or a
  register-port table access, with any owner below ``NumDomains``. Any table
  layout that the translation unit accepts can therefore be built, with A and
  B in any slots and any blocks of both arrays. No pass enters.
* The traffic. In each slot either a pass of A enters both copies, the same
  in each, or each copy takes its own free pass of a domain other than A, or
  nothing enters. A pass of A enters only in a slot where both copies are
  ready. As in the home, no pass enters a copy in the cycle after a pass of
  its own domain entered it. Each copy's migration slot takes its own free
  operation of B.

A pass that can place a line in the LLC (``books_room`` set) enters a copy
only while that copy's tag pipeline asserts ``room_o``, as the home issues it.
A pass of A that books room enters only where both copies assert it. Room
depends on the write queue and the write-back buffer, which B's passes fill
differently in the two copies, so these can delay A's pass but not change
what it finds. The property covers outcomes, not timing.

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

The kind, address, flags and requester of every pass are free, and
``books_room`` follows the kind and request as the home sets it. Tags are
narrowed to two bits, and the fields that the pipeline only carries (home ID,
transaction ID) are zero. The units outside the tag pipeline answer as
follows:

.. list-table::
   :header-rows: 1

   * - Answer
     - For A's pass
     - For B's passes
   * - active trackers and their lines (P4)
     - free, the same in both copies
     - free in each copy
   * - back-invalidation room (P4)
     - free, the same in both copies
     - free in each copy
   * - write-back buffer free count
     - free in each copy, every cycle
     - free in each copy, every cycle
   * - data array (write-queue room, free entries, bubbles)
     - free in each copy, every cycle
     - free in each copy, every cycle

The trackers and the back-invalidation buffer are shared, and their answers
can still differ for A (see the interface specification, section Limits of
isolation), so the proof assumes them equal. The write-back buffer and the
write queue enter only through ``room_o`` and the bubbles, so they are left
free in each copy and not assumed equal.

``rl_check_lookup_ni`` asserts for every pass of A:

* at P5, the same operation, lookup and decoded action. The lookup fields
  are compared as the pass may use them: hit way and dirty bit only on a
  hit, victim way, valid and dirty bits and address only with a victim, in
  both arrays. The back-invalidation answer is an input and is not compared.
* at P5, the same filter victim push and the same tag and filter error
  events,
* at P7, the same victim write-back (address and domain),
* at P8, the same data-out request (core, transaction, grant and home ID).

Line data and poison at P7 and P8 are compared in the simulation form only.

The harness also asserts a relational invariant:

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

   sby -f -d build/formal/lookup_ni_deep dv/formal/lookup_ni.sby deep

.. list-table::
   :header-rows: 1

   * - Task
     - Mode and depth
     - Result
     - Run time
   * - ``equal`` (default)
     - bounded, 33 steps
     - passed
     - 13 min 17 s (12 min 11 s of processor time)
   * - ``deep``
     - bounded, 37 steps
     - not finished: steps 0 to 32 passed, step 33 still open
     - stopped after 23 min 23 s
   * - ``cover``
     - cover, 40 steps
     - every cover statement reached
     - 10 min 26 s (3 min 37 s of processor time)
   * - ``induction``
     - k-induction, depth 10
     - not run on the present RTL (see below)
     - not run

The times are wall-clock times on the shared machine of eight cores. The
``equal`` run was made with ``make formal FORMAL_JOBS=1`` at a load average of
3 to 25. At 32 steps the same task passed in 10 min 19 s. The ``deep`` and
``cover`` runs were made side by side at a load average of 15 to 75. A step is
one clock cycle from reset. The tool reports an assertion or a cover statement
one step after the cycle it describes, because it samples the expression at
the clock edge, and a bound of N steps checks every assertion up to step N-1.

The depth of ``equal`` is the largest that finishes in about 15 minutes, so
that CI (``FORMAL_JOBS=2``, ``FORMAL_LIMIT=1800``, beside the test suite)
keeps a margin of two. It takes in the LLC fill (step 31) and the hits in both
arrays (step 32). The evictions of valid lines at step 33 fall one step
outside it. In the ``deep`` run, steps 29 to 32 took 1 min 4 s, 59 s, 1 min 57
s and 4 min 19 s, and step 33 had not finished after 3 min 8 s when the run
was stopped. The ``deep`` task is kept for runs outside CI, and
``make formal`` does not run it. Its bound of 37 steps takes in the P7 victim
write-back of the first LLC eviction of a valid line of A.

The cover task reaches these statements (a pass of A at P5):

.. list-table::
   :header-rows: 1

   * - Cover statement
     - Reached at step
   * - LLC fill into a victim way
     - 31
   * - LLC hit
     - 32
   * - filter hit
     - 32
   * - LLC fill that evicts a valid line
     - 33
   * - filter allocation that evicts a valid entry
     - 33

The LLC eviction is reached three steps earlier than when the victim pick
used the busy-way mask (step 36), because the pick no longer skips the ways
that the four older passes allocated.

The proof is not unbounded. Two attempts were made, both on the RTL before
fills booked their buffer room at issue (with the write queue assumed to
answer A alike in both copies), and neither was repeated on the present RTL:

* k-induction of depth 10 with the SMT engine, on the invariant without the
  rule on table domains, ended in an induction counterexample. A CAM entry of
  copy 1 named domain 32, which the register port never writes, and a pass of
  that domain stepped A's LFSR, because the replacement unit indexes its LFSRs
  with the low bits of the domain. The rule was added to the invariant.
* With the rule, k-induction of depth 10 was undecided after 48 minutes, and
  one of depth 12 was stopped after 35 minutes, three steps short of its end.
  abc pdr, on the harness before the rule was added, had not converged after
  5 minutes 13 seconds of engine time (frame 15) when it was stopped.

The ``induction`` task holds the depth-10 form, so that it can be repeated on
a less loaded machine.

The simulation form runs in ``dv/unit/lookup_ni``, which ``make test`` runs in
the simulator and in Verilator. The testbench drives the same harness with the
real data array, so it also compares A's lines. It writes the tables with
owner and register-port table writes (A owns column 0 and B column 1 of every
chunk in both arrays, and B's map is rotated by one chunk) and then sends
passes of every kind for A and for B, while B's migration slot takes table
reads, map writes, row reads, closes and opens of B's own blocks. Each copy
has a write-back buffer model that takes an entry for every victim write-back
and frees one at random, so B's victims fill each copy's buffer and write
queue differently. The trackers start at most one a cycle, on a line that no
other active tracker holds, and are the same in both copies, because the
filter's tracker checks expect that. The checker stays on for the whole of
each of the 20 rounds of 2,000 cycles, and the testbench fails when fewer
than 200 hits of A or no line of A were compared.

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
table response still returns before the next slot. Commands, register-port
requests and home passes are free.

The harness also holds a tag model of both arrays. Each stored line has a
valid bit, its logical chunk and the domain that placed it, which the harness
keeps in the low tag bits, so the engine carries it along when it copies an
entry. The model is changed by these events:

* A home pass allocates at P5 in a way of its choice in an owned column of
  the chunk that it translated to, unless it has no translation in either
  array, a closed block or a closing domain, as the decoder decides at P4.
  Every allocation sets the block's occupancy bit.
* An eviction invalidates any line of a block that is not closed.
* A migration row read returns the row at P2, with the dirty, exclusive,
  uncorrectable and sharer fields free. A move read invalidates its way, a
  move write or a filter row write stores the entries that the engine sends
  and sets the occupancy bit of a block that receives a line.

Allocations reach P5 in the first three cycles of a frame and slot
operations reach P1 in the fourth, so the two never meet in one cycle.

The tables, the map RAMs, the CAM, the occupancy bits and the tag model take
no reset. They start from any state in which the invariants below hold, with
no block closed, no domain closing, no table response in flight and distinct
domains of the build in the CAM. The engine starts from reset, so a command
can start on tables that already hold owned blocks, mapped chunks and lines.

The harness notes, for each map entry, the domain that it was last restored
or committed for. A slot that leaves residency (its CAM entry is cleared or
changed, or its domain's flush ends) drops these notes. The checker and the
harness assert:

* every block of both owner tables is free or held by one domain below
  ``NumDomains``,
* one cycle after a migration ends with ``CmdOk``, the destination block is
  held by the command's domain and the source block by that domain, by
  ``src_new_owner`` or by nobody, as the command asks,
* one cycle after a FLUSH_DOMAIN ends with ``CmdOk``, no block of either
  array is held by the flushed domain,
* every valid map entry of a resident domain that is not being flushed
  points to a chunk in which the domain owns a column, in both arrays, and a
  home pass with a valid map entry finds an owned column at P2,
* every valid line of the tag model sits in a block that is held by the
  line's domain and whose occupancy bit is set,
* as lemmas, every valid entry of a resident slot was noted for the slot's
  domain, and every noted valid entry points to a chunk in which its domain
  owns a column, unless the domain is being flushed.

The proof assumes the two software rules that the block does not check (see
Software rules in the interface specification):

* A CAM write that makes a slot resident for a domain finds every valid entry
  of the slot's maps noted for that domain, that is, restored with that
  domain since the slot last held another one.
* No commit or owner write takes away a domain's last column of a chunk that
  a noted valid entry of the domain points to, unless the domain is being
  flushed. The entry that the same commit rewrites is exempt.

The block's own checks carry the rest: a restore is refused for a resident
slot and for a domain that owns no column of the chunk, a commit writes the
map entry of the slot that the check found, and register accesses to the
migrating domain's CAM entry, map and blocks are held until the command ends.

The harness drives the register-port requests itself and assumes that an
owner write names a domain of the build or FREE. The register file refuses
any other owner write with PSLVERR and never sends it to the tables, and
``regs_owner.sby`` proves that of ``rl_regs`` (see `Owner writes of the
register file`_). Without the assumption the proof finds an owner write that
gives a block to domain 8 of a two-domain build.

The bound is 10 steps from the start state. Within it an owner write can
complete, because its close and its write take two slots and a slot comes
every four cycles. Register writes of the CAM and the maps reach the tables,
home passes allocate, lines are evicted, and a command is taken and checked.
A window's close comes after the bound, so no migration and no flush
completes inside it.

The cover job ``own_cover.sby`` starts from one state that meets the
invariants: domain 0 is resident with both columns of chunk 0 in each array,
its logical chunk 0 mapped there and one line in set 0, way 0 of each array,
and domain 1 is resident with no block. It keeps the register port, home
passes and evictions quiet and sends one MIGRATE of domain 0 inside chunk 0
or one FLUSH_DOMAIN of domain 1. It reaches the migration's ``CmdOk`` at
step 71 and the flush's at step 55. The flushed domain holds no block, so
that cover has no sweep window.

The harness decides allocations by the decoder's rules written out again, not
by ``rl_pipe_decode``, and it applies slot operations to the tag model at P1,
where the tag pipeline applies them at P2 to P5. The compressed frame moves
the stages relative to each other, so an ordering fault that needs the real
stage distances can be missed.

In simulation, ``rl_check_own`` is bound into ``rl_llc_top``. It checks the
owner range, the owners after each command and the owned column of every
home pass with a valid map entry. The map RAMs and the lines' domains are not
visible there, so the map and line invariants are checked in the proof only.
``rl_tag_pipe_llc`` asserts in simulation that an allocation takes a way of
an owned column.

Line conservation
~~~~~~~~~~~~~~~~~

The harness runs ``rl_migrate_window`` alone on LLC and filter windows and
gives every slot to the window. The window needs only that a row or line read
comes back before the next slot, so the harness shortens the frame to two
cycles and returns rows and lines one cycle after their slot, where the tag
pipeline returns them at P4 and P7 of an eight-cycle frame. Row contents,
line data and the command (LLC or filter, migrate, release or sweep of blocks
in range, two distinct ones for a migrate, held for the window) are free,
except that tags are narrowed to two bits, line data to one byte and sharers
to the cores of the build (zero in LLC rows) to keep the proof short. A
filter row holds an address at most once in a block, as the filter does. The
checker follows every way of every offset of the source block through the
window and asserts, at the commit of an LLC window:

* each way is read for a move at most once, and its line is written to the
  destination or pushed to the eviction buffer at most once,
* a dirty line of the migrated logical chunk is written to the destination
  or pushed, exactly once,
* a line of another logical chunk is not read unless the window releases or
  sweeps the block, and then a dirty one (every one for a sweep) is pushed
  exactly once.

At the commit of a filter window it asserts:

* an entry of the migrated logical chunk is copied to the destination or
  pushed to the back-invalidation reserve, exactly once, and cleared from
  the source once,
* an entry of another logical chunk is pushed exactly once and cleared once
  if the window releases or sweeps the block, and is otherwise left alone,
* an uncorrectable entry is cleared without a push on release or sweep, and
  is otherwise left alone.

The checker also asserts at every slot that a move write follows its read
and carries the line that the read returned and the source way's entry, that
an eviction push carries the line's address, and that a destination way is
filled at most once and only when its row read found it free. A filter fill
must carry a wanted entry of the source row, and every back-invalidation push
must carry the address and sharers of a displaced entry, with the reserve
flag set. A clean LLC line of the migrated chunk that finds no free way is
dropped, which the memory copy allows. A filter entry is never dropped,
because its sharers would lose their tracking.

The harness gives the window a slot every third cycle, with rows and lines
back one cycle after their slot. The window sends each body operation from a
copy of its plan registered in the cycle before the slot, so a row must be
back two cycles ahead of the next slot. The block's eight-cycle frame gives
it more, and a two-cycle frame in the harness would break that assumption of
the design (it gave a false counterexample at step 11).

The cover job ``moves_cover.sby`` reaches the first commit of a filter window
at step 30 and of an LLC window at step 42. The 45-step bound therefore holds
every window whose commit comes by step 44, that is, LLC windows that start
in the first three cycles after reset and filter windows that start in the
first fifteen, with any data and command. The run times in the table are from
single runs of these two jobs on a machine with other jobs running.

The proof leaves out the eviction buffer's drain to memory, the
back-invalidation buffer and the tag pipeline itself.

Non-interference of victim picks
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The harness holds two copies of ``rl_repl`` of the proof build and a model
of the pipeline stages that drive it (row read and domain at P2, pick at P4,
touch and LFSR step at P5). The harness does not hold a domain's operations
apart, so a pick of domain 0 may miss the touch and LFSR step of domain 0's
operation one cycle ahead, alike in both copies. The tag pipeline never meets
that case, because the home never issues two passes of one domain in adjacent
cycles. Each cycle either an operation of domain 0 enters both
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
