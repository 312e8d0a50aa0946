// LDPC decoder core

`include "nrv_defs.vh"

module nrv_dec_core #(
    parameter LANES = `NRV_LANES
) (
    input  wire                      clk,
    input  wire                      rst_n,
    // Code-block load into the half named by s_load_half, held for the whole code block
    input  wire                      s_load_valid,
    output wire                      s_load_ready,
    input  wire                      s_load_half,
    input  wire [    `NRV_CBP_W-1:0] s_load_params,
    input  wire [             511:0] s_load_llr,
    input  wire [              63:0] s_load_filler,
    input  wire                      s_load_last,
    output wire [               1:0] load_free,
    // Dispatch hints
    output wire [               1:0] hd_free,
    output wire                      core_idle,
    output wire                      stream_bg2,
    output wire [     `NRV_ZC_W-1:0] stream_zc,
    // Offset adjustment per base-graph row, held while the core has work
    input  wire [`NRV_ADJ_BG1_W-1:0] offset_adj_bg1,
    input  wire [`NRV_ADJ_BG2_W-1:0] offset_adj_bg2,
    // Min1 correction enable per base graph (bit 0 BG1, bit 1 BG2), held the same way
    input  wire [               1:0] min1_corr_en,
    // Abort
    input  wire                      abort_valid,
    input  wire [   `NRV_RING_W-1:0] abort_ring,
    // Iteration pool, half h at bit h and field h
    output wire [               1:0] pool_req_valid,
    input  wire [               1:0] pool_req_ready,
    output wire [  2*`NRV_TAG_W-1:0] pool_req_tag,
    output wire [ 2*`NRV_ITER_W-1:0] pool_req_iters,
    input  wire [               1:0] pool_grant_valid,
    input  wire [               1:0] pool_grant,
    // Decode status, one commit per half and cycle at most
    output wire [               1:0] done_valid,
    output wire [  2*`NRV_TAG_W-1:0] done_tag,
    output wire [ 2*`NRV_ITER_W-1:0] done_iters,
    output wire [               1:0] done_converged,
    output wire [2*`NRV_SKIP_CNT_W-1:0] done_skipped,
    // One pulse per layer left out of the issue stream
    output wire                      left_out,
    // Hard decisions, code blocks in load order
    output wire                      m_hd_valid,
    input  wire                      m_hd_ready,
    output wire [     `NRV_HD_W-1:0] m_hd_data,
    output wire                      m_hd_last,
    output wire [    `NRV_CBR_W-1:0] m_hd_result,
    output wire                      m_hd_half
);

  localparam CH_W = `NRV_CH_W;
  localparam CBP_W = `NRV_CBP_W;
  localparam SH_W = `NRV_SHIFT_W;

  // Port copies of the posterior memory and Q buffer, one per 16 register-file macros of 64 bits
  localparam MACRO_GROUP_W = 16 * 64;
  localparam POST_COPIES = (LANES * `NRV_POST_W + MACRO_GROUP_W - 1) / MACRO_GROUP_W;
  localparam QBUF_COPIES = (LANES * (`NRV_POST_W + 1) + MACRO_GROUP_W - 1) / MACRO_GROUP_W;

  // Input-buffer port copies
  localparam IB_COPIES = (LANES * CH_W + MACRO_GROUP_W - 1) / MACRO_GROUP_W;

  // Sign-memory port copies, its 64-bit macros in three banks
  localparam SIGN_MACROS = 3 * ((LANES + 63) / 64);
  localparam SIGN_COPIES = (SIGN_MACROS + 15) / 16;

  // Minimum-memory port copies, one per 16 single-port macros of 256 bits
  localparam MIN_GROUP_W = 16 * 256;
  localparam MIN_COPIES = (LANES * 15 + MIN_GROUP_W - 1) / MIN_GROUP_W;

  wire [                1:0] half_ready;
  wire [                1:0] ib_valid;
  wire [        2*CBP_W-1:0] ib_params;
  wire [    2*IB_COPIES-1:0] ib_rd_en;
  wire [  2*IB_COPIES*7-1:0] ib_rd_col;
  wire [                1:0] ib_release;
  wire                       sched_idle;

  wire [                3:0] slot_free;
  wire [                1:0] hd_wr_en;
  wire [                1:0] hd_wr_slot;
  wire [                4:0] hd_wr_col;
  wire [        2*LANES-1:0] hd_wr_data;
  wire [           SH_W-1:0] hd_wr_shift;
  wire [                1:0] hd_commit_valid;
  wire [                1:0] hd_commit_slot;
  wire [   2*`NRV_CBR_W-1:0] hd_commit_result;
  wire [           2*14-1:0] hd_commit_kprime;
  wire [    2*`NRV_ZC_W-1:0] hd_commit_zc;

  wire [  2*POST_COPIES-1:0] p_rd_en;
  wire [2*POST_COPIES*7-1:0] p_rd_col;
  wire [  2*POST_COPIES-1:0] post_wr_en;
  wire [2*POST_COPIES*7-1:0] post_wr_col;
  wire [  2*QBUF_COPIES-1:0] qbuf_wr_en;
  wire [2*QBUF_COPIES*6-1:0] qbuf_wr_slot;
  wire [  2*QBUF_COPIES-1:0] qbuf_rd_en;
  wire [2*QBUF_COPIES*6-1:0] qbuf_rd_slot;
  wire [  2*SIGN_COPIES-1:0] sign_rd_en;
  wire [2*SIGN_COPIES*9-1:0] sign_rd_edge;
  wire [  2*SIGN_COPIES-1:0] sign_wr_en;
  wire [2*SIGN_COPIES*9-1:0] sign_wr_edge;
  wire [   2*MIN_COPIES-1:0] min_en;
  wire [   2*MIN_COPIES-1:0] min_wr_en;
  wire [ 2*MIN_COPIES*6-1:0] min_addr;
  wire                       min_fin_next;
  wire [                1:0] r0_from_ib;
  wire [                1:0] r0_fwd_new;
  wire [                1:0] r0_fwd_old;
  wire [      `NRV_ZC_W-1:0] r0_zc;
  wire [         2*SH_W-1:0] r0_shift;
  wire                       r0_old_load;
  wire [                1:0] r0_old_zero;
  wire [                4:0] r1_pos;
  wire                       r4_valid;
  wire                       r4_first;
  wire                       r4_last;
  wire                       r4_deg1;
  wire [                4:0] r4_pos;
  wire [                7:0] r4_offset;
  wire [                7:0] r4_offset_up;
  wire [                7:0] r4_offset_down;
  wire [    2*`NRV_SKIP_W-1:0] r4_skip_thr;
  wire                       r4_fin_sel;
  wire                       r5_valid;
  wire [                5:0] r5_qslot;
  wire [                1:0] r6_parity_any;
  wire [                1:0] r6_low_any;
  wire                       q_rd_en;
  wire [                5:0] q_rd_slot;
  wire [                4:0] wm1_pos;
  wire                       wm1_fin;
  wire [                1:0] wb_changed_any;

  // Dispatch hints: graph and Zc of the code block loaded last
  reg                        stream_bg2_reg;
  reg  [      `NRV_ZC_W-1:0] stream_zc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stream_bg2_reg <= 1'b0;
      stream_zc_reg  <= {`NRV_ZC_W{1'b0}};
    end else if (s_load_valid && s_load_ready) begin
      stream_bg2_reg <= s_load_params[`NRV_CBP_BG2];
      stream_zc_reg  <= s_load_params[`NRV_CBP_ZC];
    end
  end

  assign s_load_ready = half_ready[s_load_half];
  assign core_idle = sched_idle && (load_free == 2'b11);
  assign stream_bg2 = stream_bg2_reg;
  assign stream_zc = stream_zc_reg;

  // Lane halves, A in g_half[0] and B in g_half[1]
  genvar half;
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_half
      nrv_dec_half #(
          .LANES      (LANES),
          .POST_COPIES(POST_COPIES),
          .QBUF_COPIES(QBUF_COPIES),
          .MIN_COPIES (MIN_COPIES),
          .IB_COPIES  (IB_COPIES),
          .SIGN_COPIES(SIGN_COPIES)
      ) u_half (
          .clk           (clk),
          .rst_n         (rst_n),
          .s_load_valid  (s_load_valid && (s_load_half == half)),
          .s_load_ready  (half_ready[half]),
          .s_load_params (s_load_params),
          .s_load_llr    (s_load_llr),
          .s_load_filler (s_load_filler),
          .s_load_last   (s_load_last),
          .load_free     (load_free[half]),
          .ib_valid      (ib_valid[half]),
          .ib_params     (ib_params[half*CBP_W+:CBP_W]),
          .ib_rd_en      (ib_rd_en[half*IB_COPIES+:IB_COPIES]),
          .ib_rd_col     (ib_rd_col[half*IB_COPIES*7+:IB_COPIES*7]),
          .ib_release    (ib_release[half]),
          .p_rd_en       (p_rd_en[half*POST_COPIES+:POST_COPIES]),
          .p_rd_col      (p_rd_col[half*POST_COPIES*7+:POST_COPIES*7]),
          .sign_rd_en    (sign_rd_en[half*SIGN_COPIES+:SIGN_COPIES]),
          .sign_rd_edge  (sign_rd_edge[half*SIGN_COPIES*9+:SIGN_COPIES*9]),
          .min_en        (min_en[half*MIN_COPIES+:MIN_COPIES]),
          .min_wr_en     (min_wr_en[half*MIN_COPIES+:MIN_COPIES]),
          .min_addr      (min_addr[half*MIN_COPIES*6+:MIN_COPIES*6]),
          .min_fin_next  (min_fin_next),
          .r0_from_ib    (r0_from_ib[half]),
          .r0_fwd_new    (r0_fwd_new[half]),
          .r0_fwd_old    (r0_fwd_old[half]),
          .r0_zc         (r0_zc),
          .r0_shift      (r0_shift[half*SH_W+:SH_W]),
          .r0_old_load   (r0_old_load),
          .r0_old_zero   (r0_old_zero[half]),
          .r1_pos        (r1_pos),
          .r4_valid      (r4_valid),
          .r4_first      (r4_first),
          .r4_last       (r4_last),
          .r4_deg1       (r4_deg1),
          .r4_pos        (r4_pos),
          .r4_offset     (r4_offset[half*4+:4]),
          .r4_offset_up  (r4_offset_up[half*4+:4]),
          .r4_offset_down(r4_offset_down[half*4+:4]),
          .r4_skip_thr   (r4_skip_thr[half*`NRV_SKIP_W+:`NRV_SKIP_W]),
          .r4_fin_sel    (r4_fin_sel),
          .r5_valid      (r5_valid),
          .r5_qslot      (r5_qslot),
          .qbuf_wr_en    (qbuf_wr_en[half*QBUF_COPIES+:QBUF_COPIES]),
          .qbuf_wr_slot  (qbuf_wr_slot[half*QBUF_COPIES*6+:QBUF_COPIES*6]),
          .r6_parity_any (r6_parity_any[half]),
          .r6_low_any    (r6_low_any[half]),
          .q_rd_en       (q_rd_en),
          .q_rd_slot     (q_rd_slot),
          .qbuf_rd_en    (qbuf_rd_en[half*QBUF_COPIES+:QBUF_COPIES]),
          .qbuf_rd_slot  (qbuf_rd_slot[half*QBUF_COPIES*6+:QBUF_COPIES*6]),
          .wm1_pos       (wm1_pos),
          .wm1_fin       (wm1_fin),
          .sign_wr_en    (sign_wr_en[half*SIGN_COPIES+:SIGN_COPIES]),
          .sign_wr_edge  (sign_wr_edge[half*SIGN_COPIES*9+:SIGN_COPIES*9]),
          .post_wr_en    (post_wr_en[half*POST_COPIES+:POST_COPIES]),
          .post_wr_col   (post_wr_col[half*POST_COPIES*7+:POST_COPIES*7]),
          .wb_changed_any(wb_changed_any[half]),
          .hd_data       (hd_wr_data[half*LANES+:LANES])
      );
    end
  endgenerate

  // Layer scheduler
  nrv_layer_sched #(
      .POST_COPIES(POST_COPIES),
      .QBUF_COPIES(QBUF_COPIES),
      .MIN_COPIES (MIN_COPIES),
      .IB_COPIES  (IB_COPIES),
      .SIGN_COPIES(SIGN_COPIES)
  ) u_sched (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_load_valid    (s_load_valid),
      .s_load_ready    (s_load_ready),
      .s_load_half     (s_load_half),
      .s_load_last     (s_load_last),
      .s_load_ring     (s_load_params[`NRV_CBP_RING]),
      .ib_valid        (ib_valid),
      .ib_params       (ib_params),
      .ib_release      (ib_release),
      .ib_rd_en        (ib_rd_en),
      .ib_rd_col       (ib_rd_col),
      .offset_adj_bg1  (offset_adj_bg1),
      .offset_adj_bg2  (offset_adj_bg2),
      .min1_corr_en    (min1_corr_en),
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
      .done_iters      (done_iters),
      .done_converged  (done_converged),
      .done_skipped    (done_skipped),
      .left_out        (left_out),
      .sched_idle      (sched_idle),
      .hd_free         (hd_free),
      .slot_free       (slot_free),
      .hd_wr_en        (hd_wr_en),
      .hd_wr_slot      (hd_wr_slot),
      .hd_wr_col       (hd_wr_col),
      .hd_wr_shift     (hd_wr_shift),
      .hd_commit_valid (hd_commit_valid),
      .hd_commit_slot  (hd_commit_slot),
      .hd_commit_result(hd_commit_result),
      .hd_commit_kprime(hd_commit_kprime),
      .hd_commit_zc    (hd_commit_zc),
      .p_rd_en         (p_rd_en),
      .p_rd_col        (p_rd_col),
      .sign_rd_en      (sign_rd_en),
      .sign_rd_edge    (sign_rd_edge),
      .min_en          (min_en),
      .min_wr_en       (min_wr_en),
      .min_addr        (min_addr),
      .min_fin_next    (min_fin_next),
      .r0_from_ib      (r0_from_ib),
      .r0_fwd_new      (r0_fwd_new),
      .r0_fwd_old      (r0_fwd_old),
      .r0_zc           (r0_zc),
      .r0_shift        (r0_shift),
      .r0_old_load     (r0_old_load),
      .r0_old_zero     (r0_old_zero),
      .r1_pos          (r1_pos),
      .r4_valid        (r4_valid),
      .r4_first        (r4_first),
      .r4_last         (r4_last),
      .r4_deg1         (r4_deg1),
      .r4_pos          (r4_pos),
      .r4_offset       (r4_offset),
      .r4_offset_up    (r4_offset_up),
      .r4_offset_down  (r4_offset_down),
      .r4_skip_thr     (r4_skip_thr),
      .r4_fin_sel      (r4_fin_sel),
      .r5_valid        (r5_valid),
      .r5_qslot        (r5_qslot),
      .qbuf_wr_en      (qbuf_wr_en),
      .qbuf_wr_slot    (qbuf_wr_slot),
      .r6_parity_any   (r6_parity_any),
      .r6_low_any      (r6_low_any),
      .q_rd_en         (q_rd_en),
      .q_rd_slot       (q_rd_slot),
      .wm1_pos         (wm1_pos),
      .wm1_fin         (wm1_fin),
      .qbuf_rd_en      (qbuf_rd_en),
      .qbuf_rd_slot    (qbuf_rd_slot),
      .post_wr_en      (post_wr_en),
      .post_wr_col     (post_wr_col),
      .sign_wr_en      (sign_wr_en),
      .sign_wr_edge    (sign_wr_edge),
      .wb_changed_any  (wb_changed_any)
  );

  // Hard-decision slots and output stream
  nrv_dec_output #(
      .LANES(LANES)
  ) u_output (
      .clk             (clk),
      .rst_n           (rst_n),
      .hd_wr_en        (hd_wr_en),
      .hd_wr_slot      (hd_wr_slot),
      .hd_wr_col       (hd_wr_col),
      .hd_wr_data      (hd_wr_data),
      .hd_wr_shift     (hd_wr_shift),
      .hd_commit_valid (hd_commit_valid),
      .hd_commit_slot  (hd_commit_slot),
      .hd_commit_result(hd_commit_result),
      .hd_commit_kprime(hd_commit_kprime),
      .hd_commit_zc    (hd_commit_zc),
      .load_push       (s_load_valid && s_load_ready && s_load_last),
      .load_half       (s_load_half),
      .m_hd_valid      (m_hd_valid),
      .m_hd_ready      (m_hd_ready),
      .m_hd_data       (m_hd_data),
      .m_hd_last       (m_hd_last),
      .m_hd_result     (m_hd_result),
      .m_hd_half       (m_hd_half),
      .slot_free       (slot_free)
  );

endmodule
