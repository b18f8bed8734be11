// Flop models of the ASAP7 sequential cells for gate-level simulation in Verilator

// These replace the platform's SEQ file, whose UDP flops Verilator runs with a
// race on a shared clock edge. They follow the ff groups of the RVT Liberty.

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always @(posedge CLK) begin
    Q <= D;
  end

endmodule

// SETN low clears IQN and RESETN low presets it. With both low IQN is low, as
// clear_preset_var1 says.
module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      RESETN,
    input      SETN,
    input      CLK
);

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) begin
      QN <= 1'b0;
    end else if (!RESETN) begin
      QN <= 1'b1;
    end else begin
      QN <= ~D;
    end
  end

endmodule
