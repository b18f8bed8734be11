// Register map of one client port

localparam int CorePeriodPs = 1746;
localparam int FePeriodPs = 14 * CorePeriodPs;
localparam int SamplesPerMs = 40920;

// Client registers
localparam bit [19:0] AddrId = 20'h00000;
localparam bit [19:0] AddrClient = 20'h00004;
localparam bit [19:0] AddrPartChan = 20'h00010;
localparam bit [19:0] AddrPartQuota0 = 20'h00014;
localparam bit [19:0] AddrPartQuota1 = 20'h00018;
localparam bit [19:0] AddrPartCode = 20'h0001C;
localparam bit [19:0] AddrPartSearchW = 20'h00020;
localparam bit [19:0] AddrPartBusW = 20'h00024;
localparam bit [19:0] AddrLock = 20'h0002C;
localparam bit [19:0] AddrAllocChan = 20'h00030;
localparam bit [19:0] AddrAllocQuota = 20'h00034;
localparam bit [19:0] AddrAllocCode = 20'h00038;
localparam bit [19:0] AddrChEnable = 20'h00040;
localparam bit [19:0] AddrChDisable = 20'h00044;
localparam bit [19:0] AddrAdmitStatus = 20'h00048;
localparam bit [19:0] AddrCost = 20'h0004C;
localparam bit [19:0] AddrEnabled0 = 20'h00050;
localparam bit [19:0] AddrRingBase = 20'h00060;
localparam bit [19:0] AddrRingSize = 20'h00064;
localparam bit [19:0] AddrRingRdptr = 20'h00068;
localparam bit [19:0] AddrRingWrptr = 20'h0006C;
localparam bit [19:0] AddrRingCtrl = 20'h00070;
localparam bit [19:0] AddrRingDrops = 20'h00074;
localparam bit [19:0] AddrIrqStatus = 20'h00080;
localparam bit [19:0] AddrIrqEnable = 20'h00084;
localparam bit [19:0] AddrIrqThreshold = 20'h00088;
localparam bit [19:0] AddrTimeLo = 20'h00090;
localparam bit [19:0] AddrTimeHi = 20'h00094;
localparam bit [19:0] AddrBlock = 20'h00098;
localparam bit [19:0] AddrPartMem0Base = 20'h000A0;
localparam bit [19:0] AddrPartMem0Limit = 20'h000A4;
localparam bit [19:0] AddrPartMem1Base = 20'h000A8;
localparam bit [19:0] AddrPartMem1Limit = 20'h000AC;
localparam bit [19:0] AddrAllocMemBase = 20'h000B0;
localparam bit [19:0] AddrAllocMemLimit = 20'h000B4;

// System-memory windows and ring bases the bench gives each client
localparam bit [31:0] WindowBase[2] = '{32'h1000_0000, 32'h2000_0000};
localparam bit [31:0] WindowLimit[2] = '{32'h1100_0000, 32'h2100_0000};

// Channel pages and code memory
localparam bit [19:0] AddrChanPages = 20'h10000;
localparam int ChanPageBytes = 'h100;
localparam bit [19:0] AddrCodeMem = 20'h20000;

localparam bit [7:0] PageMode = 8'h00;
localparam bit [7:0] PagePrim = 8'h04;
localparam bit [7:0] PageData = 8'h08;
localparam bit [7:0] PageSec = 8'h0C;
localparam bit [7:0] PageDump = 8'h10;
localparam bit [7:0] PageInitCode = 8'h14;
localparam bit [7:0] PageInitFrac = 8'h18;
localparam bit [7:0] PageInitCarr = 8'h1C;
localparam bit [7:0] PageStart = 8'h20;
localparam bit [7:0] PageTrack = 8'h40;
localparam bit [7:0] PageLoop = 8'h44;
localparam bit [7:0] PageLoopBw = 8'h48;
localparam bit [7:0] PageFreqLo = 8'h80;
localparam bit [7:0] PageFreqHi = 8'h84;
localparam bit [7:0] PageRate = 8'h88;
localparam bit [7:0] PageCodeRate = 8'h8C;
localparam bit [7:0] PageSlew = 8'h90;
localparam bit [7:0] PageState = 8'hC0;

localparam bit [31:0] IdValue = 32'h53584731;

// Bus responses, and the bench's code for an access cut by a reset
localparam int RespOkay = 0;
localparam int RespSlverr = 2;
localparam int RespAborted = -1;

// Interrupt causes
localparam int IrqRecords = 0;
localparam int IrqHalted = 1;
localparam int IrqDrops = 2;
localparam int IrqGap = 3;
localparam int IrqRestart = 4;
localparam int IrqRefused = 5;

function automatic bit [19:0] page_addr(int chan, bit [7:0] offset);
  return AddrChanPages + 20'(chan * ChanPageBytes) + 20'(offset);
endfunction

// Channel register word of sx_pkg for a page offset, used to mirror writes into the model
function automatic chan_reg_e page_word(bit [7:0] offset);
  return chan_reg_e'(offset[7:2]);
endfunction
