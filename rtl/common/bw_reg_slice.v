// Full-throughput register slice with a skid entry.
module bw_reg_slice #(
    parameter W = 32
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire         in_valid,
    output wire         in_ready,
    input  wire [W-1:0] in_data,
    output wire         out_valid,
    input  wire         out_ready,
    output wire [W-1:0] out_data
);

  reg          alive;  // low in reset so nothing is taken
  reg          main_valid;
  reg  [W-1:0] main_data;
  reg          skid_valid;
  reg  [W-1:0] skid_data;

  wire         take = in_valid && in_ready;
  wire         drain = !main_valid || out_ready;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      alive <= 1'b0;
      main_valid <= 1'b0;
      skid_valid <= 1'b0;
    end else if (drain) begin
      alive <= 1'b1;
      main_valid <= skid_valid || take;
      skid_valid <= 1'b0;
    end else begin
      alive <= 1'b1;
      if (take) skid_valid <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (drain) main_data <= skid_valid ? skid_data : in_data;
    else if (take) skid_data <= in_data;
  end

  assign in_ready  = alive && !skid_valid;
  assign out_valid = main_valid;
  assign out_data  = main_data;

endmodule
