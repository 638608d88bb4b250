// Scratchpad word sequence of one run, with padding and range flags.
module bw_dma_wgen (
    input clk,
    input rst_n,

    input load,
    input [181:0] run_desc,
    input step,

    output [23:0] word_addr,
    output [13:0] word_index,
    output word_pad,
    output word_outside,
    output [6:0] word_bytes,
    output word_last
);

  // The shared include files define more names than this unit uses.
  `include "bw_dma.vh"

  wire [23:0] load_spm = run_desc[BW_RUN_SPM+:24];
  wire [17:0] load_len = run_desc[BW_RUN_LEN+:18];

  reg block;
  reg [4:0] sx;
  reg [11:0] sy;
  reg [13:0] xcnt;
  reg [8:0] ycnt;
  reg [23:0] range_lo;
  reg [23:0] range_hi;

  reg [23:0] addr;
  reg [23:0] group_addr;
  reg [1:0] lane;
  reg half;
  reg [13:0] col;
  reg [8:0] row;
  reg [13:0] index;
  reg [18:0] bytes_left;
  reg [12:0] words_left;

  wire [23:0] sx_ext = {19'd0, sx};
  wire [23:0] sy_ext = {12'd0, sy};
  wire lane_wrap = block && (lane == 2'd3);

  assign word_addr = addr;
  assign word_index = index;
  assign word_pad = block && ((col > xcnt) || (row > ycnt));
  assign word_outside = (addr < range_lo) || (addr >= range_hi);
  assign word_bytes = (bytes_left > 19'd64) ? 7'd64 : bytes_left[6:0];
  assign word_last = (words_left == 13'd0);

  // SEQUENCE STATE
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lane <= 2'd0;
      half <= 1'b0;
    end else if (load) begin
      lane <= 2'd0;
      half <= 1'b0;
    end else if (step && block) begin
      lane <= lane + 1'b1;
      if (lane == 2'd3) half <= !half;
    end
  end

  always @(posedge clk) begin
    if (load) begin
      block <= run_desc[BW_RUN_BLOCK];
      sx <= run_desc[BW_RUN_SX+:5];
      sy <= run_desc[BW_RUN_SY+:12];
      xcnt <= run_desc[BW_RUN_XCNT+:14];
      ycnt <= {1'b0, run_desc[BW_RUN_YCNT+:8]};
      range_lo <= {11'd0, run_desc[BW_RUN_SBASE+:13]};
      range_hi <= {11'd0, run_desc[BW_RUN_SBASE+:13]} + {11'd0, run_desc[BW_RUN_SLEN+:13]};
      addr <= load_spm;
      group_addr <= load_spm;
      col <= 14'd0;
      row <= run_desc[BW_RUN_ROW+:9];
      index <= 14'd0;
      bytes_left <= {1'b0, load_len};
      words_left <= load_len[18-1:6] + (load_len[5:0] != 0) - 1'b1;
    end else if (step) begin
      index <= index + 1'b1;
      bytes_left <= (bytes_left > 19'd64) ? bytes_left - 19'd64 : 19'd0;
      words_left <= words_left - 1'b1;
      if (!block) begin
        addr <= addr + sx_ext;
      end else if (!lane_wrap) begin
        addr <= addr + sx_ext;
        col  <= col + 1'b1;
      end else if (!half) begin
        addr <= group_addr + sy_ext;
        col  <= col - 14'd3;
        row  <= row + 1'b1;
      end else begin
        addr <= group_addr + {sx_ext[21:0], 2'b00};
        group_addr <= group_addr + {sx_ext[21:0], 2'b00};
        col <= col + 1'b1;
        row <= row - 1'b1;
      end
    end
  end

endmodule
