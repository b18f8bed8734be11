// Register map, ring settings and interrupt causes of the client ports
package sx_port_pkg;

  import sx_pkg::*;

  // Address map of one client port
  localparam int unsigned PageW = 8;
  localparam int unsigned ClientRegW = 12;
  localparam logic [LiteAddrW-1:0] ChanRegionBase = 20'h10000;
  localparam logic [LiteAddrW-1:0] CodeRegionBase = 20'h20000;
  localparam logic [LiteDataW-1:0] IdValue = 32'h5358_4731;

  // Client registers, byte offset in the first 4 KiB
  typedef enum logic [ClientRegW-1:0] {
    RegId            = 12'h000,
    RegClient        = 12'h004,
    RegPartChan      = 12'h010,
    RegPartQuota0    = 12'h014,
    RegPartQuota1    = 12'h018,
    RegPartCode      = 12'h01C,
    RegPartSearchW   = 12'h020,
    RegPartBusW      = 12'h024,
    RegLock          = 12'h02C,
    RegAllocChan     = 12'h030,
    RegAllocQuota    = 12'h034,
    RegAllocCode     = 12'h038,
    RegChEnable      = 12'h040,
    RegChDisable     = 12'h044,
    RegAdmitStatus   = 12'h048,
    RegCost          = 12'h04C,
    RegEnabled0      = 12'h050,
    RegEnabled1      = 12'h054,
    RegEnabled2      = 12'h058,
    RegEnabled3      = 12'h05C,
    RegRingBase      = 12'h060,
    RegRingSize      = 12'h064,
    RegRingRdptr     = 12'h068,
    RegRingWrptr     = 12'h06C,
    RegRingCtrl      = 12'h070,
    RegRingDrops     = 12'h074,
    RegLostIntervals = 12'h078,
    RegIrqStatus     = 12'h080,
    RegIrqEnable     = 12'h084,
    RegIrqThreshold  = 12'h088,
    RegTimeLo        = 12'h090,
    RegTimeHi        = 12'h094,
    RegBlock         = 12'h098,
    RegPartMem0Base  = 12'h0A0,
    RegPartMem0Limit = 12'h0A4,
    RegPartMem1Base  = 12'h0A8,
    RegPartMem1Limit = 12'h0AC,
    RegAllocMemBase  = 12'h0B0,
    RegAllocMemLimit = 12'h0B4,
    RegTickStartLo   = 12'h0C0,
    RegTickStartHi   = 12'h0C4,
    RegTickPeriod    = 12'h0C8,
    RegTickCtrl      = 12'h0CC,
    RegJobCode       = 12'h100,
    RegJobCodeRate   = 12'h104,
    RegJobPhase      = 12'h108,
    RegJobGrid       = 12'h10C,
    RegJobFreq       = 12'h110,
    RegJobSpacing    = 12'h114,
    RegJobThreshold  = 12'h118,
    RegJobFlags      = 12'h11C,
    RegJobSubmit     = 12'h120,
    RegJobCancel     = 12'h124,
    RegSearchStatus  = 12'h128
  } client_reg_e;

  // Channel page fields and the bits that must be zero in each word
  localparam int unsigned LengthLsb = 16;
  localparam int unsigned TrackKLsb = 3;
  localparam int unsigned TrackKW = 5;
  localparam int unsigned MinTaps = 2;
  localparam int unsigned MaxTaps = 4;
  localparam int unsigned MinCoherent = 1;
  localparam int unsigned MaxCoherent = 20;
  localparam logic [LiteDataW-1:0] ModeReserved = 32'hFFFF_FFF8;
  localparam logic [LiteDataW-1:0] PrimReserved = 32'hC000_8000;
  localparam logic [LiteDataW-1:0] DataReserved = 32'hFFFF_8000;
  localparam logic [LiteDataW-1:0] SecReserved = 32'hF000_8000;
  localparam logic [LiteDataW-1:0] DumpReserved = 32'hFFFF_C000;
  localparam logic [LiteDataW-1:0] InitCodeReserved = 32'hF000_C000;
  localparam logic [LiteDataW-1:0] TrackReserved = 32'hFFFF_C000;
  localparam logic [LiteDataW-1:0] FreqHiReserved = 32'hFFFF_0000;
  localparam logic [LiteDataW-1:0] CodeRateReserved = 32'hF800_0000;
  localparam logic [LiteDataW-1:0] LoopReserved = 32'hF000_0000;
  localparam logic [LiteDataW-1:0] LoopBwReserved = 32'hC000_0000;

  // Search job staging fields
  localparam int unsigned JobCodeLenLsb = 16;
  localparam int unsigned JobCodeBocBit = 31;
  localparam int unsigned JobGridPhasesLsb = 0;
  localparam int unsigned JobGridStepLsb = 11;
  localparam int unsigned JobGridBinsLsb = 19;
  localparam int unsigned JobGridSumsLsb = 25;
  localparam int unsigned JobFlagFineBit = 0;
  localparam int unsigned JobFlagReuseBit = 1;
  localparam int unsigned JobFlagHandoverBit = 2;
  localparam int unsigned JobFlagChanLsb = 4;
  localparam int unsigned MaxBinsM1 = 40;
  localparam logic [LiteDataW-1:0] JobCodeReserved = 32'h4000_8000;
  localparam logic [LiteDataW-1:0] JobCodeRateReserved = 32'hF800_0000;
  localparam logic [LiteDataW-1:0] JobPhaseReserved = 32'hFFFF_0000;
  localparam logic [LiteDataW-1:0] JobGridReserved = 32'hF000_0000;
  localparam logic [LiteDataW-1:0] JobSpacingReserved = 32'hFFFF_0000;
  localparam logic [LiteDataW-1:0] JobThresholdReserved = 32'hFFFF_0000;
  localparam logic [LiteDataW-1:0] JobFlagsReserved = 32'hFFFF_F808;
  localparam logic [LiteDataW-1:0] JobCancelReserved = 32'hFFFF_FFF8;

  // SEARCH_STATUS outcome of the last submit or cancel
  typedef enum logic [1:0] {
    SearchAccepted  = 2'd0,
    SearchQueueFull = 2'd1,
    SearchNoSuchJob = 2'd2,
    SearchRefused   = 2'd3
  } search_outcome_e;

  localparam int unsigned StatusSlotLsb = 4;
  localparam int unsigned StatusQueuedLsb = 8;

  // Measurement tick; the start and the period are whole groups of four samples
  localparam logic [LiteDataW-1:0] MinTickPeriod = 32'd40920;
  localparam int unsigned TickAlignW = 2;
  localparam int unsigned TickStartHiW = SampleCountW - LiteDataW;

  // Partition reset values
  localparam logic [ChanW:0] ChanSplitReset = 8'd64;
  localparam logic [QuarterW-1:0] QuotaReset = 9'd188;
  localparam logic [CodeAddrW:0] CodeSplitReset = 16'd16384;
  localparam int unsigned WeightW = 8;
  localparam logic [WeightW-1:0] WeightReset = 8'd1;
  localparam int unsigned WeightsW = NumClients * WeightW;
  localparam int unsigned PartDataW = LiteDataW;

  // Rings
  localparam int unsigned RingPtrW = 32;
  localparam int unsigned RingSizeW = 5;
  localparam int unsigned MaxRingSize = 20;
  localparam int unsigned RecordBytesLog2 = 6;
  localparam int unsigned RingBaseW = AxiAddrW - RecordBytesLog2;
  localparam int unsigned RingEndW = RingBaseW + 1;
  localparam int unsigned ThresholdW = 16;
  localparam int unsigned MaxOutstanding = 40;
  localparam int unsigned CreditW = $clog2(MaxOutstanding + 1);
  localparam int unsigned BeatW = $clog2(RecordBeats);
  localparam int unsigned RecordSlots = 16;
  localparam int unsigned EventEntries = 8;
  localparam logic [ThresholdW-1:0] ThresholdReset = 16'd1;

  // RING_CTRL bits
  localparam int unsigned RingEnableBit = 0;
  localparam int unsigned RingHaltedBit = 1;
  localparam int unsigned RingIdleBit = 2;

  // Raw dump and event record fields
  localparam int unsigned RecTypeLsb = 0;
  localparam int unsigned RecGapBit = 4;
  localparam int unsigned RawInvalidBit = 5;
  localparam int unsigned RawSaturatedBit = 6;
  localparam int unsigned RawSpanBit = 7;
  localparam int unsigned RawPartBit = 8;
  localparam int unsigned RawTapsLsb = 9;
  localparam int unsigned RawChanLsb = 12;
  localparam int unsigned RawGenLsb = 19;
  localparam int unsigned RawPilotBit = 23;
  localparam int unsigned RawEpochLsb = 32;
  localparam int unsigned RawSkippedLsb = 64;
  localparam int unsigned RawSkippedW = 16;
  localparam int unsigned RawHeaderW = 80;
  localparam int unsigned RawSlotLsb = RawHeaderW;
  localparam int unsigned RawSlots = 9;
  localparam int unsigned CorrW = $bits(corr_t);
  localparam int unsigned EventKindLsb = 8;
  localparam int unsigned EventCountLsb = 32;
  localparam int unsigned EventIndexLsb = 64;
  localparam logic [3:0] EventLossOfLock = 4'd5;
  localparam int unsigned EventChanLsb = 12;
  localparam int unsigned EventGenLsb = 19;
  localparam int unsigned SearchDetectedBit = 5;
  localparam int unsigned SearchCancelledBit = 6;
  localparam int unsigned SearchInvalidBit = 7;

  // Tick record fields
  localparam int unsigned TickInvalidBit = 5;
  localparam int unsigned TickChanLsb = 12;
  localparam int unsigned TickGenLsb = 19;
  localparam int unsigned TickNumberLsb = 32;
  localparam int unsigned TickIndexLsb = 64;
  localparam int unsigned TickChipLsb = 128;
  localparam int unsigned TickFracLsb = 160;
  localparam int unsigned TickSecLsb = 192;
  localparam int unsigned TickEpochLsb = 224;
  localparam int unsigned TickCarrPhaseLsb = 256;
  localparam int unsigned TickCarrFreqLsb = 288;
  localparam int unsigned TickReserve = 15;

  // Interrupt causes, bit positions of IRQ_STATUS and IRQ_ENABLE
  typedef enum logic [3:0] {
    IrqRecord          = 4'd0,
    IrqHalt            = 4'd1,
    IrqDrop            = 4'd2,
    IrqGap             = 4'd3,
    IrqRestart         = 4'd4,
    IrqAdmit           = 4'd5,
    IrqSearchDone      = 4'd6,
    IrqSearchCancelled = 4'd7,
    IrqLossOfLock      = 4'd8,
    IrqTick            = 4'd9,
    IrqLost            = 4'd10
  } irq_cause_e;

  localparam int unsigned IrqW = 11;
  localparam int unsigned LostCountW = 32;

  // Partition, weights and memory windows, written by client 0 until the lock.
  // A window holds 64-byte units from base up to, not including, limit.
  typedef struct packed {
    part_t                                part;
    logic [NumClients-1:0][WeightW-1:0]   search_weight;
    logic [NumClients-1:0][WeightW-1:0]   bus_weight;
    logic [NumClients-1:0][RingBaseW-1:0] mem_base;
    logic [NumClients-1:0][RingBaseW-1:0] mem_limit;
  } part_cfg_t;

  // Software side of one ring
  typedef struct packed {
    logic [RingBaseW-1:0]  base;
    logic [RingSizeW-1:0]  size;
    logic [RingPtrW-1:0]   rdptr;
    logic                  enable;
    logic [ThresholdW-1:0] threshold;
  } ring_cfg_t;

  // One access of an AXI4-Lite port, from arrival to response
  typedef enum logic [3:0] {
    LiteIdle,
    LiteDecode,
    LiteExecute,
    LiteCmd,
    LiteCmdWait,
    LiteCode,
    LiteCodeWait,
    LiteSearch,
    LiteSearchWait,
    LiteRespond
  } lite_state_e;

  typedef enum logic [1:0] {
    RespOkay   = 2'b00,
    RespExOkay = 2'b01,
    RespSlvErr = 2'b10,
    RespDecErr = 2'b11
  } axi_resp_e;

endpackage
