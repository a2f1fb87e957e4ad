// =============================================================================
// tmb_gate_cells.v : ASAP7 sequential cells for Verilator netlist runs
// =============================================================================

// The PDK models build these cells from UDP tables whose inputs are the
// delayed nets of $setuphold, which Verilator leaves undriven. These models
// have the same ports and function without timing, for the two-state runs
// of the C++ harness only. Icarus runs use the PDK models.

module DFFHQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx2_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx3_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);
  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always @(posedge CLK) Q <= D;
endmodule

module DFFLQNx1_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);
  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQNx2_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);
  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQNx3_ASAP7_75t_R (
    output reg QN,
    input      D,
    input      CLK
);
  always @(negedge CLK) QN <= ~D;
endmodule

module DFFLQx4_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always @(negedge CLK) Q <= D;
endmodule

// The state is QN. SETN low clears it and RESETN low presets it, and with
// both low QN is low (clear_preset_var L in the Liberty file).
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

module DHLx1_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always @(*) if (CLK) Q = D;
endmodule

module DHLx2_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always @(*) if (CLK) Q = D;
endmodule

module DHLx3_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always @(*) if (CLK) Q = D;
endmodule

module DLLx1_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always @(*) if (!CLK) Q = D;
endmodule

module DLLx2_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always @(*) if (!CLK) Q = D;
endmodule

module DLLx3_ASAP7_75t_R (
    output reg Q,
    input      D,
    input      CLK
);
  always @(*) if (!CLK) Q = D;
endmodule

module ICGx1_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);
  reg enable;
  always @(*) if (!CLK) enable = ENA | SE;
  assign GCLK = CLK & enable;
endmodule

module ICGx2_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);
  reg enable;
  always @(*) if (!CLK) enable = ENA | SE;
  assign GCLK = CLK & enable;
endmodule

module ICGx2p67DC_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);
  reg enable;
  always @(*) if (!CLK) enable = ENA | SE;
  assign GCLK = CLK & enable;
endmodule

module ICGx3_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);
  reg enable;
  always @(*) if (!CLK) enable = ENA | SE;
  assign GCLK = CLK & enable;
endmodule

module ICGx4DC_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);
  reg enable;
  always @(*) if (!CLK) enable = ENA | SE;
  assign GCLK = CLK & enable;
endmodule

module ICGx4_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);
  reg enable;
  always @(*) if (!CLK) enable = ENA | SE;
  assign GCLK = CLK & enable;
endmodule

module ICGx5_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);
  reg enable;
  always @(*) if (!CLK) enable = ENA | SE;
  assign GCLK = CLK & enable;
endmodule

module ICGx5p33DC_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);
  reg enable;
  always @(*) if (!CLK) enable = ENA | SE;
  assign GCLK = CLK & enable;
endmodule

module ICGx6p67DC_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);
  reg enable;
  always @(*) if (!CLK) enable = ENA | SE;
  assign GCLK = CLK & enable;
endmodule

module ICGx8DC_ASAP7_75t_R (
    output GCLK,
    input  ENA,
    input  SE,
    input  CLK
);
  reg enable;
  always @(*) if (!CLK) enable = ENA | SE;
  assign GCLK = CLK & enable;
endmodule
