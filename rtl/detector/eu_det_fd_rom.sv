// Fractional-delay taps of the fine timing, written by gen_fd_rom.py.
module eu_det_fd_rom (
    input  logic        [ 3:0] phase_i,
    input  logic        [ 2:0] tap_i,
    output logic signed [15:0] coef_o
);

  always_comb begin
    unique case ({
      phase_i, tap_i
    })
      7'd0: coef_o = 16'sd0;
      7'd1: coef_o = 16'sd0;
      7'd2: coef_o = 16'sd0;
      7'd3: coef_o = 16'sd16384;
      7'd4: coef_o = 16'sd0;
      7'd5: coef_o = 16'sd0;
      7'd6: coef_o = 16'sd0;
      7'd7: coef_o = 16'sd0;
      7'd8: coef_o = -16'sd19;
      7'd9: coef_o = 16'sd156;
      7'd10: coef_o = -16'sd716;
      7'd11: coef_o = 16'sd16262;
      7'd12: coef_o = 16'sd866;
      7'd13: coef_o = -16'sd192;
      7'd14: coef_o = 16'sd26;
      7'd15: coef_o = 16'sd0;
      7'd16: coef_o = -16'sd31;
      7'd17: coef_o = 16'sd275;
      7'd18: coef_o = -16'sd1280;
      7'd19: coef_o = 16'sd15901;
      7'd20: coef_o = 16'sd1875;
      7'd21: coef_o = -16'sd416;
      7'd22: coef_o = 16'sd61;
      7'd23: coef_o = 16'sd0;
      7'd24: coef_o = -16'sd38;
      7'd25: coef_o = 16'sd358;
      7'd26: coef_o = -16'sd1694;
      7'd27: coef_o = 16'sd15312;
      7'd28: coef_o = 16'sd3012;
      7'd29: coef_o = -16'sd666;
      7'd30: coef_o = 16'sd102;
      7'd31: coef_o = -16'sd1;
      7'd32: coef_o = -16'sd40;
      7'd33: coef_o = 16'sd407;
      7'd34: coef_o = -16'sd1968;
      7'd35: coef_o = 16'sd14514;
      7'd36: coef_o = 16'sd4258;
      7'd37: coef_o = -16'sd935;
      7'd38: coef_o = 16'sd150;
      7'd39: coef_o = -16'sd3;
      7'd40: coef_o = -16'sd38;
      7'd41: coef_o = 16'sd427;
      7'd42: coef_o = -16'sd2111;
      7'd43: coef_o = 16'sd13531;
      7'd44: coef_o = 16'sd5589;
      7'd45: coef_o = -16'sd1210;
      7'd46: coef_o = 16'sd202;
      7'd47: coef_o = -16'sd7;
      7'd48: coef_o = -16'sd34;
      7'd49: coef_o = 16'sd422;
      7'd50: coef_o = -16'sd2141;
      7'd51: coef_o = 16'sd12392;
      7'd52: coef_o = 16'sd6976;
      7'd53: coef_o = -16'sd1478;
      7'd54: coef_o = 16'sd257;
      7'd55: coef_o = -16'sd11;
      7'd56: coef_o = -16'sd28;
      7'd57: coef_o = 16'sd398;
      7'd58: coef_o = -16'sd2073;
      7'd59: coef_o = 16'sd11130;
      7'd60: coef_o = 16'sd8385;
      7'd61: coef_o = -16'sd1723;
      7'd62: coef_o = 16'sd310;
      7'd63: coef_o = -16'sd16;
      7'd64: coef_o = -16'sd22;
      7'd65: coef_o = 16'sd359;
      7'd66: coef_o = -16'sd1928;
      7'd67: coef_o = 16'sd9783;
      7'd68: coef_o = 16'sd9783;
      7'd69: coef_o = -16'sd1928;
      7'd70: coef_o = 16'sd359;
      7'd71: coef_o = -16'sd22;
      7'd72: coef_o = -16'sd16;
      7'd73: coef_o = 16'sd310;
      7'd74: coef_o = -16'sd1723;
      7'd75: coef_o = 16'sd8385;
      7'd76: coef_o = 16'sd11130;
      7'd77: coef_o = -16'sd2073;
      7'd78: coef_o = 16'sd398;
      7'd79: coef_o = -16'sd28;
      7'd80: coef_o = -16'sd11;
      7'd81: coef_o = 16'sd257;
      7'd82: coef_o = -16'sd1478;
      7'd83: coef_o = 16'sd6976;
      7'd84: coef_o = 16'sd12392;
      7'd85: coef_o = -16'sd2141;
      7'd86: coef_o = 16'sd422;
      7'd87: coef_o = -16'sd34;
      7'd88: coef_o = -16'sd7;
      7'd89: coef_o = 16'sd202;
      7'd90: coef_o = -16'sd1210;
      7'd91: coef_o = 16'sd5589;
      7'd92: coef_o = 16'sd13531;
      7'd93: coef_o = -16'sd2111;
      7'd94: coef_o = 16'sd427;
      7'd95: coef_o = -16'sd38;
      7'd96: coef_o = -16'sd3;
      7'd97: coef_o = 16'sd150;
      7'd98: coef_o = -16'sd935;
      7'd99: coef_o = 16'sd4258;
      7'd100: coef_o = 16'sd14514;
      7'd101: coef_o = -16'sd1968;
      7'd102: coef_o = 16'sd407;
      7'd103: coef_o = -16'sd40;
      7'd104: coef_o = -16'sd1;
      7'd105: coef_o = 16'sd102;
      7'd106: coef_o = -16'sd666;
      7'd107: coef_o = 16'sd3012;
      7'd108: coef_o = 16'sd15312;
      7'd109: coef_o = -16'sd1694;
      7'd110: coef_o = 16'sd358;
      7'd111: coef_o = -16'sd38;
      7'd112: coef_o = 16'sd0;
      7'd113: coef_o = 16'sd61;
      7'd114: coef_o = -16'sd416;
      7'd115: coef_o = 16'sd1875;
      7'd116: coef_o = 16'sd15901;
      7'd117: coef_o = -16'sd1280;
      7'd118: coef_o = 16'sd275;
      7'd119: coef_o = -16'sd31;
      7'd120: coef_o = 16'sd0;
      7'd121: coef_o = 16'sd26;
      7'd122: coef_o = -16'sd192;
      7'd123: coef_o = 16'sd866;
      7'd124: coef_o = 16'sd16262;
      7'd125: coef_o = -16'sd716;
      7'd126: coef_o = 16'sd156;
      7'd127: coef_o = -16'sd19;
      default: coef_o = 16'sd0;
    endcase
  end

endmodule
