// One channel as the bench programs it, with its page writes and results

class sx_tb_chan;
  int client;
  int rel;
  int abs;
  string name;

  // Page values before the enable, in write order
  bit [7:0] setup_offset[$];
  bit [31:0] setup_data[$];

  // Page writes after the enable and the first round block that sees each
  bit [7:0] live_offset[$];
  bit [31:0] live_data[$];
  longint live_block[$];

  // Mirror used during the run to predict page responses
  sx_ref_channel mirror;

  bit enabled;
  gen_t gen;
  int phase;
  bit decim;
  longint start_block;
  longint enable_block;

  // Phase at the enable, phase moves by the rebalancer with the first round
  // block of the new phase and the round block of the short visit, and the
  // block in which a disable was accepted
  int enable_phase;
  longint move_block[$];
  int move_phase[$];
  longint short_block[$];
  longint disable_block = -1;

  // Sample index as the enable write starts and once its status is read,
  // and sample index and core cycle as the disable write starts
  longint enable_index = -1;
  longint enable_done_index = -1;
  longint disable_index = -1;
  longint disable_cycle = -1;

  // Prediction: dumps, the round block that closed each, the last raw
  // sample index of each epoch (-1 when not derived) and whether it must
  // have arrived by the end of the run
  sx_ref_dump expected[$];
  longint expected_block[$];
  longint expected_last[$];
  int must_count;
  int short_visits;
  int boundary_first;
  int boundary_last;

  // Prediction of the tick latch by tick number: the visit whose samples
  // hold the tick and the round block of that visit
  sx_ref_result tick_result[longint];
  longint tick_block[longint];

  sx_tb_record observed[$];
  sx_tb_record observed_second[$];

  // Model position of each observed dump, and dumps a ring dropped
  int matched[$];
  int skipped;

  function new(int client, int rel, int abs, int code_words);
    this.client = client;
    this.rel = rel;
    this.abs = abs;
    name = $sformatf("client %0d channel %0d", client, rel);
    mirror = new(abs, 1'(client));
    mirror.code_words_owned = code_words;
  endfunction

  function int phase_at(longint block);
    int p = enable_phase;
    foreach (move_block[k]) if (move_block[k] <= block) p = move_phase[k];
    return p;
  endfunction

  function bit short_at(longint block);
    foreach (short_block[k]) if (short_block[k] == block) return 1'b1;
    return 1'b0;
  endfunction

  function void clear_prediction();
    expected.delete();
    expected_block.delete();
    expected_last.delete();
    must_count = 0;
    short_visits = 0;
    boundary_first = 0;
    boundary_last = 0;
    tick_result.delete();
    tick_block.delete();
  endfunction
endclass

// Description of a channel and the satellite it follows
class sx_tb_chan_spec;
  bit boc;
  bit pilot;
  bit decim;
  int code_len = 1023;
  int sec_len = 1;
  int dump_len = 1023;
  int taps_n = 2;
  int coh_k = 1;
  bit with_data_code;
  real doppler;
  real doppler_rate;
  real code_phase;
  real cn0 = 48.0;
  bit add_satellite = 1'b1;

  // A decimated channel whose start block opens a group of its phase, so
  // the first visit neither waits nor spans
  bit align_group;

  // Direct NCO values, used instead of the satellite when set
  bit direct;
  longint code_rate;
  longint init_chip;
  longint init_frac;
  longint carr_freq;
  longint carr_rate;
endclass
