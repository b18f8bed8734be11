// Snapshot store. A capture takes 81,840 decimated samples from the ingest tap,
// requantizes each to 4-bit I and Q and packs 32 of them into each 256-bit word
// of ten one-port macros. A search pass then streams the samples back one per
// advance, keeping the word in use in a register and the next one on the RAM
// output.

`include "sx_assert.svh"

module sx_search_snap
  import sx_pkg::*;
  import sx_search_pkg::*;
(
    input  logic                clk_i,
    input  logic                rst_ni,
    input  logic                abort_i,
    // capture
    input  logic                capture_start_i,
    input  logic                snap_valid_i,
    input  snap_tap_t           snap_i,
    input  logic                snap_cut_i,
    output logic                capture_busy_o,
    output logic                capture_done_o,
    output logic                capture_cut_o,
    output sample_index_t       snap_start_o,
    // stream
    input  logic                stream_start_i,
    input  logic                stream_advance_i,
    output logic                stream_ready_o,
    output logic          [7:0] sample_o
);

  localparam int unsigned Words = 2560;
  localparam int unsigned WordW = 256;
  localparam int unsigned AddrW = $clog2(Words);
  localparam int unsigned CountW = $clog2(SnapSamples + 1);

  typedef enum logic [1:0] {
    CapIdle,
    CapWait,
    CapRun
  } cap_state_e;

  cap_state_e cap_state_q;
  logic [CountW-1:0] cap_count_q;
  logic [WordW-1:0] cap_word_q;
  logic cap_write_q;
  logic [AddrW-1:0] cap_addr_q;
  sample_index_t snap_start_q;
  logic done_q;
  logic cut_q;

  logic [AddrW-1:0] stream_addr_q;
  logic [4:0] stream_slot_q;
  logic stream_load_q;
  logic stream_ready_q;
  logic [WordW-1:0] stream_word_q;

  logic ram_req;
  logic ram_we;
  logic [AddrW-1:0] ram_addr;
  logic [WordW-1:0] ram_rdata;
  logic [3:0] requantized_i;
  logic [3:0] requantized_q;
  logic take;
  logic stream_read;

  // Requantization
  // A decimated sample is the sum of four raw samples (-32 to 28). We round it
  // to a quarter with (x + 2) >>> 2, which lands in -8 to 7 without clipping.
  function automatic logic [3:0] requantize(logic signed [DecSampleW-1:0] value);
    return 4'(({value[DecSampleW-1], value} + 7'd2) >> 2);
  endfunction

  assign requantized_i = requantize(snap_i.sample.i);
  assign requantized_q = requantize(snap_i.sample.q);
  assign take = cap_state_q != CapIdle && snap_valid_i && !snap_cut_i;

  // Capture
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cap_state_q <= CapIdle;
      cap_count_q <= '0;
      cap_word_q <= '0;
      cap_write_q <= 1'b0;
      cap_addr_q <= '0;
      snap_start_q <= '0;
      done_q <= 1'b0;
      cut_q <= 1'b0;
    end else begin
      cap_write_q <= 1'b0;
      done_q <= 1'b0;
      cut_q <= 1'b0;
      if (abort_i) begin
        cap_state_q <= CapIdle;
      end else if (capture_start_i) begin
        cap_state_q <= CapWait;
        cap_count_q <= '0;
      end else if (cap_state_q == CapRun && snap_cut_i) begin
        cap_state_q <= CapIdle;
        cut_q <= 1'b1;
      end else if (take) begin
        if (cap_state_q == CapWait) begin
          snap_start_q <= snap_i.index;
        end
        cap_state_q <= CapRun;
        cap_word_q[cap_count_q[4:0]*8+:8] <= {requantized_q, requantized_i};
        cap_count_q <= cap_count_q + 1'b1;
        if (cap_count_q[4:0] == 5'd31 || cap_count_q == CountW'(SnapSamples - 1)) begin
          cap_write_q <= 1'b1;
          cap_addr_q  <= AddrW'(cap_count_q >> 5);
        end
        if (cap_count_q == CountW'(SnapSamples - 1)) begin
          cap_state_q <= CapIdle;
          done_q <= 1'b1;
        end
      end
    end
  end

  // Stream
  // The read of word w + 1 is issued in the cycle that loads word w, and the
  // RAM output holds it until the last sample of word w has gone.
  assign stream_read = stream_start_i || stream_load_q ||
      (stream_advance_i && stream_slot_q == 5'd31);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stream_addr_q  <= '0;
      stream_slot_q  <= '0;
      stream_load_q  <= 1'b0;
      stream_ready_q <= 1'b0;
      stream_word_q  <= '0;
    end else begin
      stream_load_q <= 1'b0;
      if (abort_i) begin
        stream_ready_q <= 1'b0;
      end else if (stream_start_i) begin
        stream_addr_q  <= AddrW'(1);
        stream_slot_q  <= '0;
        stream_load_q  <= 1'b1;
        stream_ready_q <= 1'b0;
      end else if (stream_load_q) begin
        stream_word_q  <= ram_rdata;
        stream_addr_q  <= stream_addr_q + 1'b1;
        stream_ready_q <= 1'b1;
      end else if (stream_advance_i) begin
        stream_slot_q <= stream_slot_q + 1'b1;
        if (stream_slot_q == 5'd31) begin
          stream_word_q <= ram_rdata;
          stream_addr_q <= stream_addr_q + 1'b1;
        end
      end
    end
  end

  // RAM port
  // No request leaves while the core reset is low, so the RAM never sees the
  // capture flops before reset has reached them.
  always_comb begin
    ram_req  = 1'b0;
    ram_we   = 1'b0;
    ram_addr = stream_addr_q;
    if (!rst_ni) begin
      ram_req = 1'b0;
    end else if (cap_write_q) begin
      ram_req  = 1'b1;
      ram_we   = 1'b1;
      ram_addr = cap_addr_q;
    end else if (stream_read && stream_addr_q < AddrW'(Words)) begin
      ram_req  = 1'b1;
      ram_addr = stream_start_i ? '0 : stream_addr_q;
    end
  end

  sx_ram_1p #(
      .Depth(Words),
      .Width(WordW)
  ) u_ram (
      .clk_i  (clk_i),
      .req_i  (ram_req),
      .we_i   (ram_we),
      .addr_i (ram_addr),
      .wdata_i(cap_word_q),
      .rdata_o(ram_rdata)
  );

  assign capture_busy_o = cap_state_q != CapIdle;
  assign capture_done_o = done_q;
  assign capture_cut_o = cut_q;
  assign snap_start_o = snap_start_q;
  assign stream_ready_o = stream_ready_q;
  assign sample_o = stream_word_q[stream_slot_q*8+:8];

  `SX_ASSERT(NoStreamDuringCapture, stream_read |-> !cap_write_q)
  `SX_ASSERT(AdvanceWhenReady, stream_advance_i |-> stream_ready_q && !stream_load_q)
  `SX_ASSERT(CaptureCountInRange, cap_count_q <= CountW'(SnapSamples))
  `SX_ASSERT_KNOWN(CaptureStateKnown, cap_state_q)

endmodule
