// Front-end sample driver and the bench's view of the time base

// A run of front-end cycles that the ingest counts without a break. Index
// base + j is the sample presented in cycle first_cycle + j.
class sx_tb_segment;
  longint first_cycle;
  longint base;
  bit     resolved;
  longint length;
endclass

class sx_tb_fe;
  virtual sx_tb_fe_if vif;
  virtual sx_tb_ctl_if ctl;
  sx_signal sig;

  // Front-end cycles presented since the driver started, and the core cycle
  // count at each of them
  longint cycle;
  longint core_cycle_at[$];
  bit valid_at[$];

  // Runs of cycles with fe_valid_i low, as first cycle and length
  longint low_first[$];
  longint low_length[$];

  sx_tb_segment segments[$];
  bit waiting;
  bit core_reset_seen;
  bit enable;

  // First cycle after a front-end reset and whether its sample was taken
  longint first_cycle_after_fe_reset;
  bit first_sample_offered;
  bit first_sample_taken;
  bit prev_rst_n;
  bit prev_accept;
  bit reset_since_segment;

  function new(virtual sx_tb_fe_if vif, virtual sx_tb_ctl_if ctl, sx_signal sig);
    this.vif = vif;
    this.ctl = ctl;
    this.sig = sig;
    waiting = 1'b1;
    core_reset_seen = 1'b1;
    enable = 1'b1;
    first_cycle_after_fe_reset = -1;
    prev_rst_n = 1'b1;
  endfunction

  function void drop_valid(longint first, longint length);
    low_first.push_back(first);
    low_length.push_back(length);
  endfunction

  function bit valid_in(longint at);
    if (!enable) return 1'b0;
    foreach (low_first[k]) if (at >= low_first[k] && at < low_first[k] + low_length[k]) return 1'b0;
    return 1'b1;
  endfunction

  function void drive(longint at);
    raw_sample_t sample = sig.sample(at);
    vif.valid <= valid_in(at);
    vif.i <= sample.i;
    vif.q <= sample.q;
  endfunction

  // Called by the reset tasks so the next segment gets the right base
  function void note_core_reset();
    core_reset_seen = 1'b1;
  endfunction

  task run();
    cycle = 0;
    drive(0);
    forever begin
      @(posedge vif.clk);
      step();
      cycle++;
      drive(cycle);
    end
  endtask

  // One front-end edge, with the values presented before it
  function void step();
    bit valid = vif.valid;
    bit accept = vif.accept === 1'b1;
    core_cycle_at.push_back(ctl.core_cycles);
    valid_at.push_back(valid);

    if (accept != prev_accept) begin
      sx_tb_log::info(
          $sformatf(
          "fe_accept_o %0d in front-end cycle %0d (fe_rst_ni %0d)", accept, cycle, vif.rst_n));
    end
    prev_accept = accept;
    if (!vif.rst_n) reset_since_segment = 1'b1;

    // From a random initial state a flop whose reset was already low at time
    // zero sees no reset edge and keeps its random value until the first
    // clock edge, so the first edge is not held to the rule.
    if (!vif.rst_n && cycle > 0) begin
      sx_tb_log::check("accept low in reset", !accept, $sformatf(
                       "fe_accept_o high in front-end cycle %0d during fe_rst_ni", cycle));
    end
    if (!vif.rst_n) accept = 1'b0;

    if (vif.rst_n && !prev_rst_n) first_cycle_after_fe_reset = cycle;
    prev_rst_n = vif.rst_n;

    if (cycle == first_cycle_after_fe_reset) begin
      first_sample_offered = valid;
      first_sample_taken   = valid && accept;
    end

    if (!accept) begin
      if (!waiting && segments.size() > 0) begin
        segments[$].length = cycle - segments[$].first_cycle;
        sx_tb_log::check("accept only falls in reset", reset_since_segment || core_reset_seen,
                         $sformatf("fe_accept_o fell in front-end cycle %0d with no reset", cycle));
      end
      waiting = 1'b1;
      return;
    end

    // The first valid sample after a reset starts a segment
    if (waiting && valid) begin
      sx_tb_segment segment = new();
      segment.first_cycle = cycle;
      segment.base = 0;
      segment.resolved = core_reset_seen;
      segment.length = -1;
      segments.push_back(segment);
      core_reset_seen = 1'b0;
      reset_since_segment = 1'b0;
      waiting = 1'b0;
    end
  endfunction

  // Sample index the ingest gives the sample presented in a cycle, or -1
  function longint index_of(longint at);
    for (int k = segments.size() - 1; k >= 0; k--) begin
      sx_tb_segment segment = segments[k];
      if (at >= segment.first_cycle &&
          (segment.length < 0 || at < segment.first_cycle + segment.length)) begin
        return segment.resolved ? segment.base + (at - segment.first_cycle) : -1;
      end
    end
    return -1;
  endfunction

  // Cycle that presented a sample index of the last segment holding it, or -1
  function longint cycle_of(longint index);
    for (int k = segments.size() - 1; k >= 0; k--) begin
      sx_tb_segment segment = segments[k];
      longint offset = index - segment.base;
      if (!segment.resolved || offset < 0) continue;
      if (segment.length >= 0 && offset >= segment.length) continue;
      if (segment.first_cycle + offset > cycle) continue;
      return segment.first_cycle + offset;
    end
    return -1;
  endfunction

  // Sample index of the cycle being presented now (of the open segment)
  function longint index_now();
    if (waiting || segments.size() == 0 || !segments[$].resolved) return -1;
    return segments[$].base + (cycle - segments[$].first_cycle);
  endfunction

  task wait_index(longint index);
    while (index_now() < index) @(posedge vif.clk);
  endtask

  // Waits until the sample counter sits at an offset inside a block
  task wait_block_offset(int offset);
    longint now = index_now();
    while (now < 0 || now % BlockSamples != offset) begin
      @(posedge vif.clk);
      now = index_now();
    end
  endtask

  function longint block_now();
    longint now = index_now();
    return now < 0 ? -1 : now / BlockSamples;
  endfunction
endclass
