// Decoder layer scheduler

`include "nrv_defs.vh"

module nrv_layer_sched #(
    // Edges per iteration, smaller only in the formal build
    parameter [8:0] EDGES_BG1 = 9'd316,
    parameter [8:0] EDGES_BG2 = 9'd197,
    // Copies of the memory port controls, one per group of macros
    parameter POST_COPIES = 1,
    parameter QBUF_COPIES = 1,
    parameter MIN_COPIES = 1,
    parameter IB_COPIES = 1,
    parameter SIGN_COPIES = 1
) (
    input  wire                      clk,
    input  wire                      rst_n,
    // Load side, for abort of a block not yet started
    input  wire                      s_load_valid,
    input  wire                      s_load_ready,
    input  wire [   `NRV_RING_W-1:0] s_load_ring,
    // Input buffer
    input  wire                      ib_valid,
    // The input stage alone uses the LLR shift field
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [    `NRV_CBP_W-1:0] ib_params,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                      ib_release,
    output wire [     IB_COPIES-1:0] ib_rd_en,
    output wire [   IB_COPIES*7-1:0] ib_rd_col,
    // Offset adjustment per base-graph row
    input  wire [`NRV_ADJ_BG1_W-1:0] offset_adj_bg1,
    input  wire [`NRV_ADJ_BG2_W-1:0] offset_adj_bg2,
    // Min1 correction enable per base graph
    input  wire [               1:0] min1_corr_en,
    // Abort and iteration pool
    input  wire                      abort_valid,
    input  wire [   `NRV_RING_W-1:0] abort_ring,
    output wire                      pool_req_valid,
    input  wire                      pool_req_ready,
    output wire [    `NRV_TAG_W-1:0] pool_req_tag,
    output wire [   `NRV_ITER_W-1:0] pool_req_iters,
    input  wire                      pool_grant_valid,
    input  wire                      pool_grant,
    output wire                      done_valid,
    output wire [    `NRV_TAG_W-1:0] done_tag,
    output wire [   `NRV_ITER_W-1:0] done_iters,
    output wire                      done_converged,
    // Output stage
    input  wire [               1:0] slot_free,
    output wire                      hd_wr_en,
    output wire                      hd_wr_slot,
    output wire [               4:0] hd_wr_col,
    output wire [  `NRV_SHIFT_W-1:0] hd_wr_shift,
    output wire                      hd_commit_valid,
    output wire                      hd_commit_slot,
    output wire [    `NRV_CBR_W-1:0] hd_commit_result,
    output wire [              13:0] hd_commit_kprime,
    output wire [     `NRV_ZC_W-1:0] hd_commit_zc,
    // Datapath read issue
    output wire [   POST_COPIES-1:0] p_rd_en,
    output wire [ POST_COPIES*7-1:0] p_rd_col,
    output wire [   SIGN_COPIES-1:0] sign_rd_en,
    output wire [ SIGN_COPIES*9-1:0] sign_rd_edge,
    output wire [    MIN_COPIES-1:0] min_en,
    output wire [    MIN_COPIES-1:0] min_wr_en,
    output wire [  MIN_COPIES*6-1:0] min_addr,
    output wire                      min_fin_next,
    // Lane-wide controls, registered per group of lanes in the datapath
    output wire                      r0_from_ib,
    output wire                      r0_fwd_new,
    output wire                      r0_fwd_old,
    output wire [     `NRV_ZC_W-1:0] r0_zc,
    output wire [  `NRV_SHIFT_W-1:0] r0_shift,
    output wire                      r0_old_load,
    output wire                      r0_old_zero,
    output wire [               4:0] r1_pos,
    output wire                      r4_valid,
    output wire                      r4_first,
    output wire                      r4_last,
    output wire [               4:0] r4_pos,
    output wire [               3:0] r4_offset,
    output wire [               3:0] r4_offset_up,
    output wire [               3:0] r4_offset_down,
    output wire                      r4_fin_sel,
    output wire                      r5_valid,
    output wire [               5:0] r5_qslot,
    output wire [   QBUF_COPIES-1:0] qbuf_wr_en,
    output wire [ QBUF_COPIES*6-1:0] qbuf_wr_slot,
    input  wire                      r6_parity_any,
    // Datapath write phase
    output wire                      q_rd_en,
    output wire [               5:0] q_rd_slot,
    output wire [               4:0] wm1_pos,
    output wire                      wm1_fin,
    output wire                      wb_valid,
    output wire [               6:0] wb_col,
    output wire [               8:0] wb_edge,
    output wire [   QBUF_COPIES-1:0] qbuf_rd_en,
    output wire [ QBUF_COPIES*6-1:0] qbuf_rd_slot,
    output wire [   POST_COPIES-1:0] post_wr_en,
    output wire [ POST_COPIES*7-1:0] post_wr_col,
    output wire [   SIGN_COPIES-1:0] sign_wr_en,
    output wire [ SIGN_COPIES*9-1:0] sign_wr_edge,
    input  wire                      wb_changed_any
);

  // Block control to read issue
  wire                    run;
  wire                    pf_start;
  wire                    pf_stop;
  wire                    block_start;
  wire                    start_slot;
  wire                    finish;
  wire                    cur_slot;
  wire                    cur_bg2;
  wire [   `NRV_ZC_W-1:0] cur_zc;
  wire [             2:0] cur_ils;
  wire                    cur_abort;
  wire [ `NRV_ITER_W-1:0] allowed;
  wire [ `NRV_ITER_W-1:0] decided;
  wire [             7:0] slot_offsets;
  wire [             1:0] slot_bg2;

  // Read issue to block control
  wire                    r0_valid;
  wire                    r0_fire;
  wire                    r0_first;
  wire                    r0_iter_first;
  wire                    r0_iter_last;
  wire [ `NRV_ITER_W-1:0] eff_iter;
  wire [ `NRV_ITER_W-1:0] rd_iter;
  wire                    ib_last_read;
  wire                    read_empty;
  wire                    parity_valid;
  wire                    parity_slot;
  wire                    parity_iter;

  // Read issue to write-back
  wire                    layer_push;
  wire [             5:0] layer_base;
  wire [             8:0] layer_start;
  wire                    layer_fin;
  wire                    layer_final;
  wire                    side_wr_en;
  wire [             5:0] side_wr_slot;
  wire [             6:0] side_wr_col;
  wire [`NRV_SHIFT_W-1:0] side_wr_vmod;
  wire [             8:0] side_wr_edge;
  wire                    side_wr_sys;
  wire                    min_capture;
  wire [             5:0] min_capture_row;
  wire                    min_capture_slot;
  wire                    min_capture_fin;
  wire                    min_rd_now;
  wire [             5:0] min_rd_row;
  wire [             5:0] r1_row;
  wire                    r1_slot;

  // Write-back to read issue and block control
  wire                    min_written;
  wire                    min_written_slot;
  wire [             5:0] min_written_row;
  wire                    wm1_valid;
  wire [             5:0] wm1_qslot;
  wire                    w_valid;
  wire                    w_slot;
  wire [             6:0] w_col;
  wire                    wb_slot;
  wire                    changed_valid;
  wire                    changed_slot;
  wire                    changed_iter;
  wire                    dec_valid;
  wire                    dec_slot;
  wire [ `NRV_ITER_W-1:0] dec_iter;
  wire                    write_empty;
  wire [             1:0] hd_busy;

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
      .wr_last      (rom_wr_last)
  );

  // Block and iteration control
  nrv_sched_block u_block (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_load_valid    (s_load_valid),
      .s_load_ready    (s_load_ready),
      .s_load_ring     (s_load_ring),
      .ib_valid        (ib_valid),
      .ib_params       (ib_params),
      .ib_release      (ib_release),
      .abort_valid     (abort_valid),
      .abort_ring      (abort_ring),
      .pool_req_valid  (pool_req_valid),
      .pool_req_ready  (pool_req_ready),
      .pool_req_tag    (pool_req_tag),
      .pool_grant_valid(pool_grant_valid),
      .pool_grant      (pool_grant),
      .done_valid      (done_valid),
      .done_tag        (done_tag),
      .done_iters      (done_iters),
      .done_converged  (done_converged),
      .slot_free       (slot_free),
      .hd_busy         (hd_busy),
      .hd_commit_valid (hd_commit_valid),
      .hd_commit_slot  (hd_commit_slot),
      .hd_commit_result(hd_commit_result),
      .hd_commit_kprime(hd_commit_kprime),
      .hd_commit_zc    (hd_commit_zc),
      .r0_valid        (r0_valid),
      .r0_fire         (r0_fire),
      .r0_first        (r0_first),
      .r0_iter_first   (r0_iter_first),
      .r0_iter_last    (r0_iter_last),
      .eff_iter        (eff_iter),
      .rd_iter         (rd_iter),
      .ib_last_read    (ib_last_read),
      .read_empty      (read_empty),
      .run             (run),
      .pf_start        (pf_start),
      .pf_stop         (pf_stop),
      .block_start     (block_start),
      .start_slot      (start_slot),
      .finish          (finish),
      .cur_slot        (cur_slot),
      .cur_bg2         (cur_bg2),
      .cur_zc          (cur_zc),
      .cur_ils         (cur_ils),
      .cur_abort       (cur_abort),
      .allowed         (allowed),
      .decided         (decided),
      .slot_offsets    (slot_offsets),
      .slot_bg2        (slot_bg2),
      .parity_valid    (parity_valid),
      .parity_slot     (parity_slot),
      .parity_iter     (parity_iter),
      .parity_any      (r6_parity_any),
      .changed_valid   (changed_valid),
      .changed_slot    (changed_slot),
      .changed_iter    (changed_iter),
      .dec_valid       (dec_valid),
      .dec_slot        (dec_slot),
      .dec_iter        (dec_iter),
      .write_empty     (write_empty)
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
      .run             (run),
      .pf_start        (pf_start),
      .pf_stop         (pf_stop),
      .block_start     (block_start),
      .start_slot      (start_slot),
      .finish          (finish),
      .cur_slot        (cur_slot),
      .cur_bg2         (cur_bg2),
      .cur_zc          (cur_zc),
      .cur_ils         (cur_ils),
      .cur_abort       (cur_abort),
      .allowed         (allowed),
      .decided         (decided),
      .r0_valid        (r0_valid),
      .r0_fire         (r0_fire),
      .r0_first        (r0_first),
      .r0_iter_first   (r0_iter_first),
      .r0_iter_last    (r0_iter_last),
      .eff_iter        (eff_iter),
      .rd_iter         (rd_iter),
      .ib_last_read    (ib_last_read),
      .read_empty      (read_empty),
      .parity_valid    (parity_valid),
      .parity_slot     (parity_slot),
      .parity_iter     (parity_iter),
      .rom_index       (rom_rd_index),
      .rom_edge        (rom_edge),
      .rom_col         (rom_col),
      .rom_row         (rom_row),
      .rom_pos         (rom_pos),
      .rom_first       (rom_first),
      .rom_last        (rom_last),
      .rom_first_read  (rom_first_read),
      .rom_prev_edge   (rom_prev_edge),
      .wm1_valid       (wm1_valid),
      .wm1_qslot       (wm1_qslot),
      .w_valid         (w_valid),
      .w_slot          (w_slot),
      .w_col           (w_col),
      .wb_valid_now    (wb_valid),
      .wb_slot         (wb_slot),
      .wb_col_now      (wb_col),
      .min_written     (min_written),
      .min_written_slot(min_written_slot),
      .min_written_row (min_written_row),
      .layer_push      (layer_push),
      .layer_base      (layer_base),
      .layer_start     (layer_start),
      .layer_fin       (layer_fin),
      .side_wr_en      (side_wr_en),
      .side_wr_slot    (side_wr_slot),
      .side_wr_col     (side_wr_col),
      .side_wr_vmod    (side_wr_vmod),
      .side_wr_edge    (side_wr_edge),
      .side_wr_sys     (side_wr_sys),
      .layer_final     (layer_final),
      .min_capture     (min_capture),
      .min_capture_row (min_capture_row),
      .min_capture_slot(min_capture_slot),
      .min_capture_fin (min_capture_fin),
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
      .r1_slot         (r1_slot),
      .r4_valid        (r4_valid),
      .r4_first        (r4_first),
      .r4_last         (r4_last),
      /* verilator lint_off PINCONNECTEMPTY */
      .r4_slot         (),
      /* verilator lint_on PINCONNECTEMPTY */
      .r4_pos          (r4_pos),
      .r4_fin_sel      (r4_fin_sel),
      .r5_valid        (r5_valid),
      .r5_qslot        (r5_qslot),
      .qbuf_wr_en      (qbuf_wr_en),
      .qbuf_wr_slot    (qbuf_wr_slot)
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
      .finish          (finish),
      .layer_push      (layer_push),
      .layer_base      (layer_base),
      .layer_start     (layer_start),
      .layer_iter      (eff_iter),
      .layer_slot      (cur_slot),
      .layer_bg2       (cur_bg2),
      .layer_iter_last (r0_iter_last),
      .layer_fin       (layer_fin),
      .layer_final     (layer_final),
      .side_wr_en      (side_wr_en),
      .side_wr_slot    (side_wr_slot),
      .side_wr_col     (side_wr_col),
      .side_wr_vmod    (side_wr_vmod),
      .side_wr_edge    (side_wr_edge),
      .side_wr_sys     (side_wr_sys),
      .min_capture     (min_capture),
      .min_capture_row (min_capture_row),
      .min_capture_slot(min_capture_slot),
      .min_capture_fin (min_capture_fin),
      .min_rd_now      (min_rd_now),
      .min_rd_row      (min_rd_row),
      .min_written     (min_written),
      .min_written_slot(min_written_slot),
      .min_written_row (min_written_row),
      .rom_bg2         (rom_wr_bg2),
      .rom_index       (rom_wr_index),
      .rom_pos         (rom_wr_pos),
      .rom_last        (rom_wr_last),
      .wm1_valid       (wm1_valid),
      .wm1_qslot       (wm1_qslot),
      .w_valid         (w_valid),
      .w_slot          (w_slot),
      .w_col           (w_col),
      .wb_slot         (wb_slot),
      .wb_changed_any  (wb_changed_any),
      .changed_valid   (changed_valid),
      .changed_slot    (changed_slot),
      .changed_iter    (changed_iter),
      .dec_valid       (dec_valid),
      .dec_slot        (dec_slot),
      .dec_iter        (dec_iter),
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
      .qbuf_rd_en      (qbuf_rd_en),
      .qbuf_rd_slot    (qbuf_rd_slot),
      .post_wr_en      (post_wr_en),
      .post_wr_col     (post_wr_col),
      .sign_wr_en      (sign_wr_en),
      .sign_wr_edge    (sign_wr_edge)
  );

  // Offset of each layer. The entry is looked up by the base-graph row of the edge at r1 and
  // added to the offset of the edge's own block, so back-to-back blocks of different graphs each
  // keep their own table, and the result reaches r4 with the edge.
  localparam ADJ_W = `NRV_ADJ_W;
  localparam ADJ_PAD_W = 64 * ADJ_W;

  reg [`NRV_ADJ_BG1_W-1:0] adj_bg1_reg;
  reg [`NRV_ADJ_BG2_W-1:0] adj_bg2_reg;
  reg [ADJ_W-1:0] r2_adj_reg;
  reg [3:0] r2_base_reg;
  reg [3:0] r3_offset_reg;
  reg [3:0] r4_offset_reg;
  reg [1:0] corr_en_reg;
  reg r2_corr_reg;
  reg r3_corr_reg;
  reg [3:0] r4_offset_up_reg;
  reg [3:0] r4_offset_down_reg;

  wire [ADJ_PAD_W-1:0] adj_bg1_pad = {{(ADJ_PAD_W - `NRV_ADJ_BG1_W) {1'b0}}, adj_bg1_reg};
  wire [ADJ_PAD_W-1:0] adj_bg2_pad = {{(ADJ_PAD_W - `NRV_ADJ_BG2_W) {1'b0}}, adj_bg2_reg};
  wire [         ADJ_W-1:0] r1_adj = slot_bg2[r1_slot] ? adj_bg2_pad[r1_row*ADJ_W+:ADJ_W] :
      adj_bg1_pad[r1_row*ADJ_W+:ADJ_W];
  wire signed [5:0] r2_sum = $signed(
      {2'b00, r2_base_reg}
  ) + $signed(
      {{2{r2_adj_reg[ADJ_W-1]}}, r2_adj_reg}
  );

  // Register the tables, then look up, add and saturate to 0..15
  always @(posedge clk) begin
    adj_bg1_reg   <= offset_adj_bg1;
    adj_bg2_reg   <= offset_adj_bg2;
    r2_adj_reg    <= r1_adj;
    r2_base_reg   <= r1_slot ? slot_offsets[7:4] : slot_offsets[3:0];
    r3_offset_reg <= r2_sum[5] ? 4'd0 : r2_sum[4] ? 4'd15 : r2_sum[3:0];
    r4_offset_reg <= r3_offset_reg;
  end

  // Form the raised and lowered offsets of the min1 correction, equal to the offset where the
  // block's graph has the correction off
  always @(posedge clk) begin
    corr_en_reg        <= min1_corr_en;
    r2_corr_reg        <= slot_bg2[r1_slot] ? corr_en_reg[1] : corr_en_reg[0];
    r3_corr_reg        <= r2_corr_reg;
    r4_offset_up_reg   <= (r3_corr_reg && (r3_offset_reg != 4'd15)) ? r3_offset_reg + 4'd1 : r3_offset_reg;
    r4_offset_down_reg <= (r3_corr_reg && (r3_offset_reg != 4'd0)) ? r3_offset_reg - 4'd1 : r3_offset_reg;
  end

  assign r4_offset = r4_offset_reg;
  assign r4_offset_up = r4_offset_up_reg;
  assign r4_offset_down = r4_offset_down_reg;
  assign pool_req_iters = rd_iter;

endmodule
