// ============================================================================
// kr_jac_step_rom.sv : arctangent and logarithm per CORDIC step
// ============================================================================

module kr_jac_step_rom
  import kr_jac_pkg::*;
(
    input  logic [ STEP_W-1:0] i_step,
    output logic [ANGLE_W-1:0] o_atan,
    output logic [ANGLE_W-1:0] o_log
);

  always_comb begin
    unique case (i_step)
      5'd0: begin
        o_atan = 24'd3294199;
        o_log  = 24'd4194304;
      end
      5'd1: begin
        o_atan = 24'd1944679;
        o_log  = 24'd2453511;
      end
      5'd2: begin
        o_atan = 24'd1027515;
        o_log  = 24'd1350264;
      end
      5'd3: begin
        o_atan = 24'd521583;
        o_log  = 24'd712717;
      end
      5'd4: begin
        o_atan = 24'd261803;
        o_log  = 24'd366846;
      end
      5'd5: begin
        o_atan = 24'd131029;
        o_log  = 24'd186202;
      end
      5'd6: begin
        o_atan = 24'd65531;
        o_log  = 24'd93817;
      end
      5'd7: begin
        o_atan = 24'd32767;
        o_log  = 24'd47091;
      end
      5'd8: begin
        o_atan = 24'd16384;
        o_log  = 24'd23591;
      end
      5'd9: begin
        o_atan = 24'd8192;
        o_log  = 24'd11807;
      end
      5'd10: begin
        o_atan = 24'd4096;
        o_log  = 24'd5906;
      end
      5'd11: begin
        o_atan = 24'd2048;
        o_log  = 24'd2954;
      end
      5'd12: begin
        o_atan = 24'd1024;
        o_log  = 24'd1477;
      end
      5'd13: begin
        o_atan = 24'd512;
        o_log  = 24'd739;
      end
      5'd14: begin
        o_atan = 24'd256;
        o_log  = 24'd369;
      end
      5'd15: begin
        o_atan = 24'd128;
        o_log  = 24'd185;
      end
      5'd16: begin
        o_atan = 24'd64;
        o_log  = 24'd92;
      end
      5'd17: begin
        o_atan = 24'd32;
        o_log  = 24'd46;
      end
      5'd18: begin
        o_atan = 24'd16;
        o_log  = 24'd23;
      end
      5'd19: begin
        o_atan = 24'd8;
        o_log  = 24'd12;
      end
      5'd20: begin
        o_atan = 24'd4;
        o_log  = 24'd6;
      end
      5'd21: begin
        o_atan = 24'd2;
        o_log  = 24'd3;
      end
      5'd22: begin
        o_atan = 24'd1;
        o_log  = 24'd1;
      end
      5'd23: begin
        o_atan = 24'd0;
        o_log  = 24'd1;
      end
      5'd24: begin
        o_atan = 24'd0;
        o_log  = 24'd0;
      end
      5'd25: begin
        o_atan = 24'd0;
        o_log  = 24'd0;
      end
      5'd26: begin
        o_atan = 24'd0;
        o_log  = 24'd0;
      end
      5'd27: begin
        o_atan = 24'd0;
        o_log  = 24'd0;
      end
      5'd28: begin
        o_atan = 24'd0;
        o_log  = 24'd0;
      end
      5'd29: begin
        o_atan = 24'd0;
        o_log  = 24'd0;
      end
      5'd30: begin
        o_atan = 24'd0;
        o_log  = 24'd0;
      end
      5'd31: begin
        o_atan = 24'd0;
        o_log  = 24'd0;
      end
      default: begin
        o_atan = '0;
        o_log  = '0;
      end
    endcase
  end

endmodule
