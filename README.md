# Artvin-HJ

Release 1.0 (`VERSION` register 0x00010000). The known issues at the end
say what it still misses. The repository also holds the first companion
block, the group-by aggregation engine, described under "Group-by engine",
and the specification of the second, the radix partitioner, described under
"Radix partitioner".

Artvin-HJ is an in-memory hash join engine for 64-bit keys. It takes 16-byte
(key, payload) tuples four per cycle on an AXI4-Stream input, keeps its hash
table in 16 HBM pseudo-channels behind AXI4 manager ports, and returns join
results four per cycle on an AXI4-Stream output. Each tuple is hashed once at
the input and steered to the one channel that holds its bucket, so the 16
channels work independently.

```
 s_axis 512b -> ingress + hash -> predicate -> Bloom -> router -+-> channel 0 -> m_axi[0]
 4 tuples/beat  4 lanes, 6 stages   (opt.)     (opt.)   4 -> 16  |   build engine, probe engine,
                                                                 |   bucket RAM, port mux
                                                                 +-> channel 1 .. 15 -> m_axi[1..15]
                                                                 |
 m_axis 512b <- result collector <- 16 result queues <-----------+
 s_axil -> control: job registers, phases, drain, stop, errors, counters -> irq
```

## Features

- Inner, left-semi, left-anti and count-only joins, four tuples per cycle in
  and four records per cycle out.
- Per-batch end markers with probe, match and emitted counts, up to 16
  batches open.
- Build with in-flight merging of inserts to one bucket (64 entries per
  channel) and overflow chains from a per-channel bump-pointer region.
- Probe with 64 bucket reads in flight per channel, probes joining reads in
  flight, and chains followed on the same entry.
- Optional 1 Mibit blocked Bloom prefilter (16 banks, four lookups per cycle)
  and optional probe predicate on the payload's low 32 bits.
- Abort with drain, error capture (SLVERR, DECERR, exhausted overflow region,
  overlong chain, a next address outside the channel's overflow region,
  which is never read nor copied down a chain by a spill), 48-bit job
  counters and one interrupt.
- AXI4-Lite registers, described for software in `sw/avh_regs.h`, with the
  release number in `VERSION`.
- Registered ports: two-entry slices on the memory and register ports, an
  output register with a skid entry on the result stream, and an input
  stage on the tuple stream whose `TREADY` is decided a cycle ahead. Every
  `READY` and `VALID` leaves from a flop and every input enters one. During
  a drain the rest of a batch is taken at most every other cycle.
- Drain and stop complete on one snapshot of every unit's idle term, taken
  while the input is held.

The specification is `doc/interface.rst`. The microarchitecture is in
`doc/architecture.rst`, the review findings in `doc/design_review.rst` and
the test plan in `doc/verification.rst`.

## Builds

Two configurations ship. `avh_hash_join` with `avh_pkg::AvhCfgDefault` is the
default build with the Bloom filter and the predicate. `avh_hash_join_reduced`
is the build without them. Lint, elaboration and tests run on both.

The layout and the gate-level runs take the whole block at a reduced size,
`avh_pkg::AvhCfgLayout` (2 channels, 16 entries, 32 slots, Bloom filter and
predicate on), through the wrapper `layout/avh_hash_join_layout.sv`. The full
size (2.3 million cells) is synthesized and timed only.

## Use

| command | what it runs |
|---|---|
| `make test` | unit and top-level tests of the join's two builds and of the group-by, including the throughput runs, in the simulator and in the coverage builds (the test command of CI) |
| `make perf-extra` | the join's two throughput runs without a target (`perf_probe_b256`, `perf_probe_bloom`) from `dv/tests/extra.list` (outside CI) |
| `make lint` | Verilator `-Wall` and slang on the join's two builds and on the group-by |
| `make elab` | synthesis read of the join's two builds and of the group-by: no latch, loop, undriven or multiply driven net |
| `make coverage` | line and branch coverage of each block from the runs of `make test` in Verilator, running any that is missing |
| `make formal` | SymbiYosys proofs at two channels and four entries |
| `make formal-slow` | the probe read and freeing bounds at a memory latency of 4 (outside CI) |
| `make formal-idle-bugs` | the engine idle proofs on copies of the engines with one idle term removed each (outside CI) |
| `make mutants` | `make mutants-equiv`, then the one-line RTL faults of `scripts/mutants/mutants.tsv` against their tests, 31 of the join and 30 of the group-by (`ONLY=` picks faults by ID) |
| `make mutants-equiv` | proofs that the waived mutants m18 (eqy), m27 (SymbiYosys) and m44 (Yosys) equal the design |
| `make model` | Murphi models of the join's build and probe protocols and of the group-by's aggregation protocol (outside CI, needs the rumur package) |
| `make synth` | synthesis of the join's default build and then of the group-by at full size for ASAP7 at 575 MHz, with cells, flops and macros per unit (outside CI, about 13 GB of memory; `make synth-join` and `make synth-gb` run one block) |
| `make pnr` | release flow of the join and then of the group-by at their layout sizes: synthesis, place and route at the slow and fast corners, sign-off checks, equivalence of the synthesized and routed netlists with the RTL, and the gate-level runs (outside CI; `make pnr-join` and `make pnr-gb` run one block) |
| `make gatesim` | the join's synthesized layout-size netlist runs `smoke`, and the reset bench from unknown state (outside CI; `make gatesim-gb` for the group-by) |

`.ci/run` runs lint, elab, test with the formal proofs in the same pool,
coverage and mutants, and prints the wall time and CPU time of each step and
the total CPU time. Tool-specific commands are kept in `tools/`, whose README
says which tool runs each step.

## Measured results

Throughput is tuples divided by cycles from the first beat accepted to the
last end marker of the phase. The runs use the memory model with latency drawn
from 100 to 200 cycles per transaction, always-ready memory channels, an
always-valid source and an always-ready sink, 2^14 buckets per channel and
batches of 4,096 tuples. All figures come from `make test` (default build), except the two
runs without a target, which come from `make perf-extra`,
and a missed target fails its test.

| case | target | measured |
|---|---|---|
| build, 2^18 unique keys (`perf_build`) | >= 2.0 tuples/cycle | 2.793 |
| probe, uniform keys, every probe matching (`perf_probe`) | >= 3.2 tuples/cycle | 3.931 |
| probe, Zipf 1.0 keys (`perf_zipf`) | >= 1.5 tuples/cycle | 2.928 |
| probe, 256-tuple batches (`perf_probe_b256`, `make perf-extra`) | none | 3.867 |
| Bloom on, 2^17 keys, 10% match (`perf_bloom`) | <= 0.15 bucket reads per probe | 0.136 |
| probe with the Bloom filter on (`perf_probe_bloom`, `make perf-extra`) | none | 3.928 |

`make test` runs every line of `dv/tests/regress.list` once, in one of two
simulators, with assertions on and the same `PASS` check in both:

| runs | simulator |
|---|---|
| throughput tests (`perf_*`), which keep their stated sizes | the simulator (see `tools/`) |
| runs from random initial state (`randinit=`) | the simulator |
| functional tests of the join's reduced build | the simulator |
| `tb_bloom`, `tb_top_bloom`, `tb_gate_xstart`, `tb_gb_gate_xstart`, `gb_abort_scan_stall`, `gb_stress_5`, `gb_stress_new_bucket` (`sim=poppy` in the list) | the simulator |
| every other test: the join's default build, the group-by's top-level tests and the unit testbenches | Verilator with line and branch coverage |

A run in Verilator counts both as a test and for `make coverage`, so no test
runs twice. The default build holds every module of the reduced one, so the
assertions of every join unit also run in the simulator through the reduced
build, and those of the Bloom filter and the predicate through the runs from
random state, the throughput runs and the unit benches kept there. The
group-by's assertions run in the simulator through its runs from random
state, its throughput runs and its stress and scan-abort runs. The last two
stress runs reproduce faults found with the simulator's own random
sequences, so they stay with it. `make test-quick ONLY=<pattern>` runs the
matching tests the same way, and `SIM=poppy` or `SIM=verilator` puts every
selected test in one simulator.

One pool of `JOBS` cores (all by default) runs the Verilator builds, the
tests and, with `TEST_WITH=formal`, every proof of `make formal`. A build
goes before its runs, and the rest starts longest first by the CPU times of
the last run in `build/test/cpu-times.txt` (`TEST_FIRST` orders a first run).
Each simulator test runs on one thread. The tests of one configuration (top,
defines and parameters) share one compile cache in `build/sim-cache` and one
Verilator build in `build/cov-build`. A cache or build folder is named after
a hash of the configuration and of every source file it can read, so an
edited file always compiles afresh, unchanged sources are not compiled again,
and older folders are removed at the start of the run. The Verilator builds
share their runtime objects through ccache. Each line gives the wall and CPU
time of its task, and the run ends with the CPU time by kind (simulator,
Verilator builds, Verilator runs, proofs). Mutant runs stop at a test's
first error. The RTL's concurrent assertions were rewritten where they cost
most (per-entry checks with a previous-cycle value became vector checks on
flops, and all-pairs checks compare only the entries that changed), which
cut the join's per-cycle assertion calls in Verilator from 24,019 to 9,171
and the group-by's from 15,221 to about 9,100, and roughly halved the join's
longest Verilator runs. In the simulator the assertions still take most of a
top-level run's time.

A run of `.ci/run` on a clean clone restricted to two cores with
`taskset -c 0,1` (so `make test` ran two jobs), with other jobs on the other
cores of the machine, passed in 95 minutes (5,693 s) and 11,194 s of CPU time,
within the budget of 100 minutes and 12,000 s on two cores:

| step | wall | CPU |
|---|---|---|
| `make -j4 lint` | 231 s | 461 s |
| `make elab` | 6 s | 6 s |
| `make test` with the proofs (265 tasks) | 5,093 s | 10,161 s |
| `make coverage` | 9 s | 8 s |
| `make mutants` | 354 s | 558 s |

The CPU time of `make test` splits into Verilator builds 2,659 s, Verilator
runs 2,523 s, simulator runs 3,793 s and proofs 1,184 s. The throughput
figures of both blocks in this README come from that run, except the two from
`make perf-extra`.

Coverage from `make coverage` in the two-core CI run above: 99.9% of RTL
lines (2,463 of 2,466) and 98.9% of RTL branches (639 of 646, Verilator's
line and if/else arm points) over the join's 61 functional top-level and
unit runs, with assertion code and one constant function excluded as listed
in `dv/coverage_waivers.txt`. All 63 cover points of the test plan are hit.
The group-by's figures are given in its own section below.

Mutants from `make mutants`: of the join's 31, 29 are killed and 2 waived
with their reasons in the table (rerun after the table's lines were moved
to the current RTL, 182 s on two cores). `make mutants-equiv` proves both of the join's waived mutants equal to
the design (193 s in that run): m18 with eqy, and m27 with SymbiYosys under
the control contract of the engine proofs, as listed below.

Formal from `make formal` (SymbiYosys at four entries, router at two
channels), each proof unbounded unless a depth is given:

- never two entries for one bucket (build) and never two open entries for one
  bucket (probe)
- every response ID belonging to exactly one entry with that transaction
  outstanding
- the build write records and their count
- router conservation and order
- every probe read completing within 20 cycles for a memory latency of at
  most 2 (`make formal-slow`: 40 cycles for a latency of at most 4)
- every probe entry freed within 724 cycles of its allocation, for a memory
  latency of at most 2, a sink ready once in two cycles and chains of at
  most two buckets, with the probe lists, slot credit and done tokens cut to
  stated assumptions (`make formal-slow`: 764 cycles for a latency of at
  most 4)
- a drain or stop completing on one quiet snapshot of the idle terms
  (control), and no item held while the ingress, predicate, router, Bloom
  unit, collector, the channel outside its engines, the build engine or the
  probe engine reports idle (the collector's done tokens to depth 10)
- an idle build or probe engine that takes no input staying idle (build
  23 s, probe 42 s, each run alone with `make formal-drain.build_engine.prove`
  and `make formal-drain.probe_engine.prove` on a loaded machine)

The freeing bound task (`free`) took 84 s on its own target
(`make formal-probe.probe.free`) beside one other proof with the machine
loaded by other jobs, and its covers (`freecover`) 28 s. `make -j2 formal` passed in 10 minutes on two cores shared with other jobs, the write queue proof being the longest task (570 s). That run predates the two freeing tasks and the four engine idle tasks (about two more minutes of proof time) and was not repeated with them.

Synthesis from `make synth` (default build, ASAP7 slow corner, 1739 ps,
before placement, ideal clock, 14 minutes with four threads and about
13 GB): 2,277,007 cells, 553,938 flops and 160 macros (32 fakeram7_64x256
bucket RAMs, 64 fakeregfile_128x64 tuple buffers, 64 fakeram_256x64 Bloom
banks). The worst setup slack is -39.7 ps (total -63.9 ps on three
endpoints), all in the probe entry tables of two channels, missed as listed
below. The synthesis estimate of the layout meets the clock with 58 ps. No
storage array over 4,096 bits is built from flops. This run predates the
probe walk's bucket image copy (512 flops per channel) and the region checks
of the next-bucket address in the build and probe engines, and `make synth`
was not run again after them. `make pnr-join` was, as below.

| unit | cells | flops | macros |
|---|---|---|---|
| reset synchronizer | 4 | 2 | 0 |
| hash mix (4 lanes) | 14,291 | 2,430 | 0 |
| ingress | 22,930 | 8,145 | 0 |
| predicate | 8,727 | 1,511 | 0 |
| Bloom prefilter | 67,715 | 15,418 | 64 |
| router | 192,370 | 46,606 | 0 |
| 16 build engines | 744,614 | 183,855 | 32 |
| 16 probe engines | 889,454 | 199,441 | 32 |
| 16 port muxes | 1,869 | 384 | 0 |
| 16 result queues | 196,193 | 68,400 | 0 |
| 16 bucket RAMs | 20,144 | 0 | 32 |
| 16 channel port slices and glue | 82,998 | 19,664 | 0 |
| collector | 16,648 | 3,569 | 0 |
| control | 18,437 | 4,513 | 0 |
| logic outside any unit's flops | 613 | 0 | 0 |
| total | 2,277,007 | 553,938 | 160 |

Logic is counted with the flop or macro it feeds, so the split is close but
not exact.

Layout from `make pnr-join` (layout size, ASAP7, 1739 ps at both corners,
stock flow with 2 cores, 33 minutes on a clean clone beside other jobs on the
same machine, after the bucket image copy of the probe walk and the region
check of the next-bucket address):

| figure | value |
|---|---|
| cells after synthesis | 374,556 (98,253 flops, 64 fakeram_256x64) |
| cells after layout | 403,969 without fill, tap and decap cells |
| die, utilization | 510.4 x 510.4 um, 41.1% |
| unrouted nets, router DRC violations | 0, 0 |
| slow corner (WC) setup / hold slack | +288.6 ps / +20.8 ps |
| fast corner (BC) setup / hold slack | +601.0 ps / +15.3 ps |
| synthesized netlist against the RTL | equivalent with the checker's default rules, macros and the reset synchronizer compared at their pins, the synchronizer proved on its own |
| routed netlist against the synthesized one | equivalent with the checker's default rules, 64 macros compared at their pins |

The synthesis step of this flow reports +9.4 ps with an ideal clock. The
worst endpoints are the collector's per-batch sums, where a full adder of the
shared sum drives the 16 tag registers. Its own estimate of the layout meets
the clock with 15 ps.

Gate-level from `make gatesim` (run by `make pnr`): the layout-size netlist
passes `smoke` (2,039 cycles), and from unknown state every control output is
known in and after reset, with every `VALID` and `READY` low in reset.

`make model` passes: the three Murphi models (the join's build and probe
models and the group-by's aggregation model) hold their properties, and
every deliberately faulty variant fails on its named property.

## Group-by engine

The repository holds a second block, the hash group-by aggregation engine
`avh_group_by`, which is used without the join. It takes the same 16-byte
tuples, read as a 64-bit group key and a 64-bit value, aggregates them into a
table of groups held in the memory behind its 16 AXI4 ports, and then scans
the table and streams one 32-byte record per group, two per beat, followed by
an end marker. It is at release 1.0 (`VERSION` 0x00010000, named in
`sw/avh_gb_regs.h`): it runs end to end with every feature of its
specification and has been through coverage, proofs, mutants, synthesis and
layout, with the full-size clock miss and the other gaps in the known
issues.

```
 s_axis 512b -> ingress + hash -> router -+-> channel 0 -> m_axi[0]
 4 tuples/beat  4 lanes, 6 stages  4 -> 16 |   aggregation engine (64 entries, 128 tuple slots,
                (the join's mix)  (the     |   apply unit), scan engine, bucket RAM, port mux
                                  join's)  +-> channel 1 .. 15 -> m_axi[1..15]
                                           |
 m_axis 512b <- record collector <- 16 record queues <-+
 s_axil -> control: descriptor, phases, drain, rescan, stop, errors, counters -> irq
```

Features:

- Count and two aggregate fields per group, each none, SUM, MIN or MAX of
  the value, signed or unsigned. SUM is kept to 72 bits, so a group's record
  does not depend on the order of its updates.
- The join's hash, router, common library, register slices and testbench
  models, shared and not copied, so a key lands in the same channel and
  bucket in both blocks.
- 128-byte buckets of three groups, overflow chains from a per-channel
  bump-pointer region, and an epoch per table, so no table is cleared
  between jobs.
- Per channel a 64-entry in-flight table with an allocation bypass, a
  128-slot tuple buffer, hot-key forwarding at one update per cycle, hops on
  the same entry, and write-back of the changed beats only (WSTRB).
- A scan with up to 64 bucket reads in flight per channel, two records per
  output beat, an end marker with the job's counts, and a rescan of the last
  table.
- Finish at a batch boundary, drain barrier, abort, error capture (SLVERR,
  DECERR, exhausted overflow region, overlong chain), poisoned entries, an
  uncertain counter, 13 48-bit counters and one interrupt. Registers are
  described for software in `sw/avh_gb_regs.h`.
- Every memory, stream and register port registered, as in the join.

The microarchitecture as built is described in `doc/group_by_architecture.rst`.
The specification is `doc/group_by_interface.rst`. The review findings G1 to
G5 of the plan and G6 to G12 of the code review are in
`doc/design_review.rst`, and the Murphi model of the aggregation engine's
protocol is described in `model/README.rst`.

`make lint`, `make elab`, `make test`, `make coverage`, `make formal` and
`make mutants` cover the group-by's default build (`avh_gb_pkg::GbCfgDefault`,
16 channels, 64 entries, 128 tuple slots) beside the join's two builds, and
`make model` runs its model beside the join's. `make synth` synthesizes it at
full size after the join (`make synth-gb` alone), and `make pnr` lays it out
at its layout size after the join (`make pnr-gb` alone).

### Group-by results

Throughput from `make test` under the conditions of the join's figures
(latency 100 to 200 cycles, nothing stalled, 2^14 buckets per channel,
batches of 4,096 tuples). Aggregate rates run from the first beat taken to
the end of the drain, the scan rate from the scan's start to the end marker.
A missed target fails its test.

| case | target | measured | W beats per tuple |
|---|---|---|---|
| 2^18 distinct uniform keys, each 4 times (`perf_gb_uniform`) | >= 2.0 tuples/cycle | 2.627 | 1.360 |
| scan of that table (`perf_gb_uniform`) | >= 1.8 records/cycle | 1.995 | |
| Zipf 1.0 over 2^18 keys, 2^19 tuples (`perf_gb_zipf`) | >= 1.5 tuples/cycle | 3.408 | 0.901 |
| every tuple one key, 2^18 tuples (`perf_gb_one_key`) | >= 0.9 tuples/cycle | 0.979 | 0.004 |

The figures are from `make test` in the two-core `.ci/run` on a clean clone
described above, on the tree before the record collector's `TLAST` register
was added. A uniform tuple mostly creates a group, so its write carries the header and the group's slot (up to four beats with the
strobes of the beats between them clear).

Verification of the block:

- A reference model computing every group from associative arrays, a
  scoreboard comparing the scanned records exactly (every key once, every
  field equal, the end marker's fields), and a table checker that walks the
  memory model after each drain. The HBM model, stream source and register
  driver are the join's, with a 128-byte bucket mode added to the port model
  that checks burst spans and strobes.
- Top-level tests (`gb_*` in `dv/tests/regress.list`): smoke, extreme SUM,
  MIN and MAX values signed and unsigned, random jobs, one key 100,000
  times, every key in one channel, a chain of 34 or more buckets, rescan,
  registers, every refused start, an exhausted overflow region, read and
  write errors, abort in the aggregate phase and in the scan with the sink
  stalled and 64 reads outstanding, resets in mid-aggregate, in the drain,
  in mid-scan and while a stop finishes, each with a register access and a
  new job right after, finish mid-batch, one read error at each offset from
  0 to 48 cycles before the end marker, next pointers below, past and
  misaligned in the overflow region, the review cases G1 to G4, and random
  stress jobs with random stops, errors and resets. Two of them start the
  block from random state. `BUCKET_READS`, `BUCKET_WRITES` and `CHAIN_HOPS`
  are checked exactly against the memory model's own counts.
- Unit testbenches for the aggregation engine (random traffic, functions,
  hot key, G1 to G3, exhausted overflow, errors, stop, and one sweep for
  each counterexample of the Murphi model), the apply unit, the scan engine,
  the collector, control and the register header.

Synthesis from `make synth-gb` (full size, ASAP7 slow corner, 1739 ps,
before placement, ideal clock, 36 minutes with three threads and 10.5 GB):
1,899,394 cells, 424,414 flops and 112 macros (64 fakeram7_64x256 bucket
RAMs, 48 fakeregfile_128x64 for the tuple lists and write records). The
worst setup slack is -352.7 ps (total -2,637.7 ns), missed as listed below.
No storage array over 4,096 bits is built from flops. The run was on the
tree with the timing changes of the aggregation engine, before the
collector's `TLAST` register and the port mux's write limit were added.

| unit | cells | flops | macros |
|---|---|---|---|
| reset synchronizer | 4 | 2 | 0 |
| hash mix (4 lanes) | 13,140 | 2,150 | 0 |
| ingress | 19,790 | 6,810 | 0 |
| router | 177,055 | 44,214 | 0 |
| 16 aggregation engines (entry table, reads, queues) | 563,872 | 117,169 | 0 |
| 16 tuple lists | 322,164 | 54,384 | 32 |
| 16 aggregation turns | 82,672 | 30,016 | 0 |
| 16 apply units | 79,118 | 14,400 | 0 |
| 16 write units | 105,544 | 23,616 | 16 |
| 16 scan engines | 174,283 | 47,570 | 0 |
| 16 record queues | 179,138 | 57,568 | 0 |
| 16 port muxes | 2,051 | 383 | 0 |
| 16 bucket RAMs | 44,276 | 0 | 64 |
| 16 channel port slices and glue | 81,828 | 20,576 | 0 |
| collector | 37,682 | 1,116 | 0 |
| control | 4,754 | 968 | 0 |
| registers | 6,993 | 2,051 | 0 |
| counters | 5,030 | 1,421 | 0 |

Logic is counted with the flop or macro it feeds.

Layout from `make pnr-gb` (layout size `GbCfgLayout`, two channels, the
join's flow, config style and constraints, 1739 ps at both corners, four
cores, 29 minutes for the layout beside other jobs, on a clean clone of the
tree before the release's `VERSION` value):

| figure | value |
|---|---|
| cells after synthesis | 314,939 (84,224 flops, no macros at this size) |
| cells after layout | 346,878 without fill, tap and decap cells |
| die, utilization | 349.8 x 349.8 um, 42.3% |
| unrouted nets, router DRC violations | 0, 0 |
| slow corner (WC) setup / hold slack | +173.0 ps / +25.5 ps |
| fast corner (BC) setup / hold slack | +574.7 ps / +18.7 ps |
| synthesized netlist against the RTL | equivalent (top and reset synchronizer) |
| routed netlist against the synthesized one | equivalent |

Gate-level runs of `make pnr-gb` (its `make gatesim-gb` step): the
layout-size netlist passes `smoke` (4,565 cycles), and from unknown state
every control output is known in reset and for 200 cycles after release.
The synthesis step of this flow reported -98.9 ps before layout with an
ideal clock, on the aggregation engine's read queue from the turn unit's hot
entry register. Layout buffers it and meets the clock at both corners.

Coverage from `make coverage` in the two-core CI run (the group-by's 62
Verilator runs, top-level tests and unit benches): 100.0% of lines (2,059 of
2,059) and 100.0% of branches (532 of 532) after the
exclusions in `dv/coverage_waivers.txt`, each with its reason, and all 48
cover points of the test plan hit. The throughput runs stay in the
simulator and are not counted.

Formal from `make formal` (SymbiYosys, two channels and four entries), each
proof unbounded unless a depth is given:

- never two entries for one home bucket, each response ID freeing exactly
  one entry, every accepted tuple applied, waiting or dropped once, and the
  store cancel rule (`gb.agg.prove`)
- every read completing within 18 cycles at a memory latency of at most 2
  and 34 at 4 (`gb.agg.bound`, `gb.agg.bound4`)
- a drain or stop completing only on the idle terms of every unit
  (`gb.control.prove`), with the channel's idle term proved and the scan
  engine's and ingress's to depths 20 and 24
- the join's router proof at the group-by's configuration (`gb.router.prove`)

Each property is also a concurrent assertion in the RTL or in a checker
bound into every group-by simulation. The table of properties, tasks,
depths and times is in `doc/verification.rst`.

Mutants from `make mutants`: the group-by's 30 rows (m42 to m72, m54 left
the table when its line was removed) were drawn by the script across its
units, half in control logic, and committed with their catching tests
before the first run. In the last run 28 are killed by their named tests
and 2 are waived: m44 is proved equal to the design by `make mutants-equiv`
(a Yosys equivalence of the aggregation engine with the mutated flop left
unmatched), and m64 on an argument only, as listed in the known issues.

## Radix partitioner

The second companion block, the radix partitioner `avh_radix_partition`,
splits a tuple stream into up to 1,024 partitions by bits of a seeded hash of
the key and writes each partition as a chain of 16 KiB pages, first to a page
pool striped over the 16 HBM ports and then to a spill pool in host memory,
with a directory of every partition at the end of the job. Only its
specification exists so far: `doc/partition_interface.rst`, the register
header `sw/avh_rp_regs.h` (`VERSION` 0x00000100) and the package
`rtl/avh_rp_pkg.sv`, which `make lint` checks on its own. Its units,
testbench and targets are not built yet.

## Known issues

- The clock target is missed before placement at the full size, by
  -39.7 ps (total -63.9 ps) on three endpoints of the probe entry tables
  (`make synth`, ideal clock): the landed-queue full flag of one channel,
  from the registered read ID, and two bits of the free entry pick of
  another, from the allocation flag. Both paths run through nets of 24 to
  146 loads that synthesis left without buffers, and the same endpoints pass
  in the other channels. The synthesis estimate of the layout meets the
  clock with 58 ps, so these misses are left to layout.
- Earlier rounds of RTL changes brought the worst slack from -122.5 ps
  (build apply arbiter) to -52.5 ps on the probe buffer's slot credit,
  reached from the probe engine's input acceptance through the lookup stall.
  The engine now takes its input through a skid entry and decides
  acceptance from flops, so the stall no longer reaches either credit. On
  that tree the next run missed by -83.7 ps (total -2,320 ps) on the entry
  table's bucket registers, from the probe engine's stop register, which
  synthesis had merged into one flop for all 16 channels. The stop is now
  folded into a drop register with the engine's own error halt, which
  differs by channel and is not merged, and the lookup commit no longer
  waits on the stall. The run on that tree gave the figures above.
- The probe engine's skid entry fills only while an absent record of an
  anti join waits for the output. It was full for 2,051 cycles in
  `tb_probe_engine` (seed 7) and for 2 in `review_absent_starve`, counted
  with a monitor outside the repository. Other top-level tests were not
  counted, and no cover point of the test plan counts it.
- The hash mix builds each 64-bit constant multiply from signed-digit rows
  and carry-save compression, not from the ten 16x16 partial products that
  the requirements name. Two partial-product versions in six stages missed
  the clock (-95.9 ps and -30.9 ps for the mix alone), against +66.0 ps for
  the signed-digit form, all from `make synth` of the mix alone with the
  block's clock and a copy of the constraints without the top-level port
  groups and reset cut. The function and the six stages are the same.
- The full-size netlist is not proved equal to the RTL. The equivalence
  checker ran out of its 8 GB memory budget on the whole block at the full
  size, so that target was removed. The same RTL at the layout size (two
  channels) is proved against its synthesized and routed netlists in
  `make pnr`. A unit-by-unit proof at the full size would need the channels
  kept as modules through synthesis, which was not tried.
- The full-size synthesis needs about 13 GB of memory. Two at once on a
  24 GB machine were stopped for lack of memory.
- The probe freeing bound is proved as one property only for a sink ready
  once in two cycles and chains of at most two buckets (724 cycles at a
  memory latency of 2 in `make formal`, 764 at 4 in `make formal-slow`). It
  assumes that the cut probe lists, slot credit and done tokens behave as
  `formal/README.rst` states, and it is loose. The 300 cycles derived before
  are not proved, as their count of two cycles per walk step takes a record
  of a filter-absent probe as a walk step. In an anti join the walk ahead of
  a landed entry can take no step for 4 cycles in a row (`freecover`).
  `make formal` proves the read bound at a memory latency of 2 only, and the
  proofs at latency 4 are left to `make formal-slow`, whose read bound passed
  again after the matched-flag change (1,053 s with
  `make formal-probe.probe.bound4` on a loaded machine).
- The write queue `prove` task of `make formal` takes about 5.5 minutes on
  a core of its own, and ran past 15 minutes beside the simulation
  regression of `.ci/run`, so `make formal` allows 3,600 s per task. It
  starts first.
- The engine idle proofs cut the build engine's pending lists and the probe
  engine's probe lists. They rest on rules of those lists that are
  simulation assertions only (a pending list holds a tuple only while tuples
  are counted, a slot is offered only while one is free, and the probe walk
  releases only a slot in use), and on the write queue contract proved
  apart.
  The collector's done-token count is proved to depth 10 only, and the
  collector and channel proofs assume no stop. The ingress's boundary rule
  used by the drain proof is a simulation assertion.
- Mutant m27 (the sum of a channel's extra errors) is proved equivalent
  only under the control contract that the engine proofs assume: the phase
  changes only while the engine is idle, with no input presented. The top
  does not prove that contract as one property. It rests on the control's
  drain and stop proofs and on the idle proofs of the other units. The
  proof runs at the formal configuration (four entries).
- No top-level run makes one probe engine report a read error and a chain
  error in the same cycle. `probe_err_count` releases the failing reads 8
  cycles before to 40 cycles after the chain error and never met it. The
  unit bench `tb_probe_err_pair` does, and checks that the engine counts
  both, but the count through `ERR_COUNT` is then tested only with the
  channel error words driven by the control bench. Where the stop's timing
  decides whether a chain error is counted, the specification leaves it
  free and the test accepts either count.
- The probe buffer's matched-flag bypasses fire only in inner joins, where
  the flag does not change the output, so only assertions check them. The
  next-cycle read is hit twice in the directed sweep of `tb_probe_engine`.
- The stop sweeps run one table shape each at a fixed memory latency of 4.
  `stop_offsets` aborts a probe at every offset from 0 to 79 cycles after
  the last beat, and `build_stop_offsets` aborts a build at every offset
  from 0 to 87, past the offset from which every end marker had been taken
  before the abort (79 in the default build and 75 in the reduced one).
  Other latencies see aborts only at random points (`abort_sweep`,
  `stress_random`).
- `input_pressure` sees when a command takes effect only through its write
  and the write response. A beat taken in the cycle in which the response
  is seen counts as taken before the command, so a design that took one
  beat past a batch boundary in exactly that cycle would pass. A drain into
  the probe phase at a swept point is run for count-only joins only,
  because the build beats left at the input become probe batches whose
  records could not be charged to a batch. Record joins drain into the
  probe phase with the source quiet.
- In an anti join with the Bloom filter on, walk records get at least one
  output slot in three while filter-absent records wait. The specification
  gives no latency bound. With `bloom_anti_flood` at `+FLOOD=16384` (one
  batch of 16,384 probes, 88% absent, the sink ready a quarter of the time)
  a walk record came at most 1,829 cycles after its beat, flat over the
  stream.
- The Murphi models leave out spills, slot limits, bucket RAM port conflicts,
  AXI handshakes, stops, errors, batch tags and epochs.
- Performance limits found by the tests: a Bloom bank hit by all four lanes
  fills at 0.5 and looks up at 1.0 lookups per cycle, the collector takes one
  done token per cycle, so one-beat batches close at about one per 16
  cycles, and a table of very few buckets with long chains walks about one
  bucket read per chain at a time (0.05 tuples per cycle for 4 buckets per
  channel and 768 duplicate keys in `stress_random`).
- `.ci/run` is close to its budget. The two-core run above took 95 of the
  100 minutes and 11,194 of the 12,000 s of CPU time, so a new block's tests
  must come with savings of their own. The largest costs left are the
  Verilator coverage builds of the two tops (about 1,550 s), the simulator's
  assertion evaluation in the top-level runs and the group-by's throughput
  runs.
- The two throughput runs of the join without a target (`perf_probe_b256`
  and `perf_probe_bloom`, about 350 s of CPU time each) left `make test` for
  `make perf-extra` to save CI time. Every run with a target stays in
  `make test`.
- The list checks of the build's pending lists (`a_head_in_use`,
  `a_list_lengths`) and of the group-by's tuple lists
  (`a_slot_conservation`) walk the lists only in the cycle after a list
  edit, since nothing else changes them, which cut up to 22% of a
  throughput run in the simulator. Each still fires on its planted fault
  (a missing link or tail update, a free flag left set). A fault that
  changed a list in another cycle would be seen at the next edit, and one
  that a flush clears first would not be seen at all.
- The Verilator coverage builds write most of the channel code once per
  channel: 93% of the group-by's generated C++ is per-channel copies, because
  of temporaries of inlined functions and channel inputs replaced by the
  parent's port array elements. Build options that let the channels share
  that code were measured outside this tree (the group-by's build from about
  870 to 500 s of CPU time and its runs about 25% faster), but have not been
  through a full CI run and are not in it.
- The throughput tests do not run under Verilator, so coverage counts the functional tests only. With the coverage build each takes 200 to 460 s of CPU time, which would add about five minutes to `make coverage` on eight cores (single runs, measured apart from the target).
- Several top-level tests assume the shipped 16 channels (`interleave64`,
  `registers`, `bloom_stale`). At the layout size only `smoke`,
  `inner_random` and `join_types` are run.

### Group-by engine

- The full-size group-by misses the clock before placement by -352.7 ps
  (total -2,637.7 ns, `make synth-gb`). The path is the running entry's list
  pop in the tuple lists: the entry register, the 64-way head select, the
  128-way link select and the 64 list-head registers. Two rounds of RTL
  changes were made (read beats landing from registers with a registered
  apply queue head, the first pop of a back-to-back turn a cycle later, and
  both list tails selected apart), which brought the worst slack from
  -452.2 ps to -352.7 ps. The next step would keep the running entry's list
  head and its successor in registers. The layout size meets the clock at
  both corners.
- The record collector's idle term has no proof and no checker of its own.
  Its `idle` says only that no scan is open or that the open scan is
  aborting. The scan engine's and the ingress's idle terms are proved to
  depths 20 and 24 only, since unbounded runs had not converged after 25
  minutes, and the scan engine proof cuts the end of the bucket sequence to
  a free value. The response ID properties are proved on the engine's
  queues, and their simulation checks count at the port.
- The group-by control proof reads a copy of the control RTL in which
  `$onehot` is written out, because the proofs' SystemVerilog reader lacks
  it. The copy is made at run time by `formal/gb/onehot.py`.
- Mutant m64 is waived on an argument only: with the flag forced on, a
  commit writes the link of the pass list's tail slot although the
  next-pass list is empty, and no list reads a tail slot's link before an
  append writes it again. A PDR proof did not finish in 20 minutes.
- One coverage exclusion rests on reasoning, not on a proof: a commit that
  finds both tuple lists of its entry in use, which the turn limit rules
  out. The coverage figures were measured on the tree before the record
  collector's `TLAST` register was added.
- The RTL departs from two choices of the Murphi model (*Protocol models*,
  section *Aggregation engine*). When the overflow region is exhausted, the
  RTL poisons the entry and drops the rest of its pass, where the model keeps
  applying it in place. The job stops on that error in both. An entry is
  queued for the apply unit without a check that its ID can take another
  write, so a turn can wait at its end for a free write record for up to one
  write response.
- A stop can leave the last overflow bucket of a chain linked and empty, as
  the specification allows. The scan skips it.
- A turn of the aggregation engine ends at the turn limit (32) only while
  other work waits. A turn alone runs up to 255 updates, which the one-key
  target needs.
- Test gaps: the memory model's read-after-write check sees a write only
  once its address has been taken, and the end of the drain is found from
  the idle periods logged by the port models between the last sign of the
  drain and the first sign of the scan, with `STATUS` polled in between.
- Parts of the group-by's control and register units still repeat the
  join's code in shape (the CSR read pipelines, which differ in how a
  counter's high half is read, the event sum tree of the counters, and the
  bucket RAM bank of the channel), and its register and control testbenches
  follow the join's. The AXI4-Lite write port, the channel descriptor
  registers, the split counters, the stream error count and the tuple input
  stage are shared common modules.
