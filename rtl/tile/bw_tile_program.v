// Tile-level program of the soft-assignment engine: constants, representatives and read-out.
module bw_tile_program (
    input  wire          clk,
    input  wire          rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [2585:0] job_cfg,       // bandwidths and epsilon only
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire          live,
    input  wire          level1,
    input  wire [   3:0] probe_count,
    input  wire [  31:0] stat_mean,
    input  wire [  31:0] stat_std,
    input  wire          probes_ready,
    input  wire          fin_start,
    output wire          accept,        // pixels may enter
    input  wire          stream_quiet,  // no pixel in flight
    // reciprocal of the weight sums
    input  wire          sum_go,
    input  wire [  31:0] sum_value,
    output wire          norm_valid,
    output wire [  31:0] norm_value,
    output reg  [  31:0] kx,
    output reg  [  31:0] kf,
    // lane commands
    output reg           cmd_valid_q,
    output reg  [   2:0] cmd_op_q,
    output reg  [   6:0] cmd_dst_q,
    output reg  [   6:0] cmd_a_q,
    output reg  [   6:0] cmd_b_q,
    output reg  [   6:0] cmd_c_q,
    output reg           cmd_neg_a_q,
    output reg           cmd_abs_a_q,
    output reg           cmd_neg_b_q,
    output reg  [   5:0] cmd_attr_q,
    output reg  [  31:0] bcast0_q,
    output reg  [  31:0] bcast1_q,
    input  wire [   9:0] lane_busy,
    output reg  [   6:0] rd_sel,        // lane read address of the next cycle
    output reg  [   5:0] rd_attr,
    input  wire [ 319:0] lane_read,     // read port of lane p at [32 p +: 32]
    input  wire [ 169:0] probe_slots,   // record slot of probe p at [17 p +: 17]
    // representatives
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
  localparam LANE_AL = BW_FP32_ADD_LAT + 1;  // the lanes register every operand
  localparam LANE_ML = BW_FP32_MUL_LAT + 1;
  localparam LANE_RL = BW_FP32_RECIP_LAT + 1;
  localparam LANE_FL = BW_FP32_FMA_LAT + 1;
  localparam [31:0] FP32_NEG_ZERO = 32'h8000_0000;
  integer i;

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

  // LANE READ PORT
  reg [3:0] rd_lane;
  wire [31:0] lane_rd[0:P-1];
  wire [16:0] probe_slot[0:P-1];

  genvar g;
  generate
    for (g = 0; g < P; g = g + 1) begin : g_view
      assign lane_rd[g]    = lane_read[32*g+:32];
      assign probe_slot[g] = probe_slots[17*g+:17];
    end
  endgenerate

  wire [31:0] read_value = (rd_lane < P) ? lane_rd[rd_lane] : 32'd0;

  // COMMANDS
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

  // SCALAR OPERATORS
  // A product alone runs on the fused operator with an addend of -0, which
  // gives the rounded product. The operators take their operands from
  // registers, so the step decode and the sum select end there.
  reg sc_fma_go;
  reg sc_recip_go;
  reg [31:0] sc_a;
  reg [31:0] sc_b;
  reg [31:0] sc_c;
  reg sc_fma_go_q;
  reg sc_recip_go_q;
  reg [31:0] sc_a_q;
  reg [31:0] sc_b_q;
  reg [31:0] sc_c_q;
  reg [31:0] sc_recip_a_q;  // own copy, so the seed stage sees no fan-out
  wire sc_fma_done;
  wire sc_recip_done;
  wire [31:0] sc_fma_y;
  wire [31:0] sc_recip_y;
  wire sc_done = sc_fma_done || sc_recip_done;
  wire [31:0] sc_y = sc_fma_done ? sc_fma_y : sc_recip_y;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sc_fma_go_q   <= 1'b0;
      sc_recip_go_q <= 1'b0;
    end else begin
      sc_fma_go_q   <= sc_fma_go;
      sc_recip_go_q <= sc_recip_go;
    end
  end

  always @(posedge clk) begin
    sc_a_q <= sc_a;
    sc_b_q <= sc_b;
    sc_c_q <= sc_c;
    if (sc_recip_go) sc_recip_a_q <= sc_a;
  end

  bw_fp32_fma u_sc_fma (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (sc_fma_go_q),
      .a        (sc_a_q),
      .b        (sc_b_q),
      .c        (sc_c_q),
      .out_valid(sc_fma_done),
      .y        (sc_fma_y)
  );

  bw_fp32_recip u_sc_recip (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (sc_recip_go_q),
      .a        (sc_recip_a_q),
      .out_valid(sc_recip_done),
      .y        (sc_recip_y)
  );

  assign norm_valid = sc_recip_done;
  assign norm_value = sc_recip_y;

  // SEQUENCER
  localparam [4:0] Q_IDLE = 5'd0;
  localparam [4:0] Q_CONST = 5'd1;  // tile constants on the scalar operators
  localparam [4:0] Q_OFFSET = 5'd2;  // probe offsets on the lanes
  localparam [4:0] Q_READY = 5'd3;  // pixels stream through the lanes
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
  localparam [9:0] F_SPREAD = F_QQ + ((LANE_ML + 1 > 6) ? LANE_ML + 1 : 6);
  localparam [9:0] F_COV = F_SPREAD + ((LANE_FL + 1 > 6) ? LANE_FL + 1 : 6);
  localparam [9:0] F_INIT = F_COV + 6;
  localparam [9:0] FIN_ATTR = F_INIT + 1;

  reg [4:0] seq;
  reg fin_pending;
  reg [9:0] step;
  reg waiting;
  reg [31:0] acc;
  reg [3:0] const_step;
  reg [3:0] out_lane;
  reg [3:0] recip_pending;
  wire last_out = (out_lane == probe_count - 4'd1);

  // Attribute pass of the representatives, one multiply-add per lane and cycle.
  wire [9:0] attr_steps = {probe_count, 6'd0} - {2'd0, probe_count, 4'd0} + {6'd0, probe_count};
  wire [9:0] fin_scale = FIN_ATTR + attr_steps;
  wire [9:0] attr_offset = step - FIN_ATTR;
  reg [3:0] attr_probe;
  reg [5:0] attr_index;

  // The lanes register their read port, so the read address decodes the
  // attribute pass one step ahead of the command.
  wire [9:0] read_offset = attr_offset + 10'd1;
  reg [5:0] read_index;

  // Covariance pair of each spread step: 00 01 02 11 12 22.
  wire [2:0] spread_index = step[2:0] - F_SPREAD[2:0];
  wire [2:0] spread_j = (spread_index < 3'd3) ? 3'd0 : (spread_index < 3'd5) ? 3'd1 : 3'd2;
  wire [ 2:0] spread_k = (spread_index < 3'd3) ? spread_index : (spread_index < 3'd5) ? spread_index - 3'd2 : 3'd2;

  always @(*) begin
    attr_probe = 4'd0;
    attr_index = 6'd0;
    for (i = 0; i < P; i = i + 1) begin
      if (attr_offset >= 10'd49 * i[9:0] && attr_offset < 10'd49 * (i[9:0] + 10'd1)) begin
        attr_probe = i[3:0];
        attr_index = attr_offset[5:0] - 6'd49 * i[5:0];
      end
    end
    read_index = 6'd0;
    for (i = 0; i < P; i = i + 1) begin
      if (read_offset >= 10'd49 * i[9:0] && read_offset < 10'd49 * (i[9:0] + 10'd1))
        read_index = read_offset[5:0] - 6'd49 * i[5:0];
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
    rd_attr = read_index;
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
        else if (step >= F_SPREAD && step < F_SPREAD + 10'd6) begin
          issue(BW_TL_FMA, BW_TL_QQ0 + step[6:0] - F_SPREAD[6:0], BW_TL_MM0 + {4'd0, spread_j},
                BW_TL_MM0 + {4'd0, spread_k}, BW_TL_QQ0 + step[6:0] - F_SPREAD[6:0]);
          cmd_neg_a = 1'b1;
        end else if (step >= F_COV && step < F_COV + 10'd6)
          issue(BW_TL_ADD, BW_TL_S0 + step[6:0] - F_COV[6:0], BW_TL_S0 + step[6:0] - F_COV[6:0],
                BW_TL_QQ0 + step[6:0] - F_COV[6:0], BW_TL_SRC_ZERO);
        else if (step == F_INIT)
          issue(BW_TL_INIT, BW_TL_TA, BW_TL_SRC_ZERO, BW_TL_SRC_ZERO, BW_TL_SRC_ZERO);
        else if (step >= FIN_ATTR && step < fin_scale) begin
          issue(BW_TL_FMA, BW_TL_DST_ACC, BW_TL_N0 + {3'd0, attr_probe}, BW_TL_SRC_B0,
                BW_TL_SRC_ACC);
          cmd_attr = attr_index;
        end else if (step >= fin_scale && step < fin_scale + 10'd49) begin
          issue(BW_TL_MUL, BW_TL_DST_ACC, BW_TL_SRC_ACC, BW_TL_CW, BW_TL_SRC_ZERO);
          cmd_attr = step[5:0] - fin_scale[5:0];
        end
      end
      Q_SETTLE, Q_SEND: rd_sel = BW_TL_O0;
      Q_RECORD: begin
        rd_lane = out_lane;
        rd_sel  = BW_TL_SRC_ACC;
        if (step < 10'd2) rd_sel = BW_TL_O0 + step[6:0] + 7'd1;
        else if (step < 10'd8) rd_sel = BW_TL_S0 + step[6:0] - 7'd2;
        rd_attr = step[5:0] - 6'd8;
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
    sc_fma_go   = 1'b0;
    sc_recip_go = sum_go;
    sc_a        = (seq == Q_CONST) ? acc : sum_value;
    sc_b        = 32'd0;
    sc_c        = FP32_NEG_ZERO;
    if (!waiting && seq == Q_CONST) begin
      case (const_step)
        4'd0: begin
          sc_fma_go = 1'b1;
          sc_a = beta_x;
          sc_b = beta_x;
        end
        4'd1, 4'd3, 4'd5: sc_recip_go = 1'b1;
        4'd2: begin
          sc_fma_go = 1'b1;
          sc_a = beta_f;
          sc_b = beta_f;
        end
        4'd4: begin
          sc_fma_go = 1'b1;
          sc_a = beta_d;
          sc_b = stat_std;
          sc_c = epsilon;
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
        if (sc_fma_go || sc_recip_go) waiting <= 1'b1;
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
            else if (const_step == 4'd5) begin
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
          if (fin_pending && stream_quiet && !busy_lanes && recip_pending == 4'd0) begin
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

  // RECIPROCALS IN FLIGHT
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) recip_pending <= 4'd0;
    else
      recip_pending <= recip_pending + {3'd0, sc_recip_go && seq == Q_READY} -
        {3'd0, sc_recip_done && recip_pending != 4'd0};
  end

  assign accept = (seq == Q_READY) && !fin_pending;
  assign idle = (seq == Q_IDLE || seq == Q_READY) && !busy_lanes && !fin_pending && recip_pending == 4'd0;

endmodule
