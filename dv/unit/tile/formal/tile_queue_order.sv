// Pixel queue of one tile: every pixel exactly once, the probe set first, taken without stalls.
module tile_queue_order #(
    parameter LOG2T = 3
) (
    input wire       clk,
    input wire [5:0] width,
    input wire [5:0] height
);

  localparam T = 1 << LOG2T;
  localparam PIXELS = T * T;
  localparam CANDIDATES = (LOG2T == 2) ? 4 : 6;
  localparam START_BOUND = 20;

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // SEQUENCE
  // Reset, build the probe set, then run batch 0, which covers a tile of 8 x 8 or less.
  localparam [1:0] STEP_BUILD = 2'd0;
  localparam [1:0] STEP_WAIT = 2'd1;
  localparam [1:0] STEP_START = 2'd2;
  localparam [1:0] STEP_RUN = 2'd3;

  reg  [1:0] step = STEP_BUILD;
  wire       build = rst_n && step == STEP_BUILD;
  wire       start = step == STEP_START;
  wire       build_done;
  wire       pixel_valid;
  wire [4:0] pixel_x;
  wire [4:0] pixel_y;
  wire       pixel_beyond;
  wire       running;
  wire       next = 1'b1;  // stalls are covered by tile_queue_stall

  always @(posedge clk) begin
    case (step)
      STEP_BUILD: if (rst_n) step <= STEP_WAIT;
      STEP_WAIT:  if (build_done) step <= STEP_START;
      STEP_START: step <= STEP_RUN;
      default:    ;
    endcase
  end

  bw_tile_queue u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .log2t       (LOG2T[2:0]),
      .width       (width),
      .height      (height),
      .build       (build),
      .build_done  (build_done),
      .start       (start),
      .batch       (4'd0),
      .next        (next),
      .pixel_valid (pixel_valid),
      .pixel_x     (pixel_x),
      .pixel_y     (pixel_y),
      .pixel_beyond(pixel_beyond),
      .running     (running)
  );

  // TILE SIZE
  always @(posedge clk) begin
    if (rst_n) assume (width == $past(width) && height == $past(height));
  end

  always @(*) begin
    assume (width >= 6'd1 && width <= T && height >= 6'd1 && height <= T);
  end

  // REFERENCE PROBE SET
  function automatic [5:0] centre(input [5:0] size, input [1:0] part);
    reg [5:0] low;
    reg [5:0] high;
    begin
      low = (size * part) >> 1;
      high = (size * (part + 2'd1)) >> 1;
      centre = (low + high - 6'd1) >> 1;
    end
  endfunction

  function automatic is_empty(input [5:0] size, input [1:0] part);
    is_empty = ((size * part) >> 1) == ((size * (part + 2'd1)) >> 1);
  endfunction

  reg     [4:0] cand_x     [0:CANDIDATES-1];
  reg     [4:0] cand_y     [0:CANDIDATES-1];
  reg           cand_keep  [0:CANDIDATES-1];
  reg     [4:0] probe_x    [0:CANDIDATES-1];
  reg     [4:0] probe_y    [0:CANDIDATES-1];
  reg     [3:0] probe_count;
  integer       i, k;

  always @(*) begin
    cand_x[0] = 5'd0;
    cand_y[0] = 5'd0;
    cand_x[1] = width[4:0] - 5'd1;
    cand_y[1] = 5'd0;
    cand_x[2] = 5'd0;
    cand_y[2] = height[4:0] - 5'd1;
    cand_x[3] = width[4:0] - 5'd1;
    cand_y[3] = height[4:0] - 5'd1;
    for (i = 0; i < 4; i = i + 1) cand_keep[i] = 1'b1;
    if (CANDIDATES > 4) begin
      // subgrid cells (0, 0) and (1, 1) of the 2 x 2 grid
      for (i = 4; i < CANDIDATES; i = i + 1) begin
        cand_x[i] = centre(width, i - 4);
        cand_y[i] = centre(height, i - 4);
        cand_keep[i] = !is_empty(width, i - 4) && !is_empty(height, i - 4);
      end
    end
    for (i = 1; i < CANDIDATES; i = i + 1)
      for (k = 0; k < i; k = k + 1)
        if (cand_keep[k] && cand_x[k] == cand_x[i] && cand_y[k] == cand_y[i]) cand_keep[i] = 1'b0;
    probe_count = 4'd0;
    for (i = 0; i < CANDIDATES; i = i + 1) begin
      probe_x[i] = 5'd0;
      probe_y[i] = 5'd0;
    end
    for (i = 0; i < CANDIDATES; i = i + 1) begin
      if (cand_keep[i]) begin
        probe_x[probe_count] = cand_x[i];
        probe_y[probe_count] = cand_y[i];
        probe_count = probe_count + 4'd1;
      end
    end
  end

  // ISSUED PIXELS
  wire              take = running && next && pixel_valid;
  wire [LOG2T*2-1:0] slot = {pixel_y[LOG2T-1:0], pixel_x[LOG2T-1:0]};
  reg  [PIXELS-1:0] seen;
  reg  [       3:0] issued;  // saturates past the probes
  reg  [       4:0] last_x;
  reg  [       4:0] last_y;
  reg               any_raster;
  reg               is_probe;
  reg  [       5:0] waited;
  reg  [PIXELS-1:0] tile_mask;

  always @(*) begin
    is_probe = 1'b0;
    for (i = 0; i < CANDIDATES; i = i + 1)
      if (i < probe_count && probe_x[i] == pixel_x && probe_y[i] == pixel_y) is_probe = 1'b1;
    for (i = 0; i < PIXELS; i = i + 1) tile_mask[i] = (i % T) < width && (i / T) < height;
  end

  always @(posedge clk) begin
    if (step != STEP_RUN) waited <= 6'd0;
    else if (!running && waited != 6'h3F) waited <= waited + 6'd1;

    if (!rst_n) begin
      seen <= '0;
      issued <= 4'd0;
      any_raster <= 1'b0;
    end else if (take) begin
      if (issued != 4'd15) issued <= issued + 4'd1;
      if (!pixel_beyond) seen[slot] <= 1'b1;
      if (!pixel_beyond && !is_probe) begin
        last_x <= pixel_x;
        last_y <= pixel_y;
        any_raster <= 1'b1;
      end
    end
  end

  // PROPERTIES
  always @(*) begin
    if (take) begin
      assert (pixel_beyond == (seen == tile_mask));
      if (!pixel_beyond) begin
        assert ({1'b0, pixel_x} < width && {1'b0, pixel_y} < height);
        assert (!seen[slot]);
        if (issued < probe_count) begin
          assert (pixel_x == probe_x[issued] && pixel_y == probe_y[issued]);
        end else begin
          assert (!is_probe);
          if (any_raster) assert (pixel_y > last_y || (pixel_y == last_y && pixel_x > last_x));
        end
      end
    end
    if (step == STEP_RUN) assert (waited <= START_BOUND);
  end

endmodule
