// Delay lines standing in for the FP32 reciprocal and fused multiply-add in proofs.

// The cache control never looks at converted depths, so only the latency of
// the real operators is kept and the result is left free.
module bw_fp32_recip (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        en,
    input  wire        in_valid,
    input  wire [31:0] a,
    output wire        out_valid,
    output wire [31:0] y
);
  `include "bw_fp.vh"

  reg [BW_FP32_RECIP_LAT-1:0] valid_pipe;
  wire [31:0] free_value;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_pipe <= '0;
    else if (en) valid_pipe <= {valid_pipe[BW_FP32_RECIP_LAT-2:0], in_valid};
  end

  assign out_valid = valid_pipe[BW_FP32_RECIP_LAT-1];
  assign y = free_value;
endmodule

module bw_fp32_fma (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        en,
    input  wire        in_valid,
    input  wire [31:0] a,
    input  wire [31:0] b,
    input  wire [31:0] c,
    output wire        out_valid,
    output wire [31:0] y
);
  `include "bw_fp.vh"

  reg [BW_FP32_FMA_LAT-1:0] valid_pipe;
  wire [31:0] free_value;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) valid_pipe <= '0;
    else if (en) valid_pipe <= {valid_pipe[BW_FP32_FMA_LAT-2:0], in_valid};
  end

  assign out_valid = valid_pipe[BW_FP32_FMA_LAT-1];
  assign y = free_value;
endmodule
