// Pixel queue against its M32 mutant, which writes probe-table entries at and past the probe count.
module tile_queue_m32 (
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

  wire       ref_done;
  wire       ref_valid;
  wire [4:0] ref_x;
  wire [4:0] ref_y;
  wire       ref_beyond;
  wire       ref_running;
  wire [3:0] ref_count;
  wire       mut_done;
  wire       mut_valid;
  wire [4:0] mut_x;
  wire [4:0] mut_y;
  wire       mut_beyond;
  wire       mut_running;
  wire [3:0] mut_count;

  bw_tile_queue u_ref (
      .clk         (clk),
      .rst_n       (rst_n),
      .log2t       (log2t),
      .width       (width),
      .height      (height),
      .build       (build),
      .build_done  (ref_done),
      .start       (start),
      .batch       (batch),
      .next        (next),
      .pixel_valid (ref_valid),
      .pixel_x     (ref_x),
      .pixel_y     (ref_y),
      .pixel_beyond(ref_beyond),
      .running     (ref_running),
      .probe_count (ref_count)
  );

  bw_tile_queue_mut u_mut (
      .clk         (clk),
      .rst_n       (rst_n),
      .log2t       (log2t),
      .width       (width),
      .height      (height),
      .build       (build),
      .build_done  (mut_done),
      .start       (start),
      .batch       (batch),
      .next        (next),
      .pixel_valid (mut_valid),
      .pixel_x     (mut_x),
      .pixel_y     (mut_y),
      .pixel_beyond(mut_beyond),
      .running     (mut_running),
      .probe_count (mut_count)
  );

  // OUTPUTS
  // The inputs are free, so the two copies agree under any stream of builds,
  // batches and stalls.
  always @(*) begin
    if (rst_n) begin
      assert (ref_done == mut_done && ref_valid == mut_valid && ref_beyond == mut_beyond);
      assert (ref_running == mut_running && ref_count == mut_count);
      assert (!ref_valid || (ref_x == mut_x && ref_y == mut_y));
    end
  end

  // INDUCTION INVARIANTS
  // Both copies hold the same control state and the same probe entries below
  // the probe count. Entries at and past it are free to differ.
  integer p;

  always @(*) begin
    if (rst_n) begin
      assert (u_ref.probes == u_mut.probes && u_ref.building == u_mut.building);
      assert (u_ref.scanning == u_mut.scanning && u_ref.cand_valid == u_mut.cand_valid);
      assert (u_ref.cand_x == u_mut.cand_x && u_ref.cand_y == u_mut.cand_y);
      assert (u_ref.candidate == u_mut.candidate && u_ref.grid_cell == u_mut.grid_cell);
      assert (u_ref.probes <= u_ref.candidate && u_ref.candidate <= 4'd10);
      assert (u_ref.scanning || u_ref.candidate == 4'd10 || u_ref.candidate == 4'd0);
      assert (!u_ref.building || u_ref.probes < u_ref.candidate);
      assert (!u_ref.cand_valid || u_ref.building);
      assert (u_ref.state == u_mut.state && u_ref.position == u_mut.position && u_ref.skip == u_mut.skip);
      assert (u_ref.raster == u_mut.raster && u_ref.steps == u_mut.steps);
      assert (u_ref.remainder == u_mut.remainder && u_ref.quotient == u_mut.quotient);
      assert (u_ref.cur_x == u_mut.cur_x && u_ref.cur_y == u_mut.cur_y);
      for (p = 0; p < 4; p = p + 1) begin
        assert (u_ref.col_edge[p] == u_mut.col_edge[p] && u_ref.row_edge[p] == u_mut.row_edge[p]);
      end
      for (p = 0; p < 10; p = p + 1) begin
        if (p < u_ref.probes) begin
          assert (u_ref.probe_x[p] == u_mut.probe_x[p] && u_ref.probe_y[p] == u_mut.probe_y[p]);
          assert (u_ref.probe_raster[p] == u_mut.probe_raster[p]);
        end
      end
    end
  end

endmodule
