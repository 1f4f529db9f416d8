Mutation check
==============

The mutation check measures whether the tests notice a wrong line of RTL.
Thirty one-line faults are drawn from the units and four more from the issue
arbiter, and seven more are chosen over logic that came after the draws. Each
is applied to a copy of the sources, and the test named for it is run against
that copy. A fault is
killed when the test fails and survives when it passes. The faults in the
table are deliberate test bugs. They are applied only to copies under
``build/mut/``, never to the files in ``rtl/``.

The table
---------

Every fault is one row of ``dv/mutants/mutants.tsv``, a tab-separated file.
The table is committed before any of its rows is run, and a later draw only
adds rows. The old and new text of a row never change. Its test column names
the test that catches the fault, and it is changed when a new or stronger test
is written for a row that survived. A row proved equivalent names its proof
instead, as ``proof/ID`` for a folder of ``dv/mutants/proofs/``.

.. list-table::
   :header-rows: 1
   :widths: 15 85

   * - Column
     - Content
   * - ``id``
     - Row name (``m01`` and up), never reused
   * - ``unit``
     - Unit that holds the line
   * - ``file``, ``line``
     - RTL file and line number at the time of the draw
   * - ``class``
     - ``control`` or ``data``
   * - ``operator``
     - Operator that made the fault, from the list below
   * - ``old``, ``new``
     - Whole line before and after the fault, indentation included
   * - ``test``
     - Test that must catch the fault, as ``unit/NAME`` for a folder of
       ``dv/unit/`` or ``top/BUILD/NAME`` for a row of ``dv/tests/tests.txt``,
       or the proof ``proof/ID``
   * - ``status``
     - Empty until a run is recorded, then the result below

Drawing the lines
-----------------

``dv/mutants/draw.py`` reads every ``rtl/rl_*.sv`` file except the packages
and the top-level wrappers (``rl_llc_*``). It stops with an error on a file
that belongs to no unit, so a new file must be given a unit and a test in the
script first. The units are the mesh port (with the link transmitter), domain
translation, the tag pipeline, replacement, the data array, the home engine,
the pipeline decode, the snoop filter, the back-invalidation buffer, the
memory interface, the migration engine, profiling, the register file, and
the primitives (FIFO, one-hot select, credit counters, SECDED and RAM
wrappers).

A candidate line is an ``if`` condition or a single assignment. Comments,
declarations, port lists, instance connections, ``for`` headers, generate
conditions, preprocessor lines and everything between ```ifndef SYNTHESIS``
and its ```endif`` (the assertions) are left out, and so is a ```ifdef FORMAL``
block, which holds assertions for the proofs only. The reset condition
``if (!rst_ni)`` is left out because every test kills it. A line must also
be unique in its file, so that it can still be found by its text after it
has moved.

A candidate is control when it is a condition, when the assigned name is a
valid, ready, enable, request, grant, state, phase, pointer, credit or
counter, when it counts (the name appears on its own right-hand side with
``+`` or ``-``), or when it assigns an enumerated state or opcode. Every other
assignment is data.

The candidates are shuffled once with ``shuf --random-source=<(yes rurutu)``
and taken in that order until there are 15 control and 15 data rows. No unit
gets more than six rows, a fifth of the thirty. Rerunning the draw on the same
table adds nothing. When a row is retired (status ``no-build`` or
``line-gone``), the next draw adds one row of the same class in its place.

The issue arbiter (``rl_home_issue.sv``) is drawn on its own, after the main
draw, because it arrived when the thirty rows were already full. Its lines are
left out of the main pool and its rows out of the main counts. The same
shuffle, with the same seed, is applied to its candidate lines alone, and the
first two control and two data lines are taken. A retired row of the arbiter
is replaced from the arbiter's lines. The files drawn this way and their rows
per class are listed in ``OWN_DRAWS`` of ``draw.py``.

Rows can also be chosen over a piece of logic that the draws have not
reached::

   python3 dv/mutants/draw.py --choose rtl/rl_home.sv:301=unit/home,...

A chosen line must be a candidate line as above, and it gets the first
operator of the list below, as a drawn line does. The script appends the rows
to the table and their ids to ``dv/mutants/chosen.txt``. The draws leave the
chosen rows out of their counts, so that a retired drawn row is still
replaced.

The test of a row is the unit test that instantiates the unit, where one
exists. The RAM wrappers use the macro test, because it runs both the
behavioral and the macro branch. Units with no unit test name the top-level
test that exercises them most.

Operators
---------

Each line gets the first operator of this list that applies to its text.
Only the right-hand side of an assignment, or the condition, is changed.

.. list-table::
   :header-rows: 1
   :widths: 5 22 73

   * - #
     - Operator
     - Change
   * - 1
     - ``negate-condition``
     - ``if (c)`` becomes ``if (!(c))``
   * - 2
     - ``swap-and-or``
     - The first ``&&`` becomes ``||``, or ``||`` becomes ``&&``
   * - 3
     - ``swap-eq-ne``
     - The first ``==`` becomes ``!=``, or the reverse
   * - 4
     - ``flip-constant``
     - The first ``1'b1`` becomes ``1'b0``, or the reverse
   * - 5
     - ``shift-bound``
     - The first ``<`` becomes ``<=``, ``>`` becomes ``>=``, and the reverse
   * - 6
     - ``drop-term``
     - The right operand of the first binary ``|`` or ``&`` is removed
   * - 7
     - ``swap-mux``
     - ``c ? a : b`` becomes ``c ? (b) : (a)``
   * - 8
     - ``swap-add-sub``
     - The first binary ``+`` becomes ``-``, or the reverse (part-select
       bounds such as ``W-1:`` are skipped)
   * - 9
     - ``stuck-at-one``
     - A valid, enable or ready is assigned ``'1``
   * - 10
     - ``next-enum``
     - An enumerated value becomes the next value of its type
   * - 11
     - ``invert-select``
     - The first indexed operand ``x[i]`` becomes ``~x[i]``
   * - 12
     - ``invert-value``
     - The whole right-hand side ``v`` becomes ``~(v)``

Running the check
-----------------

Run the rows of the units listed in ``dv/mutants/ci.txt`` with::

   make mutants

which calls ``python3 dv/mutants/run.py``. To run chosen rows or all of them,
call the script yourself::

   python3 dv/mutants/run.py --rows m03,m11
   python3 dv/mutants/run.py --rows all

For each row the script copies ``rtl/`` and ``dv/`` to ``build/mut/ID/`` and
looks for the old text at the recorded line. If the line has moved, it is
found by its exact text in the same file. If it is gone or no longer unique,
the row is reported as ``line-gone`` and not run. The script then writes the
new text into the copy, elaborates the copy with slang, and runs the named
test in the copy through ``dv/run_tests.py``. The simulator command is read
from the make include in ``tools/``, or given with ``--sim-cmd`` and
``--sim-flags``. Only the simulator is run by default. Add
``--simulators sim,verilator`` to build and run Verilator as well, which takes
several minutes per row.

Before the rows of a test, the test is run once on an unchanged copy. If it
does not pass there, its rows are reported as ``baseline-fail``, because a
failure could not be told apart from the fault. Rows run in parallel,
``--jobs`` at a time (``make mutants`` passes ``JOBS``, the number of cores).

A proof row runs no test. The script copies the changed file, the original
and the unchanged RTL files into a work folder beside the proof folder's
``proof.cfg``, which names the module, its parameters, the packages and
submodules to read, its clock and its reset. A proof folder can also hold a
wrapper around the module, which ties inputs that the design always drives
equal. The modules of
the original get the prefix ``gold_`` and those of the copy ``gate_``. The
script then runs the equivalence command of the make include in ``tools/``
(``EQUIV_CMD``) on that folder. It synthesizes the copy and proves the netlist
equal to the original from reset, with registers free to differ, so that a
changed reset value counts only where an output shows it. ``tools/README.rst``
describes the settings and the steps. Only a proof that passes counts. A
failed, undecided or timed-out proof (``--proof-timeout``, 1,200 s) leaves the
row unproved.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Result
     - Meaning
   * - ``killed``
     - The test failed, by a check, an assertion or its cycle watchdog
   * - ``survived``
     - The test passed with the fault in place
   * - ``waived``
     - Survived, and listed in ``dv/mutants/waivers.txt`` with a reason
   * - ``equivalent``
     - The proof showed the changed design equal to the original
   * - ``unproved``
     - The proof failed or did not decide
   * - ``no-build``
     - The copy does not elaborate, so the row is retired
   * - ``line-gone``
     - The old text is no longer found exactly once, so the row is retired
   * - ``timeout``
     - The run hit the wall-clock limit (``--timeout``, 600 s), which is not
       a kill
   * - ``baseline-fail``
     - The test fails without the fault, so the row could not be judged
   * - ``error``
     - The runner gave no result for the test

The script prints each row as it finishes and a table at the end, and writes
the same table to ``build/mut/results.tsv``. It exits with an error if a row
of a CI unit has any result other than ``killed``, ``waived`` or
``equivalent``. A row that was already recorded as retired is shown and
skipped. ``--record`` writes the
results into the status column of the table, which is how a retired row is
marked before the next draw.

A unit joins ``dv/mutants/ci.txt`` in the change where its own tests first
pass. A surviving row gets a new or stronger test, or it is proved equivalent
to the original design by an equivalence run that finishes. At most two rows
may be waived in ``dv/mutants/waivers.txt``, one line each with the row id and
the reason.

Results
-------

The first thirty rows were drawn once, after the RTL had been left unchanged
for eight minutes, and all of them were run with the simulator only. Of the
eleven rows of the CI units then, eight were killed and three survived (m02,
m12 and m16). The home testbench was changed to hold a response until it is
taken, which kills m02. Of the nineteen rows outside CI, seven were killed and
twelve survived.

Each of the twelve survivors, m12 and the newly drawn m31 was then handled
as follows.

.. list-table::
   :header-rows: 1
   :widths: 8 14 78

   * - Row
     - Unit
     - Handling
   * - m05
     - mem_if
     - New test ``wbb_full``. It holds write responses back while 32 misses
       each evict a dirty line, so the write-back buffer fills. The fault
       reports the full buffer as free.
   * - m07
     - repl
     - New test ``repl_isolation``. It runs the same evictions of one domain
       twice from reset, once alone and once beside another domain's hits in
       the sets of the complement index, and compares the victims.
   * - m11
     - regs
     - Test changed to ``reg_id``, which reads ``CFG_SETS``.
   * - m12
     - home
     - New unit testbench ``home_resv``, which checks the allocation rule of
       every domain each cycle while reservations change. Its waiver was
       dropped. The line was then rewritten (see below).
   * - m13
     - migrate
     - New test ``mig_wait_buffers``. It pushes a second MIGRATE while 48
       displaced dirty lines drain slowly and checks that the window starts
       only after the last of them has reached memory. The line was then
       rewritten (see below).
   * - m19
     - regs
     - The fault resets the registered error events to all ones. An all-ones
       event has kind 15, which is no error kind, so it is neither counted,
       logged nor flagged for the interrupt. See the proof below.
   * - m20, m26
     - snoop_filter
     - Test changed to ``random_multi``, which kills both.
   * - m22
     - pipe_decode
     - Test changed to ``tag_pipe``. Without the touch, fills, write-backs
       and snoop-data writes leave the pseudo-LRU row unchanged, and the
       testbench compares that row after fills of two domains in one set.
   * - m24
     - snoop_filter
     - Test changed to ``window_hold``, whose filter window trips the
       filter's assertion on a row write beside a pass.
   * - m25
     - snoop_filter
     - New test ``sf_busy_victims``. The fault lets a filter allocation evict
       an entry whose line has an active tracker. The test runs random
       traffic of every core on two filter sets with a 600-cycle memory, so
       that filter victims often have a tracker, and the fault then gives
       stale data and an E grant beside an M copy. ``sf_set_burst``, eight
       misses on one filter set at once, was written first and does not
       kill it.
   * - m30
     - xlate
     - Test changed to ``reg_tables``, which reads an untouched owner entry
       back as free.
   * - m31
     - repl
     - Drawn in this round, survived ``unit/tag_pipe``. New test
       ``repl_after_reset``. The fault ends the replacement sweep after its
       first set. Filling a set's ways in order rewrites its pseudo-LRU state
       completely, so the test moves dirty lines into a column by a MIGRATE,
       which looks nothing up, frees the other column and then misses in each
       set. It compares these victims after two resets with other traffic in
       between.

Three rows were retired because their lines are gone, and each was replaced
by the next draw:

* m14 (``OffHold`` decode in ``rl_regs.sv``) was gone before this round,
  because the decode was moved to the setup phase. It was replaced by m31.
* m12 (``pending_apply`` in ``rl_home_resv.sv``) went when the reservation
  counts began to take an allocation a cycle later, and m13 (the buffer check
  in ``rl_migrate.sv``) went when a command also began to wait for the last
  window to end. Both changes reached the tree before the final run, so the
  two rows were retired and replaced by m32 and m33.

The waiver of m16 was dropped as well, because ``unit/home`` now kills it:
with the arbiter's index all ones and no grant, an assertion of the line
buffer fires. Its line went later, when the arbiter's encode loop was
replaced by the shared one-hot encode function of ``rl_onehot_pkg.sv``, so
m16 is retired as ``line-gone`` and waits for the next draw to replace it.

Final run
~~~~~~~~~

The table below is the result of ``python3 dv/mutants/run.py --rows all``,
with the simulator only. The m22 row is the result of ``--rows m22`` with its
current test. After later changes of the RTL every live line was
still found, and ``make mutants`` ran the thirty rows of the CI units again
with the same results.

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 20 30 6 12

   * - Row
     - Unit
     - Class
     - Operator
     - Test
     - CI
     - Result
   * - m01
     - migrate
     - control
     - ``invert-value``
     - ``top/large/reg_reject``
     - yes
     - killed
   * - m02
     - home
     - control
     - ``flip-constant``
     - ``unit/home``
     - yes
     - killed
   * - m03
     - migrate
     - control
     - ``negate-condition``
     - ``top/large/reg_reject``
     - yes
     - killed
   * - m04
     - repl
     - control
     - ``swap-add-sub``
     - ``unit/tag_pipe``
     - yes
     - killed
   * - m05
     - mem_if
     - control
     - ``invert-value``
     - ``top/large/wbb_full``
     - yes
     - killed
   * - m06
     - tag_pipe
     - data
     - ``swap-and-or``
     - ``unit/tag_pipe``
     - yes
     - killed
   * - m07
     - repl
     - data
     - ``invert-value``
     - ``top/large/repl_isolation``
     - yes
     - killed
   * - m08
     - tag_pipe
     - data
     - ``invert-value``
     - ``unit/tag_pipe``
     - yes
     - killed
   * - m09
     - home
     - control
     - ``negate-condition``
     - ``unit/home``
     - yes
     - killed
   * - m10
     - tag_pipe
     - control
     - ``swap-and-or``
     - ``unit/tag_pipe``
     - yes
     - killed
   * - m11
     - regs
     - data
     - ``invert-value``
     - ``top/large/reg_id``
     - no
     - killed
   * - m12
     - home
     - data
     - ``swap-and-or``
     - ``unit/home_resv``
     - yes
     - line-gone
   * - m13
     - migrate
     - control
     - ``negate-condition``
     - ``top/large/mig_wait_buffers``
     - yes
     - line-gone
   * - m14
     - regs
     - control
     - ``next-enum``
     - ``top/large/reg_reject``
     - no
     - line-gone
   * - m15
     - credit
     - control
     - ``negate-condition``
     - ``unit/rl_credit_tx``
     - yes
     - killed
   * - m16
     - home
     - data
     - ``invert-value``
     - ``unit/home``
     - yes
     - killed
   * - m17
     - pipe_decode
     - control
     - ``swap-mux``
     - ``unit/home``
     - yes
     - killed
   * - m18
     - home
     - control
     - ``negate-condition``
     - ``unit/home``
     - yes
     - killed
   * - m19
     - regs
     - data
     - ``invert-value``
     - ``top/large/reg_reject``
     - no
     - survived
   * - m20
     - snoop_filter
     - data
     - ``invert-select``
     - ``top/large/random_multi``
     - yes
     - killed
   * - m21
     - mesh_port
     - control
     - ``swap-and-or``
     - ``top/large/random_multi``
     - yes
     - killed
   * - m22
     - pipe_decode
     - data
     - ``flip-constant``
     - ``unit/tag_pipe``
     - yes
     - killed
   * - m23
     - home
     - data
     - ``invert-value``
     - ``unit/home``
     - yes
     - killed
   * - m24
     - snoop_filter
     - control
     - ``stuck-at-one``
     - ``top/large/window_hold``
     - yes
     - killed
   * - m25
     - snoop_filter
     - data
     - ``swap-and-or``
     - ``top/large/sf_busy_victims``
     - yes
     - killed
   * - m26
     - snoop_filter
     - data
     - ``invert-value``
     - ``top/large/random_multi``
     - yes
     - killed
   * - m27
     - data_array
     - control
     - ``swap-and-or``
     - ``unit/tag_pipe``
     - yes
     - killed
   * - m28
     - xlate
     - data
     - ``invert-select``
     - ``unit/tag_pipe``
     - yes
     - killed
   * - m29
     - tag_pipe
     - data
     - ``invert-value``
     - ``unit/tag_pipe``
     - yes
     - killed
   * - m30
     - xlate
     - data
     - ``invert-value``
     - ``top/large/reg_tables``
     - yes
     - killed
   * - m31
     - repl
     - control
     - ``negate-condition``
     - ``top/large/repl_after_reset``
     - yes
     - killed
   * - m32
     - data_array
     - data
     - ``invert-value``
     - ``unit/tag_pipe``
     - yes
     - killed
   * - m33
     - fifo
     - control
     - ``flip-constant``
     - ``unit/rl_fifo``
     - yes
     - killed

Of the thirty live rows, 29 were killed and m19 survived.
Every unit whose rows were all killed was then in
``dv/mutants/ci.txt``, which was every unit with rows except the register
file. The profiling unit and the back-invalidation buffer have no rows.

Register file
~~~~~~~~~~~~~

m19 resets the registered error events of ``rl_regs_errlog`` to all ones
instead of zero. Two earlier proofs of it with eqy, one with the ``sby``
strategy and one with ``sat`` (each at depth 3), left the first-event
registers undecided at their 40-minute limit, so the row counted as survived.

The row is now proved equivalent by the equivalence command
(``proof/m19``, settings in ``dv/mutants/proofs/m19/proof.cfg``) at the size
that the register file uses (11 event sources). The copy is compared with the
original from one cycle of ``rst_ni`` low. Each of three runs finished with
a pass, in 138 to 189 s on two threads. The reason is that an all-ones event has kind
15, which is no error kind (there are 11), so it is neither counted, logged
nor flagged for the interrupt, and the register is overwritten by the next
clock. As a check that the proof can fail, the same run on a copy that resets
every event to a valid event of kind 0 ended in a difference on
``irq_event_o``.

.. list-table:: Register file rows, ``python3 dv/mutants/run.py --rows m11,m14,m19``
   :header-rows: 1
   :widths: 8 16 20 30 26

   * - Row
     - Class
     - Operator
     - Test
     - Result
   * - m11
     - data
     - ``invert-value``
     - ``top/large/reg_id``
     - killed
   * - m14
     - control
     - ``next-enum``
     - ``top/large/reg_reject``
     - line-gone (retired)
   * - m19
     - data
     - ``invert-value``
     - ``proof/m19``
     - equivalent

Every register file row is killed, retired or proved equivalent, so the
register file was added to ``dv/mutants/ci.txt``.

Third draw
~~~~~~~~~~

Two more rows left the table because their lines are gone. m06 (the owned
compare in ``rl_tag_pipe_llc.sv``) went when the LLC compare was rebuilt to
shorten the paths into the P4 action, and m16 went with the home engine's
encode loop (above). ``dv/mutants/draw.py`` then added m34 and m35 with the
same seed, both data rows, because the live control rows already filled their
class. m25 (a check in ``rl_snoop_filter.sv``) went next, when the filter
began to check every way against the active trackers beside its victim pick,
and the draw added m36 for it. The line of m34 later moved, unchanged, into
``rl_migrate_slot.sv`` when the slot choice left ``rl_migrate.sv``, so its row
names the new file and line.

.. list-table::
   :header-rows: 1

   * - Row
     - File
     - Operator
     - Test
     - Result
   * - m34
     - ``rl_migrate_slot.sv``
     - ``invert-value``
     - ``top/large/reg_reject``
     - killed
   * - m35
     - ``rl_snoop_filter.sv``
     - ``invert-value``
     - ``unit/tag_pipe``
     - survived, waived
   * - m36
     - ``rl_xlate.sv``
     - ``invert-value``
     - ``unit/tag_pipe``
     - killed

m35 changes the default of ``fix_way``, the filter way that a correctable
error rewrites. The default is used only when no way of the row is
correctable, and then nothing reads ``fix_way``, because the correction write,
the error log and its address all wait for a correctable way. No test can
tell the two apart. An equivalence run of the snoop filter alone would need
its RAM wrapper, SECDED decoder and replacement submodules, which the proof
hook does not take, so the row is waived in ``dv/mutants/waivers.txt``.

Issue hold and allocation changes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The issue hold of the tag pipeline, the filter's tracker compare at P4 and the
home engine's changes to reservations and allocation rewrote parts of eight
files: ``rl_home.sv``, ``rl_home_queue.sv``, ``rl_home_resv.sv``,
``rl_migrate_window.sv``, ``rl_repl.sv``, ``rl_snoop_filter.sv``,
``rl_tag_pipe.sv`` and ``rl_tag_pipe_llc.sv``. Fifteen live rows sit in these
files (m02, m03, m04, m07, m08, m09, m10, m18, m20, m23, m24, m26, m29, m31
and m35). ``rl_home_resv.sv`` holds none, because m12 is retired.

``make mutants`` with ``JOBS=2`` found the old text of all thirty live rows,
21 of them at a moved line, so no row was retired. ``dv/mutants/draw.py``, run
on a copy of the table, added nothing. Every row kept its earlier result, and
the six retired rows were skipped. Each kill was a failed check or assertion,
as the test logs show. The run took 8 min 52 s of wall-clock time on a shared machine.

One more change of the tag pipeline's timing followed. It changed only an
assertion of ``rl_snoop_filter.sv`` and added a check of the issue hold to the
home testbench. ``make mutants`` with ``JOBS=2`` then ran the thirty live rows
again with the same results, in 5 min 14 s.

The waiver reason of m35 still holds for the changed code. ``fix_way`` is now
picked from the lookup's correctable owned ways, while the corrected-entry
error log still waits for the reported ways of the row. During a lookup the
two sets are equal by an assertion of the filter, so the log still never reads
the default of ``fix_way``. That assertion is checked in simulation only, and
no proof covers it.

Issue arbiter
~~~~~~~~~~~~~

The rows of the first arbiter went with ``rl_home_arbiter.sv``'s encode loop
(m16), and the arbiter that replaced it, ``rl_home_issue.sv``, had no row.
``dv/mutants/draw.py`` on the table of thirty live rows added nothing, because
both classes were full. The arbiter was then drawn on its own as described in
Drawing the lines, which gave m37 to m40. The table was committed before any of
them was run, and only m37's test was changed then, to the held-domain test.

.. list-table::
   :header-rows: 1
   :widths: 8 10 18 34 14 16

   * - Row
     - Class
     - Operator
     - Line
     - Test
     - Result
   * - m37
     - data
     - ``invert-value``
     - ``held_domain <= op_o.domain``
     - ``unit/home_turn``
     - killed
   * - m38
     - control
     - ``negate-condition``
     - ``if (i == j) older[i][j] = 1'b0``
     - ``unit/home``
     - killed
   * - m39
     - data
     - ``shift-bound``
     - ``column_copy = (i < Half) ? ...``
     - ``proof/m39``
     - equivalent
   * - m40
     - control
     - ``flip-constant``
     - ``binv_gnt_q <= 1'b0`` (reset)
     - ``proof/m40``
     - equivalent

m37 holds the wrong domain, and the arbiter's assertion on two passes of one
domain in adjacent cycles fires. m38 breaks the age matrix, and the grant
check against the arbiter's reference fires. m39 and m40 survived
``unit/home`` and are proved equivalent instead.

m39 feeds row ``Half`` of the age matrix from copy 0 of a tracker's fresh flag
instead of copy 1. The four copies are equal registers of the tracker, loaded
from one term, so no test can tell the two apart. The module alone takes the
copies as free inputs, on which the fault does differ. Its proof therefore
encloses the arbiter in ``dv/mutants/proofs/m39/wrapper.sv``, which drives the
four copies of each tracker from one input.

m40 resets ``binv_gnt_q`` to one. The register is read only by the overtake
count, and in the first cycle after reset every other term of that count
(``counted_q``, the hold and ``booked_last``) is zero, so nothing sees it. The
register is overwritten by the next clock.

The m39 proof runs at the builds' size (48 trackers) in about 1.5 minutes. The
m40 proof runs at the proof size (``RlCfgProof``, four trackers) in about
10 s. At 48 trackers the synthesis self-check of m40's copy leaves 2 of its
1,529 word steps only simulated, so the hook refuses that proof. The reason
for m40's equivalence does not depend on the number of trackers. As a check
that the proofs can fail, the m39 proof at four trackers without the wrapper,
and the m40 proof of a copy that resets ``booked_last`` to one, each ended in
NOT-EQUIVALENT.

The synthesis step of the proofs uses the longer self-check (see
``tools/README.rst``), because the default one reported some steps of the
arbiter's copies as only simulated while still naming the steps it proved,
and the old pattern took that as a proof. m19 proves with the longer check.

Line hold, turn-back and second entry
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The trackers' recheck flag and the hold of a tracker's line through its sleeps
and until its completion has left, the decode's turn-back of a flagged first
pass and the back-invalidation buffer's second entry of a line arrived after
the draws and had no row. Seven of their lines were chosen as m41 to m47 with
``draw.py --choose``, and the table was committed before any of them was run.
They were then run with ``python3 dv/mutants/run.py --rows
m41,m42,m43,m44,m45,m46 --jobs 1 --record`` and m47 with ``--rows m47``,
simulator only, on a machine loaded by other runs. The time is that of the
row alone, without the baseline run of its test.

.. list-table::
   :header-rows: 1
   :widths: 7 12 17 32 18 14

   * - Row
     - File
     - Operator
     - Line
     - Test
     - Result
   * - m41
     - ``rl_home_tracker.sv``
     - ``swap-and-or``
     - ``if (mig_push_valid_i && mig_push_addr_i == request.addr &&``
     - ``unit/home``
     - killed, 12 s
   * - m42
     - ``rl_home.sv``
     - ``invert-value``
     - ``mig_push_addr_q <= mig_push_addr_i``
     - ``unit/home``
     - killed, 11 s
   * - m43
     - ``rl_home_tracker.sv``
     - ``negate-condition``
     - ``end else if (phase != PhasePass || result_here)``
     - ``unit/home``
     - killed, 10 s
   * - m44
     - ``rl_home_tracker.sv``
     - ``swap-and-or``
     - ``assign holds_line_o = active_o && (settled || ...)``
     - ``unit/home``
     - killed, 13 s
   * - m45
     - ``rl_home_tracker.sv``
     - ``negate-condition``
     - ``if (cmp_sent_i)`` (completion wait)
     - ``unit/home``
     - killed, 10 s
   * - m46
     - ``rl_pipe_decode.sv``
     - ``next-enum``
     - ``action.status = ResRecheck``
     - ``unit/home``
     - killed, 12 s
   * - m47
     - ``rl_binv_buf.sv``
     - ``swap-and-or``
     - ``behind_q[entry] <= IsShared ? ((push_same_line != '0) ||``
     - ``top/large/binv_second_entry``
     - killed, after the assertion below was corrected

m42 hides every migration push from the trackers, so the home testbench's
turned-back cases find their first pass unflagged. m44 makes a tracker hold
its line before its first pass, which the testbench finds in a tracker that
waits for a back-invalidation entry and in the turned-back cases. m45 ends the
completion wait before the completion has left, which the held WB_DONE and
ERROR cases find, and so do two assertions of the tracker. m46 turns a flagged
pass back as ``ResStale``, and the comparison of the decode with the
testbench's reference fails.

m41 and m43 are killed only by the tracker's assertion that the flag of a pass
in flight equals the flag that the pass was issued with, and by no check of the
testbench. m41 also sets the flag for a push of another line and for a push
seen in the grant cycle. The testbench pushes only the tracker's own line, so
the grant-cycle case is the only difference that it reaches. m43 clears the
flag in the first cycle of the pass, so a flagged pass in flight holds its
line for a few cycles. The testbench checks the hold only after the pass has
returned.

m47 leaves a second entry made by a filter victim unqueued, unless a migration
push of the same line comes in the same cycle. It first survived
``top/large/binv_after_started_request`` (109 s), because no top-level test
made a second entry of a line. A copy of the buffer that printed each such
push printed none in 13 top-level tests of the large build:
``binv_after_started_request``, ``hit_binv_full``, ``wb_done_holds_line``,
``flush_error_before_binv``, both recheck tests, ``random_multi``,
``flush_under_traffic``, ``flush_request_storm``, ``sf_busy_victims``,
``mig_window_saturated``, ``mig_sf_full_displace`` and
``mig_inflight_passes``. The new test ``binv_second_entry`` makes one (see
the test plan), and m47's test was changed to it. On the unchanged design that
test first ended with the buffer's own assertion that no entry sends while
another entry of its line is open, while its checks at the ports passed. The
assertion read the first entry's sent flag, which clears a cycle after the
entry is free, and the second entry sends in that first free cycle. The
assertion now leaves a free entry out. The test then passed on both builds in
the simulator, and ``python3 dv/mutants/run.py --rows m47 --record`` killed
the row. The back-invalidation buffer is now a CI unit in
``dv/mutants/ci.txt``.

Keep-back of held urgent passes
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The issue arbiter lets other domains' room bookings pass the urgent passes in
a cycle after a tracker pass in which every urgent pass is held. Its two new
terms were given rows m48 and m49 by hand, one for the flag that finds such a
cycle and one for the keep-back term that uses it, and were run with
``python3 dv/mutants/run.py --rows m48,m49 --jobs 2 --record`` in the
simulator. These are deliberate test bugs, applied to a copy of the tree.

.. list-table::
   :header-rows: 1
   :widths: 7 12 17 32 18 14

   * - Row
     - File
     - Operator
     - Line
     - Test
     - Result
   * - m48
     - ``rl_home_issue.sv``
     - ``invert-value``
     - ``urgent_all_held[c] = ((gnt_copy_q[c] & urgent_of_domain_q) != '0)``
     - ``unit/home_issue``
     - killed, 1 s
   * - m49
     - ``rl_home_issue.sv``
     - ``swap-and-or``
     - ``kept_waiting[t] = keeps_any[t] && !(books_room_q[t] && ...)``
     - ``unit/home_issue``
     - killed, 1 s

m48 leaves the slot after the read empty (case a) and lets a room booking
pass after a back-invalidation pass (case b). m49 releases the reads of other
domains in the held cycle of an urgent read (case c).

Current result
~~~~~~~~~~~~~~

The table holds 49 rows: 43 live ones and six retired as ``line-gone`` (m06,
m12, m13, m14, m16 and m25). Every row belongs to a CI unit. ``make mutants``
in ``.ci/run`` on commit 7828974, whose RTL is that of this tree, ended with
``PASS: every CI row was killed or waived``: 39 rows killed, m19, m39 and m40
proved equivalent and m35 waived. Every live row's line is still found in
this tree, by its text where its line number has moved. The chosen rows of CI
units (m41 to m46) add six runs of ``unit/home``, about 68 s of simulator time
in all at the times above, and no baseline, because ``unit/home`` is already a
CI row's test.
Each kill is a failed check or assertion, or the cycle watchdog of m34's test,
as the test logs show. m35 is the only row in ``dv/mutants/waivers.txt``, so
one more survivor may be waived with its reason.
