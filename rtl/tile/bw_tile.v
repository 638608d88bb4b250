// Tile scheduler: tile geometry, probe queue, gather, path decision and emission.
module bw_tile (
    input  wire          clk,
    input  wire          rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [2585:0] job_cfg,        // map, channel, tile and threshold fields only
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire          job_start,
    /* verilator lint_off SYMRSVDWORD */
    input  wire          abort,          // name fixed by the top level
    /* verilator lint_on SYMRSVDWORD */
    output wire          idle,
    input  wire          op_valid,
    output wire          op_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 255:0] op_desc,        // the parameter slot is for the scoreboard only
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [   2:0] op_tag,
    input  wire          op_skip,
    output reg           ret_valid,
    output reg  [   2:0] ret_tag,
    output reg  [   4:0] ret_fault,
    output wire          spm_req_valid,
    input  wire          spm_req_ready,
    output wire          spm_req_write,
    output wire [  12:0] spm_req_addr,
    output wire [ 511:0] spm_req_wdata,
    output wire [  63:0] spm_req_wstrb,
    input  wire          spm_rsp_valid,
    input  wire [ 511:0] spm_rsp_data,
    output reg  [   1:0] path,
    output reg           gin_valid,
    input  wire          gin_ready,
    output reg  [  79:0] gin_item,
    input  wire          gout_valid,
    output wire          gout_ready,
    input  wire [1087:0] gout_rec,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [1535:0] gout_sh,        // FP32 SH before the record's rounding, used on L0 and L1
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  16:0] gout_pix,
    input  wire          gout_fault,
    output reg           wr_in_valid,
    input  wire          wr_in_ready,
    output reg  [   1:0] wr_in_kind,
    output reg  [1087:0] wr_in_rec,
    output reg  [  16:0] wr_in_pix,
    output reg  [  31:0] wr_in_aux,
    input  wire          wr_flush_done,
    input  wire [   1:0] wr_flush_resp,
    output reg           perf_l0,
    output reg           perf_l1,
    output reg           perf_full
);

  // Only some of the shared definitions are used here.
  `include "bw_defs.vh"
  `include "bw_job.vh"

  localparam [4:0] ST_IDLE = 5'd0;
  localparam [4:0] ST_BEGIN = 5'd1;
  localparam [4:0] ST_GATHER = 5'd2;
  localparam [4:0] ST_COORD = 5'd3;
  localparam [4:0] ST_DRAIN = 5'd4;
  localparam [4:0] ST_DECIDE = 5'd5;
  localparam [4:0] ST_DECIDE_WAIT = 5'd6;
  localparam [4:0] ST_EMIT = 5'd7;
  localparam [4:0] ST_RESULTS = 5'd8;
  localparam [4:0] ST_TILE_END = 5'd9;
  localparam [4:0] ST_FLUSH = 5'd10;
  localparam [4:0] ST_FLUSH_WAIT = 5'd11;
  localparam [4:0] ST_RETIRE = 5'd12;
  localparam [4:0] ST_PROBE_FEAT = 5'd13;
  localparam [4:0] ST_ABSORB = 5'd14;
  localparam [4:0] ST_REPS = 5'd15;
  localparam [4:0] ST_SETTLE = 5'd16;
  localparam [4:0] ST_SPARSE_WAIT = 5'd17;  // the previous tile's pixels are still in the engine

  localparam [1:0] READ_GATHER = 2'd0;
  localparam [1:0] READ_STATS = 2'd1;
  localparam [1:0] READ_DEPTH = 2'd2;
  localparam [1:0] READ_FEAT = 2'd3;  // destination bit 12 marks a probe slice

`ifdef BW_TILE_NO_SPARSE
  localparam SPARSE_ON = 0;
`else
  localparam SPARSE_ON = (BW_HAS_SAES != 0);
`endif

  // JOB PARAMETERS
  // job_cfg holds for the whole job and the first operation comes many cycles
  // after job_start, so the fields are taken through registers.
  reg [ 8:0] map_width;
  reg [ 8:0] map_height;
  reg [ 3:0] slices;
  reg [ 2:0] log2t;
  reg [31:0] tau_f;
  reg [31:0] tau_d;

  always @(posedge clk) begin
    map_width  <= job_cfg[BW_JOB_MAP_W+:9];
    map_height <= job_cfg[BW_JOB_MAP_H+:9];
    slices     <= job_cfg[BW_JOB_CHANNELS+5+:4];
    log2t      <= job_cfg[BW_JOB_LOG2T+:3];
    tau_f      <= job_cfg[BW_JOB_TAU_F+:32];
    tau_d      <= job_cfg[BW_JOB_TAU_D+:32];
  end

  // OPERATION FIELDS
  reg [127:0] instr;
  reg [2:0] tag;
  wire [12:0] ra_base = instr[BW_I_RA_BASE+:13];
  wire [12:0] ra_len = instr[BW_I_RA_LEN+:13];
  wire [12:0] rb_base = instr[BW_I_RB_BASE+:13];
  wire [12:0] rb_len = instr[BW_I_RB_LEN+:13];
  wire [12:0] w_base = instr[BW_I_W_BASE+:13];
  wire [12:0] w_len = instr[BW_I_W_LEN+:13];
  wire [6:0] npix = instr[BW_I_NPIX+:7];
  wire [5:0] op_tx = instr[BW_I_OPS+:6];
  wire [5:0] op_ty = instr[BW_I_OPS+6+:6];
  wire [3:0] op_batch = instr[BW_I_OPS+:4];
  wire op_batch_high = instr[BW_I_OPS+4];
  wire [4:0] op_row0 = instr[BW_I_OPS+5+:5];
  wire op_last = instr[BW_I_OPS+5];

  // TILE STATE
  reg [4:0] state;
  wire [8:0] tile_x0;
  wire [8:0] tile_y0;
  wire [5:0] tile_w;
  wire [5:0] tile_h;
  wire [15:0] tile_index;
  wire [16:0] slot_base;
  wire [10:0] tile_area;
  wire begin_legal;
  wire begin_load;
  wire geometry_settled;
  reg [4:0] fault;

  bw_tile_geometry u_geometry (
      .clk       (clk),
      .rst_n     (rst_n),
      .map_width (map_width),
      .map_height(map_height),
      .log2t     (log2t),
      .tile_x    (op_tx),
      .tile_y    (op_ty),
      .legal     (begin_legal),
      .load      (begin_load),
      .settled   (geometry_settled),
      .x0        (tile_x0),
      .y0        (tile_y0),
      .width     (tile_w),
      .height    (tile_h),
      .index     (tile_index),
      .area      (tile_area),
      .slot_base (slot_base)
  );

  // QUEUE GENERATOR
  wire build_done;
  reg queue_build;
  reg queue_start;
  wire queue_next;
  wire pixel_valid;
  wire [4:0] pixel_x;
  wire [4:0] pixel_y;
  wire pixel_beyond;
  wire queue_running;
  wire [3:0] probe_count;

  bw_tile_queue u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .log2t       (log2t),
      .width       (tile_w),
      .height      (tile_h),
      .build       (queue_build),
      .build_done  (build_done),
      .start       (queue_start),
      .batch       (op_batch),
      .next        (queue_next),
      .pixel_valid (pixel_valid),
      .pixel_x     (pixel_x),
      .pixel_y     (pixel_y),
      .pixel_beyond(pixel_beyond),
      .running     (queue_running),
      .probe_count (probe_count)
  );

  wire starting = queue_start || !queue_running;


  // PIXEL LOOP
  reg [6:0] pixel;  // index within the batch
  reg [3:0] slice;
  reg begin_armed;
  reg [1023:0] coords;
  reg emit_sparse;  // L0 or L1 emission
  wire [6:0] pixel_limit = (state == ST_EMIT && emit_sparse) ? {3'd0, probe_count} : npix;
  wire pixels_left = (pixel < pixel_limit);
  wire [5:0] band_row = {1'b0, pixel_y} - {1'b0, op_row0};
  wire band_upper = (pixel_y >= op_row0);
  wire [15:0] band_need = ({10'd0, band_row} + 16'd1) * tile_w * slices;
  wire in_band = band_upper && (band_need <= {3'd0, ra_len});
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] band_word =  // below RA_LEN whenever the pixel is in the band
  ({10'd0, band_row} * tile_w + {11'd0, pixel_x}) * slices + {12'd0, slice};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [15:0] gather_dest = 16'd2 + {9'd0, pixel} * slices + {12'd0, slice};
  wire gather_dest_ok = (gather_dest < {3'd0, w_len});
  wire [8:0] global_x = tile_x0 + {4'd0, pixel_x};
  wire [8:0] global_y = tile_y0 + {4'd0, pixel_y};

  assign begin_load = (state == ST_BEGIN) && !begin_armed && begin_legal && !abort;

  // SCRATCHPAD LANE
  wire read_fire;
  wire write_fire;
  reg [1:0] read_kind;
  reg [12:0] read_addr;
  reg [12:0] read_dest;
  reg read_want;
  reg [1:0] coord_word;
  wire coord_write = (state == ST_COORD);
  wire rsp_valid;
  wire [1:0] rsp_kind;
  wire [12:0] rsp_dest;
  wire [2:0] inflight;
  wire port_queue_busy;
  wire port_quiet;

  assign spm_req_wstrb = {64{1'b1}};

  bw_tile_port u_port (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (abort),
      .read_want    (read_want),
      .read_kind    (read_kind),
      .read_addr    (read_addr),
      .read_dest    (read_dest),
      .write_want   (coord_write && w_len > {11'd0, coord_word}),
      .write_addr   (w_base + {11'd0, coord_word}),
      .write_data   (coord_word[0] ? coords[1023:512] : coords[511:0]),
      .read_fire    (read_fire),
      .write_fire   (write_fire),
      .spm_req_valid(spm_req_valid),
      .spm_req_ready(spm_req_ready),
      .spm_req_write(spm_req_write),
      .spm_req_addr (spm_req_addr),
      .spm_req_wdata(spm_req_wdata),
      .spm_rsp_valid(spm_rsp_valid),
      .spm_rsp_data (spm_rsp_data),
      .rsp_valid    (rsp_valid),
      .rsp_kind     (rsp_kind),
      .rsp_dest     (rsp_dest),
      .inflight     (inflight),
      .queue_busy   (port_queue_busy),
      .quiet        (port_quiet)
  );

  // READ REQUESTS
  reg depth_loaded;
  reg depth_pending;
  reg [2:0] depth_word;
  reg [511:0] depths;
  reg stats_loaded;
  reg [31:0] stats_var;
  reg [31:0] stats_std;
  reg [31:0] stats_mean;
  wire [2:0] want_word = pixel[6:4];
  wire depth_ok = ({10'd0, want_word} < ra_len);
  wire depth_ready = depth_loaded && (depth_word == want_word);

  // FEATURE READS OF L0 AND L1
  wire feat_return = rsp_valid && (rsp_kind == READ_FEAT);
  wire sparse_read_want;
  wire [12:0] sparse_read_addr;
  wire [12:0] sparse_read_dest;
  wire probes_loaded;
  wire probe_zero;
  wire absorb_drop;
  wire absorb_next;

  always @(*) begin
    read_want = 1'b0;
    read_kind = READ_GATHER;
    read_addr = ra_base + band_word[12:0];
    read_dest = w_base + gather_dest[12:0];
    case (state)
      ST_GATHER:
      read_want = !starting && pixels_left && pixel_valid && !pixel_beyond && in_band && gather_dest_ok;
      ST_DECIDE: begin
        read_want = 1'b1;
        read_kind = READ_STATS;
        read_addr = ra_base;
      end
      ST_EMIT: begin
        read_want = !starting && pixels_left && !depth_pending && !depth_ready && depth_ok;
        read_kind = READ_DEPTH;
        read_addr = ra_base + {10'd0, want_word};
      end
      ST_PROBE_FEAT, ST_ABSORB: begin
        read_want = sparse_read_want;
        read_kind = READ_FEAT;
        read_addr = sparse_read_addr;
        read_dest = sparse_read_dest;
      end
      default: ;
    endcase
  end

  wire depth_return = rsp_valid && (rsp_kind == READ_DEPTH);
  wire stats_return = rsp_valid && (rsp_kind == READ_STATS);

  always @(posedge clk) begin
    if (depth_return) depths <= spm_rsp_data;
    if (stats_return) begin
      stats_var  <= spm_rsp_data[31:0];
      stats_mean <= spm_rsp_data[63:32];
      stats_std  <= spm_rsp_data[95:64];
    end
  end

  // PATH DECISION
  wire var_lt;
  wire std_lt;
  wire [31:0] stat_var = stats_loaded ? stats_var : 32'd0;
  wire [31:0] stat_std = stats_loaded ? stats_std : 32'd0;

  bw_fp32_cmp u_var_cmp (
      .a    (stat_var),
      .b    (tau_f),
      .lt   (var_lt),
      .eq   (),
      .unord()
  );

  bw_fp32_cmp u_std_cmp (
      .a    (stat_std),
      .b    (tau_d),
      .lt   (std_lt),
      .eq   (),
      .unord()
  );

  wire [1:0] decided = (BW_HAS_SAES == 0) ? BW_PATH_FULL : var_lt ? BW_PATH_L0 : std_lt ? BW_PATH_L1 : BW_PATH_FULL;

  // EMISSION
  wire [12:0] row_addr = rb_base + {5'd0, pixel, 1'b0};
  wire row_ok = ({5'd0, pixel, 1'b0} + 13'd1) < rb_len;
  wire [31:0] pixel_depth = depths[32*pixel[3:0]+:32];
  wire [16:0] pixel_slot = slot_base + {11'd0, pixel_y} * {11'd0, tile_w} + {12'd0, pixel_x};
  reg [6:0] issued;
  reg [6:0] returned;
  wire        emit_item = (state == ST_EMIT) && !starting && pixels_left && pixel_valid && !pixel_beyond &&
      row_ok && depth_ok && depth_ready;
  wire        emit_drop = (state == ST_EMIT) && !starting && pixels_left && pixel_valid &&
      (pixel_beyond || !row_ok || !depth_ok);
  wire gin_take = !gin_valid || gin_ready;
  wire record_phase = (state == ST_EMIT) || (state == ST_RESULTS);

  // Probe results of an L0 or L1 tile stay here.
  assign gout_ready = record_phase && (emit_sparse || wr_in_ready);

  // SPARSIFICATION
  reg [31:0] tile_var;
  reg [31:0] tile_mean;
  reg [31:0] tile_std;
  reg tile_start;
  reg probes_ready;
  reg probes_held;
  reg fin_start;
  wire saes_alias_valid;
  wire [16:0] saes_alias_pix;
  wire [3:0] saes_alias_probe;
  wire saes_rep_valid;
  wire [1087:0] saes_rep_rec;
  wire [16:0] saes_rep_pix;
  wire saes_fin_done;
  wire saes_idle;
  wire saes_drained;
  wire alias_phase = (state == ST_ABSORB) || (state == ST_SETTLE);
  wire probe_take = (state == ST_EMIT) && emit_sparse && ((emit_item && gin_take) || emit_drop);

  bw_tile_sparse u_sparse (
      .clk          (clk),
      .rst_n        (rst_n),
      .job_cfg      (job_cfg),
      .abort        (abort),
      .slices       (slices),
      .probe_count  (probe_count),
      .level1       (path == BW_PATH_L1),
      .stat_var     (tile_var),
      .stat_mean    (tile_mean),
      .stat_std     (tile_std),
      .tile_start   (tile_start),
      .op_start     (op_ready && op_valid),
      .w_base       (w_base),
      .w_len        (w_len),
      .probe_take   (probe_take),
      .probe_emitted(probe_take && emit_item),
      .probe_depth  (pixel_depth),
      .probe_rec_we (gout_valid && gout_ready && emit_sparse),
      .probe_rec_pix(gout_pix),
      .probe_rec    (gout_rec),
      .probe_sh     (gout_sh),
      .probe_load   (state == ST_PROBE_FEAT),
      .probes_loaded(probes_loaded),
      .probe_zero   (probe_zero),
      .probes_ready (probes_ready),
      .absorb_pixel ((state == ST_ABSORB) && !starting && pixels_left && pixel_valid),
      .pixel        (pixel),
      .pixel_x      (pixel_x),
      .pixel_y      (pixel_y),
      .pixel_beyond (pixel_beyond),
      .global_x     (global_x),
      .global_y     (global_y),
      .pixel_slot   (pixel_slot),
      .absorb_drop  (absorb_drop),
      .absorb_next  (absorb_next),
      .read_want    (sparse_read_want),
      .read_addr    (sparse_read_addr),
      .read_dest    (sparse_read_dest),
      .read_fire    (read_fire),
      .feat_return  (feat_return),
      .feat_dest    (rsp_dest),
      .feat_data    (spm_rsp_data),
      .alias_valid  (saes_alias_valid),
      .alias_ready  (alias_phase && wr_in_ready),
      .alias_pix    (saes_alias_pix),
      .alias_probe  (saes_alias_probe),
      .fin_start    (fin_start),
      .rep_valid    (saes_rep_valid),
      .rep_ready    ((state == ST_REPS) && wr_in_ready),
      .rep_rec      (saes_rep_rec),
      .rep_pix      (saes_rep_pix),
      .fin_done     (saes_fin_done),
      .drained      (saes_drained),
      .idle         (saes_idle)
  );

  always @(*) begin
    wr_in_valid = 1'b0;
    wr_in_kind  = BW_WR_RECORD;
    wr_in_rec   = gout_rec;
    wr_in_pix   = gout_pix;
    wr_in_aux   = 32'd0;
    case (state)
      ST_EMIT, ST_RESULTS: wr_in_valid = gout_valid && !emit_sparse;
      ST_ABSORB, ST_SETTLE: begin
        wr_in_valid = saes_alias_valid;
        wr_in_kind  = BW_WR_ALIAS;
        wr_in_pix   = saes_alias_pix;
        wr_in_aux   = {28'd0, saes_alias_probe};
      end
      ST_REPS: begin
        wr_in_valid = saes_rep_valid;
        wr_in_rec   = saes_rep_rec;
        wr_in_pix   = saes_rep_pix;
      end
      ST_TILE_END: begin
        wr_in_valid = 1'b1;
        wr_in_kind  = BW_WR_TILE_END;
        wr_in_aux   = {5'd0, tile_area, tile_index};
      end
      ST_FLUSH: begin
        wr_in_valid = 1'b1;
        wr_in_kind  = BW_WR_FLUSH;
      end
      default: ;
    endcase
  end

  // PIXEL ADVANCE
  wire gather_step = (state == ST_GATHER) && !starting && pixels_left && pixel_valid;
  wire gather_last_slice = (slice == slices - 4'd1);
  wire gather_slice_done = read_fire || !gather_dest_ok;
  wire gather_advance = gather_step && (pixel_beyond || !in_band || (gather_slice_done && gather_last_slice));
  wire emit_advance = (emit_item && gin_take) || emit_drop;

  assign queue_next = gather_advance || emit_advance || absorb_next;

  // RESERVED FIELDS
  // A nonzero reserved field, or a DECIDE without a statistics word, is an
  // illegal instruction also when the operation is skipped.
  reg reserved_bad;

  always @(*) begin
    case (op_desc[5:0])
      BW_OPC_PATH_BEGIN: reserved_bad = |op_desc[127:114];
      BW_OPC_PATH_GATHER: reserved_bad = |op_desc[127:112];
      BW_OPC_PATH_DECIDE: reserved_bad = (|op_desc[127:102]) || (op_desc[BW_I_RA_LEN+:13] == 13'd0);
      BW_OPC_PATH_EMIT: reserved_bad = |op_desc[127:108];
      default: reserved_bad = 1'b0;
    endcase
  end

  // SEQUENCER
  assign op_ready = (state == ST_IDLE) && !abort;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= ST_IDLE;
      path          <= BW_PATH_FULL;
      ret_valid     <= 1'b0;
      ret_tag       <= 3'd0;
      ret_fault     <= 5'd0;
      fault         <= 5'd0;
      queue_build   <= 1'b0;
      queue_start   <= 1'b0;
      begin_armed   <= 1'b0;
      depth_pending <= 1'b0;
      pixel         <= 7'd0;
      slice         <= 4'd0;
      coord_word    <= 2'd0;
      depth_loaded  <= 1'b0;
      depth_word    <= 3'd0;
      stats_loaded  <= 1'b0;
      issued        <= 7'd0;
      returned      <= 7'd0;
      gin_valid     <= 1'b0;
      perf_l0       <= 1'b0;
      perf_l1       <= 1'b0;
      perf_full     <= 1'b0;
      emit_sparse   <= 1'b0;
      tile_start    <= 1'b0;
      probes_ready  <= 1'b0;
      probes_held   <= 1'b0;
      fin_start     <= 1'b0;
      tile_var      <= 32'd0;
      tile_mean     <= 32'd0;
      tile_std      <= 32'd0;
    end else begin
      tile_start   <= 1'b0;
      probes_ready <= 1'b0;
      fin_start    <= 1'b0;
      ret_valid    <= 1'b0;
      queue_build  <= 1'b0;
      queue_start  <= 1'b0;
      perf_l0      <= 1'b0;
      perf_l1      <= 1'b0;
      perf_full    <= 1'b0;
      if (gin_valid && gin_ready) gin_valid <= 1'b0;
      if (depth_return) begin
        depth_loaded  <= 1'b1;
        depth_pending <= 1'b0;
      end
      if (stats_return) stats_loaded <= 1'b1;
      if (gout_valid && gout_ready) begin
        returned <= returned + 7'd1;
        if (gout_fault) fault[BW_FAULT_QUAT] <= 1'b1;
      end
      if (job_start) path <= BW_PATH_FULL;

      if (abort) begin
        state         <= ST_IDLE;
        gin_valid     <= 1'b0;
        begin_armed   <= 1'b0;
        depth_pending <= 1'b0;
      end else begin
        case (state)
          ST_IDLE: begin
            if (op_valid) begin
              instr        <= op_desc[127:0];
              tag          <= op_tag;
              fault        <= 5'd0;
              pixel        <= 7'd0;
              slice        <= 4'd0;
              issued       <= 7'd0;
              returned     <= 7'd0;
              coord_word   <= 2'd0;
              coords       <= 1024'd0;
              depth_loaded <= 1'b0;
              stats_loaded <= 1'b0;
              emit_sparse  <= 1'b0;
              if (reserved_bad) begin
                fault[BW_FAULT_ILLEGAL] <= 1'b1;
                state <= ST_RETIRE;
              end else if (op_skip) begin
                state <= ST_RETIRE;
              end else begin
                case (op_desc[5:0])
                  BW_OPC_PATH_BEGIN:  state <= ST_BEGIN;
                  BW_OPC_PATH_GATHER: begin
                    state <= ST_GATHER;
                    queue_start <= 1'b1;
                  end
                  BW_OPC_PATH_DECIDE: state <= ST_DECIDE;
                  BW_OPC_PATH_EMIT: begin
                    state <= ST_EMIT;
                    queue_start <= 1'b1;
                    if (SPARSE_ON && path != BW_PATH_FULL) begin
                      emit_sparse <= 1'b1;
                      if (op_desc[BW_I_OPS+:5] == 5'd0) begin
                        if (op_desc[BW_I_NPIX+:7] < {3'd0, probe_count}) begin
                          fault[BW_FAULT_ILLEGAL] <= 1'b1;
                          state <= ST_RETIRE;
                        end else begin
                          probes_held <= 1'b0;
                          state <= ST_SPARSE_WAIT;
                        end
                      end else if (!probes_held) begin
                        fault[BW_FAULT_ILLEGAL] <= 1'b1;
                        state <= ST_RETIRE;
                      end else begin
                        state <= ST_ABSORB;
                      end
                    end
                  end
                  default: begin
                    fault[BW_FAULT_ILLEGAL] <= 1'b1;
                    state <= ST_RETIRE;
                  end
                endcase
              end
            end
          end

          ST_BEGIN: begin
            if (!begin_armed) begin
              if (!begin_legal) begin
                fault[BW_FAULT_ILLEGAL] <= 1'b1;
                state <= ST_RETIRE;
              end else begin
                queue_build <= 1'b1;
                begin_armed <= 1'b1;
                path        <= BW_PATH_FULL;
                probes_held <= 1'b0;
              end
            end else begin
              if (build_done && !queue_build && geometry_settled) begin
                begin_armed <= 1'b0;
                state       <= ST_RETIRE;
              end
            end
          end

          ST_GATHER: begin
            if (op_batch_high) fault[BW_FAULT_ILLEGAL] <= 1'b1;
            if (gather_step) begin
              if (pixel_beyond) fault[BW_FAULT_RANGE] <= 1'b1;
              else coords[16*pixel[5:0]+:16] <= {global_y[7:0], global_x[7:0]};
              if (!pixel_beyond && in_band && !gather_dest_ok) fault[BW_FAULT_RANGE] <= 1'b1;
              if (!pixel_beyond && in_band && gather_slice_done)
                slice <= gather_last_slice ? 4'd0 : slice + 4'd1;
              if (gather_advance) pixel <= pixel + 7'd1;
            end
            if (!starting && !pixels_left) state <= ST_DRAIN;
          end

          ST_DRAIN: begin
            if (inflight == 3'd0 && !port_queue_busy) state <= ST_COORD;
          end

          ST_COORD: begin
            if (w_len <= {11'd0, coord_word}) fault[BW_FAULT_RANGE] <= 1'b1;
            if (write_fire || w_len <= {11'd0, coord_word}) begin
              coord_word <= coord_word + 2'd1;
              if (coord_word == 2'd1) state <= ST_RETIRE;
            end
          end

          ST_DECIDE: begin
            if (read_fire) state <= ST_DECIDE_WAIT;
          end

          ST_DECIDE_WAIT: begin
            if (inflight == 3'd0 && !stats_return) begin
              path        <= decided;
              tile_var    <= stat_var;
              tile_mean   <= stats_loaded ? stats_mean : 32'd0;
              tile_std    <= stat_std;
              probes_held <= 1'b0;
              perf_l0     <= (decided == BW_PATH_L0);
              perf_l1     <= (decided == BW_PATH_L1);
              perf_full   <= (decided == BW_PATH_FULL);
              state       <= ST_RETIRE;
            end
          end

          ST_EMIT: begin
            if (op_batch_high) fault[BW_FAULT_ILLEGAL] <= 1'b1;
            if (read_fire) begin
              depth_loaded  <= 1'b0;
              depth_pending <= 1'b1;
              depth_word    <= want_word;
            end
            if (emit_drop) begin
              fault[BW_FAULT_RANGE] <= 1'b1;
              pixel <= pixel + 7'd1;
            end
            if (emit_item && gin_take) begin
              gin_valid <= 1'b1;
              gin_item  <= {pixel_slot, row_addr, pixel_depth, global_y, global_x};
              issued    <= issued + 7'd1;
              pixel     <= pixel + 7'd1;
            end
            if (!starting && !pixels_left) state <= ST_RESULTS;
          end

          ST_RESULTS: begin
            if (!gin_valid && returned == issued) begin
              if (emit_sparse) state <= ST_PROBE_FEAT;
              else state <= op_last ? ST_TILE_END : ST_FLUSH;
            end
          end

          ST_PROBE_FEAT: begin
            if (probe_zero) fault[BW_FAULT_RANGE] <= 1'b1;
            if (probes_loaded && inflight == 3'd0) begin
              probes_ready <= 1'b1;
              probes_held  <= 1'b1;
              state        <= ST_ABSORB;
            end
          end

          ST_ABSORB: begin
            if (op_batch_high) fault[BW_FAULT_ILLEGAL] <= 1'b1;
            if (absorb_drop) fault[BW_FAULT_RANGE] <= 1'b1;
            if (absorb_next) pixel <= pixel + 7'd1;
            if (!starting && !pixels_left) state <= ST_SETTLE;
          end

          ST_SPARSE_WAIT: begin
            if (saes_idle) begin
              tile_start  <= 1'b1;
              queue_start <= 1'b1;
              state       <= ST_EMIT;
            end
          end

          // The batch ends once its aliases are out. Its last pixels may still
          // be accumulating, and the next batch's pixels follow them.
          ST_SETTLE: begin
            if (saes_drained && !saes_alias_valid) begin
              if (op_last) begin
                fin_start <= 1'b1;
                state     <= ST_REPS;
              end else begin
                state <= ST_FLUSH;
              end
            end
          end

          ST_REPS: begin
            if (saes_fin_done) state <= ST_TILE_END;
          end

          ST_TILE_END: begin
            if (wr_in_ready) state <= ST_FLUSH;
          end

          ST_FLUSH: begin
            if (wr_in_ready) state <= ST_FLUSH_WAIT;
          end

          ST_FLUSH_WAIT: begin
            if (wr_flush_done) begin
              if (wr_flush_resp == BW_RESP_SLVERR) fault[BW_FAULT_SLVERR] <= 1'b1;
              if (wr_flush_resp == BW_RESP_DECERR) fault[BW_FAULT_DECERR] <= 1'b1;
              state <= ST_RETIRE;
            end
          end

          ST_RETIRE: begin
            ret_valid <= 1'b1;
            ret_tag   <= tag;
            ret_fault <= fault;
            state     <= ST_IDLE;
          end

          default: state <= ST_IDLE;
        endcase
      end
    end
  end

  assign idle = (state == ST_IDLE) && port_quiet && !gin_valid && !queue_build && saes_idle;

endmodule
