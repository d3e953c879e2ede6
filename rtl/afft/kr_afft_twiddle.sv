// ============================================================================
// kr_afft_twiddle.sv : twiddle table exp(-2 pi j i / 128)
// ============================================================================

module kr_afft_twiddle
  import kr_afft_pkg::*;
(
    input  logic        [TWIDDLE_INDEX_W-1:0] i_index,
    output logic signed [          SMP_W-1:0] o_re,
    output logic signed [          SMP_W-1:0] o_im
);

  // round(2^16 cos) and round(-2^16 sin), generated
  logic [CPLX_W-1:0] twiddle;

  always_comb begin
    case (i_index)
      6'd0: twiddle = {18'h10000, 18'h00000};
      6'd1: twiddle = {18'h0ffb1, 18'h3f370};
      6'd2: twiddle = {18'h0fec4, 18'h3e6e8};
      6'd3: twiddle = {18'h0fd3b, 18'h3da70};
      6'd4: twiddle = {18'h0fb15, 18'h3ce0f};
      6'd5: twiddle = {18'h0f854, 18'h3c1cc};
      6'd6: twiddle = {18'h0f4fa, 18'h3b5b0};
      6'd7: twiddle = {18'h0f109, 18'h3a9c2};
      6'd8: twiddle = {18'h0ec83, 18'h39e08};
      6'd9: twiddle = {18'h0e76c, 18'h3928c};
      6'd10: twiddle = {18'h0e1c6, 18'h38753};
      6'd11: twiddle = {18'h0db94, 18'h37c64};
      6'd12: twiddle = {18'h0d4db, 18'h371c6};
      6'd13: twiddle = {18'h0cd9f, 18'h36780};
      6'd14: twiddle = {18'h0c5e4, 18'h35d98};
      6'd15: twiddle = {18'h0bdaf, 18'h35415};
      6'd16: twiddle = {18'h0b505, 18'h34afb};
      6'd17: twiddle = {18'h0abeb, 18'h34251};
      6'd18: twiddle = {18'h0a268, 18'h33a1c};
      6'd19: twiddle = {18'h09880, 18'h33261};
      6'd20: twiddle = {18'h08e3a, 18'h32b25};
      6'd21: twiddle = {18'h0839c, 18'h3246c};
      6'd22: twiddle = {18'h078ad, 18'h31e3a};
      6'd23: twiddle = {18'h06d74, 18'h31894};
      6'd24: twiddle = {18'h061f8, 18'h3137d};
      6'd25: twiddle = {18'h0563e, 18'h30ef7};
      6'd26: twiddle = {18'h04a50, 18'h30b06};
      6'd27: twiddle = {18'h03e34, 18'h307ac};
      6'd28: twiddle = {18'h031f1, 18'h304eb};
      6'd29: twiddle = {18'h02590, 18'h302c5};
      6'd30: twiddle = {18'h01918, 18'h3013c};
      6'd31: twiddle = {18'h00c90, 18'h3004f};
      6'd32: twiddle = {18'h00000, 18'h30000};
      6'd33: twiddle = {18'h3f370, 18'h3004f};
      6'd34: twiddle = {18'h3e6e8, 18'h3013c};
      6'd35: twiddle = {18'h3da70, 18'h302c5};
      6'd36: twiddle = {18'h3ce0f, 18'h304eb};
      6'd37: twiddle = {18'h3c1cc, 18'h307ac};
      6'd38: twiddle = {18'h3b5b0, 18'h30b06};
      6'd39: twiddle = {18'h3a9c2, 18'h30ef7};
      6'd40: twiddle = {18'h39e08, 18'h3137d};
      6'd41: twiddle = {18'h3928c, 18'h31894};
      6'd42: twiddle = {18'h38753, 18'h31e3a};
      6'd43: twiddle = {18'h37c64, 18'h3246c};
      6'd44: twiddle = {18'h371c6, 18'h32b25};
      6'd45: twiddle = {18'h36780, 18'h33261};
      6'd46: twiddle = {18'h35d98, 18'h33a1c};
      6'd47: twiddle = {18'h35415, 18'h34251};
      6'd48: twiddle = {18'h34afb, 18'h34afb};
      6'd49: twiddle = {18'h34251, 18'h35415};
      6'd50: twiddle = {18'h33a1c, 18'h35d98};
      6'd51: twiddle = {18'h33261, 18'h36780};
      6'd52: twiddle = {18'h32b25, 18'h371c6};
      6'd53: twiddle = {18'h3246c, 18'h37c64};
      6'd54: twiddle = {18'h31e3a, 18'h38753};
      6'd55: twiddle = {18'h31894, 18'h3928c};
      6'd56: twiddle = {18'h3137d, 18'h39e08};
      6'd57: twiddle = {18'h30ef7, 18'h3a9c2};
      6'd58: twiddle = {18'h30b06, 18'h3b5b0};
      6'd59: twiddle = {18'h307ac, 18'h3c1cc};
      6'd60: twiddle = {18'h304eb, 18'h3ce0f};
      6'd61: twiddle = {18'h302c5, 18'h3da70};
      6'd62: twiddle = {18'h3013c, 18'h3e6e8};
      6'd63: twiddle = {18'h3004f, 18'h3f370};
      default: twiddle = '0;
    endcase
  end

  assign o_re = twiddle[CPLX_W-1:SMP_W];
  assign o_im = twiddle[SMP_W-1:0];

endmodule
