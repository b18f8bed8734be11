Sample ingest and time base
===========================

The ingest (``sx_ingest``) moves samples from the front-end clock into the
core clock through a 16-entry asynchronous FIFO, counts them, and writes them
into two rings that the engine reads. The 40-bit sample counter in the core
domain is the receiver time base: it always equals the number of sample
periods since the core reset, including periods whose samples were lost.

Ports
-----

==============  ===  ==================  ================================================
port            dir  width               description
==============  ===  ==================  ================================================
fe_valid_i      in   1                   a sample is presented in this ``fe_clk_i`` cycle
fe_i_i, fe_q_i  in   4 each              sample, two's complement
fe_accept_o     out  1                   the front-end side is taking samples
raw_rd_en_i     in   1                   raw ring read, data in the next cycle
raw_rd_addr_i   in   9                   raw ring word
raw_rd_data_o   out  64                  eight raw samples
dec_rd_en_i     in   1                   decimated ring read, data in the next cycle
dec_rd_addr_i   in   7                   decimated ring word
dec_rd_data_o   out  96                  eight decimated samples
blk_tag_o       out  16 x 8              tag of each ring slot
blk_void_o      out  16                  void flag of each ring slot
fill_block_o    out  32                  block being written, counter bits 39:8
count_o         out  40                  sample counter
post_valid_o    out  1                   ``post_o`` holds a post (no backpressure)
post_o          out  ``post_t``          block, count and span flag
evt_valid_o     out  1                   ``evt_o`` holds an event (no backpressure)
evt_o           out  ``ingest_event_t``  kind, sample index and count
snap_valid_o    out  1                   ``snap_o`` holds a decimated sample
snap_o          out  ``snap_tap_t``      decimated sample and its index
snap_cut_o      out  1                   one-cycle strobe with each event
==============  ===  ==================  ================================================

The front-end ports belong to ``fe_clk_i`` and ``fe_rst_ni``, all others to
``clk_i`` and ``rst_ni``. ``rst_ni`` must be released synchronously to
``clk_i``. ``fe_rst_ni`` can be released at any time, because the ingest
synchronizes it.

Front-end side
--------------

``fe_clk_i`` runs at the sample rate, so every cycle is one sample period.
After a reset of either domain the front-end side waits for the first cycle
with ``fe_valid_i`` high; that sample is sample 0 after a core reset, or the
sample that continues the counter after a front-end reset. From then on each
cycle produces exactly one FIFO entry's worth of time:

* a valid sample is written to the FIFO when it has room;
* a valid sample that finds the FIFO full, and a cycle with ``fe_valid_i``
  low, are both counted as missing samples.

Each FIFO entry holds one sample together with the number of samples that
went missing just before it (24 bits, usually zero) and a break flag, 33 bits
in all. If the missing count would pass 2^24 - 1 it stays there, the entry is
marked as a time-base break, and the counter is advanced by the saturated
value only. A count of exactly 2^24 - 1 is an ordinary gap.

``fe_accept_o`` is low while the front-end side is in reset, that is while
``fe_rst_ni`` or ``rst_ni`` is asserted and for two ``fe_clk_i`` cycles after
both are released. It rises in the first cycle in which a sample can be
taken, so a valid sample in that cycle is always taken. Samples presented
while ``fe_accept_o`` is low are dropped and not counted.

Missing samples reach the core only with the next sample that gets into the
FIFO. While ``fe_valid_i`` stays low, the counter therefore stays at the
index after the last sample taken.

Core side
---------

The core side takes at most one FIFO entry every four core cycles, which is
3.5 times the sample rate and drains a full FIFO in 64 cycles. It holds each
entry for three cycles before using it, for the reason given under resets.
An entry's sample is written into the raw ring at address
``counter mod 4096`` and the counter advances by one. A gap entry first
advances the counter and the ring write position by its count.

A gap of ``G`` samples that starts at counter value ``c0`` makes void every
block from ``c0 >> 8`` to ``(c0 + G) >> 8`` inclusive. That is the block in
progress, every block skipped and the block in which the next sample lands,
even when that sample is the first of its block. For example, a gap of 56 at
``c0 = 200`` puts the next sample at 256, the first sample of block 1, and
voids blocks 0 and 1. A gap of 55 at the same place voids block 0 alone.

The raw ring holds 16 blocks of 256 samples as 512 words of eight samples,
sample ``s`` at bits ``8 (s mod 8) + 7 .. 8 (s mod 8)`` of word
``floor(s / 8) mod 512``, with I in the low nibble. The decimated ring holds
the sum of the four raw samples ``4j .. 4j+3`` as decimated sample ``j``
(6-bit I and Q, I in the low half of a 12-bit field), 128 words of eight,
sample ``j`` at bits ``12 (j mod 8) + 11 .. 12 (j mod 8)`` of word
``floor(j / 8) mod 128``. Words are written whole, once their last sample has
arrived. The contents of a void block are undefined.

For each of the 16 ring slots the ingest keeps bits 11:4 of the block number
stored there (the tag) and a void flag. A slot takes block ``b``'s tag when
the first sample of ``b`` is written, or when a gap or restart touches ``b``.
A gap that touches more than one block on a slot leaves the last one's tag.
The void flag is cleared by the first sample of a block unless a gap or
restart already voided that block. The engine's rule for a readable block
(tag, void flag and distance from the block being written) is given in
:doc:`engine`, step 5 of a visit.

Posts
-----

When the last sample of block ``b`` is written (or a gap passes its end), the
ingest posts the block to the scheduler. A block that is not void is posted
alone, with ``span = 0`` and ``count = 1``. Consecutive void blocks are
collected into one pending span (first block and count). The span is posted
with ``span = 1`` only when the next block that is not void ends, and that
block follows in the very next cycle, so the posts always cover the blocks in
order with no hole and no overlap. The scheduler runs rounds only for
non-void posts.

A post appears in the cycle after the block's last ring words are written, so
a read issued in the cycle of the post returns the new data. After a core
reset the first post is for block 0.

Events
------

Each gap, time-base break and front-end restart is reported once as an event
in the order it took effect. Events go to both clients as event records.

=============  =====  ===============================  ==========================
event          kind   index                            count
=============  =====  ===============================  ==========================
gap            1      counter value at the gap start   missing samples
restart        2      counter value after the restart  0
break          3      counter value at the gap start   2^24 - 1
=============  =====  ===============================  ==========================

A break replaces the gap event of the same entry.

Clock crossing timing
---------------------

The core reads a FIFO entry through its read pointer straight from the
storage that ``fe_clk_i`` writes, three core cycles after the write pointer
that announced it (two synchronizer flops and the empty flag). Every path
between the two clocks is therefore constrained to one core period
(1,745.6 ps) without clock latency, in both directions, so that the entry
has settled and the Gray pointer bits reach the other side within one step
of each other. Hold is not checked between the clocks. A reset pin enters the
other clock's side only through a reset synchronizer, so its paths to that
clock are not constrained. ``make synth`` and ``make pnr-report`` report the
worst slack of the bounded paths in each direction.

Resets
------

A core reset clears the counter, the tags, the void flags and the pending
span, and holds the front-end side in reset. A front-end reset empties both
sides of the FIFO at once (each side is reset by either domain reset, because
a pointer that jumps to zero on one side alone is not a Gray step). The
counter keeps its value and the next accepted sample continues from it. The
core cannot know how long the front end was down, so a restart counts as a
break in the time base. It voids the block in progress (``counter >> 8``,
even when the counter sits on a block boundary) and raises a restart event.

Samples that the core side had not yet taken are lost without a count, and
the restart event gives the counter value at which sampling continues. An
entry taken in the cycle the FIFO read side goes into reset can be corrupt,
because that reset is asynchronous to ``clk_i``. The three cycles that every
entry waits cover the synchronized reset state, and entries that were waiting
when the read side went down are dropped with the rest.

A restart event is raised only when the front-end reset begins while the core
is out of reset. A front-end reset that begins during a core reset leaves no
trace.

Snapshot tap
------------

Every decimated sample is also presented on the snapshot tap with the index
of its first raw sample, in the cycle after its fourth raw sample is written.
Tap samples come in index order, four raw samples apart unless an event came
between them. ``snap_cut_o`` strobes once with every event, before any tap
sample whose group of four was cut by the gap or restart, so a capture in
progress can tell that it was cut.
