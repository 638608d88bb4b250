// Step sequencer of one vector-unit context: loops, beat configuration and addresses.
module bw_vec_seq #(
    parameter CONTEXT = 0
) (
    clk,
    rst_n,
    start,
    enable,
    func,
    fmt32,
    pair,
    seqf,
    cw,
    pixels,
    dwords,
    ra_base,
    rb_base,
    w_base,
    ra_limit,
    ra_limit_b,
    rb_limit,
    rb_limit_b,
    w_limit,
    w_limit_b,
    hold,
    busy,
    issue,
    stats_ack,
    ready,
    beat_tag,
    beat_port,
    beat_addr,
    beat_port_b,
    beat_addr_b,
    beat_writes,
    beat_commits,
    beat_accumulates,
    beat_slot,
    stats_step,
    outpix_step,
    outpix_end,
    group_end,
    params_done,
    done,
    w_ok
);

  `include "bw_defs.vh"
  `include "bw_fp.vh"
  `include "bw_vec.vh"

  input wire clk;
  input wire rst_n;
  input wire start;  // first cycle of an operation
  input wire enable;  // this context takes part
  input wire [3:0] func;
  input wire fmt32;
  input wire pair;  // FP32 beats carry two pixels, one per half
  input wire seqf;
  input wire [4:0] cw;
  input wire [12:0] pixels;
  input wire [2:0] dwords;
  input wire [BW_SPM_AW-1:0] ra_base;
  input wire [BW_SPM_AW-1:0] rb_base;
  input wire [BW_SPM_AW-1:0] w_base;
  input wire [BW_SPM_AW-1:0] ra_limit;  // words of the range inside the scratchpad
  input wire [BW_SPM_AW-1:0] ra_limit_b;  // the same less the pixel's words, for a pair's second
  input wire [BW_SPM_AW-1:0] rb_limit;
  input wire [BW_SPM_AW-1:0] rb_limit_b;
  input wire [BW_SPM_AW-1:0] w_limit;
  input wire [BW_SPM_AW-1:0] w_limit_b;  // the same less the step to the second word
  input wire hold;
  input wire busy;  // beats of this context in flight
  input wire issue;
  input wire stats_ack;  // the statistics word has been queued
  output wire ready;
  output wire [BW_VEC_TAG_W-1:0] beat_tag;
  output wire beat_port;
  output wire [BW_SPM_AW-1:0] beat_addr;
  output wire beat_port_b;
  output wire [BW_SPM_AW-1:0] beat_addr_b;
  output wire beat_writes;
  output wire beat_commits;
  output wire beat_accumulates;
  output wire [BW_VEC_JW-1:0] beat_slot;
  output wire stats_step;
  output wire outpix_step;
  output wire outpix_end;
  output wire group_end;  // last beat of the last step of a group
  output wire params_done;
  output wire done;
  output wire w_ok;

  // LOOP KINDS
  localparam [2:0] L_ELEM = 3'd0;
  localparam [2:0] L_PARAM = 3'd1;
  localparam [2:0] L_GROUP = 3'd2;
  localparam [2:0] L_POST = 3'd3;
  localparam [2:0] L_COLUMN = 3'd4;
  localparam [2:0] L_ONE = 3'd5;
  localparam [2:0] L_DEPTH = 3'd6;
  localparam [2:0] L_NONE = 3'd7;

  // STATE
  localparam [12:0] FIRST_SLOTS = CONTEXT * BW_VEC_GROUP;
  localparam [12:0] STRIDE_SLOTS = BW_VEC_CONTEXTS * BW_VEC_GROUP;
  localparam [BW_VEC_JW-1:0] FIRST_J = CONTEXT * BW_VEC_GROUP;
  localparam [3:0] GROUP = BW_VEC_GROUP;

  reg [4:0] step;
  reg wait_drain;
  reg [4:0] cnt_s;
  reg [2:0] cnt_g;
  reg [1:0] cnt_h;
  reg [12:0] cnt_p;
  reg [19:0] cnt_pw;  // cnt_p words
  reg [19:0] group_offset;  // group_words plus the words of the slots before cnt_g
  reg [12:0] group_base;
  reg [19:0] group_words;
  reg [4:0] slice;

  wire [19:0] cw_words = {15'd0, cw};
  wire [19:0] slot_words = pair ? {cw_words[18:0], 1'b0} : cw_words;
  wire [12:0] first_pixel = pair ? {FIRST_SLOTS[11:0], 1'b0} : FIRST_SLOTS;
  wire [12:0] stride = pair ? {STRIDE_SLOTS[11:0], 1'b0} : STRIDE_SLOTS;
  wire [19:0] first_words = cw_words * {7'd0, first_pixel};
  wire [19:0] stride_words = cw_words * {7'd0, stride};
  wire [12:0] group_left = pixels - group_base;
  wire [12:0] slots_left = pair ? ({1'b0, group_left[12:1]} + {12'd0, group_left[0]}) : group_left;
  wire [3:0] group_size = (slots_left >= {9'd0, GROUP}) ? GROUP : slots_left[3:0];
  wire group_more = (group_base + stride) < pixels;
  wire slice_more = ({1'b0, slice} + 6'd1) < {1'b0, cw};
  wire s_last = ({1'b0, cnt_s} + 6'd1) >= {1'b0, cw};
  wire g_last = ({1'b0, cnt_g} + 4'd1) >= group_size;
  // The pixel count less one and less two, taken at the start of an operation, keep the
  // increments out of the pair and flush decodes.
  reg [12:0] pixels_less1;
  reg [12:0] pixels_less2;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pixels_less1 <= 13'd0;
      pixels_less2 <= 13'd0;
    end else if (start) begin
      pixels_less1 <= pixels - 13'd1;
      pixels_less2 <= pixels - 13'd2;
    end
  end

  wire p_last = cnt_p >= pixels_less1;
  wire dw_last = ({1'b0, cnt_s} + 6'd1) >= {3'd0, dwords};

  reg [2:0] loop;
  always @(*) begin
    case (step)
      BW_VEC_P_ELEM: loop = L_ELEM;
      BW_VEC_P_PARAM: loop = L_PARAM;
      BW_VEC_P_LN1, BW_VEC_P_LN3, BW_VEC_P_LN5, BW_VEC_P_SM1, BW_VEC_P_SM2, BW_VEC_P_SM4,
          BW_VEC_P_RC1, BW_VEC_P_EX1:
      loop = L_GROUP;
      BW_VEC_P_LN2, BW_VEC_P_LN4, BW_VEC_P_SM3, BW_VEC_P_RC2, BW_VEC_P_EX2: loop = L_POST;
      BW_VEC_P_RP1, BW_VEC_P_ST1, BW_VEC_P_ST3: loop = L_COLUMN;
      BW_VEC_P_RP2, BW_VEC_P_ST2, BW_VEC_P_ST4, BW_VEC_P_ST6, BW_VEC_P_ST8: loop = L_ONE;
      BW_VEC_P_ST5, BW_VEC_P_ST7: loop = L_DEPTH;
      default: loop = L_NONE;
    endcase
  end

  // BEAT CONFIGURATION
  wire [BW_VEC_CFG_W-1:0] beat_cfg;

  bw_vec_step u_step (
      .step(step),
      .func(func),
      .cfg (beat_cfg)
  );

  wire [2:0] c_src = beat_cfg[BW_VEC_C_SRC+:3];
  wire [3:0] c_dst = beat_cfg[BW_VEC_C_DST+:4];

  // BEAT FIELDS AND ADDRESSES
  reg [BW_VEC_JW-1:0] b_j;
  reg [4:0] b_s;
  reg [12:0] b_p;
  reg [31:0] b_mask;
  reg b_first;
  reg b_last;
  reg b_end;  // last beat of the step
  reg [19:0] b_offset;  // read offset in its range
  reg b_from_rb;
  reg [19:0] b_woffset;
  reg b_group;  // a beat of one group slot, which may hold a pixel pair

  wire [12:0] depth_left = pixels - {4'd0, cnt_s, 4'd0};
  wire [31:0] depth_mask = (depth_left >= 13'd16) ? 32'h0000_FFFF :
      ((32'd1 << depth_left[3:0]) - 32'd1);
  wire [31:0] data_mask = fmt32 ? 32'h0000_FFFF : 32'hFFFF_FFFF;
  reg [12:0] slot_pixel;  // first pixel of slot cnt_g
  wire [12:0] slot_step = pair ? 13'd2 : 13'd1;

  always @(*) begin
    b_j = {BW_VEC_JW{1'b0}};
    b_s = cnt_s;
    b_p = cnt_p;
    b_mask = data_mask;
    b_first = 1'b0;
    b_last = 1'b0;
    b_end = 1'b0;
    b_offset = cnt_pw + {15'd0, cnt_s};
    b_from_rb = 1'b0;
    b_woffset = cnt_pw + {15'd0, cnt_s};
    b_group = 1'b0;
    case (loop)
      L_ELEM:  b_end = p_last && s_last;
      L_PARAM: begin
        b_from_rb = 1'b1;
        b_offset = cnt_h[1] ? {14'd0, cw, 1'b0} + {14'd0, cnt_s, cnt_h[0]} :
            {14'd0, cnt_s, cnt_h[0]};
        b_end = s_last && (cnt_h == 2'd3);
      end
      L_GROUP: begin
        b_j = FIRST_J + {1'b0, cnt_g};
        b_p = slot_pixel;
        b_offset = group_offset + {15'd0, cnt_s};
        b_woffset = b_offset;
        b_first = (cnt_s == 5'd0);
        b_last = s_last;
        b_end = s_last && g_last;
        b_group = 1'b1;
      end
      L_POST: begin
        b_j = FIRST_J + {1'b0, cnt_g};
        b_p = slot_pixel;
        b_mask = 32'hFFFF_FFFF;
        b_woffset = {11'd0, b_p[12:4]};
        b_end = g_last;
        b_group = 1'b1;
      end
      L_COLUMN: begin
        b_j = {{(BW_VEC_JW - 1) {1'b0}}, step == BW_VEC_P_ST1};
        b_s = slice;
        b_offset = cnt_pw + {15'd0, slice};
        b_first = (cnt_p == 13'd0) && ((step != BW_VEC_P_ST3) || (slice == 5'd0));
        b_last = (step == BW_VEC_P_ST3) && p_last && !slice_more;
        b_end = p_last;
      end
      L_ONE: begin
        b_j = {{(BW_VEC_JW - 1) {1'b0}}, step == BW_VEC_P_ST2};
        b_s = slice;
        b_mask = 32'hFFFF_FFFF;
        b_woffset = {14'd0, slice, 1'b0};
        b_end = 1'b1;
      end
      L_DEPTH: begin
        b_from_rb = 1'b1;
        b_mask = depth_mask;
        b_offset = {15'd0, cnt_s};
        b_first = (cnt_s == 5'd0);
        b_last = dw_last;
        b_end = dw_last;
      end
      default: b_end = 1'b1;
    endcase
  end

  // The second pixel of a pair is the next one, cw words further on.
  wire b_pair = pair && b_group && (b_p < pixels_less1);
  wire [31:0] beat_mask = (pair && b_group && (loop == L_GROUP)) ?
      {b_pair ? 16'hFFFF : 16'h0000, 16'hFFFF} : b_mask;

  wire [BW_SPM_AW-1:0] b_base = b_from_rb ? rb_base : ra_base;
  wire [BW_SPM_AW-1:0] b_limit = b_from_rb ? rb_limit : ra_limit;
  wire [BW_SPM_AW-1:0] b_limit_b = b_from_rb ? rb_limit_b : ra_limit_b;
  wire [BW_SPM_AW-1:0] b_top = b_base + b_offset[BW_SPM_AW-1:0];
  wire [BW_SPM_AW-1:0] b_top_b = b_top + cw_words[BW_SPM_AW-1:0];
  wire b_read = (c_src == BW_VEC_SRC_RA) || (c_src == BW_VEC_SRC_RB);
  wire b_read_b = b_read && b_pair;
  // The range checks compare the offset with limits taken once per operation, which keeps the
  // address adders out of the request's valid.
  wire b_read_ok = b_offset < {7'd0, b_limit};
  wire b_read_ok_b = b_offset < {7'd0, b_limit_b};
  wire [BW_SPM_AW-1:0] b_wtop = w_base + b_woffset[BW_SPM_AW-1:0];
  wire b_wok0 = b_woffset < {7'd0, w_limit};
  wire b_wok1 = b_woffset < {7'd0, w_limit_b};
  // A pair starts at an even pixel, so its second pixel ends a word when the first is 14 of 16.
  wire b_flush = b_pair ? ((b_p[3:0] == 4'd14) || (b_p >= pixels_less2)) :
      ((b_p[3:0] == 4'd15) || (b_p >= pixels_less1));
  wire b_outpix = (c_dst == BW_VEC_DST_OUTPIX);
  wire b_writes = (c_dst == BW_VEC_DST_WR) || (c_dst == BW_VEC_DST_WR2) || (b_outpix && b_flush);
  wire b_two = (c_dst == BW_VEC_DST_WR2) || ((c_dst == BW_VEC_DST_WR) && b_pair);
  wire b_commits = b_outpix && seqf;
  wire b_w0 = b_writes && b_wok0;
  wire b_w1 = b_two && b_wok1;
  wire b_wfault = (b_writes && !b_wok0) || (b_two && !b_wok1);

  wire [BW_VEC_TAG_W-1:0] gen_tag = {
    b_wfault,
    cnt_h,
    b_read_b && !b_read_ok_b,
    b_read && !b_read_ok,
    b_pair,
    b_wtop,
    b_w1,
    b_w0,
    b_flush,
    b_last,
    b_first,
    beat_mask,
    b_p,
    b_s,
    b_j,
    beat_cfg
  };

  // OFFER
  // Each sequencer offers its next beat from registers, and its counters run one beat ahead of
  // the offer, so the pick among the sequencers sees no step decode and no address add. The
  // first beat after a step change carries the wait for the pipeline to drain.
  wire gen_valid = (loop != L_NONE);
  reg offer_valid;
  wire advance = gen_valid && (!offer_valid || issue);
  reg offer_drain;
  reg [BW_VEC_TAG_W-1:0] offer_tag;
  reg offer_port;
  reg [BW_SPM_AW-1:0] offer_addr;
  reg offer_port_b;
  reg [BW_SPM_AW-1:0] offer_addr_b;
  reg offer_writes;
  reg offer_commits;
  reg offer_accumulates;
  reg offer_outpix;
  reg offer_outpix_end;
  reg offer_group_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) offer_valid <= 1'b0;
    else if (start) offer_valid <= 1'b0;
    else if (advance) offer_valid <= 1'b1;
    else if (issue) offer_valid <= 1'b0;
  end

  always @(posedge clk) begin
    if (advance) begin
      offer_drain <= wait_drain;
      offer_tag <= gen_tag;
      offer_port <= b_read && b_read_ok;
      offer_addr <= b_top;
      offer_port_b <= b_read_b && b_read_ok_b;
      offer_addr_b <= b_top_b;
      // Every result beat of a pixel waits for queue room, flush or not, which keeps the flush
      // decode out of the issue path.
      offer_writes <= (c_dst == BW_VEC_DST_WR) || (c_dst == BW_VEC_DST_WR2) || b_outpix;
      offer_commits <= b_commits;
      offer_accumulates <= (c_dst == BW_VEC_DST_ACC) || (c_dst == BW_VEC_DST_MAX);
      offer_outpix <= b_outpix && (loop == L_POST);
      offer_outpix_end <= b_outpix && (loop == L_POST) && b_end;
      offer_group_end <= b_end && ((step == BW_VEC_P_LN5) || (step == BW_VEC_P_SM4) ||
                                   (step == BW_VEC_P_RC2) || (step == BW_VEC_P_EX2));
    end
  end

  assign ready = offer_valid && !(offer_drain && busy) && !hold;
  assign beat_tag = offer_tag;
  assign beat_port = offer_port;
  assign beat_addr = offer_addr;
  assign beat_port_b = offer_port_b;
  assign beat_addr_b = offer_addr_b;
  assign beat_writes = offer_writes;
  assign beat_commits = offer_commits;
  assign beat_accumulates = offer_accumulates;
  assign beat_slot = offer_tag[BW_VEC_T_J+:BW_VEC_JW];
  assign outpix_step = offer_outpix;
  assign outpix_end = offer_outpix_end;
  assign group_end = offer_group_end;
  assign stats_step = (step == BW_VEC_P_ST9) && !wait_drain && !busy && !offer_valid;
  assign params_done = (step != BW_VEC_P_PARAM) && !wait_drain && !(offer_valid && offer_drain);
  assign done = (step == BW_VEC_P_END) && !offer_valid;
  assign w_ok = b_wok0;

  // STEP ORDER
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step <= BW_VEC_P_END;
      wait_drain <= 1'b0;
      cnt_s <= 5'd0;
      cnt_g <= 3'd0;
      cnt_h <= 2'd0;
      cnt_p <= 13'd0;
      cnt_pw <= 20'd0;
      group_offset <= 20'd0;
      slot_pixel <= 13'd0;
      group_base <= 13'd0;
      group_words <= 20'd0;
      slice <= 5'd0;
    end else if (start) begin
      cnt_s <= 5'd0;
      cnt_g <= 3'd0;
      cnt_h <= 2'd0;
      cnt_p <= 13'd0;
      cnt_pw <= 20'd0;
      group_offset <= first_words;
      slot_pixel <= first_pixel;
      group_base <= first_pixel;
      group_words <= first_words;
      slice <= 5'd0;
      wait_drain <= 1'b0;
      if (!enable) step <= BW_VEC_P_END;
      else begin
        case (func)
          BW_VEC_F_BN: step <= BW_VEC_P_PARAM;
          BW_VEC_F_LN: step <= (CONTEXT == 0) ? BW_VEC_P_PARAM : BW_VEC_P_LN1;
          BW_VEC_F_SOFTMAX: step <= BW_VEC_P_SM1;
          BW_VEC_F_SUM_C, BW_VEC_F_MAX_C, BW_VEC_F_MEAN_C: step <= BW_VEC_P_RC1;
          BW_VEC_F_SUM_P, BW_VEC_F_MAX_P, BW_VEC_F_MEAN_P: step <= BW_VEC_P_RP1;
          BW_VEC_F_EXPECT: step <= BW_VEC_P_EX1;
          BW_VEC_F_STATS: step <= BW_VEC_P_ST1;
          default: step <= BW_VEC_P_ELEM;
        endcase
      end
    end else begin
      if (wait_drain && !busy && !offer_valid) wait_drain <= 1'b0;
      if (stats_ack) step <= BW_VEC_P_END;
      if (advance) begin
        wait_drain <= 1'b0;
        if (!b_end) begin
          case (loop)
            L_ELEM, L_PARAM: begin
              if (loop == L_PARAM) cnt_h <= cnt_h + 2'd1;
              if (loop == L_ELEM || cnt_h == 2'd3) begin
                if (s_last) begin
                  cnt_s  <= 5'd0;
                  cnt_p  <= cnt_p + 13'd1;
                  cnt_pw <= cnt_pw + {15'd0, cw};
                end else cnt_s <= cnt_s + 5'd1;
              end
            end
            L_GROUP: begin
              if (g_last) begin
                cnt_g <= 3'd0;
                group_offset <= group_words;
                slot_pixel <= group_base;
                cnt_s <= cnt_s + 5'd1;
              end else begin
                cnt_g <= cnt_g + 3'd1;
                group_offset <= group_offset + slot_words;
                slot_pixel <= slot_pixel + slot_step;
              end
            end
            L_POST: begin
              cnt_g <= cnt_g + 3'd1;
              slot_pixel <= slot_pixel + slot_step;
            end
            L_COLUMN: begin
              cnt_p  <= cnt_p + 13'd1;
              cnt_pw <= cnt_pw + {15'd0, cw};
            end
            default: cnt_s <= cnt_s + 5'd1;
          endcase
        end else begin
          cnt_s <= 5'd0;
          cnt_g <= 3'd0;
          group_offset <= group_words;
          slot_pixel <= group_base;
          cnt_h <= 2'd0;
          cnt_p <= 13'd0;
          cnt_pw <= 20'd0;
          wait_drain <= 1'b1;
          case (step)
            BW_VEC_P_PARAM: step <= (func == BW_VEC_F_BN) ? BW_VEC_P_ELEM : BW_VEC_P_LN1;
            BW_VEC_P_LN1:   step <= BW_VEC_P_LN2;
            BW_VEC_P_LN2:   step <= BW_VEC_P_LN3;
            BW_VEC_P_LN3:   step <= BW_VEC_P_LN4;
            BW_VEC_P_LN4:   step <= BW_VEC_P_LN5;
            BW_VEC_P_SM1:   step <= BW_VEC_P_SM2;
            BW_VEC_P_SM2:   step <= BW_VEC_P_SM3;
            BW_VEC_P_SM3:   step <= BW_VEC_P_SM4;
            BW_VEC_P_RC1:   step <= BW_VEC_P_RC2;
            BW_VEC_P_RP1:   step <= BW_VEC_P_RP2;
            BW_VEC_P_EX1:   step <= BW_VEC_P_EX2;
            BW_VEC_P_ST1:   step <= BW_VEC_P_ST2;
            BW_VEC_P_ST2:   step <= BW_VEC_P_ST3;
            BW_VEC_P_ST4: begin
              step <= BW_VEC_P_ST5;
              wait_drain <= 1'b0;
            end
            BW_VEC_P_ST5:   step <= BW_VEC_P_ST6;
            BW_VEC_P_ST6:   step <= BW_VEC_P_ST7;
            BW_VEC_P_ST7:   step <= BW_VEC_P_ST8;
            BW_VEC_P_ST8:   step <= BW_VEC_P_ST9;
            BW_VEC_P_ST3: begin
              if (slice_more) begin
                slice <= slice + 5'd1;
                step <= BW_VEC_P_ST1;
                wait_drain <= 1'b0;
              end else step <= BW_VEC_P_ST4;
            end
            BW_VEC_P_RP2: begin
              wait_drain <= 1'b0;
              if (slice_more) begin
                slice <= slice + 5'd1;
                step  <= BW_VEC_P_RP1;
              end else step <= BW_VEC_P_END;
            end
            BW_VEC_P_LN5, BW_VEC_P_SM4, BW_VEC_P_RC2, BW_VEC_P_EX2: begin
              wait_drain <= 1'b0;
              if (group_more) begin
                group_base   <= group_base + stride;
                group_words  <= group_words + stride_words;
                group_offset <= group_words + stride_words;
                slot_pixel   <= group_base + stride;
                case (step)
                  BW_VEC_P_LN5: step <= BW_VEC_P_LN1;
                  BW_VEC_P_SM4: step <= BW_VEC_P_SM1;
                  BW_VEC_P_RC2: step <= BW_VEC_P_RC1;
                  default: step <= BW_VEC_P_EX1;
                endcase
              end else step <= BW_VEC_P_END;
            end
            default: begin
              wait_drain <= 1'b0;
              step <= BW_VEC_P_END;
            end
          endcase
        end
      end
    end
  end

endmodule
