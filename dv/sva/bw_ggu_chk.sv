// Handshake, order and idle checks bound into bw_ggu.
module bw_ggu_chk (
    input wire          clk,
    input wire          rst_n,
    input wire          abort,
    input wire          idle,
    input wire          gin_valid,
    input wire          gin_ready,
    input wire          gout_valid,
    input wire          gout_ready,
    input wire [1087:0] gout_rec,
    input wire [  16:0] gout_pix,
    input wire          gout_fault,
    input wire          spm_req_valid,
    input wire          spm_req_ready,
    input wire          spm_req_write,
    input wire [  12:0] spm_req_addr,
    input wire          spm_rsp_valid,
    input wire [   3:0] outstanding,
    input wire [   1:0] core_valid,
    input wire          core_busy
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // STREAMS
  assert property (gout_valid && !gout_ready && !abort |=> gout_valid && $stable(
      gout_rec
  ) && $stable(
      gout_pix
  ) && $stable(
      gout_fault
  ))
  else $error("result withdrawn or changed");
  assert property (spm_req_valid && !spm_req_ready |=> spm_req_valid && $stable(spm_req_addr))
  else $error("row read withdrawn or changed");
  assert property (!spm_req_write)
  else $error("scratchpad write from the Gaussian unit");
  assert property (spm_rsp_valid |-> outstanding != 4'd0)
  else $error("read data with no read outstanding");
  assert property (outstanding <= 4'd4)
  else $error("more row reads outstanding than the lane latency allows");

  // PHASE BUDGET
  // The pipelines share one reciprocal between the norm seed (phase 1) and the
  // sigmoid, and both results must be back by phase 14.
  `include "bw_fp.vh"

  initial begin
    if (1 + BW_FP32_RECIP_LAT + 3 > 14) $error("norm reciprocal does not fit its stage");
    if (BW_FP32_EXP_LAT + BW_FP32_ADD_LAT == 1) $error("sigmoid and norm seed share a phase");
    if (BW_FP32_EXP_LAT + BW_FP32_ADD_LAT + BW_FP32_RECIP_LAT > 14)
      $error("sigmoid does not fit its stage");
  end

  // ABORT AND IDLE
  assert property (abort |-> !gin_ready)
  else $error("work item accepted during abort");
  assert property (idle |-> !core_busy && !gout_valid && core_valid == 2'b00)
  else $error("idle with work inside");

endmodule

bind bw_ggu bw_ggu_chk u_ggu_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .abort        (abort),
    .idle         (idle),
    .gin_valid    (gin_valid),
    .gin_ready    (gin_ready),
    .gout_valid   (gout_valid),
    .gout_ready   (gout_ready),
    .gout_rec     (gout_rec),
    .gout_pix     (gout_pix),
    .gout_fault   (gout_fault),
    .spm_req_valid(spm_req_valid),
    .spm_req_ready(spm_req_ready),
    .spm_req_write(spm_req_write),
    .spm_req_addr (spm_req_addr),
    .spm_rsp_valid(spm_rsp_valid),
    .outstanding  (outstanding),
    .core_valid   (core_valid),
    .core_busy    (core_busy)
);
