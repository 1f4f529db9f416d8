Protocol models
===============

The coherence protocol of the slice is checked by two Murphi models in
``dv/murphi/``. Each model is compiled by ``rumur`` and runs to a verdict.
You run both with::

   make model

The target installs the Debian package ``rumur`` if it is missing, compiles the
generated C with ``-O2 -mcx16`` and fails if a model reports an error, gives no
verdict or runs past its time limit. It is not part of continuous integration.

Message model
-------------

``rl_protocol.m`` contains two cores, one line and two data values. Each core
has a private cache in MESI, a write-back buffer of two entries and silent
eviction of clean lines. The home has the LLC state of the line (valid, dirty,
value), the filter entry (shared or exclusive, with a sharer vector), one
tracker per request with per-line order, a back-invalidation entry and a
migration that closes the line's block, turns passes back and replays them
after the commit. The mesh links are modelled as one slot for each message
kind between each core and the home, so a message of one kind cannot overtake
another of the same kind, and messages of different links can overtake each
other. A message that a state does not expect is an error.

The model checks three invariants and one liveness property:

.. list-table::
   :header-rows: 1

   * - Property
     - Meaning
   * - single writer, multiple readers
     - at most one core holds the line in E or M, and then no other core holds it
   * - filter covers every private copy
     - every core that holds the line is a sharer in the filter entry
   * - every private copy holds the latest value
     - a core that holds the line holds the value last written
   * - every request completes
     - every request is eventually answered

Pipeline model
--------------

``rl_pipeline.m`` contains two lines, two LLC ways, one filter way, a request
queue of two entries, one back-invalidation entry and a bypass of depth three,
with the stages P0 to P5 cycle by cycle, the 8-slot frame with its migration
slot and at most one migration. Passes read the tables at P2 and write them at
P5, with the bypass from older writes. It checks that a line sits in at most
one way, that outside a window every line sits in its mapped set, that every
LLC line holds the latest value and a clean one matches memory, that a filter
entry is never duplicated, that the filter covers every private copy, and
that a pass turned back by a closed block always has a commit coming.

Results
-------

.. list-table::
   :header-rows: 1

   * - Model
     - States
     - Rules fired
     - Time
     - Verdict
   * - ``rl_protocol.m``
     - 4,178,668
     - 18,621,424
     - 247 s
     - no error found
   * - ``rl_pipeline.m``
     - 7,663,376
     - 19,589,110
     - 97 s
     - no error found

The figures are from the last run of ``make model`` on an 8-core machine.

Rules the models rely on
------------------------

The models assume these rules, which the interface specification states and
the RTL follows:

* A tracker holds its line until the requester's CompAck, so a later snoop or
  back-invalidation of that core never overtakes its grant.
* A back-invalidation entry sends its BACK_INV only when no active tracker
  holds the line, and a filter entry whose line has an active tracker is
  never chosen as a victim.
* A new request whose line has a back-invalidation entry, or a push of one in
  the same cycle, waits behind it.
* A core with a pending write-back answers a snoop from its write-back buffer
  and then holds no copy. Its later write-back is pulled and discarded.
* An UPGRADE from a core that is no longer a sharer is handled as RD_UNIQUE.
* A fill whose block is closed sends its data to the requester only.

Counterexamples
---------------

The cases that the models turned up while they were written are kept as
directed tests. Each is described in ``dv/tests/cases/protocol/`` and run by
the top-level test of the same name listed in ``dv/tests/protocol.txt``,
except ``corrected_writeback_victim``, which needs a data error that the
ports cannot inject and has no test yet.

What the models leave out
-------------------------

Neither model has more than one line per set in the message model, credits,
the data path's ECC, the write queue, the eviction buffer or reset. The
pipeline model keeps one filter way and two LLC ways, so victim choice among
many ways is not covered.
