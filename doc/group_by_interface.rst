Artvin-HJ group-by interface specification
==========================================

The group-by engine ``avh_group_by`` aggregates a stream of 16-byte tuples
(64-bit group key, 64-bit value) into a table of groups held in memory behind
its AXI4 manager ports, then scans the table and streams out one record per
group. It is the first companion block of the Artvin-HJ hash join and is used
without it. Each tuple is hashed once at the input with the join's hash, and
the hash selects the one channel that holds the tuple's home bucket, so
channels never exchange traffic and each channel owns its part of the table.

A job has two phases. In the aggregate phase tuples are taken in and applied
to their groups. After a finish command the block drains and then scans: every
channel reads its part of the table and the groups leave on the record stream,
followed by an end marker. A rescan streams the last table again.

This document is what a testbench or a driver may rely on. Everything not
stated here is implementation detail and may change.

Configuration
-------------

The block is built from one configuration, ``avh_gb_pkg::avh_gb_cfg_t``.

================  ============  ============  ===================================================================
field             default       layout size   meaning
================  ============  ============  ===================================================================
``channels``      16            2             channels and memory ports, 2 to 16, a power of two
``entries``       64            16            in-flight entries per channel, 4 to 64, a power of two
``slots``         128           32            tuple buffer slots per channel
``router_depth``  16            8             entries of each channel's input queue
``record_depth``  14            8             entries of each channel's record queue
``turn_limit``    32            32            updates in one apply turn while other work waits (255 otherwise)
================  ============  ============  ===================================================================

We write ``C`` for ``channels`` and ``c`` for a channel number below.

Ports
-----

There is one clock and one reset, and all ports are synchronous to ``clk``.
The request and response structs of the memory and register ports are type
parameters, by default those of the join (``avh_pkg``).

===================  =====  =========  ==================================================
port                 dir    width      description
===================  =====  =========  ==================================================
``clk``              in     1          core clock, 575 MHz target
``rst_n``            in     1          asynchronous reset, active low, release synchronized inside
``s_axis_tdata``     in     512        four tuples
``s_axis_tkeep``     in     64         16 bits per tuple
``s_axis_tlast``     in     1          closes a batch
``s_axis_tvalid``    in     1
``s_axis_tready``    out    1          from a flop
``m_axis_tdata``     out    512        two records
``m_axis_tkeep``     out    64         32 bits per record
``m_axis_tlast``     out    1          set on the end marker's beat only
``m_axis_tvalid``    out    1          from a flop
``m_axis_tready``    in     1          reaches flops only
``s_axil_req``       in     struct     AXI4-Lite request, 12-bit address, 32-bit data
``s_axil_rsp``       out    struct     AXI4-Lite response
``m_axi_req[c]``     out    struct     AXI4 manager request of channel ``c``
``m_axi_rsp[c]``     in     struct     AXI4 manager response of channel ``c``
``irq``              out    1          level interrupt
===================  =====  =========  ==================================================

Every memory, stream and register port is registered: each ``VALID`` and
``READY`` the block drives leaves a flop, and each input enters one.

Tuple input
-----------

Lane ``i`` (0 to 3) of a beat is ``TDATA[128*i +: 128]``, with the key in
bits 63:0 and the value in bits 127:64 of the lane. ``TKEEP[16*i +: 16]`` all
set marks a tuple, all clear marks an empty lane. A lane with a mixed ``TKEEP``
is dropped, counted in ``STREAM_ERRORS`` and raises the stream interrupt bit.
``TLAST`` closes a batch. Batches are counted and have no output of their own.
A beat may hold no tuple. Input is taken only in the aggregate phase. After a
finish command the rest of the open batch is taken, up to and including its
``TLAST`` beat, and ``TREADY`` then stays low. In every other state
``TREADY`` is low.

Hash
----

Every key is hashed with the 64-bit finalizer of the hash join (Artvin-HJ
interface specification, section "Hash"), bit for bit, so a key lands in the
same channel and bucket index in both blocks.

::

   h = key
   h = h ^ (h >> 33)
   h = h * 0xff51afd7ed558ccd
   h = h ^ (h >> 33)
   h = h * 0xc4ceb9fe1a85ec53
   h = h ^ (h >> 33)

The channel is ``h mod C`` and the bucket index is
``(h >> 4) mod 2^log2_buckets``.

Table
-----

A bucket is 128 bytes, 128-byte aligned, and moves as four 256-bit beats: the
header, then slots 0 to 2. The home bucket of index ``i`` in channel ``c`` is
at ``TABLE_BASE[c] + 128 * i``. The table of one channel spans
``128 * 2^log2_buckets`` bytes.

=========  ==========================================================
bits       header field (beat 0)
=========  ==========================================================
15:0       epoch
17:16      count, slots in use (0 to 3); slot ``j`` is valid when count > ``j``
18         next valid
31:19      reserved, written 0
65:32      address of the next bucket of the chain
255:66     reserved, written 0
=========  ==========================================================

A slot holds one group and is one beat:

=========  ==========================================================
bits       slot field (beats 1 to 3)
=========  ==========================================================
63:0       key
111:64     count, tuples applied to the group (48 bits)
119:112    extension of A (bits 71:64 of a SUM, else 0)
127:120    extension of B
191:128    A, bits 63:0
255:192    B, bits 63:0
=========  ==========================================================

A bucket whose epoch is not the job's epoch reads as empty, so tables are not
cleared between jobs. Software must zero a region before it reuses an epoch
value on it. Slots fill in order and are never freed, so only the last bucket
of a chain can have a free slot, and a bucket with next valid set is full. A
key is held at most once in its home chain.

Overflow buckets of channel ``c`` are taken from
``[OVF_BASE[c], OVF_LIMIT[c])`` by a bump pointer, 128 bytes at a time, in
increasing address order. The bump pointer restarts at ``OVF_BASE[c]`` at every
start. A new overflow bucket is written with the job's epoch and linked from
the last bucket of the chain that needed it. After a scan, ``BUMP[c]`` gives
the end of the buckets taken.

Aggregates
----------

Every group holds a count and two aggregate fields, A and B. The job register
sets each field's function and whether it reads the value as signed.

====  =====  ===================================================================
code  name   field after each tuple with value ``v``
====  =====  ===================================================================
0     none   0, extension 0
1     SUM    72-bit sum of ``v``, sign-extended (signed) or zero-extended (unsigned) to 72 bits, modulo 2^72
2     MIN    smallest ``v``, compared signed or unsigned, extension 0
3     MAX    largest ``v``, compared signed or unsigned, extension 0
====  =====  ===================================================================

Codes 4 to 7 are refused at start. A new group starts with count 1, SUM equal
to the extended value, and MIN and MAX equal to the value. The count is kept
modulo 2^48. The SUM's bits 63:0 sit in the field and bits 71:64 in its
extension byte. Because SUM is taken modulo 2^72 and MIN and MAX are order
free, a group's record does not depend on the order in which its updates were
applied, and the order of tuples within and across beats and batches is free.

Record stream
-------------

A record is one slot as stored in memory, 32 bytes. A beat carries up to two
records: record 0 in ``TDATA[255:0]`` with ``TKEEP[31:0]``, record 1 in
``TDATA[511:256]`` with ``TKEEP[63:32]``. A beat with one record carries it in
position 0, and position 1 has ``TKEEP`` clear and zero data. Records come in
no particular order, each group of the table exactly once per scan.

The scan ends with an end marker, alone in position 0 of its own beat, with
``TLAST`` set and position 1 as in a beat with one record. No group has count
0, and the marker is recognized by its count field of 0.

=========  ==========================================================
bits       end marker field
=========  ==========================================================
63:0       groups emitted, records of this scan taken on the stream
111:64     0
112        aborted: the scan was stopped
113        error: an error was captured in this job
114        rescan: the scan was started by a rescan command
127:115    0
191:128    ``APPLIED`` counter when the marker is formed
255:192    ``DROPPED`` counter when the marker is formed
=========  ==========================================================

After a stop in the scan phase, a beat already presented stays valid until
taken, the remaining records are discarded, and the marker follows with the
aborted bit set. This holds for a stop that comes before the scan's last
record beat is presented, also when the channels have finished and the
records wait behind a stalled stream. A stop that comes after the normal
marker has been presented leaves that marker to close the packet, and no
aborted marker follows. For a stop in between, either marker may close the
packet. Every record of a scan is followed by that scan's marker, so no
record of a stopped scan appears in the next scan's packet.

The end marker is formed only after every error reported by a channel before
it has been captured, so its error bit includes all of them. A read error in
the scan phase is captured while the scan runs and stops it as under
"Errors", so that scan ends with the aborted marker, with the error bit set,
and the state after the stop is error.

Registers
---------

AXI4-Lite, 32-bit registers at word-aligned byte addresses. Reads of an
unmapped address return 0 with OKAY, and writes to it are ignored. A write
with a partial strobe is answered OKAY and ignored. The
descriptor registers (``JOB``, ``EPOCH`` and the channel block) can be
written only in the idle and error states. A write at other times is
ignored, sets ``CONFIG_ERR`` to 6 and raises the configuration interrupt bit.

=========  =================  ======  ===============================================
address    name               access  fields
=========  =================  ======  ===============================================
0x000      ``ID``             RO      0x41564847
0x004      ``CAPABILITY``     RO      channels [7:0], entries [15:8], slots [23:16]
0x008      ``CONTROL``        WO      start [0], finish [1], rescan [2], abort [3]; reads 0
0x00C      ``STATUS``         RO      state [2:0], table valid [4], marker pending [5], finish pending [6]
0x010      ``JOB``            RW      log2_buckets [4:0], A function [10:8], A signed [11], B function [14:12], B signed [15]
0x014      ``EPOCH``          RW      epoch [15:0]
0x020      ``INT_ENABLE``     RW      bits as ``INT_STATUS``
0x024      ``INT_STATUS``     W1C     scan done [0], stop done [1], error [2], config [3], stream [4]
0x028      ``ERR_INFO``       RO      code [3:0], channel [11:8], phase [17:16], valid [31]
0x02C      ``ERR_ADDR_LO``    RO      address of the first error [31:0]
0x030      ``ERR_ADDR_HI``    RO      address [33:32]
0x034      ``ERR_COUNT``      RO      errors after the first, modulo 2^32
0x038      ``CONFIG_ERR``     RO      cause of the last refused command or write [3:0]
0x03C      ``STREAM_ERRORS``  RO      lanes dropped for a mixed ``TKEEP``, saturating
0x040      ``VERSION``        RO      major [31:16], minor [15:8], patch [7:0]; 0x00010000
0x100+8n   ``COUNTER_LO[n]``  RO      counter ``n`` [31:0]
0x104+8n   ``COUNTER_HI[n]``  RO      counter ``n`` [47:32]
0x400+32c  ``TABLE_BASE_LO``  RW      table base of channel ``c`` [31:0]
0x404+32c  ``TABLE_BASE_HI``  RW      [33:32]
0x408+32c  ``OVF_BASE_LO``    RW      overflow region base [31:0]
0x40C+32c  ``OVF_BASE_HI``    RW      [33:32]
0x410+32c  ``OVF_LIMIT_LO``   RW      overflow region limit, exclusive [31:0]
0x414+32c  ``OVF_LIMIT_HI``   RW      [33:32]
0x418+32c  ``BUMP_LO``        RO      bump pointer [31:0]
0x41C+32c  ``BUMP_HI``        RO      [33:32]
=========  =================  ======  ===============================================

Reserved bits read 0. The channel blocks of channels ``C`` and above read 0.
``ERR_INFO`` phase is 1 for aggregate and drain, 2 for scan. ``COUNTER_LO``
and ``COUNTER_HI`` are read separately, and a counter that moves between the
two reads is not held.

====  ======================  ==========================================================
n     counter                 counts
====  ======================  ==========================================================
0     ``ACCEPTED``            tuples taken on the input (``TKEEP`` all set)
1     ``APPLIED``             tuples applied to a group
2     ``DROPPED``             accepted tuples not applied (stop, error, poisoned entry, exhausted region)
3     ``UNCERTAIN``           applied tuples whose write answered with an error
4     ``CREATED``             groups created
5     ``EMITTED``             records taken on the stream, not counting the marker
6     ``BUCKET_READS``        bucket read transactions issued, both phases
7     ``BUCKET_WRITES``       bucket write transactions issued
8     ``MERGED``              tuples applied without a bucket read of their own
9     ``CHAIN_HOPS``          reads or allocations of a bucket after the home bucket, aggregate phase
10    ``OVERFLOW_TAKEN``      overflow buckets taken
11    ``BATCHES``             beats taken with ``TLAST``
12    ``BUSY_CYCLES``         cycles in the aggregate, drain, scan and stopping states
====  ======================  ==========================================================

Start clears every counter. Rescan clears ``EMITTED`` only. When a job has
drained or stopped, ``ACCEPTED = APPLIED + DROPPED``, and the counts of all
groups in the table add up to ``APPLIED``, except for buckets at addresses
captured by a memory error. ``MERGED`` is not exact: it depends on timing and
is given for performance work only, as are ``BUCKET_READS``,
``BUCKET_WRITES`` and ``CHAIN_HOPS``.

Interrupt
---------

``irq`` is high while ``INT_STATUS & INT_ENABLE`` is not zero. A bit of
``INT_STATUS`` is set by its event and cleared by writing 1 to it.

Job states and commands
-----------------------

A command is a write to ``CONTROL`` with exactly one bit set. A write of 0
is ignored. A write with several bits set, with any of bits 31:4 set, or
with a command not allowed in the current state, is refused with cause 5. A finish while a finish is pending is
taken and changes nothing. A refused command changes nothing but ``CONFIG_ERR`` and the
configuration interrupt bit.

=====  ===========  ================================================================
value  state        meaning
=====  ===========  ================================================================
0      idle         no job, or the last job's scan has ended
1      aggregate    tuples are taken and applied
2      drain        input held, engines finishing their work
3      scan         channels read the table and records are streamed
4      stopping     abort or error: traffic finishing
5      error        stopped by an error
=====  ===========  ================================================================

``start`` (idle or error): the descriptor is checked and the aggregate phase
begins with a new table (the epoch from ``EPOCH``, bump pointers at their
bases, counters and error registers cleared, table valid cleared). It is
refused with the first cause that applies, in this order:

=====  ==================================================================
cause  refused start
=====  ==================================================================
7      an end marker is pending on the stream (``STATUS`` marker pending)
1      ``log2_buckets`` outside 1 to 21
2      a table base, overflow base or overflow limit not 128-byte aligned, on any channel below ``C``
3      an overflow limit not above its base, on any channel below ``C``
4      a function code above 3
=====  ==================================================================

``finish`` (aggregate): the input is held after the open batch's ``TLAST``
(at once when no batch is open; ``STATUS`` finish pending shows the wait).
The block drains until the ingress, router, every channel and the collector
are idle and no memory transaction is outstanding, sets table valid, and the
scan starts. After the end marker has been taken the state is idle and the
scan done interrupt bit is set.

``rescan`` (idle or error): streams the last table again. The error
registers are kept, so the marker of a rescan of a table whose job captured
an error has its error bit set. As after a finish, the state is idle and the
scan done interrupt bit is set once the end marker has been taken. It is
refused with cause 7 while a marker is pending, and with cause 8 unless table
valid is set.
Table valid is set when a job's drain completes, and cleared by a start and
by any write to a descriptor register.

``abort`` (aggregate, drain or scan): the job stops. The state is stopping
until every unit is idle and every memory transaction is answered, then idle,
with the stop done bit set. Abort in idle or error is refused with cause 5.

Errors
------

An error stops the job as an abort does, and the state after the stop is
error, with the error interrupt bit set instead of stop done. An error
reported while the stop of an abort is still finishing makes it an error
stop in the same way. The first
error's code, channel, phase and address are captured in ``ERR_INFO`` and
``ERR_ADDR``, and later ones are counted in ``ERR_COUNT``.

====  ================  =========================================================
code  error             address captured and effect
====  ================  =========================================================
1     read SLVERR       the bucket; the bucket's entry is poisoned
2     read DECERR       as code 1
3     write SLVERR      the bucket; the write's tuples are counted in ``UNCERTAIN``
4     write DECERR      as code 3
5     overflow region   the overflow limit; the tuples that needed the bucket are dropped
6     chain             the bucket read after more hops than the overflow region has buckets
6     chain             a next address outside the overflow region or not a multiple of 128
====  ================  =========================================================

A poisoned entry's image is never applied or written, and its tuples are
counted as dropped. A read error in the scan phase drops that bucket's
records. An error after the first one in the same job is counted only.

The next-bucket address is checked when an entry would read the next bucket
of its chain for its hop list. An address below ``OVF_BASE[c]``, at or past
``OVF_LIMIT[c]`` or not a multiple of 128 raises the chain error, and
``ERR_ADDR`` holds it as read from the header. No read is issued to it, and
it counts in neither ``BUCKET_READS`` nor ``CHAIN_HOPS``. The hop list is
dropped and counted in ``DROPPED``, and the image is written back only if it
holds applied updates.

Stops
-----

On abort or error the input is held. The aggregation engines write back
every image holding applied updates and drop every tuple not yet applied,
including those still in the router, counting them. The scan engines issue nothing new and discard
what lands. Record queues are flushed, while a beat already presented stays
valid until taken. A stop in the scan phase then sends the aborted end marker.
The stop completes without waiting for the stream, and start and rescan are
refused until the marker has been taken. After a stop the table is consistent:
every group is in one slot of its home chain, and the counts add up as given
under "Registers". A stop can leave the last bucket of a chain empty, when the
bucket was linked for tuples that the stop then dropped. Such a bucket carries
the job's epoch and count 0, and it is counted in ``OVERFLOW_TAKEN``.

Memory ports
------------

Every transaction moves one bucket or part of one: ``ARLEN`` 3 for reads,
32-byte beats (``SIZE`` 5), ``INCR``, ``CACHE`` 0 and ``PROT`` 0. The ID is the
channel's entry number, 0 to ``entries - 1``. A channel has at most ``entries`` reads
and ``2 * entries`` writes outstanding, at most two writes for one ID. Responses may come in any order
across IDs and read beats of different IDs may interleave. A write covers the
span from the first to the last changed beat of a bucket: ``AWADDR`` is the
bucket address plus 32 times the first beat, ``AWLEN`` the span less one, and
``WSTRB`` is all set on changed beats and clear on unchanged beats inside the
span. An update of an existing group changes its slot beat only. A new group
changes the header and its slot. Two writes to one bucket carry the same ID,
so they complete in order. A channel reads a bucket only after every write it
issued to that bucket has its B response. A channel addresses only its own
table and overflow region, as long as every bucket with the job's epoch in
them was written by the block in this job (software zeroes a region before it
reuses an epoch on it). A chain is followed only to a next-bucket address
that is a multiple of 128, at least ``OVF_BASE[c]`` and below
``OVF_LIMIT[c]``, so even a corrupt chain leads no read out of the region
(see "Errors"). A memory transaction is outstanding from the first
cycle its ``VALID`` is raised until its response is taken. A drain or stop
completes only when no ``VALID`` is raised and nothing is outstanding.

No path runs from the record stream to memory issue. A stalled record stream
stops the scan's reads once the channel's entries are in use, and ``RREADY``
stays high.

Meeting requests
----------------

- Tuples of one key, in one beat, in one batch or across batches, are applied
  in any order. The record is the same for every order.
- Tuples of different keys with one home bucket are applied in any order, and
  the slot order of their groups within the chain is free.
- Two groups never share a slot, and a key never appears twice in its chain,
  whatever the timing of reads, writes and hops.
- A command written in the cycle a phase ends is decided on the state after
  that cycle's change.
- A register read and a counter increment in one cycle return the value before
  the increment.

Reset
-----

The block has one reset domain. While ``rst_n`` is low, and until the
synchronized release, no port accepts a transfer or raises ``VALID``: the
stream ``TREADY``, the register port's ready signals and the memory ports'
``RREADY`` and ``BREADY`` are low. Every register and counter returns to its
reset value (zero, except ``ID``, ``CAPABILITY`` and ``VERSION``), the state
is idle and table valid is clear. Memory is not touched. The register port
takes a transfer in the first cycle after the synchronized release. The
synchronizer has two stages, so that is at the latest the fourth cycle after
``rst_n`` rises.
Transactions outstanding at the reset are abandoned, so the memory model must
be reset with the block.

Throughput
----------

With memory latency of 100 to 200 cycles per transaction, always-ready memory
channels, an always-valid source, an always-ready sink, ``log2_buckets`` 14
and batches of 4,096 tuples, the default build is designed for:

- 2^18 distinct uniform keys each 4 times: at least 2.0 tuples per cycle, from
  the first beat taken to the end of the drain
- Zipf 1.0 keys over 2^18 distinct keys: at least 1.5 tuples per cycle
- every tuple one key: at least 0.9 tuples per cycle
- scan of the first table: at least 1.8 records per cycle, from the scan's
  start to the end marker
