Artvin-HJ group-by microarchitecture
====================================

The group-by block ``avh_group_by`` has one clock (``clk``) and one reset,
released through ``avh_reset_sync`` as in the join. Its types and sizes are
in ``avh_gb_pkg``, which imports the join's ``avh_pkg``. The default build is
``GbCfgDefault``: 16 channels, 64 entries and 128 tuple slots per channel, a
router queue of 16, a record queue of 14 and a turn limit of 32.

::

   s_axis -> avh_gb_ingress -> avh_router (the join's)
                                   |
               +-------------------+
               v   (one per channel)
           avh_gb_channel: avh_gb_agg_engine, avh_gb_scan_engine,
                           bucket RAM, record queue, port mux,
                           port slice -> m_axi[c]
               |
   m_axis <- avh_gb_collector <-+
   s_axil -> avh_gb_csr, avh_gb_control, avh_gb_counters -> irq

Every port is registered in the same way as the join's (Artvin-HJ
microarchitecture, section *Port registers*). ``s_axis`` enters the ingress's
input stage, ``m_axis`` leaves the collector's output register, each memory
port has an ``avh_axi_slice`` behind its port mux, and ``s_axil`` has an
``avh_lite_slice`` in front of the register file.

Control to datapath
-------------------

Control drives one ``avh_gb_ctrl_t`` to every unit, and the ingress also gets
``ctrl_next``, the value ``ctrl`` takes at the next edge. The job descriptor
(``avh_gb_job_t``) and the channel descriptors can be written only in idle and
error, so they are stable for the whole job.

.. list-table:: ``avh_gb_ctrl_t``
   :header-rows: 1

   * - field
     - meaning
   * - ``phase``
     - ``GbPhaseAggregate`` in aggregate and drain, ``GbPhaseScan`` in scan,
       ``GbPhaseNone`` in idle and error. In stopping it keeps the phase it
       had, so the owning engine can finish its traffic.
   * - ``phase_start``
     - one-cycle pulse as an aggregate or scan phase begins
   * - ``rescan``
     - with a scan's ``phase_start``, the scan was started by a rescan
   * - ``accept``
     - aggregate state, the ingress may take beats
   * - ``boundary``
     - aggregate with a finish pending, take the rest of the open batch and
       then hold
   * - ``stop``
     - stopping state

The aggregation engine registers ``ctrl``, the job and its channel
descriptor on entry, because they reach 16 channels over long wires, so it
follows them one cycle late. The scan engine, the collector and the channel
steering use ``ctrl`` directly.

Ingress and hash
----------------

The ingress (``avh_gb_ingress``) takes the beat into ``avh_stream_stage``,
checks ``TKEEP`` per lane there and counts present and mixed lanes for
``ACCEPTED`` and ``STREAM_ERRORS``. The hash is the join's ``avh_hash_mix``,
four lanes of six stages, so a key lands in the same channel and bucket in
both blocks. A beat taken on ``s_axis`` in cycle t is in the stage in t+1, its
hashes leave the lanes in t+7, and it is presented to the router in t+8.

- Tuples enter four per-lane queues as they leave the stage. Their hashes
  follow six cycles later into a queue of their own, and the beat is shown to
  the router once its hashes are in. Both queues pop together.
- The queues hold ten beats (``HashStages + 4``). A beat is taken only when the
  queue count, the staged beat and a beat taken in the deciding cycle leave
  room, so the hash never stalls. The count of the lane 0 queue covers the
  hash pipeline, because a beat is counted from the cycle it leaves the
  stage.
- A beat with no tuple ends in the stage, ``TLAST`` included. Its ``TLAST``
  still counts in ``BATCHES``.
- Batches have no output, so every beat leaves with ``last`` and the batch
  tag clear, and the router never makes batch-end tokens. The join's batch
  tags, open-batch limit and discard mode are absent.

``s_axis_tready`` leaves its own flop and is decided a cycle ahead from
``ctrl_next``. The ``TLAST`` of a beat taken in the deciding cycle is not
looked at, to keep the port off the ready path.

.. list-table:: ``s_axis_tready`` in the next cycle
   :header-rows: 1

   * - ``ctrl_next``
     - ``s_axis_tready``
   * - ``stop`` or ``phase_start``
     - low
   * - ``accept`` without ``boundary``
     - high if the queue has room
   * - ``accept`` with ``boundary``
     - high if a batch is partly accepted, no beat is taken in the deciding
       cycle, and the queue has room
   * - none of these
     - low

In accept mode the input takes one beat per cycle while the queue has room,
and under the boundary the rest of a batch is taken at most every other
cycle. ``held`` is high once
the boundary is in force, ``s_axis_tready`` is low, no beat is in the stage
and no batch is open. Control moves from aggregate to drain on
the registered ``held``.

Channel router
--------------

The router is the join's ``avh_router``, sized by ``avh_gb_router_cfg``
(channels, router depth, no Bloom unit and no predicate). It steers lane ``i``
to channel ``hash[log2(C)-1:0]`` with bucket index ``hash[4 +:
log2_buckets]`` and takes a beat only while every channel queue has room for
four entries (Artvin-HJ microarchitecture, section *Channel router*). The
router is not flushed by a stop. Its queues drain into the channels, which
take every entry during ``stop`` and count each tuple as dropped.

Channel
-------

A channel (``avh_gb_channel``) holds one aggregation engine, one scan engine,
the bucket RAM, the record queue, the join's port mux and the port slice.

- The bucket RAM is four one-port 64 x 256 macros behind ``avh_ram_1p``, one
  per bucket beat, read latency one cycle. Row ``e`` belongs to entry ``e``,
  and the entry number is the AXI ID of every read and write. The scan
  engine drives the RAM in the scan phase and the aggregation engine at other
  times.
- The port mux gives the port to the engine of ``ctrl.phase``
  (``GbPhaseAggregate`` as the join's build owner, ``GbPhaseScan`` as its
  probe owner). The owner changes only while nothing is raised or
  outstanding, as in the join.
- The record queue is an ``avh_fifo`` of 14 records in flops, which stays
  under the 4,096-bit limit for flop arrays. It is flushed by ``stop``, and
  records presented during a stop are taken and dropped. Unlike the join's
  channel there is no register stage between the queue and the collector.
- The events of both engines are summed field by field into one registered
  ``avh_gb_events_t``, and their error reports are merged into one
  registered ``avh_err_t``, a report of both in one cycle counting as an
  extra error.

Aggregation engine
------------------

The engine (``avh_gb_agg_engine``) holds the in-flight table of 64 entries,
the tuple buffer (``avh_gb_agg_lists``), the turn unit with the apply unit
(``avh_gb_agg_turn``, ``avh_gb_apply``) and the write unit
(``avh_gb_agg_writes``). An entry owns the whole chain of its home bucket
from allocation until it is freed.

.. list-table:: Entry state (flops, one per entry)
   :header-rows: 1

   * - flop
     - meaning
   * - ``ent_valid_q``
     - allocated
   * - ``ent_index_q``
     - home bucket index, the lookup tag
   * - ``ent_bucket_q``
     - bucket whose image the entry holds or is reading
   * - ``ent_home_q``
     - that bucket is the home bucket
   * - ``ent_open_q``
     - home-open, hitting tuples join the current pass
   * - ``ent_read_q``, ``ent_sent_q``
     - read queued or outstanding, read presented on AR
   * - ``ent_ready_q``
     - the image is complete in the entry's RAM row
   * - ``ent_beat_q``
     - next beat position of the read in flight
   * - ``ent_rerr_q``, ``ent_poison_q``
     - an earlier beat of the read failed, the image is poisoned
   * - ``ent_queued_q``
     - in the apply queue
   * - ``ent_hops_q``
     - hops taken from the home bucket in this walk

Input stages
~~~~~~~~~~~~

The lookup has the two stages of the join's build engine. A tuple taken from
the router in cycle t is compared in t+1 and acts in t+2.

- The compare stage matches the tuple's 21-bit index against ``ent_index_q``
  of every valid entry in parallel. Every valid entry is compared, not only
  home-open ones.
- The act stage appends a hit to the entry's pass list when ``ent_open_q`` is
  set and to its next-pass list when it is clear. A miss takes the entry from
  the free pick (``avh_free_pick``, a registered candidate per group of 16),
  sets home, home-open and read, and queues the home read.
- A tuple in the compare stage whose index equals that of an allocation in
  the act stage takes the new entry through the bypass, so its act stage sees
  a hit.
- Every tuple taken reserves a slot. ``in_ready`` needs the slots in use plus
  the tuples in both stages below 128, so the act stage never waits for the
  buffer to drain. It can still wait a cycle for the slot pick's registered
  candidate.
- The act stage also waits when a miss finds no free entry or no room in the
  read queue, and for one cycle whenever a commit or a home re-read moves
  the lists. The compare stage holds its tuple and compares again.

The model lets a tuple append in the cycle of a commit or re-read, choosing
its list by the home-open bit after that edge (Protocol models, section
*Aggregation engine*, decision 2). The RTL stalls the act stage in that cycle
instead, so the lists of an entry have one writer per cycle, and the stalled
tuple then appends by the home-open bit after the edge, which is the model's
outcome.

Tuple buffer and lists
~~~~~~~~~~~~~~~~~~~~~~

The buffer has 128 slots. The 128-bit tuple is written once into a 1R1W RAM
of two 128 x 64 regfiles, and links, free and in-flight bits and a merged
flag sit in flops. Each entry has a pass list and a next-pass list (head,
tail and non-empty flag), and one hop list belongs to the entry in the turn
unit.

- An append writes the tuple, the link from the old tail and the merged flag
  (set when the tuple joined an allocated entry). An append to a list that
  empties in the same cycle starts it afresh.
- A pop takes the head of the running entry's pass list, and the tuple is
  read from the RAM in the next cycle. The slot stays in flight until its
  result comes back. It is then freed, or linked to the tail of the hop list
  when it found no group in a full bucket.
- A commit makes the hop list the entry's pass list and puts the rest of the
  old pass list at the head of the next-pass list.
- A home re-read makes the next-pass list the pass list.
- A flush (stop) clears every list at once. Slots in flight stay reserved
  until their results return, and ``listed`` (reserved less in flight) gives
  the number dropped.

Reads and landing
~~~~~~~~~~~~~~~~~

Reads wait in a four-entry queue and leave from the engine's AR register, two
cycles after the act stage for an allocation, with ``ARLEN`` 3. Hop reads go
first, then re-reads, then allocations, one a cycle.

R is never held. Each beat is taken into registers with its entry and its
position within the bucket (from the entry's ``ent_beat_q``), and lands in
the macro of that position at the entry's row in the next cycle, so beats of
different IDs interleave freely. The registers keep the beat's ID off the
turn unit's decisions in the cycle it arrives, which did not meet the clock
at the full size. A header of another epoch is written as an empty header
with the job's epoch, and reserved header bits are written as zero. A
landing beat always has its macro, and the turn unit reads or stores only
the macros left free.

The bookkeeping of a beat waits the same cycle in registers. With the last beat of a
read in cycle r, the entry is ready in r+2, and it is poisoned if any beat of
the read failed.

Apply queue and home re-read
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Both are rules on state, checked every cycle with a combinational round-robin
pick (``avh_rr_arb``) over the 64 entries.

- An entry is queued for the turn unit when it is valid and ready, its pass
  list is not empty, and it is neither queued nor in a turn. One entry is
  queued per cycle into a 64-deep queue that carries its poison bit. An
  append that lands after the rule was evaluated is seen in the next cycle,
  so it is never stranded.
- An entry re-reads its home bucket when it is away from home, its
  next-pass list is not empty, its pass list is empty, it is neither queued
  nor in a turn, no read of it is outstanding and every write it issued has
  its B. Waiting for B keeps the re-read from overtaking a write of the same
  bucket on another AXI channel. The winner waits in one register and issues
  when the read queue has room and no commit moves the lists in that cycle.
  The issue sets home and home-open, clears the poison and hop count, and
  turns the next-pass list into the pass list.

The model queues an entry only when its ID can take one more write
(Protocol models, section *Aggregation engine*, decision 9). The RTL leaves
that check out of the queue rule, because a turn that ends with both write
records of its entry busy simply waits in its end state, for at most one
write response, and goes on applying if new tuples arrive meanwhile.

Turn unit
~~~~~~~~~

The turn unit takes one entry at a time from the apply queue and runs it
through the states below.

.. list-table:: Turn states
   :header-rows: 1

   * - state
     - meaning
   * - ``TurnIdle``
     - no entry
   * - ``TurnRun``
     - one tuple popped per cycle while the pass list is not empty
   * - ``TurnDrain``
     - pops stopped, waiting for results and the SUM stages
   * - ``TurnEnd``
     - the turn has ended and waits for a write record, the store register
       or the read queue
   * - ``TurnLink``
     - an overflow bucket is linked and the old image is pushed
   * - ``TurnFresh``
     - the apply unit loads an empty image of the new bucket
   * - ``TurnDrop``
     - a poisoned entry's pass list is popped and dropped, one tuple per
       cycle

A turn starts only when the entry's image is already in the apply unit or in
the prefetch buffer, so the load takes no cycle of its own.

- **Kept image.** The apply unit keeps the image of the last entry it ran. An
  entry that comes back with its image kept starts without a load. A read
  queued for its row drops the kept image.
- **Prefetch buffer.** While a turn runs, the turn unit reads the queue
  head's row into a four-beat buffer, each macro in a cycle in which no beat
  lands there and no store is left for it. With the unit idle, an entry
  whose last read beat came in cycle r is queued in r+2, prefetched in r+3
  and r+4, and starts in r+5, and its first tuple is compared in r+6.
- **Store register.** When an entry leaves the unit without a hop read, its
  working image is captured in the store register and written back to its
  row, each beat in a cycle in which no beat lands in that macro. A read queued for the same row
  cancels what is left, because the read data replaces the image. A turn
  that ends and leaves waits until the previous store has finished.
  Simulation checks the cancel with per-row flags: a read queued since the
  last captured image, the beats of that read landed, and the beats of the
  image stored. No store beat may land on a macro that already holds a beat
  of the later read, and every prefetched beat of a turn must come from the
  same complete source, either the stored image or the whole later read.
- The first tuple of a turn is popped in its start cycle, except when the
  previous turn commits in that cycle.

A turn ends when its pass list is empty and its last result has settled, or
when it reaches the turn limit. The limit of 32 applies only while another
entry waits in the apply queue or the entry has a hop list. A lone hot entry
runs on with its image kept, and only the 8-bit event width of the applied
count caps a turn at 255 updates. The plan bounds every turn, and the RTL
relaxes the bound in this way so that one key keeps the apply unit busy.

.. list-table:: Turn timing, with t the cycle in which the last tuple of a turn is compared
   :header-rows: 1

   * - case
     - first tuple of the next turn compared in
   * - next entry prefetched, no hop
     - t+4
   * - same entry queued again (image kept)
     - t+6
   * - hop by a read
     - t+5 for the next entry, the hopping entry when its read lands
   * - overflow bucket linked (``TurnLink``, ``TurnFresh``)
     - t+7, the same entry on the new bucket

The end of a turn is in t+3 at the earliest, and the write-back is pushed in
that cycle. The head of the apply queue is a register, loaded straight from
the push when the queue behind it is empty. A turn that starts in the cycle
the previous one leaves pops its first tuple in the next cycle, because the
leave decision and the pop of the new entry's list head did not fit in one
cycle at the full size. The table's cycles are from before that change and
were not measured again.

Apply unit
~~~~~~~~~~

The apply unit (``avh_gb_apply``) holds the working image in flops: header
fields, three keys, three counts and the A and B fields of each slot as 72-bit
values (``avh_gb_apply_field``). A tuple given in cycle p is compared in p and
its result (applied, created or to the hop list) is valid in p+1.

- The key is compared with the valid slots. A match touches that slot. With
  no match and a free slot, the tuple creates a group in the next slot in
  order (count 1, SUM the extended value, MIN and MAX the value), and the key
  register is written at once, so the next tuple of the turn sees it. With no
  match in a full bucket, the tuple goes to the hop list.
- The count is split into two 24-bit halves. The low half is added in p and
  the high half in p+1 with the registered carry.
- SUM is split into three 24-bit chunks. Chunk 0 is added in p, chunk 1 in
  p+1 and chunk 2 in p+2, each with the carry of the chunk below, and the
  carry out of chunk 2 is dropped, which wraps the sum at 2^72.
- Every slot adds and compares in parallel with the key compare, and the hit
  only selects a result, so the key compare and a 64-bit add or compare are
  never on one path.
- MIN and MAX compare the whole 64-bit value in p, with the sign bit flipped
  for a signed field, and write the field in p. The extension byte is 0.
- ``busy`` is high in p+1 and p+2 after a tuple that matched or created. A
  load, a link and a dirty clear need ``busy`` low.

Back-to-back tuples of one slot run at one per cycle with no forwarding mux.
Each chunk and count half of a tuple is updated in the slot register before
the next tuple's stage for that chunk reads it, so the stagger itself does
what the plan calls forwarding.

Write-back
~~~~~~~~~~

The apply unit keeps a dirty bit per beat. A touched slot dirties its beat,
and a created group or a link dirties the header as well. At the end of a
turn with a dirty image, the turn unit pushes the image, its dirty mask, its
bucket and the turn's applied count to the write unit. The mask is then
cleared, while a tuple in the same cycle keeps its beats, which belong to the
turn that starts there.

- The write unit copies the whole image into its image buffer at the push.
  ``AWADDR`` is the bucket address plus 32 times the first dirty beat,
  ``AWLEN`` the span less one, and ``WSTRB`` is all set on dirty beats and
  clear on clean beats inside the span. An update of an existing group is one
  W beat.
- AW waits in a two-entry queue and W leaves one beat per cycle from a
  register, both two cycles after the push.
- Each entry has two write records (bucket number and applied count), held in
  one 128 x 64 regfile, with a count, head and tail per entry in flops. All
  writes of an entry carry its ID, so their B responses come back in order.
- B is always taken. The response waits a cycle in a register and the record
  is read in the next, giving the error report and the ``UNCERTAIN``
  increment.
- A push needs the image buffer free, room in the AW queue and a free record
  of the entry.

Because the write data is copied out at the push, a hop read can land in the
entry's row right away. This replaces the model's write data read from the
row at issue (Protocol models, section *Aggregation engine*, decision 8).

Hops and overflow allocation
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A turn that ends with a hop list commits to a hop, unless a stop is in
force.

- If the image has ``next valid``, the dirty image is written back, the next
  bucket is read with the entry's ID into its own row, and the entry leaves
  home. A turn that only moved tuples to the hop list writes nothing.
- If not, the entry links the bucket at the bump pointer. ``TurnLink`` sets
  ``next valid`` and the address in the header, pushes the old image (the
  link always makes it dirty) and advances the bump pointer. ``TurnFresh``
  loads an empty image with the job's epoch, and the hop list is applied to
  it. The first write of the new bucket always includes its header.
- The link waits for a free write record before it starts, so the linked
  image is pushed in the next cycle whatever comes. A stop in that cycle
  still takes the bucket, and the new bucket is then written with its header
  alone.
- At a hop home-open is cleared and the hop count rises by one.

The bump pointer restarts at the overflow base at the start of every
aggregate phase and is kept through the scan and any rescan, which read the
overflow region up to it.

Errors and poison
~~~~~~~~~~~~~~~~~

- **Read error.** The first failing beat of a read is reported with the
  bucket's address. At the last beat the entry is ready and poisoned, and it
  is queued with its poison bit. The turn unit takes a poisoned entry in
  ``TurnDrop``, without a load, and drops its pass list one tuple per cycle.
  A home re-read clears the poison.
- **Write error.** The write record gives the bucket address, and its applied
  count goes to ``UNCERTAIN``.
- **Exhausted overflow region.** A commit with no next bucket and the bump
  pointer at the limit commits the hop list as the pass list, poisons the
  entry and writes back the dirty image, and ``TurnDrop`` drops the hop list.
  The report carries the overflow limit.
- **Chain error.** A commit that needs a next-bucket read after as many hops
  as the overflow region has buckets takes the same path, and the report
  carries the address of the refused bucket. So does a next address outside
  the overflow region or off a bucket boundary. The turn unit compares the
  working image's ``next`` with the registered bounds in every cycle and keeps
  the result in a flop, which the commit reads. An image changes at a load or
  a link only, and a turn ends two cycles after its load at the earliest, so
  the flop always holds the check of the current ``next``.

The model keeps an entry in place after an exhausted region and applies the
rest of its pass there (Protocol models, section *Aggregation engine*,
decision 6). The RTL poisons the entry and drops the hop list instead, and
the rest of the pass waits in the next-pass list until the stop that the
error causes drops it. This reuses the poison path, and the job stops on the
error in both, so they differ only in whether that rest counts as applied or
dropped.

The three sources (read, write, turn) are registered and merged into one
report per cycle, with the extra ones counted.

Stop
~~~~

From the registered ``stop``, the engine takes no tuple from its input, drops
the tuple in its act stage and flushes every list, the apply queue, the read
queue and a waiting re-read. A read not yet presented is cancelled, and its
entry is marked ready and poisoned. Reads already presented land as usual.

The running turn pops nothing more. Results of tuples already given still
apply, and a tuple that returns for the hop list is dropped instead. The turn
then ends without a hop and writes back its dirty image, so every image that
holds applied updates reaches memory. Entries are freed as their writes are
answered. Dropped tuples are counted where they are lost: in the act stage,
as the ``listed`` count at the flush and as each hop result under stop, and
the channel counts the router entries it drops.

Rules for one entry per home bucket and a key once per chain
------------------------------------------------------------

One entry per home bucket:

- Every valid entry is compared, whether it is at home or not.
- An allocation in the act stage reaches a same-index tuple in the compare
  stage through the bypass.
- An entry is freed only when both lists are empty, it is neither queued nor
  in a turn, no read is owed, every write has its B, no tuple in either input
  stage has hit it and no re-read is waiting for it.
- The free pick is registered, so an entry freed at an edge is allocated one
  cycle later than the model allows, at the earliest.

A key once per chain:

- Slots fill in order and are never freed, so only the last bucket of a
  chain has a free slot. A tuple creates a group only in a bucket that is not
  full.
- A group created in a turn is seen by every later tuple of that turn.
- A tuple with no match in a full bucket goes to the hop list, and the hop
  list is applied only to the next bucket of the chain, after the commit at
  the end of the turn. Every tuple of a hop list has therefore been compared
  with every earlier bucket of the chain.
- Tuples join the pass only while home-open is set. At a commit the rest of
  the pass goes to the head of the next-pass list, and only a home re-read
  applies them, from the home bucket.
- A re-read waits for every B of the entry, and an entry is freed only after
  its last B, so no read returns a bucket older than a write already issued.

Assertions in the engine check a unique index per valid entry, a one-hot
hit, one read source per cycle, slot conservation across all lists, and that
the home-open bit is set only at home.

Scan engine
-----------

The scan engine (``avh_gb_scan_engine``) reads the home buckets from index 0
to ``2^log2_buckets - 1``, then the overflow region from its base up to the
final bump pointer, one bucket per read with ``ARLEN`` 3. The entry from its
own free pick is the ARID, so up to 64 reads are outstanding. ``RREADY`` is
high for the whole scan phase.

- Each beat goes into the macro of its position at the entry's row, found
  from a per-entry beat count. The end of a bucket is handled a cycle later
  from registers. A bucket with a failed beat is reported and dropped, and a
  bucket that lands under ``stop`` is dropped. Other buckets enter the landed
  queue, in landing order.
- Extraction reads the header of the landed queue's head from macro 0. The
  header is decoded from the read register in the next cycle, and its slot
  count is kept in a flop while it waits. A header of another epoch, or with
  count 0, frees the entry at once.
- Valid slots are read one per cycle, and each record is presented to the
  record queue from the read register of its macro in the cycle after the
  read. A record that is not taken in that cycle is copied into a 256-bit
  hold register and presented from there. No macro is read again until the
  record is taken.
- A macro's read data is defined only until the macro's next write, and
  landing beats write the macros at any time. For this reason nothing waits
  in a read register. Holding ``RREADY`` low instead would break the rule
  that ``RREADY`` stays high, and it would stall reads whenever the sink
  stalls.
- A landing beat always has its macro, and the header or slot read waits a
  cycle.

A bucket whose last beat is taken in cycle r has its header read in r+2 and
its first record presented in r+5. A bucket of k groups takes k cycles of
slot reads, with the next header read overlapped, and a bucket of one group
or none takes two cycles.

When the record queue is full, the presented record waits, the landed queue
fills and issue stops when every entry is in use. Nothing runs from the
record stream to AR. The engine reports ``done`` once it has issued every
read, every entry is free and no AR or record is presented. A stop ends
issue, flushes the landed queue and the extraction, and frees every entry
with no read outstanding. The rest are freed as their buckets land.

Record collector
----------------

The collector (``avh_gb_collector``) takes up to two records per cycle,
straight from the 16 record queues, with rotating priority, and packs them
into one beat, record 0 first. A beat of one record has the upper ``TKEEP``
half clear. The output stage is a register with one skid entry, so its input
ready and every port output leave flops and ``m_axis_tready`` only enables
them. A record taken in cycle c is on ``m_axis`` in c+1 when the register is
free.

- A scan opens at its ``phase_start``. Its end marker is pushed when every
  channel's ``done`` is high, no queue presents a record and control's
  ``error_pending`` is low. It carries the count of records sent into the
  output stage, the ``APPLIED`` and ``DROPPED`` values (one cycle behind the
  counters) and the abort, error and rescan flags.
- After ``stop`` with a scan open, no record is taken. A record beat in the
  skid entry, never presented, is dropped and taken off the count, the
  presented beat stays valid until taken, and the aborted marker is pushed
  behind it once ``error_pending`` is low. A stop after the normal marker has
  been pushed changes nothing.
- ``emitted`` gives the records of a taken beat one cycle late, and
  ``marker_sent`` pulses one cycle after the marker is taken.
  ``marker_pending`` is high from the scan's start until its marker is taken.
- The collector is idle when no scan is open or the open scan was aborted,
  so a stop never waits for the stream.

Control
-------

Control (``avh_gb_control``) holds the state machine, the command decision,
the descriptor check and the join's ``avh_err_capture``.

- A command is decided two cycles after its write, so the descriptor check,
  which runs all the time in two registered stages, has seen the last
  descriptor write. The command write's B is held until then. A marker still
  owed blocks start and rescan ahead of every other cause.
- ``finish`` sets the finish flag, which raises ``boundary``. The state
  moves to drain on the registered ``held`` of the ingress.
- The scan ends on the registered ``marker_sent``.
- Error capture takes reports in aggregate, drain, scan and stopping. A
  report outside stopping starts a stop that ends in the error state. A
  report in stopping, after an abort, makes that stop end in the error state
  as well.
- ``error_pending`` is high while a channel's error register holds a report
  or a report is in one of the capture's three stages. The collector forms no
  end marker while it is high, so the marker's error flag, which is the
  capture's valid bit, includes every report made before the marker. A report
  in the scan reaches the capture while the state is still scan, so its stop
  ends the scan with the aborted marker.
- Table valid is set when the drain completes, and cleared by a start and by
  every accepted descriptor write.

A drain completes when the ingress, the router, every channel and the
collector are idle. A stop completes when the ingress, the router and every
channel are idle. Control registers every idle term once and ANDs the
registered terms in a second flop with a flag that the state was drain or
stopping in the sampled cycle, as the join does (Artvin-HJ microarchitecture,
section *Control*). One quiet snapshot completes the drain or stop, and the
state changes on the third clock edge after the first quiet cycle.

.. list-table:: Idle terms
   :header-rows: 1

   * - unit
     - idle when
   * - ingress
     - no beat in the input stage and the lane queues empty (the count covers
       the hash pipeline)
   * - router
     - no beat in the steer stage and every channel queue empty, as in the
       join
   * - channel
     - both engines idle, the record queue empty, the port mux quiet (no
       ``VALID`` raised, nothing outstanding), the port slice empty, and the
       channel's registered events and error report clear
   * - aggregation engine
     - no valid entry or reserved slot, both input stages empty, apply queue
       empty, no re-read waiting, read queue and AR register empty, no beat
       in the landing registers, write unit empty (image buffer, AW queue and
       register, W register, no write record open, no B in its response
       registers), turn unit idle (``TurnIdle``, no tuple or result in the
       apply pipeline, apply unit not busy, no store left), and its error and
       event registers clear
   * - scan engine
     - not issuing, every entry free, no AR or record presented, no beat in
       the landing registers, no header held and no bucket being extracted
   * - collector
     - no scan open, or the open scan aborted

The channel's idle includes its registered events and error, so a snapshot
never runs ahead of the counters or the error capture.

Registers and counters
----------------------

``avh_gb_csr`` holds the register map of the specification behind
``avh_lite_slice``. Writes go through ``avh_lite_write``, which answers a
write with a partial strobe and drops it, and the channel descriptors are
``avh_chan_desc``, whose bump words are read-only. A descriptor write outside
idle and error sets ``CONFIG_ERR`` to 6. A ``CONTROL`` write with a reserved
bit set is passed on as four command bits, so control refuses it as it does
several commands. Reads go through three registered stages (decode, one word
per window, response), one read at a time, and a counter read adds the
pending carry in the last stage.

``avh_gb_counters`` registers every channel's events, sums them in groups of
four channels and then across groups, and feeds 13 split 48-bit counters
(``avh_split_counters``) with registered carries. The ``APPLIED`` and
``DROPPED`` values for the marker are whole values one cycle behind.
``STREAM_ERRORS`` is a saturating ``avh_stream_count``. Start clears every
counter and rescan clears ``EMITTED``.

Shared modules
--------------

The block uses these modules of the join and of the common library, some
with new parameters:

- from the join: ``avh_hash_mix``, ``avh_router`` with ``avh_router_fifo``,
  ``avh_port_mux`` and ``avh_err_capture``
- common: ``avh_reset_sync``, ``avh_fifo``, ``avh_skid``, ``avh_reg_slice``,
  ``avh_axi_slice``, ``avh_lite_slice``, ``avh_lite_write``,
  ``avh_chan_desc``, ``avh_split_counters``, ``avh_stream_count``,
  ``avh_stream_stage``, ``avh_rr_arb``, ``avh_free_pick``, ``avh_ram_1p`` and
  ``avh_ram_1r1w``

Budgets
-------

The throughput targets are those of the specification, section
*Throughput*, and the measured rates are from ``make test`` (``perf_gb_*``).
The per-channel figures below are our arithmetic from those rates, with 16
channels and a memory latency of 150 cycles on average. A tuple waits about
150 + 10 = 160 cycles for its read and turn, and an entry lives about
150 + 10 + 150 = 310 cycles (read, turn, write response).

.. list-table::
   :header-rows: 1

   * - case
     - need per channel
     - capacity per channel
   * - uniform, 2^18 keys each 4 times, 2.0 tuples/cycle (measured 2.654,
       ``perf_gb_uniform``)
     - 2.0 / 16 = 0.125 tuples and reads per cycle, 0.5 R beats per cycle,
       0.125 x 310 = 39 entries, 0.125 x 160 = 20 slots. At the measured
       rate 0.166 tuples per cycle, about 51 entries and 27 slots, and
       2.654 x 1.360 / 16 = 0.23 W beats per cycle
     - 64 entries, 128 slots, 1 R and 1 W beat per cycle
   * - Zipf 1.0 over 2^18 keys, 1.5 tuples/cycle (measured 3.456,
       ``perf_gb_zipf``)
     - hottest key 1 / H(2^18) = 1 / 13.05 = 7.7 % of tuples, hottest channel
       about 7.7 % + 92.3 % / 16 = 13.5 %, so 0.2 tuples per cycle at the
       target and 0.47 at the measured rate. W on average
       3.456 x 0.905 / 16 = 0.20 beats per cycle
     - 1 update per cycle
   * - one key, 0.9 tuples/cycle (measured 0.979, ``perf_gb_one_key``)
     - 0.9 updates per cycle on one slot
     - turns of 255 updates with a switch of five cycles,
       255 / 260 = 0.98 updates per cycle, one W beat per turn
       (1 / 255 = 0.004 per tuple, measured 0.004)
   * - scan of the uniform table, 1.8 records/cycle (measured 1.995,
       ``perf_gb_uniform``)
     - 1.8 / 16 = 0.11 records per cycle, about one group per home bucket
       (2^18 keys over 16 x 2^14 buckets), so 0.11 buckets and 0.45 R beats
       per cycle and 0.11 x 150 = 17 entries
     - 64 entries, 0.25 buckets per cycle (4 R beats each), the collector's
       2 records per cycle

.. list-table:: Storage per channel
   :header-rows: 1

   * - store
     - size
     - implementation
   * - bucket RAM
     - 64 x 1024 bits
     - four one-port 64 x 256 macros
   * - tuple buffer
     - 128 x 128 bits
     - two 128 x 64 regfiles
   * - write records
     - 128 x 64 bits
     - one 128 x 64 regfile
   * - record queue
     - 14 x 256 bits
     - flops

The paths to watch at the clock target are the 64-entry tag compare with its
allocation bypass, the three 64-bit key compares with slot select, the 24-bit
SUM chunks and the 64-bit MIN and MAX compare at one per cycle, the
collector's pick straight from 16 queues, and the register read mux. The
block has not yet been through synthesis or layout.
