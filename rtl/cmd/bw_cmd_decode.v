// In-order decode with parameter slots, sequence numbering and the illegal checks.
module bw_cmd_decode (
    clk,
    rst_n,
    start,
    flush,
    lag,
    in_valid,
    in_ready,
    in_instr,
    in_resp,
    in_index,
    push_valid,
    push_ready,
    push_data,
    set_done,
    stopped
);

  `include "bw_defs.vh"
  `include "bw_cmd.vh"
  `include "bw_dma.vh"

  localparam CNT_W = BW_SEQ_W + 1;
  localparam [13:0] SPM_LIMIT = BW_SPM_WORDS;
  localparam [CNT_W:0] QUEUE_ROOM = 256;  // depth-cache commit queue

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire flush;
  input wire [7:0] lag;

  // ENTRIES FROM FETCH
  input wire in_valid;
  output wire in_ready;
  input wire [BW_INSTR_W-1:0] in_instr;
  input wire [1:0] in_resp;
  input wire [15:0] in_index;

  // DECODED OPERATIONS
  output wire push_valid;
  input wire push_ready;
  output wire [BW_DOP_W-1:0] push_data;
  output wire set_done;
  output reg stopped;

  // STAGE 1 FIELDS
  wire [5:0] opcode = in_instr[BW_I_OPC+:6];
  wire [3:0] xslot = in_instr[BW_I_XSLOT+:4];
  wire xuse = in_instr[BW_I_XUSE];
  wire [6:0] npix = in_instr[BW_I_NPIX+:7];
  wire seqf = in_instr[BW_I_SEQF];
  wire fetch_error = in_resp != BW_RESP_OKAY;

  wire is_set = opcode == BW_OPC_SET;
  wire is_fence = opcode == BW_OPC_FENCE;
  wire is_bilinear = opcode == BW_OPC_BILINEAR;
  wire is_reduce = opcode == BW_OPC_REDUCE;

  reg known;
  reg [2:0] unit;
  always @(*) begin
    known = 1'b1;
    unit  = BW_UNIT_DMA;
    case (opcode)
      BW_OPC_CONV, BW_OPC_GEMM: unit = BW_UNIT_MX;
      BW_OPC_NORM, BW_OPC_ACT, BW_OPC_REDUCE: unit = BW_UNIT_VEC;
      BW_OPC_BILINEAR: unit = BW_UNIT_SMP;
      BW_OPC_DMA_LOAD, BW_OPC_DMA_STORE, BW_OPC_FENCE, BW_OPC_SET: unit = BW_UNIT_DMA;
      BW_OPC_PATH_BEGIN, BW_OPC_PATH_GATHER, BW_OPC_PATH_DECIDE, BW_OPC_PATH_EMIT:
      unit = BW_UNIT_TILE;
      default: known = 1'b0;
    endcase
  end

  // scratchpad range end and bound check
  function [14:0] range_end;
    input [12:0] base;
    input [12:0] len;
    reg [13:0] sum;
    begin
      sum = {1'b0, base} + {1'b0, len};
      range_end = {(len != 13'd0) && (sum > SPM_LIMIT), sum};
    end
  endfunction

  wire [14:0] ra_end = range_end(in_instr[BW_I_RA_BASE+:13], in_instr[BW_I_RA_LEN+:13]);
  wire [14:0] rb_end = range_end(in_instr[BW_I_RB_BASE+:13], in_instr[BW_I_RB_LEN+:13]);
  wire [14:0] w_end = range_end(in_instr[BW_I_W_BASE+:13], in_instr[BW_I_W_LEN+:13]);

  // PARAMETER SLOTS
  reg [127:0] param[0:BW_CMD_PARAMS-1];
  wire accept = in_valid & in_ready;
  wire accept_set = accept & is_set & ~fetch_error;

  integer si;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (si = 0; si < BW_CMD_PARAMS; si = si + 1) param[si] <= 128'd0;
    end else if (start) begin
      for (si = 0; si < BW_CMD_PARAMS; si = si + 1) param[si] <= 128'd0;
    end else if (accept_set) begin
      if (in_instr[BW_I_SET_HALF])
        param[in_instr[BW_I_SET_SLOT+:4]][127:64] <= in_instr[BW_I_SET_DATA+:64];
      else param[in_instr[BW_I_SET_SLOT+:4]][63:0] <= in_instr[BW_I_SET_DATA+:64];
    end
  end

  assign set_done = accept_set;

  // SEQUENCE COUNTERS
  reg [CNT_W-1:0] lookups;
  reg [CNT_W-1:0] commits;
  wire [CNT_W-1:0] npix_ext = {{(CNT_W - 7) {1'b0}}, npix};
  wire takes_lookups = is_bilinear & seqf;
  wire takes_commits = is_reduce & seqf;
  wire frame_fence = is_fence & in_instr[BW_I_FENCE_FRAME];

  // commit queue room
  wire [8:0] room_offset = 9'd256 - {1'b0, lag};
  wire lookups_freed = lookups > {{(CNT_W - 8) {1'b0}}, lag};
  wire [CNT_W:0] room_after = {1'b0, lookups} + {{(CNT_W - 8) {1'b0}}, room_offset};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lookups <= {CNT_W{1'b0}};
      commits <= {CNT_W{1'b0}};
    end else if (start) begin
      lookups <= {CNT_W{1'b0}};
      commits <= {CNT_W{1'b0}};
    end else if (accept && !fetch_error) begin
      if (frame_fence) begin
        lookups <= {CNT_W{1'b0}};
        commits <= {CNT_W{1'b0}};
      end else begin
        if (takes_lookups) lookups <= lookups + npix_ext;
        if (takes_commits) commits <= commits + npix_ext;
      end
    end
  end

  // STAGE 1 REGISTERS
  reg s1_valid;
  reg [BW_INSTR_W-1:0] s1_instr;
  reg [127:0] s1_ext;
  reg [15:0] s1_index;
  reg [1:0] s1_resp;
  reg [2:0] s1_unit;
  reg s1_fence;
  reg s1_illegal;
  reg [13:0] s1_ra_end;
  reg [13:0] s1_rb_end;
  reg [13:0] s1_w_end;
  reg [BW_SEQ_W-1:0] s1_seq;
  reg [CNT_W-1:0] s1_last_plus;  // last lookup plus one
  reg [CNT_W-1:0] s1_limit;  // commits plus lag
  reg [CNT_W-1:0] s1_commit_end;  // last commit plus one
  reg [CNT_W:0] s1_commit_room;  // 256 plus the commits freed by earlier lookups
  reg s1_ring_conv;
  reg s1_ring_load;
  reg [11:0] s1_pitch;  // K^2 CW OW, weight words over 32

  // ring chunk size of one CONV, from the instruction alone
  wire [2:0] conv_k = in_instr[BW_I_CONV_KSIZE+:3];
  wire [5:0] conv_kk = conv_k * conv_k;
  wire [3:0] conv_cw = {1'b0, in_instr[BW_I_CONV_CINW+:3]} + 4'd1;
  wire [3:0] conv_ow = {1'b0, in_instr[BW_I_CONV_COUTW+:3]} + 4'd1;
  wire [6:0] conv_cwow = {3'd0, conv_cw} * {3'd0, conv_ow};

  wire s2_fault;
  wire s1_advance = ~s1_valid | push_ready;
  assign in_ready = ~stopped & s1_advance;

  // DMA ENCODING CHECKS
  // The DMA engine trusts its descriptor, so its class rules are checked here.
  wire is_dma_load = opcode == BW_OPC_DMA_LOAD;
  wire is_dma_store = opcode == BW_OPC_DMA_STORE;
  wire [BW_DMA_YCNT_W-1:0] dma_ycnt = param[xslot][BW_DMA_YCNT-BW_INSTR_W+:BW_DMA_YCNT_W];
  wire [4:0] dma_xcnt_low = param[xslot][BW_DMA_XCNT-BW_INSTR_W+:5];
  wire [BW_DMA_DY_W-1:0] dma_dy = param[xslot][BW_DMA_DY-BW_INSTR_W+:BW_DMA_DY_W];
  wire dma_table = in_instr[BW_DMA_TABLE];
  wire dma_block = in_instr[BW_DMA_BLOCK];
  wire ra_none = in_instr[BW_I_RA_LEN+:13] == 13'd0;
  wire rb_none = in_instr[BW_I_RB_LEN+:13] == 13'd0;
  wire w_none = in_instr[BW_I_W_LEN+:13] == 13'd0;
  wire slot_empty = param[xslot][BW_X_DRAM_BYTES+:32] == 32'd0;
  wire dma_common_bad = ~xuse | slot_empty | in_instr[BW_DMA_RSVD] |
      (npix != 7'd0) | in_instr[BW_I_SEQF] | ~rb_none;
  wire dma_load_bad = (~dma_table & w_none) | ~ra_none;
  wire dma_store_bad = ra_none | ~w_none | dma_table | in_instr[BW_DMA_WSYNC];
  wire dma_table_bad = dma_table & (dma_block | (dma_ycnt != 0) |
      (in_instr[BW_DMA_ZCNT+:BW_DMA_ZCNT_W] != 0) | ~w_none |
      (dma_xcnt_low != 5'h1F));
  wire dma_block_bad = dma_block & (dma_dy == 0);
  wire dma_bad = (is_dma_load & (dma_common_bad | dma_load_bad | dma_table_bad | dma_block_bad)) |
      (is_dma_store & (dma_common_bad | dma_store_bad | dma_block_bad));

  wire reserved_bad = in_instr[BW_I_RSVD+:2] != 2'b00;
  wire npix_bad = npix > 7'd64;
  wire range_bad = ra_end[14] | rb_end[14] | w_end[14];
  wire s1_bad = ~known | (~is_set & reserved_bad) | (~is_set & ~is_fence & (npix_bad | range_bad)) |
      dma_bad;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      stopped  <= 1'b1;
    end else if (start) begin
      s1_valid <= 1'b0;
      stopped  <= 1'b0;
    end else if (flush) begin
      s1_valid <= 1'b0;
      stopped  <= 1'b1;
    end else begin
      if (s1_valid && push_ready && s2_fault) begin
        s1_valid <= 1'b0;
        stopped  <= 1'b1;
      end else if (s1_advance) begin
        s1_valid <= accept & ~accept_set;
      end
      if (accept && (fetch_error || s1_bad || (is_fence && in_instr[BW_I_FENCE_END])))
        stopped <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (accept) begin
      s1_instr <= in_instr;
      s1_ext <= xuse ? param[xslot] : 128'd0;
      s1_index <= in_index;
      s1_resp <= in_resp;
      s1_unit <= unit;
      s1_fence <= is_fence;
      s1_illegal <= s1_bad;
      s1_ra_end <= ra_end[13:0];
      s1_rb_end <= rb_end[13:0];
      s1_w_end <= w_end[13:0];
      s1_seq <= takes_commits ? commits[BW_SEQ_W-1:0] : lookups[BW_SEQ_W-1:0];
      s1_last_plus <= lookups + npix_ext;
      s1_limit <= commits + {{(CNT_W - 8) {1'b0}}, lag};
      s1_commit_end <= commits + npix_ext;
      s1_commit_room <= lookups_freed ? room_after : QUEUE_ROOM;
      s1_ring_conv <= (opcode == BW_OPC_CONV) & in_instr[BW_I_WSYNC];
      s1_ring_load <= is_dma_load & in_instr[BW_I_WSYNC];
      s1_pitch <= {6'd0, conv_kk} * {5'd0, conv_cwow};
      if (!takes_lookups && !takes_commits) s1_seq <= {BW_SEQ_W{1'b0}};
    end
  end

  // STAGE 2 CHECKS AND RESOURCES
  wire [5:0] s2_opcode = s1_instr[BW_I_OPC+:6];
  wire [12:0] ra_start = s1_instr[BW_I_RA_BASE+:13];
  wire [12:0] rb_start = s1_instr[BW_I_RB_BASE+:13];
  wire [12:0] w_start = s1_instr[BW_I_W_BASE+:13];
  wire ra_valid = s1_instr[BW_I_RA_LEN+:13] != 13'd0;
  wire rb_valid = s1_instr[BW_I_RB_LEN+:13] != 13'd0;
  wire w_valid = s1_instr[BW_I_W_LEN+:13] != 13'd0;
  wire [2:0] pmask = s1_instr[BW_I_PMASK+:3];

  wire s2_bilinear = s2_opcode == BW_OPC_BILINEAR;
  wire s2_seqf = s1_instr[BW_I_SEQF];
  wire s2_emit = s2_opcode == BW_OPC_PATH_EMIT;
  wire s2_load = s2_opcode == BW_OPC_DMA_LOAD;
  wire s2_store = s2_opcode == BW_OPC_DMA_STORE;
  // A lookup n_last needs commit n_last - LAG from an earlier operation.
  wire lag_bad = s2_bilinear & s2_seqf & (s1_instr[BW_I_NPIX+:7] != 7'd0) & (s1_last_plus > s1_limit);

  // Commit m_last must find room in the queue of 256, which lookups older than LAG free.
  wire s2_reduce = s2_opcode == BW_OPC_REDUCE;
  wire commit_bad = s2_reduce & s2_seqf & (s1_instr[BW_I_NPIX+:7] != 7'd0) &
      ({1'b0, s1_commit_end} > s1_commit_room);

  // READ AND WRITE OVERLAP
  // Checked here from the registered range ends, because an add and a compare in series do not
  // fit the first stage.
  wire overlap_class = (s2_opcode == BW_OPC_CONV) | (s2_opcode == BW_OPC_GEMM) |
      (s2_opcode == BW_OPC_NORM) | (s2_opcode == BW_OPC_ACT) | s2_reduce | s2_bilinear |
      (s2_opcode == BW_OPC_PATH_GATHER);
  wire ra_overlap = ra_valid & w_valid & ({1'b0, ra_start} < s1_w_end) & ({1'b0, w_start} < s1_ra_end);
  wire rb_overlap = rb_valid & w_valid & ({1'b0, rb_start} < s1_w_end) & ({1'b0, w_start} < s1_rb_end);
  wire overlap_bad = overlap_class & (ra_overlap | rb_overlap);

  wire [39:0] dram_base = s1_ext[BW_X_DRAM_BASE+:40];
  wire [31:0] dram_bytes = s1_ext[BW_X_DRAM_BYTES+:32];
  wire dram_used = dram_bytes != 32'd0;
  wire [40:0] dram_end = {1'b0, dram_base} + {9'd0, dram_bytes};

  // WEIGHT RING RULES
  // The counters follow decode order and restart at START and at every FENCE. Only the
  // difference of chunks and loads and both counts mod 4 matter, so nothing grows without bound.
  reg ring_set;
  reg [12:0] ring_base;
  reg [3:0] ring_wring;
  reg [BW_CMD_AHEAD_W-1:0] ring_ahead;  // chunks owed by ring loads not yet decoded, plus four
  reg [1:0] chunks_mod;
  reg [1:0] loads_mod;
  wire [3:0] s2_wring = s1_instr[BW_I_CONV_WRING+:4];
  wire [2:0] s2_shift = s2_wring[2:0] - 3'd4;
  wire [12:0] pitch_round = ({13'd1} << s2_shift) - 13'd1;
  wire [12:0] conv_chunks = ({1'b0, s1_pitch} + pitch_round) >> s2_shift;
  wire [13:0] slot_words = 14'd2 << ring_wring;  // a quarter of the ring
  wire [15:0] slot_lo = {3'd0, ring_base} + {14'd0, loads_mod} * {2'd0, slot_words};
  wire [15:0] slot_hi = slot_lo + {2'd0, slot_words};
  wire s2_ring_conv = s1_ring_conv & (s2_opcode == BW_OPC_CONV);
  // A cold CONV opens its segment with every slot empty, so ring loads bring chunks 0 to 3 as
  // well and may run four chunks further ahead.
  wire s2_ring_cold = s2_ring_conv & s1_instr[BW_I_WCOLD];
  wire [12:0] conv_owed = conv_chunks + (s2_ring_cold ? 13'd4 : 13'd0);
  wire s2_ring_load = s1_ring_load & s2_load;
  wire ring_conv_bad = s2_ring_conv & ((ring_set & ((rb_start != ring_base) |
      (s2_wring != ring_wring) | s2_ring_cold)) | (s1_ext[BW_X_CONV_WFIRST+:2] != chunks_mod) | (pmask != 3'd0) |
      (s2_wring < 4'd4) | (s2_wring > 4'd8));
  wire ring_load_bad = s2_ring_load & ((ring_ahead == {BW_CMD_AHEAD_W{1'b0}}) |
      s1_instr[BW_I_DMA_TABLE] | ({3'd0, w_start} < slot_lo) | ({2'd0, s1_w_end} > slot_hi));
  wire ring_owed = ring_ahead > 4;
  wire ring_bad = ring_conv_bad | ring_load_bad | (ring_owed & ~s2_ring_load);

  wire s2_fetch_error = s1_resp != BW_RESP_OKAY;
  assign s2_fault = s2_fetch_error | s1_illegal | lag_bad | commit_bad | overlap_bad | ring_bad;
  wire s2_push = s1_valid & push_ready & ~s2_fault;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_set   <= 1'b0;
      ring_base  <= 13'd0;
      ring_wring <= 4'd0;
      ring_ahead <= {BW_CMD_AHEAD_W{1'b0}};
      chunks_mod <= 2'd0;
      loads_mod  <= 2'd0;
    end else if (start || flush || (s2_push && s1_fence)) begin
      ring_set   <= 1'b0;
      ring_ahead <= {BW_CMD_AHEAD_W{1'b0}};
      chunks_mod <= 2'd0;
      loads_mod  <= 2'd0;
    end else if (s2_push && s2_ring_conv) begin
      ring_set   <= 1'b1;
      ring_base  <= rb_start;
      ring_wring <= s2_wring;
      ring_ahead <= ring_ahead + conv_owed;
      chunks_mod <= chunks_mod + conv_chunks[1:0];
    end else if (s2_push && s2_ring_load) begin
      ring_ahead <= ring_ahead - 1'b1;
      loads_mod  <= loads_mod + 2'd1;
    end
  end

  reg [4:0] fault_code;
  always @(*) begin
    fault_code = 5'd0;
    if (s1_resp == BW_RESP_DECERR) fault_code[BW_FAULT_DECERR] = 1'b1;
    else if (s2_fetch_error) fault_code[BW_FAULT_SLVERR] = 1'b1;
    else fault_code[BW_FAULT_ILLEGAL] = 1'b1;
  end

  wire [BW_RES_W-1:0] res;
  assign res[BW_RES_RA_V] = ra_valid;
  assign res[BW_RES_RA_S+:13] = ra_start;
  assign res[BW_RES_RA_E+:14] = s1_ra_end;
  assign res[BW_RES_RB_V] = rb_valid;
  assign res[BW_RES_RB_S+:13] = rb_start;
  assign res[BW_RES_RB_E+:14] = s1_rb_end;
  assign res[BW_RES_W_V] = w_valid;
  assign res[BW_RES_W_S+:13] = w_start;
  assign res[BW_RES_W_E+:14] = s1_w_end;
  assign res[BW_RES_DRAM_RD] = dram_used & (s2_bilinear | s2_load);
  assign res[BW_RES_DRAM_WR] = dram_used & (s2_store | s2_emit);
  assign res[BW_RES_DRAM_S+:40] = dram_base;
  assign res[BW_RES_DRAM_E+:41] = dram_end;
  assign res[BW_RES_HYP_RD] = s2_bilinear & s2_seqf;
  assign res[BW_RES_HYP_WR] = s2_load & s1_instr[BW_I_DMA_TABLE];
  assign res[BW_RES_PATH_RD] = (s2_opcode == BW_OPC_PATH_GATHER) | s2_emit | (pmask != 3'd0);
  assign res[BW_RES_PATH_WR] = (s2_opcode == BW_OPC_PATH_BEGIN) | (s2_opcode == BW_OPC_PATH_DECIDE);
  assign res[BW_RES_WRITER_WR] = s2_emit;
  assign res[BW_RES_RING_LD] = s2_ring_load;
  assign res[BW_RES_RING_CONV] = s2_ring_conv;
  assign res[BW_RES_RSLOT+:2] = loads_mod;

  wire [1:0] kind = s2_fault ? BW_KIND_FAULT : s1_fence ? BW_KIND_FENCE : BW_KIND_OP;

  assign push_valid = s1_valid;
  assign push_data = {
    s1_fence ? {BW_RES_W{1'b0}} : res, fault_code, kind, s1_unit, s1_index, s1_seq, s1_ext, s1_instr
  };

endmodule
