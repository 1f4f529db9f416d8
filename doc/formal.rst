Formal proofs
=============

The proofs run on the proof build (``rl_pkg::RlCfgProof``): four chunks of
two sets, two columns of two ways, two domains and two resident slots. Each
proof is a SymbiYosys job in ``dv/formal/``. Its harness instantiates the
units under proof with free inputs, and a checker module holds the property.
The RAM wrappers elaborate their behavioural models, because the proof build
has no macro.

You run every proof with::

   make formal BUILD_DIR=build FORMAL_JOBS=3 FORMAL_LIMIT=3600

The target runs ``FORMAL_JOBS`` jobs at a time (3 by default) and prints a
line when a job starts, a progress line with the step or frame that it has
reached every minute, and its result and time when it ends. Each job writes
its folder and log to ``build/formal/`` and gets a wall-clock limit of
``FORMAL_LIMIT`` seconds (600 by default), after which it is stopped. The
command above raises the limit to 3,600 seconds, as CI does, because the
issue arbiter's slot proof has taken up to 25 minutes alone and longer beside the
tests, and on a loaded machine the constant-window proof has taken 14 minutes
43 seconds and the lookup-path proof 9 minutes. The
target fails when any job ends in anything but a pass, so a failed, undecided
or timed-out proof, a limit reached and a job that cannot run all fail it.
The last lines give the count of passed and failed jobs and each job's
result.

The harnesses of the window and ownership proofs share ``rl_fv_engine``,
which holds reset for the first cycle (the ownership harness never resets
it), counts the slot frame, keeps a register-port request stable until it is
taken and drives ``rl_migrate`` with the free inputs of its harness.

Every checker is written twice. The proof form, under ``FORMAL``, is one
clocked expression per property, because the proof tool reads no sequences or
implications. The simulation form is a concurrent assertion. The top-level
testbench compiles the checkers and ``dv/formal/rl_formal_bind.sv``, which
binds them into ``rl_migrate``, ``rl_repl``, ``rl_home_issue`` and
``rl_llc_top`` of the large and small builds. The lookup-path checker compares
two copies, so its simulation form runs in a unit testbench of its own
instead. The ownership harness also asserts its map, line and engine
invariants itself, in the proof only.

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
     - smtbmc (bitwuzla)
     - bounded to 9 steps from any state that meets the invariant
     - 9 min 0 s
   * - ``repl_ni.sby``
     - non-interference of victim picks
     - ``rl_fv_repl_ni``, ``rl_check_repl``
     - abc pdr
     - proved unbounded
     - 1 min 2 s
   * - ``own.sby``
     - block ownership, map entries and lines
     - ``rl_fv_own``, ``rl_check_own``
     - smtbmc (bitwuzla)
     - bounded to 15 steps from any state that meets the invariants, and
       proved unbounded by a task outside ``make formal``
     - 3 min 52 s
   * - ``own_cover.sby``
     - LLC and filter migration commits, a release and a flush end are
       reached
     - ``rl_fv_own``
     - smtbmc (bitwuzla)
     - all reached, at steps 4 to 14
     - 1 min 57 s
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
   * - ``issue_grants_t4.sby``
     - issue arbiter grant bound and its invariants, 4 trackers
     - ``rl_fv_issue``, ``rl_check_issue``
     - smtbmc (yices), k-induction
     - proved unbounded
     - 33 s
   * - ``issue_grants_t3.sby``
     - issue arbiter grant bound and its invariants, 3 trackers
     - ``rl_fv_issue``, ``rl_check_issue``
     - smtbmc (yices), k-induction
     - proved unbounded
     - 5 s
   * - ``issue_slots_t3.sby``
     - issue arbiter slot bound, 3 trackers
     - ``rl_fv_issue``, ``rl_check_issue``
     - abc pdr
     - proved unbounded, with the invariants of ``issue_grants_t3``
     - 6 min 50 s

Run times are wall-clock times from one ``make formal`` run with
``FORMAL_JOBS=3`` on a shared machine of eight cores at a load average of 40
to 50, with the limit raised to 2,700 seconds so that every job could end.
The run took 24 minutes 13 seconds. The two ownership rows are from a later
run of those two jobs alone, ``make formal`` with ``FORMAL_JOBS=2`` and
``FORMAL_SBY`` naming them, at a load average of 30 to 35. The
constant-window proof took 2 minutes 54 seconds in an earlier
run and 14 minutes 43 seconds in this one, so at this load it passes only
with the raised limit. The rows of the lookup-path and victim-pick proofs keep their
own figures. The three rows of the issue arbiter are from two runs of
``dv/formal/run_formal.py``, one with ``--jobs 2`` for the grant jobs and one
with ``--jobs 1 --limit 3600`` for the slot job, at a load average of 4 to 8.
An earlier form of the held-room rule, which let the room bookings pass each
held urgent pass, proved in 7 s, 18 s and 9 minutes 16 seconds. Before the
held urgent passes let other domains' room bookings go, the slot
proof took 12 minutes 18 seconds at a load average of 7 to 19. It took 6
minutes 31 seconds before the arbiter's pick was restructured and 25 minutes
12 seconds after it, at a load average of 2 to 10, before its
harness took its own checks as given (see `Issue arbiter wait bound`_).
Without the copy invariants below, it took 29 minutes 42 seconds at a higher
load and 48 minutes 21 seconds at that one. A step is one clock cycle from
reset, or from the start state in the ownership and lookup-path jobs.

The ownership proof is also proved unbounded by its ``induction`` task, as
described in `Block ownership`_, but ``make formal`` runs its bounded task,
which is faster. The conservation proof uses the bit-level bounded
engine of abc. Two attempts were made at an unbounded form of it. abc pdr had
not converged after 15 minutes of wall-clock time (4 minutes 51 seconds of
engine time, at frame 10), and k-induction with smtbmc (yices) at depth 30
passed its base case but failed its induction step at a commit reached from a
window that had been in its body for all 30 steps with no start, so the
checker's counts were free. The conservation proof therefore stays bounded.

The window cover uses smtbmc (yices). The ownership jobs use smtbmc with
bitwuzla. On an earlier version of the harness, the map invariants alone
passed 5 steps in 55 seconds with bitwuzla and had not finished after 6
minutes with yices, and abc bmc3 had not passed step 4 of the whole proof
after 28 minutes. The ownership cover writes no waveform (``vcd off``),
because writing the four traces took three quarters of its run. To get the
traces, run a copy of the job without that option.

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

The proof does not start from reset. Both copies start after their
initialization sweeps from one free state of A, so that A's lines are already
in place and the first pass of A can hit, miss or evict a valid line in either
array. In each slot either a pass of A enters both copies, the same in each,
or copy 1 takes a free pass of a domain other than A, or nothing enters. A
pass of A enters only in a slot where both copies are ready. As in the home,
no pass enters a copy in the cycle after a pass of its own domain entered it.
Copy 1's migration slot takes a free operation of B.

Copy 0 is the reference. It holds A's state and nothing of B, and it takes no
pass and no slot operation of B. Copy 1 starts with any state of B and takes
any traffic of B. Every behaviour of B is therefore compared with the same
reference, and because equality is transitive, any two behaviours of B give A
the same outcomes.

The start state
^^^^^^^^^^^^^^^

At step 0 the harness assumes the following of the two copies. The state of A
and of B is free otherwise, so A's lines can be valid, dirty, shared or marked
uncorrectable, and A's replacement bits and LFSRs can take any value.

.. list-table::
   :header-rows: 1

   * - State
     - Both copies
     - Copy 0
     - Copy 1
   * - blocks and slot of A
     - the same, in any blocks of both arrays and any slot
     -
     -
   * - A's map entries, closing bit, closed blocks, marks and LFSRs
     - the same
     -
     -
   * - A's columns of the tag, filter and replacement rows
     - the same
     -
     -
   * - other blocks
     -
     - free, not closed
     - free or held by B
   * - other slots and their map entries
     -
     - cleared
     - free
   * - B's closing bit and marks
     -
     - cleared
     - free
   * - ways and replacement bits outside A's blocks
     -
     - zero, as the sweep leaves them
     - free
   * - stored tag and filter entries
     - code words, clean or with the uncorrectable mark that a move writes
     -
     -
   * - stored tags
     - narrowed to two bits, as the passes' tags are
     -
     -
   * - frame slot
     - the same, free
     -
     -
   * - passes, slot operations and row writes in flight
     - none
     -
     -

Every valid CAM entry and every owned block names a domain below
``NumDomains``, and no domain sits in two slots. A single-bit upset of a
stored entry is not in the start state, because the proof build has no way to
make one.

The stages are empty because the harness names the stage registers that start
a write or an output (the pass and slot-operation valid bits of P1 to P7, the
table access at P1, the row-write flags at P5 and P6 and the data-out valid at
P8) and assumes them clear, as well as its own record of the passes of the
last cycle. The stage registers are internal registers of the tag pipeline
and its units, so a change to the pipeline's stages needs the list checked
again.

Traffic
^^^^^^^

A pass that can place a line in the LLC (``books_room`` set) enters a copy
only while that copy's tag pipeline asserts ``room_o``, as the home issues it.
A pass of A that books room enters only where both copies assert it. Room
depends on the write queue and the write-back buffer, which B's passes fill
in copy 1 only, so these can delay A's pass but not change what it finds. The
property covers outcomes, not timing.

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
     - free in copy 1
   * - back-invalidation room (P4)
     - free, the same in both copies
     - free in copy 1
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

Checks
^^^^^^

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

The harness also asserts at every step the part of the start state that must
hold for good:

* both copies have ended their sweeps and count the same frame slot,
* every valid CAM entry and every owned block names a domain below
  ``NumDomains``, because a larger number would index A's LFSR and marks,
  and no domain sits in two slots,
* both copies agree on which blocks and slots are A's, and hold the same
  closed bits of A's blocks, A's map entries, A's closing bit, A's marks and
  LFSRs in both arrays, and A's columns of the tag, filter and replacement
  arrays.

The ``induction`` task builds the harness with ``CarriedRows`` set, and the
harness then also asserts at every step, in each copy:

* the harness has left its setup phase, in which both copies take free slot
  operations,
* every stored LLC tag entry is a code word, clean or with the uncorrectable
  mark,
* every row that the LLC tag array and the two replacement units carry holds
  the stored row of its set. This covers the RAM output at P3 (unless the
  write of the last cycle went to that set), the rows at P4 and P5, and the
  row written in the last cycle. A carried LLC way holds the stored entry and
  check bits, its corrected flag is clear, and its uncorrectable flag is set
  exactly for a marked entry.

The LLC tags and the replacement trees write back the whole row that a pass
carries, so a stale row in a pass of B could change A's ways in copy 1.
These assertions hold on the start state, whose stages are empty. The other
tasks leave them out, and their model is unchanged.

Results
^^^^^^^

The job has four tasks. ``make formal`` runs the default one (``equal``), and
you run the others by name, for example::

   sby -f -d build/formal/lookup_ni_cover dv/formal/lookup_ni.sby cover

.. list-table::
   :header-rows: 1

   * - Task
     - Mode and depth
     - Result
     - Run time
   * - ``equal`` (default)
     - bounded, 9 steps
     - passed
     - 9 min 0 s (7 min 34 s of processor time)
   * - ``deep``
     - bounded, 10 steps
     - passed, as the base case of the ``induction`` run
     - 24 min 23 s, beside the induction step
   * - ``cover``
     - cover, 10 steps
     - every cover statement reached
     - 2 min 15 s (1 min 42 s of processor time)
   * - ``induction``
     - k-induction, depth 10
     - base case passed, induction step not finished, so undecided
     - stopped by hand after 62 min, in the last step of the induction search

The times are wall-clock times on the shared machine of eight cores. The
``equal`` and ``cover`` runs were made at a load average of 30 to 35, and the
``induction`` run (with its base case, which checks the ``deep`` bound and
the carried-row assertions) at a load average that varied between 4 and 51.
The ``equal`` run was made by the runner of ``make formal`` with one job. In
it, steps 0 to 5 took 10 to 18 s each, step 6 took 1 min 1 s, step 7
1 min 26 s and step 8 5 min 6 s. In the base case of an earlier
``induction`` run, at a load average of 30 to 35, steps 8 and 9 took
9 min 51 s and 9 min 13 s, so a tenth step would double the time of the job.
The depth of ``equal`` is therefore the largest that finishes in about 15
minutes, so that CI (``FORMAL_JOBS=2``, ``FORMAL_LIMIT=3600``, beside the test
suite) keeps a margin. It takes in the first pass of A, which can hit, fill or
evict a valid line in either array (step 6), the next pass of A, which the
issue hold keeps two cycles behind it (step 8), a pass of B between them in
copy 1, and the victim write-back of the first eviction at P7 (step 8). The
``deep`` task is kept for runs outside CI, and ``make formal`` does not run
it.

The bounded tasks use smtbmc with bitwuzla. With yices, an earlier form of
this harness had not finished step 6 after ten minutes, where bitwuzla took
about a minute. The cover task uses yices, which reaches every cover statement
in about two minutes.

The cover task reaches these statements, each for a pass of A:

.. list-table::
   :header-rows: 1

   * - Cover statement
     - Reached at step
   * - LLC fill into a victim way (P5)
     - 6
   * - LLC hit (P5)
     - 6
   * - LLC fill that evicts a valid line (P5)
     - 6
   * - filter hit (P5)
     - 6
   * - filter allocation that evicts a valid entry (P5)
     - 6
   * - filter victim push (P5)
     - 6
   * - victim write-back (P7)
     - 8

A step is one clock cycle from the start state. The tool reports an assertion
or a cover statement one step after the cycle it describes, because it samples
the expression at the clock edge, and a bound of N steps checks every
assertion up to step N-1. The first pass of A can enter at step 0 and reaches
P5 in the cycle of step 5, so step 6 is the first at which its lookup is
compared.

The proof is not unbounded. The ``induction`` task (k-induction of depth 10
with the SMT engine) has been run three times from this start state:

.. list-table::
   :header-rows: 1

   * - Harness
     - Result
   * - without the carried-row assertions
     - induction counterexample after 19 min 35 s
   * - with the carried-row and code-word assertions
     - induction counterexample after 26 min 5 s
   * - with these and the setup-phase assertion (present form)
     - base case passed after 24 min 23 s. The induction step failed at
       every shorter depth, was still solving the full depth of 10 steps
       after about 25 minutes and was stopped after 62 minutes, so it is
       undecided.

In the first counterexample, a scrub write of B at P5 in copy 1 forwards a
row to A's read at P3 that the free start state left in flight, with the
stored code word but a clear uncorrectable flag on one of A's ways, so A's
mark at P4 differs between the copies while the stored rows stay equal. The
carried-row assertions rule this out. In the second, the harness was still
in its setup phase at the migration slot of step 7, where both copies take
the same free slot operation, and no pass entered in the first eight steps.
The tool had not written the failing steps of the trace after 25 minutes, so
the run was stopped there, and the setup-phase assertion was added because
the start state has left that phase for good.

An unbounded proof still needs the induction step to close, and in every run
so far no shorter depth has closed it. State that outlives the pipeline is the
place to look next, for example copy 0's state of B, which the start state
clears but the induction step leaves free.

The simulation form runs in ``dv/unit/lookup_ni``, which ``make test`` runs in
the simulator and in Verilator. The testbench drives the same harness with the
real data array, so it also compares A's lines. It starts from reset and
builds its tables through the harness's setup port, which holds the passes
back and gives both copies the same migration-slot operation, and which the
proof does not use. It writes the tables with owner and register-port table
writes (A owns column 0 and B column 1 of every chunk in both arrays, and B's
map is rotated by one chunk) and then sends passes of every kind for A and for
B to both copies, while B's migration slot takes table reads, map writes, row
reads, closes and opens of B's own blocks. Each copy has a write-back buffer
model that takes an entry for every victim write-back and frees one at random,
so B's victims fill each copy's buffer and write queue differently. The
trackers start at most one a cycle, on a line that no other active tracker
holds, and are the same in both copies, because the filter's tracker checks
expect that. The checker stays on for the whole of each of the 20 rounds of
2,000 cycles, and the testbench fails when fewer than 200 hits of A or no
line of A were compared. One pass in four carries the ``recheck`` bit, so
about one in eight is a flagged first pass, and the testbench also fails when
no pass of A was turned back with ``ResRecheck``.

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
to the engine. The frame count runs 0, 1, 2, 3, 7, skipping the counts that
the engine does not use. Count 3 is kept because the engine forms each slot
operation in the cycle before the slot. A row returned at count 1 then
reaches the window's plan registers two cycles before the next slot, as in
the eight-cycle frame, and the slot after a command's check at count 2 is
formed while the command holds the register port off the migrating domain's
tables. Home passes reach P1 at counts 2, 3 and 7. Commands, register-port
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

Allocations reach P5 at counts 1, 2 and 3 and slot operations reach P1 at
count 0, so the two never meet in one cycle.

The harness notes, for each map entry, the domain that it was last restored
or committed for. A slot that leaves residency (its CAM entry is cleared or
changed, or its domain's flush ends) drops these notes, and the end of a
flush also drops every note of the flushed domain in the other slots. The
checker and the harness assert:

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

Start state
^^^^^^^^^^^

Nothing in the harness is reset. The proof starts at count 3 from any state
that meets the invariants in the table below. The migration engine can be at
any point of its schedule: idle, checking a command, anywhere in the close,
body or commit of a migration window, in any phase of a flush (closing,
settling, sweeping either array, freeing blocks of either array, clearing
the domain) or between the close and the write of an owner write. At count 3
no slot operation, row, line or table response is in flight, and a home
pass can be at P2 or P5.

.. list-table::
   :header-rows: 1

   * - Invariant
     - Holds at
   * - The CAM holds distinct domains of the build, the initialization sweep
       has ended, and the frame count is 0, 1, 2, 3 or 7.
     - every step
   * - The map lemmas, the line invariant and the owner range above.
     - every step
   * - Nothing is in flight between the slot and the tables. A home pass at
       P2 carries the slot and map words that the tables hold. A line placed
       at P5 goes to a block of its own domain that is open or was closed by
       the last slot, and belongs to a closing domain only while that
       domain's flush settles. The checker holds the engine's command, and
       no command end is pending.
     - count 3
   * - A migration that is reading its map or in its window meets every rule
       of the command check on the present tables, and its close, commit,
       home slot and window blocks are those that the check forms. A flush
       names a resident domain of the build. An owner write holds its
       register request and has not yet been sent.
     - count 3
   * - A block is closed exactly while it is one of the two blocks of a
       migration window between its close and its commit, or the block of an
       owner write between its two slots. A domain is closing exactly while
       its flush is past the close.
     - count 3
   * - The window runs only in the sequencer states that start it, on the
       command's blocks or the scanned block. Its step is within the
       schedule, its plan registers hold the plan of its present rows, and
       every valid entry of its source row belongs to the command's domain.
     - count 3
   * - In a release or a sweep window, the source block's sets before the
       current offset are empty, every line of the current offset is in the
       source row and has not passed its move read, and at the commit the
       whole block is empty.
     - count 3
   * - The flush scan's chunk is in range, its column mask and column name
       blocks of the domain, and it frees only in a free phase. The domain's
       blocks already swept are empty, those already freed belong to nobody,
       and at the domain clear the domain holds no block.
     - count 3

The invariants hold on every state reached from reset. After reset and the
initialization sweep, every owner is free, no CAM entry, map entry or line is
valid, no block is closed or occupied, no domain is closing and the engine
has not passed a command's check, so every invariant holds at the first
count 3. The bounded task asserts them again at the next count 3, from any
state that meets them, so by induction over frames they hold at every
count 3. Every state lies at most four steps after a count 3, and the
properties are checked at each of those steps. This base case is argued here
and is not checked by a tool.

The harness writes the engine's state encodings again, because the proof
tool cannot reach an enumeration constant through a hierarchical name. If
you change the order of the states in ``rl_migrate`` or ``rl_migrate_window``,
change it in ``rl_fv_own`` too.

Assumptions
^^^^^^^^^^^

The proof assumes the software rules that the block does not check (see
Software rules in the interface specification):

* A CAM write that makes a slot resident for a domain finds every valid entry
  of the slot's maps noted for that domain, that is, restored with that
  domain since the slot last held another one and since the domain's last
  flush.
* No commit or owner write takes away a domain's last column of a chunk that
  a noted valid entry of the domain points to, unless the domain is being
  flushed. The entry that the same commit rewrites is exempt, and an entry
  restored in the slot of the commit counts as noted, because the block
  checks the restore against the owners before that commit changes them.

The rules restrict the owner changes and CAM writes that software makes, not
the state, so a fault that breaks a map entry in any other way fails the
proof. The clause "since the domain's last flush" is kept as an assumption
and given as a software rule in the interface specification, because a flush
frees every block of the domain, so software must restore the maps after it
in any case for the domain's requests to complete without ERROR. Without the
rule, a map restored for a domain in another slot before or during its flush
can be made resident after the flush and point to chunks that the domain no
longer owns.

The block's own checks carry the rest: a restore is refused for a resident
slot and for a domain that owns no column of the chunk, a commit writes the
map entry of the slot that the check found, and register accesses to the
migrating domain's CAM entry, map and blocks are held until the command ends.

The harness drives the register-port requests itself and assumes that an
owner write names a domain of the build or FREE. The register file refuses
any other owner write with PSLVERR and never sends it to the tables, and
``regs_owner.sby`` proves that of ``rl_regs`` (see `Owner writes of the
register file`_). Without the assumption the proof finds an owner write that
gives a block to domain 8 of a two-domain build. The register file also
refuses an owner write past the array's last chunk or column, and
``regs_owner.sby`` proves that as well. The harness does not assume it. It
still sends such writes, and the tables take the low bits of the chunk and
column, as they do in the RTL.

Results
^^^^^^^

``own.sby`` has two tasks. ``make formal`` runs ``bounded``, and you run the
other by name::

   sby -f -d build/formal/own_induction dv/formal/own.sby induction

.. list-table::
   :header-rows: 1

   * - Task
     - Mode and depth
     - Result
     - Run time
   * - ``bounded`` (default)
     - bounded, 15 steps
     - passed
     - 3 min 52 s
   * - ``induction``
     - k-induction, depth 6
     - passed, so the properties and invariants hold on every state
       reached from a start state
     - 5 min 36 s

Both were run at a load average of 30 to 35. The bound of 15 steps takes in
two more counts 3 after the start (steps 5 and 10), so every invariant is
checked to hold again twice. ``make formal`` does not run the induction task
because of its time.

The cover job ``own_cover.sby`` starts from the same states and reaches these
statements, each one cycle after a command ends with ``CmdOk``:

.. list-table::
   :header-rows: 1

   * - Cover statement
     - Reached at step
   * - MIGRATE_RELEASE after its commit freed the source block
     - 4
   * - LLC MIGRATE after a move write of a line inside the bound
     - 9
   * - FLUSH_DOMAIN after a free commit inside the bound
     - 9
   * - filter MIGRATE after a row write that moved an entry inside the bound
     - 14

A commit and the end of a flush therefore fall inside the bound, after the
moves and the frees that lead to them.

Planted faults, each applied to a copy of the RTL and run through the
bounded task at 7 steps, were caught as follows:

.. list-table::
   :header-rows: 1

   * - Fault
     - Caught by
   * - a commit maps the logical chunk to the source chunk
     - map property and lemma, step 4
   * - a sweep removes no line
     - emptying invariant, step 6
   * - a release gives the destination to ``src_new_owner``
     - owners after the command and line property, step 4
   * - a flush skips the LLC free phase
     - flush progress invariant, step 6
   * - the register port can change the migrating domain's CAM entry
     - map property and lemma, step 4
   * - the translation unit takes a restore without the owner check
     - map lemma, step 4
   * - the flush never sends its domain close
     - closing-domain invariant, step 6

Weaknesses
^^^^^^^^^^

The harness decides allocations by the decoder's rules written out again, not
by ``rl_pipe_decode``, and it applies slot operations to the tag model at P1,
where the tag pipeline applies them at P2 to P5. The compressed frame moves
the stages relative to each other, so an ordering fault that needs the real
stage distances can be missed. The proof runs on the proof build only.

In simulation, ``rl_check_own`` is bound into ``rl_llc_top``. It checks the
owner range, the owners after each command and the owned column of every
home pass with a valid map entry. The map RAMs and the lines' domains are not
visible there, so the map and line invariants are checked in the proof only,
and so are the invariants of the start state. ``rl_tag_pipe_llc`` asserts in
simulation that an allocation takes a way of an owned column.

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
is the guarantee that the ownership harness assumes. A second assertion
states that such a request names a chunk and a column inside its array (4
chunks and 2 columns in each array of the proof build, against the 7-bit and
2-bit fields). Run against the register file without its block check, this
assertion fails at step 10. A cover statement shows that an owner write
giving a block to a domain is reached (step 10). The simulation forms are the
concurrent assertions at the end of ``rl_regs``.

Issue arbiter wait bound
~~~~~~~~~~~~~~~~~~~~~~~~

``rl_fv_issue`` drives ``rl_home_issue`` alone with T trackers (3 or 4) and
K = T - 1, as the product ties ``UrgentAfter`` to the tracker count, and
``rl_check_issue`` holds the property. Every input is free in every cycle,
``op_ready_i``, ``room_i`` and ``can_book_i`` included, under the
assumptions below. Each holds in the RTL for the reason given.
``can_book_i`` is one bit, because the data-out credits are the same for
every tracker.

.. list-table::
   :header-rows: 1

   * - Assumption
     - RTL fact
   * - A tracker that asks and is not granted asks in the next cycle with the
       same domain, pass kind, ``books_data`` and ``books_room``.
     - ``rl_home_tracker`` asks while it is in ``PhaseIssue`` and leaves that
       phase only on ``issue_gnt_i``. Its request and pass kind are loaded in
       other phases.
   * - A granted tracker does not ask in the next cycle.
     - A grant moves the tracker from ``PhaseIssue`` to ``PhasePass``.
   * - A tracker that asks has the domain of the cycle before, in its first
       cycle of asking too.
     - ``rl_home_tracker`` loads its request only in ``PhaseIdle``, which it
       never leaves straight for ``PhaseIssue``. The arbiter asserts it.
   * - The back-invalidation pass keeps its domain until it is taken, and no
       pass is offered in the cycle after a take.
     - ``rl_binv_buf`` clears ``op_valid_q`` on a take and loads it only while
       it is clear. Its assertion checks that a waiting pass is stable.
   * - Back-invalidation passes book neither data-out cycles nor room.
     - The buffer's ``op_o`` has both bits clear.
   * - ``books_data`` is set exactly for reads and upgrades, a pass never
       books both, and fills and write-backs book room.
     - ``rl_pkg`` (``pass_books_room`` and the pass kinds).
   * - Domains are below 3.
     - Three domains are enough to tell a pass's own domain, a second domain
       and a third.

For each waiting tracker pass the checker counts, from the cycle in which it
first asks until it is granted:

* the grants of other trackers and of back-invalidation passes that came
  after it, in the cycles in which it has its resources, is not held and is
  not waiting on an older urgent pass. The bound is (T - 1) + (K + 1).
* the issue slots (``op_ready_i`` high) in which it has its resources and is
  not waiting on an older urgent pass, held slots included. The bound is
  2 (T + K + 1) + 1.

A pass waits on an older urgent pass while that pass keeps it back or, as a
booking pass that is not held, blocks it, and that pass lacks its resources or
waits itself. Those cycles count toward the urgent pass's own wait. A pass
that is kept back by a held urgent pass counts the cycle as held.

An urgent pass keeps back the younger passes of its own domain, the younger
passes that book data-out cycles when it books them too, and the younger room
bookings when it books room. There is one exception. In a cycle in which a
tracker pass set the hold (the grant of the cycle before was not a
back-invalidation pass) and every urgent pass is held, the urgent passes do
not keep back the room bookings of other domains, and these can be granted in
the held slot. For such a pass the cycle is neither held nor spent waiting on
an urgent pass, so a grant in it counts against the pass. The checker tells
the two kinds of hold apart from its own record of the grants.

The reduced size leaves out the full tracker count (48) and K = 47, and
domains above 2. The pass fields that the arbiter does not read (address,
core, transaction and flags) are free. The harness reads the arbiter's ports
and, through hierarchical names, its waiting, age, overtake, urgent, hold and
registered pass-kind registers, the copies of its grant, hold and tracker
domains, the flags that tell for each tracker whether every urgent pass is of
its domain (``urgent_of_domain_q``), and its kept-back matrix (``keeps_q``). It assumes
that a grant answers the request of the same cycle, so a registered request
stage in the arbiter needs the harness's history registers moved by one cycle.

The bounds are carried by invariants of the arbiter's state and of the
checker's own counters. Each is asserted in the grant jobs, so each is proved
there. The checker asserts its invariants in simulation as well. The arbiter
copies are stated in the harness only, and in simulation the arbiter's own
assertions compare the grant and hold copies with their registers, each asking pass's domain with its copy, and the kept passes with a
serial reference.

.. list-table::
   :header-rows: 1

   * - Invariant
     - Statement
   * - Age order
     - The ages of the waiting passes are antisymmetric and transitive (the
       assertions under ``FORMAL`` at the end of ``rl_home_issue``, restated
       in ``rl_fv_issue``).
   * - Port history
     - The arbiter's waiting passes, held domain, grant and
       back-invalidation registers and the registered kinds of its waiting
       passes match what its ports showed in the cycle before.
   * - Arbiter copies
     - The copies of the grant, the hold and each tracker's domain equal
       their originals, the granted tracker's ``urgent_of_domain_q`` flag
       tells whether every urgent pass that asked in the cycle before was of
       its domain, and each bit of the kept-back matrix is the term that the cycle before gave it
       (checked in ``rl_fv_issue``).
   * - Back-invalidation age
     - While a back-invalidation pass waits, its age against each tracker
       pass is the checker's, and it agrees with the tracker passes' order.
   * - Overtake count
     - Each count is at most K, a pass is urgent exactly when its count is
       K, and a waiting urgent pass stays urgent.
   * - Older passes
     - The grants of older tracker passes since a pass began to wait, plus
       the older tracker passes still waiting, are at most T - 1. At most one
       older back-invalidation pass is granted or waiting. The older passes
       that turned urgent, plus the older waiting passes that are not yet
       urgent, are at most T - 1.
   * - Younger passes
     - The counted grants of younger passes are at most K + 1, and while the
       pass is not urgent they are at most its overtake count plus the grant
       of the cycle before, which the arbiter counts a cycle late.
   * - Slot charges
     - Every slot is charged to one event: a counted grant, a grant of an
       older back-invalidation pass, or, for a slot without a grant (idle),
       the grant of the cycle before or the pass's first cycle. A grant is
       charged at most twice, a grant of a younger pass only when the arbiter
       counted it as an overtake, and at most one slot is charged to the
       first cycle.

An idle slot can also follow a grant of a younger pass that the arbiter did
not count as an overtake of the waiting pass. That happens when an older
pass turns urgent in the slot and keeps the waiting pass back, held by the
younger grant of its own domain. The checker charges these late slots to the
turns of the older passes, of which there are at most T - 1, but the
derivation in the interface specification (FLUSH_DOMAIN) does not count them,
and the invariants above do not bound them within the slot bound. The slot
bound therefore needs the model checker to find the rest.

.. list-table::
   :header-rows: 1

   * - Job
     - T
     - Property
     - Engine
     - Result
   * - ``issue_grants_t4.sby``
     - 4
     - grant bound and every invariant above
     - smtbmc (yices), k-induction of depth 4
     - proved unbounded
   * - ``issue_grants_t3.sby``
     - 3
     - grant bound and every invariant above
     - smtbmc (yices), k-induction of depth 4
     - proved unbounded
   * - ``issue_slots_t3.sby``
     - 3
     - slot bound, with the invariants that ``issue_grants_t3`` proves
       taken as assumptions
     - abc pdr
     - proved unbounded
   * - ``issue_slots_t4.sby``
     - 4
     - slot bound, as ``issue_slots_t3``
     - abc pdr
     - undecided, stopped at the limit of 60 minutes at frame 10,
       outside CI

The first three jobs run in ``make formal``. Their run times are in the
table of `Proofs`_. The slot jobs are run with the define
``RL_FV_ISSUE_SLOTS``, under which the checker assumes the invariants and
asserts only the slot bound, and the harness assumes its own checks (port
history, age order and arbiter copies). This is sound because the grant job of
the same size asserts all of them and proves them in every reachable state of
the same harness. Every other assertion of the slot jobs then holds by
assumption, so the model checker works on the slot bound alone.

The following were tried on the slot job at 3 trackers, at a load average
of 40 to 85 unless a row gives another. Times are wall-clock times, and a run
that was stopped did not reach a result.

.. list-table::
   :header-rows: 1

   * - Attempt
     - Result
   * - k-induction (smtbmc with yices, depth 4) of the slot bound, with the
       invariants assumed
     - the induction step fails in 2 seconds. Its start state has every
       count at the limit of its invariant and T - 1 late slots, 13 slots in
       all, and it adds a slot.
   * - k-induction with one of six further bounds on the late slots asserted
       beside the slot bound (against the younger and older grants, the
       first cycle and the back-invalidation grants, and a bound of 1)
     - the induction step fails for each, so none was kept
   * - abc ``scorr`` and ``dc2`` before pdr (377 latches reduced to 312,
       7,269 AND gates to 5,372)
     - stopped after 10 minutes. pdr's anytime schedule had timed out the
       slot bound and started over 12 times, at frame 8 at most.
   * - the same, with the anytime schedule off
     - stopped at frame 8 after 3 minutes, a frame that the unchanged job
       reaches in 9 seconds
   * - the harness's own checks assumed, as now
     - stopped at frame 12 after 23 minutes, and proved in 8 minutes 20
       seconds (8 minutes 14 seconds of processor time) in a later run at a
       load average of 10 to 18
   * - the same, with the anytime schedule off (``abc pdr -l``, which
       toggles the option that sby sets)
     - stopped at frame 10 after 15 minutes
   * - the unchanged job, with ``abc pdr -T 5`` (pdr did not stop at the
       limit)
     - proved in 17 minutes 2 seconds, at a load average of about 44
   * - the slot bound split into one job per tracker, each asserting one
       tracker's bound, with the harness's own checks assumed
     - proved in 6 minutes 13 seconds and 8 minutes 2 seconds for trackers
       0 and 2, run two at a time. In a later run of all three, one at a
       time at a load average of 16 to 23, they took 5 minutes 52 seconds, 2
       minutes 2 seconds and 7 minutes 50 seconds.

Only the harness's own checks taken as given were kept. The split was not
kept, because its longest job took about as long as the single job and the
three jobs took twice as long in all. The ``scorr``, anytime and ``-T``
options were not kept either. A bounded check that
no tracker reaches 12 slots, with abc bmc3, reached step 15 in 3 minutes and
was stopped, so the largest slot count that can be reached is not known.

A run of ``issue_slots_t4`` by sby alone, on 1 core, reached frame 9 in 25
minutes without a result and was stopped, before the arbiter's restructure.
On the earlier form of the held-room rule, ``make formal-issue`` with
``FORMAL_JOBS=1`` and its default limit of 3,600 seconds stopped the job at
frame 10, at a load average of 7 to 33. It was not run on this tree's
arbiter. The slot bound at 4 trackers is therefore not proved,
and its job was not split. The slot job at 5 trackers was not run. With the
grant bound at 5 trackers, k-induction took 1 minute 45 seconds alone, and
that job is not in the project. A bounded check of the slot bound alone, run
by sby at 2 trackers, passed 40 steps.

The checker counts grants and slots, but not the intervals without room that
the interface specification (FLUSH_DOMAIN) counts for its room-booking term.
The exception for held urgent passes is limited to holds set by a tracker
pass because of that term, so these proofs do not show why the limit is
needed. A copy of the earlier form of the arbiter that applied the exception
after every hold, run by sby alone, passed ``issue_grants_t3`` and
``issue_slots_t3`` (the latter in 7 minutes 21 seconds of processor time).

The bounds at 48 trackers rest on the derivation in the interface
specification (FLUSH_DOMAIN) and on the concurrent assertions at the end of
``rl_home_issue`` and in ``rl_check_issue``, which every top-level simulation
runs.

Issue arbiter equivalence
~~~~~~~~~~~~~~~~~~~~~~~~~

The pick of ``rl_home_issue`` was restructured for timing: the trackers load
their booking flags with the pass kind, the searches run on the passes' own
ages, the keep-back terms and copies of the grant and hold are registered, and
``can_book_i`` is one bit. ``rl_fv_issue_equiv`` proves that the restructured
arbiter grants exactly as the arbiter of commit 091cc33 did. It drives both
with the same free inputs and asserts in every cycle, the reset cycle
included, that ``issue_gnt_o``, ``binv_op_ready_o``, ``op_valid_o``, ``op_o``
and ``book_o`` are equal. ``op_o`` is compared in full, also in cycles in
which no pass is valid.

Two rules have changed since commit 091cc33. Its arbiter lets reads and
write-backs take turns in a cycle that could book, where this tree gives every
such cycle to a read. Its urgent passes also keep back the room bookings of
other domains after a tracker pass's hold when every urgent pass is held,
which this tree no longer does
(see `Issue arbiter wait bound`_). The target therefore applies the rule files
that ``FORMAL_EQUIV_RULE`` names to the earlier arbiter, in order, so that both
take the same rules and the proof still shows that the restructure kept the
behaviour. By default these are:

.. list-table::
   :header-rows: 1

   * - Rule file
     - Change to the earlier arbiter
   * - ``dv/formal/prev_issue_reads_first.txt``
     - The write-backs' turn is taken out of ``read_turn``.
   * - ``dv/formal/prev_issue_held_room.txt``
     - ``keeps_room`` is cleared for a pass that is not held when the hold
       was set by a tracker pass (``held_valid`` set and ``binv_gnt_q``
       clear) and every urgent pass is held.

In a rule file, each change is a run of lines that begin with ``-``, the text
to find, followed by lines that begin with ``+``, the text that replaces it. A
blank line or a ``#`` line ends a change, and the rest of each marked line is
taken exactly, indentation included. A change whose text is not found exactly
once stops the target with an error, before any job runs. A rule that is
applied twice stops it in this way too.

Without the rule files the proof must fail, because the behaviour changed.
With ``FORMAL_EQUIV_RULE`` empty, the earlier arbiter is compared as the
commit holds it, and ``issue_equiv_t3`` then fails at step 3. With only the
reads-first file, ``issue_equiv_t3`` ends undecided after 14 s, because its
base case of 4 steps finds no difference and its induction step fails, so the
target fails.

You run the proof with::

   make formal-equiv FORMAL_JOBS=1

The earlier arbiter is never a file of the project. The target first runs
``dv/formal/prev_issue.py``, which reads ``rtl/rl_home_issue.sv`` at
``FORMAL_EQUIV_COMMIT`` (091cc33 by default) from the repository's history
and writes it as module ``rl_home_issue_prev`` to ``build/formal/equiv/``.
The jobs take that file from the environment variable ``RL_FV_PREV_ISSUE``,
which the target sets, so a job started without it cannot run and fails. The
target needs a clone that holds the commit, which is why it runs outside CI
and ``make formal`` leaves its jobs out. The target then runs the jobs as
``make formal`` does, with a limit of ``FORMAL_EQUIV_LIMIT`` seconds (1,800
by default). Each k-induction job runs two solver processes.

The harness takes the assumptions of `Issue arbiter wait bound`_, except
that a domain may take every value of its field instead of the three below 3.
It adds three more:

* every bit of the earlier arbiter's per-tracker ``can_book_i`` is the one
  bit of the later arbiter, as ``rl_home`` drove it before the restructure,
* ``books_room`` is the decode of the pass kind and request
  (``pass_books_room``), as the tracker loads it. ``books_data`` already is
  one of the assumptions.
* no tracker and no back-invalidation pass asks in the reset cycle, because
  their reset states do not ask. Without it the harness's history, which has
  no reset, would give the two arbiters' age matrices different fresh flags in
  that cycle.

The proof is by k-induction, and it closes because the harness asserts
invariants that relate the two arbiters' registers. Each is proved with the
outputs.

.. list-table::
   :header-rows: 1

   * - Invariant
     - Statement
   * - Port history
     - Both arbiters' waiting, grant and back-invalidation registers match
       what the ports showed in the cycle before, and so do the registered
       kinds of the later arbiter's waiting passes.
   * - Later arbiter's copies
     - The copies of the grant, the hold and each tracker's domain, the
       granted tracker's ``urgent_of_domain_q`` flag and the kept-back matrix
       are as `Issue arbiter wait bound`_ states them.
   * - Shared registers
     - The hold, both age matrices, the registered kinds, ``counted_q``, the
       preference flags, ``booked_last``, ``binv_turn``, ``last_read`` and
       ``binv_after_read`` are equal in both. The overtake counts and urgent
       flags are equal for every waiting pass, and each preferred domain is
       equal while its flag is set.

Two registers may hold different values in the two arbiters, and no output
reads them while they do. The later arbiter compares a tracker's domain of
the cycle before with the hold, so the overtake count of a tracker that does
not ask can differ, and a pass clears its count in its first cycle. The
earlier arbiter registers the domain of the first ready pass as the preferred
domain, and the later one registers the OR of the ready passes' domains. The
two are equal when the ready passes are of one domain, which is the only case
in which the flag is set and the domain is read.

.. list-table::
   :header-rows: 1

   * - Job
     - T
     - Engine
     - Result
     - Run time
   * - ``issue_equiv_t3.sby``
     - 3
     - smtbmc (yices), k-induction of depth 4
     - proved unbounded
     - 20 s
   * - ``issue_equiv_t4.sby``
     - 4
     - smtbmc (yices), k-induction of depth 4
     - proved unbounded
     - 2 min 4 s
   * - ``issue_equiv_cover.sby``
     - 3
     - smtbmc (yices), cover to depth 16
     - all eight reached, at steps 1 to 4
     - 2 s

The run times are from one ``make formal-equiv FORMAL_JOBS=1`` run at a
load average of 4 to 8 on the shared machine of eight cores. Before the
held-room rule, the same target took 1 minute 16 seconds and 4 minutes 15
seconds for the two proofs at a load average of 72.

The cover job shows that the comparison is not vacuous. It reaches a grant
of an urgent pass, a booking, a back-invalidation grant ahead of an older
waiting tracker pass, a fresh pass kept back beside a grant, a pass blocked
by an urgent one beside a grant, an allowed pass of each kind passed over
by the domain preference, and a grant of a room booking that passes an older
held urgent room booking after a tracker pass's hold.

The harness was also run against four copies of the restructured arbiter
with one planted fault each, bounded to 14 steps by sby alone, and it failed
on each. The faults and the first failures were:

.. list-table::
   :header-rows: 1

   * - Fault
     - First failure
   * - Fresh passes ordered by falling tracker index in ``ahead``
     - ``op_o``, step 1
   * - The registered grant not taken out of the kept-back rows
     - grant and ``op_o``, step 4
   * - The single-domain test of the ready reads dropped
     - the reads' preference flag, step 2
   * - The back-invalidation term dropped from the read turn
     - ``op_o``, step 3

The faults were applied to copies in the build folder and are not in the
project. These runs were made before the held-room rule and have not been
repeated.

With the define ``RL_FV_EQUIV_ROOM_FREE`` the harness drops the room decode
and keeps only the assumptions of the wait bound harness, under which a pass
that is neither a read, an upgrade, a fill nor a write-back may book room or
not. Copies of both jobs with that define on their read line, run by sby
alone with both rule files, passed too (48 seconds at 3 trackers and 2
minutes 10 seconds at 4, at a load average of 12 to 30).

A copy of the job at 5 trackers, run by sby alone with both rule files,
passed in 8 minutes 33 seconds at a load average of 27 to 33, and that job is
not in the project. The proof covers 3 and 4
trackers (and 5 in that run) with K = T - 1, every domain value and the small
build's other sizes. It does not cover 48 trackers, and the earlier
arbiter's per-tracker credits with bits that differ, which no tracker drives
since the restructure. Because the outputs are equal in every reachable
state, the bounds that `Issue arbiter wait bound`_ proves for the
restructured arbiter hold for the earlier one with the rule files applied, at
the same sizes, and the reverse holds too.

The equivalence checker was also tried on the same pair at 3 trackers, with
each arbiter in a wrapper that holds the free inputs to the same rules by
construction, since that checker takes no assumptions. From reset and with
free registers it gave no answer within its 1,200 s budget, because it found
no relation between the registers, so the step is run by the model checker. ``tools/README.rst`` gives the run and its
verdict. The wrapper is not in the project.
