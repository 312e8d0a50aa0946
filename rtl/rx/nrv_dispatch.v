// Decode-job dispatcher

`include "nrv_defs.vh"

module nrv_dispatch #(
    parameter ORDER_DEPTH  = 16,
    parameter ORDER_ADDR_W = 4,
    parameter INFO_DEPTH   = 8,
    parameter INFO_ADDR_W  = 3,
    parameter ORDER_W      = 23,
    parameter INFO_W       = 216
) (
    input  wire                         clk,
    input  wire                         rst_n,
    // Jobs
    input  wire                         s_job_valid,
    output wire                         s_job_ready,
    input  wire [      `NRV_DESC_W-1:0] s_job_desc,
    input  wire [      `NRV_RING_W-1:0] s_job_ring,
    input  wire [                 15:0] s_job_index,
    input  wire                         abort_valid,
    input  wire [      `NRV_RING_W-1:0] abort_ring,
    // Soft-bit read
    output wire                         soft_skip,
    output wire                         m_soft_rd_req_valid,
    input  wire                         m_soft_rd_req_ready,
    output wire [  `NRV_AXI_ADDR_W-1:0] m_soft_rd_req_addr,
    output wire [       `NRV_LEN_W-1:0] m_soft_rd_req_len,
    input  wire                         soft_rd_err_valid,
    input  wire [                  1:0] soft_rd_resp,
    // Commands into rate recovery
    output wire                         m_cmd_valid,
    input  wire                         m_cmd_ready,
    output wire [       `NRV_TBP_W-1:0] m_cmd_tbp,
    output wire [       `NRV_CBP_W-1:0] m_cmd_cbp,
    output wire [         `NRV_E_W-1:0] m_cmd_e,
    output wire                         m_cmd_last_cb,
    output wire [  `NRV_AXI_ADDR_W-1:0] m_cmd_harq_addr,
    output wire                         m_cmd_new_data,
    output wire                         m_cmd_harq_en,
    output wire                         m_cmd_drop,
    output wire                         m_cmd_aborted,
    // Combiner statuses
    input  wire                         s_status_valid,
    output wire                         s_status_ready,
    // Only the job sequence bits are used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [       `NRV_TAG_W-1:0] s_status_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [                  1:0] s_status_resp,
    input  wire [                  3:0] s_status_phase,
    // Combiner load stream
    input  wire                         s_load_valid,
    output wire                         s_load_ready,
    input  wire [       `NRV_CBP_W-1:0] s_load_params,
    input  wire [  `NRV_AXI_DATA_W-1:0] s_load_llr,
    input  wire [`NRV_LLR_PER_BEAT-1:0] s_load_filler,
    input  wire                         s_load_last,
    // Core 0 load, into the half named by m_load0_half
    output wire                         m_load0_valid,
    input  wire                         m_load0_ready,
    output wire                         m_load0_half,
    output wire [       `NRV_CBP_W-1:0] m_load0_params,
    output wire [  `NRV_AXI_DATA_W-1:0] m_load0_llr,
    output wire [`NRV_LLR_PER_BEAT-1:0] m_load0_filler,
    output wire                         m_load0_last,
    input  wire [                  1:0] load0_free,
    input  wire [                  1:0] hd0_free,
    input  wire                         core0_idle,
    input  wire                         stream0_bg2,
    input  wire [        `NRV_ZC_W-1:0] stream0_zc,
    // Core 1 load
    output wire                         m_load1_valid,
    input  wire                         m_load1_ready,
    output wire                         m_load1_half,
    output wire [       `NRV_CBP_W-1:0] m_load1_params,
    output wire [  `NRV_AXI_DATA_W-1:0] m_load1_llr,
    output wire [`NRV_LLR_PER_BEAT-1:0] m_load1_filler,
    output wire                         m_load1_last,
    input  wire [                  1:0] load1_free,
    input  wire [                  1:0] hd1_free,
    input  wire                         core1_idle,
    input  wire                         stream1_bg2,
    input  wire [        `NRV_ZC_W-1:0] stream1_zc,
    // Dispatch order and job information for reassembly
    output wire                         m_order_valid,
    input  wire                         m_order_ready,
    output wire [          ORDER_W-1:0] m_order_data,
    output wire                         m_info_valid,
    input  wire                         m_info_ready,
    output wire [           INFO_W-1:0] m_info_data,
    output wire                         job_taken_valid,
    output wire [      `NRV_RING_W-1:0] job_taken_ring,
    // Job start for the iteration pool
    output wire                         pool_job_valid,
    output wire [                  6:0] pool_job_seq,
    output wire [      `NRV_RING_W-1:0] pool_job_ring,
    output wire [      `NRV_ITER_W-1:0] pool_job_max_iter,
    output wire [      `NRV_ITER_W-1:0] pool_job_iter_cap,
    output wire                         pool_job_pool_en
);

  // Order entry fields
  localparam O_MARKER = 0;
  localparam O_CORE = 1;
  // A code-block entry keeps its half where a marker keeps its status
  localparam O_HALF = 2;
  localparam O_STATUS_LSB = 2;
  localparam O_PHASE_LSB = 10;
  localparam O_COUNT_LSB = 14;
  localparam O_RESP_LSB = 21;

  // Job information fields
  localparam I_TAG_LSB = 0;
  localparam I_OPCODE_LSB = 16;
  localparam I_RING_LSB = 20;
  localparam I_SEQ_LSB = 23;
  localparam I_INDEX_LSB = 30;
  localparam I_COOKIE_LSB = 46;
  localparam I_A_LSB = 110;
  localparam I_C_LSB = 130;
  localparam I_CRC24A = 137;
  localparam I_KPRIME_LSB = 138;
  localparam I_OUT_ADDR_LSB = 152;

  // Held descriptor fields
  localparam H_TAG_LSB = 0;
  localparam H_OPCODE_LSB = 16;
  localparam H_NEW_DATA = 20;
  localparam H_HARQ_EN = 21;
  localparam H_ET_EN = 22;
  localparam H_POOL_EN = 23;
  localparam H_SHIFT_LSB = 24;
  localparam H_OFFSET_LSB = 27;
  localparam H_MAX_ITER_LSB = 31;
  localparam H_ITER_CAP_LSB = 36;
  localparam H_IN_ADDR_LSB = 41;
  localparam H_OUT_ADDR_LSB = 105;
  localparam H_HARQ_ADDR_LSB = 169;
  localparam H_COOKIE_LSB = 233;
  localparam H_RING_LSB = 297;
  localparam H_INDEX_LSB = 300;
  localparam H_SKIP_THR_LSB = 316;
  localparam HOLD_W = 321;

  localparam TABLE_DEPTH = 4;
  localparam TABLE_ADDR_W = 2;
  localparam SEQ_W = 7;
  localparam CB_W = 6;
  localparam PARAM_CNT_W = 3;
  localparam ADDR_W = `NRV_AXI_ADDR_W;
  localparam C_W = `NRV_C_W;
  localparam RING_W = `NRV_RING_W;
  localparam RINGS = `NRV_RINGS;
  localparam ITER_W = `NRV_ITER_W;
  localparam TAG_W = `NRV_TAG_W;
  localparam SKIP_W = `NRV_SKIP_W;

  // Issue states
  localparam ISS_IDLE = 2'd0;
  localparam ISS_READ = 2'd1;
  localparam ISS_CMD = 2'd2;

  // Parameter derivation
  wire tbp_s_ready;
  wire tbp_m_valid;
  wire tbp_m_ready;
  wire [`NRV_TBP_W-1:0] tbp;
  wire hold_s_ready;
  wire hold_m_valid;
  wire hold_m_ready;
  wire [HOLD_W-1:0] hold;
  wire [HOLD_W-1:0] hold_in;

  // FIFO levels are not needed, and the read queue is as deep as the table, so
  // these are left to the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire rdq_s_ready;
  wire [2:0] rdq_level;
  wire [ORDER_ADDR_W:0] order_level;
  wire [INFO_ADDR_W:0] info_level;
  wire [1:0] hold_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // Accept nothing until the first edge out of reset
  reg run_reg;
  always @(posedge clk) begin
    run_reg <= rst_n;
  end

  wire job_take = s_job_valid && s_job_ready;

  assign s_job_ready = run_reg && tbp_s_ready && hold_s_ready;
  assign job_taken_valid = job_take;
  assign job_taken_ring = s_job_ring;

  nrv_tb_params u_params (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_job_valid && hold_s_ready && run_reg),
      .s_ready(tbp_s_ready),
      .s_desc (s_job_desc),
      .m_valid(tbp_m_valid),
      .m_ready(tbp_m_ready),
      .m_tbp  (tbp)
  );

  // Keep the fields needed after derivation
  assign hold_in[H_TAG_LSB+:16] = s_job_desc[`NRV_D_TAG];
  assign hold_in[H_OPCODE_LSB+:4] = s_job_desc[`NRV_D_OPCODE];
  assign hold_in[H_NEW_DATA] = s_job_desc[`NRV_D_NEW_DATA];
  assign hold_in[H_HARQ_EN] = s_job_desc[`NRV_D_HARQ_EN];
  assign hold_in[H_ET_EN] = s_job_desc[`NRV_D_ET_EN];
  assign hold_in[H_POOL_EN] = s_job_desc[`NRV_D_POOL_EN];
  assign hold_in[H_SHIFT_LSB+:3] = s_job_desc[`NRV_D_SHIFT];
  assign hold_in[H_OFFSET_LSB+:4] = s_job_desc[`NRV_D_OFFSET];
  assign hold_in[H_MAX_ITER_LSB+:ITER_W] = s_job_desc[`NRV_D_MAX_ITER];
  assign hold_in[H_ITER_CAP_LSB+:ITER_W] = s_job_desc[`NRV_D_ITER_CAP];
  assign hold_in[H_IN_ADDR_LSB+:ADDR_W] = s_job_desc[`NRV_D_IN_ADDR];
  assign hold_in[H_OUT_ADDR_LSB+:ADDR_W] = s_job_desc[`NRV_D_OUT_ADDR];
  assign hold_in[H_HARQ_ADDR_LSB+:ADDR_W] = s_job_desc[`NRV_D_HARQ_ADDR];
  assign hold_in[H_COOKIE_LSB+:64] = s_job_desc[`NRV_D_COOKIE];
  assign hold_in[H_RING_LSB+:RING_W] = s_job_ring;
  assign hold_in[H_INDEX_LSB+:16] = s_job_index;
  assign hold_in[H_SKIP_THR_LSB+:SKIP_W] = s_job_desc[`NRV_D_SKIP_THR];

  nrv_fifo #(
      .WIDTH (HOLD_W),
      .DEPTH (2),
      .ADDR_W(1)
  ) u_hold (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_job_valid && tbp_s_ready && run_reg),
      .s_ready(hold_s_ready),
      .s_data (hold_in),
      .m_valid(hold_m_valid),
      .m_ready(hold_m_ready),
      .m_data (hold),
      .level  (hold_level)
  );

  wire [RING_W-1:0] hold_ring = hold[H_RING_LSB+:RING_W];
  wire [ITER_W-1:0] hold_max_iter = hold[H_MAX_ITER_LSB+:ITER_W];
  wire [ITER_W-1:0] hold_iter_cap = hold[H_ITER_CAP_LSB+:ITER_W];
  wire hold_pool_en = hold[H_POOL_EN];
  wire hold_harq_en = hold[H_HARQ_EN];
  wire [ADDR_W-1:0] hold_harq_addr = hold[H_HARQ_ADDR_LSB+:ADDR_W];

  // Checks that belong to the decode path only
  wire param_err = tbp[`NRV_TBP_ERR] ||
                   (hold[H_OPCODE_LSB+:4] != `NRV_OP_DECODE) ||
                   (hold_max_iter == {ITER_W{1'b0}}) ||
                   (hold_pool_en && (hold_iter_cap < hold_max_iter)) ||
                   (hold_harq_en && (hold_harq_addr[5:0] != 6'd0));

  // Job table with the oldest job at the head
  reg [SEQ_W-1:0] head_seq_reg;
  reg [SEQ_W-1:0] tail_seq_reg;
  reg [RING_W-1:0] tab_ring_reg[0:TABLE_DEPTH-1];
  reg tab_aborted_reg[0:TABLE_DEPTH-1];
  reg [7:0] tab_status_reg[0:TABLE_DEPTH-1];
  reg [3:0] tab_phase_reg[0:TABLE_DEPTH-1];
  reg [1:0] tab_resp_reg[0:TABLE_DEPTH-1];
  reg [C_W-1:0] tab_issued_reg[0:TABLE_DEPTH-1];
  reg tab_issue_done_reg[0:TABLE_DEPTH-1];
  reg [C_W-1:0] tab_answered_reg[0:TABLE_DEPTH-1];
  reg [C_W-1:0] tab_loaded_reg[0:TABLE_DEPTH-1];
  reg tab_read_wait_reg[0:TABLE_DEPTH-1];

  wire [SEQ_W-1:0] tab_count = tail_seq_reg - head_seq_reg;
  wire tab_empty = (tab_count == {SEQ_W{1'b0}});
  wire tab_full = (tab_count == TABLE_DEPTH[SEQ_W-1:0]);
  wire [TABLE_ADDR_W-1:0] head_idx = head_seq_reg[TABLE_ADDR_W-1:0];
  wire [TABLE_ADDR_W-1:0] tail_idx = tail_seq_reg[TABLE_ADDR_W-1:0];

  // Jobs between the job port and the table
  reg [PARAM_CNT_W-1:0] param_live_reg[0:RINGS-1];
  reg [PARAM_CNT_W-1:0] param_abort_reg[0:RINGS-1];

  // Issue the soft-bit read and one command per code block
  reg [1:0] iss_state_reg;
  reg [TABLE_ADDR_W-1:0] iss_idx_reg;
  reg [`NRV_TBP_W-1:0] iss_tbp_reg;
  reg [CB_W-1:0] iss_cb_reg;
  reg [ADDR_W-1:0] iss_in_addr_reg;
  reg [ADDR_W-1:0] iss_harq_addr_reg;
  reg [ADDR_W-1:0] iss_harq_stride_reg;
  reg iss_new_data_reg;
  reg iss_harq_en_reg;
  reg [`NRV_CBP_W-1:0] iss_cbp_reg;

  reg cmd_valid_reg;
  reg [`NRV_TBP_W-1:0] cmd_tbp_reg;
  reg [`NRV_CBP_W-1:0] cmd_cbp_reg;
  reg [`NRV_E_W-1:0] cmd_e_reg;
  reg cmd_last_cb_reg;
  reg [ADDR_W-1:0] cmd_harq_addr_reg;
  reg cmd_new_data_reg;
  reg cmd_harq_en_reg;
  reg cmd_drop_reg;
  reg cmd_aborted_reg;

  wire info_s_ready;
  wire rdq_m_valid;
  wire [TABLE_ADDR_W-1:0] rdq_idx;


  wire start_abort = (param_abort_reg[hold_ring] != {PARAM_CNT_W{1'b0}}) || (abort_valid && (abort_ring == hold_ring));
  wire start = (iss_state_reg == ISS_IDLE) && tbp_m_valid && hold_m_valid && !tab_full && info_s_ready;
  wire start_run = start && !param_err && !start_abort;

  // Tell a stream source that this job reads no soft bits
  assign soft_skip = start && !start_run;

  assign tbp_m_ready = start;
  assign hold_m_ready = start;

  wire read_take = m_soft_rd_req_valid && m_soft_rd_req_ready;
  wire cmd_take = m_cmd_valid && m_cmd_ready;
  wire cmd_load = (iss_state_reg == ISS_CMD) && (!cmd_valid_reg || m_cmd_ready);
  wire [C_W-1:0] iss_c = iss_tbp_reg[`NRV_TBP_C];
  wire iss_last_cb = ({1'b0, iss_cb_reg} == iss_c - 1'b1);
  wire iss_drop = tab_aborted_reg[iss_idx_reg] || (tab_status_reg[iss_idx_reg] != `NRV_ST_OK);

  // Mark a waiting command whose ring is aborted. The drop bit is payload and must stay stable, so this
  // flag rises beside it and the receiver samples it at the handshake.
  wire [TAG_W-1:0] abort_tag_ring = {{(TAG_W - RING_W) {1'b0}}, abort_ring};
  wire iss_abort_hit = abort_valid && ((iss_cbp_reg[`NRV_CBP_TAG] >> (TAG_W - RING_W)) == abort_tag_ring);
  wire cmd_abort_hit = abort_valid && ((cmd_cbp_reg[`NRV_CBP_TAG] >> (TAG_W - RING_W)) == abort_tag_ring);
  wire [`NRV_E_W-1:0] iss_e = ({1'b0, iss_cb_reg} < iss_tbp_reg[`NRV_TBP_C_SPLIT]) ?
                              iss_tbp_reg[`NRV_TBP_E_LO] : iss_tbp_reg[`NRV_TBP_E_HI];

  assign m_soft_rd_req_valid = (iss_state_reg == ISS_READ);
  assign m_soft_rd_req_addr = iss_in_addr_reg;
  assign m_soft_rd_req_len = iss_tbp_reg[`NRV_TBP_G];

  assign m_cmd_valid = cmd_valid_reg;
  assign m_cmd_tbp = cmd_tbp_reg;
  assign m_cmd_cbp = cmd_cbp_reg;
  assign m_cmd_e = cmd_e_reg;
  assign m_cmd_last_cb = cmd_last_cb_reg;
  assign m_cmd_harq_addr = cmd_harq_addr_reg;
  assign m_cmd_new_data = cmd_new_data_reg;
  assign m_cmd_harq_en = cmd_harq_en_reg;
  assign m_cmd_drop = cmd_drop_reg;
  assign m_cmd_aborted = cmd_aborted_reg;

  // Step the HARQ address by whole beats of the job's format
  wire [`NRV_HARQ_BEATS_W-1:0] harq_beats = tbp[`NRV_TBP_HARQ_BEATS];
  wire [ADDR_W-1:0] harq_stride = {{(ADDR_W - `NRV_HARQ_BEATS_W - 6) {1'b0}}, harq_beats, 6'd0};

  // Code-block parameters shared by every command of the job
  wire [`NRV_CBP_W-1:0] start_cbp;
  assign start_cbp[`NRV_CBP_BG2] = tbp[`NRV_TBP_BG2];
  assign start_cbp[`NRV_CBP_ZC] = tbp[`NRV_TBP_ZC];
  assign start_cbp[`NRV_CBP_ILS] = tbp[`NRV_TBP_ILS];
  assign start_cbp[`NRV_CBP_KPRIME] = tbp[`NRV_TBP_KPRIME];
  assign start_cbp[`NRV_CBP_MAX_ITER] = hold_max_iter;
  assign start_cbp[`NRV_CBP_ITER_CAP] = hold_iter_cap;
  assign start_cbp[`NRV_CBP_ET_EN] = hold[H_ET_EN];
  assign start_cbp[`NRV_CBP_POOL_EN] = hold_pool_en;
  assign start_cbp[`NRV_CBP_SHIFT] = hold[H_SHIFT_LSB+:3];
  assign start_cbp[`NRV_CBP_OFFSET] = hold[H_OFFSET_LSB+:4];
  assign start_cbp[`NRV_CBP_TAG] = {hold_ring, tail_seq_reg, {CB_W{1'b0}}};
  assign start_cbp[`NRV_CBP_SKIP_THR] = hold[H_SKIP_THR_LSB+:SKIP_W];

  // Put the code-block index into the low bits of the tag
  reg [`NRV_CBP_W-1:0] iss_cmd_cbp;

  always @(*) begin
    iss_cmd_cbp = iss_cbp_reg;
    iss_cmd_cbp[`NRV_CBP_TAG] = iss_cbp_reg[`NRV_CBP_TAG] | {{(TAG_W - CB_W) {1'b0}}, iss_cb_reg};
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      iss_state_reg       <= ISS_IDLE;
      iss_idx_reg         <= {TABLE_ADDR_W{1'b0}};
      iss_tbp_reg         <= {`NRV_TBP_W{1'b0}};
      iss_cb_reg          <= {CB_W{1'b0}};
      iss_in_addr_reg     <= {ADDR_W{1'b0}};
      iss_harq_addr_reg   <= {ADDR_W{1'b0}};
      iss_harq_stride_reg <= {ADDR_W{1'b0}};
      iss_new_data_reg    <= 1'b0;
      iss_harq_en_reg     <= 1'b0;
      iss_cbp_reg         <= {`NRV_CBP_W{1'b0}};
      cmd_valid_reg       <= 1'b0;
      cmd_tbp_reg         <= {`NRV_TBP_W{1'b0}};
      cmd_cbp_reg         <= {`NRV_CBP_W{1'b0}};
      cmd_e_reg           <= {`NRV_E_W{1'b0}};
      cmd_last_cb_reg     <= 1'b0;
      cmd_harq_addr_reg   <= {ADDR_W{1'b0}};
      cmd_new_data_reg    <= 1'b0;
      cmd_harq_en_reg     <= 1'b0;
      cmd_drop_reg        <= 1'b0;
      cmd_aborted_reg     <= 1'b0;
    end else begin
      // Start a job
      if (start_run) begin
        iss_state_reg       <= ISS_READ;
        iss_idx_reg         <= tail_idx;
        iss_tbp_reg         <= tbp;
        iss_cb_reg          <= {CB_W{1'b0}};
        iss_in_addr_reg     <= hold[H_IN_ADDR_LSB+:ADDR_W];
        iss_harq_addr_reg   <= hold_harq_addr;
        iss_harq_stride_reg <= harq_stride;
        iss_new_data_reg    <= hold[H_NEW_DATA];
        iss_harq_en_reg     <= hold_harq_en;
        iss_cbp_reg         <= start_cbp;
      end

      if (read_take) iss_state_reg <= ISS_CMD;

      // Load the next command
      if (cmd_take) cmd_valid_reg <= 1'b0;
      if (cmd_valid_reg && cmd_abort_hit) cmd_aborted_reg <= 1'b1;
      if (cmd_load) begin
        cmd_valid_reg <= 1'b1;
        cmd_tbp_reg <= iss_tbp_reg;
        cmd_cbp_reg <= iss_cmd_cbp;
        cmd_e_reg <= iss_e;
        cmd_last_cb_reg <= iss_last_cb;
        cmd_harq_addr_reg <= iss_harq_addr_reg;
        cmd_new_data_reg <= iss_new_data_reg;
        cmd_harq_en_reg <= iss_harq_en_reg;
        cmd_drop_reg <= iss_drop;
        cmd_aborted_reg <= iss_abort_hit;
        iss_cb_reg <= iss_cb_reg + 1'b1;
        iss_harq_addr_reg <= iss_harq_addr_reg + iss_harq_stride_reg;
        if (iss_last_cb) iss_state_reg <= ISS_IDLE;
      end
    end
  end

  // Soft reads in flight, by table slot
  nrv_fifo #(
      .WIDTH (TABLE_ADDR_W),
      .DEPTH (TABLE_DEPTH),
      .ADDR_W(TABLE_ADDR_W)
  ) u_read_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(read_take),
      .s_ready(rdq_s_ready),
      .s_data (iss_idx_reg),
      .m_valid(rdq_m_valid),
      .m_ready(soft_rd_err_valid),
      .m_data (rdq_idx),
      .level  (rdq_level)
  );

  // Rank the halves for the code block at the load port, half h of core c at index 2*c+h
  wire load_bg2 = s_load_params[`NRV_CBP_BG2];
  wire [`NRV_ZC_W-1:0] load_zc = s_load_params[`NRV_CBP_ZC];
  wire core0_match = core0_idle || ((stream0_bg2 == load_bg2) && (stream0_zc == load_zc));
  wire core1_match = core1_idle || ((stream1_bg2 == load_bg2) && (stream1_zc == load_zc));
  wire [3:0] half_free = {load1_free, load0_free};
  wire [3:0] half_match = {{2{core1_match}}, {2{core0_match}}} & half_free;
  wire [3:0] half_slot = {hd1_free, hd0_free} & half_free;
  wire [3:0] best_match = half_match & half_slot;

  // Keep the best non-empty rank, then take its lowest index. The last half needs no test of its
  // own, because it is taken when none of the others is.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] route_rank = (best_match != 4'd0) ? best_match :
                          (half_match != 4'd0) ? half_match :
                          (half_slot != 4'd0) ? half_slot : half_free;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] route_pick = route_rank[0] ? 2'd0 : route_rank[1] ? 2'd1 : route_rank[2] ? 2'd2 : 2'd3;

  // Load routing
  reg route_active_reg;
  reg route_sink_reg;
  reg route_core_reg;
  reg route_half_reg;

  // Only the job sequence bits of the tag are used here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TAG_W-1:0] load_tag = s_load_params[`NRV_CBP_TAG];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SEQ_W-1:0] load_seq = load_tag[CB_W+:SEQ_W];
  wire load_is_head = !tab_empty && (load_seq == head_seq_reg);
  wire order_s_ready;
  wire marker_push;
  wire head_aborted = tab_aborted_reg[head_idx];
  wire route_core_free = (half_free != 4'd0) || head_aborted;
  wire route_decide = !route_active_reg && s_load_valid && load_is_head && route_core_free &&
                      order_s_ready && !marker_push;
  wire load_take = s_load_valid && s_load_ready;

  assign m_load0_valid = route_active_reg && !route_sink_reg && !route_core_reg && s_load_valid;
  assign m_load1_valid = route_active_reg && !route_sink_reg && route_core_reg && s_load_valid;
  assign s_load_ready = route_active_reg && (route_sink_reg || (!route_core_reg && m_load0_ready) ||
                                             (route_core_reg && m_load1_ready));
  assign m_load0_half = route_half_reg;
  assign m_load0_params = s_load_params;
  assign m_load0_llr = s_load_llr;
  assign m_load0_filler = s_load_filler;
  assign m_load0_last = s_load_last;
  assign m_load1_half = route_half_reg;
  assign m_load1_params = s_load_params;
  assign m_load1_llr = s_load_llr;
  assign m_load1_filler = s_load_filler;
  assign m_load1_last = s_load_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      route_active_reg <= 1'b0;
      route_sink_reg   <= 1'b0;
      route_core_reg   <= 1'b0;
      route_half_reg   <= 1'b0;
    end else begin
      if (route_decide) begin
        route_active_reg <= 1'b1;
        route_sink_reg   <= head_aborted;
        route_core_reg   <= route_pick[1];
        route_half_reg   <= route_pick[0];
      end
      if (load_take && s_load_last) route_active_reg <= 1'b0;
    end
  end

  // Push code-block entries and job markers in dispatch order
  wire head_done = !tab_empty && tab_issue_done_reg[head_idx] &&
                   (tab_answered_reg[head_idx] == tab_issued_reg[head_idx]) &&
                   !tab_read_wait_reg[head_idx] && !route_active_reg;

  assign marker_push = head_done && order_s_ready;

  wire route_entry = route_decide && !head_aborted;
  wire [ORDER_W-1:0] marker_entry;
  assign marker_entry[O_MARKER] = 1'b1;
  assign marker_entry[O_CORE] = 1'b0;
  assign marker_entry[O_STATUS_LSB+:8] = head_aborted ? `NRV_ST_ABORTED : tab_status_reg[head_idx];
  assign marker_entry[O_PHASE_LSB+:4] = head_aborted ? `NRV_PH_NONE : tab_phase_reg[head_idx];
  assign marker_entry[O_COUNT_LSB+:C_W] = tab_loaded_reg[head_idx];
  assign marker_entry[O_RESP_LSB+:2] = head_aborted ? 2'b00 : tab_resp_reg[head_idx];

  wire [ORDER_W-1:0] block_entry;
  assign block_entry[O_MARKER] = 1'b0;
  assign block_entry[O_CORE] = route_pick[1];
  assign block_entry[O_HALF] = route_pick[0];
  assign block_entry[ORDER_W-1:O_HALF+1] = {(ORDER_W - O_HALF - 1) {1'b0}};

  nrv_fifo #(
      .WIDTH (ORDER_W),
      .DEPTH (ORDER_DEPTH),
      .ADDR_W(ORDER_ADDR_W)
  ) u_order (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(marker_push || route_entry),
      .s_ready(order_s_ready),
      .s_data (marker_push ? marker_entry : block_entry),
      .m_valid(m_order_valid),
      .m_ready(m_order_ready),
      .m_data (m_order_data),
      .level  (order_level)
  );

  // Job information, written when the job is started
  wire [INFO_W-1:0] info_entry;
  assign info_entry[I_TAG_LSB+:16] = hold[H_TAG_LSB+:16];
  assign info_entry[I_OPCODE_LSB+:4] = hold[H_OPCODE_LSB+:4];
  assign info_entry[I_RING_LSB+:RING_W] = hold_ring;
  assign info_entry[I_SEQ_LSB+:SEQ_W] = tail_seq_reg;
  assign info_entry[I_INDEX_LSB+:16] = hold[H_INDEX_LSB+:16];
  assign info_entry[I_COOKIE_LSB+:64] = hold[H_COOKIE_LSB+:64];
  assign info_entry[I_A_LSB+:`NRV_A_W] = tbp[`NRV_TBP_A];
  assign info_entry[I_C_LSB+:C_W] = param_err ? {C_W{1'b0}} : tbp[`NRV_TBP_C];
  assign info_entry[I_CRC24A] = tbp[`NRV_TBP_CRC24A];
  assign info_entry[I_KPRIME_LSB+:`NRV_K_W] = tbp[`NRV_TBP_KPRIME];
  assign info_entry[I_OUT_ADDR_LSB+:ADDR_W] = hold[H_OUT_ADDR_LSB+:ADDR_W];

  nrv_fifo #(
      .WIDTH (INFO_W),
      .DEPTH (INFO_DEPTH),
      .ADDR_W(INFO_ADDR_W)
  ) u_info (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(start),
      .s_ready(info_s_ready),
      .s_data (info_entry),
      .m_valid(m_info_valid),
      .m_ready(m_info_ready),
      .m_data (m_info_data),
      .level  (info_level)
  );

  assign pool_job_valid = start_run;
  assign pool_job_seq = tail_seq_reg;
  assign pool_job_ring = hold_ring;
  assign pool_job_max_iter = hold_max_iter;
  assign pool_job_iter_cap = hold_iter_cap;
  assign pool_job_pool_en = hold_pool_en;

  // Table updates
  wire status_take = s_status_valid && s_status_ready;
  wire [TABLE_ADDR_W-1:0] status_idx = s_status_tag[CB_W+:TABLE_ADDR_W];
  wire [7:0] status_code = (s_status_phase == `NRV_PH_HARQ_WR) ? `NRV_ST_DMA_WR_ERR : `NRV_ST_DMA_RD_ERR;
  wire soft_rd_fail = soft_rd_err_valid && soft_rd_resp[1];

  assign s_status_ready = run_reg;

  integer slot;
  always @(posedge clk) begin
    if (!rst_n) begin
      head_seq_reg <= {SEQ_W{1'b0}};
      tail_seq_reg <= {SEQ_W{1'b0}};
      for (slot = 0; slot < TABLE_DEPTH; slot = slot + 1) begin
        tab_ring_reg[slot]       <= {RING_W{1'b0}};
        tab_aborted_reg[slot]    <= 1'b0;
        tab_status_reg[slot]     <= `NRV_ST_OK;
        tab_phase_reg[slot]      <= `NRV_PH_NONE;
        tab_resp_reg[slot]       <= 2'b00;
        tab_issued_reg[slot]     <= {C_W{1'b0}};
        tab_issue_done_reg[slot] <= 1'b0;
        tab_answered_reg[slot]   <= {C_W{1'b0}};
        tab_loaded_reg[slot]     <= {C_W{1'b0}};
        tab_read_wait_reg[slot]  <= 1'b0;
      end
    end else begin
      // Abort every job of the ring
      if (abort_valid) begin
        for (slot = 0; slot < TABLE_DEPTH; slot = slot + 1) begin
          if (tab_ring_reg[slot] == abort_ring) tab_aborted_reg[slot] <= 1'b1;
        end
      end

      // Soft-read end, with its error. A read error takes precedence over a HARQ error of the
      // same job that was reported earlier, so the record does not depend on memory latency.
      if (soft_rd_err_valid && rdq_m_valid) begin
        tab_read_wait_reg[rdq_idx] <= 1'b0;
        if (soft_rd_resp[1] && ((tab_status_reg[rdq_idx] == `NRV_ST_OK) ||
                                (tab_phase_reg[rdq_idx] == `NRV_PH_HARQ_RD) ||
                                (tab_phase_reg[rdq_idx] == `NRV_PH_HARQ_WR))) begin
          tab_status_reg[rdq_idx] <= `NRV_ST_DMA_RD_ERR;
          tab_phase_reg[rdq_idx]  <= `NRV_PH_SOFT_RD;
          tab_resp_reg[rdq_idx]   <= soft_rd_resp;
        end
      end

      // Count the combiner status against its job and keep the first error
      if (status_take) begin
        tab_answered_reg[status_idx] <= tab_answered_reg[status_idx] + 1'b1;
        if (s_status_resp[1] && (tab_status_reg[status_idx] == `NRV_ST_OK) &&
            !(soft_rd_fail && (rdq_idx == status_idx))) begin
          tab_status_reg[status_idx] <= status_code;
          tab_phase_reg[status_idx]  <= s_status_phase;
          tab_resp_reg[status_idx]   <= s_status_resp;
        end
      end

      if (read_take) tab_read_wait_reg[iss_idx_reg] <= 1'b1;

      if (cmd_load) begin
        tab_issued_reg[iss_idx_reg] <= tab_issued_reg[iss_idx_reg] + 1'b1;
        if (iss_last_cb) tab_issue_done_reg[iss_idx_reg] <= 1'b1;
      end

      if (route_entry) begin
        tab_loaded_reg[head_idx] <= tab_loaded_reg[head_idx] + 1'b1;
      end

      if (marker_push) head_seq_reg <= head_seq_reg + 1'b1;

      // New job at the tail
      if (start) begin
        tail_seq_reg                 <= tail_seq_reg + 1'b1;
        tab_ring_reg[tail_idx]       <= hold_ring;
        tab_aborted_reg[tail_idx]    <= start_abort && !param_err;
        tab_status_reg[tail_idx]     <= param_err ? `NRV_ST_PARAM_ERR : `NRV_ST_OK;
        tab_phase_reg[tail_idx]      <= `NRV_PH_NONE;
        tab_resp_reg[tail_idx]       <= 2'b00;
        tab_issued_reg[tail_idx]     <= {C_W{1'b0}};
        tab_issue_done_reg[tail_idx] <= !start_run;
        tab_answered_reg[tail_idx]   <= {C_W{1'b0}};
        tab_loaded_reg[tail_idx]     <= {C_W{1'b0}};
        tab_read_wait_reg[tail_idx]  <= 1'b0;
      end
    end
  end

  // Count jobs in parameter derivation per ring, so that an abort covers them
  integer ring;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (ring = 0; ring < RINGS; ring = ring + 1) begin
        param_live_reg[ring]  <= {PARAM_CNT_W{1'b0}};
        param_abort_reg[ring] <= {PARAM_CNT_W{1'b0}};
      end
    end else begin
      for (ring = 0; ring < RINGS; ring = ring + 1) begin
        param_live_reg[ring] <= param_live_reg[ring] +
                                {{(PARAM_CNT_W - 1) {1'b0}}, job_take && (s_job_ring == ring[RING_W-1:0])} -
                                {{(PARAM_CNT_W - 1) {1'b0}}, start && (hold_ring == ring[RING_W-1:0])};
        if (abort_valid && (abort_ring == ring[RING_W-1:0])) begin
          param_abort_reg[ring] <= param_live_reg[ring] +
                                   {{(PARAM_CNT_W - 1) {1'b0}}, job_take && (s_job_ring == ring[RING_W-1:0])} -
                                   {{(PARAM_CNT_W - 1) {1'b0}}, start && (hold_ring == ring[RING_W-1:0])};
        end else if (start && (hold_ring == ring[RING_W-1:0]) && (param_abort_reg[ring] != {PARAM_CNT_W{1'b0}})) begin
          param_abort_reg[ring] <= param_abort_reg[ring] - 1'b1;
        end
      end
    end
  end

endmodule
