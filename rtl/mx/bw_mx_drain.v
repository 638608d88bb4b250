// Drain of finished passes: scale, bias, ReLU, FP16 rounding and output writes.
/* verilator lint_off PINCONNECTEMPTY */  // unused outputs of shared blocks are left open
module bw_mx_drain #(
    parameter DIM = 32
) (
    clk,
    rst_n,
    cfg,
    start,
    flush,
    reserve,
    pass_g,
    pass_h,
    pass_b,
    cap_valid,
    cap_slot,
    head,
    shift,
    sb_start,
    sb_g,
    sb_valid,
    sb_idx,
    sb_data,
    wq_valid,
    wq_ready,
    wq_addr,
    wq_data,
    wq_strb,
    shadow_busy,
    fault,
    busy
);

  `include "bw_defs.vh"
  `include "bw_fp.vh"
  `include "bw_mx.vh"

  localparam ENTRIES = 4 * DIM;
  localparam EW = $clog2(ENTRIES);
  localparam integer LAST_POP = ENTRIES - 1;
  localparam FMA_LAT = BW_FP32_FMA_LAT;
  localparam MUL_LAT = BW_FP32_MUL_LAT;
  localparam OUT_LAT = 2;  // ReLU result, FP16 result
  localparam LINE_LAT = MUL_LAT + FMA_LAT + OUT_LAT;
  localparam QDEPTH = 2;
  localparam integer DIM_LOW = DIM % 32;  // lane of part 1; the full array has one part
  localparam QW = DIM + 2 + BW_SPM_AW + DIM * 16;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_CAPTURE = 2'd1;
  localparam [1:0] ST_SCALE = 2'd2;
  localparam [1:0] ST_POP = 2'd3;

  input wire clk;
  input wire rst_n;
  input wire [BW_MX_CFG_W-1:0] cfg;
  input wire start;
  input wire flush;
  input wire reserve;  // the last group of a pass starts
  input wire [3:0] pass_g;
  input wire [1:0] pass_h;
  input wire [11:0] pass_b;
  input wire cap_valid;
  input wire [1:0] cap_slot;
  input wire [DIM*33-1:0] head;  // per lane, a sum and its rounding increment
  output wire shift;
  output reg sb_start;
  output wire [3:0] sb_g;
  input wire sb_valid;
  input wire [1:0] sb_idx;
  input wire [BW_SPM_DW-1:0] sb_data;
  output wire wq_valid;
  input wire wq_ready;
  output wire [BW_SPM_AW-1:0] wq_addr;
  output wire [BW_SPM_DW-1:0] wq_data;
  output wire [BW_SPM_SW-1:0] wq_strb;
  output wire shadow_busy;
  output reg fault;
  output wire busy;

  // OPERATION FIELDS
  wire int8 = cfg[BW_MX_F_INT8];
  wire sb = cfg[BW_MX_F_SB];
  wire relu = cfg[BW_MX_F_RELU];
  wire scores = cfg[BW_MX_F_SCORE];
  wire [5:0] tail = cfg[BW_MX_F_TAIL+:6];
  wire [4:0] kwd = cfg[BW_MX_F_CW+:5];
  wire [4:0] ow = cfg[BW_MX_F_OW+:5];
  wire [16:0] npo = cfg[BW_MX_F_NPO+:17];
  wire [BW_SPM_AW-1:0] w_base = cfg[BW_MX_F_W_BASE+:BW_SPM_AW];
  wire [BW_SPM_AW-1:0] w_len = cfg[BW_MX_F_W_LEN+:BW_SPM_AW];

  // PASS CONTROL
  reg [1:0] state;
  reg [3:0] drain_g;
  reg [1:0] drain_h;
  reg [11:0] drain_b;
  reg [EW-1:0] pop_count;
  reg [2:0] sb_seen;
  reg [4:0] inflight;  // popped and not yet at the write queue
  wire advance;  // every drain stage moves
  reg [2047:0] scale_bias;  // 32 scales then 32 biases of the output word
  wire pop = (state == ST_POP) && advance && !flush;
  wire pop_last = (pop_count == LAST_POP[EW-1:0]);
  wire front_busy;  // popped entries not yet past the scale and bias registers

  assign shift = pop;
  assign sb_g  = drain_g;

  // NEXT PASS
  // The last group of a pass may start while the pass before it is still popped. Its place is
  // kept here, and the issue holds its last quad until the drain takes it, so the capture never
  // meets a shadow that is still shifting.
  reg pend;
  reg [3:0] pend_g;
  reg [1:0] pend_h;
  reg [11:0] pend_b;
  reg sb_wait;  // scale and bias reads wait for the previous pass to pass the scale registers
  wire take_new = (state == ST_IDLE) || (pop && pop_last);
  wire take_pend = pend && pop && pop_last;

  assign shadow_busy = pend;

  always @(posedge clk) begin
    if (reserve && !take_new) begin
      pend_g <= pass_g;
      pend_h <= pass_h;
      pend_b <= pass_b;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      drain_g <= 4'd0;
      drain_h <= 2'd0;
      drain_b <= 12'd0;
      pop_count <= {EW{1'b0}};
      sb_seen <= 3'd0;
      sb_start <= 1'b0;
      sb_wait <= 1'b0;
      pend <= 1'b0;
    end else if (start || flush) begin
      state <= ST_IDLE;
      sb_start <= 1'b0;
      sb_wait <= 1'b0;
      pend <= 1'b0;
    end else begin
      sb_start <= 1'b0;
      if (reserve && !take_new) pend <= 1'b1;
      else if (take_pend) pend <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (reserve) begin
            state   <= ST_CAPTURE;
            drain_g <= pass_g;
            drain_h <= pass_h;
            drain_b <= pass_b;
          end
        end
        ST_CAPTURE: begin
          if (cap_valid && (cap_slot == 2'd3)) begin
            state <= sb ? ST_SCALE : ST_POP;
            sb_wait <= sb;
            sb_seen <= 3'd0;
            pop_count <= {EW{1'b0}};
          end
        end
        ST_SCALE: begin
          if (sb_wait && !front_busy) begin
            sb_start <= 1'b1;
            sb_wait  <= 1'b0;
          end
          if (sb_valid) sb_seen <= sb_seen + 3'd1;
          if (sb_seen == 3'd4) state <= ST_POP;
        end
        default: begin
          if (pop) begin
            pop_count <= pop_count + 1'b1;
            if (pop_last) begin
              if (take_pend) begin
                state   <= ST_CAPTURE;
                drain_g <= pend_g;
                drain_h <= pend_h;
                drain_b <= pend_b;
              end else if (reserve) begin
                state   <= ST_CAPTURE;
                drain_g <= pass_g;
                drain_h <= pass_h;
                drain_b <= pass_b;
              end else begin
                state <= ST_IDLE;
              end
            end
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (state == ST_CAPTURE && !sb) begin
      scale_bias <= {{32{BW_MX_NEG_ZERO}}, {32{BW_MX_ONE}}};
    end else if (sb_valid) begin
      scale_bias[sb_idx*512+:512] <= sb_data;
    end
  end

  // POPPED ENTRY
  // Pop k leaves row k / 4, slot k mod 4, which is block pixel (k mod 4) * DIM + k / 4.
  wire [EW-1:0] pop_e = {pop_count[1:0], pop_count[EW-1:2]};
  wire [18:0] pop_base = {7'd0, drain_b} << EW;
  wire [18:0] pop_p = pop_base + {{(19 - EW) {1'b0}}, pop_e};
  // A deconvolution row has its pixels two apart in W.
  wire [18:0] pop_pitch = cfg[BW_MX_F_DC] ? {pop_p[17:0], 1'b0} : pop_p;
  wire [23:0] pop_offset = pop_pitch * ow + {20'd0, drain_g};
  wire [23:0] pop_top = {11'd0, w_base} + pop_offset;
  wire pop_inside = (pop_offset < {11'd0, w_len}) && (pop_top < BW_SPM_WORDS);
  wire pop_exists = (pop_p < {2'd0, npo});

  // Scores past the sequence length in the last output word are not written.
  wire tail_word = scores && (tail != 6'd0) && ({1'b0, drain_g} == ow - 5'd1);
  wire [DIM-1:0] pop_lanes;

  genvar j;
  generate
    for (j = 0; j < DIM; j = j + 1) begin : g_lane
      wire [6:0] lane = {5'd0, drain_h} * DIM[6:0] + j[6:0];
      assign pop_lanes[j] = !tail_word || (lane < {1'b0, tail});
    end
  endgenerate

  // The popped row is registered before the conversion, because it comes straight from the
  // far side of the array. From here to the write queue every stage moves on advance, so a
  // stalled lane holds the whole chain and the queue needs no room for what is in flight.
  localparam CV_LAT = BW_INT32_TO_FP32_LAT + 1;
  reg p1_valid;
  reg p1_write;
  reg [1:0] p1_h;
  reg [DIM-1:0] p1_lanes;
  reg [BW_SPM_AW-1:0] p1_addr;
  reg [DIM*32-1:0] p1_head;
  reg [DIM-1:0] p1_up;
  reg [CV_LAT-1:0] cv_valid;
  reg cv_write[0:CV_LAT-1];
  reg [1:0] cv_h[0:CV_LAT-1];
  reg [DIM-1:0] cv_lanes[0:CV_LAT-1];
  reg [BW_SPM_AW-1:0] cv_addr[0:CV_LAT-1];
  reg [DIM*32-1:0] cv_head[0:CV_LAT-1];
  reg s0_valid;
  reg s0_write;
  reg [1:0] s0_h;
  reg [DIM-1:0] s0_lanes;
  reg [BW_SPM_AW-1:0] s0_addr;
  reg [DIM*32-1:0] s0_value;
  reg [DIM*32-1:0] s0_scale;
  reg [DIM*32-1:0] s0_bias;
  wire [DIM*32-1:0] converted;
  wire [DIM*32-1:0] head_sum;
  wire [DIM-1:0] head_up;
  wire [DIM*32-1:0] p1_rounded;
  integer k;

  // ROUNDING OF THE SUMS
  // The elements leave the last rounding increment of an FP16 sum to the drain. Added to the
  // magnitude bits it carries into the exponent, and from the largest finite value to infinity.
  // An INT8 sum never has one.
  generate
    for (j = 0; j < DIM; j = j + 1) begin : g_round
      assign head_sum[j*32+:32] = head[j*33+:32];
      assign head_up[j] = head[j*33+32];
      assign p1_rounded[j*32+:32] = {p1_head[j*32+31], p1_head[j*32+:31] + {30'd0, p1_up[j]}};
    end
  endgenerate

  generate
    for (j = 0; j < DIM; j = j + 1) begin : g_conv
      /* verilator lint_off UNUSEDSIGNAL */
      wire lane_valid;  // every lane runs in step with the delay line
      /* verilator lint_on UNUSEDSIGNAL */
      bw_int32_to_fp32 #(
          .SHIFT_STAGE(1)
      ) u_conv (
          .clk(clk),
          .rst_n(rst_n),
          .en(advance),
          .in_valid(p1_valid),
          .a(p1_head[j*32+:32]),
          .out_valid(lane_valid),
          .y(converted[j*32+:32])
      );
    end
  endgenerate

  assign front_busy = p1_valid || (cv_valid != {CV_LAT{1'b0}});

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      p1_valid <= 1'b0;
      cv_valid <= {CV_LAT{1'b0}};
      s0_valid <= 1'b0;
      fault <= 1'b0;
    end else begin
      if (advance) begin
        p1_valid <= pop;
        cv_valid <= {cv_valid[CV_LAT-2:0], p1_valid};
        s0_valid <= cv_valid[CV_LAT-1];
      end
      if (start) fault <= 1'b0;
      else if (pop && pop_exists && !pop_inside) fault <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      p1_write <= pop_exists && pop_inside;
      p1_addr <= w_base + pop_offset[BW_SPM_AW-1:0];
      p1_head <= head_sum;
      p1_up <= head_up;
      p1_h <= drain_h;
      p1_lanes <= pop_lanes;
      cv_write[0] <= p1_write;
      cv_addr[0] <= p1_addr;
      cv_head[0] <= p1_rounded;
      cv_h[0] <= p1_h;
      cv_lanes[0] <= p1_lanes;
      for (k = 1; k < CV_LAT; k = k + 1) begin
        cv_write[k] <= cv_write[k-1];
        cv_addr[k] <= cv_addr[k-1];
        cv_head[k] <= cv_head[k-1];
        cv_h[k] <= cv_h[k-1];
        cv_lanes[k] <= cv_lanes[k-1];
      end
      s0_write <= cv_write[CV_LAT-1];
      s0_addr <= cv_addr[CV_LAT-1];
      s0_value <= int8 ? converted : cv_head[CV_LAT-1];
      s0_scale <= scale_bias[cv_h[CV_LAT-1]*DIM*32+:DIM*32];
      s0_bias <= scale_bias[1024+cv_h[CV_LAT-1]*DIM*32+:DIM*32];
      s0_h <= cv_h[CV_LAT-1];
      s0_lanes <= cv_lanes[CV_LAT-1];
    end
  end

  // ATTENTION SCALE
  // The scores are scaled by RN32(1 / sqrt(d)) for the head dimension d = 32 (index + 1).
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ 5:0] d_words = int8 ? {kwd, 1'b0} : {1'b0, kwd};  // 1 to 32
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ 4:0] d_index = d_words[4:0] - 5'd1;
  reg  [31:0] sigma;

  always @(*) begin
    case (d_index)
      5'd0: sigma = 32'h3E35_04F3;  // d = 32
      5'd1: sigma = 32'h3E00_0000;  // d = 64
      5'd2: sigma = 32'h3DD1_05EC;  // d = 96
      5'd3: sigma = 32'h3DB5_04F3;  // d = 128
      5'd4: sigma = 32'h3DA1_E89B;  // d = 160
      5'd5: sigma = 32'h3D93_CD3A;  // d = 192
      5'd6: sigma = 32'h3D88_D677;  // d = 224
      5'd7: sigma = 32'h3D80_0000;  // d = 256
      5'd8: sigma = 32'h3D71_5BEF;  // d = 288
      5'd9: sigma = 32'h3D64_F92E;  // d = 320
      5'd10: sigma = 32'h3D5A_514A;  // d = 352
      5'd11: sigma = 32'h3D51_05EC;  // d = 384
      5'd12: sigma = 32'h3D48_D2AB;  // d = 416
      5'd13: sigma = 32'h3D41_848F;  // d = 448
      5'd14: sigma = 32'h3D3A_F4BA;  // d = 480
      5'd15: sigma = 32'h3D35_04F3;  // d = 512
      5'd16: sigma = 32'h3D2F_9D53;  // d = 544
      5'd17: sigma = 32'h3D2A_AAAB;  // d = 576
      5'd18: sigma = 32'h3D26_1D5F;  // d = 608
      5'd19: sigma = 32'h3D21_E89B;  // d = 640
      5'd20: sigma = 32'h3D1E_01B3;  // d = 672
      5'd21: sigma = 32'h3D1A_5FB2;  // d = 704
      5'd22: sigma = 32'h3D16_FB06;  // d = 736
      5'd23: sigma = 32'h3D13_CD3A;  // d = 768
      5'd24: sigma = 32'h3D10_D0C3;  // d = 800
      5'd25: sigma = 32'h3D0E_00D5;  // d = 832
      5'd26: sigma = 32'h3D0B_5948;  // d = 864
      5'd27: sigma = 32'h3D08_D677;  // d = 896
      5'd28: sigma = 32'h3D06_7532;  // d = 928
      5'd29: sigma = 32'h3D04_32A5;  // d = 960
      5'd30: sigma = 32'h3D02_0C52;  // d = 992
      default: sigma = 32'h3D00_0000;  // d = 1024
    endcase
  end

  // The scores are rounded on their own before the scale and bias, so the multiply by sigma or by
  // one (exact) comes first. Every lane keeps its own copy of the factor, because one register
  // for all lanes drives every partial product of the row.
  wire [DIM*32-1:0] mul_y;
  wire mul_valid;
  wire [31:0] mul_factor = scores ? sigma : BW_MX_ONE;
  reg [DIM*32-1:0] mid_scale[0:MUL_LAT-1];
  reg [DIM*32-1:0] mid_bias[0:MUL_LAT-1];

  always @(posedge clk) begin
    if (advance) begin
      mid_scale[0] <= s0_scale;
      mid_bias[0]  <= s0_bias;
      for (k = 1; k < MUL_LAT; k = k + 1) begin
        mid_scale[k] <= mid_scale[k-1];
        mid_bias[k]  <= mid_bias[k-1];
      end
    end
  end

  generate
    for (j = 0; j < DIM; j = j + 1) begin : g_mul
      /* verilator lint_off UNUSEDSIGNAL */
      wire lane_valid;  // every lane runs in step with lane 0
      /* verilator lint_on UNUSEDSIGNAL */
      (* keep *) reg [31:0] lane_factor;

      always @(posedge clk) lane_factor <= mul_factor;

      bw_fp32_mul u_mul (
          .clk(clk),
          .rst_n(rst_n),
          .en(advance),
          .in_valid(s0_valid),
          .a(s0_value[j*32+:32]),
          .b(lane_factor),
          .out_valid(lane_valid),
          .y(mul_y[j*32+:32])
      );
      if (j == 0) begin : g_valid
        assign mul_valid = lane_valid;
      end
    end
  endgenerate

  // SCALE AND BIAS
  // One fused multiply-add, rounded once. Without scale and bias it runs v 1 + (-0), which is v.
  wire [DIM*32-1:0] fma_y;
  wire fma_valid;

  generate
    for (j = 0; j < DIM; j = j + 1) begin : g_fma
      wire lane_valid;
      /* verilator lint_off UNUSEDSIGNAL */
      wire lane_unused = lane_valid;  // every lane runs in step with lane 0
      /* verilator lint_on UNUSEDSIGNAL */
      bw_fp32_fma u_fma (
          .clk(clk),
          .rst_n(rst_n),
          .en(advance),
          .in_valid(mul_valid),
          .a(mul_y[j*32+:32]),
          .b(mid_scale[MUL_LAT-1][j*32+:32]),
          .c(mid_bias[MUL_LAT-1][j*32+:32]),
          .out_valid(lane_valid),
          .y(fma_y[j*32+:32])
      );
      if (j == 0) begin : g_valid
        assign fma_valid = lane_valid;
      end
    end
  endgenerate

  reg [LINE_LAT-1:0] write_line;
  reg [DIM+BW_SPM_AW+1:0] addr_line[0:LINE_LAT-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) write_line <= {LINE_LAT{1'b0}};
    else if (advance) write_line <= {write_line[LINE_LAT-2:0], s0_valid && s0_write};
  end

  always @(posedge clk) begin
    if (advance) begin
      addr_line[0] <= {s0_lanes, s0_h, s0_addr};
      for (k = 1; k < LINE_LAT; k = k + 1) addr_line[k] <= addr_line[k-1];
    end
  end

  // RELU AND FP16
  // The ReLU result and the FP16 result are registered, because the narrowing alone takes
  // most of a cycle and the write queue loads behind it.
  reg [DIM*32-1:0] relu_y;
  reg [DIM*16-1:0] out_half;
  reg relu_valid;
  reg out_valid;
  wire [DIM*32-1:0] relu_in;
  wire [DIM*16-1:0] narrow_y;

  generate
    for (j = 0; j < DIM; j = j + 1) begin : g_out
      wire [31:0] v = fma_y[j*32+:32];
      wire is_nan = (v[30:23] == 8'hFF) && (v[22:0] != 23'd0);
      assign relu_in[j*32+:32] = (relu && v[31] && !is_nan) ? 32'd0 : v;
      bw_fp32_to_fp16 u_narrow (
          .a(relu_y[j*32+:32]),
          .y(narrow_y[j*16+:16])
      );
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      relu_valid <= 1'b0;
      out_valid  <= 1'b0;
    end else if (advance) begin
      relu_valid <= fma_valid;
      out_valid  <= relu_valid;
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      relu_y   <= relu_in;
      out_half <= narrow_y;
    end
  end

  // WRITE QUEUE
  wire q_valid;
  wire q_in_ready;
  wire [QW-1:0] q_data;
  wire out_last = out_valid && write_line[LINE_LAT-1];
  wire out_push = out_last && q_in_ready;

  assign advance = !out_last || q_in_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) inflight <= 5'd0;
    else inflight <= inflight + {4'd0, pop} - {4'd0, out_valid && advance};
  end

  bw_fifo #(
      .W(QW),
      .DEPTH(QDEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(out_push),
      .in_ready(q_in_ready),
      .in_data({addr_line[LINE_LAT-1], out_half}),
      .out_valid(q_valid),
      .out_ready(wq_ready),
      .out_data(q_data),
      .count()
  );

  assign wq_valid = q_valid;
  assign wq_addr  = q_data[DIM*16+:BW_SPM_AW];
  wire [1:0] q_h = q_data[DIM*16+BW_SPM_AW+:2];
  wire [DIM-1:0] q_lanes = q_data[QW-1-:DIM];
  wire [DIM*2-1:0] lane_strb;

  generate
    for (j = 0; j < DIM; j = j + 1) begin : g_strb
      assign lane_strb[j*2+:2] = {2{q_lanes[j]}};
    end
  endgenerate
  wire [4:0] lane0 = q_h * DIM_LOW[4:0];

  wire [BW_SPM_DW-1:0] data_low;
  wire [BW_SPM_SW-1:0] strb_low;

  generate
    if (DIM < 32) begin : g_part
      assign data_low = {{(BW_SPM_DW - DIM * 16) {1'b0}}, q_data[DIM*16-1:0]};
      assign strb_low = {{(BW_SPM_SW - DIM * 2) {1'b0}}, lane_strb};
    end else begin : g_whole
      assign data_low = q_data[BW_SPM_DW-1:0];
      assign strb_low = lane_strb;
    end
  endgenerate

  assign wq_data = data_low << (lane0 * 16);
  assign wq_strb = strb_low << (lane0 * 2);

  assign busy = (state != ST_IDLE) || (inflight != 5'd0) || q_valid;


endmodule
