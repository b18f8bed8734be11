// Decode of one client's register access. The partition fixes which channels,
// code words and memory window the client owns, and the decode stage turns a
// client-relative address into global numbers and checks the written fields of
// a channel page word against its reserved bits and code extents.

`include "sx_assert.svh"

module sx_port_decode
  import sx_pkg::*;
  import sx_port_pkg::*;
#(
    parameter bit Client = 1'b0
) (
    input logic clk_i,
    input logic rst_ni,

    input part_t                                 part_i,
    input logic  [NumClients-1:0][RingBaseW-1:0] mem_base_i,
    input logic  [NumClients-1:0][RingBaseW-1:0] mem_limit_i,
    input logic                                  decode_i,
    input logic  [ LiteAddrW-1:0]                addr_i,
    input logic  [ LiteDataW-1:0]                wdata_i,
    input logic  [ RingBaseW-1:0]                ring_base_i,
    input logic  [ RingSizeW-1:0]                ring_size_i,

    output logic [        ChanW:0] owned_chan_o,
    output logic [      ChanW-1:0] chan_offset_o,
    output logic [    CodeAddrW:0] owned_code_o,
    output logic [  CodeAddrW-1:0] code_offset_o,
    output logic [NumChannels-1:0] own_mask_o,
    output logic [   QuarterW-1:0] own_quota_o,
    output logic [  RingBaseW-1:0] own_mem_base_o,
    output logic [  RingBaseW-1:0] own_mem_limit_o,

    output logic                 region_client_o,
    output logic                 region_chan_o,
    output logic                 region_code_o,
    output logic                 aligned_o,
    output logic                 chan_owned_o,
    output logic [    ChanW-1:0] global_chan_o,
    output logic [    PageW-3:0] page_word_o,
    output logic                 page_known_o,
    output logic                 page_structural_o,
    output logic                 page_live_cfg_o,
    output logic                 page_state_o,
    output logic                 fields_ok_o,
    output logic                 code_check_o,
    output logic [  CodeAddrW:0] code_end_o,
    output logic                 word_owned_o,
    output logic [CodeAddrW-1:0] global_word_o,
    output logic                 enable_chan_ok_o,
    output logic [    ChanW-1:0] enable_global_o,
    output logic [      ChanW:0] enabled_shift_o,
    output logic [RingBaseW-1:0] fit_base_o,
    output logic [ RingEndW-1:0] fit_end_o
);

  localparam logic [ChanW:0] AllChannels = 8'(NumChannels);
  localparam logic [CodeAddrW:0] AllWords = 16'(CodeWords);
  localparam int unsigned WordSelW = $clog2(NumChannels / LiteDataW);
  localparam int unsigned ChipsPerWordLog2 = $clog2(CodeWordW);
  localparam int unsigned LiteWordLog2 = $clog2(LiteDataW);

  // Ownership, fixed once the partition is locked
  logic [ChanW:0] owned_chan_q;
  logic [ChanW-1:0] chan_offset_q;
  logic [CodeAddrW:0] owned_code_q;
  logic [CodeAddrW-1:0] code_offset_q;
  logic [NumChannels-1:0] own_mask_q;
  logic [QuarterW-1:0] own_quota_q;
  logic [RingBaseW-1:0] own_mem_base_q;
  logic [RingBaseW-1:0] own_mem_limit_q;
  logic [ChanW:0] chan_split_clamped;
  logic [CodeAddrW:0] code_split_clamped;

  assign chan_split_clamped = part_i.chan_split > AllChannels ? AllChannels : part_i.chan_split;
  assign code_split_clamped = part_i.code_split > AllWords ? AllWords : part_i.code_split;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owned_chan_q  <= '0;
      chan_offset_q <= '0;
      owned_code_q  <= '0;
      code_offset_q <= '0;
      own_mask_q    <= '0;
      own_quota_q   <= '0;
      own_mem_base_q <= '0;
      own_mem_limit_q <= '0;
    end else if (Client == 1'b0) begin
      owned_chan_q  <= chan_split_clamped;
      chan_offset_q <= '0;
      owned_code_q  <= code_split_clamped;
      code_offset_q <= '0;
      own_mask_q    <= ~({NumChannels{1'b1}} << chan_split_clamped);
      own_quota_q   <= part_i.quota0;
      own_mem_base_q <= mem_base_i[0];
      own_mem_limit_q <= mem_limit_i[0];
    end else begin
      owned_chan_q  <= AllChannels - chan_split_clamped;
      chan_offset_q <= ChanW'(chan_split_clamped);
      owned_code_q  <= AllWords - code_split_clamped;
      code_offset_q <= CodeAddrW'(code_split_clamped);
      own_mask_q    <= {NumChannels{1'b1}} << chan_split_clamped;
      own_quota_q   <= part_i.quota1;
      own_mem_base_q <= mem_base_i[1];
      own_mem_limit_q <= mem_limit_i[1];
    end
  end

  // Decode
  logic region_client_q;
  logic region_chan_q;
  logic region_code_q;
  logic aligned_q;
  logic chan_owned_q;
  logic [ChanW-1:0] global_chan_q;
  logic [PageW-3:0] page_word_q;
  logic page_known_q;
  logic page_structural_q;
  logic page_live_cfg_q;
  logic page_state_q;
  logic fields_ok_q;
  logic code_check_q;
  logic [CodeAddrW:0] code_end_q;
  logic word_owned_q;
  logic [CodeAddrW-1:0] global_word_q;
  logic enable_chan_ok_q;
  logic [ChanW-1:0] enable_global_q;
  logic [ChanW:0] enabled_shift_q;
  logic [RingBaseW-1:0] fit_base_q;
  logic [RingEndW-1:0] fit_end_q;

  logic [PageW-3:0] page_word;
  logic [ChanW-1:0] rel_chan;
  logic [CodeAddrW-1:0] rel_word;
  logic page_known;
  logic page_structural;
  logic page_live_cfg;
  logic page_state;
  logic fields_ok;
  logic code_check;
  logic [CodeAddrW:0] code_end;

  // Ring extent as it would stand after this access
  logic [RingBaseW-1:0] fit_base;
  logic [RingSizeW-1:0] fit_size;

  assign fit_base = addr_i[ClientRegW-1:0] == RegRingBase ?
      wdata_i[AxiAddrW-1:RecordBytesLog2] : ring_base_i;
  assign fit_size = addr_i[ClientRegW-1:0] == RegRingSize ? wdata_i[RingSizeW-1:0] : ring_size_i;

  assign page_word = addr_i[PageW-1:2];
  assign rel_chan = addr_i[PageW+:ChanW];
  assign rel_word = addr_i[2+:CodeAddrW];

  // Channel page words, reserved bits and code extents
  always_comb begin
    page_known = 1'b1;
    page_structural = 1'b0;
    page_live_cfg = 1'b0;
    page_state = 1'b0;
    fields_ok = 1'b1;
    code_check = 1'b0;
    code_end = '0;

    case (page_word)
      RegMode: begin
        page_structural = 1'b1;
        fields_ok = (wdata_i & ModeReserved) == '0;
      end
      RegPrim: begin
        page_structural = 1'b1;
        fields_ok = (wdata_i & PrimReserved) == '0;
        code_check = 1'b1;
        code_end = (CodeAddrW + 1)'(wdata_i[CodeAddrW-1:0]) +
            (CodeAddrW + 1)'(wdata_i[LengthLsb+ChipW-1:LengthLsb+ChipsPerWordLog2]) + 1'b1;
      end
      RegData: begin
        page_structural = 1'b1;
        fields_ok = (wdata_i & DataReserved) == '0;
        code_check = 1'b1;
        code_end = (CodeAddrW + 1)'(wdata_i[CodeAddrW-1:0]) + 1'b1;
      end
      RegSec: begin
        page_structural = 1'b1;
        fields_ok = (wdata_i & SecReserved) == '0;
        code_check = 1'b1;
        code_end = (CodeAddrW + 1)'(wdata_i[CodeAddrW-1:0]) +
            (CodeAddrW + 1)'(wdata_i[LengthLsb+SecW-1:LengthLsb+ChipsPerWordLog2]) + 1'b1;
      end
      RegDump: begin
        page_structural = 1'b1;
        fields_ok = (wdata_i & DumpReserved) == '0;
      end
      RegInitCode: begin
        page_structural = 1'b1;
        fields_ok = (wdata_i & InitCodeReserved) == '0;
      end
      RegInitFrac, RegInitCarr, RegStart: begin
        page_structural = 1'b1;
      end
      RegTrack: begin
        page_live_cfg = 1'b1;
        fields_ok = (wdata_i & TrackReserved) == '0 &&
            wdata_i[TapsW-1:0] >= TapsW'(MinTaps) && wdata_i[TapsW-1:0] <= TapsW'(MaxTaps) &&
            wdata_i[TrackKLsb+:TrackKW] >= TrackKW'(MinCoherent) &&
            wdata_i[TrackKLsb+:TrackKW] <= TrackKW'(MaxCoherent);
      end
      RegLoop: begin
        page_live_cfg = 1'b1;
        fields_ok = (wdata_i & LoopReserved) == '0;
      end
      RegLoopBw: begin
        page_live_cfg = 1'b1;
        fields_ok = (wdata_i & LoopBwReserved) == '0;
      end
      RegFreqHi: begin
        fields_ok = (wdata_i & FreqHiReserved) == '0;
      end
      RegCodeRate: begin
        fields_ok = (wdata_i & CodeRateReserved) == '0;
      end
      RegFreqLo, RegRate, RegSlew: begin
      end
      RegState: begin
        page_state = 1'b1;
      end
      default: begin
        page_known = 1'b0;
      end
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      region_client_q <= 1'b0;
      region_chan_q <= 1'b0;
      region_code_q <= 1'b0;
      aligned_q <= 1'b0;
      chan_owned_q <= 1'b0;
      global_chan_q <= '0;
      page_word_q <= '0;
      page_known_q <= 1'b0;
      page_structural_q <= 1'b0;
      page_live_cfg_q <= 1'b0;
      page_state_q <= 1'b0;
      fields_ok_q <= 1'b0;
      code_check_q <= 1'b0;
      code_end_q <= '0;
      word_owned_q <= 1'b0;
      global_word_q <= '0;
      enable_chan_ok_q <= 1'b0;
      enable_global_q <= '0;
      enabled_shift_q <= '0;
      fit_base_q <= '0;
      fit_end_q <= '0;
    end else if (decode_i) begin
      region_client_q <= addr_i[LiteAddrW-1:ClientRegW] == '0;
      region_chan_q <= addr_i[LiteAddrW-1:PageW+ChanW] == ChanRegionBase[LiteAddrW-1:PageW+ChanW];
      region_code_q <= addr_i[LiteAddrW-1:CodeAddrW+2] == CodeRegionBase[LiteAddrW-1:CodeAddrW+2];
      aligned_q <= addr_i[1:0] == '0;
      chan_owned_q <= {1'b0, rel_chan} < owned_chan_q;
      global_chan_q <= rel_chan + chan_offset_q;
      page_word_q <= page_word;
      page_known_q <= page_known;
      page_structural_q <= page_structural;
      page_live_cfg_q <= page_live_cfg;
      page_state_q <= page_state;
      fields_ok_q <= fields_ok;
      code_check_q <= code_check;
      code_end_q <= code_end;
      word_owned_q <= {1'b0, rel_word} < owned_code_q;
      global_word_q <= rel_word + code_offset_q;
      enable_chan_ok_q <= wdata_i < LiteDataW'(owned_chan_q);
      enable_global_q <= wdata_i[ChanW-1:0] + chan_offset_q;
      enabled_shift_q <= {1'b0, chan_offset_q} +
          (ChanW + 1)'({addr_i[2+:WordSelW], {LiteWordLog2{1'b0}}});
      fit_base_q <= fit_base;
      fit_end_q <= {1'b0, fit_base} + (RingEndW'(1) << fit_size);
    end
  end


  // Outputs
  assign owned_chan_o = owned_chan_q;
  assign chan_offset_o = chan_offset_q;
  assign owned_code_o = owned_code_q;
  assign code_offset_o = code_offset_q;
  assign own_mask_o = own_mask_q;
  assign own_quota_o = own_quota_q;
  assign own_mem_base_o = own_mem_base_q;
  assign own_mem_limit_o = own_mem_limit_q;
  assign region_client_o = region_client_q;
  assign region_chan_o = region_chan_q;
  assign region_code_o = region_code_q;
  assign aligned_o = aligned_q;
  assign chan_owned_o = chan_owned_q;
  assign global_chan_o = global_chan_q;
  assign page_word_o = page_word_q;
  assign page_known_o = page_known_q;
  assign page_structural_o = page_structural_q;
  assign page_live_cfg_o = page_live_cfg_q;
  assign page_state_o = page_state_q;
  assign fields_ok_o = fields_ok_q;
  assign code_check_o = code_check_q;
  assign code_end_o = code_end_q;
  assign word_owned_o = word_owned_q;
  assign global_word_o = global_word_q;
  assign enable_chan_ok_o = enable_chan_ok_q;
  assign enable_global_o = enable_global_q;
  assign enabled_shift_o = enabled_shift_q;
  assign fit_base_o = fit_base_q;
  assign fit_end_o = fit_end_q;

  `SX_ASSERT(LockedOwnershipStable, part_i.locked && $past(part_i.locked) |=> $stable(owned_chan_q)
                                    && $stable(owned_code_q) && $stable(chan_offset_q))
  `SX_ASSERT(ChannelsInRange, {1'b0, chan_offset_q} + owned_chan_q <= AllChannels)
  `SX_ASSERT_KNOWN(DecodeKnown, {region_client_q, region_chan_q, region_code_q, chan_owned_q})

endmodule
