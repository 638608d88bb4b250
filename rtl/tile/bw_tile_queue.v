// Probe set of the current tile and the generator of its pixel queue.
module bw_tile_queue (
    input  wire       clk,
    input  wire       rst_n,
    input  wire [2:0] log2t,
    input  wire [5:0] width,         // clipped tile width, 1 to 32
    input  wire [5:0] height,
    input  wire       build,         // start building the probe set
    output wire       build_done,
    input  wire       start,         // start batch
    input  wire [3:0] batch,
    input  wire       next,          // take the current pixel
    output wire       pixel_valid,
    output wire [4:0] pixel_x,       // within the tile
    output wire [4:0] pixel_y,
    output wire       pixel_beyond,  // queue position past the tile
    output wire       running,
    output wire [3:0] probe_count
);

  localparam MAX_PROBES = 10;
  localparam CANDIDATES = 10;

  // SUBGRID OF THE TILE
  reg [1:0] grid;
  reg [2:0] cells;

  always @(*) begin
    case (log2t)
      3'd3: begin
        grid  = 2'd2;
        cells = 3'd2;
      end
      3'd4: begin
        grid  = 2'd2;
        cells = 3'd4;
      end
      3'd5: begin
        grid  = 2'd3;
        cells = 3'd6;
      end
      default: begin
        grid  = 2'd0;
        cells = 3'd0;
      end
    endcase
  end

  // grid_cell order of the probe table, (i, j) as {i, j}
  reg [3:0] grid_cell;
  reg [3:0] candidate;

  always @(*) begin
    grid_cell = 4'd0;
    if (grid == 2'd2) begin
      case (candidate)
        4'd4: grid_cell = {2'd0, 2'd0};
        4'd5: grid_cell = {2'd1, 2'd1};
        4'd6: grid_cell = {2'd1, 2'd0};
        default: grid_cell = {2'd0, 2'd1};
      endcase
    end else begin
      case (candidate)
        4'd4: grid_cell = {2'd1, 2'd1};
        4'd5: grid_cell = {2'd1, 2'd0};
        4'd6: grid_cell = {2'd0, 2'd1};
        4'd7: grid_cell = {2'd2, 2'd1};
        4'd8: grid_cell = {2'd1, 2'd2};
        default: grid_cell = {2'd0, 2'd0};
      endcase
    end
  end

  // Edges floor(i n / G) for G of 2 or 3; n * 43 >> 7 is n / 3 for n up to 96.
  function [5:0] edge_of;
    input [1:0] index;
    input [5:0] size;
    input [1:0] divisor;
    reg [ 6:0] scaled;
    /* verilator lint_off UNUSEDSIGNAL */
    reg [12:0] product;  // the low bits fall below the quotient
    /* verilator lint_on UNUSEDSIGNAL */
    begin
      scaled  = {1'b0, size} * index;
      product = scaled * 6'd43;
      if (divisor == 2'd2) edge_of = scaled[6:1];
      else edge_of = product[12:7];
    end
  endfunction

  // The cell edges are registered, because the subgrid candidates come four
  // cycles after the build starts and the tile size is set with it.
  reg     [5:0] col_edge[0:3];
  reg     [5:0] row_edge[0:3];
  integer       k;

  always @(posedge clk) begin
    for (k = 0; k < 4; k = k + 1) begin
      col_edge[k] <= edge_of(k[1:0], width, grid);
      row_edge[k] <= edge_of(k[1:0], height, grid);
    end
  end

  wire [5:0] col_lo = col_edge[grid_cell[3:2]];
  wire [5:0] col_hi = col_edge[grid_cell[3:2]+2'd1];
  wire [5:0] row_lo = row_edge[grid_cell[1:0]];
  wire [5:0] row_hi = row_edge[grid_cell[1:0]+2'd1];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [6:0] col_sum = col_lo + col_hi - 7'd1;  // halved below
  wire [6:0] row_sum = row_lo + row_hi - 7'd1;
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [4:0] scan_x;
  reg  [4:0] scan_y;
  reg        scan_valid;

  always @(*) begin
    scan_x = 5'd0;
    scan_y = 5'd0;
    scan_valid = 1'b1;
    case (candidate)
      4'd0: ;
      4'd1: scan_x = width[4:0] - 5'd1;
      4'd2: scan_y = height[4:0] - 5'd1;
      4'd3: begin
        scan_x = width[4:0] - 5'd1;
        scan_y = height[4:0] - 5'd1;
      end
      default: begin
        scan_x = col_sum[5:1];
        scan_y = row_sum[5:1];
        scan_valid = (candidate < 4'd4 + cells) && (col_hi != col_lo) && (row_hi != row_lo);
      end
    endcase
  end

  // PROBE TABLE
  // Candidates are formed in one cycle and checked against the table in the
  // next, one a cycle, so a candidate always sees the one before it.
  reg     [           4:0] probe_x     [0:MAX_PROBES-1];
  reg     [           4:0] probe_y     [0:MAX_PROBES-1];
  reg     [           9:0] probe_raster[0:MAX_PROBES-1];
  reg     [           3:0] probes;
  reg                      scanning;
  reg                      building;
  reg     [           4:0] cand_x;
  reg     [           4:0] cand_y;
  reg                      cand_valid;
  reg     [MAX_PROBES-1:0] duplicate;
  integer                  p;

  always @(*) begin
    for (p = 0; p < MAX_PROBES; p = p + 1) begin
      duplicate[p] = (p < probes) && (probe_x[p] == cand_x) && (probe_y[p] == cand_y);
    end
  end

  assign build_done = !scanning && !building;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scanning   <= 1'b0;
      building   <= 1'b0;
      candidate  <= 4'd0;
      probes     <= 4'd0;
      cand_x     <= 5'd0;
      cand_y     <= 5'd0;
      cand_valid <= 1'b0;
    end else if (build) begin
      scanning   <= 1'b1;
      building   <= 1'b0;
      candidate  <= 4'd0;
      probes     <= 4'd0;
      cand_valid <= 1'b0;
    end else begin
      if (scanning) begin
        if (candidate == CANDIDATES - 1) scanning <= 1'b0;
        candidate <= candidate + 4'd1;
      end
      building   <= scanning;
      cand_x     <= scan_x;
      cand_y     <= scan_y;
      cand_valid <= scanning && scan_valid;
      if (building && cand_valid && !(|duplicate)) probes <= probes + 4'd1;
    end
  end

  always @(posedge clk) begin
    if (building && cand_valid && !(|duplicate)) begin
      probe_x[probes] <= cand_x;
      probe_y[probes] <= cand_y;
      probe_raster[probes] <= {5'd0, cand_y} * width + {5'd0, cand_x};
    end
  end

  // BATCH START
  // The first raster pixel of a batch is the smallest fixed point of
  // r = k + (probes at or before r), found by iteration, then split into
  // row and column by a restoring division.
  localparam [2:0] GEN_IDLE = 3'd0;
  localparam [2:0] GEN_FIX = 3'd1;
  localparam [2:0] GEN_DIV = 3'd2;
  localparam [2:0] GEN_RUN = 3'd3;

  reg  [ 2:0] state;
  reg  [10:0] position;  // queue position of the current pixel
  reg  [10:0] skip;  // non-probe pixels before the batch
  reg  [10:0] raster;
  reg  [ 3:0] steps;
  reg  [10:0] remainder;
  reg  [ 9:0] quotient;
  reg  [ 4:0] cur_x;
  reg  [ 4:0] cur_y;
  reg  [ 3:0] at_or_before;
  reg  [10:0] area;
  wire [10:0] batch_first = {1'b0, batch, 6'd0};

  // The tile size holds from the probe build to the end of the tile.
  always @(posedge clk) begin
    area <= width * height;
  end

  always @(*) begin
    at_or_before = 4'd0;
    for (p = 0; p < MAX_PROBES; p = p + 1) begin
      if (p < probes && {1'b0, probe_raster[p]} <= raster) at_or_before = at_or_before + 4'd1;
    end
  end

  function automatic on_probe;
    input [4:0] x;
    input [4:0] y;
    integer q;
    begin
      on_probe = 1'b0;
      for (q = 0; q < MAX_PROBES; q = q + 1)
      if (q < probes && probe_x[q] == x && probe_y[q] == y) on_probe = 1'b1;
    end
  endfunction

  wire [10:0] fixed = skip + {7'd0, at_or_before};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [16:0] trial =  // sign and low bits are read
{6'd0, remainder} - ({11'd0, width} << steps);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [10:0] div_remainder = trial[16] ? remainder : trial[10:0];
  wire [ 9:0] div_quotient = trial[16] ? quotient : (quotient | (10'd1 << steps));
  // QUEUE HEAD FLAGS
  // Whether the head is a probe entry, past the tile or a probe met in the
  // raster scan is kept in registers, formed for the head of the next cycle,
  // so the comparisons stay off the path from next back into the queue.
  reg         in_probes;
  reg         beyond;
  reg         skip_here;
  wire        advance = (state == GEN_RUN) && next && pixel_valid;
  wire        scan_step = (state == GEN_RUN) && !in_probes && !beyond && (next || skip_here);
  wire [ 4:0] succ_x = ({1'b0, cur_x} == width - 6'd1) ? 5'd0 : cur_x + 5'd1;
  wire [ 4:0] succ_y = ({1'b0, cur_x} == width - 6'd1) ? cur_y + 5'd1 : cur_y;
  wire        div_end = (state == GEN_DIV) && (steps == 4'd0);
  wire [10:0] position_step = position + 11'd1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_probes <= 1'b0;
      beyond    <= 1'b0;
      skip_here <= 1'b0;
    end else begin
      // Each candidate head is compared on its own, so only the select waits for next.
      if (start) begin
        in_probes <= (batch_first < {7'd0, probes});
        beyond    <= (batch_first >= area);
      end else if (advance) begin
        in_probes <= (position_step < {7'd0, probes});
        beyond    <= (position_step >= area);
      end else begin
        in_probes <= (position < {7'd0, probes});
        beyond    <= (position >= area);
      end
      if (div_end) skip_here <= on_probe(div_remainder[4:0], div_quotient[4:0]);
      else if (scan_step) skip_here <= on_probe(succ_x, succ_y);
      else skip_here <= on_probe(cur_x, cur_y);
    end
  end

  assign pixel_valid  = (state == GEN_RUN) && (in_probes || beyond || !skip_here);
  assign pixel_x      = in_probes ? probe_x[position[3:0]] : cur_x;
  assign pixel_y      = in_probes ? probe_y[position[3:0]] : cur_y;
  assign pixel_beyond = beyond;
  assign probe_count  = probes;
  assign running      = (state == GEN_RUN);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state     <= GEN_IDLE;
      position  <= 11'd0;
      skip      <= 11'd0;
      raster    <= 11'd0;
      steps     <= 4'd0;
      remainder <= 11'd0;
      quotient  <= 10'd0;
      cur_x     <= 5'd0;
      cur_y     <= 5'd0;
    end else if (start) begin
      state    <= GEN_FIX;
      position <= batch_first;
      skip     <= (batch_first > {7'd0, probes}) ? batch_first - {7'd0, probes} : 11'd0;
      raster   <= (batch_first > {7'd0, probes}) ? batch_first - {7'd0, probes} : 11'd0;
    end else begin
      case (state)
        GEN_FIX: begin
          raster <= fixed;
          if (fixed == raster) begin
            state     <= GEN_DIV;
            steps     <= 4'd9;
            remainder <= raster;
            quotient  <= 10'd0;
          end
        end
        GEN_DIV: begin
          remainder <= div_remainder;
          quotient  <= div_quotient;
          if (steps == 4'd0) begin
            state <= GEN_RUN;
            cur_x <= div_remainder[4:0];
            cur_y <= div_quotient[4:0];
          end
          steps <= steps - 4'd1;
        end
        GEN_RUN: begin
          if (advance) position <= position + 11'd1;
          if (scan_step) begin
            cur_x <= succ_x;
            cur_y <= succ_y;
          end
        end
        default: ;
      endcase
    end
  end

endmodule
