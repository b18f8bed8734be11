// Scheduler context banks and command executor states

package sx_sched_pkg;
  import sx_pkg::*;

  // One bank per channel page word that has storage
  typedef enum logic [3:0] {
    BankMode     = 4'd0,
    BankPrim     = 4'd1,
    BankData     = 4'd2,
    BankSec      = 4'd3,
    BankDump     = 4'd4,
    BankInitCode = 4'd5,
    BankInitFrac = 4'd6,
    BankInitCarr = 4'd7,
    BankStart    = 4'd8,
    BankTrack    = 4'd9,
    BankFreqLo   = 4'd10,
    BankFreqHi   = 4'd11,
    BankRate     = 4'd12,
    BankCodeRate = 4'd13,
    BankSlew     = 4'd14,
    BankNone     = 4'd15
  } bank_e;

  localparam int unsigned NumBanks = 15;
  localparam int unsigned BankMaxW = 32;
  localparam int unsigned RegW = 32;
  localparam int unsigned TrackW = 14;
  localparam int unsigned PhaseW = 2;
  localparam int unsigned NumPhases = 4;
  localparam int unsigned PhaseCountW = ChanW + 1;
  localparam int unsigned NumSources = 3;
  localparam int unsigned MaxRoundVisits = 95;

  typedef logic [BankMaxW-1:0] bank_data_t;
  typedef logic [RegW-1:0] reg_t;

  // Command executor
  typedef enum logic [2:0] {
    ExecIdle    = 3'd0,
    ExecStart   = 3'd1,
    ExecCapture = 3'd2,
    ExecDivide  = 3'd3,
    ExecAdmit   = 3'd4
  } exec_state_e;

  function automatic bank_e word_bank(chan_reg_e word);
    case (word)
      RegMode:     return BankMode;
      RegPrim:     return BankPrim;
      RegData:     return BankData;
      RegSec:      return BankSec;
      RegDump:     return BankDump;
      RegInitCode: return BankInitCode;
      RegInitFrac: return BankInitFrac;
      RegInitCarr: return BankInitCarr;
      RegStart:    return BankStart;
      RegTrack:    return BankTrack;
      RegFreqLo:   return BankFreqLo;
      RegFreqHi:   return BankFreqHi;
      RegRate:     return BankRate;
      RegCodeRate: return BankCodeRate;
      RegSlew:     return BankSlew;
      default:     return BankNone;
    endcase
  endfunction

  function automatic logic bank_is_cfg(bank_e bank);
    return bank < BankFreqLo;
  endfunction

  function automatic logic bank_is_structural(bank_e bank);
    return bank < BankTrack;
  endfunction

  // Stored bits per bank, the register fields packed
  function automatic int unsigned bank_width(bank_e bank);
    case (bank)
      BankMode:     return 3;
      BankPrim:     return CodeAddrW + ChipW;
      BankData:     return CodeAddrW;
      BankSec:      return CodeAddrW + SecW;
      BankDump:     return ChipW;
      BankInitCode: return ChipW + SecW;
      BankTrack:    return TrackW;
      BankFreqHi:   return 16;
      BankCodeRate: return 27;
      default:      return RegW;
    endcase
  endfunction

  // Register image to bank contents
  function automatic bank_data_t bank_pack(bank_e bank, reg_t value);
    bank_data_t data;
    data = '0;
    case (bank)
      BankMode:     data[2:0] = value[2:0];
      BankPrim:     data[28:0] = {value[29:16], value[14:0]};
      BankData:     data[14:0] = value[14:0];
      BankSec:      data[26:0] = {value[27:16], value[14:0]};
      BankDump:     data[13:0] = value[13:0];
      BankInitCode: data[25:0] = {value[27:16], value[13:0]};
      BankTrack:    data[13:0] = value[13:0];
      BankFreqHi:   data[15:0] = value[15:0];
      BankCodeRate: data[26:0] = value[26:0];
      default:      data[31:0] = value;
    endcase
    return data;
  endfunction

  // Channel page register as software reads it back
  function automatic reg_t reg_image(bank_e bank, cfg_t cfg, ctl_t ctl);
    reg_t value;
    logic unused_numbers;
    unused_numbers = ^{ctl.carr_cmd, ctl.slew_cmd, cfg.loop, cfg.loop_bw};
    value = '0;
    case (bank)
      BankMode:     value[2:0] = {cfg.decim, cfg.pilot, cfg.boc};
      BankPrim: begin
        value[14:0]  = cfg.prim_base;
        value[29:16] = cfg.prim_len_m1;
      end
      BankData:     value[14:0] = cfg.data_base;
      BankSec: begin
        value[14:0]  = cfg.sec_base;
        value[27:16] = cfg.sec_len_m1;
      end
      BankDump:     value[13:0] = cfg.dump_len_m1;
      BankInitCode: begin
        value[13:0]  = cfg.init_chip;
        value[27:16] = cfg.init_sec;
      end
      BankInitFrac: value = cfg.init_frac;
      BankInitCarr: value = cfg.init_carr;
      BankStart:    value = cfg.start_block;
      BankTrack: begin
        value[2:0] = cfg.taps_n;
        value[7:3] = cfg.coh_k;
        value[8] = cfg.rec_raw;
        value[13:9] = cfg.coh_offset;
      end
      BankFreqLo:   value = ctl.carr_freq[31:0];
      BankFreqHi:   value[15:0] = ctl.carr_freq[47:32];
      BankRate:     value = ctl.carr_rate;
      BankCodeRate: value = ctl.code_rate;
      BankSlew:     value = ctl.slew;
      default:      value = '0;
    endcase
    return value;
  endfunction

  // Two-level priority encoders over the 128 channels, eight to a group
  localparam int unsigned GroupW = 8;
  localparam int unsigned NumGroups = NumChannels / GroupW;
  localparam int unsigned GroupIndexW = $clog2(NumGroups);
  localparam int unsigned MemberW = $clog2(GroupW);

  function automatic logic [MemberW-1:0] lowest_member(logic [GroupW-1:0] bits);
    logic [MemberW-1:0] index;
    index = '0;
    for (int i = GroupW - 1; i >= 0; i--) begin
      if (bits[i]) begin
        index = MemberW'(i);
      end
    end
    return index;
  endfunction

  function automatic logic [GroupIndexW-1:0] lowest_group(logic [NumGroups-1:0] bits);
    logic [GroupIndexW-1:0] index;
    index = '0;
    for (int i = NumGroups - 1; i >= 0; i--) begin
      if (bits[i]) begin
        index = GroupIndexW'(i);
      end
    end
    return index;
  endfunction

endpackage
