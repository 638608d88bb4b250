// In-order queue taking and giving up to two entries a cycle, with flush, held in four RAM banks.
module bw_ggu_pair_queue #(
    parameter W = 64
) (
    input  wire           clk,
    input  wire           rst_n,
    input  wire           flush,
    input  wire [    1:0] push,       // push[1] only with push[0]
    input  wire [2*W-1:0] push_data,
    output wire [    3:0] count,
    output wire [    1:0] out_valid,  // out_valid[1] only with out_valid[0]
    input  wire [    1:0] pop,        // pop[1] only with pop[0], each only when valid
    output wire [2*W-1:0] out_data
);

  // Entry e lives in bank e[1:0], row e[2], so any two neighbouring entries
  // are in different banks and each bank of two entries stays small.
  reg  [2:0] head;
  reg  [2:0] tail;
  reg  [3:0] used;
  reg  [1:0] last_pushes;
  reg  [1:0] head_bank;

  wire [1:0] pushes = {1'b0, push[0]} + {1'b0, push[1]};
  wire [1:0] pops = {1'b0, pop[0]} + {1'b0, pop[1]};
  wire [2:0] next_head = head + {1'b0, pops};
  wire       next_second_row = next_head[2] ^ (next_head[1:0] == 2'd3);
  wire [2:0] second = tail + 3'd1;
  wire [3:0] visible = used - {2'd0, last_pushes};

  // An entry can be read in the cycle after its write and leaves one cycle
  // later, so the entries of the last cycle's pushes are not yet visible.
  assign count     = used;
  assign out_valid = {visible > 4'd1, visible != 4'd0};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      head        <= 3'd0;
      tail        <= 3'd0;
      used        <= 4'd0;
      last_pushes <= 2'd0;
      head_bank   <= 2'd0;
    end else if (flush) begin
      head        <= 3'd0;
      tail        <= 3'd0;
      used        <= 4'd0;
      last_pushes <= 2'd0;
      head_bank   <= 2'd0;
    end else begin
      head        <= next_head;
      tail        <= tail + {1'b0, pushes};
      used        <= used + {2'd0, pushes} - {2'd0, pops};
      last_pushes <= pushes;
      head_bank   <= next_head[1:0];
    end
  end

  // BANKS
  wire [W-1:0] bank_data[0:3];

  genvar bank;
  generate
    for (bank = 0; bank < 4; bank = bank + 1) begin : g_bank
      wire first_here = push[0] && (tail[1:0] == bank);
      wire second_here = push[1] && (second[1:0] == bank);
      wire read_row = (next_head[1:0] == bank) ? next_head[2] : next_second_row;

      bw_ram_1r1w #(
          .DEPTH(2),
          .WIDTH(W)
      ) u_ram (
          .clk    (clk),
          .wr_en  (first_here || second_here),
          .wr_addr(first_here ? tail[2] : second[2]),
          .wr_data(first_here ? push_data[0+:W] : push_data[W+:W]),
          .rd_en  (1'b1),
          .rd_addr(read_row),
          .rd_data(bank_data[bank])
      );
    end
  endgenerate

  assign out_data = {bank_data[head_bank+2'd1], bank_data[head_bank]};

endmodule
