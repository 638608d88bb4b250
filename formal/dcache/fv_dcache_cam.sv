// Proof harness for the depth-cache lookup and lag at four entries.
module fv_dcache_cam (
    input logic clk,
    input logic sig_valid,
    input logic [3:0] sig_data,  // four signature bits keep the proof small
    input logic sig_null,
    input logic commit_valid,
    input logic commit_null,
    input logic win_ready,
    input logic [5:0] ham_thresh
);
  logic rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  logic [16:0] sig_count = '0;
  logic [16:0] commit_count = '0;
  logic sig_ready;
  logic commit_ready;
  logic win_valid;
  logic win_hit;
  logic [7:0] win_start;

  bw_dcache_cam #(
      .ENTRIES (4),
      .QUEUE_AW(5),
      .RING_AW (2)
  ) dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .flush        (1'b0),
      .lag          (8'd2),
      .ham_thresh   (ham_thresh),
      .hyps         (9'd64),
      .log2r        (2'd2),
      .invd_scale   (32'h3F80_0000),
      .invd_offset  (32'h0000_0000),
      .sig_valid    (sig_valid),
      .sig_ready    (sig_ready),
      .sig_data     ({28'd0, sig_data}),
      .sig_seq      (sig_count),
      .sig_null     (sig_null),
      .fault_pending(1'b0),
      .commit_valid (commit_valid),
      .commit_ready (commit_ready),
      .commit_seq   (commit_count),
      .commit_depth (32'h3F80_0000),
      .commit_null  (commit_null),
      .win_valid    (win_valid),
      .win_ready    (win_ready),
      .win_hit      (win_hit),
      .win_start    (win_start),
      .perf_lookup  (),
      .perf_hit     ()
  );

  // Commits never run ahead of lookups, as the decode rule guarantees.
  always @(posedge clk) begin
    if (rst_n) begin
      if (sig_valid && sig_ready) sig_count <= sig_count + 17'd1;
      if (commit_valid && commit_ready) commit_count <= commit_count + 17'd1;
      assume (!commit_valid || commit_count < sig_count);
      assume (ham_thresh == $past(ham_thresh));
      if (win_valid && win_hit) assert ({1'b0, win_start} + 9'd16 <= 9'd64);
    end
  end

endmodule
