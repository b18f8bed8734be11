// Types shared by the discriminator's intake and update stages
package sx_disc_pkg;

  import sx_pkg::*;

  localparam int unsigned CohEntries = 2 * NumChannels;
  localparam int unsigned CohAddrW = $clog2(CohEntries);
  localparam int unsigned CordInW = 33;
  localparam int unsigned CordMagW = CordInW + 1;
  localparam int unsigned UW = CohW + 1;
  localparam int unsigned MantW = 16;
  localparam int unsigned EpochLoW = 16;
  localparam int unsigned Prompt = NumTaps / 2;

  typedef struct packed {
    logic signed [CohW-1:0] q;
    logic signed [CohW-1:0] i;
  } coh_t;

  // One coherent interval in the sum RAM
  typedef struct packed {
    coh_t [NumCorr-1:0]          coh;
    gen_t                        gen;
    logic [EpochW-1:0]           start_epoch;
    logic [TapsW-1:0]            taps_n;
    logic                        invalid;
    logic                        follows;
    logic                        saturated;
    logic                        client;
    trk_cfg_t                    trk;
    logic signed [CarrFreqW-1:0] carr_freq;
    logic [CodeRateW-1:0]        code_rate;
  } coh_entry_t;

  // Finished interval waiting for the update stage. The turn counts the
  // channel's queued intervals, and its low bit is the entry's bank. A stale
  // interval would alias the current one only with 2^TurnW newer intervals of
  // its channel queued behind it, so the turn is as wide as the queue is deep.
  localparam int unsigned DoneQueueDepth = NumChannels;
  localparam int unsigned TurnW = $clog2(DoneQueueDepth);

  typedef struct packed {
    chan_t            chan;
    logic [TurnW-1:0] turn;
    logic             lost;
  } finished_t;

  // Normalized prompt of the last processed interval
  typedef struct packed {
    logic                    valid;
    gen_t                    gen;
    logic [EpochLoW-1:0]     epoch_lo;
    logic signed [MantW-1:0] i;
    logic signed [MantW-1:0] q;
  } prev_t;

  // Interval length; a coh_k of zero counts as one
  function automatic logic [5:0] interval_len(logic [4:0] coh_k);
    return coh_k == '0 ? 6'd1 : {1'b0, coh_k};
  endfunction

endpackage
