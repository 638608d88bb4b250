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
  `include "bw_mx.vh"

  localparam ENTRIES = 4 * DIM;
  localparam EW = $clog2(ENTRIES);
  localparam integer LAST_POP = ENTRIES - 1;
  localparam MADD_LAT = 4;
  localparam QDEPTH = 7;
  localparam integer DIM_LOW = DIM % 32;  // lane of part 1; the full array has one part
  localparam QW = 2 + BW_SPM_AW + DIM * 16;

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
  input wire [DIM*32-1:0] head;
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
  output reg shadow_busy;
  output reg fault;
  output wire busy;

  // OPERATION FIELDS
  wire int8 = cfg[BW_MX_F_INT8];
  wire sb = cfg[BW_MX_F_SB];
  wire relu = cfg[BW_MX_F_RELU];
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
  reg [3:0] inflight;
  reg [2047:0] scale_bias;  // 32 scales then 32 biases of the output word
  wire [$clog2(QDEPTH+1)-1:0] q_count;
  wire room = ({1'b0, inflight} + {{(5 - $clog2(QDEPTH + 1)) {1'b0}}, q_count}) < QDEPTH;
  wire pop = (state == ST_POP) && room && !flush;
  wire pop_last = (pop_count == LAST_POP[EW-1:0]);

  assign shift = pop;
  assign sb_g  = drain_g;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      drain_g <= 4'd0;
      drain_h <= 2'd0;
      drain_b <= 12'd0;
      pop_count <= {EW{1'b0}};
      sb_seen <= 3'd0;
      sb_start <= 1'b0;
      shadow_busy <= 1'b0;
    end else if (start || flush) begin
      state <= ST_IDLE;
      sb_start <= 1'b0;
      shadow_busy <= 1'b0;
    end else begin
      sb_start <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (reserve) begin
            state <= ST_CAPTURE;
            drain_g <= pass_g;
            drain_h <= pass_h;
            drain_b <= pass_b;
            shadow_busy <= 1'b1;
          end
        end
        ST_CAPTURE: begin
          if (cap_valid && (cap_slot == 2'd3)) begin
            state <= sb ? ST_SCALE : ST_POP;
            sb_start <= sb;
            sb_seen <= 3'd0;
            pop_count <= {EW{1'b0}};
          end
        end
        ST_SCALE: begin
          if (sb_valid) sb_seen <= sb_seen + 3'd1;
          if (sb_seen == 3'd4) state <= ST_POP;
        end
        default: begin
          if (pop) begin
            pop_count <= pop_count + 1'b1;
            if (pop_last) begin
              state <= ST_IDLE;
              shadow_busy <= 1'b0;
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
  wire [23:0] pop_offset = pop_p * ow + {20'd0, drain_g};
  wire [23:0] pop_top = {11'd0, w_base} + pop_offset;
  wire pop_inside = (pop_offset < {11'd0, w_len}) && (pop_top < BW_SPM_WORDS);
  wire pop_exists = (pop_p < {2'd0, npo});

  reg s0_valid;
  reg s0_write;
  reg [1:0] s0_h;
  reg [BW_SPM_AW-1:0] s0_addr;
  reg [DIM*32-1:0] s0_value;
  reg [DIM*32-1:0] s0_scale;
  reg [DIM*32-1:0] s0_bias;
  wire [DIM*32-1:0] head_fp;

  genvar j;
  generate
    for (j = 0; j < DIM; j = j + 1) begin : g_conv
      wire [31:0] converted;
      bw_int32_to_fp32 u_conv (
          .a(head[j*32+:32]),
          .y(converted)
      );
      assign head_fp[j*32+:32] = int8 ? converted : head[j*32+:32];
    end
  endgenerate

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0_valid <= 1'b0;
      fault <= 1'b0;
    end else begin
      s0_valid <= pop;
      if (start) fault <= 1'b0;
      else if (pop && pop_exists && !pop_inside) fault <= 1'b1;
    end
  end

  always @(posedge clk) begin
    s0_write <= pop_exists && pop_inside;
    s0_addr <= w_base + pop_offset[BW_SPM_AW-1:0];
    s0_value <= head_fp;
    s0_scale <= scale_bias[drain_h*DIM*32+:DIM*32];
    s0_bias <= scale_bias[1024+drain_h*DIM*32+:DIM*32];
    s0_h <= drain_h;
  end

  // SCALE AND BIAS
  wire [DIM*32-1:0] madd_y;
  wire madd_valid;

  generate
    for (j = 0; j < DIM; j = j + 1) begin : g_madd
      wire lane_valid;
      /* verilator lint_off UNUSEDSIGNAL */
      wire lane_unused = lane_valid;  // every lane runs in step with lane 0
      /* verilator lint_on UNUSEDSIGNAL */
      bw_fp32_madd u_madd (
          .clk(clk),
          .rst_n(rst_n),
          .en(1'b1),
          .in_valid(s0_valid),
          .a(s0_value[j*32+:32]),
          .b(s0_scale[j*32+:32]),
          .c(s0_bias[j*32+:32]),
          .out_valid(lane_valid),
          .y(madd_y[j*32+:32])
      );
      if (j == 0) begin : g_valid
        assign madd_valid = lane_valid;
      end
    end
  endgenerate

  reg [MADD_LAT-1:0] write_line;
  reg [BW_SPM_AW+1:0] addr_line[0:MADD_LAT-1];
  integer k;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) write_line <= {MADD_LAT{1'b0}};
    else write_line <= {write_line[MADD_LAT-2:0], s0_valid && s0_write};
  end

  always @(posedge clk) begin
    addr_line[0] <= {s0_h, s0_addr};
    for (k = 1; k < MADD_LAT; k = k + 1) addr_line[k] <= addr_line[k-1];
  end

  // RELU AND FP16
  wire [DIM*16-1:0] out_half;

  generate
    for (j = 0; j < DIM; j = j + 1) begin : g_out
      wire [31:0] v = madd_y[j*32+:32];
      wire is_nan = (v[30:23] == 8'hFF) && (v[22:0] != 23'd0);
      wire [31:0] r = (relu && v[31] && !is_nan) ? 32'd0 : v;
      bw_fp32_to_fp16 u_narrow (
          .a(r),
          .y(out_half[j*16+:16])
      );
    end
  endgenerate

  wire out_push = madd_valid && write_line[MADD_LAT-1];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) inflight <= 4'd0;
    else inflight <= inflight + {3'd0, pop} - {3'd0, madd_valid};
  end

  // WRITE QUEUE
  wire q_valid;
  wire [QW-1:0] q_data;

  bw_fifo #(
      .W(QW),
      .DEPTH(QDEPTH)
  ) u_queue (
      .clk(clk),
      .rst_n(rst_n),
      .in_valid(out_push),
      .in_ready(),
      .in_data({addr_line[MADD_LAT-1], out_half}),
      .out_valid(q_valid),
      .out_ready(wq_ready),
      .out_data(q_data),
      .count(q_count)
  );

  assign wq_valid = q_valid;
  assign wq_addr  = q_data[DIM*16+:BW_SPM_AW];
  wire [1:0] q_h = q_data[QW-1-:2];
  wire [4:0] lane0 = q_h * DIM_LOW[4:0];

  wire [BW_SPM_DW-1:0] data_low;
  wire [BW_SPM_SW-1:0] strb_low;

  generate
    if (DIM < 32) begin : g_part
      assign data_low = {{(BW_SPM_DW - DIM * 16) {1'b0}}, q_data[DIM*16-1:0]};
      assign strb_low = {{(BW_SPM_SW - DIM * 2) {1'b0}}, {(DIM * 2) {1'b1}}};
    end else begin : g_whole
      assign data_low = q_data[BW_SPM_DW-1:0];
      assign strb_low = {BW_SPM_SW{1'b1}};
    end
  endgenerate

  assign wq_data = data_low << (lane0 * 16);
  assign wq_strb = strb_low << (lane0 * 2);

  assign busy = (state != ST_IDLE) || s0_valid || (|write_line) || (inflight != 4'd0) || q_valid;

endmodule
