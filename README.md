# Artvin-HJ

Artvin-HJ is an in-memory hash join engine for 64-bit keys. It takes 16-byte
(key, payload) tuples four per cycle on an AXI4-Stream input, keeps its hash
table in 16 HBM pseudo-channels behind AXI4 manager ports, and returns join
results four per cycle on an AXI4-Stream output. Each tuple is hashed once at
the input and steered to the one channel that holds its bucket, so the 16
channels work independently.

```
 s_axis 512b --> ingress + hash --> router --+--> channel 0  (build engine, probe engine,
 4 tuples/beat    4 lanes, 6 stages  4 -> 16 |     bucket RAM, port mux) ----> m_axi[0]
                                             +--> channel 1 ... 15 ----------> m_axi[1..15]
                                             |
 m_axis 512b <-- result collector <----------+   (16 result queues)
 s_axil -------> control: job registers, phases, drain, stop, errors, counters --> irq
```

## Features

- Inner, left-semi, left-anti and count-only joins.
- Per-batch end markers with probe, match and emitted counts.
- Build with in-flight merging of inserts to one bucket and overflow chains
  from a per-channel bump-pointer region.
- Probe with 64 bucket reads in flight per channel, probes joining reads
  already in flight, and chain following on the same entry.
- AXI4-Lite job registers, 48-bit job counters, error capture and one
  interrupt. The register header for software is `sw/avh_regs.h`.

The specification is `doc/interface.rst`, the microarchitecture
`doc/architecture.rst`, the review findings `doc/design_review.rst` and the
test plan `doc/verification.rst`.

## Use

| command | what it runs |
|---|---|
| `make test` | unit and top-level tests on both builds (this is the CI test command) |
| `make lint` | Verilator `-Wall` and slang on both builds |
| `make elab` | synthesis read of both builds: no latch, loop, undriven or multiply driven net |
| `make model` | Murphi models of the build and probe protocols (outside CI) |
| `make synth` | synthesis of the default build for ASAP7 at 575 MHz (outside CI) |

`.ci/run` runs lint, elab and test. The tool-specific commands are in
`tools/`, which also says which tool runs each step.

## Builds

Two configurations ship. `avh_hash_join` with `avh_pkg::AvhCfgDefault` is the
default build, and `avh_hash_join_reduced` is the build without the Bloom
prefilter and the probe predicate.

## Measured results

To be filled in from `make test`.

## Known issues

- The Bloom prefilter and the probe predicate are not built yet. Until they
  are, the default configuration equals the reduced one.
