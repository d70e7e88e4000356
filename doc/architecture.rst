Artvin-HJ microarchitecture
===========================

The block has one clock (``clk``) and one reset, released through
``avh_reset_sync``. Every unit below runs on the synchronized reset
(``rst_n`` inside the units). Shared types are in ``avh_pkg``.

::

   s_axis -> avh_ingress -> [avh_predicate] -> [avh_bloom] -> avh_router
                                                                 |
                         +---------------------------------------+
                         v   (one per channel)
                     avh_channel: avh_build_engine, avh_probe_engine,
                                  bucket RAM, port mux, result queue -> m_axi[c]
                         |
   m_axis <- avh_result_collector <-+
   s_axil -> avh_control (state machine, registers, counters, errors) -> irq

The predicate and Bloom units sit in the default build only. Units in brackets
are absent from the reduced build, where the ingress feeds the router
directly.

Control to datapath
-------------------

Control drives one ``avh_ctrl_t`` to every unit.

- ``phase`` names the engine that owns the channels: ``PhaseBuild`` in the
  clear, build and drain-after-build states, ``PhaseProbe`` in the probe state
  and the drain after it, ``PhaseNone`` in idle and stopped. During stopping
  it keeps the value it had, so the owning engine can finish its traffic.
- ``phase_start`` is a one-cycle pulse when a build or probe phase begins.
  Every unit clears its per-batch state (batch tags restart at 0, counts at
  zero) and the build engine restarts its bump pointer.
- ``accept`` allows the ingress to take beats.
- ``boundary`` asks the ingress to finish a partly accepted batch and then
  take nothing more. Control waits for ``mid_batch`` low.
- ``discard`` makes the ingress take beats and drop them (stopped state).
- ``stop`` is high while stopping. The ingress takes no new beat, and the
  ingress and router queues keep draining into the channels, which take every
  entry and drop it (a dropped build tuple counts in ``events.dropped``). The
  engines finish only what the stop rules of the interface specification
  require, result queues are flushed, and all per-batch state is cleared.

Ingress and hash
----------------

The ingress registers the input beat, checks ``tkeep`` per lane, tags the beat
with its batch (a 4-bit counter advanced on every ``tlast``) and runs four hash
lanes. A multiply of the mix is built from the ten 16x16 partial products that
reach the low 64 bits and summed over two stages, and the mix takes six stages.
The hash pipeline never stalls. A beat is taken only when the output queue has
room for it counting every beat in the pipeline, so the hash has no path to
``s_axis_tready``. The output queue is held as four per-lane flop arrays.

Open batches are counted from the first accepted beat of a batch until
``batch_closed`` from the collector. A beat that would open a seventeenth is
held. Beats with no tuple and no ``tlast`` are taken and dropped.

Channel router
--------------

Each channel has a queue that takes up to four writes per cycle, banked by
position modulo four, and one read per cycle through a skid register. A lane
goes to channel ``hash[log2(C)-1:0]`` with bucket index
``hash[4 +: log2_buckets]``. On a ``tlast`` beat the last tuple written to each
channel carries ``batch_end``, and each channel that gets no tuple from that
beat gets a bare token (``token`` and ``batch_end`` set). A beat is taken only
while every queue has room for four entries, which is a registered flag.

Channel
-------

A channel holds one build engine, one probe engine, the bucket RAM (two
one-port 64 x 256 macros, one per bucket beat, read latency one cycle), the
result queue and the port mux. The entry, its RAM word and its AXI ID have the
same number. The mux gives the AXI port, the RAM and the input to the engine
named by ``ctrl.phase``. The owner changes only while both engines are idle
and no ``VALID`` is raised. While ``stop`` is high, input entries are taken and
dropped.

A channel is ``idle`` when both engines are idle, the result queue is empty
and no AXI transaction is outstanding or presented. An engine is idle when no
entry is in use, no tuple is pending, no bucket image awaits write-back and no
done token is owed.

Done tokens
-----------

Each engine counts, per batch tag, the entries it has taken and finished.
When the entry carrying ``batch_end`` for a tag has been taken and every entry
of that batch is finished, the engine writes a done token
(``avh_result_t.token``) into the result queue. Tokens are written in batch
order. The token's data holds, at ``TokTuplesLsb``, ``TokMatchesLsb`` and
``TokEmittedLsb``, three 32-bit counts: tuples inserted (build) or probes
taken (probe), key matches, records written to the queue.

Build engine
------------

The in-flight table has ``entries`` entries with their bucket index tags in
flops, compared in parallel. A tuple that hits an entry is appended to its
pending list. A miss allocates a free entry and reads the bucket. A tuple
directly behind an allocation to the same bucket hits the new entry through a
bypass. Tuple data sits in 1R1W RAM (two 128 x 64 regfiles), links and tags in
flops. Read beats are written into the bucket RAM at the entry's index.

The apply unit takes one queued entry at a time, loads its image into a
working register and applies one pending tuple per cycle. A full bucket
spills to the next overflow bucket (an AXI write of the full image to the bump
pointer) and the home image becomes the new tuple alone with ``next`` set to
the spill. After its list empties, or after a bounded number of inserts, the
image is written back to the bucket RAM and to memory with the entry's AWID.

An entry is queued for apply when its image is valid, its list is not empty
and it is neither queued nor being applied. This is a rule on state, checked
every cycle. The list-empty and free tests see a same-cycle append through a
bypass. An entry is freed only when its list is empty and every write it
issued has its B response, so a later read of the bucket can never return
stale data.

Probe engine
------------

The probe table has ``entries`` entries; the entry index is the ARID. An entry
is open from its home read until the first beat of that read is accepted. Only
open entries are compared on lookup. A probe that finds no open entry for its
bucket allocates a new one. Probes wait in a 128-slot buffer as one list per
entry, the tuple in 1R1W RAM and links, matched flags and tags in flops.

When both beats of a bucket have landed, the walk compares one waiting probe
per cycle with the valid slots and writes one record per cycle into the
result queue. With ``next_valid`` set the entry reads the next bucket with the
same ID and keeps its list. At the chain end semi and anti records are written
from each probe's matched flag and the entry is freed. Probes marked absent by
the Bloom filter take no entry. When the result queue is full, the walk stops
and reads already issued stay outstanding.

Result collector
----------------

The collector takes up to four records per cycle from up to four result queues
with rotating priority and packs them into one output beat. Done tokens are
summed per tag. When all ``C`` tokens of the next expected tag are in, its end
marker is sent after the records already taken. ``batch_closed`` pulses when
an end marker (not an abort marker) is taken on ``m_axis``. After ``stop``
the collector sends one abort marker behind any presented beat.

Control
-------

Control holds the AXI4-Lite subordinate, the register file, the job
descriptor, the state machine, error capture and the job counters. A drain
completes when the ingress, the router and every channel are idle, the
collector is idle and no batch is open. A stop completes when the ingress, the
router and every channel are idle.
