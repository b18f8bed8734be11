Overview
========

Shaoxing-GNSS takes 4-bit complex samples from an L1 front end, correlates
them in 128 time-shared channels and writes measurement records for two
software clients, who share the block but can neither see nor slow each
other. The block has seven units: the sample ingest, the scheduler, the
correlator engine, the discriminators, the loop engine, the search engine and
the client ports. The loop engine and the search engine reach the channel
contexts through lanes 1 and 2 of the scheduler's command port, beside the
host lane of the ports.

.. code-block:: text

    fe_clk_i                      clk_i (572.88 MHz)
    4-bit I/Q --> sx_ingest ----> raw and decimated rings -----------+
                  async FIFO,     block posts     snapshot tap       |
                  sample counter       |               |             v
                                       v               |     +----------------+
    s0_ AXI4-Lite --+          +-------------+ visits  |     |    sx_corr     |
                    | commands |  sx_sched   | ------------> | NCO, code mem, |
    s1_ AXI4-Lite --+-> sx_port| contexts,   | <------------ | 10 correlators |
                    |  host    | rounds,     | writeback     | x 8 lanes      |
    irq_o <---------+  lane 0  | admission   |               +----------------+
                    |          +-------------+                 | dumps     ^
                    |             ^ lane 1  ^ lane 2           v           | code
                    |             |         |             +---------+      | reads
                    |             |     +-----------+     | sx_disc |      |
                    | jobs        |     | sx_search |<----+---------+------+
                    +-------------------> queues,   |     | CORDIC, |
                    |             |     | grid, FFT,|     | divider |
                    |             |     | hand-over |     +---------+
                    |             |     +-----------+          | intervals
                    |             |          | results         v
                    |             +------------------------ sx_loop
                    |                        |                 | tracking records
    m_ AXI4 <-------+<-----------------------+-----------------+
    (records)        record FIFOs, one ring per client, raw dumps and events

Clocks and resets
-----------------

``fe_clk_i`` runs at 40.92 MHz and carries one sample per cycle. ``clk_i``
runs at 572.88 MHz, exactly 14 cycles per sample, and carries every unit and
all three bus ports. The only data crossing is the asynchronous FIFO in the
ingest. What a reset of each domain alone does is given in :doc:`interface`.

Budget
------

Back to back, a visit takes 34 engine cycles in the RTL, 32 of compute and
two for the context swap. The budgets count 36 cycles per visit, so a block
of 3,584 cycles holds 99 visits, and the two cycles per visit that the RTL
does not use (190 cycles in a round of 95 visits) are kept as margin. Admission keeps the demand at 94
units of full-rate work (376 quarter units), and a round never holds more than
95 visits. A full-rate dump must reach memory within 7,168 cycles of its last
sample and a decimated one within 17,920. The time runs from the front-end
edge that delivers the epoch's last sample to the cycle in which the last
write beat of the dump's record is accepted on the manager port. The write
response that follows belongs to the memory system, and a 500-cycle response
would not fit after a round of 95 visits that starts 3,570 cycles after an
epoch ending on the first sample of a block.

Each dump with raw records on makes one record, and a pilot dump at ``N = 4``
makes two. A client's 40 bus credits (``MaxOutstanding``) sustain two records
per visit, with the tracking and event records on top, for a whole round at a
write-response latency of 500 cycles. The record budget in :doc:`interface`
gives the rule and its arithmetic.

=========================  =========================================
memory                     organisation
=========================  =========================================
raw ring                   512 x 64, one read and one write port
decimated ring             128 x 96, one read and one write port
code memory                32,768 x 32, one port
configuration, control     eight 128 x 64 register files, one word each
NCO state                  128 entries, one port
=========================  =========================================

Every stage holds one wide add or one small multiply, because at the slow
ASAP7 corner a 32-bit add takes about 1.1 ns of the 1.745 ns cycle.

Rules between units
-------------------

Two rules span several units.

*Coherent intervals.* The discriminator starts a coherent interval of ``K``
dumps only at a dump whose epoch count modulo ``K`` equals the channel's
interval offset (TRACK[13:9]). Dumps before the first such boundary are
discarded. The engine's epoch count advances by exactly one per boundary and
by the skipped count across a span, and a slew moves it by the boundaries it
crosses, back as well as forward. The count is thus always that of the epoch
the replica is in, so the alignment holds across gaps, slews and changes of
``K``. The host writes the offset
from the symbol timing it knows (for a Galileo E1 data channel with 1,023-chip
dumps and ``K = 4``, the epoch count of the first dump that starts a symbol).

*Snapshot cuts.* The ingest raises ``snap_cut_o`` for every gap, time-base
break and front-end restart. A snapshot capture that sees a cut ends its job
with an invalid-snapshot result, makes no hand-over, and clears the snapshot
tag, so a later reuse job captures again.
