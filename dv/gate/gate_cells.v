// The UDP tables of the ASAP7 sequential cells do not build in Verilator, so
// the flops that synthesis maps to are modelled here from their Liberty functions.

module DFFHQNx1_ASAP7_75t_R (
    QN,
    D,
    CLK
);
  output reg QN;
  input wire D;
  input wire CLK;

  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx2_ASAP7_75t_R (
    QN,
    D,
    CLK
);
  output reg QN;
  input wire D;
  input wire CLK;

  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx3_ASAP7_75t_R (
    QN,
    D,
    CLK
);
  output reg QN;
  input wire D;
  input wire CLK;

  always @(posedge CLK) QN <= ~D;
endmodule

module DFFHQx4_ASAP7_75t_R (
    Q,
    D,
    CLK
);
  output reg Q;
  input wire D;
  input wire CLK;

  always @(posedge CLK) Q <= D;
endmodule

// SETN low clears the inverted state (QN low) and RESETN low presets it
module DFFASRHQNx1_ASAP7_75t_R (
    QN,
    D,
    RESETN,
    SETN,
    CLK
);
  output reg QN;
  input wire D;
  input wire RESETN;
  input wire SETN;
  input wire CLK;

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
