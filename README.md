# Rurutu-LLC

Rurutu-LLC is one slice of a shared last-level cache and its snoop filter for
a confidential-computing server processor. Both arrays are divided among
security domains in allocation blocks of 16 sets by 4 ways. A domain sees
only its own blocks, and a hardware engine migrates lines between blocks
when the hypervisor resizes a partition, holding the two blocks closed for a
fixed number of cycles. The partitioning follows "ElaCache: Fine-Grain
Dynamic Partitioning of LLCs and Coherence Directories in Multiprocessors"
(sections 4.2, 4.5 and 5).

This tree is release 1.0 with a new issue arbiter in the home engine and the
fixes that followed it. It contains the RTL of the large and small builds with
every unit and feature of the architecture, the testbench with its reference
model and hypervisor driver, the formal proofs, the protocol models, the
synthesis constraints and the unit layout scripts. The arbiter grants each
kind of tracker pass oldest first and bounds every pass's wait with no
exception, and every cycle that could book data-out cycles goes to a read
when one is allowed. Its grant bound is proved at a reduced size and
checked by assertions in every simulation. A tracker holds its line from its
first pass until its completion has left on the link, sleeps for a filter way
or a free back-invalidation entry included, and a first pass whose line got a
migration entry after the tracker's buffer check is turned back to the check.
The command registers keep only their fields, and the release of the reset is
timed in synthesis and in every unit layout. `make synth` meets the 3.0 ns
clock on both builds, by its layout estimate and in its static report, with
synthesis aimed at 90 % of the period, and `make pnr` passes every unit of
both builds. Every data loss and hang that a test has shown was mended or
its change taken back (design review), and no test is listed as a known
failure. A line or sharer list whose entry has an uncorrectable error can be lost when its block is released or flushed,
which is the error's own loss and is logged, and each wait that the known
issues name ends once the domain or the cores that it waits for act as the
interface specification requires.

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
| `doc/design_review.rst` | faults found in the architecture and in later changes, their fixes and the tests that cover them |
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
- Issue arbiter that grants each kind of pass oldest first, with a
  registered domain preference for the lookup rate and a count of overtakes
  for each waiting pass. A pass that younger passes have overtaken 47 times
  keeps them back, so while a pass waits the other trackers get at most 95
  passes in the slots in which it has what it needs, with no exception
  (interface specification, FLUSH_DOMAIN). In a cycle after a tracker pass in
  which every urgent pass is held, the room bookings of other domains may
  issue, so that the slot is not left empty.
- Data-out link shared by booked read data and forwarded memory fills: a
  read books its two link cycles before it issues, and while a fill waits
  the mesh port books no read that would take the fill's gap, so a fill
  starts within 9 cycles of having two free data-out credits, whatever reads
  other domains send.
- Fills kept whatever other domains do: a pass that can place a line books
  its room in the write-back buffer and the write queue at issue, and the
  LLC victim depends only on the domain's own entries, PLRU and LFSR.
- Snoop filter with sharer vectors and a back-invalidation buffer of 16
  shared and 64 migration entries. A request whose line gets a migration
  entry after its order check has its first pass turned back with no action,
  checks again and waits behind the entry, so the entry's BACK_INV snoops
  never overtake the request's grant, WB_DONE or ERROR.
- Migration engine with a constant hold time (1,296 cycles for an LLC
  block pair, 528 for a filter pair), a 64-line eviction buffer, atomic
  commit, and a domain flush that ended within the test plan's bound in every
  flush test, whatever the domain kept sending (the bound's pass-issue term
  is not met by every pass, see the known issues).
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
multiply driven nets, and elaborates each build's testbench with slang. `make
test` runs the unit testbenches and the top-level tests (`dv/tests/tests.txt`
and `dv/tests/protocol.txt`, every test on both builds unless its row says why
not) in the simulator and in Verilator, prints the measurements and leaves the
coverage data of the Verilator runs in `build/coverage/data`. `make coverage`
reports the line, branch and cover-point coverage of that data and fails below
the targets in the Coverage section of the test plan. `make mutants` runs the
mutant rows of the units listed in `dv/mutants/ci.txt`. `make formal` runs the
proofs, a few at a time, each with a wall-clock limit, and fails on any result
but a pass. `.ci/run` runs lint, elab, mutants and the proofs beside the
tests, installs the Debian packages it needs where they are missing and ends
with one `N passed, M failed` line.

Outside CI, `make test-macros` runs the top-level tests on the RAM macro
models, `make synth` synthesizes both builds at the slow corner,
`make netlist` runs each build's synthesized netlist in the simulator,
`make pnr` lays out the units listed in `syn/pnr_units.txt` (and
`make pnr-report` judges the reports that it left) and `make model` runs the
protocol models (it installs `rumur`). `make formal-issue` runs the issue
arbiter's slot-bound proof at 4 trackers, which has not been decided (known
issues). `make formal-equiv` proves the restructured issue arbiter equal to the
one before it at 3 and 4 trackers, with this tree's booking-cycle rule applied
to the earlier one, and it reads the earlier one from the repository's
history, which a shallow clone may lack. The commands of the team's tools are
in `tools/`.

## Measured results

Each figure below was printed by the make target named beside it, on both
builds unless the row says otherwise. `.ci/run` on a clean clone of commit
a31de1d, whose RTL and testbench are those of this tree, with an empty home
folder passed with 605 checks and no failure in 4,155 s, on a machine that ran
`make pnr` beside it, with the same coverage (98.5 % lines, 97.5 % branches,
147 of 147 bins), 39 mutants killed and all 11 proofs. The coverage and
mutant rows and the rows of `all_hit_mix`, `miss_rate`, `flush_request_storm`,
`hold_turn_kept`, `reservation_hold` and the random all-hit tests were checked
against the log of the same command on commit 7828974, whose RTL and
testbench are the same.
The other `make test` figures come from the log of the same command on commit
0fd7555, before the issue arbiter's held-room rule. The
synthesis, netlist and layout rows name their commits. The macro-model and
protocol-model rows come from earlier commits, as each row says.

| Target | Requirement | Measured | Target command |
|---|---|---|---|
| Read-hit latency, issue to first beat | exactly 9 cycles | 9 in every hit of every test, also for other domains' hits during a window | `make test` |
| LLC migration hold time (empty, clean, dirty and destination-full blocks, each under saturating traffic from seven other domains) | one constant, zero spread | 1,296 cycles in every case | `make test` (`mig_window_saturated`, `window_hold`) |
| Filter migration hold time, same cases | one constant, zero spread | 528 cycles in every case | `make test` (`mig_window_saturated`, `window_hold`) |
| All-hit lookups per cycle (four domains, reads and write-backs in equal shares, 4,000 cycles in steady state) | 7 per 8 (0.875) | 0.875 on both builds (3,500 lookups in 4,000 cycles) | `make test` (`all_hit_mix`) |
| Read-only hits per cycle (bound 0.5) | reported beside it | 0.471 large, 0.405 small | `make test` (`all_hit_mix`) |
| All-hit lookups per cycle with two domains, same mix | reported, no target | 0.875 large, 0.875 small | `make test` (`all_hit_mix_two_domains`) |
| All-hit lookups per cycle from one domain alone | at most 0.5 (issue hold), at least the test plan's floor of 0.5 | 0.500 | `make test` (`hold_single_domain`) |
| All-hit lookups with random lines and every request credit in use, reads all RD_UNIQUE (`all_hit_random_full_queue`) or half RD_SHARED (`all_hit_random_shared`) | 3,500 in every 4,000-cycle window | 3,500 in every window of the 18 listed runs (both builds) in both simulators. 12 of them are seeds at which the arbiter without the held-room rule counted 3,499 in one window, 15 of 768 runs at seeds 1 to 192 in Verilator | `make test` (`all_hit_random_full_queue`, `all_hit_random_shared`) |
| Clean read misses per cycle, 80-cycle memory | at least 0.4 | 0.416 on both builds | `make test` (`miss_rate`) |
| All-hit lookups per cycle with the slowest data-in credit loop that the specification allows (4 cycles) | 7 per 8 (0.875) | 0.875 on both builds | `make test` (`all_hit_mix_din_loop`) |
| FLUSH_DOMAIN time with the domain's cores sending at full rate | within the bound derived in the test plan | 4,800 of 14,160 cycles large, 4,185 of 11,972 small | `make test` (`flush_request_storm`) |
| Wait of the flushed domain's first passes beside other domains' traffic | at most 95 passes of other trackers, write-backs within 5,221 cycles, reads within 1,179 | at most 55 passes large and 36 small, write-backs 63 and 41 cycles, reads 11 and 23, and the flush 4,815 of 12,568 cycles large, 4,115 of 11,490 small | `make test` (`hold_turn_kept`) |
| A domain's outcomes beside another domain that keeps the write-back buffer full | A's hits, misses, victims and data equal to A's run alone, and at least 10 of A's fills completing with 15 writes open | 120 of 120 steps equal on both builds, with 31 of 71 fills (large) and 43 (small) completed with 15 writes open | `make test` (`noninterference_full_buffers`) |
| Another domain's view when a domain's consecutive lines share or differ in chunk offset, and in set within a folded chunk | identical at the ports | identical in both pairs of runs (14,420 port events of B and 3,464 timing events of A large, 10,096 and 5,760 small) | `make test` (`hold_address_independent`) |
| Invalidation of a line that every core holds S, request to grant (UPGRADE, and RD_UNIQUE with data from the LLC), cores answering in the next cycle | within 36 + 2 (k - 1) + d cycles, 97 large (k = 31) and 49 small (k = 7) | 88 and 87 large, 39 and 40 small, with one snoop every other cycle | `make test` (`invalidate_all_sharers`) |
| A reservation write, PREADY to the request credit of the request that it lets take a tracker (a raise that the free trackers cover, and a lowering) | at most 8 cycles | 6 for a raise and 5 for a lowering on both builds | `make test` (`reservation_change_latency`) |
| A raise that the free trackers do not cover | waits until enough trackers retire, and no domain takes a tracker beyond its reservation meanwhile | no tracker given until the first CompAck, over 400 cycles later, and the raised domain's read went first, 11 cycles after it | `make test` (`reservation_change_latency`) |
| A domain under its reservation while two others exhaust the tracker pool and the other reservations are changed 40 times | every WRITEBACK pulled within its idle wait plus 20 cycles (28), every read issued within the bound derived in the test plan (1,199) | longest 19 and 45 large, 20 and 50 small | `make test` (`reservation_hold`) |
| Same-set passes in the tag pipeline (one domain two cycles apart, two logical chunks on one chunk, two domains in adjacent cycles, a domain's other block during its own window) | the reference model's checks, read hits at 9 cycles, no two passes of one domain in adjacent cycles, A's outcomes equal alone and beside B | all pass on both builds, with no adjacent pair of one domain's passes, in 847 and 882 read and write-back pairs, 3,159 and 4,184 pairs of two logical chunks and 347 and 351 pairs of two domains (large and small) | `make test` (`same_set_*`) |
| Owner writes past the build's chunks (small build, LLC chunks 32 to 127 and filter chunks 64 to 127) | refused with PSLVERR after two wait states, no block closed, no entry changed, one `ErrRegister` event; map writes past the count refused after 8 to 15 wait states (a table access) | refused in every case on the small build (8 owner writes after 2 wait states, 8 map writes after 8 to 15, both ends reached), every owner entry as written. The large build's fields name no chunk past its tables | `make test` (`owner_index_range`, `unit/regs`) |
| Profile counts over back-to-back intervals at the all-hit rate | the reference model's counts, summed over 14 intervals | equal on both builds | `make test` (`prof_interval`) |
| Write-queue races of protocol cases 11 and 12, rounds in which the raced data was still queued when its way was read | at least one round in each count, every line reads back | `window_takes_queued_write` 3 of 16 on both builds, `allocation_busy_way` 8 and 5 on the large build and 8 and 6 on the small one | `make test` (`window_takes_queued_write`, `allocation_busy_way`) |
| A domain's misses while every other core sends read hits | each request completes within the bound derived in the test plan, 1,452 cycles for a read and 11,535 large or 11,103 small for a WRITEBACK | met at seeds 90 and 5, the longest read 187 cycles large and 191 small, the longest WRITEBACK 146 and 100 | `make test` (`miss_under_hit_stream`) |
| Worst setup slack at the slow corner, 3.0 ns, with the reset's release timed | no negative slack | met on commit 857c0b1, whose RTL is that of this tree: small 179.0 ps in the static report and 356 ps by the layout estimate, large 284.3 ps and 357 ps, no failing endpoint (synthesis aimed at 2.7 ns, see Synthesis) | `make synth` |
| Synthesized netlist in the simulator on the macro models, reset from unknown values and `smoke_mix` (a read miss, a hit, a write-back and an LLC window) | every control output known from reset through the initialization sweep, the test passes | 4 of 4 checks passed on both builds with the netlists of commit 857c0b1 | `make netlist` |
| Unit layouts at 3.0 ns, WC and BC corners, 60 ps setup and 20 ps hold uncertainty, with the reset's release timed | every net routed, no DRC violation, no negative setup, hold, recovery or removal slack, routed netlist equal to the RTL | met by all 20 units of both builds (the eight units of `rl_llc_top` and the filter and data array alone, on each build) in one run of `make pnr` on a clean clone of commit a31de1d, every routed netlist proved equal. Least setup slack 152.5 ps (small `rl_snoop_filter`), least hold slack 9.6 ps (small `rl_tag_pipe` at the slow corner). The port delays are counted from a register of median clock latency in each unit after the clock tree, and the tag pipeline and its levels are laid out at 256 sets. The Layout guide lists each unit and its figures | `make pnr` |
| Line and branch coverage of the RTL, and the test plan's cover points | 90% of lines and branches, every cover point | 98.5% of lines and 97.5% of branches, 147 of 147 cover-point bins, one written exclusion (simulation-only code), on commit 7828974 | `make coverage`, from the data of `make test` |
| Top-level tests with the RAM wrappers tiled from the macro models | every test passes | 246 of 252 runs passed in the simulator on commit 9a6096d, and the 6 runs of `all_hit_random_windows`, then a listed known failure, failed as listed. The push sweeps merged after that commit were not run on the macro models | `make test-macros` |
| Mutants of the units in CI (deliberate test bugs) | each killed, at most two waived | 39 killed, 1 waived (m35) and 3 proved equivalent (m19, m39, m40) of 43 live rows, 6 more retired as line-gone, in `.ci/run` on commit 7828974 | `make mutants` |
| Formal proofs at the proof size | proved, a bounded proof with its depth | constant window, victim-pick non-interference and the owner-write check proved unbounded. Tag pipeline non-interference bounded to 9 steps from any state of domain A. Ownership bounded to 15 steps from any state that meets the invariants, and proved unbounded by k-induction outside CI. Line and entry conservation in LLC and filter windows bounded to 45 steps. Covers reach each kind of commit, a release and a flush end. The issue arbiter's grant bound is proved unbounded at 3 and 4 trackers and its slot bound at 3 trackers. The slot bound at 4 trackers is undecided and runs outside CI (known issue) | `make formal` |
| Protocol models (seven runs of two models, four mutants of the pipeline model) | no error, deadlock or invariant failure, each under five minutes | clean, the longest run 31 s at a load average near 15, and the mutants without the fill booking, the scrub margin, the issue hold and the carried-row forward each end with their error, on commit 99ec6e9; not run on this tree, whose models are unchanged | `make model` |

## Known issues

A failing test stays in the suite and is listed in
`dv/tests/known_failures.txt` with the failure that it shows, so CI reports
it without failing. A listed test that fails in any other way, or runs out
of time, still fails CI. No test is listed there on this tree.

| Issue | Reason |
|---|---|
| Write-backs wait behind reads | A cycle that could book goes to a read whenever one is allowed, so while reads and write-backs both wait, write-backs get 6 of every 16 cycles and wait longer than reads, within the wait bound. One domain alone issues its waiting reads before its write-backs, which wait until they turn urgent after 47 overtakes (the unit bench's one-domain backlog issues 8 reads and no write-back in 16 cycles). In `window_takes_queued_write` the target's write-back pass comes 22 to 43 cycles after its release instead of 19 or 20, which the test's aim follows less closely, so it reaches its race in 3 of 16 rounds on each build at seed 63 (design review, row X3). |
| Flush bound with kept-back passes | The FLUSH_DOMAIN bound counts each pass-issue term from the pass's readiness. A pass kept back by an older overtaken pass, which can be another domain's, also waits for that pass, and the bound's W now names that wait in words without a figure. The proof of the slot bound found one more kind of idle slot that the derivation leaves out (see Issue wait bound proved at a reduced size only). `hold_turn_kept`, `reservation_hold` and `miss_under_hit_stream` apply the terms from readiness. |
| Issue wait bound proved at a reduced size only | The grant bound (T - 1) + (K + 1) is proved unbounded at 3 and 4 trackers with K = T - 1, and the slot bound 2 (T + K + 1) + 1 at 3 trackers only (`make formal`). At 4 trackers the slot bound's job `issue_slots_t4` (`make formal-issue`, outside CI) was undecided after 25 minutes of abc pdr on the arbiter before its restructure, and after 60 minutes (frame 10) on an earlier form of this tree's rule for held urgent passes, and it has not been run on this tree's arbiter. The proof found a kind of idle slot that the derivation in the interface specification (FLUSH_DOMAIN) leaves out: the slot after a younger pass's grant that the arbiter does not count as an overtake, in which an older pass turns urgent and keeps the waiting pass back. No slot count above the bound was found. The slot proofs assume the invariants that the grant proofs of the same size prove. At 48 trackers both bounds rest on the derivation and on the concurrent assertions in `rl_home_issue` and `rl_check_issue`, which every top-level simulation runs. The restructured arbiter is proved to grant exactly as the one before it at 3 and 4 trackers only (`make formal-equiv`), with this tree's booking-cycle and held-room rules applied to the earlier one by rule files. The proofs count grants and slots, not the intervals without room of the room-booking term, which a simulation counter in `rl_home_issue` checks instead. See Formal proofs. |
| Held urgent passes of two domains | The room bookings of other domains pass the urgent passes only when every urgent pass is held. When urgent passes of two domains wait and one of them is held, it still keeps back the younger room bookings, and the slot can stay empty. No run of the random all-hit tests showed it. |
| Issue slot proof's run time varies with load | `issue_slots_t3` took 12 minutes 18 seconds at a load average of 7 to 19, against CI's limit of 3,600 s, with its harness taking its own checks (port history, age order, arbiter copies) as given, as the grant proofs prove them. Before that change it took 25 minutes 12 seconds on a quiet machine. With the checks assumed, one run at a load average of 75 to 85 was stopped undecided after 23 minutes, so the run time still varies widely with load. In `.ci/run` on commit f83cd31, before that change, it passed in 18 minutes 56 seconds beside the tests. The slot bound is not k-inductive with the present invariants, so it still needs the model checker. See Formal proofs. |
| Long wait term for passes that book room | A fill, write-back or RD_SHARED snoop-data pass may wait 229 + 96 x 52 = 5,221 cycles, because each interval without write-queue room ends only at the age-limit bubble. The term assumes a write-back buffer that is not full, since that buffer's room depends on memory's write responses. The flush bounds grow to 14,160 cycles (large) and 11,972 (small). |
| Arbiter mutant proved at a reduced size | Of the four rows drawn from `rl_home_issue` on their own (m37 to m40), m37 and m38 are killed and m39 and m40 are proved equivalent. The m40 proof runs at four trackers, not at the builds' 48, because at 48 the synthesis self-check of its copy leaves 2 of 1,529 word steps only simulated. m39 is equivalent only because each tracker drives the four copies of its fresh flag equal, which its proof ties through a wrapper. See Mutation check, section Issue arbiter. |
| Unit layouts | `make pnr` lays out the block unit by unit, and the tag pipeline with its levels at 256 sets, whose full-size timing is that of `make synth`. Each unit counts the block's port delays from a register of median clock latency inside it, which assumes that the neighbouring units' registers see about the same clock latency. The delays are not budgets from the neighbours, the glue logic of `rl_llc_top` is not laid out, and a path straight from an input port to an output port loses the reference pin's early-to-late spread (up to about 40 ps). Each unit's reset tree is timed from its own `rst_ni` port, so the tree from the block's one port to every register is not timed, and `repair_design` builds it as a chain of buffers. See Layout. |
| Small tag pipeline's hold margin | The small build's tag pipeline is laid out at 38 % utilization and meets hold at the slow corner by 9.6 ps, on the data array's paths from a macro through one gate to its read-hold registers. At 40 % it did not route, and at three lower figures those paths missed hold at the slow corner, so a small change of the netlist can make this layout fail (Layout guide, The flow settings). |
| Netlist checks untimed and narrow | `make netlist` runs one test (`smoke_mix`) and the reset check on each build's netlist, without timing. |
| Formal proofs partly bounded | Non-interference of the tag pipeline (both arrays, B's table writes and migrations, the write queue and write-back buffer free in copy 1) starts both copies from one free state of domain A with no pass in flight and is bounded to 9 steps in CI, which take in A's first pass (a hit, a fill or an eviction of a valid line in either array) and the next. It is not proved unbounded. Three k-induction attempts of depth 10 passed their base case and were undecided: two ended in induction counterexamples that no run reaches (a row in flight, then the harness's setup phase), and the third, with proved assertions that tie the rows carried through the pipeline to the stored rows, was stopped after 62 minutes. The start state has two-bit tags, stored entries that are clean or marked uncorrectable, and empty stages, which the harness sets by naming internal registers of the tag pipeline. The data array is cut from the proof, and the trackers and back-invalidation answers are assumed equal for A in both copies. Ownership is bounded to 15 steps in CI from any state that meets its invariants. Its k-induction task proves it unbounded in about 6 minutes but runs outside CI, and the base case (the invariants hold after reset) is argued in the Formal proofs guide, not checked by a tool. Ownership assumes software rules that the block does not check. A slot is made resident only with its maps restored for the domain since the slot last held another domain and since the domain's last flush and no owner change takes away a mapped chunk's last column. Conservation in LLC and filter windows is bounded to 45 steps, which holds one window of each kind, and its unbounded attempts by k-induction and pdr were undecided. See Formal proofs. |
| Protocol models cut down | The message model has a one-entry write-back buffer in the home, and the pipeline model no longer checks three lines with the filter, or a write-back meeting a back-invalidation push as a window closes or opens. The fill booking and the scrub margin are shown to be needed only with a one-entry write queue, at which no corrected write-back is queued. Another domain's passes are modelled one at a time and without a migration, and the forward from a slot-7 operation at P5 to the next pass's lookup cannot fail in the model, which has no flush. See Protocol models. |
| Isolation limits that remain | Fills do not depend on the shared buffers. These outcomes still depend on other domains, and the interface specification lists them under the limits of isolation: the issue slots of the tag pipeline, which are granted oldest first among every domain's passes within the wait bound, which of a domain's lines survive its own migration window (it depends on whether its fills in flight land before the close, and `window_own_fill_timing` shows both outcomes), a filter victim's need for one of the 16 shared back-invalidation entries, the scrub of a corrected read, which depends on the write queue's room, and the shared tracker pool, which closes while a raised reservation waits for free trackers. |
| Forwarded fills take read slots | While a memory fill waits for its two data-out link cycles, the mesh port books no read that would take them, so read hits issue less often beside other domains' misses. In `miss_under_hit_stream` at seed 90 the other domains' read grants are 0.459 a cycle (large) and 0.458 (small). The review of the change measured 0.469 and 0.470 without the rule, in Verilator (design review, row G5). The data-out link and its bookings are shared among all domains, as the interface specification's limits of isolation state. |
| A flush can wait on other domains' cores | A read hit whose filter update was deferred needs one of the 16 shared back-invalidation entries, which other domains' victims hold until their cores answer, and a flush of its domain waits for that update. The interface specification states it, and `flush_deferred_filter_update` measures it. |
| Migration of uncorrectable entries | An uncorrectable entry is never moved. It stays in the source block, or with a release or a flush it is invalidated and its line or sharer list is lost. The row read that finds it logs the loss and sets the domain's uncorrectable mark for that array and chunk offset, so the domain's requests there complete with ERROR until FLUSH_DOMAIN clears it (interface specification). The loss comes from the uncorrectable error itself and is reported, not silent. |
| One mutant waiver used | m35 is waived as equivalent by reading (reason in `dv/mutants/waivers.txt`), and one more survivor may be waived with its reason. The waiver depends on a snoop filter assertion (a pass at P5 never covers a corrected or broken way of the P4 lookup), which is checked in simulation only and covered by no proof. |
| Checks that reach less than they seem | Line coverage counts the arms of a `?:` in a continuous assignment but not an assignment without one, and the macro tiling module is covered only by its unit testbench, because the macro-model runs collect no coverage (test plan, section Coverage). No test returns data-out credits later than the cycle after a beat, and the premise on which the data-out gap search dropped its rule for a pending second beat (no forward is offered in the cycle after one starts) is checked by a simulation assertion in `rl_mesh_port` only (design review, row G4). The reference model counts a fill's placement at its first pass, so a pass that a closed block turns back is counted up to a window before the line is placed. The finish without a filter entry of a later pass at a filter-marked miss is checked by the home unit testbench and by assertions, with no directed top-level test (design review, rows O1 to O3). The wait of a second back-invalidation entry of a line has one directed top-level test, `binv_second_entry`. |
| Checks outside CI | `make pnr`, `make synth`, `make netlist`, `make model` and `make test-macros` run outside CI to keep CI within its time, and `make formal-issue` runs outside it because its proof has not been decided. `make formal-equiv` runs outside CI because it needs the commit of the earlier issue arbiter in the clone. On this tree `make synth`, `make netlist` and `make pnr` were run, and `make formal-equiv` on its RTL. `make test-macros`, `make model` and `make formal-issue` were not (see Measured results). |
