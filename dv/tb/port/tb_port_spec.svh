// Register map, record layouts and access outcomes as the interface page gives them

// Client registers
localparam logic [19:0] OffId = 20'h000;
localparam logic [19:0] OffClient = 20'h004;
localparam logic [19:0] OffPartChan = 20'h010;
localparam logic [19:0] OffPartQuota0 = 20'h014;
localparam logic [19:0] OffPartQuota1 = 20'h018;
localparam logic [19:0] OffPartCode = 20'h01C;
localparam logic [19:0] OffPartSearchW = 20'h020;
localparam logic [19:0] OffPartBusW = 20'h024;
localparam logic [19:0] OffLock = 20'h02C;
localparam logic [19:0] OffAllocChan = 20'h030;
localparam logic [19:0] OffAllocQuota = 20'h034;
localparam logic [19:0] OffAllocCode = 20'h038;
localparam logic [19:0] OffChEnable = 20'h040;
localparam logic [19:0] OffChDisable = 20'h044;
localparam logic [19:0] OffAdmitStatus = 20'h048;
localparam logic [19:0] OffCost = 20'h04C;
localparam logic [19:0] OffEnabled0 = 20'h050;
localparam logic [19:0] OffRingBase = 20'h060;
localparam logic [19:0] OffRingSize = 20'h064;
localparam logic [19:0] OffRingRdptr = 20'h068;
localparam logic [19:0] OffRingWrptr = 20'h06C;
localparam logic [19:0] OffRingCtrl = 20'h070;
localparam logic [19:0] OffRingDrops = 20'h074;
localparam logic [19:0] OffLostIntervals = 20'h078;
localparam logic [19:0] OffIrqStatus = 20'h080;
localparam logic [19:0] OffIrqEnable = 20'h084;
localparam logic [19:0] OffIrqThreshold = 20'h088;
localparam logic [19:0] OffTimeLo = 20'h090;
localparam logic [19:0] OffTimeHi = 20'h094;
localparam logic [19:0] OffBlock = 20'h098;
localparam logic [19:0] OffPartMem0Base = 20'h0A0;
localparam logic [19:0] OffPartMem0Limit = 20'h0A4;
localparam logic [19:0] OffPartMem1Base = 20'h0A8;
localparam logic [19:0] OffPartMem1Limit = 20'h0AC;
localparam logic [19:0] OffAllocMemBase = 20'h0B0;
localparam logic [19:0] OffAllocMemLimit = 20'h0B4;

localparam logic [19:0] ChanPages = 20'h10000;
localparam logic [19:0] CodeWindow = 20'h20000;

localparam logic [31:0] IdSxg1 = 32'h5358_4731;

// Ring control bits and the bursts each client may keep outstanding
localparam logic [31:0] CtrlEnable = 32'h1;
localparam logic [31:0] CtrlHalted = 32'h2;
localparam logic [31:0] CtrlIdle = 32'h4;
localparam int unsigned RingCredits = 40;

// Interrupt causes
localparam int unsigned CauseRecord = 0;
localparam int unsigned CauseHalt = 1;
localparam int unsigned CauseDrop = 2;
localparam int unsigned CauseGap = 3;
localparam int unsigned CauseRestart = 4;
localparam int unsigned CauseAdmit = 5;
localparam int unsigned CauseLost = 10;

typedef enum int {
  OutError,
  OutCommand,
  OutCode,
  OutLocal
} outcome_e;

typedef struct packed {
  logic        we;
  logic [14:0] addr;
  logic [31:0] wdata;
} code_access_t;

// Partition as programmed by the bench
int unsigned part_chan = 64;
int unsigned part_code = 16384;
int unsigned part_quota[2] = '{188, 188};
bit part_locked = 1'b0;
logic [31:0] win_base[2] = '{0, 0};
logic [31:0] win_limit[2] = '{0, 0};

function automatic int unsigned owned_channels(int c);
  int unsigned split = part_chan > 128 ? 128 : part_chan;
  return c == 0 ? split : 128 - split;
endfunction

function automatic int unsigned channel_base(int c);
  int unsigned split = part_chan > 128 ? 128 : part_chan;
  return c == 0 ? 0 : split;
endfunction

function automatic int unsigned owned_words(int c);
  int unsigned split = part_code > 32768 ? 32768 : part_code;
  return c == 0 ? split : 32768 - split;
endfunction

function automatic int unsigned word_base(int c);
  int unsigned split = part_code > 32768 ? 32768 : part_code;
  return c == 0 ? 0 : split;
endfunction

// The lock needs both windows upright and no address in both
function automatic bit windows_ok();
  bit empty[2];
  for (int c = 0; c < 2; c++) begin
    if (win_base[c] > win_limit[c]) begin
      return 1'b0;
    end
    empty[c] = win_base[c] == win_limit[c];
  end
  return empty[0] || empty[1] || win_base[0] >= win_limit[1] || win_base[1] >= win_limit[0];
endfunction

// An enabled ring lies wholly inside its client's window
function automatic bit ring_inside(int c, logic [31:0] base, int unsigned size);
  logic [31:0] aligned = base & 32'hFFFF_FFC0;
  longint first = longint'(aligned);
  longint last = first + 64 * (longint'(1) << size);
  return part_locked && first >= longint'(win_base[c]) && last <= longint'(win_limit[c]);
endfunction

// Channel page words: known, structural, bits that must be zero
function automatic bit page_known(logic [7:0] offset);
  case (offset)
    8'h00, 8'h04, 8'h08, 8'h0C, 8'h10, 8'h14, 8'h18, 8'h1C, 8'h20, 8'h40, 8'h44, 8'h48, 8'h80,
        8'h84, 8'h88, 8'h8C, 8'h90, 8'hC0:
    return 1'b1;
    default: return 1'b0;
  endcase
endfunction

function automatic logic [31:0] page_reserved(logic [7:0] offset);
  case (offset)
    8'h00:   return 32'hFFFF_FFF8;
    8'h04:   return 32'hC000_8000;
    8'h08:   return 32'hFFFF_8000;
    8'h0C:   return 32'hF000_8000;
    8'h10:   return 32'hFFFF_C000;
    8'h14:   return 32'hF000_C000;
    8'h40:   return 32'hFFFF_C000;
    8'h44:   return 32'hF000_0000;
    8'h48:   return 32'hC000_0000;
    8'h84:   return 32'hFFFF_0000;
    8'h8C:   return 32'hF800_0000;
    default: return 32'h0;
  endcase
endfunction

// Outcome of a channel page, code memory or enable access
function automatic outcome_e predict(
    int c, bit write, logic [19:0] addr, logic [31:0] data, logic [3:0] strobe,
    logic [127:0] enabled, logic [127:0] draining, output cmd_t cmd, output code_access_t code);
  logic [7:0] offset;
  int unsigned rel;
  int unsigned global_chan;
  int unsigned words;
  int unsigned base;
  int unsigned length;
  cmd  = '0;
  code = '0;
  if (addr[1:0] != 2'b00 || (write && strobe != 4'hF)) begin
    return OutError;
  end

  if (addr == OffChEnable || addr == OffChDisable) begin
    if (!write) begin
      return OutLocal;
    end
    if (data >= owned_channels(c)) begin
      return OutError;
    end
    cmd.src = SrcHost;
    cmd.op = addr == OffChEnable ? OpEnable : OpDisable;
    cmd.client = c[0];
    cmd.chan = 7'(data + channel_base(c));
    cmd.word = RegMode;
    return OutCommand;
  end

  if (addr >= ChanPages && addr < ChanPages + 20'h8000) begin
    rel = int'(addr[14:8]);
    offset = addr[7:0];
    if (!part_locked || rel >= owned_channels(c) || !page_known(offset)) begin
      return OutError;
    end
    global_chan = rel + channel_base(c);
    cmd.src = SrcHost;
    cmd.client = c[0];
    cmd.chan = 7'(global_chan);
    cmd.word = chan_reg_e'(offset[7:2]);
    if (!write) begin
      cmd.op = offset == 8'hC0 ? OpStateRead : offset < 8'h80 ? OpCfgRead : OpCtlRead;
      return OutCommand;
    end
    if (offset == 8'hC0 || (data & page_reserved(offset)) != 0) begin
      return OutError;
    end
    if (offset == 8'h40 && (data[2:0] < 2 || data[2:0] > 4 || data[7:3] < 1 || data[7:3] > 20))
    begin
      return OutError;
    end
    words = owned_words(c);
    base  = int'(data[14:0]);
    if (offset == 8'h04) begin
      length = int'(data[29:16]) + 1;
      if (base + (length + 31) / 32 > words) begin
        return OutError;
      end
    end
    if (offset == 8'h0C) begin
      length = int'(data[27:16]) + 1;
      if (base + (length + 31) / 32 > words) begin
        return OutError;
      end
    end
    if (offset == 8'h08 && base >= words) begin
      return OutError;
    end
    if (offset <= 8'h20 && (enabled[global_chan] || draining[global_chan])) begin
      return OutError;
    end
    cmd.op   = offset < 8'h80 ? OpCfgWrite : OpCtlWrite;
    cmd.data = data;
    return OutCommand;
  end

  if (addr >= CodeWindow && addr < CodeWindow + 20'h20000) begin
    if (!part_locked || int'(addr[16:2]) >= owned_words(c)) begin
      return OutError;
    end
    code.we = write;
    code.addr = 15'(addr[16:2] + word_base(c));
    code.wdata = write ? data : 32'h0;
    return OutCode;
  end
  return OutError;
endfunction

// Raw dump records, written from the record table: one record, or two for a
// pilot channel at N = 4 whose data arm goes to the second
typedef logic [511:0] record_list_t[$];

function automatic record_list_t raw_records(dump_t dump);
  logic [511:0] record = '0;
  logic [511:0] second = '0;
  record_list_t out;
  int unsigned n = int'(dump.taps_n);
  int unsigned chan = int'(dump.chan);
  if (dump.client) begin
    chan = chan - channel_base(1);
  end
  record[3:0] = 4'd3;
  record[5] = dump.invalid;
  record[6] = dump.saturated;
  record[7] = dump.span;
  record[11:9] = dump.taps_n;
  record[18:12] = 7'(chan);
  record[22:19] = dump.gen;
  record[23] = dump.trk.pilot;
  record[63:32] = dump.epoch;
  record[79:64] = dump.skipped;
  for (int k = 0; k < 2 * n + 1; k++) begin
    record[80+48*k+:24] = dump.corr[4-n+k].i;
    record[80+48*k+24+:24] = dump.corr[4-n+k].q;
  end
  if (dump.trk.pilot && n < 4) begin
    record[80+48*(2*n+1)+:24] = dump.corr[9].i;
    record[80+48*(2*n+1)+24+:24] = dump.corr[9].q;
  end
  out.push_back(record);
  if (dump.trk.pilot && n == 4) begin
    second[79:0] = record[79:0];
    second[8] = 1'b1;
    second[80+:24] = dump.corr[9].i;
    second[104+:24] = dump.corr[9].q;
    out.push_back(second);
  end
  return out;
endfunction

function automatic logic [511:0] event_record(ingest_event_t event_in);
  logic [511:0] record = '0;
  record[3:0]  = 4'd5;
  record[11:8] = event_in.kind;
  if (event_in.kind == EvtGap || event_in.kind == EvtBreak) begin
    record[63:32] = event_in.count;
  end
  record[103:64] = event_in.index;
  return record;
endfunction

// Search job registers
localparam logic [19:0] OffJobCode = 20'h100;
localparam logic [19:0] OffJobCodeRate = 20'h104;
localparam logic [19:0] OffJobPhase = 20'h108;
localparam logic [19:0] OffJobGrid = 20'h10C;
localparam logic [19:0] OffJobFreq = 20'h110;
localparam logic [19:0] OffJobSpacing = 20'h114;
localparam logic [19:0] OffJobThreshold = 20'h118;
localparam logic [19:0] OffJobFlags = 20'h11C;
localparam logic [19:0] OffJobSubmit = 20'h120;
localparam logic [19:0] OffJobCancel = 20'h124;
localparam logic [19:0] OffSearchStatus = 20'h128;

localparam int unsigned CauseSearchDone = 6;
localparam int unsigned CauseSearchCancelled = 7;
localparam int unsigned CauseLossOfLock = 8;

localparam int unsigned StatusAccepted = 0;
localparam int unsigned StatusQueueFull = 1;
localparam int unsigned StatusNoSuchJob = 2;
localparam int unsigned StatusRefused = 3;

// Staging words in register order, JOB_CODE first
typedef logic [31:0] job_words_t[8];

function automatic logic [31:0] job_reserved(int index);
  case (index)
    0: return 32'h4000_8000;
    1: return 32'hF800_0000;
    2: return 32'hFFFF_0000;
    3: return 32'hF000_0000;
    4: return 32'h0000_0000;
    5: return 32'hFFFF_0000;
    6: return 32'hFFFF_0000;
    default: return 32'hFFFF_F808;
  endcase
endfunction

// The port's checks on a staged job
function automatic bit job_acceptable(int c, job_words_t words);
  int unsigned length = int'(words[0][29:16]) + 1;
  int unsigned base = int'(words[0][14:0]);
  int unsigned step = int'(words[3][18:11]);
  int unsigned bin_count = int'(words[3][24:19]) + 1;
  bit handover = words[7][2];
  int unsigned chan = int'(words[7][10:4]);
  if (!part_locked || step == 0 || bin_count > 41) begin
    return 1'b0;
  end
  if (base + (length + 31) / 32 > owned_words(c)) begin
    return 1'b0;
  end
  return !handover || chan < owned_channels(c);
endfunction

// The job as the search engine receives it, with global code and channel
function automatic srch_req_t job_request(int c, job_words_t words);
  srch_req_t request = '0;
  request.client = c[0];
  request.op = SrchSubmit;
  request.job.code_base = 15'(int'(words[0][14:0]) + word_base(c));
  request.job.code_len_m1 = words[0][29:16];
  request.job.boc = words[0][31];
  request.job.code_rate = {5'd0, words[1][26:0]};
  request.job.start_phase = words[2][15:0];
  request.job.phases_m1 = words[3][10:0];
  request.job.step = words[3][18:11];
  request.job.bins_m1 = words[3][24:19];
  request.job.noncoh_m1 = words[3][27:25];
  request.job.center_hz = words[4];
  request.job.spacing_hz = words[5][15:0];
  request.job.threshold = words[6][15:0];
  request.job.fine = words[7][0];
  request.job.reuse = words[7][1];
  request.job.handover = words[7][2];
  request.job.handover_chan = words[7][2] ? 7'(int'(words[7][10:4]) + channel_base(c)) : 7'd0;
  return request;
endfunction
