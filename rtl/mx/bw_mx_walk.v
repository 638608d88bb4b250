// Loop counters over passes and input groups of one MAC array operation.
module bw_mx_walk #(
    parameter DIM = 32
) (
    clk,
    rst_n,
    cfg,
    start,
    stop,
    step,
    g,
    h,
    b,
    gi,
    ky,
    kx,
    s,
    first_grp,
    last_grp,
    last_pass,
    last_of_g,
    done
);

  `include "bw_mx.vh"

  localparam NH = 32 / DIM;

  input wire clk;
  input wire rst_n;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [BW_MX_CFG_W-1:0] cfg;  // shared operation bus, only the loop sizes are used
  /* verilator lint_on UNUSEDSIGNAL */
  input wire start;  // load the first group
  input wire stop;  // abort: end the walk so that nothing more is fetched
  input wire step;  // move to the next group
  output reg [3:0] g;  // output word
  output reg [1:0] h;  // channel part of the output word
  output reg [11:0] b;  // pixel block
  output reg [8:0] gi;  // group within the pass
  output reg [2:0] ky;
  output reg [2:0] kx;
  output reg [3:0] s;  // input word
  output wire first_grp;
  output wire last_grp;
  output wire last_pass;
  output wire last_of_g;  // last group of the last pass of output word g
  output reg done;

  wire [2:0] kxn = cfg[BW_MX_F_KXN+:3];
  wire [2:0] kyn = cfg[BW_MX_F_KYN+:3];
  wire [4:0] cw = cfg[BW_MX_F_CW+:5];
  wire [4:0] ow = cfg[BW_MX_F_OW+:5];
  wire [11:0] nb = cfg[BW_MX_F_NB+:12];
  wire [8:0] ng = cfg[BW_MX_F_NG+:9];

  wire s_end = ({1'b0, s} == cw - 5'd1);
  wire kx_end = (kx == kxn - 3'd1);
  wire ky_end = (ky == kyn - 3'd1);
  wire b_end = (b == nb - 12'd1);
  wire h_end = ({30'd0, h} == NH - 1);
  wire g_end = ({1'b0, g} == ow - 5'd1);

  assign first_grp = (gi == 9'd0);
  assign last_grp  = (gi == ng - 9'd1);
  assign last_pass = b_end && h_end && g_end;
  assign last_of_g = last_grp && b_end && h_end;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      g <= 4'd0;
      h <= 2'd0;
      b <= 12'd0;
      gi <= 9'd0;
      ky <= 3'd0;
      kx <= 3'd0;
      s <= 4'd0;
      done <= 1'b1;
    end else if (start) begin
      g <= 4'd0;
      h <= 2'd0;
      b <= 12'd0;
      gi <= 9'd0;
      ky <= 3'd0;
      kx <= 3'd0;
      s <= 4'd0;
      done <= 1'b0;
    end else if (stop) begin
      done <= 1'b1;
    end else if (step && !done) begin
      s <= s_end ? 4'd0 : s + 4'd1;
      if (s_end) begin
        kx <= kx_end ? 3'd0 : kx + 3'd1;
        if (kx_end) ky <= ky_end ? 3'd0 : ky + 3'd1;
      end
      if (last_grp) begin
        gi <= 9'd0;
        b  <= b_end ? 12'd0 : b + 12'd1;
        if (b_end) begin
          h <= h_end ? 2'd0 : h + 2'd1;
          if (h_end) begin
            g <= g + 4'd1;
            if (g_end) done <= 1'b1;
          end
        end
      end else begin
        gi <= gi + 9'd1;
      end
    end
  end

endmodule
