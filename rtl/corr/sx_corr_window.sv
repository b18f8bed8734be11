// Code windows of one visit. The 40 pilot and data chips from c0 - 1 are read
// as up to three words before the code end and up to two from its start, and
// the three secondary chips as one to three words, skipping a word that an
// earlier secondary slot already reads. Reads leave one per cycle from a
// registered request, and the windows are assembled once the last word is in.
// Responses come back in request order after any number of cycles.

`include "sx_assert.svh"

module sx_corr_window
  import sx_pkg::*;
#(
    localparam int unsigned RelAddrW = CodeAddrW + 1
) (
    input  logic                   clk_i,
    input  logic                   rst_ni,
    input  logic                   start_i,
    input  logic                   client_i,
    input  logic [      ChipW-1:0] chip_i,
    input  logic [      ChipW-1:0] prim_len_m1_i,
    input  logic [  CodeAddrW-1:0] prim_base_i,
    input  logic [  CodeAddrW-1:0] data_base_i,
    input  logic [       SecW-1:0] sec_i,
    input  logic [       SecW-1:0] sec_len_m1_i,
    input  logic [  CodeAddrW-1:0] sec_base_i,
    output logic                   done_o,
    output logic [WindowChips-1:0] pilot_window_o,
    output logic [WindowChips-1:0] data_window_o,
    output logic [            2:0] sec_window_o,
    // Code memory reads
    output logic                   read_valid_o,
    input  logic                   read_ready_i,
    output logic                   read_client_o,
    output logic [   RelAddrW-1:0] read_addr_o,
    input  logic                   read_rsp_valid_i,
    input  logic [  CodeWordW-1:0] read_rsp_data_i
);

  localparam int unsigned LenW = ChipW + 1;
  localparam int unsigned CountW = $clog2(WindowChips + 1);
  localparam int unsigned NumSlots = 13;
  localparam int unsigned SlotW = $clog2(NumSlots);

  // Word slots: code words before the wrap, then from chip 0, then secondary
  localparam int unsigned PilotPre = 0;
  localparam int unsigned PilotPost = 3;
  localparam int unsigned DataPre = 5;
  localparam int unsigned DataPost = 8;
  localparam int unsigned SecCurrent = 10;
  localparam int unsigned SecPrevious = 11;
  localparam int unsigned SecNext = 12;

  typedef enum logic [2:0] {
    WinIdle,
    WinAddress,
    WinSelect,
    WinRead,
    WinAssemble
  } win_state_e;

  win_state_e state_q;
  win_state_e state_d;

  logic client_q;
  logic [ChipW-1:0] first_q;
  logic [LenW-1:0] to_end_q;
  logic [SecW-1:0] sec_q;
  logic [SecW-1:0] sec_previous_q;
  logic [SecW-1:0] sec_next_q;
  logic [CodeAddrW-1:0] prim_base_q;
  logic [CodeAddrW-1:0] data_base_q;
  logic [CodeAddrW-1:0] sec_base_q;

  logic [CountW-1:0] before_wrap;
  logic [NumSlots-1:0][RelAddrW-1:0] slot_addr_q;
  logic previous_same_q;
  logic next_same_current_q;
  logic next_same_previous_q;
  logic [CountW-1:0] before_wrap_q;
  logic [NumSlots-1:0] pending_q;
  logic [WindowChips-1:0] pre_mask_q;
  logic [WindowChips-1:0] post_mask_q;

  logic [SlotW-1:0] pick;
  logic request_q;
  logic [RelAddrW-1:0] request_addr_q;
  logic [SlotW-1:0] request_slot_q;
  logic [NumSlots-1:0] outstanding_q;
  logic [NumSlots-1:0] outstanding_d;
  logic [SlotW-1:0] response_slot;
  logic [NumSlots-1:0][CodeWordW-1:0] word_q;

  logic [WindowChips-1:0] pilot_window;
  logic [WindowChips-1:0] data_window;
  logic [2:0] sec_window;
  logic [WindowChips-1:0] pilot_window_q;
  logic [WindowChips-1:0] data_window_q;
  logic [2:0] sec_window_q;
  logic done_q;

  // Sequence
  always_comb begin
    state_d = state_q;
    unique case (state_q)
      WinIdle: begin
        if (start_i) begin
          state_d = WinAddress;
        end
      end
      WinAddress: state_d = WinSelect;
      WinSelect: state_d = WinRead;
      WinRead: begin
        // The last response, if any, lands in this cycle
        if (pending_q == '0 && !request_q && outstanding_d == '0) begin
          state_d = WinAssemble;
        end
      end
      WinAssemble: state_d = WinIdle;
      default: state_d = WinIdle;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= WinIdle;
      done_q  <= 1'b0;
    end else begin
      state_q <= state_d;
      done_q  <= state_q == WinAssemble;
    end
  end

  // Start chips of the windows
  always_ff @(posedge clk_i) begin
    if (state_q == WinIdle && start_i) begin
      client_q <= client_i;
      first_q <= chip_i == '0 ? prim_len_m1_i : chip_i - 1'b1;
      to_end_q <= chip_i == '0 ? LenW'(1) : LenW'(prim_len_m1_i) - LenW'(chip_i) + LenW'(2);
      sec_q <= sec_i;
      sec_previous_q <= sec_i == '0 ? sec_len_m1_i : sec_i - 1'b1;
      sec_next_q <= sec_i == sec_len_m1_i ? '0 : sec_i + 1'b1;
      prim_base_q <= prim_base_i;
      data_base_q <= data_base_i;
      sec_base_q <= sec_base_i;
    end
  end

  // Word addresses
  assign before_wrap = to_end_q < LenW'(WindowChips) ? CountW'(to_end_q) : CountW'(WindowChips);

  always_ff @(posedge clk_i) begin
    if (state_q == WinAddress) begin
      for (int unsigned k = 0; k < 3; k++) begin
        slot_addr_q[PilotPre+k] <= RelAddrW'(prim_base_q) +
            RelAddrW'(first_q[ChipW-1:5]) + RelAddrW'(k);
        slot_addr_q[DataPre+k] <= RelAddrW'(data_base_q) +
            RelAddrW'(first_q[ChipW-1:5]) + RelAddrW'(k);
      end
      for (int unsigned k = 0; k < 2; k++) begin
        slot_addr_q[PilotPost+k] <= RelAddrW'(prim_base_q) + RelAddrW'(k);
        slot_addr_q[DataPost+k]  <= RelAddrW'(data_base_q) + RelAddrW'(k);
      end
      slot_addr_q[SecCurrent] <= RelAddrW'(sec_base_q) + RelAddrW'(sec_q[SecW-1:5]);
      slot_addr_q[SecPrevious] <= RelAddrW'(sec_base_q) + RelAddrW'(sec_previous_q[SecW-1:5]);
      slot_addr_q[SecNext] <= RelAddrW'(sec_base_q) + RelAddrW'(sec_next_q[SecW-1:5]);
      previous_same_q <= sec_previous_q[SecW-1:5] == sec_q[SecW-1:5];
      next_same_current_q <= sec_next_q[SecW-1:5] == sec_q[SecW-1:5];
      next_same_previous_q <= sec_next_q[SecW-1:5] == sec_previous_q[SecW-1:5];
      before_wrap_q <= before_wrap;
    end
  end

  // Masks of the chips before and after the wrap
  always_ff @(posedge clk_i) begin
    if (state_q == WinSelect) begin
      for (int unsigned j = 0; j < WindowChips; j++) begin
        pre_mask_q[j]  <= CountW'(j) < before_wrap_q;
        post_mask_q[j] <= 7'(j) + 7'(before_wrap_q) < 7'(WindowChips);
      end
    end
  end

  // The first pending slot goes out next
  always_comb begin
    pick = '0;
    for (int k = NumSlots - 1; k >= 0; k--) begin
      if (pending_q[k]) begin
        pick = SlotW'(k);
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= '0;
      request_q <= 1'b0;
    end else begin
      if (state_q == WinSelect) begin
        // Words read before the wrap: the first, and those that the window
        // reaches past bit 31 and bit 63 of the first word
        pending_q[PilotPre] <= 1'b1;
        pending_q[PilotPre+1] <= 7'(first_q[4:0]) + 7'(before_wrap_q) > 7'd32;
        pending_q[PilotPre+2] <= 7'(first_q[4:0]) + 7'(before_wrap_q) > 7'd64;
        pending_q[PilotPost] <= before_wrap_q < CountW'(WindowChips);
        pending_q[PilotPost+1] <= before_wrap_q < CountW'(WindowChips - 32);
        pending_q[DataPre] <= 1'b1;
        pending_q[DataPre+1] <= 7'(first_q[4:0]) + 7'(before_wrap_q) > 7'd32;
        pending_q[DataPre+2] <= 7'(first_q[4:0]) + 7'(before_wrap_q) > 7'd64;
        pending_q[DataPost] <= before_wrap_q < CountW'(WindowChips);
        pending_q[DataPost+1] <= before_wrap_q < CountW'(WindowChips - 32);
        pending_q[SecCurrent] <= 1'b1;
        pending_q[SecPrevious] <= !previous_same_q;
        pending_q[SecNext] <= !next_same_current_q && !next_same_previous_q;
      end else if (pending_q != '0 && (!request_q || read_ready_i)) begin
        pending_q[pick] <= 1'b0;
      end

      if (!request_q || read_ready_i) begin
        request_q <= state_q == WinRead && pending_q != '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (!request_q || read_ready_i) begin
      request_addr_q <= slot_addr_q[pick];
      request_slot_q <= pick;
    end
    if (read_rsp_valid_i) begin
      word_q[response_slot] <= read_rsp_data_i;
    end
  end

  // Outstanding reads
  // Slots are requested in ascending order, so the lowest outstanding slot is
  // the oldest one and owns the next response.
  always_comb begin
    response_slot = '0;
    for (int k = NumSlots - 1; k >= 0; k--) begin
      if (outstanding_q[k]) begin
        response_slot = SlotW'(k);
      end
    end
  end

  always_comb begin
    outstanding_d = outstanding_q;
    if (read_rsp_valid_i) begin
      outstanding_d[response_slot] = 1'b0;
    end
    if (request_q && read_ready_i) begin
      outstanding_d[request_slot_q] = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= outstanding_d;
    end
  end

  // Assembly
  always_comb begin
    logic [WindowChips-1:0] pilot_pre;
    logic [WindowChips-1:0] data_pre;
    logic [WindowChips-1:0] pilot_post;
    logic [WindowChips-1:0] data_post;
    logic [  CodeWordW-1:0] previous_word;
    logic [  CodeWordW-1:0] next_word;

    pilot_pre = WindowChips'({word_q[PilotPre+2], word_q[PilotPre+1], word_q[PilotPre]} >>
                             first_q[4:0]);
    data_pre = WindowChips'({word_q[DataPre+2], word_q[DataPre+1], word_q[DataPre]} >>
                            first_q[4:0]);
    pilot_post = WindowChips'({word_q[PilotPost+1], word_q[PilotPost]}) & post_mask_q;
    data_post = WindowChips'({word_q[DataPost+1], word_q[DataPost]}) & post_mask_q;
    pilot_window = (pilot_pre & pre_mask_q) | (pilot_post << before_wrap_q);
    data_window = (data_pre & pre_mask_q) | (data_post << before_wrap_q);

    previous_word = previous_same_q ? word_q[SecCurrent] : word_q[SecPrevious];
    if (next_same_current_q) begin
      next_word = word_q[SecCurrent];
    end else if (next_same_previous_q) begin
      next_word = previous_word;
    end else begin
      next_word = word_q[SecNext];
    end
    sec_window = {
      next_word[sec_next_q[4:0]], word_q[SecCurrent][sec_q[4:0]], previous_word[sec_previous_q[4:0]]
    };
  end

  always_ff @(posedge clk_i) begin
    if (state_q == WinAssemble) begin
      pilot_window_q <= pilot_window;
      data_window_q  <= data_window;
      sec_window_q   <= sec_window;
    end
  end

  assign done_o = done_q;
  assign pilot_window_o = pilot_window_q;
  assign data_window_o = data_window_q;
  assign sec_window_o = sec_window_q;
  assign read_valid_o = request_q;
  assign read_client_o = client_q;
  assign read_addr_o = request_addr_q;

  `SX_ASSERT(ResponseExpected, read_rsp_valid_i |-> outstanding_q != '0)
  `SX_ASSERT(RequestAscending, request_q |-> outstanding_q >> request_slot_q == '0)
  `SX_ASSERT(NothingOutstandingAtAssembly, state_q == WinAssemble |-> outstanding_q == '0)
  `SX_ASSERT(NoStartWhileBusy, start_i |-> state_q == WinIdle)
  `SX_ASSERT(RequestHeld, read_valid_o && !read_ready_i |=> read_valid_o && $stable
                          ({read_client_o, read_addr_o}))
  `SX_ASSERT(RequestOnlyInRead, read_valid_o |-> state_q == WinRead)
  `SX_ASSERT(WrapInsideWindow, state_q == WinSelect |-> before_wrap_q != '0)
  `SX_ASSERT_KNOWN(ReadValidKnown, read_valid_o)

endmodule
