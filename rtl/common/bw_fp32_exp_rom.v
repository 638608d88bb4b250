// Exponential tables 2^(j/64) and 2^(j/4096) - 1 in 2.30 fixed point.
module bw_fp32_exp_rom (
    input  wire [ 5:0] coarse_index,
    input  wire [ 5:0] fine_index,
    output reg  [30:0] coarse,
    output reg  [23:0] fine
);

  always @(*) begin
    case (coarse_index)
      6'd0:  coarse = 31'h40000000;
      6'd1:  coarse = 31'h40B268FA;
      6'd2:  coarse = 31'h4166C34C;
      6'd3:  coarse = 31'h421D1462;
      6'd4:  coarse = 31'h42D561B4;
      6'd5:  coarse = 31'h438FB0CB;
      6'd6:  coarse = 31'h444C0740;
      6'd7:  coarse = 31'h450A6ABB;
      6'd8:  coarse = 31'h45CAE0F2;
      6'd9:  coarse = 31'h468D6FAE;
      6'd10: coarse = 31'h47521CC6;
      6'd11: coarse = 31'h4818EE22;
      6'd12: coarse = 31'h48E1E9BA;
      6'd13: coarse = 31'h49AD1598;
      6'd14: coarse = 31'h4A7A77D4;
      6'd15: coarse = 31'h4B4A169C;
      6'd16: coarse = 31'h4C1BF829;
      6'd17: coarse = 31'h4CF022CA;
      6'd18: coarse = 31'h4DC69CDD;
      6'd19: coarse = 31'h4E9F6CD4;
      6'd20: coarse = 31'h4F7A9930;
      6'd21: coarse = 31'h50582888;
      6'd22: coarse = 31'h51382182;
      6'd23: coarse = 31'h521A8AD7;
      6'd24: coarse = 31'h52FF6B55;
      6'd25: coarse = 31'h53E6C9DA;
      6'd26: coarse = 31'h54D0AD5A;
      6'd27: coarse = 31'h55BD1CDB;
      6'd28: coarse = 31'h56AC1F75;
      6'd29: coarse = 31'h579DBC57;
      6'd30: coarse = 31'h5891FAC1;
      6'd31: coarse = 31'h5988E209;
      6'd32: coarse = 31'h5A82799A;
      6'd33: coarse = 31'h5B7EC8F2;
      6'd34: coarse = 31'h5C7DD7A4;
      6'd35: coarse = 31'h5D7FAD59;
      6'd36: coarse = 31'h5E8451D0;
      6'd37: coarse = 31'h5F8BCCDB;
      6'd38: coarse = 31'h60962665;
      6'd39: coarse = 31'h61A3666D;
      6'd40: coarse = 31'h62B39509;
      6'd41: coarse = 31'h63C6BA64;
      6'd42: coarse = 31'h64DCDEC3;
      6'd43: coarse = 31'h65F60A7F;
      6'd44: coarse = 31'h6712460B;
      6'd45: coarse = 31'h683199ED;
      6'd46: coarse = 31'h69540EC9;
      6'd47: coarse = 31'h6A79AD56;
      6'd48: coarse = 31'h6BA27E65;
      6'd49: coarse = 31'h6CCE8AE1;
      6'd50: coarse = 31'h6DFDDBCC;
      6'd51: coarse = 31'h6F307A41;
      6'd52: coarse = 31'h70666F76;
      6'd53: coarse = 31'h719FC4B9;
      6'd54: coarse = 31'h72DC8374;
      6'd55: coarse = 31'h741CB528;
      6'd56: coarse = 31'h75606374;
      6'd57: coarse = 31'h76A7980F;
      6'd58: coarse = 31'h77F25CCE;
      6'd59: coarse = 31'h7940BB9E;
      6'd60: coarse = 31'h7A92BE8B;
      6'd61: coarse = 31'h7BE86FBA;
      6'd62: coarse = 31'h7D41D96E;
      6'd63: coarse = 31'h7E9F0606;
    endcase
    case (fine_index)
      6'd0:  fine = 24'h000000;
      6'd1:  fine = 24'h02C5D8;
      6'd2:  fine = 24'h058BCE;
      6'd3:  fine = 24'h0851E4;
      6'd4:  fine = 24'h0B1818;
      6'd5:  fine = 24'h0DDE6A;
      6'd6:  fine = 24'h10A4DC;
      6'd7:  fine = 24'h136B6C;
      6'd8:  fine = 24'h16321B;
      6'd9:  fine = 24'h18F8E9;
      6'd10: fine = 24'h1BBFD6;
      6'd11: fine = 24'h1E86E2;
      6'd12: fine = 24'h214E0C;
      6'd13: fine = 24'h241555;
      6'd14: fine = 24'h26DCBD;
      6'd15: fine = 24'h29A444;
      6'd16: fine = 24'h2C6BE9;
      6'd17: fine = 24'h2F33AE;
      6'd18: fine = 24'h31FB91;
      6'd19: fine = 24'h34C393;
      6'd20: fine = 24'h378BB4;
      6'd21: fine = 24'h3A53F4;
      6'd22: fine = 24'h3D1C53;
      6'd23: fine = 24'h3FE4D0;
      6'd24: fine = 24'h42AD6D;
      6'd25: fine = 24'h457628;
      6'd26: fine = 24'h483F02;
      6'd27: fine = 24'h4B07FB;
      6'd28: fine = 24'h4DD113;
      6'd29: fine = 24'h509A4A;
      6'd30: fine = 24'h5363A0;
      6'd31: fine = 24'h562D14;
      6'd32: fine = 24'h58F6A8;
      6'd33: fine = 24'h5BC05A;
      6'd34: fine = 24'h5E8A2C;
      6'd35: fine = 24'h61541C;
      6'd36: fine = 24'h641E2B;
      6'd37: fine = 24'h66E85A;
      6'd38: fine = 24'h69B2A7;
      6'd39: fine = 24'h6C7D13;
      6'd40: fine = 24'h6F479E;
      6'd41: fine = 24'h721248;
      6'd42: fine = 24'h74DD11;
      6'd43: fine = 24'h77A7F9;
      6'd44: fine = 24'h7A7300;
      6'd45: fine = 24'h7D3E25;
      6'd46: fine = 24'h80096A;
      6'd47: fine = 24'h82D4CE;
      6'd48: fine = 24'h85A051;
      6'd49: fine = 24'h886BF3;
      6'd50: fine = 24'h8B37B4;
      6'd51: fine = 24'h8E0393;
      6'd52: fine = 24'h90CF92;
      6'd53: fine = 24'h939BB0;
      6'd54: fine = 24'h9667ED;
      6'd55: fine = 24'h993449;
      6'd56: fine = 24'h9C00C4;
      6'd57: fine = 24'h9ECD5E;
      6'd58: fine = 24'hA19A17;
      6'd59: fine = 24'hA466EF;
      6'd60: fine = 24'hA733E6;
      6'd61: fine = 24'hAA00FD;
      6'd62: fine = 24'hACCE32;
      6'd63: fine = 24'hAF9B86;
    endcase
  end

endmodule
