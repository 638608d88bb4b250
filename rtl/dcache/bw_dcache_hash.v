// Signature hash: hyperplane table and one hyperplane-slice dot product per cycle.
module bw_dcache_hash (
    input          clk,
    input          rst_n,
    input          flush,
    // verilator lint_off UNUSEDSIGNAL
    input  [  5:0] sig_k,         // 32 wraps to 0 in five bits, so the last plane is still K - 1
    // verilator lint_on UNUSEDSIGNAL
    input  [  3:0] slices,
    input          hyp_wr_valid,
    input  [  8:0] hyp_wr_addr,
    input  [255:0] hyp_wr_data,
    input          slice_valid,
    output         slice_ready,
    input  [511:0] slice_data,
    input          slice_last,
    input  [ 16:0] slice_seq,
    input          slice_null,
    output         sig_valid,
    input          sig_ready,
    output [ 31:0] sig_data,
    output [ 16:0] sig_seq,
    output         sig_null
);
  `include "bw_defs.vh"
  `include "bw_fp.vh"

  localparam DOT_LAT = 1 + BW_FP16_MAC_LAT + 5 * BW_FP32_ADD_LAT;  // table register, then the dot product
  localparam TAG_LEN = DOT_LAT + BW_FP32_ADD_LAT;
  localparam TAG_W = 1 + 1 + 5 + 1 + 1 + 17;  // valid, null, k, first slice, last slice, seq
  localparam OUT_DEPTH = 4;
  localparam OUT_W = 32 + 17 + 1;

  // TABLE
  wire [255:0] table_even;
  wire [255:0] table_odd;
  wire [7:0] table_rd_addr;
  wire table_rd;

  bw_ram_1r1w #(
      .DEPTH(256),
      .WIDTH(256)
  ) u_table_even (
      .clk    (clk),
      .wr_en  (hyp_wr_valid & ~hyp_wr_addr[0]),
      .wr_addr(hyp_wr_addr[8:1]),
      .wr_data(hyp_wr_data),
      .rd_en  (table_rd),
      .rd_addr(table_rd_addr),
      .rd_data(table_even)
  );

  bw_ram_1r1w #(
      .DEPTH(256),
      .WIDTH(256)
  ) u_table_odd (
      .clk    (clk),
      .wr_en  (hyp_wr_valid & hyp_wr_addr[0]),
      .wr_addr(hyp_wr_addr[8:1]),
      .wr_data(hyp_wr_data),
      .rd_en  (table_rd),
      .rd_addr(table_rd_addr),
      .rd_data(table_odd)
  );

  // SLICE SWEEP
  reg busy;
  reg [4:0] sweep_k;
  reg [2:0] sweep_s;
  reg sweep_first;
  reg sweep_last;
  reg sweep_null;
  reg [16:0] sweep_seq;
  reg [511:0] sweep_data;
  reg [2:0] slice_index;  // slice of the current pixel
  reg [2:0] pixels_pending;  // pixels accepted and not yet in the output queue
  reg [2:0] out_count;

  wire sweep_end = busy & (sweep_null | (sweep_k == sig_k[4:0] - 5'd1));
  wire credit_ok = ({1'b0, pixels_pending} + {1'b0, out_count}) < OUT_DEPTH;
  assign slice_ready = ~flush & (~busy | sweep_end) & ((slice_index != 3'd0) | credit_ok);
  wire slice_take = slice_valid & slice_ready;
  wire pixel_start = slice_take & (slice_index == 3'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      slice_index <= 3'd0;
      sweep_k <= 5'd0;
    end else if (flush) begin
      busy <= 1'b0;
      slice_index <= 3'd0;
      sweep_k <= 5'd0;
    end else begin
      if (slice_take) begin
        busy <= 1'b1;
        sweep_k <= 5'd0;
        slice_index <= (slice_last | slice_null) ? 3'd0 : slice_index + 3'd1;
      end else if (sweep_end) begin
        busy <= 1'b0;
      end else if (busy) begin
        sweep_k <= sweep_k + 5'd1;
      end
    end
  end

  always @(posedge clk) begin
    if (slice_take) begin
      sweep_s <= slice_index;
      sweep_first <= slice_index == 3'd0;
      sweep_last <= slice_last;
      sweep_null <= slice_null;
      sweep_seq <= slice_seq;
      sweep_data <= slice_data;
    end
  end

  // TABLE READ
  // verilator lint_off UNUSEDSIGNAL
  wire [8:0] row_base = sweep_k * slices;  // at most 31 x 8
  // verilator lint_on UNUSEDSIGNAL
  assign table_rd_addr = row_base[7:0] + {5'd0, sweep_s};
  assign table_rd = busy & ~sweep_null;

  // The table words are registered once more before the multipliers, off the macro output mux.
  reg [511:0] table_q;
  reg [511:0] feature_d;
  reg [511:0] feature_q;
  reg table_valid;
  reg dot_in_valid;
  always @(posedge clk) begin
    feature_d <= sweep_data;
    feature_q <= feature_d;
    table_q   <= {table_odd, table_even};
  end
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      table_valid  <= 1'b0;
      dot_in_valid <= 1'b0;
    end else begin
      table_valid  <= table_rd & ~flush;
      dot_in_valid <= table_valid & ~flush;
    end
  end

  wire dot_valid;
  wire [31:0] dot_value;
  bw_dcache_dot u_dot (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (dot_in_valid),
      .a        (table_q),
      .b        (feature_q),
      .out_valid(dot_valid),
      .y        (dot_value)
  );

  // TAG PIPE
  reg [TAG_W-1:0] tag_pipe[0:TAG_LEN];
  wire [TAG_W-1:0] tag_issue = {busy, sweep_null, sweep_k, sweep_first, sweep_last, sweep_seq};
  integer stage;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (stage = 0; stage <= TAG_LEN; stage = stage + 1) tag_pipe[stage] <= {TAG_W{1'b0}};
    end else if (flush) begin
      for (stage = 0; stage <= TAG_LEN; stage = stage + 1) tag_pipe[stage] <= {TAG_W{1'b0}};
    end else begin
      tag_pipe[0] <= tag_issue;
      for (stage = 1; stage <= TAG_LEN; stage = stage + 1) tag_pipe[stage] <= tag_pipe[stage-1];
    end
  end

  // SLICE ACCUMULATION
  // The running sum is read a cycle ahead of the adder. The same hyperplane comes back K cycles
  // later, and K >= 8 leaves room for the adder's latency plus this cycle.
  // verilator lint_off UNUSEDSIGNAL
  wire [TAG_W-1:0] tag_before = tag_pipe[DOT_LAT-1];
  // verilator lint_on UNUSEDSIGNAL
  wire [4:0] before_k = tag_before[TAG_W-3:TAG_W-7];
  wire before_first = tag_before[18];
  reg [31:0] accum[0:31];
  reg [31:0] accum_in;
  wire [31:0] accum_value;

  always @(posedge clk) accum_in <= before_first ? 32'h0000_0000 : accum[before_k];

  bw_fp32_add u_accum (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (dot_valid),
      .a        (accum_in),
      .b        (dot_value),
      .out_valid(),
      .y        (accum_value)
  );

  wire [TAG_W-1:0] tag_out = tag_pipe[TAG_LEN];
  wire out_item = tag_out[TAG_W-1];
  wire out_null = tag_out[TAG_W-2];
  wire [4:0] out_k = tag_out[TAG_W-3:TAG_W-7];
  wire out_last = tag_out[17];
  wire [16:0] out_seq = tag_out[16:0];

  always @(posedge clk) begin
    if (out_item & ~out_null) accum[out_k] <= accum_value;
  end

  // SIGNATURE BITS
  wire value_nan = (accum_value[30:23] == 8'hFF) & (accum_value[22:0] != 23'd0);
  wire value_nonneg = ~value_nan & (~accum_value[31] | (accum_value[30:0] == 31'd0));
  reg [31:0] sig_bits;
  wire [31:0] sig_next = sig_bits | ({31'd0, value_nonneg} << out_k);
  wire sig_done = out_item & ~out_null & out_last & (out_k == sig_k[4:0] - 5'd1);
  wire null_done = out_item & out_null;
  wire push = sig_done | null_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) sig_bits <= 32'd0;
    else if (flush | sig_done) sig_bits <= 32'd0;
    else if (out_item & ~out_null & out_last) sig_bits <= sig_next;
  end

  // OUTPUT QUEUE
  reg [OUT_W-1:0] out_queue[0:OUT_DEPTH-1];
  reg [1:0] out_wr;
  reg [1:0] out_rd;
  wire pop = sig_valid & sig_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_wr <= 2'd0;
      out_rd <= 2'd0;
      out_count <= 3'd0;
      pixels_pending <= 3'd0;
    end else if (flush) begin
      out_wr <= 2'd0;
      out_rd <= 2'd0;
      out_count <= 3'd0;
      pixels_pending <= 3'd0;
    end else begin
      if (push) out_wr <= out_wr + 2'd1;
      if (pop) out_rd <= out_rd + 2'd1;
      out_count <= out_count + {2'd0, push} - {2'd0, pop};
      pixels_pending <= pixels_pending + {2'd0, pixel_start} - {2'd0, push};
    end
  end

  always @(posedge clk) begin
    if (push) out_queue[out_wr] <= {null_done ? 32'd0 : sig_next, out_seq, null_done};
  end

  assign sig_valid = out_count != 3'd0;
  assign sig_data  = out_queue[out_rd][OUT_W-1:18];
  assign sig_seq   = out_queue[out_rd][17:1];
  assign sig_null  = out_queue[out_rd][0];

endmodule
