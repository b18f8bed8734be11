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

  // Job price in core cycles, stage by stage as the datapath spends them. A
  // grid or refinement pass is the sums of 10,230 samples, the delay-line
  // fill of 63 steps and 100 cycles of set-up. The job itself takes 200 for
  // the issue, grid drain, threshold and result, the refinement 250 beyond its
  // passes for the drain and quadratic, and fine frequency its 8 ms pass, the
  // set-up and the FFT stage. A capture is 81,840 tap samples at 56 cycles.
  localparam int unsigned MsCycles = 10230;
  localparam int unsigned FillTaps = 63;
  localparam int unsigned PassSetup = 100;
  localparam int unsigned JobPrice = 200;
  localparam int unsigned RefineSetup = 250;
  localparam int unsigned FinePrice = 8 * MsCycles + PassSetup + 1200;
  localparam int unsigned CapturePrice = SnapSamples * 56;
  localparam int unsigned MaxPassCost = 8 * MsCycles + FillTaps * 255 + PassSetup;
  localparam int unsigned MaxJobCost = JobPrice + CapturePrice + (41 * 32 + 3) * MaxPassCost +
      RefineSetup + FinePrice;
  localparam int unsigned CostW = 27;
  localparam int unsigned PassCostW = 17;
  localparam int unsigned DeficitW = 36;

  typedef logic [CostW-1:0] cost_t;
  typedef logic [PassCostW-1:0] pass_cost_t;
  typedef logic signed [DeficitW-1:0] deficit_t;

  // Stages that the datapath reports as they start, for the refund
  typedef enum logic [1:0] {
    StageGrid   = 2'd0,
    StageRefine = 2'd1,
    StageFine   = 2'd2
  } stage_e;

  // Slot states of the job queues
  typedef enum logic [1:0] {
    SlotFree    = 2'd0,
    SlotQueued  = 2'd1,
    SlotRunning = 2'd2,
    SlotDropped = 2'd3
  } slot_state_e;

  // Hand-over command steps: read the channel state for its generation, save
  // the seven words, write them, enable
  localparam int unsigned HandoverWords = 8;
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
