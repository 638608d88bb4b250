// Walks the planes and rows of one DMA operation and emits one run per row.
module bw_dma_walk (
    input clk,
    input rst_n,
    input stop,

    input op_valid,
    output op_ready,
    input [2:0] op_tag,
    input [39:0] op_base,
    input [32:0] op_limit_len,
    input op_block,
    input op_table,
    input [4:0] op_sx,
    input [11:0] op_sy,
    input [9:0] op_sz,
    input [13:0] op_xcnt,
    input [7:0] op_ycnt,
    input [2:0] op_zcnt,
    input [11:0] op_dy,
    input [11:0] op_dz,
    input [12:0] op_spm_base,
    input [12:0] op_spm_len,

    output run_valid,
    input run_ready,
    output [181:0] run_desc,
    output busy
);

  // The shared include files define more names than this unit uses.
  `include "bw_dma.vh"

  localparam ROOM_W = 36;  // signed, the range length is 32 bits

  // OPERATION STATE
  reg active;
  reg [2:0] tag;
  reg block;
  reg table_op;
  reg [4:0] sx;
  reg [11:0] sy;
  reg [9:0] sz;
  reg [13:0] xcnt;
  reg [7:0] ycnt;
  reg [11:0] dy;
  reg [11:0] dz;
  reg [12:0] spm_base;
  reg [12:0] spm_len;
  reg [7:0] row_last;
  reg [2:0] plane_last;

  // POSITION
  reg [7:0] row;
  reg [2:0] plane;
  reg [BW_DMA_XAW-1:0] row_addr;
  reg [BW_DMA_XAW-1:0] plane_addr;
  reg [BW_DMA_WA_W-1:0] row_spm;
  reg [BW_DMA_WA_W-1:0] plane_spm;
  reg [ROOM_W-1:0] room_row;
  reg [ROOM_W-1:0] room_plane;

  wire row_wrap = (row == row_last);
  wire op_last_run = row_wrap && (plane == plane_last);

  wire [BW_DMA_XAW-1:0] row_step = {{(BW_DMA_XAW - 18) {1'b0}}, dy, 6'd0};
  wire [BW_DMA_XAW-1:0] plane_step = {{(BW_DMA_XAW - 21) {1'b0}}, dz, 9'd0};
  wire [BW_DMA_WA_W-1:0] spm_row_step = block ? {{(BW_DMA_WA_W - 13) {1'b0}}, sy, 1'b0} :
      {{(BW_DMA_WA_W - 12) {1'b0}}, sy};
  wire [BW_DMA_WA_W-1:0] plane_next_spm = plane_spm + {{(BW_DMA_WA_W - 10) {1'b0}}, sz};
  wire [BW_DMA_XAW-1:0] plane_next_addr = plane_addr + plane_step;

  // RUN LENGTH AND IN-RANGE BYTES
  wire [BW_DMA_LEN_W-1:0] run_len = block ? {dy, 6'd0} : {4'd0, xcnt} + 1'b1;
  // Bytes left in the declared range from the row start, kept by subtracting
  // the same steps as the address to avoid a wide subtract on the run path.
  wire room_neg = room_row[ROOM_W-1];
  wire room_big = (room_row[ROOM_W-2:BW_DMA_LEN_W] != 0);
  wire [BW_DMA_LEN_W-1:0] room_len = room_neg ? {BW_DMA_LEN_W{1'b0}} :
      (room_big || room_row[BW_DMA_LEN_W-1:0] > run_len) ? run_len : room_row[BW_DMA_LEN_W-1:0];
  wire [ROOM_W-1:0] room_next_plane = room_plane - plane_step[ROOM_W-1:0];
  wire [8:0] first_row = block ? {row, 1'b0} : {1'b0, row};

  assign op_ready = !active && !stop;
  assign run_valid = active && !stop;
  assign busy = active;

  assign run_desc = {
    tag,
    op_last_run,
    row_addr,
    run_len,
    room_len,
    row_spm,
    first_row,
    block,
    table_op,
    sx,
    sy,
    xcnt,
    ycnt,
    spm_base,
    spm_len
  };

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active <= 1'b0;
    end else if (stop) begin
      active <= 1'b0;
    end else if (!active) begin
      active <= op_valid;
    end else if (run_ready && op_last_run) begin
      active <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!active && op_valid) begin
      tag <= op_tag;
      room_row <= {{(ROOM_W - 33) {1'b0}}, op_limit_len};
      room_plane <= {{(ROOM_W - 33) {1'b0}}, op_limit_len};
      block <= op_block;
      table_op <= op_table;
      sx <= op_sx;
      sy <= op_sy;
      sz <= op_sz;
      xcnt <= op_xcnt;
      ycnt <= op_ycnt;
      dy <= op_dy;
      dz <= op_dz;
      spm_base <= op_spm_base;
      spm_len <= op_spm_len;
      row_last <= op_block ? {1'b0, op_ycnt[7:1]} : op_ycnt;
      plane_last <= op_zcnt;
      row <= 8'd0;
      plane <= 3'd0;
      row_addr <= {2'd0, op_base};
      plane_addr <= {2'd0, op_base};
      row_spm <= {{(BW_DMA_WA_W - 13) {1'b0}}, op_spm_base};
      plane_spm <= {{(BW_DMA_WA_W - 13) {1'b0}}, op_spm_base};
    end else if (active && run_ready) begin
      if (row_wrap) begin
        row <= 8'd0;
        plane <= plane + 1'b1;
        row_addr <= plane_next_addr;
        plane_addr <= plane_next_addr;
        row_spm <= plane_next_spm;
        plane_spm <= plane_next_spm;
        room_row <= room_next_plane;
        room_plane <= room_next_plane;
      end else begin
        row <= row + 1'b1;
        row_addr <= row_addr + row_step;
        row_spm <= row_spm + spm_row_step;
        room_row <= room_row - row_step[ROOM_W-1:0];
      end
    end
  end

endmodule
