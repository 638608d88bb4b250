// Term table of the Wigner-D recurrence, bands 2 and 3.
module bw_ggu_wigner_rom (
    input  wire         band3,
    input  wire [  5:0] index,
    output reg  [103:0] terms,
    output reg  [143:0] coeffs
);

  always @(*) begin
    terms  = 104'd0;
    coeffs = 144'd0;
    case ({
      band3, index
    })
      7'd0: begin
        terms  = 104'h0000000000000a04511a985500;
        coeffs = 144'h000000000000080000000000000000000000;
      end
      7'd1: begin
        terms  = 104'h0000000000000000000284d4e0;
        coeffs = 144'h000000000000100000000000000000000000;
      end
      7'd2: begin
        terms  = 104'h0000000000000000000284f4e1;
        coeffs = 144'h0000000000000ddb3d742c26000000000000;
      end
      7'd3: begin
        terms  = 104'h000000000000000000028514e2;
        coeffs = 144'h000000000000100000000000000000000000;
      end
      7'd4: begin
        terms  = 104'h0000000000000b035122d81502;
        coeffs = 144'h000000000000080000000000000000000000;
      end
      7'd5: begin
        terms  = 104'h0000000000000a02d10e0c50a0;
        coeffs = 144'h000000000000080000000000080000000000;
      end
      7'd6: begin
        terms  = 104'h00000000000000000002847080;
        coeffs = 144'h000000000000100000000000100000000000;
      end
      7'd7: begin
        terms  = 104'h00000000000000000002849081;
        coeffs = 144'h0000000000000ddb3d742c260ddb3d742c26;
      end
      7'd8: begin
        terms  = 104'h0000000000000000000284b082;
        coeffs = 144'h000000000000100000000000100000000000;
      end
      7'd9: begin
        terms  = 104'h0000000000000b01d1164c10a2;
        coeffs = 144'h000000000000080000000000080000000000;
      end
      7'd10: begin
        terms  = 104'h0000002805440a64541a0cb0a3;
        coeffs = 144'h000000000000fb61962e9bf3093cd3a2c81a;
      end
      7'd11: begin
        terms  = 104'h000000000000000050829cd083;
        coeffs = 144'h000000000000f6c32c5d37e61279a7459033;
      end
      7'd12: begin
        terms  = 104'h000000000000000050869cf084;
        coeffs = 144'h000000000000f80000000000100000000000;
      end
      7'd13: begin
        terms  = 104'h0000000000000000508a9d1085;
        coeffs = 144'h000000000000f6c32c5d37e61279a7459033;
      end
      7'd14: begin
        terms  = 104'h0000002c01442b6354224c70a5;
        coeffs = 144'h000000000000fb61962e9bf3093cd3a2c81a;
      end
      7'd15: begin
        terms  = 104'h0000000000000a62d40e0d10a6;
        coeffs = 144'h000000000000080000000000080000000000;
      end
      7'd16: begin
        terms  = 104'h000000000000000000029c7086;
        coeffs = 144'h000000000000100000000000100000000000;
      end
      7'd17: begin
        terms  = 104'h000000000000000000029c9087;
        coeffs = 144'h0000000000000ddb3d742c260ddb3d742c26;
      end
      7'd18: begin
        terms  = 104'h000000000000000000029cb088;
        coeffs = 144'h000000000000100000000000100000000000;
      end
      7'd19: begin
        terms  = 104'h0000000000000b61d4164cd0a8;
        coeffs = 144'h000000000000080000000000080000000000;
      end
      7'd20: begin
        terms  = 104'h0000000000000b015902991506;
        coeffs = 144'h000000000000080000000000000000000000;
      end
      7'd21: begin
        terms  = 104'h00000000000000000002c414e6;
        coeffs = 144'h000000000000100000000000000000000000;
      end
      7'd22: begin
        terms  = 104'h00000000000000000002c434e7;
        coeffs = 144'h0000000000000ddb3d742c26000000000000;
      end
      7'd23: begin
        terms  = 104'h00000000000000000002c454e8;
        coeffs = 144'h000000000000100000000000000000000000;
      end
      7'd24: begin
        terms  = 104'h0000000000000a00590ad8d508;
        coeffs = 144'h000000000000080000000000000000000000;
      end
      7'd64: begin
        terms  = 104'h0000000000000a0c5152989500;
        coeffs = 144'h000000000000080000000000000000000000;
      end
      7'd65: begin
        terms  = 104'h000000000000000000028694e0;
        coeffs = 144'h00000000000013988e140921000000000000;
      end
      7'd66: begin
        terms  = 104'h0000000000000000000286b4e1;
        coeffs = 144'h0000000000000f7def58a7a7000000000000;
      end
      7'd67: begin
        terms  = 104'h0000000000000000000286d4e2;
        coeffs = 144'h0000000000000e9b1e8c246e000000000000;
      end
      7'd68: begin
        terms  = 104'h0000000000000000000286f4e3;
        coeffs = 144'h0000000000000f7def58a7a7000000000000;
      end
      7'd69: begin
        terms  = 104'h000000000000000000028714e4;
        coeffs = 144'h00000000000013988e140921000000000000;
      end
      7'd70: begin
        terms  = 104'h0000000000000b0a5162d81504;
        coeffs = 144'h000000000000080000000000000000000000;
      end
      7'd71: begin
        terms  = 104'h000000282744fa64d4160c90a0;
        coeffs = 144'h00000000000006882f5c030b06882f5c030b;
      end
      7'd72: begin
        terms  = 104'h000000000000000050be9cb080;
        coeffs = 144'h000000000000100000000000100000000000;
      end
      7'd73: begin
        terms  = 104'h000000000000000050c29cd081;
        coeffs = 144'h0000000000000ca62c1d6d2e0ca62c1d6d2e;
      end
      7'd74: begin
        terms  = 104'h000000000000000050c69cf082;
        coeffs = 144'h0000000000000becfa67baa30becfa67baa3;
      end
      7'd75: begin
        terms  = 104'h000000000000000050ca9d1083;
        coeffs = 144'h0000000000000ca62c1d6d2e0ca62c1d6d2e;
      end
      7'd76: begin
        terms  = 104'h000000000000000050ce9d3084;
        coeffs = 144'h000000000000100000000000100000000000;
      end
      7'd77: begin
        terms  = 104'h0000002c1f453b62d4264c10a4;
        coeffs = 144'h00000000000006882f5c030b06882f5c030b;
      end
      7'd78: begin
        terms  = 104'hd0c6953189900a07512a0d30a5;
        coeffs = 144'hfdef356ba5610727c9716ffb08432a516a7b;
      end
      7'd79: begin
        terms  = 104'h0000000000000d1a6382855085;
        coeffs = 144'hfaf0bb276dee1186f174f884143d13624849;
      end
      7'd80: begin
        terms  = 104'h0000000000000d1ae386857086;
        coeffs = 144'hfc00000000000ddb3d742c26100000000000;
      end
      7'd81: begin
        terms  = 104'h0000000000000d1b638a859087;
        coeffs = 144'hfc3a904440210d105eb806160f15beeeff7d;
      end
      7'd82: begin
        terms  = 104'h0000000000000d1be38e85b088;
        coeffs = 144'hfc00000000000ddb3d742c26100000000000;
      end
      7'd83: begin
        terms  = 104'h0000000000000d1c639285d089;
        coeffs = 144'hfaf0bb276dee1186f174f884143d13624849;
      end
      7'd84: begin
        terms  = 104'hc0a6963581904b05513a4cb0a9;
        coeffs = 144'hfdef356ba5610727c9716ffb08432a516a7b;
      end
      7'd85: begin
        terms  = 104'h0000002813445a69d43e0dd0aa;
        coeffs = 144'h000000000000faf0bb276dee08c378ba7c42;
      end
      7'd86: begin
        terms  = 104'h000000000000000050969df08a;
        coeffs = 144'h000000000000f39b4085e04715775c544ff2;
      end
      7'd87: begin
        terms  = 104'h0000000000000000509a9e108b;
        coeffs = 144'h000000000000f633b8f5fb6f10f876ccdf6d;
      end
      7'd88: begin
        terms  = 104'h0000000000000000509e9e308c;
        coeffs = 144'h000000000000f6c32c5d37e6100000000000;
      end
      7'd89: begin
        terms  = 104'h000000000000000050a29e508d;
        coeffs = 144'h000000000000f633b8f5fb6f10f876ccdf6d;
      end
      7'd90: begin
        terms  = 104'h000000000000000050a69e708e;
        coeffs = 144'h000000000000f39b4085e04715775c544ff2;
      end
      7'd91: begin
        terms  = 104'h0000002c0b449b67d44e4d50ae;
        coeffs = 144'h000000000000faf0bb276dee08c378ba7c42;
      end
      7'd92: begin
        terms  = 104'hc0261031b1914a67542a0e70af;
        coeffs = 144'hfdef356ba5610727c9716ffb08432a516a7b;
      end
      7'd93: begin
        terms  = 104'h0000000000000c1063d29d508f;
        coeffs = 144'hfaf0bb276dee1186f174f884143d13624849;
      end
      7'd94: begin
        terms  = 104'h0000000000000c10e3d69d7090;
        coeffs = 144'hfc00000000000ddb3d742c26100000000000;
      end
      7'd95: begin
        terms  = 104'h0000000000000c1163da9d9091;
        coeffs = 144'hfc3a904440210d105eb806160f15beeeff7d;
      end
      7'd96: begin
        terms  = 104'h0000000000000c11e3de9db092;
        coeffs = 144'hfc00000000000ddb3d742c26100000000000;
      end
      7'd97: begin
        terms  = 104'h0000000000000c1263e29dd093;
        coeffs = 144'hfaf0bb276dee1186f174f884143d13624849;
      end
      7'd98: begin
        terms  = 104'hd0061135a9918b65543a4df0b3;
        coeffs = 144'hfdef356ba5610727c9716ffb08432a516a7b;
      end
      7'd99: begin
        terms  = 104'h0000002c13645a69d43e0f10b4;
        coeffs = 144'h00000000000006882f5c030b06882f5c030b;
      end
      7'd100: begin
        terms  = 104'h000000000000000058969df094;
        coeffs = 144'h000000000000100000000000100000000000;
      end
      7'd101: begin
        terms  = 104'h0000000000000000589a9e1095;
        coeffs = 144'h0000000000000ca62c1d6d2e0ca62c1d6d2e;
      end
      7'd102: begin
        terms  = 104'h0000000000000000589e9e3096;
        coeffs = 144'h0000000000000becfa67baa30becfa67baa3;
      end
      7'd103: begin
        terms  = 104'h000000000000000058a29e5097;
        coeffs = 144'h0000000000000ca62c1d6d2e0ca62c1d6d2e;
      end
      7'd104: begin
        terms  = 104'h000000000000000058a69e7098;
        coeffs = 144'h000000000000100000000000100000000000;
      end
      7'd105: begin
        terms  = 104'h000000280b649b67d44e4e90b8;
        coeffs = 144'h00000000000006882f5c030b06882f5c030b;
      end
      7'd106: begin
        terms  = 104'h0000000000000b0259029b1514;
        coeffs = 144'h000000000000080000000000000000000000;
      end
      7'd107: begin
        terms  = 104'h00000000000000000002c414f4;
        coeffs = 144'h00000000000013988e140921000000000000;
      end
      7'd108: begin
        terms  = 104'h00000000000000000002c434f5;
        coeffs = 144'h0000000000000f7def58a7a7000000000000;
      end
      7'd109: begin
        terms  = 104'h00000000000000000002c454f6;
        coeffs = 144'h0000000000000e9b1e8c246e000000000000;
      end
      7'd110: begin
        terms  = 104'h00000000000000000002c474f7;
        coeffs = 144'h0000000000000f7def58a7a7000000000000;
      end
      7'd111: begin
        terms  = 104'h00000000000000000002c494f8;
        coeffs = 144'h00000000000013988e140921000000000000;
      end
      7'd112: begin
        terms  = 104'h0000000000000a005912da9518;
        coeffs = 144'h000000000000080000000000000000000000;
      end
      default: begin
        terms  = 104'd0;
        coeffs = 144'd0;
      end
    endcase
  end

endmodule
