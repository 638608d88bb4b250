// Tap generator: hypothesis, view, slice, then pixel order over the active pixels.
module bw_smp_gen (
    input           clk,
    input           rst_n,
    input           abort,
    input           start,
    input           cost_mode,
    input           descend,      // hypotheses from the last down to the first
    input  [   6:0] npix,
    input  [   1:0] views,        // sampled views, 1 to 3
    input  [   3:0] slices,
    input  [   8:0] hyps,
    input  [   1:0] log2r,
    input  [   7:0] k_first,
    input  [   7:0] k_last,
    input  [  63:0] pixel_hit,
    input  [ 511:0] pixel_start,
    input  [1151:0] pixel_xy,     // pixel p: x at [18p+8:18p], y at [18p+17:18p+9]
    input           credit_ok,
    output          out_valid,
    output [  15:0] out_x,
    output [  15:0] out_y,
    output [   7:0] out_k,
    output [   1:0] out_view,
    output [   5:0] out_pixel,
    output [   2:0] out_slice,
    output          out_first,
    output          out_last,
    output          out_marker,
    output          busy
);
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_LOAD = 2'd1;
  localparam [1:0] ST_RUN = 2'd2;
  localparam [1:0] ST_END = 2'd3;

  reg [1:0] state;
  reg [8:0] k;
  reg [1:0] view;
  reg [2:0] slice;
  reg [63:0] active;
  reg [63:0] remaining;

  // ACTIVE PIXELS
  wire [8:0] window_len = hyps >> log2r;
  reg [63:0] mask;
  integer p;
  always @(*) begin
    for (p = 0; p < 64; p = p + 1) begin
      if (p >= npix) mask[p] = 1'b0;
      else if (!cost_mode || !pixel_hit[p]) mask[p] = 1'b1;
      else mask[p] = (k - {1'b0, pixel_start[8*p+:8]}) < window_len;
    end
  end

  // LOWEST REMAINING PIXEL
  reg [5:0] pick;
  always @(*) begin
    pick = 6'd0;
    for (p = 63; p >= 0; p = p - 1) if (remaining[p]) pick = p[5:0];
  end

  wire [63:0] pick_bit = 64'd1 << pick;
  wire last_pixel = (remaining & ~pick_bit) == 64'd0;
  wire last_slice = {1'b0, slice} == slices - 4'd1;
  wire last_view = view == views;
  wire emit = (state == ST_RUN) & (remaining != 64'd0) & credit_ok;

  // HYPOTHESIS ORDER
  // A score word closes with the last hypothesis of its block of 16 in either direction.
  wire [8:0] k_low = cost_mode ? 9'd0 : {1'b0, k_first};
  wire [8:0] k_high = cost_mode ? hyps - 9'd1 : {1'b0, k_last};
  wire [8:0] k_begin = descend ? k_high : k_low;
  wire [8:0] k_next = descend ? k - 9'd1 : k + 9'd1;
  wire k_done = descend ? (k == k_low) : (k == k_high);
  wire block_end = descend ? (k[3:0] == 4'h0) : (k[3:0] == 4'hF);
  wire marker = (state == ST_END) & cost_mode & block_end & credit_ok;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
    end else if (abort) begin
      state <= ST_IDLE;
    end else begin
      case (state)
        ST_IDLE: begin
          if (start) begin
            state <= ST_LOAD;
            k <= k_begin;
          end
        end
        ST_LOAD: begin
          active <= mask;
          remaining <= mask;
          view <= 2'd1;
          slice <= 3'd0;
          // A hypothesis with no pixel and no marker to send takes one cycle.
          if ((mask == 64'd0) & ~(cost_mode & block_end)) begin
            k <= k_next;
            if (k_done) state <= ST_IDLE;
          end else begin
            state <= (mask == 64'd0) ? ST_END : ST_RUN;
          end
        end
        ST_RUN: begin
          if (emit) begin
            if (!last_pixel) begin
              remaining <= remaining & ~pick_bit;
            end else if (!last_slice) begin
              remaining <= active;
              slice <= slice + 3'd1;
            end else if (!last_view) begin
              remaining <= active;
              slice <= 3'd0;
              view <= view + 2'd1;
            end else begin
              remaining <= 64'd0;
              state <= ST_END;
            end
          end
        end
        ST_END: begin
          if (marker | ~cost_mode | ~block_end) begin
            k <= k_next;
            state <= k_done ? ST_IDLE : ST_LOAD;
          end
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  wire [17:0] xy = pixel_xy[18*pick+:18];
  assign out_valid = emit | marker;
  assign out_x = {7'd0, xy[8:0]};
  assign out_y = {7'd0, xy[17:9]};
  assign out_k = k[7:0];
  assign out_view = view;
  assign out_pixel = pick;
  assign out_slice = slice;
  assign out_first = (view == 2'd1) & (slice == 3'd0);
  assign out_last = last_view & last_slice;
  assign out_marker = marker;
  assign busy = state != ST_IDLE;

endmodule
