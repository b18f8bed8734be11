// Search job staging of one client. The staged fields are checked against the
// partition continuously, so a submit only reads a registered verdict. The job
// handed to the search engine carries global code and channel numbers.

`include "sx_assert.svh"

module sx_port_job
  import sx_pkg::*;
  import sx_port_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic [      ChanW:0] owned_chan_i,
    input logic [    ChanW-1:0] chan_offset_i,
    input logic [  CodeAddrW:0] owned_code_i,
    input logic [CodeAddrW-1:0] code_offset_i,

    input  logic [ClientRegW-1:0] offset_i,
    input  logic [ LiteDataW-1:0] wdata_i,
    input  logic                  write_i,
    output logic                  fields_ok_o,
    output logic [ LiteDataW-1:0] rdata_o,

    output logic      job_ok_o,
    output srch_job_t job_o,

    input logic                              outcome_valid_i,
    input search_outcome_e                   outcome_i,
    input logic                              slot_valid_i,
    input logic            [SearchSlotW-1:0] slot_i,
    input logic            [SearchSlots-1:0] queued_i
);

  localparam int unsigned ChipsPerWordLog2 = $clog2(CodeWordW);

  // Staged words
  logic [LiteDataW-1:0] code_q;
  logic [LiteDataW-1:0] code_rate_q;
  logic [LiteDataW-1:0] phase_q;
  logic [LiteDataW-1:0] grid_q;
  logic [LiteDataW-1:0] freq_q;
  logic [LiteDataW-1:0] spacing_q;
  logic [LiteDataW-1:0] threshold_q;
  logic [LiteDataW-1:0] flags_q;
  search_outcome_e outcome_q;
  logic [SearchSlotW-1:0] slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_q <= '0;
      code_rate_q <= '0;
      phase_q <= '0;
      grid_q <= '0;
      freq_q <= '0;
      spacing_q <= '0;
      threshold_q <= '0;
      flags_q <= '0;
      outcome_q <= SearchAccepted;
      slot_q <= '0;
    end else begin
      if (write_i) begin
        case (offset_i)
          RegJobCode: code_q <= wdata_i;
          RegJobCodeRate: code_rate_q <= wdata_i;
          RegJobPhase: phase_q <= wdata_i;
          RegJobGrid: grid_q <= wdata_i;
          RegJobFreq: freq_q <= wdata_i;
          RegJobSpacing: spacing_q <= wdata_i;
          RegJobThreshold: threshold_q <= wdata_i;
          RegJobFlags: flags_q <= wdata_i;
          default: ;
        endcase
      end
      if (outcome_valid_i) begin
        outcome_q <= outcome_i;
      end
      if (slot_valid_i) begin
        slot_q <= slot_i;
      end
    end
  end

  // Reserved bits and read back
  always_comb begin
    fields_ok_o = 1'b1;
    rdata_o = '0;
    case (offset_i)
      RegJobCode: begin
        fields_ok_o = (wdata_i & JobCodeReserved) == '0;
        rdata_o = code_q;
      end
      RegJobCodeRate: begin
        fields_ok_o = (wdata_i & JobCodeRateReserved) == '0;
        rdata_o = code_rate_q;
      end
      RegJobPhase: begin
        fields_ok_o = (wdata_i & JobPhaseReserved) == '0;
        rdata_o = phase_q;
      end
      RegJobGrid: begin
        fields_ok_o = (wdata_i & JobGridReserved) == '0;
        rdata_o = grid_q;
      end
      RegJobFreq: rdata_o = freq_q;
      RegJobSpacing: begin
        fields_ok_o = (wdata_i & JobSpacingReserved) == '0;
        rdata_o = spacing_q;
      end
      RegJobThreshold: begin
        fields_ok_o = (wdata_i & JobThresholdReserved) == '0;
        rdata_o = threshold_q;
      end
      RegJobFlags: begin
        fields_ok_o = (wdata_i & JobFlagsReserved) == '0;
        rdata_o = flags_q;
      end
      RegSearchStatus: begin
        rdata_o[1:0] = outcome_q;
        rdata_o[StatusSlotLsb+:SearchSlotW] = slot_q;
        rdata_o[StatusQueuedLsb+:SearchSlots] = queued_i;
      end
      default: ;
    endcase
  end

  // Job fields
  srch_job_t staged;

  always_comb begin
    staged = '0;
    staged.code_base = code_q[CodeAddrW-1:0];
    staged.code_len_m1 = code_q[JobCodeLenLsb+:ChipW];
    staged.boc = code_q[JobCodeBocBit];
    staged.code_rate = CodeRateW'(code_rate_q & ~JobCodeRateReserved);
    staged.start_phase = phase_q[15:0];
    staged.phases_m1 = grid_q[JobGridPhasesLsb+:11];
    staged.step = grid_q[JobGridStepLsb+:8];
    staged.bins_m1 = grid_q[JobGridBinsLsb+:6];
    staged.noncoh_m1 = grid_q[JobGridSumsLsb+:3];
    staged.center_hz = freq_q;
    staged.spacing_hz = spacing_q[15:0];
    staged.threshold = threshold_q[15:0];
    staged.fine = flags_q[JobFlagFineBit];
    staged.reuse = flags_q[JobFlagReuseBit];
    staged.handover = flags_q[JobFlagHandoverBit];
    staged.handover_chan = flags_q[JobFlagChanLsb+:ChanW];
  end

  // Partition checks, two stages behind the staged words
  logic [CodeAddrW:0] code_end_q;
  logic chan_ok_q;
  logic ranges_ok_q;
  logic job_ok_q;
  srch_job_t job_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      code_end_q <= '0;
      chan_ok_q <= 1'b0;
      ranges_ok_q <= 1'b0;
      job_ok_q <= 1'b0;
      job_q <= '0;
    end else begin
      code_end_q <= (CodeAddrW + 1)'(staged.code_base) +
          (CodeAddrW + 1)'(staged.code_len_m1[ChipW-1:ChipsPerWordLog2]) + 1'b1;
      chan_ok_q <= !staged.handover || {1'b0, staged.handover_chan} < owned_chan_i;
      ranges_ok_q <= staged.step != '0 && staged.bins_m1 <= 6'(MaxBinsM1);
      job_ok_q <= code_end_q <= owned_code_i && chan_ok_q && ranges_ok_q;

      job_q <= staged;
      job_q.code_base <= staged.code_base + code_offset_i;
      job_q.handover_chan <= staged.handover ? staged.handover_chan + chan_offset_i : '0;
    end
  end

  assign job_ok_o = job_ok_q;
  assign job_o = job_q;

  `SX_ASSERT(OutcomeKnown, outcome_valid_i |-> !$isunknown(outcome_i))
  `SX_ASSERT(
      WriteOnlyStaging,
      write_i |-> offset_i inside {RegJobCode, RegJobCodeRate, RegJobPhase, RegJobGrid, RegJobFreq, RegJobSpacing, RegJobThreshold, RegJobFlags})
  `SX_ASSERT_KNOWN(JobOkKnown, job_ok_q)

endmodule
