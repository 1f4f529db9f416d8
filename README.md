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
architecture, and the testbench, proofs and protocol models check it. The
3.0 ns clock in synthesis and the layout of several units are not yet met,
and the known issues give their best figures.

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
  pulls its data before its lookup and takes one pipeline pass.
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
tree. The synthesis, netlist, layout and macro-model rows come from
runs of the trees named in their rows.

| Target | Requirement | Measured | Target command |
|---|---|---|---|
| Read-hit latency, issue to first beat | exactly 9 cycles | 9 in every hit of every test, also for other domains' hits during a window | `make test` |
| LLC migration hold time (empty, clean, dirty and destination-full blocks, each under saturating traffic from seven other domains) | one constant, zero spread | 1,296 cycles in every case | `make test` (`mig_window_saturated`, `window_hold`) |
| Filter migration hold time, same cases | one constant, zero spread | 528 cycles in every case | `make test` (`mig_window_saturated`, `window_hold`) |
| All-hit lookups per cycle (reads and write-backs in equal shares, 4,000 cycles in steady state) | 7 per 8 (0.875) | 0.875 | `make test` (`all_hit_mix`) |
| Read-only hits per cycle (bound 0.5) | reported beside it | 0.471 large, 0.405 small | `make test` (`all_hit_mix`) |
| Clean read misses per cycle, 80-cycle memory | at least 0.4 | 0.416 | `make test` (`miss_rate`) |
| All-hit lookups per cycle with the slowest data-in credit loop that the specification allows (4 cycles) | 7 per 8 (0.875) | 0.875 | `make test` (`all_hit_mix_din_loop`) |
| FLUSH_DOMAIN time with the domain's cores sending at full rate | within the bound derived in the test plan | 4,880 of 8,132 cycles large, 4,220 of 5,944 small | `make test` (`flush_request_storm`) |
| A domain's outcomes beside another domain that keeps the write-back buffer full | A's hits, misses, victims and data equal to A's run alone | 120 of 120 steps equal on both builds; the large run misses the test's own stress count (known issue) | `make test` (`noninterference_full_buffers`) |
| Worst setup slack at the slow corner, 3.0 ns | no negative slack | not met: small -108 ps (static report, 62 endpoints), +37 ps (layout estimate); large -53 ps (static report, 148 endpoints), +3 ps (layout estimate); the same in two runs of the tree before the fill booking was merged | `make synth` |
| Synthesized netlist in the simulator, on the macro models: reset from unknown values, and `smoke_mix` (a read miss, a hit, a write-back and an LLC window) | every control output known from reset through the initialization sweep, the test passes | both checks pass on both builds, on the RTL before the fill booking and the timing fixes | `make netlist` |
| Unit layouts, 3.0 ns, WC and BC corners | every net routed, no DRC violation, no negative setup or hold slack, routed netlist equal to the RTL | met by `rl_profile`, `rl_mesh_port`, `rl_regs`, `rl_mem_if`, `rl_migrate`, `rl_binv_buf` and `rl_home` (small build) and by `rl_profile`, `rl_regs` and `rl_migrate` (large build), on the RTL before the fill booking and the timing fixes; the rest are known issues | `make pnr` |
| Line and branch coverage of the RTL, and the test plan's cover points | 90% of lines and branches, every cover point | 98.4% of lines, 97.2% of branches; 147 of 147 cover-point bins, one written exclusion (simulation-only code) | `make coverage`, from the data of `make test` |
| Top-level tests with the RAM wrappers tiled from the macro models | every test passes | 167 of 167 runs in the simulator on both builds, on the RTL before the fill booking and the timing fixes; the tests added since have not all run on the macro models | `make test-macros` |
| Mutants of the units in CI (deliberate test bugs) | each killed, at most two waived | 27 killed, 2 waived (m22, m35), 1 proved equivalent (m19) of 30 live rows | `make mutants` |
| Formal proofs at the proof size | proved, a bounded proof with its depth | constant window, victim-pick non-interference and the register file's owner-write check proved unbounded; non-interference of the tag pipeline with both arrays bounded to 33 steps (37 outside CI, not finished); ownership, map entries and lines to 10 steps from any state that meets the invariants, line and entry conservation in LLC and filter windows to 45; covers reach a migration commit, a flush and the commit of each kind of window | `make formal` |
| Protocol models (five runs of two models) | no error, deadlock or invariant failure, each under five minutes | clean, with the checks of the fill booking and the victim read from the write queue | `make model` |

## Known issues

A failing test stays in the suite and is listed in
`dv/tests/known_failures.txt`, so CI reports it without failing. One run is
listed there today: `noninterference_full_buffers` on the large build.

| Issue | Reason |
|---|---|
| Both builds miss 3.0 ns in synthesis | After the RTL fixes of the snoop arbiter, the reservation change, the register file's reservation check, the request queue's tracker match, the migration plan, the profile adders and the filter's tracker check (now split between P3 and P4), the last tree measured fails by up to -108 ps (small, the tag pipeline's P5-to-P4 loop) and -53 ps (large, the allocation path from `rl_home_resv` through the request pick to the trackers). Each build met the clock on an earlier revision of those changes (large +50 ps, small +96 ps, static report), never both on one. Synthesis is deterministic, and any RTL change moves unrelated paths by tens of picoseconds. The tree with the fill booking has not been synthesized. The elaboration check warns that the filter reads the 48-entry tracker-active vector by a registered index that could pass its end; an assertion keeps the index in range. See `doc/synthesis.rst`. |
| Layout of the remaining units | `make pnr` lays out the block unit by unit, because it is far past 40,000 cells. Every layout ran on the RTL before the fill booking and the timing fixes, which touched `rl_home`, `rl_snoop_filter`, `rl_tag_pipe` and `rl_data_array`. The tag pipeline (176,691 cells and 462 macros, small build) stopped after macro placement, the snoop filter (small) was still routing when it was stopped, the data array (small) and the large home engine and tag pipeline were not run, and the large `rl_binv_buf` leaves 1,197 router DRC violations at macro pins after two attempts. Every unit takes the block's port delays, not budgets from its neighbours. See `doc/layout.rst`. |
| Netlist checks untimed and narrow | `make netlist` runs one test (`smoke_mix`) and the reset check on each build's netlist, without timing, on the RTL before the fill booking and the timing fixes. |
| Formal proofs partly bounded | Non-interference of the tag pipeline (both arrays, free layouts, B's table writes and migrations, the write queue and write-back buffer free in each copy) is bounded to 33 steps in CI, which take in a fill and a hit of A in both arrays. The first eviction of a valid line of A comes at step 33, and the 37-step task that takes it in did not finish in 23 minutes, so it runs outside CI. The data array is cut from the proof, and the trackers and back-invalidation answers are assumed equal for A in both copies. Attempts at an unbounded proof, made before fills booked their buffer room at issue, were undecided. Ownership is bounded to 10 steps from any state that meets its invariants, so no migration or flush completes within the bound; a cover reaches both, and the owners after each command are checked in simulation. Ownership assumes two software rules that the block does not check (a slot is made resident only with its maps restored for the domain, and no owner change takes away a mapped chunk's last column). Conservation in LLC and filter windows is bounded to 45 steps, which holds one window of each kind. Unbounded attempts at ownership and conservation by k-induction and pdr were undecided. See `doc/formal.rst`. |
| Protocol models cut down | The message model has a one-entry write-back buffer in the home, and the pipeline model no longer checks three lines with the filter, or a write-back meeting a back-invalidation push as a window closes or opens. Removing the fill booking or the scrub margin from a copy of the pipeline model is not caught at the model's size. See `doc/protocol_model.rst`. |
| Isolation limits that remain | Fills no longer depend on the shared buffers. Three outcomes still do, and the interface specification lists them under the limits of isolation: which of a domain's lines survive its own migration window depends on whether its fills in flight land before the close (`window_own_fill_timing` shows both outcomes), a filter victim needs one of the 16 shared back-invalidation entries, and the scrub of a corrected read depends on the write queue's room. |
| Stress count of `noninterference_full_buffers` on the large build | A's 120 steps are equal alone and beside B, but the test's own check of its stress sees 8 of the 10 fills that it requires to complete while 15 writes are open. The run is listed in `dv/tests/known_failures.txt`. |
| A flush can wait on other domains' cores | A read hit whose filter update was deferred needs one of the 16 shared back-invalidation entries, which other domains' victims hold until their cores answer, and a flush of its domain waits for that update. The interface specification states it, and `flush_deferred_filter_update` measures it. |
| Migration of uncorrectable entries | An uncorrectable entry is never moved. It stays in the source block, or with a release or a flush it is invalidated and its line or sharer list is lost. The row read that finds it logs the loss and sets the domain's mark. |
| Unmeasured effects of the timing fixes | One tracker now sends at most one snoop every other cycle, which slows an invalidation of many sharers, and a reservation change takes effect a cycle later. No test measures either, and the interface specification gives no latency for a reservation change. |
| Reservation changes out of order | A reservation change that waits behind the domain's own allocations can be applied after a later write of another domain's register, so for a few cycles the reservations in use can add up to more than 48 and a domain under its reservation can find no free tracker. The fault predates the timing fixes, which widen it by a cycle. It is bounded and was found by a stress run of `rl_home_resv` alone. See the design review, row T1. |
| Both mutant waivers used | m22 and m35 are waived as equivalent by reading (reasons in `dv/mutants/waivers.txt`), so the next survivor needs a test or a proof. |
| Coverage of continuous assignments | Line coverage counts the arms of a `?:` in a continuous assignment but not an assignment without one, and the macro tiling module is covered only by its unit testbench, because the macro-model runs collect no coverage. See the test plan, section Coverage. |
| Checks outside CI | `make pnr`, `make synth`, `make netlist`, `make model` and `make test-macros` run outside CI, because each takes longer than CI's time. |
