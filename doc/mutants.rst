Mutation check
==============

The mutation check measures whether the tests notice a wrong line of RTL.
Thirty one-line faults are drawn from the units, each is applied to a copy of
the sources, and the test named for it is run against that copy. A fault is
killed when the test fails and survives when it passes. The faults in the
table are deliberate test bugs. They are applied only to copies under
``build/mut/``, never to the files in ``rtl/``.

The table
---------

Every fault is one row of ``dv/mutants/mutants.tsv``, a tab-separated file.
The table is committed before any of its rows is run. Rows are never
rewritten, and a later draw only adds rows.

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
       ``dv/unit/`` or ``top/BUILD/NAME`` for a row of ``dv/tests/tests.txt``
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
the primitives (FIFO, credit counters, SECDED and RAM wrappers).

A candidate line is an ``if`` condition or a single assignment. Comments,
declarations, port lists, instance connections, ``for`` headers, generate
conditions, preprocessor lines and everything between ```ifndef SYNTHESIS``
and its ```endif`` (the assertions) are left out. The reset condition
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

Before the first row of each test, the test is run once on an unchanged copy.
If it does not pass there, its rows are reported as ``baseline-fail``,
because a failure could not be told apart from the fault.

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
of a CI unit has any result other than ``killed`` or ``waived``. A row that
was already recorded as retired is shown and skipped. ``--record`` writes the
results into the status column of the table, which is how a retired row is
marked before the next draw.

A unit joins ``dv/mutants/ci.txt`` in the change where its own tests first
pass. A surviving row gets a new or stronger test, or it is proved equivalent
to the original design with eqy or mcy. At most two rows may be waived in
``dv/mutants/waivers.txt``, one line each with the row id and the reason.

Results
-------

The table was drawn once, after the RTL had been left unchanged for eight
minutes. The unit tests of the tag pipeline, the home engine and the
primitives had passed in the simulator and in Verilator shortly before. All
thirty rows were then run with the simulator only (no Verilator build) at
the default time-out. The eleven rows of the CI units were run with
``python3 dv/mutants/run.py``, and the other nineteen with ``--rows`` from a
second snapshot, in which only ``rl_mesh_port.sv`` had changed, away from the
drawn line. Every row built, every line was found at its recorded number, and
the unchanged copy passed every named test.

.. list-table::
   :header-rows: 1
   :widths: 8 16 10 20 26 6 14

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
     - no
     - killed
   * - m02
     - home
     - control
     - ``flip-constant``
     - ``unit/home``
     - yes
     - killed (second run)
   * - m03
     - migrate
     - control
     - ``negate-condition``
     - ``top/large/reg_reject``
     - no
     - killed
   * - m04
     - repl
     - control
     - ``swap-add-sub``
     - ``unit/tag_pipe``
     - no
     - killed
   * - m05
     - mem_if
     - control
     - ``invert-value``
     - ``top/large/random_multi``
     - no
     - survived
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
     - ``unit/tag_pipe``
     - no
     - survived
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
     - ``top/large/reg_reject``
     - no
     - survived
   * - m12
     - home
     - data
     - ``swap-and-or``
     - ``unit/home``
     - yes
     - survived
   * - m13
     - migrate
     - control
     - ``negate-condition``
     - ``top/large/reg_reject``
     - no
     - survived
   * - m14
     - regs
     - control
     - ``next-enum``
     - ``top/large/reg_reject``
     - no
     - survived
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
     - survived
   * - m17
     - pipe_decode
     - control
     - ``swap-mux``
     - ``unit/home``
     - no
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
     - ``unit/tag_pipe``
     - no
     - survived
   * - m21
     - mesh_port
     - control
     - ``swap-and-or``
     - ``top/large/random_multi``
     - no
     - killed
   * - m22
     - pipe_decode
     - data
     - ``flip-constant``
     - ``unit/home``
     - no
     - survived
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
     - ``unit/tag_pipe``
     - no
     - survived
   * - m25
     - snoop_filter
     - data
     - ``swap-and-or``
     - ``unit/tag_pipe``
     - no
     - survived
   * - m26
     - snoop_filter
     - data
     - ``invert-value``
     - ``unit/tag_pipe``
     - no
     - survived
   * - m27
     - data_array
     - control
     - ``swap-and-or``
     - ``unit/tag_pipe``
     - no
     - killed
   * - m28
     - xlate
     - data
     - ``invert-select``
     - ``unit/tag_pipe``
     - no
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
     - ``unit/tag_pipe``
     - no
     - survived

In the first run, eight of the eleven CI rows were killed and three survived
(m02, m12 and m16). Of the nineteen rows outside CI, seven were killed and
twelve survived. Those twelve are reported here, and none of them blocks CI
until its unit joins ``dv/mutants/ci.txt``.

The three CI survivors were handled as follows.

* m02 ties the home engine's response ready (``rsp_ready_o``) low. The home
  testbench drove responses without looking at the ready. It now holds a
  response until it is taken, and in the second run of the CI rows the
  fault hangs the test, which its cycle watchdog ends, so m02 is killed.
* m12 lets the reservation logic apply a pending change when none is
  pending. With nothing pending, the held change is the value already
  applied, so applying it again does nothing. The one difference found by
  reading the code is that a second change to domain 0's reservation that
  arrives while the first is being applied takes effect one cycle early, and
  the specification gives no cycle at which a reservation write takes
  effect. eqy (partition strategy, depth 8) did not decide it. m12 is waived
  with that reason.
* m16 gives the round-robin arbiter an all-ones index when nothing is
  granted. Every use of the arbiters' indexes in the home engine was read,
  and each is qualified by its arbiter's valid. No proof was run. m16 is
  waived with that reason.

``dv/mutants/waivers.txt`` holds the two waivers. The second run of the CI
rows, by ``make mutants``, killed nine and found the two waived rows
surviving, so the target passes.
