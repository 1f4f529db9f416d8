Microarchitecture
=================

This document describes how the slice is built inside: the units, the ports
between them, the tag pipeline's stage contract and the design decisions that
the units share. What is visible at the block's own ports and registers is in
the interface specification (``interface.rst``).

Every unit runs on ``clk_i`` and is reset by the active-low asynchronous
``rst_ni``. Every size comes from one parameter ``Cfg`` of type
``rl_pkg::rl_cfg_t``. Inter-unit fields in ``rl_pkg`` are sized for the large
build, and a smaller build ties the unused upper bits to zero.

Units
-----

.. code-block:: none

                 +-------------------------------------------------------+
   mesh links -->| rl_mesh_port                                          |
                 +---+-------------+------------+------------------+-----+
                     | requests    | snoops     | data-out (P8)    | fwd
                 +---v-------------v---+    +---+------------------v-+
                 | rl_home             |--->| rl_tag_pipe            |
                 | trackers, arbiter   |<---|  rl_xlate  rl_repl     |
                 +---+-------------+---+ P5 |  rl_snoop_filter       |
                     |             ^        |  rl_data_array         |
                 +---v------+  +---+----+   |  rl_pipe_decode        |
                 |rl_mem_if |  |rl_binv_|<--+--+---------------------+
   AXI <---------|  WB buf  |  | buf    |      ^ slot 7
                 +----^-----+  +--------+   +--+--------------+
                      +---------------------| rl_migrate      |
                                            | evict buffer    |
                                            +--^--------------+
   APB  ---> rl_regs ------------------------->+      rl_profile <-- P5 events

.. list-table:: Units and their files
   :header-rows: 1

   * - Module
     - Contains
   * - ``rl_mesh_port``
     - link queues, credits, completion and data flit formation, data-out
       booking and forwarding
   * - ``rl_home``
     - trackers, reservations, request queue, per-address order, issue
       arbiter, line buffers, MESI flows; ``rl_pipe_decode`` (the P4 action
       decode) belongs to it
   * - ``rl_tag_pipe``
     - slot frame, stage registers, LLC tag array and its SECDED, compare,
       bypass, uncorrectable marks; instantiates ``rl_xlate``,
       ``rl_repl`` (LLC), ``rl_snoop_filter``, ``rl_data_array`` and
       ``rl_pipe_decode``
   * - ``rl_xlate``
     - domain CAM, LLC and filter chunk maps, owner tables, occupancy bits,
       closed blocks and closing domains, register-port table access
   * - ``rl_repl``
     - 3-bit PLRU per set per block, per-domain 16-bit LFSRs, victim pick
   * - ``rl_snoop_filter``
     - filter array and its SECDED, compare, victim (its own ``rl_repl``)
   * - ``rl_binv_buf``
     - back-invalidation entries (shared and migration reserve), BACK_INV
       snoops, their responses and data, dirty-data passes
   * - ``rl_data_array``
     - way-banked data RAM, (72,64) SECDED, write queue
   * - ``rl_mem_if``
     - AXI4 manager, write-back buffer, ID pools, same-line ordering
   * - ``rl_migrate``
     - command execution, window schedule in slot 7, eviction buffer, domain
       flush, register-port table access; ``rl_migrate_slot`` picks and
       registers the operation of slot 7 and times the hold
   * - ``rl_profile``
     - per-domain counters in two banks, interval timer, snapshots
   * - ``rl_regs``
     - APB4 slave, register map, command queue, budgets, reservations, error
       logs, interrupt; ``rl_regs_forward`` passes table accesses and snapshot
       reads on to the migration engine and the profile unit

Initialization
--------------

Each unit that owns RAMs sweeps them after reset and raises its
``init_done_o``: the tag pipeline (tags, filter, both PLRU arrays, chunk maps
through ``rl_xlate``) and ``rl_profile`` (counters). ``rl_llc_top`` ANDs them
into ``init_done``. The mesh port hands out credits, and the register file
serves table, command and profile accesses, only once ``init_done`` is high.
No sweep waits on another. The longest sweep is the number of rows of the
deepest array, one row a cycle (2,048 cycles in the large build).

Tag pipeline stage contract
---------------------------

A free-running counter numbers the cycles of the frame 0 to 7. The operation
that enters at P0 in count 7 is the migration engine's (``mig_op_t``), valid
or not. In counts 0 to 6 the pipeline takes the home's ``pipe_op_t`` when
``op_valid`` and ``op_ready`` are both high. ``op_ready`` is low in count 7
and in the cycle after the data array asks for a write-queue bubble.

.. list-table:: Stages
   :header-rows: 1

   * - Stage
     - Work
   * - P0
     - operation enters (home or migration engine)
   * - P1
     - domain CAM, chunk-map RAM read (LLC and filter); table access of slot 7
   * - P2
     - map entries out, physical set formed, owner rows read, tag, filter and
       PLRU RAM reads issued
   * - P3
     - RAM rows out, SECDED correction, bypass from the writes of older
       operations, the domain's LFSRs and uncorrectable marks read,
       ``xlate_res_t`` registered
   * - P4
     - owner-masked compare, victim pick, active-tracker compare of the
       filter ways, ``pipe_lookup_t`` formed, ``rl_pipe_decode`` gives
       ``pipe_action_t``; booking released if no data; line-buffer read for a
       data write issued
   * - P5
     - tag, filter and PLRU writes, data RAM access or write-queue push,
       back-invalidation push, ``pipe_result_t`` to the tracker, profile
       event, occupancy set
   * - P6
     - data RAM out
   * - P7
     - data SECDED correction; dirty victim line to the write-back buffer;
       moved line to the migration engine
   * - P8
     - line and its completion fields to the mesh port
   * - P9, P10
     - the two beats on the data-out link

The bypass covers the older operations whose writes (P5) have not yet reached
the RAM output of a younger read (P2 to P4). The writes at P5 and P6 reach the
row at P3, and the PLRU rows are bypassed in the same way. The domain's LFSR
is read at P3 with the step of the pass then at P5. The victim pick therefore
sees every older update of its own domain whatever the spacing of the passes.

The lookup at P4 takes no write of the pass at P5, because the home never
issues two passes of one domain in adjacent cycles (see Home and pipeline). A
pass of another domain writes only its own hit, victim and corrected ways, and
touches only its own column, and owners change only in slot 7, so two passes
issued in adjacent cycles own disjoint ways of a set. The only write at P5
that a lookup at P4 needs is that of a slot-7 operation, whose fields are
known from P1 and depend on no decode. The LLC takes it beside the compare,
selected by registered flags, and the filter takes its masked row write at P3,
because the window unit holds that row from P4 to P5. The lookup and the
action decode are therefore off every path from the action at P5.

The LLC tag row and the PLRU rows are written back whole at P5, so the row
that a pass carries from P4 to P5 still takes the write at P5 of any pass,
and so do the rows that a row read gives to the migration engine, because a
flush sweeps open blocks beside the domain's own write-backs. Assertions
check that the pass at P5 writes no way that the lookup at P4 owns, and that
the lookup row equals the carried row in every owned way.

The victim pick does not look at the write queue or at allocations still in
the pipeline. When the victim's data write is still queued, the victim read
at P5 takes the line from the queue (the forward path that every P5 read
has), and the pass's own write of the same way cancels the queued entry and
reports it done to its tracker. A tracker that has read a line holds no LLC
way.

The written ways, the victim and the hit are carried as one-hot masks.

Home and pipeline
-----------------

.. list-table:: rl_home to rl_tag_pipe
   :header-rows: 1

   * - Signal
     - Type
     - Meaning
   * - ``op_valid``, ``op``
     - ``pipe_op_t``
     - operation offered at P0
   * - ``op_ready``
     - logic
     - the pipeline takes it in this cycle
   * - ``result``
     - ``pipe_result_t``
     - every pass comes back at P5 with its lookup and the action taken;
       ``result.op.id`` names a tracker or (bit 7 set) a back-invalidation
       entry
   * - ``lbuf_rd_en``, ``lbuf_rd_id``
     - logic, ``home_id_t``
     - P4 read of the line that a data-writing pass writes
   * - ``lbuf_rd_data``
     - ``line_t``
     - that line at P5, from the home's line buffers or the back-invalidation
       buffer
   * - ``tracker_active``, ``tracker_addr``
     - logic, ``line_addr_t`` for each tracker
     - the trackers in use and their lines, which the filter victim must not
       hold (P4)
   * - ``room``
     - logic
     - registered; a pass that books room may be issued in this cycle

``rl_pipe_decode`` is a combinational module inside P4 with inputs
``pipe_op_t`` and ``pipe_lookup_t`` and output ``pipe_action_t``. Its
policy is the MESI table of the interface specification. The pipeline holds
four copies, one for each outcome of the filter victim (none, a free way, a
valid way with a free back-invalidation entry and one without), and selects
the action by the victim's ``sf_victim_ok`` and ``sf_victim_valid`` bits,
which settle last, and by ``binv_avail``, which counts the push of the pass
at P5. The pipeline carries out
whatever the action says and enforces two mechanism rules of its own: at most
one data RAM access at P5 (a write that meets a read or victim read goes to
the write queue), and no write at all for a pass whose status is
``ResClosed``, ``ResNoWay``, ``ResNoBuffer``, ``ResRecheck`` or an error.

A first pass whose ``recheck`` bit is set gets ``ResRecheck`` ahead of every
other status, errors included, and an action that is otherwise all zero: no
grant, no data read, no tag, filter or data write, no victim and no profile
count. Only its data-out booking is released at P4, as for any booked pass
that reads no data. The code is 4, below ``ResErrSlot``, so the codes from
``ResErrSlot`` up are still exactly the errors.

Every operation that may return data (a first pass of RD_SHARED, RD_UNIQUE
or UPGRADE) books the two data-out cycles at P9 and P10 and two data-out
credits at issue (``books_data``). The home never issues two booked operations
in adjacent cycles.

A line from the home's output stage (a memory fill for its requester) is
forwarded into two free link cycles with two unreserved credits. Reads issued
every other cycle book every link cycle, so while a forwarded line waits, the
mesh port offers a booking only when four credits are unreserved and a pair of
free link cycles lies between 1 and 8 cycles ahead. A booking made now takes
the cycles 9 and 10 ahead, so such a pair stays free until the line takes it.
After at most three refused cycles a pair is free, and it reaches the link
within six more, so the line starts within 9 cycles of being offered once two
credits are unreserved. An assertion in ``rl_mesh_port`` checks the
9-cycle bound in every test. A refused booking leaves its cycle to the other
passes, as any cycle that cannot book does. Misses release their bookings at
P4, before those reach the cycles 1 to 4 ahead, so in miss traffic a free pair
is always there, and ``miss_rate`` gives the same figures with the rule as
without it.

The search for a free pair does not count beat 1 of a line that started in the cycle before,
although that beat takes the link cycle just ahead, because that cycle is
already taken whenever the search is used. After a booked line starts, its
second link cycle is still booked. After a forwarded line starts, the home's
output register is empty, and it is loaded again two cycles later at the
earliest (a line buffer read, then the register), so no forwarded line waits
in the cycle after one starts and the port offers bookings by credits alone.
A second assertion in ``rl_mesh_port`` checks that the home keeps this gap.

The issue arbiter is work-conserving: a cycle goes to any
ready pass when no booking pass can issue in it. A cycle that could book goes
to a booking pass whenever one is allowed, and the cycle after a booking goes
to the other passes. With reads and write-backs both waiting, every frame is
R W R W R W R, 8 reads and 6 write-backs in 16 cycles. One domain alone
issues its waiting reads before its write-backs, whose wait the overtake count
below bounds. Reads are served first so that an equal mix drains its reads
faster than they come, which leaves write-backs in the trackers for the cycles
between bookings. If the two kinds took turns, reads that wait for a booking
would fill the trackers under random all-hit traffic, and the cycle after a
booking would often find no write-back of another domain ready (design review,
row X1). Fill, snoop-data and filter-update passes also yield to a
read in such a cycle, because giving it to them delays the misses (the clean-miss
rate fell from 0.416 to 0.375 a cycle in ``miss_rate`` when they did not).
The back-invalidation buffer alternates with the trackers. A cycle that
could book is also given to the other passes when the last tracker pass was a
read, a back-invalidation pass has issued since, and another pass is ready.
Without
this rule, reads and back-invalidation passes of other domains alternate
(R B R B) and a waiting fill, snoop-data or filter-update pass never issues.
With it the sequence becomes R B F B. The pipeline raises ``unbook`` at P4
when the action has no ``data_read_core``.

Each cycle therefore belongs to one of two kinds of tracker pass. A cycle
open to bookings (``booking_open``) takes a booking pass, and any other cycle
takes one of the other passes. The issue arbiter (``rl_home_issue`` inside
``rl_home``) grants each kind's oldest allowed pass, and ``booking_open``
selects one of the two grants.

Ages are kept in an N x N matrix of registers. A pass is fresh in its first
cycle of asking and is then younger than every waiting pass, and passes that
come fresh together are ordered by tracker index. The back-invalidation
buffer's pass has one age bit against each tracker pass, set in the same way
from its first valid cycle. A pass is allowed when it asks, has its
resources, is not held and is not kept back by an urgent pass (below).

The searches read the ages from the arbiter's own registers. Of two asking
passes, the one that is not waiting is the fresh one, so ``waiting_q`` stands
in for the trackers' fresh flags, which feed only the registers of the next
cycle (the next matrix, the overtake counts and the back-invalidation ages).
The held and preferred domains are compared with a registered copy of each
tracker's domain. A tracker loads its request only while it is idle, and it
never asks in the cycle after, so the copy is current for every asking pass.
An assertion checks this in every simulation.

Each tracker registers its request and fresh flags from its next phase, and
its booking flags with its pass kind, so the arbiter's terms start at flops
rather than at a decode of the phase or the kind. The flags hold the same
values as the decode in every cycle, and a pass is still granted in its first
cycle of asking.

.. list-table::
   :header-rows: 1

   * - Register
     - Copies
     - Set when
     - Read by
   * - ``asking_q``
     - 2
     - the phase is the issue phase
     - the arbiter's ``issue_req_i``, and the tracker's own hold term
   * - ``entered_q``
     - 4 (``IssueFreshCopies``)
     - the phase entered the issue phase in this cycle
     - the arbiter's ``issue_fresh_i``, one copy for each half of the age
       matrix's rows and columns
   * - ``books_data_q``, ``books_room_q``
     - 1
     - the pass kind is loaded
     - ``books_data`` and ``books_room`` of the tracker's pass

Only the term that keeps the request high reads the grant. Synthesis is told
to keep the copies, which it would otherwise join. Assertions compare the
request and fresh flags with the phase and the booking flags with the kind in
the tracker, and the fresh copies with ``issue_req_i`` and the arbiter's own
waiting flags. The urgent terms use the
arbiter's waiting flags, which equal a request that is not fresh.

A registered preference orders the allowed passes of each kind. When every
asking pass of the other kind that was not kept back was of one domain in the
cycle before, a pass of another domain is preferred, because the next cycle
can then take only that kind and would find its domain held. The preference
only chooses among allowed passes and plays no part in the wait bound. It is
taken from registers to keep it off the pick's path. The ready passes are of
one domain when no domain bit is set in one of them and clear in another, so
the test needs no search for a first pass.

Each waiting pass counts its overtakes, up to K = N - 1. A grant of a younger
pass, from a tracker or the back-invalidation buffer, overtakes a waiting
pass P when P had its resources in that slot, when the grant was of P's
own domain, or when P books data-out cycles and the grant booked too. The
count is taken a cycle late from the registered grant, the registered
resource flag and the hold and ``booked_last`` of the next cycle, and it
clears when the pass is fresh. After K overtakes P is urgent. An urgent pass
keeps back, in every cycle, the younger passes of its own domain and the
younger bookings if it books, so only an older pass can hold it. It keeps
back the younger room bookings if it books room, in every cycle but the one
described below. While it is neither held nor kept back,
and has room if it books room, it also blocks every younger pass. Its
data-out credits are left out of that term to keep ``can_book`` off the
path, so an urgent booking pass that waits for credits blocks every younger
pass. While an urgent pass is held, younger passes of other domains that it
does not keep back may issue, which keeps the slot in use. In a cycle after
a tracker pass in which every urgent pass is held, the room bookings of other
domains are not kept back either. Under random all-hit traffic the urgent pass
is often a write-back that an older read of its own domain has just held, and
the waiting write-backs of the other domains would otherwise leave the slot
empty. Such a booking can take the last room, but the tracker pass and the
booking together open at most one interval without room, so the room-booking
term of the interface specification (FLUSH_DOMAIN) still holds. After a
back-invalidation pass the urgent passes keep the room bookings back, because
that pass is not among the grants that the term counts. A held urgent read
keeps the reads of other domains back, because a booking in the held cycle
would leave the next cycle to no read.

The passes that each urgent pass keeps back are registered a cycle ahead
(``keeps_q``), from the ages, domains and kinds of the cycle before, which a
waiting pass keeps. The only change by the next cycle is the pass granted in
between, which is taken out with four copies of the registered grant, each
for 12 of the matrix's rows. A pass that is fresh in the next cycle is behind
every urgent pass, so its row holds the urgent passes of its domain, and its
own kind is added when it asks. Whether every urgent pass is held is found
from registers as well. A cycle ahead, each tracker registers whether every
urgent pass is of its domain (``urgent_of_domain_q``). The hold of the next
cycle is of the granted tracker's domain, so the copies of the registered
grant select the flag, and a cycle after a back-invalidation pass or without
a grant finds none. The pass granted in between belongs to the held domain,
so it may stay among the urgent passes that the flags compare. Hardware: the
2,256 age bits, 48 back-invalidation age bits, 48 six-bit counters, 48
urgent flags, the 2,256 bits of ``keeps_q`` off its diagonal, 48 six-bit
domain copies, four 48-bit copies of the registered grant and the 48
``urgent_of_domain_q`` flags.

``room`` arrives late in the cycle, so the arbiter makes its pick once for
each value of ``room`` and selects between the two results at the end. The
data-out credits are the same for every tracker and arrive late as well, so
they enter only ``booking_open``. A blocking urgent pass holds back every
younger pass, so the passes that are not blocked are always the oldest ones
of any set. The arbiter therefore searches the passes that are not kept back
for the oldest pass and the oldest preferred pass of each kind, and blocking
only chooses between the two at the end. The oldest preferred pass goes if
any preferred pass is not blocked, and otherwise the oldest pass goes if it
is not blocked. The reads are searched once, because no read books room, and
the other passes once for each value of ``room``. Each candidate has its own
one-hot mux, and the blocking term, ``booking_open``, ``room`` and the
back-invalidation turn choose between their data at the end. A cycle with no
allowed pass gives an all-zero ``op_o`` when the back-invalidation pass does
not go.

The home never issues two passes of one domain in adjacent cycles. A pass of
the domain whose pass issued in the last cycle, from a tracker or from the
back-invalidation buffer, is held for that cycle and is left out of the
arbitration and of the counts of waiting reads and write-backs, so no cycle is
kept for a booking pass that is held. The issued pass's domain is kept in a
register, which the back-invalidation pass compares with its domain, and in
four register copies, each compared with the registered domains of 12
trackers, because one register would drive about fifty compares. Synthesis is
told to keep the copies, and an assertion checks that they equal the register.
A held pass keeps its age, so it is granted ahead of the passes that came
after it once its domain is no longer held. A held back-invalidation pass
keeps its turn through the alternation flag. One domain alone therefore issues
at most four passes a frame (slots 0, 2, 4 and 6).

The arbiter's assertions compare the allowed passes and the grant with a
serial reference, check that the ages form one order and check the wait bound
of the interface specification (FLUSH_DOMAIN) for every waiting pass: at most
95 grants of other trackers and younger back-invalidation passes in the slots
in which it has its resources and is not held, and at most 193 slots with its
resources.

A request slot stays empty when every pass that could take it belongs to the
domain of the pass issued just before. In the all-hit mix this happens after a
domain's read when only that domain's write-backs are ready (the cycle after a
read cannot book another read), and the preference avoids most of these cases.
``all_hit_mix`` and ``all_hit_mix_din_loop`` measure 3,500 lookups in 4,000
cycles (0.875) on both builds, the same in the simulator and in Verilator, and
so does every window of ``all_hit_random_windows`` and
``all_hit_random_full_queue`` on randomly chosen lines. A hold on the domain
and the chunk offset of the previous pass was also built and measured in the simulator and gave the same lookup rate. It was not
kept, because another domain's issue times would then depend on whether a
domain's consecutive passes share a chunk offset (design review, row H1).

Room bookings
-------------

A pass that can place a line over a dirty victim books one write-queue entry
and one write-back buffer entry at issue (``books_room`` in ``rl_pkg``): a fill,
a WRITEBACK's pass and the snoop-data pass of RD_SHARED. These are the only
passes that read a victim, and the only ones that push into the write queue.
The arbiter issues such a pass only while ``room`` is high, so the decode
never turns a pass back for want of a buffer in the LLC. Waiting for room
delays the issue and never changes the outcome of the pass. Reads and other
passes do not look at ``room``.

The pipeline counts the claims on each buffer from its stage registers. One
cycle ahead it compares each buffer's free entries with the claims that will
still stand in the next cycle and registers two flags, one for the case that
the pass then entering P1 has booked room and one for the case that it has
not. A flag is set when at least one entry is left for a new pass, or two
when the pass at P1 has booked as well. ``room`` selects between the flags
with the booking bit of the P1 stage register, so no signal from the arbiter
enters the compare.

.. list-table::
   :header-rows: 1

   * - Buffer
     - Claims
     - Taken from the free entries in the compare
     - Other takers
   * - write queue (``rl_data_array``)
     - booked passes at P1 to P5
     - this cycle's push, a corrected write-back of a read at P7, and the
       bookings at P1 to P4
     - a corrected write-back is queued only when free entries, less the
       push at P5 and the bookings at P1 to P4, are 2 or more
   * - write-back buffer (``rl_mem_if``)
     - booked passes at P1 to P4 and victims at P5 to P7
     - the entry that the victim at P7 or another writer may take in this
       cycle, the bookings at P1 to P4 and the victims at P5 and P6
     - home, back-invalidation and eviction writes take a general entry only
       while more than ``WbVictimReserve`` (7, one for each stage from P1 to
       P7) are free

Free entries never fall below the claims, so a booked pass finds its
write-queue entry at P5 and its buffer entry at P7. Assertions in the tag
pipeline check it. Room comes back without any pass. The write queue drains its oldest entry in
every P5 without a data access, and the age-limit bubble makes such a P5 when
every slot is busy. Once an entry has waited ``WqAgeLimit`` (32) cycles, the
data array asks for a bubble, at most once in 7 cycles, and ``op_ready`` is
low in the next cycle. A bubble that falls on the migration slot can meet a
window's data access, and the next one then falls outside it. A pass that
takes the last entry therefore sees room again within 52 cycles of its issue:
6 to its push at P5, 32 of age, 1 for a lost bubble, 6 of holdoff, the
bubble, 5 to its P5 and 1 for the room flag. The write-back buffer drains to
memory.

Trackers
--------

Each of the trackers carries one core request from allocation to retirement
through the phases below. A tracker holds its line address from allocation, so
the request queue keeps later requests to the line waiting behind it.

.. list-table:: Tracker phases
   :header-rows: 1

   * - Phase
     - The tracker
   * - ``PhaseIdle``
     - is free
   * - ``PhaseCheck``, ``PhaseBinvWait``
     - asks the back-invalidation buffer for an entry of its line, and waits
       for that entry to be freed if there is one
   * - ``PhaseIssue``, ``PhasePass``
     - asks the issue arbiter for a pass (a pass that books room waits for
       ``room``), then waits for its result at P5
   * - ``PhaseSleep``
     - sleeps after a turned-back pass, for ``ResClosed`` until the block
       reopens (``commit``, raised by a migration's commit or open and by the
       end of an owner write), and for ``ResNoWay`` and ``ResNoBuffer`` (a
       filter way or back-invalidation entry) until one is freed
   * - ``PhaseSnoop``
     - sends its snoops, one every other cycle at most, and collects the
       answers and any dirty line
   * - ``PhaseMemory``
     - reads the line from memory into its line buffer
   * - ``PhasePull``
     - waits for the two pulled data beats of a WRITEBACK
   * - ``PhaseOutput``
     - sends its line buffer to the requester or to the write-back buffer
   * - ``PhaseComplete``
     - offers WB_PULL, GRANT, WB_DONE or ERROR to the completion channel
   * - ``PhaseSent``
     - waits until the completion has left on the link (``cmp_sent`` with
       its ``home_id``), because it can wait for a credit in the mesh port's
       link queue
   * - ``PhaseAck``
     - waits for COMP_ACK
   * - ``PhaseRetire``
     - waits for its queued data write, then retires

Every request starts in ``PhaseCheck``. A read or upgrade then issues its
first pass. A WRITEBACK sends WB_PULL (``PhaseComplete``), waits for both
beats (``PhasePull``) and then issues its one pass. That pass reads the data
from the tracker's line buffer at P4 and, for the owner, writes the tag, the
filter entry and the data at P5. A first pass turned back goes back to
``PhaseCheck``, because a migration may have displaced the line's filter
entry while it slept. A write-back keeps its pulled line across the
turn-back and is not pulled again.

A migration push (``mig_push`` into ``rl_binv_buf``, from a window or the
FLUSH_DOMAIN sweep) can name the line of a tracker that has passed its check
and not yet issued its first pass. The tracker then sets its ``recheck`` flag,
which its pass carries as ``pipe_op_t.recheck``. The decode turns that pass
back with ``ResRecheck``, and the tracker goes straight to ``PhaseCheck``,
where it finds the entry and waits behind it in ``PhaseBinvWait`` with its
line free, so the entry sends its BACK_INV snoops first. The flag is armed in
the phases between a passed check and the first issue (``PhaseIssue``, and
for a write-back ``PhaseComplete``, ``PhaseSent`` and ``PhasePull`` of its
WB_PULL) while the tracker is not settled. A push in the grant cycle does
not set it, so the flag of a pass in flight is the one that the pass carries.
It stays set until that pass's result and is cleared in every other phase. A
flagged pass in flight does not hold its line, because it is turned back with
no action and an entry pushed two or more cycles before its grant may already
be sending. The home registers the push, and each tracker compares the registered
line with its own into the flag flop, which drives the pass bit directly. The
issue arbiter's request and grant terms do not change.

If the check is answered in cycle *c* and the first pass is granted in cycle
*g*, the pass is flagged for a push in cycles *c* + 1 to *g* - 2. A push in
cycle *c* is counted by the check itself. A push in cycle *g* - 1 or later
cannot send a BACK_INV before cycle *g* + 1, when the pass is in flight and
the tracker holds its line, and the pass looks up the filter before the push's
window commits or its sweep clears the way. In simulation ``rl_llc_top``
queries the buffer's entries again at each issue and fails a first pass that
is not turned back although an entry of its line was busy in the cycle
before its issue.

A tracker holds its line for back-invalidations (``holds_line_o``) while a
pass is in flight (``PhasePass``) and from the first pass that leaves P5
without being turned back until it retires. The hold of a pass in flight
keeps an entry that a flush makes behind the pass from snooping before the
pass's grant or ERROR. A first pass that is turned back releases the line
again at its result. A write-back's tracker reaches the settled point only
with its one pass, after which it waits for nothing but its
completion and its queued write, so a back-invalidation entry never waits on a
write-back that waits on the entry. The filter never picks as its victim an
entry whose line has an active tracker, and the lookup is turned back with
``ResNoWay`` instead. A write-back pass therefore never meets a filter
victim push of its own line. The home gives the pipeline every
tracker's ``tracker_active`` bit and line (``tracker_addr``).

A read or upgrade keeps holding its line until it retires, also while a later
pass sleeps for a filter way (``ResNoWay``) or a free shared entry
(``ResNoBuffer``). Its later passes replay to ``PhaseIssue`` and do not check
the buffer, because no entry of the line can have sent a BACK_INV while the
tracker holds it. The sleep cannot wait on an entry that waits for the
tracker:

* The victim rule above keeps every shared entry away from a line with a
  holding tracker. A shared entry needs only core answers, at most one
  ``PopBinvData`` pass and one memory write, so one frees and
  ``binv_freed`` wakes the tracker.
* A way sleep needs a filter miss. The refused victims' lines have active
  trackers that finish on their own, and each retirement raises
  ``space_freed``.
* A later pass that misses at a filter-marked offset finishes without an
  entry instead of sleeping (``PopSnoopData`` and ``PopSfUpdate``, as a read's
  first pass does). Every owned way can hold an uncorrectable entry that only
  a command invalidates, and the command start waits for ``reserve_free``,
  which a reserve entry of the tracker's line would hold low.
* Only the reserve entries that a migration window displaced can wait for a
  holding tracker. They delay the next command, never the tracker.

The buffer also keeps two entries of one line apart. A push whose line
already has a busy entry is marked ``behind_q``, and while it is served it
yields whenever another busy entry of the line is not marked. The mark is
cleared at the entry's first BACK_INV, so the next entry of the line waits for
it in turn. The older entry never waits for a tracker that sleeps for room,
so the wait ends. The compare runs on the served entry's line beside the
tracker query and stays off the filter's P4 victim pick.

At P4 the filter compares every way of its lookup row with the line of every
active tracker. A line has one tracker at most. The lookup row already holds
every write that the lookup needs (the writes of the passes two and three
ahead through the P3 bypass, and a migration row write at P5, taken at P3), so
the compare starts from registers and runs beside the victim pick, which only
selects the busy bit of its way. An entry that the pass two cycles ahead
removed is invalid in that row and is never busy. In simulation an assertion
checks every lookup's busy ways against a full compare of the fully forwarded
P4 row with every active tracker.

.. list-table:: Pass kinds (``pipe_kind_e``) issued by a tracker
   :header-rows: 1

   * - Kind
     - Books data
     - Books room
     - Data source
     - Writes at P5
   * - ``PopRead``, ``PopUpgrade``
     - yes
     - no
     - none
     - filter entry, PLRU, data read for a hit
   * - ``PopWriteback``
     - no
     - yes
     - line buffer (pulled)
     - tag, filter entry, PLRU and data for the owner, nothing when stale
   * - ``PopSnoopData``
     - no
     - for RD_SHARED
     - line buffer (snooped)
     - filter entry, and tag and data for RD_SHARED
   * - ``PopFill``
     - no
     - yes
     - line buffer (memory)
     - tag and data of the allocated way
   * - ``PopSfUpdate``
     - no
     - no
     - none
     - filter entry left over by a read hit

A hit of RD_SHARED, RD_UNIQUE or WRITEBACK therefore takes one pass. The data
array has one port, so a pass makes at most one data RAM access at P5. A
write-back hit and a write-back that allocates over a clean or invalid way
write the data RAM directly. A write-back that allocates over a dirty victim
reads the victim at P5 and puts its own line in the write queue. It booked
both entries at issue.

The outcome of the write-back pass is one of these:

.. list-table:: Write-back pass results
   :header-rows: 1

   * - Status
     - Case
     - Tracker next
   * - ``ResDone``
     - owner, line written into the LLC
     - WB_DONE, retire once any queued write is done
   * - ``ResMiss``
     - owner, LLC miss while the domain is closing or at an LLC-marked offset
     - line to the write-back buffer, then WB_DONE
   * - ``ResStale``
     - requester not the exclusive owner
     - WB_DONE, line dropped
   * - ``ResClosed``
     - block closed
     - sleep until the block reopens, then ``PhaseCheck`` and the same pass
       again, not counted as an access
   * - ``ResRecheck``
     - a migration entry of the line was made after the check
     - ``PhaseCheck`` at once, the wait behind the entry and the same pass
       again, not counted as an access
   * - an error status
     - partitioning error, or a filter miss at a filter-marked offset
     - ERROR, line dropped

Allocation and reservations
---------------------------

The request queue picks one request a cycle and loads it into a tracker in the
same cycle. The tracker is the lowest idle one, found a cycle ahead from
registers (``alloc_index``). The home searches the idle trackers both with and
without the tracker that the pick may take, and the pick only selects which
result is registered for the next cycle. The picked request and its domain are
read through one-hot selects of the queue entries.

``rl_home_resv`` holds each domain's count of trackers and reservation in use,
the free count and the unused total (the sum over the domains of the
reservation in use less the count, where positive). The counts take an
allocation a cycle after the pick and a retirement a cycle after its grant. The
rule is kept in registers for the domains and for the margin of free trackers
over the unused total:

.. list-table::
   :header-rows: 1

   * - Register
     - Meaning
   * - ``under[d]``
     - the count of domain d is below its reservation
   * - ``under_one[d]``
     - the count of domain d plus one is below its reservation
   * - ``margin_one``, ``margin_two``
     - the free count exceeds the unused total by at least one, by at least
       two
   * - ``alloc_here_q[d]``
     - the last pick was of domain d, and is not yet counted

Each queue entry selects ``under``, ``under_one`` and ``alloc_here_q`` of its
domain from these registers. The last pick lowers the margin by one if it took
a tracker beyond its domain's reservation (``alloc_pool``), so the pool is open
when ``margin_two`` is set after such a pick and ``margin_one`` otherwise. An
entry may be picked if its domain is under its reservation (``under_one`` when
the last pick was its own) or the pool is open. Only this last choice follows
the pool use, which leaves the domain selects off the path from the last pick.

A reservation change is handled one domain at a time. Every cycle the unit
compares each register with the reservation in use and takes the lowest domain
with a decrease, or failing that the lowest with an increase. The change is
held for one cycle while its effect on the unused total is registered for the
domain's count less one, the same count and one more, and in the next cycle it
is applied or dropped. It is dropped if its register has been written again,
and an increase is also dropped while a register is below its reservation in
use or unless the registered free count covers the unused total and the
increase's growth of it. The growth is taken at one tracker less when the domain
retires one in that cycle, and one more tracker is asked for after a pick from
the pool, so the check never lets the free count fall below the unused total.
The compares are made from registers, side by side, and then selected. A
dropped change is found again by the next compare. While any register is above
its reservation in use, the pool is closed. Assertions check that the registered
terms match the counts, that the unused total equals the sum over the domains,
that the free count never falls below the unused total, and that the
reservations in use add up to at most the tracker count while the registers
do. The queue checks that each entry's rule equals the rule of its domain.

Migration slot
--------------

In every count 7 the pipeline samples ``mig_op`` from the migration engine.
Kinds (``mig_kind_e``):

.. list-table::
   :header-rows: 1

   * - Kind
     - Effect
   * - ``MigClose`` / ``MigOpen``
     - close or open ``block_a`` and ``block_b`` at P1; a lookup that reads a
       closed block gets ``llc_closed`` or ``sf_closed``
   * - ``MigRowRead``
     - read the row ``set`` of the array ``sf``; the corrected row
       (``mig_row_t``) comes back at P4 with ``mig_row_valid``
   * - ``MigMoveRead``
     - LLC only: read the line at (``set``, ``way``) through the corrector and
       invalidate its tag; takes and cancels a queued write of that way; the
       line (``mig_line_t``) comes back at P7
   * - ``MigMoveWrite``
     - LLC only: write ``entry`` and the line on ``mig_line`` (sampled at P5)
       to (``set``, ``way``)
   * - ``MigRowWrite``
     - filter: write ``mig_wrow[w]`` (a ``mig_row_t`` sampled at P5, like
       ``mig_line``) into each way ``w`` of ``way_mask`` of ``set``; LLC:
       invalidate the ways of ``way_mask``
   * - ``MigCommit``
     - at P1, at once: the map entry (if ``map_write``), the owners of
       ``block_a`` and ``block_b``, occupancy clears, and open both blocks
   * - ``MigOwnerWrite``
     - write ``owner_a`` to ``block_a`` if its occupancy bit is clear,
       otherwise refuse (``tbl_rsp.error``); reopen ``block_a`` either way
   * - ``MigDomainClose``
     - mark ``domain`` closing: its reads get ``domain_closed``
   * - ``MigDomainClear``
     - clear the domain's CAM entry, closing mark and uncorrectable marks

A register-port table access (``tbl``) may ride in the same slot as any
window operation, because the window touches the tables only at commit. It
carries its own valid bit, so a slot may hold a table access alone while
``mig_op.valid`` is low. Its response ``tbl_rsp`` comes back at P3.

Other unit boundaries
---------------------

.. list-table::
   :header-rows: 1

   * - From
     - To
     - Signals
   * - mesh port
     - home
     - ``req_valid``, ``req`` (``mesh_req_t``), ``req_free`` (credit return)
   * - home, binv buffer
     - mesh port
     - ``snp_valid``/``snp_ready``/``snp`` each (``mesh_snp_t``)
   * - home
     - mesh port
     - ``cmp_valid``/``cmp_ready``/``cmp`` (``mesh_cmp_out_t``)
   * - mesh port
     - home
     - ``cmp_sent``, ``cmp_sent_id`` (the completion link's valid and
       ``home_id``, from its output flops)
   * - mesh port
     - home, binv buffer
     - ``rsp_valid``/``rsp_ready``/``rsp`` (``mesh_cmp_in_t``), split on
       ``home_id`` bit 7; ``din_valid``/``din`` (``mesh_dat_in_t``), no
       backpressure because the buffer was reserved before the home asked
   * - home
     - mesh port
     - ``book`` (at issue), ``can_book`` (two unreserved data credits, four
       and a safe gap while a forwarded line waits);
       ``fwd_valid``/``fwd_ready``/``fwd`` (``dout_line_t``)
   * - tag pipeline
     - mesh port
     - ``unbook`` (P4), ``dout_valid``/``dout`` (P8, ``dout_line_t``)
   * - home
     - mem_if
     - ``rd_req_valid``/``rd_req_ready``/``rd_req`` (``mem_rd_req_t``);
       ``rd_beat_valid``/``rd_beat`` (``mem_rd_beat_t``, no backpressure)
   * - tag pipeline
     - mem_if
     - ``vwb_valid``/``vwb`` (P7 dirty victim, ``mem_wr_req_t``, always taken
       because the pass booked its entry at issue)
   * - mem_if
     - tag pipeline
     - ``wbb_free`` (free general entries, for ``room``)
   * - tag pipeline
     - home
     - ``room`` (registered, a pass that books room may issue)
   * - home, binv buffer, migrate
     - mem_if
     - ``wr_valid``/``wr_ready``/``wr`` (``mem_wr_req_t``) each; the
       eviction buffer's drain is the migrate port
   * - mem_if
     - migrate
     - ``evb_query_addr``, ``evb_query_hit`` (a read waits behind a line
       still in the eviction buffer)
   * - tag pipeline
     - binv buffer
     - ``binv_push_valid``/``binv_push`` (``binv_push_t``, P5),
       ``binv_avail`` (a shared entry is free, counting pushes in flight)
   * - migrate
     - binv buffer
     - ``mig_push_valid``/``mig_push`` (displaced filter entries, reserve),
       ``reserve_free`` (every reserve entry free)
   * - binv buffer
     - home
     - ``binv_op_valid``/``binv_op_ready``/``binv_op`` (dirty-data pass,
       issued through the home's arbiter); ``binv_query_addr``,
       ``binv_query_hit`` (per-address order), ``binv_freed`` (wake)
   * - regs
     - migrate
     - ``cmd_valid``/``cmd_ready``/``cmd`` (``mig_cmd_t``), ``cmd_done``,
       ``cmd_status``; ``tbl_req``/``tbl_ready``/``tbl_rsp``
   * - xlate
     - migrate
     - ``owner_query_chunk``, ``owner_query_sf`` to ``owner_query_row``
       (the four ``owner_entry_t`` of the chunk); ``cam_entries``
   * - home
     - migrate
     - ``tracker_active``, ``tracker_domain`` and ``tracker_retire`` (a
       bit or a domain a tracker, for the flush's snapshot of its domain's
       trackers), ``domain_busy`` (a bit a domain with an active tracker,
       checked against the snapshot by an assertion); ``commit`` from the
       pipeline wakes closed passes
   * - regs
     - home
     - ``reservation`` (a count a domain)
   * - tag pipeline
     - profile
     - ``prof_event`` (``prof_event_t``, P5)
   * - regs
     - profile
     - ``prof_enable``, ``prof_interval``, ``snap_rd_*``; ``interval_end``
   * - every unit
     - regs
     - ``err_event_t`` each

Settled decisions
-----------------

These decisions change the architecture, and the interface specification
states their visible effect.

#. A migration closes its two blocks at once, with no drain. The hold time is
   one constant: the close slot, the window schedule in the migration slot
   and the commit slot. The spacing of the frame is the pipeline flush,
   because every operation that read the old tables before the close slot
   has passed P5 before the first window row read reaches P2. Any pass that
   looks up a closed block is turned back to its tracker and replayed after
   the commit (the tracker sleeps on ``commit``). A miss reserves no LLC way,
   the line is allocated only by the fill pass. A fill has sent its data to
   the requester before its pass. When its block is closed, the fill, like
   write-back and back-invalidation data, waits in its tracker or entry until
   the commit.
   The window's source read takes any queued write of that way and cancels
   it. Trackers never keep a way number across passes.
#. A tracker does not protect an LLC way once it has read the line's data and
   has no queued write to it. The LLC victim pick has no busy-way mask, and a
   victim with a queued write is read through the write queue. A later
   filter-only pass accepts an LLC miss.
#. An owner write from the register port is two-phase: ``MigClose`` of the
   block, then at least one frame later ``MigOwnerWrite``, which checks the
   occupancy bit and writes or refuses. The occupancy bit is set by the tag
   write of the allocating pass at P5.
#. The uncorrectable mark is kept per array, domain and chunk offset. Any
   lookup or window row read that finds an uncorrectable entry in a way owned
   by the domain sets it. While it is set, the domain's misses at that offset
   in that array complete with an error. Only FLUSH_DOMAIN clears it. The bad
   way is invalidated when its block is released by an owner change.
#. Each unit sweeps its own RAMs after reset, in parallel.

Window constants
----------------

The window constant is the length of the worst case, and every window is
padded to it. The engine owns one pipeline slot in eight (count 7), and each
window operation takes one whole slot, so the constant is eight cycles times
the number of slots that the worst case needs. You can derive it in four
steps.

#. Find the worst case of one chunk offset. For the LLC it is a source block
   whose four ways all hold lines of the migrated chunk while the destination
   row must also be read to find its free ways (destination full, or full of
   dirty lines). The plan of the offset needs both rows, so the offset starts
   with two row reads (source, then destination). Each line then needs two
   accesses to the single-ported data array, a move read through the
   corrector that also invalidates the source tag, and a write of the line and
   its tag at the destination. A slot makes at most one data access at P5, so
   each way needs two slots. That is 2 + 2 x 4 = 10 slots an offset.
#. For the filter the entries carry no data. The worst offset needs the same
   two row reads, then one masked row write that places every moved entry in
   the destination and one that clears the moved and displaced entries in the
   source. Displaced entries go to the reserved back-invalidation entries,
   which need no slot. That is 4 slots an offset.
#. Multiply by the 16 chunk offsets of a block and add the close slot and the
   commit slot. The LLC window has 16 x 10 + 2 = 162 slots and the filter
   window 16 x 4 + 2 = 66 slots.
#. Convert slots to cycles. The close is made in a migration slot and the hold
   ends in the cycle after the first migration slot that follows the commit
   slot, so the hold spans whole frames, one for each slot, and needs no
   further alignment term. The LLC hold is 162 x 8 = 1,296 cycles and the
   filter hold 66 x 8 = 528 cycles.

A window that has less work (empty, clean or partly filled blocks) runs the
same schedule and leaves the unused slots empty, so its hold equals the
constant. Other domains' traffic uses only slots 0 to 6, and the buffers that
the window fills are reserved before the close, so no input can lengthen it.

The window unit sends the row of the filter's masked row write
(``mig_wrow``) from a register that is loaded in the cycle before the row is
sampled at P5. The register holds the same row, because neither the rows nor
the plan change between the last row read of an offset and the next
migration slot.

.. list-table::
   :header-rows: 1

   * - Build
     - Block (sets x ways)
     - LLC slots
     - LLC hold (cycles)
     - Filter slots
     - Filter hold (cycles)
   * - large
     - 16 x 4
     - 16 x (2 + 2 x 4) + 2 = 162
     - 1,296
     - 16 x 4 + 2 = 66
     - 528
   * - small
     - 16 x 4
     - 16 x (2 + 2 x 4) + 2 = 162
     - 1,296
     - 16 x 4 + 2 = 66
     - 528
   * - proof
     - 2 x 2
     - 2 x (2 + 2 x 2) + 2 = 14
     - 112
     - 2 x 4 + 2 = 10
     - 80

The small build has the same block shape as the large one, so its constants
are the same. The constants are ``llc_window_cycles`` and ``sf_window_cycles``
in ``rl_pkg``, and ``window_hold`` (``make test``) measures them on both builds.
