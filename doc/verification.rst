Verification
============

The top-level testbench checks the hash join at its ports against a
transaction-level reference model. The model and the tests were written from
the *Artvin-HJ interface specification* alone, without reading the RTL.
Register offsets, field positions and hash constants are typed into the
testbench package from the specification, so the testbench shares nothing but
the port structs with the design.

Testbench
---------

``dv/tb/tb_top.sv`` instantiates ``avh_hash_join`` with the default
configuration, or with the reduced one when ``AVH_REDUCED`` is defined. It
drives the clock and the asynchronous reset, counts cycles, runs a watchdog and
watches ``irq``. ``rst_n`` starts high and falls before the first clock edge,
so that the block is reset by an edge and the first clock edge already finds
it in reset. The test is chosen with ``+TEST=<name>`` and the seed is the
simulator's own. Every test ends with ``PASS <name>``. On a mismatch the
testbench reports the test, the seed, the stimulus and the expected and seen
values, and the run fails.

The classes in ``avh_tb_pkg`` are:

- ``avh_tb_hbm_port``, one per AXI4 port, over one sparse memory of 64-byte
  lines (``avh_tb_memory``). Each transaction gets a latency drawn uniformly
  from a range (100 to 200 cycles by default). Responses leave out of order
  across IDs and in order within one ID. Read beats of different IDs can be
  interleaved. A read may overtake a write whose B has not been sent, because
  a write lands in memory when its B is first presented. AWREADY can wait for
  the burst's W data. AR, AW, W readiness and R, B validity are random or
  always on, and ARREADY, AWREADY and WREADY can each be held low. SLVERR or DECERR can be
  injected on chosen lines for reads or writes, and every error response
  sent is logged with its address and port. Read responses of a port, or
  only its failing or only its good reads, can be held and released
  together or from a chosen cycle. Each port takes addresses only
  in its own channel's table and overflow region. A line never written reads as
  random data, so each test zeroes the home regions through a backdoor as the
  specification requires software to.
- Protocol checks on every port: VALID held and payload stable until READY,
  ``len`` 1, ``size`` 5, INCR, 64-byte aligned, ``cache`` and ``prot`` zero,
  WLAST on the second beat, WSTRB all set, at most 64 reads and 64 writes outstanding
  (counted from the first VALID), no VALID in reset. The peak number of reads
  outstanding is measured per port.
- ``avh_tb_stream_source`` sends batches of four-lane beats with TLAST, absent
  lanes, beats without tuples inside a batch and random or full-rate TVALID.
  ``avh_tb_stream_sink`` takes results with random or full-rate TREADY and
  checks that a presented beat is held unchanged until taken.
- ``avh_tb_lite_driver`` reads and writes registers and checks OKAY responses.
- ``avh_tb_model`` keeps the build relation as a map from key to payloads and
  gives, for each probe tuple, its match count and the records of the join
  type. It also gives each batch's end marker fields and the job counters.
  The hash is computed independently and checked against the specification's
  test vectors at time zero. The model keeps its own image of the Bloom
  filter, set by the build tuples of a filter-on build and cleared at its
  start, so ``BLOOM_ABSENT`` is predicted exactly, false positives included.
  It applies the probe predicate, so ``FILTERED``, ``probe_count`` and the
  records leave out rejected tuples. Keys with chosen hash bits are made by
  inverting the hash (both multipliers are odd, and a shift by 33 undoes
  itself).
- ``avh_tb_scoreboard`` compares records as multisets with exact counts.
  Every probe payload carries the job, the batch number and a row number, so
  each record is charged to its batch although records are unordered and
  records of batch ``k+1`` may precede marker ``k``. Each end marker is
  checked for its fields, for order, for being the only one of its batch and
  for following every record of its batch. Lane layout, unused lanes and
  abort markers are checked too.
- ``avh_tb_table_checker`` walks every chain from every home bucket of every
  channel after a build. A chain must hold exactly the tuples inserted into its
  bucket, the home bucket ``((n-1) mod 3)+1`` of them and each overflow bucket
  3, with the job's epoch and clear reserved bits. The overflow buckets in use
  must match ``BUMP[c]``. After a stop the checker requires that every
  tuple found was inserted, that a chain of ``n`` tuples found has the shape
  of ``n`` inserts and points below ``BUMP[c]``, and counts the tuples for
  comparison with ``INSERTED``. Buckets at an error address are skipped.
- ``avh_tb_env`` connects the above and holds the job flow: program and read
  back the descriptor, start the build, send batches, drain into probe, send
  probe batches, finish, and wait for ``phase_done`` or ``stop_done`` through
  ``irq`` and ``INT_STATUS``. At each phase end it reads the job counters
  (``ACCEPTED``, ``FILTERED``, ``INSERTED``, ``PROBES``, ``MATCHES``,
  ``EMITTED``, ``BLOOM_ABSENT``, ``BATCHES``, and zero for the error
  counters) and compares them with the model. ``BUCKET_READS`` must equal
  the reads taken on the ports since the counters were cleared, and
  ``CHAIN_HOPS`` those of them in the overflow regions. After every command it reads
  ``STATUS`` once and requires the new state or a later one. It also checks that no batch opened with 16
  batches already open, using the cycle each batch's first beat was taken and
  the cycle each marker was taken.

Tests
-----

The tests are in ``dv/tests`` and listed with their seeds in
``dv/tests/regress.list``. Review findings are those of the design review
table.

.. list-table::
   :header-rows: 1
   :widths: 18 58 24

   * - test
     - stimulus and checks
     - findings
   * - ``smoke``
     - small inner join on all channels, table check, counters
     -
   * - ``inner_random``
     - 1,200 build tuples over 300 keys, so duplicate keys and chains;
       random TVALID (60%) and TREADY (50%), random memory readiness,
       AWREADY waiting for W, latency 20 to 220, absent lanes and empty beats
     - D2
   * - ``join_types``
     - one table probed by the same keys in inner, semi, anti and count joins
       through ``start_probe``, each compared with the model
     -
   * - ``hot_key``
     - one key inserted 100 times among others: chain of 34 buckets, checked
       by the table checker; probed in every join type (100 records per
       probe, one, none, 100 matches)
     - R3
   * - ``one_channel``
     - every key in one channel, TLAST on beats of four tuples of that
       channel, in both phases
     - R2
   * - ``short_batches``
     - one-beat batches (0 to 4 tuples) at full rate against 300 to 400
       cycles of latency; exact marker counts and the 16 open batch limit
       reached but never passed
     - R1
   * - ``build_markers``
     - 24 build batches, one empty, with a hot key in every batch: one marker
       per batch with the exact inserted count
     - R3, R4
   * - ``interleave64``
     - interleaved read beats, latency 500 to 700; the peak of reads
       outstanding must reach 64 on some port
     - R5
   * - ``chain_end``
     - 34 keys in one bucket; semi and anti probes whose only match is in
       the last bucket, and absent keys of the same bucket
     -
   * - ``reset_mid``
     - reset in the build phase and in the probe phase with traffic
       outstanding, an ID read presented in the first cycle after each
       release and taken by the fourth, then a clean join on fresh tables;
       with the filter, a reset in the clear state and a reset that drops
       a valid filter
     -
   * - ``registers``
     - the ``VERSION`` value, unmapped addresses (0x044 among them),
       partial WSTRB, every descriptor refusal, commands not valid in a
       state, descriptor writes outside idle, command priority (lowest valid
       wins, abort wins over all)
     - D5
   * - ``stream_errors``
     - mixed TKEEP lanes dropped and counted in ``STREAM_ERRORS`` with the
       stream interrupt; beats without tuples inside a batch, and a batch
       closed by a beat with TLAST and no tuple
     -
   * - ``chain_loop``
     - a chain looped in memory by backdoor; the probe must stop with the
       chain error at the home bucket address, then a clean job
     - R7
   * - ``chain_region``
     - a bucket header with the job's epoch and a next pointer below the
       overflow region, at or past its limit, or inside it and not 64-byte
       aligned, written to memory before the job. In the build it is a full
       home bucket, so the insert of its key spills, and the pointers are one
       bucket below the base, the limit itself and 32 bytes into the last
       bucket, the last also with a region of one bucket that an earlier
       spill has taken. No other bucket of that channel fills, so the
       refused spill must leave ``BUMP[c]`` as the other spills set it, the
       home bucket as written and ``DROPPED`` above zero, and the chain error
       must win over the exhausted region. In the probe it ends the
       three-hop chain of a hot key in an
       inner, a semi and an anti join, and the pointers are an unused home
       bucket of the channel's own table, 1 to 4,096 buckets past the limit
       and an unused bucket plus an offset other than 32. Each job must stop
       with the chain error at the planted address and ``ERR_COUNT`` zero, and
       no AR may be presented outside its channel's table and overflow region
       or to the planted bucket, counted from ARVALID. At idle after
       ``resume``, ``BUCKET_READS``, ``CHAIN_HOPS``, ``EMITTED`` and
       ``UNCERTAIN`` are checked. A build stop gets the conservation and chain
       shape checks, and a probe stop must write no bucket and is followed by
       a clean probe of the same table. Then a clean job
     -
   * - ``abort_stall``
     - abort in the probe phase with results stalled, 64 reads outstanding
       and ARREADY held low; the stop must wait for the AR, then the abort
       marker, ``resume`` and a clean job
     - R8, D1, D4
   * - ``build_errors``
     - SLVERR and DECERR on a build read and on a build write of a hot
       bucket: error capture, ``INSERTED + DROPPED = ACCEPTED``, tuples in
       the table against ``INSERTED``
     - R9, D3
   * - ``probe_hop_error``
     - SLVERR on an overflow bucket read in the probe phase
     -
   * - ``overflow_exhausted``
     - an overflow region of four buckets exhausted by a hot key alone in
       its channel, 16 of its tuples in the first batch: error 5 at
       ``OVF_LIMIT[c]``, counts exact up to the stop, and a first marker, if
       made, counting one tuple less than the batch
     - D3
   * - ``bloom_no_fn``
     - four filter-on builds, one per join type, with duplicate keys and
       random timing; every build key is probed, with the previous build's
       keys and random keys, and compared with the model, ``BLOOM_ABSENT``
       exact. One build queues its beats before ``start_build``, and no beat
       may be taken in the idle or clear state. Inner and anti tables are
       probed again through ``start_probe`` without a ``JOB`` write
     -
   * - ``bloom_bank``
     - 1,600 build keys all in one Bloom bank, four per beat at full rate:
       whole beats on one filter word for five beats, beats alternating
       between two words, lanes alternating between two words. Keys of one
       word own disjoint bits, so a lost fill shows as a false negative. The
       probes repeat the build order and add near misses in the same words;
       inner and anti joins
     -
   * - ``bloom_stale``
     - ``filter_valid`` set by a drain into probe with ``bloom_en``, kept by
       ``finish`` and by ``PRED_LO``/``PRED_HI`` writes, cleared by
       ``start_build`` and by writes of ``JOB``, ``EPOCH``, ``TABLE_BASE``,
       ``OVF_BASE`` and ``OVF_LIMIT`` with their own values; ``start_probe`` with the
       filter on after each clear, after a build without the filter and
       after a build finished from the build phase is refused with
       ``CONFIG_ERR`` 4 and leaves the state idle
     -
   * - ``bloom_anti_flood``
     - filter-on builds with chains of four buckets on four hot buckets per
       channel, then probe streams at full rate in which 88% of the probes
       are marked absent by the filter and the rest are false positives on
       the hot buckets or build keys, so their chains are walked. Anti joins
       on all channels and on one, with TREADY always set, at 50% and at
       25%, in batches of 128 and as one batch of up to 4,096 probes, and
       one mix at two stream lengths. Inner and semi joins on all channels
       and on one. Results and markers against the model, no batch opened
       with 16 open (also read in ``STATUS.open_batches``), no semi or anti
       record before the read of the last bucket of its chain, and no
       20,000 cycles without an input beat. Per stream it prints the cycles
       from a batch's last beat to its end marker, from a probe's beat to its
       record by quarter of the stream, the age of the oldest walk probe
       still owing its record every 500 cycles, and the cycles from the last
       bucket read to the record. The specification gives no latency bound,
       so none is checked
     -
   * - ``bloom_stale_start``
     - ``bloom_stale`` with one more table whose valid filter is cleared by
       ``start_build`` alone, on the same descriptor, for a build without
       tuples that must write no bucket
     -
   * - ``predicate_bounds``
     - a build with a predicate that would reject everything (no effect);
       then in every join type: ``PRED_LO = PRED_HI`` (0, 2^32-1 or random),
       ``PRED_LO > PRED_HI``, the full range and a random range, with payload
       values on, just inside and just outside each bound; ``predicate_en``
       clear; predicate and Bloom filter together in an anti join.
       ``FILTERED`` and every marker count exact
     -
   * - ``abort_leftover``
     - a build aborted about ten beats into a batch of 1,024 full beats
       (after a first batch of 50 beats), the source presenting the rest
       throughout. No beat may be taken between two ``STATUS`` reads that
       both show stopping. In the stopped state ``s_axis_tready`` must be
       high for 200 cycles, ``ACCEPTED`` must hold the tuples taken before
       the abort took effect, and no memory transaction may start.
       ``start_build`` is refused with ``CONFIG_ERR`` 5. Resume once the
       source is quiet, then a build on the same regions with a new epoch
       that holds 600 of the aborted keys, probed with every aborted key in
       an inner and an anti join
     -
   * - ``abort_sweep``
     - per run, builds aborted at a random cycle, right after an RLAST
       (0 to 3 cycles later), while an AW is presented, in the Bloom clear
       and in a drain held by the result stream, and probes aborted at a
       random cycle, right after the RLAST of a chain hop and in a drain.
       After each build stop: ``INSERTED + DROPPED = ACCEPTED``, chain
       shapes, ``INSERTED`` equal to the tuples in the table. After each
       probe stop: no bucket write in the phase, the table unchanged,
       ``filter_valid`` kept. Each stop is followed by ``resume`` and a
       clean join or probe. Three seeds
     -
   * - ``abort_ready_low``
     - aborts with ARREADY, AWREADY and WREADY held low (build and drain),
       AWREADY alone, WREADY alone (build) and ARREADY alone (probe), each
       with the matching VALIDs raised. While any VALID waits, ``irq`` must
       stay low and ``STATUS`` must show stopping. Readies are released
       after 300 to 800 cycles. In the cycle ``irq`` rises no VALID may be
       raised and nothing may be outstanding. Then a clean join
     -
   * - ``error_random``
     - six jobs per seed, one per injection mode in random order: build
       reads of home buckets, build writes of home and overflow buckets,
       probe reads of home buckets, probe reads of chain hops, one build
       and one probe error, and lines the job never uses. SLVERR or DECERR
       is drawn per line, and timing, join type, table size and the Bloom
       filter are random. A job either ends clean with exact results (and
       no error response may have been sent) or stops with ``ERR_INFO``
       valid, its code, channel, phase and ``ERR_ADDR`` matching a logged
       error response, ``ERR_COUNT`` below the responses sent and
       ``UNCERTAIN`` equal to the write error responses. Build stops get
       the table checks above with error buckets skipped. After each stop:
       ``resume``, error capture clear at the next start, and a clean
       join. Six seeds
     -
   * - ``hop_slverr``
     - SLVERR on overflow bucket 2 to 7 of a 7-bucket chain while other
       probes produce records, in an inner and a semi join. Error 1 at the
       hop address, stop, every record taken before the stop in the
       reference multiset, no semi record for the hot key. Then the same
       table probed clean
     -
   * - ``reset_phases``
     - reset in the build phase, the probe phase, a drain held by the
       result stream and a stop held by the memory readies, in random
       order. After each release an ID read or an ``INT_ENABLE`` write is
       presented from the first cycle and must be accepted by the fourth,
       and the next build's first beat is presented from the first cycle
       and must not be taken before ``start_build``. ``ID``, every job
       register that resets to zero, ``INT_ENABLE``, the job counters and
       the per-channel registers of every fifth channel from channel 0 are
       read back (``VERSION`` is read in ``registers`` only). Then a full
       join
     -
   * - ``stress_random``
     - 6 to 12 jobs per seed, each with its own draws: join type, Bloom
       filter and predicate (where built in) with equal, empty, full or
       random bounds, 2 to 2^10 buckets, overflow regions sized to the build
       with no spare bucket, a few or many, keys unique, duplicated, hot, in
       one channel or crowded into one bucket through the inverse hash,
       batches of 1 to 4 tuples up to thousands with empty batches, empty
       beats ahead of and inside batches, TLAST on an empty beat of its own,
       absent lanes (lane 0 too) and mixed lanes. Memory latency from 1 to
       400 cycles with random or full readiness, source and sink at full or
       random rate, and stalls of 100 to 1,000 cycles of the source, the
       sink, ARREADY, AWREADY or WREADY. The build ends through the
       ``probe`` command or through ``finish`` and ``start_probe``, and half
       of the tables are probed a second time through ``start_probe`` (the
       filter kept with new bounds, or a new join type). At most every other
       job is aborted (in the build, the clear, either drain or the probe)
       or reset in mid-traffic (build, clear or probe), with the stop checks
       of ``abort_sweep`` and the reset checks of ``reset_mid``. Clean phases
       get every marker, record, counter, ``STREAM_ERRORS`` and table check.
       Three seeds
     -
   * - ``review_stale_close``
     - a build batch whose marker is presented with the sink stalled, abort
       and resume: ``start_build`` and ``start_probe`` refused with
       ``CONFIG_ERR`` 7 until the marker and the abort marker are taken.
       Then 16 one-tuple batches with ARREADY held: 16 beats taken and
       ``STATUS.open_batches`` 16
     - E1, E3
   * - ``review_double_abort``
     - two stops with the sink stalled: the second job's start is refused
       until the first abort marker is taken, and each stop gives its own
       abort marker
     - E2
   * - ``review_absent_starve``
     - anti join with the filter on: one probe that walks its chain, then a
       batch of 3,000 filter-absent probes to the same channel. The walk
       batch's marker must come within a bound set by the chain, not by the
       absent batch
     - E4
   * - ``probe_err_count``
     - 12 rounds, each a fresh build. Every chain of one to four channels
       fails with SLVERR or DECERR, on its home bucket, or in every other
       round on the first overflow bucket of about half of the chains. The
       memory model holds the error responses until no more reads come and
       then releases them together, with read beats interleaved or not.
       ``ERR_INFO`` must name one of the failed reads, and ``ERR_COUNT``
       must equal the failed reads less one. Then 57 rounds with a looped
       chain in one channel and the other home buckets of that channel
       failing. In 8 the error responses are released around the last
       overflow read the chain may take. In 49 that read and the error
       responses are released -8 to +40 cycles apart, one round per
       offset, with the memory latency fixed and ports and sink always
       ready. ``ERR_COUNT`` must equal the failed reads when the chain
       error came first. Otherwise it is the failed reads less one, or the
       failed reads if the chain error was also raised before the stop
       took effect, because the specification does not fix that cycle
     -
   * - ``stop_offsets``
     - a table of 8 buckets per channel with chains, memory latency fixed
       at 4 cycles, source and sink at full rate. A probe of three batches
       is aborted with the command write presented 0 to 79 cycles after the
       last beat was taken, one ``start_probe`` per offset, in every join
       type. After each stop: the end markers taken, ``ACCEPTED``,
       ``BUCKET_READS``, ``CHAIN_HOPS`` and ``EMITTED`` exact, ``PROBES``
       and ``MATCHES`` between the markers taken and the whole job, zero
       error counters, ``BATCHES`` equal to the markers taken with or
       without the abort marker, the table unchanged, and no ``VALID`` on
       any port from the stop until the next start. Then a fresh build per
       offset whose ``probe`` command comes 0 to 79 cycles after its last
       beat, followed by a probe whose ``finish`` comes at the same offset,
       both phases checked in full
     -
   * - ``build_stop_offsets``
     - a build of about 190 tuples in batches of 32 on a table of 8
       buckets per channel with chains, memory latency fixed at 4 cycles,
       source and sink at full rate. The abort write is presented 0 to 87
       cycles after the last beat was taken, one build per offset, in every
       join type and with the Bloom filter in one build of eight. After
       each stop: ``ACCEPTED`` exact, ``INSERTED + DROPPED = ACCEPTED``,
       ``INSERTED`` at least the tuples of the batches whose markers were
       taken and equal to the tuples in the table, chain shapes, ``DROPPED``
       zero once every marker was taken (then the table is checked
       exactly), ``BUCKET_READS`` equal to the reads taken, zero probe,
       match, emitted, chain hop and error counters, ``filter_valid``
       clear, ``BATCHES`` equal to the markers taken with or without the
       abort marker, idle after ``resume`` with nothing outstanding, and no
       ``VALID`` on any port from the stop until the next start. Each stop
       is followed by a build and probe on the same regions with the next
       epoch, so the stopped build's buckets are stale, checked in full
     -
   * - ``input_pressure``
     - 16 jobs on 64 buckets per channel. The source alternates bursts at full
       rate, gaps of up to 60 cycles and random rates, and the sink alternates
       full rate, random rates and stalls of 20 to 300 cycles. Batches hold 0
       to 360 tuples, and a long batch is sparse, so it spans up to about 300
       beats. Two phases in five also hold a run of 20 batches of 0 to 4
       tuples, so that the limit of 16 open batches can hold the input. Lanes
       are absent in any lane, and empty beats sit inside batches and between
       them. A job's build first takes the beats the previous job left at the
       input. Each job ends in one of four ways: a ``finish`` of the build, a
       ``probe`` command into a count-only probe that takes the beats left by
       the build, an abort of the build, or a clean drain into an inner, semi
       or anti probe that is then finished or aborted. Every such command is
       written at a point drawn around one batch: 0 to 3 cycles after its last
       beat was taken, while it is partly taken, at a random cycle, or with the
       source held before its last beat and released -6 to +2 cycles from the
       command write. Each batch is charged to the phase in which its first
       beat was taken, and the model's expected markers and counts follow from
       that. A beat taken in the cycle in which the write response is seen
       counts as taken before the command. After a drain, the input must have
       taken exactly the batch that was partly taken when the write response
       came, and no beat past it, also after 40 idle cycles. After an abort, no
       beat may be taken from the write response until three cycles before
       ``irq`` shows ``stop_done``, nor between two ``STATUS`` reads that show
       stopping. ``ACCEPTED`` must count the beats up to a point between the
       command write and its response, no batch incomplete at the response may
       have a marker, and ``EMITTED`` must equal the records taken. A build
       stop gets the conservation, chain shape and ``INSERTED`` checks of
       ``abort_sweep``, and a probe stop must leave ``INSERTED`` unchanged,
       ``DROPPED`` zero and the table exact. No probe phase may write a bucket.
       Results, markers, counters, tables and the limit of 16 open batches are
       checked in full for the finished phases. The run fails unless drains and
       stops each met a partly taken batch and a boundary with a beat offered,
       and commands were written one cycle before, in and one cycle after the
       cycle a last beat was first offered. Two seeds
     -
   * - ``tb_gate_xstart``
     - the block at the layout size from unknown state (four-state, the RAM
       contents included): every control output known in and after reset,
       every ``VALID`` and ``READY`` low in reset, an ID read accepted by the
       fourth cycle after release. The same bench runs on the gate-level
       netlist in ``make pnr``
     - E5
   * - ``perf_build``
     - 2^18 unique keys, 2^14 buckets per channel, batches of 4,096, latency
       100 to 200, memory and streams never stalled
     -
   * - ``perf_probe``
     - the same table, 2^18 uniform probes that all match
     - R1
   * - ``perf_zipf``
     - the same table, 2^18 probes with Zipf 1.0 keys drawn from a
       precomputed CDF
     -
   * - ``perf_probe_b256``
     - as ``perf_probe`` with batches of 256 tuples (reported, no target)
     - R1
   * - ``perf_bloom``
     - the filter on, 2^17 build keys, 2^17 probes of which 10% are build
       keys, 2^14 buckets per channel; bucket reads of the probe phase over
       probe tuples
     -
   * - ``perf_probe_bloom``
     - ``perf_probe`` with the filter on (reported, no target)
     -

The throughput of a phase is its tuples over the cycles from the first beat
taken to the last end marker of the phase. The performance tests print
``PERF <name> <value> tuples/cycle target >= <t> MET|MISSED`` against the
targets of the requirements (build 2.0, uniform probe 3.2, Zipf probe 1.5).
``perf_bloom`` prints ``PERF perf_bloom <value> reads/probe target <= 0.15
MET|MISSED``, from the difference of ``BUCKET_READS`` across the probe phase
(the counters run on through the ``probe`` command). A missed target fails
the test with an error that gives the figure and the target, after the
results have been checked against the model. ``perf_probe_b256`` and
``perf_probe_bloom`` have no target and only print their figure. They are
listed in ``dv/tests/extra.list`` and run with ``make perf-extra``, outside
CI, to keep CI within its time.

The Bloom and predicate tests read ``CAPABILITY`` first. In a build without
the unit they print ``SKIP <name>`` with the register value and pass, so the
reduced build runs them as a check of that bit only.

Cover points
------------

The functional cover points are ``cover property`` statements in
``dv/tb/avh_tb_cover.sv``, a module bound into ``tb_top``. They watch the
ports only. Register events are seen on ``s_axil`` as the value a read
returned, so a refusal or an error counts once the test has read it. The
state a command or a reset meets is the ``STATUS.state`` read last, trusted
until the next ``CONTROL`` write, a rising ``irq`` or a reset. One point
needs the reference model and is counted by the scoreboard. Open batches
are counted from the first beat taken to the end marker taken, and the count
restarts when idle or a stop is read. ``make coverage`` lists every point
below with its hits and fails when one is never hit, missing from the
module or from the coverage data, or when the module has a point that is
not listed here.

.. list-table::
   :header-rows: 1
   :widths: 28 50 22

   * - points
     - observed
     - test
   * - ``join_inner_records``, ``join_semi_records``,
       ``join_anti_records``
     - a probe end marker of the join type with ``emitted_count`` above zero
     - ``join_types``
   * - ``join_count_matches``
     - a count-only probe end marker with ``match_count`` above zero
     - ``join_types``
   * - ``bloom_inner_records``, ``bloom_semi_records``,
       ``bloom_anti_records``, ``bloom_count_matches``
     - the same with ``JOB.bloom_en`` read back set
     - ``bloom_no_fn``
   * - ``bloom_absent_anti_record``
     - an anti record taken whose probe the model's filter marks absent
     - ``bloom_no_fn``
   * - ``predicate_filtered``
     - ``FILTERED`` read above zero
     - ``predicate_bounds``
   * - ``empty_batch``
     - a beat without tuples and with TLAST taken while no batch is partly
       accepted
     - ``build_markers``, ``short_batches``
   * - ``bare_tlast_close``
     - a beat without tuples and with TLAST that closes a partly accepted
       batch
     - ``stream_errors``
   * - ``empty_beat``
     - a beat without tuples and without TLAST taken
     - ``inner_random``, ``stream_errors``
   * - ``mixed_tkeep``
     - a beat with a mixed lane taken
     - ``stream_errors``
   * - ``open_batches_16``
     - 16 batches open at once
     - ``short_batches``
   * - ``batch_limit_hold``
     - a beat that would open a 17th batch held, then taken
     - ``short_batches``
   * - ``stopped_input_discarded``
     - a beat taken in the stopped state
     - ``abort_leftover``
   * - ``four_records``
     - a record beat with four records taken
     - ``inner_random``
   * - ``result_stall_32``
     - a result beat held for 32 cycles without TREADY
     - ``abort_stall``
   * - ``reads_outstanding_64``
     - 64 reads outstanding on one port, counted from ARVALID
     - ``interleave64``
   * - ``read_interleave``
     - an R beat of one ID taken between the two beats of another
     - ``interleave64``
   * - ``err_read_slverr_build``, ``err_read_decerr_build``
     - ``ERR_INFO`` read valid with code 1 or 2 and phase build
     - ``build_errors``
   * - ``err_read_slverr_probe``, ``err_read_decerr_probe``
     - ``ERR_INFO`` read valid with code 1 or 2 and phase probe
     - ``hop_slverr``, ``error_random``
   * - ``err_write_slverr_build``, ``err_write_decerr_build``
     - ``ERR_INFO`` read valid with code 3 or 4 and phase build (the probe
       phase writes nothing)
     - ``build_errors``
   * - ``err_overflow_build``
     - ``ERR_INFO`` read valid with code 5, phase build
     - ``overflow_exhausted``
   * - ``err_chain_build``
     - ``ERR_INFO`` read valid with code 6, phase build
     - ``chain_region``
   * - ``err_chain_probe``
     - ``ERR_INFO`` read valid with code 6, phase probe
     - ``chain_loop``, ``chain_region``
   * - ``err_count_nonzero``
     - ``ERR_COUNT`` read above zero
     - ``error_random``
   * - ``abort_in_clear``, ``abort_in_build``, ``abort_in_drain``,
       ``abort_in_probe``
     - ``abort`` written in the state
     - ``abort_sweep``, ``bloom_stale``
   * - ``stop_done_sink_stalled``
     - the stopped state read while a result beat presented before the stop
       is still not taken
     - ``abort_stall``
   * - ``reset_in_clear``, ``reset_in_build``, ``reset_in_drain``,
       ``reset_in_probe``, ``reset_in_stopping``
     - ``rst_n`` asserted in the state
     - ``reset_phases``, ``reset_mid``
   * - ``reset_first_cycle_access``, ``reset_first_cycle_beat``
     - after a reset outside idle, a register access or a beat presented in
       the first cycle after the release
     - ``reset_mid``, ``reset_phases``
   * - ``config_err_log2_buckets``, ``config_err_alignment``,
       ``config_err_empty_overflow``, ``config_err_command``,
       ``config_err_locked``
     - ``CONFIG_ERR`` read with the cause 1, 2, 3, 5 or 6
     - ``registers``
   * - ``config_err_filter_invalid``
     - ``CONFIG_ERR`` read with the cause 4
     - ``bloom_stale``
   * - ``start_build_refused``, ``start_probe_refused``
     - the start written, then idle read before any other command
     - ``registers``, ``bloom_stale``
   * - ``filter_valid_clear_start_build``, ``filter_valid_clear_job``,
       ``filter_valid_clear_epoch``, ``filter_valid_clear_table_base``,
       ``filter_valid_clear_ovf_base``, ``filter_valid_clear_ovf_limit``,
       ``filter_valid_clear_reset``
     - ``filter_valid`` read set, then read clear with this cause alone in
       between
     - ``bloom_stale``, ``bloom_stale_start``, ``reset_mid``
   * - ``irq_phase_done``, ``irq_stop_done``, ``irq_error``,
       ``irq_config``, ``irq_stream``
     - ``INT_STATUS`` read with the bit set, enabled, while ``irq`` is high
     - ``smoke``, ``abort_stall``, ``build_errors``, ``registers``,
       ``stream_errors``

A stop of a build clears ``filter_valid`` too, but no point covers it. A
build always begins with ``start_build``, which clears the flag, so a build
stop never finds it set.

No point counts the probe engine's input skid entry full. The entry fills
only while an absent record of an anti join waits for the output, but it is
internal to the engine and the cover module watches the ports only.

Group-by tests
--------------

``dv/gb/gb_tb_top.sv`` drives ``avh_group_by`` with the join's memory port
models in whole-bucket bursts. Every ID must stay below ``entries``. A port
may have at most ``entries`` reads and ``2 * entries`` writes outstanding,
and at most two writes of one ID waiting for their B responses. The peaks of
reads and of writes outstanding on a port are printed at the end of each
run.

The tests check every counter at the end of a job and after each stop.
``ACCEPTED``, ``APPLIED``, ``DROPPED``, ``CREATED``, ``EMITTED``,
``BATCHES`` and ``OVERFLOW_TAKEN`` are compared with the reference model and
the table walk. The specification gives ``BUCKET_READS``, ``BUCKET_WRITES``
and ``CHAIN_HOPS`` for performance work only, but each of them counts port
transactions, so we check them exactly against the memory ports' own counts:

- ``BUCKET_READS`` equals the AR transfers taken on all ports since the
  start, those of a rescan included.
- ``BUCKET_WRITES`` equals the AW transfers taken since the start.
- ``CHAIN_HOPS`` equals the reads taken in the overflow regions in the
  aggregate phase, plus ``OVERFLOW_TAKEN``.

The drain ends only when no ``VALID`` is raised and nothing is outstanding,
and the scan's reads come after it. Each port model therefore logs its idle
runs, and the run that spans the end of the drain splits that port's
overflow reads into hops and scan reads. The run is looked for between the
last sign of the drain (the finish command, or a later ``STATUS`` read in the
aggregate or drain state) and the first sign of the scan (a ``STATUS`` read
with table valid or in the scan state, the first record beat, an abort
written after the finish, or a scan done, stop done or error interrupt). To
keep that window short, the testbench reads ``STATUS`` without a pause while
it waits for an interrupt between the finish and the first sign of the scan.
A port with no idle run in the window, or with two runs there that differ in
their overflow reads, fails the check, because the phase of those reads is
then undecided. A job stopped before its drain completed has table valid
clear, and all its overflow reads are hops.

``MERGED`` and ``BUSY_CYCLES`` depend on timing. After a normal scan we
require ``MERGED`` to be at most ``APPLIED``, and ``BUSY_CYCLES`` to lie
between 1 and the cycles from the start command to the counter read.

The tests below check the design review's fixes at the top level. The other
group-by tests are listed with their seeds in ``dv/tests/regress.list``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - test
     - stimulus and checks
   * - ``gb_reset_drain``
     - Reset asserted in the drain, with the state read just before it and
       memory transactions outstanding. A register access (an ``ID`` read or
       an ``INT_ENABLE`` write) is presented from the first cycle after
       ``rst_n`` rises and must be taken on the first cycle after the
       synchronized release. Every register must read its reset value, no
       memory transaction may follow, rescan is refused with cause 8, and a
       new job under a new epoch on the same regions must pass in full. The
       test runs twice, once with each access, at a memory latency of 400 to
       800 cycles.
   * - ``gb_reset_stop``
     - The same, with the reset asserted in the stopping state of an abort.
       The first abort is written in the aggregate phase, the second in a
       scan with the sink stalled. The long memory latency keeps the stop
       going until the reset.
   * - ``gb_reset_drain_short``, ``gb_reset_stop_short``
     - The two tests above with ``+SHORT_LATENCY``, at a memory latency of
       80 to 300 cycles.
   * - ``gb_chain_region``
     - Four jobs, each with a home bucket planted with the job's epoch, three
       groups and a next pointer. The pointer lies just below ``OVF_BASE``
       (the channel's last home bucket), at ``OVF_LIMIT``, inside the region
       but not a multiple of 128, and at another channel's overflow base.
       Other keys are aggregated first, then one new key of the planted
       bucket is sent. The chain error must be
       captured with the aggregate phase and the pointer in ``ERR_ADDR``,
       with ``ERR_COUNT`` 0, no read of the pointer's bucket, that one tuple
       dropped, the others applied and the planted bucket unchanged. The
       counters are checked exactly as above. A clean job from the error
       state follows.
   * - ``gb_marker_error_1``, ``gb_marker_error_2``
     - Memory latency fixed at 100 cycles with responses oldest first, so a
       reference run gives the cycles from the scan's first read to the end
       marker. For each offset (0 to 24, and 25 to 48) one SLVERR is
       presented that many cycles before the reference marker, on the last
       read of an empty home bucket made by then, held back to that cycle.
       Each time the marker must carry the aborted and error bits, the state
       must be error, ``ERR_INFO`` must give code 1, the scan phase and that
       bucket, ``ERR_COUNT`` must be 0, and the table and counters must be
       exact.

Group-by cover points
---------------------

The group-by's cover points are ``cover property`` statements in
``dv/gb/avh_gb_tb_cover.sv``, bound into ``gb_tb_top`` and watching its ports
in the same way as the join's. They follow the corner cases of the block's
plan. A scan is taken as normal when its end marker has neither the aborted
nor the error bit and counts at least one group. ``make coverage`` reports
them with the group-by's figures and fails on the same conditions.

.. list-table::
   :header-rows: 1
   :widths: 28 50 22

   * - points
     - observed
     - test
   * - ``sum_unsigned``, ``sum_signed``, ``min_unsigned``, ``min_signed``,
       ``max_unsigned``, ``max_signed``
     - a normal end marker of a job whose field A or B has the function and
       sign
     - ``gb_aggregates``, ``gb_random_*``
   * - ``sum_extension``
     - a record whose SUM extension byte of A or B is not zero
     - ``gb_aggregates``
   * - ``two_records_beat``, ``one_record_beat``
     - a record beat with both halves kept, and one with record 0 alone
     - ``gb_smoke``
   * - ``sink_stall_scan``
     - ``m_axis`` valid and not ready for 32 cycles in a row
     - ``gb_abort_scan_stall_2``, ``gb_stress_*``
   * - ``marker_aborted``, ``marker_error``, ``marker_rescan``
     - an end marker with the aborted, error or rescan bit, the last after a
       rescan command
     - ``gb_abort_scan_stall_2``, ``gb_marker_error_*``, ``gb_rescan``
   * - ``hot_key``
     - a normal end marker with one group and at least 100,000 tuples applied
     - ``gb_hot_key``
   * - ``one_channel``
     - a normal end marker of more than one group from a job whose bucket
       writes all went to one channel (the scan reads every channel)
     - ``gb_one_channel``
   * - ``long_chain``
     - ``BUMP`` of a channel read at least 33 buckets above its overflow base
     - ``gb_long_chain``
   * - ``reads_open_max``
     - 64 bucket reads outstanding on one channel
     - ``gb_abort_scan_stall_2``, ``gb_stress_*``
   * - ``read_slverr_aggregate``, ``read_slverr_scan``, ``read_decerr``,
       ``write_slverr``, ``write_decerr``, ``overflow_exhausted``,
       ``chain_error``
     - ``ERR_INFO`` read valid with the code (and for a read SLVERR, the
       phase)
     - ``gb_read_error``, ``gb_write_error``, ``gb_overflow_exhausted``,
       ``gb_stress_*``
   * - ``stream_mixed_keep``
     - ``STREAM_ERRORS`` read above zero
     - ``gb_registers``, ``gb_stream_irq``
   * - ``abort_aggregate``, ``abort_scan``, ``abort_scan_stalled``
     - abort written in the aggregate or scan state read last, the last with
       the sink stalled and 64 reads outstanding
     - ``gb_abort_aggregate``, ``gb_abort_scan_stall_2``
   * - ``finish_pending``, ``rescan_after_error``, ``error_state``
     - ``STATUS`` read with finish pending, a rescan written in the error
       state, and the error state read
     - ``gb_finish_boundary``, ``gb_read_error``
   * - ``reset_aggregate``, ``reset_drain``, ``reset_scan``,
       ``reset_stopping``
     - reset asserted in the aggregate, drain, scan or stopping state read
       last
     - ``gb_reset_aggregate``, ``gb_reset_drain``, ``gb_reset_scan``,
       ``gb_reset_stop``
   * - ``refused_log2_buckets``, ``refused_alignment``,
       ``refused_overflow_limit``, ``refused_function``,
       ``refused_command``, ``refused_locked``,
       ``refused_marker_pending``, ``refused_no_table``
     - ``CONFIG_ERR`` read with causes 1 to 8
     - ``gb_refused_start``, ``gb_registers``
   * - ``irq_scan_done``, ``irq_stop_done``, ``irq_error``,
       ``irq_config``, ``irq_stream``
     - ``INT_STATUS`` read with the bit set, enabled, while ``irq`` is high
     - ``gb_smoke``, ``gb_abort_aggregate``, ``gb_read_error``,
       ``gb_registers``, ``gb_stream_irq``

The points watch the ports, so the cases of the design review (G1 to G4) and
the group created in an overflow bucket with later tuples in flight have no
point of their own. Their directed tests and the table checker cover them.
``gb_abort_scan_stall`` runs in the simulator, so its points are counted
through ``gb_abort_scan_stall_2``, the same test with another seed in the
coverage build.

Unit testbenches
----------------

The unit testbenches in ``dv/unit`` check one unit each against a model of
their own. The probe engine bench (``tb_probe_engine``, and
``tb_probe_engine_small`` at the formal size) also runs a directed sweep of
the matched flags. One probe walks a chain of two buckets whose home bucket
holds its key three times, in inner, semi and anti joins, at memory latencies
of 1 and 3 cycles. The results are held for 0 to 19 cycles after the first one
is presented, so the second pass of the probe enters the emit stage in the
cycle in which its first pass sets the flag, in the cycle after, or later. The
records and counts are checked against the bench's reference lookup, and the
bench fails unless the same-cycle read, the next-cycle read and a semi or anti
record decided by an earlier pass's flag were each seen.

``tb_probe_err_pair`` sweeps a read error of one probe against the chain
error of another at the formal size. The overflow region holds one bucket,
so one chain ends in a chain error after its hop, and the home bucket of the
other probe answers with SLVERR. The failing read is answered 6 cycles
before to 24 cycles after the hop's read is due, one round per offset. In
each round the engine must raise exactly one read error and at most one
chain error, and every error it raises must be reported once, counting an
extra error as one more. The bench counts the raised errors at the engine's
two sources, because whether the chain error comes before the halt depends
on the walk's timing. The bench fails unless some round reported both errors
in one cycle, some reported the chain error first and some lost it to the
halt. Mutant m41, which drops the second error of such a report, is caught
here.

Mutants
-------

``make mutants`` applies each one-line fault of
``scripts/mutants/mutants.tsv`` to a copy of the tree and runs the tests
named for it there, all in the simulator. A test that runs and fails kills
the mutant. A build error, a wall-clock time-out or a run that ends before
any test result is no kill, and a survivor fails the target unless the
table waives it with its reason. Each block may waive two mutants. The
join waives m18 and m27 and the group-by waives m44 and m64. ``make
mutants-equiv`` proves m18, m27 and m44 equal to the design before the
others run, and m64 is waived by argument.

Each row names its line by number and by its old text. Edits to the RTL move
lines, so when the numbered line no longer reads the old text, the old text
is searched for in the file, with the spacing within a line ignored. A
single occurrence is used, and the run reports the row as relocated so that
the table can be updated. A row whose text is gone or occurs more than once
does not run, which fails the target.
A row leaves the table only when its line is gone or it does not build, and
later draws only add rows.

m18 changes the subtraction of the channel base from a register address.
Only bits [8:2] of the offset are used and the base (0x400) changes bit 10
and above, so eqy proves the mutated module equal to the original.

m27 changes the sum of a channel's extra errors. The channel reads that sum
only when its build engine and its probe engine report an error in the same
cycle, so we prove with SymbiYosys (``scripts/mutants/m27``) that this never
happens:

- The build engine reports no error while it does not own the channel. The
  proof runs in the harness of the build engine proof, with its cut points
  and assumptions, and adds the assumption that no input is presented when
  the owner changes, as the probe harness already assumes. A helper states
  that an engine without the channel holds no entry, queued read, held
  response or error stage (4-induction).
- The probe engine reports no error while it does not own the channel, in
  the harness of the probe engine proof (4-induction).
- In the channel, and in its mutated copy, the two engines never report in
  one cycle, and the error word of the channel is the one reporting
  engine's word. The engines' error words are cut to free values here, with
  the two facts above as assumptions.

The harnesses of the engine proofs do not bring the error words out, so the
proof script connects them after flattening. A lost connection would make
the properties hold trivially, so every step has a cover task that must
reach an error report, and ``make mutants-equiv`` fails on an unreached
cover. The probe cover also reaches a read error and a chain error reported
in one cycle (the probe lists are cut to free values there, as in the probe
engine proof), and ``tb_probe_err_pair`` runs that case in simulation. The
engine steps rest on the control contract listed under Assumptions in
*Formal proofs*, and all three steps are proved at the formal configuration,
like the engine proofs themselves.

m44 sets ``r_last_q`` of the aggregation engine on reset. The flop is read
only in the cycle after a read beat was taken, when it holds that beat's
RLAST, so its reset value is never read. The Yosys script in
``scripts/mutants/m44`` reads the engine and its mutated copy at the formal
configuration, each flattened, matches their nets by name and proves every
matched net equal by induction over two cycles (``equiv_induct -seq 2``).
Flops without reset are taken to start from the same value in both copies.
The mutated flop is left out of the matching, so its readers in the copy see
its own value, and the proof passes only if every net is proved. Planting
the fault of m42, or an ``r_last_q`` that ignores RLAST, in place of m44
leaves nets unproved and fails the script.

m64 forces the flag ``run_next_ne`` of the tuple lists on. It stays waived
by the argument in its row: a commit then writes the link of the pass
list's tail slot although the next-pass list is empty, and no list reads a
tail slot's link before an append writes it again. A proof of the engine
pair with ``abc pdr`` did not finish within the 20-minute limit of the
proof script, so m64 is not proved.

``make mutants-equiv`` took 541 s from an empty build folder beside other
jobs, 93 s of it for m27 and 189 s for m44.
Formal proofs
-------------

The SymbiYosys proofs at the formal size are described in the notes *Formal
proofs*. For drains and stops, each unit's idle term is proved against a
count of the items the unit holds, taken from its own handshakes, so a stage
left out of the term fails the proof. The two engines are counted as
follows.

.. list-table:: Engine idle counts
   :header-rows: 1

   * - engine
     - item
     - in
     - out
   * - build
     - tuple
     - input handshake of a tuple entry
     - ``inserted`` and ``dropped`` events
   * - build
     - done token
     - input handshake of a batch end
     - result handshake, restarted by a stop
   * - build
     - write
     - push into the write queue, AW and last W handshakes
     - B handshake
   * - both
     - read
     - AR handshake
     - last R handshake
   * - both
     - bucket RAM read
     - read enable
     - the next cycle
   * - probe
     - probe
     - input handshake of a tuple entry
     - commit of a Bloom-absent probe, release of a slot, restarted by a
       drop
   * - probe
     - result
     - push into the output queue
     - result handshake, restarted by a stop
   * - probe
     - done token
     - input handshake of a batch end
     - result handshake of the token, restarted by a stop or a drop

While ``idle`` is high, every count must be zero and no ``VALID``, event or
error may be raised, and an idle engine that takes no input must be idle in
the next cycle.

Group-by formal proofs
----------------------

The group-by's proofs are in ``formal/gb`` and run at ``GbCfgFormal``: two
channels, four entries and eight tuple slots. The engine and channel proofs
hold one channel, and the router proof reads the join's harness with
the router built from ``avh_gb_router_cfg(GbCfgFormal)``. That harness sizes
its counts from the join's formal configuration, which has the same two
channels and router depth of 8. Every property below also runs in simulation
as a concurrent assertion, either in the RTL's assertion section or in a
checker of ``dv/gb`` bound into every instance of its module. The top-level
testbench compiles all the checkers, and the unit benches of the aggregation
engine, the scan engine and control compile their own.

.. list-table:: Group-by properties
   :header-rows: 1
   :widths: 34 18 14 34

   * - property
     - proof task
     - mode and depth
     - simulation assertion
   * - No two valid entries hold one home bucket (``p_unique_home``)
     - ``gb.agg.prove``
     - unbounded, 4-induction
     - ``a_unique_index`` in ``avh_gb_agg_engine``
   * - Each response ID frees exactly one entry. Every R beat and every B
       belongs to the one entry with that transfer outstanding. Per entry,
       the read queued, presented, outstanding at the port or in its last
       bookkeeping cycle adds up to the read flag, and the write records in
       use equal the writes queued, presented, outstanding and answered
       (``p_r_owner``, ``p_b_owner``, ``p_read_once``, ``p_read_sent``,
       ``p_write_records``)
     - ``gb.agg.prove``
     - unbounded, 4-induction
     - ``a_r_id_known`` in the engine, ``a_b_known`` in
       ``avh_gb_agg_writes``, and ``a_ar_single``, ``a_r_single``,
       ``a_b_single``, ``a_port_read_flagged`` and ``a_port_write_busy`` in
       ``avh_gb_agg_checks``. The checker counts transfers at the port, so
       the queue terms are proved only.
   * - Every read completes within 8L + 2 cycles when the memory takes each
       address within L cycles and sends each beat within L cycles of the
       address or of the previous beat: 18 cycles at L = 2
       (``p_read_in_time``)
     - ``gb.agg.bound``
     - unbounded, 3-induction
     - ``a_read_in_time`` in ``avh_gb_agg_checks``, with L one more than the
       longest memory wait seen so far in the run
   * - The same at L = 4: 34 cycles
     - ``gb.agg.bound4``
     - unbounded, 3-induction
     - as above
   * - Every accepted tuple is in a stage, on a list or in flight, or leaves
       as exactly one applied or dropped event, and an idle engine holds no
       tuple, entry, write record or ``VALID`` (``p_tuples_once``,
       ``p_idle_nothing_held``)
     - ``gb.agg.prove``
     - unbounded, 4-induction
     - ``a_tuples_once``, ``a_idle_nothing_held`` in ``avh_gb_agg_checks``
   * - Store cancel: no stored beat lands over a beat of a later read, and
       the row a turn loads holds the stored image or the whole later read
       (``p_store_current``, ``p_load_current``)
     - ``gb.agg.prove``
     - unbounded, 4-induction
     - ``a_store_not_over_read``, ``a_load_one_source`` in
       ``avh_gb_agg_turn``
   * - A stop completes exactly three clock edges after a cycle in the stop
       state in which the ingress, the router and every channel are idle,
       and the stop state lasts to the completion (``p_stop_snapshot``,
       ``p_stop_on_time``)
     - ``gb.control.prove``
     - unbounded, 6-induction
     - ``a_stop_on_idle``, ``a_stop_on_time`` in ``avh_gb_control_checks``
   * - A drain completes only three clock edges after a cycle in the drain
       state in which the ingress, the router, every channel and the
       collector are idle and the input is closed, and the input stays
       closed to the completion (``p_drain_snapshot``, ``p_drain_closed``)
     - ``gb.control.prove``
     - unbounded, 6-induction
     - ``a_drain_on_idle``, ``a_drain_closed`` in ``avh_gb_control_checks``
   * - Channel around its engines: while ``idle`` is high, no record taken
       from the scan engine is held in the record queue, no read or write
       counted at the memory port is outstanding, and no ``VALID`` is raised
       on the port (``p_idle_nothing_held``, ``p_idle_stages``)
     - ``gb.channel.prove``
     - unbounded, 3-induction
     - ``a_idle_nothing_held`` in ``avh_gb_channel_checks``
   * - Scan engine idle term: while ``idle`` is high, no read counted at the
       port is outstanding and no ``VALID``, error or event is raised, and
       an idle engine stays idle until a scan starts (``p_idle_quiet``,
       ``p_idle_stays``)
     - ``gb.scan.bmc``
     - bounded, depth 20
     - ``a_idle_quiet``, ``a_idle_stays`` in ``avh_gb_scan_checks``
   * - Ingress empty term: while ``empty`` is high, no beat with a whole
       lane, counted in at the stream handshake and out at the router
       handshake, is held and no beat is offered, and no beat leaves that
       did not enter (``p_empty_nothing_held``, ``p_no_extra``)
     - ``gb.ingress.bmc``
     - bounded, depth 24
     - ``a_empty_nothing_held``, ``a_no_extra`` in ``avh_gb_ingress_checks``
   * - Router at the group-by's configuration: every entry leaves at its own
       channel, once and in order within the channel, nothing is held while
       ``empty`` is high, no more than three cycles in a row pass without an
       entry leaving while one is held and every channel is ready, and the
       input is ready in the cycle after an empty router took nothing
     - ``gb.router.prove``
     - unbounded, 8-induction
     - ``a_out_expected``, ``a_held_capacity``, ``a_empty_nothing_held`` in
       ``avh_gb_router_checks`` and ``a_empty_idle`` in ``avh_router``.
       Progress is proved only.

The cover tasks show that the harnesses reach the behaviour they constrain.
``gb.agg.cover`` (depth 24) reaches a completed read and write, an applied
tuple, a store cancelled by a new read, a turn loaded from the prefetch
buffer, all four entries valid and an idle engine after work, at steps 9 to
23. ``gb.control.cover`` (depth 24) reaches a stop at step 10 and a drain at
step 13, ``gb.scan.cover`` (depth 16) reaches a stop with a read outstanding, an
idle engine after a read and a record taken, at steps 5 to 13.
``gb.channel.cover`` (depth 8) reaches a record taken and an idle channel
after a read, and ``gb.ingress.cover`` (depth 16) reaches two beats held and
an empty ingress after a beat left.

The proofs rest on these assumptions:

- Control starts a phase, changes the owner of the channel and ends a stop
  only while the engine is idle, and no input is presented when the owner
  changes. The control proof checks the first of these for the drain and
  the stop.
- The memory returns four beats for each outstanding read, with RLAST on
  the fourth, and a B only for a write whose address was taken.
- In the aggregation engine proof the tuple data and the apply unit's
  outputs are cut to free values, and only the order of results is kept.
  A non-empty tuple list is assumed to hold a slot, which the slot
  conservation assertion ``a_slot_conservation`` of ``avh_gb_agg_lists``
  checks in simulation.
- The channel proof cuts every output of the two engines to a free value,
  as the engines have proofs of their own. The scan engine check cuts the
  end of the bucket sequence to a free value, so it holds for a scan that
  ends after any read.
- The SystemVerilog front end of the proofs has no ``$onehot``, so the
  control proof reads a copy of ``avh_gb_control.sv`` in which
  ``formal/gb/onehot.py`` spells it out in bit operations.

The aggregation engine's idle term is part of ``p_idle_nothing_held`` above
and the router's is ``p_nothing_lost`` of the router proof. The scan engine
and the ingress are checked to a bound only, because an unbounded run with
``abc pdr`` had not converged after 25 minutes on either. The record
collector has no proof and no bound checker. Its ``idle`` means that no scan
is open or the open scan is aborting, which is what the drain needs from it,
and it does not state that the collector holds no record.

We ran each task with ``make formal-gb.<file>.<task> BUILD=<folder>`` on the
tree that holds the retimed aggregation engine and the port mux's write
limit, beside other jobs on a loaded machine. Every run passed. The channel
proof first failed in induction on that tree, because its harness still let
the memory take 64 writes while the port mux now counts at most two writes
per entry. It passes with the memory held to that limit.

.. list-table:: Group-by proof runs
   :header-rows: 1

   * - run
     - result
     - wall time
   * - ``gb.agg.prove``
     - pass
     - 184 s
   * - ``gb.agg.cover``
     - pass, seven covers reached
     - 342 s
   * - ``gb.agg.bound``
     - pass
     - 58 s
   * - ``gb.agg.bound4``
     - pass
     - 49 s
   * - ``gb.control.prove``
     - pass
     - 7 s
   * - ``gb.control.cover``
     - pass, two covers reached
     - 8 s
   * - ``gb.router.prove``
     - pass
     - 104 s
   * - ``gb.channel.prove``
     - pass
     - 13 s
   * - ``gb.channel.cover``
     - pass, two covers reached
     - 12 s
   * - ``gb.scan.bmc``
     - pass to depth 20
     - 136 s
   * - ``gb.scan.cover``
     - pass, three covers reached
     - 5 s
   * - ``gb.ingress.bmc``
     - pass to depth 24
     - 125 s
   * - ``gb.ingress.cover``
     - pass, two covers reached
     - 5 s

Running
-------

Runs with a ``randinit=`` field start the listed modules from register
values drawn from the seed instead of unknown values. At the top level every
unit starts this way, control and the predicate included, and one run draws
the whole block with its reset synchronizer. An asynchronous clear acts on its
level in silicon but on its edge in the simulator, so a unit whose reset input
starts low would be cleared only at the first clock edge, where its in-reset
assertions already sample. ``tb_top`` therefore pulses the synchronized reset
high and low before the port reset falls, and every unit is cleared before the
first clock edge.

Before that pulse the logic is evaluated once on unknown register values. A
``unique case`` that decodes a register must therefore be reached only under
a valid bit that is cleared by reset. The probe walk decodes the join type only
for a probe in its emit stage, and an assertion checks in every cycle after
reset that the join type is known. A top-level run of either build prints no
``unique case`` warning.

``make test`` runs the list on both builds. One test runs with the file list
``dv/tb/tb.f`` (paths relative to the list, so it is read with ``-F``), top
``tb_top``, ``+TEST=<name>`` and ``-DAVH_REDUCED`` for the reduced build.

Each run goes to one simulator. Runs from random state, throughput runs,
runs of the reduced build and lines marked ``sim=poppy`` go to the
simulator, and every other run goes to a Verilator build of its
configuration with ``--binary --timing --assert`` and line and branch
coverage. A test that passes in Verilator has run with the same checks and
assertions and counts for ``make coverage`` too. Verilator does not check the
sequence operators ``or``, ``within`` and ``[->N]``, and it starts every
register from a known value, so the runs from random state stay with the
simulator. The two simulators draw different random sequences from the same
seed, so a seed that reproduces a fault seen in one of them is kept in that
one.

``make coverage`` merges the data of the passing Verilator runs of each block
(the join's runs and the group-by's, unit benches included) and reports the
block's own file list (``rtl/avh.f`` or ``rtl/avh_gb.f``), so a shared module
is reported in both blocks from each block's runs alone. Each block must reach
90% of its lines and branches after the exclusions in
``dv/coverage_waivers.txt``, and every point of its cover point table must be
hit. An exclusion that begins with a block name and ``@`` applies to that
block's report only, for a shared module whose logic is dead in one block.

The group-by's figures come from ``make coverage`` in a two-core CI run on a
clean clone. Its 62 Verilator runs (top-level tests and unit benches) all
passed and covered 100.0% of the group-by's lines (2,059 of 2,059) and 100.0%
of its branches (532 of 532) after the exclusions below, and all 48 cover
points of its table were hit. The throughput runs (``perf_gb_*``) stay in the
simulator and are not counted. In the coverage build ``perf_gb_uniform``
alone ran for more than 21 minutes before it was stopped, against 11 minutes
in the simulator on the same shared machine, so the three would lengthen the
longest tasks of CI, which uses 95 of its 100 minutes on two cores.

The group-by's exclusions are:

- the default arms of full cases (control and turn states, the register
  write response, the word decode of a channel block)
- the guards for a partial last group of channels in the error capture and
  the counters, which are dead at 16 channels
- both engines of a channel reporting an error in one cycle, which the
  phases rule out
- a commit that finds both tuple lists of its entry in use, which the turn
  limit rules out
- the arm of the collector's rotating pick that ends in a return, which
  Verilator does not count although it runs
- in the group-by only, the router FIFO's batch token and the flush of its
  output skid buffer, because the group-by's ingress sends no ``last`` and
  the flush is tied low

Two holes were closed by unit bench cases instead. ``tb_gb_stream_count``
runs the saturating stream error count at 8 bits, because the block's 32-bit
count saturates only after 2^32 dropped lanes. ``tb_gb_regs`` queues three
register writes behind a held ``BREADY``, so the write collector has to wait
with a response it cannot hand on.

Reading of the specification
----------------------------

Where the specification leaves a choice, the testbench takes the following
reading:

- The job counters are cleared only by ``start_build`` and ``start_probe``,
  so after a build and a ``probe`` command they hold the sums of both phases.
- An error does not stop the job at once. End markers made before the stop
  takes effect are legal and must count exactly what their batches did, so
  a batch with an insert that failed for an exhausted overflow region shows
  that insert as not inserted.
- ``filter_valid`` is cleared by any write of the listed registers, also
  one with the value they already hold, and only by those.
- An error stop may leave markers of batches that completed before the stop
  took effect. In the build phase such a marker may count fewer tuples than
  its batch by at most the tuples of the batch on a bucket whose read got
  an error response, because those are dropped. Probe markers must be
  exact.
- A stop completes only when no transaction is outstanding, so every error
  response arrives before it and is counted. With read errors alone,
  ``ERR_COUNT`` is therefore the number of error responses sent less one,
  which ``probe_err_count`` checks exactly. The other error tests only
  require it to stay below that number. A chain error is seen in the
  response of the last overflow read, and a probe engine discards
  responses once stopped, so a chain error counts only when that response
  arrives before the stop takes effect.
- A semi or anti probe whose chain read fails gives no record.
- ``BUCKET_READS`` counts read transactions on the ports, and the model does
  not predict it, because probes that meet on one bucket may share a read.
  A build spill writes its overflow bucket without reading it, so every
  read in an overflow region is a chain hop of a probe.
