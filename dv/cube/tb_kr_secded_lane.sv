// ============================================================================
// tb_kr_secded_lane.sv : encoder and decoder checks for one word width
// ============================================================================

module tb_kr_secded_lane
  import kr_pkg::*;
#(
    parameter int DATA_W = 64
) (
    input  logic  i_clk,
    input  string i_vectors,
    input  logic  i_start,
    output logic  o_done,
    output int    o_errors,
    output int    o_cases
);

  localparam int CODE_W = DATA_W + SECDED_CHECK_W;

  logic [        DATA_W-1:0] data;
  logic [SECDED_CHECK_W-1:0] check;
  logic [        DATA_W-1:0] dec_data_in;
  logic [SECDED_CHECK_W-1:0] dec_check_in;
  logic [        DATA_W-1:0] dec_data;
  logic                      corrected;
  logic                      uncorrected;

  kr_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .i_data (data),
      .o_check(check)
  );

  kr_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .i_clk        (i_clk),
      .i_load       (1'b1),
      .i_data       (dec_data_in),
      .i_check      (dec_check_in),
      .o_data       (dec_data),
      .o_corrected  (corrected),
      .o_uncorrected(uncorrected)
  );

  // ==========================================================================
  // One decode of a codeword with flipped bits
  // ==========================================================================

  // Expected: 0 no error, 1 corrected, 2 uncorrected
  task automatic decode(input logic [CODE_W-1:0] code, input logic [CODE_W-1:0] flips,
                        input int expected, input logic [DATA_W-1:0] expected_data);
    logic [CODE_W-1:0] received;
    received     = code ^ flips;
    dec_data_in  = received[DATA_W-1:0];
    dec_check_in = received[CODE_W-1:DATA_W];
    @(posedge i_clk);
    @(negedge i_clk);
    o_cases++;
    if ((corrected != (expected == 1)) || (uncorrected != (expected == 2)) ||
        (dec_data != expected_data)) begin
      if (o_errors < 10) begin
        $display("ERROR width %0d flips %h: corrected %b uncorrected %b data %h, expected %0d %h",
                 DATA_W, flips, corrected, uncorrected, dec_data, expected, expected_data);
      end
      o_errors++;
    end
  endtask

  // ==========================================================================
  // Vectors
  // ==========================================================================

  initial begin
    int                        file;
    logic [        DATA_W-1:0] word;
    logic [SECDED_CHECK_W-1:0] expected_check;
    logic [        CODE_W-1:0] code;
    logic [        CODE_W-1:0] flips;
    int                        index;

    o_done   = 1'b0;
    o_errors = 0;
    o_cases  = 0;
    wait (i_start);
    file  = $fopen(i_vectors, "r");
    index = 0;
    while ($fscanf(
        file, "%h %h\n", word, expected_check
    ) == 2) begin
      data = word;
      @(negedge i_clk);
      if (check !== expected_check) begin
        $display("ERROR width %0d word %h: check %h, expected %h", DATA_W, word, check,
                 expected_check);
        o_errors++;
      end
      code = {expected_check, word};

      decode(code, '0, 0, word);

      // Every single-bit error
      for (int position = 0; position < CODE_W; position++) begin
        flips = '0;
        flips[position] = 1'b1;
        decode(code, flips, 1, word);
      end

      // Every double-bit error on the first words, a sample on the rest
      for (int first = 0; first < CODE_W; first++) begin
        for (int second = first + 1; second < CODE_W; second++) begin
          if (index < 4 || $urandom_range(15) == 0) begin
            flips = '0;
            flips[first] = 1'b1;
            flips[second] = 1'b1;
            decode(code, flips, 2, word ^ flips[DATA_W-1:0]);
          end
        end
      end
      index++;
    end
    $fclose(file);
    if (index == 0) begin
      $display("ERROR width %0d: no vectors in %s", DATA_W, i_vectors);
      o_errors++;
    end
    o_done = 1'b1;
  end

endmodule
