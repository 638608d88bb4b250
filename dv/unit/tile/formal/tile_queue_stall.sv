// Pixel queue under stalls: a pixel that is not taken stays offered unchanged.
module tile_queue_stall (
    input wire       clk,
    input wire [2:0] log2t,
    input wire [5:0] width,
    input wire [5:0] height,
    input wire       build,
    input wire       start,
    input wire [3:0] batch,
    input wire       next
);

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  wire       build_done;
  wire       pixel_valid;
  wire [4:0] pixel_x;
  wire [4:0] pixel_y;
  wire       pixel_beyond;
  wire       running;

  bw_tile_queue u_queue (
      .clk         (clk),
      .rst_n       (rst_n),
      .log2t       (log2t),
      .width       (width),
      .height      (height),
      .build       (build),
      .build_done  (build_done),
      .start       (start),
      .batch       (batch),
      .next        (next),
      .pixel_valid (pixel_valid),
      .pixel_x     (pixel_x),
      .pixel_y     (pixel_y),
      .pixel_beyond(pixel_beyond),
      .running     (running)
  );

  // One tile throughout. A batch starts once its probe set is built.
  always @(posedge clk) begin
    if (rst_n) assume (log2t == $past(log2t) && width == $past(width) && height == $past(height));
  end

  always @(*) begin
    assume (log2t >= 3'd2 && log2t <= 3'd5);
    assume (width >= 6'd1 && width <= (6'd1 << log2t) && height >= 6'd1 && height <= (6'd1 << log2t));
    if (start) assume (build_done && !build);
  end

  // A batch is 64 queue positions, and no more are taken from it.
  // Pixels are taken only between a start and the next BEGIN.
  reg [3:0] batch_q;
  reg [6:0] taken;
  reg       current;

  always @(posedge clk) begin
    if (!rst_n) begin
      taken   <= 7'd0;
      current <= 1'b0;
    end else if (start) begin
      batch_q <= batch;
      taken   <= 7'd0;
      current <= 1'b1;
    end else begin
      if (build) current <= 1'b0;
      if (running && next && pixel_valid) taken <= taken + 7'd1;
    end
  end

  always @(*) begin
    if (taken >= 7'd64 || !current) assume (!next);
    if (rst_n && current) assert (!u_queue.scanning && !u_queue.building);
    if (rst_n && current) assert (u_queue.position == {batch_q, 6'd0} + {4'd0, taken} && taken <= 7'd64);
  end

  reg       offered;
  reg [4:0] offered_x;
  reg [4:0] offered_y;
  reg       offered_beyond;

  always @(posedge clk) begin
    offered <= rst_n && current && running && pixel_valid && !next && !start && !build;
    offered_x <= pixel_x;
    offered_y <= pixel_y;
    offered_beyond <= pixel_beyond;
  end

  always @(*) begin
    if (rst_n && offered && !start && !build) begin
      assert (running && pixel_valid);
      assert (pixel_x == offered_x && pixel_y == offered_y && pixel_beyond == offered_beyond);
    end
  end

endmodule
