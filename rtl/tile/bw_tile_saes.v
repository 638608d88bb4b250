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
    output wire          rep_valid,
    input  wire          rep_ready,
    output wire [1087:0] rep_rec,
    output wire [  16:0] rep_pix,
    output wire          fin_done,
    output wire          drained,            // every alias taken
    output wire          idle
);

  `include "bw_fp.vh"
  `include "bw_job.vh"
  `include "bw_ggu.vh"
  `include "bw_tile.vh"

  localparam P = BW_TILE_PROBES;
  localparam AL = BW_FP32_ADD_LAT;
  localparam [3:0] AL4 = AL;
  localparam [6:0] FL7 = BW_FP32_FMA_LAT;
  localparam [6:0] FRONT_SPAN = {3'd0, BW_GGU_BACKPROJ_LAST} + 7'd2;
  localparam [6:0] BACK_SPAN = {3'd0, BW_GGU_EXTRINSIC_LAST} + 7'd2;
  localparam [6:0] CHAIN_SPAN = (FRONT_SPAN > BACK_SPAN) ? FRONT_SPAN : BACK_SPAN;
  localparam [6:0] POS_SPAN = (CHAIN_SPAN + 7'd1) >> 1;  // two chains take pixels in turn
  localparam LANE_AL = BW_FP32_ADD_LAT + 1;  // the lanes register every operand
  localparam LANE_ML = BW_FP32_MUL_LAT + 1;
  localparam LANE_DL = BW_FP32_FMA_LAT + 1;

  // MOMENT SPACING
  // nine moment products on the multiply-add, each reading its own result of the pixel before
  localparam MOMENT_FMA_SPAN = (LANE_DL + 2 > 9) ? LANE_DL + 2 : 9;
  // The last second moment reads the offset delta_2 a multiply after the
  // product t_2 reads it, so the next pixel's offsets must not land before.
  localparam MOMENT_DELTA_SPAN = LANE_ML + 5;
  localparam MOMENT_WEIGHT_SPAN = LANE_AL + 3;  // r is held for the three products
  localparam MOMENT_OFFSET_SPAN =
      (MOMENT_DELTA_SPAN > MOMENT_WEIGHT_SPAN) ? MOMENT_DELTA_SPAN : MOMENT_WEIGHT_SPAN;
  localparam [6:0] MOMENT_SPAN =
      (MOMENT_FMA_SPAN > MOMENT_OFFSET_SPAN) ? MOMENT_FMA_SPAN : MOMENT_OFFSET_SPAN;
  localparam [6:0] FIXED_SPAN = (POS_SPAN > MOMENT_SPAN) ? POS_SPAN : MOMENT_SPAN;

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
  wire [6:0] fold_cycles = (((({3'd0, probe_count} - 7'd1) * FL7) + 7'd3) >> 2) + 7'd1;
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
  wire program_accept;
  reg [6:0] gap;
  reg [5:0] inflight;  // entered and not yet through the mixing products
  reg [5:0] owed;  // entered and alias not yet taken by the writer
  reg [4:0] in_slot;
  reg spatial_go;
  reg [4:0] spatial_x;
  reg [4:0] spatial_y;
  reg [44:0] info[0:31];  // slot, global y, x, local y, x

  wire live = !abort && !tile_start;
  assign pix_ready = live && program_accept && !feeding && (gap == 7'd0) &&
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
    spatial_x <= pix_local_x;
    spatial_y <= pix_local_y;
  end

  // The lanes start the spatial term of a pixel when it enters.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) spatial_go <= 1'b0;
    else spatial_go <= take;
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
  wire [31:0] kx;
  wire [31:0] kf;
  wire cmd_valid_q;
  wire [2:0] cmd_op_q;
  wire [6:0] cmd_dst_q;
  wire [6:0] cmd_a_q;
  wire [6:0] cmd_b_q;
  wire [6:0] cmd_c_q;
  wire cmd_neg_a_q;
  wire cmd_abs_a_q;
  wire cmd_neg_b_q;
  wire [5:0] cmd_attr_q;
  wire [31:0] bcast0_q;
  wire [31:0] bcast1_q;
  wire [6:0] rd_sel;
  wire [5:0] rd_attr;
  wire norm_valid;
  wire [31:0] norm_value;
  wire program_idle;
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
          .flush      (!live),
          .spatial_go (spatial_go),
          .spatial_x  (spatial_x),
          .spatial_y  (spatial_y),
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

  // SERIAL SUMS
  // The kernel sum adds k in probe order. The interpolated depth starts at
  // the product of probe 0 and fuses r times the depth of every further
  // probe. The depth sum reads each lane's r when the product of probe 0 is
  // out, which is before the next pixel's r because a frame is longer than
  // one multiply.
  reg [31:0] depths[0:P-1];
  reg [319:0] k_values;
  reg [319:0] ones;
  reg [319:0] r_values;
  reg [319:0] d_values;
  wire sum_done;
  wire [31:0] sum_value;
  wire depth_done;
  wire [31:0] depth_value;

  always @(posedge clk) begin
    if (probe_depth_we) depths[probe_coord_index] <= probe_depth;
  end

  always @(*) begin
    k_values = 320'd0;
    ones     = 320'd0;
    r_values = 320'd0;
    d_values = 320'd0;
    for (i = 0; i < P; i = i + 1) begin
      k_values[32*i+:32] = lane_k[i];
      ones[32*i+:32]     = 32'h3F80_0000;
      r_values[32*i+:32] = (i == 0) ? lane_y[0] : lane_r[i];
      d_values[32*i+:32] = depths[i];
    end
  end

  bw_tile_fold u_sum (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (!live),
      .count (probe_count),
      .start (stream && k_ready[0]),
      .values(k_values),
      .scales(ones),
      .done  (sum_done),
      .sum   (sum_value)
  );

  bw_tile_fold u_depth (
      .clk   (clk),
      .rst_n (rst_n),
      .clear (!live),
      .count (probe_count),
      .start (stream && y_ready[0]),
      .values(r_values),
      .scales(d_values),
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
      kernel_go   <= 1'b0;
      exp_go      <= 1'b0;
      exp_slot    <= 3'd0;
      weight_go   <= 1'b0;
      weight_slot <= 4'd0;
      moment_go   <= 1'b0;
      moment_slot <= 4'd0;
      min_scan    <= 1'b0;
      min_lane    <= 4'd0;
      winner_scan <= 1'b0;
      lane        <= 4'd0;
      alias_push  <= 1'b0;
      win_slot    <= 5'd0;
      pos_slot    <= 5'd0;
      mix_run     <= 1'b0;
      mix_valid   <= 1'b0;
      mix_index   <= 4'd0;
      mix_slot    <= 4'd0;
      pos_pending <= 3'd0;
    end else begin
      kernel_go <= 1'b0;
      exp_go <= 1'b0;
      weight_go <= 1'b0;
      moment_go <= 1'b0;
      alias_push <= 1'b0;
      mix_valid <= 1'b0;
      pos_pending <= pos_pending + {2'd0, stream && depth_done} - {2'd0, pos_done && pos_pending != 3'd0};
      if (!live) begin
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
        if (norm_valid) begin
          norm      <= norm_value;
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

  // TILE PROGRAM
  reg [319:0] lane_read;
  reg [169:0] probe_slots;

  always @(*) begin
    for (i = 0; i < P; i = i + 1) begin
      lane_read[32*i+:32]   = lane_rd[i];
      probe_slots[17*i+:17] = probe_slot[i];
    end
  end

  bw_tile_program u_program (
      .clk         (clk),
      .rst_n       (rst_n),
      .job_cfg     (job_cfg),
      .live        (live),
      .level1      (level1),
      .probe_count (probe_count),
      .stat_mean   (stat_mean),
      .stat_std    (stat_std),
      .probes_ready(probes_ready),
      .fin_start   (fin_start),
      .accept      (program_accept),
      .stream_quiet(inflight == 6'd0 && !feeding && pos_pending == 3'd0),
      .sum_go      (stream && sum_done),
      .sum_value   (sum_value),
      .norm_valid  (norm_valid),
      .norm_value  (norm_value),
      .kx          (kx),
      .kf          (kf),
      .cmd_valid_q (cmd_valid_q),
      .cmd_op_q    (cmd_op_q),
      .cmd_dst_q   (cmd_dst_q),
      .cmd_a_q     (cmd_a_q),
      .cmd_b_q     (cmd_b_q),
      .cmd_c_q     (cmd_c_q),
      .cmd_neg_a_q (cmd_neg_a_q),
      .cmd_abs_a_q (cmd_abs_a_q),
      .cmd_neg_b_q (cmd_neg_b_q),
      .cmd_attr_q  (cmd_attr_q),
      .bcast0_q    (bcast0_q),
      .bcast1_q    (bcast1_q),
      .lane_busy   (lane_busy),
      .rd_sel      (rd_sel),
      .rd_attr     (rd_attr),
      .lane_read   (lane_read),
      .probe_slots (probe_slots),
      .rep_valid   (rep_valid),
      .rep_ready   (rep_ready),
      .rep_rec     (rep_rec),
      .rep_pix     (rep_pix),
      .fin_done    (fin_done),
      .idle        (program_idle)
  );

  assign idle = program_idle && inflight == 6'd0 && owed == 6'd0 && !feeding && pos_pending == 3'd0;

endmodule
