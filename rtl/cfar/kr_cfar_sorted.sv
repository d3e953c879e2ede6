// ============================================================================
// kr_cfar_sorted.sv : sorted register array with insert and delete
// ============================================================================

module kr_cfar_sorted #(
    parameter int DEPTH = 16,
    parameter int KEY_W = 24
) (
    input  logic                        i_clk,
    input  logic                        i_rst_n,
    input  logic                        i_valid,
    input  logic                        i_clear,
    input  logic [KEY_W-1:0]            i_insert,
    input  logic [KEY_W-1:0]            i_delete,
    output logic [DEPTH-1:0][KEY_W-1:0] o_keys
);

  // An empty place holds the all-ones key, so it sorts above every value.
  // Inserting or deleting that key is a no-op.
  localparam logic [KEY_W-1:0] EMPTY_KEY = '1;

  logic [DEPTH-1:0][KEY_W-1:0] keys_r;
  logic [DEPTH-1:0][KEY_W-1:0] keys_nxt;
  logic [DEPTH-1:0][KEY_W-1:0] keys_up;
  logic [DEPTH-1:0][KEY_W-1:0] keys_down;
  logic [  DEPTH:0]            below_insert;
  logic [  DEPTH:0]            below_delete;
  logic [DEPTH-1:0]            insert_below_previous;
  logic [DEPTH-1:0]            delete_below_previous;
  logic [DEPTH-1:0]            delete_match;
  logic                        delete_first;

  // Thermometer codes of both positions
  always_comb begin
    below_insert[DEPTH] = 1'b0;
    below_delete[DEPTH] = 1'b0;
    for (int i = 0; i < DEPTH; i++) begin
      below_insert[i] = keys_r[i] < i_insert;
      below_delete[i] = keys_r[i] < i_delete;
      delete_match[i] = keys_r[i] == i_delete;
    end
  end

  // Neighbour keys and codes, padded at the ends
  assign keys_up = {EMPTY_KEY, keys_r[DEPTH-1:1]};
  assign keys_down = {keys_r[DEPTH-2:0], EMPTY_KEY};
  assign insert_below_previous = {below_insert[DEPTH-2:0], 1'b1};
  assign delete_below_previous = {below_delete[DEPTH-2:0], 1'b0};

  assign delete_first = i_delete < i_insert;

  // Replace one key by another
  always_comb begin
    for (int j = 0; j < DEPTH; j++) begin
      if (delete_first) begin
        if (below_delete[j]) keys_nxt[j] = keys_r[j];
        else if (below_insert[j+1]) keys_nxt[j] = keys_up[j];
        else if (below_insert[j]) keys_nxt[j] = i_insert;
        else keys_nxt[j] = keys_r[j];
      end else begin
        if (below_insert[j]) keys_nxt[j] = keys_r[j];
        else if (insert_below_previous[j]) keys_nxt[j] = i_insert;
        else if (delete_below_previous[j]) keys_nxt[j] = keys_down[j];
        else keys_nxt[j] = keys_r[j];
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      keys_r <= {DEPTH{EMPTY_KEY}};
    end else if (i_valid) begin
      if (i_clear) begin
        keys_r    <= {DEPTH{EMPTY_KEY}};
        keys_r[0] <= i_insert;
      end else begin
        keys_r <= keys_nxt;
      end
    end
  end

  assign o_keys = keys_r;

  // Assertions
`ifndef SYNTHESIS
  for (genvar j = 1; j < DEPTH; j++) begin : g_order
    a_sorted :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) keys_r[j-1] <= keys_r[j]);
  end
  a_delete_present :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && !i_clear && i_delete != EMPTY_KEY |-> |delete_match);
  a_room_for_insert :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_valid && !i_clear && i_insert != EMPTY_KEY && i_delete == EMPTY_KEY
                   |-> keys_r[DEPTH-1] == EMPTY_KEY);
`endif

endmodule
