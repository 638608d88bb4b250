// Chain input of the vector unit: read data, held scalars and hypothesis indices.
/* verilator lint_off PINCONNECTEMPTY */  // the converters run without valids
module bw_vec_feed (
    clk,
    rst_n,
    fmt32,
    neg,
    pair,
    spma_rsp_valid,
    spma_rsp_data,
    spmb_rsp_valid,
    spmb_rsp_data,
    in_tag,
    hyp_word,
    acc_old,
    tree_valid,
    tree_tag,
    tree_value,
    tree_value_hi,
    chain_valid,
    chain_dst,
    chain_j,
    chain_y,
    in_x,
    hyp_index,
    sa_lo_all,
    sa_hi_all,
    sb_lo_all,
    sb_hi_all,
    vreg,
    stats
);

  `include "bw_defs.vh"
  `include "bw_fp.vh"
  `include "bw_vec.vh"

  localparam JW = BW_VEC_JW;
  localparam SLOTS = BW_VEC_SLOTS;

  input wire clk;
  input wire rst_n;
  input wire fmt32;
  input wire neg;
  input wire pair;
  input wire spma_rsp_valid;
  input wire [BW_SPM_DW-1:0] spma_rsp_data;
  input wire spmb_rsp_valid;
  input wire [BW_SPM_DW-1:0] spmb_rsp_data;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BW_VEC_TAG_W-1:0] in_tag;  // source, slot and zero flags
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [4:0] hyp_word;
  input wire [1023:0] acc_old;
  input wire tree_valid;
  input wire [JW:0] tree_tag;
  input wire [31:0] tree_value;
  input wire [31:0] tree_value_hi;
  input wire chain_valid;
  input wire [3:0] chain_dst;
  input wire [JW-1:0] chain_j;
  input wire [1023:0] chain_y;
  output reg [1023:0] in_x;
  output wire [511:0] hyp_index;  // beside in_x
  output wire [32*SLOTS-1:0] sa_lo_all;
  output wire [32*SLOTS-1:0] sa_hi_all;
  output wire [32*SLOTS-1:0] sb_lo_all;
  output wire [32*SLOTS-1:0] sb_hi_all;
  output reg [1023:0] vreg;
  output wire [95:0] stats;

  // READ DATA
  reg [511:0] hold_a;
  reg [511:0] hold_b;

  always @(posedge clk) begin
    if (spma_rsp_valid) hold_a <= spma_rsp_data;
    if (spmb_rsp_valid) hold_b <= spmb_rsp_data;
  end

  wire [511:0] data_a = spma_rsp_valid ? spma_rsp_data : hold_a;
  wire [511:0] data_b = spmb_rsp_valid ? spmb_rsp_data : hold_b;

  // SCALARS, VECTOR REGISTER AND STATISTICS
  // Outside pair operations both halves of a slot hold the same scalar.
  reg [31:0] sa_lo[0:SLOTS-1];
  reg [31:0] sa_hi[0:SLOTS-1];
  reg [31:0] sb_lo[0:SLOTS-1];
  reg [31:0] sb_hi[0:SLOTS-1];
  reg [31:0] stat0;
  reg [31:0] stat1;
  reg [31:0] stat2;
  wire [JW-1:0] tree_j = tree_tag[JW-1:0];
  wire [31:0] tree_hi = pair ? tree_value_hi : tree_value;
  wire [31:0] chain_hi = pair ? chain_y[543:512] : chain_y[31:0];

  always @(posedge clk) begin
    if (tree_valid) begin
      if (tree_tag[JW]) begin
        sb_lo[tree_j] <= tree_value;
        sb_hi[tree_j] <= tree_hi;
      end else begin
        sa_lo[tree_j] <= tree_value;
        sa_hi[tree_j] <= tree_hi;
      end
    end
    if (chain_valid) begin
      case (chain_dst)
        BW_VEC_DST_SA: begin
          sa_lo[chain_j] <= chain_y[31:0];
          sa_hi[chain_j] <= chain_hi;
        end
        BW_VEC_DST_SB: begin
          sb_lo[chain_j] <= chain_y[31:0];
          sb_hi[chain_j] <= chain_hi;
        end
        BW_VEC_DST_VREG: vreg <= chain_y;
        BW_VEC_DST_ST0: stat0 <= chain_y[31:0];
        BW_VEC_DST_ST1: begin
          stat1 <= chain_y[31:0];
          sa_lo[0] <= chain_y[31:0];
          sa_hi[0] <= chain_y[31:0];
        end
        BW_VEC_DST_ST2: stat2 <= chain_y[31:0];
        default: ;
      endcase
    end
  end

  assign stats = {stat2, stat1, stat0};

  genvar l;
  generate
    for (l = 0; l < SLOTS; l = l + 1) begin : g_scalars
      assign sa_lo_all[l*32+:32] = sa_lo[l];
      assign sa_hi_all[l*32+:32] = sa_hi[l];
      assign sb_lo_all[l*32+:32] = sb_lo[l];
      assign sb_hi_all[l*32+:32] = sb_hi[l];
    end
  endgenerate

  // SOURCE SELECT
  wire [2:0] in_src = in_tag[BW_VEC_C_SRC+:3];
  wire [JW-1:0] in_j = in_tag[BW_VEC_T_J+:JW];
  wire [1023:0] widened;
  integer i;

  generate
    for (l = 0; l < 32; l = l + 1) begin : g_widen
      bw_fp16_to_fp32 u_widen (
          .a(data_a[l*16+:16]),
          .y(widened[l*32+:32])
      );
    end
  endgenerate

  always @(*) begin
    case (in_src)
      BW_VEC_SRC_RA: in_x = fmt32 ? {in_tag[BW_VEC_T_PAIR] ? data_b : 512'd0, data_a} : widened;
      BW_VEC_SRC_RB: in_x = {512'd0, data_a};
      BW_VEC_SRC_ACC: in_x = acc_old;
      BW_VEC_SRC_SA: in_x = {{16{sa_hi[in_j]}}, {16{sa_lo[in_j]}}};
      default: in_x = {{16{sb_hi[in_j]}}, {16{sb_lo[in_j]}}};
    endcase
    if (neg && (in_src == BW_VEC_SRC_RA)) begin
      for (i = 0; i < 32; i = i + 1) in_x[i*32+31] = ~in_x[i*32+31];
    end
    if (in_tag[BW_VEC_T_ZERO]) in_x[511:0] = 512'd0;
    if ((in_tag[BW_VEC_T_ZERO] && !in_tag[BW_VEC_T_PAIR]) || in_tag[BW_VEC_T_ZEROB])
      in_x[1023:512] = 512'd0;
  end

  // HYPOTHESIS INDEX
  // The conversion starts ahead of the chain's input by its latency, from the read delay line.
  generate
    for (l = 0; l < 16; l = l + 1) begin : g_index
      bw_int32_to_fp32 u_index (
          .clk(clk),
          .rst_n(rst_n),
          .en(1'b1),
          .in_valid(1'b0),
          .a({23'd0, hyp_word, 4'd0} + l),
          .out_valid(),
          .y(hyp_index[l*32+:32])
      );
    end
  endgenerate

endmodule
