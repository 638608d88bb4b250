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
    input  wire          probe_feat_we,
    input  wire [   6:0] probe_feat_addr,    // probe * 8 + slice
    input  wire [ 511:0] probe_feat_data,
    input  wire          probes_ready,
    // absorbed pixels
    input  wire          feat_we,
    input  wire [   2:0] feat_slice,
    input  wire [ 511:0] feat_data,
    output reg           feat_free,
    input  wire          pix_valid,
    output wire          pix_ready,
    input  wire [   4:0] pix_local_x,
    input  wire [   4:0] pix_local_y,
    input  wire [   8:0] pix_x,
    input  wire [   8:0] pix_y,
    input  wire [  16:0] pix_slot,
    output reg           alias_valid,
    input  wire          alias_ready,
    output reg  [  16:0] alias_pix,
    output reg  [   3:0] alias_probe,
    // representatives
    input  wire          fin_start,
    output reg           rep_valid,
    input  wire          rep_ready,
    output reg  [1087:0] rep_rec,
    output reg  [  16:0] rep_pix,
    output reg           fin_done,
    output wire          idle
);

  `include "bw_fp.vh"
  `include "bw_job.vh"
  `include "bw_tile.vh"

  localparam P = BW_TILE_PROBES;
  localparam [31:0] FP32_ONE = 32'h3F80_0000;

  wire    [31:0] beta_x = job_cfg[BW_JOB_BETA_X+:32];
  wire    [31:0] beta_f = job_cfg[BW_JOB_BETA_F+:32];
  wire    [31:0] beta_d = job_cfg[BW_JOB_BETA_D+:32];
  wire    [31:0] epsilon = job_cfg[BW_JOB_EPSILON+:32];

  // PROBE STORAGE
  reg     [16:0] probe_slot                            [0:P-1];
  reg     [ 3:0] rec_index;
  integer        i;

  always @(*) begin
    rec_index = 4'd0;
    for (i = P - 1; i >= 0; i = i - 1) if (probe_slot[i] == probe_rec_pix) rec_index = i[3:0];
  end

  always @(posedge clk) begin
    if (probe_coord_we) probe_slot[probe_coord_index] <= probe_coord_slot;
  end

  wire         ram_read;
  wire [  6:0] ram_addr;
  wire [511:0] probe_slice;

  bw_ram_1r1w #(
      .DEPTH(P * BW_TILE_SLICES),
      .WIDTH(512)
  ) u_probe_features (
      .clk    (clk),
      .wr_en  (probe_feat_we),
      .wr_addr(probe_feat_addr),
      .wr_data(probe_feat_data),
      .rd_en  (ram_read),
      .rd_addr(ram_addr),
      .rd_data(probe_slice)
  );

  // LANE COMMANDS
  reg          cmd_valid;
  reg  [  2:0] cmd_op;
  reg  [  6:0] cmd_dst;
  reg  [  6:0] cmd_a;
  reg  [  6:0] cmd_b;
  reg  [  6:0] cmd_c;
  reg          cmd_neg_a;
  reg          cmd_abs_a;
  reg          cmd_neg_b;
  reg  [  5:0] cmd_attr;
  reg  [ 31:0] bcast0;
  reg  [ 31:0] bcast1;
  reg  [ 31:0] bcast2;
  reg  [  6:0] rd_sel;
  reg  [  5:0] rd_attr;
  reg  [  3:0] rd_lane;
  reg          ext_load_dist;
  wire [ 31:0] lane_rd                                             [0:P-1];
  wire [P-1:0] lane_busy;
  reg  [ 31:0] dist_buf                                            [0:P-1];
  reg  [  4:0] lane_px;
  reg  [  4:0] lane_py;
  wire [ 31:0] rd_value = (rd_lane < P) ? lane_rd[rd_lane] : 32'd0;

  genvar g;
  generate
    for (g = 0; g < P; g = g + 1) begin : g_lane
      bw_tile_lane u_lane (
          .clk      (clk),
          .rst_n    (rst_n),
          .clear    (tile_start),
          .cmd_valid(cmd_valid),
          .cmd_op   (cmd_op),
          .cmd_dst  (cmd_dst),
          .cmd_a    (cmd_a),
          .cmd_b    (cmd_b),
          .cmd_c    (cmd_c),
          .cmd_neg_a(cmd_neg_a),
          .cmd_abs_a(cmd_abs_a),
          .cmd_neg_b(cmd_neg_b),
          .cmd_attr (cmd_attr),
          .bcast0   (bcast0),
          .bcast1   (bcast1),
          .bcast2   (bcast2),
          .pixel_x  (lane_px),
          .pixel_y  (lane_py),
          .coord_we (probe_coord_we && probe_coord_index == g),
          .coord_x  (probe_coord_x),
          .coord_y  (probe_coord_y),
          .ext_we   (ext_load_dist || (probe_depth_we && probe_coord_index == g)),
          .ext_sel  (ext_load_dist ? BW_TL_D[5:0] : BW_TL_DP[5:0]),
          .ext_data (ext_load_dist ? dist_buf[g] : probe_depth),
          .rec_we   (probe_rec_we && rec_index == g),
          .rec_data (probe_rec),
          .rd_sel   (rd_sel),
          .rd_attr  (rd_attr),
          .rd_data  (lane_rd[g]),
          .busy     (lane_busy[g])
      );
    end
  endgenerate

  // SCALAR OPERATORS
  reg         sc_add_go;
  reg         sc_mul_go;
  reg         sc_recip_go;
  reg  [31:0] sc_a;
  reg  [31:0] sc_b;
  wire        sc_add_done;
  wire        sc_mul_done;
  wire        sc_recip_done;
  wire [31:0] sc_add_y;
  wire [31:0] sc_mul_y;
  wire [31:0] sc_recip_y;
  wire        sc_done = sc_add_done || sc_mul_done || sc_recip_done;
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

  // DISTANCE STAGE
  reg [511:0] pixel_feat[0:BW_TILE_SLICES-1];
  reg feeding;
  reg [3:0] feed_probe;
  reg [2:0] feed_slice;
  reg feed_valid;
  reg [3:0] feed_probe_q;
  reg feed_first_q;
  reg feed_last_q;
  reg [2:0] feed_slice_q;
  reg [3:0] dist_count;
  reg dist_full;
  reg dist_open;  // a pixel is in the distance stage
  reg [44:0] dist_pixel;  // slot, global y, x, local y, x
  /* verilator lint_off UNUSEDSIGNAL */
  reg [44:0] lane_pixel;  // the local coordinates go to the lanes from dist_pixel
  /* verilator lint_on UNUSEDSIGNAL */
  wire dist_valid;
  wire [3:0] dist_probe;
  wire [31:0] dist_value;
  wire feed_end = (feed_probe == probe_count - 4'd1) && ({1'b0, feed_slice} == slices - 4'd1);
  reg lane_take;

  assign ram_read  = feeding;
  assign ram_addr  = {feed_probe, feed_slice};
  assign pix_ready = !dist_open && !abort;

  always @(posedge clk) begin
    if (feat_we) pixel_feat[feat_slice] <= feat_data;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feeding    <= 1'b0;
      feed_valid <= 1'b0;
      feed_probe <= 4'd0;
      feed_slice <= 3'd0;
      feat_free  <= 1'b1;
      dist_count <= 4'd0;
      dist_full  <= 1'b0;
      dist_open  <= 1'b0;
    end else if (abort || tile_start) begin
      feeding    <= 1'b0;
      feed_valid <= 1'b0;
      feat_free  <= 1'b1;
      dist_count <= 4'd0;
      dist_full  <= 1'b0;
      dist_open  <= 1'b0;
    end else begin
      feed_valid <= feeding;
      if (pix_valid && pix_ready) begin
        feeding    <= 1'b1;
        feat_free  <= 1'b0;
        dist_open  <= 1'b1;
        feed_probe <= 4'd0;
        feed_slice <= 3'd0;
        dist_count <= 4'd0;
      end else if (feeding) begin
        if (feed_end) begin
          feeding   <= 1'b0;
          feat_free <= 1'b1;
        end else if (feed_probe == probe_count - 4'd1) begin
          feed_probe <= 4'd0;
          feed_slice <= feed_slice + 3'd1;
        end else begin
          feed_probe <= feed_probe + 4'd1;
        end
      end
      if (dist_valid) begin
        dist_count <= dist_count + 4'd1;
        if (dist_count == probe_count - 4'd1) dist_full <= 1'b1;
      end
      if (lane_take) begin
        dist_full <= 1'b0;
        dist_open <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    feed_probe_q <= feed_probe;
    feed_slice_q <= feed_slice;
    feed_first_q <= (feed_slice == 3'd0);
    feed_last_q  <= ({1'b0, feed_slice} == slices - 4'd1);
    if (pix_valid && pix_ready) dist_pixel <= {pix_slot, pix_y, pix_x, pix_local_y, pix_local_x};
    if (dist_valid) dist_buf[dist_probe] <= dist_value;
  end

  bw_tile_dist u_dist (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (feed_valid),
      .in_probe (feed_probe_q),
      .in_first (feed_first_q),
      .in_last  (feed_last_q),
      .in_pixel (pixel_feat[feed_slice_q]),
      .in_ref   (probe_slice),
      .out_valid(dist_valid),
      .out_probe(dist_probe),
      .out_dist (dist_value),
      .busy     ()
  );

  // POSITION CHAIN
  reg         pos_start;
  wire        pos_done;
  wire [95:0] pos_value;
  reg  [31:0] interp_depth;

  bw_tile_position u_position (
      .clk     (clk),
      .rst_n   (rst_n),
      .job_cfg (job_cfg),
      .start   (pos_start),
      .x       (lane_pixel[18:10]),
      .y       (lane_pixel[27:19]),
      .depth   (interp_depth),
      .done    (pos_done),
      .position(pos_value)
  );

  // SEQUENCER
  localparam [4:0] Q_IDLE = 5'd0;
  localparam [4:0] Q_CONST = 5'd1;  // tile constants on the scalar operators
  localparam [4:0] Q_OFFSET = 5'd2;  // probe offsets on the lanes
  localparam [4:0] Q_READY = 5'd3;  // waiting for a pixel
  localparam [4:0] Q_KERNEL = 5'd4;
  localparam [4:0] Q_MIN = 5'd5;
  localparam [4:0] Q_EXP = 5'd6;
  localparam [4:0] Q_SUM = 5'd7;
  localparam [4:0] Q_RECIP = 5'd8;
  localparam [4:0] Q_WEIGHT = 5'd9;
  localparam [4:0] Q_WINNER = 5'd10;
  localparam [4:0] Q_DEPTH = 5'd11;
  localparam [4:0] Q_POSITION = 5'd12;
  localparam [4:0] Q_MOMENTS = 5'd13;
  localparam [4:0] Q_ALIAS = 5'd14;
  localparam [4:0] Q_FINAL = 5'd15;
  localparam [4:0] Q_SETTLE = 5'd16;
  localparam [4:0] Q_RECORD = 5'd17;
  localparam [4:0] Q_SEND = 5'd18;

  reg  [ 4:0] seq;
  reg  [ 9:0] step;
  reg  [ 3:0] lane;
  reg         waiting;
  reg  [31:0] acc;
  reg  [31:0] kx;
  reg  [31:0] kf;
  reg  [31:0] zmin;
  reg  [31:0] norm;
  reg  [ 3:0] winner;
  reg  [31:0] best;
  reg  [95:0] world;
  reg  [ 3:0] const_step;
  reg         fin_pending;

  wire        last_lane = (lane == probe_count - 4'd1);
  wire        rd_lt;
  wire        rd_gt;
  reg  [31:0] cmp_a;
  reg  [31:0] cmp_b;

  bw_fp32_cmp u_cmp_lt (
      .a    (cmp_a),
      .b    (cmp_b),
      .lt   (rd_lt),
      .eq   (),
      .unord()
  );

  bw_fp32_cmp u_cmp_gt (
      .a    (cmp_b),
      .b    (cmp_a),
      .lt   (rd_gt),
      .eq   (),
      .unord()
  );

  // Attribute pass of the representatives, one madd per lane and cycle.
  localparam [9:0] FIN_ATTR = 10'd38;
  wire [9:0] attr_steps = {probe_count, 6'd0} - {2'd0, probe_count, 4'd0} + {6'd0, probe_count};
  wire [9:0] fin_scale = FIN_ATTR + attr_steps;
  wire [9:0] attr_offset = step - FIN_ATTR;
  reg  [3:0] attr_probe;
  reg  [5:0] attr_index;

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

  // Lane program, one operation a cycle. A result of latency L issued at
  // step t is first read at step t + L + 1.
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
    bcast0 = stat_var;
    bcast1 = kx;
    bcast2 = kf;
    rd_sel = BW_TL_Z;
    rd_attr = 6'd0;
    rd_lane = lane;
    case (seq)
      Q_OFFSET: begin
        bcast0 = stat_mean;
        bcast1 = acc;
        case (step)
          10'd0: begin
            issue(BW_TL_ADD, BW_TL_TA, BW_TL_DP, BW_TL_SRC_B0, BW_TL_SRC_ZERO);
            cmd_neg_b = 1'b1;
          end
          10'd3: begin
            issue(BW_TL_MUL, BW_TL_U, BW_TL_TA, BW_TL_SRC_B1, BW_TL_SRC_ZERO);
            cmd_abs_a = 1'b1;
          end
          default: ;
        endcase
      end
      Q_KERNEL: begin
        case (step)
          10'd0:   issue(BW_TL_MUL, BW_TL_TA, BW_TL_SRC_B0, BW_TL_SRC_DIST, BW_TL_SRC_ZERO);
          10'd1:   issue(BW_TL_MUL, BW_TL_TB, BW_TL_D, BW_TL_SRC_B2, BW_TL_SRC_ZERO);
          10'd3:   issue(BW_TL_MUL, BW_TL_TA, BW_TL_TA, BW_TL_SRC_B1, BW_TL_SRC_ZERO);
          10'd6:   issue(BW_TL_ADD, BW_TL_Z, BW_TL_TA, BW_TL_TB, BW_TL_SRC_ZERO);
          10'd9:   issue(BW_TL_ADD, BW_TL_Z, BW_TL_Z, BW_TL_U, BW_TL_SRC_ZERO);
          default: ;
        endcase
      end
      Q_MIN: rd_sel = BW_TL_Z;
      Q_EXP: begin
        bcast0 = zmin;
        case (step)
          10'd0: begin
            issue(BW_TL_ADD, BW_TL_TA, BW_TL_Z, BW_TL_SRC_B0, BW_TL_SRC_ZERO);
            cmd_neg_b = 1'b1;
          end
          10'd3: begin
            issue(BW_TL_EXP, BW_TL_K, BW_TL_TA, BW_TL_SRC_ZERO, BW_TL_SRC_ZERO);
            cmd_neg_a = 1'b1;
          end
          default: ;
        endcase
      end
      Q_SUM: rd_sel = BW_TL_K;
      Q_WEIGHT: begin
        bcast0 = norm;
        case (step)
          10'd0:   issue(BW_TL_MUL, BW_TL_R, BW_TL_K, BW_TL_SRC_B0, BW_TL_SRC_ZERO);
          10'd3:   issue(BW_TL_MUL, BW_TL_Y, BW_TL_R, BW_TL_DP, BW_TL_SRC_ZERO);
          default: ;
        endcase
      end
      Q_WINNER: rd_sel = BW_TL_R;
      Q_DEPTH: rd_sel = BW_TL_Y;
      Q_MOMENTS: begin
        bcast0 = world[31:0];
        bcast1 = world[63:32];
        bcast2 = world[95:64];
        rd_sel = BW_TL_R;
        if (step >= 10'd16) begin
          rd_lane = step[3:0];
          bcast0  = rd_value;
        end
        case (step)
          10'd0: begin
            issue(BW_TL_ADD, BW_TL_DL0, BW_TL_SRC_B0, BW_TL_P0, BW_TL_SRC_ZERO);
            cmd_neg_b = 1'b1;
          end
          10'd1: begin
            issue(BW_TL_ADD, BW_TL_DL0 + 7'd1, BW_TL_SRC_B1, BW_TL_P0 + 7'd1, BW_TL_SRC_ZERO);
            cmd_neg_b = 1'b1;
          end
          10'd2: begin
            issue(BW_TL_ADD, BW_TL_DL0 + 7'd2, BW_TL_SRC_B2, BW_TL_P0 + 7'd2, BW_TL_SRC_ZERO);
            cmd_neg_b = 1'b1;
          end
          10'd3: issue(BW_TL_MUL, BW_TL_T0, BW_TL_R, BW_TL_DL0, BW_TL_SRC_ZERO);
          10'd4: issue(BW_TL_MUL, BW_TL_T0 + 7'd1, BW_TL_R, BW_TL_DL0 + 7'd1, BW_TL_SRC_ZERO);
          10'd5: issue(BW_TL_MUL, BW_TL_T0 + 7'd2, BW_TL_R, BW_TL_DL0 + 7'd2, BW_TL_SRC_ZERO);
          10'd6: issue(BW_TL_ADD, BW_TL_W, BW_TL_W, BW_TL_R, BW_TL_SRC_ZERO);
          10'd7: issue(BW_TL_ADD, BW_TL_M0, BW_TL_M0, BW_TL_T0, BW_TL_SRC_ZERO);
          10'd8:
          issue(BW_TL_ADD, BW_TL_M0 + 7'd1, BW_TL_M0 + 7'd1, BW_TL_T0 + 7'd1, BW_TL_SRC_ZERO);
          10'd9:
          issue(BW_TL_ADD, BW_TL_M0 + 7'd2, BW_TL_M0 + 7'd2, BW_TL_T0 + 7'd2, BW_TL_SRC_ZERO);
          10'd10: issue(BW_TL_MADD, BW_TL_Q0, BW_TL_T0, BW_TL_DL0, BW_TL_Q0);
          10'd11: issue(BW_TL_MADD, BW_TL_Q0 + 7'd1, BW_TL_T0, BW_TL_DL0 + 7'd1, BW_TL_Q0 + 7'd1);
          10'd12: issue(BW_TL_MADD, BW_TL_Q0 + 7'd2, BW_TL_T0, BW_TL_DL0 + 7'd2, BW_TL_Q0 + 7'd2);
          10'd13:
          issue(BW_TL_MADD, BW_TL_Q0 + 7'd3, BW_TL_T0 + 7'd1, BW_TL_DL0 + 7'd1, BW_TL_Q0 + 7'd3);
          10'd14:
          issue(BW_TL_MADD, BW_TL_Q0 + 7'd4, BW_TL_T0 + 7'd1, BW_TL_DL0 + 7'd2, BW_TL_Q0 + 7'd4);
          10'd15:
          issue(BW_TL_MADD, BW_TL_Q0 + 7'd5, BW_TL_T0 + 7'd2, BW_TL_DL0 + 7'd2, BW_TL_Q0 + 7'd5);
          default: begin
            if (step >= 10'd16 && step < 10'd16 + {6'd0, probe_count})
              issue(BW_TL_MADD, BW_TL_N0 + {3'd0, step[3:0]}, BW_TL_R, BW_TL_SRC_B0,
                    BW_TL_N0 + {3'd0, step[3:0]});
          end
        endcase
      end
      Q_FINAL: begin
        rd_sel  = BW_TL_SRC_OWN;
        rd_attr = attr_index;
        rd_lane = attr_probe;
        bcast0  = rd_value;
        case (step)
          10'd0: issue(BW_TL_RECIP, BW_TL_CW, BW_TL_W, BW_TL_SRC_ZERO, BW_TL_SRC_ZERO);
          10'd7: issue(BW_TL_MUL, BW_TL_MM0, BW_TL_M0, BW_TL_CW, BW_TL_SRC_ZERO);
          10'd8: issue(BW_TL_MUL, BW_TL_MM0 + 7'd1, BW_TL_M0 + 7'd1, BW_TL_CW, BW_TL_SRC_ZERO);
          10'd9: issue(BW_TL_MUL, BW_TL_MM0 + 7'd2, BW_TL_M0 + 7'd2, BW_TL_CW, BW_TL_SRC_ZERO);
          10'd10: issue(BW_TL_ADD, BW_TL_O0, BW_TL_P0, BW_TL_MM0, BW_TL_SRC_ZERO);
          10'd11:
          issue(BW_TL_ADD, BW_TL_O0 + 7'd1, BW_TL_P0 + 7'd1, BW_TL_MM0 + 7'd1, BW_TL_SRC_ZERO);
          10'd12:
          issue(BW_TL_ADD, BW_TL_O0 + 7'd2, BW_TL_P0 + 7'd2, BW_TL_MM0 + 7'd2, BW_TL_SRC_ZERO);
          10'd13, 10'd14, 10'd15, 10'd16, 10'd17, 10'd18:
          issue(BW_TL_MUL, BW_TL_QQ0 + step[6:0] - 7'd13, BW_TL_Q0 + step[6:0] - 7'd13, BW_TL_CW,
                BW_TL_SRC_ZERO);
          10'd19: issue(BW_TL_MUL, BW_TL_MQ0, BW_TL_MM0, BW_TL_MM0, BW_TL_SRC_ZERO);
          10'd20: issue(BW_TL_MUL, BW_TL_MQ0 + 7'd1, BW_TL_MM0, BW_TL_MM0 + 7'd1, BW_TL_SRC_ZERO);
          10'd21: issue(BW_TL_MUL, BW_TL_MQ0 + 7'd2, BW_TL_MM0, BW_TL_MM0 + 7'd2, BW_TL_SRC_ZERO);
          10'd22:
          issue(BW_TL_MUL, BW_TL_MQ0 + 7'd3, BW_TL_MM0 + 7'd1, BW_TL_MM0 + 7'd1, BW_TL_SRC_ZERO);
          10'd23:
          issue(BW_TL_MUL, BW_TL_MQ0 + 7'd4, BW_TL_MM0 + 7'd1, BW_TL_MM0 + 7'd2, BW_TL_SRC_ZERO);
          10'd24:
          issue(BW_TL_MUL, BW_TL_MQ0 + 7'd5, BW_TL_MM0 + 7'd2, BW_TL_MM0 + 7'd2, BW_TL_SRC_ZERO);
          10'd25, 10'd26, 10'd27, 10'd28, 10'd29, 10'd30: begin
            issue(BW_TL_ADD, BW_TL_QQ0 + step[6:0] - 7'd25, BW_TL_QQ0 + step[6:0] - 7'd25,
                  BW_TL_MQ0 + step[6:0] - 7'd25, BW_TL_SRC_ZERO);
            cmd_neg_b = 1'b1;
          end
          10'd31, 10'd32, 10'd33, 10'd34, 10'd35, 10'd36:
          issue(BW_TL_ADD, BW_TL_S0 + step[6:0] - 7'd31, BW_TL_S0 + step[6:0] - 7'd31,
                BW_TL_QQ0 + step[6:0] - 7'd31, BW_TL_SRC_ZERO);
          10'd37: issue(BW_TL_INIT, BW_TL_TA, BW_TL_SRC_ZERO, BW_TL_SRC_ZERO, BW_TL_SRC_ZERO);
          default: begin
            if (step >= FIN_ATTR && step < fin_scale) begin
              issue(BW_TL_MADD, BW_TL_DST_ACC, BW_TL_N0 + {3'd0, attr_probe}, BW_TL_SRC_B0,
                    BW_TL_SRC_ACC);
              cmd_attr = attr_index;
            end else if (step >= fin_scale && step < fin_scale + 10'd49) begin
              issue(BW_TL_MUL, BW_TL_DST_ACC, BW_TL_SRC_ACC, BW_TL_CW, BW_TL_SRC_ZERO);
              cmd_attr = step[5:0] - fin_scale[5:0];
            end
          end
        endcase
      end
      Q_RECORD: begin
        rd_lane = lane;
        rd_sel  = BW_TL_SRC_ACC;
        if (step < 10'd3) rd_sel = BW_TL_O0 + step[6:0];
        else if (step < 10'd9) rd_sel = BW_TL_S0 + step[6:0] - 7'd3;
        rd_attr = step[5:0] - 6'd9;
      end
      default: ;
    endcase
  end

  // Opacity clamp and SH rounding of the record being read out.
  wire [31:0] rd_fp16_in = rd_value;
  wire [15:0] rd_half;
  wire below_zero;
  wire above_one;

  bw_fp32_to_fp16 u_half (
      .a(rd_fp16_in),
      .y(rd_half)
  );

  bw_fp32_cmp u_cmp_zero (
      .a    (rd_value),
      .b    (32'd0),
      .lt   (below_zero),
      .eq   (),
      .unord()
  );

  bw_fp32_cmp u_cmp_one (
      .a    (FP32_ONE),
      .b    (rd_value),
      .lt   (above_one),
      .eq   (),
      .unord()
  );

  wire [31:0] clamped = above_one ? FP32_ONE : below_zero ? 32'd0 : rd_value;

  wire winner_scan = (seq == Q_WINNER);

  always @(*) begin
    cmp_a = rd_value;
    cmp_b = winner_scan ? best : zmin;
  end

  always @(*) begin
    sc_add_go   = 1'b0;
    sc_mul_go   = 1'b0;
    sc_recip_go = 1'b0;
    sc_a        = acc;
    sc_b        = rd_value;
    if (!waiting) begin
      case (seq)
        Q_CONST: begin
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
        Q_SUM, Q_DEPTH: sc_add_go = (lane != 4'd0);
        Q_RECIP: sc_recip_go = 1'b1;
        default: ;
      endcase
    end
  end

  wire busy_lanes = |lane_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq           <= Q_IDLE;
      step          <= 10'd0;
      lane          <= 4'd0;
      waiting       <= 1'b0;
      const_step    <= 4'd0;
      alias_valid   <= 1'b0;
      rep_valid     <= 1'b0;
      fin_done      <= 1'b0;
      fin_pending   <= 1'b0;
      pos_start     <= 1'b0;
      lane_take     <= 1'b0;
      ext_load_dist <= 1'b0;
    end else if (abort || tile_start) begin
      seq           <= Q_IDLE;
      waiting       <= 1'b0;
      alias_valid   <= 1'b0;
      rep_valid     <= 1'b0;
      fin_done      <= 1'b0;
      fin_pending   <= 1'b0;
      pos_start     <= 1'b0;
      lane_take     <= 1'b0;
      ext_load_dist <= 1'b0;
    end else begin
      fin_done <= 1'b0;
      pos_start <= 1'b0;
      lane_take <= 1'b0;
      ext_load_dist <= 1'b0;
      if (alias_valid && alias_ready) alias_valid <= 1'b0;
      if (fin_start) fin_pending <= 1'b1;
      if (sc_add_go || sc_mul_go || sc_recip_go) waiting <= 1'b1;
      if (sc_done) waiting <= 1'b0;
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
          if (step == 10'd6) seq <= Q_READY;
        end

        Q_READY: begin
          if (dist_full && !alias_valid) begin
            lane_take     <= 1'b1;
            ext_load_dist <= 1'b1;
            lane_pixel    <= dist_pixel;
            lane_px       <= dist_pixel[4:0];
            lane_py       <= dist_pixel[9:5];
            seq           <= Q_KERNEL;
            step          <= 10'd0;
          end else if (fin_pending && !dist_open && !busy_lanes) begin
            fin_pending <= 1'b0;
            seq         <= Q_FINAL;
            step        <= 10'd0;
          end
        end

        Q_KERNEL: begin
          step <= step + 10'd1;
          if (step == 10'd12) begin
            seq  <= Q_MIN;
            lane <= 4'd0;
          end
        end

        Q_MIN: begin
          if (lane == 4'd0 || rd_lt) zmin <= rd_value;
          lane <= lane + 4'd1;
          if (last_lane) begin
            seq  <= Q_EXP;
            step <= 10'd0;
          end
        end

        Q_EXP: begin
          step <= step + 10'd1;
          if (step == 10'd10) begin
            seq  <= Q_SUM;
            lane <= 4'd0;
          end
        end

        Q_SUM: begin
          if (lane == 4'd0) begin
            acc  <= rd_value;
            lane <= 4'd1;
            if (last_lane) seq <= Q_RECIP;
          end else if (sc_done) begin
            acc  <= sc_y;
            lane <= lane + 4'd1;
            if (last_lane) seq <= Q_RECIP;
          end
        end

        Q_RECIP: begin
          if (sc_done) begin
            norm <= sc_y;
            seq  <= Q_WEIGHT;
            step <= 10'd0;
          end
        end

        Q_WEIGHT: begin
          step <= step + 10'd1;
          if (step == 10'd6) begin
            seq  <= Q_WINNER;
            lane <= 4'd0;
          end
        end

        Q_WINNER: begin
          if (lane == 4'd0 || rd_gt) begin
            best   <= rd_value;
            winner <= lane;
          end
          lane <= lane + 4'd1;
          if (last_lane) begin
            seq  <= Q_DEPTH;
            lane <= 4'd0;
          end
        end

        Q_DEPTH: begin
          if (lane == 4'd0) begin
            acc  <= rd_value;
            lane <= 4'd1;
            if (last_lane) begin
              seq          <= Q_POSITION;
              interp_depth <= rd_value;
              pos_start    <= 1'b1;
            end
          end else if (sc_done) begin
            acc  <= sc_y;
            lane <= lane + 4'd1;
            if (last_lane) begin
              seq          <= Q_POSITION;
              interp_depth <= sc_y;
              pos_start    <= 1'b1;
            end
          end
        end

        Q_POSITION: begin
          if (pos_done) begin
            world <= pos_value;
            seq   <= Q_MOMENTS;
            step  <= 10'd0;
          end
        end

        Q_MOMENTS: begin
          step <= step + 10'd1;
          if (step == 10'd15 + {6'd0, probe_count}) seq <= Q_ALIAS;
        end

        Q_ALIAS: begin
          if (!alias_valid) begin
            alias_valid <= 1'b1;
            alias_pix   <= lane_pixel[44:28];
            alias_probe <= winner;
            seq         <= Q_READY;
          end
        end

        Q_FINAL: begin
          step <= step + 10'd1;
          if (step == fin_scale + 10'd48) seq <= Q_SETTLE;
        end

        Q_SETTLE: begin
          if (!busy_lanes) begin
            seq  <= Q_RECORD;
            lane <= 4'd0;
            step <= 10'd0;
          end
        end

        Q_RECORD: begin
          step <= step + 10'd1;
          if (step < 10'd9) rep_rec[32*step+:32] <= rd_value;
          else if (step == 10'd9) rep_rec[288+:32] <= clamped;
          else rep_rec[320+16*(step-10'd10)+:16] <= rd_half;
          if (step == 10'd57) begin
            rep_valid <= 1'b1;
            rep_pix   <= (lane < P) ? probe_slot[lane] : 17'd0;
            seq       <= Q_SEND;
          end
        end

        Q_SEND: begin
          if (rep_ready) begin
            rep_valid <= 1'b0;
            step      <= 10'd0;
            lane      <= lane + 4'd1;
            if (last_lane) begin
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

  assign idle = (seq == Q_IDLE || seq == Q_READY) && !dist_open && !alias_valid && !busy_lanes && !fin_pending;

endmodule
