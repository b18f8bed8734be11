// Helper classes of the correlator engine testbench
package tb_corr_pkg;
  import sx_pkg::*;
  import sx_ref_pkg::*;

  // Ring as the engine sees it: tags, void flags and the block being filled
  class tb_ring extends sx_ref_samples;
    bit [BlockTagW-1:0] tag[RingBlocks];
    bit void_slot[RingBlocks];
    longint slot_block[RingBlocks];
    longint fill;

    function new();
      foreach (tag[k]) begin
        tag[k] = '1;
        void_slot[k] = 1'b1;
        slot_block[k] = -1;
      end
      fill = 0;
    endfunction

    // A tag that matches a different block would make the model read other samples
    function bit aliased(longint block);
      int slot;
      bit [BlockW-1:0] number;
      number = BlockW'(block);
      slot   = int'(block % RingBlocks);
      return tag[slot] == number[11:4] && slot_block[slot] != block;
    endfunction

    // Visits only ever name blocks at least two behind the block being filled
    virtual function bit readable(longint block);
      int slot;
      bit [BlockW-1:0] number;
      if (block < 0) return 1'b0;
      number = BlockW'(block);
      slot   = int'(block % RingBlocks);
      return tag[slot] == number[11:4] && !void_slot[slot] && block <= fill - 2;
    endfunction
  endclass

  // One visit from request to writeback
  class tb_visit;
    sx_ref_channel ch;
    visit_t v;
    sx_ref_result expected;
    longint first_block;
    longint last_block;
    longint drive_cycle;

    function new(sx_ref_channel channel, longint block, bit tick, int tick_offset,
                 bit short_group = 1'b0);
      ch = channel;
      v = channel.make_visit(block, tick, tick_offset, short_group);
      last_block = block;
      first_block = channel.cfg.decim ? block - 3 : block;
    endfunction
  endclass

  // Expected outputs of one channel, in order
  class tb_expect;
    nco_t nco[$];
    dump_t dump[$];
    tick_latch_t tick[$];
  endclass

  function automatic string nco_fields(nco_t n);
    string s;
    s = $sformatf(
        "phase %h freq %h chip %0d frac %h sec %0d epoch %0d next %0d N %0d inv %0d sat %0d span %0d skip %0d",
        n.carr_phase,
        n.carr_freq,
        n.code_chip,
        n.code_frac,
        n.sec_index,
        n.epoch,
        n.next_block,
        n.taps_n,
        n.epoch_invalid,
        n.epoch_sat,
        n.epoch_span,
        n.skipped
    );
    for (int j = 0; j < NumCorr; j++)
    s = {s, $sformatf(" [%0d] %0d,%0d", j, int'($signed(n.acc[j].i)), int'($signed(n.acc[j].q)))};
    return s;
  endfunction

  function automatic string dump_fields(dump_t d);
    sx_ref_dump wrapped;
    wrapped = new(d);
    return wrapped.sprint();
  endfunction

  function automatic string tick_fields(tick_latch_t t);
    return $sformatf(
        "chan %0d client %0d inv %0d chip %0d frac %h sec %0d epoch %0d phase %h freq %h",
        t.chan,
        t.client,
        t.invalid,
        t.code_chip,
        t.code_frac,
        t.sec_index,
        t.epoch,
        t.carr_phase,
        t.carr_freq
    );
  endfunction

endpackage
