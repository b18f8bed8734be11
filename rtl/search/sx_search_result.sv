// Search result records, type 4. The finished job goes first, then records of
// cancelled queued jobs. Hand-over channels leave here relative to the client,
// and a job without a hand-over names channel 0.

`include "sx_assert.svh"

module sx_search_result
  import sx_pkg::*;
  import sx_search_pkg::*;
(
    input  logic                          clk_i,
    input  logic                          rst_ni,
    input  part_t                         part_i,
    input  logic                          job_valid_i,
    output logic                          job_ready_o,
    input  search_rec_t                   job_i,
    input  logic                          drop_valid_i,
    output logic                          drop_take_o,
    input  logic                          drop_client_i,
    input  logic        [SearchSlotW-1:0] drop_slot_i,
    input  srch_job_t                     drop_job_i,
    output logic                          rec_valid_o,
    input  logic                          rec_ready_i,
    output record_t                       rec_o
);

  logic valid_q;
  record_t rec_q;
  logic load;
  search_rec_t chosen;
  logic unused_fields;

  function automatic logic [RecordW-1:0] pack(search_rec_t r, chan_t split);
    logic [RecordW-1:0] d;
    chan_t relative;
    if (!r.handover) begin
      relative = '0;
    end else begin
      relative = r.client ? r.chan - split : r.chan;
    end
    d = '0;

    // Word 0: flags, slot and hand-over outcome
    d[3:0] = RecSearch;
    d[5] = r.detected;
    d[6] = r.cancelled;
    d[7] = r.invalid_snap;
    d[10:8] = r.slot;
    d[11] = r.handover;
    d[12] = r.attempted;
    d[13] = r.fine_valid;
    d[14] = r.captured;
    d[22:16] = relative;
    d[26:24] = r.outcome;
    d[31:27] = r.refused_step;

    // Grid
    d[63:32] = r.core.peak;
    d[111:64] = r.core.grid_sum;
    d[138:128] = r.core.peak_phase;
    d[149:144] = r.core.peak_bin;

    // Refined estimates and the snapshot
    d[191:160] = r.core.code_phase;
    d[223:192] = r.core.doppler;
    d[255:224] = r.fine_hz;
    d[295:256] = r.core.snap_start;
    d[303:296] = r.core.capture;

    // Projected channel state
    d[351:320] = r.projected.start_block;
    d[365:352] = r.projected.init_chip;
    d[415:384] = r.projected.init_frac;
    d[463:416] = r.projected.carr_freq;
    d[511:480] = r.projected.code_rate;
    return d;
  endfunction

  always_comb begin
    chosen = job_i;
    if (!job_valid_i) begin
      chosen = '0;
      chosen.cancelled = 1'b1;
      chosen.slot = drop_slot_i;
      chosen.client = drop_client_i;
      chosen.handover = drop_job_i.handover;
      chosen.chan = drop_job_i.handover_chan;
      chosen.refused_step = StepNone;
    end
  end

  assign unused_fields = ^{part_i, drop_job_i};
  assign load          = !valid_q && (job_valid_i || drop_valid_i);
  assign job_ready_o   = !valid_q;
  assign drop_take_o   = !valid_q && !job_valid_i && drop_valid_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= 1'b0;
      rec_q   <= '0;
    end else begin
      if (load) begin
        valid_q      <= 1'b1;
        rec_q.data   <= pack(chosen, part_i.chan_split[ChanW-1:0]);
        rec_q.client <= chosen.client;
      end else if (rec_ready_i) begin
        valid_q <= 1'b0;
      end
    end
  end

  assign rec_valid_o = valid_q;
  assign rec_o       = rec_q;

  `SX_ASSERT(RecordHeld, rec_valid_o && !rec_ready_i |=> rec_valid_o && $stable(rec_o))
  `SX_ASSERT(RecordType, rec_valid_o |-> rec_o.data[4:0] == 5'(RecSearch))
  `SX_ASSERT_KNOWN(RecordValidKnown, rec_valid_o)

endmodule
