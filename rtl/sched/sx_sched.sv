// Scheduler and budget: channel contexts, rounds of visits to the engine, the
// command port that owns enables, admission and every context write, and the
// measurement ticks with their latch store.

`include "sx_assert.svh"

module sx_sched
  import sx_pkg::*;
  import sx_sched_pkg::*;
(
    input  logic                                           clk_i,
    input  logic                                           rst_ni,
    input  part_t                                          part_i,
    // block posts from the ingest
    input  logic                                           post_valid_i,
    input  post_t                                          post_i,
    output logic                                           lost_valid_o,
    output block_t                                         lost_block_o,
    // command port, host, loop and search
    input  logic        [            2:0]                  cmd_valid_i,
    output logic        [            2:0]                  cmd_ready_o,
    input  cmd_t        [            2:0]                  cmd_i,
    output logic        [            2:0]                  rsp_valid_o,
    output rsp_t                                           rsp_o,
    // visits to the engine
    output logic                                           visit_valid_o,
    input  logic                                           visit_ready_i,
    output visit_t                                         visit_o,
    // NCO state writeback
    input  logic                                           nco_wr_valid_i,
    input  chan_t                                          nco_wr_chan_i,
    input  nco_t                                           nco_wr_data_i,
    // status for the ports
    output logic        [NumChannels-1:0]                  enabled_o,
    output logic        [NumChannels-1:0]                  draining_o,
    output logic        [ NumClients-1:0][   QuarterW-1:0] cost_o,
    // measurement ticks
    input  tick_cfg_t   [ NumClients-1:0]                  tick_cfg_i,
    input  logic                                           tick_valid_i,
    input  tick_latch_t                                    tick_i,
    output logic        [ NumClients-1:0]                  tick_batch_valid_o,
    output tick_batch_t [ NumClients-1:0]                  tick_batch_o,
    output logic        [ NumClients-1:0][NumChannels-1:0] tick_batch_mask_o,
    input  logic        [ NumClients-1:0]                  tick_batch_done_i,
    input  logic                                           tick_rd_en_i,
    input  chan_t                                          tick_rd_chan_i,
    output tick_entry_t                                    tick_rd_data_o
);

  // Context access
  logic ctx_ready;
  logic ctx_read;
  chan_t ctx_read_chan;
  logic ctx_fire;
  logic cmd_read;
  chan_t cmd_chan;
  logic cmd_read_gnt;
  logic cmd_write;
  ctx_index_t cmd_write_index;
  ctx_word_t cmd_write_data;
  logic cmd_write_carr;
  logic cmd_write_slew;
  logic cmd_write_done;
  logic enable_set;
  ctx_words_t ctx_words;
  cfg_t ctx_cfg;
  ctl_t ctx_ctl;
  nco_t ctx_nco;

  // Channel state
  logic [NumChannels-1:0] enabled;
  logic [NumChannels-1:0] decim;
  logic [NumChannels-1:0][PhaseW-1:0] phase;
  gen_t [NumChannels-1:0] gen;
  logic [NumChannels-1:0] in_engine;
  logic first_set;
  chan_t first_chan;
  logic [NumClients-1:0] short_armed;
  chan_t [NumClients-1:0] short_chan;
  logic round_start;
  logic [PhaseW-1:0] round_phase;
  logic short_issue;
  chan_t issue_chan;
  part_t part_q;
  logic unused_part;

  // Partition register
  // The partition only changes at the lock, and the channel split and quotas
  // feed the admission and phase-count logic, so we take them from a local
  // register rather than straight from the port's flops.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      part_q <= '0;
    end else begin
      part_q <= part_i;
    end
  end

  // Tick evaluation
  logic commit;
  block_t round_block;
  logic load;
  logic load_decim;
  logic load_short;
  block_t load_next_block;
  logic tick_eval;
  logic tick_busy;
  logic tick_done;
  logic tick;
  logic [TickOffsetW-1:0] tick_offset;

  // Code partition belongs to the engine
  assign unused_part = ^part_q.code_split;

  sx_sched_ctx u_ctx (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .ready_o          (ctx_ready),
      .visit_read_i     (ctx_read),
      .visit_chan_i     (ctx_read_chan),
      .visit_fire_o     (ctx_fire),
      .cmd_read_i       (cmd_read),
      .cmd_read_chan_i  (cmd_chan),
      .cmd_read_gnt_o   (cmd_read_gnt),
      .cmd_write_i      (cmd_write),
      .cmd_write_chan_i (cmd_chan),
      .cmd_write_index_i(cmd_write_index),
      .cmd_write_data_i (cmd_write_data),
      .cmd_write_carr_i (cmd_write_carr),
      .cmd_write_slew_i (cmd_write_slew),
      .cmd_write_done_o (cmd_write_done),
      .enable_set_i     (enable_set),
      .enable_chan_i    (first_chan),
      .words_o          (ctx_words),
      .cfg_o            (ctx_cfg),
      .ctl_o            (ctx_ctl),
      .nco_o            (ctx_nco),
      .nco_wr_valid_i   (nco_wr_valid_i),
      .nco_wr_chan_i    (nco_wr_chan_i),
      .nco_wr_data_i    (nco_wr_data_i)
  );

  sx_sched_round u_round (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .chan_split_i     (part_q.chan_split),
      .post_valid_i     (post_valid_i),
      .post_i           (post_i),
      .lost_valid_o     (lost_valid_o),
      .lost_block_o     (lost_block_o),
      .enabled_i        (enabled),
      .decim_i          (decim),
      .phase_i          (phase),
      .gen_i            (gen),
      .first_set_i      (first_set),
      .first_chan_i     (first_chan),
      .short_armed_i    (short_armed),
      .short_chan_i     (short_chan),
      .in_engine_o      (in_engine),
      .round_start_o    (round_start),
      .round_phase_o    (round_phase),
      .short_issue_o    (short_issue),
      .issue_chan_o     (issue_chan),
      .ctx_read_o       (ctx_read),
      .ctx_chan_o       (ctx_read_chan),
      .ctx_fire_i       (ctx_fire),
      .cfg_i            (ctx_cfg),
      .ctl_i            (ctx_ctl),
      .nco_i            (ctx_nco),
      .nco_wr_valid_i   (nco_wr_valid_i),
      .nco_wr_chan_i    (nco_wr_chan_i),
      .visit_valid_o    (visit_valid_o),
      .visit_ready_i    (visit_ready_i),
      .visit_o          (visit_o),
      .commit_o         (commit),
      .round_block_o    (round_block),
      .load_o           (load),
      .load_decim_o     (load_decim),
      .load_short_o     (load_short),
      .load_next_block_o(load_next_block),
      .tick_eval_i      (tick_eval),
      .tick_busy_i      (tick_busy),
      .tick_done_i      (tick_done),
      .tick_i           (tick),
      .tick_offset_i    (tick_offset)
  );

  sx_sched_tick u_tick (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .chan_split_i      (part_q.chan_split),
      .post_valid_i      (post_valid_i),
      .post_i            (post_i),
      .enabled_i         (enabled),
      .gen_i             (gen),
      .commit_i          (commit),
      .commit_chan_i     (issue_chan),
      .commit_block_i    (round_block),
      .load_i            (load),
      .load_decim_i      (load_decim),
      .load_short_i      (load_short),
      .load_next_block_i (load_next_block),
      .eval_o            (tick_eval),
      .busy_o            (tick_busy),
      .done_o            (tick_done),
      .tick_o            (tick),
      .tick_offset_o     (tick_offset),
      .tick_valid_i      (tick_valid_i),
      .tick_i            (tick_i),
      .tick_cfg_i        (tick_cfg_i),
      .tick_batch_valid_o(tick_batch_valid_o),
      .tick_batch_o      (tick_batch_o),
      .tick_batch_mask_o (tick_batch_mask_o),
      .tick_batch_done_i (tick_batch_done_i),
      .tick_rd_en_i      (tick_rd_en_i),
      .tick_rd_chan_i    (tick_rd_chan_i),
      .tick_rd_data_o    (tick_rd_data_o)
  );

  sx_sched_cmd u_cmd (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .locked_i         (part_q.locked),
      .chan_split_i     (part_q.chan_split),
      .chan_split_next_i(part_i.chan_split),
      .quota_i          ({part_q.quota1, part_q.quota0}),
      .cmd_valid_i      (cmd_valid_i),
      .cmd_ready_o      (cmd_ready_o),
      .cmd_i            (cmd_i),
      .rsp_valid_o      (rsp_valid_o),
      .rsp_o            (rsp_o),
      .ctx_ready_i      (ctx_ready),
      .ctx_read_o       (cmd_read),
      .ctx_chan_o       (cmd_chan),
      .ctx_read_gnt_i   (cmd_read_gnt),
      .ctx_write_o      (cmd_write),
      .ctx_write_index_o(cmd_write_index),
      .ctx_write_data_o (cmd_write_data),
      .ctx_write_carr_o (cmd_write_carr),
      .ctx_write_slew_o (cmd_write_slew),
      .ctx_write_done_i (cmd_write_done),
      .ctx_words_i      (ctx_words),
      .ctx_cfg_i        (ctx_cfg),
      .ctx_ctl_i        (ctx_ctl),
      .enable_set_o     (enable_set),
      .round_start_i    (round_start),
      .round_phase_i    (round_phase),
      .short_issue_i    (short_issue),
      .issue_chan_i     (issue_chan),
      .writeback_i      (nco_wr_valid_i),
      .writeback_chan_i (nco_wr_chan_i),
      .in_engine_i      (in_engine),
      .enabled_o        (enabled),
      .decim_o          (decim),
      .phase_o          (phase),
      .gen_o            (gen),
      .first_set_o      (first_set),
      .first_chan_o     (first_chan),
      .short_armed_o    (short_armed),
      .short_chan_o     (short_chan),
      .cost_o           (cost_o)
  );

  assign enabled_o  = enabled;
  assign draining_o = in_engine & ~enabled;

  `SX_ASSERT(DrainingNotEnabled, (draining_o & enabled_o) == '0)
  `SX_ASSERT(CostWithinTotal, 32'(cost_o[0]) + 32'(cost_o[1]) <= TotalQuarters)
  `SX_ASSERT_KNOWN(VisitValidKnown, visit_valid_o)
  `SX_ASSERT_KNOWN(ResponseValidKnown, rsp_valid_o)

endmodule
