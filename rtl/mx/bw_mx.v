// MAC array unit: CONV and GEMM on a DIM x DIM output-stationary array.
/* verilator lint_off PINCONNECTEMPTY */  // unused outputs of shared blocks are left open
/* verilator lint_off SYMRSVDWORD */  // abort is a port name of the unit contract
module bw_mx #(
    parameter DIM = 32
) (
    clk,
    rst_n,
    abort,
    idle,
    op_valid,
    op_ready,
    op_desc,
    op_tag,
    op_skip,
    ret_valid,
    ret_tag,
    ret_fault,
    spma_req_valid,
    spma_req_ready,
    spma_req_write,
    spma_req_addr,
    spma_req_wdata,
    spma_req_wstrb,
    spma_rsp_valid,
    spma_rsp_data,
    spmb_req_valid,
    spmb_req_ready,
    spmb_req_write,
    spmb_req_addr,
    spmb_req_wdata,
    spmb_req_wstrb,
    spmb_rsp_valid,
    spmb_rsp_data,
    wring_full,
    wring_open,
    wring_rel,
    perf_active
);

  `include "bw_defs.vh"
  `include "bw_mx.vh"

  localparam BLOCK_SHIFT = $clog2(4 * DIM);
  localparam integer BLOCK_ROUND = 4 * DIM - 1;

  input wire clk;
  input wire rst_n;
  input wire abort;
  output wire idle;
  input wire op_valid;
  output wire op_ready;
  input wire [BW_DESC_W-1:0] op_desc;
  input wire [BW_TAG_W-1:0] op_tag;
  input wire op_skip;
  output reg ret_valid;
  output reg [BW_TAG_W-1:0] ret_tag;
  output reg [BW_FAULT_W-1:0] ret_fault;
  output wire spma_req_valid;
  input wire spma_req_ready;
  output wire spma_req_write;
  output wire [BW_SPM_AW-1:0] spma_req_addr;
  output wire [BW_SPM_DW-1:0] spma_req_wdata;
  output wire [BW_SPM_SW-1:0] spma_req_wstrb;
  input wire spma_rsp_valid;
  input wire [BW_SPM_DW-1:0] spma_rsp_data;
  output wire spmb_req_valid;
  input wire spmb_req_ready;
  output wire spmb_req_write;
  output wire [BW_SPM_AW-1:0] spmb_req_addr;
  output wire [BW_SPM_DW-1:0] spmb_req_wdata;
  output wire [BW_SPM_SW-1:0] spmb_req_wstrb;
  input wire spmb_rsp_valid;
  input wire [BW_SPM_DW-1:0] spmb_rsp_data;
  input wire [BW_MX_RSLOTS-1:0] wring_full;
  input wire wring_open;
  output wire [BW_MX_RSLOTS-1:0] wring_rel;
  output wire perf_active;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_DECODE = 4'd1;
  localparam [3:0] ST_SIZE = 4'd2;
  localparam [3:0] ST_START = 4'd3;
  localparam [3:0] ST_RUN = 4'd4;
  localparam [3:0] ST_RETIRE = 4'd5;
  localparam [3:0] ST_ABORT = 4'd6;
  localparam [3:0] ST_HEAD = 4'd7;
  localparam [3:0] ST_ROW = 4'd8;
  localparam [3:0] ST_ROW_SET = 4'd9;
  localparam [3:0] ST_ROW_WAIT = 4'd10;

  // ISSUE QUEUE
  reg q_valid;
  reg [BW_DESC_W-1:0] q_desc;
  reg [BW_TAG_W-1:0] q_tag;
  reg q_skip;
  reg alive;
  reg [3:0] state;
  wire take = (state == ST_IDLE) && q_valid && !abort;

  assign op_ready = alive && !q_valid && !abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive   <= 1'b0;
      q_valid <= 1'b0;
      q_skip  <= 1'b0;
      q_tag   <= {BW_TAG_W{1'b0}};
    end else begin
      alive <= 1'b1;
      if (abort) q_valid <= 1'b0;
      else if (op_valid && op_ready) begin
        q_valid <= 1'b1;
        q_skip  <= op_skip;
        q_tag   <= op_tag;
      end else if (take) q_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (op_valid && op_ready) q_desc <= op_desc;
  end

  // DECODE
  wire [BW_DESC_W-1:0] d = q_desc;
  wire d_gemm = (d[BW_I_OPC+:BW_OPC_W] == BW_OPC_GEMM);
  wire d_conv = (d[BW_I_OPC+:BW_OPC_W] == BW_OPC_CONV);
  wire [1:0] c_mode = d[BW_MX_C_MODE+:2];
  wire [1:0] g_mode = d[BW_MX_G_MODE+:2];
  wire deconv_bad = c_mode[1] && (!d[BW_MX_C_STRIDE2] || (d[BW_MX_C_KSIZE+:3] < 3'd2) ||
      (d[BW_MX_C_KSIZE+:3] > 3'd4));
  wire [3:0] c_wring = d[BW_MX_C_WRING+:4];
  wire [2:0] c_ksize = d[BW_MX_C_KSIZE+:3];
  wire [5:0] c_square = c_ksize * c_ksize;
  wire [9:0] c_pitch = {4'd0, c_square} * ({7'd0, d[BW_MX_C_CINW+:3]} + 10'd1);  // K^2 CW
  // The handshake needs 32-word slots and one output word within three of them.
  wire [9:0] c_pitch_max = 10'd3 << (c_wring - 4'd4);
  wire wsync_bad = d[BW_MX_C_WSYNC] && ((c_wring < BW_MX_WSYNC_MIN[3:0]) || c_mode[1] ||
      (c_pitch > c_pitch_max));
  wire wcold_bad = d[BW_MX_C_WCOLD] && !d[BW_MX_C_WSYNC];
  wire conv_bad = deconv_bad || (c_ksize == 3'd0) || !d[BW_I_XUSE] || wcold_bad ||
      (d[BW_MX_X_RSVD+:6] != 6'd0) || (d[BW_MX_C_RING+:4] > 4'd9) || (c_wring > 4'd8) ||
      ((c_wring == 4'd0) && (d[BW_MX_X_WFIRST+:2] != 2'd0)) || wsync_bad;
  wire att_bad = !d[BW_I_XUSE] || (d[BW_MX_A_RSVD+:79] != 79'd0) ||
      (!d[BW_MX_G_INT8] && (d[BW_MX_A_TAIL+:6] >= 6'd32));
  wire gemm_bad = d[BW_MX_G_RSVD] || ((g_mode == 2'd3) && att_bad);
  wire d_illegal = d_conv ? conv_bad : (d_gemm ? gemm_bad : 1'b1);

  reg [BW_MX_CFG_W-1:0] cfg;
  reg [8:0] tile_h;
  reg cur_skip;
  reg cur_illegal;
  reg [BW_TAG_W-1:0] cur_tag;
  reg cur_fault;
  reg [2:0] heads_left;
  reg [BW_SPM_AW-1:0] a_stride;
  reg [BW_SPM_AW-1:0] b_stride;
  reg [BW_SPM_AW-1:0] w_stride;

  wire [8:0] cfg_tw = cfg[BW_MX_F_TW+:9];
  wire [2:0] cfg_k = cfg[BW_MX_F_K+:3];
  wire [4:0] cfg_cw = cfg[BW_MX_F_CW+:5];
  wire [16:0] conv_npo = cfg_tw * tile_h;
  wire [16:0] npo_now = cfg[BW_MX_F_GEMM] ? cfg[BW_MX_F_NPO+:17] : conv_npo;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [19:0] npo_round = {3'd0, npo_now} + BLOCK_ROUND[19:0];  // low bits are the remainder
  /* verilator lint_on UNUSEDSIGNAL */
  wire [5:0] k_square = cfg[BW_MX_F_KXN+:3] * cfg[BW_MX_F_KYN+:3];
  wire [8:0] groups = k_square * cfg_cw;

  // NEXT HEAD
  // A head's ranges are what is left of the operation's ranges past its stride, so every access
  // is still checked against the whole range. A base that runs off the scratchpad leaves an
  // empty range.
  wire [BW_SPM_AW:0] ra_next = {1'b0, cfg[BW_MX_F_RA_BASE+:BW_SPM_AW]} + {1'b0, a_stride};
  wire [BW_SPM_AW:0] rb_next = {1'b0, cfg[BW_MX_F_RB_BASE+:BW_SPM_AW]} + {1'b0, b_stride};
  wire [BW_SPM_AW:0] w_next = {1'b0, cfg[BW_MX_F_W_BASE+:BW_SPM_AW]} + {1'b0, w_stride};
  wire [BW_SPM_AW-1:0] ra_len_now = cfg[BW_MX_F_RA_LEN+:BW_SPM_AW];
  wire [BW_SPM_AW-1:0] rb_len_now = cfg[BW_MX_F_RB_LEN+:BW_SPM_AW];
  wire [BW_SPM_AW-1:0] w_len_now = cfg[BW_MX_F_W_LEN+:BW_SPM_AW];
  wire [BW_SPM_AW-1:0] ra_left = (ra_next[BW_SPM_AW] || (ra_len_now <= a_stride)) ?
      {BW_SPM_AW{1'b0}} : ra_len_now - a_stride;
  wire [BW_SPM_AW-1:0] rb_left = (rb_next[BW_SPM_AW] || (rb_len_now <= b_stride)) ?
      {BW_SPM_AW{1'b0}} : rb_len_now - b_stride;
  wire [BW_SPM_AW-1:0] w_left = (w_next[BW_SPM_AW] || (w_len_now <= w_stride)) ?
      {BW_SPM_AW{1'b0}} : w_len_now - w_stride;

  // DECONVOLUTION ROW FIELDS
  wire sub_empty;
  wire [8:0] sub_tw;
  wire [8:0] sub_xb;
  wire [8:0] sub_yb;
  wire [2:0] sub_kxn;
  wire [2:0] sub_kyn;
  wire sub_kx0;
  wire sub_ky0;
  wire [8:0] sub_ng;
  wire [BW_SPM_AW-1:0] sub_w_base;
  wire [BW_SPM_AW-1:0] sub_w_len;

  always @(posedge clk) begin
    if (take) begin
      cfg <= {BW_MX_CFG_W{1'b0}};
      cfg[BW_MX_F_GEMM] <= d_gemm;
      cfg[BW_MX_F_RA_BASE+:BW_SPM_AW] <= d[BW_I_RA_BASE+:BW_SPM_AW];
      cfg[BW_MX_F_RA_LEN+:BW_SPM_AW] <= d[BW_I_RA_LEN+:BW_SPM_AW];
      cfg[BW_MX_F_RB_BASE+:BW_SPM_AW] <= d[BW_I_RB_BASE+:BW_SPM_AW];
      cfg[BW_MX_F_RB_LEN+:BW_SPM_AW] <= d[BW_I_RB_LEN+:BW_SPM_AW];
      cfg[BW_MX_F_W_BASE+:BW_SPM_AW] <= d[BW_I_W_BASE+:BW_SPM_AW];
      cfg[BW_MX_F_W_LEN+:BW_SPM_AW] <= d[BW_I_W_LEN+:BW_SPM_AW];
      if (d_gemm) begin
        cfg[BW_MX_F_INT8] <= d[BW_MX_G_INT8];
        cfg[BW_MX_F_AT] <= (g_mode == 2'd1);
        cfg[BW_MX_F_BT] <= (g_mode == 2'd2) || ((g_mode == 2'd3) && !d[BW_MX_A_CTX]);
        cfg[BW_MX_F_SCORE] <= (g_mode == 2'd3) && !d[BW_MX_A_CTX];
        cfg[BW_MX_F_CTX] <= (g_mode == 2'd3) && d[BW_MX_A_CTX];
        cfg[BW_MX_F_TAIL+:6] <= (g_mode == 2'd3) ? d[BW_MX_A_TAIL+:6] : 6'd0;
        cfg[BW_MX_F_SB] <= d[BW_MX_G_SB];
        cfg[BW_MX_F_RELU] <= d[BW_MX_G_RELU];
        cfg[BW_MX_F_K+:3] <= 3'd1;
        cfg[BW_MX_F_KXN+:3] <= 3'd1;
        cfg[BW_MX_F_KYN+:3] <= 3'd1;
        cfg[BW_MX_F_CW+:5] <= {1'b0, d[BW_MX_G_KW+:4]} + 5'd1;
        cfg[BW_MX_F_OW+:5] <= {1'b0, d[BW_MX_G_NW+:4]} + 5'd1;
        cfg[BW_MX_F_NPO+:17] <= {5'd0, d[BW_MX_G_MM+:12]} + 17'd1;
        cfg[BW_MX_F_MWD+:8] <= {1'b0, d[BW_MX_G_MM+5+:7]} + 8'd1;
        tile_h <= 9'd1;
      end else begin
        cfg[BW_MX_F_INT8] <= c_mode[0];
        cfg[BW_MX_F_DC] <= c_mode[1];
        cfg[BW_MX_F_KXN+:3] <= d[BW_MX_C_KSIZE+:3];
        cfg[BW_MX_F_KYN+:3] <= d[BW_MX_C_KSIZE+:3];
        cfg[BW_MX_F_SB] <= d[BW_MX_C_SB];
        cfg[BW_MX_F_RELU] <= d[BW_MX_C_RELU];
        cfg[BW_MX_F_K+:3] <= d[BW_MX_C_KSIZE+:3];
        cfg[BW_MX_F_S2] <= d[BW_MX_C_STRIDE2];
        cfg[BW_MX_F_PAD+:2] <= d[BW_MX_C_PAD+:2];
        cfg[BW_MX_F_RING+:4] <= d[BW_MX_C_RING+:4];
        cfg[BW_MX_F_WRING+:4] <= d[BW_MX_C_WRING+:4];
        cfg[BW_MX_F_WSYNC] <= d[BW_MX_C_WSYNC];
        cfg[BW_MX_F_WFIRST+:2] <= d[BW_MX_X_WFIRST+:2];
        cfg[BW_MX_F_CW+:5] <= {2'd0, d[BW_MX_C_CINW+:3]} + 5'd1;
        cfg[BW_MX_F_OW+:5] <= {2'd0, d[BW_MX_C_COUTW+:3]} + 5'd1;
        cfg[BW_MX_F_IW+:9] <= {1'b0, d[BW_MX_X_INW+:8]} + 9'd1;
        cfg[BW_MX_F_IH+:9] <= {1'b0, d[BW_MX_X_INH+:8]} + 9'd1;
        cfg[BW_MX_F_OX0+:8] <= d[BW_MX_X_OX0+:8];
        cfg[BW_MX_F_OY0+:8] <= d[BW_MX_X_OY0+:8];
        cfg[BW_MX_F_TW+:9] <= {1'b0, d[BW_MX_X_OTW+:8]} + 9'd1;
        tile_h <= {1'b0, d[BW_MX_X_OTH+:8]} + 9'd1;
      end
    end else if (state == ST_DECODE) begin
      cfg[BW_MX_F_NPO+:17] <= npo_now;
      cfg[BW_MX_F_NG+:9]   <= groups;
    end else if (state == ST_SIZE) begin
      cfg[BW_MX_F_NB+:12] <= npo_round[BLOCK_SHIFT+:12];
    end else if (state == ST_ROW_SET) begin
      cfg[BW_MX_F_TW+:9] <= sub_tw;
      cfg[BW_MX_F_XB+:9] <= sub_xb;
      cfg[BW_MX_F_YB+:9] <= sub_yb;
      cfg[BW_MX_F_KXN+:3] <= sub_kxn;
      cfg[BW_MX_F_KYN+:3] <= sub_kyn;
      cfg[BW_MX_F_KX0] <= sub_kx0;
      cfg[BW_MX_F_KY0] <= sub_ky0;
      cfg[BW_MX_F_NPO+:17] <= {8'd0, sub_tw};
      cfg[BW_MX_F_NG+:9] <= sub_ng;
      cfg[BW_MX_F_W_BASE+:BW_SPM_AW] <= sub_w_base;
      cfg[BW_MX_F_W_LEN+:BW_SPM_AW] <= sub_w_len;
      tile_h <= 9'd1;
    end else if (state == ST_HEAD) begin
      cfg[BW_MX_F_RA_BASE+:BW_SPM_AW] <= ra_next[BW_SPM_AW-1:0];
      cfg[BW_MX_F_RA_LEN+:BW_SPM_AW]  <= ra_left;
      cfg[BW_MX_F_RB_BASE+:BW_SPM_AW] <= rb_next[BW_SPM_AW-1:0];
      cfg[BW_MX_F_RB_LEN+:BW_SPM_AW]  <= rb_left;
      cfg[BW_MX_F_W_BASE+:BW_SPM_AW]  <= w_next[BW_SPM_AW-1:0];
      cfg[BW_MX_F_W_LEN+:BW_SPM_AW]   <= w_left;
    end
  end

  always @(posedge clk) begin
    if (take) begin
      heads_left <= (d_gemm && (g_mode == 2'd3)) ? d[BW_MX_A_HEADS+:3] : 3'd0;
      a_stride   <= d[BW_MX_A_ASTR+:BW_SPM_AW];
      b_stride   <= d[BW_MX_A_BSTR+:BW_SPM_AW];
      w_stride   <= d[BW_MX_A_WSTR+:BW_SPM_AW];
    end else if (state == ST_HEAD) begin
      heads_left <= heads_left - 3'd1;
    end
  end

  // DECONVOLUTION ROWS
  // A deconvolution runs one output row of one parity class at a time, so that every pass
  // walks the same taps and the row's pixels sit at a fixed pitch in W.
  reg [1:0] dc_parity;
  reg [7:0] dc_row;
  reg [7:0] dc_ox0;
  reg [7:0] dc_oy0;
  reg [8:0] dc_tw;
  reg [8:0] dc_th;
  reg [BW_SPM_AW-1:0] dc_w_base;
  reg [BW_SPM_AW-1:0] dc_w_len;

  always @(posedge clk) begin
    if (take) begin
      dc_ox0 <= d[BW_MX_X_OX0+:8];
      dc_oy0 <= d[BW_MX_X_OY0+:8];
      dc_tw <= {1'b0, d[BW_MX_X_OTW+:8]} + 9'd1;
      dc_th <= {1'b0, d[BW_MX_X_OTH+:8]} + 9'd1;
      dc_w_base <= d[BW_I_W_BASE+:BW_SPM_AW];
      dc_w_len <= d[BW_I_W_LEN+:BW_SPM_AW];
    end
  end

  bw_mx_dcsub u_dcsub (
      .clk(clk),
      .parity(dc_parity),
      .row(dc_row),
      .ox0(dc_ox0),
      .oy0(dc_oy0),
      .tw(dc_tw),
      .th(dc_th),
      .pad(cfg[BW_MX_F_PAD+:2]),
      .ksize(cfg_k),
      .cw(cfg_cw),
      .ow(cfg[BW_MX_F_OW+:5]),
      .w_base(dc_w_base),
      .w_len(dc_w_len),
      .load_row(state == ST_ROW),
      .empty(sub_empty),
      .sub_tw(sub_tw),
      .sub_xb(sub_xb),
      .sub_yb(sub_yb),
      .sub_kxn(sub_kxn),
      .sub_kyn(sub_kyn),
      .sub_kx0(sub_kx0),
      .sub_ky0(sub_ky0),
      .sub_ng(sub_ng),
      .sub_w_base(sub_w_base),
      .sub_w_len(sub_w_len)
  );

  // CONTROL
  wire afetch_busy;
  wire bfetch_busy;
  wire drain_busy;
  wire afetch_fault;
  wire bfetch_fault;
  wire drain_fault;
  wire issue_done;
  wire cap_busy;
  wire flush = (state == ST_ABORT);
  wire start = (state == ST_START);
  wire run_done = issue_done && !afetch_busy && !bfetch_busy && !drain_busy && !cap_busy;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      cur_skip <= 1'b0;
      cur_illegal <= 1'b0;
      cur_tag <= {BW_TAG_W{1'b0}};
      cur_fault <= 1'b0;
      dc_parity <= 2'd0;
      dc_row <= 8'd0;
      ret_valid <= 1'b0;
      ret_tag <= {BW_TAG_W{1'b0}};
      ret_fault <= {BW_FAULT_W{1'b0}};
    end else begin
      ret_valid <= 1'b0;
      if (abort) begin
        state <= ST_ABORT;
      end else begin
        case (state)
          ST_IDLE: begin
            if (take) begin
              state <= ST_DECODE;
              cur_skip <= q_skip;
              cur_illegal <= d_illegal;
              cur_tag <= q_tag;
              cur_fault <= 1'b0;
              dc_parity <= 2'd0;
              dc_row <= 8'd0;
            end
          end
          ST_DECODE: begin
            if (cur_skip || cur_illegal) state <= ST_RETIRE;
            else state <= cfg[BW_MX_F_DC] ? ST_ROW : ST_SIZE;
          end
          ST_ROW: begin
            if (!sub_empty) begin
              state <= ST_ROW_WAIT;
            end else if (dc_parity == 2'd3) begin
              state <= ST_RETIRE;
            end else begin
              dc_parity <= dc_parity + 2'd1;
              dc_row <= 8'd0;
            end
          end
          ST_ROW_WAIT: state <= ST_ROW_SET;
          ST_ROW_SET: state <= ST_SIZE;
          ST_SIZE: state <= ST_START;
          ST_START: state <= ST_RUN;
          ST_RUN: begin
            if (run_done) begin
              if (cfg[BW_MX_F_DC]) begin
                state  <= ST_ROW;
                dc_row <= dc_row + 8'd1;
              end else begin
                state <= (heads_left != 3'd0) ? ST_HEAD : ST_RETIRE;
              end
              cur_fault <= cur_fault || afetch_fault || bfetch_fault || drain_fault;
            end
          end
          ST_HEAD: state <= ST_START;
          ST_RETIRE: begin
            state <= ST_IDLE;
            ret_valid <= 1'b1;
            ret_tag <= cur_tag;
            ret_fault <= {BW_FAULT_W{1'b0}};
            if (!cur_skip) begin
              ret_fault[BW_FAULT_ILLEGAL] <= cur_illegal;
              ret_fault[BW_FAULT_RANGE]   <= !cur_illegal && cur_fault;
            end
          end
          default: begin
            if (!afetch_busy && !bfetch_busy && !drain_busy && !cap_busy) state <= ST_IDLE;
          end
        endcase
      end
    end
  end

  assign idle = alive && ((state == ST_IDLE) || (state == ST_ABORT)) && !q_valid &&
      !afetch_busy && !bfetch_busy && !drain_busy && !cap_busy;

  // GROUP ISSUE
  wire [23:0] a_filled;
  wire [23:0] b_filled;
  wire shadow_busy;
  wire a_wr_valid;
  wire a_wr_half;
  wire [6:0] a_wr_addr;
  wire [DIM*16-1:0] a_wr_data;
  wire b_wr_valid;
  wire b_wr_half;
  wire [4:0] b_wr_addr;
  wire [DIM*16-1:0] b_wr_data;
  wire [BW_SPM_DW-1:0] sb_data;
  wire [23:0] rel_count;
  wire [1:0] read_group;
  wire reserve;
  wire [3:0] iw_g;
  wire [1:0] iw_h;
  wire [11:0] iw_b;
  wire cap_valid;
  wire [1:0] cap_slot;
  wire [DIM*33-1:0] head;
  wire shift;

  bw_mx_issue #(
      .DIM(DIM)
  ) u_issue (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .start(start),
      .flush(flush),
      .running(state == ST_RUN),
      .a_filled(a_filled),
      .b_filled(b_filled),
      .a_wr_valid(a_wr_valid),
      .a_wr_half(a_wr_half),
      .a_wr_addr(a_wr_addr),
      .a_wr_data(a_wr_data),
      .b_wr_valid(b_wr_valid),
      .b_wr_half(b_wr_half),
      .b_wr_addr(b_wr_addr),
      .b_wr_data(b_wr_data),
      .shadow_busy(shadow_busy),
      .shift(shift),
      .issue_done(issue_done),
      .cap_busy(cap_busy),
      .rel_count(rel_count),
      .read_group(read_group),
      .reserve(reserve),
      .iw_g(iw_g),
      .iw_h(iw_h),
      .iw_b(iw_b),
      .cap_valid(cap_valid),
      .cap_slot(cap_slot),
      .head(head),
      .perf_active(perf_active)
  );


  // FETCH AND DRAIN
  wire sb_start;
  wire [3:0] sb_g;
  wire sb_valid;
  wire [1:0] sb_idx;
  wire wq_valid;
  wire wq_ready;
  wire [BW_SPM_AW-1:0] wq_addr;
  wire [BW_SPM_DW-1:0] wq_data;
  wire [BW_SPM_SW-1:0] wq_strb;

  bw_mx_afetch #(
      .DIM(DIM)
  ) u_afetch (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .start(start),
      .flush(flush),
      .rel_count(rel_count),
      .read_group(read_group),
      .spma_req_valid(spma_req_valid),
      .spma_req_ready(spma_req_ready),
      .spma_req_write(spma_req_write),
      .spma_req_addr(spma_req_addr),
      .spma_req_wdata(spma_req_wdata),
      .spma_req_wstrb(spma_req_wstrb),
      .spma_rsp_valid(spma_rsp_valid),
      .spma_rsp_data(spma_rsp_data),
      .wr_valid(a_wr_valid),
      .wr_half(a_wr_half),
      .wr_addr(a_wr_addr),
      .wr_data(a_wr_data),
      .filled_count(a_filled),
      .fault(afetch_fault),
      .busy(afetch_busy)
  );

  bw_mx_bfetch #(
      .DIM(DIM)
  ) u_bfetch (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .start(start),
      .flush(flush),
      .rel_count(rel_count),
      .sb_start(sb_start),
      .sb_g(sb_g),
      .wq_valid(wq_valid),
      .wq_ready(wq_ready),
      .wq_addr(wq_addr),
      .wq_data(wq_data),
      .wq_strb(wq_strb),
      .spmb_req_valid(spmb_req_valid),
      .spmb_req_ready(spmb_req_ready),
      .spmb_req_write(spmb_req_write),
      .spmb_req_addr(spmb_req_addr),
      .spmb_req_wdata(spmb_req_wdata),
      .spmb_req_wstrb(spmb_req_wstrb),
      .spmb_rsp_valid(spmb_rsp_valid),
      .spmb_rsp_data(spmb_rsp_data),
      .wr_valid(b_wr_valid),
      .wr_half(b_wr_half),
      .wr_addr(b_wr_addr),
      .wr_data(b_wr_data),
      .sb_valid(sb_valid),
      .sb_idx(sb_idx),
      .sb_data(sb_data),
      .filled_count(b_filled),
      .wring_full(wring_full),
      .wring_open(wring_open),
      .wring_rel(wring_rel),
      .fault(bfetch_fault),
      .busy(bfetch_busy)
  );

  bw_mx_drain #(
      .DIM(DIM)
  ) u_drain (
      .clk(clk),
      .rst_n(rst_n),
      .cfg(cfg),
      .start(start),
      .flush(flush),
      .reserve(reserve),
      .pass_g(iw_g),
      .pass_h(iw_h),
      .pass_b(iw_b),
      .cap_valid(cap_valid),
      .cap_slot(cap_slot),
      .head(head),
      .shift(shift),
      .sb_start(sb_start),
      .sb_g(sb_g),
      .sb_valid(sb_valid),
      .sb_idx(sb_idx),
      .sb_data(sb_data),
      .wq_valid(wq_valid),
      .wq_ready(wq_ready),
      .wq_addr(wq_addr),
      .wq_data(wq_data),
      .wq_strb(wq_strb),
      .shadow_busy(shadow_busy),
      .fault(drain_fault),
      .busy(drain_busy)
  );

endmodule
