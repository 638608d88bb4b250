// Hamming distance and minimum tree of the depth-cache search.
module dcache_min #(
    parameter ENTRIES = 64
) (
    input wire                 clk,
    input wire                 in_valid,
    input wire [ENTRIES*7-1:0] in_vals,
    input wire [    31:0] sig_a,
    input wire [    31:0] sig_b
);

  localparam DW = 7;

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // DISTANCE
  wire [5:0] ones;
  reg  [5:0] ones_ref;
  integer    b;

  bw_popcount #(
      .W(32)
  ) u_count (
      .in   (sig_a ^ sig_b),
      .count(ones)
  );

  always @(*) begin
    ones_ref = 6'd0;
    for (b = 0; b < 32; b = b + 1) ones_ref = ones_ref + {5'd0, sig_a[b] != sig_b[b]};
    assert (ones == ones_ref);
  end

  // MINIMUM TREE
  wire          out_valid;
  wire [DW-1:0] out_min;
  wire [$clog2(ENTRIES)-1:0] out_idx;

  bw_min_tree #(
      .N     (ENTRIES),
      .DW    (DW),
      .STAGES(2)
  ) u_min (
      .clk      (clk),
      .rst_n    (rst_n),
      .en       (1'b1),
      .in_valid (in_valid),
      .in_vals  (in_vals),
      .out_valid(out_valid),
      .out_min  (out_min),
      .out_idx  (out_idx)
  );

  // The CAM runs the tree with en tied high, so inputs follow it two cycles behind.
  reg [ENTRIES*DW-1:0] vals_stage[0:1];
  reg [           1:0] valid_stage;

  always @(posedge clk) begin
    if (!rst_n) valid_stage <= 2'b00;
    else valid_stage <= {valid_stage[0], in_valid};
    vals_stage[0] <= in_vals;
    vals_stage[1] <= vals_stage[0];
  end

  wire    [ENTRIES*DW-1:0] seen = vals_stage[1];
  reg     [      DW-1:0] index_val;
  integer                j;

  always @(*) begin
    index_val = {DW{1'b1}};
    for (j = 0; j < ENTRIES; j = j + 1) if (out_idx == j) index_val = seen[j*DW+:DW];
  end

  always @(*) begin
    if (rst_n) begin
      assert (out_valid == valid_stage[1]);
      if (out_valid) begin
        assert (out_min == index_val);
        for (j = 0; j < ENTRIES; j = j + 1) begin
          assert (seen[j*DW+:DW] >= out_min);
          if (j < out_idx) assert (seen[j*DW+:DW] > out_min);
        end
      end
    end
  end

endmodule
