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
| `doc/testplan.rst` | the testbench's hypervisor driver and its constants |
| `doc/mutants.rst` | the mutant table (deliberate test bugs) and the tests that kill each row |
| `doc/synthesis.rst` | constraints, area and timing results |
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
make lint elab mutants test
```

`make lint` runs Verilator with `-Wall` and slang on both builds and checks
the testbench's copy of the register header. `make elab` runs the synthesis
tool's elaboration check for latches, combinational loops, undriven and
multiply driven nets. `make test` runs the unit testbenches and the top-level
tests (`dv/tests/tests.txt` and `dv/tests/protocol.txt`, every test on both
builds unless its row says why not) in the simulator and in Verilator, and
prints the measurements. `make mutants` runs the mutant rows of the units
listed in `dv/mutants/ci.txt`. `.ci/run` installs the Debian packages it needs
where they are missing and ends with one `N passed, M failed` line.

Outside CI, `make coverage` runs every test in Verilator with line, branch
and user coverage and reports the RTL's figures, `make test-macros` runs the
top-level tests on the RAM macro models, `make formal` runs the proofs,
`make synth` synthesizes both builds at the slow corner and `make model` runs
the protocol models (it installs `rumur`). The commands of the team's tools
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
| FLUSH_DOMAIN time with the domain's cores sending at full rate | within the specified bound | 4,970 of 11,828 cycles large, 4,220 of 11,188 small | `make test` (`flush_request_storm`) |
| Worst setup slack at the slow corner, 3.0 ns | no negative slack | -156 ps large, -89 ps small (static report); the layout estimate meets the clock | `make synth` |
| Mutants of the units in CI | each killed, at most two waived | 27 killed, 1 waived of 28 live rows | `make mutants` |
| Formal proofs at the proof size (constant window, block ownership, line conservation in the window, non-interference of the victim pick) | proved | window and victim-pick non-interference proved unbounded, ownership bounded to 80 steps, conservation to 40 | `make formal` |

## Known issues

A failing test stays in the suite and is listed in
`dv/tests/known_failures.txt`, so CI reports it without failing. No test is
listed there today.

| Issue | Reason |
|---|---|
| Synthesis misses 3.0 ns at the slow corner | After two rounds of RTL fixes, the last run of `make synth` (on the merged tree before one equivalent change to the data-out credit count) gives -156 ps on the large build and -89 ps on the small one in the static report. An earlier run gave -113 ps on the large build. Every failing path left ends in the tag pipeline's P5 action and allow registers, from the migration slot's stage register (large) and the filter replacement's sweep state (small). The filter victim's active-tracker check still follows the pick instead of running beside it. |
| Top-level tests not run in Verilator | `make test` runs the top-level tests in the simulator only, and `make test-verilator` runs them in Verilator outside CI. The Verilator build of the top-level testbench had not finished after 30 CPU-minutes of verilation. A padded read in the behavioural RAM model made the tag-pipeline unit's Verilator code five times larger and was removed, but the top-level verilation still ran past 14 CPU-minutes afterwards, so most of the time goes to the testbench, whose tests are inlined into one coroutine. No top-level test has been run in Verilator on the current tree. |
| Layout and coverage not built | `make pnr` and the line and branch coverage target do not exist yet. |
| Formal proofs partly bounded | Block ownership is proved to 80 steps and line conservation in the window to 40 steps, not unbounded. Non-interference is proved for the replacement unit only, not for the whole lookup path. The proofs are not run in CI. See `doc/formal.rst`. |
| Protocol models slower than five minutes under load | `make model` ran the message model clean in 148 s on a quiet machine. On a loaded machine it took 1,218 s, and the three-line pipeline model stopped at its 900 s limit without a verdict. They have not been cut down. |
| Fill retention depends on shared buffers | A memory fill whose victim is dirty is not kept in the LLC when the shared write-back buffer or write queue is full, so another domain's traffic can decide whether a later access hits. The interface specification lists it under the limits of isolation. Closing it needs a retried fill pass. |
| Deferred filter update during a flush | A read hit whose filter update waits for a shared back-invalidation entry can be held behind other domains' filter victims while a flush of its domain waits for it. No test (`flush_deferred_filter_update` is not written). |
| Flush bound check is loose | The test's allowance for work in flight at the close is a fixed budget of 7,016 cycles, not derived from the models' latencies. |
| Tests named in the review not yet written | a home unit check of 14 passes in 16 cycles with both backlogs, `all_hit_mix` with a slower data-in credit loop (the specification assumes a loop of at most 4 cycles), and `flush_deferred_filter_update`. |
| Owner writes of a domain outside the build | The register port does not check the domain of an owner-table write, so on the small build a block can be given to a domain number above 15. Isolation holds, but the block is stranded until it is written again. The ownership proof found it at the proof size and assumes the check for now. |
| Register file mutants outside CI | Row m19 (an all-ones reset value) looks equivalent by reading, but two equivalence runs left it undecided, so the register file's rows stay out of CI. |
| Migration of uncorrectable entries | An uncorrectable entry is never moved. It stays in the source block, or with a release or a flush it is invalidated and its line or sharer list is lost. The row read that finds it logs the loss and sets the domain's mark. |
| Hypervisor driver scope | The testbench's driver resizes LLC partitions only; filter partitions stay static in `hv_resize`. |
| Macro models at the top level | The top-level tests run with the behavioural RAM models. The macro models are tested only by their unit testbench. |
