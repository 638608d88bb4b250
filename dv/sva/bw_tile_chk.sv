// Handshake and state checks bound into bw_tile.
module bw_tile_chk (
    input wire         clk,
    input wire         rst_n,
    input wire         abort,
    input wire         idle,
    input wire         op_valid,
    input wire         op_ready,
    input wire         ret_valid,
    input wire         spm_req_valid,
    input wire         spm_req_ready,
    input wire         spm_req_write,
    input wire [ 12:0] spm_req_addr,
    input wire [511:0] spm_req_wdata,
    input wire         spm_rsp_valid,
    input wire [  1:0] path,
    input wire         gin_valid,
    input wire         gin_ready,
    input wire [ 79:0] gin_item,
    input wire         gout_valid,
    input wire         gout_ready,
    input wire         wr_in_valid,
    input wire         wr_in_ready,
    input wire [  1:0] wr_in_kind,
    input wire [ 16:0] wr_in_pix,
    input wire [ 31:0] wr_in_aux,
    input wire [  2:0] inflight,
    input wire         sparse,
    input wire         job_start,
    input wire         tile_begin,
    input wire [  4:0] state,
    input wire [127:0] instr,
    input wire [  4:0] fault,
    input wire [ 10:0] tile_area,
    input wire [  3:0] probe_count
);

  `include "bw_defs.vh"
  `include "bw_tile.vh"

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  // SCRATCHPAD LANE
  assert property (spm_req_valid && !spm_req_ready |=> spm_req_valid)
  else $error("scratchpad request withdrawn");
  assert property (spm_req_valid && !spm_req_ready |=> $stable(
      spm_req_write
  ) && $stable(
      spm_req_addr
  ))
  else $error("scratchpad request changed while pending");
  assert property (spm_req_valid && spm_req_write && !spm_req_ready |=> $stable(spm_req_wdata))
  else $error("scratchpad write data changed while pending");
  assert property (spm_rsp_valid |-> inflight != 3'd0)
  else $error("read data with no read outstanding");

  // GAUSSIAN UNIT AND WRITER
  assert property (gin_valid && !gin_ready && !abort |=> gin_valid && $stable(gin_item))
  else $error("work item withdrawn or changed");
  assert property (wr_in_valid && !wr_in_ready && wr_in_kind != 2'd0 && !abort |=> wr_in_valid && $stable(
      wr_in_kind
  ) && $stable(
      wr_in_aux
  ))
  else $error("writer control beat withdrawn or changed");
  assert property (gout_ready && !sparse |-> wr_in_ready)
  else $error("result taken without the writer taking it");

  // PIXEL ENTRIES OF A TILE
  // A tile may end before all its pixels are converted and may convert a
  // batch twice, so the entries are counted against the tile's own EMITs.
  // A Full pixel gets a record and an absorbed pixel an alias. Probes get
  // their representatives only at the sparse LAST. A range violation drops
  // entries and excuses the tile.
  reg [4:0] state_before;
  reg [15:0] entries;
  reg [15:0] promised;  // entries the EMITs so far must write
  reg [15:0] converted;  // pixels named by the EMITs, repeats included
  reg [15:0] batches_seen;
  reg repeated;
  reg dropped;

  wire entry = wr_in_valid && wr_in_ready && (wr_in_kind == 2'd0 || wr_in_kind == 2'd1);
  wire tile_end = wr_in_valid && wr_in_ready && (wr_in_kind == 2'd2);
  wire [6:0] npix = instr[BW_I_NPIX+:7];
  wire [3:0] batch = instr[BW_I_OPS+:4];
  wire last = instr[BW_I_OPS+5];

  // An EMIT that converts leaves idle for one of these states.
  wire emit_begins = state_before == BW_TILE_ST_IDLE && (state == BW_TILE_ST_EMIT ||
      state == BW_TILE_ST_SPARSE_WAIT || state == BW_TILE_ST_ABSORB);

  wire [15:0] emit_entries = {9'd0, npix} - ((sparse && batch == 4'd0) ? {12'd0, probe_count} : 16'd0)
      + ((sparse && last) ? {12'd0, probe_count} : 16'd0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) state_before <= BW_TILE_ST_IDLE;
    else state_before <= state;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      entries <= 16'd0;
      promised <= 16'd0;
      converted <= 16'd0;
      batches_seen <= 16'd0;
      repeated <= 1'b0;
      dropped <= 1'b0;
    end else if (tile_begin || tile_end || abort || job_start) begin
      entries <= 16'd0;
      promised <= 16'd0;
      converted <= 16'd0;
      batches_seen <= 16'd0;
      repeated <= 1'b0;
      dropped <= 1'b0;
    end else begin
      entries <= entries + {15'd0, entry};
      if (emit_begins) begin
        promised <= promised + emit_entries;
        converted <= converted + {9'd0, npix};
        batches_seen[batch] <= 1'b1;
        if (batches_seen[batch]) repeated <= 1'b1;
      end
      if (fault[1]) dropped <= 1'b1;  // range violation
    end
  end

  assert property (tile_end && !dropped |-> entries == promised)
  else $error("tile end after %0d entries, %0d promised", $sampled(entries), $sampled(promised));
  assert property (tile_end && !dropped && !repeated && converted == {5'd0, tile_area} |->
                   entries == {5'd0, tile_area})
  else $error("tile end after %0d entries, want %0d", $sampled(entries), $sampled(tile_area));
  assert property (wr_in_valid && wr_in_kind == 2'd1 |-> wr_in_aux < {28'd0, probe_count})
  else $error("alias to a probe outside the probe set");

  // OPERATIONS
  assert property (op_ready |-> !abort)
  else $error("operation accepted during abort");
  assert property (ret_valid |=> !ret_valid)
  else $error("two retires in consecutive cycles");
  assert property (path != 2'd3)
  else $error("undefined path");
  assert property (idle |-> !gin_valid && !spm_req_valid)
  else $error("idle while requesting");

endmodule

bind bw_tile bw_tile_chk u_tile_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .abort        (abort),
    .idle         (idle),
    .op_valid     (op_valid),
    .op_ready     (op_ready),
    .ret_valid    (ret_valid),
    .spm_req_valid(spm_req_valid),
    .spm_req_ready(spm_req_ready),
    .spm_req_write(spm_req_write),
    .spm_req_addr (spm_req_addr),
    .spm_req_wdata(spm_req_wdata),
    .spm_rsp_valid(spm_rsp_valid),
    .path         (path),
    .gin_valid    (gin_valid),
    .gin_ready    (gin_ready),
    .gin_item     (gin_item),
    .gout_valid   (gout_valid),
    .gout_ready   (gout_ready),
    .wr_in_valid  (wr_in_valid),
    .wr_in_ready  (wr_in_ready),
    .wr_in_kind   (wr_in_kind),
    .wr_in_pix    (wr_in_pix),
    .wr_in_aux    (wr_in_aux),
    .inflight     (inflight),
    .sparse       (emit_sparse),
    .job_start    (job_start),
    .tile_begin   (queue_build),
    .state        (state),
    .instr        (instr),
    .fault        (u_sequencer.fault),
    .tile_area    (tile_area),
    .probe_count  (probe_count)
);

// Weights of every absorbed pixel, read out lane by lane for the winner.
module bw_tile_saes_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        scan,
    input wire        scan_last,
    input wire        scan_first,
    input wire [31:0] weight
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  real sum;
  real total;

  function automatic real value_of(input [31:0] w);
    real magnitude;
    begin
      if (w[30:23] == 8'd0) magnitude = w[22:0] * (2.0 ** -149);
      else magnitude = (8388608.0 + w[22:0]) * (2.0 ** ($signed({1'b0, w[30:23]}) - 150));
      value_of = w[31] ? -magnitude : magnitude;
    end
  endfunction
  bit finite;
  bit done;

  always @(posedge clk) begin
    done <= 1'b0;
    if (scan) begin
      total = (scan_first ? 0.0 : sum) + value_of(weight);
      sum <= total;
      if (scan_first) finite <= (weight[30:23] != 8'hFF);
      else if (weight[30:23] == 8'hFF) finite <= 1'b0;
      if (scan_last) done <= 1'b1;
    end
  end

  assert property (done && finite |-> (sum - 1.0 <= 2.0 ** -10) && (1.0 - sum <= 2.0 ** -10))
  else $error("weights sum to %f", sum);

endmodule

bind bw_tile_saes bw_tile_saes_chk u_saes_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .scan      (winner_scan),
    .scan_last (winner_scan && last_lane),
    .scan_first(winner_scan && lane == 4'd0),
    .weight    (rd_value)
);

// Shared operators and stage spacing of the pixel stream.
module bw_tile_stream_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       take,
    input wire [6:0] gap,
    input wire [6:0] frame,
    input wire       alias_push,
    input wire [5:0] alias_count
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  assert property (take |=> gap == frame - 7'd1)
  else $error("frame not restarted on a new pixel");
  assert property (alias_push |-> alias_count < 6'd32)
  else $error("alias queue overflow");

endmodule

bind bw_tile_saes bw_tile_stream_chk u_stream_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .take       (take),
    .gap        (gap),
    .frame      (frame),
    .alias_push (alias_push),
    .alias_count(alias_wr - alias_rd)
);

// Each position chain takes a pixel only when its halves are free.
module bw_tile_position_chk (
    input wire clk,
    input wire rst_n,
    input wire start,
    input wire front,
    input wire hand,
    input wire back
);

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  assert property (start |-> !front)
  else $error("position chain started during a back-projection");
  assert property (hand |-> !back)
  else $error("extrinsics handed a pixel while busy");

endmodule

bind bw_tile_position bw_tile_position_chk u_position_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .start(start),
    .front(front),
    .hand (hand),
    .back (back)
);

// A stream operation and a tile-level command never meet on one operator,
// and no two stages of the stream issue to one operator in the same cycle.
module bw_tile_lane_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        add_s,
    input wire        mul_s,
    input wire        fma_s,
    input wire        add_c,
    input wire        mul_c,
    input wire        fma_c,
    input wire [ 1:0] kernel_mul,
    input wire [ 1:0] kernel_fma,
    input wire [ 3:0] moment_add,
    input wire [ 8:0] moment_fma,
    input wire        add_done,
    input wire [12:0] add_dst,
    input wire        delta0_read,
    input wire        delta1_read,
    input wire        delta2_read,
    input wire        spatial_push,
    input wire [ 2:0] spatial_count,
    input wire        kernel_go
);

  `include "bw_tile.vh"

  default clocking cb @(posedge clk);
  endclocking
  default disable iff (!rst_n);

  assert property (!(add_s && add_c))
  else $error("adder taken by the stream and a command");
  assert property (!(mul_s && mul_c))
  else $error("multiplier taken by the stream and a command");
  assert property (!(fma_s && fma_c))
  else $error("fused multiply-add taken by the stream and a command");
  assert property ($onehot0(kernel_mul) && $onehot0(kernel_fma))
  else $error("two kernel operations on one operator");
  assert property (spatial_push |-> spatial_count != 3'd7 || kernel_go)
  else $error("spatial term ring overflow");
  assert property (kernel_go |-> spatial_count != 3'd0)
  else $error("kernel without a spatial term");
  assert property ($onehot0(moment_add) && $onehot0(moment_fma))
  else $error("two moment operations on one operator");

  // The next pixel's offsets land only after the second moments of the
  // pixel before have read them.
  wire [2:0] delta_write = {3{add_done}} & {
    add_dst == {6'd0, BW_TL_DL0 + 7'd2}, add_dst == {6'd0, BW_TL_DL0 + 7'd1}, add_dst == {6'd0, BW_TL_DL0}
  };

  wire [2:0] delta_read = {delta2_read, delta1_read, delta0_read};

  assert property ((delta_write & delta_read) == 3'd0)
  else $error("offset overwritten while the pixel before still reads it");

endmodule

bind bw_tile_lane bw_tile_lane_chk u_lane_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .add_s        (add_s),
    .mul_s        (mul_s),
    .fma_s        (fma_s),
    .add_c        (cmd_valid && cmd_op == 3'd0),
    .mul_c        (cmd_valid && cmd_op == 3'd1),
    .fma_c        (cmd_valid && cmd_op == 3'd2),
    .kernel_mul   ({spatial_t[S_SPATIAL-1], spatial_t[S_SCALE-1]}),
    .kernel_fma   ({kernel_go, level1 && kernel_t[K_OFFSET-1]}),
    .moment_add   ({moment_go, moment_t[2:0]}),
    .moment_fma   (moment_t[M_FIRST+1:M_ACCUM-1]),
    .add_done     (add_valid),
    .add_dst      (add_tag[AL-1]),
    .delta0_read  (|moment_t[M_ACCUM-2:AL]),
    .delta1_read  (|moment_t[M_ACCUM+1:AL+1]),
    .delta2_read  (|moment_t[M_ACCUM+3:AL+2]),
    .spatial_push (kmul_valid && spatial_t[S_SCALE+ML-1]),
    .spatial_count(spatial_wr - spatial_rd),
    .kernel_go    (kernel_go)
);
