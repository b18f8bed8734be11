# Reference model

`sx_ref_pkg` is the one transaction-level model of the block. It is written
from the specification and follows the engine's arithmetic bit for bit, so a
unit or top-level bench can compare every NCO write, dump and tick latch
exactly. `sx_signal_pkg` makes the front-end samples. Both are plain classes
that compile with Verilator (`--timing`) and are listed in `dv/model/model.f`,
which must follow `rtl/common/sx_pkg.sv`.

## API

All types come from `sx_pkg`. Blocks and sample indices are `longint`.

### Code memory: `sx_ref_code_mem`

| member | use |
|---|---|
| `bit [31:0] word [CodeWords]` | global code memory contents |
| `write(int addr, bit [31:0] data)`, `read(int addr)` | host access, global word address |
| `place(int addr, bit chips[])` | store a code from global word `addr`, 32 chips a word |
| `chip(bit client, int code_split, int base, int j)` | chip `j` of the code at relative `base`, zero outside the partition |

### Sample store: `sx_ref_samples`

| member | use |
|---|---|
| `set(longint idx, raw_sample_t s)` | raw sample at an absolute sample index |
| `set_missing(longint idx, longint count)` | samples lost in a gap, every block holding one becomes void |
| `mark_void(longint block)`, `clear_void(longint block)` | void flag of a block (front-end restart) |
| `virtual raw(longint idx)` | raw sample, zero when missing |
| `virtual dec(longint j)` | decimated sample `j`, the sum of raw `4j .. 4j+3` |
| `virtual readable(longint block)` | not void and every sample present |
| `forget_before(longint idx)` | drop old samples in long runs |

A bench overrides `readable` when it knows more about the ring, for example
that a block has been overwritten because the engine is late.

### Engine: `sx_ref_engine`

`new(sx_ref_code_mem code, sx_ref_samples samples)`, with the field
`part_t part` (only `code_split` is used). `sx_ref_result visit(visit_t v)`
runs the seven visit steps on the context carried by `v` and returns the
result below. The pending bits come in `v.ctl`, and `v.short_group` marks the
short visit of a moved decimated channel.

| field of `sx_ref_result` | meaning |
|---|---|
| `nco_t nco` | state written back |
| `visit_mode_e mode` | compute, no-op or void |
| `sx_ref_dump dumps[$]` | the closed epoch, at most one per visit |
| `bit tick_valid`, `tick_latch_t tick` | tick latch when `v.tick` is set |

`sx_ref_dump` holds `dump_t d`, prints it with `sprint()` and encodes it with
`raw_record(bit gap, bit overrun, chan_t rel_chan)` as the 512-bit type 3
record, with the full epoch count and the skipped count in its header
(`overrun` is no longer part of the layout and is ignored). A pilot channel at
N = 4 has a second record, `raw_second_record(rel_chan)`, when
`has_second_record()` is set. `sx_ref_records::event_record(kind, count,
index, gap)` gives a type 5 record.

### Measurement tick: `sx_ref_tick`

`new(start, period)` for one client's tick. `index(k)` is the sample index of
tick `k` and `block(k)` its block. `first_number(last_posted_block)` gives the
first tick the scheduler issues when the enable lands after that block was
posted, because earlier ticks are skipped. `number_in(b0, b1, first, offset)`
finds the tick inside the raw samples of blocks `b0` to `b1` and its offset
from the first of them, which is what a visit over those blocks carries. The
state itself comes from `sx_ref_engine::visit` with `v.tick` set.
`record(latch, gen, rel_chan, k, index, gap)` encodes the type 1 record, and
`header_mask()` selects the bits that an invalid latch still defines.

For example, with a start of 1,000 and a period of 40,920, tick 2 falls on
sample 82,840 in block 323. A full-rate visit of block 323 carries it at
offset 152, and a decimated visit of blocks 320 to 323 at offset 920.

### Channel: `sx_ref_channel`

`new(int chan, bit client)`. It holds `gen`, `cfg_t cfg`, `ctl_t ctl`,
`nco_t nco`, `first_visit` and `is_enabled`.

| method | use |
|---|---|
| `bit write_reg(chan_reg_e word, bit [31:0] data, cmd_src_e src = SrcHost)` | channel page write; FREQ_HI and SLEW set their pending bits; 0 where the page answers SLVERR (field range, reserved bits, structural write while enabled, code outside `code_words_owned` when that is set) or the executor drops a control write of a source that does not own the control words (the loop owns them while the channel is enabled with LOOP[0] set, the host and the search otherwise) |
| `bit loop_write(word, data, gen_t gen)` | a loop engine write, dropped also when its generation is not the channel's |
| `enabled(gen_t gen)`, `disabled()` | enable sets the first-visit flag and both pending bits |
| `visit_t make_visit(block, tick, tick_offset, short_group)` | the visit the scheduler would issue |
| `sx_ref_result run(sx_ref_engine e, block, tick, tick_offset, short_group)` | visit, keep the new `nco`, clear the first-visit flag and both pending bits |

### Admission: `sx_ref_admission`

`part_t part` must be set first. `admit_e check_enable(int chan, cfg_t cfg,
ctl_t ctl)` applies the rules of the scheduler page in order without acting,
and `enable_chan` does the same and, when accepted, charges the cost, bumps
`gen[chan]` and picks the decimation phase (`phase[chan]`). `admit_e
disable_chan(int chan)` marks the channel draining until `drained(chan)`.
`owner(chan)`, `cost[2]` and the static `cfg_ok(cfg, ctl)` are public.

Each client has a rebalancer that follows the scheduler page step by step.
A decimated disable takes the channel out of its phase count, adds its
quarter unit to `held[client]` (which stays in `cost`) and plans. A plan
either releases the held units, when the client's phases are within one, or
picks the lowest enabled decimated channel of the fullest phase for the
emptiest (`move[client]`, state `BalanceWait`). While `balancing(client)` is
set every enable of the client is busy. The bench tells the model what the
scheduler did:

| method | event |
|---|---|
| `round_start(b)` | the round of block `b` starts; a waiting move whose old phase is `b mod 4` switches (`switch_move`), state `BalanceShort` |
| `switch_move(client, b)` | one client's move switches at round `b` |
| `short_issue(client)` | the short visit has been issued, so a disable of the mover no longer drops the move |
| `short_done(client)` | the short visit has written back, so the rebalancer plans again |
| `advance(b)` | rounds up to `b` in order, with each short visit issued in its round and written back before the next round starts |

`rebalance(client, moves)` gives the moves that the client's rebalancer will
make from its present state, in order, if no enable or disable comes in
between, and leaves the model as it is.

A disable of the mover before its short visit was issued drops the move and
plans again. Every move that switched is appended to `log` with its switch
round and the round of its short visit (`short_block`, the switch round plus
the phase distance, which assumes no span in between). `released[client]`
holds the units of the last release and `planned[client]` counts the moves
chosen, so a bench can see each step. `advance` is for a bench whose engine
keeps to the budget, where every visit of a round writes back before the
next block is posted. A bench with a random engine calls the other methods
from the visits and writebacks it sees.

### Search hand-over: `sx_ref_handover`

Set the detection's inputs from the result record and the job (`doppler`,
`fine`, `fine_valid`, `center_hz`, `job_rate`, `code_len`, `snap_start`,
`code_phase`, `start_block`) and call `project()` for `carr_word`,
`code_rate`, `init_chip` and `init_frac`. `words()` gives the eight words of
steps 9 to 16, RATE = 0 among them. `run(channel, admission)` plays steps 9
to 17 on the page model and the admission: `step` is 31 and the channel is
enabled when the hand-over completes, and otherwise `step`, `outcome` and
`undo_writes` name the refusal and the page is left as it was.

### Ideal path: `sx_ref_ideal`

`code_phase(cfg, ctl, idx)` in chips and `carr_phase(cfg, ctl, idx)` in
cycles give the double-precision phase of a channel with constant commands at
raw sample `idx`, for the error-bound checks.

### Tracking: `sx_ref_trk_pkg`

The discriminator and loop engine, from `doc/disc.rst` and `doc/loop.rst`.

| class | use |
|---|---|
| `sx_ref_shape` | `value(shape, tau)`: equations (2) to (4) of the correlator-array paper (CBOC with the plus sign); `replica(shape, tau)`: the shape against a BOC(1,1) replica; `pulse_corr(a, b, tau)`: exact correlation of two BOC(p,1) chip pulses |
| `sx_ref_intake` | one channel's interval rules; `add(dump_t)` returns the finished `sx_ref_interval` (sums, flags, `first`, whether it directly follows the previous one, previous prompt and whether the frequency is valid) or null; `disabled()` for a falling enable. It sees no dump lost to full intake slots and no interval lost while an earlier one waits |
| `sx_ref_disc` | `fixed(...)`: every result field bit for bit, through `cordic(x, y, four_quadrant)`; `code(u, n, eps, tol)`: the double-precision estimate on exact envelopes, with every outcome that a comparison within `tol` admits; `phase` and `freq` in double precision |
| `sx_ref_loop` | `configure(trk_cfg_t)`, `seed`, `update` in Hz and cycles, the lock detector and loss-of-lock count, and `settled_phase(rate)` under a Doppler-rate ramp; at an enable the seed is the interval's `carr_freq` (the written frequency plus RATE per visited block), with zero prompts for an invalid first interval |

### Signal: `sx_signal_pkg::sx_signal`

`new(sig_mode_e mode, longint seed)` with `mode` one of `SigNoisy`,
`SigClean` (no noise, amplitude in LSB), `SigConst` (`const_i`, `const_q`) and
`SigRandom` (uniform 4-bit values). `add_sat(sx_sat s)` takes up to twelve
satellites. An `sx_sat` has `code[]`, `sec[]`, `data_code[]`, `data[]`, `boc`,
`code_phase` (chips at sample 0), `chip_rate` (chips per second before
code Doppler, 1.023 MHz unless set), `doppler` (Hz), `doppler_rate` (Hz/s),
`carr_phase` (cycles), `cn0` (dB-Hz), `amplitude`, `mboc` (1 CBOC(6,1,1/11),
2 TMBOC(6,1,4/33) on chips 0, 4, 6 and 29 of every 33, for a BOC satellite)
and `end_time` (seconds, the satellite is gone from then on), and
`random_codes(rng, len, sec_len, data_len, with_data_code)` fills the codes.
`raw_sample_t sample(longint idx)` gives samples in any order above the last
`release_before(idx)`, and `begin_at(idx)` starts the sequence late. The band
limit is a 31-tap Hamming-windowed sinc with a cutoff of 7.5 MHz (15 MHz
two-sided), and without `scale` the noise after the filter is set to 2.5 LSB.

## Readings of the specification

Where the specification leaves a choice, the model takes the reading below.

| subject | model |
|---|---|
| tick latch of a visit that does not compute | `invalid` is set; the other fields hold the state at the visit start and are not compared |
| tick latch of a visit that spans and then computes | invalid, with the state after the span advance, which is compared |
| tick that no visit of a channel in the mask carried (its block was void) | invalid record, only its header is compared |
| saturated flag | set by a clamp of any of the twenty accumulators, reported or not |
| `skipped` in the NCO state | the count the epoch in progress will report, zero until a span or a forward slew crosses a boundary |
| span flag when a slew crosses a boundary | kept, because the new epoch still reports the skipped count of the span |
| N of an epoch opened by a span | the visit's configured N |
| span and void check in one visit | two separate span advances, whose skipped counts add up |
| commands on a no-op visit | applied, and the state is written back with them |
| gap at a block edge | a block is void only if it lost one of its own samples |
| data code length | the primary length, for the page's partition check |
