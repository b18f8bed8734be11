// Client register file of one port: ring settings, interrupt status and
// enable, record threshold, the latched upper time word and the lost-interval
// count. The level interrupt follows the registers in the same cycle as they
// change.

`include "sx_assert.svh"

module sx_port_csr
  import sx_pkg::*;
  import sx_port_pkg::*;
(
    input logic clk_i,
    input logic rst_ni,

    input logic                 execute_i,
    input logic [LiteDataW-1:0] wdata_i,
    input logic                 write_ring_base_i,
    input logic                 write_ring_size_i,
    input logic                 write_ring_rdptr_i,
    input logic                 write_ring_ctrl_i,
    input logic                 write_irq_status_i,
    input logic                 write_irq_enable_i,
    input logic                 write_threshold_i,
    input logic                 read_time_lo_i,

    input logic [SampleCountW-LiteDataW-1:0] count_hi_i,
    input logic [                  IrqW-1:0] cause_i,
    input logic                              admit_refused_i,
    input logic                              interval_lost_i,

    output logic [             RingBaseW-1:0] ring_base_o,
    output logic [             RingSizeW-1:0] ring_size_o,
    output logic [              RingPtrW-1:0] ring_rdptr_o,
    output logic                              ring_enable_o,
    output logic [                  IrqW-1:0] irq_status_o,
    output logic [                  IrqW-1:0] irq_enable_o,
    output logic [            ThresholdW-1:0] threshold_o,
    output logic [SampleCountW-LiteDataW-1:0] time_hi_o,
    output logic [            LostCountW-1:0] lost_count_o,
    output logic                              irq_o
);

  logic [RingBaseW-1:0] ring_base_q;
  logic [RingSizeW-1:0] ring_size_q;
  logic [RingPtrW-1:0] ring_rdptr_q;
  logic ring_enable_q;
  logic [IrqW-1:0] irq_status_q, irq_status_d;
  logic [IrqW-1:0] irq_enable_q;
  logic [ThresholdW-1:0] threshold_q;
  logic [SampleCountW-LiteDataW-1:0] time_hi_q;
  logic [LostCountW-1:0] lost_count_q;
  logic irq_q;

  // A cause raised in the cycle of a clearing write stays set
  always_comb begin
    irq_status_d = irq_status_q;
    if (execute_i && write_irq_status_i) begin
      irq_status_d = irq_status_q & ~wdata_i[IrqW-1:0];
    end
    irq_status_d = irq_status_d | cause_i;
    irq_status_d[IrqAdmit] = irq_status_d[IrqAdmit] | admit_refused_i;
  end

  // Lost intervals, saturating
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_count_q <= '0;
    end else if (interval_lost_i && lost_count_q != '1) begin
      lost_count_q <= lost_count_q + 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ring_base_q <= '0;
      ring_size_q <= '0;
      ring_rdptr_q <= '0;
      ring_enable_q <= 1'b0;
      irq_status_q <= '0;
      irq_enable_q <= '0;
      threshold_q <= ThresholdReset;
      time_hi_q <= '0;
      irq_q <= 1'b0;
    end else begin
      irq_status_q <= irq_status_d;
      if (execute_i) begin
        if (write_ring_base_i) begin
          ring_base_q <= wdata_i[LiteDataW-1:RecordBytesLog2];
        end
        if (write_ring_size_i) begin
          ring_size_q <= wdata_i[RingSizeW-1:0];
        end
        if (write_ring_rdptr_i) begin
          ring_rdptr_q <= wdata_i;
        end
        if (write_ring_ctrl_i) begin
          ring_enable_q <= wdata_i[RingEnableBit];
        end
        if (write_irq_enable_i) begin
          irq_enable_q <= wdata_i[IrqW-1:0];
        end
        if (write_threshold_i) begin
          threshold_q <= wdata_i[ThresholdW-1:0];
        end
        if (read_time_lo_i) begin
          time_hi_q <= count_hi_i;
        end
      end
      irq_q <= |(irq_status_d & (execute_i && write_irq_enable_i ? wdata_i[IrqW-1:0] :
          irq_enable_q));
    end
  end

  assign ring_base_o = ring_base_q;
  assign ring_size_o = ring_size_q;
  assign ring_rdptr_o = ring_rdptr_q;
  assign ring_enable_o = ring_enable_q;
  assign irq_status_o = irq_status_q;
  assign irq_enable_o = irq_enable_q;
  assign threshold_o = threshold_q;
  assign time_hi_o = time_hi_q;
  assign lost_count_o = lost_count_q;
  assign irq_o = irq_q;

  `SX_ASSERT(IrqFollowsStatus, ##1 irq_q == |(irq_status_q & irq_enable_q))
  `SX_ASSERT(CauseNeverLost, |cause_i |=> (irq_status_q & $past(cause_i)) == $past(cause_i))
  `SX_ASSERT(RingSizeInRange, ring_size_q <= RingSizeW'(MaxRingSize))
  `SX_ASSERT(LostCounted, interval_lost_i && lost_count_q != '1 |=> lost_count_q == $past
                          (lost_count_q) + 1'b1)
  `SX_ASSERT(LostCountHeld, !interval_lost_i |=> $stable(lost_count_q))

endmodule
