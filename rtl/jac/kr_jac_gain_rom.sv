// ============================================================================
// kr_jac_gain_rom.sv : log2 of the CORDIC gain per step count
// ============================================================================

module kr_jac_gain_rom
  import kr_jac_pkg::*;
(
    input  logic [STEP_W-1:0] i_iter,
    output logic [GAIN_W-1:0] o_one_sided,
    output logic [GAIN_W-1:0] o_two_sided
);

  always_comb begin
    unique case (i_iter)
      5'd0: begin
        o_one_sided = 28'd0;
        o_two_sided = 28'd0;
      end
      5'd1: begin
        o_one_sided = 28'd33554432;
        o_two_sided = 28'd67108864;
      end
      5'd2: begin
        o_one_sided = 28'd44356546;
        o_two_sided = 28'd88713093;
      end
      5'd3: begin
        o_one_sided = 28'd47291312;
        o_two_sided = 28'd94582625;
      end
      5'd4: begin
        o_one_sided = 28'd48041852;
        o_two_sided = 28'd96083703;
      end
      5'd5: begin
        o_one_sided = 28'd48230580;
        o_two_sided = 28'd96461160;
      end
      5'd6: begin
        o_one_sided = 28'd48277831;
        o_two_sided = 28'd96555663;
      end
      5'd7: begin
        o_one_sided = 28'd48289648;
        o_two_sided = 28'd96579297;
      end
      5'd8: begin
        o_one_sided = 28'd48292603;
        o_two_sided = 28'd96585206;
      end
      5'd9: begin
        o_one_sided = 28'd48293342;
        o_two_sided = 28'd96586683;
      end
      5'd10: begin
        o_one_sided = 28'd48293526;
        o_two_sided = 28'd96587053;
      end
      5'd11: begin
        o_one_sided = 28'd48293572;
        o_two_sided = 28'd96587145;
      end
      5'd12: begin
        o_one_sided = 28'd48293584;
        o_two_sided = 28'd96587168;
      end
      5'd13: begin
        o_one_sided = 28'd48293587;
        o_two_sided = 28'd96587174;
      end
      5'd14: begin
        o_one_sided = 28'd48293588;
        o_two_sided = 28'd96587175;
      end
      5'd15: begin
        o_one_sided = 28'd48293588;
        o_two_sided = 28'd96587176;
      end
      5'd16: begin
        o_one_sided = 28'd48293588;
        o_two_sided = 28'd96587176;
      end
      5'd17: begin
        o_one_sided = 28'd48293588;
        o_two_sided = 28'd96587176;
      end
      5'd18: begin
        o_one_sided = 28'd48293588;
        o_two_sided = 28'd96587176;
      end
      5'd19: begin
        o_one_sided = 28'd48293588;
        o_two_sided = 28'd96587176;
      end
      5'd20: begin
        o_one_sided = 28'd48293588;
        o_two_sided = 28'd96587176;
      end
      5'd21: begin
        o_one_sided = 28'd48293588;
        o_two_sided = 28'd96587176;
      end
      5'd22: begin
        o_one_sided = 28'd48293588;
        o_two_sided = 28'd96587176;
      end
      5'd23: begin
        o_one_sided = 28'd48293588;
        o_two_sided = 28'd96587176;
      end
      5'd24: begin
        o_one_sided = 28'd48293588;
        o_two_sided = 28'd96587176;
      end
      5'd25: begin
        o_one_sided = 28'd48293588;
        o_two_sided = 28'd96587176;
      end
      5'd26: begin
        o_one_sided = 28'd48293588;
        o_two_sided = 28'd96587176;
      end
      5'd27: begin
        o_one_sided = 28'd48293588;
        o_two_sided = 28'd96587176;
      end
      5'd28: begin
        o_one_sided = 28'd48293588;
        o_two_sided = 28'd96587176;
      end
      5'd29: begin
        o_one_sided = 28'd48293588;
        o_two_sided = 28'd96587176;
      end
      5'd30: begin
        o_one_sided = 28'd48293588;
        o_two_sided = 28'd96587176;
      end
      5'd31: begin
        o_one_sided = 28'd48293588;
        o_two_sided = 28'd96587176;
      end
      default: begin
        o_one_sided = '0;
        o_two_sided = '0;
      end
    endcase
  end

endmodule
