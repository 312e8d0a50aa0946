// Code-block retirement and decode completion

`include "nrv_defs.vh"

module nrv_reassembly #(
    parameter ORDER_W = 23,
    parameter INFO_W  = 216
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // Dispatch order and job information
    input  wire                       s_order_valid,
    output wire                       s_order_ready,
    input  wire [        ORDER_W-1:0] s_order_data,
    input  wire                       s_info_valid,
    output wire                       s_info_ready,
    input  wire [         INFO_W-1:0] s_info_data,
    input  wire                       job_taken_valid,
    input  wire [    `NRV_RING_W-1:0] job_taken_ring,
    input  wire                       abort_valid,
    input  wire [    `NRV_RING_W-1:0] abort_ring,
    // Hard decisions of core 0
    input  wire                       s_hd0_valid,
    output wire                       s_hd0_ready,
    input  wire [      `NRV_HD_W-1:0] s_hd0_data,
    input  wire                       s_hd0_last,
    input  wire [     `NRV_CBR_W-1:0] s_hd0_result,
    input  wire                       s_hd0_half,
    // Hard decisions of core 1
    input  wire                       s_hd1_valid,
    output wire                       s_hd1_ready,
    input  wire [      `NRV_HD_W-1:0] s_hd1_data,
    input  wire                       s_hd1_last,
    input  wire [     `NRV_CBR_W-1:0] s_hd1_result,
    input  wire                       s_hd1_half,
    // Decoded TB write
    output wire                       m_out_wr_req_valid,
    input  wire                       m_out_wr_req_ready,
    output wire [`NRV_AXI_ADDR_W-1:0] m_out_wr_req_addr,
    output wire [     `NRV_LEN_W-1:0] m_out_wr_req_len,
    output wire                       m_out_wr_valid,
    input  wire                       m_out_wr_ready,
    output wire [`NRV_AXI_DATA_W-1:0] m_out_wr_data,
    output wire                       m_out_wr_last,
    input  wire                       s_out_wr_resp_valid,
    output wire                       s_out_wr_resp_ready,
    input  wire [                1:0] s_out_wr_resp_code,
    // Completion records
    output wire                       m_cpl_valid,
    input  wire                       m_cpl_ready,
    output wire [     `NRV_CPL_W-1:0] m_cpl_record
);

  // Order entry fields
  localparam O_MARKER = 0;
  localparam O_CORE = 1;
  localparam O_HALF = 2;
  localparam O_STATUS_LSB = 2;
  localparam O_PHASE_LSB = 10;
  localparam O_COUNT_LSB = 14;
  localparam O_RESP_LSB = 21;

  // Job information fields
  localparam I_TAG_LSB = 0;
  localparam I_OPCODE_LSB = 16;
  localparam I_RING_LSB = 20;
  localparam I_INDEX_LSB = 30;
  localparam I_COOKIE_LSB = 46;
  localparam I_A_LSB = 110;
  localparam I_C_LSB = 130;
  localparam I_CRC24A = 137;
  localparam I_KPRIME_LSB = 138;
  localparam I_OUT_ADDR_LSB = 152;

  localparam C_W = `NRV_C_W;
  localparam RING_W = `NRV_RING_W;
  localparam RINGS = `NRV_RINGS;
  localparam ITER_W = `NRV_ITER_W;
  localparam MAX_C = `NRV_MAX_C;
  localparam BYTES_W = `NRV_A_W - 3;
  localparam KBYTES_W = `NRV_K_W - 3;
  localparam LIVE_W = 6;

  // Retire states
  localparam RT_IDLE = 2'd0;
  localparam RT_BLOCK = 2'd1;
  localparam RT_CLOSE = 2'd2;

  // Current job
  reg [1:0] rt_state_reg;
  reg [C_W-1:0] rt_cb_reg;
  reg rt_write_reg;
  reg rt_req_pending_reg;
  reg rt_incomplete_reg;
  reg [MAX_C-1:0] rt_fail_map_reg;
  reg [C_W-1:0] rt_good_reg;
  reg [15:0] rt_iter_sum_reg;
  reg [ITER_W-1:0] rt_iter_min_reg;
  reg [ITER_W-1:0] rt_iter_max_reg;
  reg rt_decoded_reg;

  // Code block waiting for its CRC result
  reg pend_valid_reg;
  reg [5:0] pend_cb_reg;
  reg pend_converged_reg;
  reg [ITER_W-1:0] pend_iters_reg;

  wire info_multi = (s_info_data[I_C_LSB+:C_W] > 7'd1);
  wire order_marker = s_order_data[O_MARKER];
  wire order_core = s_order_data[O_CORE];

  // Pick the core named by the order entry
  wire hd_valid = order_core ? s_hd1_valid : s_hd0_valid;
  wire [`NRV_HD_W-1:0] hd_data = order_core ? s_hd1_data : s_hd0_data;
  wire hd_last = order_core ? s_hd1_last : s_hd0_last;
  // The result tag is checked by the bound checker only
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`NRV_CBR_W-1:0] hd_result = order_core ? s_hd1_result : s_hd0_result;
  /* verilator lint_on UNUSEDSIGNAL */
  wire hd_aborted = hd_result[`NRV_CBR_ABORTED];

  // A core returns its code blocks in its own dispatch order, so the half never selects data. The
  // checker and the ordering proof use it to confirm that the block taken came from the named half.
  wire order_half = s_order_data[O_HALF];
  wire hd_half = order_core ? s_hd1_half : s_hd0_half;
  /* verilator lint_off UNUSEDSIGNAL */
  wire hd_half_ok = (hd_half == order_half);
  /* verilator lint_on UNUSEDSIGNAL */

  wire seg_job_ready;
  wire seg_hd_ready;
  wire seg_fin_ready;
  wire seg_out_valid;
  wire seg_cb_valid;
  wire seg_cb_crc_ok;
  wire seg_tb_crc_ok;
  wire seg_busy;

  wire in_block = (rt_state_reg == RT_BLOCK) && s_order_valid && !order_marker;
  wire hd_ready = in_block && (hd_aborted || seg_hd_ready);
  wire hd_take = hd_valid && hd_ready;
  wire block_end = hd_take && hd_last;

  assign s_hd0_ready = hd_ready && !order_core;
  assign s_hd1_ready = hd_ready && order_core;

  // Completion stage handshake
  reg cs_busy_reg;
  wire cs_free;

  wire job_begin = (rt_state_reg == RT_IDLE) && s_info_valid && s_order_valid && (order_marker || seg_job_ready);
  wire begin_write = job_begin && !order_marker;
  wire marker_take = (rt_state_reg == RT_BLOCK) && s_order_valid && order_marker && seg_fin_ready && !pend_valid_reg;
  wire empty_marker_take = job_begin && order_marker;
  wire close_ready = (rt_state_reg == RT_CLOSE) && !seg_busy && !rt_req_pending_reg && cs_free;
  wire handover = close_ready || (empty_marker_take && cs_free);

  assign s_order_ready = block_end || marker_take || (empty_marker_take && cs_free);
  assign s_info_ready  = handover;

  // Marker of the job in progress
  reg [7:0] rt_status_reg;
  reg [3:0] rt_phase_reg;
  reg [1:0] rt_resp_reg;
  reg [C_W-1:0] rt_count_reg;

  // Output write request
  assign m_out_wr_req_valid = rt_req_pending_reg;
  assign m_out_wr_req_addr  = s_info_data[I_OUT_ADDR_LSB+:`NRV_AXI_ADDR_W];
  assign m_out_wr_req_len   = {{(`NRV_LEN_W - BYTES_W) {1'b0}}, s_info_data[I_A_LSB+3+:BYTES_W]};

  // Receive segmentation
  nrv_seg_rx u_seg (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_job_valid       (begin_write),
      .s_job_ready       (seg_job_ready),
      .s_job_a_bytes     (s_info_data[I_A_LSB+3+:BYTES_W]),
      .s_job_kprime_bytes(s_info_data[I_KPRIME_LSB+3+:KBYTES_W]),
      .s_job_multi       (info_multi),
      .s_job_crc24a      (s_info_data[I_CRC24A]),
      .s_hd_valid        (in_block && hd_valid && !hd_aborted),
      .s_hd_ready        (seg_hd_ready),
      .s_hd_data         (hd_data),
      .s_hd_last         (hd_last),
      .fin_valid         (marker_take),
      .fin_ready         (seg_fin_ready),
      .m_out_valid       (seg_out_valid),
      .m_out_ready       (m_out_wr_ready && !rt_req_pending_reg),
      .m_out_data        (m_out_wr_data),
      .m_out_last        (m_out_wr_last),
      .cb_valid          (seg_cb_valid),
      .cb_crc_ok         (seg_cb_crc_ok),
      .tb_crc_ok         (seg_tb_crc_ok),
      .busy              (seg_busy)
  );

  // Hold data until the request has gone
  assign m_out_wr_valid = seg_out_valid && !rt_req_pending_reg;

  // Fail map starts with every code block of the job set
  wire [MAX_C-1:0] all_blocks;
  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < MAX_C; bit_index = bit_index + 1) begin : g_all
      assign all_blocks[bit_index] = (bit_index < s_info_data[I_C_LSB+:C_W]);
    end
  endgenerate

  wire block_good = pend_converged_reg && seg_cb_crc_ok;

  always @(posedge clk) begin
    if (!rst_n) begin
      rt_state_reg       <= RT_IDLE;
      rt_cb_reg          <= {C_W{1'b0}};
      rt_write_reg       <= 1'b0;
      rt_req_pending_reg <= 1'b0;
      rt_incomplete_reg  <= 1'b0;
      rt_fail_map_reg    <= {MAX_C{1'b0}};
      rt_good_reg        <= {C_W{1'b0}};
      rt_iter_sum_reg    <= 16'd0;
      rt_iter_min_reg    <= {ITER_W{1'b0}};
      rt_iter_max_reg    <= {ITER_W{1'b0}};
      rt_decoded_reg     <= 1'b0;
      rt_status_reg      <= `NRV_ST_OK;
      rt_phase_reg       <= `NRV_PH_NONE;
      rt_resp_reg        <= 2'b00;
      rt_count_reg       <= {C_W{1'b0}};
      pend_valid_reg     <= 1'b0;
      pend_cb_reg        <= 6'd0;
      pend_converged_reg <= 1'b0;
      pend_iters_reg     <= {ITER_W{1'b0}};
    end else begin
      // Start a job
      if (job_begin) begin
        rt_cb_reg         <= {C_W{1'b0}};
        rt_write_reg      <= !order_marker;
        rt_incomplete_reg <= 1'b0;
        rt_fail_map_reg   <= all_blocks;
        rt_good_reg       <= {C_W{1'b0}};
        rt_iter_sum_reg   <= 16'd0;
        rt_iter_min_reg   <= {ITER_W{1'b1}};
        rt_iter_max_reg   <= {ITER_W{1'b0}};
        rt_decoded_reg    <= 1'b0;
      end
      if (begin_write) begin
        rt_state_reg       <= RT_BLOCK;
        rt_req_pending_reg <= 1'b1;
      end
      if (empty_marker_take) begin
        rt_status_reg <= s_order_data[O_STATUS_LSB+:8];
        rt_phase_reg  <= s_order_data[O_PHASE_LSB+:4];
        rt_resp_reg   <= s_order_data[O_RESP_LSB+:2];
        rt_count_reg  <= {C_W{1'b0}};
      end

      if (m_out_wr_req_valid && m_out_wr_req_ready) rt_req_pending_reg <= 1'b0;

      // Retire a code block
      if (block_end) begin
        rt_cb_reg <= rt_cb_reg + 1'b1;
        if (hd_aborted) begin
          rt_incomplete_reg <= 1'b1;
        end else begin
          pend_valid_reg     <= 1'b1;
          pend_cb_reg        <= rt_cb_reg[5:0];
          pend_converged_reg <= hd_result[`NRV_CBR_CONVERGED];
          pend_iters_reg     <= hd_result[`NRV_CBR_ITERS];
        end
      end

      // Record its result once the CRC is known
      if (seg_cb_valid && pend_valid_reg) begin
        pend_valid_reg  <= 1'b0;
        rt_decoded_reg  <= 1'b1;
        rt_iter_sum_reg <= rt_iter_sum_reg + {{(16 - ITER_W) {1'b0}}, pend_iters_reg};
        if (pend_iters_reg < rt_iter_min_reg) rt_iter_min_reg <= pend_iters_reg;
        if (pend_iters_reg > rt_iter_max_reg) rt_iter_max_reg <= pend_iters_reg;
        if (block_good) begin
          rt_fail_map_reg[pend_cb_reg] <= 1'b0;
          rt_good_reg <= rt_good_reg + 1'b1;
        end
      end

      // Close the job at its marker
      if (marker_take) begin
        rt_state_reg  <= RT_CLOSE;
        rt_status_reg <= s_order_data[O_STATUS_LSB+:8];
        rt_phase_reg  <= s_order_data[O_PHASE_LSB+:4];
        rt_resp_reg   <= s_order_data[O_RESP_LSB+:2];
        rt_count_reg  <= s_order_data[O_COUNT_LSB+:C_W];
      end

      if (close_ready) rt_state_reg <= RT_IDLE;
    end
  end

  // Complete the job after its write response
  reg cs_wait_resp_reg;
  reg [1:0] cs_wr_resp_reg;
  reg cs_raised_reg;
  reg [15:0] cs_tag_reg;
  reg [3:0] cs_opcode_reg;
  reg [RING_W-1:0] cs_ring_reg;
  reg [15:0] cs_index_reg;
  reg [63:0] cs_cookie_reg;
  reg [7:0] cs_status_reg;
  reg [3:0] cs_phase_reg;
  reg [1:0] cs_resp_reg;
  reg cs_tb_crc_ok_reg;
  reg [C_W-1:0] cs_c_reg;
  reg [C_W-1:0] cs_fail_count_reg;
  reg [MAX_C-1:0] cs_fail_map_reg;
  reg [15:0] cs_iter_sum_reg;
  reg [ITER_W-1:0] cs_iter_min_reg;
  reg [ITER_W-1:0] cs_iter_max_reg;

  reg [LIVE_W-1:0] live_reg[0:RINGS-1];
  reg [LIVE_W-1:0] abort_left_reg[0:RINGS-1];

  wire resp_take = s_out_wr_resp_valid && s_out_wr_resp_ready;
  wire raise_record = cs_busy_reg && !cs_raised_reg && !cs_wait_resp_reg;
  wire raise_aborted = (abort_left_reg[cs_ring_reg] != {LIVE_W{1'b0}});
  wire cpl_take = m_cpl_valid && m_cpl_ready;

  assign cs_free = !cs_busy_reg || cpl_take;
  assign s_out_wr_resp_ready = cs_busy_reg && cs_wait_resp_reg;
  assign m_cpl_valid = cs_raised_reg;

  // Job status as handed over
  wire [C_W-1:0] info_c = s_info_data[I_C_LSB+:C_W];
  wire job_whole = rt_write_reg && !rt_incomplete_reg && (rt_count_reg == info_c);
  wire [C_W-1:0] rt_fail_count = info_c - rt_good_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      cs_busy_reg       <= 1'b0;
      cs_wait_resp_reg  <= 1'b0;
      cs_wr_resp_reg    <= 2'b00;
      cs_raised_reg     <= 1'b0;
      cs_tag_reg        <= 16'd0;
      cs_opcode_reg     <= 4'd0;
      cs_ring_reg       <= {RING_W{1'b0}};
      cs_index_reg      <= 16'd0;
      cs_cookie_reg     <= 64'd0;
      cs_status_reg     <= `NRV_ST_OK;
      cs_phase_reg      <= `NRV_PH_NONE;
      cs_resp_reg       <= 2'b00;
      cs_tb_crc_ok_reg  <= 1'b0;
      cs_c_reg          <= {C_W{1'b0}};
      cs_fail_count_reg <= {C_W{1'b0}};
      cs_fail_map_reg   <= {MAX_C{1'b0}};
      cs_iter_sum_reg   <= 16'd0;
      cs_iter_min_reg   <= {ITER_W{1'b0}};
      cs_iter_max_reg   <= {ITER_W{1'b0}};
    end else begin
      if (cpl_take) begin
        cs_busy_reg   <= 1'b0;
        cs_raised_reg <= 1'b0;
      end

      // Take the finished job
      if (handover) begin
        cs_busy_reg       <= 1'b1;
        cs_raised_reg     <= 1'b0;
        cs_wait_resp_reg  <= close_ready && rt_write_reg;
        cs_wr_resp_reg    <= 2'b00;
        cs_tag_reg        <= s_info_data[I_TAG_LSB+:16];
        cs_opcode_reg     <= s_info_data[I_OPCODE_LSB+:4];
        cs_ring_reg       <= s_info_data[I_RING_LSB+:RING_W];
        cs_index_reg      <= s_info_data[I_INDEX_LSB+:16];
        cs_cookie_reg     <= s_info_data[I_COOKIE_LSB+:64];
        cs_c_reg          <= info_c;
        cs_tb_crc_ok_reg  <= close_ready && job_whole && seg_tb_crc_ok;
        cs_fail_count_reg <= close_ready ? rt_fail_count : info_c;
        cs_fail_map_reg   <= close_ready ? rt_fail_map_reg : all_blocks;
        cs_iter_sum_reg   <= close_ready ? rt_iter_sum_reg : 16'd0;
        cs_iter_min_reg   <= (close_ready && rt_decoded_reg) ? rt_iter_min_reg : {ITER_W{1'b0}};
        cs_iter_max_reg   <= close_ready ? rt_iter_max_reg : {ITER_W{1'b0}};
        cs_status_reg     <= close_ready ? rt_status_reg : s_order_data[O_STATUS_LSB+:8];
        cs_phase_reg      <= close_ready ? rt_phase_reg : s_order_data[O_PHASE_LSB+:4];
        cs_resp_reg       <= close_ready ? rt_resp_reg : s_order_data[O_RESP_LSB+:2];
      end

      if (resp_take) begin
        cs_wait_resp_reg <= 1'b0;
        cs_wr_resp_reg   <= s_out_wr_resp_code;
      end

      // Raise the record, with an abort still pending for the ring taking precedence
      if (raise_record) begin
        cs_raised_reg <= 1'b1;
        if (raise_aborted) begin
          cs_status_reg    <= `NRV_ST_ABORTED;
          cs_phase_reg     <= `NRV_PH_NONE;
          cs_resp_reg      <= 2'b00;
          cs_tb_crc_ok_reg <= 1'b0;
        end else if (cs_wr_resp_reg[1] && (cs_status_reg == `NRV_ST_OK)) begin
          cs_status_reg <= `NRV_ST_DMA_WR_ERR;
          cs_phase_reg  <= `NRV_PH_OUT_WR;
          cs_resp_reg   <= cs_wr_resp_reg;
        end
      end
    end
  end

  // Jobs per ring not yet raised, and how many of them an abort covers
  integer ring;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (ring = 0; ring < RINGS; ring = ring + 1) begin
        live_reg[ring]       <= {LIVE_W{1'b0}};
        abort_left_reg[ring] <= {LIVE_W{1'b0}};
      end
    end else begin
      for (ring = 0; ring < RINGS; ring = ring + 1) begin
        live_reg[ring] <= live_reg[ring] +
                          {{(LIVE_W - 1) {1'b0}}, job_taken_valid && (job_taken_ring == ring[RING_W-1:0])} -
                          {{(LIVE_W - 1) {1'b0}}, raise_record && (cs_ring_reg == ring[RING_W-1:0])};
        if (abort_valid && (abort_ring == ring[RING_W-1:0])) begin
          abort_left_reg[ring] <= live_reg[ring] +
                                  {{(LIVE_W - 1) {1'b0}}, job_taken_valid && (job_taken_ring == ring[RING_W-1:0])} -
                                  {{(LIVE_W - 1) {1'b0}}, raise_record && (cs_ring_reg == ring[RING_W-1:0])};
        end else if (raise_record && (cs_ring_reg == ring[RING_W-1:0]) && raise_aborted) begin
          abort_left_reg[ring] <= abort_left_reg[ring] - 1'b1;
        end
      end
    end
  end

  // Record layout
  reg [`NRV_CPL_W-1:0] record;
  always @* begin
    record = {`NRV_CPL_W{1'b0}};
    record[`NRV_R_TAG] = cs_tag_reg;
    record[`NRV_R_OPCODE] = cs_opcode_reg;
    record[`NRV_R_RING] = cs_ring_reg;
    record[`NRV_R_STATUS] = cs_status_reg;
    record[`NRV_R_TB_CRC_OK] = cs_tb_crc_ok_reg;
    record[`NRV_R_RESP] = cs_resp_reg;
    record[`NRV_R_PHASE] = cs_phase_reg;
    record[`NRV_R_C] = cs_c_reg;
    record[`NRV_R_FAIL_COUNT] = cs_fail_count_reg;
    record[`NRV_R_FAIL_MAP] = cs_fail_map_reg;
    record[`NRV_R_ITER_SUM] = cs_iter_sum_reg;
    record[`NRV_R_ITER_MIN] = {3'd0, cs_iter_min_reg};
    record[`NRV_R_ITER_MAX] = {3'd0, cs_iter_max_reg};
    record[`NRV_R_DESC_INDEX] = cs_index_reg;
    record[`NRV_R_COOKIE] = cs_cookie_reg;
  end

  assign m_cpl_record = record;

endmodule
