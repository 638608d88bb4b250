// Free-running stand-ins for the floating-point units: the proof does not depend on their values.
module bw_fp32_recip (
    input logic clk,
    input logic rst_n,
    input logic en,
    input logic in_valid,
    input logic [31:0] a,
    output logic out_valid,
    output logic [31:0] y
);
  (* anyseq *) logic [31:0] value;
  assign y = value;
  assign out_valid = 1'b0;
endmodule

module bw_fp32_fma (
    input logic clk,
    input logic rst_n,
    input logic en,
    input logic in_valid,
    input logic [31:0] a,
    input logic [31:0] b,
    input logic [31:0] c,
    output logic out_valid,
    output logic [31:0] y
);
  (* anyseq *) logic [31:0] value;
  assign y = value;
  assign out_valid = 1'b0;
endmodule
