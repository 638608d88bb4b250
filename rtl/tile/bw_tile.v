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
    output wire          ret_valid,
    output wire [   2:0] ret_tag,
    output wire [   4:0] ret_fault,
    output wire          spm_req_valid,
    input  wire          spm_req_ready,
    output wire          spm_req_write,
    output wire [  12:0] spm_req_addr,
    output wire [ 511:0] spm_req_wdata,
    output wire [  63:0] spm_req_wstrb,
    input  wire          spm_rsp_valid,
    input  wire [ 511:0] spm_rsp_data,
    output wire [   1:0] path,
    output wire          gin_valid,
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
    output wire          perf_l0,
    output wire          perf_l1,
    output wire          perf_full
);

  // Only some of the shared definitions are used here.
  `include "bw_defs.vh"
  `include "bw_job.vh"
  `include "bw_tile.vh"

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
  /* verilator lint_off UNUSEDSIGNAL */
  wire [127:0] instr;  // the sequencer decodes the rest
  /* verilator lint_on UNUSEDSIGNAL */
  wire [4:0] state;
  wire [12:0] ra_base = instr[BW_I_RA_BASE+:13];
  wire [12:0] ra_len = instr[BW_I_RA_LEN+:13];
  wire [12:0] rb_base = instr[BW_I_RB_BASE+:13];
  wire [12:0] rb_len = instr[BW_I_RB_LEN+:13];
  wire [12:0] w_base = instr[BW_I_W_BASE+:13];
  wire [12:0] w_len = instr[BW_I_W_LEN+:13];
  wire [5:0] op_tx = instr[BW_I_OPS+:6];
  wire [5:0] op_ty = instr[BW_I_OPS+6+:6];
  wire [3:0] op_batch = instr[BW_I_OPS+:4];
  wire [4:0] op_row0 = instr[BW_I_OPS+5+:5];

  // TILE GEOMETRY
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
  wire queue_build;
  wire queue_start;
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

  // PIXEL ADDRESSES
  wire [6:0] pixel;  // index within the batch
  wire [3:0] slice;
  wire [1:0] coord_word;
  wire [2:0] want_word;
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
  wire depth_ok = ({10'd0, want_word} < ra_len);
  wire [12:0] row_addr = rb_base + {5'd0, pixel, 1'b0};
  wire row_ok = ({5'd0, pixel, 1'b0} + 13'd1) < rb_len;
  wire [16:0] pixel_slot = slot_base + {11'd0, pixel_y} * {11'd0, tile_w} + {12'd0, pixel_x};

  // QUEUE ROW COORDINATES
  reg [1023:0] coords;
  wire gather_capture;

  always @(posedge clk) begin
    if (op_valid && op_ready) coords <= 1024'd0;
    else if (gather_capture) coords[16*pixel[5:0]+:16] <= {global_y[7:0], global_x[7:0]};
  end

  // SCRATCHPAD LANE
  wire read_want;
  wire [1:0] read_kind;
  reg [12:0] read_addr;
  reg [12:0] read_dest;
  wire read_fire;
  wire write_fire;
  wire rsp_valid;
  wire [1:0] rsp_kind;
  wire [12:0] rsp_dest;
  wire [2:0] inflight;
  wire port_queue_busy;
  wire port_write_busy;
  wire port_quiet;
  wire sparse_read_want;
  wire [12:0] sparse_read_addr;
  wire [12:0] sparse_read_dest;

  always @(*) begin
    read_addr = ra_base + band_word[12:0];
    read_dest = w_base + gather_dest[12:0];
    case (read_kind)
      BW_TILE_READ_STATS: read_addr = ra_base;
      BW_TILE_READ_DEPTH: read_addr = ra_base + {10'd0, want_word};
      BW_TILE_READ_FEAT: begin
        read_addr = sparse_read_addr;
        read_dest = sparse_read_dest;
      end
      default: ;
    endcase
  end

  assign spm_req_wstrb = {64{1'b1}};

  bw_tile_port u_port (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (abort),
      .read_want    (read_want),
      .read_kind    (read_kind),
      .read_addr    (read_addr),
      .read_dest    (read_dest),
      .write_want   (state == BW_TILE_ST_COORD && w_len > {11'd0, coord_word}),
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
      .write_busy   (port_write_busy),
      .quiet        (port_quiet)
  );

  // DEPTHS AND STATISTICS
  reg [511:0] depths;
  reg [31:0] stats_var;
  reg [31:0] stats_std;
  reg [31:0] stats_mean;
  wire stats_loaded;
  wire depth_return = rsp_valid && (rsp_kind == BW_TILE_READ_DEPTH);
  wire stats_return = rsp_valid && (rsp_kind == BW_TILE_READ_STATS);
  wire feat_return = rsp_valid && (rsp_kind == BW_TILE_READ_FEAT);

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
  wire [31:0] stat_mean = stats_loaded ? stats_mean : 32'd0;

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

  // GAUSSIAN UNIT ITEMS
  wire [31:0] pixel_depth = depths[32*pixel[3:0]+:32];
  wire emit_take;

  always @(posedge clk) begin
    if (emit_take && !abort) gin_item <= {pixel_slot, row_addr, pixel_depth, global_y, global_x};
  end

  // SEQUENCER
  wire emit_sparse;
  wire probe_take;
  wire absorb_pixel;
  wire [31:0] tile_var;
  wire [31:0] tile_mean;
  wire [31:0] tile_std;
  wire tile_start;
  wire probes_ready;
  wire fin_start;
  wire probes_loaded;
  wire probe_zero;
  wire absorb_drop;
  wire absorb_next;
  wire saes_alias_valid;
  wire [16:0] saes_alias_pix;
  wire [3:0] saes_alias_probe;
  wire saes_rep_valid;
  wire [1087:0] saes_rep_rec;
  wire [16:0] saes_rep_pix;
  wire saes_fin_done;
  wire saes_idle;
  wire saes_drained;

  bw_tile_sequencer u_sequencer (
      .clk             (clk),
      .rst_n           (rst_n),
      .abort           (abort),
      .job_start       (job_start),
      .op_valid        (op_valid),
      .op_ready        (op_ready),
      .op_desc         (op_desc[127:0]),
      .op_tag          (op_tag),
      .op_skip         (op_skip),
      .instr           (instr),
      .state           (state),
      .ret_valid       (ret_valid),
      .ret_tag         (ret_tag),
      .ret_fault       (ret_fault),
      .path            (path),
      .perf_l0         (perf_l0),
      .perf_l1         (perf_l1),
      .perf_full       (perf_full),
      .begin_legal     (begin_legal),
      .geometry_settled(geometry_settled),
      .begin_load      (begin_load),
      .queue_build     (queue_build),
      .build_done      (build_done),
      .queue_start     (queue_start),
      .queue_running   (queue_running),
      .pixel_valid     (pixel_valid),
      .pixel_beyond    (pixel_beyond),
      .probe_count     (probe_count),
      .queue_next      (queue_next),
      .pixel           (pixel),
      .slice           (slice),
      .slices          (slices),
      .in_band         (in_band),
      .gather_dest_ok  (gather_dest_ok),
      .gather_capture  (gather_capture),
      .coord_word      (coord_word),
      .depth_ok        (depth_ok),
      .row_ok          (row_ok),
      .want_word       (want_word),
      .read_want       (read_want),
      .read_kind       (read_kind),
      .read_fire       (read_fire),
      .write_fire      (write_fire),
      .inflight        (inflight),
      .port_queue_busy (port_queue_busy),
      .port_write_busy (port_write_busy),
      .depth_return    (depth_return),
      .stats_return    (stats_return),
      .stats_loaded    (stats_loaded),
      .decided         (decided),
      .stat_var        (stat_var),
      .stat_mean       (stat_mean),
      .stat_std        (stat_std),
      .tile_var        (tile_var),
      .tile_mean       (tile_mean),
      .tile_std        (tile_std),
      .gin_valid       (gin_valid),
      .gin_ready       (gin_ready),
      .emit_take       (emit_take),
      .gout_valid      (gout_valid),
      .gout_ready      (gout_ready),
      .gout_fault      (gout_fault),
      .emit_sparse     (emit_sparse),
      .probe_take      (probe_take),
      .absorb_pixel    (absorb_pixel),
      .sparse_read_want(sparse_read_want),
      .probes_loaded   (probes_loaded),
      .probe_zero      (probe_zero),
      .absorb_drop     (absorb_drop),
      .absorb_next     (absorb_next),
      .tile_start      (tile_start),
      .probes_ready    (probes_ready),
      .fin_start       (fin_start),
      .saes_idle       (saes_idle),
      .saes_drained    (saes_drained),
      .saes_alias_valid(saes_alias_valid),
      .saes_fin_done   (saes_fin_done),
      .wr_in_ready     (wr_in_ready),
      .wr_flush_done   (wr_flush_done),
      .wr_flush_resp   (wr_flush_resp)
  );

  // SPARSIFICATION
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
      .probe_emitted(probe_take && emit_take),
      .probe_depth  (pixel_depth),
      .probe_rec_we (gout_valid && gout_ready && emit_sparse),
      .probe_rec_pix(gout_pix),
      .probe_rec    (gout_rec),
      .probe_sh     (gout_sh),
      .probe_load   (state == BW_TILE_ST_PROBE_FEAT),
      .probes_loaded(probes_loaded),
      .probe_zero   (probe_zero),
      .probes_ready (probes_ready),
      .absorb_pixel (absorb_pixel),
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
      .alias_ready  ((state == BW_TILE_ST_ABSORB || state == BW_TILE_ST_SETTLE) && wr_in_ready),
      .alias_pix    (saes_alias_pix),
      .alias_probe  (saes_alias_probe),
      .fin_start    (fin_start),
      .rep_valid    (saes_rep_valid),
      .rep_ready    ((state == BW_TILE_ST_REPS) && wr_in_ready),
      .rep_rec      (saes_rep_rec),
      .rep_pix      (saes_rep_pix),
      .fin_done     (saes_fin_done),
      .drained      (saes_drained),
      .idle         (saes_idle)
  );

  // WRITER BEATS
  always @(*) begin
    wr_in_valid = 1'b0;
    wr_in_kind  = BW_WR_RECORD;
    wr_in_rec   = gout_rec;
    wr_in_pix   = gout_pix;
    wr_in_aux   = 32'd0;
    case (state)
      BW_TILE_ST_EMIT, BW_TILE_ST_RESULTS: wr_in_valid = gout_valid && !emit_sparse;
      BW_TILE_ST_ABSORB, BW_TILE_ST_SETTLE: begin
        wr_in_valid = saes_alias_valid;
        wr_in_kind  = BW_WR_ALIAS;
        wr_in_pix   = saes_alias_pix;
        wr_in_aux   = {28'd0, saes_alias_probe};
      end
      BW_TILE_ST_REPS: begin
        wr_in_valid = saes_rep_valid;
        wr_in_rec   = saes_rep_rec;
        wr_in_pix   = saes_rep_pix;
      end
      BW_TILE_ST_TILE_END: begin
        wr_in_valid = 1'b1;
        wr_in_kind  = BW_WR_TILE_END;
        wr_in_aux   = {5'd0, tile_area, tile_index};
      end
      BW_TILE_ST_FLUSH: begin
        wr_in_valid = 1'b1;
        wr_in_kind  = BW_WR_FLUSH;
      end
      default: ;
    endcase
  end

  assign idle = (state == BW_TILE_ST_IDLE) && port_quiet && !gin_valid && !queue_build && saes_idle;

endmodule
