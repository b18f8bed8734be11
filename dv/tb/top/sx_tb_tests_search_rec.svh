// Search result records of cancelled jobs

// With PART_CHAN at 88, each client submits two jobs and cancels them, the
// second while it waits in the queue and the first while it captures its
// snapshot. Jobs without a hand-over must name channel 0, and jobs with one
// their channel relative to the client. Every field that a cancel fixes is
// checked, and a queued job's record is compared in full.
localparam int SearchRecChanSplit = 88;

class sx_tb_test_search_rec_chan extends sx_tb_test_search;
  int records_checked;
  int cancels_found;

  function new(sx_tb_vifs vifs, longint seed, string name);
    super.new(vifs, seed, name);
  endfunction

  function string show(bit [RecordW-1:0] data);
    return $sformatf("0x%08h, bits 511:32 0x%0h", data[31:0], data[RecordW-1:32]);
  endfunction

  // Capture jobs (JOB_FLAGS 0 without a hand-over), so a dispatched job is
  // still capturing when we cancel it
  function sx_tb_search_job make_job(int client, bit handover, int chan);
    sx_tb_search_job job = new();
    job.code_base = code_base[client];
    job.start_phase = int'(env.rng.below(10000));
    job.reuse = 1'b0;
    job.handover = handover;
    job.chan = handover ? chan : 0;
    return job;
  endfunction

  // The record of a job removed from the queue carries only its type, the
  // cancelled flag, its slot, the hand-over flag and the channel, and step 31
  // because no hand-over was attempted
  function void check_queued(int client, sx_tb_search_job job, int slot, sx_tb_record rec);
    bit [RecordW-1:0] want = '0;
    want[3:0] = RecSearch;
    want[6] = 1'b1;
    want[10:8] = 3'(slot);
    want[11] = job.handover;
    want[22:16] = 7'(job.chan);
    want[31:27] = 5'd31;
    sx_tb_log::check("queued cancel record", rec.data == want, $sformatf(
                     "client %0d slot %0d: record %s, expected only type, cancelled, slot, hand-over %0d, channel %0d and step 31",
                     client,
                     slot,
                     show(
                         rec.data
                     ),
                     job.handover,
                     job.chan
                     ));
    sx_tb_log::check("search record channel", int'(rec.data[22:16]) == job.chan, $sformatf(
                     "client %0d queued job in slot %0d: channel field %0d, expected %0d",
                     client,
                     slot,
                     rec.data[22:16],
                     job.chan
                     ));
    records_checked++;
  endfunction

  // A running job stopped in its capture: no detection, fine frequency or
  // hand-over, the capture marked invalid, and no projection
  function void check_running(int client, sx_tb_search_job job, int slot, sx_tb_record rec);
    bit [RecordW-1:0] d = rec.data;
    sx_tb_log::check("search record channel", int'(d[22:16]) == job.chan, $sformatf(
                     "client %0d running job in slot %0d: channel field %0d, expected %0d",
                     client,
                     slot,
                     d[22:16],
                     job.chan
                     ));
    sx_tb_log::check("running cancel record",
                     d[3:0] == RecSearch && !d[4] && !d[5] && d[6] &&
                     d[7] && int'(d[10:8]) == slot && d[11] == job.handover && !d[12] && !d[13],
                     $sformatf(
                     "client %0d slot %0d: flags 0x%02h of %s, expected cancelled and invalid snapshot, hand-over %0d",
                     client,
                     slot,
                     d[15:4],
                     show(
                         rec.data
                     ),
                     job.handover
                     ));
    sx_tb_log::check("running cancel record", d[26:24] == '0 && d[31:27] == 5'd31, $sformatf(
                     "client %0d slot %0d: outcome %0d step %0d, expected 0 and 31",
                     client,
                     slot,
                     d[26:24],
                     d[31:27]
                     ));
    sx_tb_log::check("running cancel record",
                     d[191:160] == '0 && d[223:192] == '0 && d[255:224] == '0, $sformatf(
                     "client %0d slot %0d: refined phase 0x%08h, Doppler 0x%08h, fine 0x%08h",
                     client,
                     slot,
                     d[191:160],
                     d[223:192],
                     d[255:224]
                     ));
    sx_tb_log::check("running cancel record",
                     d[511:320] == '0 && !d[15] && !d[23] &&
                     d[127:112] == '0 && d[143:139] == '0 && d[159:150] == '0 && d[319:304] == '0,
                     $sformatf(
                     "client %0d slot %0d: unlisted or projection bits set in %s",
                     client,
                     slot,
                     show(
                         rec.data
                     )
                     ));
    records_checked++;
  endfunction

  task submit_or_fail(int client, sx_tb_search_job job, output int slot);
    bit accepted;
    submit_job(client, job, accepted, slot);
    sx_tb_log::check("job accepted", accepted, $sformatf("client %0d job refused", client));
  endtask

  task cancel_or_fail(int client, int slot, string what);
    bit [31:0] status;
    bit found;
    cancel_job(client, slot, found);
    env.bus[client].rd(AddrSearchStatus, status);
    sx_tb_log::check("cancel accepted", found && status[1:0] == 2'd0, $sformatf(
                     "client %0d cancel of the %s job in slot %0d: found %0d, SEARCH_STATUS 0x%04h",
                     client,
                     what,
                     slot,
                     found,
                     status[15:0]
                     ));
    if (found) cancels_found++;
  endtask

  // The first job starts at once on the idle engine and the second waits
  // behind it. The queued one is cancelled first, so both records follow the
  // running job's end.
  task run_pair(int run_client, bit run_handover, int run_chan, int wait_client, bit wait_handover,
                int wait_chan);
    sx_tb_search_job run_job = make_job(run_client, run_handover, run_chan);
    sx_tb_search_job wait_job = make_job(wait_client, wait_handover, wait_chan);
    sx_tb_search_result got[$];
    int seen[2];
    int run_slot;
    int wait_slot;
    bit [31:0] status;
    for (int c = 0; c < 2; c++) begin
      results(c, got);
      seen[c] = got.size();
    end

    submit_or_fail(run_client, run_job, run_slot);
    submit_or_fail(wait_client, wait_job, wait_slot);
    env.bus[wait_client].rd(AddrSearchStatus, status);
    sx_tb_log::check(
        "slots occupied", status[8+wait_slot] == 1'b1, $sformatf(
        "client %0d SEARCH_STATUS 0x%04h without slot %0d", wait_client, status[15:0], wait_slot));
    cancel_or_fail(wait_client, wait_slot, "queued");
    cancel_or_fail(run_client, run_slot, "running");

    if (run_client == wait_client) begin
      wait_results(run_client, seen[run_client] + 2, 2);
    end else begin
      wait_results(run_client, seen[run_client] + 1, 2);
      wait_results(wait_client, seen[wait_client] + 1, 2);
    end

    for (int c = 0; c < 2; c++) begin
      results(c, got);
      for (int k = seen[c]; k < got.size(); k++) begin
        if (c == run_client && got[k].slot() == run_slot) begin
          check_running(c, run_job, run_slot, got[k].rec);
        end else if (c == wait_client && got[k].slot() == wait_slot) begin
          check_queued(c, wait_job, wait_slot, got[k].rec);
        end else begin
          sx_tb_log::error(
              $sformatf(
              "client %0d: search record for no cancelled job: %s", c, show(got[k].rec.data)));
        end
      end
    end
    for (int c = 0; c < 2; c++) begin
      env.bus[c].rd(AddrSearchStatus, status);
      sx_tb_log::check("slots freed", status[15:8] == '0, $sformatf(
                       "client %0d SEARCH_STATUS 0x%04h after its records", c, status[15:0]));
    end
  endtask

  virtual task run();
    bit chips[] = new[1023];
    bit [31:0] status;
    build();
    env.boot_split = SearchRecChanSplit;
    boot();
    for (int c = 0; c < 2; c++) env.bus[c].wr(AddrIrqEnable, 32'h7FF);
    env.bus[1].rd_expect(AddrAllocChan, 32'(128 - SearchRecChanSplit), "client 1 ALLOC_CHAN");
    foreach (chips[k]) chips[k] = env.rng.flip();
    for (int c = 0; c < 2; c++) env.load_code(c, chips, code_base[c]);

    // Without a hand-over, client 1 and then client 0
    run_pair(1, 1'b0, 0, 1, 1'b0, 0);
    run_pair(0, 1'b0, 0, 0, 1'b0, 0);

    // With one, each client once running and once queued, the first pair at
    // the top of each client's range
    run_pair(1, 1'b1, 39, 0, 1'b1, 87);
    run_pair(0, 1'b1, 5, 1, 1'b1, 6);

    for (int c = 0; c < 2; c++) begin
      env.check_irq_cause(c, IrqSearchCancelled, "cancelled jobs");
      env.bus[c].rd(AddrIrqStatus, status);
      sx_tb_log::check("interrupt cause", status[IrqSearchDone] == 1'b0, $sformatf(
                       "client %0d IRQ_STATUS 0x%03h with search done", c, status[10:0]));
    end
    env.finish();
  endtask

  virtual function bit reached();
    bit ok = records_checked == 8 && cancels_found == 8;
    sx_tb_log::check(
        "cancelled records reached", ok, $sformatf(
        "%0d of 8 records checked, %0d of 8 cancels found", records_checked, cancels_found));
    return ok;
  endfunction
endclass

function automatic sx_tb_test make_search_rec_test(string name, sx_tb_vifs vifs, longint seed);
  case (name)
    "sys_search_rec_chan": begin
      sx_tb_test_search_rec_chan test = new(vifs, seed, name);
      return test;
    end
    default: return null;
  endcase
endfunction
