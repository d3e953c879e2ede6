// ============================================================================
// kr_tb_wr_mem.sv : write-only memory responder with late responses
// ============================================================================

module kr_tb_wr_mem
  import kr_pkg::*;
(
    input  logic       i_clk,
    input  logic       i_rst_n,
    input  longint     i_cycle,
    input  int         i_aw_pct,
    input  int         i_w_pct,
    input  int         i_bdelay_max,
    input  logic       i_wreq_valid,
    output logic       o_wreq_ready,
    input  mem_req_t   i_wreq,
    input  logic       i_wdata_valid,
    output logic       o_wdata_ready,
    input  mem_wdata_t i_wdata,
    output logic       o_bresp_valid,
    output mem_bresp_t o_bresp
);

  // ==========================================================================
  // Bursts in flight and contents
  // ==========================================================================

  typedef struct {
    logic [AXI_ADDR_W-1:0] addr;
    int                    beats;
    logic [CTX_W-1:0]      ctx;
  } burst_t;

  typedef struct {
    logic [CTX_W-1:0] ctx;
    longint           due;
  } resp_t;

  burst_t                  bursts     [$];
  resp_t                   responses  [$];
  logic   [AXI_DATA_W-1:0] memory     [logic [AXI_ADDR_W-1:0]];
  int                      beat_index;
  int                      errors = 0;

  // Lines of "address data" in hex, one per 32-byte beat
  task automatic dump(input string path);
    int file;

    file = $fopen(path, "w");
    foreach (memory[addr]) $fwrite(file, "%010h %064h\n", addr, memory[addr]);
    $fclose(file);
  endtask

  // ==========================================================================
  // Responder
  // ==========================================================================

  // Responses return in order, each no earlier than the one before it
  always @(posedge i_clk) begin
    if (!i_rst_n) begin
      o_wreq_ready  <= 1'b0;
      o_wdata_ready <= 1'b0;
      o_bresp_valid <= 1'b0;
      beat_index = 0;
      bursts.delete();
      responses.delete();
    end else begin
      if (i_wreq_valid && o_wreq_ready) begin
        burst_t burst;
        burst.addr  = i_wreq.addr;
        burst.beats = int'(i_wreq.len) + 1;
        burst.ctx   = i_wreq.ctx;
        bursts.push_back(burst);
        if (i_wreq.addr[11:0] + (int'(i_wreq.len) + 1) * 32 > 4096) begin
          $display("ERROR burst crosses 4 KB at %h", i_wreq.addr);
          errors++;
        end
      end

      if (i_wdata_valid && o_wdata_ready) begin
        logic [AXI_ADDR_W-1:0] beat_addr;
        if (bursts.size() == 0) begin
          $display("ERROR data beat without a burst");
          errors++;
        end else begin
          beat_addr = bursts[0].addr + AXI_ADDR_W'(beat_index * 32);
          if (memory.exists(beat_addr)) begin
            $display("ERROR second write of %h", beat_addr);
            errors++;
          end
          memory[beat_addr] = i_wdata.data;
          if (i_wdata.strb != '1) begin
            $display("ERROR partial strobe at %h", beat_addr);
            errors++;
          end
          if (i_wdata.last != (beat_index == bursts[0].beats - 1)) begin
            $display("ERROR WLAST misplaced at %h", beat_addr);
            errors++;
          end
          beat_index++;
          if (beat_index == bursts[0].beats) begin
            resp_t resp;
            resp.ctx = bursts[0].ctx;
            resp.due = i_cycle + longint'($urandom_range(i_bdelay_max));
            if (responses.size() > 0 && responses[$].due > resp.due) resp.due = responses[$].due;
            responses.push_back(resp);
            void'(bursts.pop_front());
            beat_index = 0;
          end
        end
      end

      o_bresp_valid <= 1'b0;
      if (responses.size() > 0 && responses[0].due <= i_cycle) begin
        o_bresp_valid <= 1'b1;
        o_bresp.ctx   <= responses[0].ctx;
        o_bresp.err   <= 1'b0;
        void'(responses.pop_front());
      end

      o_wreq_ready  <= ($urandom_range(99) < i_aw_pct);
      o_wdata_ready <= ($urandom_range(99) < i_w_pct);
    end
  end

endmodule
