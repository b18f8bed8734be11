# Correlator engine testbench

The bench drives `sx_corr` alone and plays its three neighbours. As the
scheduler it issues visits one channel at a time or interleaved, with the
configuration and control words of an `sx_ref_channel` and the NCO state of
the channel's last writeback. As the ingest it keeps behavioural ring RAMs
with read data one cycle after the enable, the tags, void flags and the fill
block. As the host it loads the whole code memory through the code port, reads
it back during traffic and writes a scratch region. Search reads come in at a
low rate during the random case.

Every NCO write, dump and tick latch is compared bit for bit with
`sx_ref_engine`, per channel and in order. Code and search responses are
compared with the model's code memory. In reset no ready or valid output may
be high, and out of reset no control output may be unknown. The full run also
measures the interval between visits accepted back to back, which must not
pass 36 cycles.

## Ring convention

When block `b` is written its slot gets tag `b[11:4]` and block `b + 1`
becomes the fill block, whose slot is tagged and void while it fills. A visit
is issued only for blocks that are between 2 and 14 blocks behind the fill
block, so the bench never depends on how the engine treats the newest
complete block or the oldest one still in the ring.

## Cases

| case | what it covers |
|---|---|
| `basic` | three satellites on noise; BPSK, BOC, client 1 and decimated channels |
| `edges` | epochs ending on the first or last sample of a visit, or on lane 7 or lane 0 |
| `wrap` | code and secondary wraps at the largest code rate, 16,384-chip codes |
| `noop` | visits before the start block, commands that wait for the first computing visit |
| `span` | short spans, one ending on a boundary, gaps of 20,000 and 300,001 blocks and of 2^24 + 5, none of which dumps |
| `void` | void blocks and a block overwritten before its visit |
| `commands` | carrier command, rate alone, slew then code rate or frequency, slews across chip 0, 17 frequency writes and 16 slews between two visits |
| `ramp` | frequency ramps over 200 visits and across the 48-bit wrap |
| `taps` | live changes of N across boundaries |
| `saturation` | accumulators clamping both ways on a constant input |
| `partition` | code windows that leave the owner's partition |
| `reset` | core reset in mid-traffic, then a visit in the first cycle after it |
| `short` | decimated channels moved by one, two and three blocks, each with its short visit |
| `slew_rule` | slews of +8.5 and -8.5 chips across a period end; the states, dumps and skipped counts are also checked against worked values |
| `tick_rule` | decimated ticks whose corrected position falls back across a period start or an epoch boundary, each beside a full-rate channel that must latch the same chip, index and count; also checked against worked values |
| `random` | twelve random channels, live writes, skips, void blocks and re-enables |

Run one case with `+case=NAME` (the end-of-run coverage checks then apply
only to that case), a seed with `+seed=N`, and print each visit and tick with
`+trace`. `+case=probe` runs one channel given by `+len`, `+dump`, `+base`,
`+init`, `+decim`, `+boc`, `+taps` and `+rate` (hex), and
`+case=probe +probe=2 +ahead=K` visits the block `K` blocks behind the fill
block.
