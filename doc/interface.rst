Artvin-HJ interface specification
=================================

Artvin-HJ joins two relations of 16-byte tuples through a hash table kept in
memory behind 16 AXI4 manager ports. The build relation is inserted into the
table, then the probe relation is looked up in it. Every tuple is hashed once
at the input and its hash selects the one channel that holds its bucket, so
channels never exchange traffic. The scheme follows the pre-partitioned HBM
hash join in *Database Acceleration on FPGAs* (J. Fang, 2019), chapter 5,
"Accelerating Hash Joins".

This document is what a testbench or a driver may rely on. Everything not
stated here is implementation detail and may change.

Configuration
-------------

The block is built from one configuration (``avh_pkg::avh_cfg_t``). Two builds
ship.

.. list-table::
   :header-rows: 1

   * - field
     - default build
     - reduced build
     - meaning
   * - ``channels``
     - 16
     - 16
     - channels and memory ports, 2 to 16, a power of two
   * - ``entries``
     - 64
     - 64
     - in-flight bucket entries per engine, 4 to 64, a power of two
   * - ``slots``
     - 128
     - 128
     - pending tuple slots per engine
   * - ``router_depth``
     - 16
     - 16
     - entries of each channel's input queue
   * - ``result_depth``
     - 30
     - 30
     - entries of each channel's result queue
   * - ``bloom``
     - 1
     - 0
     - Bloom prefilter present
   * - ``predicate``
     - 1
     - 0
     - probe predicate present

We write ``C`` for ``channels`` and ``c`` for a channel number below.

Ports
-----

There is one clock and one reset. All ports are synchronous to ``clk``.

.. list-table::
   :header-rows: 1

   * - port
     - direction
     - width
     - description
   * - ``clk``
     - in
     - 1
     - core clock, 575 MHz target
   * - ``rst_n``
     - in
     - 1
     - asynchronous reset, active low; release is synchronized inside
   * - ``s_axis_tdata``
     - in
     - 512
     - tuple input, four tuples per beat
   * - ``s_axis_tkeep``
     - in
     - 64
     - byte enables, 16 per tuple
   * - ``s_axis_tlast``
     - in
     - 1
     - last beat of a batch
   * - ``s_axis_tvalid`` / ``s_axis_tready``
     - in / out
     - 1
     - handshake
   * - ``m_axis_tdata``
     - out
     - 512
     - result records or end markers
   * - ``m_axis_tkeep``
     - out
     - 64
     - byte enables, 16 per record
   * - ``m_axis_tlast``
     - out
     - 1
     - set on end markers only
   * - ``m_axis_tvalid`` / ``m_axis_tready``
     - out / in
     - 1
     - handshake
   * - ``s_axil_req`` / ``s_axil_rsp``
     - in / out
     - struct
     - AXI4-Lite subordinate, 12-bit address, 32-bit data
   * - ``m_axi_req[C]`` / ``m_axi_rsp[C]``
     - out / in
     - struct
     - AXI4 managers, 34-bit address, 256-bit data, 6-bit ID
   * - ``irq``
     - out
     - 1
     - interrupt, level, active high

The AXI4 and AXI4-Lite channels are carried in the request and response
structs of ``avh_pkg`` (``avh_axi_req_t``, ``avh_axi_rsp_t``,
``avh_lite_req_t``, ``avh_lite_rsp_t``), which the top takes as type
parameters. Field names follow the AXI signal names (``aw.addr`` is AWADDR,
``aw_valid`` is AWVALID, ``r.last`` is RLAST and so on).

Tuple input
-----------

Lane ``i`` (0 to 3) of a beat is ``tdata[128*i +: 128]``. The key is in the
low 64 bits of the lane and the payload in the high 64 bits. A tuple is
present when its 16 ``tkeep`` bits are all set and absent when all are clear.
A lane whose ``tkeep`` bits are mixed is dropped, the sticky stream error is
set (``INT_STATUS.stream``) and ``STREAM_ERRORS`` is incremented. The job goes
on.

``tlast`` closes a batch. A beat with no tuple present and ``tlast`` set
closes a batch too (possibly an empty one). A beat with no tuple present and
``tlast`` clear is accepted and has no effect. It opens no batch.

Within one channel, tuples are processed in input order (beat order, then lane
order). Nothing else about order is guaranteed.

``s_axis_tready`` is low in reset, in the idle state, while a Bloom clear runs,
while the input is held for a drain, while the queues behind the input are
full, and while 16 batches are open and the next beat would open another. A
batch is open from the acceptance of its first beat through the cycle after
its end marker is taken on the result stream.
With 16 batches open, a beat that opens another is therefore taken two cycles
after the handshake of an end marker at the earliest. In the stopped
state (see `Stops`_) ``s_axis_tready`` is high and every beat is discarded.

``s_axis_tready`` leaves a flop and is decided one cycle ahead, before the
``tlast`` of a beat taken in the current cycle is known. In the cycle after a
handshake it is also low in two cases:

- During a drain. The rest of a partly accepted batch is therefore taken at
  most every other cycle.
- When 16 batches are open counting the beat just taken, also if that beat did
  not end its batch, and not counting a batch whose end marker was taken in
  the cycle before. A beat with no tuple and no ``tlast`` taken outside a
  batch counts here as opening one.

Otherwise the input takes one beat per cycle.

Hash
----

Every key is hashed with the 64-bit finalizer below. Products are taken modulo
2^64 and ``>>`` is a logical shift.

::

   h = key
   h = h ^ (h >> 33)
   h = h * 0xff51afd7ed558ccd
   h = h ^ (h >> 33)
   h = h * 0xc4ceb9fe1a85ec53
   h = h ^ (h >> 33)

.. list-table:: Hash test vectors
   :header-rows: 1

   * - key
     - hash
   * - ``0x0000000000000000``
     - ``0x0000000000000000``
   * - ``0x0000000000000001``
     - ``0xb456bcfc34c2cb2c``
   * - ``0x0000000000000002``
     - ``0x3abf2a20650683e7``
   * - ``0x000000000000002a``
     - ``0x810879608e4259cc``
   * - ``0x0123456789abcdef``
     - ``0x87cbfbfe89022cea``
   * - ``0x8000000000000000``
     - ``0x8f780810af31a493``
   * - ``0xdeadbeefcafef00d``
     - ``0x97242897596c395d``
   * - ``0xffffffffffffffff``
     - ``0x64b5720b4b825f21``

.. list-table:: Hash bit assignment
   :header-rows: 1

   * - bits
     - use
   * - ``h[log2(C)-1:0]``
     - channel
   * - ``h[4 +: log2_buckets]``
     - bucket index within the channel
   * - ``h[35:32]``
     - Bloom bank
   * - ``h[45:36]``
     - Bloom word within the bank
   * - ``h[51:46]``, ``h[57:52]``, ``h[63:58]``
     - the three Bloom bit positions within the word

The bucket index always starts at bit 4, also in builds with fewer than 16
channels.

Hash table
----------

Each channel has its own table of ``2^log2_buckets`` home buckets at
``TABLE_BASE[c]`` and its own overflow region
``[OVF_BASE[c], OVF_LIMIT[c])``. The home bucket of index ``i`` is at
``TABLE_BASE[c] + 64*i``.

A bucket is 64 bytes, 64-byte aligned, and moves as one AXI burst of two
256-bit beats. Beat 0 holds bytes 0 to 31 and beat 1 bytes 32 to 63. Bit
``n`` of the bucket below is bit ``n mod 256`` of beat ``n / 256``.

.. list-table:: Bucket layout
   :header-rows: 1

   * - bits
     - field
   * - 15:0
     - ``epoch``
   * - 17:16
     - ``count``, valid slots (0 to 3); slot ``j`` is valid when ``count > j``
   * - 18
     - ``next_valid``
   * - 31:19
     - reserved, written as zero
   * - 65:32
     - ``next``, byte address of the next bucket of the chain
   * - 127:66
     - reserved, written as zero
   * - 128*(j+1) +: 64
     - slot ``j`` key (``j`` = 0, 1, 2)
   * - 128*(j+1)+64 +: 64
     - slot ``j`` payload

A bucket whose ``epoch`` differs from ``EPOCH`` is read as empty (count 0, no
next bucket), so a table is never cleared between jobs. Software must give
every build an epoch value not yet used on its home region since that region
was last zeroed, and must zero the home region before its first use as a table
and after anything else has been written there. Memory contents that happen to
carry the job's epoch are otherwise read as live buckets.

Inserts
~~~~~~~

An insert goes to the home bucket of its key. With ``count < 3`` the tuple
takes slot ``count`` and the count is incremented. With a full home bucket the
engine takes the next overflow bucket, writes the full home image there
(``count`` 3, with the home bucket's ``next`` fields) and rewrites the home
bucket to hold only the new tuple (``count`` 1, ``next_valid`` 1, ``next`` the
overflow bucket). Every bucket written carries the job's epoch.

Overflow buckets are taken from ``OVF_BASE[c]`` upward in steps of 64 bytes.
The bump pointer restarts at ``OVF_BASE[c]`` at every build start, and its
final value is readable in ``BUMP[c]``. A spill that finds
``BUMP[c] + 64 > OVF_LIMIT[c]`` fails: the insert is dropped and counted, the
overflow error is raised and the job stops.

After a build of ``n >= 1`` tuples with one bucket index, the chain from that
home bucket holds exactly those tuples: the home bucket holds
``((n-1) mod 3) + 1`` and each of the ``(n-1) / 3`` (integer division)
overflow buckets holds 3. Which slot or overflow bucket a tuple lands in is
not specified. Inserts that meet on one bucket while earlier inserts to it are
still in flight are all kept; none is lost and none is duplicated.

Two builds into one table region with the same epoch are not supported: the
second restarts the bump pointer and overwrites live overflow buckets.

Lookups
~~~~~~~

A probe reads the chain from its home bucket, following ``next`` while
``next_valid`` is set, and compares its key with every valid slot. Probes that
meet on one bucket each see the whole chain. Overflow chains are bounded: a
probe that would read its ``N+1``-th overflow bucket, where
``N = (OVF_LIMIT[c] - OVF_BASE[c]) / 64``, raises the chain error and the job
stops.

A ``next`` address is followed only when it names a whole bucket of the
channel's overflow region: a multiple of 64, at least ``OVF_BASE[c]`` and
below ``OVF_LIMIT[c]``. Any other ``next`` of a bucket with the job's epoch
and ``next_valid`` set raises the chain error with that address, as read from
the header, and no read is issued to it. A probe that has already taken ``N``
hops reports the chain longer than the region instead. Either way the refused
read is not counted in ``BUCKET_READS`` or ``CHAIN_HOPS``.

The build engine never reads a bucket through ``next``, but a spill would copy
the home bucket's ``next`` into the overflow bucket. A spill from a home bucket
with ``next_valid`` set and a ``next`` that breaks the rule above is refused
instead: the insert is dropped
and counted in ``DROPPED``, no overflow bucket is taken, and the chain error
is raised with that ``next`` address. When the region is also exhausted, the
chain error is reported rather than the overflow error.

Joins
-----

Let ``m(p)`` be the number of build tuples with the key of probe tuple ``p``.

.. list-table::
   :header-rows: 1

   * - ``JOB.join_type``
     - join
     - records for probe ``p``
     - record (bits 63:0, bits 127:64)
   * - 0
     - inner
     - ``m(p)``, one per matching build tuple
     - (build payload, probe payload)
   * - 1
     - left semi
     - one if ``m(p) > 0``
     - (probe key, probe payload)
   * - 2
     - left anti
     - one if ``m(p) = 0``
     - (probe key, probe payload)
   * - 3
     - count only
     - none
     - none

Semi and anti are decided only after the whole chain has been read.

Probe predicate
~~~~~~~~~~~~~~~

In builds with the predicate, and in the probe phase with
``JOB.predicate_en`` set, a probe tuple is kept when
``PRED_LO <= payload[31:0] <= PRED_HI``, compared unsigned with both bounds
inclusive. ``PRED_LO > PRED_HI`` rejects every tuple. A rejected tuple is
counted in ``FILTERED`` and is not part of the probe relation: it gives no
record in any join type, is not in ``probe_count`` or ``PROBES``, and is never
tested against the Bloom filter (nor counted in ``BLOOM_ABSENT``). The
predicate does not act in the build phase.

Bloom prefilter
~~~~~~~~~~~~~~~

In builds with the Bloom filter and with ``JOB.bloom_en`` set, every build
tuple sets three bits of a 1 Mibit filter (the hash bits above) and every
probe tuple tests them. A probe whose bits are not all set is marked absent.
An absent probe has ``m(p) = 0`` without a bucket read: it is counted in
``probe_count``, ``PROBES`` and ``BLOOM_ABSENT``, and in an anti join it
gives its record. The filter has no false negatives, so results are the same
as without it.

Result stream
-------------

Results are unordered, across channels and within one. A record beat has
``tlast`` clear and carries one to four records in the low lanes (lane ``i``
at ``tdata[128*i +: 128]``) with their 16 ``tkeep`` bits set. Unused lanes have
``tkeep`` clear and zero data.

Every batch, in either phase, gives exactly one end marker: a beat of its own
with ``tlast`` set and ``tkeep`` all set.

.. list-table:: End marker
   :header-rows: 1

   * - bits
     - field
   * - 31:0
     - ``sequence``, batch number within the phase, from 0
   * - 33:32
     - ``phase``: 1 build, 2 probe
   * - 35:34
     - ``join_type`` of the job
   * - 47:40
     - ``flags``: bit 0 abort marker, other bits zero
   * - 127:64
     - ``probe_count``: tuples of the batch that entered the join; in the build
       phase, tuples of the batch inserted
   * - 191:128
     - ``match_count``: sum of ``m(p)`` over the batch's probes (0 in the build
       phase)
   * - 255:192
     - ``emitted_count``: records emitted for the batch
   * - 511:256
     - zero, as are the other unlisted bits

The sequence counts from 0 at each build or probe phase start. Marker ``k``
follows every record of batch ``k``, and markers leave in batch order.
Records of batch ``k+1`` may precede marker ``k``. A count-only join gives end
markers only. In the build phase the stream carries end markers only.

A beat presented on the result stream stays valid and unchanged until taken.

Registers
---------

The register file is 32 bits wide at 12-bit byte addresses. A write takes
effect only with ``WSTRB`` all set. Unmapped addresses read zero and ignore
writes. Reserved bits read zero. Every access gets an OKAY response. The C
header ``sw/avh_regs.h`` gives the same map.

.. list-table:: Job registers
   :header-rows: 1

   * - address
     - name
     - access
     - reset
     - fields
   * - 0x000
     - ``ID``
     - RO
     - 0x41564831
     - block identifier
   * - 0x004
     - ``CAPABILITY``
     - RO
     - build
     - [7:0] channels, [15:8] entries, [16] Bloom present, [17] predicate
       present
   * - 0x008
     - ``CONTROL``
     - WO
     - 0
     - [0] ``start_build``, [1] ``start_probe``, [2] ``probe``, [3] ``finish``,
       [4] ``abort``, [5] ``resume``
   * - 0x00C
     - ``STATUS``
     - RO
     - 0
     - [2:0] ``state``, [3] ``filter_valid``, [4] ``drain_to_probe``
       (set in the drain state only, for a drain into the probe phase),
       [12:8] ``open_batches``
   * - 0x010
     - ``JOB``
     - RW
     - 0
     - [1:0] ``join_type``, [4] ``bloom_en``, [5] ``predicate_en``,
       [12:8] ``log2_buckets``
   * - 0x014
     - ``EPOCH``
     - RW
     - 0
     - [15:0] ``epoch``
   * - 0x018
     - ``PRED_LO``
     - RW
     - 0
     - predicate lower bound
   * - 0x01C
     - ``PRED_HI``
     - RW
     - 0
     - predicate upper bound
   * - 0x020
     - ``INT_ENABLE``
     - RW
     - 0
     - same bits as ``INT_STATUS``
   * - 0x024
     - ``INT_STATUS``
     - W1C
     - 0
     - [0] ``phase_done``, [1] ``stop_done``, [2] ``error``, [3] ``config``,
       [4] ``stream``
   * - 0x028
     - ``ERR_INFO``
     - RO
     - 0
     - [3:0] code, [11:8] channel, [17:16] phase (a drain gives the phase it
       drains), [31] valid
   * - 0x02C
     - ``ERR_ADDR_LO``
     - RO
     - 0
     - address [31:0] of the first error
   * - 0x030
     - ``ERR_ADDR_HI``
     - RO
     - 0
     - address [33:32] in [1:0]
   * - 0x034
     - ``ERR_COUNT``
     - RO
     - 0
     - errors after the first
   * - 0x038
     - ``CONFIG_ERR``
     - RO
     - 0
     - [3:0] cause of the last refused command or write
   * - 0x03C
     - ``STREAM_ERRORS``
     - RO
     - 0
     - lanes dropped for mixed ``tkeep``
   * - 0x040
     - ``VERSION``
     - RO
     - 0x00010000
     - release: major [31:16], minor [15:8], patch [7:0] (1.0.0)
   * - 0x100 + 8*i
     - ``COUNTER_LO[i]``
     - RO
     - 0
     - counter ``i`` bits [31:0]; the read latches bits [47:32]
   * - 0x104 + 8*i
     - ``COUNTER_HI[i]``
     - RO
     - 0
     - bits [47:32] latched by the last read of ``COUNTER_LO[i]``
   * - 0x400 + 0x20*c
     - ``TABLE_BASE_LO[c]``
     - RW
     - 0
     - table base [31:0]
   * - 0x404 + 0x20*c
     - ``TABLE_BASE_HI[c]``
     - RW
     - 0
     - table base [33:32] in [1:0]
   * - 0x408 + 0x20*c
     - ``OVF_BASE_LO[c]``
     - RW
     - 0
     - overflow region base [31:0]
   * - 0x40C + 0x20*c
     - ``OVF_BASE_HI[c]``
     - RW
     - 0
     - [1:0]
   * - 0x410 + 0x20*c
     - ``OVF_LIMIT_LO[c]``
     - RW
     - 0
     - overflow region limit [31:0] (first byte past the region)
   * - 0x414 + 0x20*c
     - ``OVF_LIMIT_HI[c]``
     - RW
     - 0
     - [1:0]
   * - 0x418 + 0x20*c
     - ``BUMP_LO[c]``
     - RO
     - 0
     - bump pointer [31:0]
   * - 0x41C + 0x20*c
     - ``BUMP_HI[c]``
     - RO
     - 0
     - [1:0]

Per-channel registers of channels at or above ``C`` read zero and ignore
writes as unmapped addresses do, so a write there is no descriptor write. In a build
without the Bloom filter or the predicate, ``JOB.bloom_en``,
``JOB.predicate_en``, ``PRED_LO`` and ``PRED_HI`` read zero and ignore writes.

``JOB``, ``EPOCH``, ``PRED_LO``, ``PRED_HI``, ``TABLE_BASE``, ``OVF_BASE`` and
``OVF_LIMIT`` form the job descriptor. They can be written only in the idle
state. A write in any other state is ignored and refused (``CONFIG_ERR`` 6).
The descriptor is read at every start and during the whole job.

.. list-table:: Job counters (48 bits, cleared by ``start_build`` and
   ``start_probe``, counting on through the ``probe`` command)
   :header-rows: 1

   * - i
     - counter
     - counts
   * - 0
     - ``ACCEPTED``
     - tuples accepted on the input (mixed lanes and discarded beats excluded)
   * - 1
     - ``FILTERED``
     - probe tuples rejected by the predicate
   * - 2
     - ``INSERTED``
     - tuples written into the table
   * - 3
     - ``DROPPED``
     - build tuples dropped (overflow exhausted, read error, stop)
   * - 4
     - ``UNCERTAIN``
     - bucket writes of the build that got an error response
   * - 5
     - ``PROBES``
     - probe tuples that entered the join
   * - 6
     - ``MATCHES``
     - sum of ``m(p)``
   * - 7
     - ``EMITTED``
     - records taken on the result stream
   * - 8
     - ``BUCKET_READS``
     - read transactions issued on the memory ports, chain hops included; a
       read shared by several probes counts once
   * - 9
     - ``CHAIN_HOPS``
     - read transactions of overflow buckets (the build never reads them)
   * - 10
     - ``BLOOM_ABSENT``
     - probe tuples the Bloom filter marked absent
   * - 11
     - ``BATCHES``
     - end markers taken on the result stream, abort markers excepted
   * - 12
     - ``BUSY_CYCLES``
     - cycles outside the idle and stopped states

Interrupt
~~~~~~~~~

``irq`` is high while ``INT_STATUS & INT_ENABLE`` is not zero.
``phase_done`` is set when a drain completes (into the probe phase or into
idle). ``stop_done`` is set when a stop completes. ``error`` is set by the
first error of a job. ``config`` is set by a refused command or write.
``stream`` is set by a mixed ``tkeep`` lane.

Job states and commands
-----------------------

.. list-table:: ``STATUS.state``
   :header-rows: 1

   * - value
     - state
     - input
   * - 0
     - idle
     - held
   * - 1
     - clear: the Bloom filter is being cleared
     - held
   * - 2
     - build
     - accepted
   * - 3
     - drain
     - held after the current batch
   * - 4
     - probe
     - accepted
   * - 5
     - stopping
     - held
   * - 6
     - stopped
     - accepted and discarded

.. list-table:: ``CONTROL`` commands
   :header-rows: 1

   * - command
     - valid in
     - effect
   * - ``start_build``
     - idle
     - check the descriptor, clear the job counters, the error capture and
       ``filter_valid``, restart the bump pointers, then the Bloom clear if
       ``bloom_en``, then build
   * - ``start_probe``
     - idle
     - check the descriptor, clear the job counters and the error capture,
       then probe the table built before
   * - ``probe``
     - build
     - drain, then probe
   * - ``finish``
     - build, probe
     - drain, then idle
   * - ``abort``
     - clear, build, drain, probe
     - stop
   * - ``resume``
     - stopped
     - idle

A command takes effect before its write response is sent, so a ``STATUS``
read issued after the response sees the new state or a later one. A command
written in a state where it is not valid is refused
(``CONFIG_ERR`` 5). When several command bits are set in one write, only the
lowest-numbered valid one is taken, except that ``abort`` wins over all. A
write of 0 is ignored, as are bits 31:6 and, when a command is taken, the
other bits of its write.

A drain first lets the batch that is entering finish: the input keeps taking
beats until the beat with ``tlast`` has been accepted, or stops at once when no
batch is partly accepted. It then holds the input and waits until every
accepted tuple has been processed, no memory transaction is outstanding and
every end marker has been taken. ``phase_done`` is then set and the state
becomes probe or idle. The block counts an end marker or a memory response
one cycle after its handshake at the port, so this happens at the earliest
four cycles after the last of them is taken. A drain into the probe phase
with ``bloom_en`` set sets ``filter_valid``.

.. list-table:: ``CONFIG_ERR`` causes
   :header-rows: 1

   * - code
     - cause
   * - 1
     - ``log2_buckets`` outside 1 to 22
   * - 2
     - a table base or overflow bound not 64-byte aligned, or a table that
       does not fit below 2^34
   * - 3
     - an empty overflow region (``OVF_LIMIT <= OVF_BASE``)
   * - 4
     - ``start_probe`` with ``bloom_en`` and ``filter_valid`` clear
   * - 5
     - command not valid in the current state
   * - 6
     - descriptor write outside the idle state
   * - 7
     - ``start_build`` or ``start_probe`` while a result beat of a stopped job
       has not been taken

When a start fails several checks, the first cause that applies is
reported, in the order 7, 1, 2, 3, 4. A refused start changes nothing but
``CONFIG_ERR`` and ``INT_STATUS.config``.

``filter_valid`` is cleared by reset, by ``start_build``, by any accepted
write to ``JOB``, ``EPOCH``, ``TABLE_BASE``, ``OVF_BASE`` or ``OVF_LIMIT``
(also one that writes the value already held), and by a build that stops.
Nothing else clears it. It is set only by a drain from a build with ``bloom_en`` into
the probe phase, so the filter is trusted only for the table it was filled
from.

Errors
------

.. list-table:: ``ERR_INFO.code``
   :header-rows: 1

   * - code
     - error
     - address captured
   * - 1
     - SLVERR on a read
     - bucket address
   * - 2
     - DECERR on a read
     - bucket address
   * - 3
     - SLVERR on a write
     - bucket address
   * - 4
     - DECERR on a write
     - bucket address
   * - 5
     - overflow region exhausted
     - ``OVF_LIMIT[c]``
   * - 6
     - chain longer than the overflow region
     - address of the home bucket
   * - 6
     - ``next`` outside the overflow region or not a multiple of 64, met by a
       probe or a spill
     - that ``next`` address

The first error of a job is captured in ``ERR_INFO`` and ``ERR_ADDR`` with its
channel and phase. Later errors reported before the stop completes only
increment ``ERR_COUNT``, and errors in the idle and stopped states are not
counted. Every error stops the job. Error responses taken while a stop
runs, an abort's included, are handled the same way: the first of the job is
captured and sets ``INT_STATUS.error``, and later ones increment
``ERR_COUNT``.

A probe whose chain read failed, or that raised the chain error, gives no
semi or anti record. An inner probe may already have sent the records of the
buckets read before that point.

Stops
-----

``abort`` and every error stop the job the same way. The input is held and
everything queued inside is discarded (build tuples discarded this way count
in ``DROPPED``). Build engines write back every bucket
image that holds applied inserts and drop tuples not yet applied (counted in
``DROPPED``). Probe engines issue nothing new and accept and discard every
response. No new record or end marker is made, but a result beat already
presented stays valid until taken. A build read that returned an error is
never applied or written back, and its pending tuples are dropped. A build
write that returned an error increments ``UNCERTAIN``; the tuples of that
bucket stay counted in ``INSERTED``, and the bucket in memory is unknown.

End markers of batches that were complete before the stop took effect may
still be sent, and their counts are exact. Batches still open at the stop get
no end marker.

The stop completes when no memory transaction is outstanding on any port, no
``VALID`` is raised on any port and every engine is empty. It does not wait for
the result stream. The state becomes stopped and ``stop_done`` is set, at the
earliest four cycles after the last memory response is taken at a port.

In the stopped state the input is accepted and discarded, so that beats of the
stopped job cannot enter the next one. Discarded beats are not checked. They
count in no counter (``STREAM_ERRORS`` included) and raise no interrupt. Software writes ``resume`` once its
source is quiet, and the state becomes idle.

After a stop, the result stream carries one abort marker behind any beat that
was presented and ahead of any output of a later job. It is an end marker with
flag bit 0 set, zero counts, the phase and join type of the stopped job, and
the ``sequence`` of the first end marker of that phase not yet presented.
It closes no batch. An abort in the clear state gives phase 1 (build) and
sequence 0.

A start is refused (``CONFIG_ERR`` 7) until the beat presented at the stop and
the abort marker have both been taken. A beat of a stopped job therefore never
counts in a later job or closes one of its batches, and each stop gets its own
abort marker.

After an abort or an exhausted overflow region, every bucket in memory holds
exactly the tuples its count says, and ``INSERTED`` equals the number of tuples
in the table. After a memory error the same holds except for buckets at the
captured address and at any address whose write got an error response.

Memory ports
------------

Every transaction is one bucket: INCR, 32-byte beats (``size`` 5),
``len`` 1, 64-byte aligned, with ``WSTRB`` all set on writes. ``cache`` is 0, ``prot`` is 0 and ``lock`` is
not used. Each port has at most 64 reads and 64 writes outstanding, and the
ID of a transaction is the number of the engine entry that issued it. Write
data follows address order and may be presented before ``AWREADY``. Responses
may arrive in any order across IDs, and read beats of different IDs may be
interleaved. Every channel of a port has a two-entry register at the port (see
`Registered ports`_), so each direction adds one cycle to a transaction. The
block keeps ``RREADY`` and ``BREADY`` low only while two responses wait in
that register, which happens for short internal conflicts and, in the probe
phase, while the result stream is stalled. Both are also low in reset (see
`Reset`_).

A transaction counts as outstanding from the first cycle its ``ARVALID``,
``AWVALID`` or ``WVALID`` is raised until its last response beat is taken.

Memory and the block must be reset together. Transactions outstanding at
reset are lost.

Reset
-----

``rst_n`` clears all control state. Memory contents are not touched. While
``rst_n`` is low, and until its release has passed the internal synchronizer,
no port accepts a transfer and no ``VALID`` is driven. The synchronizer has
two stages, and every ``READY`` driven by the block rises one cycle after the
synchronized release, so ``s_axil`` takes a transfer at the latest in the
fourth cycle after ``rst_n`` rises. RAM contents inside the block are not
reset and are never read before being written.

Registered ports
----------------

Every port except ``clk`` and ``rst_n`` starts or ends at a flop inside the
block. An input passes only the handshake logic of the register
it reaches (its enables, data select and valid and ready bits), and an output
leaves a flop with no logic after it (one flop may drive several port bits,
as a ``tkeep`` bit does for its 16 bytes). The port registers pass one
transfer per cycle, ``s_axis`` outside the cases given under `Tuple input`_.
The register file behind ``s_axil`` adds latency of its own, and its latency
and access rate are free.

.. list-table::
   :header-rows: 1

   * - port
     - register at the port
     - added latency
   * - ``s_axis``
     - input stage loaded while ``tready`` is high, ``tready`` from its own flop
     - none
   * - ``m_axis``
     - output register with a skid entry, ``tready`` goes to flops only
     - none
   * - ``s_axil``
     - two-entry register on each of the five channels
     - one cycle per channel, so two cycles for a read or a write, plus the
       register file's own latency
   * - ``m_axi[c]``
     - two-entry register on each of the five channels
     - one cycle per channel, so two cycles for a read or a write
