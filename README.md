# Rurutu-LLC

Rurutu-LLC is one slice of a shared last-level cache and its snoop filter for
a confidential-computing server processor. Both arrays are divided among
security domains in allocation blocks of 16 sets by 4 ways. A domain sees
only its own blocks, and a hardware engine migrates lines between blocks
when the hypervisor resizes a partition, holding the two blocks closed for a
fixed number of cycles. The partitioning follows "ElaCache: Fine-Grain
Dynamic Partitioning of LLCs and Coherence Directories in Multiprocessors"
(sections 4.2, 4.5 and 5).

The RTL holds the large and small builds with every unit and feature of the
architecture, and the testbench, proofs and protocol models check it. Both
builds meet the 3.0 ns clock in synthesis on one tree. The layout of the
tag pipeline, the all-hit throughput of the small build and a few tests are
not yet met, and the known issues give their best figures.

```
              request  snoop  completion(out/in)  data(in/out)        APB   irq
                 |       ^        ^       |         |      ^           |     ^
             +---v-------+--------+-------v---------v------+---+   +---v-----+--+
             |                rl_mesh_port                     |   |  rl_regs   |
             +---+------------^---------------^----------------+   +--+------+--+
                 |            |               | P8 line               |      |
             +---v------------+----+   +------+------------------+    |  +---v--------+
             | rl_home             |-->| rl_tag_pipe  P0..P10     |<---+  | rl_profile |
             | 48 trackers, MESI   |<--| rl_xlate     rl_repl     |  slot 7 +-----^------+
             +---+-------------^---+ P5| rl_snoop_filter          |<-----+       |
                 |             |       | rl_data_array            |------+-------+
             +---v--------+ +--+-----------+ +-------------------++  rl_migrate
             | rl_mem_if  | | rl_binv_buf  | |                      eviction buffer
             +---+--------+ +--------------+ +----------------------+
                 |
               AXI4 (256-bit) to the memory controller
```

## Builds

| Build | LLC | Filter | Domains / maps | Cores | Top |
|---|---|---|---|---|---|
| large | 2 MB, 2048 sets x 16 ways | 2048 x 16 | 64 / 16 | 32 | `rl_llc_large` |
| small | 512 KB, 512 sets x 16 ways | 1024 x 16 | 16 / 8 | 8 | `rl_llc_small` |

Both builds instantiate `rl_llc_top` with one `rl_pkg::rl_cfg_t`. The RTL
file lists are `rtl/rl_large.f` and `rtl/rl_small.f`.

## Documents

| Document | Contents |
|---|---|
| `doc/interface.rst` | ports, links, flows, registers and ordering rules as seen from outside |
| `doc/registers.rst` | the APB register map (`sw/rl_llc_regs.h` is the C header) |
| `doc/microarchitecture.rst` | units, pipeline stages, trackers, migration slot and window constants |
| `doc/design_review.rst` | faults found in the plan and in later changes, their fixes and the tests that cover them |
| `doc/protocol_model.rst` | the Murphi models of the coherence protocol and their results |
| `doc/formal.rst` | the formal proofs at the proof size, their bounds and run times |
| `doc/testplan.rst` | the tests, the hypervisor driver and its constants, the cover points and the runs on the macro models |
| `doc/mutants.rst` | the mutant table (deliberate test bugs) and the tests that kill each row |
| `doc/synthesis.rst` | constraints, area and timing results |
| `doc/layout.rst` | the unit-by-unit layout and its results |
| `tools/README.rst` | the team's synthesis, layout, simulation and equivalence tools |

## Features

- Per-domain partitioning of the LLC and the snoop filter: domain CAM,
  chunk maps with a profile group, block-owner tables, owner-masked compare
  on tags widened with the logical chunk, and error completions that change
  no state.
- Fixed-latency tag pipeline with an 8-slot frame whose slot 7 belongs to the
  migration engine. A read hit returns its first beat exactly 9 cycles after
  it enters the pipeline.
- Isolated replacement: a 3-bit PLRU per set and block and a 16-bit LFSR per
  domain, for both arrays.
- MESI home engine with 48 trackers, per-domain reservations and a shared
  pool, an out-of-order request queue and per-line ordering. A write-back
  pulls its data before its lookup and takes one pipeline pass. A raised
  reservation waits until the free trackers cover it, so a domain under an
  unchanged reservation always finds a tracker.
- Issue hold: the home never issues two passes of one domain in adjacent
  cycles, so a lookup never needs the write of the pass just ahead of it.
  The hold depends on the domain alone, never on an address.
- Fills kept whatever other domains do: a pass that can place a line books
  its room in the write-back buffer and the write queue at issue, and the
  LLC victim depends only on the domain's own entries, PLRU and LFSR.
- Snoop filter with sharer vectors and a back-invalidation buffer of 16
  shared and 64 migration entries.
- Migration engine with a constant hold time (1,296 cycles for an LLC
  block pair, 528 for a filter pair), a 64-line eviction buffer, atomic
  commit, and a domain flush that ends within a stated bound whatever the
  domain keeps sending.
- SECDED on tags, filter entries and data, with in-path data correction,
  poison, per-domain uncorrectable marks and error logs.
- Per-domain profiling counters in two banks, APB4 register file with a
  migration command queue, budgets and error logs, one interrupt.
- AXI4 256-bit memory port with a 16-entry write-back buffer and same-line
  ordering.

## Window constants

The migration engine owns one pipeline slot in eight, and every window
operation fills one slot, so a window holds its blocks for 8 cycles times the
number of slots that its worst case needs. The worst LLC chunk offset has four
lines of the migrated chunk in the source block and needs the destination row
as well. It takes two row reads and then two slots for each way (a move read
through the corrector and a move write), because the single-ported data array
allows one access a slot. The worst filter offset takes the same two row reads
and two masked row writes, and displaced entries go to the reserved
back-invalidation entries without a slot. Sixteen offsets and the close and
commit slots give the counts below. The close is made in a migration slot and
the hold ends one slot after the commit, so no alignment term is added. Every
window runs the whole schedule, so empty, clean, dirty and destination-full
blocks hold for the same time. The small build has the same 16 x 4 block, so
its constants are the same. `doc/microarchitecture.rst` gives the derivation
in full.

| Build | Slots an offset (LLC, filter) | Slots a window (LLC, filter) | Hold in cycles (LLC, filter) |
|---|---|---|---|
| large | 2 + 2 x 4 = 10, 4 | 16 x 10 + 2 = 162, 16 x 4 + 2 = 66 | 162 x 8 = 1,296, 66 x 8 = 528 |
| small | 10, 4 | 162, 66 | 1,296, 528 |

## Running

The test command, which continuous integration runs through `.ci/run`, is

```
make lint elab mutants formal test coverage
```

`make lint` runs Verilator with `-Wall` and slang on both builds and checks
the testbench's copy of the register header. `make elab` runs the synthesis
tool's elaboration check for latches, combinational loops, undriven and
multiply driven nets. `make test` runs the unit testbenches and the top-level
tests (`dv/tests/tests.txt` and `dv/tests/protocol.txt`, every test on both
builds unless its row says why not) in the simulator and in Verilator,
prints the measurements and leaves the coverage data of the Verilator runs in
`build/coverage/data`. `make coverage` reports the line, branch and
cover-point coverage of that data and fails below the targets in the
Coverage section of the test plan. `make mutants` runs the mutant rows of the
units listed in `dv/mutants/ci.txt`. `make formal` runs the proofs, a few at a
time, each with a wall-clock limit, and fails on any result but a pass.
`.ci/run` runs lint, elab, mutants and the proofs beside the tests, installs
the Debian packages it needs where they are missing and ends with one
`N passed, M failed` line.

Outside CI, `make test-macros` runs the top-level tests on the RAM macro
models, `make synth` synthesizes both builds at the slow corner,
`make netlist` runs each build's synthesized netlist in the simulator,
`make pnr` lays out the units listed in `syn/pnr_units.txt` (and
`make pnr-report` judges the reports that it left) and `make model` runs the
protocol models (it installs `rumur`). The commands of the team's tools are
in `tools/`.

## Measured results

Each figure below was printed by the make target named beside it, on both
builds unless the row says otherwise. The `make test`, `make coverage`,
`make mutants` and `make formal` figures come from one `.ci/run` of this
tree. The synthesis, netlist, layout and macro-model rows come from runs of
commit 033ddf7, whose RTL differs from this tree's only in two assertions.

| Target | Requirement | Measured | Target command |
|---|---|---|---|
| Read-hit latency, issue to first beat | exactly 9 cycles | 9 in every hit of every test, also for other domains' hits during a window | `make test` |
| LLC migration hold time (empty, clean, dirty and destination-full blocks, each under saturating traffic from seven other domains) | one constant, zero spread | 1,296 cycles in every case | `make test` (`mig_window_saturated`, `window_hold`) |
| Filter migration hold time, same cases | one constant, zero spread | 528 cycles in every case | `make test` (`mig_window_saturated`, `window_hold`) |
| All-hit lookups per cycle (four domains, reads and write-backs in equal shares, 4,000 cycles in steady state) | 7 per 8 (0.875) | 0.875 large; not met on the small build, 3,498 of 3,500 (0.8745, known issue) | `make test` (`all_hit_mix`) |
| Read-only hits per cycle (bound 0.5) | reported beside it | 0.472 large, 0.405 small | `make test` (`all_hit_mix`) |
| All-hit lookups per cycle from one domain alone | at most 0.5 (issue hold), at least the test plan's floor of 0.5 | 0.500 | `make test` (`hold_single_domain`) |
| Clean read misses per cycle, 80-cycle memory | at least 0.4 | 0.413 large, 0.410 small | `make test` (`miss_rate`) |
| All-hit lookups per cycle with the slowest data-in credit loop that the specification allows (4 cycles) | 7 per 8 (0.875) | 0.875 large; 3,498 of 3,500 small (known issue) | `make test` (`all_hit_mix_din_loop`) |
| FLUSH_DOMAIN time with the domain's cores sending at full rate | within the bound derived in the test plan | 4,860 of 8,132 cycles large, 4,250 of 5,944 small | `make test` (`flush_request_storm`) |
| A domain's outcomes beside another domain that keeps the write-back buffer full | A's hits, misses, victims and data equal to A's run alone, and at least 10 of A's fills completing with 15 writes open | 120 of 120 steps equal on both builds; 35 of 71 fills (large) and 36 (small) completed with 15 writes open | `make test` (`noninterference_full_buffers`) |
| Another domain's view when a domain's consecutive lines share or differ in chunk offset, and in set within a folded chunk | identical at the ports | identical in both pairs of runs (5,240 events large, 3,526 small) | `make test` (`hold_address_independent`) |
| Invalidation of a line that every core holds S, request to grant (UPGRADE; RD_UNIQUE with data from the LLC), cores answering in the next cycle | within 36 + 2 (k - 1) + d cycles: 97 large (k = 31), 49 small (k = 7) | 88 and 87 large, 39 and 40 small; snoops one every other cycle (60 and 12 cycles from first to last) | `make test` (`invalidate_all_sharers`) |
| A reservation write, PREADY to the request credit of the request that it lets take a tracker (a raise that the free trackers cover, and a lowering) | at most 8 cycles | 6 for a raise and 5 for a lowering on both builds | `make test` (`reservation_change_latency`) |
| A raise that the free trackers do not cover | waits until enough trackers retire, and no domain takes a tracker beyond its reservation meanwhile | no tracker given for over 400 cycles, until the first CompAck; the raised domain's read then went first, 11 cycles later | `make test` (`reservation_change_latency`) |
| A domain under its reservation while two others exhaust the tracker pool and the other reservations are changed 40 times | every WRITEBACK pulled within its idle wait plus 20 cycles (28), every read issued within its idle wait plus 211 (216) | longest 21 and 79 large, 19 and 69 small | `make test` (`reservation_hold`) |
| Same-set passes in the tag pipeline: one domain two cycles apart (the closest the issue hold allows), two logical chunks on one chunk, two domains in adjacent cycles, a domain's other block during its own window | the reference model's checks, read hits at 9 cycles, no two passes of one domain in adjacent cycles, A's outcomes equal alone and beside B | all pass on both builds, with no adjacent pair of one domain's passes; 1,065 and 1,188 read and write-back pairs, 3,424 and 4,135 pairs of two logical chunks, 359 and 393 pairs of two domains (large and small) | `make test` (`same_set_*`) |
| Worst setup slack at the slow corner, 3.0 ns | no negative slack | met: small +239.6 ps (static report), +54 ps (layout estimate); large +117.3 ps (static report), +72 ps (layout estimate); no failing endpoint | `make synth` |
| Synthesized netlist in the simulator, on the macro models: reset from unknown values, and `smoke_mix` (a read miss, a hit, a write-back and an LLC window) | every control output known from reset through the initialization sweep, the test passes | both checks pass on both builds | `make netlist` |
| Unit layouts, 3.0 ns, WC and BC corners, 60 ps setup and 20 ps hold uncertainty | every net routed, no DRC violation, no negative setup or hold slack, routed netlist equal to the RTL | met by `rl_profile`, `rl_mesh_port`, `rl_regs`, `rl_mem_if`, `rl_migrate`, `rl_binv_buf` and `rl_home` (small build) and by `rl_profile`, `rl_regs`, `rl_migrate`, `rl_binv_buf` and `rl_home` (large build). `rl_home` ran on the RTL of this tree. The others ran on commits whose sources for these units differ from this tree's only by unused configurations and one assertion, and the routed `rl_migrate` was proved again against this tree's RTL. `rl_tag_pipe`, `rl_snoop_filter` and `rl_data_array` are not laid out (known issue) | `make pnr` |
| Line and branch coverage of the RTL, and the test plan's cover points | 90% of lines and branches, every cover point | 98.4% of lines, 97.2% of branches; 147 of 147 cover-point bins, one written exclusion (simulation-only code) | `make coverage`, from the data of `make test` |
| Top-level tests with the RAM wrappers tiled from the macro models | every test passes | 188 of 203 runs in the simulator on commit 033ddf7; the 15 failures are the runs listed in `dv/tests/known_failures.txt` at that time or since, and `noninterference` on the small build, whose assertion was narrowed afterwards; tests added or changed since have not run on the macro models | `make test-macros` |
| Mutants of the units in CI (deliberate test bugs) | each killed, at most two waived | 27 killed, 2 waived (m22, m35), 1 proved equivalent (m19) of 30 live rows | `make mutants` |
| Formal proofs at the proof size | proved, a bounded proof with its depth | constant window, victim-pick non-interference and the register file's owner-write check proved unbounded; non-interference of the tag pipeline with both arrays bounded to 9 steps from any state of domain A, with A's LLC and filter evictions of valid lines compared from step 6 and the victim write-back at step 8; ownership, map entries and lines bounded to 15 steps from any state that meets the invariants, with the migration engine anywhere in a window, a flush or an owner write, and proved unbounded by k-induction outside CI; line and entry conservation in LLC and filter windows to 45 steps; covers reach LLC and filter migration commits, a release and a flush end inside the ownership bound (steps 4 to 14), and the commit of each kind of window | `make formal` |
| Protocol models (eight runs of two models, four mutants of the pipeline model) | no error, deadlock or invariant failure, each under five minutes | clean, the longest run 54 s; the mutants without the fill booking, the scrub margin, the issue hold and the carried-row forward each end with their error | `make model` |

## Known issues

A failing test stays in the suite and is listed in
`dv/tests/known_failures.txt`, so CI reports it without failing. The runs
listed there today are named in the rows below.

| Issue | Reason |
|---|---|
| All-hit throughput of the small build | The home never issues two passes of one domain in adjacent cycles, which takes the tag pipeline's P5-to-P4 loop off the clock path. With four domains of two cores each, the small build's `all_hit_mix` and `all_hit_mix_din_loop` reach 3,498 lookups in 4,000 cycles (target 3,500), because after a domain's read the next cycle can take only a write-back, and a cycle stays empty when the only write-backs waiting are of the same domain. A hold on the domain and the chunk offset reached 3,500 on both builds and 0.416 in `miss_rate`, but it was not taken, because it makes another domain's issue times depend on a domain's chunk offsets. See `doc/synthesis.rst`, Remaining paths. |
| A pass can wait behind many grants of one tracker | In `hold_turn_kept`, first passes of the flushed domain wait up to 527 cycles (large) and 484 (small), behind up to 20 grants of one other tracker, against the interface specification's one grant of each other tracker and the test plan's pass-issue term of 196 cycles. Passes of the other domains wait as long. With reads alone no pass waited more than 81 cycles, so the waits come with the mix of reads and write-backs rather than the issue hold. The flush still ends within its bound. |
| Layout of the tag pipeline | `make pnr` lays out the block unit by unit, because it is far past 40,000 cells, and the tag pipeline and its filter and data array levels are laid out at a layout configuration of 256 sets (`RlCfgLayoutSmall`, `RlCfgLayoutLarge`), whose full-size timing is that of `make synth`. None of the three was laid out on this tree. A trial of the small tag pipeline on the RTL before the clock fixes was stopped after global routing, 2 h 20 min in, with setup about 0 ps. Its clock tree had 506 ps to 841 ps of latency, and because the port delays assume no clock latency outside the unit, hold repair of its input paths added 102,363 buffers. A trial of the large one was stopped at the clock tree. The glue logic of `rl_llc_top` is not laid out, and every unit takes the block's port delays rather than budgets from its neighbours. See `doc/layout.rst`. |
| Netlist checks untimed and narrow | `make netlist` runs one test (`smoke_mix`) and the reset check on each build's netlist, without timing. |
| Formal proofs partly bounded | Non-interference of the tag pipeline (both arrays, B's table writes and migrations, the write queue and write-back buffer free in copy 1) starts both copies from one free state of domain A with no pass in flight and is bounded to 9 steps in CI, which take in A's first pass (a hit, a fill or an eviction of a valid line in either array) and the next. Its k-induction attempt of depth 10 passed its base case (10 steps) and ended in an induction counterexample from a row in flight that no run reaches, so the proof is not unbounded. The start state has two-bit tags, stored entries that are clean or marked uncorrectable, and empty stages, which the harness sets by naming internal registers of the tag pipeline. The data array is cut from the proof, and the trackers and back-invalidation answers are assumed equal for A in both copies. Ownership is bounded to 15 steps in CI from any state that meets its invariants; its k-induction task proves it unbounded in about 6 minutes but runs outside CI, and the base case (the invariants hold after reset) is argued in `doc/formal.rst`, not checked by a tool. Ownership assumes software rules that the block does not check: a slot is made resident only with its maps restored for the domain since the slot last held another domain and since the domain's last flush (the last clause goes beyond the interface specification), and no owner change takes away a mapped chunk's last column. Conservation in LLC and filter windows is bounded to 45 steps, which holds one window of each kind, and its unbounded attempts by k-induction and pdr were undecided. See `doc/formal.rst`. |
| Protocol models cut down | The message model has a one-entry write-back buffer in the home, and the pipeline model no longer checks three lines with the filter, or a write-back meeting a back-invalidation push as a window closes or opens. The fill booking and the scrub margin are shown to be needed only with a one-entry write queue, at which no corrected write-back is queued. Another domain's passes are modelled one at a time and without a migration, and the forward from a slot-7 operation at P5 to the next pass's lookup cannot fail in the model, which has no flush. See `doc/protocol_model.rst`. |
| Isolation limits that remain | Fills do not depend on the shared buffers. These outcomes still depend on other domains, and the interface specification lists them under the limits of isolation: the issue slots of the tag pipeline, which are granted round robin among every domain's passes; which of a domain's lines survive its own migration window depends on whether its fills in flight land before the close (`window_own_fill_timing` shows both outcomes); a filter victim needs one of the 16 shared back-invalidation entries; the scrub of a corrected read depends on the write queue's room; and the shared tracker pool closes while a raised reservation waits for free trackers. |
| A flush can wait on other domains' cores | A read hit whose filter update was deferred needs one of the 16 shared back-invalidation entries, which other domains' victims hold until their cores answer, and a flush of its domain waits for that update. The interface specification states it, and `flush_deferred_filter_update` measures it. |
| Migration of uncorrectable entries | An uncorrectable entry is never moved. It stays in the source block, or with a release or a flush it is invalidated and its line or sharer list is lost. The row read that finds it logs the loss and sets the domain's mark. |
| Owner writes alias out-of-range blocks | The register file checks only the domain of an owner write, and the tables take the low bits of its chunk and column. After a `TBL_INDEX` write whose chunk is past the build's last (its read is refused, but the index is kept), a `TBL_DATA` owner write changes the block that the low bits name, for example LLC chunk 40 of the small build writes chunk 8. The register specification lists no refusal for this. Found by reading the RTL while writing the ownership proof; not simulated. |
| Both mutant waivers used | m22 and m35 are waived as equivalent by reading (reasons in `dv/mutants/waivers.txt`), so the next survivor needs a test or a proof. The waiver of m35 depends on a snoop filter assertion (a pass at P5 never covers a corrected or broken way of the P4 lookup), which is checked in simulation only and covered by no proof. |
| Coverage of continuous assignments | Line coverage counts the arms of a `?:` in a continuous assignment but not an assignment without one, and the macro tiling module is covered only by its unit testbench, because the macro-model runs collect no coverage. See the test plan, section Coverage. |
| Checks outside CI | `make pnr`, `make synth`, `make netlist`, `make model` and `make test-macros` run outside CI, because each takes longer than CI's time. |
