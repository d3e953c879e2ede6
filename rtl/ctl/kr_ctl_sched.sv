// ============================================================================
// kr_ctl_sched.sv : frame contexts, scheduling and retirement
// ============================================================================

module kr_ctl_sched
  import kr_pkg::*, kr_ctl_pkg::*;
#(
    localparam int INDEX_W  = RING_INDEX_W,
    localparam int CLIENT_W = 2
) (
    input  logic                                    i_clk,
    input  logic                                    i_rst_n,
    // Checked descriptors
    input  logic                                    i_desc_valid,
    input  logic                                    i_desc_ok,
    input  logic       [    INDEX_W-1:0]            i_desc_index,
    input  frame_cfg_t                              i_desc_cfg,
    output logic                                    o_ctx_free,
    output logic       [      CTX_W-1:0]            o_ctx_next,
    // Context table
    output frame_cfg_t [       NCTX-1:0]            o_ctx_desc,
    output logic       [       NCTX-1:0]            o_ctx_busy,
    output logic       [       NCTX-1:0]            o_ctx_started,
    output logic                                    o_acquiring,
    output logic                                    o_processing,
    output logic       [   NCFG_RAM-1:0][NBANK-1:0] o_bank_latched,
    output logic       [   NCFG_RAM-1:0][NBANK-1:0] o_bank_latched_next,
    // Acquisition
    output logic                                    o_arm_valid,
    output logic       [      CTX_W-1:0]            o_arm_ctx,
    input  logic                                    i_frame_start,
    input  logic       [      CTX_W-1:0]            i_frame_start_ctx,
    output logic                                    o_acq_abort,
    output logic       [      CTX_W-1:0]            o_acq_abort_ctx,
    input  logic                                    i_acq_end_valid,
    input  logic       [      CTX_W-1:0]            i_acq_end_ctx,
    input  input_err_e                              i_acq_end_err,
    input  logic       [    CHIRP_W-1:0]            i_acq_end_chirp,
    input  logic       [    COUNT_W-1:0]            i_acq_end_sat_count,
    input  logic       [    COUNT_W-1:0]            i_acq_end_blank_count,
    input  logic                                    i_acq_done_valid,
    input  logic       [      CTX_W-1:0]            i_acq_done_ctx,
    input  logic       [ECC_COUNT_W-1:0]            i_acq_done_ecc_corr,
    input  logic       [ECC_COUNT_W-1:0]            i_acq_done_ecc_uncorr,
    // Processing
    output logic                                    o_proc_start,
    output logic       [      CTX_W-1:0]            o_proc_ctx,
    output logic                                    o_proc_abort,
    input  logic                                    i_proc_idle,
    input  logic       [    COUNT_W-1:0]            i_det_total,
    input  logic                                    i_det_overflow,
    input  logic                                    i_det_eof,
    input  logic                                    i_pcw_done,
    input  logic       [    COUNT_W-1:0]            i_pcw_records,
    input  logic       [    COUNT_W-1:0]            i_pcw_dropped,
    input  logic       [    COUNT_W-1:0]            i_pcw_refined,
    // Memory errors and transactions in flight
    input  logic       [       NCTX-1:0]            i_mem_ctx_busy,
    input  logic                                    i_rd_err_valid,
    input  logic       [   CLIENT_W-1:0]            i_rd_err_client,
    input  logic       [      CTX_W-1:0]            i_rd_err_ctx,
    input  logic       [            1:0]            i_rd_err_resp,
    input  logic       [ AXI_ADDR_W-1:0]            i_rd_err_addr,
    input  logic                                    i_wr_err_valid,
    input  logic       [   CLIENT_W-1:0]            i_wr_err_client,
    input  logic       [      CTX_W-1:0]            i_wr_err_ctx,
    input  logic       [            1:0]            i_wr_err_resp,
    input  logic       [ AXI_ADDR_W-1:0]            i_wr_err_addr,
    // Status record client
    output logic                                    o_wreq_valid,
    input  logic                                    i_wreq_ready,
    output mem_req_t                                o_wreq,
    output logic                                    o_wdata_valid,
    input  logic                                    i_wdata_ready,
    output mem_wdata_t                              o_wdata,
    input  logic                                    i_bresp_valid,
    // Retire
    output logic                                    o_retire,
    output logic                                    o_retire_overflow,
    output logic                                    o_retire_error,
    output logic                                    o_status_err,
    output logic       [   STATUS_W-1:0]            o_status_err_code,
    output logic       [ AXI_ADDR_W-1:0]            o_status_err_addr,
    output logic       [    INDEX_W-1:0]            o_status_err_index,
    output logic       [ FRAME_ID_W-1:0]            o_status_err_frame_id
);

  localparam logic [CLIENT_W-1:0] RD_CLIENT_DESC = 2'd0;
  localparam logic [CLIENT_W-1:0] WR_CLIENT_STATUS = 2'd3;
  localparam int STATUS_BEATS = 2;
  localparam int BEAT_WORDS = AXI_DATA_W / RECORD_WORD_W;
  localparam int STATUS_BEATS_W = $clog2(STATUS_BEATS + 1);
  localparam int CTX_COUNT_W = $clog2(NCTX + 1);
  localparam int STATUS_LSB = FRAME_ID_W;
  localparam int LIST_OVERFLOW_BIT = STATUS_LSB + STATUS_W;
  localparam int RECORD_OVERFLOW_BIT = LIST_OVERFLOW_BIT + 1;

  typedef enum logic [3:0] {
    CTX_FREE,
    CTX_FETCHED,
    CTX_ARMED,
    CTX_ACQUIRING,
    CTX_ACQ_END,
    CTX_WAITING,
    CTX_PROCESSING,
    CTX_DONE,
    CTX_STATUS
  } ctx_state_e;

  // Per-context record of one frame
  typedef struct packed {
    logic [STATUS_W-1:0]    status;
    logic [AXI_ADDR_W-1:0]  err_addr;
    logic [CHIRP_W-1:0]     err_chirp;
    logic [COUNT_W-1:0]     saturated;
    logic [COUNT_W-1:0]     blanked;
    logic [ECC_COUNT_W-1:0] ecc_corr;
    logic [ECC_COUNT_W-1:0] ecc_uncorr;
    logic [COUNT_W-1:0]     detections;
    logic                   list_overflow;
    logic [COUNT_W-1:0]     records;
    logic [COUNT_W-1:0]     dropped;
    logic [COUNT_W-1:0]     refined;
  } frame_rec_t;

  // ==========================================================================
  // Context table
  // ==========================================================================

  ctx_state_e                                state_r         [NCTX];
  frame_cfg_t                                cfg_r           [NCTX];
  logic       [    INDEX_W-1:0]              index_r         [NCTX];
  frame_rec_t                                rec_r           [NCTX];
  logic       [       NCTX-1:0]              started_r;
  logic       [       NCTX-1:0]              pcw_done_r;
  logic       [      CTX_W-1:0]              alloc_r;
  logic       [      CTX_W-1:0]              retire_r;
  logic       [CTX_COUNT_W-1:0]              count_r;
  logic       [      CTX_W-1:0]              proc_ctx_r;
  logic                                      proc_start_r;
  logic                                      proc_abort_r;
  logic                                      acq_abort_r;
  logic       [      CTX_W-1:0]              acq_abort_ctx_r;
  logic       [       NCTX-1:0][COUNT_W-1:0] proc_cycles;

  // ==========================================================================
  // Memory errors
  // ==========================================================================

  logic       [       NCTX-1:0]              new_err;
  logic       [   STATUS_W-1:0]              new_code        [NCTX];
  logic       [ AXI_ADDR_W-1:0]              new_addr        [NCTX];
  logic                                      rd_frame_err;
  logic                                      wr_frame_err;

  assign rd_frame_err = i_rd_err_valid && (i_rd_err_client != RD_CLIENT_DESC);
  assign wr_frame_err = i_wr_err_valid && (i_wr_err_client != WR_CLIENT_STATUS);

  // A read error is taken ahead of a write error in the same cycle
  always_comb begin
    for (int x = 0; x < NCTX; x++) begin
      new_err[x]  = 1'b0;
      new_code[x] = ST_OK;
      new_addr[x] = '0;
      if (wr_frame_err && (int'(i_wr_err_ctx) == x)) begin
        new_err[x]  = 1'b1;
        new_code[x] = (i_wr_err_resp == RESP_DECERR) ? ST_WR_DECERR : ST_WR_SLVERR;
        new_addr[x] = i_wr_err_addr;
      end
      if (rd_frame_err && (int'(i_rd_err_ctx) == x)) begin
        new_err[x]  = 1'b1;
        new_code[x] = (i_rd_err_resp == RESP_DECERR) ? ST_RD_DECERR : ST_RD_SLVERR;
        new_addr[x] = i_rd_err_addr;
      end
    end
  end

  // ==========================================================================
  // Scheduling decisions
  // ==========================================================================

  logic             any_armed;
  logic             any_processing;
  logic             arm_found;
  logic [CTX_W-1:0] arm_pick;
  logic             wait_found;
  logic [CTX_W-1:0] wait_pick;
  logic             start_proc;
  logic [ NCTX-1:0] proc_finish;

  always_comb begin
    any_armed      = 1'b0;
    any_processing = 1'b0;
    for (int x = 0; x < NCTX; x++) begin
      if (state_r[x] == CTX_ARMED) any_armed = 1'b1;
      if (state_r[x] == CTX_PROCESSING) any_processing = 1'b1;
    end
  end

  // Oldest fetched and oldest waiting contexts, searched from the retire end
  always_comb begin
    arm_found  = 1'b0;
    arm_pick   = '0;
    wait_found = 1'b0;
    wait_pick  = '0;
    for (int k = NCTX - 1; k >= 0; k--) begin
      logic [CTX_W-1:0] x;
      x = retire_r + CTX_W'(k);
      if (state_r[x] == CTX_FETCHED) begin
        arm_found = 1'b1;
        arm_pick  = x;
      end
      if (state_r[x] == CTX_WAITING) begin
        wait_found = 1'b1;
        wait_pick  = x;
      end
    end
  end

  assign start_proc = wait_found && !any_processing && i_proc_idle && !proc_start_r;

  always_comb begin
    for (int x = 0; x < NCTX; x++) begin
      proc_finish[x] = (state_r[x] == CTX_PROCESSING) && (pcw_done_r[x] || i_pcw_done) &&
                       i_proc_idle && !i_mem_ctx_busy[x] && !proc_start_r;
    end
  end

  // ==========================================================================
  // Status record write
  // ==========================================================================

  logic                            status_busy_r;
  logic                            status_req_r;
  logic       [STATUS_BEATS_W-1:0] status_beats_r;
  logic                            status_beat_r;
  logic                            retire_now;
  frame_rec_t                      head_rec;
  logic       [    FRAME_ID_W-1:0] head_frame_id;
  logic       [        PAGE_W-1:0] head_status_page;
  logic       [         DET_W-1:0] head_det_limit;
  logic       [ RECORD_WORD_W-1:0] word             [RECORD_WORDS];
  logic       [       COUNT_W-1:0] listed;

  assign head_rec         = rec_r[retire_r];
  assign head_frame_id    = cfg_r[retire_r].frame_id;
  assign head_status_page = cfg_r[retire_r].status_page;
  assign head_det_limit   = cfg_r[retire_r].det_limit;
  assign retire_now       = i_bresp_valid;
  assign listed           = head_rec.list_overflow ? COUNT_W'(head_det_limit) : head_rec.detections;

  always_comb begin
    for (int w = 0; w < RECORD_WORDS; w++) word[w] = '0;
    word[0][FRAME_ID_W-1:0]       = head_frame_id;
    word[0][STATUS_LSB+:STATUS_W] = head_rec.status;
    word[0][LIST_OVERFLOW_BIT]    = head_rec.list_overflow;
    word[0][RECORD_OVERFLOW_BIT]  = (head_rec.dropped != '0);
    word[1]                       = head_rec.records;
    word[2]                       = head_rec.detections;
    word[3]                       = listed;
    word[4]                       = head_rec.refined;
    word[5]                       = head_rec.dropped;
    word[6]                       = head_rec.saturated;
    word[7]                       = head_rec.blanked;
    word[8]                       = RECORD_WORD_W'(head_rec.ecc_corr);
    word[9]                       = RECORD_WORD_W'(head_rec.ecc_uncorr);
    word[10]                      = head_rec.err_addr[RECORD_WORD_W-1:0];
    word[11]                      = RECORD_WORD_W'(head_rec.err_addr[AXI_ADDR_W-1:RECORD_WORD_W]);
    word[12]                      = RECORD_WORD_W'(head_rec.err_chirp);
    word[13]                      = proc_cycles[retire_r];
  end

  always_comb begin
    o_wdata.data = '0;
    for (int w = 0; w < BEAT_WORDS; w++) begin
      o_wdata.data[RECORD_WORD_W*w+:RECORD_WORD_W] = word[BEAT_WORDS*int'(status_beat_r)+w];
    end
    o_wdata.strb = '1;
    o_wdata.last = status_beat_r;
  end

  assign o_wdata_valid = status_beats_r != '0;
  assign o_wreq_valid  = status_req_r;
  assign o_wreq.addr   = {head_status_page, (AXI_ADDR_W - PAGE_W)'(0)};
  assign o_wreq.len    = BURST_LEN_W'(STATUS_BEATS - 1);
  assign o_wreq.ctx    = retire_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_busy_r  <= 1'b0;
      status_req_r   <= 1'b0;
      status_beats_r <= '0;
      status_beat_r  <= 1'b0;
    end else begin
      if (!status_busy_r && (state_r[retire_r] == CTX_DONE)) begin
        status_busy_r  <= 1'b1;
        status_req_r   <= 1'b1;
        status_beats_r <= STATUS_BEATS_W'(STATUS_BEATS);
        status_beat_r  <= 1'b0;
      end
      if (status_req_r && i_wreq_ready) status_req_r <= 1'b0;
      if (o_wdata_valid && i_wdata_ready) begin
        status_beats_r <= status_beats_r - 1'b1;
        status_beat_r  <= 1'b1;
      end
      if (retire_now) status_busy_r <= 1'b0;
    end
  end

  // ==========================================================================
  // Context state
  // ==========================================================================

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      alloc_r         <= '0;
      retire_r        <= '0;
      count_r         <= '0;
      started_r       <= '0;
      pcw_done_r      <= '0;
      proc_ctx_r      <= '0;
      proc_start_r    <= 1'b0;
      proc_abort_r    <= 1'b0;
      acq_abort_r     <= 1'b0;
      acq_abort_ctx_r <= '0;
      for (int x = 0; x < NCTX; x++) begin
        state_r[x] <= CTX_FREE;
        cfg_r[x]   <= '0;
        index_r[x] <= '0;
        rec_r[x]   <= '0;
      end
    end else begin
      proc_start_r <= 1'b0;
      proc_abort_r <= 1'b0;
      acq_abort_r <= 1'b0;
      count_r <= count_r + CTX_COUNT_W'(i_desc_valid) - CTX_COUNT_W'(retire_now);

      // New descriptor
      if (i_desc_valid) begin
        state_r[alloc_r]      <= i_desc_ok ? CTX_FETCHED : CTX_DONE;
        cfg_r[alloc_r]        <= i_desc_cfg;
        index_r[alloc_r]      <= i_desc_index;
        rec_r[alloc_r]        <= '0;
        rec_r[alloc_r].status <= i_desc_ok ? ST_OK : ST_CFG_ERROR;
        alloc_r               <= alloc_r + 1'b1;
      end

      // Arm and frame start
      if (!any_armed && arm_found) state_r[arm_pick] <= CTX_ARMED;
      if (i_frame_start && state_r[i_frame_start_ctx] == CTX_ARMED) begin
        state_r[i_frame_start_ctx]   <= CTX_ACQUIRING;
        started_r[i_frame_start_ctx] <= 1'b1;
      end

      for (int x = 0; x < NCTX; x++) begin
        // Memory error, first failure kept
        if (new_err[x] && (rec_r[x].status == ST_OK) && (state_r[x] != CTX_FREE)) begin
          rec_r[x].status   <= new_code[x];
          rec_r[x].err_addr <= new_addr[x];
          if (state_r[x] == CTX_ACQUIRING) begin
            acq_abort_r     <= 1'b1;
            acq_abort_ctx_r <= CTX_W'(x);
          end
          if (state_r[x] == CTX_PROCESSING) proc_abort_r <= 1'b1;
        end

        // End of input
        if (i_acq_end_valid && (int'(i_acq_end_ctx) == x) && (state_r[x] == CTX_ACQUIRING)) begin
          state_r[x]         <= CTX_ACQ_END;
          rec_r[x].saturated <= i_acq_end_sat_count;
          rec_r[x].blanked   <= i_acq_end_blank_count;
          if (i_acq_end_err != IERR_NONE) begin
            rec_r[x].err_chirp <= i_acq_end_chirp;
            if ((rec_r[x].status == ST_OK) && !new_err[x]) begin
              case (i_acq_end_err)
                IERR_MISSING: rec_r[x].status <= ST_MISSING;
                IERR_TX_SEQ:  rec_r[x].status <= ST_TX_SEQ;
                IERR_GROUP:   rec_r[x].status <= ST_GROUP_SEQ;
                IERR_SHORT:   rec_r[x].status <= ST_SHORT_CHIRP;
                IERR_LONG:    rec_r[x].status <= ST_LONG_CHIRP;
                default:      rec_r[x].status <= ST_TIMEOUT_LAST;
              endcase
            end
          end
        end

        // Acquisition done
        if (i_acq_done_valid && (int'(i_acq_done_ctx) == x) && (state_r[x] == CTX_ACQ_END)) begin
          rec_r[x].ecc_corr   <= i_acq_done_ecc_corr;
          rec_r[x].ecc_uncorr <= i_acq_done_ecc_uncorr;
          if ((rec_r[x].status == ST_OK) && !new_err[x] && (i_acq_done_ecc_uncorr == '0)) begin
            state_r[x] <= CTX_WAITING;
          end else begin
            state_r[x] <= CTX_DONE;
            if ((rec_r[x].status == ST_OK) && !new_err[x]) rec_r[x].status <= ST_ECC_UNCORR;
          end
        end

        // Processing results
        if (state_r[x] == CTX_PROCESSING) begin
          if (i_det_eof) begin
            rec_r[x].detections    <= i_det_total;
            rec_r[x].list_overflow <= i_det_overflow;
          end
          if (i_pcw_done) begin
            pcw_done_r[x]    <= 1'b1;
            rec_r[x].records <= i_pcw_records;
            rec_r[x].dropped <= i_pcw_dropped;
            rec_r[x].refined <= i_pcw_refined;
          end
          if (proc_finish[x]) state_r[x] <= CTX_DONE;
        end
      end

      // Processing start
      if (start_proc) begin
        state_r[wait_pick]    <= CTX_PROCESSING;
        pcw_done_r[wait_pick] <= 1'b0;
        proc_ctx_r            <= wait_pick;
        proc_start_r          <= 1'b1;
      end

      // Status record and retire
      if (!status_busy_r && (state_r[retire_r] == CTX_DONE)) state_r[retire_r] <= CTX_STATUS;
      if (retire_now) begin
        state_r[retire_r]   <= CTX_FREE;
        started_r[retire_r] <= 1'b0;
        retire_r            <= retire_r + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Processing cycle counters
  // ==========================================================================

  for (genvar x = 0; x < NCTX; x++) begin : g_cycles
    kr_ctl_counter u_cycles (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_clear((i_acq_done_valid && (int'(i_acq_done_ctx) == x)) ||
                 (i_desc_valid && (int'(alloc_r) == x))),
        .i_inc((state_r[x] == CTX_WAITING) || (state_r[x] == CTX_PROCESSING)),
        .o_count(proc_cycles[x])
    );
  end

  // ==========================================================================
  // Outputs
  // ==========================================================================

  logic                             retire_r_pulse;
  logic                             retire_overflow_r;
  logic                             retire_error_r;
  logic                             status_err_r;
  logic [  STATUS_W-1:0]            status_err_code_r;
  logic [AXI_ADDR_W-1:0]            status_err_addr_r;
  logic [   INDEX_W-1:0]            status_err_index_r;
  logic [FRAME_ID_W-1:0]            status_err_frame_id_r;
  logic [  NCFG_RAM-1:0][NBANK-1:0] latched_r;
  logic [  NCFG_RAM-1:0][NBANK-1:0] latched_nxt;

  // Banks held by armed and later frames
  always_comb begin
    latched_nxt = '0;
    for (int x = 0; x < NCTX; x++) begin
      if ((state_r[x] != CTX_FREE) && (state_r[x] != CTX_FETCHED) &&
          (rec_r[x].status != ST_CFG_ERROR)) begin
        latched_nxt[RAM_RWIN][cfg_r[x].rwin_bank]   = 1'b1;
        latched_nxt[RAM_DWIN][cfg_r[x].dwin_bank]   = 1'b1;
        latched_nxt[RAM_CAL][cfg_r[x].cal_bank]     = 1'b1;
        latched_nxt[RAM_STEER][cfg_r[x].steer_bank] = 1'b1;
        latched_nxt[RAM_UCODE][cfg_r[x].ucode_bank] = 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      retire_r_pulse <= 1'b0;
      status_err_r   <= 1'b0;
      latched_r      <= '0;
    end else begin
      retire_r_pulse <= retire_now;
      status_err_r   <= retire_now && i_wr_err_valid && (i_wr_err_client == WR_CLIENT_STATUS);
      latched_r      <= latched_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (retire_now) begin
      retire_overflow_r     <= head_rec.list_overflow || (head_rec.dropped != '0);
      retire_error_r        <= (head_rec.status != ST_OK);
      status_err_code_r     <= (i_wr_err_resp == RESP_DECERR) ? ST_WR_DECERR : ST_WR_SLVERR;
      status_err_addr_r     <= o_wreq.addr;
      status_err_index_r    <= index_r[retire_r];
      status_err_frame_id_r <= head_frame_id;
    end
  end

  assign o_retire              = retire_r_pulse;
  assign o_retire_overflow     = retire_overflow_r;
  assign o_retire_error        = retire_error_r;
  assign o_status_err          = status_err_r;
  assign o_status_err_code     = status_err_code_r;
  assign o_status_err_addr     = status_err_addr_r;
  assign o_status_err_index    = status_err_index_r;
  assign o_status_err_frame_id = status_err_frame_id_r;
  assign o_bank_latched        = latched_r;
  assign o_bank_latched_next   = latched_nxt;

  assign o_ctx_free            = (count_r < CTX_COUNT_W'(NCTX));
  assign o_ctx_next            = alloc_r;
  assign o_proc_start          = proc_start_r;
  assign o_proc_ctx            = proc_ctx_r;
  assign o_proc_abort          = proc_abort_r;
  assign o_acq_abort           = acq_abort_r;
  assign o_acq_abort_ctx       = acq_abort_ctx_r;
  assign o_ctx_started         = started_r;

  always_comb begin
    o_arm_valid  = 1'b0;
    o_arm_ctx    = '0;
    o_acquiring  = 1'b0;
    o_processing = 1'b0;
    for (int x = 0; x < NCTX; x++) begin
      o_ctx_desc[x] = cfg_r[x];
      o_ctx_busy[x] = (state_r[x] != CTX_FREE);
      if (state_r[x] == CTX_ARMED) begin
        o_arm_valid = 1'b1;
        o_arm_ctx   = CTX_W'(x);
      end
      if ((state_r[x] == CTX_ACQUIRING) || (state_r[x] == CTX_ACQ_END)) o_acquiring = 1'b1;
      if (state_r[x] == CTX_PROCESSING) o_processing = 1'b1;
    end
  end

  // ==========================================================================
  // Assertions
  // ==========================================================================

`ifndef SYNTHESIS
  logic                   meet_r;
  logic [      CTX_W-1:0] meet_ctx_r;
  logic [   STATUS_W-1:0] meet_code_r;
  logic [ AXI_ADDR_W-1:0] meet_addr_r;
  logic [CTX_COUNT_W-1:0] armed_count;
  logic [CTX_COUNT_W-1:0] processing_count;

  always_comb begin
    armed_count      = '0;
    processing_count = '0;
    for (int x = 0; x < NCTX; x++) begin
      armed_count      = armed_count + CTX_COUNT_W'(state_r[x] == CTX_ARMED);
      processing_count = processing_count + CTX_COUNT_W'(state_r[x] == CTX_PROCESSING);
    end
  end

  // Read and write errors of one frame in one cycle
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      meet_r <= 1'b0;
    end else begin
      meet_r <= rd_frame_err && wr_frame_err && (i_rd_err_ctx == i_wr_err_ctx) &&
                (state_r[i_rd_err_ctx] != CTX_FREE) && (rec_r[i_rd_err_ctx].status == ST_OK);
    end
    meet_ctx_r  <= i_rd_err_ctx;
    meet_code_r <= (i_rd_err_resp == RESP_DECERR) ? ST_RD_DECERR : ST_RD_SLVERR;
    meet_addr_r <= i_rd_err_addr;
  end

  a_one_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) armed_count <= CTX_COUNT_W'(1));
  a_one_processing :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) processing_count <= CTX_COUNT_W'(1));
  a_start_of_armed :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_frame_start |-> o_arm_valid && i_frame_start_ctx == o_arm_ctx);
  a_arm_drops :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_frame_start |=> !o_arm_valid);
  a_acq_end_of_acquiring :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_acq_end_valid |-> state_r[i_acq_end_ctx] == CTX_ACQUIRING);
  a_acq_done_after_end :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_acq_done_valid |-> state_r[i_acq_done_ctx] == CTX_ACQ_END);
  a_desc_has_context :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_desc_valid |-> state_r[alloc_r] == CTX_FREE);
  a_retire_in_status :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_bresp_valid |-> state_r[retire_r] == CTX_STATUS && status_beats_r == '0);
  a_read_error_first :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   meet_r |-> rec_r[meet_ctx_r].status == meet_code_r &&
                   rec_r[meet_ctx_r].err_addr == meet_addr_r);
  a_status_req_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_wreq_valid && !i_wreq_ready |=> o_wreq_valid && $stable(
      o_wreq
  ));
`endif

endmodule
