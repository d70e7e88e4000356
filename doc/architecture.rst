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
                                  bucket RAM, port mux, port slices,
                                  result queue -> m_axi[c]
                         |
   m_axis <- avh_result_collector <-+
   s_axil -> avh_control (state machine, registers, counters, errors) -> irq

The predicate and Bloom units sit in the default build only. Units in brackets
are absent from the reduced build, where the ingress feeds the router
directly.

Port registers
--------------

Every port is registered, so its input and output delays meet only flops and
their handshake logic.

- ``avh_reg_slice`` is a two-entry skid register with ``in_ready`` from its
  own flop, low in reset and rising at the first edge after release. The input
  side loads the skid entry whenever it is free, so input data reaches a flop
  with no select in between. It passes one transfer per cycle and exports
  ``empty``.
- ``avh_axi_slice`` puts one slice on each of the five channels of a memory
  port, between the port mux and ``m_axi[c]``. ``avh_lite_slice`` does the
  same for ``s_axil`` in front of the register file.
- ``s_axis`` enters the ingress's input stage, and ``s_axis_tready`` leaves
  its own flop (see `Ingress and hash`_). A plain slice in front of the
  ingress was tried and dropped. It takes a beat before the ingress has
  decided on it, so a beat of a new batch sat in the slice while a drain
  completed, and the top-level test ``review_stale_close`` failed.
- ``m_axis`` already leaves the collector's output register. ``m_axis_tready``
  goes only to the enables of that register and its skid entry and to two
  flops that hold ``batch_closed`` and ``emitted`` for one cycle.

Each memory port slice adds one cycle in each direction, and the register
port slice one cycle to each channel. The slices hold the readies they drive,
``RREADY`` and ``BREADY`` included, low until one cycle after the
synchronized release.

Control to datapath
-------------------

Control drives one ``avh_ctrl_t`` to every unit. The ingress also gets
``ctrl_next``, the value that ``ctrl`` takes at the next edge, from which it
decides its registered ``s_axis_tready``.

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
  queues of the ingress, the predicate, the Bloom unit and the router keep
  draining into the channels, which take every entry and drop it (a dropped build tuple counts in ``events.dropped``). The
  engines finish only what the stop rules of the interface specification
  require, result queues are flushed, and all per-batch state is cleared.

Ingress and hash
----------------

The ingress takes the input beat into its input stage, checks ``tkeep`` per
lane, tags the beat with its batch (a 4-bit counter advanced on every
``tlast``) and runs four hash lanes. A lane takes six stages, three for each
constant multiply:

- Stage 1 (4) forms the product as shifted copies of its operand, one for each
  nonzero digit of the multiplier in non-adjacent signed-digit form. A
  negative digit adds the inverted copy, and the ones that complete the
  negations form one constant row. Each multiplier gives 23 rows, and five
  levels of 3:2 compressors reduce them to four rows. Stage 1 also applies the
  first xorshift to the key.
- Stage 2 (5) takes the last two compressor levels and adds the two rows in
  16-bit chunks, keeping for each chunk its carry out and whether a carry
  passes through it.
- Stage 3 (6) resolves the carries between the four chunks and applies the
  xorshift.

The requirements describe each multiply as the ten 16x16 partial products
that reach the low 64 bits. We tried that form and it missed the clock at the
slow corner, because the slowest 16x16 constant multiply between two registers
already takes longer than one stage, so the signed-digit form is kept.

The hash pipeline never stalls. A beat is taken only when the output queue has
room for it counting every beat in the input stage and the pipeline, so the
hash has no path to ``s_axis_tready``. The queue has ten slots, held as four
per-lane flop arrays.

Open batches are counted from the first accepted beat of a batch until
``batch_closed`` from the collector. A beat that would open a seventeenth is
held. Beats with no tuple and no ``tlast`` are taken and dropped in the input
stage.

Input stage
~~~~~~~~~~~

The input stage loads ``tdata``, ``tkeep`` and ``tlast`` whenever
``s_axis_tready`` is high, with no logic ahead of its flops, and marks the beat
valid if it was taken outside the stopped state. The stage never waits. Every
beat it takes is already accepted, and in the next cycle the beat is checked,
tagged and written to the hash and the output queue, or dropped. The stage is
the ingress's only input register, so a beat reaches the hash in the cycle
after its handshake.

``s_axis_tready`` is therefore decided one cycle ahead, from ``ctrl_next`` and
from the batch state with the staged beat counted (``mid_batch_d``,
``open_d``). A decision from ``ctrl`` would come a cycle late and take a beat
in the first cycle of a stop or a drain, or after a resume. The ``tlast`` of a
beat taken in the deciding cycle is not yet known, so that beat is assumed both
to end its batch and not to end it.

.. list-table:: ``s_axis_tready`` in the next cycle
   :header-rows: 1

   * - ``ctrl_next``
     - ``s_axis_tready``
   * - ``discard``
     - high
   * - ``stop`` or ``phase_start``
     - low
   * - ``accept`` without ``boundary``
     - high if the queue has room and the batch limit allows
   * - ``boundary``
     - high if a batch is partly accepted, no beat is taken in the deciding
       cycle, and the queue has room
   * - none of these
     - low

The queue has room when the stage, the hash pipeline and the queue hold fewer
than ten beats after the deciding cycle, a beat taken in it included. The
batch limit allows a beat while fewer than 16 batches are open, or while a
batch is partly accepted. With a beat taken in the deciding cycle, fewer than
16 must be open if that beat is inside a batch and fewer than 15 if it is not,
because it may open one batch and end it.

In accept mode the input therefore takes one beat per cycle while the queue
has room and the batch limit allows. Under the boundary the rest of a batch
is taken at most every other cycle.

``empty`` needs the stage's valid bit low and a zero count of the hash
pipeline and queue, with no flop of its own. ``mid_batch`` and
``open_batches`` include the staged beat as well, so control's snapshot counts
a beat in the stage.

Probe predicate
---------------

The predicate is one stage behind the ingress. It compares ``payload[31:0]``
of every valid lane with ``job.pred_lo`` and ``job.pred_hi`` and clears the
valid bit of a lane outside the bounds. It acts only with
``job.predicate_en`` set and ``ctrl.phase`` equal to ``PhaseProbe``, so build
tuples always pass.

- A beat whose lanes are all rejected still goes on, because its ``last`` may
  close a batch. The router writes nothing for its lanes.
- The number of rejected lanes of each taken beat leaves in a register
  (``filtered``, 0 to 4) and control adds it to ``FILTERED``.
- The beat is registered in a skid buffer, so ``in_ready`` is a flop output.
  The unit is empty when no beat is presented at its output.

Bloom prefilter
---------------

The filter has 16 banks of 1024 x 64 bits, each a one-port RAM behind
``avh_ram_1p``. Hash bits ``[35:32]`` select the bank, ``[45:36]`` the word
and three 6-bit fields from bit 46 the bits within the word. With
``job.bloom_en`` set, every valid lane is a fill in the build phase and a
test in the probe phase. Otherwise the beat passes through the window without
a lookup.

- Each bank has an eight-entry request queue. A beat is taken only while
  every bank has room for four requests and the window has a free slot (both
  registered flags), so one beat can never overflow a queue.
- Beats wait in an in-order window of 16 beats and leave when every lane has
  its answer. A bank conflict delays only that bank's requests.
- A fill reads its word and writes it back with its three bits set in the
  next cycle, and no read can take the port in between. Every read therefore
  sees all earlier fills of its word in the RAM itself, and no write data is
  forwarded.
- A test whose three bits are not all set marks its lane ``absent``. The
  probe engine counts an absent probe and, in an anti join, writes its record
  without a bucket read.
- The unit has no stop input and never drops a beat. During a stop its window
  drains into the router like the other queues.

Control starts the clear with a one-cycle ``clear_start`` as it enters the
clear state. The unit then writes zero to one word of every bank per cycle,
holds its input and pulses ``clear_done`` after the last word, 1024 cycles
later. The unit requires ``clear_start`` only while it is empty, which holds
in idle because every drain and stop waits for the unit to empty. An abort
during the clear cannot cut it short, so the stop waits for it: the unit's
``empty`` stays low until the clear has finished.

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
named by ``ctrl.phase``. The owner changes only while both engines are idle,
no ``VALID`` is raised, no transaction is outstanding and the port slices are
empty. Every transfer in a slice is already counted by the mux as outstanding,
and an assertion checks this. While ``stop`` is high, input entries are taken
and dropped.

A two-entry register stage sits between the result queue and the collector
to shorten the collector's pick path. It adds one cycle of result latency and
is flushed by ``stop``.

A channel is ``idle`` when both engines are idle, the result queue and the
register stage after it are empty, no AXI transaction is outstanding or
presented and the port slices are empty. An engine is idle when no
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
As the image is loaded, its ``next`` is compared with the registered overflow
bounds and the result is kept in a flop. A spill from an image whose ``next``
fails the check is refused and raises the chain error, so that a corrupt
pointer is never copied down the chain. The first spill clears the flop.

An entry is queued for apply when its image is valid, its list is not empty
and it is neither queued nor being applied. This is a rule on state, checked
every cycle. The list-empty and free tests see a same-cycle append through a
bypass. An entry is freed only when its list is empty and every write it
issued has its B response, so a later read of the bucket can never return
stale data.

For timing the engine registers ``stop``, ``phase_start``, the epoch and the
channel configuration on entry, so it follows them one cycle late. Free
entries, pending slots and write records are picked one cycle ahead, in groups
of 16 with a registered candidate per group. The apply unit's round-robin pick
has a second register that holds the candidate of the group whose turn it is,
so the grant is that register ANDed with the entries still queued. An entry is
taken at the earliest two cycles after it is queued, and the pick needs two
free cycles after each grant, which the four cycles of the shortest apply
session leave. Address adds (home bucket, spill room) take two or three
stages. Per-tag counts are kept in two 16-bit halves, so a done token leaves
one or two cycles after the last tuple of its batch.

The Murphi model of this protocol (``model/build_inflight.m``) fixed two rules
that the RTL keeps: an entry is never freed while a tuple in either lookup
stage has hit it, and an apply that ends in the cycle its write-back issues
queues the entry again.

Probe engine
------------

The probe table has ``entries`` entries; the entry index is the ARID. An entry
is open from its home read until the first beat of that read is accepted. Only
open entries are compared on lookup. A probe that finds no open entry for its
bucket allocates a new one. Probes wait in a 128-slot buffer as one list per
entry, the tuple in 1R1W RAM and links, matched flags and tags in flops.

The engine takes one probe per cycle into lookup stage 1. A probe that may
need an entry reserves an entry credit and a slot credit as it is taken.
``in_ready`` is formed from flops only: both credits nonzero and an empty
skid entry behind stage 1. Stage 1 waits only while an absent record of an
anti join waits for its turn at the output. A probe taken in such a cycle is
held in the skid entry and moves to stage 1 when it frees, and ``in_ready``
stays low while the skid entry is full. The stage 2 stall is therefore kept
off the path from acceptance to the credit registers. The skid entry adds no
latency, because a probe reaches stage 1 in the cycle after it is taken
whenever stage 1 moves. A stop or an error halt of the engine acts through
one drop register per engine, set in the cycle after either. Drop empties
the skid entry, the lookup stages and the buffer, and the table frees each
entry as its read ends.

When both beats of a bucket have landed, the walk compares one waiting probe
per cycle with the valid slots and writes one record per cycle into the
result queue. With ``next_valid`` set the entry reads the next bucket with the
same ID and keeps its list. The next address is compared with the registered
overflow bounds as the pass's last probe leaves the compare stage, and the
result is registered with the chain decision, so a bad address becomes a
chain error and never reaches the entry table. A write to the one-port macro
replaces its read data, so the walk compares the first probe of a pass with the
RAM output and copies the bucket image into flops in that cycle; later probes
of the pass compare with the copy. Read beats therefore land in every cycle but
the image read, and the read completion bound of the formal proofs does not
depend on the length of a pass. At the chain end semi and anti records are
written from each probe's matched flag and the entry is freed. Probes marked
absent by the Bloom filter take no entry. In an anti join their records share
the engine's output with the walk. The two sides take turns while both wait, so a
long run of absent probes cannot hold back walk records or done tokens. When
the result queue is full, the walk stops and reads already issued stay
outstanding.

The matched flags stay off the emit decision. A flag is written one cycle
after its probe leaves the emit stage, from a registered slot and value. It is
set by a pass with a hit and cleared when the slot is freed, and a stop or a
halt clears all of them, so a slot is always taken with a clear flag. The walk
does not read the flag array while it emits. The buffer loads the flag of the
compared probe into one flop as that probe enters the emit stage, with the
pending write and a set in the same cycle bypassed. The next pass of a probe
can enter the emit stage in the cycle of its previous pass's set, or the cycle
after, only in an inner join, where the flag is not used. In semi and anti
joins a pass that is not the chain end never waits in the emit stage, so the
next pass comes only after the hop read. Assertions compare the flags and the
held flag with a copy written without delay.

Reads wait in two queues, one for home reads of new entries and one for chain
hops, which take turns on AR. Each entry keeps its own hop counter, split in
two halves with a pipelined limit flag and stepped by a registered one-hot
flag, so no 64-way read-modify-write sits on one path. A probe enters the lookup only with a buffer slot
reserved, so a hit never waits in the action stage. An entry closes when the
first beat of its home read is taken, and the walk starts at least three
cycles after that beat, which is longer than the compare-to-join latency, so
a probe that joins in the closing cycle still sees the whole chain (checked in
``model/probe_join.m``).

Result collector
----------------

The collector takes up to four records per cycle from up to four result queues
with rotating priority and packs them into one output beat. Done tokens are
summed per tag. When all ``C`` tokens of the next expected tag are in, its end
marker is sent after the records already taken. ``batch_closed`` pulses in the
cycle after an end marker (not an abort marker) is taken on ``m_axis``, and
``emitted`` gives the records of a taken beat one cycle late in the same way.
The collector is not idle while either is pending.

After ``stop`` the collector sends one abort marker behind any presented
beat. The collector is idle only once the presented beat and the abort marker
have both been taken, and control refuses a start until then, so a beat of a
stopped job never closes a batch of the next one.

Control
-------

Control holds the AXI4-Lite subordinate behind its port slice, the register
file, the job descriptor, the state machine, error capture and the job counters. A drain
completes when the ingress, the predicate, the Bloom unit, the router and
every channel are idle, the collector is idle and no batch is open. A stop
completes when the ingress, the predicate, the Bloom unit, the router and
every channel are idle.

Each unit's idle term is a function of flops alone and covers every stage
that can hold a tuple, a token, a request or a memory transaction. A unit
shows an item from the clock edge of the handshake that takes it, and the
sender stops showing it at the same edge, so an item moving between two units
is always visible on one side. Control registers every idle term once and
ANDs them in a second flop, together with a flag that the input was held in
the sampled cycle (the stop state, or the drain state with the input held).
The two quiet flags are therefore snapshots of one cycle, and one quiet
snapshot completes the drain or stop. The state changes on the third clock
edge after the first cycle in which every term is quiet. A new stage, for
example a register slice on a port or stream, must be ANDed into its unit's
idle term without a flop of its own, or the snapshot would mix two cycles.

.. list-table:: Idle terms
   :header-rows: 1

   * - unit
     - idle when
   * - ingress
     - no beat in the input stage, hash pipeline or output queue (the stage
       shows a beat from its handshake, ``held_q`` from the edge where it
       leaves the stage)
   * - predicate
     - the output skid register is empty
   * - Bloom unit
     - the window is empty, no clear is running or starting
       (``clear_start``), and every bank has an empty request queue and no
       read or fill in its response stage
   * - router
     - no beat in the steer stage, and every channel queue has no entry in
       its write stage, its rows or its skid register
   * - channel
     - both engines idle, the result queue and its skid register empty, no
       ``VALID`` raised on the port, no read, write or write burst
       outstanding, and the port slices empty
   * - build engine
     - no valid entry, pending tuple, apply, compare or act stage, read
       address queued or presented, write record, owed done token, error
       or event waiting
   * - probe engine
     - entry table free with no read presented, probe buffer empty, skid
       entry and both lookup stages empty, walk stages (dispatch, compare,
       emit, chain decision) empty, output queue empty, no owed done token,
       error waiting
   * - collector
     - pick stage, token sums, output register and skid empty, no abort
       marker starting, and no ``batch_closed`` or ``emitted`` pending

A stop does not wait for the collector. Nothing can enter the block after
the snapshot: the input is held, every outstanding transaction is counted in
its channel, and a clear of the Bloom filter starts only from idle.

The clear state lasts from ``bloom_clear_start`` to ``bloom_clear_done`` of
the Bloom unit. A ``clear_done`` that arrives after an abort is ignored.
``filter_valid`` is cleared by ``start_build`` and by every descriptor write
that changes the table (``JOB``, ``EPOCH`` and the per-channel bases and
limits). Only the drain from a build with ``bloom_en`` into the probe phase
sets it, so a stopped build leaves it clear.

In a build without the predicate or the Bloom unit, the top connects its
input straight to its output and ties its ``empty`` high and its
``filtered`` or ``clear_done`` low. The register file keeps ``bloom_en`` at
zero without the Bloom unit, and ``predicate_en`` and the bounds at zero
without the predicate, so control never enters the clear state there.
