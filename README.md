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
| `doc/microarchitecture.rst` | units, pipeline stages, migration slot and window constants |
| `doc/design_review.rst` | faults found in the plan, their fixes and the tests that cover them |
| `doc/protocol_model.rst` | the Murphi models of the coherence protocol and their results |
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
  pool, an out-of-order request queue and per-line ordering.
- Snoop filter with sharer vectors and a back-invalidation buffer of 16
  shared and 64 migration entries.
- Migration engine with a constant hold time (1,296 cycles for an LLC
  block pair, 528 for a filter pair), a 64-line eviction buffer, atomic
  commit and domain flush.
- SECDED on tags, filter entries and data, with in-path data correction,
  poison and per-domain uncorrectable marks.
- Per-domain profiling counters in two banks, APB4 register file with a
  migration command queue, budgets and error logs, one interrupt.
- AXI4 256-bit memory port with a 16-entry write-back buffer and same-line
  ordering.

## Running

The test command, which continuous integration runs, is

```
make lint elab mutants test
```

`make lint` runs Verilator with `-Wall` and slang on both builds. `make elab`
runs the synthesis tool's elaboration check for latches, combinational loops,
undriven and multiply driven nets. `make test` runs the unit testbenches in
the simulator and in Verilator and the top-level tests in the simulator, and
prints the measurements. `make mutants` runs the mutant rows of the units
listed in `dv/mutants/ci.txt` (see `doc/mutants.rst`). Outside CI,
`make synth` synthesizes both builds at the slow corner and `make model` runs
the protocol models (it installs `rumur`). The commands of the team's tools
are in `tools/`.

## Measured results

Each figure below was printed by the make target named beside it, on the
large build unless the row says otherwise.

| Target | Requirement | Measured | Target command |
|---|---|---|---|
| Read-hit latency, issue to first beat | exactly 9 cycles | 9 in every hit of every test | `make test` |
| LLC migration hold time (empty, clean, dirty, destination full, other-domain traffic) | one constant, zero spread | 1,296 cycles in every case | `make test` (`window_hold`) |
| Filter migration hold time | one constant | 528 cycles | `make test` (`window_hold`) |
| All-hit lookups per cycle | 7 per 8 (0.875) | 0.588 (0.873 passes of all kinds) | `make test` (`all_hit_mix`) |
| Read-only hits per cycle (bound 0.5) | reported beside it | 0.474 | `make test` (`all_hit_mix`) |
| Clean read misses per cycle, 80-cycle memory | at least 0.4 | 0.417 | `make test` (`miss_rate`) |
| Worst setup slack at the slow corner, 3.0 ns | no negative slack | -153.8 ps large, -194.0 ps small (static report) | `make synth` |
| Mutants of the units in CI | each killed, at most two waived | 9 killed, 2 waived of 11 rows | `make mutants` |

## Known issues

Each failing test below stays in the suite and is listed in
`dv/tests/known_failures.txt`, so CI reports it without failing.

| Issue | Reason |
|---|---|
| `all_hit_mix` misses 7 lookups per 8 cycles (best 0.588) | A write-back takes two pipeline passes (lookup, then data), so a read and a write-back take three of the seven request slots. A write-back that pulls its data first and looks up once reached 0.860 in a trial, but it changes the specified answer to a refused write-back, so it was not taken. |
| `flush_under_traffic` fails | FLUSH_DOMAIN waits until the domain has no active tracker, and the domain's own requests, refused with errors, keep allocating trackers. The flush completes once the domain's traffic stops. |
| Synthesis misses 3.0 ns at the slow corner | Best figures -153.8 ps (large) and -194.0 ps (small) in the static report of `make synth`, measured before the last change to the reopen wake-up. The worst paths run between home tracker states, through the reservation counts, and through the P4 decode into the P5 action register. |
| No error-injection tests | The ports offer no way to inject a tag, filter or data error, so the uncorrectable-mark cases (`ecc_mark_migration`, `corrected_writeback_victim`) have no top-level test. The tag-pipeline unit testbench injects tag errors. |
| Tests not yet written | `cmd_nonresident_reject`, `regs_during_window`, `mig_sf_full_displace`, `mig_window_saturated` (see `doc/design_review.rst`). Only eight of the top-level tests also run on the small build. |
| Not yet built | SymbiYosys proofs, the coverage target and the layout (`make pnr`). The proof build does not elaborate the memory interface, which needs at least six write-back buffer entries. |
| Verilator in CI | CI runs the unit testbenches in both simulators and the top-level tests in the simulator only. The top-level testbench builds in Verilator, and most of its tests were run there by hand, not in CI. |
| Mutants outside CI | Twelve of the nineteen rows of units without their own unit testbench survive their top-level test (`doc/mutants.rst`). |
| Migration of uncorrectable entries | An uncorrectable entry is not moved by a window; with a release or a flush it is dropped, otherwise it stays in the source block. A filter window row read reports errors but writes nothing back. |

