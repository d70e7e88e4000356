# Artvin-HJ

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
  overlong chain), 48-bit job counters and one interrupt.
- AXI4-Lite registers, described for software in `sw/avh_regs.h`.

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
size (2.2 million cells) is synthesized and timed only.

## Use

| command | what it runs |
|---|---|
| `make test` | unit and top-level tests on both builds, including the throughput runs (the test command of CI) |
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | synthesis read of both builds: no latch, loop, undriven or multiply driven net |
| `make coverage` | line and branch coverage with Verilator over the functional tests |
| `make formal` | SymbiYosys proofs at two channels and four entries |
| `make formal-slow` | the probe read bound at a memory latency of 4 (outside CI) |
| `make mutants` | `make mutants-equiv`, then the 30 one-line RTL faults of `scripts/mutants/mutants.tsv` against their tests |
| `make mutants-equiv` | eqy proof that the waived mutant m18 equals the design |
| `make model` | Murphi models of the build and probe protocols (outside CI, needs the rumur package) |
| `make synth` | synthesis of the default build for ASAP7 at 575 MHz (outside CI) |
| `make pnr` | release flow at the layout size: synthesis, place and route at the slow and fast corners, sign-off checks, routed-netlist equivalence, and `make gatesim` (outside CI) |
| `make gatesim` | the synthesized layout-size netlist runs `smoke`, and the reset bench from unknown state (outside CI) |

`.ci/run` runs lint, elab, test, coverage, formal and mutants. Tool-specific
commands are kept in `tools/`, whose README says which tool runs each step.

## Measured results

Throughput is tuples divided by cycles from the first beat accepted to the
last end marker of the phase. The runs use the memory model with latency drawn
from 100 to 200 cycles per transaction, always-ready memory channels, an
always-valid source and an always-ready sink, 2^14 buckets per channel and
batches of 4,096 tuples. All figures come from `make test` (default build).

| case | target | measured |
|---|---|---|
| build, 2^18 unique keys (`perf_build`) | >= 2.0 tuples/cycle | 2.824 |
| probe, uniform keys, every probe matching (`perf_probe`) | >= 3.2 tuples/cycle | 3.932 |
| probe, Zipf 1.0 keys (`perf_zipf`) | >= 1.5 tuples/cycle | 2.928 |
| probe, 256-tuple batches (`perf_probe_b256`) | none | 3.864 |
| Bloom on, 2^17 keys, 10% match (`perf_bloom`) | <= 0.15 bucket reads per probe | 0.136 |
| probe with the Bloom filter on (`perf_probe_bloom`) | none | 3.927 |

`make test` runs 112 tests (both builds). `.ci/run` took 48 minutes on a
loaded 8-core machine, most of it in `make coverage` (27 minutes, of which
the longest single run is a `stress_random` seed at -O0).

Coverage from `make coverage`: 99.8% of RTL lines and 98.8% of RTL
branches (Verilator's line and if/else arm points) over the functional
top-level and unit tests, with assertion code and one constant function
excluded as listed in `dv/coverage_waivers.txt`. All 62 cover points of
the test plan are hit.

Mutants from `make mutants`: 28 of 30 killed, 2 waived with their
reasons in the table.

Formal from `make formal` (SymbiYosys at four entries, router at two
channels): never two entries for one bucket (build) and never two open entries
for one bucket (probe), every response ID belonging to exactly one entry with
that transaction outstanding, the build write records and their count,
router conservation and order, and every probe read completing within 20
cycles for a memory latency of at most 2 are proved unbounded. The completion of a drain or stop on one quiet snapshot of the idle terms is
proved unbounded in control. `make
formal-slow` proves the read bound of 40 cycles for a latency of at most 4.
The freeing bound (300 cycles at latency 2, 340 at latency 4) is derived from
the proved bounds, as `formal/README.rst` states. Mutant m18 is proved
equivalent to the design by `make mutants-equiv`.

Synthesis from `make synth` (default build, ASAP7 slow corner, 1739 ps,
before placement): 2,197,431 cells, 529,954 flops, 160 macros (32
fakeram7_64x256 bucket RAMs, 64 fakeregfile_128x64 tuple buffers, 64
fakeram_256x64 Bloom banks), worst setup slack -9.2 ps with an ideal clock.

Layout from `make pnr` (layout size, ASAP7, 1739 ps at both corners, stock
flow with 4 cores):

| figure | value |
|---|---|
| cells after synthesis | 366,399 (94,085 flops, 64 fakeram_256x64) |
| cells after layout | 448,545 without fill, tap and decap cells |
| die, utilization | 505.4 x 505.4 um, 43.0% |
| unrouted nets, router DRC violations | 0, 0 |
| slow corner (WC) setup / hold slack | -52.3 ps (missed, see known issues) / +42.0 ps |
| fast corner (BC) setup / hold slack | +628.1 ps / +10.1 ps |
| routed netlist against the RTL | equivalent, 64 macros compared at their pins (control rule off, see known issues) |

Gate-level from `make gatesim`: the layout-size netlist (366,399 cells)
passes `smoke` in the same number of cycles as the RTL (1,939), and from unknown
state every control output is known in and after reset, with every `VALID`
and `READY` low in reset.

## Known issues

- The clock target is missed before placement at the full size:
  `make synth` reports -9.2 ps worst slack at 1739 ps after four rounds of
  fixes (-550, -159, -40 and -9 ps). The only failing endpoints are the
  matched flags of the probe buffer, written from the walk's slot compare
  through a 128-way decode with high fan-out (178 ps total negative slack).
  The synthesis estimate of the layout (wires, clock tree, port buffers)
  misses the clock by 41 ps, on a path from the probe engine's stop flag to
  a memory port output. The layout-size block meets the clock after layout
  at both corners.
- `make pnr` misses setup at the slow corner by 52.3 ps (total -8.4 ns) on
  paths from the memory port inputs (`m_axi_rsp`) to the one-hot B ID
  register of the build write queue and to the flop bucket RAM of the
  layout size. About 1.4 ns of each such path is hold buffering, added
  because the 50 ps minimum input delay meets a clock insertion delay of
  about 460 ps at the registers. The RTL before the last timing round passed
  the same flow with +87.0 ps (WC setup) and +17.8 ps (BC hold). Registering
  the memory responses at the port, or an input hold budget that accounts
  for the insertion delay, are the next steps.
- The routed-netlist equivalence check of `make pnr` passes only with the
  checker's control rule off, because the checker finds no partner for the
  reset synchronizer register inside the top. Glitches on clocks and clears
  are then not looked for by the proof. The layout checks instead that every
  register's clear comes from the synchronizer through buffers and inverters
  alone. `make synth-equiv` (the synthesized full-size netlist) stops because
  its script reads the reference without the macro libraries.
- `syn/avh.sdc` cuts the synchronized reset by its net name in the top, so it
  applies to the full top only. The layout and the gate-level netlist use
  `layout/avh_layout.sdc`, which times that reset instead.
- The probe freeing bound is derived by counting, not proved as one
  property. `make formal` proves the read bound at a memory latency of 2
  only, and the proof at latency 4 is left to `make formal-slow`.
- On a machine loaded by other jobs (load average 30 to 40 on eight cores)
  the write queue `prove` task of `make -j2 formal` ran past the 900 s
  time-out, so the target failed after 15.6 minutes with every other task
  passed. It takes a little over 5 minutes on an idle machine.
- Mutant m27 (the sum of extra errors in a channel) survives and is waived:
  the tests bound `ERR_COUNT` from above only, so two errors of the probe
  engine in one cycle are never counted exactly by a test.
- The top-level tests from a random initial state randomize the datapath
  units only. Control and the predicate start from random state in their
  unit tests, because a reset that is already low at time zero is applied by
  the simulator only at the first clock edge, where their in-reset assertions
  sample. `tb_gate_xstart` starts the whole block from unknown values.
- A drain or stop completes on one snapshot of the idle terms of every unit,
  taken while the input is held. Control's side and the idle terms of the
  ingress, the predicate and the router are proved (`formal/README.rst`).
  That the idle terms of the Bloom unit, the channels and the collector cover
  every stage rests on reading the RTL and on the completion assertions of
  the top, which run in every top-level test.
- In an anti join with the Bloom filter on, walk records get at least one
  output slot in three while filter-absent records wait. The specification
  gives no latency bound. With `bloom_anti_flood` at `+FLOOD=16384` (one
  batch of 16,384 probes, 88% absent, the sink ready a quarter of the time)
  a walk record came at most 1,829 cycles after its beat, flat over the
  stream (12,499 cycles and growing before the turns were added).
- The Murphi models leave out spills, slot limits, bucket RAM port conflicts,
  AXI handshakes, stops, errors, batch tags and epochs.
- Performance limits found by the tests: a Bloom bank hit by all four lanes
  fills at 0.5 and looks up at 1.0 lookups per cycle, the collector takes one
  done token per cycle, so one-beat batches close at about one per 16
  cycles, and a table of very few buckets with long chains walks about one
  bucket read per chain at a time (0.05 tuples per cycle for 4 buckets per
  channel and 768 duplicate keys in `stress_random`).
- The perf tests do not run under Verilator (too slow at the coverage build's
  `-O0`), so coverage counts the functional tests only.
- Several top-level tests assume the shipped 16 channels (`interleave64`,
  `registers`, `bloom_stale`). At the layout size only `smoke`,
  `inner_random` and `join_types` are run.
