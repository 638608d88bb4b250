// Soft assignment, moment matching and representatives of an L0 or L1 tile.
module bw_tile_saes (
    input  wire          clk,
    input  wire          rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [2585:0] job_cfg,            // bandwidths, epsilon and camera only
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire          abort,
    input  wire [   3:0] slices,
    input  wire [   3:0] probe_count,
    input  wire          level1,
    input  wire [  31:0] stat_var,
    input  wire [  31:0] stat_mean,
    input  wire [  31:0] stat_std,
    input  wire          tile_start,
    // probe capture
    input  wire          probe_coord_we,
    input  wire [   3:0] probe_coord_index,
    input  wire [   4:0] probe_coord_x,
    input  wire [   4:0] probe_coord_y,
    input  wire [  16:0] probe_coord_slot,
    input  wire          probe_depth_we,
    input  wire [  31:0] probe_depth,
    input  wire          probe_rec_we,
    input  wire [  16:0] probe_rec_pix,
    input  wire [1087:0] probe_rec,
    input  wire [1535:0] probe_sh,           // FP32 SH before the record's rounding
    input  wire          probe_feat_we,
    input  wire [   6:0] probe_feat_addr,    // probe * 8 + slice
    input  wire [ 511:0] probe_feat_data,
    input  wire          probes_ready,
    // absorbed pixels
    input  wire          feat_we,
    input  wire [   2:0] feat_slice,
    input  wire [ 511:0] feat_data,
    output wire          feat_free,
    input  wire          pix_valid,
    output wire          pix_ready,
    input  wire [   4:0] pix_local_x,
    input  wire [   4:0] pix_local_y,
    input  wire [   8:0] pix_x,
    input  wire [   8:0] pix_y,
    input  wire [  16:0] pix_slot,
    output wire          alias_valid,
    input  wire          alias_ready,
    output wire [  16:0] alias_pix,
    output wire [   3:0] alias_probe,
    // representatives
    input  wire          fin_start,
    output reg           rep_valid,
    input  wire          rep_ready,
    output reg  [1087:0] rep_rec,
    output reg  [  16:0] rep_pix,
    output reg           fin_done,
    output wire          drained,            // every alias taken
    output wire          idle
);

  `include "bw_fp.vh"
  `include "bw_job.vh"
  `include "bw_ggu.vh"
  `include "bw_tile.vh"

  localparam P = BW_TILE_PROBES;
  localparam [31:0] FP32_ONE = 32'h3F80_0000;
  localparam AL = BW_FP32_ADD_LAT;
  localparam ML = BW_FP32_MUL_LAT;
  localparam LANE_AL = AL + 1;  // the lanes register every operand
  localparam LANE_ML = ML + 1;
  localparam LANE_RL = BW_FP32_RECIP_LAT + 1;
  localparam [3:0] AL4 = AL;
  localparam [6:0] AL7 = AL;
  localparam [6:0] FRONT_SPAN = {3'd0, BW_GGU_BACKPROJ_LAST} + 7'd2;
  localparam [6:0] BACK_SPAN = {3'd0, BW_GGU_EXTRINSIC_LAST} + 7'd2;
  localparam [6:0] CHAIN_SPAN = (FRONT_SPAN > BACK_SPAN) ? FRONT_SPAN : BACK_SPAN;
  localparam [6:0] POS_SPAN = (CHAIN_SPAN + 7'd1) >> 1;  // two chains take pixels in turn
  localparam LANE_DL = BW_FP32_MADD_LAT + 1;
  // nine moment products on the multiply-add, each reading its own result of the pixel before
  localparam [6:0] MOMENT_SPAN = (LANE_DL + 2 > 9) ? LANE_DL + 2 : 9;
  localparam [6:0] FIXED_SPAN = (POS_SPAN > MOMENT_SPAN) ? POS_SPAN : MOMENT_SPAN;

  // job_cfg holds for the whole job
  reg [31:0] beta_x;
  reg [31:0] beta_f;
  reg [31:0] beta_d;
  reg [31:0] epsilon;

  always @(posedge clk) begin
    beta_x  <= job_cfg[BW_JOB_BETA_X+:32];
    beta_f  <= job_cfg[BW_JOB_BETA_F+:32];
    beta_d  <= job_cfg[BW_JOB_BETA_D+:32];
    epsilon <= job_cfg[BW_JOB_EPSILON+:32];
  end

  // PROBE STORAGE
  reg [16:0] probe_slot[0:P-1];
  reg [3:0] rec_index;
  integer i;

  always @(*) begin
    rec_index = 4'd0;
    for (i = P - 1; i >= 0; i = i - 1) if (probe_slot[i] == probe_rec_pix) rec_index = i[3:0];
  end

  always @(posedge clk) begin
    if (probe_coord_we) probe_slot[probe_coord_index] <= probe_coord_slot;
  end

  // FRAME
  // A new pixel enters at most once a frame. The frame covers the feature
  // distances (S slices of max(|P|, add latency) cycles, so the slice sums of
  // a probe never overtake each other), the scans and the mixing products,
  // the serial sums on their four engines, the moment products and half the
  // span of a position chain.
  reg  [6:0] frame;
  wire [3:0] feed_width = (probe_count < AL4) ? AL4 : probe_count;
  wire [6:0] feed_cycles = {3'd0, feed_width} * {3'd0, slices};
  wire [6:0] mix_cycles = {3'd0, probe_count} + 7'd2;  // the scans and the mixing products
  wire [6:0] fold_cycles = (((({3'd0, probe_count} - 7'd1) * AL7) + 7'd3) >> 2) + 7'd1;
  wire [6:0] floor_a = (feed_cycles > mix_cycles) ? feed_cycles : mix_cycles;
  wire [6:0] floor_b = (fold_cycles > FIXED_SPAN) ? fold_cycles : FIXED_SPAN;
  wire [6:0] frame_next = (floor_a > floor_b) ? floor_a : floor_b;

  always @(posedge clk) begin
    if (tile_start) frame <= frame_next;
  end

  // FEATURE BUFFERS
  // Two pixel buffers: the next pixel's slices arrive while the current one
  // is fed to the distance datapath.
  wire [511:0] probe_slice;
  wire [511:0] pixel_slice;
  reg feeding;
  reg fill_buffer;
  reg feed_buffer;
  reg [3:0] feed_probe;
  reg [2:0] feed_slice;

  bw_ram_1r1w #(
      .DEPTH(P * BW_TILE_SLICES),
      .WIDTH(512)
  ) u_probe_features (
      .clk    (clk),
      .wr_en  (probe_feat_we),
      .wr_addr(probe_feat_addr),
      .wr_data(probe_feat_data),
      .rd_en  (feeding),
      .rd_addr({feed_probe, feed_slice}),
      .rd_data(probe_slice)
  );

  bw_ram_1r1w #(
      .DEPTH(2 * BW_TILE_SLICES),
      .WIDTH(512)
  ) u_pixel_features (
      .clk    (clk),
      .wr_en  (feat_we),
      .wr_addr({fill_buffer, feat_slice}),
      .wr_data(feat_data),
      .rd_en  (feeding),
      .rd_addr({feed_buffer, feed_slice}),
      .rd_data(pixel_slice)
  );

  assign feat_free = 1'b1;

  // ADMISSION
  reg [6:0] gap;
  reg [5:0] inflight;  // entered and not yet through the mixing products
  reg [5:0] owed;  // entered and alias not yet taken by the writer
  reg [4:0] in_slot;
  reg [44:0] info[0:31];  // slot, global y, x, local y, x
  reg [4:0] seq;
  reg fin_pending;
  localparam [4:0] Q_READY = 5'd3;

  wire live = !abort && !tile_start;
  assign pix_ready = live && (seq == Q_READY) && !fin_pending && !feeding && (gap == 7'd0) &&
      (inflight < 6'd31) && (owed < 6'd32);
  wire take = pix_valid && pix_ready;
  wire feed_last_probe = (feed_probe == feed_width - 4'd1);
  wire feed_end = feed_last_probe && ({1'b0, feed_slice} == slices - 4'd1);
  wire mix_last;
  reg  mix_valid;
  wire alias_pop = alias_valid && alias_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feeding     <= 1'b0;
      fill_buffer <= 1'b0;
      feed_buffer <= 1'b0;
      feed_probe  <= 4'd0;
      feed_slice  <= 3'd0;
      gap         <= 7'd0;
      inflight    <= 6'd0;
      owed        <= 6'd0;
      in_slot     <= 5'd0;
    end else if (!live) begin
      feeding     <= 1'b0;
      fill_buffer <= 1'b0;
      gap         <= 7'd0;
      inflight    <= 6'd0;
      owed        <= 6'd0;
      in_slot     <= 5'd0;
    end else begin
      if (gap != 7'd0) gap <= gap - 7'd1;
      inflight <= inflight + {5'd0, take} - {5'd0, mix_valid && mix_last};
      owed     <= owed + {5'd0, take} - {5'd0, alias_pop};
      if (take) begin
        feeding     <= 1'b1;
        feed_buffer <= fill_buffer;
        fill_buffer <= ~fill_buffer;
        feed_probe  <= 4'd0;
        feed_slice  <= 3'd0;
        gap         <= frame - 7'd1;
        in_slot     <= in_slot + 5'd1;
      end else if (feeding) begin
        if (feed_end) feeding <= 1'b0;
        else if (feed_last_probe) begin
          feed_probe <= 4'd0;
          feed_slice <= feed_slice + 3'd1;
        end else begin
          feed_probe <= feed_probe + 4'd1;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (take) info[in_slot] <= {pix_slot, pix_y, pix_x, pix_local_y, pix_local_x};
  end

  // DISTANCE STAGE
  reg feed_valid;
  reg [3:0] feed_probe_q;
  reg feed_first_q;
  reg feed_last_q;
  wire dist_valid;
  wire [3:0] dist_probe;
  wire [31:0] dist_value;
  reg [31:0] dist_buf[0:P-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) feed_valid <= 1'b0;
    else feed_valid <= feeding && live && (feed_probe < probe_count);
  end

  always @(posedge clk) begin
    feed_probe_q <= feed_probe;
    feed_first_q <= (feed_slice == 3'd0);
    feed_last_q  <= ({1'b0, feed_slice} == slices - 4'd1);
    if (dist_valid) dist_buf[dist_probe] <= dist_value;
  end

  bw_tile_dist u_dist (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (feed_valid),
      .in_probe (feed_probe_q),
      .in_first (feed_first_q),
      .in_last  (feed_last_q),
      .in_pixel (pixel_slice),
      .in_ref   (probe_slice),
      .out_valid(dist_valid),
      .out_probe(dist_probe),
      .out_dist (dist_value),
      .busy     ()
  );

  // LANES
  wire stream = live && (inflight != 6'd0);
  reg kernel_go;
  reg [4:0] kernel_slot;
  reg exp_go;
  reg [2:0] exp_slot;
  reg [31:0] zmin;
  reg weight_go;
  reg [3:0] weight_slot;
  reg [31:0] norm;
  reg moment_go;
  reg [3:0] moment_slot;
  reg [95:0] world;
  reg [3:0] mix_index;
  reg [3:0] mix_slot;
  reg [31:0] mix_r;
  reg [31:0] kx;
  reg [31:0] kf;

  reg cmd_valid;
  reg [2:0] cmd_op;
  reg [6:0] cmd_dst;
  reg [6:0] cmd_a;
  reg [6:0] cmd_b;
  reg [6:0] cmd_c;
  reg cmd_neg_a;
  reg cmd_abs_a;
  reg cmd_neg_b;
  reg [5:0] cmd_attr;
  reg [31:0] bcast0;
  reg [31:0] bcast1;
  reg cmd_valid_q;
  reg [2:0] cmd_op_q;
  reg [6:0] cmd_dst_q;
  reg [6:0] cmd_a_q;
  reg [6:0] cmd_b_q;
  reg [6:0] cmd_c_q;
  reg cmd_neg_a_q;
  reg cmd_abs_a_q;
  reg cmd_neg_b_q;
  reg [5:0] cmd_attr_q;
  reg [31:0] bcast0_q;
  reg [31:0] bcast1_q;

  reg [6:0] rd_sel;
  reg [5:0] rd_attr;
  reg [3:0] rd_lane;
  wire [31:0] lane_rd[0:P-1];
  wire [31:0] lane_z[0:P-1];
  wire [31:0] lane_k[0:P-1];
  wire [31:0] lane_r[0:P-1];
  wire [31:0] lane_y[0:P-1];
  wire [31:0] lane_mix[0:P-1];
  wire [P-1:0] z_ready;
  wire [P-1:0] k_ready;
  wire [P-1:0] r_ready;
  wire [P-1:0] y_ready;
  wire [P-1:0] mix_next;
  wire [P-1:0] lane_busy;
  wire [31:0] read_value = (rd_lane < P) ? lane_rd[rd_lane] : 32'd0;

  genvar g;
  generate
    for (g = 0; g < P; g = g + 1) begin : g_lane
      bw_tile_lane u_lane (
          .clk        (clk),
          .rst_n      (rst_n),
          .clear      (tile_start),
          .level1     (level1),
          .cmd_valid  (cmd_valid_q),
          .cmd_op     (cmd_op_q),
          .cmd_dst    (cmd_dst_q),
          .cmd_a      (cmd_a_q),
          .cmd_b      (cmd_b_q),
          .cmd_c      (cmd_c_q),
          .cmd_neg_a  (cmd_neg_a_q),
          .cmd_abs_a  (cmd_abs_a_q),
          .cmd_neg_b  (cmd_neg_b_q),
          .cmd_attr   (cmd_attr_q),
          .bcast0     (bcast0_q),
          .bcast1     (bcast1_q),
          .coord_we   (probe_coord_we && probe_coord_index == g),
          .coord_x    (probe_coord_x),
          .coord_y    (probe_coord_y),
          .depth_we   (probe_depth_we && probe_coord_index == g),
          .depth_data (probe_depth),
          .rec_we     (probe_rec_we && rec_index == g),
          .rec_data   (probe_rec),
          .rec_sh     (probe_sh),
          .stat_var   (stat_var),
          .scale_x    (kx),
          .scale_f    (kf),
          .kernel_go  (kernel_go),
          .kernel_x   (info[kernel_slot][4:0]),
          .kernel_y   (info[kernel_slot][9:5]),
          .kernel_dist(dist_buf[g]),
          .z_ready    (z_ready[g]),
          .z          (lane_z[g]),
          .exp_go     (exp_go),
          .exp_slot   (exp_slot),
          .z_min      (zmin),
          .k_ready    (k_ready[g]),
          .k          (lane_k[g]),
          .weight_go  (weight_go),
          .weight_slot(weight_slot),
          .norm       (norm),
          .r_ready    (r_ready[g]),
          .r          (lane_r[g]),
          .y_ready    (y_ready[g]),
          .y          (lane_y[g]),
          .moment_go  (moment_go),
          .moment_slot(moment_slot),
          .world      (world),
          .mix_next   (mix_next[g]),
          .mix_slot   (mix_slot),
          .mix_own    (lane_mix[g]),
          .mix_valid  (mix_valid),
          .mix_index  (mix_index),
          .mix_r      (mix_r),
          .rd_sel     (rd_sel),
          .rd_attr    (rd_attr),
          .rd_data    (lane_rd[g]),
          .busy       (lane_busy[g])
      );
    end
  endgenerate

  // Every lane runs the same stage timing, so lane 0 paces the stream.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [P-1:0] unused_ready = z_ready ^ k_ready ^ r_ready ^ y_ready ^ mix_next;
  /* verilator lint_on UNUSEDSIGNAL */

  // SCALAR OPERATORS
  reg sc_add_go;
  reg sc_mul_go;
  reg sc_recip_go;
  reg [31:0] sc_a;
  reg [31:0] sc_b;
  wire sc_add_done;
  wire sc_mul_done;
  wire sc_recip_done;
  wire [31:0] sc_add_y;
  wire [31:0] sc_mul_y;
  wire [31:0] sc_recip_y;
  wire sc_done = sc_add_done || sc_mul_done || sc_recip_done;
  wire [31:0] sc_y = sc_add_done ? sc_add_y : sc_mul_done ? sc_mul_y : sc_recip_y;

  bw_fp32_add u_sc_add (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (sc_add_go),
      .a        (sc_a),
      .b        (sc_b),
      .out_valid(sc_add_done),
      .y        (sc_add_y)
  );

  bw_fp32_mul u_sc_mul (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (sc_mul_go),
      .a        (sc_a),
      .b        (sc_b),
      .out_valid(sc_mul_done),
      .y        (sc_mul_y)
  );

  bw_fp32_recip u_sc_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (sc_recip_go),
      .a        (sc_a),
      .out_valid(sc_recip_done),
      .y        (sc_recip_y)
  );

  // SERIAL SUMS
  reg [319:0] k_values;
  reg [319:0] y_values;
  wire sum_done;
  wire [31:0] sum_value;
  wire depth_done;
  wire [31:0] depth_value;

  always @(*) begin
    k_values = 320'd0;
    y_values = 320'd0;
    for (i = 0; i < P; i = i + 1) begin
      k_values[32*i+:32] = lane_k[i];
      y_values[32*i+:32] = lane_y[i];
    end
  end

  bw_tile_fold u_sum (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (!live),
      .count (probe_count),
      .start (stream && k_ready[0]),
      .values(k_values),
      .done  (sum_done),
      .sum   (sum_value)
  );

  bw_tile_fold u_depth (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (!live),
      .count (probe_count),
      .start (stream && y_ready[0]),
      .values(y_values),
      .done  (depth_done),
      .sum   (depth_value)
  );

  // POSITION CHAINS
  // One chain takes a pixel every CHAIN_SPAN cycles, so two chains take
  // pixels in turn. Both have the same latency, so results stay in order.
  reg [4:0] pos_slot;
  reg pos_turn;
  wire [1:0] chain_done;
  wire [95:0] chain_value[0:1];
  wire pos_done = |chain_done;
  wire [95:0] pos_value = chain_done[1] ? chain_value[1] : chain_value[0];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [44:0] pos_info = info[pos_slot];  // global coordinates only
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pos_turn <= 1'b0;
    else if (!live) pos_turn <= 1'b0;
    else if (stream && depth_done) pos_turn <= ~pos_turn;
  end

  genvar chain;
  generate
    for (chain = 0; chain < 2; chain = chain + 1) begin : g_chain
      bw_tile_position u_position (
          .clk     (clk),
          .rst_n   (rst_n),
          .job_cfg (job_cfg),
          .start   (stream && depth_done && (pos_turn == (chain != 0))),
          .x       (pos_info[18:10]),
          .y       (pos_info[27:19]),
          .depth   (depth_value),
          .done    (chain_done[chain]),
          .position(chain_value[chain])
      );
    end
  endgenerate

  // SCANS
  // Minimum of z and winner of r, both in probe order with strict compares.
  reg min_scan;
  reg [3:0] min_lane;
  reg winner_scan;
  reg [3:0] lane;
  reg [3:0] winner;
  reg [31:0] best;
  reg alias_push;
  reg [4:0] win_slot;
  reg mix_run;
  reg [3:0] recip_pending;
  reg [2:0] pos_pending;
  wire [31:0] min_value = (min_lane < P) ? lane_z[min_lane] : 32'd0;
  wire [31:0] rd_value = (lane < P) ? lane_r[lane] : 32'd0;
  wire last_lane = (lane == probe_count - 4'd1);
  wire min_lt;
  wire rd_gt;

  bw_fp32_cmp u_cmp_lt (
      .a    (min_value),
      .b    (zmin),
      .lt   (min_lt),
      .eq   (),
      .unord()
  );

  bw_fp32_cmp u_cmp_gt (
      .a    (best),
      .b    (rd_value),
      .lt   (rd_gt),
      .eq   (),
      .unord()
  );

  assign mix_last = (mix_index == probe_count - 4'd1);
  wire [3:0] mix_pick = mix_next[0] ? 4'd0 : mix_index + 4'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      kernel_go     <= 1'b0;
      kernel_slot   <= 5'd0;
      exp_go        <= 1'b0;
      exp_slot      <= 3'd0;
      weight_go     <= 1'b0;
      weight_slot   <= 4'd0;
      moment_go     <= 1'b0;
      moment_slot   <= 4'd0;
      min_scan      <= 1'b0;
      min_lane      <= 4'd0;
      winner_scan   <= 1'b0;
      lane          <= 4'd0;
      alias_push    <= 1'b0;
      win_slot      <= 5'd0;
      pos_slot      <= 5'd0;
      mix_run       <= 1'b0;
      mix_valid     <= 1'b0;
      mix_index     <= 4'd0;
      mix_slot      <= 4'd0;
      recip_pending <= 4'd0;
      pos_pending   <= 3'd0;
    end else begin
      kernel_go <= 1'b0;
      exp_go <= 1'b0;
      weight_go <= 1'b0;
      moment_go <= 1'b0;
      alias_push <= 1'b0;
      mix_valid <= 1'b0;
      recip_pending <= recip_pending + {3'd0, sc_recip_go && seq == Q_READY} -
          {3'd0, sc_recip_done && recip_pending != 4'd0};
      pos_pending <= pos_pending + {2'd0, stream && depth_done} - {2'd0, pos_done && pos_pending != 3'd0};
      if (!live) begin
        kernel_slot <= 5'd0;
        exp_slot    <= 3'd0;
        weight_slot <= 4'd0;
        moment_slot <= 4'd0;
        min_scan    <= 1'b0;
        winner_scan <= 1'b0;
        win_slot    <= 5'd0;
        pos_slot    <= 5'd0;
        mix_run     <= 1'b0;
        mix_slot    <= 4'd0;
      end else if (stream) begin
        // distances to kernel
        if (dist_valid && dist_probe == probe_count - 4'd1) kernel_go <= 1'b1;
        if (kernel_go) kernel_slot <= kernel_slot + 5'd1;

        // minimum of z
        if (z_ready[0]) begin
          min_scan <= 1'b1;
          min_lane <= 4'd0;
        end else if (min_scan) begin
          if (min_lane == 4'd0 || min_lt) zmin <= min_value;
          min_lane <= min_lane + 4'd1;
          if (min_lane == probe_count - 4'd1) begin
            min_scan <= 1'b0;
            exp_go   <= 1'b1;
          end
        end
        if (exp_go) exp_slot <= exp_slot + 3'd1;

        // normalisation
        if (sc_recip_done) begin
          norm      <= sc_recip_y;
          weight_go <= 1'b1;
        end
        if (weight_go) weight_slot <= weight_slot + 4'd1;

        // winner and alias
        if (r_ready[0]) begin
          winner_scan <= 1'b1;
          lane        <= 4'd0;
        end else if (winner_scan) begin
          if (lane == 4'd0 || rd_gt) begin
            best   <= rd_value;
            winner <= lane;
          end
          lane <= lane + 4'd1;
          if (last_lane) begin
            winner_scan <= 1'b0;
            alias_push  <= 1'b1;
          end
        end
        if (alias_push) win_slot <= win_slot + 5'd1;

        // position and moments
        if (depth_done) pos_slot <= pos_slot + 5'd1;
        if (pos_done) begin
          world     <= pos_value;
          moment_go <= 1'b1;
        end
        if (moment_go) moment_slot <= moment_slot + 4'd1;

        // mixing products, one probe a cycle
        if (mix_valid && mix_last) mix_slot <= mix_slot + 4'd1;
        if (mix_next[0]) begin
          mix_run   <= 1'b1;
          mix_index <= 4'd0;
        end
        if (mix_next[0] || mix_run) begin
          mix_valid <= 1'b1;
          mix_r     <= (mix_pick < P) ? lane_mix[mix_pick] : 32'd0;
          if (!mix_next[0]) mix_index <= mix_index + 4'd1;
          if (mix_next[0] ? (probe_count == 4'd1) : (mix_index + 4'd1 == probe_count - 4'd1))
            mix_run <= 1'b0;
        end
      end
    end
  end

  // ALIAS QUEUE
  // Sized for every pixel admitted, so a push always finds room.
  reg [20:0] alias_mem[0:31];
  reg [ 5:0] alias_wr;
  reg [ 5:0] alias_rd;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alias_wr <= 6'd0;
      alias_rd <= 6'd0;
    end else if (!live) begin
      alias_wr <= 6'd0;
      alias_rd <= 6'd0;
    end else begin
      if (alias_push) alias_wr <= alias_wr + 6'd1;
      if (alias_pop) alias_rd <= alias_rd + 6'd1;
    end
  end

  always @(posedge clk) begin
    if (alias_push) alias_mem[alias_wr[4:0]] <= {info[win_slot][44:28], winner};
  end

  assign alias_valid = (alias_wr != alias_rd);
  assign drained     = (owed == 6'd0);
  assign alias_pix   = alias_mem[alias_rd[4:0]][20:4];
  assign alias_probe = alias_mem[alias_rd[4:0]][3:0];

  // SEQUENCER
  localparam [4:0] Q_IDLE = 5'd0;
  localparam [4:0] Q_CONST = 5'd1;  // tile constants on the scalar operators
  localparam [4:0] Q_OFFSET = 5'd2;  // probe offsets on the lanes
  localparam [4:0] Q_FINAL = 5'd4;
  localparam [4:0] Q_SETTLE = 5'd5;
  localparam [4:0] Q_RECORD = 5'd6;
  localparam [4:0] Q_SEND = 5'd7;

  // Tile-level program steps, spaced by the operator latencies.
  localparam [9:0] O_SCALE = LANE_AL + 1;
  localparam [9:0] O_END = O_SCALE + LANE_ML + 1;
  localparam [9:0] F_MEAN = LANE_RL + 1;
  localparam [9:0] F_POS = F_MEAN + LANE_ML + 1;
  localparam [9:0] F_QQ = F_POS + 3;
  localparam [9:0] F_MQ = F_QQ + 6;
  localparam [9:0] F_SPREAD = F_MQ + ((LANE_ML + 1 > 6) ? LANE_ML + 1 : 6);
  localparam [9:0] F_COV = F_SPREAD + ((LANE_AL + 1 > 6) ? LANE_AL + 1 : 6);
  localparam [9:0] F_INIT = F_COV + 6;
  localparam [9:0] FIN_ATTR = F_INIT + 1;

  reg  [ 9:0] step;
  reg         waiting;
  reg  [31:0] acc;
  reg  [ 3:0] const_step;
  reg  [ 3:0] out_lane;
  wire        last_out = (out_lane == probe_count - 4'd1);

  // Attribute pass of the representatives, one multiply-add per lane and cycle.
  wire [ 9:0] attr_steps = {probe_count, 6'd0} - {2'd0, probe_count, 4'd0} + {6'd0, probe_count};
  wire [ 9:0] fin_scale = FIN_ATTR + attr_steps;
  wire [ 9:0] attr_offset = step - FIN_ATTR;
  reg  [ 3:0] attr_probe;
  reg  [ 5:0] attr_index;

  always @(*) begin
    attr_probe = 4'd0;
    attr_index = 6'd0;
    for (i = 0; i < P; i = i + 1) begin
      if (attr_offset >= 10'd49 * i[9:0] && attr_offset < 10'd49 * (i[9:0] + 10'd1)) begin
        attr_probe = i[3:0];
        attr_index = attr_offset[5:0] - 6'd49 * i[5:0];
      end
    end
  end

  task automatic issue;
    input [2:0] op;
    input [6:0] dst;
    input [6:0] a;
    input [6:0] b;
    input [6:0] c;
    begin
      cmd_valid = 1'b1;
      cmd_op    = op;
      cmd_dst   = dst;
      cmd_a     = a;
      cmd_b     = b;
      cmd_c     = c;
    end
  endtask

  always @(*) begin
    cmd_valid = 1'b0;
    cmd_op = BW_TL_ADD;
    cmd_dst = BW_TL_TA;
    cmd_a = BW_TL_SRC_ZERO;
    cmd_b = BW_TL_SRC_ZERO;
    cmd_c = BW_TL_SRC_ZERO;
    cmd_neg_a = 1'b0;
    cmd_abs_a = 1'b0;
    cmd_neg_b = 1'b0;
    cmd_attr = 6'd0;
    bcast0 = stat_mean;
    bcast1 = acc;
    rd_sel = BW_TL_SRC_OWN;
    rd_attr = attr_index;
    rd_lane = attr_probe;
    case (seq)
      Q_OFFSET: begin
        if (step == 10'd0) begin
          issue(BW_TL_ADD, BW_TL_TA, BW_TL_DP, BW_TL_SRC_B0, BW_TL_SRC_ZERO);
          cmd_neg_b = 1'b1;
        end else if (step == O_SCALE) begin
          issue(BW_TL_MUL, BW_TL_U, BW_TL_TA, BW_TL_SRC_B1, BW_TL_SRC_ZERO);
          cmd_abs_a = 1'b1;
        end
      end
      Q_FINAL: begin
        bcast0 = read_value;
        if (step == 10'd0) issue(BW_TL_RECIP, BW_TL_CW, BW_TL_W, BW_TL_SRC_ZERO, BW_TL_SRC_ZERO);
        else if (step >= F_MEAN && step < F_MEAN + 10'd3)
          issue(BW_TL_MUL, BW_TL_MM0 + step[6:0] - F_MEAN[6:0], BW_TL_M0 + step[6:0] - F_MEAN[6:0],
                BW_TL_CW, BW_TL_SRC_ZERO);
        else if (step >= F_POS && step < F_POS + 10'd3)
          issue(BW_TL_ADD, BW_TL_O0 + step[6:0] - F_POS[6:0], BW_TL_P0 + step[6:0] - F_POS[6:0],
                BW_TL_MM0 + step[6:0] - F_POS[6:0], BW_TL_SRC_ZERO);
        else if (step >= F_QQ && step < F_QQ + 10'd6)
          issue(BW_TL_MUL, BW_TL_QQ0 + step[6:0] - F_QQ[6:0], BW_TL_Q0 + step[6:0] - F_QQ[6:0],
                BW_TL_CW, BW_TL_SRC_ZERO);
        else if (step == F_MQ) issue(BW_TL_MUL, BW_TL_MQ0, BW_TL_MM0, BW_TL_MM0, BW_TL_SRC_ZERO);
        else if (step == F_MQ + 10'd1)
          issue(BW_TL_MUL, BW_TL_MQ0 + 7'd1, BW_TL_MM0, BW_TL_MM0 + 7'd1, BW_TL_SRC_ZERO);
        else if (step == F_MQ + 10'd2)
          issue(BW_TL_MUL, BW_TL_MQ0 + 7'd2, BW_TL_MM0, BW_TL_MM0 + 7'd2, BW_TL_SRC_ZERO);
        else if (step == F_MQ + 10'd3)
          issue(BW_TL_MUL, BW_TL_MQ0 + 7'd3, BW_TL_MM0 + 7'd1, BW_TL_MM0 + 7'd1, BW_TL_SRC_ZERO);
        else if (step == F_MQ + 10'd4)
          issue(BW_TL_MUL, BW_TL_MQ0 + 7'd4, BW_TL_MM0 + 7'd1, BW_TL_MM0 + 7'd2, BW_TL_SRC_ZERO);
        else if (step == F_MQ + 10'd5)
          issue(BW_TL_MUL, BW_TL_MQ0 + 7'd5, BW_TL_MM0 + 7'd2, BW_TL_MM0 + 7'd2, BW_TL_SRC_ZERO);
        else if (step >= F_SPREAD && step < F_SPREAD + 10'd6) begin
          issue(BW_TL_ADD, BW_TL_QQ0 + step[6:0] - F_SPREAD[6:0],
                BW_TL_QQ0 + step[6:0] - F_SPREAD[6:0], BW_TL_MQ0 + step[6:0] - F_SPREAD[6:0],
                BW_TL_SRC_ZERO);
          cmd_neg_b = 1'b1;
        end else if (step >= F_COV && step < F_COV + 10'd6)
          issue(BW_TL_ADD, BW_TL_S0 + step[6:0] - F_COV[6:0], BW_TL_S0 + step[6:0] - F_COV[6:0],
                BW_TL_QQ0 + step[6:0] - F_COV[6:0], BW_TL_SRC_ZERO);
        else if (step == F_INIT)
          issue(BW_TL_INIT, BW_TL_TA, BW_TL_SRC_ZERO, BW_TL_SRC_ZERO, BW_TL_SRC_ZERO);
        else if (step >= FIN_ATTR && step < fin_scale) begin
          issue(BW_TL_MADD, BW_TL_DST_ACC, BW_TL_N0 + {3'd0, attr_probe}, BW_TL_SRC_B0,
                BW_TL_SRC_ACC);
          cmd_attr = attr_index;
        end else if (step >= fin_scale && step < fin_scale + 10'd49) begin
          issue(BW_TL_MUL, BW_TL_DST_ACC, BW_TL_SRC_ACC, BW_TL_CW, BW_TL_SRC_ZERO);
          cmd_attr = step[5:0] - fin_scale[5:0];
        end
      end
      Q_RECORD: begin
        rd_lane = out_lane;
        rd_sel  = BW_TL_SRC_ACC;
        if (step < 10'd3) rd_sel = BW_TL_O0 + step[6:0];
        else if (step < 10'd9) rd_sel = BW_TL_S0 + step[6:0] - 7'd3;
        rd_attr = step[5:0] - 6'd9;
      end
      default: ;
    endcase
  end

  // The command and its broadcasts reach the lanes one cycle after the step,
  // which keeps the schedule decode off the operand multiplexers.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cmd_valid_q <= 1'b0;
    else cmd_valid_q <= cmd_valid && live;
  end

  always @(posedge clk) begin
    cmd_op_q    <= cmd_op;
    cmd_dst_q   <= cmd_dst;
    cmd_a_q     <= cmd_a;
    cmd_b_q     <= cmd_b;
    cmd_c_q     <= cmd_c;
    cmd_neg_a_q <= cmd_neg_a;
    cmd_abs_a_q <= cmd_abs_a;
    cmd_neg_b_q <= cmd_neg_b;
    cmd_attr_q  <= cmd_attr;
    bcast0_q    <= bcast0;
    bcast1_q    <= bcast1;
  end

  // Opacity clamp and SH rounding of the record being read out, one cycle
  // behind the lane read.
  reg [31:0] read_q;
  reg [9:0] field;
  wire [15:0] rd_half;
  wire below_zero;
  wire above_one;

  always @(posedge clk) begin
    read_q <= read_value;
    field  <= step;
  end

  bw_fp32_to_fp16 u_half (
      .a(read_q),
      .y(rd_half)
  );

  bw_fp32_cmp u_cmp_zero (
      .a    (read_q),
      .b    (32'd0),
      .lt   (below_zero),
      .eq   (),
      .unord()
  );

  bw_fp32_cmp u_cmp_one (
      .a    (FP32_ONE),
      .b    (read_q),
      .lt   (above_one),
      .eq   (),
      .unord()
  );

  wire [31:0] clamped = above_one ? FP32_ONE : below_zero ? 32'd0 : read_q;

  always @(*) begin
    sc_add_go   = 1'b0;
    sc_mul_go   = 1'b0;
    sc_recip_go = stream && sum_done;
    sc_a        = (seq == Q_CONST) ? acc : sum_value;
    sc_b        = 32'd0;
    if (!waiting && seq == Q_CONST) begin
      case (const_step)
        4'd0: begin
          sc_mul_go = 1'b1;
          sc_a = beta_x;
          sc_b = beta_x;
        end
        4'd1, 4'd3, 4'd6: sc_recip_go = 1'b1;
        4'd2: begin
          sc_mul_go = 1'b1;
          sc_a = beta_f;
          sc_b = beta_f;
        end
        4'd4: begin
          sc_mul_go = 1'b1;
          sc_a = beta_d;
          sc_b = stat_std;
        end
        4'd5: begin
          sc_add_go = 1'b1;
          sc_b = epsilon;
        end
        default: ;
      endcase
    end
  end

  wire busy_lanes = (|lane_busy) || cmd_valid_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq         <= Q_IDLE;
      step        <= 10'd0;
      out_lane    <= 4'd0;
      waiting     <= 1'b0;
      const_step  <= 4'd0;
      rep_valid   <= 1'b0;
      fin_done    <= 1'b0;
      fin_pending <= 1'b0;
    end else if (!live) begin
      seq         <= Q_IDLE;
      waiting     <= 1'b0;
      rep_valid   <= 1'b0;
      fin_done    <= 1'b0;
      fin_pending <= 1'b0;
    end else begin
      fin_done <= 1'b0;
      if (fin_start) fin_pending <= 1'b1;
      if (seq == Q_CONST) begin
        if (sc_add_go || sc_mul_go || sc_recip_go) waiting <= 1'b1;
        if (sc_done) waiting <= 1'b0;
      end
      case (seq)
        Q_IDLE: begin
          if (probes_ready) begin
            seq        <= Q_CONST;
            const_step <= 4'd0;
          end
        end

        Q_CONST: begin
          if (sc_done) begin
            case (const_step)
              4'd1: kx <= sc_y;
              4'd3: kf <= sc_y;
              default: acc <= sc_y;
            endcase
            if (const_step == 4'd3 && !level1) seq <= Q_READY;
            else if (const_step == 4'd6) begin
              seq  <= Q_OFFSET;
              step <= 10'd0;
            end
            const_step <= const_step + 4'd1;
          end
        end

        Q_OFFSET: begin
          step <= step + 10'd1;
          if (step == O_END) seq <= Q_READY;
        end

        Q_READY: begin
          if (fin_pending && inflight == 6'd0 && !feeding && !busy_lanes && recip_pending == 4'd0 &&
              pos_pending == 3'd0) begin
            fin_pending <= 1'b0;
            seq         <= Q_FINAL;
            step        <= 10'd0;
          end
        end

        Q_FINAL: begin
          step <= step + 10'd1;
          if (step == fin_scale + 10'd48) seq <= Q_SETTLE;
        end

        Q_SETTLE: begin
          if (!busy_lanes) begin
            seq      <= Q_RECORD;
            out_lane <= 4'd0;
            step     <= 10'd0;
          end
        end

        Q_RECORD: begin
          step <= step + 10'd1;
          if (step != 10'd0) begin
            if (field < 10'd9) rep_rec[32*field+:32] <= read_q;
            else if (field == 10'd9) rep_rec[288+:32] <= clamped;
            else rep_rec[320+16*(field-10'd10)+:16] <= rd_half;
          end
          if (step == 10'd58) begin
            rep_valid <= 1'b1;
            rep_pix   <= (out_lane < P) ? probe_slot[out_lane] : 17'd0;
            seq       <= Q_SEND;
          end
        end

        Q_SEND: begin
          if (rep_ready) begin
            rep_valid <= 1'b0;
            step      <= 10'd0;
            out_lane  <= out_lane + 4'd1;
            if (last_out) begin
              seq      <= Q_READY;
              fin_done <= 1'b1;
            end else begin
              seq <= Q_RECORD;
            end
          end
        end

        default: seq <= Q_IDLE;
      endcase
    end
  end

  assign idle = (seq == Q_IDLE || seq == Q_READY) && inflight == 6'd0 && owed == 6'd0 && !feeding &&
      !busy_lanes && !fin_pending && recip_pending == 4'd0 && pos_pending == 3'd0;

endmodule
