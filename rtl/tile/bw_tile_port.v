// Scratchpad lane of the tile scheduler: request arbiter, read tags and gather write queue.
module bw_tile_port (
    input  wire         clk,
    input  wire         rst_n,
    /* verilator lint_off SYMRSVDWORD */
    input  wire         abort,          // name fixed by the top level
    /* verilator lint_on SYMRSVDWORD */
    // requests of the sequencer
    input  wire         read_want,
    input  wire [  1:0] read_kind,
    input  wire [ 12:0] read_addr,
    input  wire [ 12:0] read_dest,
    input  wire         write_want,
    input  wire [ 12:0] write_addr,
    input  wire [511:0] write_data,
    output wire         read_fire,
    output wire         write_fire,
    // scratchpad
    output reg          spm_req_valid,
    input  wire         spm_req_ready,
    output reg          spm_req_write,
    output reg  [ 12:0] spm_req_addr,
    output reg  [511:0] spm_req_wdata,
    input  wire         spm_rsp_valid,
    input  wire [511:0] spm_rsp_data,
    // tagged read data
    output wire         rsp_valid,
    output wire [  1:0] rsp_kind,
    output wire [ 12:0] rsp_dest,
    output reg  [  2:0] inflight,       // reads taken and not yet returned
    output wire         queue_busy,     // a gather response is on its way to its write
    output wire         write_busy,     // a write is held for the scratchpad
    output wire         quiet           // no request held, read outstanding or write queued
);

  `include "bw_defs.vh"
  `include "bw_tile.vh"

  localparam WRITE_W = 13 + 512;
  localparam WRITE_DEPTH = 4;

  // READ TAGS
  // Read data returns exactly BW_SPM_RD_LAT cycles after the request, so the
  // tag of each read travels in a shift register of that length.
  reg [BW_SPM_RD_LAT-1:0] tag_valid;
  reg [1:0] tag_kind[0:BW_SPM_RD_LAT-1];
  reg [12:0] tag_dest[0:BW_SPM_RD_LAT-1];
  reg wq_out_ready;
  integer t;

  assign rsp_valid = spm_rsp_valid && tag_valid[BW_SPM_RD_LAT-1];
  assign rsp_kind  = tag_kind[BW_SPM_RD_LAT-1];
  assign rsp_dest  = tag_dest[BW_SPM_RD_LAT-1];

  // WRITE QUEUE
  wire wq_in_valid = rsp_valid && (rsp_kind == BW_TILE_READ_GATHER);
  // The read reservation keeps room for every response, so the queue is never full.
  /* verilator lint_off UNUSEDSIGNAL */
  wire wq_in_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire wq_out_valid;
  wire [WRITE_W-1:0] wq_out_data;
  wire [2:0] wq_count;
  wire room = ({1'b0, wq_count} + {1'b0, inflight}) < WRITE_DEPTH;

  bw_fifo #(
      .W    (WRITE_W),
      .DEPTH(WRITE_DEPTH)
  ) u_writes (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (wq_in_valid),
      .in_ready (wq_in_ready),
      .in_data  ({rsp_dest, spm_rsp_data}),
      .out_valid(wq_out_valid),
      .out_ready(wq_out_ready),
      .out_data (wq_out_data),
      .count    (wq_count)
  );

  // LANE ARBITER
  // Requests leave from registers, so the scratchpad sees no logic of the
  // sequencer. A beat that is not taken is held unchanged until it is.
  reg          fresh_valid;
  reg          fresh_write;
  reg          fresh_pop;
  reg  [ 12:0] fresh_addr;
  reg  [511:0] fresh_wdata;
  reg          hold;
  reg  [  1:0] hold_kind;
  reg  [ 12:0] hold_dest;
  wire         slot_free = !hold || spm_req_ready;
  wire         take = fresh_valid && slot_free;

  // Only a gather read needs room in the write queue for its data.
  wire         read_room = room || (read_kind != BW_TILE_READ_GATHER);

  always @(*) begin
    fresh_valid = 1'b0;
    fresh_write = 1'b0;
    fresh_pop   = 1'b0;
    fresh_addr  = read_addr;
    fresh_wdata = wq_out_data[511:0];
    if (wq_out_valid) begin
      fresh_valid = 1'b1;
      fresh_write = 1'b1;
      fresh_pop   = 1'b1;
      fresh_addr  = wq_out_data[524:512];
    end else if (write_want) begin
      fresh_valid = 1'b1;
      fresh_write = 1'b1;
      fresh_addr  = write_addr;
      fresh_wdata = write_data;
    end else if (read_want && read_room && !abort) begin
      fresh_valid = 1'b1;
    end
  end

  always @(*) begin
    spm_req_valid = hold;
    wq_out_ready  = take && fresh_pop;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) hold <= 1'b0;
    else if (take) hold <= 1'b1;
    else if (spm_req_ready) hold <= 1'b0;
  end

  always @(posedge clk) begin
    if (take) begin
      spm_req_write <= fresh_write;
      spm_req_addr  <= fresh_addr;
      spm_req_wdata <= fresh_wdata;
      hold_kind     <= read_kind;
      hold_dest     <= read_dest;
    end
  end

  assign read_fire  = take && !fresh_write;
  assign write_fire = take && fresh_write && !fresh_pop;
  wire spm_read = hold && !spm_req_write && spm_req_ready;

  // TAG LINE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid <= {BW_SPM_RD_LAT{1'b0}};
      inflight  <= 3'd0;
    end else begin
      tag_valid <= {tag_valid[BW_SPM_RD_LAT-2:0], spm_read};
      inflight  <= inflight + {2'd0, read_fire} - {2'd0, rsp_valid};
    end
  end

  always @(posedge clk) begin
    tag_kind[0] <= hold_kind;
    tag_dest[0] <= hold_dest;
    for (t = 1; t < BW_SPM_RD_LAT; t = t + 1) begin
      tag_kind[t] <= tag_kind[t-1];
      tag_dest[t] <= tag_dest[t-1];
    end
  end

  assign queue_busy = wq_out_valid || wq_in_valid;
  assign write_busy = hold && spm_req_write;
  assign quiet = (inflight == 3'd0) && !wq_out_valid && !hold;

endmodule
