// Types shared by the search control and the search datapath
package sx_search_pkg;
  import sx_pkg::*;

  localparam int unsigned SnapSamples = 81840;
  localparam int unsigned SubBlocks = 64;
  localparam int unsigned SubW = 24;  // sub-block correlation I/Q width, signed

  // Fine-frequency FFT
  localparam int unsigned FftPoints = 128;
  localparam int unsigned FftAddrW = 7;
  localparam int unsigned FftWordW = 2 * SubW;  // RAM word, imaginary part above real
  localparam int unsigned FftDataW = 18;
  localparam int unsigned FftTwiddleW = 16;
  localparam int unsigned FftPowerW = 2 * FftDataW + 1;

  typedef struct packed {
    logic signed [FftDataW-1:0] re;
    logic signed [FftDataW-1:0] im;
  } fft_point_t;

  // Result of one job from sx_search_core
  typedef struct packed {
    logic               cancelled;
    logic               invalid_snap;  // a cut during capture
    logic               detected;      // 16 * peak >= threshold * (grid_sum / cells)
    logic [31:0]        peak;          // largest non-coherent sum of squares
    logic [47:0]        grid_sum;      // sum over every searched cell
    logic [10:0]        peak_phase;    // phase index i (phase = start + i * step)
    // Bin index b, Doppler = centre + (b - bins_m1/2) * spacing (lower middle for odd bins_m1)
    logic [5:0]         peak_bin;
    // Refined, 2^-8 decimated samples from the snapshot's first sample, clamped to the window
    logic signed [31:0] code_phase;
    logic signed [31:0] doppler;       // refined, 2^-8 Hz, clamped to the window
    sample_index_t      snap_start;    // raw sample index of the snapshot's first sample
    logic [7:0]         capture;       // capture number of the snapshot searched
  } core_result_t;

  // Job cost in grid steps of one bin, one 64-phase block and one millisecond
  // (10,230 cycles). A capture costs 448 steps and refinement with the fine
  // stage 32. Every pass also fills the replica delay line, 63 * step + 100
  // cycles, charged in 1/64 steps through the scale 205 / 2^15, which is 64 /
  // 10,230 to five digits. A maximal job at step 255 costs 13,074 steps and is
  // also the quantum unit.
  localparam int unsigned CostW = 14;
  localparam int unsigned CaptureCost = 448;
  localparam int unsigned FinishCost = 32;
  localparam int unsigned FinishPasses = 4;
  localparam int unsigned FillSetup = 100;
  localparam int unsigned FillScale = 205;
  localparam int unsigned FillShift = 15;
  localparam int unsigned FillFraction = 64;
  localparam int unsigned MaxPerPass =
      ((63 * 255 + FillSetup) * FillScale + (1 << FillShift) - 1) >> FillShift;
  localparam int unsigned MaxFillCost =
      ((41 * 32 + FinishPasses) * MaxPerPass + FillFraction - 1) / FillFraction;
  localparam int unsigned MaxJobCost = 41 * 32 * 8 + CaptureCost + FinishCost + MaxFillCost;
  localparam int unsigned DeficitW = 24;

  typedef logic [CostW-1:0] cost_t;
  typedef logic signed [DeficitW-1:0] deficit_t;

  // Slot states of the job queues
  typedef enum logic [1:0] {
    SlotFree    = 2'd0,
    SlotQueued  = 2'd1,
    SlotRunning = 2'd2,
    SlotDropped = 2'd3
  } slot_state_e;

  // Hand-over command steps: read the channel state for its generation, save
  // the seven words, write them, enable
  localparam int unsigned HandoverWords = 7;
  localparam int unsigned StepW = 5;
  localparam logic [StepW-1:0] StepRead = StepW'(1);
  localparam logic [StepW-1:0] StepWrite = StepW'(1 + HandoverWords);
  localparam logic [StepW-1:0] StepEnable = StepW'(1 + 2 * HandoverWords);
  localparam logic [StepW-1:0] StepNone = '1;

  // Projected channel state written by a hand-over
  typedef struct packed {
    block_t                      start_block;
    logic [ChipW-1:0]            init_chip;
    logic [CodeFracW-1:0]        init_frac;
    logic signed [CarrFreqW-1:0] carr_freq;
    logic [CodeRateW-1:0]        code_rate;
  } handover_t;

  // Everything a search result record carries
  typedef struct packed {
    logic                   detected;
    logic                   cancelled;
    logic                   invalid_snap;
    logic [SearchSlotW-1:0] slot;
    logic                   client;
    logic                   handover;
    logic                   attempted;
    logic                   fine_valid;
    logic                   captured;
    chan_t                  chan;
    admit_e                 outcome;
    logic [StepW-1:0]       refused_step;
    core_result_t           core;
    logic signed [31:0]     fine_hz;
    handover_t              projected;
  } search_rec_t;
endpackage
