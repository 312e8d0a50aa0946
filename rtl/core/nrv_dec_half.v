// Decoder lane half

`include "nrv_defs.vh"

module nrv_dec_half #(
    parameter LANES = `NRV_LANES,
    // Copies of the memory port controls, one per group of macros
    parameter POST_COPIES = 1,
    parameter QBUF_COPIES = 1,
    parameter MIN_COPIES = 1,
    parameter IB_COPIES = 1,
    parameter SIGN_COPIES = 1
) (
    input  wire                     clk,
    input  wire                     rst_n,
    // Code-block load
    input  wire                     s_load_valid,
    output wire                     s_load_ready,
    input  wire [   `NRV_CBP_W-1:0] s_load_params,
    input  wire [            511:0] s_load_llr,
    input  wire [             63:0] s_load_filler,
    input  wire                     s_load_last,
    output wire                     load_free,
    // Input buffer
    output wire                     ib_valid,
    output wire [   `NRV_CBP_W-1:0] ib_params,
    input  wire [    IB_COPIES-1:0] ib_rd_en,
    input  wire [  IB_COPIES*7-1:0] ib_rd_col,
    input  wire                     ib_release,
    // Read issue
    input  wire [  POST_COPIES-1:0] p_rd_en,
    input  wire [POST_COPIES*7-1:0] p_rd_col,
    input  wire [  SIGN_COPIES-1:0] sign_rd_en,
    input  wire [SIGN_COPIES*9-1:0] sign_rd_edge,
    input  wire [   MIN_COPIES-1:0] min_en,
    input  wire [   MIN_COPIES-1:0] min_wr_en,
    input  wire [ MIN_COPIES*6-1:0] min_addr,
    input  wire                     min_fin_next,
    // Shifter input
    input  wire                     r0_from_ib,
    input  wire                     r0_fwd_new,
    input  wire                     r0_fwd_old,
    input  wire [    `NRV_ZC_W-1:0] r0_zc,
    input  wire [ `NRV_SHIFT_W-1:0] r0_shift,
    input  wire                     r0_old_load,
    input  wire                     r0_old_zero,
    input  wire [              4:0] r1_pos,
    // Check-node update
    input  wire                     r4_valid,
    input  wire                     r4_first,
    input  wire                     r4_last,
    input  wire [              4:0] r4_pos,
    input  wire [              3:0] r4_offset,
    input  wire [              3:0] r4_offset_up,
    input  wire [              3:0] r4_offset_down,
    input  wire                     r4_fin_sel,
    input  wire                     r4_deg1,
    input  wire [  `NRV_SKIP_W-1:0] r4_skip_thr,
    input  wire                     r5_valid,
    input  wire [              5:0] r5_qslot,
    input  wire [  QBUF_COPIES-1:0] qbuf_wr_en,
    input  wire [QBUF_COPIES*6-1:0] qbuf_wr_slot,
    output wire                     r6_parity_any,
    output wire                     r6_low_any,
    // Write phase
    input  wire                     q_rd_en,
    input  wire [              5:0] q_rd_slot,
    input  wire [  QBUF_COPIES-1:0] qbuf_rd_en,
    input  wire [QBUF_COPIES*6-1:0] qbuf_rd_slot,
    input  wire [              4:0] wm1_pos,
    input  wire                     wm1_fin,
    input  wire [  SIGN_COPIES-1:0] sign_wr_en,
    input  wire [SIGN_COPIES*9-1:0] sign_wr_edge,
    input  wire [  POST_COPIES-1:0] post_wr_en,
    input  wire [POST_COPIES*7-1:0] post_wr_col,
    output wire                     wb_changed_any,
    output wire [        LANES-1:0] hd_data
);

  wire [LANES*`NRV_CH_W-1:0] ib_rd_data;

  // Input buffer
  nrv_dec_input #(
      .LANES      (LANES),
      .PORT_COPIES(IB_COPIES)
  ) u_input (
      .clk          (clk),
      .rst_n        (rst_n),
      .s_load_valid (s_load_valid),
      .s_load_ready (s_load_ready),
      .s_load_params(s_load_params),
      .s_load_llr   (s_load_llr),
      .s_load_filler(s_load_filler),
      .s_load_last  (s_load_last),
      .load_free    (load_free),
      .ib_valid     (ib_valid),
      .ib_params    (ib_params),
      .ib_rd_en     (ib_rd_en),
      .ib_rd_col    (ib_rd_col),
      .ib_rd_data   (ib_rd_data),
      .ib_release   (ib_release)
  );

  // Lane datapath
  nrv_dec_datapath #(
      .LANES      (LANES),
      .POST_COPIES(POST_COPIES),
      .QBUF_COPIES(QBUF_COPIES),
      .MIN_COPIES (MIN_COPIES),
      .SIGN_COPIES(SIGN_COPIES)
  ) u_datapath (
      .clk           (clk),
      .rst_n         (rst_n),
      .p_rd_en       (p_rd_en),
      .p_rd_col      (p_rd_col),
      .sign_rd_en    (sign_rd_en),
      .sign_rd_edge  (sign_rd_edge),
      .min_en        (min_en),
      .min_wr_en     (min_wr_en),
      .min_addr      (min_addr),
      .min_fin_next  (min_fin_next),
      .ib_rd_data    (ib_rd_data),
      .r0_from_ib    (r0_from_ib),
      .r0_fwd_new    (r0_fwd_new),
      .r0_fwd_old    (r0_fwd_old),
      .r0_zc         (r0_zc),
      .r0_shift      (r0_shift),
      .r0_old_load   (r0_old_load),
      .r0_old_zero   (r0_old_zero),
      .r1_pos        (r1_pos),
      .r4_valid      (r4_valid),
      .r4_first      (r4_first),
      .r4_last       (r4_last),
      .r4_pos        (r4_pos),
      .r4_offset     (r4_offset),
      .r4_offset_up  (r4_offset_up),
      .r4_offset_down(r4_offset_down),
      .r4_fin_sel    (r4_fin_sel),
      .r4_deg1       (r4_deg1),
      .r4_skip_thr   (r4_skip_thr),
      .r5_valid      (r5_valid),
      .r5_qslot      (r5_qslot),
      .qbuf_wr_en    (qbuf_wr_en),
      .qbuf_wr_slot  (qbuf_wr_slot),
      .r6_parity_any (r6_parity_any),
      .r6_low_any    (r6_low_any),
      .q_rd_en       (q_rd_en),
      .q_rd_slot     (q_rd_slot),
      .qbuf_rd_en    (qbuf_rd_en),
      .qbuf_rd_slot  (qbuf_rd_slot),
      .wm1_pos       (wm1_pos),
      .wm1_fin       (wm1_fin),
      .sign_wr_en    (sign_wr_en),
      .sign_wr_edge  (sign_wr_edge),
      .post_wr_en    (post_wr_en),
      .post_wr_col   (post_wr_col),
      .wb_changed_any(wb_changed_any),
      .hd_data       (hd_data)
  );

endmodule
