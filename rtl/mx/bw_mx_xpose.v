// Transpose of DIM words of 32 lanes into 32 words of DIM lanes through skewed flop banks.
module bw_mx_xpose #(
    parameter DIM  = 32,
    parameter TAGW = 4
) (
    clk,
    rst_n,
    clear,
    in_valid,
    in_last,
    in_tag,
    in_data,
    start_ok,
    head_tag,
    out_valid,
    out_c,
    out_tag,
    out_data,
    slot_free,
    busy
);

  `include "bw_defs.vh"

  localparam NH = 32 / DIM;  // lanes of one bank entry
  localparam IW = (DIM > 1) ? $clog2(DIM) : 1;
  localparam BW = NH * 16;
  localparam VW = DIM * 16;
  // A buffer is handed back eight readout cycles before its end. The first word of the next
  // slot takes at least seven cycles from the fetch to this input, so it lands after the last
  // read of the buffer.
  localparam [4:0] FREE_AT = 5'd23;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire in_valid;
  input wire in_last;  // word DIM-1 of a slot
  input wire [TAGW-1:0] in_tag;
  input wire [BW_SPM_DW-1:0] in_data;
  input wire start_ok;  // the slot at the head may start its readout
  output wire [TAGW-1:0] head_tag;
  output reg out_valid;
  output reg [4:0] out_c;
  output reg [TAGW-1:0] out_tag;
  output reg [VW-1:0] out_data;
  output wire slot_free;
  output wire busy;

  // WRITE SIDE
  reg [IW-1:0] wr_i;
  reg wr_buf;
  reg [1:0] ready;
  reg [TAGW-1:0] slot_tag[0:1];

  // READ SIDE
  reg rd_buf;
  reg [4:0] rd_c;
  wire reading = ready[rd_buf] && ((rd_c != 5'd0) || start_ok);
  wire rd_end = reading && (rd_c == 5'd31);
  wire [IW-1:0] rd_shift = rd_c[IW-1:0];
  wire [4:0] rd_h = (NH > 1) ? (rd_c >> IW) : 5'd0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_i   <= {IW{1'b0}};
      wr_buf <= 1'b0;
      ready  <= 2'b00;
      rd_buf <= 1'b0;
      rd_c   <= 5'd0;
    end else if (clear) begin
      wr_i   <= {IW{1'b0}};
      wr_buf <= 1'b0;
      ready  <= 2'b00;
      rd_buf <= 1'b0;
      rd_c   <= 5'd0;
    end else begin
      if (in_valid) begin
        wr_i <= in_last ? {IW{1'b0}} : wr_i + 1'b1;
        if (in_last) wr_buf <= !wr_buf;
      end
      if (reading) begin
        rd_c <= rd_c + 5'd1;
        if (rd_end) rd_buf <= !rd_buf;
      end
      if (in_valid && in_last) ready[wr_buf] <= 1'b1;
      if (rd_end) ready[rd_buf] <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (in_valid && in_last) slot_tag[wr_buf] <= in_tag;
  end

  assign slot_free = reading && (rd_c == FREE_AT);
  assign head_tag  = slot_tag[rd_buf];

  // SKEWED BANKS
  // Lane c = h * DIM + c' of word i sits in bank (c' + i) mod DIM at entry i.
  reg [VW-1:0] bank_out;

  genvar b, h;
  generate
    for (b = 0; b < DIM; b = b + 1) begin : g_bank
      wire [BW-1:0] write_entry;
      for (h = 0; h < NH; h = h + 1) begin : g_part
        wire [2*VW-1:0] part_twice = {in_data[h*VW+:VW], in_data[h*VW+:VW]};
        /* verilator lint_off UNUSEDSIGNAL */
        wire [2*VW-1:0] part_rot = part_twice << (wr_i * 16);  // one lane of the upper copy is kept
        /* verilator lint_on UNUSEDSIGNAL */
        assign write_entry[h*16+:16] = part_rot[VW+b*16+:16];
      end

      reg [BW-1:0] entries[0:2*DIM-1];

      always @(posedge clk) begin
        if (in_valid) entries[{wr_buf, wr_i}] <= write_entry;
      end

      wire [IW-1:0] rd_i = b[IW-1:0] - rd_shift;
      wire [BW-1:0] rd_entry = entries[{rd_buf, rd_i}];

      always @(posedge clk) bank_out[b*16+:16] <= rd_entry[rd_h*16+:16];
    end
  endgenerate

  // READOUT
  reg s1_valid;
  reg [4:0] s1_c;
  reg [TAGW-1:0] s1_tag;
  wire [2*VW-1:0] s1_twice = {bank_out, bank_out};
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*VW-1:0] s1_rot = s1_twice >> (s1_c[IW-1:0] * 16);  // the lower copy is the result
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      s1_valid  <= reading && !clear;
      out_valid <= s1_valid && !clear;
    end
  end

  always @(posedge clk) begin
    s1_c <= rd_c;
    s1_tag <= slot_tag[rd_buf];
    out_c <= s1_c;
    out_tag <= s1_tag;
    out_data <= s1_rot[VW-1:0];
  end

  assign busy = (|ready) || s1_valid || out_valid || (wr_i != {IW{1'b0}});

endmodule
