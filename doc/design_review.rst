Design review
=============

The architecture was reviewed before any design work by working concrete
cases through it, step by step, and by recomputing its budgets. Each row below
is a case that broke the architecture, how bad it was, the fix (or why there is none)
and the test or run that covers it. Rows 10 to 13 came from a second pass over
the amended architecture, and their fixes are the settled decisions of the
microarchitecture description. Rows 14 to 19 came from a review of the
change that makes FLUSH_DOMAIN wait only for the trackers that its domain
held at the close, rows F1 to F10 from the change that keeps fills
whatever other domains do, rows T1 to T3 from a review of the timing
fixes after their RTL was written, rows T4 to T6 from the change of the
allocation path, rows H1 to H6 from a review of the issue hold that takes
the tag pipeline's P5-to-P4 forward off the lookup, made before its RTL was
written, rows A0 to A8 from the change of the issue arbiter to one
round-robin pointer for each kind of pass, rows G1 to G5 from a review of
the data-out gap for forwarded fills, made before its RTL was committed, and
rows R1 to R8 from the change to an issue arbiter with ages and a wait bound,
reviewed before its RTL was written. The interface specification states the
visible result of every fix.

Top-level tests are named as they are given to the testbench (``+TEST=``) and
are listed in ``dv/tests/tests.txt``. A test marked "not yet written" is
planned under that name. This table records which test covers each case, not
whether it passes. The regression report gives that.

Findings
--------

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 30 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - A domain owns columns 0 and 1 of chunk S, and a dirty line X of logical
       chunk L sits in column 1. A MIGRATE of L from column 0 to a block of
       another chunk sweeps only column 0 and commits L to the new chunk. X
       can no longer be reached, a read of X returns stale memory data, and X
       later overwrites newer data when it is evicted. Filter entries with
       live sharers are lost the same way.
     - data loss, coherence
     - A MIGRATE to another chunk is rejected (``CmdErrColumns``) unless the
       source block is the domain's only column of the source chunk. Columns
       are first gathered by MIGRATE commands inside the chunk. A live slot's
       map changes only at a commit, because register-port map writes need
       the slot's CAM entry to be invalid.
     - ``mig_columns_rule`` (the rejected command changes nothing, and after
       gathering every line stays readable), passes. Formal conservation
       proof of the LLC window (``moves.sby``), bounded to 45 steps.
   * - 2
     - Domain B's filter misses keep the shared back-invalidation entries
       busy, or B's earlier migration left 64 dirty lines draining. A's
       migration then closes its blocks and waits on these buffers, so A's
       hold time is set by B, or the window never ends, or A's displaced
       entries find no free entry inside the window.
     - deadlock, isolation break, target missed
     - A command waits with its blocks open until the eviction buffer is
       empty and every reserved back-invalidation entry is free. Normal filter
       victims never use the reserve.
     - ``mig_window_saturated`` (every other domain saturates filter misses
       and read hits while an earlier migration's dirty lines drain, for
       empty, clean, dirty and destination-full blocks of both arrays, and
       each hold time equals the constant derived from the slot schedule),
       passes
   * - 3
     - During the drain as first planned, a back-invalidation data pass or
       a tracker's later pass into a closed source block is turned back, and
       the drain waits for exactly those passes.
     - deadlock
     - The drain was removed (row 10). Every pass that meets a closed block
       returns to its tracker and is issued again after the commit, and the
       window waits for none of them.
     - ``mig_inflight_passes`` (a migration starts while a dirty
       back-invalidation and a snoop that finds no copy are in flight on the
       source chunk, and both are answered inside the window), passes.
       Protocol model (``make model``).
   * - 4
     - Read hits issued in adjacent cycles both need the data-out link in the
       same cycle (beat 1 of the first and beat 0 of the second). One beat is
       late, which breaks the constant latency, and whether A's beat is late
       depends on B's hit.
     - target missed, timing channel
     - The arbiter books both link cycles and two data-out credits at issue,
       never issues two operations that may return data in adjacent cycles,
       and frees the booking at P4 when no data is returned. Forwarded data
       uses only free pairs of cycles.
     - ``link_booking`` (read hits of some domains among misses and forwarded
       fills of others, with the latency checked on every hit). Tag pipeline
       unit testbench (latency of a hit).
   * - 5
     - An equal mix of all four request kinds needs snoop answers and
       COMP_ACKs at 0.875 to 1.09 flits a cycle on the completion-in link,
       which carries one.
     - target missed
     - The all-hit mix is reads of lines that no other core holds and
       write-backs of modified lines, in equal shares. Every link then stays
       at or below 0.875 flits a cycle.
     - ``all_hit_mix`` (throughput, with the read-only hit figure reported
       beside it)
   * - 6
     - A's read hit needs a back-invalidation entry for its filter victim
       while B keeps every shared entry busy. The hit is retried, and its
       latency is set by B.
     - target missed, timing channel
     - A read hit returns its data at P9 regardless. Its tracker keeps the
       line and makes the filter update in a later pass.
     - ``hit_binv_full``
   * - 7
     - A domain is descheduled and its slot reused while a core still holds a
       modified line of it. A filter MIGRATE back-invalidates the line and
       its dirty data has no map to go through, or the core's WRITEBACK is
       refused. The only current copy is lost.
     - data loss
     - A filter MIGRATE and FLUSH_DOMAIN need the domain to be resident. A
       WRITEBACK from a domain that is not resident gets ERROR and is logged,
       and the specification states the rule that software writes back a
       domain's private caches before it releases the slot.
     - ``err_no_slot`` (WRITEBACK from a domain with no slot).
       ``cmd_nonresident_reject`` (filter MIGRATE and FLUSH_DOMAIN rejected
       and nothing changed, WRITEBACK refused and logged), passes.
   * - 8
     - During FLUSH_DOMAIN, a late write-back or fill of the domain is placed
       in a block that was already swept. The line never reaches memory, the
       block is freed while it holds a line, and the next owner can hit it.
     - data loss, isolation break
     - The flush first closes the domain to allocation (reads get ERROR,
       write-backs update in place or go to memory), waits for the trackers
       that the domain held when the close settled, back-invalidates its
       filter entries, sweeps its LLC blocks, and only then frees the blocks
       and clears the CAM entry. Waiting for the domain to hold no tracker at
       all hung, because its own refused reads kept taking trackers.
     - ``flush_under_traffic`` and ``flush_request_storm`` (the domain's
       cores keep reading and writing back during the flush, at 30 and 100
       percent, and the flush time is checked against the specification's
       bound), pass. The bound's allowance for work in flight at the close is
       derived from the testbench models in the test plan.
   * - 9
     - A double-bit error in the filter entry of a modified line makes the
       entry look invalid. Another core gets stale data with grant E, and the
       owner's later write-back is discarded. A dirty tag lost the same way
       cannot be logged by address.
     - silent data loss
     - The bad way never hits and is never a victim, its set and way are
       logged and the interrupt is raised, and the domain's misses at that
       offset complete with ERROR until the domain is flushed (kept per
       domain and offset, row 13). Poisoned data stays poisoned through
       moves and is logged when it is written to memory.
     - ``ecc_sf_uncorrectable`` (the next reader gets ERROR, not stale data,
       and the owner's WRITEBACK is refused and logged) passes.
       ``ecc_mark_migration`` (see row 13) covers the lost dirty tag.
       ``ecc_data_migrated`` (a corrected and a poisoned word inside a
       migrated line) passes. ``ecc_corrected_reads`` and ``ecc_data_poison`` cover the
       corrected reads, the poisoned read and the write of a poisoned line to
       memory, and pass. Tag pipeline unit testbench (single and double tag
       errors).
   * - 10
     - The drain before a window lasts as long as the domain's own operations
       on the two blocks, and these can wait on resources that other domains
       load. A read miss of A, for example, waits for memory behind B's
       saturating traffic, so A's hold time varies with B.
     - timing channel, target missed
     - The window closes its blocks with no drain, and the hold time is one
       constant for each array and build, derived from the slot schedule.
       Passes that meet a closed block are issued again after the commit.
     - ``window_hold`` (hold time on the observation port for empty, clean,
       dirty and destination-full blocks and under another domain's
       saturating traffic), passes. ``window_hold_inflight`` (a read miss of
       the migrating domain in flight while another domain streams misses)
       passes. Formal constant-window proof (``window.sby``), proved
       unbounded.
   * - 11
     - Reads wait for filter ways and write-backs wait for LLC ways. When the
       LLC ways of a set all hold lines with active read trackers and the
       filter ways all hold lines with active write-back trackers, neither
       kind can progress.
     - deadlock
     - A tracker stops protecting an LLC way once it has read the line and
       has no queued write to it. The busy-way mask holds only queued writes
       and allocations still in the pipeline, so a write-back always finds an
       LLC way. A later filter-only pass accepts an LLC miss. The mask was
       later removed altogether (row F7).
     - ``way_deadlock`` (one set's LLC and filter ways filled with lines
       under active trackers of both kinds, and every request completes),
       passes. Pipeline protocol model (``make model``).
   * - 12
     - An owner write checks that the block is empty while an older miss of
       the block's owner is still being allocated in the pipeline. The check
       passes, the owner changes, and a dirty line of one domain then sits in
       another domain's block.
     - isolation break
     - The owner write has two phases. It first closes the block, and at
       least one frame later it checks the occupancy bit and writes the
       owner or refuses with PSLVERR. The occupancy bit is set by the tag
       write of the allocating pass.
     - ``owner_write_race`` (owner writes placed in every cycle around a
       fill into the block: each is refused or leaves the block empty),
       passes. Formal ownership proof (``own.sby``), which starts from any
       state that meets its invariants, an owner write between its two slots
       included, is bounded to 15 steps and proved unbounded by its
       induction task.
   * - 13
     - A migration moves the lines of a block that holds an uncorrectable tag,
       and the mark kept in that way is lost with the way. A later read of the
       line misses and returns stale memory data with no error.
     - silent data loss
     - The uncorrectable mark is kept per array, domain and chunk offset, not
       in the way. It is set by any lookup or window row read that finds the
       bad entry, survives migrations, and is cleared only by FLUSH_DOMAIN.
       The bad way is invalidated when its block changes owner.
     - ``ecc_mark_migration`` (a double-bit error in a dirty line's tag, a
       migration of its chunk, and reads at that offset complete with ERROR
       until the flush), passes
   * - 14
     - Requests that the domain sends after the close compete with the noted
       trackers for issue slots, the completion link and the write-back
       buffer, so the flush time could grow with them.
     - bound missed
     - None in the design. These resources are granted round-robin among the
       trackers, so each grant that a noted tracker needs waits behind at
       most one grant of each other tracker. The specification states the
       policy and the bound.
     - ``flush_request_storm``, with the allowance for the waits derived
       from the models' latencies in the test plan.
   * - 15
     - A noted read hit whose filter update was deferred waits for a shared
       back-invalidation entry, and another domain's filter victims can keep
       all 16 busy, so the flush waits on that domain.
     - timing isolation, possible stall
     - Not fixed. The proposed fix lets the closing domain's deferred update
       take a migration-reserve entry, which is free during the wait. The
       specification states that the update is made before the tracker
       retires.
     - ``flush_deferred_filter_update`` (the other domain holds its BACK_INV
       answers for 2,000 cycles after the flush starts and then competes for
       the entries). The flush waits for the hold, which the test adds to
       the bound.
   * - 16
     - A noted tracker that retires and is given to a new request in the next
       cycle could keep its bit set if the bit were cleared only on an idle
       sample.
     - hang
     - The bit is cleared on the tracker's retirement grant as well as when
       the tracker is seen idle.
     - ``flush_request_storm``
   * - 17
     - The argument that later write-backs never allocate rests on the
       write-back flow, which the one-pass write-back changes.
     - data loss if the two changes land out of step
     - The flush relies on a closing domain's write-back never allocating and
       on a core answering BACK_INV from its write-back buffer until WB_DONE.
       Both hold in the one-pass flow.
     - ``flush_under_traffic`` on the merged design
   * - 18
     - The snapshot is taken two frames after the close slot, which the
       specification's wording by arrival did not match.
     - unclear specification
     - Step 2 of FLUSH_DOMAIN is worded by tracker, at the settled close.
     - none needed
   * - 19
     - A WRITEBACK that gets its tracker after the CAM clear is refused and
       logged as lost, although the flush's BACK_INV took its data.
     - false loss report
     - Stated in the FLUSH_DOMAIN section of the specification.
     - ``flush_wb_after_clear`` (the WRITEBACK waits for a tracker until
       after the CAM clear while the flush's BACK_INV takes its data, is
       refused and logged once with the domain and line, and the line reads
       back with the core's data). ``flush_under_traffic`` and
       ``flush_request_storm`` check that ``ErrWbNonResident`` counts every
       refused WRITEBACK, but their traffic refuses none.

Lesser points
-------------

These were also fixed before the RTL was written. Each is covered as shown.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Fix
     - Covered by
   * - A read of a line waits for the write response of any write of it, and
       writes of one line reach memory in order.
     - ``axi_same_line_order`` (memory model that reorders across IDs and
       delays write responses, a line written twice in a row and read right
       behind its last write), passes
   * - A write to a line cancels an older queued write of it, and a read of a
       line with a queued write takes the queued data.
     - tag pipeline unit testbench (write-queue forward and cancel)
   * - The busy-way mask includes ways allocated by operations still in the
       pipeline. The mask was later removed (rows F7 and F8), and the victim
       of such a way is read through the write queue.
     - tag pipeline unit testbench (same-set operations in adjacent slots)
   * - The profile counters use two banks with a lazy clear, so counting
       keeps up with one lookup a cycle.
     - ``prof_interval`` (fourteen intervals of 1,000 cycles. The domains
       run the all-hit mix for eight, at 875 lookups an interval, and reads
       with clean misses for three more. Every snapshot is read after each
       interval end, the sums are compared with the model, and a domain
       without lookups in an interval reads zero). ``prof_counts``
       counts a stream across two interval ends only one request at a time,
       and ``profile_model`` compares one interval with the model.
   * - The initialization sweep covers the profile counters.
     - ``reset_mid_traffic`` (both banks hold counts at the reset. After it
       the profile registers read their reset values, every domain's
       snapshot reads zero, and the first interval's counts equal the
       model's)
   * - The back-invalidation buffer has 16 shared entries and 64 reserved for
       migrations, enough for a filter block in which every entry is
       displaced.
     - ``mig_sf_full_displace`` (a full filter block of live entries
       displaced into a full destination, with races on the
       back-invalidations), passes
   * - The register port gets one table access a frame during a window, and
       an access to the migrating domain's tables waits for the commit.
     - ``regs_during_window``, passes
   * - Every command check is made before any block closes.
     - ``mig_columns_rule`` passes. ``cmd_nonresident_reject`` (see row 7)
   * - The window constant is eight cycles times the slots of the worst
       case. The close is made in a migration slot and the hold ends in the
       cycle after the first migration slot that follows the commit slot, so
       the hold spans whole frames and no alignment term is added.
     - ``window_hold``
   * - The specification states what each link does across a reset of the
       block.
     - ``reset_mid_traffic`` and ``reset_first_access`` (an access on each
       port in the first cycle it may be made after reset)
   * - The scope of the non-interference proof is stated, and port and
       resource contention is listed as a known limit.
     - two-copy non-interference proof of the victim pick (``repl_ni.sby``),
       proved unbounded, and of the tag pipeline with both arrays
       (``lookup_ni.sby``), bounded to 9 steps in ``make formal`` from any
       state that meets its invariant, which take in a first pass of A that
       hits, fills or evicts a valid line in either array and A's next pass.
       Its induction task is undecided (see Formal proofs). The limit is
       listed in the interface specification.
   * - The depth of P4 (bypass, compare, busy mask, victim pick) is close to
       the clock period.
     - ``make synth``: both builds meet 3.0 ns at the slow corner (see
       Synthesis).

One-pass write-back
-------------------

The write-back was changed to pull its data before its lookup, so that it
takes one pass instead of two. The change was reviewed in the same way before
its RTL was written, and these cases broke the first version of it.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 30 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - W1
     - The arbiter rule that gives a cycle that could book only to a booking
       pass serves reads in every such cycle. With reads and write-backs
       both waiting, every frame is R W R W R W R, so write-backs get 3 of 7
       slots and the equal mix runs at 6 lookups in 8 cycles.
     - target missed
     - The issue arbiter is work-conserving, and when a read and a
       write-back are both ready in a cycle that could book, the read goes
       first only if the last tracker pass was not a read. Frames
       R W R W R W R and W R W R W R W then alternate. Fills and other
       continuation passes still yield to reads, which keeps the miss rate.
       The turns were later dropped again (rows X1 and X3).
     - ``all_hit_mix`` (lookups a cycle over 500 frames in steady state,
       passes by kind), both builds. ``unit/home`` holds both backlogs
       over two frames and checks 14 passes in 16 cycles, 7 of each kind,
       in the order of the rule.
   * - W2
     - A pulled write-back is turned back by a filter window that displaces
       its line's entry. If its tracker counted as holding the line, the
       entry would wait for the tracker while the tracker waits for the
       entry, and the migration reserve would never be freed.
     - deadlock
     - A tracker has made its first pass only when a pass has left the
       pipeline without being turned back, and only then does an entry wait
       for it. A write-back reaches that point only with its one pass, after
       which it waits for nothing but its completion.
     - ``wb_pulled_binv`` (protocol model case 13, a BACK_INV that meets a
       pulled write-back), passes on both builds. ``wb_pulled_window``
       pulls the write-back before the window and holds its beats on the
       data-in link until the window has opened, so its pass meets the
       closed block, and passes on both builds.
       ``closed_pass_after_commit`` and ``window_hold_inflight`` rerun.
   * - W3
     - The write-back pass results had no row for a pass that meets a
       back-invalidation push of its own line at P5. Read as stale, the
       owner's data is lost (protocol model case 6).
     - data loss (on one reading)
     - The filter never picks as victim an entry whose line has an active
       tracker, and the lookup is turned back with ``ResNoWay`` instead, so
       the case cannot happen. The specification now states this rule.
     - ``first_pass_binv_push`` (four write-backs right behind a read that
       needs a filter victim among their lines)
   * - W4
     - The data-in link carries 0.875 beats a cycle at the target with only
       4 beat credits, which needs a credit loop of at most 4 cycles. The
       specification stated no loop for this link.
     - target missed (with a slower mesh stop)
     - The specification states the assumption: a data-in credit loop of at
       most 4 cycles, of which the block takes 2. The credit count is
       unchanged.
     - ``all_hit_mix`` with the testbench's mesh stop, which uses a credit in
       the cycle after it arrives. ``all_hit_mix_din_loop`` uses it 2 cycles
       after, the latest allowed, and ``all_hit_mix_din_loop_long`` 4 cycles
       after, as a characterization.
   * - W5
     - The message model pulled a write-back while a back-invalidation entry
       of its line was active, which the specification forbids. It also has
       no refused write-back.
     - undefined outcome
     - A write-back waits behind an active entry of its line before WB_PULL,
       as every request does, and the model does the same. A refused
       write-back stays out of the model because its data is lost by design,
       and the protocol model description says so.
     - ``make model``
   * - W6
     - A pulled write-back that waited behind a back-invalidation of its own
       line misses in the filter at a filter-marked offset. One section
       said WB_DONE, another ERROR.
     - undefined outcome
     - ERROR, logged as a possible loss. The block cannot tell this case
       from a filter entry lost to an uncorrectable error, in which the
       core's data may be the only current copy. Both sections say so.
     - ``ecc_sf_uncorrectable`` (a pulled write-back that misses at a
       filter-marked offset gets ERROR and a log entry), passes. The variant
       that first waited behind a back-invalidation is not tested on its own.
   * - W7
     - A pass turned back by an owner write was said to sleep on a commit,
       which an owner write does not make, so it would never wake.
     - deadlock (in the text)
     - The sleep ends when the block reopens, by a commit, an open or the end
       of an owner write. The RTL already wakes on all three.
     - ``owner_write_race``

Fills kept whatever other domains do
------------------------------------

A memory fill whose victim was dirty used to be dropped while the shared
write-back buffer or write queue was full, so another domain's traffic decided
whether a domain's next access hit. The change books buffer room at issue,
picks the LLC victim without the busy-way mask and keeps a fill whose block is
closed until the block reopens. It was reviewed before its RTL was written, and
rows F1 to F5 are the cases worked in the review. Rows F6 to F10 are cases found while
the change was designed and written.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 30 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - F1
     - A fill of domain A is in flight when A's own MIGRATE closes its
       block. If memory answers early, the fill is placed before the close
       and the window may displace it. If another domain's reads slow memory
       down, the fill meets the closed block, waits, and is placed after the
       commit over another of A's lines. A's lines after the window differ
       between the two runs.
     - isolation break
     - Not fixed. Whether a fill lands before the close is a matter of when
       it enters the pipeline, and both outcomes follow the domain's own
       rules. The interface specification lists it among the limits of
       isolation. Holding the fill still makes the line survive in the cases
       in which the fill meets the closed block.
     - ``fill_closed_block`` (the fill that meets the window is placed after
       the commit and the next read hits). ``window_own_fill_timing`` runs
       the case alone and with another domain's reads loading memory, checks
       each run and reports which outcome it took.
   * - F2
     - An RD_SHARED whose snoop returns dirty data finds, at its snoop-data
       pass, every owned way of the set uncorrectable (the errors came after
       its first pass). The pass had no victim and was turned back with
       ``ResNoWay`` for ever, and later requests to the line waited behind
       it.
     - deadlock
     - Snoop data of RD_SHARED that misses while the domain closes, at a
       marked offset or with no victim way goes to memory (``ResMiss``), as a
       write-back does. No LLC pass is turned back for want of a way any
       more, and an assertion in the decode checks that an allocation always
       has a victim way.
     - Tag pipeline unit testbench (snoop data with every owned way
       uncorrectable, status ``ResMiss`` and no tag write). Decode assertion
       in every run. ``ecc_snoop_data_marked`` injects the tag errors between
       the two passes at the top level.
   * - F3
     - A fill waits on an owner-write close that frees the domain's only
       column of the chunk, and its replay finds the chunk unowned and drops
       the line. The new text listed only a flush, an AXI error and
       uncorrectable ways as reasons to drop, and the per-address order text
       did not cover a fill that holds its line after COMP_ACK.
     - unclear specification
     - Fills and allocation lists a lost slot, map entry or column, and
       Per-address order counts a waiting fill as a write of the line.
     - none needed
   * - F4
     - The protocol models kept the busy-way mask and the P4 buffer checks,
       so ``make model`` would not have checked the change.
     - unchecked change
     - The pipeline model picks victims without the mask, reads a queued
       victim through the queue, books the write-queue entry at issue and
       holds a fill on a closed block. The message model places a held fill
       after the commit. Protocol model cases 7 and 12 now describe victim
       reads from the queue.
     - ``make model``, every run clean, with covers for a victim read from
       the queue, a fill asleep on a closed block and a pass that waits for
       its booking
   * - F5
     - The lookup-path harness lost the decode's write-queue check, so a copy
       could push into a full queue, and the proof text rested on the busy
       mask.
     - checker broken
     - The harness issues a pass that can place a line only with room in its
       copy, and A's only with room in both. The checker no longer stops at
       the first differing queue answer, and B now sends every kind of pass.
     - ``dv/unit/lookup_ni``, passes. ``lookup_ni.sby`` on the tag
       pipeline, with the write queue and the write-back buffer free in each
       copy, bounded to 9 steps (see Formal proofs).
   * - F6
     - A fill with a dirty victim is dropped while the write-back buffer or
       the write queue is full, and both are shared, so another domain
       decides whether the domain's next access hits.
     - isolation break
     - A fill, a WRITEBACK's pass and RD_SHARED snoop data book one entry of
       each at issue and issue only with room, so the decode never turns
       them back or drops them for want of a buffer.
     - ``noninterference_full_buffers`` (being written). ``wbb_full``, the
       buffer assertions in the tag pipeline and the home in every run. The
       pipeline protocol model's mutants without the booking and without the
       corrected write-back's margin (``make model``).
   * - F7
     - The victim pick skipped ways with a queued write, and whether the
       write has drained depends on which P5 cycles other domains leave free.
     - isolation break
     - The pick ignores the write queue. A victim with a queued write is
       read from the queue, and the pass's own write cancels the entry and
       completes it for its tracker.
     - Tag pipeline unit testbench (victims of busy ways). ``dv/unit/lookup_ni``
       with other domains' dirty victims. Pipeline model.
   * - F8
     - The pick also skipped ways allocated by the four older passes, so the
       victim depended on how many other domains' passes entered between
       two of the domain's passes.
     - isolation break
     - Removed with the busy mask. The tag row, the PLRU row and the LFSR
       step are bypassed for every older pass, so the pick does not depend on
       spacing.
     - As F7. ``corrected_writeback_victim``.
   * - F9
     - A write-back that waits for buffer room still counted as waiting in
       the arbiter's read-turn rule, so reads lost every cycle that could
       book until room came back.
     - target missed
     - Only a write-back that may issue holds the reads back.
     - ``all_hit_mix``
   * - F10
     - A pass that needs a valid filter victim is turned back while other
       domains hold all 16 shared back-invalidation entries, and the
       domain's younger passes to the same filter set can take their victims
       first. A corrected read's scrub write depends on queue room.
     - isolation break (filter victims), log difference (scrub)
     - Not fixed in this change. Booking a back-invalidation entry at issue
       would need one for every read. Both are listed among the limits of
       isolation.
     - none

Timing fixes
------------

The snoop request of a tracker, the reservation change, the filter's check of
its ways against the active trackers and the window's plan were each moved
behind a register to meet the clock. These changes were reviewed after their
RTL was written, by working the cases below through the RTL and by a stress
run of ``rl_home_resv`` alone.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 30 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T1
     - Domain 2 has a reservation change to 16 pending, held back by its own
       allocations. Software lowers domain 2 to 2 and then raises domain 1
       from 8 to 15, which the register file accepts. The stale 16 is
       applied, and the lowest-numbered change goes next, so domain 1's
       raise is applied while domain 2 still holds 16. The reservations in
       use add up to 51 for a few cycles, and domain 3 finds no free tracker
       although it holds fewer than its reservation. The window was present
       before the timing fix, which widens it by a cycle.
     - isolation break (bounded)
     - Fixed. A pending change is applied only if its register still holds
       the value taken, and an increase only while no register is below its
       reservation in use, both read from the cycle before. Any other change
       is dropped and found again, and decreases are found first. A change no
       longer waits for a cycle without its domain's own allocation or
       retirement. An assertion checks the sum in use.
     - ``unit/home_resv`` (a sequence of this kind with the registers at the
       tracker count, which reached 62 of 48 with the old order, and a stress
       of writes at the tracker count)
   * - T2
     - The assertion that the window's plan is unchanged in the cycle before
       its slot compares one cycle too early, so a plan that changes in the
       slot cycle itself would not be flagged.
     - minor (verification gap)
     - Fixed. The assertion compares the registered copy with the plan in
       the slot cycle. The conservation proof runs the window with a
       three-cycle frame, which keeps the plan stable, and a two-cycle frame
       broke it.
     - ``moves.sby``; the window tests in simulation (``window_hold``,
       ``mig_window_saturated``)
   * - T3
     - The 3.0 ns clock is still missed, mostly on paths from the
       allocation register through the pool use.
     - target missed
     - Both builds now meet 3.0 ns at the slow corner, with the issue hold
       and the shortened allocation path (rows T4 to T6).
     - ``make synth`` (see Synthesis)

Allocation path
---------------

Rows T4 and T5 came from a review of a plan to register the request queue's
pick before the trackers, made before its RTL was written, by working cases
through the plan's text. Row T6 came from running the top-level tests on a
prototype of that plan. The pick was not registered in the end. The rule's
domain selects were moved ahead of the pool use instead, and the search for
the next idle tracker was made for both outcomes of the pick. Rows T4 and T5
hold for that change as well.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 30 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - T4
     - With T1 fixed, domains 1, 2 and 3 reserve 8, 16 and 24 and hold 8, 16
       and 20, so 4 trackers are free for domain 3's 4 unused. Software
       lowers domain 2 to 2, which leaves 14 of its trackers beyond its
       reservation, and then raises domain 1 to 15. Both apply within a few
       cycles. Domain 1 takes the 4 free trackers within its new
       reservation, and domain 3, which never changed its register, finds
       no free tracker until domain 2's trackers retire.
     - isolation break (bounded by other domains' tracker lifetimes)
     - Fixed. An increase is applied only if the free count stays at or
       above the unused total after it, and from the cycle after any
       register rises until its change is applied, no domain takes a tracker
       beyond its reservation. The interface specification states the wait
       of a raise.
     - ``unit/home_resv`` (the sequence of this row, a check every cycle
       that the free trackers cover the unused reservations of domains whose
       registers did not change, and an assertion on the counts)
   * - T5
     - The queue selects the rule's terms for each entry by its domain, and
       no check compares that select with the rule of ``rl_home_resv``. A
       select with the pool and kept terms swapped lets a domain over its
       reservation take the tracker that another domain's unused reservation
       needs, while every check of the rule by domain passes.
     - minor (verification gap)
     - Fixed. An assertion at the end of ``rl_home_queue`` compares each
       valid entry's rule with the rule of its domain every cycle.
     - ``unit/home`` and every top-level test
   * - T6
     - With the pick registered, a request gets its tracker a cycle later.
       ``all_hit_mix`` measured 3,494 lookups of 3,500 (0.874). Reads held
       most trackers while they waited to issue, and the write-backs came too
       late to fill every slot between them. Counting a retirement of a tracker
       beyond its domain's reservation in the rule of its own cycle restored
       0.875, but ``miss_rate`` then fell to 0.375. The fills' reads of the
       line buffer at P4 then took the cycles in which the line-out engine
       could read, and a miss waited 22 cycles on average to send its line,
       against 7 before.
     - target missed
     - The pick was not registered. The allocation path was shortened
       without a new stage, so the allocation timing is as before.
     - ``all_hit_mix``, ``miss_rate``

Issue hold
----------

The lookup at P4 took the tag, filter and replacement writes of the pass at
P5, which its own decode had chosen a cycle before, so the action decode
closed a loop on itself through the compare. The change holds a domain's pass
at issue for one cycle after a pass of the same domain, so that the lookup at
P4 never needs a write of the pass at P5. The proposal held only passes of the
same domain and chunk offset. It was reviewed before its RTL was written, by
working same-set cases through the documents and the proposal, and the rows
below are the cases worked in the review. The domain-only rule and the fixes below are
the design that was built.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 30 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - H1
     - With a hold on the domain and chunk offset, domain A's two
       write-backs at one offset are issued two cycles apart and at
       different offsets one cycle apart. A write-back of domain B that
       waits beside them issues a cycle earlier or later accordingly, so B
       sees four set-index bits of A's lines in its own completion times.
     - timing channel
     - The hold compares the domain alone, so no address takes part in the
       issue order. Issue slots are shared round robin, as before, and the
       interface specification lists them, with the hold, among the limits
       of isolation. A domain alone issues at most 4 passes a frame.
     - ``all_hit_mix`` (3,500 lookups in 4,000 cycles on the large build,
       3,495 on the small build, listed as a known failure), ``miss_rate``.
       Tag pipeline assertion that no two passes of one domain are at P4 and
       P5, and the home's assertion on issue.
   * - H2
     - A tracker that the hold leaves out loses its round-robin turn. When
       a tracker of the same domain just ahead of it gets a new pass each
       time the pointer comes round, it is held every time, so the flush
       bound, by which each grant waits behind at most one grant of each
       other tracker, fails.
     - bound missed, starvation
     - A held pass kept its turn in the round-robin order. With the arbiter
       with ages (rows R1 to R8) there is no turn: a held pass keeps its
       age, so it goes ahead of every pass that came after it, and its own
       domain's younger passes count as overtakes in any slot and are kept
       back once it is urgent.
     - Home assertion that compares the grant with a serial reference. Home
       unit testbench (two write-backs of one domain issue two cycles apart,
       with another domain's pass between them). ``flush_request_storm``.
       ``unit/home_turn`` replays the sequence worked in the review: two
       trackers of one domain, eight of two other domains, and a new pass of
       the first tracker each time its pass is turned back. It checks every
       grant against the wait bound and passes.
   * - H3
     - The LFSR step and the back-invalidation push of the pass at P5 still
       fed the victim pick and the decode, so the loop from ``p5_action``
       stayed.
     - target missed
     - With the domain hold, the pass at P5 is never of the pick's domain,
       so the LFSR is read at P3, with the step of the pass then at P5, and
       registered. A valid filter victim is decoded with and without a free
       back-invalidation entry, and ``binv_avail`` selects between them at
       the very end.
     - ``make synth`` (see Synthesis). Repl assertions on the LFSR read and
       on steps at P5.
   * - H4
     - The proposal compared 4 address bits, but the proof build's chunk
       offset has one bit. Two lines of one domain in one physical set
       passed the hold there and took the same way.
     - data loss (proof build)
     - No address is compared any more.
     - ``lookup_ni.sby``, ``dv/unit/lookup_ni`` with the hold in the harness
   * - H5
     - The proposed P3 tracker check compared the row without the entry
       writes of the pass at P5. A way that an owner write-back empties two
       cycles ahead of a read miss was still seen with the write-back's line
       and its active tracker, so the emptied way was busy and the read
       took a valid victim or was turned back.
     - minor
     - The P3 check was dropped. The filter compares its P4 lookup row,
       which takes the P3 and P6 forwards and the migration row write from
       registers, with every active tracker beside the victim pick, and an
       emptied way is invalid there.
     - Tag pipeline unit testbench (filter entry removed two cycles ahead
       of a lookup). The filter's assertion that its busy bits equal a full
       compare of the forwarded row.
   * - H6
     - The one same-set case that the rule allows, two domains in adjacent
       cycles, depends on the LLC tag row and the PLRU row carried to P5
       with the write of the pass at P5, and no model or test checked it.
     - minor (verification gap)
     - The carried rows keep the full forward. The unit test checks the
       other domain's dirty bit and PLRU row after both whole-row writes.
       Two copies of the RTL, one without the carried forward of the LLC tag
       row and one without that of the PLRU row, both fail that case.
     - Tag pipeline unit testbench (adjacent passes of two domains on one
       set), run in the simulator on both copies, which are not rows
       of the drawn mutant table. The pipeline model is updated separately.

Issue arbiter
-------------

The issue arbiter keeps a round-robin pointer for each kind of tracker pass,
and the booking rule gives each cycle to one kind (a cycle open to bookings
takes only reads and upgrades, and any other cycle only the other passes).
The arbiter had one pointer for every pass before, and a waiting pass of the
kind that a cycle could not use lost its turn whenever that pointer moved
past it. Row A0 is that analysis, and its fix keeps a pointer for each kind.
Rows A1 to A5 come from a review of that fix before its RTL was written, and
their fixes are the design that is built. Row A6 was found by
``hold_turn_kept`` once it was built. The design was withdrawn once for the
failure of row A7, which was then traced to the reference model. It is
built again unchanged and kept, with the arbiter in a module of its own
(``rl_home_issue``). Row A8 came from a later review of the arbiter's RTL. Lint, elaboration and the home unit testbenches ran on
a development tree of the change. The top-level tests that the rows name,
with the flush tests, ``smoke_mix`` and ``all_hit_mix_din_loop``, ran there
and again on a second tree that adds the reference model's fix of row A7, on
both builds in the simulator and in Verilator. Neither tree is in the
history. Both gave the same figures in both simulators. Every run passed
except the known failures of those trees (``hold_turn_kept``,
``unit/home_turn``, ``miss_under_hit_stream``, and ``all_hit_mix`` and
``all_hit_mix_din_loop`` on the small build) and, on the first tree alone,
the test of row A7. The round-robin arbiter was later replaced by the arbiter
with ages (see Issue arbiter with ages), and each row below says what became
of its case.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 30 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - A0
     - With reads and write-backs both waiting, each cycle allows one kind
       only, and every waiting pass of the other kind between the pointer
       and the grant is passed over. A read just behind a run of other
       trackers' reads is passed over in sweep after sweep, while those
       trackers, reused by other domains' requests, get a new pass each
       time. In ``hold_turn_kept`` a first pass of domain 1 waited 527
       cycles (large) and 484 (small), behind up to 20 grants of one other
       tracker. No bound on the wait follows from the rules.
     - bound missed, starvation
     - One round-robin pointer for the booking passes and one for the other
       passes, each moved only on a grant of its own kind. Each kind has its
       own picker without the ``booking_open`` term, and ``booking_open``
       selects between the two grants. Each picker runs one lowest-bit
       search over its kept, masked and other ready passes, and each pointer
       is registered as its candidates and the choice between them. The
       allowed passes of every cycle are as before. The interface
       specification bounded the wait within each kind. Replaced by the
       arbiter with ages (rows R1 to R8), which has no pointer. A pass's age
       does not depend on the cycle kind, and the bound counts the grants
       of both kinds.
     - ``hold_turn_kept`` (every other tracker's pass in a first pass's
       wait, at most 95). The home's grant reference assertion.
   * - A1
     - A held pass pinned its class pointer. With the pointer stopped at a
       held read in every booking cycle, because its own domain issued a
       write-back in each cycle before, the reads just after it were served
       by fixed priority and a read further on was never granted.
     - bound missed, starvation
     - The pointer never stops. The held passes that a round-robin grant
       moves it past are set in a kept mask of their kind, and the picker
       grants from that mask first, lowest index first, without moving the
       pointer. A kept bit is cleared when its pass issues or its tracker no
       longer asks with a pass of that kind. The second part of the fix, a
       mask on the kept pass's domain in the cycle of the other kind before
       its own, was not built. The kept pass of a domain that issues a pass
       of the other kind before every cycle of its own kind therefore still
       waits, while the others are served, for as long as its domain has
       such passes to send. The interface specification stated this case.
       Removed by the arbiter with ages: the domain's passes that came after
       the held pass overtake it, and after K of them they are kept back
       (row R1).
     - ``unit/home_turn``, ``hold_turn_kept``, ``flush_request_storm``. The
       bound assertions in ``rl_home_issue``, and ``issue_grants_t3``, ``issue_grants_t4``,
       ``issue_slots_t3`` and ``issue_slots_t4``.
   * - A2
     - Stopping the pointer at a held pass behind the grant brought the
       passes beyond it round again, so a tracker was granted twice within
       its kind (pointer at 27, held read at 29, grant 35, tracker 35
       granted again 21 cycles later).
     - bound missed
     - Removed by the kept mask of row A1, because the pointer always moves
       past a round-robin grant and never goes back. The arbiter with ages
       has no pointer.
     - ``hold_turn_kept``, ``unit/home_turn`` (at most one grant of each
       tracker that was waiting before the pass)
   * - A3
     - The pass-issue term of 196 cycles does not hold for a bound within
       each kind. Each grant of the kind can be followed by a
       back-invalidation pass, a pass of the other kind and another
       back-invalidation pass, and every eighth slot is the migration slot.
     - bound missed
     - The term is 4 x 47 = 188 slots, 215 cycles with the migration slot,
       and one frame, 223 cycles. Replaced with the arbiter with ages by
       terms from the total grant bound: 229 cycles, 1,179 for a booking
       pass and 5,221 for a pass that books room (rows R2 and R3). The test
       plan's flush bounds, ``reservation_hold``'s read bound and
       ``miss_under_hit_stream``'s bounds use them.
     - ``hold_turn_kept``, ``flush_under_traffic``, ``flush_request_storm``,
       ``reservation_hold``, ``miss_under_hit_stream``
   * - A4
     - With no write-back waiting, reads and back-invalidation passes of
       other domains alternate (R B R B), and a fill, snoop-data or
       filter-update pass never gets a cycle.
     - starvation, bound missed
     - A cycle that could book also goes to the other passes when the last
       tracker pass was a read, a back-invalidation pass has issued since,
       and another pass is ready (R B F B). The rule is kept unchanged in
       the arbiter with ages, and back-invalidation passes that came after
       a waiting pass now also count as its overtakes.
     - ``miss_rate``. ``unit/home_slots`` checks the wait bound where
       back-invalidation passes and the hold meet. No test builds the
       R B R B case on purpose.
   * - A5
     - The prototype had dropped the home's pointer-reference assertions.
     - minor
     - Each class had assertions that compared its grant, its pointer and
       its kept mask with a reference. The arbiter with ages has none of
       these registers. Its assertions compare the allowed passes and the
       grant with a serial reference, check that the ages form one order and
       check the wait bound of every waiting pass (row R6).
     - Home unit testbench and every top-level test, both simulators.
   * - A6
     - A held pass that the pointer passed shortly before another pass came
       ready is granted from the kept mask after that pass came ready, and
       the round-robin order then reaches its tracker again before the
       waiting pass. The waiting pass sees two passes of that tracker. It
       was seen in one first pass on the small build and two on the large
       build in ``hold_turn_kept``. A served mask that made the round robin
       skip a tracker granted from the kept mask was built and measured, and
       it made the kept tracker's next pass wait behind two grants of many
       trackers instead (37 passes small, 45 large, with the 3,000 cycles of
       traffic that the test then had), so it was not kept.
     - bound missed
     - None built. The kept grant is a turn that was owed before the waiting
       pass came ready, so each other tracker goes at most once more. No
       small change removes it without breaking another row. Moving the
       pointer back to the kept tracker on a kept grant brings the passes
       beyond it round again (row A2). Skipping the kept tracker in the
       round robin is the served mask above. Ordering the kept grant after
       the passes that came ready since it was kept would need an age for
       every waiting pass. A later proposal grants kept passes in
       round-robin order from the pointer and, on a kept grant, adds the
       waiting passes behind the pointer to the kept mask (96 more
       registers). Its review, before any RTL, found a case that it does not
       remove: a swept pass that is then held lets a later swept pass go
       first, and that tracker's next pass is swept again ahead of the
       waiting pass. It was not built.
     - Removed by the arbiter with ages. A tracker that was waiting before
       the pass goes at most once in its wait, and its next pass comes after
       it. ``hold_turn_kept`` and ``unit/home_turn`` pass.
   * - A7
     - With the built design, ``mig_fold_min_partition`` failed on the
       small build in the simulator and in Verilator. At cycle 30,515 the
       reference model reported a read hit of domain 1 on a line that it
       held as never placed. A trace showed the hit correct, with the
       latest data: the line had been placed by the snoop-data pass of an
       earlier read, which closed blocks turned back for about 11,000
       cycles, and the model had dropped it when the LLC wrote an older
       dirty copy to memory in that time, because it kept no dirty version
       for snoop data taken while a command of the domain was near. The
       arbiter's state at the hit was as specified. Seed 11 of the test
       failed on the RTL without the change on a related model timing. The
       model counted a fill as placed at its memory read, and a fill read
       before a kept one but placed 354 cycles after it took the kept
       line's way.
     - minor (reference model)
     - None in the RTL. The change was withdrawn before the trace was done,
       and applied again once the trace had found the model's fault.
       The reference model now keeps the version of RD_SHARED snoop data and
       of a write-back whether or not a command is near, and it counts a
       fill or snoop-data placement at the pass that the observation port
       shows. With it the test passed in the simulator at seeds 56 and 11
       to 20 on both builds of the single-pointer RTL, and seeds 56 and 11
       passed there in Verilator too. With the class pointers seeds 56 and
       11 pass on both builds in the simulator and in Verilator. The
       arbiter with ages does not touch the case.
     - ``mig_fold_min_partition`` at seeds 56 and 11, both builds
   * - A8
     - Found by a later review of the arbiter's RTL, and shown first in a
       testbench of ``rl_home_issue`` alone. A filter update of domain 1
       waits in the other kind after that of domain 5 is granted. A
       back-invalidation pass takes its turn, a read of domain 1 issues,
       the next cycle of the other kind stays empty because the update
       and a back-invalidation pass of domain 1 are both held, a read of
       domain 6 issues, the back-invalidation pass of domain 1 takes the
       alternation's turn while the update is ready, and a read of domain
       7 issues while the update is held again. The update is granted 6
       slots after the last grant of its kind, where the pass-issue term
       allows 3.
     - bound missed
     - None built in the round-robin arbiter. With the arbiter with ages
       the case is within the bound, which counts all grants and at most
       193 slots, not the slots after the last grant of a kind.
     - ``unit/home_slots`` (the third run keeps the case and checks it
       against the wait bound, and all three runs pass)

Data-out forwards
-----------------

In ``miss_under_hit_stream`` a domain's clean misses waited about 8,200
cycles while the other domains' cores sent read hits. A read hit books the
data-out link cycles 9 and 10 after its issue, so reads issued every other
cycle book every link cycle, and a memory fill, which is forwarded to its
requester only into two free link cycles, never started. The output stage of
the home, with the memory writes behind the fill, waited with it. The fix lets
the mesh port refuse bookings while a forwarded line waits and no safe pair of
free link cycles lies ahead (Microarchitecture, Home and pipeline). Rows G1 to
G5 come from a review of that change before it was committed. The review ran
the suite and extra seeds in Verilator, a testbench of ``rl_mesh_port`` alone
with about 500 random settings, and a k-induction proof of depth 24 of the
port under the home's rules, which proved the 9-cycle bound and reached it in
a cover trace. That testbench and that proof were written for the review and
are not kept in the project, so the project checks the bound only with the
assertion in ``rl_mesh_port``, in every top-level test.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 30 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - G1
     - With the change, ``miss_under_hit_stream`` still failed on the small
       build at seeds 5, 9 and 20 of 22, where its four longest requests
       took 750, 785, 736 and 732 cycles against the bound of 712 then. Each of those requests waited 614 to 684 cycles for its
       first pass and finished within 131 cycles after it, so the forward
       was not the cause. Counters in a copy of the home showed the wait
       made of lost round-robin turns (row A0). Before the change the
       domain's misses waited on the forward, so it sent only 101 to 150
       requests in a run, which hid row A0.
     - bound missed
     - None in the mesh port. Row A0's fix is in the RTL.
     - ``miss_under_hit_stream`` at seeds 90 and 5 on both builds. Seeds 9
       and 20 were run in the review only.
   * - G2
     - On the large build, ``window_takes_queued_write`` (seed 63) and
       ``allocation_busy_way`` (seed 64) no longer reached their race (0
       rounds, against 4 and 1 before). The RTL is not wrong there. The
       domain's fills now take link cycles beside the other domains' hits,
       which moves the issue times that the tests rely on.
     - minor
     - The two tests are tuned again and their raced rounds counted at
       several seeds.
     - both tests on both builds
   * - G3
     - The pass-issue term of the flush bound assumes that a booking pass
       is refused only in the cycle after a booking. Under the change a
       booking is also refused while a forwarded line waits without a safe
       gap or with fewer than four unreserved credits, up to the line's own
       wait of 9 cycles.
     - bound missed (derivation)
     - The term of a booking pass adds 9 cycles for each line forwarded
       while it waits. The test plan states it beside the pass-issue term.
     - the flush bounds, ``reservation_hold``, ``miss_under_hit_stream``
   * - G4
     - The gap search did not see the forward's own second beat. It was
       safe only because the output stage stays empty for a cycle after
       each take. With a forward offered right after a take, the search
       would report the pair at the cycles 1 and 2 ahead free while the
       first of them carries beat 1 of the previous line, and the proof
       then found a wait of 10 cycles.
     - minor (latent)
     - The review added a rule that counts the cycle just ahead as taken
       while a second beat is to go, and its proof showed the 9-cycle bound
       with that rule without the output stage's empty cycle. A later trace
       of the RTL found that no state of the block reaches a case where the
       rule changes an offer. After a booked line starts, the cycle just
       ahead is still booked, and after a forward starts, the home's output
       register is empty for a cycle, so no forward is offered then. The rule
       was removed, and the Microarchitecture guide (Home and pipeline)
       gives the reason.
     - An assertion in ``rl_mesh_port`` that no forward is offered in the
       cycle after one starts, and the 9-cycle bound assertion, in every
       top-level test. An earlier count found 1,672 cycles of
       ``miss_under_hit_stream`` with a forward waiting and a second beat
       due, and the cycle just ahead booked in each. The review's proof was
       not run on the port without the rule.
   * - G5
     - The documents still described the old rule and the old fault, and
       the cost to the other domains was stated nowhere: their read grants
       in ``miss_under_hit_stream`` fell from 0.469 to 0.444 a cycle
       (large) and from 0.470 to 0.441 (small).
     - minor
     - The documents describe the rule and its cost, and ``rl_mesh_port``
       is laid out again.
     - ``make pnr`` for the unit

Issue arbiter with ages
-----------------------

The round-robin arbiter of rows A0 to A8 bounded a pass's wait only within
its kind, and its specification had two exceptions: a tracker whose held pass
had been passed over just before could go twice ahead of a waiting pass (row
A6), and a pass that its own domain held in each cycle of its kind waited for
as long as that domain kept sending (row A1). The change grants each kind's
oldest allowed pass, counts the younger grants that overtake each waiting
pass and makes a pass urgent after K = N - 1 of them, so that one bound on
the total of other grants holds with no exception (Interface specification,
FLUSH_DOMAIN). A prototype was built and measured first (rows R7 and R8).
A fresh review of the written proposal and its prototype was then made
before the RTL, by working cases through the prototype and running its proof
harness, with a cover trace at 3 trackers and K = 2 and a proof of the grant
bound at 4 trackers and K = 3 (proved by pdr in under 2 minutes). Rows R1 to
R6 are its findings, and the fixes below are the design that is built. The
grant bound is now proved unbounded at 3 and 4 trackers and the slot bound
at 3 trackers (``issue_grants_t3``, ``issue_grants_t4``, ``issue_slots_t3``),
and the slot bound at 4 trackers (``issue_slots_t4``) was undecided in its
one run, made before the arbiter's pick was restructured for timing (Formal
proofs guide). The
top-level tests that the rows name (``hold_turn_kept``, ``all_hit_mix``,
``all_hit_mix_din_loop``, ``all_hit_mix_two_domains``,
``flush_request_storm``, ``reservation_hold`` and ``miss_under_hit_stream``)
ran on both builds, and ``unit/home``, ``unit/home_turn`` and
``unit/home_slots`` on the small build, in the simulator and in Verilator.
Every run passed, with the same figures in both simulators (see the test
plan). ``miss_rate`` and the rest of the suite were not run on the change,
and no synthesis of the arbiter is reported here.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 30 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - A read P of domain 0 has its credits in every second cycle only, and
       another tracker sends passes of domain 0 that book nothing, asking
       afresh every second cycle. In P's cycle without credits the younger
       pass is the only allowed pass and issues, which was no overtake
       because the slot was not counted. In the next cycle P has its credits
       but is held, and the slot stays empty. P never issues, and neither
       proved counter of the prototype moves. A domain that floods its own
       requests, the case of FLUSH_DOMAIN, needs only a short gap in P's
       resources before each of its issues.
     - starvation
     - A younger grant of P's own domain is an overtake in any slot. An
       urgent pass keeps back the younger passes of its own domain in every
       cycle, whether or not it has its resources, so only an older pass can
       hold it. The harness counts slots with resources in which the pass is
       not kept back by an older urgent pass, held slots included. The cycle
       terms are derived by hand from the slot bound. The harness proves no
       bound in cycles.
     - the issue proof jobs (``issue_grants_*``, ``issue_slots_*``). The bound assertions in
       ``rl_home_issue``. ``hold_turn_kept``, ``flush_request_storm``.
   * - R2
     - With a data-out credit flag for each tracker, a younger read of
       another domain books in P's cycles without credits. Such reads are
       neither overtakes nor kept back, and each miss among them forwards a
       fill later that closes bookings for up to 9 cycles, so the count of
       94 forwards and the 1,170-cycle term of the proposal fail. Even with
       the single flag the count is 95, not 94.
     - bound missed, isolation
     - A younger booking is an overtake of a waiting booking pass in any
       slot, and an urgent booking pass keeps back every younger booking.
       At most 47 + 48 = 95 lines are forwarded in the wait, and the
       booking term is 229 + 95 x 10 = 1,179 cycles. ``rl_home`` still
       drives one credit flag for every tracker.
     - the issue proof jobs (``issue_grants_*``, ``issue_slots_*``) (each tracker's credit input free).
       ``hold_turn_kept`` (booking wait), ``reservation_hold``,
       ``miss_under_hit_stream``.
   * - R3
     - Passes that book room (fill, WRITEBACK's pass, RD_SHARED snoop data)
       had no term in cycles, yet the test plan applied the pass-issue term
       to them. Each interval without room lasts until the write queue
       drains in a P5 without a data access, which only the age-limit
       bubble ensures.
     - bound missed (derivation)
     - Each interval without room is opened by a room booking, at most 95
       in the wait, or is open when the pass comes ready, and ends within
       52 cycles (Microarchitecture, Room bookings). The room-booking term is
       229 + 96 x 52 = 5,221 cycles, with a full write-back buffer left to
       memory's write responses. The flush bound's W and
       ``miss_under_hit_stream``'s write-back bound use it.
     - ``flush_request_storm``, ``hold_turn_kept`` (write-back wait),
       ``miss_under_hit_stream``
   * - R4
     - The prototype's proofs ran at 4 and 5 trackers with K = 2, while the
       block ties K to N - 1, left back-invalidation grants out of the
       harness's count and proved the slot bound at 4 trackers only. Nothing
       carries a result to 48 trackers.
     - verification gap
     - The proof jobs run with K = T - 1 and count back-invalidation grants,
       for both the grant and the slot bound, at 4 and 5 trackers. The
       k-induction invariants that would make the argument independent of
       the tracker count were not written. At 48 trackers the bound rests on
       the derivation and the simulation assertions.
     - the issue proof jobs (``issue_grants_*``, ``issue_slots_*``) (not yet finished). The bound assertions
       in ``rl_home_issue`` in every test.
   * - R5
     - An urgent pass that was held blocked every younger pass, so the held
       cycle went unused when only younger passes waited, and other domains'
       issue times came to depend on the urgent pass's domain.
     - minor (throughput, isolation)
     - While an urgent pass is held, younger passes of other domains that
       take none of its resources may issue. None of them can hold it or
       take what it needs in the next cycle.
     - the issue proof jobs (``issue_grants_*``, ``issue_slots_*``). The grant reference assertion in
       ``rl_home_issue``. ``all_hit_mix``.
   * - R6
     - ``hold_turn_kept`` failed its floors of the kept turn,
       ``unit/home_slots`` could no longer make its case, and no simulation
       check compared the grant with the rule.
     - verification gap
     - ``hold_turn_kept`` counts every other tracker's pass in a first
       pass's wait against 95. The home unit tops check every grant against
       95 grants, 48 younger grants, one grant of each waiting tracker, 193
       slots and 229 cycles. ``rl_home_issue`` compares its allowed passes
       and its grant with a serial reference.
     - ``hold_turn_kept``, ``unit/home_turn``, ``unit/home_slots``,
       ``unit/home``
   * - R7
     - The first candidate let a kind's head be gated by its domain's older
       head of the other kind, with no overtake count. A bounded model check
       found the grant count above its bound at a depth of the bound plus 2
       for every bound from 5 to 20, because the gating head's resources came
       and went and younger passes of the other kind went through each time.
       It also cost 99 lookups in 4,000 cycles on the small build.
     - bound missed, target missed
     - Dropped. The overtake count and urgency give the bound, and the
       domain preference gives the lookup rate.
     - ``all_hit_mix`` (3,500 lookups in 4,000 cycles on both builds)
   * - R8
     - A bound of one grant of each other tracker, as the round-robin
       specification gave, is met by no work-conserving arbiter. A bounded
       model check broke it in 3 steps: the pass is held by an older pass of
       its own domain, and the only allowed pass in that cycle is of a
       tracker that was granted once already.
     - bound missed (specification)
     - The bound counts the total of other grants, (N - 1) + (K + 1), and
       allows one grant of each tracker that was waiting before the pass.
     - ``unit/home_turn``, ``unit/home_slots`` (one grant of each waiting
       tracker, and the total)

BACK_INV order behind a sleeping tracker
----------------------------------------

A started read or upgrade whose later pass slept for a filter way or a free
shared entry released its line, so the BACK_INV round of a filter entry that
a migration window had displaced could overtake its grant. The change keeps
the line held until the tracker retires (row O0). A review of the written
proposal, made by reading the RTL before it was built, found rows O1 to O3,
and the fixes below are the design that is built. ``unit/home`` ran on the
small build in the simulator and in Verilator. The top-level tests
``binv_after_started_request``, ``smoke_mix``, ``all_hit_mix``,
``flush_request_storm``, ``mig_window_saturated``, ``window_hold``,
``sf_busy_victims``, ``sf_set_burst`` and ``random_multi`` ran on both builds
in both simulators. ``flush_request_storm`` fails on the large build with the
same BACK_INV-before-ERROR order message on the tree before the change, and
every other run passed. ``all_hit_mix`` measured 3,500 lookups in 4,000
cycles on both builds.

The change was then merged with the hold of a pass in flight and the wait for
a sent completion, so the line is held while a pass is in flight and from the
first settled pass until the tracker retires. On the merged tree, ``make
lint``, ``make elab``, the unit testbenches of the changed modules
(``unit/home``, ``unit/home_resv``, ``unit/home_slots``, ``unit/home_turn``,
``unit/tag_pipe`` and ``unit/lookup_ni``) ran in both simulators. The
top-level tests ``flush_deferred_filter_update``, ``flush_request_storm``,
``flush_under_traffic``, ``flush_error_before_binv``,
``mig_window_saturated``, ``binv_after_started_request``,
``wb_done_holds_line`` and ``smoke_mix`` ran on both builds in both
simulators. All of them passed except ``flush_request_storm`` on the large
build and ``flush_under_traffic`` on the small build. In these two, the
buffer assertion of row O2 fires first on the flush race of the known issues
(a request whose check passed before a flush entry of its line was made), and
the order monitor then reports the late BACK_INV. In Verilator the assertion
stops the run, so the rest of those two tests is not checked there. ``make
model`` found no error in its seven models, whose text the change leaves
alone, and caught its four mutants. Synthesis, layout, ``make mutants`` and
``make formal`` were not run on the merged tree.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 30 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - O0
     - An RD_UNIQUE or UPGRADE snoops the other sharers, a filter MIGRATE
       with release displaces its line's entry into a reserve entry, and the
       later pass after the commit finds no filter way or no free shared
       entry. While it sleeps, the reserve entry sends its BACK_INV, and the
       request is then granted with the round open.
     - protocol rule broken at the snoop link
     - ``holds_line_o`` is ``active_o && settled``, sleeps included, and
       after the merge also high while a pass is in flight. The victim rule
       keeps shared entries off held lines, so no sleep waits for an entry
       that waits for the tracker.
     - ``unit/home`` (RD_UNIQUE and UPGRADE, each asleep for a way and for an
       entry, line busy in every cycle from the snoop to the grant). The
       cases fail with the old ``holds_line_o``. ``binv_after_started_request``
       (six cases, both builds) fails in both simulators with the old
       ``holds_line_o`` and passes with the new one.
   * - O1
     - Every owned filter way of the set holds an uncorrectable entry. A
       later ``PopSnoopData`` or ``PopSfUpdate`` pass that misses finds no
       eligible way and sleeps while holding its line, so the line's reserve
       entry never frees, ``reserve_free`` stays low and the MIGRATE that
       would invalidate the ways never starts.
     - hang of the command queue
     - Both passes finish without a filter entry on a miss at a
       filter-marked offset, as a read's first pass completes with ERROR
       there. Snooped dirty data of an RD_SHARED is still placed.
     - ``unit/home`` reference decode of every pass. No directed test with
       injected errors was written.
   * - O2
     - The proposed assertion that a shared push never names an active
       tracker's line fires when a tracker of the victim's line is allocated
       in the cycle of the pick. The proposed buffer assertion compared
       ``to_send_q`` with ``pending_q``, which holds again after the answers,
       and it read entry 0 when nothing was served.
     - false failure, missed fault
     - The push is compared with the trackers active at P4, when the victim
       was picked (``rl_llc_top``). The buffer assertion is gated by
       ``serve_valid_q`` and uses a flag set at the entry's first send.
     - every top-level run above. No directed case for the same-cycle
       allocation was written.
   * - O3
     - After the grant the reserve entry sends its BACK_INV round, and a
       filter miss to the same set picks the line's new way as its victim.
       A second shared entry then sends BACK_INV to a core that has not
       answered the first.
     - protocol rule broken at the snoop link
     - A push that finds a busy entry of its line is marked behind and, when
       served, yields while an unmarked busy entry of the line exists. The
       mark clears at its first send. The compare is on the served line in
       the buffer, off the filter's P4 victim pick. An assertion checks that
       no entry sends while another entry of its line has sent.
     - the buffer assertion in every top-level run above, and the order
       monitor of the top-level testbench. No directed test was written.

Flush entry made behind a passed check
--------------------------------------

A tracker checks the back-invalidation buffer once, in ``PhaseCheck``. A
migration push of its line after a passed check and before its first pass
issued was not seen, so a flush entry could send BACK_INV ahead of the
request's ERROR, which ``flush_request_storm`` and ``flush_under_traffic``
showed. A written proposal mended this by holding the line from the passed
check until the tracker retired. A review of the proposal, made by reading the
RTL before anything was built, found rows B1 to B6, and the proposal was not
built.

.. list-table::
   :header-rows: 1
   :widths: 4 34 20 10 32

   * - No.
     - Case
     - Consequence
     - Severity
     - Fix
   * - B1
     - A read passes its check and waits for its first issue. A filter
       MIGRATE displaces the line's entry into a reserve entry, and the
       pass issues after the commit, so nothing turns it back. The lookup
       in the destination block misses, and the read is granted E while the
       held entry's BACK_INV waits for the read's COMP_ACK.
     - two cores hold the line in E or M (case 2 of the protocol model)
     - critical
     - turn back a first pass whose line got a migration entry after its
       check (rule 3 of the protocol model), and keep ``holds_line_o``
   * - B2
     - A WRITEBACK passes its check and is pulled. A sweep or a window
       pushes its line, and the filter way is cleared before the pass,
       which then finds no owner. The pass is stale, the data is dropped and
       WB_DONE is sent before the held entry snoops the core.
     - dirty data lost (cases 6 and 13 of the protocol model)
     - critical
     - the fix of B1 turns the write-back's one pass back, and the core
       answers the entry's BACK_INV with DATA from its buffer
   * - B3
     - The proposed text contradicts rule 2 of the protocol model, the
       message model, the returned pass of Read-hit latency and the
       FLUSH_DOMAIN independence sentence.
     - specification inconsistent
     - high
     - keep the rule and text as they are, with the fix of B1
   * - B4
     - The flush bound's new term leaves out trackers of other domains on
       the same line, the data-out credit wait of a closed domain's read and
       a write-back's pull.
     - bound not derivable
     - medium
     - none needed with the fix of B1, because the flush waits for no
       later request
   * - B5
     - The proposed tracker assertions restate the assign, and the buffer
       assertion and the order monitor cannot see B1 or B2.
     - missed fault
     - medium
     - a simulation-only assertion that queries the buffer at each first
       issue
   * - B6
     - The prototype runs left out the protocol directed tests and
       ``make model``, and its unit cases counted only free cycles.
     - verification gap
     - low
     - run those tests and the models on the change

What is built follows B1 (Microarchitecture, Trackers). A registered
migration push that names a tracker's line sets the tracker's ``recheck``
flag from the cycle after its passed check until its first issue, for pushes
up to the second cycle before the grant. The pass carries the flag, the
decode gives a flagged first pass ``ResRecheck`` ahead of every other status
with no action, and the tracker goes back to ``PhaseCheck`` and waits behind
the entry. ``holds_line_o`` is kept, except that a flagged first pass in
flight does not hold the line (below). ``rl_llc_top`` checks in simulation
that a first pass that is not turned back had no busy entry of its line in
the cycle before its issue.

``make lint``, ``make elab`` and ``make model`` (seven models without error,
four mutants caught) passed. ``unit/home``, ``unit/home_resv``,
``unit/home_slots``, ``unit/home_turn``, ``unit/tag_pipe`` and
``unit/lookup_ni`` passed in both simulators on the small build. The
``unit/home`` cases for a push 20 cycles and 2 cycles before the grant and
for a write-back pushed during its pull fail with the flag tied low (18
failed checks), and the cases for a push one cycle before and in the grant
cycle check that the pass is not turned back and that the line stays held.
``flush_request_storm``, ``flush_under_traffic``,
``flush_error_before_binv``, ``flush_deferred_filter_update``,
``wb_pulled_binv``, ``binv_after_started_request``,
``mig_window_saturated``, ``wb_done_holds_line``, ``smoke_mix``,
``all_hit_mix`` and ``random_multi`` passed on both builds, and
``first_pass_behind_binv`` and ``first_pass_binv_push`` on the large build
(their only rows), in both simulators, 48 of 48 runs. With prints added in a
scratch copy, the first two tests turned back 8 to 12 first passes in each
run, and no other test listed turned back any. With the flag tied low, the
new assertion and the order monitor fail ``flush_request_storm`` and
``flush_under_traffic`` on both builds, and ``flush_error_before_binv``
passes at its seed either way. The flush times did not change (4,840 cycles
large, 4,140 small, ``flush_request_storm``). No test makes the window case
of B1 or the delayed beats of B2 at the top level. As first built, a flagged
first pass still held its line while it was in flight, so an entry pushed two
or more cycles before the grant that had already sent part of its round
waited under it, and the buffer's assertion of row O2 failed a run of
``flush_under_traffic`` on the large build although no grant or data was
involved. The flag now stays with its pass until the result and is not set
in the grant cycle, and a flagged pass in flight does not hold its line
(Microarchitecture, Trackers).
Synthesis, layout,
``make formal`` and ``make mutants`` were not run.

Reads first in a cycle that could book
--------------------------------------

``all_hit_random_windows`` keeps the request queue full of RD_UNIQUE and
WRITEBACK requests of randomly chosen lines from four domains. With reads and
write-backs taking turns in the cycles that could book (row W1), some of its
4,000-cycle windows had fewer than 3,500 lookups. The cause was found with
prints of the arbiter, the trackers and the request queue in a copy of the
RTL. Two changes were tried: a cap on waiting reads (row X2) and then reads
first in every cycle that could book (row X1), which was merged, taken back
and later merged again (row X3). Both were measured in Verilator at the seeds
of the test and at further seeds, on both builds.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 30 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - X1
     - Taking turns gives reads half of the tracker passes, so an equal mix
       drains its reads no faster than they come, while write-backs can also
       use the cycles that no read can take. Reads that wait for a booking
       pile up in the trackers and the request queue holds the write-backs.
       In the small build at seed 96, every one of the 83 idle slots of the
       four windows followed a booking. In the booking's cycle 46 to 48
       trackers were active, 27 to 35 reads waited to issue, and at most 3
       write-backs, all of the booking's domain, while the queue held 2 to
       12 write-backs. The worst windows were 3,461 lookups (large) and
       3,456 (small).
     - target missed
     - A cycle that could book goes to an allowed read, and the cycle after
       a booking to the other passes, so both backlogs gave R W R W R W R in
       every frame. At the same seed the
       reads waiting to issue fell to 8 at most, the write-backs waiting rose
       to 12 at least, and no slot was idle. The rule after a
       back-invalidation pass was kept.
     - ``all_hit_random_windows``, which counted 3,500 lookups in every
       window at three seeds on each build, and ``unit/home`` checked 8 reads
       and 6 write-backs in 16 cycles with both backlogs.
   * - X2
     - A request queue that gives a read of the shared pool no tracker
       while C trackers hold reads before their first pass (and lets one in
       after 32 cycles held) moves the waiting reads into the 16-entry
       queue, which then has no room for the write-backs. Small
       build, seed 96: worst window 3,472 lookups with C = 16, 3,460 with
       20, 3,494 with 24, 3,493 with 28 and 3,345 with 32. Large build,
       seed 97: 3,479, 3,474, 3,495, 3,466 and 3,426 for the same caps.
     - target missed
     - Dropped.
     - none, tried in a copy of the RTL only

A fresh review of the change, made by reading the arbiter and its proofs
after the prototype and before the merge, found no fault in the RTL. It
reran ``issue_grants_t3``, ``issue_grants_t4`` and ``issue_slots_t3``, which
passed. It found the grant and slot bounds unchanged, because they rest on the
overtake count and urgency, and no new idle slot, because every cycle after a
booking goes to the other passes. Its other findings were stale text (this
section's row W1, the README and the test plan) and two limits that the
README lists: write-backs wait longer beside a stream of reads, within the
bound, and the new rule is checked by the home unit testbench's two 16-cycle
windows only.

The change was then taken back. On the merged tree ``window_takes_queued_write``
(small build, both simulators) left 24 write-backs of three domains open after
an LLC window, and its traffic did not drain within 40,000 cycles, while the
tree without the change passed it. Prints of the testbench and of the trackers
traced the hang to the testbench. The test releases domain 1's held lines at a
cycle aimed from the median delay of the earlier rounds, and it holds the other
domains' lines from 12 cycles before that release until the target's beats have
left its core. With reads first, the target's write-back pass came 22 to 43
cycles after the release instead of 19 or 20. Reads first leaves more of the
other domains' pulled write-backs waiting, and these are older than domain 1's,
so they take the cycles after the bookings first. In round 1 (seed 63) the
release fell at cycle 18956, 20 cycles before CMD_CTRL was due. The loop that
waits for both events went on holding the other domains in every cycle until
CMD_CTRL, also after ``queue_release_others`` had let them go at cycle 18970.
From cycle 18971 the lines of cores 1, 2, 3, 5, 6 and 7 stayed held, and their
24 pulled write-backs waited in ``PhasePull`` for beats that never came. The
RTL was not at fault. With the turns the release always came after CMD_CTRL,
which hid the fault. The loop now holds the other domains only until the
release, and reads first is merged again.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 30 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - X3
     - With every cycle that could book given to a read, write-backs stopped
       issuing after an LLC window in ``window_takes_queued_write``. The
       testbench held the other domains' data-in lines again after it had
       released them, whenever the aimed release came before CMD_CTRL.
     - hang (testbench)
     - The test holds the other domains only until the release. Reads first
       is restored as in row X1. The target's pass now comes later after
       the release, so the test reached its race in 3 of 16 rounds on each
       build at seed 63, against 15 with the turns.
     - ``window_takes_queued_write``

A second fresh review read the rule as merged again on the restructured
arbiter, worked one domain with both backlogs, room-booking passes beside a
read stream, a flush and a window drain beside other domains' reads, the
back-invalidation alternation, exhausted data-out credits and the urgent
terms through it, and recomputed the wait bound's terms (95 grants, 193
slots, 229, 1,179 and 5,221 cycles). It found no fault in the RTL and the
terms unchanged, because a read granted in a cycle that could book counts as
an overtake of every waiting pass that had its resources. It reran
``issue_grants_t3``, ``issue_grants_t4`` and ``issue_slots_t3``, which passed.
Its two findings were stale text: the README gave write-backs 6 of 16 cycles
under all-hit traffic, which holds only while both kinds wait, and the test
plan's ``hold_turn_kept`` figures came from the arbiter that took turns. Both
were corrected. It did not run the slot proof at 4 trackers or any test of
the large build.

Room bookings beside a held urgent pass
---------------------------------------

With every cycle that could book given to a read, write-back passes are
overtaken by reads far more often than when the two kinds took turns, and
under random all-hit traffic they now turn urgent. Random all-hit traffic
with every request credit in use still lost a lookup in some 4,000-cycle
windows. A sweep of seeds 1 to 192 in Verilator, on both builds, with all
reads RD_UNIQUE (``all_hit_random_full_queue``) and with half of them
RD_SHARED (``all_hit_random_shared``), counted 3,499 in one window in 15 of
768 runs. Prints in the issue arbiter showed one picture at every
empty slot outside the migration slot. A read of domain D issued in cycle n.
In cycle n + 1 an urgent write-back pass of D was held, and it kept back every
younger room booking, so the 21 waiting write-backs of the three other
domains, with their data in and room, could not issue. The waiting reads were
all of D, and no read may book in the cycle after a booking, so the slot went
empty. The urgent pass issued in cycle n + 2.

The change lets the room bookings of other domains go in a cycle after a
tracker pass in which every urgent pass is held. Such a booking follows a
tracker grant of the held domain, which is one of the (N - 1) + (K + 1)
grants of the wait bound, and it can issue only if that grant left room, so
the two open at most one interval without room and the room-booking term
(5,221 cycles) stands. After a back-invalidation pass nothing changes,
because at most one older back-invalidation pass is granted in a pass's wait
and it is not among those grants, so the term would grow by one interval. A
held urgent read still keeps the reads of other domains back, because a
booking in the held cycle leaves the next cycle to no read while the urgent
read, no longer held, blocks every younger pass.

The first proposal let the other domains' room bookings pass each held urgent
pass separately. A fresh review, made before the RTL was merged, worked cases
through it and its prototype (rows Y1 to Y5). Its prototype put the compare
of each tracker's domain with the held domain into every row's keep-back
term, and ``make synth`` of the small build ended at -227 ps. The rule that is
built asks instead whether every urgent pass is held, which each tracker
registers a cycle ahead for its own domain. It allows a subset of the grants
of the first proposal, so the review's bound argument covers it. When urgent
passes of two domains wait and one of them is held, nothing is relaxed, and
the slot can still stay empty in that case.

.. list-table::
   :header-rows: 1
   :widths: 4 34 12 30 20

   * - No.
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - Y1
     - The proof checker's own keep-back model (``rl_check_issue``) kept the
       old rule, so it counted the relaxed slots as held and the grant proofs
       showed a weaker statement than the arbiter's.
     - verification gap
     - The checker's keep-back term follows the new rule, from its own port
       history.
     - ``issue_grants_t3``, ``issue_grants_t4``, ``issue_slots_t3``
   * - Y2
     - ``make formal-equiv`` compares the arbiter with an earlier one under
       rule files, and it failed at step 4 on the change.
     - verification gap
     - A further rule file applies the same change to the earlier arbiter.
     - ``make formal-equiv``
   * - Y3
     - Nothing checked the room-booking term. The proof harness leaves room
       free and counts no intervals, and the home unit testbench ties room
       high.
     - verification gap
     - A simulation counter in ``rl_home_issue`` counts, for each waiting
       pass that books room, the interval open when it became ready or was
       last kept back and each later fall of room, and checks them against
       (N - 1) + (K + 1) + 1. The new unit testbench of the arbiter drives
       the relaxed cycle, the hold after a back-invalidation pass and a held
       urgent read.
     - every simulation, ``unit/home_issue``
   * - Y4
     - The interface specification derived the 96 intervals from the room
       bookings in a wait, which the change can raise above 95, and the
       testbench's term said the same.
     - derivation text
     - Both count the intervals by the grants of the wait, with a relaxed
       booking counted with the tracker grant before it.
     - interface specification (FLUSH_DOMAIN)
   * - Y5
     - Row R5 said that no pass that issues while an urgent pass is held can
       take what it needs in the next cycle. A relaxed booking can take the
       last room, so once a pass is urgent, other domains' room bookings can
       delay it by up to 52 cycles for each tracker grant of its own domain,
       and whether they may go depends on whether its domain last issued a
       tracker or a back-invalidation pass.
     - minor (isolation)
     - Accepted within the pass-issue terms and the limits of isolation
       that the interface specification states. The microarchitecture
       describes the exception.
     - ``hold_turn_kept``, ``flush_request_storm``

On the rule as built, ``make test`` in the simulator (every unit testbench and
top-level test on both builds) passed, the listed rows of both random all-hit
tests passed in both simulators, ``issue_grants_t3``, ``issue_grants_t4`` and
``issue_slots_t3`` proved, ``make formal-equiv`` proved with the new rule file
and failed without it, and the mutant rows m48 and m49 were killed by
``unit/home_issue``. ``issue_slots_t4`` was not run on it.
