// Scratchpad lane handshakes, grant bound, read latency and bank exclusivity

module bw_spm_chk #(
    parameter LANES = 10,
    parameter AW = 13,
    parameter DW = 512,
    parameter SW = 64,
    parameter BANKS = 28,
    parameter BW = 5,
    parameter GRANT_BOUND = 23,  // cycles a request can wait
    parameter READ_LATENCY = 4,
    parameter GGU_FIRST = 9  // four Gaussian read lanes from here
) (
    input wire                clk,
    input wire                rst_n,
    input wire [   LANES-1:0] lane_req_valid,
    input wire [   LANES-1:0] lane_req_ready,
    input wire [   LANES-1:0] lane_req_write,
    input wire [LANES*AW-1:0] lane_req_addr,
    input wire [LANES*DW-1:0] lane_req_wdata,
    input wire [LANES*SW-1:0] lane_req_wstrb,
    input wire [   LANES-1:0] lane_rsp_valid,
    input wire [LANES*BW-1:0] lane_bank,
    input wire [   BANKS-1:0] bank_busy
);

  assert property (@(posedge clk) !rst_n |-> lane_req_ready == '0)
  else $error("bw_spm accepted a request in reset");

  genvar lane, other;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire accept = lane_req_valid[lane] && lane_req_ready[lane];
      wire [BW-1:0] bank = lane_bank[lane*BW+:BW];
      int waited;

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) waited <= 0;
        else if (lane_req_valid[lane] && !lane_req_ready[lane]) waited <= waited + 1;
        else waited <= 0;
      end

      // REQUEST HANDSHAKE
      assert property (@(posedge clk) disable iff (!rst_n)
                       lane_req_valid[lane] && !lane_req_ready[lane] |=> lane_req_valid[lane])
      else $error("lane %0d dropped a request before acceptance", lane);

      assert property (@(posedge clk) disable iff (!rst_n)
                       lane_req_valid[lane] && !lane_req_ready[lane]
                       |=> $stable(lane_req_write[lane]) && $stable(lane_req_addr[lane*AW+:AW])
                           && $stable(lane_req_wdata[lane*DW+:DW])
                           && $stable(lane_req_wstrb[lane*SW+:SW]))
      else $error("lane %0d changed a request before acceptance", lane);

      // GRANT BOUND
      assert property (@(posedge clk) disable iff (!rst_n) waited <= GRANT_BOUND)
      else $error("lane %0d waited more than %0d cycles", lane, GRANT_BOUND);

      // READ LATENCY
      assert property (@(posedge clk) disable iff (!rst_n)
                       accept && !lane_req_write[lane] |-> ##READ_LATENCY lane_rsp_valid[lane])
      else $error("lane %0d read response late", lane);

      assert property (@(posedge clk) disable iff (!rst_n)
                       lane_rsp_valid[lane] |-> $past(accept && !lane_req_write[lane], READ_LATENCY))
      else $error("lane %0d response without a read", lane);

      // GAUSSIAN LANES
      // Lane k of the Gaussian unit reads only words whose address ends in k,
      // so at most one of them meets the other lanes on a bank. The grant
      // bound depends on it.
      if (lane >= GGU_FIRST && lane < GGU_FIRST + 4) begin : g_ggu
        assert property (@(posedge clk) disable iff (!rst_n)
                         lane_req_valid[lane] |-> !lane_req_write[lane]
                             && (lane_req_addr[lane*AW+:2] == 2'(lane - GGU_FIRST)))
        else $error("Gaussian lane %0d off its banks", lane);
      end

      // BANK EXCLUSIVITY
      assert property (@(posedge clk) disable iff (!rst_n)
                       accept && (bank < BANKS) |-> !bank_busy[bank])
      else $error("lane %0d accepted on a busy bank", lane);

      for (other = lane + 1; other < LANES; other = other + 1) begin : g_other
        assert property (@(posedge clk) disable iff (!rst_n)
                         accept && lane_req_valid[other] && lane_req_ready[other] && (bank < BANKS)
                         |-> lane_bank[other*BW+:BW] != bank)
        else $error("lanes %0d and %0d accepted on one bank", lane, other);
      end
    end
  endgenerate

endmodule

bind bw_spm bw_spm_chk #(
    .LANES    (LANES),
    .GGU_FIRST(BW_LANE_GGU)
) u_bw_spm_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .lane_req_valid(lane_req_valid),
    .lane_req_ready(lane_req_ready),
    .lane_req_write(lane_req_write),
    .lane_req_addr (lane_req_addr),
    .lane_req_wdata(lane_req_wdata),
    .lane_req_wstrb(lane_req_wstrb),
    .lane_rsp_valid(lane_rsp_valid),
    .lane_bank     (lane_bank),
    .bank_busy     (bank_busy)
);
