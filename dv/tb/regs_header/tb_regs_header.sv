// Checks every constant of the C register header against the RTL packages

module tb_regs_header;
  import sx_pkg::*;
  import sx_port_pkg::*;

  cfg_t track_probe;

  import "DPI-C" function int sx_header_count();
  import "DPI-C" function string sx_header_name(int index);
  import "DPI-C" function longint unsigned sx_header_value(int index);
  import "DPI-C" function int sx_header_record_bytes();

  longint unsigned want[string];
  int unsigned errors = 0;

  function automatic longint unsigned field(int unsigned width, int unsigned lsb);
    return ((64'd1 << width) - 1) << lsb;
  endfunction

  function automatic longint unsigned bit_at(int unsigned position);
    return 64'd1 << position;
  endfunction

  function automatic longint unsigned low_bit(longint unsigned mask);
    for (int k = 0; k < 64; k++) begin
      if (mask[k]) begin
        return longint'(k);
      end
    end
    return 64;
  endfunction

  function automatic longint unsigned word(logic [LiteDataW-1:0] value);
    return 64'(value);
  endfunction

  // Field masks of the loop words, read from the package structs
  function automatic longint unsigned loop_mask(int unsigned which);
    loop_word_t value = '0;
    case (which)
      0: value.closed = 1'b1;
      1: value.third = 1'b1;
      2: value.fll = 1'b1;
      3: value.trk_rec = 1'b1;
      4: value.rec_every_m1 = '1;
      5: value.eps = '1;
      6: value.cn0_len_m1 = '1;
      default: value.lol_limit = '1;
    endcase
    return 64'(value);
  endfunction

  function automatic longint unsigned loop_bw_mask(int unsigned which);
    loop_bw_t value = '0;
    case (which)
      0: value.pll_bw = '1;
      1: value.fll_bw = '1;
      default: value.dll_bw = '1;
    endcase
    return 64'(value);
  endfunction

  initial begin
    // Address map
    want["SX_CLIENT_REGS"] = 0;
    want["SX_CHAN_PAGES"] = 64'(ChanRegionBase);
    want["SX_CHAN_PAGE_SIZE"] = bit_at(PageW);
    want["SX_CODE_MEM"] = 64'(CodeRegionBase);
    want["SX_CHAN_PAGE(5)"] = 64'(ChanRegionBase) + 5 * bit_at(PageW);
    want["SX_CODE_WORD(1000)"] = 64'(CodeRegionBase) + 4 * 1000;

    // Client registers
    want["SX_ID"] = 64'(RegId);
    want["SX_CLIENT"] = 64'(RegClient);
    want["SX_PART_CHAN"] = 64'(RegPartChan);
    want["SX_PART_QUOTA0"] = 64'(RegPartQuota0);
    want["SX_PART_QUOTA1"] = 64'(RegPartQuota1);
    want["SX_PART_CODE"] = 64'(RegPartCode);
    want["SX_PART_SEARCH_W"] = 64'(RegPartSearchW);
    want["SX_PART_BUS_W"] = 64'(RegPartBusW);
    want["SX_LOCK"] = 64'(RegLock);
    want["SX_ALLOC_CHAN"] = 64'(RegAllocChan);
    want["SX_ALLOC_QUOTA"] = 64'(RegAllocQuota);
    want["SX_ALLOC_CODE"] = 64'(RegAllocCode);
    want["SX_CH_ENABLE"] = 64'(RegChEnable);
    want["SX_CH_DISABLE"] = 64'(RegChDisable);
    want["SX_ADMIT_STATUS"] = 64'(RegAdmitStatus);
    want["SX_COST"] = 64'(RegCost);
    want["SX_ENABLED0"] = 64'(RegEnabled0);
    want["SX_ENABLED1"] = 64'(RegEnabled1);
    want["SX_ENABLED2"] = 64'(RegEnabled2);
    want["SX_ENABLED3"] = 64'(RegEnabled3);
    want["SX_ENABLED(3)"] = 64'(RegEnabled3);
    want["SX_RING_BASE"] = 64'(RegRingBase);
    want["SX_RING_SIZE"] = 64'(RegRingSize);
    want["SX_RING_RDPTR"] = 64'(RegRingRdptr);
    want["SX_RING_WRPTR"] = 64'(RegRingWrptr);
    want["SX_RING_CTRL"] = 64'(RegRingCtrl);
    want["SX_RING_DROPS"] = 64'(RegRingDrops);
    want["SX_LOST_INTERVALS"] = 64'(RegLostIntervals);
    want["SX_IRQ_STATUS"] = 64'(RegIrqStatus);
    want["SX_IRQ_ENABLE"] = 64'(RegIrqEnable);
    want["SX_IRQ_THRESHOLD"] = 64'(RegIrqThreshold);
    want["SX_TIME_LO"] = 64'(RegTimeLo);
    want["SX_TIME_HI"] = 64'(RegTimeHi);
    want["SX_BLOCK"] = 64'(RegBlock);
    want["SX_TICK_START_LO"] = 64'(RegTickStartLo);
    want["SX_TICK_START_HI"] = 64'(RegTickStartHi);
    want["SX_TICK_PERIOD"] = 64'(RegTickPeriod);
    want["SX_TICK_CTRL"] = 64'(RegTickCtrl);
    want["SX_PART_MEM0_BASE"] = 64'(RegPartMem0Base);
    want["SX_PART_MEM0_LIMIT"] = 64'(RegPartMem0Limit);
    want["SX_PART_MEM1_BASE"] = 64'(RegPartMem1Base);
    want["SX_PART_MEM1_LIMIT"] = 64'(RegPartMem1Limit);
    want["SX_PART_MEM_BASE(1)"] = 64'(RegPartMem1Base);
    want["SX_PART_MEM_LIMIT(1)"] = 64'(RegPartMem1Limit);
    want["SX_ALLOC_MEM_BASE"] = 64'(RegAllocMemBase);
    want["SX_ALLOC_MEM_LIMIT"] = 64'(RegAllocMemLimit);
    want["SX_JOB_CODE"] = 64'(RegJobCode);
    want["SX_JOB_CODE_RATE"] = 64'(RegJobCodeRate);
    want["SX_JOB_PHASE"] = 64'(RegJobPhase);
    want["SX_JOB_GRID"] = 64'(RegJobGrid);
    want["SX_JOB_FREQ"] = 64'(RegJobFreq);
    want["SX_JOB_SPACING"] = 64'(RegJobSpacing);
    want["SX_JOB_THRESHOLD"] = 64'(RegJobThreshold);
    want["SX_JOB_FLAGS"] = 64'(RegJobFlags);
    want["SX_JOB_SUBMIT"] = 64'(RegJobSubmit);
    want["SX_JOB_CANCEL"] = 64'(RegJobCancel);
    want["SX_SEARCH_STATUS"] = 64'(RegSearchStatus);

    // Client register fields
    want["SX_ID_VALUE"] = 64'(IdValue);
    want["SX_CLIENT_MASK"] = field($clog2(NumClients), 0);
    want["SX_PART_CHAN_MASK"] = field(ChanW + 1, 0);
    want["SX_PART_QUOTA_MASK"] = field(QuarterW, 0);
    want["SX_PART_CODE_MASK"] = field(CodeAddrW + 1, 0);
    want["SX_PART_W_CLIENT0_SHIFT"] = 0;
    want["SX_PART_W_CLIENT1_SHIFT"] = WeightW;
    want["SX_PART_W_MASK"] = field(WeightW, 0);
    want["SX_LOCK_LOCKED"] = 1;
    want["SX_ALLOC_CHAN_MASK"] = field(ChanW + 1, 0);
    want["SX_ALLOC_QUOTA_MASK"] = field(QuarterW, 0);
    want["SX_ALLOC_CODE_MASK"] = field(CodeAddrW + 1, 0);
    want["SX_CH_NUM_MASK"] = field(ChanW, 0);
    want["SX_ADMIT_STATUS_MASK"] = field($bits(admit_e), 0);
    want["SX_COST_MASK"] = field(QuarterW, 0);
    want["SX_RING_BASE_MASK"] = field(RingBaseW, RecordBytesLog2);
    want["SX_MEM_ADDR_MASK"] = field(RingBaseW, RecordBytesLog2);
    want["SX_RING_SIZE_MASK"] = field(RingSizeW, 0);
    want["SX_RING_SIZE_MAX"] = MaxRingSize;
    want["SX_RING_CREDITS"] = MaxOutstanding;
    want["SX_RING_CTRL_ENABLE"] = bit_at(RingEnableBit);
    want["SX_RING_CTRL_HALTED"] = bit_at(RingHaltedBit);
    want["SX_RING_CTRL_IDLE"] = bit_at(RingIdleBit);
    want["SX_IRQ_THRESHOLD_MASK"] = field(ThresholdW, 0);
    want["SX_TIME_HI_MASK"] = field(SampleCountW - LiteDataW, 0);
    want["SX_TICK_START_HI_MASK"] = field($bits(sample_index_t) - LiteDataW, 0);
    want["SX_TICK_ALIGN"] = bit_at(TickAlignW);
    want["SX_TICK_PERIOD_MIN"] = word(MinTickPeriod);
    want["SX_TICK_CTRL_ENABLE"] = 1;
    want["SX_NUM_CHANNELS"] = NumChannels;
    want["SX_CODE_WORDS"] = CodeWords;
    want["SX_TOTAL_QUARTERS"] = TotalQuarters;

    // Admission outcomes
    want["SX_ADMIT_ACCEPTED"] = 64'(AdmitAccepted);
    want["SX_ADMIT_OVER_QUOTA"] = 64'(AdmitOverQuota);
    want["SX_ADMIT_OVER_TOTAL"] = 64'(AdmitOverTotal);
    want["SX_ADMIT_BUSY"] = 64'(AdmitBusy);
    want["SX_ADMIT_NOT_LOCKED"] = 64'(AdmitNotLocked);
    want["SX_ADMIT_REFUSED"] = 64'(AdmitRefused);

    // Interrupt causes
    want["SX_IRQ_RECORD"] = bit_at(IrqRecord);
    want["SX_IRQ_HALT"] = bit_at(IrqHalt);
    want["SX_IRQ_DROP"] = bit_at(IrqDrop);
    want["SX_IRQ_GAP"] = bit_at(IrqGap);
    want["SX_IRQ_RESTART"] = bit_at(IrqRestart);
    want["SX_IRQ_ADMIT"] = bit_at(IrqAdmit);
    want["SX_IRQ_SEARCH_DONE"] = bit_at(IrqSearchDone);
    want["SX_IRQ_SEARCH_CANCELLED"] = bit_at(IrqSearchCancelled);
    want["SX_IRQ_LOSS_OF_LOCK"] = bit_at(IrqLossOfLock);
    want["SX_IRQ_TICK"] = bit_at(IrqTick);
    want["SX_IRQ_LOST"] = bit_at(IrqLost);
    want["SX_IRQ_ALL"] = field(IrqW, 0);

    // Search job registers
    want["SX_JOB_CODE_BASE_MASK"] = field(CodeAddrW, 0);
    want["SX_JOB_CODE_LEN_M1_SHIFT"] = JobCodeLenLsb;
    want["SX_JOB_CODE_LEN_M1_MASK"] = field(ChipW, JobCodeLenLsb);
    want["SX_JOB_CODE_BOC"] = bit_at(JobCodeBocBit);
    want["SX_JOB_CODE_RATE_MASK"] = word(~JobCodeRateReserved);
    want["SX_JOB_PHASE_MASK"] = word(~JobPhaseReserved);
    want["SX_JOB_GRID_PHASES_M1_SHIFT"] = JobGridPhasesLsb;
    want["SX_JOB_GRID_PHASES_M1_MASK"] = field(11, JobGridPhasesLsb);
    want["SX_JOB_GRID_STEP_SHIFT"] = JobGridStepLsb;
    want["SX_JOB_GRID_STEP_MASK"] = field(8, JobGridStepLsb);
    want["SX_JOB_GRID_BINS_M1_SHIFT"] = JobGridBinsLsb;
    want["SX_JOB_GRID_BINS_M1_MASK"] = field(6, JobGridBinsLsb);
    want["SX_JOB_GRID_SUMS_M1_SHIFT"] = JobGridSumsLsb;
    want["SX_JOB_GRID_SUMS_M1_MASK"] = field(3, JobGridSumsLsb);
    want["SX_JOB_BINS_MAX"] = MaxBinsM1 + 1;
    want["SX_JOB_SPACING_MASK"] = word(~JobSpacingReserved);
    want["SX_JOB_THRESHOLD_MASK"] = word(~JobThresholdReserved);
    want["SX_JOB_FINE"] = bit_at(JobFlagFineBit);
    want["SX_JOB_REUSE"] = bit_at(JobFlagReuseBit);
    want["SX_JOB_HANDOVER"] = bit_at(JobFlagHandoverBit);
    want["SX_JOB_CHAN_SHIFT"] = JobFlagChanLsb;
    want["SX_JOB_CHAN_MASK"] = field(ChanW, JobFlagChanLsb);
    want["SX_JOB_CANCEL_SLOT_MASK"] = word(~JobCancelReserved);
    want["SX_SEARCH_OUTCOME_MASK"] = field($bits(search_outcome_e), 0);
    want["SX_SEARCH_SLOT_SHIFT"] = StatusSlotLsb;
    want["SX_SEARCH_SLOT_MASK"] = field(SearchSlotW, StatusSlotLsb);
    want["SX_SEARCH_QUEUED_SHIFT"] = StatusQueuedLsb;
    want["SX_SEARCH_QUEUED_MASK"] = field(SearchSlots, StatusQueuedLsb);
    want["SX_SEARCH_ACCEPTED"] = 64'(SearchAccepted);
    want["SX_SEARCH_QUEUE_FULL"] = 64'(SearchQueueFull);
    want["SX_SEARCH_NO_SUCH_JOB"] = 64'(SearchNoSuchJob);
    want["SX_SEARCH_REFUSED"] = 64'(SearchRefused);

    // Channel page offsets, four bytes per word
    want["SX_CH_MODE"] = 4 * 64'(RegMode);
    want["SX_CH_PRIM"] = 4 * 64'(RegPrim);
    want["SX_CH_DATA"] = 4 * 64'(RegData);
    want["SX_CH_SEC"] = 4 * 64'(RegSec);
    want["SX_CH_DUMP"] = 4 * 64'(RegDump);
    want["SX_CH_INIT_CODE"] = 4 * 64'(RegInitCode);
    want["SX_CH_INIT_FRAC"] = 4 * 64'(RegInitFrac);
    want["SX_CH_INIT_CARR"] = 4 * 64'(RegInitCarr);
    want["SX_CH_START"] = 4 * 64'(RegStart);
    want["SX_CH_TRACK"] = 4 * 64'(RegTrack);
    want["SX_CH_LOOP"] = 4 * 64'(RegLoop);
    want["SX_CH_LOOP_BW"] = 4 * 64'(RegLoopBw);
    want["SX_CH_FREQ_LO"] = 4 * 64'(RegFreqLo);
    want["SX_CH_FREQ_HI"] = 4 * 64'(RegFreqHi);
    want["SX_CH_RATE"] = 4 * 64'(RegRate);
    want["SX_CH_CODE_RATE"] = 4 * 64'(RegCodeRate);
    want["SX_CH_SLEW"] = 4 * 64'(RegSlew);
    want["SX_CH_STATE"] = 4 * 64'(RegState);

    // Channel page fields
    want["SX_MODE_BOC"] = 1;
    want["SX_MODE_PILOT"] = 2;
    want["SX_MODE_DECIMATED"] = 4;
    want["SX_CODE_BASE_MASK"] = field(CodeAddrW, 0);
    want["SX_PRIM_LEN_M1_SHIFT"] = LengthLsb;
    want["SX_PRIM_LEN_M1_MASK"] = field(ChipW, LengthLsb);
    want["SX_SEC_LEN_M1_SHIFT"] = LengthLsb;
    want["SX_SEC_LEN_M1_MASK"] = field(SecW, LengthLsb);
    want["SX_DUMP_LEN_M1_MASK"] = word(~DumpReserved);
    want["SX_INIT_CODE_CHIP_MASK"] = field(ChipW, 0);
    want["SX_INIT_CODE_SEC_SHIFT"] = LengthLsb;
    want["SX_INIT_CODE_SEC_MASK"] = field(SecW, LengthLsb);
    want["SX_TRACK_N_SHIFT"] = 0;
    want["SX_TRACK_N_MASK"] = field(TapsW, 0);
    want["SX_TRACK_K_SHIFT"] = TrackKLsb;
    want["SX_TRACK_K_MASK"] = field(TrackKW, TrackKLsb);
    want["SX_TRACK_RAW"] = bit_at(TrackKLsb + TrackKW);
    want["SX_TRACK_OFFSET_SHIFT"] = TrackKLsb + TrackKW + 1;
    want["SX_TRACK_OFFSET_MASK"] = field($bits(track_probe.coh_offset), TrackKLsb + TrackKW + 1);
    want["SX_LOOP_CLOSED"] = loop_mask(0);
    want["SX_LOOP_THIRD"] = loop_mask(1);
    want["SX_LOOP_FLL"] = loop_mask(2);
    want["SX_LOOP_TRK_REC"] = loop_mask(3);
    want["SX_LOOP_REC_EVERY_SHIFT"] = low_bit(loop_mask(4));
    want["SX_LOOP_REC_EVERY_MASK"] = loop_mask(4);
    want["SX_LOOP_EPS_SHIFT"] = low_bit(loop_mask(5));
    want["SX_LOOP_EPS_MASK"] = loop_mask(5);
    want["SX_LOOP_CN0_LEN_SHIFT"] = low_bit(loop_mask(6));
    want["SX_LOOP_CN0_LEN_MASK"] = loop_mask(6);
    want["SX_LOOP_LOL_SHIFT"] = low_bit(loop_mask(7));
    want["SX_LOOP_LOL_MASK"] = loop_mask(7);
    want["SX_LOOP_BW_PLL_SHIFT"] = low_bit(loop_bw_mask(0));
    want["SX_LOOP_BW_PLL_MASK"] = loop_bw_mask(0);
    want["SX_LOOP_BW_FLL_SHIFT"] = low_bit(loop_bw_mask(1));
    want["SX_LOOP_BW_FLL_MASK"] = loop_bw_mask(1);
    want["SX_LOOP_BW_DLL_SHIFT"] = low_bit(loop_bw_mask(2));
    want["SX_LOOP_BW_DLL_MASK"] = loop_bw_mask(2);
    want["SX_FREQ_HI_MASK"] = word(~FreqHiReserved);
    want["SX_CODE_RATE_MASK"] = word(~CodeRateReserved);

    // STATE word of the scheduler: enabled, draining, generation, phase
    want["SX_STATE_ENABLED"] = 1;
    want["SX_STATE_DRAINING"] = 2;
    want["SX_STATE_GEN_SHIFT"] = 2;
    want["SX_STATE_GEN_MASK"] = field(GenW, 2);
    want["SX_STATE_PHASE_SHIFT"] = 2 + GenW;
    want["SX_STATE_PHASE_MASK"] = field(2, 2 + GenW);

    // Records
    want["SX_RECORD_BYTES"] = RecordW / 8;
    want["SX_RECORD_BEATS"] = RecordBeats;
    want["SX_REC_TYPE_MASK"] = field($bits(rec_type_e), RecTypeLsb);
    want["SX_REC_GAP"] = bit_at(RecGapBit);
    want["SX_REC_TICK"] = 64'(RecTick);
    want["SX_REC_TRACKING"] = 64'(RecTracking);
    want["SX_REC_RAW_DUMP"] = 64'(RecRawDump);
    want["SX_REC_SEARCH"] = 64'(RecSearch);
    want["SX_REC_EVENT"] = 64'(RecEvent);
    want["SX_RAW_INVALID"] = bit_at(RawInvalidBit);
    want["SX_RAW_SATURATED"] = bit_at(RawSaturatedBit);
    want["SX_RAW_SPAN"] = bit_at(RawSpanBit);
    want["SX_RAW_PART"] = bit_at(RawPartBit);
    want["SX_RAW_N_SHIFT"] = RawTapsLsb;
    want["SX_RAW_N_MASK"] = field(TapsW, RawTapsLsb);
    want["SX_RAW_CHAN_SHIFT"] = RawChanLsb;
    want["SX_RAW_CHAN_MASK"] = field(ChanW, RawChanLsb);
    want["SX_RAW_GEN_SHIFT"] = RawGenLsb;
    want["SX_RAW_GEN_MASK"] = field(GenW, RawGenLsb);
    want["SX_RAW_PILOT"] = bit_at(RawPilotBit);
    want["SX_RAW_EPOCH_LSB"] = RawEpochLsb;
    want["SX_RAW_SKIPPED_LSB"] = RawSkippedLsb;
    want["SX_RAW_SKIPPED_BITS"] = RawSkippedW;
    want["SX_RAW_SLOT_LSB"] = RawSlotLsb;
    want["SX_RAW_SLOT_STRIDE"] = CorrW;
    want["SX_RAW_SLOT_COUNT"] = RawSlots;
    want["SX_RAW_CORR_BITS"] = AccW;
    want["SX_TICK_INVALID"] = bit_at(TickInvalidBit);
    want["SX_TICK_CHAN_SHIFT"] = TickChanLsb;
    want["SX_TICK_CHAN_MASK"] = field($bits(chan_t), TickChanLsb);
    want["SX_TICK_GEN_SHIFT"] = TickGenLsb;
    want["SX_TICK_GEN_MASK"] = field($bits(gen_t), TickGenLsb);
    want["SX_TICK_NUMBER_LSB"] = TickNumberLsb;
    want["SX_TICK_INDEX_LSB"] = TickIndexLsb;
    want["SX_TICK_INDEX_MASK"] = field($bits(tick_batch_t) - 32, 0);
    want["SX_TICK_CHIP_LSB"] = TickChipLsb;
    want["SX_TICK_CHIP_MASK"] = field(ChipW, 0);
    want["SX_TICK_FRAC_LSB"] = TickFracLsb;
    want["SX_TICK_SEC_LSB"] = TickSecLsb;
    want["SX_TICK_SEC_MASK"] = field(SecW, 0);
    want["SX_TICK_EPOCH_LSB"] = TickEpochLsb;
    want["SX_TICK_CARR_PHASE_LSB"] = TickCarrPhaseLsb;
    want["SX_TICK_CARR_FREQ_LSB"] = TickCarrFreqLsb;
    want["SX_TICK_CARR_FREQ_BITS"] = CarrFreqW;
    want["SX_TRK_LOST"] = bit_at(TrkLostBit);
    want["SX_SRCH_DETECTED"] = bit_at(SearchDetectedBit);
    want["SX_SRCH_CANCELLED"] = bit_at(SearchCancelledBit);
    want["SX_SRCH_INVALID"] = bit_at(SearchInvalidBit);
    want["SX_EVT_KIND_SHIFT"] = EventKindLsb;
    want["SX_EVT_KIND_MASK"] = field($bits(event_kind_e), EventKindLsb);
    want["SX_EVT_COUNT_SHIFT"] = EventCountLsb;
    want["SX_EVT_INDEX_MASK"] = field(SampleCountW, 0);
    want["SX_EVT_GAP"] = 64'(EvtGap);
    want["SX_EVT_RESTART"] = 64'(EvtFeRestart);
    want["SX_EVT_BREAK"] = 64'(EvtBreak);
    want["SX_EVT_OVERRUN"] = 64'(EvtOverrun);
    want["SX_EVT_LOSS_OF_LOCK"] = 64'(EventLossOfLock);
    want["SX_EVT_CHAN_SHIFT"] = EventChanLsb;
    want["SX_EVT_CHAN_MASK"] = field(ChanW, EventChanLsb);
    want["SX_EVT_GEN_SHIFT"] = EventGenLsb;
    want["SX_EVT_GEN_MASK"] = field(GenW, EventGenLsb);

    // Both ways: every header constant is known here, and every one known here is in the header
    begin
      bit seen[string];
      int count = sx_header_count();
      for (int k = 0; k < count; k++) begin
        string name;
        longint unsigned value;
        name = sx_header_name(k);
        value = sx_header_value(k);
        seen[name] = 1'b1;
        if (!want.exists(name)) begin
          $display("ERROR: %s is in the header but not checked", name);
          errors++;
        end else if (value != want[name]) begin
          $display("ERROR: %s is 0x%0h in the header, 0x%0h in the RTL", name, value, want[name]);
          errors++;
        end
      end
      foreach (want[name]) begin
        if (!seen.exists(name)) begin
          $display("ERROR: %s is missing from the header", name);
          errors++;
        end
      end
      if (sx_header_record_bytes() != RecordW / 8) begin
        $display("ERROR: sx_record_t holds %0d bytes", sx_header_record_bytes());
        errors++;
      end
      $display("%0d header constants checked", count);
      if (count < 200) begin
        $display("ERROR: only %0d constants came from the header", count);
        errors++;
      end
    end

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
