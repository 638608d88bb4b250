// FP32 operator checkers

module bw_fp32_fma_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        en,
    input wire        in_valid,
    input wire [31:0] a,
    input wire [31:0] b,
    input wire [31:0] c,
    input wire        out_valid,
    input wire [31:0] y
);

  `include "bw_fp.vh"

  // REFERENCE VALID PIPE
  // Operands move one stage per enabled cycle, so a result is due exactly
  // BW_FP32_FMA_LAT enabled cycles after its operands.
  logic [BW_FP32_FMA_LAT-1:0] expected_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) expected_valid <= '0;
    else if (en) expected_valid <= {expected_valid[BW_FP32_FMA_LAT-2:0], in_valid};
  end

  // LATENCY
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == expected_valid[BW_FP32_FMA_LAT-1])
  else $error("bw_fp32_fma result valid off its latency of %0d enabled cycles", BW_FP32_FMA_LAT);

  // STALL HOLD
  assert property (@(posedge clk) disable iff (!rst_n) !en |=> $stable(out_valid))
  else $error("bw_fp32_fma valid moved during a stall");

  assert property (@(posedge clk) disable iff (!rst_n) !en && out_valid |=> $stable(y))
  else $error("bw_fp32_fma result moved during a stall");

  // KNOWN VALUES
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({en, out_valid}))
  else $error("bw_fp32_fma enable or result valid unknown");

  assert property (@(posedge clk) disable iff (!rst_n) en |-> !$isunknown(in_valid))
  else $error("bw_fp32_fma operand valid unknown");

  assert property (@(posedge clk) disable iff (!rst_n) en && in_valid |-> !$isunknown({a, b, c}))
  else $error("bw_fp32_fma valid operands unknown");

  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(y))
  else $error("bw_fp32_fma valid result unknown");

endmodule

bind bw_fp32_fma bw_fp32_fma_chk u_bw_fp32_fma_chk (.*);
