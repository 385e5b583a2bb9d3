// -----------------------------------------------------------------------------
// asap7_seq_cells.v : ASAP7 sequential cells for Verilator
// -----------------------------------------------------------------------------

// The UDP flip-flops of the library models let data pass two flops on one
// edge in a Verilator build, so the netlist build there takes these models of
// the sequential cells instead, as the flow's own dff.v does. The Icarus check
// keeps the library models.

`timescale 1ns / 1ps

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);

  always @(posedge CLK) Q <= D;

endmodule

// Set wins over reset, as in the library model
module DFFASRHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      RESETN,
    input      SETN,
    input      CLK
);

  always @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) QN <= 1'b0;
    else if (!RESETN) QN <= 1'b1;
    else QN <= ~D;
  end

endmodule

// Enable latch, transparent while the clock is low
module ICGx1_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);

  reg enable;

  always @(*) begin
    if (!CLK) enable = ENA | SE;
  end

  assign GCLK = CLK & enable;

endmodule
