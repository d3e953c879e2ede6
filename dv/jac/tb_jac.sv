// ============================================================================
// tb_jac.sv : eigen-solver testbench with file stimulus
// ============================================================================

module tb_jac;

  import kr_pkg::*;
  import kr_jac_pkg::*;

  localparam int MAX_MATRICES = 1024;
  localparam int MAX_UCODE = 2 * UCODE_DEPTH;

  logic              clk;
  logic              rst_n;
  logic              ram_wr_valid;
  cfg_ram_wr_t       ram_wr;
  logic              ucode_bank;
  logic        [4:0] iter;
  logic        [3:0] sweeps;
  logic              mat_valid;
  logic              mat_ready;
  jac_in_t           mat;
  logic              eig_valid;
  logic              eig_ready;
  jac_out_t          eig;

  kr_jac u_dut (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_ram_wr_valid(ram_wr_valid),
      .i_ram_wr      (ram_wr),
      .i_ucode_bank  (ucode_bank),
      .i_iter        (iter),
      .i_sweeps      (sweeps),
      .i_mat_valid   (mat_valid),
      .o_mat_ready   (mat_ready),
      .i_mat         (mat),
      .o_eig_valid   (eig_valid),
      .i_eig_ready   (eig_ready),
      .o_eig         (eig)
  );

  initial clk = 1'b0;
  always #1 clk = !clk;

  // ==========================================================================
  // Settings
  // ==========================================================================

  string         ucode_path;
  string         matrix_path;
  string         out_path;
  string         iter_path;
  logic          iter_per_matrix;
  int            count;
  int            iter_setting;
  int            sweep_setting;
  int            reset_at;
  int            in_idle_pct;
  int            out_stall_pct;
  int            timeout;
  int            ucode_words;
  logic   [31:0] ucode           [                MAX_UCODE];
  logic   [31:0] elements        [MAX_MATRICES * ELEM_BEATS];
  logic   [ 4:0] iter_of         [             MAX_MATRICES];
  int            out_file;
  int            errors;
  longint        cycle;

  initial begin
    if (!$value$plusargs("ucode=%s", ucode_path)) $fatal(1, "no +ucode");
    if (!$value$plusargs("mats=%s", matrix_path)) $fatal(1, "no +mats");
    if (!$value$plusargs("out=%s", out_path)) $fatal(1, "no +out");
    if (!$value$plusargs("count=%d", count)) count = 1;
    if (!$value$plusargs("iter=%d", iter_setting)) iter_setting = 22;
    if (!$value$plusargs("sweeps=%d", sweep_setting)) sweep_setting = 6;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    if (!$value$plusargs("in_idle=%d", in_idle_pct)) in_idle_pct = 20;
    if (!$value$plusargs("out_stall=%d", out_stall_pct)) out_stall_pct = 30;
    if (!$value$plusargs("timeout=%d", timeout)) timeout = 100000 * (count + 2);
    if (count > MAX_MATRICES) $fatal(1, "too many matrices");

    // Optional iteration count per matrix
    iter_per_matrix = $value$plusargs("iters=%s", iter_path);
    if (iter_per_matrix) $readmemh(iter_path, iter_of, 0, count - 1);

    for (int index = 0; index < MAX_UCODE; index++) ucode[index] = '0;
    $readmemh(ucode_path, ucode);
    $readmemh(matrix_path, elements, 0, count * ELEM_BEATS - 1);
    ucode_words = 0;
    for (int index = 0; index < UCODE_DEPTH; index++) begin
      if (ucode[index] !== '0) ucode_words = index + 1;
    end
    out_file = $fopen(out_path, "w");
    errors   = 0;
  end

  // ==========================================================================
  // Reset and microcode load
  // ==========================================================================

  logic in_run;
  int   reset_count;

  initial begin
    rst_n        = 1'b0;
    ram_wr_valid = 1'b0;
    ram_wr       = '0;
    in_run       = 1'b0;
    reset_count  = 0;
    repeat (4) @(posedge clk);
    rst_n <= 1'b1;

    // Both banks hold the program, and matrices alternate between them
    for (int bank = 0; bank < 2; bank++) begin
      for (int index = 0; index < ucode_words; index++) begin
        ram_wr_valid <= 1'b1;
        ram_wr <= '{
            ram: RAM_UCODE,
            bank: bank[0],
            addr: CFG_RAM_ADDR_W'(index),
            data: ucode[index]
        };
        @(posedge clk);
      end
    end

    // A write to another RAM at word 0 must leave the program alone
    ram_wr_valid <= 1'b1;
    ram_wr       <= '{ram: RAM_CAL, bank: 1'b0, addr: '0, data: '1};
    @(posedge clk);
    ram_wr_valid <= 1'b0;
    in_run       <= 1'b1;
  end

  // Reset in mid-traffic, once, held for three cycles
  int reset_hold;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (reset_at != 0 && in_run && cycle == longint'(reset_at)) begin
      rst_n       <= 1'b0;
      reset_hold  <= 3;
      reset_count <= reset_count + 1;
      $fdisplay(out_file, "RESET %0d", cycle);
    end else if (reset_hold > 1) begin
      reset_hold <= reset_hold - 1;
    end else if (reset_hold == 1) begin
      reset_hold <= 0;
      rst_n      <= 1'b1;
    end
  end

  initial reset_hold = 0;
  initial cycle = 0;

  // ==========================================================================
  // Matrix source
  // ==========================================================================

  int   send_index;
  int   matrix_index;
  int   element_index;
  logic first_after_reset;

  assign matrix_index  = send_index / ELEM_BEATS;
  assign element_index = send_index % ELEM_BEATS;

  always_comb begin
    mat.value  = elements[send_index][JFLOAT_W-1:0];
    mat.row    = element_index[7:4];
    mat.col    = element_index[3:0];
    mat.last   = (element_index == ELEM_BEATS - 1);
    mat.tag    = 16'(matrix_index);
    ucode_bank = matrix_index[0];
    iter       = iter_per_matrix ? iter_of[matrix_index] : 5'(iter_setting);
    sweeps     = 4'(sweep_setting);
  end

  // Both handshakes come from state only, so the first reset cycle may still
  // show the state from before reset. From the second reset cycle on they
  // hold their reset values, and a beat offered in reset is not a transfer.
  int reset_edges;

  initial reset_edges = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      send_index        <= 0;
      mat_valid         <= in_run;
      first_after_reset <= 1'b1;
      reset_edges       <= reset_edges + 1;
      if (reset_edges > 0 && !mat_ready) begin
        errors <= errors + 1;
        $display("ERROR: o_mat_ready low from the second reset cycle on");
      end
      if (reset_edges > 0 && eig_valid) begin
        errors <= errors + 1;
        $display("ERROR: o_eig_valid high from the second reset cycle on");
      end
    end else if (in_run) begin
      first_after_reset <= 1'b0;
      reset_edges       <= 0;
      if (first_after_reset && !mat_ready) begin
        errors <= errors + 1;
        $display("ERROR: o_mat_ready low in the first cycle after reset");
      end
      if (first_after_reset && eig_valid) begin
        errors <= errors + 1;
        $display("ERROR: o_eig_valid high in the first cycle after reset");
      end
      if (mat_valid && mat_ready) send_index <= send_index + 1;
      if (!mat_valid || mat_ready) begin
        // The first cycle after reset always offers a beat
        mat_valid <= ((send_index + ((mat_valid && mat_ready) ? 1 : 0)) < count * ELEM_BEATS) &&
                     (first_after_reset || ($urandom_range(
            99
        ) >= in_idle_pct));
      end
    end
  end


  // ==========================================================================
  // Result sink
  // ==========================================================================

  int received;

  always @(posedge clk) begin
    if (!rst_n) begin
      received  <= 0;
      eig_ready <= 1'b0;
    end else begin
      eig_ready <= ($urandom_range(99) >= out_stall_pct);
      if (eig_valid && eig_ready) begin
        $fdisplay(out_file, "%0d %0d %0d %0d %0d %08x %0d", cycle, eig.tag, eig.is_vec, eig.row,
                  eig.col, 32'(eig.value), eig.last);
        received <= received + 1;
      end
    end
  end


  // ==========================================================================
  // End of run
  // ==========================================================================

  always @(posedge clk) begin
    if (in_run && received == count * RESULT_BEATS) begin
      $fclose(out_file);
      if (errors == 0) $display("TB DONE cycles %0d", cycle);
      else $display("TB FAILED with %0d errors", errors);
      $finish;
    end
    if (cycle > longint'(timeout)) begin
      $display("TB FAILED timeout after %0d cycles, %0d results", cycle, received);
      $fclose(out_file);
      $finish;
    end
  end

endmodule
