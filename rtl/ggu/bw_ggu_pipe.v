// One Gaussian conversion pipeline: eight stages of sixteen cycles each.
module bw_ggu_pipe #(
    parameter HAS_SH23 = 1
) (
    input  wire          clk,
    input  wire          rst_n,
    input  wire          en,
    input  wire          flush,
    input  wire [   3:0] phase,      // local phase, stages shift after 15
    input  wire          in_valid,
    input  wire [1090:0] in_item,    // {row, pix, depth, y, x}
    input  wire [  31:0] inv_fx,
    input  wire [  31:0] inv_fy,
    input  wire [  64:0] neg_cx,
    input  wire [  64:0] neg_cy,
    input  wire [ 287:0] rot,
    input  wire [ 194:0] trans,
    input  wire          cam_nan,
    input  wire [ 368:0] view,
    input  wire [  31:0] thresh,
    input  wire [   1:0] degree,
    output reg           out_valid,
    output reg  [1087:0] out_rec,
    output reg  [1439:0] out_sh,     // FP32 SH 3 to 47, rounded to odd
    output reg  [  16:0] out_pix,
    output reg           out_fault,
    output wire          busy
);

  // Each module uses only some of the shared FP constants.
  `include "bw_fp.vh"

  // The reciprocal takes the norm seed in phase 3 and the sigmoid sum once the
  // exponential and the add are done. A sigmoid that returns after phase 14 is
  // written straight into stage 2, where its Gaussian is by then.
  localparam integer SIGMOID_DONE = BW_FP32_EXP_LAT + BW_FP32_ADD_LAT + BW_FP32_RECIP_LAT;
  localparam SIGMOID_LATE = (SIGMOID_DONE > 14);
  localparam integer SIGMOID_WRAP = SIGMOID_DONE % 16;
  localparam [3:0] SIGMOID_PHASE = SIGMOID_WRAP[3:0];

  wire shift = en && (phase == 4'd15);

  genvar i;
  genvar j;

  // STAGE 1: BACK-PROJECTION, QUATERNION, OPACITY
  reg           s1_valid;
  reg  [   8:0] s1_y;
  reg  [  31:0] s1_depth;
  reg  [  16:0] s1_pix;
  /* verilator lint_off UNUSEDSIGNAL */
  reg  [1023:0] s1_row;  // values 24 to 31 of word 1 are not part of the row
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ 859:0] s1_products;
  wire [   5:0] s1_signs;
  wire [  83:0] s1_norm;
  wire          s1_degenerate;
  wire [  31:0] s1_seed_a;
  wire [   6:0] s1_lead;
  wire [   1:0] newton_load;
  wire [  47:0] newton_n;
  wire [  24:0] newton_seed;
  wire [  48:0] newton_step;
  wire [  72:0] newton_product;
  wire          s1_depth_nan = (s1_depth[30:23] == 8'hFF);

  bw_ggu_quat u_quat (
      .clk       (clk),
      .en        (en),
      .quat      (s1_row[63:0]),
      .thresh    (thresh),
      .products  (s1_products),
      .signs     (s1_signs),
      .squared   (s1_norm),
      .degenerate(s1_degenerate)
  );

  wire [31:0] logit;
  wire [31:0] exp_y;
  wire [31:0] sum_y;
  wire [31:0] sig_y;
  wire        exp_valid;
  wire        sum_valid;
  wire        sig_valid;
  reg  [31:0] s1_opacity;

  wire [ 3:0] seed_issue;
  wire [31:0] recip_a;

  bw_ggu_norm u_norm (
      .clk        (clk),
      .rst_n      (rst_n),
      .en         (en),
      .phase      (phase),
      .norm       (s1_norm),
      .seed_valid (seed_issue),
      .seed_a     (s1_seed_a),
      .seed_y     (sig_y),
      .lead       (s1_lead),
      .newton_load(newton_load),
      .big_n      (newton_n),
      .seed       (newton_seed),
      .product    (newton_product),
      .step       (newton_step)
  );

  // The logit is widened and negated as the Gaussian enters, so the
  // exponential starts from a register.
  reg [31:0] s1_negated_logit;

  bw_fp16_to_fp32 u_widen (
      .a(in_item[194:179]),  // row bits 127 to 112
      .y(logit)
  );

  bw_fp32_exp u_exp (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (en),
      .in_valid (phase == 4'd0),
      .a        (s1_negated_logit),
      .out_valid(exp_valid),
      .y        (exp_y)
  );

  bw_fp32_add u_add (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (en),
      .in_valid (exp_valid),
      .a        (32'h3F80_0000),
      .b        (exp_y),
      .out_valid(sum_valid),
      .y        (sum_y)
  );

  generate
    for (i = 0; i < 4; i = i + 1) begin : g_recip_a
      assign recip_a[8*i+:8] = seed_issue[i] ? s1_seed_a[8*i+:8] : sum_y[8*i+:8];
    end
  endgenerate

  bw_fp32_recip u_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (en),
      .in_valid (sum_valid | seed_issue[0]),
      .a        (recip_a),
      .out_valid(sig_valid),
      .y        (sig_y)
  );

  wire sigmoid_done = en && sig_valid && (phase == SIGMOID_PHASE);

  always @(posedge clk) begin
    if (sigmoid_done && !SIGMOID_LATE) s1_opacity <= sig_y;
  end

  // STAGE 2: EXTRINSICS, DIVISION
  reg          s2_valid;
  reg          s2_nan;
  reg  [859:0] s2_products;
  reg  [  5:0] s2_signs;
  reg  [  6:0] s2_lead;
  reg          s2_degenerate;
  reg  [ 31:0] s2_opacity;
  reg  [ 47:0] s2_scale;
  reg  [767:0] s2_sh;
  reg  [ 16:0] s2_pix;
  wire [ 95:0] s2_position;
  wire [368:0] s2_quotient;

  // The position chain of stage 1 and stage 2 shares one multiply-add.
  bw_ggu_position u_position (
      .clk     (clk),
      .rst_n   (rst_n),
      .en      (en),
      .phase   (phase),
      .in_x    (in_item[8:0]),
      .y       (s1_y),
      .depth   (s1_depth),
      .inv_fx  (inv_fx),
      .inv_fy  (inv_fy),
      .neg_cx  (neg_cx),
      .neg_cy  (neg_cy),
      .rot     (rot),
      .trans   (trans),
      .nan_out (s2_nan),
      .position(s2_position)
  );

  bw_ggu_local u_local (
      .clk           (clk),
      .rst_n         (rst_n),
      .en            (en),
      .phase         (phase),
      .products      (s2_products),
      .signs         (s2_signs),
      .lead          (s2_lead),
      .newton_load   (newton_load),
      .newton_n      (newton_n),
      .newton_seed   (newton_seed),
      .newton_step   (newton_step),
      .newton_product(newton_product),
      .local_rot     (s2_quotient)
  );

  localparam [368:0] IDENTITY = {
    41'h080_0000_0000, 123'd0, 41'h080_0000_0000, 123'd0, 41'h080_0000_0000
  };

  // STAGE 3: WORLD ROTATION
  reg          s3_valid;
  reg  [ 95:0] s3_position;
  reg  [368:0] s3_local;
  reg          s3_degenerate;
  reg  [ 31:0] s3_opacity;
  reg  [ 47:0] s3_scale;
  reg  [767:0] s3_sh;
  reg  [ 16:0] s3_pix;
  wire [368:0] s3_world;

  bw_ggu_rot u_rot (
      .clk      (clk),
      .en       (en),
      .phase    (phase),
      .view     (view),
      .local_rot(s3_local),
      .world    (s3_world)
  );

  // STAGE 4: COVARIANCE, BAND 2
  reg          s4_valid;
  reg  [ 95:0] s4_position;
  reg  [368:0] s4_world;
  reg          s4_degenerate;
  reg  [ 31:0] s4_opacity;
  reg  [ 47:0] s4_scale;
  reg  [767:0] s4_sh;
  reg  [ 16:0] s4_pix;
  wire [191:0] s4_cov;
  wire [368:0] s4_d1;

  // band 1 is R in the order (y, z, x)
  localparam [11:0] PERM = {4'd0, 4'd2, 4'd1};
  generate
    for (i = 0; i < 3; i = i + 1) begin : g_d1_row
      for (j = 0; j < 3; j = j + 1) begin : g_d1_col
        localparam integer SOURCE = 3 * {28'd0, PERM[4*i+:4]} + {28'd0, PERM[4*j+:4]};
        assign s4_d1[41*(3*i+j)+:41] = s4_world[41*SOURCE+:41];
      end
    end
  endgenerate

  // With bands 2 and 3 built, the products R_ik R_jk come from band 2.
  wire [245:0] sigma_pairs;

  bw_ggu_cov #(
      .SHARED(HAS_SH23 != 0)
  ) u_cov (
      .clk  (clk),
      .en   (en),
      .phase(phase),
      .world(s4_world),
      .scale(s4_scale),
      .pairs(sigma_pairs),
      .cov  (s4_cov)
  );

  // STAGES 5 TO 8
  reg         s5_valid;
  reg [ 95:0] s5_position;
  reg [191:0] s5_cov;
  reg [368:0] s5_d1;
  reg         s5_degenerate;
  reg [ 31:0] s5_opacity;
  reg [767:0] s5_sh;
  reg [ 16:0] s5_pix;

  reg         s6_valid;
  reg [ 95:0] s6_position;
  reg [191:0] s6_cov;
  reg         s6_degenerate;
  reg [ 31:0] s6_opacity;
  reg [767:0] s6_sh;
  reg [ 16:0] s6_pix;

  reg         s7_valid;
  reg [ 95:0] s7_position;
  reg [191:0] s7_cov;
  reg         s7_degenerate;
  reg [ 31:0] s7_opacity;
  reg [ 47:0] s7_band0;
  reg [ 16:0] s7_pix;

  reg         s8_valid;
  reg [ 95:0] s8_position;
  reg [191:0] s8_cov;
  reg         s8_degenerate;
  reg [ 31:0] s8_opacity;
  reg [ 47:0] s8_band0;
  reg [ 16:0] s8_pix;

  // SH CHAIN
  // Band 2, band 3 and the SH rotation each issue in 15 phases of their own and
  // finish a fixed latency later, so each runs on the phase counter delayed by
  // the latencies before it. Each takes its operands in its own phase 15, the one
  // cycle between the last result of one Gaussian and the first of the next.
  `include "bw_ggu_wigner.vh"

  localparam [3:0] BAND3_DELAY = BW_GGU_WIGNER_LAT;
  localparam [3:0] SHROT_DELAY = BW_GGU_WIGNER_LAT + BW_GGU_WIGNER_LAT;
  localparam [3:0] SHROT_LAT = 4'd6;
  localparam [3:0] BAND3_LOAD = BAND3_DELAY - 4'd1;
  localparam [3:0] SHROT_LOAD = SHROT_DELAY - 4'd1;
  localparam [3:0] SH_DONE = SHROT_DELAY + SHROT_LAT - 4'd1;

  wire [   3:0] shrot_phase = phase - SHROT_DELAY;
  wire [ 999:0] d2;
  wire [1910:0] d3;
  reg  [ 368:0] band3_d1;
  reg  [ 999:0] band3_d2;
  reg  [ 368:0] shrot_d1;
  reg  [ 999:0] shrot_d2;
  reg  [1910:0] shrot_d3;
  reg  [ 719:0] shrot_sh;
  wire [ 719:0] rotated;
  wire [1439:0] rotated_wide;

  generate
    if (HAS_SH23 != 0) begin : g_sh23
      wire [   3:0] band3_phase = phase - BAND3_DELAY;
      wire [1024:0] band3_wide;
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ 245:0] band3_pairs;
      /* verilator lint_on UNUSEDSIGNAL */

      // band 3 reads D^2 in 41-bit slots, sign extended
      for (i = 0; i < 25; i = i + 1) begin : g_d2_wide
        assign band3_wide[41*i+:41] = {band3_d2[40*i+39], band3_d2[40*i+:40]};
      end

      bw_ggu_wigner #(
          .BAND(2)
      ) u_band2 (
          .clk   (clk),
          .rst_n (rst_n),
          .en    (en),
          .phase (phase),
          .r1    (s4_d1),
          .prev  ({656'd0, s4_d1}),
          .matrix(d2),
          .pairs (sigma_pairs)
      );

      bw_ggu_wigner #(
          .BAND(3)
      ) u_band3 (
          .clk   (clk),
          .rst_n (rst_n),
          .en    (en),
          .phase (band3_phase),
          .r1    (band3_d1),
          .prev  (band3_wide),
          .matrix(d3),
          .pairs (band3_pairs)
      );
    end else begin : g_no_sh23
      assign d2 = 1000'd0;
      assign d3 = 1911'd0;
      assign sigma_pairs = 246'd0;
    end
  endgenerate

  // The band 3 operands of a Gaussian are loaded in its stage 5 and the SH
  // rotation operands in its stage 6. D^1 and D^2 pass from one to the other
  // when band 3 loads the next Gaussian, and they hold to phase 6 of stage 7,
  // one cycle after the last band 2 row of the SH rotation issues. These loads
  // fit a band latency of 7 or 8 only.
  always @(posedge clk) begin
    if (en && phase == BAND3_LOAD) begin
      band3_d1 <= s5_d1;
      band3_d2 <= d2;
      shrot_d1 <= band3_d1;
      shrot_d2 <= band3_d2;
    end
    if (en && phase == SHROT_LOAD) begin
      shrot_d3 <= d3;
      shrot_sh <= s6_sh[767:48];
    end
  end

  bw_ggu_shrot #(
      .HAS_SH23(HAS_SH23)
  ) u_shrot (
      .clk    (clk),
      .rst_n  (rst_n),
      .en     (en),
      .phase  (shrot_phase),
      .degree (degree),
      .sh_in  (shrot_sh),
      .d1     (shrot_d1),
      .d2     (shrot_d2),
      .d3     (shrot_d3),
      .sh_out (rotated),
      .sh_wide(rotated_wide)
  );

  // The rotated bands of a Gaussian are complete in its stage 8, in phase
  // SH_DONE, after the collector has read the record of the one before.
  always @(posedge clk) begin
    if (en && phase == SH_DONE) begin
      out_rec[1087:368] <= rotated;
      out_sh            <= rotated_wide;
    end
  end

  // STAGE VALIDS
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid  <= 1'b0;
      s2_valid  <= 1'b0;
      s3_valid  <= 1'b0;
      s4_valid  <= 1'b0;
      s5_valid  <= 1'b0;
      s6_valid  <= 1'b0;
      s7_valid  <= 1'b0;
      s8_valid  <= 1'b0;
      out_valid <= 1'b0;
    end else if (flush) begin
      s1_valid  <= 1'b0;
      s2_valid  <= 1'b0;
      s3_valid  <= 1'b0;
      s4_valid  <= 1'b0;
      s5_valid  <= 1'b0;
      s6_valid  <= 1'b0;
      s7_valid  <= 1'b0;
      s8_valid  <= 1'b0;
      out_valid <= 1'b0;
    end else if (shift) begin
      s1_valid  <= in_valid;
      s2_valid  <= s1_valid;
      s3_valid  <= s2_valid;
      s4_valid  <= s3_valid;
      s5_valid  <= s4_valid;
      s6_valid  <= s5_valid;
      s7_valid  <= s6_valid;
      s8_valid  <= s7_valid;
      out_valid <= s8_valid;
    end
  end

  assign busy = s1_valid | s2_valid | s3_valid | s4_valid | s5_valid | s6_valid | s7_valid |
      s8_valid | out_valid;

  // STAGE DATA
  always @(posedge clk) begin
    if (sigmoid_done && SIGMOID_LATE) s2_opacity <= sig_y;
    if (shift) begin
      s1_y             <= in_item[17:9];
      s1_depth         <= in_item[49:18];
      s1_pix           <= in_item[66:50];
      s1_row           <= in_item[1090:67];
      s1_negated_logit <= {~logit[31], logit[30:0]};

      s2_nan           <= cam_nan | s1_depth_nan;
      s2_products      <= s1_products;
      s2_signs         <= s1_signs;
      s2_lead          <= s1_lead;
      s2_degenerate    <= s1_degenerate;
      if (!SIGMOID_LATE) s2_opacity <= s1_opacity;
      s2_scale       <= s1_row[111:64];
      s2_sh          <= s1_row[895:128];
      s2_pix         <= s1_pix;

      s3_position    <= s2_position;
      s3_local       <= s2_degenerate ? IDENTITY : s2_quotient;
      s3_degenerate  <= s2_degenerate;
      s3_opacity     <= s2_opacity;
      s3_scale       <= s2_scale;
      s3_sh          <= s2_sh;
      s3_pix         <= s2_pix;

      s4_position    <= s3_position;
      s4_world       <= s3_world;
      s4_degenerate  <= s3_degenerate;
      s4_opacity     <= s3_opacity;
      s4_scale       <= s3_scale;
      s4_sh          <= s3_sh;
      s4_pix         <= s3_pix;

      s5_position    <= s4_position;
      s5_cov         <= s4_cov;
      s5_d1          <= s4_d1;
      s5_degenerate  <= s4_degenerate;
      s5_opacity     <= s4_opacity;
      s5_sh          <= s4_sh;
      s5_pix         <= s4_pix;

      s6_position    <= s5_position;
      s6_cov         <= s5_cov;
      s6_degenerate  <= s5_degenerate;
      s6_opacity     <= s5_opacity;
      s6_sh          <= s5_sh;
      s6_pix         <= s5_pix;

      s7_position    <= s6_position;
      s7_cov         <= s6_cov;
      s7_degenerate  <= s6_degenerate;
      s7_opacity     <= s6_opacity;
      s7_band0       <= s6_sh[47:0];
      s7_pix         <= s6_pix;

      s8_position    <= s7_position;
      s8_cov         <= s7_cov;
      s8_degenerate  <= s7_degenerate;
      s8_opacity     <= s7_opacity;
      s8_band0       <= s7_band0;
      s8_pix         <= s7_pix;

      out_rec[367:0] <= {s8_band0, s8_opacity, s8_cov, s8_position};
      out_pix        <= s8_pix;
      out_fault      <= s8_degenerate;
    end
  end

endmodule
