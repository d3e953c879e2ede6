// ============================================================================
// kr_ingress_env.sv : interference envelope detector of both lanes
// ============================================================================

module kr_ingress_env
  import kr_pkg::*;
  import kr_ingress_pkg::*;
#(
    parameter int ADDR_W = $clog2(kr_pkg::NR_MAX) + 1
) (
    input  logic                                  i_clk,
    input  logic                                  i_rst_n,
    input  logic                                  i_advance,
    input  logic     [THRESH_W-1:0]               i_thresh,
    input  logic                                  i_valid,
    input  logic     [   NPORT-1:0][DC_OUT_W-1:0] i_re,
    input  logic     [   NPORT-1:0][DC_OUT_W-1:0] i_im,
    input  smp_tag_t                              i_tag,
    input  logic     [  ADDR_W-1:0]               i_addr,
    output logic                                  o_valid,
    output logic     [   NPORT-1:0][DC_OUT_W-1:0] o_re,
    output logic     [   NPORT-1:0][DC_OUT_W-1:0] o_im,
    output smp_tag_t                              o_tag,
    output logic     [  ADDR_W-1:0]               o_addr,
    output logic                                  o_over
);

  localparam int MAG_W = ENV_W - 1;

  function automatic logic [MAG_W-1:0] magnitude(input logic [DC_OUT_W-1:0] value);
    logic signed [DC_OUT_W-1:0] signed_value;
    signed_value = signed'(value);
    return (signed_value < 0) ? MAG_W'(-signed_value) : MAG_W'(signed_value);
  endfunction

  // ==========================================================================
  // Stage 1: magnitudes
  // ==========================================================================

  logic                                valid_1_r;
  smp_tag_t                            tag_1_r;
  logic     [ADDR_W-1:0]               addr_1_r;
  logic     [ NPORT-1:0][DC_OUT_W-1:0] re_1_r;
  logic     [ NPORT-1:0][DC_OUT_W-1:0] im_1_r;
  logic     [ NPORT-1:0][   MAG_W-1:0] mag_re_1_r;
  logic     [ NPORT-1:0][   MAG_W-1:0] mag_im_1_r;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      tag_1_r  <= i_tag;
      addr_1_r <= i_addr;
      re_1_r   <= i_re;
      im_1_r   <= i_im;
      for (int lane = 0; lane < NPORT; lane++) begin
        mag_re_1_r[lane] <= magnitude(i_re[lane]);
        mag_im_1_r[lane] <= magnitude(i_im[lane]);
      end
    end
  end

  // ==========================================================================
  // Stage 2: envelope
  // ==========================================================================

  logic                                valid_2_r;
  smp_tag_t                            tag_2_r;
  logic     [ADDR_W-1:0]               addr_2_r;
  logic     [ NPORT-1:0][DC_OUT_W-1:0] re_2_r;
  logic     [ NPORT-1:0][DC_OUT_W-1:0] im_2_r;
  logic     [ NPORT-1:0][   ENV_W-1:0] env_2_r;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      tag_2_r  <= tag_1_r;
      addr_2_r <= addr_1_r;
      re_2_r   <= re_1_r;
      im_2_r   <= im_1_r;
      for (int lane = 0; lane < NPORT; lane++) begin
        env_2_r[lane] <= ENV_W'(mag_re_1_r[lane]) + ENV_W'(mag_im_1_r[lane]);
      end
    end
  end

  // ==========================================================================
  // Stage 3: threshold
  // ==========================================================================

  logic                                valid_3_r;
  smp_tag_t                            tag_3_r;
  logic     [ADDR_W-1:0]               addr_3_r;
  logic     [ NPORT-1:0][DC_OUT_W-1:0] re_3_r;
  logic     [ NPORT-1:0][DC_OUT_W-1:0] im_3_r;
  logic                                over_3_r;

  always_ff @(posedge i_clk) begin
    if (i_advance) begin
      logic over;
      over = 1'b0;
      for (int lane = 0; lane < NPORT; lane++) begin
        if (env_2_r[lane] > ENV_W'(i_thresh)) over = 1'b1;
      end
      tag_3_r  <= tag_2_r;
      addr_3_r <= addr_2_r;
      re_3_r   <= re_2_r;
      im_3_r   <= im_2_r;
      over_3_r <= over && (i_thresh != '0);
    end
  end

  // ==========================================================================
  // Valid chain
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_1_r <= 1'b0;
      valid_2_r <= 1'b0;
      valid_3_r <= 1'b0;
    end else if (i_advance) begin
      valid_1_r <= i_valid;
      valid_2_r <= valid_1_r;
      valid_3_r <= valid_2_r;
    end
  end

  assign o_valid = valid_3_r;
  assign o_re    = re_3_r;
  assign o_im    = im_3_r;
  assign o_tag   = tag_3_r;
  assign o_addr  = addr_3_r;
  assign o_over  = over_3_r;

endmodule
