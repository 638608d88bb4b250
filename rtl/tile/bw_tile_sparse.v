// L0 and L1 emission side of the tile scheduler: feature reads and the soft-assignment engine.
module bw_tile_sparse (
    input  wire          clk,
    input  wire          rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [2585:0] job_cfg,
    /* verilator lint_on UNUSEDSIGNAL */
    /* verilator lint_off SYMRSVDWORD */
    input  wire          abort,          // name fixed by the top level
    /* verilator lint_on SYMRSVDWORD */
    input  wire [   3:0] slices,
    input  wire [   3:0] probe_count,
    input  wire          level1,
    input  wire [  31:0] stat_var,
    input  wire [  31:0] stat_mean,
    input  wire [  31:0] stat_std,
    input  wire          tile_start,
    input  wire          op_start,       // counters restart with every operation
    input  wire [  12:0] w_base,
    input  wire [  12:0] w_len,
    // probe batch
    input  wire          probe_take,
    input  wire          probe_emitted,
    input  wire [  31:0] probe_depth,
    input  wire          probe_rec_we,
    input  wire [  16:0] probe_rec_pix,
    input  wire [1087:0] probe_rec,
    input  wire [1535:0] probe_sh,
    input  wire          probe_load,     // probe features are read
    output wire          probes_loaded,
    output wire          probe_zero,     // a probe slice outside the write range
    input  wire          probes_ready,
    // pixel of the queue
    input  wire          absorb_pixel,   // an absorbed pixel is at the queue head
    input  wire [   6:0] pixel,
    input  wire [   4:0] pixel_x,
    input  wire [   4:0] pixel_y,
    input  wire          pixel_beyond,
    input  wire [   8:0] global_x,
    input  wire [   8:0] global_y,
    input  wire [  16:0] pixel_slot,
    output wire          absorb_drop,
    output wire          absorb_next,
    // scratchpad reads
    output wire          read_want,
    output wire [  12:0] read_addr,
    output wire [  12:0] read_dest,
    input  wire          read_fire,
    input  wire          feat_return,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  12:0] feat_dest,      // bit 12 and the slot bits only
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [ 511:0] feat_data,
    // writer
    output wire          alias_valid,
    input  wire          alias_ready,
    output wire [  16:0] alias_pix,
    output wire [   3:0] alias_probe,
    input  wire          fin_start,
    output wire          rep_valid,
    input  wire          rep_ready,
    output wire [1087:0] rep_rec,
    output wire [  16:0] rep_pix,
    output wire          fin_done,
    output wire          drained,
    output wire          idle
);

  `include "bw_defs.vh"

  // PROBE FEATURES
  reg [3:0] feat_probe;
  reg [2:0] feat_slice;
  wire probe_feat_done = (feat_probe == probe_count);
  wire [15:0] probe_feat_offset = 16'd2 + {12'd0, feat_probe} * {12'd0, slices} + {13'd0, feat_slice};
  wire probe_feat_ok = (probe_feat_offset < {3'd0, w_len});

  assign probe_zero    = probe_load && !probe_feat_done && !probe_feat_ok && !feat_return;
  assign probes_loaded = probe_feat_done && !feat_return;

  // ABSORBED PIXEL FEATURES
  // Each pixel reads its slices, waits for them and is then offered.
  reg [1:0] absorb_phase;
  reg [2:0] absorb_slice;
  reg [3:0] feat_count;
  wire saes_feat_free;
  wire saes_pix_ready;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [15:0] absorb_offset =  // below W_LEN whenever the pixel is taken
  16'd2 + {9'd0, pixel} * {12'd0, slices} + {13'd0, absorb_slice};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [15:0] absorb_end = 16'd2 + ({9'd0, pixel} + 16'd1) * {12'd0, slices};
  wire absorb_ok = (absorb_end <= {3'd0, w_len});
  wire absorb_step = absorb_pixel && !pixel_beyond && absorb_ok;
  wire absorb_offer = absorb_step && (absorb_phase == 2'd2);
  wire absorb_last_slice = ({1'b0, absorb_slice} == slices - 4'd1);

  assign absorb_drop = absorb_pixel && (pixel_beyond || !absorb_ok);
  assign absorb_next = (absorb_offer && saes_pix_ready) || absorb_drop;

  assign read_want = probe_load ? (!probe_feat_done && probe_feat_ok) :
      (absorb_step && (absorb_phase == 2'd0) && saes_feat_free);
  assign read_addr = w_base + (probe_load ? probe_feat_offset[12:0] : absorb_offset[12:0]);
  assign read_dest = probe_load ? {6'b100000, feat_probe, feat_slice} : {10'd0, absorb_slice};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feat_probe   <= 4'd0;
      feat_slice   <= 3'd0;
      absorb_phase <= 2'd0;
      absorb_slice <= 3'd0;
      feat_count   <= 4'd0;
    end else if (op_start || abort) begin
      feat_probe   <= 4'd0;
      feat_slice   <= 3'd0;
      absorb_phase <= 2'd0;
      absorb_slice <= 3'd0;
      feat_count   <= 4'd0;
    end else begin
      if (feat_return && !feat_dest[12]) feat_count <= feat_count + 4'd1;

      if (probe_load && !probe_feat_done && (read_fire || probe_zero)) begin
        if ({1'b0, feat_slice} == slices - 4'd1) begin
          feat_slice <= 3'd0;
          feat_probe <= feat_probe + 4'd1;
        end else begin
          feat_slice <= feat_slice + 3'd1;
        end
      end

      if (absorb_step) begin
        case (absorb_phase)
          2'd0: begin
            if (read_fire) begin
              absorb_slice <= absorb_last_slice ? 3'd0 : absorb_slice + 3'd1;
              if (absorb_last_slice) absorb_phase <= 2'd1;
            end
          end
          2'd1: begin
            if (feat_count == slices) absorb_phase <= 2'd2;
          end
          default: begin
            if (saes_pix_ready) begin
              absorb_phase <= 2'd0;
              feat_count   <= 4'd0;
            end
          end
        endcase
      end
    end
  end

  // SOFT-ASSIGNMENT ENGINE
  generate
    if (BW_HAS_SAES != 0) begin : g_saes
      bw_tile_saes u_saes (
          .clk              (clk),
          .rst_n            (rst_n),
          .job_cfg          (job_cfg),
          .abort            (abort),
          .slices           (slices),
          .probe_count      (probe_count),
          .level1           (level1),
          .stat_var         (stat_var),
          .stat_mean        (stat_mean),
          .stat_std         (stat_std),
          .tile_start       (tile_start),
          .probe_coord_we   (probe_take),
          .probe_coord_index(pixel[3:0]),
          .probe_coord_x    (pixel_x),
          .probe_coord_y    (pixel_y),
          .probe_coord_slot (pixel_slot),
          .probe_depth_we   (probe_emitted),
          .probe_depth      (probe_depth),
          .probe_rec_we     (probe_rec_we),
          .probe_rec_pix    (probe_rec_pix),
          .probe_rec        (probe_rec),
          .probe_sh         (probe_sh),
          .probe_feat_we    ((feat_return && feat_dest[12]) || probe_zero),
          .probe_feat_addr  (probe_zero ? {feat_probe, feat_slice} : feat_dest[6:0]),
          .probe_feat_data  (probe_zero ? 512'd0 : feat_data),
          .probes_ready     (probes_ready),
          .feat_we          (feat_return && !feat_dest[12]),
          .feat_slice       (feat_dest[2:0]),
          .feat_data        (feat_data),
          .feat_free        (saes_feat_free),
          .pix_valid        (absorb_offer),
          .pix_ready        (saes_pix_ready),
          .pix_local_x      (pixel_x),
          .pix_local_y      (pixel_y),
          .pix_x            (global_x),
          .pix_y            (global_y),
          .pix_slot         (pixel_slot),
          .alias_valid      (alias_valid),
          .alias_ready      (alias_ready),
          .alias_pix        (alias_pix),
          .alias_probe      (alias_probe),
          .fin_start        (fin_start),
          .rep_valid        (rep_valid),
          .rep_ready        (rep_ready),
          .rep_rec          (rep_rec),
          .rep_pix          (rep_pix),
          .fin_done         (fin_done),
          .drained          (drained),
          .idle             (idle)
      );
    end else begin : g_no_saes
      // without the engine the sparse-path inputs have no reader
      wire unused_saes = ^{stat_var, stat_mean, stat_std, tile_start, probes_ready, fin_start, level1, probe_take,
                           probe_emitted, probe_depth, probe_rec_we, probe_rec_pix, probe_rec, probe_sh, alias_ready,
                           rep_ready, global_x, global_y, pixel_slot, feat_data, pixel_x, pixel_y};

      assign saes_feat_free = 1'b1;
      assign saes_pix_ready = 1'b0;
      assign alias_valid    = 1'b0;
      assign alias_pix      = 17'd0;
      assign alias_probe    = 4'd0;
      assign rep_valid      = 1'b0;
      assign rep_rec        = {BW_GREC_W{1'b0}};
      assign rep_pix        = 17'd0;
      assign fin_done       = 1'b0;
      assign idle           = 1'b1;
      assign drained        = 1'b1;
    end
  endgenerate

endmodule
