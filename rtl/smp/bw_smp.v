// Bilinear sampler: homography, tap cache, interpolation and matching cost.
module bw_smp (
    clk,
    rst_n,
    job_cfg,
    job_start,
    abort,
    idle,
    op_valid,
    op_ready,
    op_desc,
    op_tag,
    op_skip,
    op_seq,
    ret_valid,
    ret_tag,
    ret_fault,
    spm_req_valid,
    spm_req_ready,
    spm_req_write,
    spm_req_addr,
    spm_req_wdata,
    spm_req_wstrb,
    spm_rsp_valid,
    spm_rsp_data,
    fill_req_valid,
    fill_req_ready,
    fill_req_addr,
    fill_req_spm,
    fill_done_valid,
    fill_done_resp,
    dc_slice_valid,
    dc_slice_ready,
    dc_slice_data,
    dc_slice_last,
    dc_slice_seq,
    dc_slice_null,
    dc_win_valid,
    dc_win_ready,
    dc_win_hit,
    dc_win_start,
    wnote_valid,
    wnote_spm_base,
    wnote_spm_len,
    wnote_dram_base,
    wnote_dram_bytes,
    perf_slice
);
  `include "bw_defs.vh"
  `include "bw_job.vh"
  `include "bw_fp.vh"

  input clk;
  input rst_n;
  // verilator lint_off UNUSEDSIGNAL
  // The sampler reads only its own fields of the job bus.
  input [BW_JOB_W-1:0] job_cfg;
  // verilator lint_on UNUSEDSIGNAL
  input job_start;
  // verilator lint_off SYMRSVDWORD
  input abort;
  // verilator lint_on SYMRSVDWORD
  output idle;
  input op_valid;
  output op_ready;
  input [255:0] op_desc;
  input [2:0] op_tag;
  input op_skip;
  input [16:0] op_seq;
  output ret_valid;
  output [2:0] ret_tag;
  output [4:0] ret_fault;
  output [3:0] spm_req_valid;
  input [3:0] spm_req_ready;
  output [3:0] spm_req_write;
  output [51:0] spm_req_addr;
  output [2047:0] spm_req_wdata;
  output [255:0] spm_req_wstrb;
  input [3:0] spm_rsp_valid;
  input [2047:0] spm_rsp_data;
  output fill_req_valid;
  input fill_req_ready;
  output [39:0] fill_req_addr;
  output [12:0] fill_req_spm;
  input fill_done_valid;
  input [1:0] fill_done_resp;
  output dc_slice_valid;
  input dc_slice_ready;
  output [511:0] dc_slice_data;
  output dc_slice_last;
  output [16:0] dc_slice_seq;
  output dc_slice_null;
  input dc_win_valid;
  output dc_win_ready;
  input dc_win_hit;
  input [7:0] dc_win_start;
  input wnote_valid;
  input [12:0] wnote_spm_base;
  input [12:0] wnote_spm_len;
  input [39:0] wnote_dram_base;
  input [31:0] wnote_dram_bytes;
  output perf_slice;

  localparam TAG_W = 23;
  localparam ENTRY_W = 137;
  localparam INFO_W = 97;
  localparam HOMO_DEPTH = 64;  // credits for the homography latency, about 40 cycles
  localparam HOMO_W = TAG_W + 17 + 17 + 1 + 64;
  localparam TAP_DEPTH = 1024;

  // JOB FIELDS
  // The fields are registered once, so that no path starts at the job bus. The bus is stable for
  // the whole job and the first operation reaches the sampler many cycles after START.
  reg [1:0] views;  // sampled views, VIEWS is 2 to 4
  reg [8:0] map_w;
  reg [8:0] map_h;
  reg [3:0] slices;
  reg [8:0] hyps;
  reg [1:0] log2r;
  reg [31:0] invd_base;
  reg [31:0] invd_step;
  reg [1151:0] homo_m;
  reg [383:0] homo_b;

  always @(posedge clk) begin
    views <= job_cfg[BW_JOB_VIEWS+:2] - 2'd1;
    map_w <= job_cfg[BW_JOB_MAP_W+:BW_JOB_MAP_W_W];
    map_h <= job_cfg[BW_JOB_MAP_H+:BW_JOB_MAP_H_W];
    slices <= job_cfg[BW_JOB_CHANNELS+5+:4];
    hyps <= job_cfg[BW_JOB_HYPS+:BW_JOB_HYPS_W];
    log2r <= job_cfg[BW_JOB_LOG2R+:BW_JOB_LOG2R_W];
    invd_base <= job_cfg[BW_JOB_INVD_BASE+:BW_JOB_INVD_BASE_W];
    invd_step <= job_cfg[BW_JOB_INVD_STEP+:BW_JOB_INVD_STEP_W];
    homo_m <= job_cfg[BW_JOB_HOMO_M+:BW_JOB_HOMO_M_W];
    homo_b <= job_cfg[BW_JOB_HOMO_B+:BW_JOB_HOMO_B_W];
  end

  // CONTROL
  wire cost_mode;
  wire descend;
  wire [6:0] npix;
  wire [7:0] k_first;
  wire [7:0] k_count_m1;
  wire [12:0] rb_base;
  wire [12:0] rb_len;
  wire [39:0] map_base;
  wire [31:0] map_bytes;
  wire [23:0] view_stride;
  wire [1151:0] pixel_xy;
  wire [63:0] pixel_hit;
  wire [511:0] pixel_start;
  wire gen_start;
  wire gen_busy;
  wire pipe_busy;
  wire invalidate;
  wire ctl_idle;
  wire ctl_rd_valid;
  wire ctl_rd_ready;
  wire [12:0] ctl_rd_addr;
  wire ctl_rsp_valid;
  wire [511:0] ctl_rsp_data;
  wire ref_wr_en;
  wire [9:0] ref_wr_addr;
  wire ref_rd_bank;
  wire [511:0] ref_wr_data;
  wire fault_range_tag;
  wire fault_range_tag_bank;
  wire fault_range_exec;
  wire fault_range_exec_bank;
  wire [1:0] fault_resp;
  wire fault_resp_bank;
  wire [13:0] bank_npix;
  wire [15:0] bank_k_first;
  wire [15:0] bank_k_count_m1;
  wire [25:0] bank_w_base;
  wire [25:0] bank_w_len;
  wire [127:0] bank_pixel_hit;
  wire [1023:0] bank_pixel_start;
  wire [1:0] bank_busy;

  bw_smp_ctl u_ctl (
      .clk                  (clk),
      .rst_n                (rst_n),
      .job_start            (job_start),
      .abort                (abort),
      .hyps                 (hyps),
      .slices               (slices),
      .op_valid             (op_valid),
      .op_ready             (op_ready),
      .op_desc              (op_desc),
      .op_tag               (op_tag),
      .op_skip              (op_skip),
      .op_seq               (op_seq),
      .ret_valid            (ret_valid),
      .ret_tag              (ret_tag),
      .ret_fault            (ret_fault),
      .cost_mode            (cost_mode),
      .descend              (descend),
      .npix                 (npix),
      .k_first              (k_first),
      .k_count_m1           (k_count_m1),
      .rb_base              (rb_base),
      .rb_len               (rb_len),
      .map_base             (map_base),
      .map_bytes            (map_bytes),
      .view_stride          (view_stride),
      .pixel_xy             (pixel_xy),
      .pixel_hit            (pixel_hit),
      .pixel_start          (pixel_start),
      .bank_npix            (bank_npix),
      .bank_k_first         (bank_k_first),
      .bank_k_count_m1      (bank_k_count_m1),
      .bank_w_base          (bank_w_base),
      .bank_w_len           (bank_w_len),
      .bank_pixel_hit       (bank_pixel_hit),
      .bank_pixel_start     (bank_pixel_start),
      .gen_start            (gen_start),
      .gen_busy             (gen_busy),
      .pipe_busy            (pipe_busy),
      .bank_busy            (bank_busy),
      .invalidate           (invalidate),
      .idle                 (ctl_idle),
      .rd_valid             (ctl_rd_valid),
      .rd_ready             (ctl_rd_ready),
      .rd_addr              (ctl_rd_addr),
      .rsp_valid            (ctl_rsp_valid),
      .rsp_data             (ctl_rsp_data),
      .ref_wr_en            (ref_wr_en),
      .ref_wr_addr          (ref_wr_addr),
      .ref_wr_data          (ref_wr_data),
      .ref_rd_bank          (ref_rd_bank),
      .dc_slice_valid       (dc_slice_valid),
      .dc_slice_ready       (dc_slice_ready),
      .dc_slice_data        (dc_slice_data),
      .dc_slice_last        (dc_slice_last),
      .dc_slice_seq         (dc_slice_seq),
      .dc_slice_null        (dc_slice_null),
      .dc_win_valid         (dc_win_valid),
      .dc_win_ready         (dc_win_ready),
      .dc_win_hit           (dc_win_hit),
      .dc_win_start         (dc_win_start),
      .wnote_valid          (wnote_valid),
      .wnote_spm_base       (wnote_spm_base),
      .wnote_spm_len        (wnote_spm_len),
      .wnote_dram_base      (wnote_dram_base),
      .wnote_dram_bytes     (wnote_dram_bytes),
      .fault_range_tag      (fault_range_tag),
      .fault_range_tag_bank (fault_range_tag_bank),
      .fault_range_exec     (fault_range_exec),
      .fault_range_exec_bank(fault_range_exec_bank),
      .fault_resp           (fault_resp),
      .fault_resp_bank      (fault_resp_bank)
  );

  // TAP GENERATOR
  wire gen_valid;
  wire [15:0] gen_x;
  wire [15:0] gen_y;
  wire [7:0] gen_k;
  wire [1:0] gen_view;
  wire [5:0] gen_pixel;
  wire [2:0] gen_slice;
  wire gen_first;
  wire gen_last;
  wire gen_marker;
  reg [5:0] homo_flight;
  wire [$clog2(HOMO_DEPTH+3)-1:0] homo_count;
  wire credit_ok = ({1'b0, homo_flight} + {1'b0, homo_count}) < HOMO_DEPTH;

  bw_smp_gen u_gen (
      .clk        (clk),
      .rst_n      (rst_n),
      .abort      (abort),
      .start      (gen_start),
      .cost_mode  (cost_mode),
      .descend    (descend),
      .npix       (npix),
      .views      (views),
      .slices     (slices),
      .hyps       (hyps),
      .log2r      (log2r),
      .k_first    (k_first),
      .k_last     (k_first + k_count_m1),
      .pixel_hit  (pixel_hit),
      .pixel_start(pixel_start),
      .pixel_xy   (pixel_xy),
      .credit_ok  (credit_ok),
      .out_valid  (gen_valid),
      .out_x      (gen_x),
      .out_y      (gen_y),
      .out_k      (gen_k),
      .out_view   (gen_view),
      .out_pixel  (gen_pixel),
      .out_slice  (gen_slice),
      .out_first  (gen_first),
      .out_last   (gen_last),
      .out_marker (gen_marker),
      .busy       (gen_busy)
  );

  // HOMOGRAPHY
  wire homo_valid;
  wire [TAG_W-1:0] homo_tag;
  wire [16:0] homo_x0;
  wire [16:0] homo_y0;
  wire homo_zero;
  wire [63:0] homo_weights;

  // The generator's pick and pixel select are registered before the homography.
  reg tap_valid;
  reg [15:0] tap_x;
  reg [15:0] tap_y;
  reg [7:0] tap_k;
  reg [1:0] tap_view;
  reg [TAG_W-1:0] tap_tag;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) tap_valid <= 1'b0;
    else tap_valid <= gen_valid;
  end

  always @(posedge clk) begin
    tap_x <= gen_x;
    tap_y <= gen_y;
    tap_k <= gen_k;
    tap_view <= gen_view;
    tap_tag <= {
      ref_rd_bank, gen_marker, gen_last, gen_first, gen_slice, gen_pixel, gen_view, gen_k
    };
  end

  bw_smp_homo #(
      .TAG_W(TAG_W)
  ) u_homo (
      .clk        (clk),
      .rst_n      (rst_n),
      .homo_m     (homo_m),
      .homo_b     (homo_b),
      .invd_base  (invd_base),
      .invd_step  (invd_step),
      .in_valid   (tap_valid),
      .in_x       (tap_x),
      .in_y       (tap_y),
      .in_k       (tap_k),
      .in_view    (tap_view),
      .in_tag     (tap_tag),
      .out_valid  (homo_valid),
      .out_tag    (homo_tag),
      .out_x0     (homo_x0),
      .out_y0     (homo_y0),
      .out_zero   (homo_zero),
      .out_weights(homo_weights)
  );

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) homo_flight <= 6'd0;
    else homo_flight <= homo_flight + {5'd0, gen_valid} - {5'd0, homo_valid};
  end

  wire tap_in_valid;
  wire tap_in_ready;
  wire [HOMO_W-1:0] tap_in;

  bw_smp_queue #(
      .W    (HOMO_W),
      .DEPTH(HOMO_DEPTH)
  ) u_homo_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (homo_valid),
      .in_ready (),
      .in_data  ({homo_tag, homo_x0, homo_y0, homo_zero, homo_weights}),
      .out_valid(tap_in_valid),
      .out_ready(tap_in_ready),
      .out_data (tap_in),
      .count    (homo_count)
  );

  // TAG STAGE
  wire lanes_busy;
  wire entry_valid;
  wire entry_ready;
  wire [ENTRY_W-1:0] entry;
  wire [3:0] release_valid;
  wire [27:0] release_slot;
  wire [27:0] query_slot;
  wire [3:0] query_pending;
  wire tag_busy;

  bw_smp_tag #(
      .TAG_W  (TAG_W),
      .ENTRY_W(ENTRY_W)
  ) u_tag (
      .clk             (clk),
      .rst_n           (rst_n),
      .abort           (abort),
      .invalidate      (invalidate | abort),
      .clear_pins      (abort & ~lanes_busy),
      .map_w           (map_w),
      .map_h           (map_h),
      .slices          (slices),
      .map_base        (map_base),
      .map_bytes       (map_bytes),
      .view_stride     (view_stride),
      .rb_base         (rb_base),
      .rb_len          (rb_len),
      .in_valid        (tap_in_valid),
      .in_ready        (tap_in_ready),
      .in_tag          (tap_in[HOMO_W-1:HOMO_W-TAG_W]),
      .in_x0           (tap_in[98:82]),
      .in_y0           (tap_in[81:65]),
      .in_zero         (tap_in[64]),
      .in_weights      (tap_in[63:0]),
      .queue_valid     (entry_valid),
      .queue_ready     (entry_ready),
      .queue_entry     (entry),
      .release_valid   (release_valid),
      .release_slot    (release_slot),
      .query_slot      (query_slot),
      .query_pending   (query_pending),
      .fill_req_valid  (fill_req_valid),
      .fill_req_ready  (fill_req_ready),
      .fill_req_addr   (fill_req_addr),
      .fill_req_spm    (fill_req_spm),
      .fill_done_valid (fill_done_valid),
      .fill_done_resp  (fill_done_resp),
      .fault_range     (fault_range_tag),
      .fault_range_bank(fault_range_tag_bank),
      .fault_resp      (fault_resp),
      .fault_resp_bank (fault_resp_bank),
      .busy            (tag_busy)
  );

  // TAP QUEUE
  // Entries are registered once before the queue RAM, which cuts the lookup from its write data.
  wire head_valid;
  wire head_ready;
  wire [ENTRY_W-1:0] head;
  wire stage_ready;
  reg stage_valid;
  reg [ENTRY_W-1:0] stage_entry;
  assign entry_ready = ~stage_valid | stage_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) stage_valid <= 1'b0;
    else if (abort) stage_valid <= 1'b0;
    else if (entry_ready) stage_valid <= entry_valid;
  end

  always @(posedge clk) begin
    if (entry_ready) stage_entry <= entry;
  end

  bw_smp_queue #(
      .W    (ENTRY_W),
      .DEPTH(TAP_DEPTH)
  ) u_tap_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (stage_valid),
      .in_ready (stage_ready),
      .in_data  (stage_entry),
      .out_valid(head_valid),
      .out_ready(head_ready),
      .out_data (head),
      .count    ()
  );

  // LANES
  wire info_push_valid;
  wire info_push_ready;
  wire [INFO_W-1:0] info_push;
  wire wr_valid;
  wire wr_ready;
  wire [12:0] wr_addr;
  wire [511:0] wr_data;
  wire wr_bank;
  wire [1:0] write_busy;
  wire [3:0] ret_valid_lane;
  wire [2047:0] ret_data;
  wire [3:0] ret_pop;

  bw_smp_lanes #(
      .ENTRY_W(ENTRY_W),
      .INFO_W (INFO_W)
  ) u_lanes (
      .clk          (clk),
      .rst_n        (rst_n),
      .abort        (abort),
      .rb_base      (rb_base),
      .tap_valid    (head_valid),
      .tap_ready    (head_ready),
      .tap_entry    (head),
      .query_slot   (query_slot),
      .query_pending(query_pending),
      .release_valid(release_valid),
      .release_slot (release_slot),
      .info_valid   (info_push_valid),
      .info_ready   (info_push_ready),
      .info_data    (info_push),
      .ctl_rd_valid (ctl_rd_valid),
      .ctl_rd_ready (ctl_rd_ready),
      .ctl_rd_addr  (ctl_rd_addr),
      .ctl_rsp_valid(ctl_rsp_valid),
      .ctl_rsp_data (ctl_rsp_data),
      .wr_valid     (wr_valid),
      .wr_ready     (wr_ready),
      .wr_addr      (wr_addr),
      .wr_data      (wr_data),
      .wr_bank      (wr_bank),
      .write_busy   (write_busy),
      .ret_valid    (ret_valid_lane),
      .ret_data     (ret_data),
      .ret_pop      (ret_pop),
      .spm_req_valid(spm_req_valid),
      .spm_req_ready(spm_req_ready),
      .spm_req_write(spm_req_write),
      .spm_req_addr (spm_req_addr),
      .spm_req_wdata(spm_req_wdata),
      .spm_req_wstrb(spm_req_wstrb),
      .spm_rsp_valid(spm_rsp_valid),
      .spm_rsp_data (spm_rsp_data),
      .busy         (lanes_busy)
  );

  wire info_valid;
  wire info_ready;
  wire [INFO_W-1:0] info;

  bw_smp_queue #(
      .W    (INFO_W),
      .DEPTH(16)
  ) u_info_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .flush    (abort),
      .in_valid (info_push_valid),
      .in_ready (info_push_ready),
      .in_data  (info_push),
      .out_valid(info_valid),
      .out_ready(info_ready),
      .out_data (info),
      .count    ()
  );

  // REFERENCE SLICES
  wire ref_rd_en;
  wire [9:0] ref_rd_addr;
  wire [511:0] ref_rd_data;

  bw_ram_1r1w #(
      .DEPTH(1024),
      .WIDTH(512)
  ) u_ref (
      .clk    (clk),
      .wr_en  (ref_wr_en),
      .wr_addr(ref_wr_addr),
      .wr_data(ref_wr_data),
      .rd_en  (ref_rd_en),
      .rd_addr(ref_rd_addr),
      .rd_data(ref_rd_data)
  );

  // INTERPOLATION AND COST
  wire exec_busy;
  wire [1:0] exec_bank_busy;

  bw_smp_exec #(
      .INFO_W(INFO_W)
  ) u_exec (
      .clk        (clk),
      .rst_n      (rst_n),
      .abort      (abort),
      .cost_mode  (cost_mode),
      .npix       (bank_npix),
      .views      (views),
      .slices     (slices),
      .hyps       (hyps),
      .log2r      (log2r),
      .k_first    (bank_k_first),
      .k_count_m1 (bank_k_count_m1),
      .w_base     (bank_w_base),
      .w_len      (bank_w_len),
      .pixel_hit  (bank_pixel_hit),
      .pixel_start(bank_pixel_start),
      .info_valid (info_valid),
      .info_ready (info_ready),
      .info_data  (info),
      .ret_valid  (ret_valid_lane),
      .ret_data   (ret_data),
      .ret_pop    (ret_pop),
      .ref_rd_en  (ref_rd_en),
      .ref_rd_addr(ref_rd_addr),
      .ref_rd_data(ref_rd_data),
      .wr_valid   (wr_valid),
      .wr_ready   (wr_ready),
      .wr_addr    (wr_addr),
      .wr_data    (wr_data),
      .wr_bank    (wr_bank),
      .fault_range(fault_range_exec),
      .fault_bank (fault_range_exec_bank),
      .perf_slice (perf_slice),
      .busy       (exec_busy),
      .bank_busy  (exec_bank_busy)
  );

  // TAPS IN FLIGHT BY BANK
  // Counted from the generator to the combine in the interpolator, so that an operation can retire
  // while the next one's taps fill the pipeline.
  reg [10:0] flight[0:1];
  wire info_take = info_valid & info_ready;
  integer b;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      flight[0] <= 11'd0;
      flight[1] <= 11'd0;
    end else if (abort) begin
      flight[0] <= 11'd0;
      flight[1] <= 11'd0;
    end else begin
      for (b = 0; b < 2; b = b + 1)
      flight[b] <= flight[b] + {10'd0, gen_valid & (ref_rd_bank == b[0])}
          - {10'd0, info_take & (info[INFO_W-5] == b[0])};
    end
  end

  assign bank_busy = {flight[1] != 11'd0, flight[0] != 11'd0} | exec_bank_busy | write_busy;

  // STATUS
  assign pipe_busy = (homo_flight != 6'd0) | tap_in_valid | tag_busy | stage_valid | head_valid | lanes_busy
      | info_valid | exec_busy;
  assign idle = ctl_idle & ~gen_busy & ~pipe_busy;

endmodule
