// Decoder layer scheduler

`include "nrv_defs.vh"

module nrv_layer_sched #(
    // Edges per iteration, smaller only in the formal build
    parameter [8:0] EDGES_BG1 = 9'd316,
    parameter [8:0] EDGES_BG2 = 9'd197,
    // Copies of the memory port controls per half, one per group of macros
    parameter POST_COPIES = 1,
    parameter QBUF_COPIES = 1,
    parameter MIN_COPIES = 1,
    parameter IB_COPIES = 1,
    parameter SIGN_COPIES = 1
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // Load port, for the load order and the abort of a code block not yet started
    input  wire                       s_load_valid,
    input  wire                       s_load_ready,
    input  wire                       s_load_half,
    input  wire                       s_load_last,
    input  wire [    `NRV_RING_W-1:0] s_load_ring,
    // Input buffers
    input  wire [                1:0] ib_valid,
    input  wire [   2*`NRV_CBP_W-1:0] ib_params,
    output wire [                1:0] ib_release,
    output wire [    2*IB_COPIES-1:0] ib_rd_en,
    output wire [  2*IB_COPIES*7-1:0] ib_rd_col,
    // Offset adjustment per base-graph row
    input  wire [ `NRV_ADJ_BG1_W-1:0] offset_adj_bg1,
    input  wire [ `NRV_ADJ_BG2_W-1:0] offset_adj_bg2,
    // Min1 correction enable per base graph
    input  wire [                1:0] min1_corr_en,
    // Abort and iteration pool, per half
    input  wire                       abort_valid,
    input  wire [    `NRV_RING_W-1:0] abort_ring,
    output wire [                1:0] pool_req_valid,
    input  wire [                1:0] pool_req_ready,
    output wire [   2*`NRV_TAG_W-1:0] pool_req_tag,
    output wire [  2*`NRV_ITER_W-1:0] pool_req_iters,
    input  wire [                1:0] pool_grant_valid,
    input  wire [                1:0] pool_grant,
    output wire [                1:0] done_valid,
    output wire [   2*`NRV_TAG_W-1:0] done_tag,
    output wire [  2*`NRV_ITER_W-1:0] done_iters,
    output wire [                1:0] done_converged,
    output wire [2*`NRV_SKIP_CNT_W-1:0] done_skipped,
    output wire                       left_out,
    output wire                       sched_idle,
    output wire [                1:0] hd_free,
    // Output stage
    input  wire [                3:0] slot_free,
    output wire [                1:0] hd_wr_en,
    output wire [                1:0] hd_wr_slot,
    output wire [                4:0] hd_wr_col,
    output wire [   `NRV_SHIFT_W-1:0] hd_wr_shift,
    output wire [                1:0] hd_commit_valid,
    output wire [                1:0] hd_commit_slot,
    output wire [   2*`NRV_CBR_W-1:0] hd_commit_result,
    output wire [           2*14-1:0] hd_commit_kprime,
    output wire [    2*`NRV_ZC_W-1:0] hd_commit_zc,
    // Datapath read issue, the copies of half B above those of half A
    output wire [  2*POST_COPIES-1:0] p_rd_en,
    output wire [2*POST_COPIES*7-1:0] p_rd_col,
    output wire [  2*SIGN_COPIES-1:0] sign_rd_en,
    output wire [2*SIGN_COPIES*9-1:0] sign_rd_edge,
    output wire [   2*MIN_COPIES-1:0] min_en,
    output wire [   2*MIN_COPIES-1:0] min_wr_en,
    output wire [ 2*MIN_COPIES*6-1:0] min_addr,
    output wire                       min_fin_next,
    // Lane-wide controls, registered per group of lanes in each datapath
    output wire [                1:0] r0_from_ib,
    output wire [                1:0] r0_fwd_new,
    output wire [                1:0] r0_fwd_old,
    output wire [      `NRV_ZC_W-1:0] r0_zc,
    output wire [ 2*`NRV_SHIFT_W-1:0] r0_shift,
    output wire                       r0_old_load,
    output wire [                1:0] r0_old_zero,
    output wire [                4:0] r1_pos,
    output wire                       r4_valid,
    output wire                       r4_first,
    output wire                       r4_last,
    output wire                       r4_deg1,
    output wire [                4:0] r4_pos,
    output wire [                7:0] r4_offset,
    output wire [                7:0] r4_offset_up,
    output wire [                7:0] r4_offset_down,
    output wire [    2*`NRV_SKIP_W-1:0] r4_skip_thr,
    output wire                       r4_fin_sel,
    output wire                       r5_valid,
    output wire [                5:0] r5_qslot,
    output wire [  2*QBUF_COPIES-1:0] qbuf_wr_en,
    output wire [2*QBUF_COPIES*6-1:0] qbuf_wr_slot,
    input  wire [                1:0] r6_parity_any,
    input  wire [                1:0] r6_low_any,
    // Datapath write phase
    output wire                       q_rd_en,
    output wire [                5:0] q_rd_slot,
    output wire [                4:0] wm1_pos,
    output wire                       wm1_fin,
    output wire [  2*QBUF_COPIES-1:0] qbuf_rd_en,
    output wire [2*QBUF_COPIES*6-1:0] qbuf_rd_slot,
    output wire [  2*POST_COPIES-1:0] post_wr_en,
    output wire [2*POST_COPIES*7-1:0] post_wr_col,
    output wire [  2*SIGN_COPIES-1:0] sign_wr_en,
    output wire [2*SIGN_COPIES*9-1:0] sign_wr_edge,
    input  wire [                1:0] wb_changed_any
);

  localparam ITER_W = `NRV_ITER_W;

  // Stream control to read issue
  wire                    stream_run;
  wire                    stream_tag;
  wire                    cur_bg2;
  wire [   `NRV_ZC_W-1:0] cur_zc;
  wire [             2:0] cur_ils;
  wire                    pf_start;
  wire                    pf_stop;
  wire                    stop_req;
  wire                    prop_go;
  wire [             1:0] prop_en;
  wire [             1:0] prop_join;
  wire [             1:0] prop_slot;
  wire [    2*ITER_W-1:0] prop_iter;
  wire [             1:0] prop_tent;
  wire [             1:0] block_start;
  wire [             1:0] start_slot;
  wire [             3:0] slot_run;
  wire [            15:0] slot_offsets;
  wire [            19:0] slot_thr;
  // Read only by the bound core checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    4*ITER_W-1:0] slot_decided;
  /* verilator lint_on UNUSEDSIGNAL */

  // Read issue to stream control
  wire                    pass_fire;
  wire                    pass_active;
  wire [             1:0] pass_en;
  wire [             1:0] pass_slot;
  wire                    mid_layer;
  wire [             1:0] tag_busy;
  wire [             3:0] slot_quiet;
  wire [             1:0] parity_valid;
  wire [             1:0] parity_slot;
  wire [             1:0] parity_iter;
  wire [             1:0] ib_last_read;
  wire [             1:0] ib_last_slot;
  wire [             1:0] skip_valid;
  wire [             3:0] skip_count;
  wire [             1:0] skip_slot;
  wire [             1:0] skip_iter;

  // Read issue to write-back
  wire                    layer_push;
  wire [             5:0] layer_base;
  wire [             8:0] layer_start;
  wire                    layer_fin;
  wire                    layer_iter_last;
  wire [             1:0] layer_en;
  wire [             1:0] layer_skip;
  wire [             1:0] layer_slot;
  wire [    2*ITER_W-1:0] layer_iter;
  wire                    layer_tent;
  wire [             5:0] layer_row;
  wire                    layer_final;
  wire                    side_wr_en;
  wire [             5:0] side_wr_slot;
  wire [             6:0] side_wr_col;
  wire [`NRV_SHIFT_W-1:0] side_wr_vmod;
  wire [             8:0] side_wr_edge;
  wire                    side_wr_sys;
  wire                    min_rd_now;
  wire [             5:0] min_rd_row;
  wire [             5:0] r1_row;
  wire                    r1_bg2;
  wire [             1:0] r1_slot;
  wire [             1:0] r1_en;

  // Write-back to read issue and stream control
  wire                    min_written;
  wire [             1:0] min_written_en;
  wire [             1:0] min_written_slot;
  wire [             5:0] min_written_row;
  wire                    wm1_valid;
  wire [             5:0] wm1_qslot;
  wire                    w_valid;
  wire                    w_tag;
  wire [             6:0] w_col;
  wire [             1:0] w_en;
  wire [`NRV_SHIFT_W-1:0] w_vmod;
  wire                    wstart_valid;
  wire [             5:0] wstart_row;
  wire [             1:0] wstart_wen;
  wire [             1:0] w_slot;
  wire [             1:0] wb_en;
  wire [             1:0] wb_slot;
  wire                    retire_valid;
  wire [             1:0] retire_en;
  wire [             1:0] retire_slot;
  wire [             1:0] changed_valid;
  wire [             1:0] changed_slot;
  wire [             1:0] changed_iter;
  wire                    dec_valid;
  wire [             1:0] dec_en;
  wire [             1:0] dec_slot;
  wire [    2*ITER_W-1:0] dec_iter;
  wire                    write_idle;
  wire                    state_hold;
  // Read only by the bound core checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire                    write_empty;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [             3:0] hd_busy;

  // Write-back stage, observed by the core testbench and checker: per half its write enable,
  // the slot and the iteration of its code block
  wire                    wb_valid;
  wire [             6:0] wb_col;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [             8:0] wb_edge;
  wire [`NRV_SHIFT_W-1:0] wb_vmod;
  wire [    2*ITER_W-1:0] wb_iter;
  wire [             1:0] wb_half_en = wb_en;
  wire [             1:0] wb_hslot = wb_slot;
  /* verilator lint_on UNUSEDSIGNAL */

  // Schedule table
  wire [             8:0] rom_rd_index;
  wire [             8:0] rom_edge;
  wire [             6:0] rom_col;
  wire [             5:0] rom_row;
  wire [             4:0] rom_pos;
  wire                    rom_first;
  wire                    rom_last;
  wire                    rom_first_read;
  wire [             8:0] rom_prev_edge;
  wire                    rom_wr_bg2;
  wire [             8:0] rom_wr_index;
  wire [             4:0] rom_wr_pos;
  wire                    rom_wr_last;
  wire [             5:0] ly_pos;
  wire [             8:0] ly_start;
  wire [             4:0] ly_degree;
  wire [             5:0] ly_row;

  nrv_sched_rom u_sched_rom (
      .rd_bg2       (cur_bg2),
      .rd_index     (rom_rd_index),
      .rd_edge      (rom_edge),
      .rd_col       (rom_col),
      .rd_row       (rom_row),
      .rd_pos       (rom_pos),
      .rd_first     (rom_first),
      .rd_last      (rom_last),
      .rd_first_read(rom_first_read),
      .rd_prev_edge (rom_prev_edge),
      .wr_bg2       (rom_wr_bg2),
      .wr_index     (rom_wr_index),
      .wr_pos       (rom_wr_pos),
      .wr_last      (rom_wr_last),
      .ly_bg2       (cur_bg2),
      .ly_pos       (ly_pos),
      .ly_start     (ly_start),
      .ly_degree    (ly_degree),
      .ly_row       (ly_row)
  );

  // Stream and code-block control
  nrv_sched_block u_block (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_load_valid    (s_load_valid),
      .s_load_ready    (s_load_ready),
      .s_load_half     (s_load_half),
      .s_load_last     (s_load_last),
      .s_load_ring     (s_load_ring),
      .ib_valid        (ib_valid),
      .ib_params       (ib_params),
      .ib_release      (ib_release),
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
      .slot_free       (slot_free),
      .hd_busy         (hd_busy),
      .hd_free         (hd_free),
      .hd_commit_valid (hd_commit_valid),
      .hd_commit_slot  (hd_commit_slot),
      .hd_commit_result(hd_commit_result),
      .hd_commit_kprime(hd_commit_kprime),
      .hd_commit_zc    (hd_commit_zc),
      .sched_idle      (sched_idle),
      .pass_fire       (pass_fire),
      .pass_active     (pass_active),
      .pass_en         (pass_en),
      .pass_slot       (pass_slot),
      .mid_layer       (mid_layer),
      .tag_busy        (tag_busy),
      .slot_quiet      (slot_quiet),
      .stream_run      (stream_run),
      .stream_tag      (stream_tag),
      .cur_bg2         (cur_bg2),
      .cur_zc          (cur_zc),
      .cur_ils         (cur_ils),
      .pf_start        (pf_start),
      .pf_stop         (pf_stop),
      .stop_req        (stop_req),
      .prop_go         (prop_go),
      .prop_en         (prop_en),
      .prop_join       (prop_join),
      .prop_slot       (prop_slot),
      .prop_iter       (prop_iter),
      .prop_tent       (prop_tent),
      .block_start     (block_start),
      .start_slot      (start_slot),
      .slot_run        (slot_run),
      .slot_offsets    (slot_offsets),
      .slot_thr        (slot_thr),
      .slot_decided    (slot_decided),
      .parity_valid    (parity_valid),
      .parity_slot     (parity_slot),
      .parity_iter     (parity_iter),
      .parity_any      (r6_parity_any),
      .changed_valid   (changed_valid),
      .changed_slot    (changed_slot),
      .changed_iter    (changed_iter),
      .skip_valid      (skip_valid),
      .skip_count      (skip_count),
      .skip_slot       (skip_slot),
      .skip_iter       (skip_iter),
      .dec_valid       (dec_valid),
      .dec_en          (dec_en),
      .dec_slot        (dec_slot),
      .dec_iter        (dec_iter),
      .ib_last_read    (ib_last_read),
      .ib_last_slot    (ib_last_slot),
      .write_idle      (write_idle)
  );

  // Read issue and scoreboard
  nrv_sched_issue #(
      .EDGES_BG1  (EDGES_BG1),
      .EDGES_BG2  (EDGES_BG2),
      .POST_COPIES(POST_COPIES),
      .QBUF_COPIES(QBUF_COPIES),
      .IB_COPIES  (IB_COPIES),
      .SIGN_COPIES(SIGN_COPIES)
  ) u_issue (
      .clk             (clk),
      .rst_n           (rst_n),
      .stream_run      (stream_run),
      .pf_start        (pf_start),
      .pf_stop         (pf_stop),
      .stop_req        (stop_req),
      .cur_bg2         (cur_bg2),
      .cur_zc          (cur_zc),
      .cur_ils         (cur_ils),
      .cur_tag         (stream_tag),
      .prop_go         (prop_go),
      .prop_en         (prop_en),
      .prop_join       (prop_join),
      .prop_slot       (prop_slot),
      .prop_iter       (prop_iter),
      .prop_tent       (prop_tent),
      .block_start     (block_start),
      .start_slot      (start_slot),
      .slot_thr        (slot_thr),
      .pass_fire       (pass_fire),
      .pass_active     (pass_active),
      .pass_en         (pass_en),
      .pass_slot       (pass_slot),
      .mid_layer       (mid_layer),
      .tag_busy        (tag_busy),
      .slot_quiet      (slot_quiet),
      .parity_valid    (parity_valid),
      .parity_slot     (parity_slot),
      .parity_iter     (parity_iter),
      .ib_last_read    (ib_last_read),
      .ib_last_slot    (ib_last_slot),
      .skip_valid      (skip_valid),
      .skip_count      (skip_count),
      .skip_slot       (skip_slot),
      .skip_iter       (skip_iter),
      .left_out        (left_out),
      .ib_valid        (ib_valid),
      .ib_release      (ib_release),
      .rom_index       (rom_rd_index),
      .rom_edge        (rom_edge),
      .rom_col         (rom_col),
      .rom_row         (rom_row),
      .rom_pos         (rom_pos),
      .rom_first       (rom_first),
      .rom_last        (rom_last),
      .rom_first_read  (rom_first_read),
      .rom_prev_edge   (rom_prev_edge),
      .ly_pos          (ly_pos),
      .ly_start        (ly_start),
      .ly_degree       (ly_degree),
      .ly_row          (ly_row),
      .wm1_valid       (wm1_valid),
      .wm1_qslot       (wm1_qslot),
      .w_valid         (w_valid),
      .w_tag           (w_tag),
      .w_col           (w_col),
      .w_en            (w_en),
      .w_vmod          (w_vmod),
      .w_slot          (w_slot),
      .wb_valid_now    (wb_valid),
      .wb_col_now      (wb_col),
      .wb_en           (wb_en),
      .wb_slot         (wb_slot),
      .min_written     (min_written),
      .min_written_en  (min_written_en),
      .min_written_slot(min_written_slot),
      .min_written_row (min_written_row),
      .wstart_valid    (wstart_valid),
      .wstart_row      (wstart_row),
      .wstart_wen      (wstart_wen),
      .pass_end        (dec_valid),
      .state_hold      (state_hold),
      .retire_valid    (retire_valid),
      .retire_en       (retire_en),
      .retire_slot     (retire_slot),
      .layer_push      (layer_push),
      .layer_base      (layer_base),
      .layer_start     (layer_start),
      .layer_fin       (layer_fin),
      .layer_iter_last (layer_iter_last),
      .layer_en        (layer_en),
      .layer_skip      (layer_skip),
      .layer_slot      (layer_slot),
      .layer_iter      (layer_iter),
      .layer_tent      (layer_tent),
      .layer_row       (layer_row),
      .side_wr_en      (side_wr_en),
      .side_wr_slot    (side_wr_slot),
      .side_wr_col     (side_wr_col),
      .side_wr_vmod    (side_wr_vmod),
      .side_wr_edge    (side_wr_edge),
      .side_wr_sys     (side_wr_sys),
      .layer_final     (layer_final),
      .min_rd_now      (min_rd_now),
      .min_rd_row      (min_rd_row),
      .ib_rd_en        (ib_rd_en),
      .ib_rd_col       (ib_rd_col),
      .p_rd_en         (p_rd_en),
      .p_rd_col        (p_rd_col),
      .sign_rd_en      (sign_rd_en),
      .sign_rd_edge    (sign_rd_edge),
      .r0_from_ib      (r0_from_ib),
      .r0_fwd_new      (r0_fwd_new),
      .r0_fwd_old      (r0_fwd_old),
      .r0_zc           (r0_zc),
      .r0_shift        (r0_shift),
      .r0_old_load     (r0_old_load),
      .r0_old_zero     (r0_old_zero),
      .r1_pos          (r1_pos),
      .r1_row          (r1_row),
      .r1_bg2          (r1_bg2),
      .r1_slot         (r1_slot),
      .r1_en           (r1_en),
      .r4_valid        (r4_valid),
      .r4_first        (r4_first),
      .r4_last         (r4_last),
      .r4_deg1         (r4_deg1),
      .r4_pos          (r4_pos),
      .r4_fin_sel      (r4_fin_sel),
      .r5_valid        (r5_valid),
      .r5_qslot        (r5_qslot),
      .qbuf_wr_en      (qbuf_wr_en),
      .qbuf_wr_slot    (qbuf_wr_slot),
      .r6_parity_any   (r6_parity_any),
      .r6_low_any      (r6_low_any)
  );

  // Write-back and commit
  nrv_sched_write #(
      .POST_COPIES(POST_COPIES),
      .QBUF_COPIES(QBUF_COPIES),
      .MIN_COPIES (MIN_COPIES),
      .SIGN_COPIES(SIGN_COPIES)
  ) u_write (
      .clk             (clk),
      .rst_n           (rst_n),
      .layer_push      (layer_push),
      .layer_base      (layer_base),
      .layer_start     (layer_start),
      .layer_tag       (stream_tag),
      .layer_bg2       (cur_bg2),
      .layer_iter_last (layer_iter_last),
      .layer_fin       (layer_fin),
      .layer_en        (layer_en),
      .layer_skip      (layer_skip),
      .layer_slot      (layer_slot),
      .layer_iter      (layer_iter),
      .layer_tent      (layer_tent),
      .layer_row       (layer_row),
      .layer_final     (layer_final),
      .slot_run        (slot_run),
      .side_wr_en      (side_wr_en),
      .side_wr_slot    (side_wr_slot),
      .side_wr_col     (side_wr_col),
      .side_wr_vmod    (side_wr_vmod),
      .side_wr_edge    (side_wr_edge),
      .side_wr_sys     (side_wr_sys),
      .min_rd_now      (min_rd_now),
      .min_rd_row      (min_rd_row),
      .min_written     (min_written),
      .min_written_en  (min_written_en),
      .min_written_slot(min_written_slot),
      .min_written_row (min_written_row),
      .rom_bg2         (rom_wr_bg2),
      .rom_index       (rom_wr_index),
      .rom_pos         (rom_wr_pos),
      .rom_last        (rom_wr_last),
      .wm1_valid       (wm1_valid),
      .wm1_qslot       (wm1_qslot),
      .w_valid         (w_valid),
      .w_tag           (w_tag),
      .w_col           (w_col),
      .w_en            (w_en),
      .w_vmod          (w_vmod),
      .w_slot          (w_slot),
      .wb_en           (wb_en),
      .wb_slot         (wb_slot),
      .retire_valid    (retire_valid),
      .retire_en       (retire_en),
      .retire_slot     (retire_slot),
      .wstart_valid    (wstart_valid),
      .wstart_row      (wstart_row),
      .wstart_wen      (wstart_wen),
      .wb_changed_any  (wb_changed_any),
      .changed_valid   (changed_valid),
      .changed_slot    (changed_slot),
      .changed_iter    (changed_iter),
      .dec_valid       (dec_valid),
      .dec_en          (dec_en),
      .dec_slot        (dec_slot),
      .dec_iter        (dec_iter),
      .write_idle      (write_idle),
      .state_hold      (state_hold),
      .write_empty     (write_empty),
      .hd_busy         (hd_busy),
      .hd_wr_en        (hd_wr_en),
      .hd_wr_slot      (hd_wr_slot),
      .hd_wr_col       (hd_wr_col),
      .hd_wr_shift     (hd_wr_shift),
      .min_en          (min_en),
      .min_wr_en       (min_wr_en),
      .min_addr        (min_addr),
      .min_fin_next    (min_fin_next),
      .q_rd_en         (q_rd_en),
      .q_rd_slot       (q_rd_slot),
      .wm1_pos         (wm1_pos),
      .wm1_fin         (wm1_fin),
      .wb_valid        (wb_valid),
      .wb_col          (wb_col),
      .wb_edge         (wb_edge),
      .wb_vmod         (wb_vmod),
      .wb_iter         (wb_iter),
      .qbuf_rd_en      (qbuf_rd_en),
      .qbuf_rd_slot    (qbuf_rd_slot),
      .post_wr_en      (post_wr_en),
      .post_wr_col     (post_wr_col),
      .sign_wr_en      (sign_wr_en),
      .sign_wr_edge    (sign_wr_edge)
  );

  // Offset of each layer. The entry is looked up by the base-graph row of the edge at r1 in the
  // table of the edge's own stream and added to the offset of each half's code block, so the
  // first edges of a new stream keep their own table while the old stream drains. The result
  // reaches r4 with the edge.
  localparam ADJ_W = `NRV_ADJ_W;
  localparam ADJ_PAD_W = 64 * ADJ_W;

  reg [`NRV_ADJ_BG1_W-1:0] adj_bg1_reg;
  reg [`NRV_ADJ_BG2_W-1:0] adj_bg2_reg;
  reg [ADJ_W-1:0] r2_adj_reg;
  reg [1:0] corr_en_reg;
  reg r2_corr_reg;
  reg r3_corr_reg;

  wire [ADJ_PAD_W-1:0] adj_bg1_pad = {{(ADJ_PAD_W - `NRV_ADJ_BG1_W) {1'b0}}, adj_bg1_reg};
  wire [ADJ_PAD_W-1:0] adj_bg2_pad = {{(ADJ_PAD_W - `NRV_ADJ_BG2_W) {1'b0}}, adj_bg2_reg};
  wire [ADJ_W-1:0] r1_adj = r1_bg2 ? adj_bg2_pad[r1_row*ADJ_W+:ADJ_W] :
      adj_bg1_pad[r1_row*ADJ_W+:ADJ_W];

  // Register the tables, then look up and register the correction enable of the edge's graph
  always @(posedge clk) begin
    adj_bg1_reg <= offset_adj_bg1;
    adj_bg2_reg <= offset_adj_bg2;
    r2_adj_reg  <= r1_adj;
    corr_en_reg <= min1_corr_en;
    r2_corr_reg <= r1_bg2 ? corr_en_reg[1] : corr_en_reg[0];
    r3_corr_reg <= r2_corr_reg;
  end

  // Add each half's code-block offset and saturate to 0..15, then form the raised and lowered
  // offsets of the min1 correction, equal to the offset where the graph has the correction off
  genvar half;
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_offset
      reg [3:0] r2_base_reg;
      reg [3:0] r3_offset_reg;
      reg [3:0] r4_offset_reg;
      reg [3:0] r4_offset_up_reg;
      reg [3:0] r4_offset_down_reg;
      reg [`NRV_SKIP_W-1:0] r2_thr_reg;
      reg [`NRV_SKIP_W-1:0] r3_thr_reg;
      reg [`NRV_SKIP_W-1:0] r4_thr_reg;

      wire signed [5:0] r2_sum = $signed(
          {2'b00, r2_base_reg}
      ) + $signed(
          {{2{r2_adj_reg[ADJ_W-1]}}, r2_adj_reg}
      );

      always @(posedge clk) begin
        r2_base_reg <= r1_slot[half] ? slot_offsets[8*half+4+:4] : slot_offsets[8*half+:4];
        r3_offset_reg <= r2_sum[5] ? 4'd0 : r2_sum[4] ? 4'd15 : r2_sum[3:0];
        r4_offset_reg <= r3_offset_reg;
        r4_offset_up_reg <= (r3_corr_reg && (r3_offset_reg != 4'd15)) ? r3_offset_reg + 4'd1 :
            r3_offset_reg;
        r4_offset_down_reg <= (r3_corr_reg && (r3_offset_reg != 4'd0)) ? r3_offset_reg - 4'd1 :
            r3_offset_reg;
      end

      // Take the skip threshold of the half's code block along, zero where the half has no edge
      always @(posedge clk) begin
        r2_thr_reg <= !r1_en[half] ? {`NRV_SKIP_W{1'b0}} :
            r1_slot[half] ? slot_thr[10*half+5+:5] : slot_thr[10*half+:5];
        r3_thr_reg <= r2_thr_reg;
        r4_thr_reg <= r3_thr_reg;
      end

      assign r4_offset[4*half+:4] = r4_offset_reg;
      assign r4_offset_up[4*half+:4] = r4_offset_up_reg;
      assign r4_offset_down[4*half+:4] = r4_offset_down_reg;
      assign r4_skip_thr[`NRV_SKIP_W*half+:`NRV_SKIP_W] = r4_thr_reg;
    end
  endgenerate

endmodule
