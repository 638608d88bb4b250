// Tile pixel queue, checked in simulation as the formal proofs state it.
module bw_tile_formal_chk (
    input logic       clk,
    input logic       rst_n,
    input logic [2:0] log2t,
    input logic [5:0] width,
    input logic [5:0] height,
    input logic       build,
    input logic       build_done,
    input logic       start,
    input logic [3:0] batch,
    input logic       next,
    input logic       pixel_valid,
    input logic [4:0] pixel_x,
    input logic [4:0] pixel_y,
    input logic       pixel_beyond,
    input logic       running
);

  // PROBE SET REFERENCE
  logic [4:0] probe_x[0:9];
  logic [4:0] probe_y[0:9];
  logic [3:0] probes;

  function automatic int edge_at(input int index, input int size, input int grid);
    return (index * size) / grid;
  endfunction

  always_comb begin
    int grid;
    int cells;
    int cell_i[0:5];
    int cell_j[0:5];
    int cand_x[0:9];
    int cand_y[0:9];
    bit cand_keep[0:9];
    int w, h;

    w = int'(width);
    h = int'(height);
    grid = (log2t == 3'd5) ? 3 : 2;
    cells = (log2t == 3'd3) ? 2 : (log2t == 3'd4) ? 4 : (log2t == 3'd5) ? 6 : 0;
    if (log2t == 3'd5) begin
      cell_i = '{1, 1, 0, 2, 1, 0};
      cell_j = '{1, 0, 1, 1, 2, 0};
    end else begin
      cell_i = '{0, 1, 1, 0, 0, 0};
      cell_j = '{0, 1, 0, 1, 0, 0};
    end

    cand_x[0] = 0;
    cand_y[0] = 0;
    cand_x[1] = w - 1;
    cand_y[1] = 0;
    cand_x[2] = 0;
    cand_y[2] = h - 1;
    cand_x[3] = w - 1;
    cand_y[3] = h - 1;
    for (int k = 0; k < 4; k++) cand_keep[k] = 1'b1;
    for (int k = 4; k < 10; k++) begin
      int a_lo, a_hi, b_lo, b_hi;
      a_lo = edge_at(cell_i[(k-4)%6], w, grid);
      a_hi = edge_at(cell_i[(k-4)%6] + 1, w, grid);
      b_lo = edge_at(cell_j[(k-4)%6], h, grid);
      b_hi = edge_at(cell_j[(k-4)%6] + 1, h, grid);
      cand_x[k] = (a_lo + a_hi - 1) / 2;
      cand_y[k] = (b_lo + b_hi - 1) / 2;
      cand_keep[k] = (k - 4 < cells) && a_hi != a_lo && b_hi != b_lo;
    end
    for (int k = 1; k < 10; k++)
    for (int m = 0; m < k; m++)
    if (cand_keep[m] && cand_x[m] == cand_x[k] && cand_y[m] == cand_y[k]) cand_keep[k] = 1'b0;

    probes = 4'd0;
    for (int k = 0; k < 10; k++) begin
      probe_x[k] = 5'd0;
      probe_y[k] = 5'd0;
    end
    for (int k = 0; k < 10; k++) begin
      if (cand_keep[k]) begin
        probe_x[probes] = 5'(cand_x[k]);
        probe_y[probes] = 5'(cand_y[k]);
        probes = probes + 4'd1;
      end
    end
  end

  // QUEUE REFERENCE
  // Position p holds probe p, then the other pixels of the tile in raster order.
  function automatic logic [10:0] queue_pixel(input int position);
    int rest;
    bit is_probe;
    if (position < int'(probes)) return {1'b0, probe_y[position], probe_x[position]};
    if (position >= int'(width) * int'(height)) return {1'b1, 10'd0};
    rest = position - int'(probes);
    for (int y = 0; y < int'(height); y++) begin
      for (int x = 0; x < int'(width); x++) begin
        is_probe = 1'b0;
        for (int k = 0; k < int'(probes); k++)
        if (probe_x[k] == 5'(x) && probe_y[k] == 5'(y)) is_probe = 1'b1;
        if (!is_probe) begin
          if (rest == 0) return {1'b0, 5'(y), 5'(x)};
          rest--;
        end
      end
    end
    return {1'b1, 10'd0};
  endfunction

  // Pixels are checked between a start and the next BEGIN.
  logic        current;
  logic [10:0] position;
  wire         take = running && next && pixel_valid;
  logic [10:0] expected;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      current  <= 1'b0;
      position <= 11'd0;
    end else if (start) begin
      current  <= build_done && !build;
      position <= {1'b0, batch, 6'd0};
    end else begin
      if (build) current <= 1'b0;
      if (take) position <= position + 11'd1;
    end
  end

  always_comb expected = queue_pixel(int'(position));

  // every pixel of the tile once, probes first
  assert property (@(posedge clk) disable iff (!rst_n)
                   (current && take && !start && !build) |->
                   pixel_beyond == expected[10] && (pixel_beyond || {pixel_y, pixel_x} == expected[9:0]));

  // a pixel that is not taken stays offered unchanged
  assert property (@(posedge clk) disable iff (!rst_n)
                   (current && running && pixel_valid && !next && !start && !build) |=>
                   (start || build || (running && pixel_valid && $stable(
      pixel_x
  ) && $stable(
      pixel_y
  ) && $stable(
      pixel_beyond
  ))));

endmodule

bind bw_tile_queue bw_tile_formal_chk u_bw_tile_formal_chk (.*);
