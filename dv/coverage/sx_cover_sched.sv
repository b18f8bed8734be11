// Cover points of the scheduler's command port, admission and ticks

`include "sx_assert.svh"

module sx_cover_sched
  import sx_pkg::*;
(
    input logic                                          clk_i,
    input logic                                          rst_ni,
    input logic        [           2:0]                  cmd_valid_i,
    input logic        [           2:0]                  cmd_ready_o,
    input cmd_t        [           2:0]                  cmd_i,
    input logic        [           2:0]                  rsp_valid_o,
    input rsp_t                                          rsp_o,
    input logic                                          visit_valid_o,
    input logic                                          visit_ready_i,
    input visit_t                                        visit_o,
    input logic                                          nco_wr_valid_i,
    input chan_t                                         nco_wr_chan_i,
    input logic                                          tick_valid_i,
    input tick_latch_t                                   tick_i,
    input logic        [NumClients-1:0]                  waiting,
    input logic        [NumClients-1:0][NumChannels-1:0] mask_q
);

`ifdef SX_ASSERTIONS_ON
  typedef logic [NumChannels-1:0] chan_mask_t;

  // Channels whose visit has been issued and not yet written back
  chan_mask_t in_engine_q;
  // Channels last enabled by a search hand-over
  chan_mask_t handed_over_q;

  logic [2:0] taken;
  assign taken = cmd_valid_i & cmd_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_engine_q   <= '0;
      handed_over_q <= '0;
    end else begin
      chan_mask_t set;
      chan_mask_t clear;
      set   = '0;
      clear = '0;
      if (visit_valid_o && visit_ready_i) set[visit_o.chan] = 1'b1;
      if (nco_wr_valid_i) clear[nco_wr_chan_i] = 1'b1;
      in_engine_q <= (in_engine_q & ~clear) | set;
      for (int lane = 0; lane < 3; lane++) begin
        if (taken[lane] && cmd_i[lane].op == OpEnable) begin
          handed_over_q[cmd_i[lane].chan] <= cmd_i[lane].src == SrcSearch;
        end
      end
    end
  end

  // A write taken for a channel whose block is in the engine
  function automatic logic live_write(logic [2:0] taken_lanes, cmd_t [2:0] cmd, chan_mask_t busy,
                                      cmd_src_e src, cmd_op_e op, chan_reg_e word, logic any_word);
    for (int lane = 0; lane < 3; lane++) begin
      if (taken_lanes[lane] && cmd[lane].src == src && cmd[lane].op == op &&
          (any_word || cmd[lane].word == word) && busy[cmd[lane].chan]) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  `define SX_LIVE(src, op, word, any) live_write(taken, cmd_i, in_engine_q, src, op, word, any)
  `SX_COVER(InEngineFreqLo, `SX_LIVE(SrcHost, OpCtlWrite, RegFreqLo, 1'b0))
  `SX_COVER(InEngineFreqHi, `SX_LIVE(SrcHost, OpCtlWrite, RegFreqHi, 1'b0))
  `SX_COVER(InEngineRate, `SX_LIVE(SrcHost, OpCtlWrite, RegRate, 1'b0))
  `SX_COVER(InEngineCodeRate, `SX_LIVE(SrcHost, OpCtlWrite, RegCodeRate, 1'b0))
  `SX_COVER(InEngineSlew, `SX_LIVE(SrcHost, OpCtlWrite, RegSlew, 1'b0))
  `SX_COVER(InEngineTrack, `SX_LIVE(SrcHost, OpCfgWrite, RegTrack, 1'b0))
  `SX_COVER(InEngineLoop, `SX_LIVE(SrcHost, OpCfgWrite, RegLoop, 1'b0))
  `SX_COVER(InEngineLoopBw, `SX_LIVE(SrcHost, OpCfgWrite, RegLoopBw, 1'b0))
  `SX_COVER(InEngineDisable, `SX_LIVE(SrcHost, OpDisable, RegMode, 1'b1))
  `SX_COVER(InEngineLoopWrite, `SX_LIVE(SrcLoop, OpCtlWrite, RegMode, 1'b1))
  `undef SX_LIVE

  // Answers that refuse or drop a command
  logic answer;
  assign answer = |rsp_valid_o;

  `SX_COVER(EnableOverQuota, answer && rsp_o.status == AdmitOverQuota)
  `SX_COVER(EnableOverTotal, answer && rsp_o.status == AdmitOverTotal)
  `SX_COVER(EnableBusy, answer && rsp_o.status == AdmitBusy)
  `SX_COVER(EnableNotLocked, answer && rsp_o.status == AdmitNotLocked)
  `SX_COVER(StaleCommandDropped, answer && rsp_o.status == AdmitStale)

  // Ticks whose wait mask holds a span visit or a hand-over
  logic span_latch;
  logic handover_waits;
  always_comb begin
    span_latch = 1'b0;
    handover_waits = 1'b0;
    for (int k = 0; k < NumClients; k++) begin
      if (waiting[k] && tick_valid_i && tick_i.invalid && tick_i.client == 1'(k) &&
          mask_q[k][tick_i.chan]) begin
        span_latch = 1'b1;
      end
      if (waiting[k] && (mask_q[k] & handed_over_q) != '0) begin
        handover_waits = 1'b1;
      end
    end
  end

  `SX_COVER(TickSpanInMask, span_latch)
  `SX_COVER(TickHandoverInMask, handover_waits)
`endif

endmodule

bind sx_sched sx_cover_sched u_cover_sched (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .cmd_valid_i   (cmd_valid_i),
    .cmd_ready_o   (cmd_ready_o),
    .cmd_i         (cmd_i),
    .rsp_valid_o   (rsp_valid_o),
    .rsp_o         (rsp_o),
    .visit_valid_o (visit_valid_o),
    .visit_ready_i (visit_ready_i),
    .visit_o       (visit_o),
    .nco_wr_valid_i(nco_wr_valid_i),
    .nco_wr_chan_i (nco_wr_chan_i),
    .tick_valid_i  (tick_valid_i),
    .tick_i        (tick_i),
    .waiting       (u_tick.waiting),
    .mask_q        (u_tick.mask_q)
);
