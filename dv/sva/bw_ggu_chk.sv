// Handshake, order and idle checks bound into bw_ggu.
module bw_ggu_chk (
    input wire          clk,
    input wire          rst_n,
    input wire          abort,
    input wire          idle,
    input wire [   1:0] gin_valid,
    input wire [   1:0] gin_ready,
    input wire [   1:0] gout_valid,
    input wire [   1:0] gout_ready,
    input wire [2175:0] gout_rec,
    input wire [  33:0] gout_pix,
    input wire [   1:0] gout_fault,
    input wire [   3:0] spm_req_valid,
    input wire [   3:0] spm_req_ready,
    input wire [   3:0] spm_req_write,
    input wire [  51:0] spm_req_addr,
    input wire [   3:0] spm_rsp_valid,
    input wire [  15:0] lane_in_flight,
    input wire [   1:0] core_valid,
    input wire          core_busy
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // STREAMS
  // A result not taken stays where it is. Lane 1 moves to lane 0 when only
  // lane 0 is taken, so it is checked only when lane 0 was refused.
  assert property (gout_valid[0] && !gout_ready[0] && !abort |=> gout_valid[0] && $stable(
      gout_rec[1087:0]
  ) && $stable(
      gout_pix[16:0]
  ) && $stable(
      gout_fault[0]
  ))
  else $error("result withdrawn or changed");

  assert property (gout_valid[1] && !gout_ready[0] && !abort |=> gout_valid[1] && $stable(
      gout_rec[2175:1088]
  ) && $stable(
      gout_pix[33:17]
  ) && $stable(
      gout_fault[1]
  ))
  else $error("second result withdrawn or changed");

  assert property (gout_valid[1] |-> gout_valid[0])
  else $error("second result without a first");

  assert property (gin_ready[1] |-> gin_ready[0])
  else $error("second item taken without the first");

  genvar lane;
  generate
    for (lane = 0; lane < 4; lane = lane + 1) begin : g_lane
      assert property (spm_req_valid[lane] && !spm_req_ready[lane] |=> spm_req_valid[lane] && $stable(
          spm_req_addr[13*lane+:13]
      ))
      else $error("row read withdrawn or changed");

      assert property (spm_req_valid[lane] |-> !spm_req_write[lane] && spm_req_addr[13*lane+:2] == lane)
      else $error("row read off the lane's banks");

      assert property (spm_rsp_valid[lane] |-> lane_in_flight[4*lane+:4] != 4'd0)
      else $error("read data with no read outstanding");

      assert property (lane_in_flight[4*lane+:4] <= 4'd8)
      else $error("more row reads outstanding than the word queue holds");
    end
  endgenerate

  // PHASE BUDGET
  // The pipelines share one reciprocal between the norm seed (phase 3) and the
  // sigmoid. The Newton step takes five cycles after the seed returns and must
  // end by phase 14. The sigmoid may run on into the second stage.
  `include "bw_fp.vh"

  initial begin
    if (3 + BW_FP32_RECIP_LAT + 5 > 14) $error("norm reciprocal does not fit its stage");
    if ((BW_FP32_EXP_LAT + BW_FP32_ADD_LAT) % 16 == 3)
      $error("sigmoid and norm seed share a phase");
    if (BW_FP32_EXP_LAT + BW_FP32_ADD_LAT + BW_FP32_RECIP_LAT > 30)
      $error("sigmoid does not fit two stages");
  end

  // ABORT AND IDLE
  assert property (abort |-> gin_ready == 2'b00)
  else $error("work item accepted during abort");
  assert property (idle |-> !core_busy && gout_valid == 2'b00 && core_valid == 2'b00)
  else $error("idle with work inside");

endmodule

bind bw_ggu bw_ggu_chk u_ggu_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .abort         (abort),
    .idle          (idle),
    .gin_valid     (gin_valid),
    .gin_ready     (gin_ready),
    .gout_valid    (gout_valid),
    .gout_ready    (gout_ready),
    .gout_rec      (gout_rec),
    .gout_pix      (gout_pix),
    .gout_fault    (gout_fault),
    .spm_req_valid (spm_req_valid),
    .spm_req_ready (spm_req_ready),
    .spm_req_write (spm_req_write),
    .spm_req_addr  (spm_req_addr),
    .spm_rsp_valid (spm_rsp_valid),
    .lane_in_flight(lane_in_flight),
    .core_valid    (core_valid),
    .core_busy     (core_busy)
);
