// The PDK's table of DFFASRHQNx1, as Verilator 5.052 runs it, lets the flop take the value
// that its driver loads on the same clock edge. The Verilator gate-level build therefore uses
// these flops, and Icarus keeps the PDK's own models.

module DFFHQNx1_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic CLK
);
  always_ff @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx2_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic CLK
);
  always_ff @(posedge CLK) QN <= ~D;
endmodule

module DFFHQNx3_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic CLK
);
  always_ff @(posedge CLK) QN <= ~D;
endmodule

module DFFHQx4_ASAP7_75t_R (
    output logic Q,
    input  logic D,
    input  logic CLK
);
  always_ff @(posedge CLK) Q <= D;
endmodule

// set wins when both are asserted, as in the PDK's table
module DFFASRHQNx1_ASAP7_75t_R (
    output logic QN,
    input  logic D,
    input  logic RESETN,
    input  logic SETN,
    input  logic CLK
);
  always_ff @(posedge CLK or negedge RESETN or negedge SETN) begin
    if (!SETN) begin
      QN <= 1'b0;
    end else if (!RESETN) begin
      QN <= 1'b1;
    end else begin
      QN <= ~D;
    end
  end
endmodule
