// Iterative unsigned restoring divider, one quotient bit per cycle

`include "sx_assert.svh"

module sx_search_fine_div #(
    parameter int unsigned NumW = 36,
    parameter int unsigned DenW = 20
) (
    input  logic            clk_i,
    input  logic            rst_ni,
    input  logic            start_i,
    input  logic            abort_i,
    input  logic [NumW-1:0] num_i,
    input  logic [DenW-1:0] den_i,
    output logic            busy_o,
    output logic            done_o,
    output logic [NumW-1:0] quot_o,
    output logic [DenW-1:0] rem_o
);

  localparam int unsigned CountW = $clog2(NumW + 1);

  logic busy_q;
  logic done_q;
  logic [CountW-1:0] count_q;
  logic [NumW-1:0] quot_q;
  logic [DenW-1:0] rem_q;
  logic [DenW-1:0] den_q;
  logic [DenW:0] trial;
  logic fits;

  assign trial = {rem_q, quot_q[NumW-1]} - {1'b0, den_q};
  assign fits  = !trial[DenW];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      busy_q  <= 1'b0;
      done_q  <= 1'b0;
      count_q <= '0;
      quot_q  <= '0;
      rem_q   <= '0;
      den_q   <= '0;
    end else begin
      done_q <= 1'b0;
      if (abort_i) begin
        busy_q <= 1'b0;
      end else if (start_i && !busy_q) begin
        busy_q  <= 1'b1;
        count_q <= CountW'(NumW);
        quot_q  <= num_i;
        rem_q   <= '0;
        den_q   <= den_i;
      end else if (busy_q) begin
        // Shift the next numerator bit into the remainder and keep the trial
        // difference when it is not negative
        quot_q  <= {quot_q[NumW-2:0], fits};
        rem_q   <= fits ? trial[DenW-1:0] : {rem_q[DenW-2:0], quot_q[NumW-1]};
        count_q <= count_q - 1'b1;
        if (count_q == CountW'(1)) begin
          busy_q <= 1'b0;
          done_q <= 1'b1;
        end
      end
    end
  end

  assign busy_o = busy_q;
  assign done_o = done_q;
  assign quot_o = quot_q;
  assign rem_o  = rem_q;

  `SX_ASSERT(StartWhenIdle, start_i |-> !busy_q || abort_i)
  `SX_ASSERT(DoneAfterBusy, done_o |-> $past(busy_q))
  `SX_ASSERT_KNOWN(BusyKnown, busy_o)

endmodule
