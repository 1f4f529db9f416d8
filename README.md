# Rurutu-LLC

Rurutu-LLC is one slice of a shared last-level cache and its snoop filter for
a confidential-computing server processor. Both arrays are divided among
security domains in allocation blocks of 16 sets by 4 ways. A domain sees
only its own blocks, and a hardware engine migrates lines between blocks
when the hypervisor resizes a partition, holding the two blocks closed for a
fixed number of cycles. The partitioning follows "ElaCache: Fine-Grain
Dynamic Partitioning of LLCs and Coherence Directories in Multiprocessors"
(sections 4.2, 4.5 and 5).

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
make lint elab mutants test coverage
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
Coverage section of the test plan. `make mutants` runs the mutant rows of the units
listed in `dv/mutants/ci.txt`. `.ci/run` installs the Debian packages it needs
where they are missing and ends with one `N passed, M failed` line.

Outside CI, `make test-macros` runs the
top-level tests on the RAM macro models, `make formal` runs the proofs,
`make synth` synthesizes both builds at the slow corner, `make netlist`
runs each build's synthesized netlist in the simulator, `make pnr` lays out
the units listed in `syn/pnr_units.txt` and `make model` runs the protocol
models (it installs `rumur`). The commands of the team's tools
are in `tools/`.

## Measured results

Each figure below was printed by the make target named beside it, on both
builds unless the row says otherwise.

| Target | Requirement | Measured | Target command |
|---|---|---|---|
| Read-hit latency, issue to first beat | exactly 9 cycles | 9 in every hit of every test, also for other domains' hits during a window | `make test` |
| LLC migration hold time (empty, clean, dirty and destination-full blocks, each under saturating traffic from seven other domains) | one constant, zero spread | 1,296 cycles in every case | `make test` (`mig_window_saturated`, `window_hold`) |
| Filter migration hold time, same cases | one constant, zero spread | 528 cycles in every case | `make test` (`mig_window_saturated`, `window_hold`) |
| All-hit lookups per cycle (reads and write-backs in equal shares, 4,000 cycles in steady state) | 7 per 8 (0.875) | 0.875 | `make test` (`all_hit_mix`) |
| Read-only hits per cycle (bound 0.5) | reported beside it | 0.471 large, 0.405 small | `make test` (`all_hit_mix`) |
| Clean read misses per cycle, 80-cycle memory | at least 0.4 | 0.416 (large) | `make test` (`miss_rate`) |
| All-hit lookups per cycle with the slowest data-in credit loop that the specification allows (4 cycles) | 7 per 8 (0.875) | 0.875 | `make test` (`all_hit_mix_din_loop`) |
| FLUSH_DOMAIN time with the domain's cores sending at full rate | within the bound derived in the test plan | 4,970 of 8,132 cycles large, 4,220 of 5,944 small | `make test` (`flush_request_storm`) |
| Worst setup slack at the slow corner, 3.0 ns | no negative slack | not met: small -108 ps (static report, 62 endpoints), +37 ps (layout estimate); large -53 ps (static report, 148 endpoints), +3 ps (layout estimate); the same in two runs of the same tree | `make synth` |
| Synthesized netlist in the simulator, on the macro models: reset from unknown values, and `smoke_mix` (a read miss, a hit, a write-back and an LLC window) | every control output known from reset through the initialization sweep, the test passes | both checks pass on both builds | `make netlist` |
| Unit layouts, 3.0 ns, WC and BC corners | every net routed, no DRC violation, no negative setup or hold slack, routed netlist equal to the RTL | met by `rl_profile`, `rl_mesh_port`, `rl_regs`, `rl_mem_if` and `rl_migrate` (small build); `rl_binv_buf` fails with 716 router DRC violations; the home engine, tag pipeline and snoop filter not laid out | `make pnr` |
| Line and branch coverage of the RTL, and the test plan's cover points | 90% of lines and branches, every cover point | 98.3% of lines (3,306 of 3,362), 97.1% of branches (1,350 of 1,391); 144 of 147 cover-point bins, the three below missed | `make coverage`, from the data of `make test` |
| Top-level tests with the RAM wrappers tiled from the macro models | every test passes | 167 of 167 runs in the simulator on both builds (`smoke_mix`, added later, passed in a run of its own); the measurements were not compared with a behavioural run this time | `make test-macros` |
| Mutants of the units in CI | each killed, at most two waived | 27 killed, 2 waived (m22, m35), 1 proved equivalent (m19) of 30 live rows | `make mutants` |
| Formal proofs at the proof size | proved, a bounded proof with its depth | constant window, victim-pick non-interference and the register file's owner-write check proved unbounded; non-interference of the tag pipeline with both arrays bounded to 33 steps (37 outside CI, not finished); ownership, map entries and lines to 10 steps from any state that meets the invariants, line and entry conservation in LLC and filter windows to 32; covers reach a migration commit, a flush and the commit of each kind of window | `make formal` |
| Protocol models (five runs of two models) | no error, deadlock or invariant failure, each under five minutes | clean, 7 to 90 s of checking each on two threads | `make model` |

## Known issues

A failing test stays in the suite and is listed in
`dv/tests/known_failures.txt`, so CI reports it without failing. Three tests
are listed there today, `noninterference_full_buffers`,
`fill_retry_full_buffers` and `fill_retry_queued_read`, on both builds and in
both simulators (see the fill retention row below).

| Issue | Reason |
|---|---|
| Both builds miss 3.0 ns in synthesis | The snoop arbiter, the reservation change, the register file's reservation check, the request queue's tracker match, the migration plan and the profile adders were shortened in the RTL, and the filter's tracker check moved to P3. Each build met the clock on an earlier revision of those changes, but never both on one revision. The final tree fails by up to -108 ps (small, the tag pipeline's P5-to-P4 loop) and -53 ps (large, the allocation path from `rl_home_resv` through the request pick to the trackers). Synthesis is deterministic, and any change of the RTL moves unrelated paths by tens of picoseconds. The tracker check of the filter is not smaller than before (16 ways by 48 trackers). See "Remaining paths" in the synthesis guide. |
| Layout of the remaining units | `make pnr` lays out the block unit by unit, because it is far past 40,000 cells. Five units of the small build pass every check. `rl_binv_buf` passed on an earlier revision but now leaves 716 router DRC violations after two attempts, mostly from the hold buffers that the 60 ps clock uncertainty adds. The home engine, the tag pipeline with the snoop filter and data array, and the large build's units have not been laid out. The synthesized netlist has run only `smoke_mix` and the reset check, untimed (`make netlist`). See `doc/layout.rst`. |
| Formal proofs partly bounded | Non-interference of the tag pipeline (both arrays, free layouts, B's table writes and migrations, the write queue and write-back buffer free in each copy) is bounded to 33 steps in CI, which take in a fill and a hit of A in both arrays. The first eviction of a valid line of A comes at step 33, and the 37-step task that takes it in did not finish in 23 minutes, so it runs outside CI. The data array is cut from the proof, and the trackers and back-invalidation answers are assumed equal for A in both copies. Attempts at an unbounded proof, made before fills booked their buffer room at issue, were undecided. Ownership is bounded to 10 steps from any state that meets its invariants, so no migration or flush completes within the bound. A cover reaches both, and the owners after each command are checked in simulation. Ownership assumes two software rules that the block does not check (a slot is made resident only with its maps restored for the domain, and no owner change takes away a mapped chunk's last column). Conservation in LLC and filter windows is bounded to 32 steps, which holds one window of each kind. See `doc/formal.rst`. |
| Protocol models cut down | The message model has a one-entry write-back buffer in the home, and the pipeline model no longer checks three lines with the filter, or a write-back meeting a back-invalidation push as a window closes or opens. See `doc/protocol_model.rst`. |
| Fill retention depends on shared buffers | A memory fill whose victim is dirty is not kept in the LLC when the shared write-back buffer or write queue is full, so another domain's traffic can decide whether a later access hits. The interface specification lists it under the limits of isolation. Closing it needs a retried fill pass. The reference model already expects every fill to be kept except in a closed block, a flushed domain or after an AXI error, and the three fill retention tests fail on it today. With this check, 22 of the existing tests (among them `wbb_full`, `mig_wait_buffers`, `random_multi` and `noninterference`) were run in the simulator on both builds and 21 more on the small build, and all pass. The rest of the suite has not been run with it, and a failure there that reports a kept fill read again from memory is this issue (see the test plan, section Fill retention tests). |
| A flush can wait on other domains' cores | A read hit whose filter update was deferred needs one of the 16 shared back-invalidation entries, which other domains' victims hold until their cores answer, and a flush of its domain waits for that update. The interface specification states it, and `flush_deferred_filter_update` measures it. |
| Migration of uncorrectable entries | An uncorrectable entry is never moved. It stays in the source block, or with a release or a flush it is invalidated and its line or sharer list is lost. The row read that finds it logs the loss and sets the domain's mark. |
| Cover points not reached | Two bins of the test plan are reached by no test: backpressure on the inbound completion and data links. `inbound_link_hold` holds one inbound link for 400 cycles with up to 64 DATA answers due, and the block still never ran the other link out of credits. An UPGRADE from a core that no other core shares the line with is now reached by `upgrade_sole_sharer`, in which the core model upgrades from E. The test plan, section Cover points not reached, gives the reasons. `make coverage` fails on missed bins and has not been run again since the last fourteen tests were added. Line and branch coverage counts procedural code only, so continuous assignments are not measured, and the macro tiling module is covered only by the macro-model runs, which `make coverage` does not make. |
| Both mutant waivers used | m22 and m35 are waived as equivalent by reading (reasons in `dv/mutants/waivers.txt`), so the next survivor needs a test or a proof. |
| Checks outside CI | `make formal`, `make pnr`, `make model`, `make synth` and `make test-macros` run outside CI to keep it near ten minutes. |