// Sampler operation control: intake, legality, pixels, reference load, lookups and retire.
module bw_smp_ctl (
    input               clk,
    input               rst_n,
    input               job_start,
    input               abort,
    input      [   8:0] hyps,
    input      [   3:0] slices,
    // issue and retire
    input               op_valid,
    output              op_ready,
    input      [ 255:0] op_desc,
    input      [   2:0] op_tag,
    input               op_skip,
    input      [  16:0] op_seq,
    output reg          ret_valid,
    output reg [   2:0] ret_tag,
    output reg [   4:0] ret_fault,
    // current operation
    output reg          cost_mode,
    output reg          descend,
    output reg [   6:0] npix,
    output reg [   7:0] k_first,
    output reg [   7:0] k_count_m1,
    output reg [  12:0] rb_base,
    output reg [  12:0] rb_len,
    output reg [  39:0] map_base,
    output reg [  31:0] map_bytes,
    output reg [  23:0] view_stride,
    output reg [1151:0] pixel_xy,
    output reg [  63:0] pixel_hit,
    output reg [ 511:0] pixel_start,
    // the same per operation bank, for the stages behind the generator
    output     [  13:0] bank_npix,
    output     [  15:0] bank_k_first,
    output     [  15:0] bank_k_count_m1,
    output     [  25:0] bank_w_base,
    output     [  25:0] bank_w_len,
    output     [ 127:0] bank_pixel_hit,
    output     [1023:0] bank_pixel_start,
    output              gen_start,
    input               gen_busy,
    input               pipe_busy,
    input      [   1:0] bank_busy,
    output              invalidate,
    output              idle,
    // reference reads
    output              rd_valid,
    input               rd_ready,
    output     [  12:0] rd_addr,
    input               rsp_valid,
    input      [ 511:0] rsp_data,
    output              ref_wr_en,
    output     [   9:0] ref_wr_addr,
    output reg          ref_rd_bank,
    output     [ 511:0] ref_wr_data,
    // depth cache
    output              dc_slice_valid,
    input               dc_slice_ready,
    output     [ 511:0] dc_slice_data,
    output              dc_slice_last,
    output     [  16:0] dc_slice_seq,
    output              dc_slice_null,
    input               dc_win_valid,
    output              dc_win_ready,
    input               dc_win_hit,
    input      [   7:0] dc_win_start,
    // write notices
    input               wnote_valid,
    input      [  12:0] wnote_spm_base,
    input      [  12:0] wnote_spm_len,
    input      [  39:0] wnote_dram_base,
    input      [  31:0] wnote_dram_bytes,
    // faults from the pipeline
    input               fault_range_tag,
    input               fault_range_tag_bank,
    input               fault_range_exec,
    input               fault_range_exec_bank,
    input      [   1:0] fault_resp,
    input               fault_resp_bank
);
  `include "bw_defs.vh"
  `include "bw_smp.vh"

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_CHECK = 3'd1;
  localparam [2:0] ST_PIXELS = 3'd2;
  localparam [2:0] ST_LOAD = 3'd3;
  localparam [2:0] ST_HOLD = 3'd4;

  localparam [1:0] RUN_IDLE = 2'd0;
  localparam [1:0] RUN_START = 2'd1;
  localparam [1:0] RUN_GEN = 2'd2;
  localparam [1:0] RUN_RETIRE = 2'd3;

  localparam SLICE_DEPTH = 4;

  // OPERATION BUFFER
  reg buf_valid;
  reg [255:0] buf_desc;
  reg [2:0] buf_tag;
  reg buf_skip;
  reg [16:0] buf_seq;
  reg [2:0] state;

  // Ports stay closed until the first cycle after reset.
  reg out_of_reset;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) out_of_reset <= 1'b0;
    else out_of_reset <= 1'b1;
  end

  assign op_ready = out_of_reset & ~buf_valid & ~abort;
  wire op_take = op_valid & op_ready;
  // The next operation loads into the reference bank of the operation before the running one,
  // so it waits until that one has retired.
  reg [1:0] slot_valid;
  reg ref_wr_bank;
  wire start_op = (state == ST_IDLE) & buf_valid & ~abort & ~slot_valid[ref_wr_bank];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) buf_valid <= 1'b0;
    else if (abort) buf_valid <= 1'b0;
    else if (op_take) buf_valid <= 1'b1;
    else if (start_op) buf_valid <= 1'b0;
  end

  always @(posedge clk) begin
    if (op_take) begin
      buf_desc <= op_desc;
      buf_tag  <= op_tag;
      buf_skip <= op_skip;
      buf_seq  <= op_seq;
    end
  end

  // CURRENT OPERATION
  reg [127:0] instr;
  reg [127:0] ext;
  reg skip;
  reg [16:0] seq_base;
  reg [2:0] tag;
  wire seqf = instr[BW_I_SEQF];
  wire list = instr[BW_I_BL_LIST];
  wire [12:0] ra_base = instr[BW_I_RA_BASE+:13];
  wire [12:0] ra_len = instr[BW_I_RA_LEN+:13];
  wire [12:0] instr_rb_base = instr[BW_I_RB_BASE+:13];
  wire [12:0] instr_rb_len = instr[BW_I_RB_LEN+:13];
  wire [12:0] instr_w_base = instr[BW_I_W_BASE+:13];
  wire [12:0] instr_w_len = instr[BW_I_W_LEN+:13];
  wire [6:0] instr_npix = instr[BW_I_NPIX+:BW_NPIX_W];
  wire [6:0] npix_all = instr_npix;
  wire [8:0] rect_x0 = {1'b0, instr[BW_I_BL_X0+:8]};
  wire [8:0] rect_y0 = {1'b0, instr[BW_I_BL_Y0+:8]};
  wire [5:0] rect_w_m1 = instr[BW_I_BL_RW+:6];
  wire [39:0] ext_base = ext[BW_X_DRAM_BASE+:40];
  wire [31:0] ext_bytes = ext[BW_X_DRAM_BYTES+:32];
  wire need_ref = instr[BW_I_BL_MODE] | seqf;

  always @(posedge clk) begin
    if (start_op) begin
      instr <= buf_desc[127:0];
      ext <= buf_desc[255:128];
      skip <= buf_skip;
      seq_base <= buf_seq;
      tag <= buf_tag;
    end
  end

  // LEGALITY
  wire rb_len_ok = (instr_rb_len == 13'd64) | (instr_rb_len == 13'd128) | (instr_rb_len == 13'd256)
      | (instr_rb_len == 13'd512) | (instr_rb_len == 13'd1024) | (instr_rb_len == 13'd2048)
      | (instr_rb_len == 13'd4096);
  wire [13:0] rb_end = {1'b0, instr_rb_base} + {1'b0, instr_rb_len};
  wire [13:0] ra_end = {1'b0, ra_base} + {1'b0, ra_len};
  wire [13:0] w_end = {1'b0, instr_w_base} + {1'b0, instr_w_len};
  wire rb_hits_ra = (ra_len != 13'd0) & ({1'b0, ra_base} < rb_end) & ({1'b0, instr_rb_base} < ra_end);
  wire rb_hits_w = (instr_w_len != 13'd0) & ({1'b0, instr_w_base} < rb_end) & ({1'b0, instr_rb_base} < w_end);
  wire [8:0] k_end = {1'b0, ext[BW_X_BL_K0+:8]} + {1'b0, ext[BW_X_BL_KN+:8]};
  wire illegal = ~instr[BW_I_XUSE] | (ext_bytes == 32'd0) | (ext_base[8:0] != 9'd0)
      | (instr[BW_I_BL_RSVD+:2] != 2'd0) | (ext[BW_X_BL_RSVD+:16] != 16'd0)
      | (instr_npix == 7'd0) | (instr_npix > 7'd64)
      | ~rb_len_ok | (instr_rb_base[4:0] != 5'd0) | rb_hits_ra | rb_hits_w
      | (~instr[BW_I_BL_MODE] & (k_end >= hyps));

  // CACHE KEY AND INVALIDATION
  reg key_valid;
  reg inval_pending;
  wire key_same = key_valid & (rb_base == instr_rb_base) & (rb_len == instr_rb_len)
      & (map_base == ext_base) & (map_bytes == ext_bytes) & (view_stride == ext[BW_X_BL_VSTR+:24]);
  wire [13:0] note_spm_end = {1'b0, wnote_spm_base} + {1'b0, wnote_spm_len};
  wire [13:0] cache_spm_end = {1'b0, rb_base} + {1'b0, rb_len};
  wire [40:0] note_dram_end = {1'b0, wnote_dram_base} + {9'd0, wnote_dram_bytes};
  wire [40:0] cache_dram_end = {1'b0, map_base} + {9'd0, map_bytes};
  wire note_spm = (wnote_spm_len != 13'd0) & ({1'b0, wnote_spm_base} < cache_spm_end)
      & ({1'b0, rb_base} < note_spm_end);
  wire note_dram = (wnote_dram_bytes != 32'd0) & ({1'b0, wnote_dram_base} < cache_dram_end)
      & ({1'b0, map_base} < note_dram_end);
  wire check_pass = (state == ST_CHECK) & ~illegal & ~skip;

  // HAND-OVER
  // The next operation is checked and loaded, and its lookups made, while the previous one still
  // runs. It takes over the generator once the previous one has generated its last tap, if it
  // keeps the cache region, the map range and the mode. Otherwise, or when it is illegal or
  // skipped, it waits until every running operation has retired.
  reg [1:0] run_state;
  reg held_illegal;
  wire runs_none = (slot_valid == 2'b00) & (run_state == RUN_IDLE);
  wire runs = ~held_illegal & ~skip;
  wire follow = (run_state == RUN_IDLE) & ~slot_valid[ref_wr_bank] & runs & key_same & ~inval_pending
      & (cost_mode == instr[BW_I_BL_MODE]);
  wire promote = (state == ST_HOLD) & (runs_none | follow) & ~abort;
  wire promote_run = promote & runs;
  assign invalidate = promote_run & (~key_same | inval_pending);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_valid <= 1'b0;
      inval_pending <= 1'b1;
    end else begin
      if (job_start | abort) begin
        key_valid <= 1'b0;
        inval_pending <= 1'b1;
      end else if (invalidate) begin
        key_valid <= 1'b1;
        inval_pending <= 1'b0;
      end else if (wnote_valid & key_valid & (note_spm | note_dram)) begin
        inval_pending <= 1'b1;
      end
    end
  end

  // HYPOTHESIS DIRECTION
  // Operations on one cache sweep their hypotheses in alternate directions, so that the next batch
  // starts on the lines that the previous one used last. A cache that starts empty starts upward.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) descend <= 1'b0;
    else if (promote_run) descend <= ~invalidate & ~descend;
  end

  always @(posedge clk) begin
    if (promote_run) begin
      cost_mode <= instr[BW_I_BL_MODE];
      npix <= instr_npix;
      k_first <= ext[BW_X_BL_K0+:8];
      k_count_m1 <= ext[BW_X_BL_KN+:8];
      rb_base <= instr_rb_base;
      rb_len <= instr_rb_len;
      map_base <= ext_base;
      map_bytes <= ext_bytes;
      view_stride <= ext[BW_X_BL_VSTR+:24];
    end
  end

  // READ SEQUENCE
  // Coordinate words come first with a list, then S reference words per pixel.
  reg [9:0] read_index;
  reg [9:0] read_total;
  reg [5:0] read_pixel;
  reg [2:0] read_slice;
  reg [9:0] answer_index;
  reg [5:0] answer_pixel;
  reg [2:0] answer_slice;
  reg [3:0] reads_out;
  reg [2:0] slice_count;
  reg coords_phase;
  reg [6:0] win_count;
  reg [6:0] null_count;

  wire [12:0] read_word = coords_phase ? {3'd0, read_index} : (list ? 13'd2 : 13'd0) + {7'd0, read_pixel} * slices
      + {10'd0, read_slice};
  wire read_inside = read_word < ra_len;
  wire loading = (state == ST_LOAD) | ((state == ST_PIXELS) & list);
  wire reads_left = read_index != read_total;
  wire slice_room = ({1'b0, slice_count} + {1'b0, reads_out}) < SLICE_DEPTH;
  assign rd_valid = loading & reads_left & (coords_phase | ~seqf | slice_room) & (reads_out != 4'd8);
  assign rd_addr = read_inside ? ra_base + read_word : 13'd0;
  wire read_go = rd_valid & rd_ready;

  // In-order record of which reads were outside RA, so their data reads as zero.
  reg [7:0] outside_bits;
  wire answer_outside = outside_bits[0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_out <= 4'd0;
    end else if (abort) begin
      reads_out <= 4'd0;
    end else begin
      reads_out <= reads_out + {3'd0, read_go} - {3'd0, rsp_valid};
    end
  end

  reg [7:0] outside_next;
  always @(*) begin
    outside_next = rsp_valid ? (outside_bits >> 1) : outside_bits;
    if (read_go) outside_next[reads_out[2:0]-{2'd0, rsp_valid}] = ~read_inside;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) outside_bits <= 8'd0;
    else outside_bits <= outside_next;
  end

  wire [511:0] answer_data = answer_outside ? 512'd0 : rsp_data;

  // PIXEL COORDINATES
  reg [8:0] rect_x;
  reg [8:0] rect_y;
  reg [6:0] rect_index;
  integer p;

  reg [1151:0] next_xy;
  reg [63:0] next_hit;
  reg [511:0] next_start;

  always @(posedge clk) begin
    if ((state == ST_PIXELS) & ~list & (rect_index < 7'd64)) begin
      next_xy[18*rect_index[5:0]+:18] <= {rect_y0 + rect_y, rect_x0 + rect_x};
    end
    if (rsp_valid & coords_phase) begin
      for (p = 0; p < 32; p = p + 1) begin
        next_xy[18*(p+32*answer_index[0])+:18] <= {
          1'b0, answer_data[16*p+8+:8], 1'b0, answer_data[16*p+:8]
        };
      end
    end
  end

  // REFERENCE WORDS
  // Two banks, so that the next operation loads while the running one reads. The bank also names
  // the operation on its way through the pipeline.
  assign ref_wr_en   = rsp_valid & ~coords_phase;
  assign ref_wr_addr = {ref_wr_bank, answer_pixel, answer_slice};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ref_wr_bank <= 1'b0;
      ref_rd_bank <= 1'b0;
    end else if (promote_run) begin
      ref_wr_bank <= ~ref_wr_bank;
      ref_rd_bank <= ref_wr_bank;
    end
  end
  assign ref_wr_data = answer_data;

  // DEPTH-CACHE SLICES
  reg [513:0] slice_queue[0:SLICE_DEPTH-1];  // data, last, null
  reg [5:0] slice_pixel_queue[0:SLICE_DEPTH-1];
  reg [1:0] slice_wr;
  reg [1:0] slice_rd;
  wire null_push = (state == ST_LOAD) & skip & (null_count != npix_all) & (slice_count != SLICE_DEPTH);
  wire data_push = ref_wr_en & seqf & ~skip;
  wire slice_push = data_push | null_push;
  wire slice_pop = dc_slice_valid & dc_slice_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slice_wr <= 2'd0;
      slice_rd <= 2'd0;
      slice_count <= 3'd0;
    end else if (abort) begin
      slice_wr <= 2'd0;
      slice_rd <= 2'd0;
      slice_count <= 3'd0;
    end else begin
      if (slice_push) slice_wr <= slice_wr + 2'd1;
      if (slice_pop) slice_rd <= slice_rd + 2'd1;
      slice_count <= slice_count + {2'd0, slice_push} - {2'd0, slice_pop};
    end
  end

  always @(posedge clk) begin
    if (slice_push) begin
      slice_queue[slice_wr] <= null_push ? {512'd0, 2'b11} :
          {answer_data, answer_slice == slices[2:0] - 3'd1, 1'b0};
      slice_pixel_queue[slice_wr] <= null_push ? null_count[5:0] : answer_pixel;
    end
  end

  assign dc_slice_valid = slice_count != 3'd0;
  assign dc_slice_data  = slice_queue[slice_rd][513:2];
  assign dc_slice_last  = slice_queue[slice_rd][1];
  assign dc_slice_null  = slice_queue[slice_rd][0];
  assign dc_slice_seq   = seq_base + {11'd0, slice_pixel_queue[slice_rd]};

  // WINDOWS
  assign dc_win_ready   = out_of_reset;
  wire win_take = dc_win_valid & (state == ST_LOAD) & seqf & (win_count != npix_all);

  always @(posedge clk) begin
    if (check_pass) next_hit <= 64'd0;
    else if (win_take) begin
      next_hit[win_count[5:0]] <= dc_win_hit;
      next_start[8*win_count[5:0]+:8] <= dc_win_start;
    end
  end

  always @(posedge clk) begin
    if (promote_run) begin
      pixel_xy <= next_xy;
      pixel_hit <= next_hit;
      pixel_start <= next_start;
    end
  end

  // PARAMETERS BY BANK
  reg [6:0] op_npix[0:1];
  reg [7:0] op_k_first[0:1];
  reg [7:0] op_k_count_m1[0:1];
  reg [12:0] op_w_base[0:1];
  reg [12:0] op_w_len[0:1];
  reg [63:0] op_hit[0:1];
  reg [511:0] op_start[0:1];

  always @(posedge clk) begin
    if (promote_run) begin
      op_npix[ref_wr_bank] <= instr_npix;
      op_k_first[ref_wr_bank] <= ext[BW_X_BL_K0+:8];
      op_k_count_m1[ref_wr_bank] <= ext[BW_X_BL_KN+:8];
      op_w_base[ref_wr_bank] <= instr_w_base;
      op_w_len[ref_wr_bank] <= instr_w_len;
      op_hit[ref_wr_bank] <= next_hit;
      op_start[ref_wr_bank] <= next_start;
    end
  end

  assign bank_npix = {op_npix[1], op_npix[0]};
  assign bank_k_first = {op_k_first[1], op_k_first[0]};
  assign bank_k_count_m1 = {op_k_count_m1[1], op_k_count_m1[0]};
  assign bank_w_base = {op_w_base[1], op_w_base[0]};
  assign bank_w_len = {op_w_len[1], op_w_len[0]};
  assign bank_pixel_hit = {op_hit[1], op_hit[0]};
  assign bank_pixel_start = {op_start[1], op_start[0]};

  // SEQUENCE
  wire load_done = ~reads_left & (reads_out == 4'd0) & (slice_count == 3'd0)
      & (~seqf | (win_count == npix_all)) & (~skip | (null_count == npix_all));
  wire pixels_done = list ? (~reads_left & (reads_out == 4'd0)) : (rect_index == npix_all);
  assign gen_start = run_state == RUN_START;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      held_illegal <= 1'b0;
    end else if (abort) begin
      state <= ST_IDLE;
      held_illegal <= 1'b0;
    end else begin
      case (state)
        ST_IDLE:   if (start_op) state <= ST_CHECK;
        ST_CHECK: begin
          held_illegal <= illegal;
          if (illegal) state <= ST_HOLD;
          else if (skip) state <= seqf ? ST_LOAD : ST_HOLD;
          else state <= ST_PIXELS;
        end
        ST_PIXELS: if (pixels_done) state <= ST_LOAD;
        ST_LOAD:   if (load_done) state <= ST_HOLD;
        ST_HOLD:   if (promote) state <= ST_IDLE;
        default:   state <= ST_IDLE;
      endcase
    end
  end

  // RUN AND RETIRE
  // An operation holds the slot of its bank from promotion to retire. Operations retire in order,
  // the older slot first, once their taps and writes have left the pipeline.
  reg older;
  reg [1:0] slot_gen_done;
  reg [2:0] slot_tag[0:1];
  reg [4:0] slot_fault[0:1];
  wire alone = ~slot_valid[~older];
  wire retire_run = slot_valid[older] & slot_gen_done[older] & ~bank_busy[older] & (~alone | ~pipe_busy)
      & ~abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_state <= RUN_IDLE;
      ret_valid <= 1'b0;
      slot_valid <= 2'b00;
      slot_gen_done <= 2'b00;
      older <= 1'b0;
    end else if (abort) begin
      run_state <= RUN_IDLE;
      ret_valid <= 1'b0;
      slot_valid <= 2'b00;
      slot_gen_done <= 2'b00;
    end else begin
      ret_valid <= retire_run | (run_state == RUN_RETIRE);
      case (run_state)
        RUN_IDLE: if (promote) run_state <= promote_run ? RUN_START : RUN_RETIRE;
        RUN_START: run_state <= RUN_GEN;
        RUN_GEN: if (~gen_busy) run_state <= RUN_IDLE;
        RUN_RETIRE: run_state <= RUN_IDLE;
        default: run_state <= RUN_IDLE;
      endcase
      if (run_state == RUN_GEN & ~gen_busy) slot_gen_done[ref_rd_bank] <= 1'b1;
      if (retire_run) begin
        slot_valid[older] <= 1'b0;
        older <= ~older;
      end
      if (promote_run) begin
        slot_valid[ref_wr_bank] <= 1'b1;
        slot_gen_done[ref_wr_bank] <= 1'b0;
        if (runs_none) older <= ref_wr_bank;
      end
    end
  end

  // Counters of the read, window and null sequences.
  always @(posedge clk) begin
    if (state == ST_CHECK) begin
      read_index <= 10'd0;
      read_total <= (list & ~skip) ? BW_SMP_LIST_WORDS : 10'd0;
      coords_phase <= list & ~skip;
      read_pixel <= 6'd0;
      read_slice <= 3'd0;
      answer_index <= 10'd0;
      answer_pixel <= 6'd0;
      answer_slice <= 3'd0;
      win_count <= 7'd0;
      null_count <= 7'd0;
      rect_x <= 9'd0;
      rect_y <= 9'd0;
      rect_index <= 7'd0;
    end else begin
      if ((state == ST_PIXELS) & ~list & (rect_index != npix_all)) begin
        rect_index <= rect_index + 7'd1;
        if (rect_x[5:0] == rect_w_m1) begin
          rect_x <= 9'd0;
          rect_y <= rect_y + 9'd1;
        end else begin
          rect_x <= rect_x + 9'd1;
        end
      end
      if ((state == ST_PIXELS) & pixels_done) begin
        coords_phase <= 1'b0;
        read_index   <= 10'd0;
        read_total   <= need_ref ? {3'd0, npix_all} * {6'd0, slices} : 10'd0;
        answer_index <= 10'd0;
      end
      if (read_go) begin
        read_index <= read_index + 10'd1;
        if (~coords_phase) begin
          if (read_slice == slices[2:0] - 3'd1) begin
            read_slice <= 3'd0;
            read_pixel <= read_pixel + 6'd1;
          end else begin
            read_slice <= read_slice + 3'd1;
          end
        end
      end
      if (rsp_valid) begin
        answer_index <= answer_index + 10'd1;
        if (~coords_phase) begin
          if (answer_slice == slices[2:0] - 3'd1) begin
            answer_slice <= 3'd0;
            answer_pixel <= answer_pixel + 6'd1;
          end else begin
            answer_slice <= answer_slice + 3'd1;
          end
        end
      end
      if (win_take) win_count <= win_count + 7'd1;
      if (null_push) null_count <= null_count + 7'd1;
    end
  end

  // FAULTS
  // Faults of the loading operation, then of the running one.
  reg [4:0] load_fault;
  reg [4:0] run_fault;
  reg [2:0] run_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) load_fault <= 5'd0;
    else if (start_op) load_fault <= 5'd0;
    else begin
      if ((state == ST_CHECK) & illegal) load_fault[BW_FAULT_ILLEGAL] <= 1'b1;
      if (read_go & ~read_inside) load_fault[BW_FAULT_RANGE] <= 1'b1;
    end
  end

  integer b;
  always @(posedge clk) begin
    for (b = 0; b < 2; b = b + 1) begin
      if (promote_run & (ref_wr_bank == b[0])) slot_fault[b] <= load_fault;
      else begin
        if ((fault_range_tag & (fault_range_tag_bank == b[0]))
            | (fault_range_exec & (fault_range_exec_bank == b[0])))
          slot_fault[b][BW_FAULT_RANGE] <= 1'b1;
        if ((fault_resp == BW_RESP_SLVERR) & (fault_resp_bank == b[0]))
          slot_fault[b][BW_FAULT_SLVERR] <= 1'b1;
        if ((fault_resp == BW_RESP_DECERR) & (fault_resp_bank == b[0]))
          slot_fault[b][BW_FAULT_DECERR] <= 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (promote) begin
      run_tag   <= tag;
      run_fault <= load_fault;
    end
    if (promote_run) slot_tag[ref_wr_bank] <= tag;
    if (retire_run) begin
      ret_tag   <= slot_tag[older];
      ret_fault <= slot_fault[older];
    end else if (run_state == RUN_RETIRE) begin
      ret_tag   <= run_tag;
      ret_fault <= run_fault;
    end
  end

  assign idle = ~buf_valid & (state == ST_IDLE) & (run_state == RUN_IDLE) & (slot_valid == 2'b00)
      & (reads_out == 4'd0)
      & (slice_count == 3'd0);

endmodule
