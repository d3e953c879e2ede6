// ============================================================================
// kr_axis_src.sv : AXI4-Stream chirp source for testbenches
// ============================================================================

module kr_axis_src #(
    parameter int DATA_W = 128,
    parameter int USER_W = 8
) (
    input  logic              i_clk,
    input  logic              i_rst_n,
    output logic              o_tvalid,
    input  logic              i_tready,
    output logic [DATA_W-1:0] o_tdata,
    output logic [USER_W-1:0] o_tuser
);

  // One queued beat: idle cycles before it, then TUSER and TDATA
  typedef struct {
    int                gap;
    logic [USER_W-1:0] user;
    logic [DATA_W-1:0] data;
  } beat_t;

  beat_t  beats        [$];
  int     gap_left;
  bit     loaded;
  longint sent;
  longint stall_cycles;
  bit     hold_gap;

  // Load a beat file: one beat a line, "gap user data" in decimal and hex
  function automatic int load(input string path);
    int    file;
    int    count = 0;
    beat_t beat;
    file = $fopen(path, "r");
    if (file == 0) begin
      $error("cannot open %s", path);
      return -1;
    end
    while ($fscanf(
        file, "%d %h %h\n", beat.gap, beat.user, beat.data
    ) == 3) begin
      beats.push_back(beat);
      count++;
    end
    $fclose(file);
    return count;
  endfunction

  function automatic void push(input int gap, input logic [USER_W-1:0] user,
                               input logic [DATA_W-1:0] data);
    beat_t beat;
    beat.gap  = gap;
    beat.user = user;
    beat.data = data;
    beats.push_back(beat);
  endfunction

  function automatic bit idle();
    return beats.size() == 0 && !o_tvalid;
  endfunction

  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_tvalid <= 1'b0;
      loaded   = 1'b0;
      gap_left = 0;
    end else begin
      if (o_tvalid && i_tready) sent++;
      if (o_tvalid && !i_tready) stall_cycles++;
      if (!o_tvalid || i_tready) begin
        o_tvalid <= 1'b0;
        if (!loaded && beats.size() != 0 && !hold_gap) begin
          gap_left = beats[0].gap;
          loaded   = 1'b1;
        end
        if (loaded) begin
          if (gap_left > 0) begin
            gap_left--;
          end else begin
            o_tvalid <= 1'b1;
            o_tuser  <= beats[0].user;
            o_tdata  <= beats[0].data;
            void'(beats.pop_front());
            loaded = 1'b0;
          end
        end
      end
    end
  end

  initial begin
    sent         = 0;
    stall_cycles = 0;
    hold_gap     = 1'b0;
  end

endmodule
