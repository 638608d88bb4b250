// Squared feature distance of one pixel to the probes on 32 FP32 lanes.
module bw_tile_dist (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         in_valid,
    input  wire [  3:0] in_probe,
    input  wire         in_first,   // slice 0
    input  wire         in_last,    // slice S - 1
    input  wire [511:0] in_pixel,
    input  wire [511:0] in_ref,
    output wire         out_valid,
    output wire [  3:0] out_probe,
    output wire [ 31:0] out_dist,
    output wire         busy
);

  `include "bw_fp.vh"

  localparam TREE_LAT = BW_FP32_MUL_LAT + BW_FP32_FMA_LAT + 4 * BW_FP32_ADD_LAT;
  localparam FRONT_LAT = 1 + BW_FP32_ADD_LAT + TREE_LAT;
  localparam ML = BW_FP32_MUL_LAT;

  // LANE DIFFERENCES
  wire [31:0] diff[0:31];
  // The tree takes the valid of its left input only.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] diff_valid;

  // Widened operands are registered ahead of the subtraction.
  reg in_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_valid_q <= 1'b0;
    else in_valid_q <= in_valid;
  end

  genvar l;
  generate
    for (l = 0; l < 32; l = l + 1) begin : g_lane
      wire [31:0] pixel_f;
      wire [31:0] ref_f;

      bw_fp16_to_fp32 u_pixel (
          .a(in_pixel[16*l+:16]),
          .y(pixel_f)
      );

      bw_fp16_to_fp32 u_ref (
          .a(in_ref[16*l+:16]),
          .y(ref_f)
      );

      reg [31:0] pixel_q;
      reg [31:0] ref_q;

      always @(posedge clk) begin
        pixel_q <= pixel_f;
        ref_q   <= {~ref_f[31], ref_f[30:0]};
      end

      bw_fp32_add u_diff (
          .clk      (clk),
          .rst_n    (rst_n),
          .en       (1'b1),
          .in_valid (in_valid_q),
          .a        (pixel_q),
          .b        (ref_q),
          .out_valid(diff_valid[l]),
          .y        (diff[l])
      );
    end
  endgenerate

  // SQUARES OF LANE PAIRS
  // Lane 2j is squared and rounded, and the square of lane 2j + 1 is fused
  // into it. Lane 2j + 1 waits in registers while the first square forms.
  wire [31:0] even_square[0:15];
  wire [15:0] even_valid;
  wire [31:0] level1[0:15];
  wire [15:0] v1;

  genvar n;
  generate
    for (n = 0; n < 16; n = n + 1) begin : g_pair
      reg [31:0] odd_delay[0:ML-1];
      integer d;

      always @(posedge clk) begin
        odd_delay[0] <= diff[2*n+1];
        for (d = 1; d < ML; d = d + 1) odd_delay[d] <= odd_delay[d-1];
      end

      bw_fp32_mul u_square (
          .clk      (clk),
          .rst_n    (rst_n),
          .en       (1'b1),
          .in_valid (diff_valid[2*n]),
          .a        (diff[2*n]),
          .b        (diff[2*n]),
          .out_valid(even_valid[n]),
          .y        (even_square[n])
      );

      bw_fp32_fma u_pair (
          .clk      (clk),
          .rst_n    (rst_n),
          .en       (1'b1),
          .in_valid (even_valid[n]),
          .a        (odd_delay[ML-1]),
          .b        (odd_delay[ML-1]),
          .c        (even_square[n]),
          .out_valid(v1[n]),
          .y        (level1[n])
      );
    end
  endgenerate

  // REDUCTION TREE
  wire [31:0] level2[0:7];
  wire [31:0] level3[0:3];
  wire [31:0] level4[0:1];
  wire [31:0] slice_sum;
  wire [7:0] v2;
  wire [3:0] v3;
  wire [1:0] v4;
  /* verilator lint_on UNUSEDSIGNAL */
  wire v5;

  generate
    for (n = 0; n < 8; n = n + 1) begin : g_level2
      bw_fp32_add u_add (
          .clk      (clk),
          .rst_n    (rst_n),
          .en       (1'b1),
          .in_valid (v1[2*n]),
          .a        (level1[2*n]),
          .b        (level1[2*n+1]),
          .out_valid(v2[n]),
          .y        (level2[n])
      );
    end
    for (n = 0; n < 4; n = n + 1) begin : g_level3
      bw_fp32_add u_add (
          .clk      (clk),
          .rst_n    (rst_n),
          .en       (1'b1),
          .in_valid (v2[2*n]),
          .a        (level2[2*n]),
          .b        (level2[2*n+1]),
          .out_valid(v3[n]),
          .y        (level3[n])
      );
    end
    for (n = 0; n < 2; n = n + 1) begin : g_level4
      bw_fp32_add u_add (
          .clk      (clk),
          .rst_n    (rst_n),
          .en       (1'b1),
          .in_valid (v3[2*n]),
          .a        (level3[2*n]),
          .b        (level3[2*n+1]),
          .out_valid(v4[n]),
          .y        (level4[n])
      );
    end
  endgenerate

  bw_fp32_add u_level5 (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (v4[0]),
      .a        (level4[0]),
      .b        (level4[1]),
      .out_valid(v5),
      .y        (slice_sum)
  );

  // TAG LINE
  reg [FRONT_LAT-1:0] tag_valid;
  reg [5:0] tag[0:FRONT_LAT-1];
  integer t;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tag_valid <= {FRONT_LAT{1'b0}};
    else tag_valid <= {tag_valid[FRONT_LAT-2:0], in_valid};
  end

  always @(posedge clk) begin
    tag[0] <= {in_last, in_first, in_probe};
    for (t = 1; t < FRONT_LAT; t = t + 1) tag[t] <= tag[t-1];
  end

  wire [3:0] sum_probe = tag[FRONT_LAT-1][3:0];
  wire sum_last = tag[FRONT_LAT-1][5];

  // SLICE ACCUMULATION
  // Slices come probe-interleaved and there are at least two probes, so the
  // running sum of a probe is back at most one cycle late. Its operand is
  // picked a cycle ahead, and only a sum that lands in the cycle of the add
  // is forwarded.
  reg [31:0] running[0:15];
  reg [5:0] acc_tag[0:BW_FP32_ADD_LAT-1];  // last, valid, probe
  wire acc_valid;
  wire [31:0] acc_y;
  wire [3:0] acc_probe = acc_tag[BW_FP32_ADD_LAT-1][3:0];
  wire [3:0] next_probe = tag[FRONT_LAT-2][3:0];
  wire next_first = tag[FRONT_LAT-2][4];
  wire lands_now = acc_valid && (acc_probe == next_probe);
  wire lands_next = acc_tag[BW_FP32_ADD_LAT-2][4] && (acc_tag[BW_FP32_ADD_LAT-2][3:0] == next_probe);
  reg [31:0] previous_held;
  reg forward;
  wire [31:0] previous = forward ? acc_y : previous_held;

  always @(posedge clk) begin
    previous_held <= next_first ? 32'd0 : lands_now ? acc_y : running[next_probe];
    forward       <= !next_first && lands_next;
  end

  bw_fp32_add u_accumulate (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (v5),
      .a        (previous),
      .b        (slice_sum),
      .out_valid(acc_valid),
      .y        (acc_y)
  );

  always @(posedge clk) begin
    acc_tag[0] <= {sum_last, v5, sum_probe};
    for (t = 1; t < BW_FP32_ADD_LAT; t = t + 1) acc_tag[t] <= acc_tag[t-1];
    if (acc_valid) running[acc_probe] <= acc_y;
  end

  assign out_valid = acc_valid && acc_tag[BW_FP32_ADD_LAT-1][5];
  assign out_probe = acc_probe;
  assign out_dist = acc_y;
  assign busy = (|tag_valid) || v5 || acc_valid;

endmodule
