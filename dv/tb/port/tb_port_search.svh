// Search request lane, search registers and the record inputs of the loop and search engines

// Search engine model
typedef struct {
  job_status_e status;
  logic [2:0]  slot;
  int unsigned at;
} search_given_t;

srch_req_t expected_search[2][$];
search_given_t given_search[2][$];
int unsigned search_full_percent = 30;
bit search_pending = 1'b0;
int unsigned search_wait = 0;
srch_rsp_t search_next;
int search_client;

always @(negedge clk) begin
  if (!rst_n || model_reset) begin
    srch_req_ready = 1'b0;
    srch_rsp_valid = 1'b0;
    search_pending = 1'b0;
  end else begin
    srch_rsp_valid = 1'b0;
    if (search_pending) begin
      if (search_wait == 0) begin
        srch_rsp_valid = 1'b1;
        srch_rsp = search_next;
        search_pending = 1'b0;
        given_search[search_client].push_back('{search_next.status, search_next.slot, cycle});
      end else begin
        search_wait--;
      end
    end
    srch_req_ready = $urandom_range(0, 2) == 0;
    if (srch_req_valid && srch_req_ready) begin
      srch_req_t want;
      if (search_pending) begin
        fail("search request issued before the previous response");
      end
      if (expected_search[srch_req.client].size() == 0) begin
        fail($sformatf("unexpected search request %p", srch_req));
      end else begin
        want = expected_search[srch_req.client].pop_front();
        if (srch_req !== want) begin
          fail($sformatf("search request %p, want %p", srch_req, want));
        end else begin
          pass("search request");
        end
      end
      if (srch_req.op == SrchSubmit) begin
        search_next.status = $urandom_range(0, 99) < search_full_percent ? JobQueueFull :
            JobAccepted;
      end else begin
        search_next.status = $urandom_range(0, 1) == 0 ? JobNoSuchJob : JobAccepted;
      end
      search_next.slot = 3'($urandom);
      search_client = int'(srch_req.client);
      search_wait = $urandom_range(0, 8);
      search_pending = 1'b1;
    end
  end
end

// Software's copy of the staging words and the expected SEARCH_STATUS
job_words_t staged[2];
int unsigned last_outcome[2] = '{0, 0};
int unsigned last_slot[2] = '{0, 0};

task automatic clear_search_state();
  for (int c = 0; c < 2; c++) begin
    foreach (staged[c][k]) begin
      staged[c][k] = '0;
    end
    last_outcome[c] = 0;
    last_slot[c] = 0;
    expected_search[c].delete();
    given_search[c].delete();
  end
  srch_queued = '0;
endtask

initial begin
  clear_search_state();
end

task automatic check_search_status(int c);
  check_reg(c, OffSearchStatus, {
            16'd0, srch_queued[c], 1'b0, 3'(last_slot[c]), 2'b00, 2'(last_outcome[c])},
            "SEARCH_STATUS");
endtask

task automatic job_write(int c, int index, logic [31:0] value);
  bit ok = (value & job_reserved(index)) == 0;
  write_reg(c, OffJobCode + 20'(4 * index), value, ok ? Okay : SlvErr, "job staging write");
  if (ok) begin
    staged[c][index] = value;
  end
endtask

// A submit or cancel through the port's checks and the search model
task automatic job_command(int c, bit cancel, logic [31:0] data);
  bit ok;
  srch_req_t want;
  logic [1:0] resp;
  int unsigned done_cycle;
  search_given_t given;
  if (cancel) begin
    ok = part_locked && data[31:3] == '0;
    want = '0;
    want.client = c[0];
    want.op = SrchCancel;
    want.slot = data[2:0];
  end else begin
    ok   = job_acceptable(c, staged[c]);
    want = job_request(c, staged[c]);
  end
  if (ok) begin
    expected_search[c].push_back(want);
  end
  lite_write(c, cancel ? OffJobCancel : OffJobSubmit, data, 4'hF, resp, done_cycle);
  if (abort) begin
    return;
  end
  if (!ok) begin
    expect_equal(cancel ? "refused cancel" : "refused submit", 64'(resp), 64'(SlvErr));
    last_outcome[c] = StatusRefused;
  end else if (expected_search[c].size() != 0 || given_search[c].size() != 1) begin
    fail($sformatf("client %0d: search access answered without the search engine", c));
    expected_search[c].delete();
    given_search[c].delete();
    return;
  end else begin
    given = given_search[c].pop_front();
    if (done_cycle <= given.at) begin
      fail("search access answered before the search engine");
    end
    expect_equal(cancel ? "cancel response" : "submit response", 64'(resp),
                 64'(given.status == JobAccepted ? Okay : SlvErr));
    case (given.status)
      JobAccepted: last_outcome[c] = StatusAccepted;
      JobQueueFull: last_outcome[c] = StatusQueueFull;
      default: last_outcome[c] = StatusNoSuchJob;
    endcase
    if (!cancel && given.status == JobAccepted) begin
      last_slot[c] = int'(given.slot);
    end
  end
  check_search_status(c);
endtask

// Staging words near the partition edges
function automatic logic [31:0] random_job_word(int c, int index);
  logic [31:0] value = $urandom;
  case (index)
    0: begin
      int unsigned words = $urandom_range(1, 512);
      int unsigned base;
      base = owned_words(c) > words ? owned_words(c) - words : 0;
      base = base + $urandom_range(0, 1);
      if ($urandom_range(0, 2) == 0) begin
        base = $urandom_range(0, owned_words(c) + 2);
      end
      value[14:0]  = 15'(base);
      value[29:16] = 14'(32 * words - $urandom_range(1, 32));
    end
    3: begin
      value[18:11] = $urandom_range(0, 9) == 0 ? 8'd0 : 8'($urandom_range(1, 255));
      value[24:19] = $urandom_range(0, 2) == 0 ? 6'($urandom_range(39, 42)) :
          6'($urandom_range(0, 40));
    end
    7: begin
      value[10:4] = 7'($urandom_range(0, 1) == 0 ? owned_channels(c) - $urandom_range(0, 1) :
                       $urandom_range(0, owned_channels(c) + 2));
    end
    default: ;
  endcase
  if ($urandom_range(0, 7) != 0) begin
    value = value & ~job_reserved(index);
  end
  return value;
endfunction

// Before the lock every submit and cancel is refused and reaches nothing
task automatic search_before_lock(int c);
  for (int k = 0; k < 8; k++) begin
    job_write(c, k, random_job_word(c, k));
  end
  for (int k = 0; k < 8; k++) begin
    check_reg(c, OffJobCode + 20'(4 * k), staged[c][k], "job staging read back");
  end
  job_command(c, 1'b0, $urandom);
  job_command(c, 1'b1, 32'($urandom_range(0, 7)));
  write_reg(c, OffSearchStatus, $urandom, SlvErr, "SEARCH_STATUS is read-only");
  check_reg(c, OffJobSubmit, 0, "JOB_SUBMIT reads zero");
  check_reg(c, OffJobCancel, 0, "JOB_CANCEL reads zero");
endtask

task automatic search_phase(int c, int unsigned count_accesses);
  for (int n = 0; n < count_accesses && !abort; n++) begin
    case ($urandom_range(
        0, 9
    ))
      0, 1, 2, 3, 4, 5: begin
        repeat ($urandom_range(
            1, 4
        )) begin
          int index = $urandom_range(0, 7);
          job_write(c, index, random_job_word(c, index));
        end
        job_command(c, 1'b0, $urandom);
      end
      6, 7: begin
        job_command(c, 1'b1, $urandom_range(0, 5) == 0 ? $urandom : 32'($urandom_range(0, 7)));
      end
      8: begin
        int index = $urandom_range(0, 7);
        check_reg(c, OffJobCode + 20'(4 * index), staged[c][index], "job staging read back");
      end
      default: begin
        srch_queued[c] = 8'($urandom);
        check_search_status(c);
      end
    endcase
  end
  if (!abort) begin
    pass("search_phase");
  end
endtask

// Loop and search engine records, injected with quiet cycles around them so
// that their place among dumps and events is known
bit search_done_seen[2] = '{1'b0, 1'b0};
bit search_cancelled_seen[2] = '{1'b0, 1'b0};
bit loss_of_lock_seen[2] = '{1'b0, 1'b0};
int unsigned inject_permille = 0;

task automatic clear_engine_causes(int c);
  search_done_seen[c] = 1'b0;
  search_cancelled_seen[c] = 1'b0;
  loss_of_lock_seen[c] = 1'b0;
endtask

task automatic inject_record(int client);
  record_t rec;
  int c = client < 0 ? $urandom_range(0, 1) : client;
  bit search_lane = $urandom_range(0, 1) == 1;
  int unsigned waited = 0;
  for (int k = 0; k < 16; k++) begin
    rec.data[32*k+:32] = $urandom;
  end
  rec.client = c[0];
  if (search_lane) begin
    rec.data[3:0] = 4'd4;
  end else if ($urandom_range(0, 3) == 0) begin
    rec.data[3:0]  = 4'd5;
    rec.data[11:8] = 4'd5;
  end else begin
    rec.data[3:0] = 4'd2;
  end
  rec.data[4] = 1'b0;

  repeat (3) @(negedge clk);
  if (search_lane) begin
    srch_rec = rec;
    srch_rec_valid = 1'b1;
  end else begin
    trk_rec = rec;
    trk_rec_valid = 1'b1;
  end
  while (!abort && !(search_lane ? srch_rec_ready : trk_rec_ready)) begin
    @(negedge clk);
    waited++;
  end
  if (!abort) begin
    expected_record[c].push_back(rec.data);
    if (search_lane) begin
      search_done_seen[c] |= !rec.data[6];
      search_cancelled_seen[c] |= rec.data[6];
    end else begin
      loss_of_lock_seen[c] |= rec.data[3:0] == 4'd5;
    end
    if (waited > 4) begin
      fail($sformatf("record input waited %0d cycles for ready", waited));
    end else begin
      pass("record input ready");
    end
  end
  @(negedge clk);
  srch_rec_valid = 1'b0;
  trk_rec_valid  = 1'b0;

  // Dumps and events go ahead of a waiting engine record, so the next one
  // waits until this record has surely left its slot
  repeat (40) @(negedge clk);
endtask

task automatic check_engine_causes(int c, logic [31:0] status);
  expect_equal("search done cause", 64'(status[CauseSearchDone]), 64'(search_done_seen[c]));
  expect_equal("search cancelled cause", 64'(status[CauseSearchCancelled]),
               64'(search_cancelled_seen[c]));
  expect_equal("loss of lock cause", 64'(status[CauseLossOfLock]), 64'(loss_of_lock_seen[c]));
endtask
