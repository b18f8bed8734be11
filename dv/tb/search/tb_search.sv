// Search control bench: queue and slot model, deficit round robin model,
// snapshot tags, cancel, fine frequency in real arithmetic, the hand-over
// command sequence against a lane model, and every record field.

module tb_search;
  import sx_pkg::*;
  import sx_search_pkg::*;
  import tb_search_pkg::*;

  localparam int HalfPeriod = 873;
  localparam int ChanSplit = 64;
  localparam real Pi = 3.14159265358979323846;
  localparam longint CountStart = 64'h00FF_FFFF_4000;
  localparam longint Mask40 = 64'h00FF_FFFF_FFFF;

  typedef enum int {
    ModelFree,
    ModelQueued,
    ModelRunning,
    ModelDropped
  } model_slot_e;

  typedef struct {
    model_slot_e state;
    srch_job_t   job;
    longint      submitted;
    longint      queued_at;
    longint      counted;
    logic        cancel_sent;
  } model_entry_t;

  typedef struct {
    logic [6:0] chan;
    cmd_t       cmd;
    admit_e     status;
  } lane_log_t;

  logic clk;
  logic rst_n;
  part_t part;
  logic [NumClients-1:0][7:0] weight;
  logic req_valid;
  logic req_ready;
  srch_req_t req;
  logic rsp_valid;
  srch_rsp_t rsp;
  logic [NumClients-1:0][SearchSlots-1:0] queued;
  logic snap_valid;
  snap_tap_t snap;
  logic snap_cut;
  sample_index_t count = 40'(CountStart);
  logic code_req_valid;
  logic [CodeAddrW-1:0] code_req_addr;
  logic cmd_valid;
  logic cmd_ready;
  cmd_t cmd;
  logic lane_rsp_valid;
  rsp_t lane_rsp;
  logic rec_valid;
  logic rec_ready;
  record_t rec;

  sx_search dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .part_i          (part),
      .search_weight_i (weight),
      .req_valid_i     (req_valid),
      .req_ready_o     (req_ready),
      .req_i           (req),
      .rsp_valid_o     (rsp_valid),
      .rsp_o           (rsp),
      .queued_o        (queued),
      .snap_valid_i    (snap_valid),
      .snap_i          (snap),
      .snap_cut_i      (snap_cut),
      .count_i         (count),
      .code_req_valid_o(code_req_valid),
      .code_req_ready_i(1'b1),
      .code_req_addr_o (code_req_addr),
      .code_rsp_valid_i(1'b0),
      .code_rsp_rdata_i('0),
      .cmd_valid_o     (cmd_valid),
      .cmd_ready_i     (cmd_ready),
      .cmd_o           (cmd),
      .rsp_valid_i     (lane_rsp_valid),
      .rsp_i           (lane_rsp),
      .rec_valid_o     (rec_valid),
      .rec_ready_i     (rec_ready),
      .rec_o           (rec)
  );

  // Bench state
  int errors;
  int checks;
  longint cycle = 0;
  model_entry_t slots[NumClients][SearchSlots];
  logic tag_valid;
  logic tag_client;
  logic strict_wdrr;
  longint deficit[NumClients];
  int last_client;
  longint served_cost[NumClients];
  int served_jobs[NumClients];
  longint engine_cycles[NumClients];
  int ended_jobs[NumClients];
  longint running_since;
  longint running_cost;
  int victim;
  longint victim_wait_max;
  int deficit_checks;
  int catch_ups;
  logic rec_hold;
  longint rec_release_at;
  int core_dones;
  logic watch_wait;
  longint wait_charge;
  longint wait_charge_max;
  longint wait_since;
  longint wait_max;

  // Round marks: the cycles and jobs of each client when both gained a quantum
  typedef struct {
    longint cycles[NumClients];
    int     jobs[NumClients];
  } round_mark_t;
  round_mark_t rounds[$];
  int running_client;
  int running_slot;
  logic running;
  logic running_captured;
  int rec_ready_percent;
  int lane_ready_percent;
  int enable_refuse_percent;
  int records_seen;
  int fine_checked;
  real fine_worst;
  int handovers_checked;
  int refusals_checked;
  int closed_checked;
  int stale_checked;
  int cancels_checked;
  int handover_cancels_checked;
  longint latency_max;
  longint latency_bound;
  logic latency_watch;
  longint latency_submit;
  logic [15:0] next_id;

  // Lane model: eight words and an enable bit per channel
  logic [31:0] lane_regs[NumChannels][HandoverWords];
  logic lane_enabled[NumChannels];
  logic lane_closed[NumChannels];
  gen_t lane_gen[NumChannels];
  logic [31:0] lane_before[HandoverWords];
  lane_log_t lane_log[$];
  sample_index_t first_cmd_count;
  sample_index_t core_done_count;
  int reset_epoch;

  function automatic real absolute(real v);
    return v < 0.0 ? -v : v;
  endfunction

  function automatic void fail(string what);
    errors++;
    $display("ERROR [%0d] %s", cycle, what);
  endfunction

  function automatic void check(logic ok, string what);
    checks++;
    if (!ok) fail(what);
  endfunction

  // Clock, time base and snapshot tap
  initial begin
    clk = 1'b0;
    forever #(HalfPeriod) clk = !clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    model_now <= cycle + 1;
    if (cycle % 14 == 13) begin
      count <= 40'((longint'(count) + 1) & Mask40);
    end
    snap_valid  <= cycle % 56 == 0;
    snap.index  <= 40'(longint'(count) & ~longint'(3));
    snap.sample <= '0;
  end

  function automatic int word_of(chan_reg_e word);
    case (word)
      RegInitCode: return 0;
      RegInitFrac: return 1;
      RegInitCarr: return 2;
      RegStart: return 3;
      RegFreqLo: return 4;
      RegFreqHi: return 5;
      RegRate: return 6;
      RegCodeRate: return 7;
      default: return -1;
    endcase
  endfunction

  // Scheduler lane 2: random ready, one response 1 to 8 cycles later
  initial begin
    cmd_ready = 1'b0;
    lane_rsp_valid = 1'b0;
    lane_rsp = '0;
    forever begin
      @(posedge clk);
      lane_rsp_valid <= 1'b0;
      if (!rst_n) begin
        cmd_ready <= 1'b0;
        continue;
      end
      if (cmd_valid && cmd_ready) begin
        cmd_t c;
        admit_e status;
        logic [31:0] data;
        int w;
        int delay;
        int epoch;
        c = cmd;
        epoch = reset_epoch;
        w = word_of(c.word);
        status = AdmitAccepted;
        data = '0;
        if (lane_log.size() == 0) first_cmd_count = count;
        check(c.src == SrcSearch, "command source is not the search lane");
        case (c.op)
          OpStateRead: begin
            check(c.word == RegState, "state read of another word");
            data = {26'b0, lane_gen[c.chan], 1'b0, lane_enabled[c.chan]};
            // Now and then the host enables and disables the channel right
            // after the state read, so the first control write is stale
            if (!lane_enabled[c.chan] && $urandom_range(0, 3) == 0) begin
              lane_gen[c.chan] = lane_gen[c.chan] + 1'b1;
            end
          end
          OpCfgRead, OpCtlRead: begin
            check(w >= 0, "read of a word the hand-over does not use");
            check((w < 4) == (c.op == OpCfgRead), "read with the wrong bank");
            data = lane_regs[c.chan][w];
          end
          OpCfgWrite, OpCtlWrite: begin
            check(w >= 0, "write of a word the hand-over does not use");
            check((w < 4) == (c.op == OpCfgWrite), "write with the wrong bank");
            // The scheduler checks the search lane's generation on control
            // writes only, and the loop owns the control words of an enabled
            // closed-loop channel
            if (lane_enabled[c.chan] && w < 4) status = AdmitBusy;
            else if (w >= 4 && (c.gen != lane_gen[c.chan] ||
                                (lane_enabled[c.chan] && lane_closed[c.chan])))
              status = AdmitStale;
            else lane_regs[c.chan][w] = c.data;
          end
          OpEnable: begin
            if (lane_enabled[c.chan]) begin
              status = AdmitBusy;
            end else if (int'($urandom_range(0, 99)) < enable_refuse_percent) begin
              status = $urandom_range(0, 1) != 0 ? AdmitOverQuota : AdmitOverTotal;
            end else begin
              lane_enabled[c.chan] = 1'b1;
              lane_gen[c.chan] = lane_gen[c.chan] + 1'b1;
            end
          end
          default: fail("unexpected command op");
        endcase
        lane_log.push_back('{chan: c.chan, cmd: c, status: status});
        delay = $urandom_range(1, 8);
        cmd_ready <= 1'b0;
        repeat (delay) @(posedge clk);
        if (epoch != reset_epoch) continue;
        lane_rsp_valid <= 1'b1;
        lane_rsp.src <= SrcSearch;
        lane_rsp.status <= status;
        lane_rsp.data <= data;
      end else begin
        cmd_ready <= int'($urandom_range(0, 99)) < lane_ready_percent;
      end
    end
  end

  // Record sink backpressure
  always_ff @(posedge clk) begin
    rec_ready <= int'($urandom_range(0, 99)) < rec_ready_percent;
    if (rec_hold) rec_ready <= cycle + 1 == rec_release_at;
  end

  // Reference deficit round robin
  function automatic longint quantum(int c);
    return longint'(weight[c] == 0 ? 1 : weight[c]) * longint'(model_max_cost());
  endfunction

  // A job counts for the round robin six clock edges after the edge that
  // accepted its submit, and send returns one edge after that one
  function automatic logic backlogged(int c);
    for (int s = 0; s < SearchSlots; s++) begin
      if (slots[c][s].state == ModelQueued && slots[c][s].counted <= cycle) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic int queued_count(int c);
    int n = 0;
    for (int s = 0; s < SearchSlots; s++) begin
      if (slots[c][s].state == ModelQueued) n++;
    end
    return n;
  endfunction

  function automatic int oldest(int c);
    int best = -1;
    for (int s = 0; s < SearchSlots; s++) begin
      if (slots[c][s].state == ModelQueued &&
          (best < 0 || slots[c][s].submitted < slots[c][best].submitted)) begin
        best = s;
      end
    end
    return best;
  endfunction

  function automatic logic expect_capture(int c, srch_job_t job);
    return !job.reuse || !tag_valid || tag_client != 1'(c);
  endfunction

  function automatic int predict_client();
    for (int round = 0; round < 64; round++) begin
      int first = 1 - last_client;
      if (backlogged(first) && deficit[first] >= 0) return first;
      if (backlogged(last_client) && deficit[last_client] >= 0) return last_client;
      for (int c = 0; c < NumClients; c++) begin
        if (backlogged(c)) deficit[c] += quantum(c);
      end
      rounds.push_back('{cycles: engine_cycles, jobs: ended_jobs});
    end
    return -1;
  endfunction

  // Job end: the refund of the job that ended, then the idle clients' pay-off
  // and, when an idle client paid off debt and no backlogged client
  // qualifies, the quantum of every backlogged client
  function automatic void boundary(int owner, srch_job_t job, stages_t started);
    logic paid_debt = 1'b0;
    logic waiting = 1'b0;
    logic qualified = 1'b0;
    deficit[owner] += model_refund(job, started);
    if (watch_wait && owner == 1) wait_charge -= model_refund(job, started);
    if (watch_wait && owner == 0) wait_since = model_virtual;
    for (int c = 0; c < NumClients; c++) begin
      if (backlogged(c)) begin
        waiting = 1'b1;
        if (deficit[c] >= 0) qualified = 1'b1;
      end else if (deficit[c] < 0) begin
        paid_debt = 1'b1;
      end
    end
    for (int c = 0; c < NumClients; c++) begin
      if (!backlogged(c)) begin
        deficit[c] = deficit[c] + quantum(c) < 0 ? deficit[c] + quantum(c) : 0;
      end else if (paid_debt && !qualified) begin
        deficit[c] += quantum(c);
      end
    end
    if (paid_debt && waiting && !qualified) begin
      rounds.push_back('{cycles: engine_cycles, jobs: ended_jobs});
      catch_ups++;
    end
  endfunction

  // The deficits against the model, half a cycle after the bench has applied
  // a charge or a job end, when the round robin has taken it too
  task automatic check_deficits(string when);
    longint expected[NumClients] = deficit;
    fork
      begin
        @(negedge clk);
        for (int c = 0; c < NumClients; c++) begin
          check(longint'(dut.u_wdrr.deficit_q[c]) == expected[c], $sformatf(
                "client %0d deficit %0d %s, model %0d",
                c,
                longint'(dut.u_wdrr.deficit_q[c]),
                when,
                expected[c]
                ));
        end
        deficit_checks++;
      end
    join_none
  endtask

  // Dispatch checks, seen when the stand-in takes a job
  always @(posedge clk) begin
    while (model_jobs.size() != 0) begin
      automatic started_t s = model_jobs.pop_front();
      automatic int c = int'(s.client);
      automatic int slot = -1;
      for (int k = 0; k < SearchSlots; k++) begin
        if (slots[c][k].state == ModelQueued && slots[c][k].job.start_phase == s.job.start_phase)
          slot = k;
      end
      if (slot < 0) begin
        fail($sformatf("started job %0d of client %0d is not queued", s.job.start_phase, c));
        continue;
      end
      check(slot == oldest(c), "job started ahead of an older job of its client");
      check(s.capture == expect_capture(c, s.job), "capture decision differs from the tag model");
      check(!running, "job started while another runs");
      if (strict_wdrr) begin
        automatic int expected = predict_client();
        check(expected == c, $sformatf(
              "deficit round robin chose client %0d, model %0d", c, expected));
      end
      begin
        automatic longint cost = model_cost(s.job, s.capture);
        if (strict_wdrr) begin
          deficit[c] -= cost;
          if (queued_count(c) == 1 && deficit[c] > 0) deficit[c] = 0;
          last_client = c;
          check_deficits("after the charge");
        end
        if (watch_wait && c == 1) wait_charge += cost;
        if (watch_wait && c == 0) begin
          check(wait_charge < quantum(1) + model_max_cost(), $sformatf(
                "client 0 started after client 1 was charged %0d cycles", wait_charge));
          check(model_virtual - wait_since <= quantum(1) + model_max_cost() + 4000, $sformatf(
                "client 0 started %0d cycles after its last job end", model_virtual - wait_since));
          if (wait_charge > wait_charge_max) wait_charge_max = wait_charge;
          if (model_virtual - wait_since > wait_max) wait_max = model_virtual - wait_since;
          wait_charge = 0;
        end
        served_cost[c] += cost;
        served_jobs[c]++;
        running_cost = cost;
      end
      if (latency_watch && c == 1) begin
        automatic longint waited = model_virtual - latency_submit;
        if (waited > latency_max) latency_max = waited;
        check(waited <= latency_bound, $sformatf("victim job waited %0d cycles", waited));
        latency_watch = 1'b0;
      end
      if (c == victim) begin
        automatic longint waited = model_virtual - slots[c][slot].queued_at;
        if (waited > victim_wait_max) victim_wait_max = waited;
      end
      running_since = model_virtual;
      slots[c][slot].state = ModelRunning;
      running = 1'b1;
      running_client = c;
      running_slot = slot;
      running_captured = s.capture;
      if (s.capture) tag_valid = 1'b0;
    end
  end

  always @(posedge clk) begin
    if (dut.u_core.done_valid_o) core_done_count = count;
    if (dut.u_core.done_valid_o) core_dones++;
  end

  // Length of the fine-frequency stage, which the price counts as 1,200
  // cycles beside the fine pass
  int fine_cycles;
  int fine_longest;
  always @(posedge clk) begin
    if (dut.fine_start) fine_cycles = 0;
    else fine_cycles++;
    if (dut.fine_done) begin
      if (fine_cycles > fine_longest) fine_longest = fine_cycles;
      check(fine_cycles <= 1200, $sformatf("fine-frequency stage took %0d cycles", fine_cycles));
    end
  end

  // Port request driver
  task automatic send(input srch_req_t r, output srch_rsp_t answer);
    req <= r;
    req_valid <= 1'b1;
    do @(posedge clk); while (!req_ready);
    req_valid <= 1'b0;
    do @(posedge clk); while (!rsp_valid);
    answer = rsp;
  endtask

  task automatic submit(input int c, input srch_job_t job, output int slot);
    srch_req_t r;
    srch_rsp_t a;
    int free_slot = -1;
    for (int s = SearchSlots - 1; s >= 0; s--) begin
      if (!queued[c][s]) free_slot = s;
    end
    r = '0;
    r.client = 1'(c);
    r.op = SrchSubmit;
    r.job = job;
    send(r, a);
    slot = -1;
    if (a.status == JobAccepted) begin
      // A slot can only free up while the request waits, never fill
      check(free_slot < 0 || int'(a.slot) <= free_slot, "submit did not take the lowest free slot");
      check(slots[c][a.slot].state == ModelFree, "submit took a slot the model holds");
      slots[c][a.slot] = '{
          state: ModelQueued,
          job: job,
          submitted: cycle,
          queued_at: model_virtual,
          counted: cycle + 6,
          cancel_sent: 1'b0
      };
      slot = int'(a.slot);
    end else begin
      check(a.status == JobQueueFull, "submit refused with a status other than queue full");
      check(queued[c] == '1 || free_slot < 0, "queue full reported with a free slot");
    end
  endtask

  task automatic cancel(input int c, input int slot, output job_status_e status);
    srch_req_t   r;
    srch_rsp_t   a;
    model_slot_e prior;
    r = '0;
    r.client = 1'(c);
    r.op = SrchCancel;
    r.slot = 3'(slot);
    prior = slots[c][slot].state;
    send(r, a);
    status = a.status;
    if (a.status == JobAccepted) begin
      check(slots[c][slot].state inside {ModelQueued, ModelRunning},
            "cancel accepted for a slot the model holds free");
      if (slots[c][slot].state == ModelQueued) slots[c][slot].state = ModelDropped;
      slots[c][slot].cancel_sent = 1'b1;
    end else begin
      check(a.status == JobNoSuchJob, "cancel answered with a status other than no such job");
      check(prior != ModelQueued || slots[c][slot].state != ModelQueued,
            "cancel of a queued job refused");
    end
  endtask

  // Jobs
  function automatic srch_job_t make_job(int c, logic fine, logic handover, logic reuse,
                                         logic detect, int size);
    srch_job_t j;
    j = '0;
    j.code_base = 15'($urandom_range(0, 1000));
    j.code_len_m1 = 14'(1022);
    j.code_rate = 32'(107374182 + $urandom_range(0, 4000) - 2000);
    j.start_phase = next_id;
    next_id++;
    if (size == 0) begin
      j.phases_m1 = 11'($urandom_range(0, 255));
      j.bins_m1   = 6'($urandom_range(0, 4));
      j.noncoh_m1 = 3'($urandom_range(0, 1));
    end else begin
      j.phases_m1 = 11'($urandom_range(1024, 2047));
      j.bins_m1   = 6'($urandom_range(20, 40));
      j.noncoh_m1 = 3'($urandom_range(2, 7));
    end
    if (size == 2) begin
      j.phases_m1 = 11'd2047;
      j.bins_m1   = 6'd40;
      j.noncoh_m1 = 3'd7;
    end
    j.step = 8'($urandom_range(1, 255));
    j.center_hz = 32'($urandom_range(0, 9000)) - 32'd4500;
    j.spacing_hz = 16'($urandom_range(100, 20000));
    j.threshold = detect ? 16'($urandom_range(16, 16'h7fff)) : 16'hc000;
    j.fine = fine;
    j.reuse = reuse;
    j.handover = handover;
    j.handover_chan = 7'($urandom_range(0, 63) + (c == 1 ? ChanSplit : 0));
    return j;
  endfunction

  // Fine frequency of the stand-in's sub-blocks, in double precision
  function automatic real expected_fine_hz(srch_job_t job);
    real re[128];
    real im[128];
    real amp[128];
    int peak = 0;
    real minus;
    real plus;
    real delta;
    for (int k = 0; k < 128; k++) begin
      re[k] = 0.0;
      im[k] = 0.0;
      for (int n = 0; n < SubBlocks; n++) begin
        real xr = real'(model_sub(job, n, 1'b0));
        real xi = real'(model_sub(job, n, 1'b1));
        real a = -2.0 * Pi * real'(k * n) / 128.0;
        re[k] += xr * $cos(a) - xi * $sin(a);
        im[k] += xr * $sin(a) + xi * $cos(a);
      end
      amp[k] = $sqrt(re[k] * re[k] + im[k] * im[k]);
      if (amp[k] > amp[peak]) peak = k;
    end
    minus = amp[(peak+127)%128];
    plus  = amp[(peak+1)%128];
    delta = minus + plus > 0.0 ? (plus - minus) / (plus + minus) : 0.0;
    return (real'(peak >= 64 ? peak - 128 : peak) + delta) * 62.5;
  endfunction

  // Forward hand-over steps in the lane log: state read, eight reads, eight
  // writes and the enable, all accepted
  function automatic int forward_steps(int chan);
    int step = 0;
    foreach (lane_log[k]) begin
      lane_log_t e = lane_log[k];
      logic expected;
      if (int'(e.chan) != chan || e.status != AdmitAccepted) return step;
      if (step == 0) expected = e.cmd.op == OpStateRead;
      else if (step <= HandoverWords)
        expected = e.cmd.op inside {OpCfgRead, OpCtlRead} && word_of(e.cmd.word) == step - 1;
      else if (step <= 2 * HandoverWords)
        expected = e.cmd.op inside {OpCfgWrite, OpCtlWrite} && word_of(
            e.cmd.word
        ) == step - HandoverWords - 1;
      else expected = e.cmd.op == OpEnable;
      if (!expected) return step;
      step++;
    end
    return step;
  endfunction

  function automatic logic handover_sequence_complete(int chan);
    return forward_steps(chan) == 2 * HandoverWords + 2;
  endfunction

  // A hand-over cancelled after s commands: the writes among them are undone
  // newest first with the saved words, the record names step s as the first
  // not issued, and the channel stays disabled with its old words
  task automatic check_cancelled_handover(int chan, admit_e outcome, int stop_step);
    int issued = forward_steps(chan);
    int written = issued > HandoverWords + 1 ? issued - HandoverWords - 1 : 0;
    handover_cancels_checked++;
    check(lane_log.size() == issued + written, $sformatf(
          "cancelled hand-over: %0d commands after %0d forward steps, expected %0d",
          lane_log.size(),
          issued,
          issued + written
          ));
    for (int k = issued; k < lane_log.size(); k++) begin
      int undo = written - 1 - (k - issued);
      check(lane_log[k].cmd.op inside {OpCfgWrite, OpCtlWrite} && word_of(lane_log[k].cmd.word
            ) == undo && lane_log[k].cmd.data == lane_before[undo], $sformatf(
            "cancelled hand-over: undo command %0d wrong", k));
    end
    check(stop_step == issued && outcome == AdmitAccepted, $sformatf(
          "cancelled hand-over: record names step %0d with outcome %0d, expected step %0d",
          stop_step,
          outcome,
          issued
          ));
    check(!lane_enabled[chan], "cancelled hand-over enabled the channel");
    for (int w = 0; w < HandoverWords; w++) begin
      check(lane_regs[chan][w] == lane_before[w], $sformatf(
            "cancelled hand-over changed word %0d", w));
    end
  endtask

  // Hand-over checks against the lane log
  task automatic check_handover(int c, srch_job_t job, logic [RecordW-1:0] d,
                                logic cancel_sent = 1'b0);
    int n = lane_log.size();
    int chan = int'(job.handover_chan);
    admit_e outcome = admit_e'(d[26:24]);
    int stop_step = int'(d[31:27]);
    logic [31:0] start_block = d[351:320];
    logic [ChipW-1:0] chip = d[365:352];
    logic [31:0] frac = d[415:384];
    longint carr = longint'($signed(d[463:416]));
    longint rate = longint'(d[511:480]);
    longint doppler_q8 = longint'($signed(d[223:192]));
    longint fine_q8 = d[13] ? longint'($signed(d[255:224])) : 0;
    longint code_phase = longint'($signed(d[191:160]));
    longint snap_start = longint'(d[295:256]);
    real f_hz = real'(doppler_q8 + fine_q8) / 256.0;
    real offset_hz = f_hz - real'($signed(job.center_hz));
    real rate_expected = real'(job.code_rate) * (1.0 + offset_hz / 1575.42e6);
    real carr_expected = f_hz * (2.0 ** 48) / 40.92e6;
    longint block_low = ((longint'(core_done_count) >> 8) + 16) & 64'hFFFF_FFFF;
    longint block_high = ((longint'(first_cmd_count) >> 8) + 16) & 64'hFFFF_FFFF;
    int expected_count;
    handovers_checked++;
    check(longint'(start_block) >= block_low && longint'(start_block) <= block_high, $sformatf(
          "start block %0d outside %0d..%0d", start_block, block_low, block_high));
    if (absolute(real'(rate) - rate_expected) > 2.0)
      fail($sformatf(
           "code rate %0d, expected %f (job rate %0d, offset %f Hz)",
           rate,
           rate_expected,
           job.code_rate,
           offset_hz
           ));
    if (absolute(real'(carr) - carr_expected) > 16.0)
      fail($sformatf("carrier word %0d, expected %f", carr, carr_expected));
    begin
      longint since = ((longint'(start_block) << 8) - snap_start) & Mask40;
      real elapsed = real'(since) - 4.0 * real'(code_phase) / 256.0;
      real chips = elapsed * real'(rate) / (2.0 ** 32);
      real length = real'(job.code_len_m1) + 1.0;
      real wrapped = chips - length * $floor(chips / length);
      real got = real'(chip) + real'(frac) / (2.0 ** 32);
      real err = got - wrapped;
      if (err > length / 2.0) err -= length;
      if (err < -length / 2.0) err += length;
      if (absolute(err) > 1.0e-5)
        fail($sformatf("projected code phase %f, expected %f", got, wrapped));
    end

    // A cancel stops the sequence after the command in flight and undoes the
    // writes already made, as for a refusal, unless the enable was sent
    if (cancel_sent && !handover_sequence_complete(chan)) begin
      check_cancelled_handover(chan, outcome, stop_step);
      return;
    end

    // Command sequence: state, eight reads, eight writes, enable, undo on refusal
    begin
      int step = 0;
      int refused = -1;
      for (int k = 0; k < n; k++) begin
        lane_log_t e = lane_log[k];
        check(int'(e.chan) == chan, "hand-over command to another channel");
        if (refused < 0) begin
          if (step == 0) begin
            check(e.cmd.op == OpStateRead, "step 0 is not the state read");
          end else if (step <= HandoverWords) begin
            check(e.cmd.op inside {OpCfgRead, OpCtlRead} && word_of(e.cmd.word) == step - 1,
                  $sformatf("step %0d is not the read of word %0d", step, step - 1));
          end else if (step <= 2 * HandoverWords) begin
            check(e.cmd.op inside {OpCfgWrite, OpCtlWrite} && word_of(e.cmd.word
                  ) == step - HandoverWords - 1, $sformatf(
                  "step %0d is not a write of word %0d", step, step - HandoverWords - 1));
          end else begin
            check(e.cmd.op == OpEnable, "the last step is not the enable");
          end
          if (e.status != AdmitAccepted) refused = step;
          step++;
        end else begin
          int undo = (refused > HandoverWords ? refused - HandoverWords - 1 : 0) - 1 -
              (k - refused - 1);
          check(e.cmd.op inside {OpCfgWrite, OpCtlWrite} && word_of(e.cmd.word
                ) == undo && e.cmd.data == lane_before[undo], $sformatf("undo command %0d wrong", k
                ));
        end
      end
      expected_count = refused < 0 ? 2 * HandoverWords + 2 :
          refused + 1 + (refused > HandoverWords ? refused - HandoverWords - 1 : 0);
      check(n == expected_count, $sformatf("%0d hand-over commands, expected %0d", n, expected_count
            ));
      if (refused < 0) begin
        check(outcome == AdmitAccepted && stop_step == 31, "accepted hand-over reports a stop");
        check(lane_enabled[chan], "accepted hand-over left the channel disabled");
        if (lane_closed[chan]) closed_checked++;
        check(
            lane_regs[chan][0] == {18'b0, chip} && lane_regs[chan][1] == frac &&
              lane_regs[chan][3] == start_block && lane_regs[chan][4] == d[447:416] &&
              lane_regs[chan][5] == {16'b0, d[463:448]} && lane_regs[chan][6] == 32'b0 &&
              lane_regs[chan][7] == d[511:480] && lane_regs[chan][2] == 32'b0,
            "channel words differ from the record");
      end else begin
        refusals_checked++;
        if (lane_log[refused].status == AdmitStale) stale_checked++;
        check(stop_step == refused && outcome == lane_log[refused].status,
              "record does not name the refused step and its outcome");
        for (int w = 0; w < HandoverWords; w++) begin
          check(lane_regs[chan][w] == lane_before[w] || lane_enabled[chan], $sformatf(
                "refused hand-over changed word %0d", w));
        end
      end
    end
  endtask

  // Record scoreboard, run when a record is first presented, which is also
  // when its slot is freed
  logic rec_valid_last;
  logic rec_ready_last;
  always @(posedge clk) begin
    rec_valid_last <= rec_valid && rst_n;
    rec_ready_last <= rec_ready;
  end

  always @(posedge clk) begin
    if (rst_n && rec_valid && !(rec_valid_last && !rec_ready_last)) begin
      automatic logic [RecordW-1:0] d = rec.data;
      automatic int c = int'(rec.client);
      automatic int slot = int'(d[10:8]);
      automatic model_entry_t e = slots[c][slot];
      automatic int rel = e.job.handover ? int'(e.job.handover_chan) - (c == 1 ? ChanSplit : 0) : 0;
      records_seen++;
      check(d[3:0] == 4'(RecSearch) && d[4] == 1'b0, "record type or gap bit wrong");
      check(d[11] == e.job.handover && int'(d[22:16]) == rel, "hand-over flag or channel wrong");
      if (e.state == ModelDropped) begin
        cancels_checked++;
        check(d[6] && !d[5] && !d[7] && !d[12] && !d[13] && d[RecordW-1:32] == '0,
              "record of a cancelled queued job wrong");
      end else if (e.state == ModelRunning && running && running_client == c &&
                   running_slot == slot) begin
        core_result_t r;
        stages_t started;
        logic early_cancel;
        started = '{passes: 0, refine: 1'b0, fine: 1'b0};
        if (model_results.size() == 0) begin
          fail("record of a running job ahead of its result");
        end else begin
          r = model_results.pop_front();
          started = model_stages.pop_front();
          early_cancel = r.cancelled;
          check(d[5] == r.detected && d[7] == r.invalid_snap, "detected or invalid flag wrong");
          check(d[6] == (r.cancelled || e.cancel_sent), "cancelled flag wrong");
          check(d[14] == running_captured, "capture flag wrong");
          check(
              d[63:32] == r.peak && d[111:64] == r.grid_sum && d[138:128] == r.peak_phase &&
                d[149:144] == r.peak_bin && d[191:160] == r.code_phase &&
                d[223:192] == r.doppler && d[295:256] == r.snap_start &&
                d[303:296] == r.capture,
              "grid fields differ from the datapath result");
          if (e.cancel_sent) cancels_checked++;
          if (running_captured) begin
            tag_valid  = !r.invalid_snap && !r.cancelled;
            tag_client = 1'(c);
          end
          if (d[13]) begin
            automatic real got = real'($signed(d[255:224])) / 256.0;
            automatic real expected = expected_fine_hz(e.job);
            fine_checked++;
            check(e.job.fine && r.detected && !r.invalid_snap && !r.cancelled,
                  "fine frequency on a job that should have none");
            if (absolute(got - expected) > fine_worst) fine_worst = absolute(got - expected);
            if (absolute(got - expected) > 0.1)
              fail($sformatf("fine frequency %f Hz, expected %f Hz", got, expected));
          end else begin
            check(!(e.job.fine && r.detected && !r.invalid_snap && !e.cancel_sent),
                  "fine frequency missing");
          end
          if (d[12]) begin
            check(e.job.handover && r.detected && !r.invalid_snap && !early_cancel,
                  "hand-over on a job that should have none");
            check_handover(c, e.job, d, e.cancel_sent);
          end else begin
            check(!(e.job.handover && r.detected && !r.invalid_snap && !e.cancel_sent),
                  "hand-over missing");
            check(lane_log.size() == 0, "commands without a hand-over");
            check(d[26:24] == '0 && d[31:27] == 5'h1F && d[511:320] == '0,
                  "hand-over fields set without a hand-over");
          end
        end
        running = 1'b0;
        lane_log.delete();
        engine_cycles[c] += model_virtual - running_since;
        ended_jobs[c]++;
        if (strict_wdrr) begin
          boundary(c, e.job, started);
          check_deficits("after the job end");
        end
      end else begin
        fail($sformatf("record for slot %0d of client %0d, which holds no job", slot, c));
      end
      slots[c][slot].state = ModelFree;
    end
  end

  // Channel words as they were when the hand-over began
  always @(posedge clk) begin
    if (dut.u_handover.start_i) begin
      for (int w = 0; w < HandoverWords; w++) begin
        lane_before[w] = lane_regs[dut.job_q.handover_chan][w];
      end
    end
  end

  // A slot is freed exactly when its record goes into the output register
  logic [NumClients-1:0][SearchSlots-1:0] queued_last;
  always @(posedge clk) begin
    queued_last <= queued;
    if (rst_n && dut.rst_ni) begin
      for (int c = 0; c < NumClients; c++) begin
        for (int s = 0; s < SearchSlots; s++) begin
          if (queued_last[c][s] && !queued[c][s]) begin
            check(rec_valid && int'(rec.client) == c && int'(rec.data[10:8]) == s,
                  "slot freed without its record");
          end
        end
      end
    end
  end

  task automatic reset_dut();
    reset_epoch++;
    rst_n <= 1'b0;
    repeat (5) @(posedge clk);
    for (int c = 0; c < NumClients; c++) begin
      for (int s = 0; s < SearchSlots; s++) slots[c][s].state = ModelFree;
      deficit[c] = 0;
      served_cost[c] = 0;
      served_jobs[c] = 0;
      engine_cycles[c] = 0;
      ended_jobs[c] = 0;
    end
    rounds.delete();
    model_jobs.delete();
    model_results.delete();
    model_stages.delete();
    lane_log.delete();
    running = 1'b0;
    tag_valid = 1'b0;
    last_client = 1;
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic wait_idle(longint limit);
    longint start = cycle;
    while ((queued != '0 || rec_valid || running) && cycle - start < limit) @(posedge clk);
    check(queued == '0, "jobs still queued after the wait");
  endtask

  // Directed cases: queue full, cancels, fine, hand-over, cut snapshot
  task automatic directed();
    int slot;
    int slots_taken[$];
    job_status_e status;
    srch_job_t j;

    $display("directed: queue full and cancels");
    submit(0, make_job(0, 0, 0, 0, 1, 1), slot);
    for (int k = 0; k < SearchSlots; k++) begin
      submit(0, make_job(0, 0, 0, 1, 1, 0), slot);
      if (k < SearchSlots - 1) check(slot >= 0, "submit refused with free slots");
      else check(slot < 0, "ninth job accepted");
      if (slot >= 0) slots_taken.push_back(slot);
    end
    cancel(0, slots_taken[2], status);
    check(status == JobAccepted, "cancel of a queued job refused");
    cancel(0, slots_taken[2], status);
    check(status == JobNoSuchJob, "second cancel of one slot accepted");
    cancel(1, 5, status);
    check(status == JobNoSuchJob, "cancel of an empty slot accepted");
    repeat (20) @(posedge clk);
    while (!running) @(posedge clk);
    cancel(running_client, running_slot, status);
    check(status == JobAccepted, "cancel of the running job refused");
    wait_idle(2_000_000);

    $display("directed: cancel in the fine-frequency stage");
    j = make_job(1, 1, 0, 0, 1, 0);
    submit(1, j, slot);
    while (!dut.fine_busy) @(posedge clk);
    repeat ($urandom_range(0, 400)) @(posedge clk);
    begin
      longint at = cycle;
      cancel(1, slot, status);
      check(status == JobAccepted, "cancel during the FFT refused");
      while (dut.fine_busy) @(posedge clk);
      check(cycle - at <= 64, "FFT still running 64 cycles after the cancel");
    end
    wait_idle(200_000);

    $display("directed: fine frequency and hand-over, accepted and refused");
    enable_refuse_percent = 0;
    for (int k = 0; k < 6; k++) begin
      submit(k % 2, make_job(k % 2, 1, 1, 0, 1, 0), slot);
      wait_idle(400_000);
    end
    enable_refuse_percent = 100;
    submit(0, make_job(0, 1, 1, 1, 1, 0), slot);
    wait_idle(400_000);
    enable_refuse_percent = 30;
    // A channel that is already enabled refuses the first write
    j = make_job(1, 0, 1, 1, 1, 0);
    lane_enabled[j.handover_chan] = 1'b1;
    submit(1, j, slot);
    wait_idle(400_000);

    $display("directed: cut snapshot clears the tag");
    submit(0, make_job(0, 0, 0, 0, 1, 0), slot);
    while (!(running && running_captured)) @(posedge clk);
    repeat (100) @(posedge clk);
    snap_cut <= 1'b1;
    @(posedge clk);
    snap_cut <= 1'b0;
    wait_idle(400_000);
    check(!tag_valid, "tag model still valid after a cut");
    submit(0, make_job(0, 0, 0, 1, 1, 0), slot);
    wait_idle(400_000);
  endtask

  // Detecting hand-over jobs cancelled before the first command, among the
  // reads, among the writes and just before the enable
  task automatic handover_cancels();
    int cut[] = '{0, 1, 5, 10, 13, 16};
    int slot;
    job_status_e status;
    enable_refuse_percent = 0;
    foreach (cut[k]) begin
      srch_job_t j = make_job(k % 2, 1'b0, 1'b1, 1'b0, 1'b1, 0);
      submit(k % 2, j, slot);
      begin
        longint since = cycle;
        while (!dut.u_handover.start_i && cycle - since < 2_000_000) @(posedge clk);
        check(dut.u_handover.start_i, "the detecting job never started its hand-over");
      end
      while (lane_log.size() < cut[k]) @(posedge clk);
      cancel(k % 2, slot, status);
      check(status == JobAccepted, "cancel during the hand-over refused");
      wait_idle(400_000);
    end
    check(handover_cancels_checked >= 4, $sformatf(
          "only %0d cancelled hand-overs were checked", handover_cancels_checked));
  endtask

  // Random traffic from both clients with cancels and hand-overs
  task automatic random_traffic(int jobs);
    int done_jobs = 0;
    int slot;
    job_status_e status;
    while (done_jobs < jobs) begin
      int c = $urandom_range(0, 1);
      int action = $urandom_range(0, 9);
      if (action < 6) begin
        submit(c, make_job(
               c,
               1'($urandom_range(
                   0, 1
               )),
               $urandom_range(
                   0, 2
               ) == 0,
               1'($urandom_range(
                   0, 1
               )),
               $urandom_range(
                   0, 3
               ) != 0,
               0
               ), slot);
        if (slot >= 0) done_jobs++;
      end else if (action < 8) begin
        cancel(c, $urandom_range(0, SearchSlots - 1), status);
      end else begin
        repeat ($urandom_range(10, 3000)) @(posedge clk);
      end
    end
    wait_idle(4_000_000);
  endtask

  // Both clients always backlogged, the first also cancelling and resubmitting
  // Flood job of client c, with the client's fixed phase step when one is given
  function automatic srch_job_t flood_job(int c, logic reuse, int step);
    srch_job_t j;
    j = make_job(c, 0, 0, reuse, 1, 1);
    if (step > 0) j.step = 8'(step);
    return j;
  endfunction

  task automatic flood(int jobs, int w0, int w1, int step0 = 0, int step1 = 0);
    int slot;
    int dispatched = 0;
    job_status_e status;
    real share;
    real target;
    weight[0] = 8'(w0);
    weight[1] = 8'(w1);
    reset_dut();
    strict_wdrr = 1'b1;
    for (int c = 0; c < NumClients; c++) begin
      for (int k = 0; k < 4; k++) submit(c, flood_job(c, 1, c == 0 ? step0 : step1), slot);
    end
    while (served_jobs[0] + served_jobs[1] < jobs) begin
      for (int c = 0; c < NumClients; c++) begin
        while (queued_count(c) <
               4) submit(c, flood_job(c, 1'($urandom_range(0, 1)), c == 0 ? step0 : step1), slot);
      end
      if ($urandom_range(0, 15) == 0) begin
        int youngest = -1;
        for (int s = 0; s < SearchSlots; s++) begin
          if (slots[0][s].state == ModelQueued &&
              (youngest < 0 || slots[0][s].submitted > slots[0][youngest].submitted))
            youngest = s;
        end
        if (youngest >= 0 && youngest != oldest(0)) cancel(0, youngest, status);
      end
      repeat (50) @(posedge clk);
    end
    strict_wdrr = 1'b0;
    share = real'(engine_cycles[1]) / real'(engine_cycles[0] + engine_cycles[1]);
    target = real'(w1) / real'(w0 + w1);
    $display(
        "flood %0d:%0d, steps %0d and %0d: client 1 share %f of engine cycles and %f of price over %0d jobs, weight %f",
        w0, w1, step0, step1, share, real'(served_cost[1]) / real'(served_cost[0] + served_cost[1]),
        ended_jobs[0] + ended_jobs[1], target);
    check(absolute(share - target) <= 0.05 * target, "client 1 share off its weight by over 5%");
  endtask

  // Small jobs of the victim: one bin mostly, and now and then 5 bins of 256
  // phases and 2 sums, with fine frequency on some detecting ones
  function automatic srch_job_t small_job(int c, logic detect, int n);
    srch_job_t j;
    j = make_job(c, detect && n % 16 == 5, 1'b0, 1'b1, detect, 0);
    if (n % 4 == 3) begin
      j.bins_m1   = 6'd4;
      j.phases_m1 = 11'd255;
      j.noncoh_m1 = 3'd1;
      j.step      = 8'd2;
    end else begin
      j.bins_m1   = 6'd0;
      j.phases_m1 = 11'($urandom_range(0, 63));
      j.noncoh_m1 = 3'd0;
      j.step      = 8'($urandom_range(1, 4));
    end
    return j;
  endfunction

  // Flooder jobs: larger grids that find nothing, except every fourth, which
  // detects and hands over to one of two channels whose enables the flooder
  // cycles. Medium jobs take 0.4 M to 14 M cycles, large ones 2.5 M to 41 M.
  function automatic srch_job_t flooder_job(int c, int n, logic long_jobs);
    srch_job_t j;
    j = make_job(c, 1'b0, n % 4 == 0, 1'b1, n % 4 == 0, 0);
    j.bins_m1 = long_jobs ? 6'($urandom_range(14, 29)) : 6'($urandom_range(4, 19));
    j.phases_m1 = long_jobs ? 11'($urandom_range(1023, 2047)) : 11'($urandom_range(511, 1023));
    j.noncoh_m1 = 3'($urandom_range(0, 3));
    j.step = 8'($urandom_range(1, 32));
    j.handover_chan = 7'(n % 2 + (c == 1 ? ChanSplit : 0));
    return j;
  endfunction

  // Client 1 keeps three small jobs queued against client 0's flood. The
  // shares are taken between the second and the last time both clients gained
  // a quantum, so the window holds whole rounds of the round robin.
  task automatic share_run(int w0, int w1, logic detect, logic long_jobs, int min_rounds,
                           int min_jobs);
    int slot;
    int sent[NumClients] = '{0, 0};
    longint toggle_at;
    real share;
    real target;
    int window_jobs[NumClients];
    longint window_cycles[NumClients];
    weight[0] = 8'(w0);
    weight[1] = 8'(w1);
    reset_dut();
    victim = 1;
    victim_wait_max = 0;
    strict_wdrr = 1'b1;
    toggle_at = cycle;
    forever begin
      if (rounds.size() > min_rounds && rounds[$].jobs[1] - rounds[1].jobs[1] >= min_jobs) break;
      while (queued_count(
          0
      ) < 4) begin
        submit(0, flooder_job(0, sent[0], long_jobs), slot);
        sent[0]++;
      end
      while (queued_count(
          1
      ) < 3) begin
        submit(1, small_job(1, detect, sent[1]), slot);
        sent[1]++;
      end
      if (cycle >= toggle_at && !(running && slots[running_client][running_slot].job.handover)) begin
        automatic int chan = $urandom_range(0, 1);
        lane_enabled[chan] = !lane_enabled[chan];
        toggle_at = cycle + longint'($urandom_range(500, 5000));
      end
      repeat (4) @(posedge clk);
    end
    strict_wdrr = 1'b0;
    for (int c = 0; c < NumClients; c++) begin
      window_jobs[c]   = rounds[$].jobs[c] - rounds[1].jobs[c];
      window_cycles[c] = rounds[$].cycles[c] - rounds[1].cycles[c];
    end
    share  = real'(window_cycles[1]) / real'(window_cycles[0] + window_cycles[1]);
    target = real'(w1) / real'(w0 + w1);
    $display(
        "share %0d:%0d, victim %s, %s flooder: client 1 share %f over %0d rounds, %0d and %0d jobs, weight %f; worst start delay %0d cycles",
        w0, w1, detect ? "detecting" : "not detecting", long_jobs ? "large" : "medium", share,
        rounds.size() - 2, window_jobs[1], window_jobs[0], target, victim_wait_max);
    check(absolute(share - target) <= 0.05 * target, "client 1 share off its weight by over 5%");
    check(victim_wait_max <= model_max_cost(), $sformatf(
          "a victim job started %0d cycles after it was queued", victim_wait_max));
    victim = -1;
  endtask

  // A client flooding with large jobs and an idle one that now and then
  // submits a maximal job, whose debt must be paid off while it is idle
  task automatic victim_latency(int jobs);
    int slot;
    weight[0] = 8'd1;
    weight[1] = 8'd1;
    reset_dut();
    latency_bound = model_max_cost() + 4000;
    latency_max   = 0;
    while (served_jobs[1] < jobs) begin
      while (queued_count(0) < 6) submit(0, make_job(0, 0, 0, 1, 1, 1), slot);
      if (!latency_watch && queued_count(
              1
          ) == 0 && !(running && running_client == 1) && $urandom_range(
              0, 20
          ) == 0) begin
        submit(1, make_job(1, 0, 0, 0, 1, 2), slot);
        latency_submit = model_virtual;
        latency_watch  = 1'b1;
      end
      repeat (100) @(posedge clk);
    end
    $display("victim latency: worst %0d cycles, bound %0d", latency_max, latency_bound);
  endtask

  // Client 0 floods in debt while client 1 sits out each of its job ends idle
  // and has its next job counted in the cycle of the next pick. The bench
  // holds the record sink, so a job ends in the cycle after the held record
  // is taken, and times that so the job end falls five cycles after the
  // cycle in which client 1's submit was accepted.
  task automatic resubmit_at_pick(int jobs);
    int slot;
    int done_seen;
    int records_before;
    weight[0] = 8'd1;
    weight[1] = 8'd1;
    reset_dut();
    strict_wdrr = 1'b1;
    rec_hold = 1'b1;
    rec_release_at = 0;
    watch_wait = 1'b1;
    wait_charge = 0;
    wait_charge_max = 0;
    wait_max = 0;
    wait_since = model_virtual;
    catch_ups = 0;
    done_seen = core_dones;
    for (int k = 0; k < 4; k++) submit(0, make_job(0, 0, 0, 1, 0, 1), slot);
    submit(1, make_job(1, 0, 0, 0, 0, 0), slot);
    while (served_jobs[1] < jobs) begin
      while (queued_count(0) < 4) submit(0, make_job(0, 0, 0, 1, 0, 1), slot);
      while (core_dones == done_seen) @(posedge clk);
      done_seen = core_dones;
      records_before = records_seen;
      repeat (20) @(posedge clk);

      // Only a job whose record waits behind the held one is let out
      if (records_seen == records_before) begin
        if (running_client == 1 && queued_count(1) == 0) begin
          submit(1, make_job(1, 0, 0, 0, 0, 0), slot);
        end
        rec_release_at = cycle + 3;
        while (cycle <= rec_release_at + 4) @(posedge clk);
      end
    end
    rec_hold = 1'b0;
    wait_idle(400_000);
    strict_wdrr = 1'b0;
    watch_wait  = 1'b0;
    check(served_jobs[0] >= jobs - 1, $sformatf(
          "client 0 ran %0d jobs beside %0d of client 1", served_jobs[0], served_jobs[1]));
    check(catch_ups > 0, "no quantum round at a pay-off");
    $display(
        "resubmit at the pick: %0d and %0d jobs, %0d rounds at a pay-off, worst charge %0d and wait %0d cycles before client 0",
        served_jobs[0], served_jobs[1], catch_ups, wait_charge_max, wait_max);
  endtask

  initial begin
    string runs;
    errors = 0;
    checks = 0;
    part = '0;
    part.locked = 1'b1;
    part.chan_split = 8'(ChanSplit);
    weight = {8'd1, 8'd1};
    req_valid = 1'b0;
    req = '0;
    snap_cut = 1'b0;
    rec_ready_percent = 70;
    lane_ready_percent = 60;
    enable_refuse_percent = 30;
    strict_wdrr = 1'b0;
    latency_watch = 1'b0;
    rec_hold = 1'b0;
    rec_release_at = 0;
    core_dones = 0;
    watch_wait = 1'b0;
    catch_ups = 0;
    victim = -1;
    deficit_checks = 0;
    next_id = 16'd1;
    runs = "control";
    void'($value$plusargs("runs=%s", runs));
    for (int ch = 0; ch < NumChannels; ch++) begin
      lane_enabled[ch] = 1'b0;
      lane_closed[ch] = $urandom_range(0, 7) == 0;
      lane_gen[ch] = gen_t'($urandom);
      for (int w = 0; w < HandoverWords; w++) lane_regs[ch][w] = $urandom;
    end
    rst_n = 1'b0;
    reset_dut();

    // Small victim jobs against a flooder, over whole rounds of the round robin
    if (runs == "share_w1") begin
      share_run(1, 1, 1'b1, 1'b0, 6, 200);
      share_run(1, 1, 1'b0, 1'b0, 6, 200);
    end else if (runs == "share_w3") begin
      share_run(3, 1, 1'b1, 1'b1, 6, 200);
      share_run(3, 1, 1'b0, 1'b1, 6, 200);
    end else if (runs == "share_w3_wait") begin
      share_run(3, 1, 1'b1, 1'b0, 6, 200);
      share_run(3, 1, 1'b0, 1'b0, 6, 200);
    end else if (runs == "handover_cancel") begin
      handover_cancels();
    end else begin
      directed();
      $display("random traffic");
      random_traffic(120);

      $display("reset under traffic");
      begin
        int slot;
        for (int k = 0; k < 5; k++) submit(k % 2, make_job(k % 2, 1, 1, 0, 1, 0), slot);
        repeat ($urandom_range(100, 3000)) @(posedge clk);
      end

      flood(200, 1, 1);
      flood(200, 3, 1);
      flood(200, 1, 1, 255, 1);
      victim_latency(12);
      resubmit_at_pick(40);
    end

    $display("fine frequency: worst error %f Hz over %0d jobs, longest stage %0d cycles",
             fine_worst, fine_checked, fine_longest);
    $display(
        "records %0d, fine %0d, hand-overs %0d (refused %0d, stale %0d, closed loop %0d), cancels %0d, deficit checks %0d, checks %0d",
        records_seen, fine_checked, handovers_checked, refusals_checked, stale_checked,
        closed_checked, cancels_checked, deficit_checks, checks);
    if (runs == "handover_cancel") begin
      if (handovers_checked == 0 || cancels_checked == 0) fail("a feature went unchecked");
    end else if (fine_checked == 0 || handovers_checked == 0 || refusals_checked == 0 ||
        (runs == "control" && (cancels_checked == 0 || stale_checked == 0 || closed_checked == 0)) ||
        deficit_checks == 0) begin
      fail("a feature went unchecked");
    end
    if (errors != 0) $fatal(1, "TEST FAILED with %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    automatic longint limit = 400_000_000;
    void'($value$plusargs("max_cycles=%d", limit));
    wait (cycle >= limit);
    $fatal(1, "TEST FAILED: cycle limit");
  end

endmodule
