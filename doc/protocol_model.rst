Protocol models
===============

Two Murphi models check the home's coherence protocol before its RTL is
written. The message model (``dv/murphi/rl_protocol.m``) covers cores, mesh
links and the home's MESI flows for one line. The pipeline model
(``dv/murphi/rl_pipeline.m``) covers the tag pipeline cycle by cycle, from P0
to P5, with the rows that it reads at P2 and writes at P5. Both are checked
exhaustively by the rumur model checker at the smallest sizes at which
requests collide. What the models found is written below as rules, and each
counterexample has a directed-test description in ``dv/tests/cases/protocol``.

Running the models
------------------

Run ``make model`` from the top, or ``make -C dv/murphi``. The makefile
installs the Debian package ``rumur`` if it is missing, generates each
verifier in ``build/murphi`` (set ``BUILD`` to move it) for two threads (set
``THREADS``), compiles it with ``-O2 -mcx16`` and runs it. Each run prints its
state count, its wall time and rumur's verdict. The target fails if a
verifier finds an error, gives no verdict, or runs past ``RUN_TIMEOUT``
seconds. It then runs the pipeline model's own mutants (see `Mutants of the
pipeline model`_) and fails if any of them ends without its error. The limit is 300 by default, because a model that needs more than
five minutes must be cut down further. The full log, with the error trace of
a failure, is in ``build/murphi/<model>.log``.

Each model also lists situations that it must reach (rumur covers), such as a
memory read that waits for a queued write or a move read that takes a queued
write. A cover that is not reached is an error, so a later cut cannot leave a
property true only because its case can no longer happen. A pipeline run
without the feature counts that cover as reached at once. The log lists how
often each cover was reached.

The pipeline model runs six times. The makefile makes each run from
``rl_pipeline.m`` by changing its constants.

.. list-table:: Pipeline runs
   :header-rows: 1

   * - Run
     - Lines
     - Migrations
     - Filter
     - Write queue
     - Checks mainly
   * - ``rl_pipeline``
     - 2
     - 1
     - not modelled
     - 2 entries
     - the migration window against home passes
   * - ``rl_pipeline_three``
     - 3
     - 0
     - not modelled
     - 2 entries
     - three home passes in flight in one set
   * - ``rl_pipeline_filter``
     - 2
     - 0
     - one way
     - 2 entries
     - filter victims and back-invalidation order
   * - ``rl_pipeline_filter_window``
     - 2
     - 1
     - one way
     - 2 entries
     - back-invalidations against the window, with no write-backs
   * - ``rl_pipeline_queue``
     - 3
     - 0
     - not modelled
     - 1 entry
     - the write-queue booking and the corrected write-back's margin
   * - ``rl_pipeline_other``
     - 2
     - 0
     - not modelled
     - 2 entries
     - the tag row carried to P5 beside another domain's pass

.. list-table:: Results of ``make model`` on the 8-core machine shared with other jobs (load average 20 to 27). States and rules are those of the default two-thread run. The last column is the check time of the same target with ``THREADS=1``.
   :header-rows: 1

   * - Run
     - States
     - Rules fired
     - Check time, two threads
     - Check time, one thread
     - Result
   * - ``rl_protocol``
     - 645,705
     - 2,937,593
     - 54 s
     - 49 s
     - no error
   * - ``rl_pipeline``
     - 203,019
     - 391,365
     - 11 s
     - 10 s
     - no error
   * - ``rl_pipeline_three``
     - 287,703
     - 1,077,458
     - 41 s
     - 35 s
     - no error
   * - ``rl_pipeline_filter``
     - 89,711
     - 228,651
     - 8 s
     - 7 s
     - no error
   * - ``rl_pipeline_filter_window``
     - 357,820
     - 684,495
     - 14 s
     - 12 s
     - no error
   * - ``rl_pipeline_queue``
     - 181,126
     - 691,962
     - 19 s
     - 20 s
     - no error
   * - ``rl_pipeline_other``
     - 431,622
     - 1,442,884
     - 39 s
     - 35 s
     - no error
   * - ``rl_pipeline_queue_unbooked`` (mutant)
     - 177,164
     - 598,600
     - 21 s
     - 18 s
     - write queue overflow, as required
   * - ``rl_pipeline_queue_no_margin`` (mutant)
     - 56,948
     - 169,235
     - 6 s
     - 4 s
     - write queue overflow, as required
   * - ``rl_pipeline_unheld`` (mutant)
     - 10,491
     - 18,449
     - under 1 s
     - 1 s
     - read hit returns a stale value, as required
   * - ``rl_pipeline_other_uncarried`` (mutant)
     - 6,085
     - 14,077
     - under 1 s
     - 1 s
     - another domain's way keeps its last write, as required

Check times follow the machine's load, and a mutant's state count varies a
little from run to run because two threads search in parallel and stop at the
first error. With one thread the search is breadth first, and the mutants
stop after 182,027, 49,360, 8,420 and 7,581 states on their shortest
counterexamples. The issue hold of rule 13 cuts the pipeline runs' states
(from 396,615 to 287,703 for ``rl_pipeline_three``). An idle P5 that may
leave the write queue undrained in any cycle, and not only while the blocks
are closed, added a few (367,405 to 396,615 for ``rl_pipeline_three`` before
the hold). Most of the message model's time goes on its liveness proof, which
rumur runs on one thread after the search. The whole target took 14 min 51 s
with two threads and 12 min 41 s with one, from an empty build folder, most of
it in generating and compiling the verifiers.

``make model`` ran again on commit 99ec6e9, whose models are those of this
tree, with two threads at a load average of about 15. Every run gave the
states and rules of the table, in 6 s to 31 s (``rl_pipeline_other`` the
longest), and each mutant ended with its error. An earlier attempt of the
same run at a load average near 80 stopped ``rl_protocol`` at the five-minute
limit of the target, which counts as a failure, so the run was repeated once
the load had fallen.

Message model
-------------

The message model has two cores and one line, because every race of the
coherence flows meets on one address. Other lines appear only through what
they do to this one: their allocations may pick this line's LLC way or filter
entry as a victim at any time.

.. list-table:: Contents
   :header-rows: 1

   * - Part
     - Modelled as
   * - private cache
     - MESI state and a data value per core, with silent drop of S and E, a
       store in E or M, and eviction of M through WRITEBACK
   * - write-back buffer
     - one entry per core, held until WB_DONE, answering snoops
   * - LLC
     - valid, dirty and a value, not inclusive, with victims at any time
   * - snoop filter
     - invalid, shared or exclusive with a sharer vector, with victims at any
       time pushed to the back-invalidation buffer
   * - home
     - one tracker for the line, a queue of waiting requests in arrival order,
       a back-invalidation entry, and every pass of the interface
       specification's coherence tables
   * - memory
     - a value, behind an ordered queue of writes (one write-back buffer
       entry and the eviction buffer). A read waits while the queue holds a
       write of the line.
   * - migration
     - the line's blocks close with no drain, the window moves the LLC line or
       filter entry or displaces it, then the commit opens the blocks. Every
       pass waits while the blocks are closed. A fill sends its line to the
       requester at once, and its tracker places the line in the LLC once the
       blocks reopen.

A WRITEBACK is sent WB_PULL as soon as it gets its tracker, which, like every
request, waits while a back-invalidation entry of its line is active. An entry
can appear after the pull. The one pass of the write-back waits while an entry
is active or the blocks are closed, and then keeps the data if the filter
shows the requester as exclusive owner and drops it otherwise.

A data value is 0 or 1 and counts stores back from the newest, which is
always 0. A store ages every other copy of the line by one, so a copy one
store behind holds 1 and a copy two stores behind holds 0 again. A stale copy
therefore shows on the paths that have a single store in between.

Links and ordering
~~~~~~~~~~~~~~~~~~

The block has six separate links with credits, and no order is promised within
a link or between links. The home's own rule that a tracker holds its line
until CompAck exists because a snoop can overtake a grant on another link. The
model therefore treats every link as an unordered network: any message in
flight can be delivered next. Each link holds at most one message per core,
line and home agent (tracker or back-invalidation entry). Sending into a full
slot is an error, and no run reached one.

.. list-table:: Links
   :header-rows: 1

   * - Link
     - Messages
     - Order in the model
   * - request in
     - RD_SHARED, RD_UNIQUE, UPGRADE, WRITEBACK
     - unordered
   * - snoop out
     - SNP_SHARED, SNP_INV from a tracker, BACK_INV from an entry
     - unordered, one slot per agent
   * - completion out
     - dataless grant, WB_PULL, WB_DONE, ERROR
     - unordered
   * - completion in
     - NO_COPY, SHARED, DATA with ``keep_shared``, COMP_ACK
     - unordered, one slot per agent and one for COMP_ACK
   * - data in
     - write-back data, snoop data
     - unordered, one slot per agent, may arrive before its DATA response
   * - data out
     - read grants with their state and data
     - unordered

Every message is received by a rule that checks that the receiver's state
expects it. An unexpected message is an error with its own text, for example
a dataless grant to a core with no copy or a CompAck to a tracker that sent
no grant.

Properties
~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Property
     - Check
   * - ownership
     - invariant: a core in E or M excludes every other copy
   * - filter coverage
     - invariant: every private copy is listed in the filter, in a
       back-invalidation entry still to be answered, in a pending snoop, or
       in a deferred filter update of its own tracker
   * - data
     - invariant: every private copy holds the latest stored value
   * - order
     - a snoop sent to a core while a grant of the line to that core is in
       flight is an error
   * - deadlock
     - liveness: from every state, a state with no request, tracker or entry
       outstanding can be reached. Rumur's stutter check also runs.

Reductions
~~~~~~~~~~

Before these reductions the message model had 4,514,644 states and took
291 s with two threads. Three of them merge states that differ only in data
that nothing reads again, so the model checks exactly what it checked before.

* Values count back from the newest store, as described above. States that
  differed only in which absolute value was newest are now one state.
* The queue to memory keeps which entries are full, which is the eviction,
  and only the newest value queued. Memory keeps its old value until the last
  write drains and then takes the newest. A read waits until the queue holds
  no write of the line, so it finds the value that it would find with a value
  in every entry, and a read that did not wait would still see an old value.
* A tracker drops its opcode once its snoops are done, and its grant and data
  once it has granted.

One reduction leaves behaviour out. The write-back buffer has one entry
instead of two, so at most one write-back and one eviction of the line wait
for memory. A second LLC victim or back-invalidation write of the line waits
until the first has drained. Two writes of the line waiting together would
only delay the next memory read, because memory takes them in order and the
read waits for both.

Left out
~~~~~~~~

A second line, tracker reservations and the shared pool, credits, domains
and translation, FLUSH_DOMAIN, ECC and poison, reset, and the timing of the
window. The message model's only error completion is an ERROR answer to a read
at its first pass, which changes no state. A refused WRITEBACK (pulled, then
answered with ERROR) is left out, because its data is lost by design and the
data invariant would not hold after it. The deferred filter update of a
read hit is a choice at the first pass of a filter miss. The liveness check
asks only that completion can be reached, with no fairness, so a run that
only starves one request is not reported.

Pipeline model
--------------

The pipeline model follows the microarchitecture's stage contract
(Microarchitecture, Tag pipeline stage contract and Migration slot) one
clock at a time. A frame has eight slots, and slot 7 always belongs to the
migration engine.

.. list-table:: Stages
   :header-rows: 1

   * - Stage
     - Work in the model
   * - P0
     - a ready tracker or back-invalidation entry issues a pass, or the slot
       stays empty. No home pass issues in the cycle after a home pass (rule
       13). A fill or write-back issues only with a write-queue entry booked
       for it.
   * - P1
     - chunk map read. In slot 7 the close and the commit change the map and
       the closed blocks, seen from the next cycle.
   * - P2
     - tag and filter rows and the closed blocks read. A row written at P5 in
       the same cycle reads old.
   * - P3, P4
     - bypass from the three older passes (at P4 from a slot-7 operation
       only, if the older pass is at P5), compare, victim pick,
       back-invalidation availability, action decode
   * - P5
     - tag and filter writes, one data RAM access or a write-queue push, a
       write-queue drain when the port is free, back-invalidation push, result
       to the tracker

The rows are one LLC set of two ways in each of two blocks (source and
destination of a migration), each with a foreign clean line in way 0, and one
filter set of one way, which only ``rl_pipeline_filter`` models. The data
array, a write queue of two entries (one in ``rl_pipeline_queue``), one
back-invalidation entry and memory complete the state. The passes are a read
(first pass of a read), a fill, a write-back data pass, a filter update, a
back-invalidation data pass and the migration operations (close, source row
read, destination row read, move read and move write for each way, commit).
A read hit may queue a corrected write-back. An idle P5 may leave the write
queue undrained in any cycle, as another domain's passes would by taking the
data RAM port.

In ``rl_pipeline_other`` a pass of another domain may also issue in any slot
that no home pass takes, one pass at a time. It owns a third way of set A,
of which the model keeps only the dirty bit. It reads the row at P2 and
writes the whole row at P5, setting or clearing its own way's dirty bit. A
home pass that writes the tag row of set A writes that way as well, with the
value that it carried from P4.

Data is tracked as current or stale per copy, and each data RAM cell records
whose line it holds, so a cell of the wrong line is never taken as current.

Properties
~~~~~~~~~~

Each invariant holds after every cycle. A line sits in at most one way, and
outside a window only in its mapped set. Every LLC line and its queued write
hold the current data, and a clean line matches memory. A filter entry is never
duplicated, and every private copy is covered as in the message model. A read
hit, a dirty victim, a moved line and a memory read must all return current
data, and a dirty victim whose write is still queued is read from the queue. A
queued write must land on a way that still holds its line, and a push must
find a free entry. A pass that sleeps on a closed block must have a commit
still to come. The other domain's way must hold the value of that domain's
last write. The filter invariants can fail only in the two filter
runs.

Reductions
~~~~~~~~~~

Before these reductions the pipeline model had 7,663,376 states with two
lines and one migration, and 7,041,567 states with three lines, and the
three-line run did not finish in 900 s on the loaded machine. The following
merge states that differ only in data that nothing reads again.

* The data cell of a way goes idle when the window empties the way or a
  queued write hides the cell.
* A logged P5 write goes idle once no pass in P3 or P4 can bypass it.
* A pass that finds its blocks closed at P2 keeps no rows, because it is
  turned back at P4.
* The window's registers go idle at the commit, a tracker's data after its
  last data pass, its pass kind while it waits for a queued write, and the
  booking of the cycle before slot 7, in which no home pass issues.

A victim pick, a corrected write-back or an undrained write queue is offered
only when it can change the outcome, which saves rule firings but no states.

The filter is the one reduction that leaves behaviour out. With the filter,
the two-line run with a migration still had 1,086,293 states and took 271 s
with two threads on the loaded machine, and the three-line run was stopped
after 427 s at 1,630,000 states with 94,000 more still queued. The filter is
therefore left out of ``rl_pipeline`` and ``rl_pipeline_three``, in which every
lookup finds its filter entry, so no entry is written or pushed and nothing is
back-invalidated. ``rl_pipeline_filter_window`` has the filter and a
migration but no write-backs, and it checks back-invalidation data passes
turned back by a closed block and first passes of reads that meet a push at
the edges of a window. These cases are no longer checked cycle by cycle:

* a write-back pass that meets a back-invalidation push, or a BACK_INV answered
  from the write-back buffer, while a window closes or opens.
  ``rl_pipeline_filter`` checks both outside a window, and the message model
  checks them against a window between messages.
* filter victims among three lines. Victim choice and the push at P5 are
  checked with two lines.

Left out
~~~~~~~~

Cores, snoops and messages, which the message model checks. A private copy is
one bit per line. The pipeline model has no liveness property, because rumur's
proof took too long at this size, and the stutter check never fires because
every cycle advances the slot counter. Progress is checked only as the
invariant on sleeping passes. Other domains appear as passes that take the
data RAM port, and in ``rl_pipeline_other`` as one pass at a time with a tag
way of its own. Their lookups and filter entries are left out, and so is the
PLRU row, which every pass writes whole. Also left out are the filter window,
MIGRATE with release, owner writes from the register port (settled decision 3),
uncorrectable marks (settled decision 4), initialization, the write queue's
age limit and bubble, and the pull of a WRITEBACK, which comes before its one
pass and is modelled as data that the tracker already holds. PLRU and LFSR
become a free choice of victim. Memory answers a miss at once, and a fill
issues any number of cycles later. The two-line runs have at most two home
passes in flight, and with a migration three passes collide only with the
migration operation in slot 7. The three-line runs have no migration.

Rules
-----

The models settle these rules. The specification states them, and the RTL
follows them.

#. The home relies on no order within a mesh link or between links.
#. Per-address order is the order in which operations take a line's filter
   state. A back-invalidation entry whose line has a tracker that has made
   its first pass sends its BACK_INV snoops only after that tracker has
   retired. A tracker that has not yet made its first pass waits behind the
   entry. An entry must never wait for a tracker that has not made its first
   pass, because that deadlocks (case 3).
#. At P4 a first pass (RD_SHARED, RD_UNIQUE, UPGRADE or WRITEBACK) whose line
   is in the back-invalidation buffer, or is being pushed into it by the pass
   at P5, is turned back. It is replayed when the entry frees.
#. The models let any filter entry become a victim, whatever trackers its
   line has, and rule 2 orders its back-invalidation behind the tracker. The
   RTL is stricter: it never picks an entry whose line has an active tracker
   (Interface specification, Fills and allocation), which is one of the
   choices that the models cover.
#. The requester's own bit in a filter entry never counts as another holder.
#. A core never drops a line silently while it has a request outstanding for
   that line.
#. A write-back buffer answers the first snoop of its line with DATA and
   ``keep_shared`` 0, and every later snoop with NO_COPY. It still answers
   WB_PULL with its data, and answering WB_PULL does not count as a snoop.
#. A pass that can place a line over a dirty victim (a fill or a write-back)
   books its write-queue entry at issue. The victim pick ignores the write
   queue, and a victim whose write is still queued is read from the queue,
   whose entry the pass's own write then cancels. A corrected write-back is
   queued only while it leaves an entry for a booking made in the same cycle.
#. A pass turned back by a closed block sleeps on the commit only if its
   blocks are still closed when its result leaves P5. Otherwise it is replayed
   at once.
#. The bypass covers three older writers, because a 1R1W RAM read in the
   cycle of a write of the same row may return the old row. The lookup at P4
   takes the write at P5 only from a slot-7 operation (rule 13).
#. Snoop data on the data-in link may arrive before its DATA response, and
   the home accepts them in either order.
#. A read's snoop data may be granted before its LLC write. The tracker
   retires only after the write, and the write waits while the block is
   closed.
#. Two passes of one domain are never issued in adjacent cycles, so the
   lookup of a pass at P4 never meets a write of its own domain at P5, and it
   takes no write from a home pass there. Another domain's pass at P5 writes
   only that domain's ways. The model's home passes share one domain, so no
   home pass issues in the cycle after a home pass.
   The second half of rule 3, a first pass whose line the pass at P5 pushes
   for back-invalidation, can then no longer arise. The row that a pass
   carries to P5 still takes every write at P5, because the tag row is
   written whole and a pass of another domain may be one cycle ahead on the
   same set (case 15).

Rule 13 comes with the tag pipeline change that removes the forward from a
pass at P5 to the lookup at P4 of the next pass of its domain.

A read hit and a dirty victim read take the line from the write queue when
its write is still queued, and the window's move read takes and cancels it
(settled decision 1). A pass's write of a way cancels an older queued write of
that way. The write queue matches entries by set and way.

The interface specification (Coherence, Per-address order) says that an
entry waits for any active tracker of its line. Together with its rule that a
pass is returned when an entry appears after its order check, that wording
deadlocks. Rule 2 replaces it.

Counterexamples
---------------

Each case gives the start, the steps, what went wrong and the rule that fixes
it. Cases 1, 6, 7 and 8 were found by the models as first written. The others
were found by removing one rule at a time, or by trying the wording of another
document, and show that the rule is needed. Every case has a directed test
described in ``dv/tests/cases/protocol``. The top-level tests listed in
``dv/tests/protocol.txt`` run those of cases 1 to 6 and 8 to 15, and
``corrected_writeback_victim`` in ``dv/tests/tests.txt`` runs case 7 with the
data error injected through the testbench's backdoor. Cases 11 and 12 are run
by ``window_takes_queued_write`` and ``allocation_busy_way``, which count the
rounds in which the write was still queued (test plan, Write-queue race
tests).

1. BACK_INV overtakes a grant
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

No core holds the line. Core 1 sends RD_UNIQUE, which misses and is filled
and granted M on the data-out link. Before core 1 receives the grant, a
filter migration closes the block and displaces the line's entry, and the
entry sends BACK_INV to core 1 at once. Core 1 answers NO_COPY, because the
grant has not arrived, then takes the grant in M. No filter entry lists it,
so a later read gets stale data. The first half of rule 2 fixes it, and
``binv_after_grant.txt`` tests it.

2. First pass ahead of a back-invalidation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Core 1 holds the line in E. Core 0's RD_SHARED gets a tracker while a
migration has the blocks closed. The window displaces the entry, and after
the commit core 0's first pass finds no entry and grants E while core 1 still
holds E. The second half of rule 2 fixes it, and
``first_pass_behind_binv.txt`` tests it.

3. Entry waiting for any tracker
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The steps are those of case 2, but the entry waits for every active tracker
of its line, as the interface specification words it. The entry waits for
core 0's tracker, and the tracker's first pass waits for the entry. Rumur
reports a deadlock. Rule 2 fixes it, and ``first_pass_behind_binv.txt`` also
tests that the block does not hang.

4. Dataless grant to a core with no copy
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Core 1 holds the line in S, sends UPGRADE and then drops its S copy
silently. The filter still lists core 1, so the home sends a dataless grant,
and core 1 enters M with no data. Rule 6 fixes it. The test
``stale_upgrade_after_snoop.txt`` covers the legal case next to it, a copy
lost to a snoop, in which the UPGRADE must get data.

5. Write-back buffer answers twice
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Core 1 holds the line in M and writes it back. Core 0's RD_SHARED snoops
core 1, whose write-back buffer answers DATA, and the filter now lists both
cores. Core 0 sends UPGRADE. Its SNP_INV to core 1 is answered with data
again from the still-pending buffer, and the home receives data for an
UPGRADE that has no place for it. Had core 0 stored in between, that data
would be stale. Rule 7 fixes it, and ``wb_buffer_second_snoop.txt`` tests
it.

6. First pass meets a back-invalidation push
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The filter set is full, and A is one of its lines. A read of another line
issues, and one slot later A's first pass (a WRITEBACK) issues. The read's
P5 picks A's entry as victim and pushes it for back-invalidation while A's
pass is at P4. The bypass shows A missing from the filter, so A's write-back
is taken as stale and discarded. The entry then waits for A's tracker, sends
BACK_INV after WB_DONE, and gets NO_COPY, so A's data is lost. For a read,
this is case 2. Rule 3 fixes it, and ``first_pass_binv_push.txt`` tests it.

7. Victim read beside a corrected write-back
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A set holds a dirty line in way 0. A read hit on way 0 is at P5 and queues a
corrected write-back, while a fill of the same set is at P4. The fill picks
way 0 and reads the victim while the corrected write is queued. In the first
model the victim read took only the RAM's copy, and nothing was lost only
because the corrector sits in the victim path. A busy-way mask then kept such
ways from being picked, but whether a way is still busy depends on when the
queue drains, which other domains' passes decide. Rule 8 now reads the victim
through the write queue instead, and ``corrected_writeback_victim.txt``
tests it.

8. Turned back after the commit
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A migration is in its last frame. A read issues in slot 5 and reads the
blocks closed at P2 just before the commit opens them at P1 of slot 7. Its
result reaches the tracker after the commit, and the tracker goes to sleep
on a commit that has already passed. With no further migration it never
wakes. Rule 9 fixes it, and ``closed_pass_after_commit.txt`` tests slots 4
to 6.

9. Bypass of two older writers
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the bypass cut to two writers, a fill's tag write at P5 falls in the
cycle of a younger same-set pass's P2 read. The younger pass misses the
allocation, takes the same way, and a later read hit returns the other line's
data. Rule 10 fixes it, and ``bypass_read_during_write.txt`` tests it.

10. Fill allocates in a closed block
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With a fill allowed to allocate while its block is closed, a fill that passed
its check before the close writes way 1 of the source block after the window
has read that row. The window then moves way 1, expecting the line it read
there, and finds the fill's data. The dirty line that the fill evicted is
lost. Settled decision 1 rules this out, and ``fill_closed_block.txt`` tests
it.

11. Window source read without the write queue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With the move read ignoring the write queue, a fill's data still queued for a
source way stays behind. It drains after the window has invalidated the way,
and lands on a way that no longer holds its line. Settled decision 1 rules
this out, and ``window_takes_queued_write.txt`` tests it.

12. Victim read of an allocation in flight
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

In the three-line run, a write-back data pass allocates a way and queues its
data at P5 while the next pass of the set at P4 picks the same way as a dirty
victim. With a victim read that took only the RAM's copy, the written-back
victim was stale. The busy-way mask first kept such ways out of the pick, for
as long as an allocation was within four stages, so the victim depended on
how far apart the passes entered. Rule 8 and settled decision 2 now read the
victim through the write queue, and ``allocation_busy_way.txt`` tests it.

13. Write-back buffer silent after the pull
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

With a core that answers every snoop with NO_COPY once it has sent its pulled
beats, core 1 holds the line in M and writes it back. The write-back is
pulled, and before its pass the filter entry is evicted (a migration's
displacement does the same). BACK_INV gets NO_COPY, the entry retires, and the
write-back's pass finds no filter entry and drops the only current copy. Core
0 then reads the old value from memory. The last sentence of rule 7 fixes it,
and ``wb_pulled_binv.txt`` tests it.

14. Adjacent passes without the issue hold
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The lookup at P4 takes no write of a home pass at P5, and the issue hold is
removed. Line A is clean in way 1 of the set. B's fill picks way 1 over A, and
A's read issues in the next cycle. The read is at P4 while the fill writes the
tag at P5, so it still finds A in way 1, and at P5 it reads B's data as A's.
Rule 13 fixes it, and ``adjacent_pass_same_set.txt`` tests it.

15. Whole-row write without the carried forward
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The row that a pass carries to P5 no longer takes the write of the pass at
P5. Another domain's write-back hit issues, and A's fill issues in the next
cycle, which the hold allows because the two passes belong to different
domains. The write-back sets its way dirty at P5 while the fill is at P4, and
in the next cycle the fill writes the whole row back with that way clean. The
other domain's line would then be dropped without a write-back at its next
eviction. The last sentence of rule 13 fixes it, and
``adjacent_other_domain_row.txt`` tests it.

Checks of the models
--------------------

To show that the cut models can still fail, each of these rules was removed
in turn from a copy of the model, and the run named found the fault.

.. list-table::
   :header-rows: 1

   * - Rule removed
     - Run
     - Error reported
   * - tracker holds the line until CompAck
     - ``rl_protocol``
     - snoop sent while a grant is in flight
   * - stale WRITEBACK data discarded
     - ``rl_protocol``
     - a private copy lost the latest value
   * - stale UPGRADE handled as RD_UNIQUE
     - ``rl_protocol``
     - dataless grant to a core with no copy
   * - memory read waits for a queued write
     - ``rl_protocol``
     - a private copy lost the latest value
   * - rule 3, a first pass turned back by an entry or a push of its line
     - ``rl_pipeline_filter``, ``rl_pipeline_filter_window``
     - a first pass completes while its line waits for back-invalidation
   * - rule 9, a pass turned back after the commit replays (case 8)
     - ``rl_pipeline``
     - a pass turned back by a closed block has no commit coming
   * - rule 9 for a back-invalidation data pass
     - ``rl_pipeline_filter_window``
     - a pass turned back by a closed block has no commit coming
   * - rule 10, bypass of three writers (case 9)
     - ``rl_pipeline`` and ``rl_pipeline_three``
     - read hit returns a stale value
   * - settled decision 1, the move read takes a queued write (case 11)
     - ``rl_pipeline``
     - read of an undefined value, the data cell that the queued write hides
   * - rule 8, a victim read takes a queued write (cases 7 and 12)
     - ``rl_pipeline_three``
     - read of an undefined value, the data cell that the queued write hides

Removing only the second half of rule 3 (case 6) found nothing in either
filter run (89,711 and 357,820 states, as many as the model as written),
because rule 13 keeps a home pass at P4 away from a home pass at P5. Before
rule 13 it gave case 6, and ``rl_pipeline_filter`` reported that a write-back
completes while its line waits for back-invalidation. The rows for rules 3, 8,
9 and 10 and for settled decision 1 were run again with the issue hold and
with an idle P5 that may leave the queue undrained in any cycle. The rows for
the message model were not, because that model did not change.

For the first row the home also ignored a CompAck that finds no tracker,
because otherwise the early retirement shows first as a CompAck with no
tracker. For the second row the owner test still decided whether the filter
entry is dropped.

These runs are not part of ``make model``. Six faults were found in the models
themselves and fixed, and none of them was a fault of the design. Snoop data
arriving before its response was first an error. Memory writes had no capacity
limit. A data copy was tracked without the line it belonged to. The write
queue always drained at once, so the window's forward was never exercised. A
guard read the wrong stage. The filter victim pick indexed past the last way
of a one-way set.

Mutants of the pipeline model
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The two halves of rule 8 that keep a fill whatever other domains do, and the
issue hold of rule 13, are checked on every ``make model``. The makefile
copies the run's model, changes one line of the copy with ``sed``, checks
that the copy differs, and runs it. A mutant passes only if its verifier
stops with one error and that error is the one in the table. Any other end, a
clean run or a time-out included, fails the target.

.. list-table::
   :header-rows: 1

   * - Mutant
     - Change in the copy
     - Error reported
   * - ``rl_pipeline_queue_unbooked``
     - ``books_room`` is false for every pass, so a fill or a write-back
       issues without booking a write-queue entry and is not counted as a
       claim
     - write queue overflow
   * - ``rl_pipeline_queue_no_margin``
     - a corrected write-back is queued while one entry is free after the
       claims, instead of two
     - write queue overflow
   * - ``rl_pipeline_unheld``
     - a copy of ``rl_pipeline`` in which a home pass may issue in the cycle
       after a home pass
     - read hit returns a stale value (case 14)
   * - ``rl_pipeline_other_uncarried``
     - a copy of ``rl_pipeline_other`` in which the row carried to P5 takes no
       write at P5
     - another domain's way keeps its last write (case 15)

The queue size is what lets these faults show. A pass's write of a way
cancels an older queued write of the same way, so a set of two ways never
holds more than two queued writes, and a two-entry queue cannot overflow
whatever the bookings do. ``rl_pipeline_three`` with either rule removed ran
to the end without an overflow (309,683 and 299,523 states with one thread).
The unbooked copy then reported only that no pass waited for a booking,
because no pass books. One entry is the smallest queue, and it needs three
lines. A push that finds the other way's write still queued must place a line
that is in neither way over a dirty victim, and both ways then hold lines of
the chunk. With two lines, one entry and a migration, both mutants ran to the
end with no error (190,139 and 181,844 states).

The margin mutant also needs an idle P5 that leaves the queue undrained. When
an idle P5 could skip the drain only while the blocks were closed, the margin
mutant of ``rl_pipeline_queue`` ran to the end without an overflow (190,213
states), because the queue then drains in one of the four cycles before the
booked pass reaches P5, and three lines give too few passes to fill those P5
slots. Another domain's
passes can take the data RAM port in any cycle, so the model now lets every
idle P5 skip the drain.

With one entry no corrected write-back is ever queued, because it must leave
an entry for a booking of the same cycle. ``rl_pipeline_queue`` therefore
does not check the corrected write itself, which the two-entry runs do, and
its cover of a victim read that takes a queued write is counted as reached.

With one thread (``THREADS=1``) rumur gives the shortest counterexamples,
which follow. Lines A, B and C are the model's three lines, and way 0 starts
with a foreign clean line.

Unbooked fill
    C and B are read and miss, and C is filled into way 1. A is read and
    misses, C is written back (a hit, so way 1 turns dirty), and B's fill
    replaces the foreign line in way 0. A's fill picks way 1, reads C as a
    dirty victim and queues its own write in the one entry. C is read again
    and misses. B is written back, a hit that writes way 0 at once and makes
    it dirty. The idle P5 slots that follow leave A's write queued.
    C's fill issues although nothing is free for it, picks way 0, reads B as
    a dirty victim, and its push finds the queue full. With the booking, C's
    fill waits until A's write drains.

Corrected write-back without the margin
    C and B are filled into ways 1 and 0. A's read misses, and C is written
    back, so way 1 is dirty. B is read again and hits. At P4 the queue is
    empty and nothing is booked, so the read queues a corrected write-back of
    way 0. A's fill issues in the same cycle and counts the one entry as free,
    because the read's decision is not yet a claim. The next four P5 slots
    are idle and leave the corrected write queued. A's fill picks way 1, reads
    C as a dirty victim, and its push finds the queue full. With the margin,
    the corrected write-back is not queued while it would take the last
    entry.

The unheld mutant needs no change of size. Its shortest counterexample is
case 14, found after 8,420 states with one thread. The uncarried mutant needs
the other domain's pass of ``rl_pipeline_other``, because the home passes
alone are never one cycle apart. Its shortest counterexample is case 15, found
after 7,581 states with one thread.

``rl_pipeline_other`` is cut down twice. The other domain has one pass in
flight at a time, because with a pass allowed in every free slot the run was
stopped after 169 s at 900,000 states with 198,322 more queued. It has no
migration, because with one the run was stopped after 280 s at 3,170,000
states with the queue still growing. The writes of the window are therefore
not checked against another domain's carried row, and neither is the slot-7
forward below.

The forward that rule 13 keeps, from a slot-7 operation at P5 to the lookup
of a home pass at P4, cannot be checked at this size. With it removed,
``rl_pipeline`` and ``rl_pipeline_filter_window`` ran to the end with no error
and with as many states as the model as written (203,019 and 357,820). Every
slot-7 operation that writes a tag (a move read or a move write) runs while
the blocks are closed, so the home pass beside it has been turned back at P2
and uses nothing from its lookup. The forward matters to a flush, which sweeps
open blocks, and the model has no flush. The tag pipeline's own checks must
cover it.
