// Gaussian record writer with the per-tile and per-pixel index tables.
module bw_wr (
    clk,
    rst_n,
    job_cfg,
    job_start,
    abort,
    idle,
    wr_in_valid,
    wr_in_ready,
    wr_in_kind,
    wr_in_rec,
    wr_in_pix,
    wr_in_aux,
    wr_flush_done,
    wr_flush_resp,
    wr_aw_valid,
    wr_aw_ready,
    wr_aw_addr,
    wr_aw_len,
    wr_w_valid,
    wr_w_ready,
    wr_w_data,
    wr_w_strb,
    wr_w_last,
    wr_b_valid,
    wr_b_resp,
    perf_record
);

  // The shared include files define more names than this unit uses.
  `include "bw_defs.vh"
  `include "bw_job.vh"

  input clk;
  input rst_n;
  /* verilator lint_off UNUSEDSIGNAL */
  input [BW_JOB_W-1:0] job_cfg;  // the writer reads its bases and the SH degree only
  /* verilator lint_on UNUSEDSIGNAL */
  input job_start;
  /* verilator lint_off SYMRSVDWORD */
  input abort;  // name fixed by the unit port list
  /* verilator lint_on SYMRSVDWORD */
  output idle;
  input wr_in_valid;
  output wr_in_ready;
  input [1:0] wr_in_kind;
  input [BW_GREC_W-1:0] wr_in_rec;
  input [BW_PIX_W-1:0] wr_in_pix;
  input [31:0] wr_in_aux;
  output wr_flush_done;
  output [1:0] wr_flush_resp;
  output wr_aw_valid;
  input wr_aw_ready;
  output [39:0] wr_aw_addr;
  output [3:0] wr_aw_len;
  output wr_w_valid;
  input wr_w_ready;
  output [255:0] wr_w_data;
  output [31:0] wr_w_strb;
  output wr_w_last;
  input wr_b_valid;
  input [1:0] wr_b_resp;
  output perf_record;

  localparam SH_COEFS = 48;

  // JOB PARAMETERS
  wire [34:0] rec_base_beat = job_cfg[BW_JOB_REC_BASE+5+:35];
  wire [34:0] tile_base_beat = job_cfg[BW_JOB_TILE_TAB_BASE+5+:35];
  wire [34:0] pix_base_beat = job_cfg[BW_JOB_PIX_TAB_BASE+5+:35];
  wire [ 1:0] sh_degree = job_cfg[BW_JOB_SH_DEG+:BW_JOB_SH_DEG_W];

  // The degree is static for a job and the first item comes long after the
  // start, so its decode is registered off the job bus.
  reg  [ 2:0] record_beats;
  reg  [ 5:0] sh_keep;
  always @(posedge clk) begin
    record_beats <= (sh_degree == 2'd3) ? 3'd6 : (sh_degree == 2'd2) ? 3'd4 : 3'd2;
    sh_keep <= (sh_degree == 2'd3) ? 6'd48 : (sh_degree == 2'd2) ? 6'd27 :
        (sh_degree == 2'd1) ? 6'd12 : 6'd3;
  end

  // RECORD IMAGE
  reg [2047:0] record_image;  // padded so every step index is in range
  integer j;
  always @(*) begin
    record_image = {{(2048 - BW_GREC_W) {1'b0}}, wr_in_rec};
    for (j = 0; j < SH_COEFS; j = j + 1) begin
      if (j >= sh_keep) record_image[BW_GREC_SH+16*j+:16] = 16'd0;
    end
  end

  // COUNTERS
  reg [31:0] record_count;
  reg [31:0] tile_first;
  reg [34:0] record_beat;
  reg [2:0] step;
  reg flushing;
  reg [7:0] writes_out;
  reg [1:0] resp_acc;

  // CHUNK FOR THIS STEP
  wire is_record = (wr_in_kind == BW_WR_RECORD);
  wire is_tile = (wr_in_kind == BW_WR_TILE_END);
  wire is_flush = (wr_in_kind == BW_WR_FLUSH);
  wire record_data_step = is_record && (step < record_beats);
  wire last_step = !is_record || (step == record_beats);

  // A pixel entry of an absorbed pixel is tile_first plus the offset in wr_in_aux. The add is
  // made after the chunk register, because from the input port it missed the clock.
  wire pix_offset = !record_data_step && !is_tile && !is_record;
  wire [31:0] pix_base = is_record ? record_count : tile_first;
  wire [31:0] tile_count = record_count - tile_first;
  wire [34:0] pix_beat = pix_base_beat + {21'd0, wr_in_pix[16:3]};
  wire [34:0] tile_beat = tile_base_beat + {21'd0, wr_in_aux[15:2]};

  reg [34:0] next_beat;
  reg [7:0] next_lanes;
  reg [255:0] next_data;
  always @(*) begin
    if (record_data_step) begin
      next_beat  = record_beat + {32'd0, step};
      next_lanes = 8'hff;
      next_data  = record_image[256*step+:256];
    end else if (is_tile) begin
      next_beat  = tile_beat;
      next_lanes = 8'b0000_0011 << {wr_in_aux[1:0], 1'b0};
      next_data  = {4{tile_count, tile_first}};
    end else begin
      next_beat  = pix_beat;
      next_lanes = 8'b0000_0001 << wr_in_pix[2:0];
      next_data  = {8{pix_base}};
    end
  end

  // CHUNK REGISTER
  reg chunk_valid;
  reg [34:0] chunk_beat;
  reg [7:0] chunk_lanes;
  reg [255:0] chunk_data;
  reg chunk_offset_add;
  reg [31:0] chunk_offset;
  wire chunk_ready;
  wire chunk_free = !chunk_valid || chunk_ready;
  wire comb_empty;

  reg alive;  // low in reset so no item is taken
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) alive <= 1'b0;
    else alive <= 1'b1;
  end

  wire send = alive && wr_in_valid && !is_flush && chunk_free && !abort;
  wire flush_done = wr_in_valid && is_flush && flushing && !chunk_valid && comb_empty &&
      (writes_out == 8'd0) && !abort;
  wire item_done = send && last_step;

  assign wr_in_ready = alive && (abort || item_done || flush_done);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chunk_valid <= 1'b0;
    end else if (abort) begin
      chunk_valid <= 1'b0;
    end else if (send) begin
      chunk_valid <= 1'b1;
    end else if (chunk_ready) begin
      chunk_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (send) begin
      chunk_beat <= next_beat;
      chunk_lanes <= next_lanes;
      chunk_data <= next_data;
      chunk_offset_add <= pix_offset;
      chunk_offset <= wr_in_aux;
    end
  end

  // PIXEL OFFSET
  wire [ 31:0] chunk_pix_value = chunk_data[31:0] + chunk_offset;
  wire [255:0] chunk_write_data = chunk_offset_add ? {8{chunk_pix_value}} : chunk_data;

  // ITEM SEQUENCE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step <= 3'd0;
      flushing <= 1'b0;
      record_count <= 32'd0;
      tile_first <= 32'd0;
      record_beat <= 35'd0;
    end else if (job_start) begin
      step <= 3'd0;
      flushing <= 1'b0;
      record_count <= 32'd0;
      tile_first <= 32'd0;
      record_beat <= rec_base_beat;
    end else if (abort) begin
      step <= 3'd0;
      flushing <= 1'b0;
    end else begin
      if (send) step <= last_step ? 3'd0 : step + 1'b1;
      if (item_done && is_record) begin
        record_count <= record_count + 1'b1;
        record_beat  <= record_beat + {32'd0, record_beats};
      end
      if (item_done && is_tile) tile_first <= record_count;
      if (flush_done) flushing <= 1'b0;
      else if (wr_in_valid && is_flush && !chunk_valid) flushing <= 1'b1;
    end
  end

  // COMBINING AND BURSTS
  wire aw_valid;
  wire perf_full_line;

  bw_wr_comb u_comb (
      .clk(clk),
      .rst_n(rst_n),
      .abort(abort),
      .chunk_valid(chunk_valid),
      .chunk_ready(chunk_ready),
      .chunk_beat(chunk_beat),
      .chunk_lanes(chunk_lanes),
      .chunk_data(chunk_write_data),
      .flush(flushing),
      .empty(comb_empty),
      .aw_valid(aw_valid),
      .aw_ready(wr_aw_ready),
      .aw_addr(wr_aw_addr),
      .aw_len(wr_aw_len),
      .w_valid(wr_w_valid),
      .w_ready(wr_w_ready),
      .w_data(wr_w_data),
      .w_strb(wr_w_strb),
      .w_last(wr_w_last),
      .perf_full_line(perf_full_line)
  );

  assign wr_aw_valid = aw_valid;

  // RESPONSES
  reg flush_done_q;
  reg [1:0] flush_resp_q;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      writes_out <= 8'd0;
      resp_acc <= 2'b00;
      flush_done_q <= 1'b0;
      flush_resp_q <= 2'b00;
    end else begin
      writes_out   <= writes_out + (aw_valid && wr_aw_ready) - wr_b_valid;
      flush_done_q <= flush_done;
      if (flush_done) begin
        flush_resp_q <= resp_acc;
        resp_acc <= wr_b_valid ? wr_b_resp : 2'b00;
      end else if (job_start) begin
        resp_acc <= 2'b00;
      end else if (wr_b_valid) begin
        resp_acc <= resp_acc | wr_b_resp;
      end
    end
  end

  assign wr_flush_done = flush_done_q;
  assign wr_flush_resp = flush_resp_q;
  assign perf_record = item_done && is_record;
  assign idle = !chunk_valid && comb_empty && (writes_out == 8'd0);

  wire unused = perf_full_line | (|wr_in_aux[31:30]) | (|wr_in_aux[26:16]);

endmodule
