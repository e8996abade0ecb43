// =============================================================================
// zb_frame_log2_table.sv : registered log2 mantissa table
// =============================================================================

// entry i is round(4096 log2(1 + i/128))
module zb_frame_log2_table (
    input  logic        clk_i,
    input  logic        rst_ni,
    input  logic        en_i,
    input  logic [ 6:0] index_i,
    output logic [11:0] frac_o
);

  `include "zb_assert.svh"

  logic [11:0] frac;
  logic [11:0] frac_q;

  always_comb begin
    case (index_i)
      7'd0: frac = 12'd0;
      7'd1: frac = 12'd46;
      7'd2: frac = 12'd92;
      7'd3: frac = 12'd137;
      7'd4: frac = 12'd182;
      7'd5: frac = 12'd226;
      7'd6: frac = 12'd271;
      7'd7: frac = 12'd315;
      7'd8: frac = 12'd358;
      7'd9: frac = 12'd402;
      7'd10: frac = 12'd445;
      7'd11: frac = 12'd487;
      7'd12: frac = 12'd530;
      7'd13: frac = 12'd572;
      7'd14: frac = 12'd613;
      7'd15: frac = 12'd655;
      7'd16: frac = 12'd696;
      7'd17: frac = 12'd737;
      7'd18: frac = 12'd778;
      7'd19: frac = 12'd818;
      7'd20: frac = 12'd858;
      7'd21: frac = 12'd898;
      7'd22: frac = 12'd937;
      7'd23: frac = 12'd977;
      7'd24: frac = 12'd1016;
      7'd25: frac = 12'd1054;
      7'd26: frac = 12'd1093;
      7'd27: frac = 12'd1131;
      7'd28: frac = 12'd1169;
      7'd29: frac = 12'd1207;
      7'd30: frac = 12'd1244;
      7'd31: frac = 12'd1282;
      7'd32: frac = 12'd1319;
      7'd33: frac = 12'd1355;
      7'd34: frac = 12'd1392;
      7'd35: frac = 12'd1428;
      7'd36: frac = 12'd1465;
      7'd37: frac = 12'd1500;
      7'd38: frac = 12'd1536;
      7'd39: frac = 12'd1572;
      7'd40: frac = 12'd1607;
      7'd41: frac = 12'd1642;
      7'd42: frac = 12'd1677;
      7'd43: frac = 12'd1712;
      7'd44: frac = 12'd1746;
      7'd45: frac = 12'd1780;
      7'd46: frac = 12'd1814;
      7'd47: frac = 12'd1848;
      7'd48: frac = 12'd1882;
      7'd49: frac = 12'd1915;
      7'd50: frac = 12'd1949;
      7'd51: frac = 12'd1982;
      7'd52: frac = 12'd2015;
      7'd53: frac = 12'd2047;
      7'd54: frac = 12'd2080;
      7'd55: frac = 12'd2112;
      7'd56: frac = 12'd2145;
      7'd57: frac = 12'd2177;
      7'd58: frac = 12'd2208;
      7'd59: frac = 12'd2240;
      7'd60: frac = 12'd2272;
      7'd61: frac = 12'd2303;
      7'd62: frac = 12'd2334;
      7'd63: frac = 12'd2365;
      7'd64: frac = 12'd2396;
      7'd65: frac = 12'd2427;
      7'd66: frac = 12'd2457;
      7'd67: frac = 12'd2488;
      7'd68: frac = 12'd2518;
      7'd69: frac = 12'd2548;
      7'd70: frac = 12'd2578;
      7'd71: frac = 12'd2608;
      7'd72: frac = 12'd2637;
      7'd73: frac = 12'd2667;
      7'd74: frac = 12'd2696;
      7'd75: frac = 12'd2725;
      7'd76: frac = 12'd2754;
      7'd77: frac = 12'd2783;
      7'd78: frac = 12'd2812;
      7'd79: frac = 12'd2841;
      7'd80: frac = 12'd2869;
      7'd81: frac = 12'd2897;
      7'd82: frac = 12'd2926;
      7'd83: frac = 12'd2954;
      7'd84: frac = 12'd2982;
      7'd85: frac = 12'd3009;
      7'd86: frac = 12'd3037;
      7'd87: frac = 12'd3065;
      7'd88: frac = 12'd3092;
      7'd89: frac = 12'd3119;
      7'd90: frac = 12'd3146;
      7'd91: frac = 12'd3174;
      7'd92: frac = 12'd3200;
      7'd93: frac = 12'd3227;
      7'd94: frac = 12'd3254;
      7'd95: frac = 12'd3280;
      7'd96: frac = 12'd3307;
      7'd97: frac = 12'd3333;
      7'd98: frac = 12'd3359;
      7'd99: frac = 12'd3386;
      7'd100: frac = 12'd3412;
      7'd101: frac = 12'd3437;
      7'd102: frac = 12'd3463;
      7'd103: frac = 12'd3489;
      7'd104: frac = 12'd3514;
      7'd105: frac = 12'd3540;
      7'd106: frac = 12'd3565;
      7'd107: frac = 12'd3590;
      7'd108: frac = 12'd3615;
      7'd109: frac = 12'd3640;
      7'd110: frac = 12'd3665;
      7'd111: frac = 12'd3690;
      7'd112: frac = 12'd3715;
      7'd113: frac = 12'd3739;
      7'd114: frac = 12'd3764;
      7'd115: frac = 12'd3788;
      7'd116: frac = 12'd3812;
      7'd117: frac = 12'd3836;
      7'd118: frac = 12'd3861;
      7'd119: frac = 12'd3885;
      7'd120: frac = 12'd3908;
      7'd121: frac = 12'd3932;
      7'd122: frac = 12'd3956;
      7'd123: frac = 12'd3979;
      7'd124: frac = 12'd4003;
      7'd125: frac = 12'd4026;
      7'd126: frac = 12'd4050;
      7'd127: frac = 12'd4073;
      default: frac = 12'd0;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      frac_q <= '0;
    end else if (en_i) begin
      frac_q <= frac;
    end
  end

  assign frac_o = frac_q;

  `ZB_ASSERT(log2_index_known, en_i |-> !$isunknown(index_i))

endmodule
