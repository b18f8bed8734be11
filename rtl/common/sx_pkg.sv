// Shared widths, context layouts, records and unit interfaces of the baseband
package sx_pkg;

  // Sizes
  localparam int unsigned NumChannels = 128;
  localparam int unsigned ChanW = 7;
  localparam int unsigned NumClients = 2;
  localparam int unsigned GenW = 4;
  // Raw samples from a visit's first sample to its tick, up to four blocks
  localparam int unsigned TickOffsetW = 10;

  // Time base and rings
  localparam int unsigned SampleCountW = 40;
  localparam int unsigned BlockW = 32;
  localparam int unsigned BlockSamples = 256;
  localparam int unsigned RingBlocks = 16;
  localparam int unsigned LanesPerWord = 8;
  localparam int unsigned RawSampleW = 4;
  localparam int unsigned DecSampleW = 6;
  localparam int unsigned RawWordW = LanesPerWord * 2 * RawSampleW;
  localparam int unsigned DecWordW = LanesPerWord * 2 * DecSampleW;
  localparam int unsigned RawRingWords = RingBlocks * BlockSamples / LanesPerWord;
  localparam int unsigned DecRingWords = RingBlocks * BlockSamples / 4 / LanesPerWord;
  localparam int unsigned RawAddrW = $clog2(RawRingWords);
  localparam int unsigned DecAddrW = $clog2(DecRingWords);
  localparam int unsigned BlockTagW = 8;
  localparam int unsigned GapCountW = 24;
  localparam int unsigned FeFifoDepth = 16;

  // Visit timing
  localparam int unsigned VisitCycles = 36;
  localparam int unsigned ComputeCycles = 32;

  // NCO and code arithmetic
  localparam int unsigned CarrPhaseW = 32;
  localparam int unsigned CarrFreqW = 48;
  localparam int unsigned CarrRateW = 32;
  localparam int unsigned CodeRateW = 32;
  localparam int unsigned CodeFracW = 32;
  localparam int unsigned ChipW = 14;
  localparam int unsigned SecW = 12;
  localparam int unsigned EpochW = 32;
  localparam int unsigned SlewW = 32;
  localparam int unsigned SkippedW = 16;

  // Correlators
  localparam int unsigned NumTaps = 9;
  localparam int unsigned NumCorr = NumTaps + 1;
  localparam int unsigned DataArm = NumTaps;
  localparam int unsigned AccW = 24;
  localparam int unsigned TapsW = 3;

  // Code memory
  localparam int unsigned CodeWords = 32768;
  localparam int unsigned CodeWordW = 32;
  localparam int unsigned CodeAddrW = $clog2(CodeWords);

  // Budget in quarter units
  localparam int unsigned QuarterW = 9;
  localparam int unsigned TotalQuarters = 376;
  localparam int unsigned FullRateCost = 4;
  localparam int unsigned DecimatedCost = 1;

  // Bus widths
  localparam int unsigned LiteAddrW = 20;
  localparam int unsigned LiteDataW = 32;
  localparam int unsigned AxiAddrW = 32;
  localparam int unsigned AxiDataW = 64;
  localparam int unsigned AxiIdW = 1;
  localparam int unsigned RecordW = 512;
  localparam int unsigned RecordBeats = RecordW / AxiDataW;

  typedef logic [ChanW-1:0] chan_t;
  typedef logic [GenW-1:0] gen_t;
  typedef logic [BlockW-1:0] block_t;
  typedef logic [SampleCountW-1:0] sample_index_t;
  typedef logic signed [AccW-1:0] acc_t;

  // Raw sample, I in the low nibble
  typedef struct packed {
    logic signed [RawSampleW-1:0] q;
    logic signed [RawSampleW-1:0] i;
  } raw_sample_t;

  // Decimated sample, sum of four raw samples
  typedef struct packed {
    logic signed [DecSampleW-1:0] q;
    logic signed [DecSampleW-1:0] i;
  } dec_sample_t;

  // Front-end FIFO entry: a sample and the samples missing just before it
  typedef struct packed {
    logic                 time_break;
    logic [GapCountW-1:0] missing;
    raw_sample_t sample;
  } fe_entry_t;

  // Ingest to scheduler: one completed block, or a run of void blocks
  typedef struct packed {
    block_t block;
    block_t count;
    logic   span;
  } post_t;

  typedef enum logic [3:0] {
    EvtNone      = 4'd0,
    EvtGap       = 4'd1,
    EvtFeRestart = 4'd2,
    EvtBreak     = 4'd3,
    EvtOverrun   = 4'd4
  } event_kind_e;

  // The engine reports an overwritten block at most once per visit
  // preparation, so two reports are at least this many cycles apart
  localparam int unsigned OverrunSpacing = 10;

  // Ingest events, reported to both clients
  typedef struct packed {
    event_kind_e   kind;
    sample_index_t index;
    logic [31:0]   count;
  } ingest_event_t;

  // Snapshot tap towards the search engine
  typedef struct packed {
    dec_sample_t sample;
    sample_index_t index;
  } snap_tap_t;

  // Loop control word (channel register LOOP), live
  typedef struct packed {
    logic [3:0] reserved;
    logic [7:0] lol_limit;
    logic [5:0] cn0_len_m1;
    logic [5:0] eps;
    logic [3:0] rec_every_m1;
    logic       trk_rec;
    logic       fll;
    logic       third;
    logic       closed;
  } loop_word_t;

  // Loop bandwidths (channel register LOOP_BW), live
  typedef struct packed {
    logic [1:0] reserved;
    logic [9:0] dll_bw;
    logic [9:0] fll_bw;
    logic [9:0] pll_bw;
  } loop_bw_t;

  // Channel configuration, structural except where marked live
  typedef struct packed {
    logic                  boc;
    logic                  pilot;
    logic                  decim;
    logic [CodeAddrW-1:0]  prim_base;
    logic [ChipW-1:0]      prim_len_m1;
    logic [CodeAddrW-1:0]  data_base;
    logic [CodeAddrW-1:0]  sec_base;
    logic [SecW-1:0]       sec_len_m1;
    logic [ChipW-1:0]      dump_len_m1;
    logic [ChipW-1:0]      init_chip;
    logic [SecW-1:0]       init_sec;
    logic [CodeFracW-1:0]  init_frac;
    logic [CarrPhaseW-1:0] init_carr;
    block_t                start_block;
    // live fields
    logic [TapsW-1:0]      taps_n;
    logic [4:0]            coh_k;
    logic [4:0]            coh_offset;
    logic                  rec_raw;
    loop_word_t            loop;
    loop_bw_t              loop_bw;
  } cfg_t;

  // Tracking settings that travel with each dump to the discriminator and loop
  typedef struct packed {
    logic             boc;
    logic             pilot;
    logic [ChipW-1:0] dump_len_m1;
    logic [4:0]       coh_k;
    logic [4:0]       coh_offset;
    loop_word_t       loop;
    loop_bw_t         loop_bw;
  } trk_cfg_t;

  // Commanded words; the carrier frequency and the slew act only on a visit
  // that finds their pending bit set
  typedef struct packed {
    logic signed [CarrFreqW-1:0] carr_freq;
    logic                        carr_pending;
    logic signed [CarrRateW-1:0] carr_rate;
    logic [CodeRateW-1:0]        code_rate;
    logic signed [SlewW-1:0]     slew;
    logic                        slew_pending;
  } ctl_t;

  typedef struct packed {
    acc_t q;
    acc_t i;
  } corr_t;

  // Engine-owned channel state, written once per visit
  typedef struct packed {
    logic [CarrPhaseW-1:0]       carr_phase;
    logic signed [CarrFreqW-1:0] carr_freq;
    logic [ChipW-1:0]            code_chip;
    logic [CodeFracW-1:0]        code_frac;
    logic [SecW-1:0]             sec_index;
    logic [EpochW-1:0]           epoch;
    block_t                      next_block;
    logic [TapsW-1:0]            taps_n;
    logic                        epoch_invalid;
    logic                        epoch_sat;
    logic                        epoch_span;
    logic [SkippedW-1:0]         skipped;
    corr_t [NumCorr-1:0]         acc;
  } nco_t;

  // Scheduler to engine: one visit with its context. A short visit of a moved
  // decimated channel starts at the channel's next block.
  typedef struct packed {
    chan_t                  chan;
    logic                   client;
    gen_t                   gen;
    block_t                 block;
    logic                   init;
    logic                   short_group;
    logic                   tick;
    logic [TickOffsetW-1:0] tick_offset;
    cfg_t                   cfg;
    ctl_t                   ctl;
    nco_t                   nco;
  } visit_t;

  typedef enum logic [1:0] {
    VisitCompute = 2'd0,
    VisitNoop    = 2'd1,
    VisitVoid    = 2'd2
  } visit_mode_e;

  localparam int unsigned WindowChips = 40;

  // Engine preparation to compute: state at the first sample and code windows
  typedef struct packed {
    chan_t                       chan;
    logic                        client;
    gen_t                        gen;
    block_t                      block;
    logic                        decim;
    logic                        boc;
    visit_mode_e                 mode;
    logic                        spanned;
    logic [2:0]                  blocks;
    logic                        tick;
    logic [TickOffsetW-1:0]      tick_offset;
    logic [ChipW-1:0]            prim_len_m1;
    logic [SecW-1:0]             sec_len_m1;
    logic [ChipW-1:0]            dump_len_m1;
    logic [TapsW-1:0]            taps_n;
    logic                        rec_raw;
    trk_cfg_t                    trk;
    logic signed [CarrRateW-1:0] carr_rate;
    logic [CodeRateW-1:0]        code_rate;
    logic [CarrPhaseW-1:0]       carr_step;
    logic [CodeFracW-1:0]        code_step;
    logic [ChipW:0]              chips_to_boundary;
    logic [ChipW:0]              chips_to_wrap;
    logic [WindowChips-1:0]      pilot_window;
    logic [WindowChips-1:0]      data_window;
    logic [2:0]                  sec_window;
    nco_t                        nco;
  } prep_t;

  // Engine to discriminator and ports: one closed epoch
  typedef struct packed {
    chan_t                       chan;
    logic                        client;
    gen_t                        gen;
    logic [EpochW-1:0]           epoch;
    logic [TapsW-1:0]            taps_n;
    logic                        invalid;
    logic                        saturated;
    logic                        span;
    logic [SkippedW-1:0]         skipped;
    logic                        rec_raw;
    trk_cfg_t                    trk;
    logic signed [CarrFreqW-1:0] carr_freq;
    logic [CodeRateW-1:0]        code_rate;
    corr_t [NumCorr-1:0]         corr;
  } dump_t;

  // Engine to tick store: state at the tick sample
  typedef struct packed {
    chan_t                       chan;
    logic                        client;
    logic                        invalid;
    logic [ChipW-1:0]            code_chip;
    logic [CodeFracW-1:0]        code_frac;
    logic [SecW-1:0]             sec_index;
    logic [EpochW-1:0]           epoch;
    logic [CarrPhaseW-1:0]       carr_phase;
    logic signed [CarrFreqW-1:0] carr_freq;
  } tick_latch_t;

  // Partition, fixed at lock
  typedef struct packed {
    logic                locked;
    logic [ChanW:0]      chan_split;
    logic [QuarterW-1:0] quota0;
    logic [QuarterW-1:0] quota1;
    logic [CodeAddrW:0]  code_split;
  } part_t;

  // Command port
  typedef enum logic [1:0] {
    SrcHost   = 2'd0,
    SrcLoop   = 2'd1,
    SrcSearch = 2'd2
  } cmd_src_e;

  typedef enum logic [2:0] {
    OpCfgWrite = 3'd0,
    OpCtlWrite = 3'd1,
    OpCfgRead = 3'd2,
    OpCtlRead = 3'd3,
    OpEnable = 3'd4,
    OpDisable = 3'd5,
    OpStateRead = 3'd6
  } cmd_op_e;

  // Channel register words, index = byte offset / 4 within the channel page
  typedef enum logic [5:0] {
    RegMode     = 6'h00,
    RegPrim     = 6'h01,
    RegData     = 6'h02,
    RegSec      = 6'h03,
    RegDump     = 6'h04,
    RegInitCode = 6'h05,
    RegInitFrac = 6'h06,
    RegInitCarr = 6'h07,
    RegStart    = 6'h08,
    RegTrack    = 6'h10,
    RegLoop     = 6'h11,
    RegLoopBw   = 6'h12,
    RegFreqLo   = 6'h20,
    RegFreqHi   = 6'h21,
    RegRate     = 6'h22,
    RegCodeRate = 6'h23,
    RegSlew     = 6'h24,
    RegState    = 6'h30
  } chan_reg_e;

  typedef struct packed {
    cmd_src_e    src;
    cmd_op_e     op;
    logic        client;
    chan_t       chan;
    chan_reg_e   word;
    gen_t        gen;
    logic [31:0] data;
  } cmd_t;

  typedef enum logic [2:0] {
    AdmitAccepted  = 3'd0,
    AdmitOverQuota = 3'd1,
    AdmitOverTotal = 3'd2,
    AdmitBusy      = 3'd3,
    AdmitNotLocked = 3'd4,
    AdmitRefused   = 3'd5,
    AdmitStale     = 3'd6
  } admit_e;

  typedef struct packed {
    cmd_src_e    src;
    admit_e      status;
    logic [31:0] data;
  } rsp_t;

  // Records
  typedef enum logic [3:0] {
    RecNone     = 4'd0,
    RecTick     = 4'd1,
    RecTracking = 4'd2,
    RecRawDump  = 4'd3,
    RecSearch   = 4'd4,
    RecEvent    = 4'd5
  } rec_type_e;

  localparam int unsigned TrkLostBit = 30;

  typedef struct packed {
    logic [RecordW-1:0] data;
    logic               client;
  } record_t;

  // Shared divider, unsigned; a zero divisor or an overflow gives all ones
  localparam int unsigned DivNumW = 48;
  localparam int unsigned DivDenW = 32;
  localparam int unsigned DivQuotW = 32;

  typedef struct packed {
    logic [DivNumW-1:0] num;
    logic [DivDenW-1:0] den;
  } div_req_t;

  // Discriminator to loop engine: one finished coherent interval, with the
  // running carrier frequency and code rate the engine had at its last dump
  localparam int unsigned CohW = AccW + 5;
  localparam int unsigned EnvW = CohW;

  typedef struct packed {
    chan_t                       chan;
    logic                        client;
    gen_t                        gen;
    logic [EpochW-1:0]           epoch;
    logic                        invalid;
    logic                        saturated;
    logic                        first;
    logic                        lost;
    trk_cfg_t                    trk;
    logic signed [CarrFreqW-1:0] carr_freq;
    logic [CodeRateW-1:0]        code_rate;
    logic [TapsW-1:0]            taps_n;
    logic signed [CohW-1:0]      prompt_i;
    logic signed [CohW-1:0]      prompt_q;
    logic signed [CohW-1:0]      data_i;
    logic signed [CohW-1:0]      data_q;
    logic [EnvW-1:0]             peak_env;
    logic [3:0]                  code_case;
    logic signed [15:0]          code_err;
    logic signed [15:0]          phase_err;
    logic                        freq_valid;
    logic signed [15:0]          freq_err;
  } disc_out_t;

  // Search jobs, as the port hands them over with global code and channel
  localparam int unsigned SearchSlots = 8;
  localparam int unsigned SearchSlotW = $clog2(SearchSlots);

  typedef struct packed {
    logic [CodeAddrW-1:0] code_base;
    logic [ChipW-1:0]     code_len_m1;
    logic                 boc;
    logic [CodeRateW-1:0] code_rate;
    logic [15:0]          start_phase;
    logic [10:0]          phases_m1;
    logic [7:0]           step;
    logic [5:0]           bins_m1;
    logic signed [31:0]   center_hz;
    logic [15:0]          spacing_hz;
    logic [2:0]           noncoh_m1;
    logic [15:0]          threshold;
    logic                 fine;
    logic                 reuse;
    logic                 handover;
    chan_t                handover_chan;
  } srch_job_t;

  typedef enum logic [1:0] {
    SrchSubmit = 2'd0,
    SrchCancel = 2'd1
  } srch_op_e;

  typedef struct packed {
    logic                   client;
    srch_op_e               op;
    logic [SearchSlotW-1:0] slot;
    srch_job_t              job;
  } srch_req_t;

  typedef enum logic [1:0] {
    JobAccepted  = 2'd0,
    JobQueueFull = 2'd1,
    JobNoSuchJob = 2'd2
  } job_status_e;

  typedef struct packed {
    job_status_e            status;
    logic [SearchSlotW-1:0] slot;
  } srch_rsp_t;

  // Measurement tick of one client
  typedef struct packed {
    logic          enable;
    sample_index_t start;
    logic [31:0]   period;
  } tick_cfg_t;

  // Tick latch store word, one per channel
  typedef struct packed {
    gen_t                        gen;
    logic                        invalid;
    logic [ChipW-1:0]            code_chip;
    logic [CodeFracW-1:0]        code_frac;
    logic [SecW-1:0]             sec_index;
    logic [EpochW-1:0]           epoch;
    logic [CarrPhaseW-1:0]       carr_phase;
    logic signed [CarrFreqW-1:0] carr_freq;
  } tick_entry_t;

  // One client's tick, complete once every channel of its mask has latched
  typedef struct packed {
    sample_index_t index;
    logic [31:0]   number;
  } tick_batch_t;

endpackage
