Design review
=============

The plan was reviewed before any RTL was written, by reviewers who had only
the requirements and the plan. They worked concrete cases through it and
reported the faults they could show. A second review of the plan raised the
cases D1 to D5. A review of the RTL against the specification raised E1 to
E4, and the reset bench from unknown state found E5. E6 to E13 came from a
review of the timing results, the drain and stop completion, the hash mix and
the test and proof gaps. Each row gives the case, its severity, what the design does
about it and the test or run that covers it. Test names are those of
``dv/tests/regress.list``, and every one of them passes in ``make test``.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - With a 2-bit batch tag, five one-beat batches accepted while the first
       still waits on memory reuse a tag. Counts of two batches merge and the
       drain waits for a marker that never comes.
     - high
     - 4-bit tag, 16 open batches. The ingress counts open batches until their
       end marker is taken and holds a beat that would open a seventeenth.
     - ``short_batches``, ``tb_ingress``
   * - R2
     - A TLAST beat whose four tuples all go to one channel needs five queue
       writes (four tuples and a batch token), so one is lost.
     - high
     - The last tuple per channel of a TLAST beat carries the batch end. Only
       channels without a tuple get a bare token.
     - ``tb_router``, ``one_channel``
   * - R3
     - The apply unit pops the last pending tuple while an insert to the same
       bucket appends in the same cycle. The entry writes back, is never
       queued again, and the insert is stranded.
     - high
     - Queueing for apply is a rule on state checked every cycle. The
       list-empty and free tests see a same-cycle append through a bypass.
     - ``make model`` (build model), ``tb_build_engine``, ``hot_key``
   * - R4
     - Build engines keep no batch tags, so build batches never get end
       markers and the drain into probe never ends.
     - high
     - Pending inserts carry their batch tag. Engines count per tag and write
       done tokens in batch order.
     - ``build_markers``
   * - R5
     - Interleaved read beats of different IDs fill a two-bucket staging
       buffer with first halves and R deadlocks.
     - high
     - Read beats land by ID in the channel's bucket RAM.
     - ``interleave64``, ``tb_probe_engine``
   * - R6
     - A table built with the filter on, then another built with it off and
       probed with it on, is probed against the wrong filter.
     - high
     - ``filter_valid`` is cleared by every build start, descriptor writes
       and stopped builds, and set only by a filter-on build entering probe.
       A probe start with the filter on and the flag clear is refused.
     - ``tb_control``, ``bloom_stale``
   * - R7
     - A second build into the same table and epoch restarts the bump
       pointer, overwrites live overflow buckets and loops a chain, so a
       probe never ends.
     - high
     - Every build uses a fresh epoch (documented rule). A probe entry that
       hops more often than the overflow region has buckets raises the chain
       error.
     - ``chain_loop``, ``tb_probe_engine``
   * - R8
     - Abort while AR or AW is presented but not accepted. The stop treats it
       as not outstanding, and the next owner of the port drops VALID or
       gets a stale response.
     - high
     - A transaction is outstanding from its first VALID. Stops, drains and
       owner changes wait for no VALID and zero outstanding. Asserted in the
       port mux.
     - ``abort_ready_low``, ``abort_stall``; port mux assertions in every test
   * - R9
     - A build read returns SLVERR and the engine applies inserts to the
       returned data and writes it back over a good bucket.
     - high
     - An errored read poisons its entry. It is never applied or written
       back and its tuples are dropped.
     - ``build_errors``, ``error_random_1`` to ``_6``, ``tb_build_engine``
   * - R10
     - Slots with links need three regfiles and two writes per cycle on a
       one-write-port macro.
     - medium
     - Only the 128-bit tuple is in RAM (two 128 x 64 regfiles), written
       once. Links, tags and flags are flops.
     - synthesis run (``make synth``)
   * - R11
     - Beat-wide queues of about 5,000 bits exceed the 4,096-bit macro
       threshold with no macro of that shape.
     - low
     - Split into four per-lane flop arrays.
     - synthesis run (``make synth``)
   * - D1
     - After an abort, beats of the old job still presented by the source
       enter the next job as its first tuples.
     - high
     - After a stop the block stays in the stopped state, taking and
       discarding input, until software writes ``resume``. Starts are
       refused before that.
     - ``abort_leftover``, ``tb_control``
   * - D2
     - A table region that held other data can contain headers with the
       job's epoch, read as live buckets with random next pointers.
     - high
     - Software must zero the home region before its first use and after
       any other use. The memory model returns random data for lines never
       written, so a test that skips the zeroing fails.
     - every top-level test (the memory model returns random data for
       lines never written)
   * - D3
     - A stop completes while an applied insert still waits to be written
       back, so the inserted count disagrees with the table.
     - high
     - A stop completes only when every engine is idle, which includes no
       image awaiting write-back.
     - ``abort_sweep``, ``tb_build_engine``
   * - D4
     - A result beat stalled at abort is taken after the next job starts and
       its records are attributed to the new job.
     - medium
     - After a stop the collector sends an abort marker behind any presented
       beat and ahead of later output.
     - ``abort_stall``, ``tb_result_collector``
   * - D5
     - Descriptor writes during a build can leave the Bloom filter trusted
       for another table.
     - high
     - The descriptor can be written only in the idle state. Other writes
       are refused.
     - ``registers``, ``tb_control``
   * - E1
     - A stopped job's end marker, still presented at the stop, is taken
       after the next job has opened 16 batches. It closes one of them, so a
       seventeenth batch reuses a tag that is still open.
     - high
     - A start is refused (``CONFIG_ERR`` 7) until the presented beat and
       the abort marker of the stopped job have been taken.
     - ``review_stale_close``
   * - E2
     - A second stop with the result stream still stalled writes its abort
       marker over the first one, which is lost.
     - medium
     - As E1: the next job cannot start, so it cannot stop, before the first
       abort marker has been taken.
     - ``review_double_abort``
   * - E3
     - A beat of a stopped job taken after the next start counts in that
       job's ``EMITTED`` and ``BATCHES``, and the specification did not say
       which job it belongs to.
     - low
     - Closed by E1, since no such beat can be left at a start.
     - ``review_stale_close``
   * - E4
     - In an anti join with the Bloom filter on, records of filter-absent
       probes took the probe engine's output ahead of walk records and end
       markers. One long batch of absent probes held a walk record back for
       the whole batch (12,499 cycles for 16,384 probes with the sink ready a
       quarter of the time).
     - medium
     - Absent records and the walk side take turns at the output while both
       wait.
     - ``review_absent_starve``, ``bloom_anti_flood``
   * - E5
     - ``RREADY`` and ``BREADY`` of the memory ports were high in reset,
       although no port may accept a transfer before the synchronized reset
       is released.
     - medium
     - The memory port slices hold both low until one cycle after the
       release, since their ready flops are reset low.
     - ``tb_gate_xstart``
   * - E6
     - A drain or stop completed after eight quiet samples in a row of the
       registered idle signals. A unit that showed work more than five cycles
       after taking it, or a later pipeline stage left out of an idle term,
       would let a drain end with build writes in flight or a port change
       owner with a transaction outstanding, and no test would fail. The Bloom
       clear start, the router's queue write stage and the walk's chain stage
       were outside their units' idle terms.
     - high
     - Each idle term covers every stage of its unit from the accepting
       handshake. Control samples all of them through two flops together
       with a flag that the input was held in the sampled cycle, and completes
       on one such snapshot. The settle counter is removed.
     - ``drain/control.sby prove``, ``router/router.sby prove``, the
       completion assertions of the top in every top-level test, ``tb_control``
   * - E7
     - Memory responses reached deep logic before a flop, and memory port
       outputs were driven through logic. The layout missed the clock by
       52 ps from ``m_axi_rsp`` into the build write queue, and the synthesis
       estimate by 41 ps from the probe engine's stop flag to a port output.
     - medium
     - Two-entry register slices on every memory port and on the register
       port, with every ``READY`` leaving from a flop. The result stream's
       ``TREADY`` reaches flops only. The slices are counted in the channel's
       idle term and in the port owner switch. The tuple input takes each
       beat into an input stage with ``TREADY`` from a flop, decided a cycle
       ahead from control's next state, and the stage is counted in the
       ingress's idle term and batch state.
     - ``tb_common``, ``tb_ingress``, ``drain/ingress.sby``, every top-level
       test, ``make pnr``
   * - E8
     - The probe buffer's matched flags were written from the walk's slot
       compare through a 128-way decode and missed the clock by 9.2 ps at the
       full size.
     - medium
     - The flags are written a cycle late from registers. The flag of the
       probe in the emit stage is held in one flop, with a bypass for a set in
       the same or the previous cycle.
     - ``tb_probe_engine`` (directed read of a slot in the cycle after its
       flag is set), ``make synth``
   * - E9
     - The architecture described the hash multiplies as ten 16x16 partial
       products, while the RTL builds them from signed-digit rows.
     - low
     - The partial-product form was built twice and missed the clock in six
       stages (-95.9 ps and -30.9 ps for the mix alone), against +66.0 ps for
       the signed-digit form. The signed-digit form stays, and the
       *Artvin-HJ microarchitecture* says so (Ingress and hash).
     - ``tb_ingress``, ``make synth SYN_TOP=avh_hash_mix``
   * - E10
     - The throughput tests printed a missed target and still passed.
     - medium
     - A missed throughput target or Bloom read target fails its test.
     - ``perf_build``, ``perf_probe``, ``perf_zipf``, ``perf_bloom``
   * - E11
     - No test counted ``ERR_COUNT`` exactly with probe reads failing
       together, so a wrong sum of a channel's extra errors survived (mutant
       m27). Mutant m18 was waived as equivalent by argument only.
     - low
     - ``probe_err_count`` releases failing probe reads of one or more
       channels together and around a chain error and checks ``ERR_COUNT``
       exactly. The channel reads the sum of extra errors only when both
       engines report in one cycle, which the phase ownership rules out, so
       m27 is proved equivalent under the engines' control contract, as is
       m18 without one. ``tb_probe_err_pair`` makes one probe engine report a
       read error and a chain error in one cycle and kills m41, which drops
       the second of them.
     - ``probe_err_count``, ``tb_probe_err_pair``, ``make mutants-equiv``
   * - E12
     - The top-level runs from a random start left control and the predicate
       out. A reset already low at time zero reaches a unit's clears only at
       the first clock edge in the simulator, where its in-reset assertions
       sample the drawn state.
     - low
     - The testbench pulses the synchronized reset before the port reset
       falls, so every unit is cleared before the first clock edge. Every unit
       of the top starts from drawn state, and one run draws the whole block.
     - ``smoke_randinit``, ``smoke_randinit_control``,
       ``smoke_randinit_block``, ``inner_random_randinit``,
       ``abort_sweep_randinit``
   * - E13
     - The build write-record count was proved to depth 10 only, and the
       probe read bound proof could pass the 900 s limit of ``make formal``
       on a loaded machine.
     - low
     - The record count is proved unbounded in two tasks. ``make formal``
       proves the read bound for a memory latency of at most 2, and
       ``make formal-slow`` keeps the proof at 4. The freeing bound is
       proved as one property at a latency of 2, under the assumptions
       listed in *Formal proofs*, section *Freeing bound*.
     - ``build/writes.sby records`` and ``count``, ``probe/probe.sby bound``
       and ``free``
   * - E14
     - The probe engine's idle term left out the hop count pipeline of its
       entry table. After a drop right after a hop, the engine reported idle
       for up to three cycles while count steps were still on the way. The
       late writes went to a free entry, so no result changed, but the
       margin to an allocation of that entry was one cycle.
     - low
     - The four stages of the pipeline are part of the entry table's idle
       term, and the engine idle proof checks that no count step is on the
       way while the engine is idle.
     - ``drain/probe_engine.sby prove``

Group-by engine
---------------

The group-by plan was reviewed in the same way before its RTL, by reviewers
who had only the requirements and the plan. G1 to G5 are their cases. The
Murphi model of the aggregation engine (*Protocol models*, section
*Aggregation engine*) runs a faulty variant for each of G1 to G3 and must
fail on it.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - G1
     - Home bucket H is full (K1, K2, K3) with no next bucket, and its pass
       list is [new key K4, K2]. K4 takes an overflow bucket O mid-pass, the
       engine goes on in O's fresh image, and K2 is compared only with O and
       created there a second time. The scan emits K2 twice.
     - high
     - A tuple with no match in a full bucket goes to the hop list. At the
       end of the turn the entry takes the overflow bucket, links it in the
       image it writes back and applies the hop list to a fresh image, so
       every tuple of a hop list has been compared with every earlier bucket
       of the chain.
     - ``make model`` (variant 1), ``tb_gb_agg_g1``, ``tb_gb_agg_cex_g1``,
       ``gb_review_g1``, and the table checker of every top-level test
   * - G2
     - Chain H to B2. A K2 tuple walks to B2, the pass ends, and B2's write
       waits for its B. A new K2 tuple hits the entry, which has left home,
       and waits in the next-pass list. The home re-read was an event at
       pass end, which has passed, so the tuple is never applied and the
       drain hangs.
     - high
     - The home re-read is a state rule: away from home, next-pass list not
       empty, no pass queued or running, no read outstanding and every write
       answered, with the same-cycle append seen through a bypass.
     - ``make model`` (variant 2), ``tb_gb_agg_g2``, ``tb_gb_agg_cex_g2``,
       ``tb_gb_agg_cex_v4``, ``tb_gb_agg_cex_v6``, ``gb_review_g2``, and the
       drain of every top-level test
   * - G3
     - H (full, holding hot key K1) links to B2. The pass list is [new key
       Kx, 20 K1 tuples] and the turn bound is 16. Kx goes to the hop list,
       the turn ends, the entry reads B2, and the K1 tuples left in the pass
       list are applied to B2, creating K1 a second time.
     - high
     - A home-open bit per entry, set at allocation and at each home
       re-read and cleared at the commit to a hop. Tuples join the pass only
       while it is set. At the commit the rest of the pass list moves to the
       head of the next-pass list.
     - ``make model`` (variants 3 and 5), ``tb_gb_agg_g3``,
       ``tb_gb_agg_cex_v5``, ``gb_review_g3``
   * - G4
     - Zipf 1.0 at 1.5 tuples per cycle: each hot-key tuple is a pass of its
       own and each write-back is four W beats, so the hottest channel needs
       about one W beat per cycle and the target can be missed.
     - medium
     - A write-back carries only the span from the first to the last changed
       beat, with WSTRB clear on unchanged beats inside it. An update of an
       existing group writes one beat.
     - ``perf_gb_zipf`` (tuples per cycle and W beats per tuple),
       ``gb_review_g4``, and the memory model's span and strobe check in
       every top-level test
   * - G5
     - The sink is stalled during a scan and the output register holds a
       beat of two records. An abort flushes the queues and the held beat
       stays valid. A rescan then emits those groups again behind the held
       beat in the same packet, before an end marker that counts N groups.
     - medium
     - A stop in the scan sends an end marker flagged as aborted, with
       TLAST, behind the held beat. A record beat waiting behind the held
       one is dropped. Start and rescan are refused until that marker has
       been taken.
     - ``gb_abort_scan_stall``, ``tb_gb_collector``

A code review of the group-by's first RTL found G6 to G10, and the counter
checks of the top-level scoreboard were tightened with them (G11).

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - G6
     - The scan engine reads a bucket, and a record of it waits for the
       record queue. A landing read beat of a later bucket writes the same
       RAM macro in the meantime. A macro is free to change its read data
       in a write cycle, so the waiting record, or the header's slot count,
       is taken from corrupt read data.
     - high
     - The scan keeps the header's slot count and a record not taken at
       once in flops. The RAM models of both blocks now replace the read
       data with random data in every write cycle, and the probe walk of
       the join copies the bucket image into flops in the first compare
       cycle of a pass, for the same reason. (Holding the read beats for the
       whole pass instead broke the read completion bound of the probe
       proof, whose ``bound`` task failed on it.)
     - ``tb_gb_scan_engine``, ``tb_gb_scan_randinit``, ``gb_random_*``,
       ``gb_random_randinit``, and every test of both blocks under the
       strict RAM models
   * - G7
     - A channel reports a read error in the last cycles of the scan. The
       report is still in its pipeline to the error capture when the
       collector forms the end marker, so the marker's error flag is clear
       although ``ERR_INFO`` holds the error and the job stops.
     - medium
     - The collector forms no marker while a channel's error report is on
       its way to the capture, so the flag includes every report made
       before the channel's last record.
     - ``gb_marker_error_1`` and ``gb_marker_error_2`` (one read error at
       each offset from 0 to 48 cycles before the marker), ``tb_gb_collector``,
       ``tb_gb_control``
   * - G8
     - A table region is reused under a new epoch without being zeroed, and
       a header carries that epoch with a stale ``next`` below ``OVF_BASE``,
       at or past ``OVF_LIMIT``, or off a bucket. The aggregation engine
       reads outside the channel's overflow region before the chain error
       stops the job. The join's probe walk does the same, and its build
       copies the address down the chain in a spill.
     - high
     - Such a ``next`` is a chain error with that address, and no read is
       issued to it, in the aggregation engine, the probe walk and the
       build's spill, which is refused.
     - ``gb_chain_region``, ``tb_gb_agg_bad_next``, ``chain_region``,
       ``tb_build_engine``, ``tb_probe_engine``
   * - G9
     - No test reset the group-by while its drain ran or while a stop
       waited for its outstanding answers, so a state that leaves reset
       with a port busy, or a register lost, went unseen.
     - medium
     - Tests only. The RTL needed no change.
     - ``gb_reset_drain``, ``gb_reset_stop`` (each followed by a register
       access and a new job in the first cycle after reset)
   * - G10
     - A background store of an image is cancelled when a read is queued
       for the same RAM row. That no stored beat lands over a beat of the
       later read, and that the row loaded by a turn is one image or the
       other, rested on an argument in the comments.
     - medium
     - The two rules are concurrent assertions of the turn unit
       (``a_store_not_over_read``, ``a_load_one_source``) and part of the
       aggregation engine's proof.
     - ``tb_gb_agg_*`` and every top-level test, ``gb/agg.sby prove``
   * - G11
     - ``BUCKET_READS``, ``BUCKET_WRITES`` and ``CHAIN_HOPS`` were checked
       against bounds, so a counter that missed or doubled some
       transactions passed.
     - low
     - The scoreboard checks the three counters exactly against the memory
       model's own count of read and write bursts and of reads in the
       overflow region. ``MERGED`` and ``BUSY_CYCLES`` keep the bounds of
       the test plan.
     - every group-by top-level test that reads the counters
   * - G12
     - At a memory latency of 400 cycles and more, every entry of a channel
       has two writes outstanding, which its write records allow. The
       channel's port mux, shared with the join, counted writes to 64 in a
       7-bit counter, so 128 writes outstanding would read as none, and a
       drain or stop could end with writes in flight.
     - high
     - The port mux takes its write limit as a parameter, twice the entries
       in the group-by, and the specification states both limits.
     - ``gb_reset_drain`` (latency 400 to 800 cycles), and the port mux's
       ``a_writes_max`` in every test
