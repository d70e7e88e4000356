Artvin-HJ radix partitioner interface specification
===================================================

The radix partitioner ``avh_radix_partition`` splits a stream of 16-byte
tuples into up to 1,024 partitions by bits of a seeded hash of the key and
writes every partition to memory as a chain of 16 KiB pages. A relation
larger than the HBM stack can then be taken in pieces, because each partition
pair can be joined, or each partition grouped, inside the stack. It is the
second companion block
of the Artvin-HJ hash join and is used without it.

Pages are taken from a pool in the HBM pseudo-channels while it lasts, and
then from a spill pool in host memory. An HBM page is striped over all the
HBM ports, so the lines of one partition spread evenly over them, however hot
the partition is. When software finishes a job, the block drains, writes the
tuples still held in its lanes, closes every partition and writes a directory
to host memory with each partition's first and last page, page count and
tuple count. The block only writes memory and has no output stream.

This document is what a testbench or a driver may rely on. Everything not
stated here is implementation detail and may change.

Shared pieces
-------------

We build the block from the pieces of the join where they fit, and copy none
of them:

- the hash mix ``avh_hash_mix``, one per lane, fed with the key XORed with the
  job's seed
- the tuple input stage ``avh_stream_stage`` with its ``TKEEP`` check
- the common library: ``avh_fifo``, ``avh_skid``, the register slices
  (``avh_reg_slice``, ``avh_axi_slice``, ``avh_lite_slice``), ``avh_rr_arb``,
  the RAM wrappers ``avh_ram_1p`` and ``avh_ram_1r1w``, ``avh_reset_sync``,
  the AXI4-Lite write port ``avh_lite_write``, ``avh_split_counters`` and the
  stream error count ``avh_stream_count``
- the error capture ``avh_err_capture`` and the register conventions of the
  join: the word map, counter words, first-error registers and a
  write-one-to-clear interrupt status

The package ``avh_rp_pkg`` imports ``avh_pkg`` and takes from it the widths,
the tuple slot, the HBM and AXI4-Lite bus structs and the error codes. Only
the host port has bus structs of its own.

Configuration
-------------

The block is built from one configuration, ``avh_rp_pkg::avh_rp_cfg_t``. The
default build ships. The formal configuration exists only for the proofs.

====================  ========  ========  ===========================================================
field                 default   formal    meaning
====================  ========  ========  ===========================================================
``hbm_ports``         16        2         HBM write ports, 2 to 16, a power of two
``lanes``             4         2         tuple lanes, with lanes 2 and 3 of a beat ignored at 2
``max_bits``          10        2         build limit of ``BITS``, 0 to 10
``hbm_outstanding``   32        4         writes outstanding per HBM port, at most
``host_outstanding``  512       4         writes outstanding on the host port, at most
``lane_depth``        10        4         entries of each lane's input queue
``line_depth``        4         2         lines in each lane's line queue
``port_depth``        4         2         lines in each write port's queue
====================  ========  ========  ===========================================================

We write ``P`` for ``hbm_ports``, ``c`` for an HBM port number and ``S`` for
the page segment, ``16 KiB / P`` bytes (1 KiB in the default build).

Ports
-----

There is one clock and one reset, and all ports are synchronous to ``clk``.
The top takes the configuration as ``Cfg`` and the request and response
structs of its memory and register ports as type parameters: ``axi_req_t``
and ``axi_rsp_t`` for the HBM ports, ``host_req_t`` and ``host_rsp_t`` for
the host port, ``lite_req_t`` and ``lite_rsp_t`` for the register port. Their
defaults are the structs of ``avh_pkg`` (``avh_axi_req_t``,
``avh_lite_req_t`` and their responses) and, for the host port,
``avh_rp_host_req_t`` and ``avh_rp_host_rsp_t`` of ``avh_rp_pkg``. Field
names follow the AXI signal names (``aw.addr`` is AWADDR, ``b_ready`` is
BREADY).

======================  =====  =========  ==========================================================
port                    dir    width      description
======================  =====  =========  ==========================================================
``clk``                 in     1          core clock, 575 MHz target
``rst_n``               in     1          asynchronous reset, active low, release synchronized inside
``s_axis_tdata``        in     512        four tuples
``s_axis_tkeep``        in     64         16 bits per tuple
``s_axis_tlast``        in     1          closes a batch
``s_axis_tvalid``       in     1
``s_axis_tready``       out    1
``m_axi_req[c]``        out    struct     HBM write manager ``c``, 256-bit data, 34-bit address, 6-bit ID
``m_axi_rsp[c]``        in     struct     response of HBM port ``c``
``m_axi_host_req``      out    struct     host write manager, 512-bit data, 64-bit address, 6-bit ID
``m_axi_host_rsp``      in     struct     response of the host port
``s_axil_req``          in     struct     AXI4-Lite request, 12-bit address, 32-bit data
``s_axil_rsp``          out    struct     AXI4-Lite response
``irq``                 out    1          level interrupt, active high
======================  =====  =========  ==========================================================

Every port except ``clk`` and ``rst_n`` starts or ends at a flop inside the
block. Each ``VALID`` and ``READY`` the block drives leaves a flop, and each
input enters one. Each of the five channels of every AXI4 and AXI4-Lite port
passes a two-entry register, which adds one cycle per channel.

Tuple input
-----------

Lane ``i`` (0 to 3) of a beat is ``TDATA[128*i +: 128]``, with the key in
bits 63:0 and the payload in bits 127:64 of the lane. ``TKEEP[16*i +: 16]``
all set marks a tuple and all clear an empty lane. A lane with a mixed
``TKEEP`` is dropped, counted in ``STREAM_ERRORS``, and sets the stream bit of
``INT_STATUS``. It is not an accepted tuple and never takes the first-error
capture. The other lanes of its beat are taken as usual.

``TLAST`` closes a batch. A beat may hold no tuple. A beat with no tuple and
``TLAST`` clear has no effect. A batch is partly accepted when a beat with a
tuple has been taken since the last ``TLAST`` beat of the job, or since the
start. Batches are counted in ``BATCHES`` and otherwise matter only to a
finish.

Input is taken in the partition state and, after a finish, up to the end of
the partly accepted batch (see `Finish and flush`_). ``TREADY`` is low in every
other state and while the lanes are full. ``TREADY`` leaves a flop and is
decided a cycle ahead, so the rest of a batch after a finish may be taken at
a lower rate than one beat per cycle.

Partition function
------------------

Every key is hashed with the 64-bit finalizer of the hash join (Artvin-HJ
interface specification, section "Hash"), bit for bit, after it has been
XORed with the job's 64-bit seed. The partition of a tuple is

::

   h = mix(key ^ SEED)
   p = (h >> SHIFT) mod 2^BITS

with ``BITS`` from 0 to ``max_bits`` and ``SHIFT + BITS <= 64``. With
``BITS = 0`` every tuple is in partition 0. With ``SEED = 0`` the partition
bits are the hash bits the join uses for its channel and bucket, so a job
whose partitions are joined later should use a nonzero seed. A second pass
over one partition uses another seed or shift.

========================  ========================  ========================  ======  ======  ======
key                       ``SEED``                  ``h``                     p (a)   p (b)   p (c)
========================  ========================  ========================  ======  ======  ======
``0x0000000000000001``    ``0x0000000000000000``    ``0xb456bcfc34c2cb2c``    812     721     12
``0x000000000000002a``    ``0x0000000000000000``    ``0x810879608e4259cc``    460     516     4
``0x0000000000000000``    ``0x9e3779b97f4a7c15``    ``0x9ca066f1a4ab2eea``    746     626     10
``0x0000000000000001``    ``0x9e3779b97f4a7c15``    ``0x25b775faeca8f520``    288     150     10
``0x000000000000002a``    ``0x9e3779b97f4a7c15``    ``0x2d1c8760f8047fc7``    967     180     0
``0x0123456789abcdef``    ``0x9e3779b97f4a7c15``    ``0x0a3f19cbbc4eb73d``    829     40      4
``0xffffffffffffffff``    ``0x0000000000000001``    ``0x3a8593886c55a02b``    43      234     5
========================  ========================  ========================  ======  ======  ======

Column (a) is ``BITS = 10, SHIFT = 0``, (b) ``BITS = 10, SHIFT = 54`` and
(c) ``BITS = 4, SHIFT = 20``.

Memory layout
-------------

Lines
~~~~~

The block writes 64-byte lines, 64-byte aligned, each in one write
transaction. Bit ``n`` of a line is bit ``n mod 256`` of beat ``n / 256`` on
an HBM port, and bit ``n`` of the single beat on the host port. A data line
holds four tuples, tuple slot ``j`` (0 to 3) in bits ``128*j +: 128`` with
the key in its low 64 bits, as in a lane of the input.

Pages
~~~~~

A page is 16 KiB, 256 lines. Line 0 is the page header and lines 1 to 255
hold up to 1,020 tuples. The data lines of a page are filled from line 1
upward, every page of a partition except its last holds 1,020 tuples, and
only the last data line of a partition can hold fewer than four tuples. A
page holding ``t`` tuples has its data in lines 1 to ``ceil(t / 4)``, the
last of them with ``t - 4 * (ceil(t / 4) - 1)`` tuples in slots 0 upward and
zero in the slots above. Lines after it are never written. Order of tuples
within a partition is not kept.

Page references
~~~~~~~~~~~~~~~

A page reference is 32 bits. Bit 31 is set for a host page and clear for an
HBM page, and bits 30:0 hold the page number within its pool. HBM page 5 is
``0x00000005`` and host page 5 is ``0x80000005``.

HBM pool
~~~~~~~~

The HBM pool holds pages 0 to ``HBM_PAGES - 1``. Line ``k`` (0 to 255) of HBM
page ``n`` is written to port ``(n + k) mod P`` at

::

   POOL_BASE[(n + k) mod P] + S * n + 64 * floor(k / P)

so port ``c`` holds an ``S``-byte segment of every page, from
``POOL_BASE[c] + S * n``, and the headers of consecutive pages rotate over the
ports. The pool of port ``c`` spans ``[POOL_BASE[c], POOL_BASE[c] + S *
HBM_PAGES)``.

============  ============  ======  ================================
page ``n``    line ``k``    port    offset from ``POOL_BASE`` of the port
============  ============  ======  ================================
0             0             0       0x000
0             17            1       0x040
3             0             3       0xC00
3             20            7       0xC40
5             255           4       0x17C0
1000          100           12      0xFA180
============  ============  ======  ================================

The table is for ``P = 16``. In the formal configuration (``P = 2``,
``S = 8 KiB``) line 5 of page 1 is on port 0 at offset 0x2080.

Host pool
~~~~~~~~~

The host pool holds pages 0 to ``HOST_PAGES - 1``. Host page ``n`` is at
``HOST_BASE + 16 KiB * n`` and its line ``k`` at offset ``64 * k``, so line 3
of host page 2 is at ``HOST_BASE + 0x80C0``. Every host page goes to the host
port.

Page header
~~~~~~~~~~~

The header is written once, when its page is complete. That is when its
partition takes the next page, or when the partition is closed at the end of
the job.

=========  ==================================================================
bits       header field
=========  ==================================================================
31:0       ``next``, reference of the next page of the chain, 0 if there is none
32         ``next_valid``, set on every page of a chain but the last
63:33      0
79:64      ``partition``, the partition number ``p``
95:80      ``tuples``, tuples in this page, 1 to 1,020
127:96     ``position``, the position of the page in its chain, from 0
143:128    ``tag``, the job tag (``TAG``)
511:144    0
=========  ==================================================================

Directory
~~~~~~~~~

The directory has one 32-byte entry per partition, entry ``p`` at
``DIR_ADDR + 32 * p`` in host memory. It is written as 64-byte lines of two
entries, entry ``2*j`` in bits 255:0 and entry ``2*j + 1`` in bits 511:256 of
the line at ``DIR_ADDR + 64 * j``, with ``WSTRB`` all set. With a single
partition (``BITS = 0``) the one line carries entry 0 with ``WSTRB[31:0]`` set,
``WSTRB[63:32]`` clear and zero data in its upper half. The directory spans
``D = 64 * ceil(2^BITS / 2)`` bytes, 64 at ``BITS = 0`` and 32 KiB at
``BITS = 10``.

=========  ==================================================================
bits       directory entry field
=========  ==================================================================
31:0       ``first``, reference of the first page of the chain
63:32      ``last``, reference of the last page of the chain
95:64      ``pages``, pages in the chain
96         ``empty``, the partition has no tuple
127:97     0
175:128    ``tuples``, tuples in the partition
191:176    0
207:192    ``partition``, the partition number ``p``
223:208    ``tag``, the job tag
255:224    0
=========  ==================================================================

An empty entry has ``empty`` set, its partition and tag, and every other
field 0.

Pool order and chains
~~~~~~~~~~~~~~~~~~~~~

Pages are taken from the HBM pool in increasing page number, then from the
host pool in increasing page number. A partition takes a page only for a line
that does not fit in its current page, so no partition ends on an empty page
and a partition of ``n`` tuples takes exactly ``ceil(n / 1020)`` pages. Along
a chain the page numbers increase and HBM pages come before host pages. Which
partition gets which page depends on timing.

A job therefore runs out of pages exactly when the sum of
``ceil(n_p / 1020)`` over its partitions exceeds ``HBM_PAGES + HOST_PAGES``,
where ``n_p`` is the number of accepted tuples of partition ``p``. Filling the
last page of both pools to 1,020 tuples is not an error.

Memory ports
------------

Every transaction is a write of one line. On an HBM port it is a burst of two
32-byte beats (``AWLEN`` 1, ``AWSIZE`` 5) and on the host port a single
64-byte beat (``AWLEN`` 0, ``AWSIZE`` 6). Both use ``INCR``, ``AWCACHE`` 0,
``AWPROT`` 0 and ID 0, and ``WSTRB`` is all set except on the single-entry
directory line. Write data follows address order and may be presented before
``AWREADY``. Because every port uses one ID, its responses come back in
order.

A write is outstanding from the first cycle its ``AWVALID`` or ``WVALID`` is
raised until its B response is taken. An HBM port has at most
``hbm_outstanding`` writes outstanding and the host port at most
``host_outstanding``. ``BREADY`` is high in every cycle outside reset. The
read channels are unused, with ``ARVALID`` and ``RREADY`` low and the AR
fields zero.

The block writes only inside the HBM pool of each port, the host pool and the
directory, only pages it has taken, and never one line twice in a job.
Software reads the pages and the directory after the done interrupt, when
every write has its response.

Registers
---------

AXI4-Lite, 32-bit registers at word-aligned byte addresses. A write takes
effect only with ``WSTRB`` all set, and every access is answered OKAY. Reads of
an unmapped address and of reserved bits return 0, and writes to them are
ignored. The C header ``sw/avh_rp_regs.h`` gives the same map.

==============  ====================  ======  ==========================================================
address         name                  access  fields
==============  ====================  ======  ==========================================================
0x000           ``ID``                RO      0x41564850
0x004           ``CAPABILITY``        RO      HBM ports [7:0], max bits [15:8], lanes [23:16]
0x008           ``CONTROL``           WO      start [0], finish [1], abort [2], reads 0
0x00C           ``STATUS``            RO      state [2:0], finish pending [4], sweep [5]
0x010           ``JOB``               RW      ``BITS`` [3:0], ``SHIFT`` [14:8]
0x014           ``TAG``               RW      job tag [15:0]
0x018           ``SEED_LO``           RW      seed [31:0]
0x01C           ``SEED_HI``           RW      seed [63:32]
0x020           ``INT_ENABLE``        RW      bits as ``INT_STATUS``
0x024           ``INT_STATUS``        W1C     done [0], stop done [1], error [2], config [3], stream [4]
0x028           ``ERR_INFO``          RO      code [3:0], port [12:8], phase [17:16], valid [31]
0x02C           ``ERR_ADDR_LO``       RO      address of the first error [31:0]
0x030           ``ERR_ADDR_HI``       RO      address [63:32]
0x034           ``ERR_COUNT``         RO      errors after the first, modulo 2^32
0x038           ``CONFIG_ERR``        RO      cause of the last refused command or write [3:0]
0x03C           ``STREAM_ERRORS``     RO      lanes dropped for a mixed ``TKEEP``, saturating
0x040           ``VERSION``           RO      major [31:16], minor [15:8], patch [7:0], 0x00000100
0x050           ``HBM_PAGES``         RW      pages in the HBM pool [31:0]
0x054           ``HOST_PAGES``        RW      pages in the host pool [31:0]
0x058           ``HOST_BASE_LO``      RW      host pool base [31:0]
0x05C           ``HOST_BASE_HI``      RW      host pool base [63:32]
0x060           ``DIR_ADDR_LO``       RW      directory address [31:0]
0x064           ``DIR_ADDR_HI``       RW      directory address [63:32]
0x100 + 8*i     ``COUNTER_LO[i]``     RO      counter ``i`` [31:0], the read latching [47:32]
0x104 + 8*i     ``COUNTER_HI[i]``     RO      counter ``i`` [47:32] latched by the last read of ``COUNTER_LO[i]``
0x400 + 8*c     ``POOL_BASE_LO[c]``   RW      HBM pool base of port ``c`` [31:0]
0x404 + 8*c     ``POOL_BASE_HI[c]``   RW      [33:32] in [1:0]
==============  ====================  ======  ==========================================================

Every register resets to 0 except ``ID``, ``CAPABILITY`` and ``VERSION``.
``CAPABILITY`` reads 0x00040A10 in the default build. ``VERSION`` 0.1.0
marks a block not yet released. The ``POOL_BASE`` words of ports ``P`` and
above read 0 and ignore writes. Descriptor fields hold every bit written,
misaligned bits included, and the start checks them. The finish pending
and sweep bits of ``STATUS`` are clear outside the flush state.

``JOB``, ``TAG``, ``SEED``, ``HBM_PAGES``, ``HOST_PAGES``, ``HOST_BASE``,
``DIR_ADDR`` and ``POOL_BASE`` form the job descriptor. They can be written
only in the idle, done and error states. A write in any other state is
ignored, sets ``CONFIG_ERR`` to 6 and sets the config bit of ``INT_STATUS``.
The descriptor is read at the start and used for the whole job.
``INT_ENABLE`` and ``INT_STATUS`` can be written in every state.

Counters
~~~~~~~~

Every counter is 48 bits and is cleared by reset and by an accepted start.

====  =====================  =====================================================================
i     counter                counts
====  =====================  =====================================================================
0     ``ACCEPTED``           tuples taken on the input (``TKEEP`` group all set)
1     ``WRITTEN``            tuples in data lines whose write was answered OKAY
2     ``DROPPED``            accepted tuples not written, because a stop discarded them, their line was answered with an error, or their line found both pools spent
3     ``HBM_LINES``          data lines answered OKAY on the HBM ports
4     ``HOST_LINES``         data lines answered OKAY on the host port
5     ``HBM_PAGES_TAKEN``    pages taken from the HBM pool
6     ``HOST_PAGES_TAKEN``   pages taken from the host pool
7     ``HEADERS``            page headers answered OKAY, both pools
8     ``DIR_LINES``          directory lines answered OKAY
9     ``BATCHES``            beats taken with ``TLAST``, empty batches included
10    ``HELD_CYCLES``        cycles with ``TVALID`` high and ``TREADY`` low while input is open (partition state, or finish pending)
11    ``BUSY_CYCLES``        cycles in the partition, flush and stopping states
12    ``FLUSH_CYCLES``       cycles in the flush state with ``STATUS`` sweep set
====  =====================  =====================================================================

In the idle, done and error states after a job,
``ACCEPTED = WRITTEN + DROPPED``. A tuple counts as written when its line's
write is answered OKAY, and as dropped when its line was discarded, failed or
never formed. Every counter is final when ``STATUS`` shows the state after
the job, so a read issued after that returns the final value. While a job
runs, a counter read may lag its events by a few cycles. A register read and
a counter increment in one cycle return the value before the increment. The
three cycle counters depend on timing and are given for performance work, so
tests check them only against bounds.

Interrupt
---------

``irq`` is high while ``INT_STATUS & INT_ENABLE`` is not zero, one cycle
after the bits that make it so. A bit of ``INT_STATUS`` is set by its event
and cleared by writing 1 to it. Reset clears it, and a start does not.

=====  ============  ===========================================================
bit    name          set by
=====  ============  ===========================================================
0      done          the state becoming done
1      stop done     a stop completing, after an abort or an error
2      error         the first error of a job, when it is captured
3      config        a refused command or descriptor write
4      stream        a lane dropped for a mixed ``TKEEP``
=====  ============  ===========================================================

Job states and commands
-----------------------

=====  ============  ==================================================================
value  state         meaning
=====  ============  ==================================================================
0      idle          after reset and after the stop of an abort
1      partition     tuples are taken and written to their partitions
2      flush         after a finish, the end of the batch, the drain, the sweep and the directory
3      done          the job completed and its pages and directory are in memory
4      stopping      after an abort or an error, writes already presented completing
5      error         stopped by an error
=====  ============  ==================================================================

A command is a write to ``CONTROL`` with exactly one bit set. A write of 0 is
ignored. A write with several bits set, with any of bits 31:3 set, or with a
command not valid in the current state, is refused with cause 5. A refused
command changes nothing but ``CONFIG_ERR`` and the config bit of
``INT_STATUS``. The write response of a command is sent after the command
has taken effect, within 16 cycles of the write, so a ``STATUS`` read issued
after it sees the new state or a later one.

=========  ======================  =========================================================
command    valid in                effect
=========  ======================  =========================================================
start      idle, done, error       check the descriptor, then start a job in the partition state
finish     partition, flush        end the job (see `Finish and flush`_), no change in flush
abort      partition, flush,       stop (see `Stops`_), no change in stopping
           stopping
=========  ======================  =========================================================

Start
~~~~~

A start checks the descriptor. The 64-bit checks take a few cycles, and the
start is answered after them. A refused start leaves the state unchanged and
reports the lowest-numbered cause that applies. An accepted start clears the
counters and the first-error registers (``ERR_INFO``, ``ERR_ADDR``,
``ERR_COUNT``), empties every partition, restarts both pools at page 0 and
enters the partition state. ``CONFIG_ERR``, ``STREAM_ERRORS`` and
``INT_STATUS`` are kept.

=====  =====================================================================================
cause  refused command or write
=====  =====================================================================================
1      ``BITS`` above ``max_bits``
2      ``POOL_BASE[c]`` of a port below ``P`` not a multiple of ``S``, ``HOST_BASE`` not a multiple of 16 KiB, or ``DIR_ADDR`` not a multiple of 64
3      both pools empty, with ``HBM_PAGES`` and ``HOST_PAGES`` both 0
4      ``SHIFT + BITS > 64``
5      a command not valid in the current state, or a malformed ``CONTROL`` write
6      a descriptor write outside the idle, done and error states
7      a pool or the directory past the end of its address space, that is ``POOL_BASE[c] + S * HBM_PAGES > 2^34`` for a port below ``P``, ``HOST_PAGES > 2^31``, ``HOST_BASE + 16 KiB * HOST_PAGES > 2^64``, or ``DIR_ADDR + D > 2^64``
8      the directory overlapping the host pool, that is ``HOST_PAGES > 0``, ``DIR_ADDR < HOST_BASE + 16 KiB * HOST_PAGES`` and ``HOST_BASE < DIR_ADDR + D``
=====  =====================================================================================

The sums and compares of causes 7 and 8 are exact, without wrapping at
2^64. Bases are checked for alignment also when their pool is empty. The
reset descriptor is refused with cause 3.

Finish and flush
~~~~~~~~~~~~~~~~

A finish in the partition state moves to the flush state. If a batch is
partly accepted, the input keeps taking beats up to and including the one
with ``TLAST`` while ``STATUS`` finish pending is set. Otherwise it is held at
once. The block then drains until every accepted tuple is held in a lane or
has been placed in a page. Once the drain has ended, ``STATUS`` sweep is set
and the block writes, for each partition in turn, the tuples still held in
the lanes as full lines and at most one partial last line. It then closes the
partition, writes the header of its last page (``next_valid`` clear) and puts
its directory entry in the directory. A partition with no tuples gets an empty
entry, so a finish with no tuples still writes the whole directory.

The state becomes done when every partition has been closed, every
directory line has been written and every write of the job has its response,
at most 32 cycles after the last response is taken at a port. The done bit of
``INT_STATUS`` is set in the same cycle.

Errors
------

An error stops the job as an abort does, and the state after the stop is
error. An error reported while the stop of an abort is still running makes it
an error stop in the same way. The first error of a job is captured in
``ERR_INFO`` and ``ERR_ADDR`` and sets the error bit of ``INT_STATUS``. Later
errors until the stop completes are counted in ``ERR_COUNT``, one for each
failing write response. The pool error is reported once per job.

====  ===============  =======  =============================================================
code  error            port     address captured
====  ===============  =======  =============================================================
3     write SLVERR     0 to 16  address of the failing line (``AWADDR``)
4     write DECERR     0 to 16  as code 3
5     pools spent      16       the end of the host pool, ``HOST_BASE + 16 KiB * HOST_PAGES``
====  ===============  =======  =============================================================

Ports 0 to 15 are the HBM ports and port 16 is the host port. An HBM
address is captured in bits 33:0 with the bits above it zero. The codes keep
the numbering of the join, so codes 1, 2 and 6 do not occur. The phase
field gives the state in which the error was reported: 1 partition,
2 flush, 3 stopping. Of errors reported in one cycle the lowest port is
captured, and a write error of the host port goes ahead of the pool error.

The tuples of a data line whose write failed are counted as dropped. A failed
header or directory line carries no tuple. The pool error is reported for the
first line that needs a page when both pools are spent. That line's tuples,
and those of every later line that finds no page, are dropped.

A mixed ``TKEEP`` is not an error of this kind (see `Tuple input`_).

Stops
-----

Abort and every error stop the job the same way. The input is held from the
abort's write response, or within a few cycles of the error. The lanes and
the queues inside are cleared, and writes not yet presented on a port are
dropped. Writes already presented, with ``AWVALID`` or ``WVALID`` raised,
complete. Every tuple not written is counted in ``DROPPED``, exactly once,
also when the stop comes in the middle of the flush. No new directory line is
presented after a stop has begun.

The stop completes when no write is outstanding and no ``VALID`` is raised on
any port, at most 32 cycles after the last response is taken. The state then
becomes idle after an abort and error after an error, and the stop done bit
of ``INT_STATUS`` is set. The pages and directory of a stopped job are not
valid, although the rules on where the block writes still hold.

Input stays held after a stop and in the done state. A beat left on the port
is taken by the next job, so software quiets its source before the next
start.

Results of a job
----------------

When a job reaches done, with ``n_p`` the accepted tuples of partition ``p``:

- ``WRITTEN = ACCEPTED`` and ``DROPPED = 0``
- the directory entry of ``p`` is empty when ``n_p = 0``, and otherwise gives
  ``tuples = n_p``, ``pages = ceil(n_p / 1020)`` and the first and last page
  of a chain that starts at ``first`` and follows ``next``
- along the chain of ``p`` every header has ``partition = p``, the job's tag,
  ``position`` 0, 1, 2 and so on, ``next_valid`` set on every page but the
  last, ``tuples`` 1,020 on every page but the last and the rest of ``n_p`` on
  the last
- the tuples in the chains of ``p`` are the multiset of accepted tuples of
  ``p``
- the pages of all chains are HBM pages 0 to ``HBM_PAGES_TAKEN - 1`` and host
  pages 0 to ``HOST_PAGES_TAKEN - 1``, each in exactly one chain, and
  ``HOST_PAGES_TAKEN`` is 0 unless ``HBM_PAGES_TAKEN = HBM_PAGES``
- ``HEADERS = HBM_PAGES_TAKEN + HOST_PAGES_TAKEN``, the sum of
  ``ceil(n_p / 1020)``
- ``HBM_LINES + HOST_LINES`` is the sum of ``ceil(n_p / 4)``
- ``DIR_LINES = D / 64``

Meeting requests
----------------

- Tuples of one partition, from one beat, from several lanes or from
  several beats and batches, are placed in any order, in any line and slot
  of the partition's chain. Only the multiset of each partition is specified.
- Partitions that need a page at about the same time get pages in any order.
  Pages still leave each pool in increasing page number.
- A data line, a header and a directory line bound for one port in one cycle
  are all written, in any order on the port. Writes of different ports
  complete in any order. Since no line is written twice in a job, memory
  after done does not depend on the order of writes.
- A command written in the cycle a state ends is decided on the state after
  that cycle's change.
- An abort and an error in one cycle make an error stop, and the error is
  captured.

Reset
-----

The block has one reset domain. While ``rst_n`` is low, and until its release
has passed the internal synchronizer, no port accepts a transfer or raises
``VALID``, and ``TREADY``, the register port's ready signals and ``BREADY``
are low. Every register and counter returns to its reset value, the state is
idle, and the lanes and partitions are empty. Memory is not touched, and RAM
contents inside the block are never read before being written in a job. The
synchronizer has two stages, and the register port takes a transfer in the
first cycle after the synchronized release, so at the latest in the fourth
cycle after ``rst_n`` rises. Writes outstanding at the reset are abandoned,
so the memory models must be reset with the block.

Throughput
----------

With HBM latency drawn from 100 to 200 cycles and host latency from 200 to
400 cycles per transaction, always-ready memory, an always-valid source,
batches of 4,096 tuples, 2^20 tuples and ``BITS = 10``, the default build is
designed for:

- uniform keys, pools sized so that nothing spills: at least 3.5 tuples per
  cycle
- Zipf 1.0 keys over 2^18 distinct keys: at least 3.5 tuples per cycle
- every tuple one key: at least 3.5 tuples per cycle
- uniform keys with the HBM pool holding a quarter of the pages: at least 3.5
  tuples per cycle
- the flush after the uniform run: at most 5,000 cycles

Tuple rates are measured from the first beat taken to the end of the drain,
the first cycle counted in ``FLUSH_CYCLES``. The flush is measured by
``FLUSH_CYCLES`` itself, from the end of the drain to done.
