// Decode path shared by both tops

`include "nrv_defs.vh"

module nrv_dec_path #(
    parameter LANES = `NRV_LANES
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       s_job_valid,
    output wire                       s_job_ready,
    input  wire [    `NRV_DESC_W-1:0] s_job_desc,
    input  wire [    `NRV_RING_W-1:0] s_job_ring,
    input  wire [               15:0] s_job_index,
    input  wire                       abort_valid,
    input  wire [    `NRV_RING_W-1:0] abort_ring,
    output wire                       soft_skip,
    output wire                       m_soft_rd_req_valid,
    input  wire                       m_soft_rd_req_ready,
    output wire [`NRV_AXI_ADDR_W-1:0] m_soft_rd_req_addr,
    output wire [     `NRV_LEN_W-1:0] m_soft_rd_req_len,
    input  wire                       s_soft_valid,
    output wire                       s_soft_ready,
    input  wire [`NRV_AXI_DATA_W-1:0] s_soft_data,
    input  wire                       s_soft_last,
    input  wire [                1:0] s_soft_resp,
    output wire                       m_harq_rd_req_valid,
    input  wire                       m_harq_rd_req_ready,
    output wire [`NRV_AXI_ADDR_W-1:0] m_harq_rd_req_addr,
    output wire [     `NRV_LEN_W-1:0] m_harq_rd_req_len,
    input  wire                       m_harq_rd_valid,
    output wire                       m_harq_rd_ready,
    input  wire [`NRV_AXI_DATA_W-1:0] m_harq_rd_data,
    input  wire                       m_harq_rd_last,
    input  wire [                1:0] m_harq_rd_resp,
    output wire                       m_harq_wr_req_valid,
    input  wire                       m_harq_wr_req_ready,
    output wire [`NRV_AXI_ADDR_W-1:0] m_harq_wr_req_addr,
    output wire [     `NRV_LEN_W-1:0] m_harq_wr_req_len,
    output wire                       m_harq_wr_valid,
    input  wire                       m_harq_wr_ready,
    output wire [`NRV_AXI_DATA_W-1:0] m_harq_wr_data,
    output wire                       m_harq_wr_last,
    input  wire                       m_harq_wr_resp_valid,
    output wire                       m_harq_wr_resp_ready,
    input  wire [                1:0] m_harq_wr_resp_code,
    output wire                       m_out_wr_req_valid,
    input  wire                       m_out_wr_req_ready,
    output wire [`NRV_AXI_ADDR_W-1:0] m_out_wr_req_addr,
    output wire [     `NRV_LEN_W-1:0] m_out_wr_req_len,
    output wire                       m_out_wr_valid,
    input  wire                       m_out_wr_ready,
    output wire [`NRV_AXI_DATA_W-1:0] m_out_wr_data,
    output wire                       m_out_wr_last,
    input  wire                       m_out_wr_resp_valid,
    output wire                       m_out_wr_resp_ready,
    input  wire [                1:0] m_out_wr_resp_code,
    output wire                       m_cpl_valid,
    input  wire                       m_cpl_ready,
    output wire [     `NRV_CPL_W-1:0] m_cpl_record,
    output wire                       stat_cb_valid,
    output wire                       stat_cb_good,
    output wire [    `NRV_ITER_W-1:0] stat_cb_iters,
    output wire [`NRV_SKIP_CNT_W-1:0] stat_cb_skipped,
    output wire [                1:0] stat_left_out,
    input  wire [ `NRV_ADJ_BG1_W-1:0] offset_adj_bg1,
    input  wire [ `NRV_ADJ_BG2_W-1:0] offset_adj_bg2,
    input  wire [                1:0] min1_corr_en,
    output wire                       idle
);

  localparam ADDR_W = `NRV_AXI_ADDR_W;
  localparam DATA_W = `NRV_AXI_DATA_W;
  localparam ORDER_W = 23;
  localparam INFO_W = 216;
  localparam OPEN_W = 5;
  localparam SKIP_CNT_W = `NRV_SKIP_CNT_W;

  // Decode command path
  wire                          cmd_valid;
  wire                          cmd_ready;
  wire [        `NRV_TBP_W-1:0] cmd_tbp;
  wire [        `NRV_CBP_W-1:0] cmd_cbp;
  wire [          `NRV_E_W-1:0] cmd_e;
  wire                          cmd_last_cb;
  wire [            ADDR_W-1:0] cmd_harq_addr;
  wire                          cmd_new_data;
  wire                          cmd_harq_en;
  wire                          cmd_drop;
  wire                          cmd_aborted;
  wire                          status_valid;
  wire                          status_ready;
  wire [        `NRV_TAG_W-1:0] status_tag;
  wire [                   1:0] status_resp;
  wire [                   3:0] status_phase;
  wire                          load_valid;
  wire                          load_ready;
  wire [        `NRV_CBP_W-1:0] load_params;
  wire [            DATA_W-1:0] load_llr;
  wire [                  63:0] load_filler;
  wire                          load_last;
  wire                          order_valid;
  wire                          order_ready;
  wire [           ORDER_W-1:0] order_data;
  wire                          info_valid;
  wire                          info_ready;
  wire [            INFO_W-1:0] info_data;
  wire                          job_taken_valid;
  wire [                   2:0] job_taken_ring;
  wire                          pool_job_valid;
  wire [                   6:0] pool_job_seq;
  wire [                   2:0] pool_job_ring;
  wire [       `NRV_ITER_W-1:0] pool_job_max_iter;
  wire [       `NRV_ITER_W-1:0] pool_job_iter_cap;
  wire                          pool_job_pool_en;

  // Per-core signals, and per-half ones with half h of core c at bit and field 2*c+h
  wire [                   1:0] core_load_valid;
  wire [                   1:0] core_load_ready;
  wire [                   1:0] core_load_half;
  wire [      2*`NRV_CBP_W-1:0] core_load_params;
  wire [          2*DATA_W-1:0] core_load_llr;
  wire [              2*64-1:0] core_load_filler;
  wire [                   1:0] core_load_last;
  wire [                   3:0] core_load_free;
  wire [                   3:0] core_hd_free;
  wire [                   1:0] core_idle;
  wire [                   1:0] core_stream_bg2;
  wire [       2*`NRV_ZC_W-1:0] core_stream_zc;
  wire [                   3:0] pool_req_valid;
  wire [                   3:0] pool_req_ready;
  wire [      4*`NRV_TAG_W-1:0] pool_req_tag;
  wire [     4*`NRV_ITER_W-1:0] pool_req_iters;
  wire [                   3:0] pool_grant_valid;
  wire [                   3:0] pool_grant;
  wire [                   3:0] done_valid;
  wire [      4*`NRV_TAG_W-1:0] done_tag;
  wire [     4*`NRV_ITER_W-1:0] done_iters;
  wire [      4*SKIP_CNT_W-1:0] done_skipped;
  wire [                   1:0] left_out;
  // The converged flag reaches the statistics through the hard-decision result instead
  /* verilator lint_off UNUSEDSIGNAL */
  wire [                   3:0] done_converged;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [                   1:0] hd_valid;
  wire [                   1:0] hd_ready;
  wire [       2*`NRV_HD_W-1:0] hd_data;
  wire [                   1:0] hd_last;
  wire [      2*`NRV_CBR_W-1:0] hd_result;
  wire [                   1:0] hd_half;

  // Decode statistics from the hard-decision streams
  wire                          stat_core1;
  wire                          stat_cb_aborted;

  wire [`NRV_CBR_CONVERGED+1:0] stat_result;

  assign stat_core1 = hd_valid[1] && hd_ready[1] && hd_last[1];
  assign stat_result = stat_core1 ? hd_result[`NRV_CBR_W+:`NRV_CBR_CONVERGED+2] : hd_result[0+:`NRV_CBR_CONVERGED+2];
  assign stat_cb_aborted = stat_result[`NRV_CBR_ABORTED];
  assign stat_cb_good = stat_result[`NRV_CBR_CONVERGED];
  assign stat_cb_iters = stat_result[`NRV_CBR_ITERS];
  assign stat_cb_valid = |(hd_valid & hd_ready & hd_last) && !stat_cb_aborted;

  // Skip counts of the code blocks that each half finished and its core has not yet sent. A half
  // sends its code blocks in the order they finished, and holds at most two, one per hard-decision slot.
  wire [4*SKIP_CNT_W-1:0] skip_head;

  genvar queue;
  generate
    for (queue = 0; queue < 4; queue = queue + 1) begin : g_skip_queue
      localparam CORE = queue / 2;
      localparam HALF = queue % 2;

      reg [SKIP_CNT_W-1:0] first_reg;
      reg [SKIP_CNT_W-1:0] second_reg;
      reg [1:0] count_reg;

      wire push = done_valid[queue];
      wire [SKIP_CNT_W-1:0] value = done_skipped[queue*SKIP_CNT_W+:SKIP_CNT_W];
      wire pop = hd_valid[CORE] && hd_ready[CORE] && hd_last[CORE] && (hd_half[CORE] == HALF[0]);

      always @(posedge clk) begin
        if (!rst_n) count_reg <= 2'd0;
        else count_reg <= count_reg + {1'b0, push} - {1'b0, pop};
      end

      always @(posedge clk) begin
        case ({
          push, pop
        })
          2'b10: begin
            if (count_reg == 2'd0) first_reg <= value;
            else second_reg <= value;
          end
          2'b01:   first_reg <= second_reg;
          2'b11: begin
            first_reg  <= (count_reg == 2'd1) ? value : second_reg;
            second_reg <= value;
          end
          default: ;
        endcase
      end

      assign skip_head[queue*SKIP_CNT_W+:SKIP_CNT_W] = first_reg;
    end
  endgenerate

  wire [1:0] stat_queue = {stat_core1, stat_core1 ? hd_half[1] : hd_half[0]};

  assign stat_cb_skipped = skip_head[stat_queue*SKIP_CNT_W+:SKIP_CNT_W];

  // Register the left-out pulses of both cores on their way to the register file
  reg [1:0] left_out_reg;

  always @(posedge clk) begin
    if (!rst_n) left_out_reg <= 2'b00;
    else left_out_reg <= left_out;
  end

  assign stat_left_out = left_out_reg;

  // Decode front end
  nrv_dispatch #(
      .ORDER_W(ORDER_W),
      .INFO_W (INFO_W)
  ) u_dispatch (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_job_valid        (s_job_valid),
      .s_job_ready        (s_job_ready),
      .s_job_desc         (s_job_desc),
      .s_job_ring         (s_job_ring),
      .s_job_index        (s_job_index),
      .abort_valid        (abort_valid),
      .abort_ring         (abort_ring),
      .soft_skip          (soft_skip),
      .m_soft_rd_req_valid(m_soft_rd_req_valid),
      .m_soft_rd_req_ready(m_soft_rd_req_ready),
      .m_soft_rd_req_addr (m_soft_rd_req_addr),
      .m_soft_rd_req_len  (m_soft_rd_req_len),
      .soft_rd_err_valid  (s_soft_valid && s_soft_ready && s_soft_last),
      .soft_rd_resp       (s_soft_resp),
      .m_cmd_valid        (cmd_valid),
      .m_cmd_ready        (cmd_ready),
      .m_cmd_tbp          (cmd_tbp),
      .m_cmd_cbp          (cmd_cbp),
      .m_cmd_e            (cmd_e),
      .m_cmd_last_cb      (cmd_last_cb),
      .m_cmd_harq_addr    (cmd_harq_addr),
      .m_cmd_new_data     (cmd_new_data),
      .m_cmd_harq_en      (cmd_harq_en),
      .m_cmd_drop         (cmd_drop),
      .m_cmd_aborted      (cmd_aborted),
      .s_status_valid     (status_valid),
      .s_status_ready     (status_ready),
      .s_status_tag       (status_tag),
      .s_status_resp      (status_resp),
      .s_status_phase     (status_phase),
      .s_load_valid       (load_valid),
      .s_load_ready       (load_ready),
      .s_load_params      (load_params),
      .s_load_llr         (load_llr),
      .s_load_filler      (load_filler),
      .s_load_last        (load_last),
      .m_load0_valid      (core_load_valid[0]),
      .m_load0_ready      (core_load_ready[0]),
      .m_load0_half       (core_load_half[0]),
      .m_load0_params     (core_load_params[0+:`NRV_CBP_W]),
      .m_load0_llr        (core_load_llr[0+:DATA_W]),
      .m_load0_filler     (core_load_filler[0+:64]),
      .m_load0_last       (core_load_last[0]),
      .load0_free         (core_load_free[1:0]),
      .hd0_free           (core_hd_free[1:0]),
      .core0_idle         (core_idle[0]),
      .stream0_bg2        (core_stream_bg2[0]),
      .stream0_zc         (core_stream_zc[0+:`NRV_ZC_W]),
      .m_load1_valid      (core_load_valid[1]),
      .m_load1_ready      (core_load_ready[1]),
      .m_load1_half       (core_load_half[1]),
      .m_load1_params     (core_load_params[`NRV_CBP_W+:`NRV_CBP_W]),
      .m_load1_llr        (core_load_llr[DATA_W+:DATA_W]),
      .m_load1_filler     (core_load_filler[64+:64]),
      .m_load1_last       (core_load_last[1]),
      .load1_free         (core_load_free[3:2]),
      .hd1_free           (core_hd_free[3:2]),
      .core1_idle         (core_idle[1]),
      .stream1_bg2        (core_stream_bg2[1]),
      .stream1_zc         (core_stream_zc[`NRV_ZC_W+:`NRV_ZC_W]),
      .m_order_valid      (order_valid),
      .m_order_ready      (order_ready),
      .m_order_data       (order_data),
      .m_info_valid       (info_valid),
      .m_info_ready       (info_ready),
      .m_info_data        (info_data),
      .job_taken_valid    (job_taken_valid),
      .job_taken_ring     (job_taken_ring),
      .pool_job_valid     (pool_job_valid),
      .pool_job_seq       (pool_job_seq),
      .pool_job_ring      (pool_job_ring),
      .pool_job_max_iter  (pool_job_max_iter),
      .pool_job_iter_cap  (pool_job_iter_cap),
      .pool_job_pool_en   (pool_job_pool_en)
  );

  // Rate recovery and HARQ combining
  nrv_rx_front #(
      .LANES(LANES)
  ) u_rx_front (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_cmd_valid         (cmd_valid),
      .s_cmd_ready         (cmd_ready),
      .s_cmd_tbp           (cmd_tbp),
      .s_cmd_cbp           (cmd_cbp),
      .s_cmd_e             (cmd_e),
      .s_cmd_last_cb       (cmd_last_cb),
      .s_cmd_harq_addr     (cmd_harq_addr),
      .s_cmd_new_data      (cmd_new_data),
      .s_cmd_harq_en       (cmd_harq_en),
      .s_cmd_drop          (cmd_drop),
      .s_cmd_aborted       (cmd_aborted),
      .s_soft_valid        (s_soft_valid),
      .s_soft_ready        (s_soft_ready),
      .s_soft_data         (s_soft_data),
      .abort_valid         (abort_valid),
      .abort_ring          (abort_ring),
      .m_harq_rd_req_valid (m_harq_rd_req_valid),
      .m_harq_rd_req_ready (m_harq_rd_req_ready),
      .m_harq_rd_req_addr  (m_harq_rd_req_addr),
      .m_harq_rd_req_len   (m_harq_rd_req_len),
      .m_harq_rd_valid     (m_harq_rd_valid),
      .m_harq_rd_ready     (m_harq_rd_ready),
      .m_harq_rd_data      (m_harq_rd_data),
      .m_harq_rd_last      (m_harq_rd_last),
      .m_harq_rd_resp      (m_harq_rd_resp),
      .m_harq_wr_req_valid (m_harq_wr_req_valid),
      .m_harq_wr_req_ready (m_harq_wr_req_ready),
      .m_harq_wr_req_addr  (m_harq_wr_req_addr),
      .m_harq_wr_req_len   (m_harq_wr_req_len),
      .m_harq_wr_valid     (m_harq_wr_valid),
      .m_harq_wr_ready     (m_harq_wr_ready),
      .m_harq_wr_data      (m_harq_wr_data),
      .m_harq_wr_last      (m_harq_wr_last),
      .m_harq_wr_resp_valid(m_harq_wr_resp_valid),
      .m_harq_wr_resp_ready(m_harq_wr_resp_ready),
      .m_harq_wr_resp_code (m_harq_wr_resp_code),
      .m_load_valid        (load_valid),
      .m_load_ready        (load_ready),
      .m_load_params       (load_params),
      .m_load_llr          (load_llr),
      .m_load_filler       (load_filler),
      .m_load_last         (load_last),
      .m_status_valid      (status_valid),
      .m_status_ready      (status_ready),
      .m_status_tag        (status_tag),
      .m_status_resp       (status_resp),
      .m_status_phase      (status_phase)
  );

  // Decoder cores
  genvar core;
  generate
    for (core = 0; core < 2; core = core + 1) begin : g_core
      nrv_dec_core #(
          .LANES(LANES)
      ) u_core (
          .clk             (clk),
          .rst_n           (rst_n),
          .s_load_valid    (core_load_valid[core]),
          .s_load_ready    (core_load_ready[core]),
          .s_load_half     (core_load_half[core]),
          .s_load_params   (core_load_params[core*`NRV_CBP_W+:`NRV_CBP_W]),
          .s_load_llr      (core_load_llr[core*DATA_W+:DATA_W]),
          .s_load_filler   (core_load_filler[core*64+:64]),
          .s_load_last     (core_load_last[core]),
          .load_free       (core_load_free[core*2+:2]),
          .hd_free         (core_hd_free[core*2+:2]),
          .core_idle       (core_idle[core]),
          .stream_bg2      (core_stream_bg2[core]),
          .stream_zc       (core_stream_zc[core*`NRV_ZC_W+:`NRV_ZC_W]),
          .offset_adj_bg1  (offset_adj_bg1),
          .offset_adj_bg2  (offset_adj_bg2),
          .min1_corr_en    (min1_corr_en),
          .abort_valid     (abort_valid),
          .abort_ring      (abort_ring),
          .pool_req_valid  (pool_req_valid[core*2+:2]),
          .pool_req_ready  (pool_req_ready[core*2+:2]),
          .pool_req_tag    (pool_req_tag[core*2*`NRV_TAG_W+:2*`NRV_TAG_W]),
          .pool_req_iters  (pool_req_iters[core*2*`NRV_ITER_W+:2*`NRV_ITER_W]),
          .pool_grant_valid(pool_grant_valid[core*2+:2]),
          .pool_grant      (pool_grant[core*2+:2]),
          .done_valid      (done_valid[core*2+:2]),
          .done_tag        (done_tag[core*2*`NRV_TAG_W+:2*`NRV_TAG_W]),
          .done_iters      (done_iters[core*2*`NRV_ITER_W+:2*`NRV_ITER_W]),
          .done_converged  (done_converged[core*2+:2]),
          .done_skipped    (done_skipped[core*2*SKIP_CNT_W+:2*SKIP_CNT_W]),
          .left_out        (left_out[core]),
          .m_hd_valid      (hd_valid[core]),
          .m_hd_ready      (hd_ready[core]),
          .m_hd_data       (hd_data[core*`NRV_HD_W+:`NRV_HD_W]),
          .m_hd_last       (hd_last[core]),
          .m_hd_result     (hd_result[core*`NRV_CBR_W+:`NRV_CBR_W]),
          .m_hd_half       (hd_half[core])
      );
    end
  endgenerate

  // Iteration pool
  nrv_iter_pool u_iter_pool (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_job_valid     (pool_job_valid),
      .s_job_seq       (pool_job_seq),
      .s_job_ring      (pool_job_ring),
      .s_job_max_iter  (pool_job_max_iter),
      .s_job_iter_cap  (pool_job_iter_cap),
      .s_job_pool_en   (pool_job_pool_en),
      .abort_valid     (abort_valid),
      .abort_ring      (abort_ring),
      .pool_req_valid  (pool_req_valid),
      .pool_req_ready  (pool_req_ready),
      .pool_req_tag    (pool_req_tag),
      .pool_req_iters  (pool_req_iters),
      .pool_grant_valid(pool_grant_valid),
      .pool_grant      (pool_grant),
      .done_valid      (done_valid),
      .done_tag        (done_tag),
      .done_iters      (done_iters)
  );

  // Reassembly and decode completions
  nrv_reassembly #(
      .ORDER_W(ORDER_W),
      .INFO_W (INFO_W)
  ) u_reassembly (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_order_valid      (order_valid),
      .s_order_ready      (order_ready),
      .s_order_data       (order_data),
      .s_info_valid       (info_valid),
      .s_info_ready       (info_ready),
      .s_info_data        (info_data),
      .job_taken_valid    (job_taken_valid),
      .job_taken_ring     (job_taken_ring),
      .abort_valid        (abort_valid),
      .abort_ring         (abort_ring),
      .s_hd0_valid        (hd_valid[0]),
      .s_hd0_ready        (hd_ready[0]),
      .s_hd0_data         (hd_data[0+:`NRV_HD_W]),
      .s_hd0_last         (hd_last[0]),
      .s_hd0_result       (hd_result[0+:`NRV_CBR_W]),
      .s_hd0_half         (hd_half[0]),
      .s_hd1_valid        (hd_valid[1]),
      .s_hd1_ready        (hd_ready[1]),
      .s_hd1_data         (hd_data[`NRV_HD_W+:`NRV_HD_W]),
      .s_hd1_last         (hd_last[1]),
      .s_hd1_result       (hd_result[`NRV_CBR_W+:`NRV_CBR_W]),
      .s_hd1_half         (hd_half[1]),
      .m_out_wr_req_valid (m_out_wr_req_valid),
      .m_out_wr_req_ready (m_out_wr_req_ready),
      .m_out_wr_req_addr  (m_out_wr_req_addr),
      .m_out_wr_req_len   (m_out_wr_req_len),
      .m_out_wr_valid     (m_out_wr_valid),
      .m_out_wr_ready     (m_out_wr_ready),
      .m_out_wr_data      (m_out_wr_data),
      .m_out_wr_last      (m_out_wr_last),
      .s_out_wr_resp_valid(m_out_wr_resp_valid),
      .s_out_wr_resp_ready(m_out_wr_resp_ready),
      .s_out_wr_resp_code (m_out_wr_resp_code),
      .m_cpl_valid        (m_cpl_valid),
      .m_cpl_ready        (m_cpl_ready),
      .m_cpl_record       (m_cpl_record)
  );

  // Count jobs from the job port to their completion. A job completes only
  // after every code block it dispatched has left rate recovery, the cores
  // and reassembly, so no job open means no code block anywhere.
  reg [OPEN_W-1:0] jobs_open_reg;
  reg idle_reg;

  wire [OPEN_W-1:0] jobs_open_next = jobs_open_reg + {{(OPEN_W - 1) {1'b0}}, s_job_valid && s_job_ready}
                                     - {{(OPEN_W - 1) {1'b0}}, m_cpl_valid && m_cpl_ready};

  always @(posedge clk) begin
    if (!rst_n) begin
      jobs_open_reg <= {OPEN_W{1'b0}};
      idle_reg      <= 1'b1;
    end else begin
      jobs_open_reg <= jobs_open_next;
      idle_reg      <= (jobs_open_next == {OPEN_W{1'b0}});
    end
  end

  assign idle = idle_reg;

endmodule
