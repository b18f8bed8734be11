// Scheduler context words, register layout and command executor states

package sx_sched_pkg;
  import sx_pkg::*;

  // Context words, each a 128 x 64 register file; configuration first
  localparam int unsigned CtxWordW = 64;
  localparam int unsigned NumCtxWords = 8;
  localparam int unsigned NumCfgWords = 5;
  localparam int unsigned CtxIndexW = $clog2(NumCtxWords);
  localparam int unsigned RegW = 32;
  localparam int unsigned PhaseW = 2;
  localparam int unsigned NumPhases = 4;
  localparam int unsigned PhaseCountW = ChanW + 1;
  localparam int unsigned NumSources = 3;
  localparam int unsigned MaxRoundVisits = 95;

  typedef logic [CtxWordW-1:0] ctx_word_t;
  typedef ctx_word_t [NumCtxWords-1:0] ctx_words_t;
  typedef ctx_word_t [NumCfgWords-1:0] cfg_words_t;
  typedef ctx_word_t [NumCtxWords-NumCfgWords-1:0] ctl_words_t;
  typedef logic [CtxIndexW-1:0] ctx_index_t;
  typedef logic [RegW-1:0] reg_t;

  // Command executor
  typedef enum logic [2:0] {
    ExecIdle    = 3'd0,
    ExecStart   = 3'd1,
    ExecCapture = 3'd2,
    ExecDivide  = 3'd3,
    ExecAdmit   = 3'd4,
    ExecMerge   = 3'd5,
    ExecWrite   = 3'd6
  } exec_state_e;

  // Measurement tick of one client
  typedef enum logic [1:0] {
    TickIdle  = 2'd0,
    TickSeek  = 2'd1,
    TickWait  = 2'd2,
    TickBatch = 2'd3
  } tick_state_e;

  localparam int unsigned TickTagW = 3;

  // Registers with storage, and the word that holds each
  function automatic logic reg_stored(chan_reg_e word);
    case (word)
      RegMode, RegPrim, RegSec, RegData, RegDump, RegInitCode, RegInitFrac, RegInitCarr,
          RegStart, RegLoop, RegTrack, RegLoopBw, RegFreqLo, RegRate, RegFreqHi, RegSlew,
          RegCodeRate:
      return 1'b1;
      default: return 1'b0;
    endcase
  endfunction

  function automatic ctx_index_t reg_word(chan_reg_e word);
    case (word)
      RegMode, RegPrim, RegSec: return ctx_index_t'(0);
      RegData, RegDump, RegInitCode: return ctx_index_t'(1);
      RegInitFrac, RegInitCarr: return ctx_index_t'(2);
      RegStart, RegLoop: return ctx_index_t'(3);
      RegTrack, RegLoopBw: return ctx_index_t'(4);
      RegFreqLo, RegRate: return ctx_index_t'(5);
      RegFreqHi, RegSlew: return ctx_index_t'(6);
      default: return ctx_index_t'(7);
    endcase
  endfunction

  function automatic logic reg_is_cfg(chan_reg_e word);
    return reg_word(word) < ctx_index_t'(NumCfgWords);
  endfunction

  function automatic logic reg_is_structural(chan_reg_e word);
    return reg_is_cfg(word) && !(word inside {RegTrack, RegLoop, RegLoopBw});
  endfunction

  // Reserved bits that a write must leave clear, from the register's top nibble
  function automatic logic reg_reserved_set(chan_reg_e word, logic [3:0] top);
    case (word)
      RegLoop:   return top != '0;
      RegLoopBw: return top[3:2] != '0;
      default:   return 1'b0;
    endcase
  endfunction

  // A register's fields merged into the word that holds it
  function automatic ctx_word_t reg_merge(chan_reg_e word, ctx_word_t old, reg_t value);
    ctx_word_t merged;
    merged = old;
    case (word)
      RegMode:     merged[2:0] = value[2:0];
      RegPrim:     merged[31:3] = {value[29:16], value[14:0]};
      RegSec:      merged[58:32] = {value[27:16], value[14:0]};
      RegData:     merged[14:0] = value[14:0];
      RegDump:     merged[28:15] = value[13:0];
      RegInitCode: merged[54:29] = {value[27:16], value[13:0]};
      RegInitFrac: merged[31:0] = value;
      RegInitCarr: merged[63:32] = value;
      RegStart:    merged[31:0] = value;
      RegLoop:     merged[59:32] = value[27:0];
      RegTrack:    merged[13:0] = value[13:0];
      RegLoopBw:   merged[43:14] = value[29:0];
      RegFreqLo:   merged[31:0] = value;
      RegRate:     merged[63:32] = value;
      RegFreqHi:   merged[15:0] = value[15:0];
      RegSlew:     merged[47:16] = value;
      RegCodeRate: merged[26:0] = value[26:0];
      default:     merged = old;
    endcase
    return merged;
  endfunction

  function automatic cfg_t unpack_cfg(cfg_words_t words);
    cfg_t cfg;
    logic unused_bits;
    unused_bits = ^{words[0][63:59], words[1][63:55], words[3][63:60], words[4][63:44]};
    cfg = '0;
    {cfg.decim, cfg.pilot, cfg.boc} = words[0][2:0];
    cfg.prim_base = words[0][17:3];
    cfg.prim_len_m1 = words[0][31:18];
    cfg.sec_base = words[0][46:32];
    cfg.sec_len_m1 = words[0][58:47];
    cfg.data_base = words[1][14:0];
    cfg.dump_len_m1 = words[1][28:15];
    cfg.init_chip = words[1][42:29];
    cfg.init_sec = words[1][54:43];
    cfg.init_frac = words[2][31:0];
    cfg.init_carr = words[2][63:32];
    cfg.start_block = words[3][31:0];
    cfg.loop = loop_word_t'(words[3][59:32]);
    cfg.taps_n = words[4][2:0];
    cfg.coh_k = words[4][7:3];
    cfg.rec_raw = words[4][8];
    cfg.coh_offset = words[4][13:9];
    cfg.loop_bw = loop_bw_t'(words[4][43:14]);
    return cfg;
  endfunction

  // Control words without their pending bits, which live in flops
  function automatic ctl_t unpack_ctl(ctl_words_t words);
    ctl_t ctl;
    logic unused_bits;
    unused_bits = ^{words[1][63:48], words[2][63:27]};
    ctl = '0;
    ctl.carr_freq = {words[1][15:0], words[0][31:0]};
    ctl.carr_rate = words[0][63:32];
    ctl.slew = words[1][47:16];
    ctl.code_rate = CodeRateW'(words[2][26:0]);
    return ctl;
  endfunction

  // Channel page register as software reads it back
  function automatic reg_t reg_image(chan_reg_e word, cfg_t cfg, ctl_t ctl);
    reg_t value;
    logic unused_bits;
    unused_bits = ^{ctl.carr_pending, ctl.slew_pending};
    value = '0;
    case (word)
      RegMode:     value[2:0] = {cfg.decim, cfg.pilot, cfg.boc};
      RegPrim: begin
        value[14:0]  = cfg.prim_base;
        value[29:16] = cfg.prim_len_m1;
      end
      RegData:     value[14:0] = cfg.data_base;
      RegSec: begin
        value[14:0]  = cfg.sec_base;
        value[27:16] = cfg.sec_len_m1;
      end
      RegDump:     value[13:0] = cfg.dump_len_m1;
      RegInitCode: begin
        value[13:0]  = cfg.init_chip;
        value[27:16] = cfg.init_sec;
      end
      RegInitFrac: value = cfg.init_frac;
      RegInitCarr: value = cfg.init_carr;
      RegStart:    value = cfg.start_block;
      RegTrack: begin
        value[2:0]  = cfg.taps_n;
        value[7:3]  = cfg.coh_k;
        value[8]    = cfg.rec_raw;
        value[13:9] = cfg.coh_offset;
      end
      RegLoop:     value = cfg.loop;
      RegLoopBw:   value = cfg.loop_bw;
      RegFreqLo:   value = ctl.carr_freq[31:0];
      RegFreqHi:   value[15:0] = ctl.carr_freq[47:32];
      RegRate:     value = ctl.carr_rate;
      RegCodeRate: value = ctl.code_rate;
      RegSlew:     value = ctl.slew;
      default:     value = '0;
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
