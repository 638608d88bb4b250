module bw_wr_chk (
    input clk,
    input rst_n,
    input idle,
    input wr_in_valid,
    input wr_in_ready,
    input wr_aw_valid,
    input wr_aw_ready,
    input [39:0] wr_aw_addr,
    input [3:0] wr_aw_len,
    input wr_w_valid,
    input wr_w_ready,
    input [255:0] wr_w_data,
    input [31:0] wr_w_strb,
    input wr_w_last,
    input wr_flush_done,
    input [7:0] writes_out,
    input [2:0] line_rank[0:7]
);

  // BURSTS HELD UNTIL ACCEPTED
  aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_aw_valid && !wr_aw_ready |=> wr_aw_valid && $stable(
      {wr_aw_addr, wr_aw_len}
  ));
  w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_w_valid && !wr_w_ready |=> wr_w_valid && $stable(
      {wr_w_data, wr_w_strb, wr_w_last}
  ));

  // BURST SHAPE
  aw_inside_line :
  assert property (@(posedge clk) disable iff (!rst_n)
    wr_aw_valid |-> wr_aw_addr[4:0] == 5'd0 && ({1'b0, wr_aw_addr[8:5]} + {1'b0, wr_aw_len}) < 5'd16);

  // FLUSH AND IDLE
  flush_after_responses :
  assert property (@(posedge clk) disable iff (!rst_n) wr_flush_done |-> writes_out == 8'd0);
  idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
    idle |-> !wr_aw_valid && !wr_w_valid && writes_out == 8'd0);

  // LINE RANKS STAY A PERMUTATION
  logic [7:0] rank_seen;
  always @(*) begin
    rank_seen = 8'd0;
    for (int l = 0; l < 8; l++) rank_seen[line_rank[l]] = 1'b1;
  end
  ranks_permutation :
  assert property (@(posedge clk) disable iff (!rst_n) rank_seen == 8'hff);

  // RESET
  logic in_reset;
  initial in_reset = 1'b0;
  always @(posedge clk) in_reset <= !rst_n;
  always @(posedge clk) begin
    if (!rst_n && in_reset) begin
      reset_quiet :
      assert (!wr_aw_valid && !wr_w_valid && !wr_flush_done && !(wr_in_valid && wr_in_ready));
    end
  end

endmodule

bind bw_wr bw_wr_chk u_chk (
    .clk(clk),
    .rst_n(rst_n),
    .idle(idle),
    .wr_in_valid(wr_in_valid),
    .wr_in_ready(wr_in_ready),
    .wr_aw_valid(wr_aw_valid),
    .wr_aw_ready(wr_aw_ready),
    .wr_aw_addr(wr_aw_addr),
    .wr_aw_len(wr_aw_len),
    .wr_w_valid(wr_w_valid),
    .wr_w_ready(wr_w_ready),
    .wr_w_data(wr_w_data),
    .wr_w_strb(wr_w_strb),
    .wr_w_last(wr_w_last),
    .wr_flush_done(wr_flush_done),
    .writes_out(writes_out),
    .line_rank(u_comb.rank)
);
