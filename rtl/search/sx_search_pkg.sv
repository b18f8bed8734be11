// Types shared by the search control and the search datapath
package sx_search_pkg;
  import sx_pkg::*;

  localparam int unsigned SnapSamples = 81840;
  localparam int unsigned SubBlocks = 64;
  localparam int unsigned SubW = 24;  // sub-block correlation I/Q width, signed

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
endpackage
