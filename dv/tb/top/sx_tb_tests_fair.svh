// Search fairness over many jobs with the real datapath

// One job as submitted, and what became of it
class sx_tb_fair_entry;
  int client;
  int number;
  sx_tb_search_job job;
  longint queued;
  int slot;
  bit removed;
  bit cancel_tried;
  bit cancel_sent;
  longint cancel_at;
  bit started;
  sx_tb_search_result result;
  longint pick;
  longint service;
endclass

// Client 1 floods its queue, resubmits after every result and cycles its
// channel enables, while client 0 keeps a few jobs queued. Both clients ask
// to reuse the snapshot. We time every job from the previous completion of
// either client to the arrival of its own result record, and compare client
// 0's share of that time with its weight. A satellite is planted in the
// signal, and every job's window is checked against it.
class sx_tb_test_search_fair extends sx_tb_test_search;
  int victim = 0;
  int flooder = 1;
  int weight[2] = '{1, 1};
  int victim_target = 200;
  int victim_depth = 3;
  real budget_ms = 30.0;
  int poll_cycles = 3000;

  // The cancelling flooder submits maximal jobs and cancels its oldest one
  // every cancel_cycles, which stops its running job soon after dispatch
  bit cancel_flood;
  int cancel_cycles = 100000;

  // Every job's centre bin holds the satellite's Doppler
  real sat_doppler = 1260.0;
  int center_hz = 1250;

  // Longest job by the datapath's timing: 41 bins, 32 blocks and 8 sums at
  // a step of 255, its capture at one tap sample per 56 cycles, and the fine
  // stage, hand-over and record after it
  longint maximal_job = longint'(41 * 32 + 3) * longint'(10230 * 8 + 63 * 255 + 100) + 81840 +
      81840 * 56 + 4000;

  sx_sat sat;
  sx_tb_fair_entry entries[2][$];
  sx_tb_fair_entry order[$];
  longint flood_start;
  bit done;
  int cycled;
  int measured[2];
  longint spent[2];
  real victim_share = -1.0;
  longint worst_delay;
  int picks_checked;
  int picks_skipped;
  int found_checked[2];
  int empty_checked[2];

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  function real magnitude(real x);
    return x < 0.0 ? -x : x;
  endfunction

  function real target_share();
    int w[2];
    for (int c = 0; c < 2; c++) w[c] = weight[c] == 0 ? 1 : weight[c];
    return real'(w[victim]) / real'(w[0] + w[1]);
  endfunction

  // Stage prices in core cycles as the round robin charges them
  localparam longint JobCycles = 200;
  localparam longint CaptureCycles = 4583040;
  localparam longint FineCycles = 83140;

  function longint pass_cycles(sx_tb_search_job job);
    return 10230 * longint'(job.sums) + 63 * longint'(job.step) + 100;
  endfunction

  function longint refine_cycles(sx_tb_search_job job);
    return 3 * pass_cycles(job) + 250;
  endfunction

  function longint job_cost(sx_tb_search_job job, bit captures);
    longint cells = longint'(job.bin_count) * longint'((job.phases + 63) / 64);
    return cells * pass_cycles(
        job
    ) + refine_cycles(
        job
    ) + (job.fine ? FineCycles : 0) + JobCycles + (captures ? CaptureCycles : 0);
  endfunction

  // What comes back at the end of a job that ran to its end
  function longint job_refund(sx_tb_fair_entry e);
    if (e.result.detected()) return 0;
    return refine_cycles(e.job) + (e.job.fine ? FineCycles : 0);
  endfunction

  function longint quantum(int client);
    sx_tb_search_job maximal = new();
    maximal.phases = 2048;
    maximal.step = 255;
    maximal.bin_count = 41;
    maximal.sums = 8;
    maximal.fine = 1'b1;
    return longint'(weight[client] == 0 ? 1 : weight[client]) * job_cost(maximal, 1'b1);
  endfunction

  // Where the snapshot will start is not known at the submit, so windows lie
  // anywhere in the code period. A period job covers the whole of it at a
  // step of 5 and always holds the satellite. The threshold of 16 times the
  // grid mean lies far above the largest noise cell of these grids.
  function sx_tb_search_job make_job(int client, int phases, int step, int bin_count, int sums);
    sx_tb_search_job job = new();
    job.code_base = code_base[client];
    job.phases = phases;
    job.step = step;
    job.bin_count = bin_count;
    job.sums = sums;
    job.center_hz = center_hz;
    job.spacing_hz = bin_count == 5 ? 500 : 250;
    job.threshold = 16'h0100;
    job.start_phase = int'(env.rng.below(10230));
    return job;
  endfunction

  virtual function sx_tb_fair_entry make_entry(int client);
    sx_tb_fair_entry e = new();
    int n = entries[client].size();
    e.client = client;
    e.number = n;
    if (cancel_flood) begin
      if (client == flooder) e.job = make_job(client, 2048, 1, 41, 8);
      else if (n % 25 == 0) e.job = make_job(client, 2046, 5, 1, 1);
      else e.job = make_job(client, 64, 1, 1, 1);
    end else if (client == victim) begin
      case (n % 4)
        0: e.job = make_job(client, 2046, 5, 1, 1);
        3: e.job = make_job(client, 128, 2, 3, 2);
        default: e.job = make_job(client, 64, 1, 3, 1);
      endcase
      e.job.fine = n % 8 == 0;
    end else begin
      if (n % 3 == 2) e.job = make_job(client, 128, 1, 5, 2);
      else e.job = make_job(client, 64, 1, 1, 1);
    end
    return e;
  endfunction

  task submit(int client, output bit accepted);
    sx_tb_fair_entry e = make_entry(client);
    e.queued = vifs.ctl.core_cycles;
    submit_job(client, e.job, accepted, e.slot);
    if (accepted) entries[client].push_back(e);
  endtask

  function int completed(int client);
    sx_tb_search_result got[$];
    int count = 0;
    results(client, got);
    foreach (got[k]) if (!got[k].cancelled()) count++;
    return count;
  endfunction

  task flood();
    int seen = 0;
    if (cancel_flood) begin
      cancel_oldest();
      return;
    end
    while (!done) begin
      int now_done;
      bit accepted;
      repeat (poll_cycles) @(posedge vifs.ctl.clk);
      env.poll(flooder);
      now_done = completed(flooder);
      while (!done && seen < now_done) begin
        submit(flooder, accepted);
        sx_tb_log::check("flooder resubmit", accepted, "a resubmit after a result was refused");
        seen++;
        cycle(chans[cycled%2]);
        cycled++;
      end
    end
  endtask

  // A cancelled slot is free only once its record has gone out, so a refused
  // resubmit is tried again at the next turn
  task cancel_oldest();
    int owed = 0;
    while (!done) begin
      sx_tb_fair_entry oldest = null;
      bit found;
      bit accepted;
      repeat (cancel_cycles) @(posedge vifs.ctl.clk);
      foreach (entries[flooder][k]) begin
        if (oldest == null && !entries[flooder][k].cancel_tried && !entries[flooder][k].removed)
          oldest = entries[flooder][k];
      end
      if (oldest != null) begin
        cancel_job(flooder, oldest.slot, found);
        oldest.cancel_tried = 1'b1;
        oldest.cancel_sent  = found;
        oldest.cancel_at    = vifs.ctl.core_cycles;
        if (found) owed++;
      end
      while (owed > 0) begin
        submit(flooder, accepted);
        if (!accepted) break;
        owed--;
      end
      cycle(chans[cycled%2]);
      cycled++;
    end
  endtask

  task feed_victim();
    while (!done) begin
      int now_done;
      bit accepted;
      env.poll(victim);
      now_done = completed(victim);
      if (now_done >= victim_target) done = 1'b1;
      while (!done && entries[victim].size() - now_done < victim_depth &&
             entries[victim].size() < victim_target) begin
        submit(victim, accepted);
        sx_tb_log::check("victim submit", accepted, "a victim job was refused");
      end
      repeat (poll_cycles) @(posedge vifs.ctl.clk);
    end
  endtask

  task watch_budget();
    longint stop = flood_start + longint'(budget_ms * real'(SamplesPerMs) * 14.0);
    while (!done && vifs.ctl.core_cycles < stop) repeat (1000) @(posedge vifs.ctl.clk);
    if (!done) begin
      sx_tb_log::info($sformatf(
                      "simulated-time budget of %0.1f ms spent with %0d victim jobs done",
                      budget_ms,
                      completed(
                          victim
                      )
                      ));
    end
    done = 1'b1;
  endtask

  virtual task run();
    sx_tb_chan_spec s;
    bit accepted;
    bit found;
    int last_slot;
    void'($value$plusargs("fair_ms=%f", budget_ms));
    void'($value$plusargs("victim_jobs=%d", victim_target));
    build();
    s = spec(1'b0, 1'b0, 1023, 1023, 2, sat_doppler, 413.6);
    s.cn0 = 52.0;
    sat = env.plan_satellite(s);
    env.start();
    env.power_on();
    check_ids();
    env.bus[0].wr(AddrPartSearchW, 32'(weight[0]) | (32'(weight[1]) << 8));
    env.lock_partition();
    env.open_rings();
    for (int c = 0; c < 2; c++) env.bus[c].wr(AddrIrqEnable, 32'h3F);
    env.start_readers();
    env.bus[1].rd_expect(AddrPartSearchW, 32'(weight[0]) | (32'(weight[1]) << 8), "PART_SEARCH_W");
    for (int c = 0; c < 2; c++) env.load_code(c, sat.code, code_base[c]);
    for (int k = 0; k < 2; k++) begin
      sx_tb_chan ch;
      env.add_spec(aligned_spec(1'b0, 100.0, 341));
      env.program_channel(flooder, k, env.specs[k], env.sats[k], ch, 6);
      env.enable_channel(ch);
      chans.push_back(ch);
    end
    env.ignore_client[flooder] = 1'b1;

    // Flooder fills its queue, cancels its last job and submits again
    flood_start = vifs.ctl.core_cycles;
    for (int k = 0; k < 8; k++) submit(flooder, accepted);
    submit_job(flooder, make_job(flooder, 64, 1, 1, 1), accepted, last_slot);
    sx_tb_log::check("queue full", !accepted, "a ninth job was queued");
    last_slot = entries[flooder][$].slot;
    cancel_job(flooder, last_slot, found);
    sx_tb_log::check("cancel of a queued job", found, "JOB_CANCEL of a queued job refused");
    if (found) entries[flooder][$].removed = 1'b1;
    entries[flooder][$].cancel_at = vifs.ctl.core_cycles;
    submit(flooder, accepted);
    sx_tb_log::check("resubmit after cancel", accepted, "resubmit after a cancel refused");

    fork
      flood();
      feed_victim();
      watch_budget();
    join
    env.poll(victim);
    env.poll(flooder);
    measure();
    for (int c = 0; c < 2; c++) for (int k = 0; k < 8; k++) cancel_job(c, k, found);
    env.finish();
  endtask

  // Records of removed jobs can overtake others, so each record goes to the
  // oldest job of its slot that has none yet. A record with neither a capture
  // nor a snapshot start is that of a job removed from the queue.
  function void match_results();
    for (int c = 0; c < 2; c++) begin
      sx_tb_search_result got[$];
      results(c, got);
      foreach (got[k]) begin
        sx_tb_fair_entry e = null;
        foreach (entries[c][j]) begin
          if (e == null && entries[c][j].result == null && entries[c][j].slot == got[k].slot())
            e = entries[c][j];
        end
        if (e == null) begin
          sx_tb_log::error(
              $sformatf("client %0d: search result from slot %0d without a job", c, got[k].slot()));
          continue;
        end
        e.result = got[k];
        if (got[k].cancelled() && !got[k].captured() && !got[k].invalid_snap() &&
            got[k].rec.data[303:256] == 0)
          e.removed = 1'b1;
        sx_tb_log::check("cancelled job", got[k].cancelled() == e.cancel_sent || e.removed,
                         $sformatf(
                         "client %0d job %0d: cancelled flag %0d, cancel sent %0d",
                         c,
                         e.number,
                         got[k].cancelled(),
                         e.cancel_sent
                         ));
      end
    end
  endfunction

  // Both clients' finished jobs in order of their result records
  function void merge();
    int at[2] = '{0, 0};
    order.delete();
    forever begin
      sx_tb_fair_entry next[2];
      for (int c = 0; c < 2; c++) begin
        next[c] = null;
        while (at[c] < entries[c].size() && entries[c][at[c]].removed) at[c]++;
        if (at[c] < entries[c].size() && entries[c][at[c]].result != null)
          next[c] = entries[c][at[c]];
      end
      if (next[0] == null && next[1] == null) break;
      if (next[1] == null || (next[0] != null && next[0].result.landed < next[1].result.landed)) begin
        order.push_back(next[0]);
        at[0]++;
      end else begin
        order.push_back(next[1]);
        at[1]++;
      end
    end
  endfunction

  // 1 backlogged, 0 idle, -1 too close to tell. A job is queued from its
  // submit until it starts or, when removed from the queue, until its cancel.
  function int backlog(int client, longint at);
    bit doubt = 1'b0;
    foreach (entries[client][k]) begin
      sx_tb_fair_entry e = entries[client][k];
      longint leaves = e.removed ? e.cancel_at : 64'h3FFF_FFFF_FFFF_FFFF;
      if (e.started) continue;
      if (at >= e.queued + 2000 && at < leaves - 2000) return 1;
      if (at > e.queued - 2000 && at < leaves + 2000) doubt = 1'b1;
    end
    return doubt ? -1 : 0;
  endfunction

  function void measure();
    longint deficit[2] = '{0, 0};
    int last = -1;
    bit tag_valid = 1'b0;
    int tag_client = 0;
    int victim_last = -1;
    longint previous = flood_start;
    bit deficits_known = 1'b1;
    match_results();
    merge();
    foreach (order[i]) if (order[i].client == victim) victim_last = i;
    spent = '{0, 0};
    measured = '{0, 0};

    foreach (order[i]) begin
      sx_tb_fair_entry e = order[i];
      int state[2];
      bit captures;
      e.pick = e.queued > previous ? e.queued : previous;
      e.service = e.result.landed - e.pick;
      for (int c = 0; c < 2; c++) state[c] = backlog(c, e.pick);

      // Pick by the round robin rules. A queue that changed within 2,000
      // cycles of the pick counts as backlogged, and that pick is not judged.
      if (last >= 0) begin
        int chosen = -1;
        bit known = state[0] >= 0 && state[1] >= 0 && deficits_known;
        for (int round = 0; round < 4 && chosen < 0; round++) begin
          for (int k = 0; k < 2 && chosen < 0; k++) begin
            int c = k == 0 ? 1 - last : last;
            if (state[c] != 0 && deficit[c] >= 0) chosen = c;
          end
          if (chosen < 0) for (int c = 0; c < 2; c++) if (state[c] != 0) deficit[c] += quantum(c);
        end
        if (!known) picks_skipped++;
        else
          sx_tb_log::check("round robin pick", chosen == e.client, $sformatf(
                           "pick at cycle %0d: client %0d served, rules give client %0d (deficits %0d, %0d)",
                           e.pick,
                           e.client,
                           chosen,
                           deficit[0],
                           deficit[1]
                           ));
        if (known) picks_checked++;
      end

      // Capture decision from the snapshot tag
      captures = !(e.job.reuse && tag_valid && tag_client == e.client);
      sx_tb_log::check("capture decision", e.result.captured() == captures, $sformatf(
                       "client %0d job %0d captured %0d, tag rule gives %0d",
                       e.client,
                       e.number,
                       e.result.captured(),
                       captures
                       ));
      if (captures) tag_valid = 1'b0;
      deficit[e.client] -= job_cost(e.job, captures);
      e.started = 1'b1;
      if (backlog(e.client, e.pick) == 0 && deficit[e.client] > 0) deficit[e.client] = 0;
      if (captures && !e.result.invalid_snap() && !e.result.cancelled()) begin
        tag_valid  = 1'b1;
        tag_client = e.client;
      end

      // A cancelled job whose record lands within half a capture of the pick
      // we estimate was stopped in its capture, whatever the record delays,
      // and keeps only J and C. After any other cancel we cannot tell how many
      // passes had started, so the picks that follow are not judged.
      if (!e.result.cancelled()) deficit[e.client] += job_refund(e);
      else if (captures && e.result.landed - e.pick < CaptureCycles / 2)
        deficit[e.client] += job_cost(e.job, 1'b1) - JobCycles - CaptureCycles;
      else deficits_known = 1'b0;
      for (int c = 0; c < 2; c++) begin
        if (backlog(c, e.result.landed) == 0) begin
          deficit[c] = deficit[c] + quantum(c) > 0 ? 0 : deficit[c] + quantum(c);
        end
      end
      last = e.client;
      previous = e.result.landed;

      if (!e.result.cancelled()) check_result(e);
      if (i <= victim_last) begin
        spent[e.client] += e.service;
        measured[e.client]++;
      end
      if (e.client == victim) begin
        longint delay = e.pick - e.queued;
        if (delay > worst_delay) worst_delay = delay;
        sx_tb_log::check("victim start delay", delay <= maximal_job, $sformatf(
                         "job %0d queued at %0d started at %0d, %0d cycles later",
                         e.number,
                         e.queued,
                         e.pick,
                         delay
                         ));
        sx_tb_log::check("victim completion", e.result.landed - e.queued <= maximal_job + e.service,
                         $sformatf(
                         "job %0d completed %0d cycles after it was queued, its service %0d",
                         e.number,
                         e.result.landed - e.queued,
                         e.service
                         ));
      end
    end

    if (spent[0] + spent[1] > 0) victim_share = real'(spent[victim]) / real'(spent[0] + spent[1]);
    sx_tb_log::info($sformatf(
                    "%0d victim and %0d flooder jobs measured, %0d and %0d cycles, victim share %0.4f (weight share %0.4f)",
                    measured[victim],
                    measured[flooder],
                    spent[victim],
                    spent[flooder],
                    victim_share,
                    target_share()
                    ));
    sx_tb_log::info($sformatf(
                    "worst victim start delay %0d cycles, one maximal job %0d cycles; %0d picks checked, %0d too close to tell; %0d enables cycled",
                    worst_delay,
                    maximal_job,
                    picks_checked,
                    picks_skipped,
                    cycled
                    ));
  endfunction

  // Largest peak over grid mean that a noiseless satellite gives in a grid.
  // The signal spreads over about one chip of phases and into the side bins,
  // so a small grid cannot reach a threshold of 16 even when it holds the
  // satellite.
  function real peak_limit(sx_tb_search_job job);
    real phase_spread = 0.0;
    real bin_spread = 0.0;
    real pi = 3.14159265358979;
    for (int k = -20; k <= 20; k++) begin
      real d = magnitude(real'(k * job.step)) / 10.0;
      if (d < 1.0) phase_spread += (1.0 - d) * (1.0 - d);
    end
    for (int b = 0; b < job.bin_count; b++) begin
      real x = (real'(job.center_hz + (b - (job.bin_count - 1) / 2) * job.spacing_hz) -
                sat_doppler) * 1.0e-3;
      bin_spread += magnitude(x) < 1.0e-6 ? 1.0 : ($sin(pi * x) / (pi * x)) ** 2;
    end
    return real'(job.phases * job.bin_count) / (phase_spread * bin_spread);
  endfunction

  // A window that holds the satellite has its peak in the centre bin and at
  // its phase, and detects it where the grid is large enough to pass the
  // threshold twice over. One that lies clear of the correlation peak
  // finds nothing. Windows that end within 12 samples of it are not judged.
  virtual function void check_result(sx_tb_fair_entry e);
    sx_tb_search_result r = e.result;
    sx_tb_search_job job = e.job;
    longint snap_start = longint'(r.rec.data[295:256]);
    int peak_phase = int'(r.rec.data[138:128]);
    int peak_bin = int'(r.rec.data[149:144]);
    real code_phase = real'($signed(r.rec.data[191:160])) / 256.0;
    longint doppler_raw = longint'($signed(r.rec.data[223:192]));
    real fine = real'($signed(r.rec.data[255:224])) / 256.0;
    real doppler = real'(doppler_raw) / 256.0;
    int span = (job.phases - 1) * job.step;
    int center_bin = (job.bin_count - 1) / 2;
    real offset = expected_phase(sat, snap_start) - real'(job.start_phase);
    real phase_tolerance = job.step > 2 ? real'(job.step) / 2.0 : 1.0;
    bit ok;
    if (r.invalid_snap()) begin
      sx_tb_log::error($sformatf("client %0d job %0d: snapshot cut", e.client, e.number));
      return;
    end
    if (offset < 0.0) offset += 10230.0;

    if (offset >= 1.0 && offset <= real'(span - 1)) begin
      ok = peak_bin == center_bin &&
          magnitude(real'(peak_phase * job.step) - offset) <= real'(job.step) + 0.5;
      if (peak_limit(job) >= 2.0 * real'(job.threshold) / 16.0) ok &= r.detected();
      if (r.detected()) begin
        ok &= magnitude(code_phase - real'(job.start_phase) - offset) <= phase_tolerance;
        if (job.bin_count == 1) ok &= doppler_raw == 256 * longint'(center_hz);
        else ok &= magnitude(doppler - sat_doppler) <= 100.0;
        if (job.fine) ok &= r.fine_valid() && magnitude(doppler + fine - sat_doppler) <= 20.0;
      end
      sx_tb_log::check("satellite found", ok, $sformatf(
                       "client %0d job %0d from %0d step %0d: detected %0d bin %0d phase index %0d refined %0.3f Doppler %0.1f fine %0d %0.1f, expected bin %0d phase %0.3f Doppler %0.1f",
                       e.client,
                       e.number,
                       job.start_phase,
                       job.step,
                       r.detected(),
                       peak_bin,
                       peak_phase,
                       code_phase,
                       doppler,
                       r.fine_valid(),
                       fine,
                       center_bin,
                       real'(job.start_phase) + offset,
                       sat_doppler
                       ));
      found_checked[e.client]++;
    end else if (offset >= real'(span + 12) && offset <= 10218.0) begin
      sx_tb_log::check("empty window", !r.detected(), $sformatf(
                       "client %0d job %0d from %0d step %0d detected at phase index %0d bin %0d, satellite at %0.3f",
                       e.client,
                       e.number,
                       job.start_phase,
                       job.step,
                       peak_phase,
                       peak_bin,
                       real'(job.start_phase) + offset
                       ));
      empty_checked[e.client]++;
    end
  endfunction

  // The cancelling flooder leaves the engine almost idle in its turns, so
  // there the victim's share must reach its weight and may exceed it. The
  // share covers the jobs up to the victim's last, so in a run of two victim
  // jobs it checks that the flooder's turns before and between them held the
  // engine for at most its own weight share plus 5% of the victim's.
  virtual function bit reached();
    real error = victim_share - target_share();
    bit share_ok = cancel_flood ? error >= -0.05 * target_share() : magnitude(
        error
    ) <= 0.05 * target_share();
    sx_tb_log::check("victim jobs", measured[victim] >= victim_target, $sformatf(
                     "%0d victim jobs measured, target %0d", measured[victim], victim_target));
    sx_tb_log::check("victim share", share_ok, $sformatf(
                     "victim share %0.4f, weight share %0.4f", victim_share, target_share()));
    sx_tb_log::check("enables cycled", cycled > 0, "the flooder cycled no channel");
    sx_tb_log::check(
        "picks judged", picks_checked > 0, $sformatf(
        "no pick judged, %0d too close to tell or after an unknown refund", picks_skipped));
    sx_tb_log::check("windows judged", found_checked[victim] > 0, $sformatf(
                     "satellite in %0d and %0d victim and flooder windows, %0d and %0d clear of it",
                     found_checked[victim],
                     found_checked[flooder],
                     empty_checked[victim],
                     empty_checked[flooder]
                     ));
    return measured[victim] >= victim_target && share_ok && cycled > 0 && picks_checked > 0 &&
        found_checked[victim] > 0;
  endfunction
endclass

function automatic sx_tb_test make_fair_test(string name, sx_tb_vifs vifs, longint seed);
  case (name)
    "sys_search_fair200": begin
      sx_tb_test_search_fair test = new(vifs, seed, name);
      return test;
    end
    "sys_search_fair200_w3": begin
      sx_tb_test_search_fair test = new(vifs, seed, name);
      test.weight = '{1, 3};
      return test;
    end
    "sys_search_fair200_cancel": begin
      sx_tb_test_search_fair test = new(vifs, seed, name);
      test.cancel_flood = 1'b1;
      test.victim_depth = 4;
      test.poll_cycles  = 2000;
      return test;
    end
    "sys_search_fair200_cancel_w3": begin
      sx_tb_test_search_fair test = new(vifs, seed, name);
      test.cancel_flood = 1'b1;
      test.victim_depth = 4;
      test.poll_cycles = 2000;
      test.weight = '{3, 1};
      return test;
    end
    default: return null;
  endcase
endfunction
