Interface
=========

This page is what an integrator and a verification engineer see of
``sx_top``: its ports, the register map of each client, the records written to
system memory and the behaviour at resets. Engine arithmetic is defined in
:doc:`engine` and the time base in :doc:`ingest`.

Ports
-----

Every port except the front-end group belongs to the core clock ``clk_i``.

================  =====  =========  ===================================================
port              dir    width      description
================  =====  =========  ===================================================
clk_i             in     1          core clock, 572.88 MHz (14 cycles per sample)
rst_ni            in     1          core reset, active low, asynchronous assert
fe_clk_i          in     1          front-end clock, 40.92 MHz
fe_rst_ni         in     1          front-end reset, active low, asynchronous assert
fe_valid_i        in     1          a sample is presented in this ``fe_clk_i`` cycle
fe_i_i            in     4          in-phase sample, two's complement
fe_q_i            in     4          quadrature sample, two's complement
fe_accept_o       out    1          samples are being accepted (``fe_clk_i`` domain)
s0_* , s1_*       --     --         AXI4-Lite subordinate of client 0 and client 1
m_*               --     --         AXI4 write-only manager, 64-bit data
irq_o             out    2          level interrupt of client 0 (bit 0) and client 1
================  =====  =========  ===================================================

Each AXI4-Lite subordinate ``sN_`` has a 20-bit address and 32-bit data:
``awvalid``, ``awready``, ``awaddr[19:0]``, ``awprot[2:0]``, ``wvalid``,
``wready``, ``wdata[31:0]``, ``wstrb[3:0]``, ``bvalid``, ``bready``,
``bresp[1:0]``, ``arvalid``, ``arready``, ``araddr[19:0]``, ``arprot[2:0]``,
``rvalid``, ``rready``, ``rdata[31:0]`` and ``rresp[1:0]``. Every register is
32 bits wide and word aligned. A write with ``wstrb`` other than ``4'hF`` gets
SLVERR and changes nothing. ``awprot`` and ``arprot`` are ignored.

The manager ``m_`` has ``awid[0:0]``, ``awaddr[31:0]``, ``awlen[7:0]``,
``awsize[2:0]``, ``awburst[1:0]``, ``awlock``, ``awcache[3:0]``,
``awprot[2:0]``, ``awqos[3:0]``, ``awvalid``, ``awready``, ``wdata[63:0]``,
``wstrb[7:0]``, ``wlast``, ``wvalid``, ``wready``, ``bid[0:0]``,
``bresp[1:0]``, ``bvalid`` and ``bready``. It writes only. Every burst is one
64-byte record: INCR, eight beats of eight bytes, ``awsize = 3``, all strobes
set, aligned to 64 bytes, with ``awid`` set to the client. ``awcache`` is
``4'b0011``, ``awprot`` is ``3'b000`` and ``awlock`` and ``awqos`` are zero.
The manager keeps up to ``C`` bursts outstanding per client, where ``C`` is
the package parameter ``MaxOutstanding`` of ``sx_port_pkg`` (40 by default),
and never issues a write beat before the address of its burst has been
accepted. Write data follows the order of the addresses on the shared W
channel. The interconnect must therefore accept both clients' ``C`` writes
outstanding with their data, and must not hold the W channel back for one
client's target while the other client's burst waits behind it. A manager
cannot withdraw an address once it is presented, so an interconnect that
accepts fewer writes stalls the other client too. Each client's ring must sit
in one target, because an interconnect keeps the responses of one ID in order
by holding a write to a second target until the first has answered, and that
would hold the address channel for both clients.

Resets
------

The core reset ``rst_ni`` is also the ARESETn of the three bus interfaces.
AXI resets both ends of an interface together, so the integrator must reset
the interconnect ports that face ``s0_``, ``s1_`` and ``m_`` with it. A burst
in flight when the core reset is asserted is abandoned, and the interconnect
must not expect its remaining beats or its response.

==================  ===============================================================
reset               effect
==================  ===============================================================
core alone          Clears every channel, scheduler, port and ring state and the
                    sample counter. The ingest's front-end side is held in reset
                    through a synchronized copy, so ``fe_accept_o`` is low and
                    samples presented meanwhile are dropped without a count.
                    The partition unlocks.
front end alone     Flushes both sides of the sample FIFO, marks the block in
                    progress void and posts a front-end restart event to both
                    clients. The sample counter keeps its value, and the next
                    accepted sample continues from it. Channels, registers and
                    rings are untouched.
both                The same as a core reset alone. No restart event is posted,
                    because the state it would refer to is cleared.
==================  ===============================================================

While its own reset or the other domain's synchronized reset is asserted,
``fe_accept_o`` is low. The bus ports hold ``awready``, ``wready``,
``arready``, ``bvalid``, ``rvalid``, ``m_awvalid`` and ``m_wvalid`` low during
core reset. A core reset also empties the record slots and FIFOs, clears the
search job registers and abandons every burst outstanding, with its records
lost and not counted, since RING_DROPS is cleared too. The core reset is released through a two-flop synchronizer, so the
ports can accept a transfer from the third rising edge of ``clk_i`` after
``rst_ni`` rises. A request presented earlier simply waits for its ready.

Register map
------------

Each client has its own map on its own port. Channels, code memory and rings
are addressed relative to the client's partition. Client 0 owns channels 0 to
``chan_split - 1`` and code words 0 to ``code_split - 1``, and client 1 owns
the rest. Client 1's channel 0 is channel ``chan_split`` of the block.

=================  ===========  =========================================
address            size         contents
=================  ===========  =========================================
0x00000            4 KiB        client registers
0x10000            32 KiB       channel pages, 256 bytes each
0x20000            128 KiB      code memory, one 32-bit word per address
=================  ===========  =========================================

An access to an address that is not listed here or not word aligned, to a
channel or code word outside the client's partition, or a write to a
read-only or locked register gets SLVERR and changes nothing. A read with
SLVERR returns zero. Before the partition is locked, only the client
registers can be accessed. Each port handles one access at a time. When a
read and a write arrive in the same cycle the write is taken first, so the
read returns the written value. A write arrives in the cycle in which the
later of its address and data is accepted.

Client registers
^^^^^^^^^^^^^^^^

======  ===============  ======  ==========  ===============================================================
offset  name             access  reset       fields
======  ===============  ======  ==========  ===============================================================
0x000   ID               RO      0x53584731  constant ``SXG1``
0x004   CLIENT           RO      0 or 1      [0] client number of this port
0x010   PART_CHAN        RW0     64          [7:0] ``chan_split``, 0 to 128
0x014   PART_QUOTA0      RW0     188         [8:0] client 0 quota in quarter units
0x018   PART_QUOTA1      RW0     188         [8:0] client 1 quota in quarter units
0x01C   PART_CODE        RW0     16384       [15:0] ``code_split`` in words, 0 to 32768
0x020   PART_SEARCH_W    RW0     0x0101      [7:0] client 0 and [15:8] client 1 search weight
0x024   PART_BUS_W       RW0     0x0101      [7:0] client 0 and [15:8] client 1 bus weight
0x02C   LOCK             RW0     0           [0] locked; write 1 to lock
0x030   ALLOC_CHAN       RO      64          [7:0] channels owned by this client
0x034   ALLOC_QUOTA      RO      188         [8:0] quota of this client
0x038   ALLOC_CODE       RO      16384       [15:0] code words owned by this client
0x040   CH_ENABLE        WO      --          [6:0] channel to enable
0x044   CH_DISABLE       WO      --          [6:0] channel to disable
0x048   ADMIT_STATUS     RO      0           [2:0] outcome of the last enable or disable
0x04C   COST             RO      0           [8:0] quarter units charged to this client
0x050   ENABLED0..3      RO      0           enabled channels, bit ``c`` of word ``c/32``
0x060   RING_BASE        RW      0           [31:6] base address, 64-byte aligned
0x064   RING_SIZE        RW      0           [4:0] log2 of the ring size in records, 0 to 20
0x068   RING_RDPTR       RW      0           [31:0] records read by software
0x06C   RING_WRPTR       RO      0           [31:0] records written by hardware
0x070   RING_CTRL        RW      0x4         [0] enable, [1] halted (W1C, restarts), [2] idle (RO)
0x074   RING_DROPS       RO      0           [31:0] records dropped, saturating
0x078   LOST_INTERVALS   RO      0           [31:0] tracking intervals lost, saturating
0x080   IRQ_STATUS       W1C     0           [10:0] interrupt causes, below
0x084   IRQ_ENABLE       RW      0           [10:0] same bits as IRQ_STATUS
0x088   IRQ_THRESHOLD    RW      1           [15:0] unread records that raise the record cause
0x090   TIME_LO          RO      0           [31:0] sample counter; a read latches TIME_HI
0x094   TIME_HI          RO      0           [7:0] sample counter bits 39:32 at the last TIME_LO read
0x098   BLOCK            RO      0           [31:0] sample counter bits 39:8, the block being filled
0x0A0   PART_MEM0_BASE   RW0     0           [31:6] client 0 window base
0x0A4   PART_MEM0_LIMIT  RW0     0           [31:6] client 0 window limit, the first address past the window
0x0A8   PART_MEM1_BASE   RW0     0           [31:6] client 1 window base
0x0AC   PART_MEM1_LIMIT  RW0     0           [31:6] client 1 window limit
0x0B0   ALLOC_MEM_BASE   RO      0           [31:6] window base of this client
0x0B4   ALLOC_MEM_LIMIT  RO      0           [31:6] window limit of this client
0x0C0   TICK_START_LO    RW      0           [31:0] first tick's sample index, bits 31:0, bits 1:0 zero
0x0C4   TICK_START_HI    RW      0           [7:0] first tick's sample index, bits 39:32
0x0C8   TICK_PERIOD      RW      0           [31:0] tick period in samples
0x0CC   TICK_CTRL        RW      0           [0] tick enable
0x100   JOB_CODE         RW      0           search job code, see `Search jobs`_
0x104   JOB_CODE_RATE    RW      0           search job code rate
0x108   JOB_PHASE        RW      0           search job first code phase
0x10C   JOB_GRID         RW      0           search job grid
0x110   JOB_FREQ         RW      0           search job centre Doppler
0x114   JOB_SPACING      RW      0           search job bin spacing
0x118   JOB_THRESHOLD    RW      0           search job detection threshold
0x11C   JOB_FLAGS        RW      0           search job flags and hand-over channel
0x120   JOB_SUBMIT       WO      --          any value submits the staged job
0x124   JOB_CANCEL       WO      --          [2:0] queue slot to cancel
0x128   SEARCH_STATUS    RO      0           outcome of the last submit or cancel
======  ===============  ======  ==========  ===============================================================

Bits outside a client register's fields are ignored on a write and read as
zero, except in the search job registers, where they get SLVERR. A RING_SIZE
write whose field is above 20 gets SLVERR. A CH_ENABLE or CH_DISABLE write
whose whole 32-bit value is not below ALLOC_CHAN gets SLVERR, does not reach
the scheduler and leaves ADMIT_STATUS and cause 5 unchanged. Both read as
zero with OKAY, and so do JOB_SUBMIT and JOB_CANCEL. ALLOC_CHAN and
ALLOC_CODE are the partition as it stands, with split values above 128 or
32768 taken as 128 or 32768. ENABLED0..3 and COST show only the client's own
channels and charges, numbered from its channel 0, and bits past ALLOC_CHAN
read zero.

RW0 registers are writable by client 0 until the lock and read-only after it.
Client 1 reads them but gets SLVERR on a write. The lock write succeeds only
when ``PART_QUOTA0 + PART_QUOTA1`` is at most 376 quarter units (94 units),
``chan_split`` is at most 128, ``code_split`` is at most 32768 and the memory
windows pass the check under `Memory windows`_. Otherwise it gets SLVERR and
the block stays unlocked. Writing 0 to LOCK before the
lock is accepted and changes nothing. The partition stays locked until the
core reset.

A write to CH_ENABLE or CH_DISABLE returns OKAY when the scheduler accepted
it and SLVERR otherwise. ADMIT_STATUS then holds one of the codes below.
The write response is not sent before the scheduler has answered.

=====  ============  ==============================================================
code   name          meaning
=====  ============  ==============================================================
0      accepted      the channel is enabled (or disabled)
1      over quota    the owner's cost would exceed its quota
2      over total    the total cost would exceed 376 quarter units
3      busy          the channel is enabled, draining, or the client rebalances
4      not locked    the partition is not locked
5      refused       the configuration breaks a limit of :doc:`engine`
=====  ============  ==============================================================

Interrupts
^^^^^^^^^^

Each client has eleven causes in IRQ_STATUS, and its ``irq_o`` bit is high
while ``IRQ_STATUS & IRQ_ENABLE`` is not zero. The level follows the
registers in the same cycle. A W1C write clears the bits written as 1, but a
cause that is set in the cycle of the write stays set.

===  ==================  ======================================================
bit  cause               set when
===  ==================  ======================================================
0    record threshold    after a write-pointer advance, ``RING_WRPTR -
                         RING_RDPTR`` (unsigned, 32 bits) is at least
                         IRQ_THRESHOLD
1    ring halted         an error response halts the ring
2    records dropped     RING_DROPS counts a drop (also once it saturates)
3    ingest gap          an event of kind 1, 3 or 4 (gap, time-base break, ring
                         overrun) is posted
4    front-end restart   an event of kind 2 is posted
5    admission refused   a CH_ENABLE write gets any status but accepted
6    search done         a search result record with bit 6 clear is taken in
7    search cancelled    a search result record with bit 6 set is taken in
8    loss of lock        a loss-of-lock event record (type 5, kind 5) is taken in
9    tick complete       the last record of one of the client's tick batches
                         has left the tick builder, or a batch with no channel
                         has completed
10   interval lost       LOST_INTERVALS counts a lost interval (also once it
                         saturates)
===  ==================  ======================================================

Events set causes 3 and 4 in both clients. Cause 10 belongs to the owner of
the channel that lost the interval. Causes 6 to 9 belong to the
record's client and are set when the port takes the record in, whether or not
it later reaches the ring. The record cause compares the
pointers a few cycles after the advance, so a RING_RDPTR write that lands
within three cycles of it may or may not be taken into account.

Lost intervals
^^^^^^^^^^^^^^

The discriminator keeps two coherent-sum entries per channel, one that
accumulates and one that holds a finished interval until the update stage
takes it. When an interval finishes while the other entry is still waiting,
the channel's entries are full, and the new interval is dropped as
:doc:`disc` describes. Such a lost interval is reported to the channel's
owner in three ways:

- LOST_INTERVALS of the owner counts it. The register counts up by one per
  lost interval and stops at 0xFFFF_FFFF. It is cleared only by the core
  reset, and a write to it gets SLVERR like any read-only register.
- Cause 10 of the owner is set, also when the counter has saturated.
- Bit 30 is set in the first tracking record of the channel that is sent for
  an interval finishing after the lost one (see `Records`_ and :doc:`loop`).

The count and the cause change a few cycles after the interval's last dump
reaches the discriminator, always before the tracking record that carries
the flag. The other client's counter, causes and records never change.

An enable starts the channel afresh. The lost flag of the previous
generation is cleared, and a finished interval that still waits for the
update stage is discarded without a result, so the new generation never
finds its second entry taken. A disable and quick re-enable therefore never
counts a loss, and no record of the new generation carries a loss of the old
one.

For example, if the loop engine stops taking results, the update stage holds
the one result it has ready, and each channel keeps one more finished
interval in the queue. Every further interval of a channel is then lost and
adds one to its owner's LOST_INTERVALS until the loop engine takes results
again.

Measurement tick
^^^^^^^^^^^^^^^^

Each client has its own measurement tick. Tick ``k``, counted from 0 at the
enable, falls on sample index ``T_k = TICK_START + k TICK_PERIOD`` (40 bits,
modulo 2^40). At every tick the scheduler latches the NCO state of each of
the client's channels at that sample, and once all of them have latched, the
port writes one tick record per channel to the client's ring and sets cause 9.
All records of one tick carry the same ``k`` and ``T_k``.

The start and the period are multiples of four samples, and the period is at
least 40,920 samples (1 ms). The registers can be changed only while the tick
is disabled, so every write below gets SLVERR and changes nothing:

- a TICK_START_LO, TICK_START_HI or TICK_PERIOD write while TICK_CTRL[0] is set,
- a TICK_START_LO write with bit 1 or bit 0 set,
- a TICK_PERIOD write of a value below 40,920 or not a multiple of four,
- a TICK_CTRL write with bit 0 set while TICK_PERIOD is below 40,920, which
  is the case after reset until a period has been written.

Setting TICK_CTRL[0] starts the sequence at ``k = 0``. Writing 1 while the
tick is enabled changes nothing. Clearing the bit stops new ticks at once. A
tick whose channels have all latched is still written in full and still sets
cause 9, but a tick that is still waiting for latches is abandoned and writes
nothing. Setting the bit again starts over at ``k = 0`` from TICK_START.

For example, with TICK_START_LO 0x0010_0000, TICK_START_HI 0 and TICK_PERIOD
40,920, tick 2 falls on sample 0x0011_3FB0 (1,130,416). The scheduler issues a
tick two cycles after the ingest posts the block before the tick's block
(``(T_k >> 8) - 1``), so about one block time (3,584 core cycles) before any
visit reaches the tick sample. In the example that is the post of block
4,414, whose last sample is 1,130,239. A tick whose
block has already been posted when it comes up, because TICK_START lies in the
past or the previous batch is still being written, is skipped without a
record, so the tick numbers in the ring can jump.

A tick covers the client's channels that are enabled when it is issued. A
channel enabled later (also by a search hand-over) gets no record of that
tick, and a channel disabled before it latches gets none either. A channel
whose visit spans a gap at the tick sample, or that misses the tick for any
other reason, gets a record with the invalid flag. The records of one tick
are written in ascending channel order, at the pace the bus leaves after the
other records (see `Record intake`_).

Host commands
^^^^^^^^^^^^^

Channel page accesses and enable writes reach the scheduler as host commands
(``cmd_t`` with source host). The two ports share one host lane, granted
round robin, and only one host command is outstanding at a time. A command
carries the requesting client, the global channel and a generation of zero.

=====================  ==============  ===========================  ============
access                 op              word                         data
=====================  ==============  ===========================  ============
page write, 0x00-0x48  cfg write       byte offset / 4              write data
page write, 0x80-0x90  ctl write       byte offset / 4              write data
page read, 0x00-0x48   cfg read        byte offset / 4              zero
page read, 0x80-0x90   ctl read        byte offset / 4              zero
STATE read             state read      0x30                         zero
CH_ENABLE write        enable          0                            zero
CH_DISABLE write       disable         0                            zero
=====================  ==============  ===========================  ============

The response status ``accepted`` gives OKAY with the response data for a
read, and every other status gives SLVERR with zero data. The port checks the
fields of a page write before it sends anything. A write with reserved bits
set, a value out of range, code outside the partition, a write to STATE, or
a structural write to a channel that the scheduler reports enabled or
draining gets SLVERR without a command.

Channel page
^^^^^^^^^^^^

Channel ``c`` of the client has its page at ``0x10000 + 0x100 c``. Structural
registers can be written only while the channel is disabled and not draining
(SLVERR otherwise). Live registers can be written at any time after the lock.
All of them read back the last written value.

=======  ==========  ==========  ===========================================================
offset   name        kind        fields
=======  ==========  ==========  ===========================================================
0x00     MODE        structural  [0] boc, [1] pilot, [2] decimated
0x04     PRIM        structural  [14:0] primary code base word, [29:16] ``L - 1``
0x08     DATA        structural  [14:0] data code base word
0x0C     SEC         structural  [14:0] secondary code base word, [27:16] ``Ls - 1``
0x10     DUMP        structural  [13:0] ``D - 1``
0x14     INIT_CODE   structural  [13:0] initial chip, [27:16] initial secondary index
0x18     INIT_FRAC   structural  [31:0] initial code fraction
0x1C     INIT_CARR   structural  [31:0] initial carrier phase
0x20     START       structural  [31:0] start block
0x40     TRACK       live        [2:0] ``N``, [7:3] coherent epochs ``K`` (1 to 20), [8] raw dump records, [13:9] interval offset
0x44     LOOP        live        see below
0x48     LOOP_BW     live        see below
0x80     FREQ_LO     control     [31:0] carrier frequency bits 31:0
0x84     FREQ_HI     control     [15:0] carrier frequency bits 47:32; the write issues a carrier command
0x88     RATE        control     [31:0] signed frequency change per 256 raw samples
0x8C     CODE_RATE   control     [26:0] code rate in 2^-32 chip per raw sample
0x90     SLEW        control     [31:0] signed code slew in 2^-16 chip; the write issues a slew command
0xC0     STATE       RO          [0] enabled, [1] draining, [5:2] generation, [7:6] decimation phase
=======  ==========  ==========  ===========================================================

Control registers are live. Software writes FREQ_LO before FREQ_HI, because
the engine loads the whole frequency word when it sees the new carrier
command. While a channel is enabled with LOOP[0] set, the loop engine owns
its control registers, and a host write to any of them gets SLVERR and changes
nothing. While the channel is disabled or draining, the host owns them
whatever LOOP says, so software can prepare a closed-loop channel's
frequency, rate and code rate before enabling it. The loop engine's own
writes to a disabled or draining channel are dropped, so a loop update of
the previous satellite never overwrites what the host or a search hand-over
wrote (see :doc:`scheduler`). Code base words are relative to the client's code partition. A write
of PRIM, DATA or SEC whose code does not lie wholly inside the partition gets
SLVERR. For PRIM that means ``base + ceil(L / 32)`` must not exceed
ALLOC_CODE, for SEC ``base + ceil(Ls / 32)``, and for DATA ``base`` must be
below it. A field value outside its range (``N`` 2 to 4, ``K`` 1 to 20,
reserved bits set) gets SLVERR as well. Offsets not in the table get SLVERR.

LOOP and LOOP_BW hold the loop settings of :doc:`loop`. The port checks only
their reserved bits and forwards them like TRACK.

=======  ======  =================================================================
word     bits    field
=======  ======  =================================================================
LOOP     0       closed loop (the loop engine owns the control words)
LOOP     1       third-order carrier loop
LOOP     2       FLL assist
LOOP     3       tracking records on
LOOP     7:4     one tracking record every value + 1 intervals
LOOP     13:8    ε in 1/64 of the largest tap
LOOP     19:14   C/N0 over value + 1 intervals
LOOP     27:20   intervals out of lock before loss of lock, 0 for never
LOOP     31:28   reserved, SLVERR when set
LOOP_BW  9:0     PLL noise bandwidth in 1/8 Hz
LOOP_BW  19:10   FLL bandwidth in 1/8 Hz
LOOP_BW  29:20   DLL bandwidth in 1/64 Hz
LOOP_BW  31:30   reserved, SLVERR when set
=======  ======  =================================================================

Commands from the host, the loop engine and the search engine meet in the
scheduler's command port. It serves them round robin between the sources,
and commands to one channel complete in arrival order. A host write that
reaches a channel page in the cycle its visit starts is seen by that visit
only if it completed before the scheduler read the context.

Code memory
^^^^^^^^^^^

Word ``w`` of the client's code partition is at ``0x20000 + 4 w`` and holds
chips ``32 k`` to ``32 k + 31`` of whatever code is placed there, chip ``j``
at bit ``j mod 32``. Engine reads take priority over host accesses, which
wait at most one visit's window reads (a few cycles). The two ports share one
host request to the code memory, granted round robin, and a write is
answered only after the memory has acknowledged it.

Search jobs
^^^^^^^^^^^

A client stages a job in JOB_CODE to JOB_FLAGS and writes JOB_SUBMIT. The
staging registers keep their values, so a job that differs in one field needs
only that write before the next submit. A staging write with reserved bits set
gets SLVERR and leaves the register as it was.

=============  =======  ================================================================
register       bits     field
=============  =======  ================================================================
JOB_CODE       14:0     code base word, relative to the client's code partition
JOB_CODE       29:16    code length ``L - 1`` in chips
JOB_CODE       31       BOC(1,1) replica
JOB_CODE_RATE  26:0     code rate in 2^-32 chip per raw sample
JOB_PHASE      15:0     first code phase in decimated samples
JOB_GRID       10:0     phases - 1
JOB_GRID       18:11    step between phases in decimated samples, 1 to 255
JOB_GRID       24:19    Doppler bins - 1, 0 to 40
JOB_GRID       27:25    non-coherent sums - 1
JOB_FREQ       31:0     centre Doppler in Hz, signed
JOB_SPACING    15:0     bin spacing in Hz
JOB_THRESHOLD  15:0     detection threshold, peak over grid mean, unsigned 12.4
JOB_FLAGS      0        fine frequency
JOB_FLAGS      1        reuse the snapshot
JOB_FLAGS      2        hand over a detection to a channel
JOB_FLAGS      10:4     hand-over channel, relative to the client
=============  =======  ================================================================

Bits 15 and 30 of JOB_CODE, 31:27 of JOB_CODE_RATE, 31:16 of JOB_PHASE,
JOB_SPACING and JOB_THRESHOLD, 31:28 of JOB_GRID and 3 and 31:11 of JOB_FLAGS
are reserved.

A submit is refused by the port, with SLVERR and outcome 3, when the partition
is not locked, the step is zero, there are more than 41 bins, the code does not
lie inside the partition (``base + ceil(L / 32)`` above ALLOC_CODE), or the
hand-over flag is set and the channel is not below ALLOC_CHAN. Otherwise the
port converts the code base and the hand-over channel to global numbers (the
channel field is zero when the hand-over flag is clear) and sends the job to
the search engine. The write response waits for the engine's answer: OKAY when
the job was queued, SLVERR when the client's queue is full.

A JOB_CANCEL write names a queue slot in bits 2:0. It is refused with outcome
3 before the lock or when bits 31:3 are not zero. Otherwise the engine removes
the job from that slot or stops it, and answers OKAY, or SLVERR when the slot
holds no job of the client.

SEARCH_STATUS holds the outcome of the client's last submit or cancel in bits
1:0, the slot of its last accepted job in bits 6:4 (a cancel leaves them as
they are) and the engine's occupied slots of the client in bits 15:8, live.

=======  ============  ===========================================================
outcome  name          meaning
=======  ============  ===========================================================
0        accepted      the job was queued, or the cancel found its job
1        queue full    all eight slots of the client hold a job
2        no such job   the cancelled slot holds no job of the client
3        refused       refused by the port's checks, or not locked
=======  ============  ===========================================================

Both ports share one request lane to the search engine. It is granted round
robin and carries one request at a time, so submits of the two clients that
meet are served in either order, each with its own answer. Within one port
accesses run one at a time, so a submit always carries every staging write
that was answered before it.

The search engine runs one job at a time and shares its datapath between the
clients by weighted deficit round robin with the weights of PART_SEARCH_W (0
counts as 1). A job is charged its price in core cycles when it starts, and
gets back the price of the stages that did not run (refinement and fine
frequency without a detection, everything not yet started after a cancel)
when its record is made. While both clients keep jobs queued, client ``c``
therefore gets ``W_c / (W_0 + W_1)`` of the datapath's cycles over whole
rounds of the round robin (a round is one quantum per client, at least one
maximal job), and a job
queued by a client with nothing else queued or running starts when the job in
service ends. :doc:`search` gives the prices and the order of the updates.
Software sees neither the price nor the deficits.

For example, client 1 with ALLOC_CODE 4096 may submit a 1,023-chip code at
base 4064, which ends exactly at the partition end, but a base of 4065 is
refused with outcome 3. With ``code_split`` 28672, the engine sees base 32736.

Records
-------

Every record is 64 bytes, written as one burst to the owner's ring at
``RING_BASE + 64 (issue mod 2^RING_SIZE)``, where the issue pointer of
`Rings`_ counts the records sent. A record is a 512-bit
little-endian vector: beat ``k`` carries bits ``64k + 63 .. 64k``. Bits 3:0
hold the type and bit 4 is the gap flag, set on the first record written after
one or more of the client's records were dropped. Bits not listed in a
layout are zero.

====  ==============
type  record
====  ==============
1     tick
2     tracking
3     raw dump
4     search result
5     event
====  ==============

Tick (type 1), one per channel of a tick. The NCO fields are the channel's
state at sample ``T_k`` before that sample is processed, that is, the state it
holds between samples ``T_k - 1`` and ``T_k``. For a decimated channel they
are corrected by 3/8 of one decimated sample's step, as :doc:`engine`
describes, so a full-rate and a decimated channel on the same signal agree.

==========  ==================================================================
bits        field
==========  ==================================================================
3:0         type, 1
4           gap
5           invalid, the channel was in a gap at the tick or missed it
18:12       channel, relative to the client
22:19       generation
63:32       tick number ``k``
103:64      tick sample index ``T_k``
141:128     code chip
191:160     code fraction, 2^-32 chip
203:192     secondary code index
255:224     epoch count
287:256     carrier phase, 2^-32 cycle
335:288     carrier frequency word, signed, as in FREQ_LO and FREQ_HI
==========  ==================================================================

Raw dump (type 3), written for each dump whose visit read TRACK[8] set. The
header carries the full epoch count and the number of epochs skipped since
the channel's previous dump, by a span or a forward slew.

==========  ==================================================================
bits        field
==========  ==================================================================
3:0         type, 3
4           gap
5           invalid
6           saturated
7           span
8           part, 0 for the first record of a dump and 1 for the second
11:9        ``N``
18:12       channel, relative to the client
22:19       generation
23          pilot channel, the record carries the data arm
63:32       epoch count
79:64       epochs skipped since the channel's previous dump
80 + 48 k   slot ``k``, for ``k`` = 0 to 8: I, 24 bits, then Q, 24 bits
==========  ==================================================================

Slot ``k`` holds tap ``k - N`` quarter chip for ``k`` = 0 to ``2N``. For a
pilot channel the data arm follows in slot ``2N + 1``. At ``N = 4`` the nine
taps fill the record, so a pilot channel's dump writes a second record with
the same header, bit 8 set and the data arm in slot 0. Unused slots are zero.
The two records enter the record FIFO one after the other, so a full FIFO can
drop either of them, and the next record then carries the gap flag.

For example, a pilot channel at ``N = 3`` has taps -3 to +3 in slots 0 to 6
and the data arm in slot 7, and a data-only channel at ``N = 2`` has taps -2
to +2 in slots 0 to 4. The epoch count and the skipped count are the dump's
own, as :doc:`engine` defines them.

Tracking (type 2), made by the loop engine as :doc:`loop` describes. The port
only sets the gap flag.

==========  ==================================================================
bits        field
==========  ==================================================================
3:0         type, 2
4           gap
5           invalid interval
6           saturated
7           phase lock
8           closed loop
11:9        ``N``
18:12       channel, relative to the client
22:19       generation
26:23       code discriminator case, 1 to 10
27          ``freq_valid``
28          first interval after a seed
29          C/N0 valid
30          lost interval, one was lost since the channel's previous tracking record
63:32       ``epoch`` of the interval
95:64       prompt I
127:96      prompt Q
159:128     data-arm I
191:160     data-arm Q
207:192     ``code_err``, 2^-12 chip
223:208     ``phase_err``, 2^-16 cycle
239:224     ``freq_err``, 2^-16 cycle per interval
255:240     C/N0, 2^-8 dB-Hz
287:256     ``peak_env``
319:288     intervals out of lock
367:320     carrier frequency word, commanded (the engine's for an invalid interval)
415:384     code rate, commanded (the engine's for an invalid interval)
455:416     sample counter when the update finished
==========  ==================================================================

Search result (type 4), made by the search engine as :doc:`search` describes,
one per job. The port reads bit 6 for causes 6 and 7 and sets only the gap
flag.

==========  ====================================================================
bits        field
==========  ====================================================================
3:0         type, 4
4           gap
5           detected
6           cancelled
7           invalid snapshot (cut during capture)
10:8        queue slot
11          hand-over requested
12          hand-over attempted (commands were issued)
13          fine frequency valid
14          the job captured a new snapshot
22:16       hand-over channel, relative to the client, as :doc:`search` gives it
26:24       outcome (``admit_e``) of the refused hand-over step, 0 when none was refused
31:27       refused or first step not issued (0 to 17), 31 when the hand-over completed or was not attempted
63:32       grid peak
111:64      grid sum
138:128     peak phase index
149:144     peak bin index
191:160     refined code phase, 2^-8 decimated samples, signed
223:192     refined Doppler, 2^-8 Hz, signed
255:224     fine frequency, 2^-8 Hz, signed (zero unless bit 13)
295:256     raw sample index of the snapshot's first sample
303:296     capture number
351:320     start block
365:352     initial chip
415:384     initial code fraction
463:416     carrier word, signed
511:480     code rate
==========  ====================================================================

Event (type 5). Kinds 1 to 3 come from the ingest and kind 4 from the
engine, and all four go to both clients. Kind 5 comes from the loop engine
and goes to the channel's owner.

==========  ==================================================================
bits        field
==========  ==================================================================
3:0         type, 5
4           gap
11:8        kind: 1 ingest gap, 2 front-end restart, 3 time-base break, 4 ring
            overrun, 5 loss of lock
18:12       channel, relative to the client (kind 5, zero otherwise)
22:19       generation (kind 5, zero otherwise)
63:32       count of missing samples (kind 1 and 3), intervals out of lock
            (kind 5), zero otherwise
103:64      sample index at which the event took effect, the first sample of
            the overwritten block (kind 4), or when the loss of lock was
            reported
==========  ==================================================================

A ring overrun event (kind 4) names a block that the engine reached too late,
more than 14 blocks behind the block being filled, so that the ring has
overwritten it or is about to, or a block whose round never started because
its post found the scheduler's queue full, which only a front end run faster
than specified can cause. Either way the block is treated as void, as for a
gap. :doc:`engine` says which visits report a block (step 5 of a visit). For
example, a visit of block 985 prepared while block 1000 is being filled
reports sample index 985 x 256 = 252,160, with a zero count.

Record intake
^^^^^^^^^^^^^

Records come from five sources: ingest events and ring overrun reports of the
engine (to both clients), raw dumps, tracking and loss-of-lock records of the
loop engine, search results and tick records. Each client has a dump queue of
two dumps and an event queue of eight events. The loop and search engines each
have a one-record slot and hand over whole records with a valid and ready
handshake (``trk_rec_*`` and ``srch_rec_*`` of ``sx_port``). They leave bit 4
zero and name the client in ``record_t.client``. Their ready is high while
their slot is empty, so it never waits for the bus. It is low in core reset
and rises one cycle after it.

The engine sends at most one dump per visit and never waits. Back to back, a
full-rate or decimated visit ends 34 cycles after the one before it, and a
short visit of ``k`` blocks ``8 k + 2`` cycles after it. So two dumps can come
10 cycles apart, when a one-block short visit follows a visit that dumped, and
the two can belong to either client. Each client moves one channel at a time
and has at most one short visit in any two consecutive rounds, so of any three dumps of one
client the first and the last are at least 44 cycles apart. A dump goes to the
queue of its own client, so one client's dumps never take room from the
other's.

A dump of a pilot channel at ``N = 4`` with TRACK[8] set makes two records,
and every other dump with TRACK[8] set one. The queue formats a dump's records
when it arrives. In every cycle at most one record of each client moves into
the client's record FIFO. Events and dumps move in the order they arrived, the
event first when both came in one cycle, and the second record of a dump
follows its first with nothing in between. An ingest event and an overrun
report that arrive in one cycle both enter the event queue, the ingest event
first. A tracking record moves when no event or dump of the client is waiting,
and a search record when no tracking record moves either. Records of one
source therefore keep their order, and a tracking or search record can be
overtaken by dumps and events that arrive while it waits.

The FIFO takes one record every eight cycles. Say a client's dump arrives in
cycle 0 while its FIFO has just begun to store another record and an older
event of the client waits. The event moves in cycle 8 and the dump's two
records in cycles 16 and 24. A second dump of the client in cycle 10 moves in
cycles 32 and 40, before the client's next dump can arrive in cycle 44. So at
the engine's pace a client's queue never holds two dumps when a third arrives,
and no dump is lost at intake. A dump that finds its client's queue holding two
dumps is dropped. Tracking and search records wait at most about 40 cycles
behind the dumps and events of one visit.

An ingest event enters the event queue only while no other ingest event of
the client waits there, so the ingest never holds more than one entry.
Overrun reports come at least 10 cycles apart. In the worst case a report
arrives in cycle 0 as the FIFO begins to store a record, behind an ingest
event and two dumps of two records, and a new ingest event enters in the
cycle after each one leaves. The FIFO takes the first ingest event in cycle
8, the dumps in cycles 16 to 40 and the report of cycle 0 in cycle 48, and
the second ingest event, which entered in cycle 9, in cycle 56. In cycle 60
the queue holds the reports of cycles 10 to 60 and the third ingest event,
seven entries. From then on the FIFO takes an entry every eight cycles
while reports come every ten and one ingest event waits, so the queue stays
at seven at most. Dumps that arrive during a burst of reports come from
computed visits, which hold the engine for 34 cycles each, so they slow the
reports more than they add to the queue. Eight entries therefore hold every
report with one to spare, and ``sx_port_event`` asserts that a report never
finds the queue full. The dump budget above counts one event
ahead of the dumps. A burst of overrun reports, which only a late engine
brings, can hold dumps back further, and a dump that then finds its queue
full is dropped and counted.

Tick records come from a builder that keeps one batch in service per client.
It reads the channels of each batch from the tick latch store one by one,
sharing the store's read port between the two clients by round robin, and
offers each record to its client's FIFO. One client's slow ring therefore
never delays the other client's tick. A tick record moves only in a cycle in
which no other record of the client waits and the client's FIFO is empty, so
at most one tick record is ever ahead of the client's other records. A tick
record therefore never waits in a slot, never delays another record by more
than the eight cycles the FIFO takes to store it, and is never dropped for a
full FIFO. With the ring disabled or halted it is dropped and counted like any
record, and a full ring drops it in the manager. The batch goes out at the
pace that the FIFO empties, and behind every other record of both clients at
the manager (see `Rings`_).

The FIFO of each client holds 16 records in a register-file macro. A record
that moves while the FIFO is full, or while the ring is disabled or halted, is
dropped. A dump that finds its client's queue full, an ingest event that finds
another ingest event of the client waiting, and an overrun report that finds
the event queue full are dropped as well, and a dump of two records dropped at
the queue counts twice. Every drop is counted in RING_DROPS and raises cause
2, and the next record of the client carries the gap flag.

Rings
^^^^^

The manager takes the record at the head of a client's FIFO and either drops
it or writes it. It drops the record if the ring is disabled or halted, or if
``issue - RING_RDPTR`` (unsigned, 32 bits) is at least ``2^RING_SIZE``, as
soon as no earlier burst of the client waits to be read out of the FIFO.
Otherwise it writes the record to ``RING_BASE + 64 (issue mod 2^RING_SIZE)``
once its address register is free and fewer than two taken bursts wait to be
read out of the FIFOs, and the issue pointer advances. The issue pointer counts records sent, including those
still waiting for their response, so a record in flight is never overwritten.
Each client has ``C`` credits (40 by default), one per burst outstanding. A
credit is used when the record is taken and comes back with its response.

Records are written in two classes. Records of the engine, the loop engine,
the search engine and ingest events go ahead of tick records of either
client. Among the clients that hold a free credit, those with such a record
waiting share the bursts by weighted round robin, and a tick record is written
only when none of them has one. A tick record at the
head of a FIFO with another record complete behind it counts in the higher
class, so it never holds its own client's records back. The engine-side
records are bounded by the visits, which the quotas already share, while a
tick batch can hold 128 records, so one client's tick never starves the
other's dumps.

The manager presents the next burst's address while the beats of the current
one go out, and it reads the beats from the FIFO one per cycle. With
``wready`` high, back-to-back bursts therefore take eight cycles each, and the
two clients together get one burst every eight cycles.

The responses of one client return in order, because its bursts share one
AWID. The manager registers each response at its input, so the response
changes RING_WRPTR, the credits and the halt state in the cycle after its
handshake. Each OKAY advances RING_WRPTR by one, so software never reads a
record that is not in memory. The first error response halts the ring
(RING_CTRL[1]), raises cause 1 and counts its record as dropped. No burst of
the client is granted in the cycle of its handshake or later, and the
responses of bursts already outstanding advance nothing and count their
records as dropped too. Records still in the FIFO are dropped as the halted
ring reaches them. Writing 1 to RING_CTRL[1] requests a restart. It takes
effect once the last outstanding response of the client has returned, and
RING_CTRL[1] reads 1 until then. The restart sets the issue pointer back to
RING_WRPTR, so the slots of the lost records are written again, and the next
record written carries the gap flag. A halt in the cycle of a restart request
wins.

The take uses pointer and ring register values that are at least two cycles
old. It waits two cycles after a take of the same client, a register write or
a restart, so a RING_RDPTR write is honoured by every take that starts three
or more cycles after it. An OKAY response moves only RING_WRPTR, which the
take does not read, so a response never holds a take back. RING_BASE and
RING_SIZE are read when a record is taken, so software changes them only
while the ring is disabled and RING_CTRL[2] reads 1. That bit is 1 when the
client has no burst outstanding and no record taken but not yet issued, so
RING_WRPTR has stopped moving. Writes to it are ignored. The record cause
compares RING_WRPTR with RING_RDPTR, not the issue pointer.

A ring can be enabled only inside its client's memory window, described
below.

For example, records 0 to 3 of an eight-record ring (``RING_SIZE = 3``) go
to ``RING_BASE`` plus 0, 64, 128 and 192, and software that has read all four
writes 4 to RING_RDPTR. With RING_WRPTR at 5, three bursts outstanding and
RING_RDPTR at 0, the issue pointer is 8 and the ring is full, so the next
record is dropped and the one written after it has its gap flag set.

While both clients have records of one class waiting and credits free, client
``c`` gets ``W_c`` of every ``W_0 + W_1`` bursts of that class, with the
weights of PART_BUS_W (0 counts as 1). A client that has used its ``C``
credits or has nothing waiting passes its turn.

Record budget
^^^^^^^^^^^^^

Let ``L`` be the write-response latency, counted from the last W beat of a
burst to its response. With the manager otherwise idle, a credit is held for
``L + 12`` cycles: the take, the address, two cycles of FIFO read, the eight
beats and the response register. A client that brings one record every ``P``
cycles therefore never runs out of credits, however long the run, when

``C x P >= L + 12``

At peak load a client brings two raw records per visit from N = 4 pilot dumps
(one per 17 cycles) and its tracking and event records on top, about one
record per 14 cycles in all. With ``C = 40`` and ``P = 14`` the credits cover
``40 x 14 = 560`` cycles, that is a latency of up to 548 cycles, and the
budget's 500-cycle latency leaves 48 cycles to spare. An integrator whose
memory answers later raises ``MaxOutstanding`` to cover it. The two clients'
records share the visits, so together they bring at most two raw records per
visit plus the tracking records, well inside one burst every eight cycles.

Bursts in flight hold ring slots, because a full ring is judged on the issue
pointer. The budget therefore holds for rings of at least ``C`` records plus
IRQ_THRESHOLD plus the records that software leaves unread between two reads,
in practice RING_SIZE of 6 (64 records) or more. A smaller ring works, but it
caps the bursts in flight at its free slots, so at peak load it drops records
and counts them in RING_DROPS like any full ring.

``port_unit`` runs 95 two-record dumps of one client at visit pace and then 95
of each client at once, half a visit apart, all at a 500-cycle latency, and
checks that no record is dropped. It also fills both FIFOs behind a stalled
address channel and checks that, once released, the addresses follow each
other every eight cycles.

The dump latency targets (7,168 cycles at full rate and 17,920 decimated) are
counted from the front-end edge that delivers the epoch's last sample to the
cycle in which the last W beat of its last record is accepted. The write
response is not counted, because it belongs to the memory system. A block
fill of 3,570 cycles and a round of 95 visits at the budget's 36 cycles
leave 178 cycles, less than a 500-cycle response alone.

Memory windows
^^^^^^^^^^^^^^

Each client's ring lives in a system-memory window that client 0 sets up
before the lock. Window ``c`` holds the addresses from PART_MEMc_BASE up to,
but not including, PART_MEMc_LIMIT. Both registers are 64-byte aligned, and
each client reads its own window in ALLOC_MEM_BASE and ALLOC_MEM_LIMIT. Both
windows are empty after the core reset, so no ring can be enabled until
software has set them. Because LIMIT is a 32-bit address, the last 64 bytes
of the address space cannot belong to a window.

The lock write gets SLVERR, and the block stays unlocked, when a window is
inverted (BASE above LIMIT) or when the two windows overlap. They overlap
when some address lies in both, which means that neither window is empty
and each BASE is below the other window's LIMIT. Windows that touch
(PART_MEM0_LIMIT equal to PART_MEM1_BASE) are accepted.

A ring lies inside its window when ``BASE <= RING_BASE`` and
``RING_BASE + 64 * 2^RING_SIZE <= LIMIT``. The following writes are checked
with the written value in place of the old one:

- a RING_CTRL write with bit 0 set,
- a RING_BASE or RING_SIZE write while RING_CTRL[0] is set.

Such a write gets SLVERR and changes nothing, not even the halted bit, unless
the partition is locked and the ring lies inside the window. Before the lock
every enable is refused, because the windows are not fixed yet. RING_BASE and
RING_SIZE writes to a disabled ring are not checked, and a RING_CTRL write
with bit 0 clear is always accepted. An enabled ring is therefore always
inside its window, and the manager never writes outside the owner's window.

For example, with client 1's window set to 0x2000_0000 and 0x2100_0000, a
1,024-record ring (64 KiB) can be enabled at RING_BASE 0x20FF_0000, where it
ends exactly at LIMIT, but not at 0x20FF_0040. If client 1 enables its ring
and then writes client 0's ring address to RING_BASE, it gets SLVERR and its
ring stays where it was.

Engine ports of the client ports
--------------------------------

Inside the block, ``sx_port`` meets the loop and search engines through the
ports below, all on ``clk_i``. Global channel and code numbers are used on the
search lane, client-relative ones in records.

==================  ===  ==============================  ==========================================================
port                dir  type                            description
==================  ===  ==============================  ==========================================================
trk_rec_valid_i     in   1                               a tracking or loss-of-lock record is offered
trk_rec_ready_o     out  1                               the record slot takes it
trk_rec_i           in   ``record_t``                    512-bit record and its client, bit 4 zero
srch_rec_valid_i    in   1                               a search result record is offered
srch_rec_ready_o    out  1                               the record slot takes it
srch_rec_i          in   ``record_t``                    512-bit record and its client, bit 4 zero
srch_req_valid_o    out  1                               a submit or cancel is offered, held until taken
srch_req_ready_i    in   1                               the search engine takes it
srch_req_o          out  ``srch_req_t``                  client, op, slot (cancel) and job with global numbers
srch_rsp_valid_i    in   1                               the answer to the request taken last, one cycle
srch_rsp_i          in   ``srch_rsp_t``                  ``job_status_e`` and the slot of an accepted job
srch_queued_i       in   2 x 8                           slots of each client holding a queued or running job
search_weight_o     out  2 x 8                           PART_SEARCH_W, fixed from the lock
tick_cfg_o          out  2 x ``tick_cfg_t``              TICK_START, TICK_PERIOD and TICK_CTRL[0] of each client
tick_batch_valid_i  in   2                               a client's tick batch is complete, held until done
tick_batch_i        in   2 x ``tick_batch_t``            the batch's sample index ``T_k`` and number ``k``
tick_batch_mask_i   in   2 x 128                         the batch's channels, absolute numbers
tick_batch_done_o   out  2                               the batch has been written; one cycle
tick_rd_en_o        out  1                               read of the tick latch store
tick_rd_chan_o      out  ``chan_t``                      channel read, absolute
tick_rd_data_i      in   ``tick_entry_t``                the channel's entry, one cycle after the read
interval_lost_i     in   2                               one cycle per interval lost on a channel of client ``c`` (bit ``c``)
==================  ===  ==============================  ==========================================================

The port sends the next search request only after the answer to the last one.
A cancel carries zeros in its job fields, and a submit a zero slot.

A tick batch is a valid and ready handshake in which ``tick_batch_done_o``
is the ready. The batch, its mask and the store entries of its channels must
stay unchanged from the cycle its valid rises to the cycle of done, and a
valid in the cycle after done is a new batch. Each mask holds only channels
of its client. The port reads the store only for channels of a raised batch,
each client's in ascending channel order, with the two clients' reads
interleaved. It raises done only after the last record has left the builder,
so the scheduler may reuse the entries from the next cycle.

