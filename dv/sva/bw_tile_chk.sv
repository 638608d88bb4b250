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
    input wire [  2:0] inflight
);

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
  assert property (gout_ready |-> wr_in_ready)
  else $error("result taken without the writer taking it");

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
    .inflight     (inflight)
);
