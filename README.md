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

## Use

| command | what it runs |
|---|---|
| `make test` | unit and top-level tests on both builds, including the throughput runs (the test command of CI) |
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | synthesis read of both builds: no latch, loop, undriven or multiply driven net |
| `make coverage` | line and branch coverage with Verilator over the functional tests |
| `make formal` | SymbiYosys proofs at two channels and four entries |
| `make mutants` | the 30 one-line RTL faults of `scripts/mutants/mutants.tsv` against their tests |
| `make model` | Murphi models of the build and probe protocols (outside CI, needs the rumur package) |
| `make synth` | synthesis of the default build for ASAP7 at 575 MHz (outside CI) |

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
| probe, uniform keys, every probe matching (`perf_probe`) | >= 3.2 tuples/cycle | 3.931 |
| probe, Zipf 1.0 keys (`perf_zipf`) | >= 1.5 tuples/cycle | 2.928 |
| probe, 256-tuple batches (`perf_probe_b256`) | none | 3.865 |
| Bloom on, 2^17 keys, 10% match (`perf_bloom`) | <= 0.15 bucket reads per probe | 0.136 |
| probe with the Bloom filter on (`perf_probe_bloom`) | none | 3.925 |

`make test` runs 97 tests (both builds) in about 5 minutes on 8 cores.

Coverage from `make coverage`: 99.7% of RTL lines and 98.5% of RTL branches
(Verilator's line and if/else arm points) over the functional top-level and
unit tests, with assertion code excluded as listed in
`dv/coverage_waivers.txt`.

Mutants from `make mutants`: 28 of 30 killed, 2 waived with their reasons in
the table.

Formal from `make formal` (SymbiYosys at four entries, router at two
channels): never two entries for one bucket (build) and never two open entries
for one bucket (probe), every response ID belonging to exactly one entry with
that transaction outstanding, the build write records, router conservation and
order, and every probe read completing within 40 cycles for a memory latency
of at most 4 are proved unbounded. The write-record count is bounded at depth
10, and the freeing bound of 340 cycles is derived from two proved bounds, as
`formal/README.rst` states.

Synthesis from `make synth` (default build, ASAP7 slow corner, 1739 ps,
before placement): 2,147,475 cells, 522,722 flops, 160 macros (32
fakeram7_64x256 bucket RAMs, 64 fakeregfile_128x64 tuple buffers, 64
fakeram_256x64 Bloom banks), worst setup slack -159 ps with an ideal clock.

## Known issues

- The clock target is missed before placement: `make synth` reports -159 ps
  worst slack (total -286 ns) at 1739 ps after two rounds of fixes. The
  worst paths are the probe engine's per-entry hop counters (a 64-way read,
  an increment and a write-back with high fan-out) and the build engine's
  lookup action stage. Registering the hop count read and duplicating the
  action-stage flags are the next fixes.
- The formal write-record count is bounded at depth 10 only, and the probe
  freeing bound is derived by counting, not proved as one property.
- Place and route, the routed-netlist equivalence check and the gate-level
  test of a release (`make pnr`) are not written yet. The equivalence check
  gives no answer on the full top with its internal reset synchronizer.
- Mutant m27 (the sum of extra errors in a channel) survives and is waived:
  the tests bound `ERR_COUNT` from above only, so two errors of the probe
  engine in one cycle are never counted exactly by a test.
- The top-level tests from a random initial state randomize the datapath
  units only. Control and the predicate start from random state in their
  unit tests, because a reset that is already low at time zero is applied by
  the simulator only at the first clock edge, where their in-reset assertions
  sample.
- A drain or stop completes after eight quiet samples of the registered idle
  signals in a row. This relies on every unit showing work within five cycles
  of taking it, which holds for the current units but is not proved.
- The Murphi models leave out spills, slot limits, bucket RAM port conflicts,
  AXI handshakes, stops, errors, batch tags and epochs.
- Performance limits found by the unit tests: a Bloom bank hit by all four
  lanes fills at 0.5 and looks up at 1.0 lookups per cycle, and the collector
  takes one done token per cycle, so one-beat batches close at about one per
  16 cycles.
- The perf tests do not run under Verilator (too slow at the coverage build's
  `-O0`), so coverage counts the functional tests only.
