// Quotients of the quadratic forms by the norm, three restoring steps a cycle.
module bw_ggu_div (
    input  wire         clk,
    input  wire         en,
    input  wire [  3:0] phase,
    input  wire [773:0] forms,
    input  wire [ 83:0] norm,
    output wire [431:0] quotient  // 9 x Q44
);

  genvar i;
  generate
    for (i = 0; i < 9; i = i + 1) begin : g_div
      wire signed [85:0] form = forms[86*i+:86];
      wire        [84:0] magnitude = form[85] ? -form[84:0] : form[84:0];
      reg         [84:0] remainder;
      reg         [44:0] bits;
      reg         [84:0] step_rem                                        [0:3];
      reg         [ 2:0] step_bit;
      integer            k;

      // THREE STEPS
      always @(*) begin
        step_rem[0] = (phase == 4'd0) ? magnitude : remainder;
        for (k = 0; k < 3; k = k + 1) begin
          step_bit[2-k] = (step_rem[k] >= {1'b0, norm});
          step_rem[k+1] = (step_bit[2-k] ? step_rem[k] - {1'b0, norm} : step_rem[k]) << 1;
        end
      end

      always @(posedge clk) begin
        if (en) begin
          remainder <= step_rem[3];
          bits      <= {bits[41:0], step_bit};
        end
      end

      // ROUND HALF AWAY AT 2^-44
      /* verilator lint_off UNUSEDSIGNAL */
      wire [47:0] floor47 = {
        bits, step_bit
      };  // the two lowest quotient bits do not change the rounding
      /* verilator lint_on UNUSEDSIGNAL */
      wire [44:0] floor44 = floor47[47:3];
      wire half = floor47[2];
      wire [45:0] rounded = {1'b0, floor44} + {45'd0, half};
      wire [47:0] signed_value = form[85] ? -{2'b00, rounded} : {2'b00, rounded};

      assign quotient[48*i+:48] = signed_value;
    end
  endgenerate

endmodule
