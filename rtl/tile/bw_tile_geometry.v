// Clipped tile geometry, tile index and first record slot of PATH.BEGIN.
module bw_tile_geometry (
    input  wire        clk,
    input  wire        rst_n,
    input  wire [ 8:0] map_width,
    input  wire [ 8:0] map_height,
    input  wire [ 2:0] log2t,
    input  wire [ 5:0] tile_x,      // tile column of the BEGIN
    input  wire [ 5:0] tile_y,
    output wire        legal,       // the tile starts inside the map
    input  wire        load,
    output wire        settled,     // index, area and slot follow the last load
    output reg  [ 8:0] x0,
    output reg  [ 8:0] y0,
    output reg  [ 5:0] width,
    output reg  [ 5:0] height,
    output reg  [15:0] index,
    output reg  [10:0] area,
    output reg  [16:0] slot_base
);

  wire [ 5:0] side = 6'd1 << log2t;

  // CLIPPED EDGES
  wire [14:0] start_x = {9'd0, tile_x} << log2t;
  wire [14:0] start_y = {9'd0, tile_y} << log2t;
  wire [ 9:0] rest_w = {1'b0, map_width} - start_x[9:0];
  wire [ 9:0] rest_h = {1'b0, map_height} - start_y[9:0];

  assign legal = (start_x < {6'd0, map_width}) && (start_y < {6'd0, map_height});

  // TILES PER ROW
  // The map width and tile side hold for the whole job, so the tiles per
  // row are a register and only the product remains in the BEGIN cycle.
  reg [9:0] tiles_across;

  always @(posedge clk) begin
    tiles_across <= ({1'b0, map_width} + {4'd0, side} - 10'd1) >> log2t;
  end

  // STAGES
  // The products are registered before their sums, so the index, area and
  // slot settle two cycles after the load.
  reg        load_q;
  reg        load_qq;
  reg [15:0] index_row;
  reg [ 5:0] index_col;
  reg [16:0] slot_row;
  reg [16:0] slot_col;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_q    <= 1'b0;
      load_qq   <= 1'b0;
      x0        <= 9'd0;
      y0        <= 9'd0;
      width     <= 6'd4;
      height    <= 6'd4;
      index     <= 16'd0;
      area      <= 11'd16;
      slot_base <= 17'd0;
    end else begin
      load_q  <= load;
      load_qq <= load_q;
      if (load) begin
        x0     <= start_x[8:0];
        y0     <= start_y[8:0];
        width  <= (rest_w >= {4'd0, side}) ? side : rest_w[5:0];
        height <= (rest_h >= {4'd0, side}) ? side : rest_h[5:0];
      end
      if (load_q) begin
        index <= index_row + {10'd0, index_col};
        area  <= width * height;
      end
      if (load_qq) slot_base <= slot_row + slot_col;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      index_row <= {10'd0, tile_y} * {6'd0, tiles_across};
      index_col <= tile_x;
    end
    if (load_q) begin
      slot_row <= {8'd0, y0} * {8'd0, map_width};
      slot_col <= {8'd0, x0} * {11'd0, height};
    end
  end

  assign settled = !load && !load_q && !load_qq;

endmodule
