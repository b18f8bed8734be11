// Scheduler unit test: random commands from three sources, block posts and an
// engine with random delays, checked against the admission and channel model.

module tb_sched;
  import sx_pkg::*;
  import sx_ref_pkg::*;

  localparam int unsigned HalfPeriod = 873;
  localparam longint Never = 64'h7fff_ffff_ffff_ffff;

  // Events are judged this many cycles late, so the judge knows what the
  // engine saw a few cycles either side of a response.
  localparam int Defer = 12;

  // A move is planned a few cycles before the disable's response. The channel
  // changes phase at a later round start and then makes a short visit, and an
  // enable of the client is busy until the plan after that visit's writeback.
  // The plan takes its four cycles after the registered count compare, so a
  // release lands within ReleaseLag cycles of the disable's response or the
  // writeback.
  localparam int MoveSlack = 10;
  localparam int ReleaseLag = 5;

  // Pacing run
  localparam int PaceVisit = VisitCycles;
  localparam int PacePost = BlockSamples * 14;
  localparam int PaceWriteback = 40;
  localparam int PaceRounds = 6;

  typedef enum int {
    EvRsp,
    EvVisit,
    EvPost,
    EvWriteback
  } ev_kind_e;

  typedef struct {
    cmd_t   cmd;
    longint accept;
    int     lane;
  } sent_t;

  typedef struct {
    ev_kind_e kind;
    longint   at;
    sent_t    sent;
    rsp_t     rsp;
    visit_t   visit;
    post_t    post;
    chan_t    chan;
  } event_t;

  typedef struct {
    longint at;
    cfg_t   cfg;
    ctl_t   ctl;
  } snapshot_t;

  typedef struct {
    longint   at;
    int from;
    int       to;
    bit       short_seen;
    longint   short_at;
  } move_rec_t;

  typedef enum int {
    EngineOut,
    EngineIn,
    EngineUnsure
  } engine_state_e;

  // Clock, reset and bookkeeping
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint cycle = 0;
  int errors = 0;
  int resets = 0;
  longint max_cycles = 3_000_000;
  int num_episodes = 8;
  int episode_cycles = 40_000;
  int counts[string];
  bit stimulus_on = 1'b0;
  bit pace_mode = 1'b0;
  bit fill_mode = 1'b0;

  always #(HalfPeriod) clk = ~clk;

  // DUT ports
  part_t part;
  logic post_valid;
  post_t post;
  logic lost_valid;
  block_t lost_block;
  logic [2:0] cmd_valid;
  logic [2:0] cmd_ready;
  cmd_t [2:0] cmd;
  logic [2:0] rsp_valid;
  rsp_t rsp;
  logic visit_valid;
  logic visit_ready;
  visit_t visit;
  logic nco_wr_valid;
  chan_t nco_wr_chan;
  nco_t nco_wr_data;
  logic [NumChannels-1:0] enabled;
  logic [NumChannels-1:0] draining;
  logic [NumClients-1:0][QuarterW-1:0] cost;
  tick_cfg_t [NumClients-1:0] tick_cfg;
  logic tick_valid;
  tick_latch_t tick_latch;
  logic [NumClients-1:0] tick_batch_valid;
  tick_batch_t [NumClients-1:0] tick_batch;
  logic [NumClients-1:0][NumChannels-1:0] tick_batch_mask;
  logic [NumClients-1:0] tick_batch_done;
  logic tick_rd_en;
  chan_t tick_rd_chan;
  tick_entry_t tick_rd_data;

  sx_sched u_dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .part_i            (part),
      .post_valid_i      (post_valid),
      .post_i            (post),
      .lost_valid_o      (lost_valid),
      .lost_block_o      (lost_block),
      .cmd_valid_i       (cmd_valid),
      .cmd_ready_o       (cmd_ready),
      .cmd_i             (cmd),
      .rsp_valid_o       (rsp_valid),
      .rsp_o             (rsp),
      .visit_valid_o     (visit_valid),
      .visit_ready_i     (visit_ready),
      .visit_o           (visit),
      .nco_wr_valid_i    (nco_wr_valid),
      .nco_wr_chan_i     (nco_wr_chan),
      .nco_wr_data_i     (nco_wr_data),
      .enabled_o         (enabled),
      .draining_o        (draining),
      .cost_o            (cost),
      .tick_cfg_i        (tick_cfg),
      .tick_valid_i      (tick_valid),
      .tick_i            (tick_latch),
      .tick_batch_valid_o(tick_batch_valid),
      .tick_batch_o      (tick_batch),
      .tick_batch_mask_o (tick_batch_mask),
      .tick_batch_done_i (tick_batch_done),
      .tick_rd_en_i      (tick_rd_en),
      .tick_rd_chan_i    (tick_rd_chan),
      .tick_rd_data_o    (tick_rd_data)
  );

  // Model
  sx_ref_admission adm;
  sx_ref_channel ch[NumChannels];
  snapshot_t history[NumChannels][$];
  longint enable_time[NumChannels];
  longint disable_time[NumChannels];
  longint lock_time;
  move_rec_t moves[NumChannels][$];
  int round_max;
  longint pend_set[NumChannels][2][$];

  // Rebalancer timing around the model: when each client's current move was
  // planned, the round in which it must switch at the latest, whether its
  // short visit is waiting for its writeback, and the last release
  longint plan_at[2];
  longint must_switch[2];
  longint last_from[2];
  bit short_early[2];
  bit short_wb[2];
  longint release_at[2];
  int release_units[2];
  longint first_shown[longint];
  int last_write_chan = -1;
  chan_reg_e last_write_word;
  longint last_write_at;
  bit pend_maybe[NumChannels][2];

  // Command traffic
  cmd_t todo[3][$];
  sent_t outstanding[3][$];

  // Engine side
  longint vis_time[NumChannels][$];
  longint wb_time[NumChannels][$];
  nco_t last_wb[NumChannels];
  bit has_wb[NumChannels];
  chan_t wb_chan[$];
  longint wb_due[$];
  longint last_wb_cycle;
  longint last_accept;
  bit visit_shown;
  int ready_percent;
  int wb_delay_max;

  // Rounds
  event_t events[$];
  longint post_time[longint];
  bit visited[longint][int];
  longint cur_block;
  int cur_chan;
  longint next_block;
  longint last_post_cycle;
  int post_gap;
  post_t post_queue[$];
  bit lost_expected[longint];
  bit lost_reported[longint];

  // Pacing measurement
  longint pace_accepts[longint][$];

  `include "tb_sched_tick.svh"

  function automatic void fail(string message);
    $display("ERROR: cycle %0d: %s", cycle, message);
    errors++;
    if (errors >= 20) begin
      $fatal(1, "too many errors");
    end
  endfunction

  function automatic void check(bit condition, string message);
    if (!condition) begin
      fail(message);
    end
  endfunction

  function automatic void count(string name);
    if (counts.exists(name)) begin
      counts[name]++;
    end else begin
      counts[name] = 1;
    end
  endfunction

  function automatic int get_count(string name);
    return counts.exists(name) ? counts[name] : 0;
  endfunction

  // Register classes
  function automatic bit structural(chan_reg_e word);
    return word inside {RegMode, RegPrim, RegData, RegSec, RegDump, RegInitCode, RegInitFrac,
                        RegInitCarr, RegStart};
  endfunction

  function automatic bit word_ok(cmd_op_e op, chan_reg_e word);
    bit is_cfg;
    bit is_ctl;
    is_cfg = structural(word) || word inside {RegTrack, RegLoop, RegLoopBw};
    is_ctl = word inside {RegFreqLo, RegFreqHi, RegRate, RegCodeRate, RegSlew};
    if (op == OpCfgWrite || op == OpCfgRead) return is_cfg;
    return is_ctl;
  endfunction

  // Channel page as software reads it back
  function automatic logic [31:0] image(int c, chan_reg_e word);
    cfg_t g;
    ctl_t k;
    g = ch[c].cfg;
    k = ch[c].ctl;
    case (word)
      RegMode: return {29'b0, g.decim, g.pilot, g.boc};
      RegPrim: return {2'b0, g.prim_len_m1, 1'b0, g.prim_base};
      RegData: return {17'b0, g.data_base};
      RegSec: return {4'b0, g.sec_len_m1, 1'b0, g.sec_base};
      RegDump: return {18'b0, g.dump_len_m1};
      RegInitCode: return {4'b0, g.init_sec, 2'b0, g.init_chip};
      RegInitFrac: return g.init_frac;
      RegInitCarr: return g.init_carr;
      RegStart: return g.start_block;
      RegTrack: return {18'b0, g.coh_offset, g.rec_raw, g.coh_k, g.taps_n};
      RegLoop: return g.loop;
      RegLoopBw: return g.loop_bw;
      RegFreqLo: return k.carr_freq[31:0];
      RegFreqHi: return {16'b0, k.carr_freq[47:32]};
      RegRate: return k.carr_rate;
      RegCodeRate: return k.code_rate;
      RegSlew: return k.slew;
      default: return '0;
    endcase
  endfunction

  // A write applied to a channel page as the owner of its words, so only the
  // page's range checks decide. Ownership is judged by the bench itself, and
  // a control write leaves LOOP alone, so the page sees open loop for it.
  function automatic bit page_write(sx_ref_channel page, chan_reg_e word, logic [31:0] data);
    bit closed;
    bit taken;
    closed = page.cfg.loop.closed;
    if (word inside {RegFreqLo, RegFreqHi, RegRate, RegCodeRate, RegSlew}) begin
      page.cfg.loop.closed = 1'b0;
      taken = page.write_reg(word, data, SrcHost);
      page.cfg.loop.closed = closed;
      return taken;
    end
    return page.write_reg(word, data, closed ? SrcLoop : SrcHost);
  endfunction

  // Whether the port would pass this write on (the page's own range checks)
  function automatic bit page_accepts(int c, chan_reg_e word, logic [31:0] data);
    sx_ref_channel probe;
    probe = new(c, adm.owner(c));
    probe.cfg = ch[c].cfg;
    probe.ctl = ch[c].ctl;
    return page_write(probe, word, data);
  endfunction

  // The loop owns the control words of an enabled closed-loop channel, and the
  // host and the search own them otherwise
  function automatic bit loop_owns(int c);
    return adm.enabled[c] && ch[c].cfg.loop.closed;
  endfunction

  function automatic bit reserved_set(chan_reg_e word, logic [31:0] data);
    if (word == RegLoop) return data[31:28] != '0;
    if (word == RegLoopBw) return data[31:30] != '0;
    return 1'b0;
  endfunction

  // Engine occupancy of a channel around time t, from visits seen at the
  // output and writebacks sent. The scheduler commits a visit a few cycles
  // before it shows, so times close to an edge are left open.
  function automatic engine_state_e engine_state(int c, longint t);
    engine_state_e state;
    state = EngineOut;
    foreach (vis_time[c][k]) begin
      if (t >= vis_time[c][k] - 6 && t <= vis_time[c][k] + 1) return EngineUnsure;
      if (wb_time[c][k] != Never && t >= wb_time[c][k] - 1 && t <= wb_time[c][k] + 3) begin
        return EngineUnsure;
      end
      if (t > vis_time[c][k] && t < wb_time[c][k]) state = EngineIn;
    end
    return state;
  endfunction

  // The oldest move of c whose short visit has not been seen
  function automatic int open_move(int c);
    foreach (moves[c][i]) begin
      if (!moves[c][i].short_seen) return i;
    end
    return -1;
  endfunction

  // Whether c's round membership at t is open because of a move: the move
  // came after t, or its short visit had not been made well before t
  function automatic bit move_unsettled(int c, longint t);
    foreach (moves[c][i]) begin
      if (moves[c][i].at >= t - MoveSlack || !moves[c][i].short_seen ||
          moves[c][i].short_at >= t - MoveSlack) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Writeback time of the visit of c shown at t, Never while in the engine
  function automatic longint writeback_of(int c, longint t);
    foreach (vis_time[c][k]) begin
      if (vis_time[c][k] == t) return wb_time[c][k];
    end
    return -Never;
  endfunction

  // After a step of client k's rebalancer at t: a release or a new move
  function automatic void after_step(bit k, longint t, int planned_before, int held_before);
    if (!adm.balancing(k)) begin
      if (held_before > 0 && adm.held[k] == 0) begin
        release_at[k] = t;
        release_units[k] = adm.released[k];
        count("rebalance_release");
      end
      return;
    end
    if (adm.planned[k] != planned_before) begin
      move_rec_t m;
      int c;
      c = adm.move[k].chan;
      m.at = t;
      m.from = adm.move[k].from;
      m.to = adm.move[k].to;
      m.short_seen = 1'b0;
      m.short_at = 0;
      moves[c].push_back(m);
      if (moves[c].size() > 4) void'(moves[c].pop_front());
      plan_at[k] = t;
      must_switch[k] = -1;
      last_from[k] = -1;
      short_wb[k] = 1'b0;
      count("rebalance_move");
    end
  endfunction

  // The short visit of the client's move has written back, so its rebalancer
  // plans again
  function automatic void judge_writeback(int c, longint t);
    bit k;
    int planned_before;
    int held_before;
    k = adm.owner(c);
    if (!short_wb[k] || adm.move[k].chan != c) return;
    short_wb[k] = 1'b0;
    planned_before = adm.planned[k];
    held_before = adm.held[k];
    adm.short_done(k);
    if (adm.balancing(k)) count("replan_after_move");
    after_step(k, t, planned_before, held_before);
  endfunction

  // Block of a visit of c that shows within a few cycles of t among the
  // events not yet judged, which means it was issued before a disable
  // answered at t, or -1
  function automatic longint visit_follows(int c, longint t);
    foreach (events[i]) begin
      if (events[i].kind == EvVisit && int'(events[i].visit.chan) == c && events[i].at <= t + 8) begin
        return longint'(events[i].visit.block);
      end
    end
    return -1;
  endfunction

  // Whether a release of client k may have come after an enable's decision,
  // which falls in one cycle between its acceptance and its response
  function automatic bit release_open(bit k, longint accepted);
    return release_at[k] >= 0 && accepted < release_at[k] + ReleaseLag;
  endfunction

  // Pending bit check of one visit shown at t: a write well before the
  // visit must show, none may show without a write, and a write close to the
  // visit may go either way
  function automatic void judge_pending(int c, int which, bit shown, longint t);
    bit early;
    bit near;
    early = 1'b0;
    near  = 1'b0;
    foreach (pend_set[c][which][i]) begin
      if (pend_set[c][which][i] <= t - 8) early = 1'b1;
      else near = 1'b1;
    end
    if (early) begin
      check(shown, $sformatf("chan %0d: pending bit %0d clear after a write", c, which));
    end else if (!near && !pend_maybe[c][which]) begin
      check(!shown, $sformatf("chan %0d: pending bit %0d set without a write", c, which));
    end
    if (shown || early) begin
      pend_set[c][which].delete();
      pend_maybe[c][which] = near && !shown;
    end else begin
      pend_maybe[c][which] = 1'b0;
    end
    if (near && shown) pend_maybe[c][which] = 1'b1;
    count("pending_checked");
  endfunction

  function automatic void set_pending(int c, int which, longint t);
    pend_set[c][which].push_back(t);
  endfunction

  // Context word of each register, as the scheduler page lays them out
  function automatic int ctx_word_of(chan_reg_e word);
    case (word)
      RegMode, RegPrim, RegSec: return 0;
      RegData, RegDump, RegInitCode: return 1;
      RegInitFrac, RegInitCarr: return 2;
      RegStart, RegLoop: return 3;
      RegTrack, RegLoopBw: return 4;
      RegFreqLo, RegRate: return 5;
      RegFreqHi, RegSlew: return 6;
      RegCodeRate: return 7;
      default: return -1;
    endcase
  endfunction

  // Context without the pending bits, which the judge checks on their own
  function automatic ctl_t without_pending(ctl_t k);
    ctl_t value;
    value = k;
    value.carr_pending = 1'b0;
    value.slew_pending = 1'b0;
    return value;
  endfunction

  // Model reset for a new episode
  function automatic void model_reset(part_t new_part);
    adm = new();
    adm.part = new_part;
    adm.part.locked = 1'b0;
    for (int c = 0; c < NumChannels; c++) begin
      snapshot_t first;
      ch[c] = new(c, adm.owner(c));
      history[c].delete();
      first.at  = cycle;
      first.cfg = ch[c].cfg;
      first.ctl = ch[c].ctl;
      history[c].push_back(first);
      enable_time[c]  = -1;
      disable_time[c] = -1;
      moves[c].delete();
      vis_time[c].delete();
      wb_time[c].delete();
      has_wb[c] = 1'b0;
      for (int w = 0; w < 2; w++) begin
        pend_set[c][w].delete();
        pend_maybe[c][w] = 1'b0;
      end
    end
    for (int l = 0; l < 3; l++) begin
      todo[l].delete();
      outstanding[l].delete();
    end
    events.delete();
    post_time.delete();
    visited.delete();
    wb_chan.delete();
    wb_due.delete();
    pace_accepts.delete();
    post_queue.delete();
    lock_time = Never;
    plan_at = '{-Never, -Never};
    must_switch = '{-1, -1};
    last_from = '{-1, -1};
    short_early = '{1'b0, 1'b0};
    short_wb = '{1'b0, 1'b0};
    release_at = '{-1, -1};
    release_units = '{0, 0};
    first_shown.delete();
    cur_block = -1;
    cur_chan = -1;
    visit_shown = 1'b0;
    last_wb_cycle = 0;
    last_accept = 0;
  endfunction

  function automatic void push_snapshot(int c, longint t);
    snapshot_t s;
    s.at  = t;
    s.cfg = ch[c].cfg;
    s.ctl = ch[c].ctl;
    history[c].push_back(s);
    if (history[c].size() > 8) void'(history[c].pop_front());
  endfunction

  // Response judge, in execution order
  function automatic void judge_response(sent_t sent, rsp_t r, longint t);
    cmd_t k;
    int c;
    engine_state_e state;
    admit_e expected;
    longint executed;
    k = sent.cmd;
    c = int'(k.chan);
    state = engine_state(c, t);
    executed = t - 1;

    check(r.src == cmd_src_e'(sent.lane), $sformatf(
          "response source %0d for lane %0d", r.src, sent.lane));
    if (k.client != adm.owner(c)) begin
      check(r.status == AdmitRefused, $sformatf(
            "chan %0d: foreign client got %s", c, r.status.name()));
      count("refused_foreign");
      return;
    end
    // Search configuration writes and enables carry no generation
    if ((sent.lane == 1 || (sent.lane == 2 && k.op == OpCtlWrite)) && k.gen != adm.gen[c]) begin
      check(r.status == AdmitStale, $sformatf(
            "chan %0d: gen %0d against %0d got %s", c, k.gen, adm.gen[c], r.status.name()));
      count(sent.lane == 2 ? "stale_search" : "stale_command");
      return;
    end
    if (sent.lane == 2 && k.gen != adm.gen[c]) count("search_gen_ignored");

    case (k.op)
      OpStateRead: begin
        check(r.status == AdmitAccepted, "state read not accepted");
        check(r.data[0] == adm.enabled[c], $sformatf("chan %0d: STATE enabled %0d", c, r.data[0]));
        check(r.data[5:2] == adm.gen[c], $sformatf(
              "chan %0d: STATE gen %0d, model %0d", c, r.data[5:2], adm.gen[c]));
        check(r.data[31:8] == '0, "STATE reserved bits set");
        if (adm.enabled[c]) begin
          check(
              r.data[7:6] == (adm.decim[c] ? 2'(adm.phase[c]) : 2'd0) ||
                    (adm.decim[c] && move_unsettled(
              c, t)), $sformatf("chan %0d: STATE phase %0d, model %0d", c, r.data[7:6], adm.phase[c]
              ));
        end
        if (adm.enabled[c]) begin
          check(!r.data[1], $sformatf("chan %0d: enabled and draining", c));
        end else if (state != EngineUnsure) begin
          check(r.data[1] == (state == EngineIn), $sformatf(
                "chan %0d: STATE draining %0d", c, r.data[1]));
          if (state == EngineIn) count("state_draining");
        end
        count("state_read");
      end

      OpCfgWrite, OpCtlWrite: begin
        if (!word_ok(k.op, k.word) || reserved_set(k.word, k.data)) begin
          check(r.status == AdmitRefused, $sformatf(
                "chan %0d: %s of %s got %s", c, k.op.name(), k.word.name(), r.status.name()));
          count("refused_word");
        end else if (structural(
                k.word
            ) && (adm.enabled[c] || state == EngineIn ||
                  (state == EngineUnsure && r.status == AdmitBusy))) begin
          check(r.status == AdmitBusy, $sformatf(
                "chan %0d: structural %s while busy got %s", c, k.word.name(), r.status.name()));
          count(adm.enabled[c] ? "busy_write_enabled" : "busy_write_draining");
        end else if (k.op == OpCtlWrite && (sent.lane == 1) != loop_owns(c)) begin
          check(r.status == AdmitStale, $sformatf(
                "chan %0d: %s from lane %0d, enabled %0d, loop mode %0d got %s",
                c,
                k.word.name(),
                sent.lane,
                adm.enabled[c],
                ch[c].cfg.loop.closed,
                r.status.name()
                ));
          if (sent.lane != 1) count("control_dropped_closed");
          else if (adm.enabled[c]) count("control_dropped_open");
          else if (state == EngineIn) count("loop_dropped_draining");
          else if (state == EngineOut) count("loop_dropped_disabled");
        end else begin
          check(r.status == AdmitAccepted, $sformatf(
                "chan %0d: write %s got %s", c, k.word.name(), r.status.name()));
          if (k.op == OpCtlWrite && sent.lane != 1 && !adm.enabled[c] && ch[c].cfg.loop.closed)
            count(sent.lane == 2 ? "search_write_disabled_closed" : "host_write_disabled_closed");
          if (r.status == AdmitAccepted) begin
            check(page_write(ch[c], k.word, k.data), "the page refuses a write the bench sent");
            push_snapshot(c, t);
            count(structural(k.word) ? "write_structural" : "write_live");
            if (adm.enabled[c] && !structural(k.word)) count("write_live_enabled");
            if (k.word == RegFreqHi) count("write_freq_hi");
            if (k.word == RegSlew) count("write_slew");
            if (k.word inside {RegLoop, RegLoopBw}) count("write_loop");
            if (k.op == OpCtlWrite && sent.lane == 1) count("write_loop_lane");
            if (last_write_chan == c && last_write_word != k.word && ctx_word_of(
                    last_write_word
                ) == ctx_word_of(
                    k.word
                ) && t - last_write_at <= 12) begin
              count("rmw_same_word");
            end
            last_write_chan = c;
            last_write_word = k.word;
            last_write_at   = t;
            if (k.word == RegFreqHi) set_pending(c, 0, t);
            if (k.word == RegSlew) set_pending(c, 1, t);
          end
        end
      end

      OpCfgRead, OpCtlRead: begin
        if (!word_ok(k.op, k.word)) begin
          check(r.status == AdmitRefused, $sformatf(
                "chan %0d: %s of %s got %s", c, k.op.name(), k.word.name(), r.status.name()));
          count("refused_word");
        end else begin
          check(r.status == AdmitAccepted, "read not accepted");
          check(r.data == image(c, k.word), $sformatf(
                "chan %0d: %s reads %h, model %h", c, k.word.name(), r.data, image(c, k.word)));
          count("read");
        end
      end

      OpDisable: begin
        bit owner;
        bit moving;
        int planned_before;
        int held_before;
        owner  = adm.owner(c);
        moving = adm.balancing(owner) && adm.move[owner].chan == c;
        // A short visit that shows after the disable was issued before it,
        // so the move stands
        if (moving && adm.balance[owner] == BalanceWait && adm.enabled[c]) begin
          longint b;
          b = visit_follows(c, t);
          if (b >= 0 && int'(b % 4) == adm.move[owner].to && last_from[owner] >= 0) begin
            adm.switch_move(owner, last_from[owner]);
            adm.short_issue(owner);
            short_early[owner] = 1'b1;
            count("disable_after_short_issue");
          end
        end
        planned_before = adm.planned[owner];
        held_before = adm.held[owner];
        expected = adm.disable_chan(c);
        check(r.status == expected, $sformatf(
              "chan %0d: disable got %s, model %s", c, r.status.name(), expected.name()));
        if (expected == AdmitAccepted) begin
          ch[c].disabled();
          disable_time[c] = t;
          en_hist[c].push_back('{t, 1'b0});
          count("disable");
          if (adm.decim[c]) begin
            if (moving && open_move(
                    c
                ) >= 0 && !(adm.balancing(
                    owner
                ) && adm.move[owner].chan == c)) begin
              moves[c][open_move(c)].short_at   = t;
              moves[c][open_move(c)].short_seen = 1'b1;
              count("disable_of_moving");
            end else if (moving || held_before > 0) begin
              count("disable_during_move");
            end
            after_step(owner, t, planned_before, held_before + 1);
          end
        end else begin
          count("disable_idle");
        end
      end

      OpEnable: begin
        bit owner;
        int charge;
        if (lock_time != Never && executed >= lock_time - 2 && executed <= lock_time + 2) begin
          adm.part.locked = r.status != AdmitNotLocked;
        end else begin
          adm.part.locked = lock_time != Never && executed > lock_time;
        end
        owner = adm.owner(c);
        if (!adm.enabled[c] && state == EngineUnsure) begin
          adm.draining[c] = r.status == AdmitBusy && !adm.balancing(owner);
        end else begin
          adm.draining[c] = state == EngineIn;
        end
        charge   = ch[c].cfg.decim ? int'(DecimatedCost) : int'(FullRateCost);
        expected = adm.check_enable(c, ch[c].cfg, ch[c].ctl);
        // A release within the enable's time may have come after its
        // decision: busy for the owner, over total for the other client
        if (release_open(owner, sent.accept) || release_open(!owner, sent.accept)) begin
          count("enable_window");
          if (r.status != expected && r.status == AdmitBusy && release_open(
                  owner, sent.accept
              ) && expected != AdmitNotLocked) begin
            count("enable_window_busy");
            count("enable_AdmitBusy");
            return;
          end
          if (r.status != expected && r.status == AdmitOverTotal && expected == AdmitAccepted &&
              release_open(
                  !owner, sent.accept
              ) && adm.cost[0] + adm.cost[1] + release_units[!owner] + charge >
                  int'(TotalQuarters)) begin
            count("enable_window_over_total");
            count("enable_AdmitOverTotal");
            return;
          end
        end
        if (expected == AdmitBusy && adm.balancing(
                owner
            ) && !adm.enabled[c] && !adm.draining[c]) begin
          count("enable_busy_rebalance");
        end
        expected = adm.enable_chan(c, ch[c].cfg, ch[c].ctl);
        check(r.status == expected, $sformatf(
              "chan %0d: enable got %s, model %s (cost %0d/%0d, held %0d/%0d)",
              c,
              r.status.name(),
              expected.name(),
              adm.cost[0],
              adm.cost[1],
              adm.held[0],
              adm.held[1]
              ));
        if (expected == AdmitAccepted) begin
          ch[c].enabled(adm.gen[c]);
          enable_time[c] = t;
          en_hist[c].push_back('{t, 1'b1});
          set_pending(c, 0, t);
          set_pending(c, 1, t);
          if (adm.decim[c]) count("enable_decimated");
          if (sent.lane == 2) count("enable_handover");
        end
        if (expected == AdmitBusy && !adm.enabled[c] && adm.draining[c]) begin
          count("enable_busy_draining");
        end
        count($sformatf("enable_%s", expected.name()));
      end

      default: begin
        check(r.status == AdmitRefused, "unknown operation not refused");
        count("refused_op");
      end
    endcase
  endfunction

  // Round membership: every channel enabled from before the post until now
  // and in phase must have been visited for that block
  function automatic void check_round(longint b);
    if (lost_expected.exists(b)) begin
      check(!visited.exists(b), $sformatf("visit for block %0d, whose post was lost", b));
      return;
    end
    for (int c = 0; c < NumChannels; c++) begin
      if (adm.enabled[c] && enable_time[c] >= 0 && enable_time[c] < post_time[b] - 2 &&
          (!adm.decim[c] || (adm.phase[c] == int'(b % 4) && !move_unsettled(
              c, post_time[b]
          )))) begin
        check(visited.exists(b) && visited[b].exists(c), $sformatf(
              "chan %0d missing from the round of block %0d", c, b));
      end
    end
    count("round_checked");
  endfunction

  longint last_checked;

  function automatic void close_rounds(longint limit);
    foreach (post_time[b]) begin
      if (b > last_checked && b < limit) begin
        check_round(b);
        last_checked = b;
      end
    end
  endfunction

  // Visit judge
  function automatic void judge_visit(visit_t v, longint t);
    int c;
    longint b;
    int base;
    bit matched;
    c = int'(v.chan);
    b = longint'(v.block);

    if (b != cur_block) begin
      check(cur_block < 0 || b > cur_block, $sformatf("block %0d after block %0d", b, cur_block));
      close_rounds(b);
      cur_block = b;
      cur_chan = -1;
      first_shown[b] = t;
    end
    check(c > cur_chan, $sformatf("chan %0d after chan %0d in block %0d", c, cur_chan, b));
    cur_chan = c;
    check(post_time.exists(b), $sformatf("visit for block %0d, which was not posted", b));
    visited[b][c] = 1'b1;

    check(v.client == adm.owner(c), $sformatf("chan %0d: visit client %0d", c, v.client));
    check(adm.enabled[c] || disable_time[c] >= t - 8, $sformatf("chan %0d: visit while disabled", c
          ));
    check(v.gen == adm.gen[c], $sformatf("chan %0d: visit gen %0d, model %0d", c, v.gen, adm.gen[c]
          ));
    check(v.init == ch[c].first_visit, $sformatf("chan %0d: init flag %0d", c, v.init));
    if (v.init) count("visit_init");
    ch[c].first_visit = 1'b0;
    if (adm.decim[c]) begin
      bit k;
      int m;
      k = adm.owner(c);
      m = open_move(c);
      if (adm.balancing(
              k
          ) && adm.move[k].chan == c && (!adm.short_issued[k] || short_early[k])) begin
        int from;
        int to;
        int d;
        from = adm.move[k].from;
        to = adm.move[k].to;
        d = (to - from + 4) % 4;
        // The channel keeps its old phase until a round of that phase starts
        // after the plan, and its first visit in the new phase is short
        if (int'(b % 4) == to) begin
          check(v.short_group, $sformatf("chan %0d: first visit in phase %0d not short", c, to));
          check(last_from[k] >= 0 && first_shown[last_from[k]] >= plan_at[k] - MoveSlack, $sformatf(
                "chan %0d: switched in round %0d, which began before the plan at %0d",
                c,
                last_from[k],
                plan_at[k]
                ));
          adm.switch_move(k, last_from[k]);
          adm.short_issue(k);
          short_early[k] = 1'b0;
          short_wb[k] = 1'b1;
          if (m >= 0) begin
            moves[c][m].short_seen = 1'b1;
            moves[c][m].short_at   = t;
          end
          count("visit_short");
        end else begin
          check(!v.short_group, $sformatf("chan %0d: short visit in block %0d", c, b));
          check(int'(b % 4) == from && adm.balance[k] == BalanceWait, $sformatf(
                "chan %0d: visit in block %0d while moving from phase %0d to %0d", c, b, from, to));
          check(must_switch[k] < 0, $sformatf(
                "chan %0d: still in phase %0d after the round of block %0d", c, from, must_switch[k]
                ));
          last_from[k] = b;
          if (post_time.exists(b) && post_time[b] > plan_at[k] + MoveSlack) begin
            must_switch[k] = b;
            count("move_switch_timed");
          end
        end
      end else begin
        check(!v.short_group, $sformatf(
              "chan %0d: short visit in block %0d (client %0d %s, chan %0d, issued %0d)",
              c,
              b,
              k,
              adm.balance[k].name(),
              adm.move[k].chan,
              adm.short_issued[k]
              ));
        check(int'(b % 4) == adm.phase[c], $sformatf(
              "chan %0d: decimated visit in block %0d, phase %0d", c, b, adm.phase[c]));
      end
      count("visit_decimated");
    end else begin
      check(!v.short_group, $sformatf("chan %0d: short visit of a full-rate channel", c));
    end
    check(tick_ever[v.client] || (!v.tick && v.tick_offset == '0), $sformatf(
          "chan %0d: tick on a visit while the client's tick was never enabled", c));

    // Context: the one in effect a few cycles before the visit showed
    base = 0;
    foreach (history[c][i]) begin
      if (history[c][i].at <= t - 6) base = i;
    end
    matched = 1'b0;
    for (int i = base; i < history[c].size(); i++) begin
      if (history[c][i].at <= t && history[c][i].cfg == v.cfg && without_pending(
              history[c][i].ctl
          ) == without_pending(
              v.ctl
          )) begin
        matched = 1'b1;
      end
    end
    check(matched, $sformatf("chan %0d: visit context differs from the model", c));
    judge_pending(c, 0, v.ctl.carr_pending, t);
    judge_pending(c, 1, v.ctl.slew_pending, t);
    count("visit");
  endfunction

  function automatic void judge_events(longint upto);
    while (events.size() > 0 && events[0].at <= upto) begin
      event_t e;
      e = events.pop_front();
      case (e.kind)
        EvRsp:       judge_response(e.sent, e.rsp, e.at);
        EvVisit:     judge_visit(e.visit, e.at);
        EvWriteback: judge_writeback(int'(e.chan), e.at);
        default:     ;
      endcase
    end
  endfunction

  // Stimulus values
  function automatic logic [13:0] biased_len_m1();
    case ($urandom_range(
        6
    ))
      0: return 14'd63;
      1: return 14'd1022;
      2: return 14'd4091;
      3: return 14'd10229;
      4: return 14'd16383;
      5: return 14'd2045;
      default: return 14'($urandom_range(16383, 63));
    endcase
  endfunction

  function automatic logic [31:0] track_value();
    logic [31:0] value;
    value = '0;
    value[2:0] = 3'($urandom_range(4, 2));
    value[7:3] = 5'($urandom_range(20, 1));
    value[8] = 1'($urandom_range(1));
    return value;
  endfunction

  function automatic logic [31:0] random_value(chan_reg_e word);
    logic [31:0] value;
    value = '0;
    case (word)
      RegMode: value[2:0] = 3'($urandom_range(7));
      RegPrim: begin
        value[14:0]  = 15'($urandom);
        value[29:16] = biased_len_m1();
      end
      RegData: value[14:0] = 15'($urandom);
      RegSec: begin
        value[14:0]  = 15'($urandom);
        value[27:16] = 12'($urandom_range(1) ? 0 : $urandom_range(4095));
      end
      RegDump: value[13:0] = $urandom_range(1) ? 14'd1022 : 14'($urandom);
      RegInitCode: begin
        value[13:0]  = 14'($urandom_range(200));
        value[27:16] = 12'($urandom_range(3));
      end
      RegTrack: value = track_value();
      RegLoop: begin
        value[27:0] = 28'($urandom);
        value[0] = $urandom_range(2) == 0;
      end
      RegLoopBw: value[29:0] = 30'($urandom);
      RegFreqHi: value[15:0] = 16'($urandom);
      RegCodeRate: value[26:0] = 27'($urandom);
      default: value = $urandom;
    endcase
    return value;
  endfunction

  function automatic cmd_t make_cmd(int lane, cmd_op_e op, int c, chan_reg_e word,
                                    logic [31:0] data);
    cmd_t k;
    k = '0;
    k.src = cmd_src_e'(lane);
    k.op = op;
    k.chan = chan_t'(c);
    k.client = adm.owner(c);
    k.word = word;
    k.gen = adm.gen[c];
    k.data = data;
    return k;
  endfunction

  function automatic void push_write(int lane, int c, chan_reg_e word, logic [31:0] data);
    if (page_accepts(c, word, data)) begin
      todo[lane].push_back(
          make_cmd(lane, word_ok(OpCfgWrite, word) ? OpCfgWrite : OpCtlWrite, c, word, data));
    end
  endfunction

  function automatic int hot_channel();
    if ($urandom_range(1)) return $urandom_range(7) * 16 + 3;
    return $urandom_range(NumChannels - 1);
  endfunction

  function automatic int enabled_channel();
    int list[$];
    for (int c = 0; c < NumChannels; c++) begin
      if (adm.enabled[c]) list.push_back(c);
    end
    if (list.size() == 0) return hot_channel();
    return list[$urandom_range(list.size()-1)];
  endfunction

  function automatic int disable_channel();
    int list[$];
    for (int k = 0; k < NumChannels; k++) begin
      if (adm.enabled[k]) list.push_back(k);
    end
    if (list.size() != 0) return list[$urandom_range(list.size()-1)];
    return hot_channel();
  endfunction

  // A page set up to pass or, sometimes, to break one limit, then an enable
  function automatic void push_setup(int c, bit enable);
    int len;
    int dump;
    int divisors[$];
    int sec_len;
    int init_chip;
    int init_sec;
    logic [31:0] value;

    len = int'(biased_len_m1()) + 1;
    for (int d = 32; d <= len; d++) begin
      if (len % d == 0) divisors.push_back(d);
    end
    dump = divisors.size() > 0 ? divisors[$urandom_range(divisors.size()-1)] : 32;
    sec_len = $urandom_range(1) ? 1 : $urandom_range(4096, 1);
    init_chip = $urandom_range(len - 1);
    init_sec = $urandom_range(sec_len - 1);

    if ($urandom_range(99) < (fill_mode ? 5 : 20)) begin
      case ($urandom_range(
          5
      ))
        0: len = $urandom_range(63, 33);
        1: dump = $urandom_range(31, 1);
        2: dump = len < 16384 ? len + 1 : 31;
        3: if (len % (dump + 1) != 0 && dump < len) dump = dump + 1;
        4: init_chip = len + $urandom_range(3);
        default: init_sec = sec_len;
      endcase
      if (init_chip > 16383) init_chip = 16383;
      if (init_sec > 4095) init_sec = 4095;
    end

    value = '0;
    value[0] = 1'($urandom_range(1));
    value[1] = 1'($urandom_range(1));
    value[2] = $urandom_range(99) < (fill_mode ? 5 : 35);
    push_write(0, c, RegMode, value);
    value = '0;
    value[14:0] = 15'($urandom);
    value[29:16] = 14'(len - 1);
    push_write(0, c, RegPrim, value);
    push_write(0, c, RegData, random_value(RegData));
    value = '0;
    value[14:0] = 15'($urandom);
    value[27:16] = 12'(sec_len - 1);
    push_write(0, c, RegSec, value);
    push_write(0, c, RegDump, 32'(dump - 1));
    value = '0;
    value[13:0] = 14'(init_chip);
    value[27:16] = 12'(init_sec);
    push_write(0, c, RegInitCode, value);
    if ($urandom_range(1)) push_write(0, c, RegInitFrac, $urandom);
    if ($urandom_range(1)) push_write(0, c, RegStart, $urandom);
    if ($urandom_range(9) != 0) push_write(0, c, RegTrack, track_value());
    if ($urandom_range(1)) push_write(0, c, RegFreqHi, random_value(RegFreqHi));
    if (enable) todo[0].push_back(make_cmd(0, OpEnable, c, RegMode, '0));
  endfunction

  function automatic void gen_host();
    int c;
    chan_reg_e word;
    chan_reg_e words[$];
    cmd_t k;
    words = '{
        RegMode,
        RegPrim,
        RegData,
        RegSec,
        RegDump,
        RegInitCode,
        RegInitFrac,
        RegInitCarr,
        RegStart,
        RegTrack,
        RegLoop,
        RegLoop,
        RegLoopBw,
        RegFreqLo,
        RegFreqHi,
        RegRate,
        RegCodeRate,
        RegSlew
    };
    c = hot_channel();
    word = words[$urandom_range(words.size()-1)];
    case ($urandom_range(
        21
    ))
      0, 1, 2, 3, 4: begin
        if (adm.enabled[c]) c = $urandom_range(NumChannels - 1);
        push_setup(c, 1'b1);
      end
      5, 6: begin
        if (!fill_mode) todo[0].push_back(make_cmd(0, OpDisable, disable_channel(), RegMode, '0));
      end
      7: begin
        c = disable_channel();
        todo[0].push_back(make_cmd(0, OpDisable, c, RegMode, '0));
        if ($urandom_range(1)) todo[0].push_back(make_cmd(0, OpStateRead, c, RegState, '0));
        todo[0].push_back(make_cmd(0, OpEnable, c, RegMode, '0));
      end
      8: todo[0].push_back(make_cmd(0, OpEnable, c, RegMode, '0));
      9, 10: push_write(0, c, word, random_value(word));
      11: push_write(0, enabled_channel(), word, random_value(word));
      12, 13: begin
        todo[0].push_back(make_cmd(0, word_ok(OpCfgRead, word) ? OpCfgRead : OpCtlRead, c, word, '0
                          ));
      end
      14, 15: todo[0].push_back(make_cmd(0, OpStateRead, c, RegState, '0));
      16: begin
        k = make_cmd(0, cmd_op_e'($urandom_range(3)), c, word, random_value(word));
        if (word inside {RegLoop, RegLoopBw} && $urandom_range(1)) k.data[31] = 1'b1;
        if ($urandom_range(3) == 0) k.word = chan_reg_e'(6'h3f);
        if ($urandom_range(3) == 0) k.op = cmd_op_e'(3'd7);
        todo[0].push_back(k);
      end
      17: begin
        k = make_cmd(0, cmd_op_e'($urandom_range(6)), c, word, random_value(word));
        k.client = !k.client;
        todo[0].push_back(k);
      end
      // Two registers of one context word back to back
      18, 19: begin
        chan_reg_e pairs[5][2];
        int pick;
        pairs = '{
            '{RegFreqLo, RegRate},
            '{RegFreqHi, RegSlew},
            '{RegTrack, RegLoopBw},
            '{RegStart, RegLoop},
            '{RegMode, RegPrim}
        };
        pick = $urandom_range(4);
        c = $urandom_range(1) ? enabled_channel() : c;
        push_write(0, c, pairs[pick][0], random_value(pairs[pick][0]));
        push_write(0, c, pairs[pick][1], random_value(pairs[pick][1]));
        if ($urandom_range(1)) begin
          todo[0].push_back(
              make_cmd(
              0, word_ok(OpCfgRead, pairs[pick][0]) ? OpCfgRead : OpCtlRead, c, pairs[pick][0], '0
              ));
        end
      end
      default: begin
        if (!part.locked) todo[0].push_back(make_cmd(0, OpEnable, c, RegMode, '0));
        else push_setup(c, 1'b0);
      end
    endcase
  endfunction

  function automatic void stale_maybe(ref cmd_t k, input int percent);
    if ($urandom_range(99) < percent) k.gen = k.gen + gen_t'($urandom_range(15, 1));
  endfunction

  function automatic void gen_loop();
    int c;
    cmd_t k;
    chan_reg_e words[$];
    chan_reg_e word;
    logic [31:0] value;
    words = '{RegFreqLo, RegFreqHi, RegRate, RegCodeRate, RegSlew, RegSlew, RegFreqHi, RegTrack};
    c = $urandom_range(3) == 0 ? hot_channel() : enabled_channel();
    word = words[$urandom_range(words.size()-1)];
    if ($urandom_range(19) == 0) word = RegDump;
    value = random_value(word);
    if (!page_accepts(c, word, value)) return;
    k = make_cmd(1, word_ok(OpCfgWrite, word) ? OpCfgWrite : OpCtlWrite, c, word, value);
    if ($urandom_range(9) == 0) k.op = OpStateRead;
    stale_maybe(k, 15);
    todo[1].push_back(k);
  endfunction

  function automatic void gen_search();
    int   c;
    cmd_t k;
    c = hot_channel();
    if ($urandom_range(3) == 0) begin
      push_setup(c, 1'b0);
      return;
    end
    k = make_cmd(2, OpEnable, c, RegMode, '0);
    if ($urandom_range(4) == 0) k = make_cmd(2, OpCtlWrite, c, RegFreqHi, random_value(RegFreqHi));
    stale_maybe(k, 20);
    todo[2].push_back(k);
  endfunction

  // Per-channel order: nothing older to the same channel may still be waiting
  function automatic void check_order(sent_t s);
    for (int l = 0; l < 3; l++) begin
      foreach (outstanding[l][i]) begin
        sent_t o;
        o = outstanding[l][i];
        if (o.cmd.chan == s.cmd.chan) begin
          check(o.accept > s.accept || (o.accept == s.accept && l > s.lane), $sformatf(
                "chan %0d: lane %0d answered before lane %0d, which arrived first",
                s.cmd.chan,
                s.lane,
                l
                ));
        end
      end
    end
  endfunction

  function automatic nco_t random_nco();
    logic [$bits(nco_t)+31:0] bits;
    for (int i = 0; i < $bits(nco_t); i += 32) bits[i+:32] = $urandom;
    return nco_t'(bits[$bits(nco_t)-1:0]);
  endfunction

  // Reset checks, monitors and drivers
  int present_percent = 70;
  int host_percent = 20;
  int loop_percent = 5;
  int search_percent = 2;
  bit posting = 1'b0;
  int visits_in_round;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle >= max_cycles) $fatal(1, "watchdog: no finish after %0d cycles", cycle);

    if (!rst_n) begin
      check(cmd_ready == '0, "command ready during reset");
      check(!visit_valid, "visit valid during reset");
      check(rsp_valid == '0, "response during reset");
      cmd_valid <= '0;
      post_valid <= 1'b0;
      visit_ready <= 1'b0;
      nco_wr_valid <= 1'b0;
      tick_valid <= 1'b0;
      tick_batch_done <= '0;
      tick_rd_en <= 1'b0;
    end else begin
      tick_monitor();
      tick_drive();

      // Command lanes
      for (int l = 0; l < 3; l++) begin
        if (cmd_valid[l] && cmd_ready[l]) begin
          sent_t s;
          s.cmd = cmd[l];
          s.accept = cycle;
          s.lane = l;
          outstanding[l].push_back(s);
          void'(todo[l].pop_front());
        end
        if (!(cmd_valid[l] && !cmd_ready[l])) begin
          if (todo[l].size() > 0 && $urandom_range(99) < present_percent) begin
            cmd_valid[l] <= 1'b1;
            cmd[l] <= todo[l][0];
          end else begin
            cmd_valid[l] <= 1'b0;
          end
        end
        if (outstanding[l].size() > 0 && cycle - outstanding[l][0].accept > 2000) begin
          fail($sformatf("lane %0d: no response for %0d cycles", l, cycle - outstanding[l][0].accept
               ));
          void'(outstanding[l].pop_front());
        end
      end

      // Responses
      for (int l = 0; l < 3; l++) begin
        if (rsp_valid[l]) begin
          if (outstanding[l].size() == 0) begin
            fail($sformatf("lane %0d: response without a command", l));
          end else begin
            event_t e;
            e.kind = EvRsp;
            e.at   = cycle;
            e.sent = outstanding[l].pop_front();
            e.rsp  = rsp;
            check_order(e.sent);
            events.push_back(e);
          end
        end
      end

      // Writebacks seen by the scheduler
      if (nco_wr_valid) begin
        int c;
        c = int'(nco_wr_chan);
        check(wb_time[c].size() > 0 && wb_time[c][$] == Never, "writeback of an idle channel");
        if (wb_time[c].size() > 0) wb_time[c][$] = cycle;
        last_wb[c] = nco_wr_data;
        has_wb[c]  = 1'b1;
        begin
          event_t e;
          e.kind = EvWriteback;
          e.at   = cycle;
          e.chan = nco_wr_chan;
          events.push_back(e);
        end
      end

      // Visits
      if (visit_valid && !visit_shown) begin
        int c;
        event_t e;
        c = int'(visit.chan);
        check(wb_time[c].size() == 0 || wb_time[c][$] != Never, $sformatf(
              "chan %0d: visit while its previous visit is in the engine", c));
        if (has_wb[c]) begin
          check(visit.nco == last_wb[c], $sformatf(
                "chan %0d: NCO state is not the last writeback", c));
          count("visit_nco");
        end
        vis_time[c].push_back(cycle);
        wb_time[c].push_back(Never);
        tick_seen[c].push_back('{cycle, visit});
        if (vis_time[c].size() > 4) begin
          void'(vis_time[c].pop_front());
          void'(wb_time[c].pop_front());
        end
        e.kind = EvVisit;
        e.at = cycle;
        e.visit = visit;
        events.push_back(e);
        visit_shown = 1'b1;
      end
      if (visit_valid && visit_ready) begin
        visit_shown = 1'b0;
        last_accept = cycle;
        wb_chan.push_back(visit.chan);
        wb_visit.push_back(visit);
        wb_due.push_back(cycle + (pace_mode ? PaceWriteback : $urandom_range(wb_delay_max, 1)));
        if (pace_mode) pace_accepts[longint'(visit.block)].push_back(cycle);
        if (pace_mode && visit.tick) count("pace_tick_visit");
      end

      // Engine
      if (pace_mode) begin
        visit_ready <= cycle + 1 - last_accept >= PaceVisit;
      end else begin
        visit_ready <= $urandom_range(99) < ready_percent;
      end
      nco_wr_valid <= 1'b0;
      if (wb_chan.size() > 0 && wb_due[0] <= cycle + 1 && cycle + 1 - last_wb_cycle >= 2) begin
        visit_t done_visit;
        nco_t   done_nco;
        nco_wr_valid <= 1'b1;
        done_visit = wb_visit.pop_front();
        done_nco = random_nco();
        done_nco.next_block = engine_next_block(done_visit);
        nco_wr_chan <= wb_chan.pop_front();
        nco_wr_data <= done_nco;
        void'(wb_due.pop_front());
        if (done_visit.tick) begin
          latch_queue.push_back(done_visit);
          latch_due.push_back(cycle + 3);
        end
        last_wb_cycle = cycle + 1;
      end

      // Posts
      if (post_valid && !post.span) post_time[longint'(post.block)] = cycle;
      if (lost_valid) begin
        check(lost_expected.exists(longint'(lost_block)) && !lost_reported.exists(
              longint'(lost_block)), $sformatf(
              "lost post of block %0d reported out of turn", lost_block));
        lost_reported[longint'(lost_block)] = 1'b1;
        count("post_lost");
      end
      post_valid <= 1'b0;
      if (post_queue.size() > 0) begin
        post_valid <= 1'b1;
        post <= post_queue.pop_front();
      end else if (posting) begin
        if (pace_mode) begin
          if (cycle + 1 - last_post_cycle >= PacePost) begin
            post_valid <= 1'b1;
            post <= '{block: block_t'(next_block), count: '0, span: 1'b0};
            next_block++;
            last_post_cycle = cycle + 1;
          end
        end else if (cycle - last_post_cycle >= post_gap && u_dut.u_round.post_count < 2) begin
          // Stimulus only: the bench keeps the post queue from overflowing
          post_valid <= 1'b1;
          if ($urandom_range(9) == 0) begin
            int span_count;
            span_count = $urandom_range(5, 1);
            post <= '{block: block_t'(next_block), count: block_t'(span_count), span: 1'b1};
            next_block += span_count;
          end else begin
            post <= '{block: block_t'(next_block), count: '0, span: 1'b0};
            next_block++;
          end
          last_post_cycle = cycle;
          post_gap = $urandom_range(1500, 100);
        end
      end

      // New traffic
      if (stimulus_on) begin
        if (todo[0].size() < 4 && $urandom_range(99) < host_percent) gen_host();
        if (todo[1].size() < 2 && $urandom_range(99) < loop_percent) gen_loop();
        if (todo[2].size() < 2 && $urandom_range(99) < search_percent) gen_search();
      end

      if (u_dut.u_ctx.cmd_write_i && !u_dut.u_ctx.cmd_write_done_o && u_dut.u_ctx.ready_o) begin
        count("rmw_held_by_visit");
      end

      judge_events(cycle - Defer);
    end
  end

  // Sequences
  task automatic reset_with(part_t new_part);
    #($urandom_range(2 * HalfPeriod - 2, 1));
    rst_n = 1'b0;
    resets++;
    stimulus_on = 1'b0;
    posting = 1'b0;
    repeat ($urandom_range(4, 2)) @(posedge clk);
    part = new_part;
    tick_cfg = '0;
    model_reset(new_part);
    tick_reset();
    last_checked = -1;
    // A command waits on every lane, so each is offered in the first cycle
    for (int l = 0; l < 3; l++) begin
      todo[l].push_back(make_cmd(l, OpStateRead, $urandom_range(NumChannels - 1), RegState, '0));
      cmd[l] = todo[l][0];
    end
    cmd_valid = 3'b111;
    #($urandom_range(2 * HalfPeriod - 2, 1));
    rst_n = 1'b1;
    wait (todo[0].size() + todo[1].size() + todo[2].size() == 0);
    count("first_cycle_access");
  endtask

  task automatic quiet_end();
    int idle;
    stimulus_on = 1'b0;
    posting = 1'b0;
    idle = 0;
    while (idle < 400) begin
      @(posedge clk);
      if (todo[0].size() + todo[1].size() + todo[2].size() + outstanding[0].size() +
          outstanding[1].size() + outstanding[2].size() == 0 && wb_chan.size() == 0 &&
          !visit_valid && u_dut.u_round.post_count == 0) begin
        idle++;
      end else begin
        idle = 0;
      end
    end
    judge_events(Never);
    close_rounds(Never);
  endtask

  function automatic part_t random_part(bit oversubscribed);
    part_t p;
    int quota0;
    int quota1;
    p = '0;
    case ($urandom_range(
        5
    ))
      0: p.chan_split = 8'd0;
      1: p.chan_split = 8'd128;
      2: p.chan_split = 8'd64;
      default: p.chan_split = 8'($urandom_range(128));
    endcase
    quota0 = $urandom_range(376);
    quota1 = 376 - quota0 - $urandom_range(40);
    if (quota1 < 0) quota1 = 0;
    if (oversubscribed) begin
      quota0 = $urandom_range(376, 200);
      quota1 = $urandom_range(376, 200);
      p.chan_split = 8'($urandom_range(72, 56));
    end
    p.quota0 = QuarterW'(quota0);
    p.quota1 = QuarterW'(quota1);
    p.code_split = 16'($urandom_range(32768));
    return p;
  endfunction

  task automatic lock_now();
    part.locked <= 1'b1;
    lock_time = cycle;
  endtask

  // Pacing: a 94-unit load with uneven phases gives rounds of 95 visits, and
  // the engine takes one every 36 cycles
  task automatic pacing_run();
    part_t p;
    int decimated[$];
    p = '0;
    p.chan_split = 8'd64;
    p.quota0 = 9'd186;
    p.quota1 = 9'd190;
    p.code_split = 16'd16384;
    reset_with(p);
    pace_mode = 1'b1;
    @(posedge clk);
    lock_now();
    decimated = '{0, 1, 64, 65};
    for (int c = 0; c < NumChannels; c++) begin
      bit decim;
      if (!((c < 48) || (c >= 64 && c < 113))) continue;
      decim = c inside {decimated};
      push_write(0, c, RegMode, {29'b0, decim, 2'b0});
      push_write(0, c, RegPrim, {2'b0, 14'd1022, 16'h0000});
      push_write(0, c, RegDump, 32'd1022);
      push_write(0, c, RegTrack, {23'b0, 1'b0, 5'd1, 3'd2});
      todo[0].push_back(make_cmd(0, OpEnable, c, RegMode, '0));
    end
    todo[0].push_back(make_cmd(0, OpEnable, 48, RegMode, '0));
    wait (todo[0].size() == 0 && outstanding[0].size() == 0);
    repeat (Defer + 2) @(posedge clk);
    check(adm.cost[0] == 186 && adm.cost[1] == 190, $sformatf(
          "pacing load %0d + %0d", adm.cost[0], adm.cost[1]));

    // Ticks of both clients fall inside the paced rounds, so every channel
    // makes one tick visit among them
    next_block = 1000;
    tick_config(0, 1'b1, 1001, 100, 2048);
    tick_config(1, 1'b1, 1002, 200, 2048);
    last_post_cycle = cycle;
    posting = 1'b1;
    repeat (PaceRounds * PacePost) @(posedge clk);
    posting = 1'b0;
    tick_config(0, 1'b0, 0, 0, 0);
    tick_config(1, 1'b0, 0, 0, 0);

    // Two blocks at once, as when the engine catches up
    repeat (PacePost) @(posedge clk);
    post_queue.push_back('{block: block_t'(next_block), count: '0, span: 1'b0});
    post_queue.push_back('{block: block_t'(next_block + 1), count: '0, span: 1'b0});
    next_block += 2;
    quiet_end();

    foreach (pace_accepts[b]) begin
      int expected;
      expected = 0;
      for (int c = 0; c < NumChannels; c++) begin
        if (adm.enabled[c] && (!adm.decim[c] || adm.phase[c] == int'(b % 4))) expected++;
      end
      check(pace_accepts[b].size() == expected, $sformatf(
            "block %0d: %0d visits, expected %0d", b, pace_accepts[b].size(), expected));
      for (int i = 1; i < pace_accepts[b].size(); i++) begin
        check(pace_accepts[b][i] - pace_accepts[b][i-1] == PaceVisit, $sformatf(
              "block %0d: visit %0d taken %0d cycles after the previous",
              b,
              i,
              pace_accepts[b][i] - pace_accepts[b][i-1]
              ));
      end
      if (b < next_block - 1) begin
        check(
            pace_accepts[b][0] - post_time[b] <= 16, $sformatf(
            "block %0d: first visit %0d cycles after the post", b, pace_accepts[b][0] - post_time[b]
            ));
      end else if (pace_accepts.exists(b - 1)) begin
        check(pace_accepts[b][0] - pace_accepts[b-1][$] == PaceVisit, $sformatf(
              "block %0d: queued round started %0d cycles after the last visit",
              b,
              pace_accepts[b][0] - pace_accepts[b-1][$]
              ));
      end
      if (expected == 95) count("pace_round_95");
      count("pace_round");
    end
    pace_mode = 1'b0;
  endtask

  task automatic wait_judged();
    wait (todo[0].size() == 0 && outstanding[0].size() == 0);
    repeat (Defer + 2) @(posedge clk);
  endtask

  task automatic wait_lanes_judged();
    wait (todo[0].size() + todo[1].size() + todo[2].size() == 0 && outstanding[0].size() +
          outstanding[1].size() + outstanding[2].size() == 0);
    repeat (Defer + 2) @(posedge clk);
  endtask

  function automatic void push_page(int c, bit decim);
    push_write(0, c, RegMode, {29'b0, decim, 2'b0});
    push_write(0, c, RegPrim, {2'b0, 14'd1022, 16'h0000});
    push_write(0, c, RegDump, 32'd1022);
    push_write(0, c, RegTrack, {23'b0, 1'b0, 5'd1, 3'd2});
  endfunction

  // Churn at 94 units: a client with 44 decimated channels in four phases of
  // 11 disables the 33 of phases 0 to 2 and spends the freed quarter units on
  // 8 full-rate channels. Unbalanced, phase 3 rounds would reach 102 visits.
  task automatic churn_run();
    part_t p;
    int targets[$];
    int high;
    int low;
    longint settled;
    p = '0;
    p.chan_split = 8'd64;
    p.quota0 = 9'd124;
    p.quota1 = 9'd252;
    p.code_split = 16'd16384;
    reset_with(p);
    pace_mode = 1'b1;
    present_percent = 100;
    @(posedge clk);
    lock_now();
    for (int c = 0; c < NumChannels - 1; c++) begin
      push_page(c, c < 44);
      todo[0].push_back(make_cmd(0, OpEnable, c, RegMode, '0));
    end
    wait_judged();
    check(adm.cost[0] == 124 && adm.cost[1] == 252, $sformatf(
          "churn load %0d + %0d", adm.cost[0], adm.cost[1]));
    for (int ph = 0; ph < 4; ph++) begin
      check(adm.phase_count[0][ph] == 11, $sformatf(
            "churn: phase %0d holds %0d", ph, adm.phase_count[0][ph]));
    end
    for (int c = 0; c < 44; c++) begin
      if (adm.phase[c] != 3) targets.push_back(c);
    end
    check(targets.size() == 33, "churn: 33 channels in phases 0 to 2");

    next_block = 2000;
    last_post_cycle = cycle;
    posting = 1'b1;
    repeat (2 * PacePost) @(posedge clk);

    // Free 8 channels and make them full rate once they have drained
    for (int i = 0; i < 8; i++) todo[0].push_back(make_cmd(0, OpDisable, targets[i], RegMode, '0));
    wait_judged();
    repeat (2 * PacePost) @(posedge clk);
    for (int i = 0; i < 8; i++) push_page(targets[i], 1'b0);
    wait_judged();

    // The other 25 disables, each with one of the new enables right behind it
    for (int i = 8; i < 33; i++) begin
      todo[0].push_back(make_cmd(0, OpDisable, targets[i], RegMode, '0));
      todo[0].push_back(make_cmd(0, OpEnable, targets[i%8], RegMode, '0));
      todo[0].push_back(make_cmd(0, OpStateRead, targets[i], RegState, '0));
    end
    wait_judged();

    // Enables meet the rebalancing and return busy, so retry them once the
    // moves have made their short visits
    for (int attempt = 0; attempt < 40; attempt++) begin
      bit all_on;
      all_on = 1'b1;
      for (int i = 0; i < 8; i++) all_on &= adm.enabled[targets[i]];
      if (all_on) break;
      repeat (2 * PacePost) @(posedge clk);
      for (int i = 0; i < 8; i++) begin
        if (!adm.enabled[targets[i]]) begin
          todo[0].push_back(make_cmd(0, OpEnable, targets[i], RegMode, '0));
        end
      end
      wait_judged();
    end
    for (int i = 0; i < 8; i++) check(adm.enabled[targets[i]], "churn: full-rate enable lost");
    check(!adm.balancing(1'b0) && adm.cost[0] == 123, $sformatf(
          "churn: client 0 cost %0d with %0d held", adm.cost[0], adm.held[0]));
    high = 0;
    low  = NumChannels;
    for (int ph = 0; ph < 4; ph++) begin
      if (adm.phase_count[0][ph] > high) high = adm.phase_count[0][ph];
      if (adm.phase_count[0][ph] < low) low = adm.phase_count[0][ph];
    end
    check(high - low <= 1 && high == 3, $sformatf("churn: phases %p", adm.phase_count[0]));
    for (int c = 0; c < 64; c++) todo[0].push_back(make_cmd(0, OpStateRead, c, RegState, '0));
    wait_judged();
    for (int wait_round = 0; wait_round < 100; wait_round++) begin
      if (!adm.balancing(1'b0) && !adm.balancing(1'b1)) break;
      repeat (PacePost) @(posedge clk);
    end
    repeat (2 * PacePost) @(posedge clk);
    settled = cycle;

    repeat (8 * PacePost) @(posedge clk);
    quiet_end();

    round_max = 0;
    foreach (pace_accepts[b]) begin
      int expected;
      if (pace_accepts[b].size() > round_max) round_max = pace_accepts[b].size();
      check(pace_accepts[b].size() <= int'(sx_sched_pkg::MaxRoundVisits), $sformatf(
            "churn: block %0d had %0d visits", b, pace_accepts[b].size()));
      if (post_time[b] < settled) continue;
      expected = 0;
      for (int c = 0; c < NumChannels; c++) begin
        if (adm.enabled[c] && (!adm.decim[c] || adm.phase[c] == int'(b % 4))) expected++;
      end
      check(pace_accepts[b].size() == expected, $sformatf(
            "churn: block %0d had %0d visits, expected %0d", b, pace_accepts[b].size(), expected));
      count("churn_round");
    end
    $display("  churn: largest round %0d visits", round_max);
    pace_mode = 1'b0;
    present_percent = 70;
  endtask

  // A locked partition with channel c configured for closed loop, disabled
  task automatic closed_channel_setup(int c, int writeback_delay_max);
    part_t p;
    p = '0;
    p.chan_split = 8'd64;
    p.quota0 = 9'd100;
    p.quota1 = 9'd100;
    p.code_split = 16'd16384;
    reset_with(p);
    present_percent = 100;
    ready_percent = 100;
    wb_delay_max = writeback_delay_max;
    @(posedge clk);
    lock_now();
    push_page(c, 1'b0);
    push_write(0, c, RegLoop, 32'h1);
  endtask

  task automatic start_posting(int first_block);
    next_block = first_block;
    last_post_cycle = cycle;
    post_gap = 300;
    posting = 1'b1;
  endtask

  // Posts into a full queue. With the engine stalled, the first post starts
  // its round and leaves the queue, the next four fill it, and the rest are
  // lost. Each lost block is reported once and gets no round, the span posts
  // among them are dropped without a report, and the queued rounds run in
  // order once the engine takes visits again.
  task automatic lost_post_run();
    longint first;
    longint block;
    closed_channel_setup(3, 40);
    push_page(5, 1'b0);
    push_page(70, 1'b1);
    wait_lanes_judged();
    todo[0].push_back(make_cmd(0, OpEnable, 3, RegMode, '0));
    todo[0].push_back(make_cmd(0, OpEnable, 5, RegMode, '0));
    todo[0].push_back(make_cmd(0, OpEnable, 70, RegMode, '0));
    wait_lanes_judged();
    lost_expected.delete();
    lost_reported.delete();

    for (int pass = 0; pass < 2; pass++) begin
      ready_percent = 0;
      repeat (10) @(posedge clk);
      first = 20000 + 100 * pass;
      block = first;
      for (int k = 0; k < 9; k++) begin
        if (pass == 1 && k == 6) begin
          post_queue.push_back('{block: block_t'(block), count: block_t'(2), span: 1'b1});
          block += 2;
        end else begin
          post_queue.push_back('{block: block_t'(block), count: '0, span: 1'b0});
          if (k >= 5) lost_expected[block] = 1'b1;
          block++;
        end
      end
      wait (post_queue.size() == 0);
      repeat (50) @(posedge clk);
      check(!visited.exists(first + 1), "lost posts: a queued round ran while the engine stalled");
      ready_percent = 100;
      wait (u_dut.u_round.post_count == 0);
      repeat (400) @(posedge clk);
      foreach (lost_expected[b]) begin
        check(lost_reported.exists(b), $sformatf("lost post of block %0d not reported", b));
      end

      // The next post after the loss gets its round
      post_queue.push_back('{block: block_t'(block), count: '0, span: 1'b0});
      repeat (400) @(posedge clk);
      check(visited.exists(block) && visited[block].exists(3) && visited[block].exists(5),
            "lost posts: no round for the next post");
    end
    quiet_end();
    check(lost_reported.size() == 7, $sformatf(
          "%0d lost posts reported, 7 expected", lost_reported.size()));
    lost_expected.delete();
    lost_reported.delete();
    present_percent = 70;
  endtask

  // Loop-mode switches with a loop-lane write in flight, both ways. A loop
  // write that executes after the switch to open loop is dropped, and one
  // that executes after the switch to closed loop is taken.
  task automatic mode_switch_run();
    int c;
    c = 70;
    closed_channel_setup(c, 20);
    todo[0].push_back(make_cmd(0, OpEnable, c, RegMode, '0));
    wait_judged();
    start_posting(5000);

    for (int round = 0; round < 8; round++) begin
      // Closed to open: the loop's update arrives with or just after the switch
      todo[0].push_back(make_cmd(0, OpCfgWrite, c, RegLoop, 32'h0));
      if (round % 2 == 1) @(posedge clk);
      todo[1].push_back(make_cmd(1, OpCtlWrite, c, RegFreqHi, 32'(round)));
      todo[0].push_back(make_cmd(0, OpCtlWrite, c, RegFreqLo, 32'(round * 7)));
      wait_judged();
      check(!ch[c].cfg.loop.closed, "mode switch: channel still in closed loop");

      // Open to closed: a loop update just before the switch is dropped and
      // one just after it is taken, while the host's own write is dropped
      todo[1].push_back(make_cmd(1, OpCtlWrite, c, RegRate, 32'(round + 100)));
      repeat (round % 3) @(posedge clk);
      todo[0].push_back(make_cmd(0, OpCfgWrite, c, RegLoop, 32'h1));
      todo[0].push_back(make_cmd(0, OpCtlWrite, c, RegSlew, 32'h0001_0000));
      todo[1].push_back(make_cmd(1, OpCtlWrite, c, RegFreqHi, 32'(round + 200)));
      wait (todo[1].size() == 0 && outstanding[1].size() == 0);
      wait_judged();
      count("mode_switch");
    end
    quiet_end();
    present_percent = 70;
  endtask

  // The judge compares each read with the page model, and the page model is
  // checked here against the words the rules leave behind
  task automatic expect_control(int c, logic [CarrFreqW-1:0] freq, logic [31:0] rate,
                                logic [CodeRateW-1:0] code_rate, string state);
    todo[0].push_back(make_cmd(0, OpCtlRead, c, RegFreqLo, '0));
    todo[0].push_back(make_cmd(0, OpCtlRead, c, RegFreqHi, '0));
    todo[0].push_back(make_cmd(0, OpCtlRead, c, RegRate, '0));
    todo[0].push_back(make_cmd(0, OpCtlRead, c, RegCodeRate, '0));
    wait_lanes_judged();
    check(
        ch[c].ctl.carr_freq == freq && ch[c].ctl.carr_rate == rate &&
          ch[c].ctl.code_rate == code_rate,
        $sformatf("ownership: control words of the %s closed-loop channel", state));
  endtask

  // Control-word ownership, one rule at a time. While the channel is disabled
  // the host and the search write its control words whatever LOOP says and
  // the loop's writes are dropped. Once it is enabled in closed loop the loop
  // writes them and the host's writes are dropped. A loop write that meets a
  // draining channel is dropped, and the reads show which words landed.
  task automatic ownership_run();
    int c;
    longint since;
    c = 70;
    closed_channel_setup(c, 150);
    wait_lanes_judged();

    // Disabled in closed loop: host and search taken, loop dropped
    todo[0].push_back(make_cmd(0, OpCtlWrite, c, RegFreqLo, 32'h1234_5678));
    todo[0].push_back(make_cmd(0, OpCtlWrite, c, RegRate, 32'h0000_0100));
    wait_lanes_judged();
    todo[2].push_back(make_cmd(2, OpCtlWrite, c, RegFreqHi, 32'h0000_0042));
    todo[2].push_back(make_cmd(2, OpCtlWrite, c, RegRate, 32'h0000_0000));
    wait_lanes_judged();
    todo[1].push_back(make_cmd(1, OpCtlWrite, c, RegFreqLo, 32'hDEAD_0001));
    todo[1].push_back(make_cmd(1, OpCtlWrite, c, RegCodeRate, 32'h0040_0000));
    wait_lanes_judged();
    expect_control(c, 48'h0042_1234_5678, '0, '0, "disabled");

    // Enabled in closed loop: host dropped, loop taken
    todo[0].push_back(make_cmd(0, OpEnable, c, RegMode, '0));
    wait_lanes_judged();
    start_posting(7000);
    todo[0].push_back(make_cmd(0, OpCtlWrite, c, RegFreqLo, 32'h0BAD_0BAD));
    todo[1].push_back(make_cmd(1, OpCtlWrite, c, RegFreqLo, 32'h0000_1111));
    todo[1].push_back(make_cmd(1, OpCtlWrite, c, RegFreqHi, 32'h0000_0007));
    todo[1].push_back(make_cmd(1, OpCtlWrite, c, RegCodeRate, 32'h0066_0000));
    wait_lanes_judged();
    expect_control(c, 48'h0007_0000_1111, '0, 27'h066_0000, "enabled");

    // Disabled with its visit in the engine: the loop's update is dropped
    for (int round = 0; round < 6; round++) begin
      since = cycle;
      while (vis_time[c].size() == 0 || vis_time[c][$] <= since) @(posedge clk);
      todo[0].push_back(make_cmd(0, OpDisable, c, RegMode, '0));
      todo[1].push_back(make_cmd(1, OpCtlWrite, c, RegFreqLo, 32'(round)));
      todo[1].push_back(make_cmd(1, OpCtlWrite, c, RegFreqHi, 32'(round)));
      todo[0].push_back(make_cmd(0, OpCtlWrite, c, RegCodeRate, 32'(round + 1)));
      wait_lanes_judged();
      repeat (200) @(posedge clk);
      todo[1].push_back(make_cmd(1, OpCtlWrite, c, RegCodeRate, 32'h0000_0077));
      todo[0].push_back(make_cmd(0, OpEnable, c, RegMode, '0));
      wait_lanes_judged();
    end
    quiet_end();
    present_percent = 70;
  endtask

  task automatic random_run(int episode);
    part_t p;
    // Quotas above the total are refused by the lock, but they are the only
    // way to reach the scheduler's own total check.
    p = random_part(episode % 4 == 1);
    reset_with(p);
    fill_mode = episode % 4 == 1;
    ready_percent = episode % 3 == 0 ? 100 : $urandom_range(90, 20);
    wb_delay_max = episode % 2 == 0 ? 150 : 20;
    host_percent = $urandom_range(30, 10);
    loop_percent = $urandom_range(8, 2);
    search_percent = $urandom_range(4, 1);
    next_block = $urandom_range(100000);
    last_post_cycle = cycle;
    post_gap = 200;
    posting = 1'b1;
    stimulus_on = 1'b1;
    fork
      begin
        repeat ($urandom_range(3000)) @(posedge clk);
        lock_now();
      end
    join_none
    if (episode % 2 == 1) begin
      tick_config(0, 1'b1, next_block + $urandom_range(20), 4 * $urandom_range(63),
                  tick_period_random());
      tick_config(1, 1'b1, next_block - $urandom_range(20), 4 * $urandom_range(63),
                  tick_period_random());
    end
    repeat (episode_cycles) @(posedge clk);
    disable fork;
    if (!part.locked) lock_now();
    if (episode % 2 == 1 && episode % 3 != 2) begin
      tick_config(0, 1'b0, 0, 0, 0);
      tick_config(1, 1'b0, 0, 0, 0);
      repeat (TickJudgeDelay + 2 * port_delay_max + 200) @(posedge clk);
    end
    if (episode % 3 == 2) begin
      // Ends in a reset under traffic
      repeat ($urandom_range(500)) @(posedge clk);
      count("reset_in_traffic");
    end else begin
      quiet_end();
    end
  endtask

  initial begin
    string required[$];
    int missing;
    int decisions;
    void'($value$plusargs("max_cycles=%d", max_cycles));
    void'($value$plusargs("episodes=%d", num_episodes));
    void'($value$plusargs("episode_cycles=%d", episode_cycles));
    part = '0;
    post_valid = 1'b0;
    post = '0;
    cmd_valid = '0;
    cmd = '0;
    visit_ready = 1'b0;
    nco_wr_valid = 1'b0;
    nco_wr_chan = '0;
    nco_wr_data = '0;
    tick_cfg = '0;
    tick_valid = 1'b0;
    tick_latch = '0;
    tick_batch_done = '0;
    tick_rd_en = 1'b0;
    tick_rd_chan = '0;
    model_reset('0);
    #1 rst_n = 1'b0;

    pacing_run();
    churn_run();
    mode_switch_run();
    ownership_run();
    lost_post_run();
    tick_run(0);
    tick_run(1);
    for (int episode = 0; episode < num_episodes; episode++) begin
      random_run(episode);
    end

    required = '{
        "enable_AdmitAccepted",
        "enable_AdmitOverQuota",
        "enable_AdmitOverTotal",
        "enable_AdmitBusy",
        "enable_AdmitNotLocked",
        "enable_AdmitRefused",
        "enable_busy_draining",
        "enable_decimated",
        "enable_handover",
        "stale_search",
        "search_gen_ignored",
        "control_dropped_open",
        "control_dropped_closed",
        "loop_dropped_disabled",
        "loop_dropped_draining",
        "host_write_disabled_closed",
        "search_write_disabled_closed",
        "write_loop",
        "write_loop_lane",
        "visit_short",
        "pending_checked",
        "rmw_held_by_visit",
        "rmw_same_word",
        "mode_switch",
        "stale_command",
        "disable",
        "disable_idle",
        "busy_write_enabled",
        "write_structural",
        "write_live",
        "write_live_enabled",
        "write_freq_hi",
        "write_slew",
        "read",
        "state_read",
        "state_draining",
        "refused_word",
        "refused_foreign",
        "refused_op",
        "visit",
        "visit_init",
        "visit_nco",
        "visit_decimated",
        "round_checked",
        "post_lost",
        "pace_round",
        "pace_round_95",
        "pace_tick_visit",
        "churn_round",
        "rebalance_move",
        "rebalance_release",
        "replan_after_move",
        "move_switch_timed",
        "disable_during_move",
        "disable_of_moving",
        "enable_busy_rebalance",
        "enable_window",
        "first_cycle_access",
        "reset_in_traffic",
        "tick_enable",
        "tick_batch",
        "tick_visit",
        "tick_visit_late",
        "tick_visit_decimated",
        "tick_visit_short",
        "tick_visit_invalid",
        "tick_start_past",
        "tick_skipped",
        "tick_long_skip",
        "tick_restart",
        "tick_empty_batch",
        "tick_enabled_out",
        "tick_disabled_out",
        "tick_store_read"
    };
    missing = 0;
    foreach (counts[name]) $display("  %-24s %0d", name, counts[name]);
    foreach (required[i]) begin
      if (get_count(required[i]) == 0) begin
        $display("ERROR: check never ran: %s", required[i]);
        missing++;
      end
    end
    decisions = 0;
    foreach (counts[name]) begin
      if (name.substr(0, 11) == "enable_Admit") decisions += counts[name];
    end
    $display(
        "  admission: %0d enable decisions against the model, %0d busy, %0d in a release span (%0d busy)",
        decisions, get_count("enable_AdmitBusy"), get_count("enable_window"), get_count(
        "enable_window_busy"));
    $display("%0d cycles, %0d resets, %0d errors", cycle, resets, errors);
    if (errors != 0 || missing != 0) $fatal(1, "TEST FAILED");
    $display("TEST PASSED");
    $finish;
  end

endmodule
