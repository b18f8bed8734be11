// Lost intervals: LOST_INTERVALS, cause 10 and their isolation between the
// clients, predicted from the interface page

localparam logic [31:0] LostMax = 32'hFFFF_FFFF;

// Strobes of the discriminator, one cycle each, with random spacing
task automatic pulse_lost(int c, int unsigned count);
  for (int unsigned n = 0; n < count; n++) begin
    interval_lost[c] = 1'b1;
    @(negedge clk);
    interval_lost[c] = 1'b0;
    repeat ($urandom_range(0, 3)) @(negedge clk);
  end
endtask

// Start the counter near its limit. The preset stands in for four billion
// strobes, and the counter holds it after the release because nothing else
// assigns it while no strobe comes. The counter's own assertions would flag
// the jump, so they are off for these cycles.
task automatic preset_lost_count(int c, logic [31:0] value);
  @(negedge clk);
  $assertoff;
  if (c == 0) begin
    force dut.g_client[0].u_regs.u_csr.lost_count_q = value;
    @(negedge clk);
    release dut.g_client[0].u_regs.u_csr.lost_count_q;
  end else begin
    force dut.g_client[1].u_regs.u_csr.lost_count_q = value;
    @(negedge clk);
    release dut.g_client[1].u_regs.u_csr.lost_count_q;
  end
  @(negedge clk);
  $asserton;
endtask

task automatic lost_interval_phase();
  logic [31:0] base[2];
  logic [31:0] status;
  logic [31:0] count;
  int unsigned strobes;

  for (int c = 0; c < 2; c++) begin
    write_reg(c, OffIrqStatus, 32'h7FF, Okay, "IRQ_STATUS clear");
    write_reg(c, OffIrqEnable, 32'h0, Okay, "IRQ_ENABLE off");
    read_reg(c, OffLostIntervals, base[c]);
  end

  // Each client's strobes count in its own register and raise its own cause
  for (int c = 0; c < 2; c++) begin
    int other = 1 - c;
    strobes = $urandom_range(1, 40);
    pulse_lost(c, strobes);
    repeat (2) @(negedge clk);
    base[c] += strobes;
    check_reg(c, OffLostIntervals, base[c], "lost interval count");
    check_reg(other, OffLostIntervals, base[other], "lost interval isolation, other count");
    read_reg(c, OffIrqStatus, status);
    expect_equal("lost interval cause", 64'(status[CauseLost]), 64'(1));
    read_reg(other, OffIrqStatus, status);
    expect_equal("lost interval isolation, other cause", 64'(status[CauseLost]), 64'(0));
    expect_equal("lost interval isolation, other irq_o", 64'(irq[other]), 64'(0));
    expect_equal("lost interval cause without its enable", 64'(irq[c]), 64'(0));

    // The level follows the enable and the W1C clear
    write_reg(c, OffIrqEnable, 32'(1) << CauseLost, Okay, "IRQ_ENABLE lost interval");
    repeat (2) @(negedge clk);
    expect_equal("lost interval cause raises irq_o", 64'(irq[c]), 64'(1));
    write_reg(c, OffIrqStatus, 32'(1) << CauseLost, Okay, "IRQ_STATUS clear lost interval");
    repeat (2) @(negedge clk);
    expect_equal("lost interval cause cleared", 64'(irq[c]), 64'(0));
    read_reg(c, OffIrqStatus, status);
    expect_equal("lost interval cause cleared in IRQ_STATUS", 64'(status[CauseLost]), 64'(0));
    write_reg(c, OffLostIntervals, $urandom, SlvErr, "LOST_INTERVALS write");
    check_reg(c, OffLostIntervals, base[c], "LOST_INTERVALS unchanged by a write");
    write_reg(c, OffIrqEnable, 32'h0, Okay, "IRQ_ENABLE off");
  end

  // Both clients in the same cycles
  strobes = $urandom_range(1, 20);
  for (int unsigned n = 0; n < strobes; n++) begin
    interval_lost = 2'b11;
    @(negedge clk);
    interval_lost = 2'b00;
    @(negedge clk);
  end
  for (int c = 0; c < 2; c++) begin
    base[c] += strobes;
    check_reg(c, OffLostIntervals, base[c], "lost interval count, both clients");
    write_reg(c, OffIrqStatus, 32'(1) << CauseLost, Okay, "IRQ_STATUS clear lost interval");
  end

  // Saturation: the count stops at its limit and every strobe still sets the cause
  for (int c = 0; c < 2; c++) begin
    int other = 1 - c;
    preset_lost_count(c, LostMax - 2);
    check_reg(c, OffLostIntervals, LostMax - 2, "lost interval saturation, preset");
    pulse_lost(c, 1);
    repeat (2) @(negedge clk);
    check_reg(c, OffLostIntervals, LostMax - 1, "lost interval saturation, below the limit");
    pulse_lost(c, 3);
    repeat (2) @(negedge clk);
    check_reg(c, OffLostIntervals, LostMax, "lost interval saturation, held at the limit");
    write_reg(c, OffIrqStatus, 32'(1) << CauseLost, Okay, "IRQ_STATUS clear lost interval");
    read_reg(c, OffIrqStatus, status);
    expect_equal("lost interval saturation, cause cleared", 64'(status[CauseLost]), 64'(0));
    pulse_lost(c, 1);
    repeat (2) @(negedge clk);
    read_reg(c, OffIrqStatus, status);
    expect_equal("lost interval saturation, cause at the limit", 64'(status[CauseLost]), 64'(1));
    check_reg(c, OffLostIntervals, LostMax, "lost interval saturation, still at the limit");
    check_reg(other, OffLostIntervals, base[other], "lost interval isolation at saturation");
    write_reg(c, OffIrqStatus, 32'(1) << CauseLost, Okay, "IRQ_STATUS clear lost interval");
    base[c] = LostMax;
  end
  count = base[0];
  if (trace) begin
    $display("%0d: lost intervals checked, client 0 at 0x%0h", cycle, count);
  end
endtask
