// Decoder core checker

`include "nrv_defs.vh"

module nrv_dec_core_sva #(
    parameter POST_COPIES = 1,
    parameter QBUF_COPIES = 1,
    parameter MIN_COPIES  = 1,
    parameter IB_COPIES   = 1,
    parameter SIGN_COPIES = 1
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   s_load_valid,
    input logic                   s_load_ready,
    input logic [ `NRV_CBP_W-1:0] s_load_params,
    input logic                   s_load_last,
    input logic                   m_hd_valid,
    input logic                   m_hd_ready,
    input logic [  `NRV_HD_W-1:0] m_hd_data,
    input logic                   m_hd_last,
    input logic [ `NRV_CBR_W-1:0] m_hd_result,
    input logic                   pool_req_valid,
    input logic                   pool_req_ready,
    input logic [ `NRV_TAG_W-1:0] pool_req_tag,
    input logic                   pool_grant_valid,
    input logic                   pool_grant,
    input logic                   done_valid,
    input logic                   hd_commit_valid,
    input logic [`NRV_ADJ_BG1_W-1:0] offset_adj_bg1,
    input logic [`NRV_ADJ_BG2_W-1:0] offset_adj_bg2,
    input logic [               1:0] min1_corr_en,
    // Memory port copies and the registers they stand beside
    input logic [  POST_COPIES-1:0] post_rd_en,
    input logic [POST_COPIES*7-1:0] post_rd_col,
    input logic [  POST_COPIES-1:0] post_wr_en,
    input logic [POST_COPIES*7-1:0] post_wr_col,
    input logic [  QBUF_COPIES-1:0] qbuf_wr_en,
    input logic [QBUF_COPIES*6-1:0] qbuf_wr_slot,
    input logic [  QBUF_COPIES-1:0] qbuf_rd_en,
    input logic [QBUF_COPIES*6-1:0] qbuf_rd_slot,
    input logic [   MIN_COPIES-1:0] min_en,
    input logic [   MIN_COPIES-1:0] min_wr_en,
    input logic [ MIN_COPIES*6-1:0] min_addr,
    input logic [    IB_COPIES-1:0] ib_rd_en,
    input logic [  IB_COPIES*7-1:0] ib_rd_col,
    input logic [  SIGN_COPIES-1:0] sign_rd_en,
    input logic [SIGN_COPIES*9-1:0] sign_rd_edge,
    input logic [  SIGN_COPIES-1:0] sign_wr_en,
    input logic [SIGN_COPIES*9-1:0] sign_wr_edge,
    input logic                     wb_valid,
    input logic [              6:0] wb_col,
    input logic [              8:0] wb_edge,
    input logic                     check_write,
    input logic [              5:0] check_qslot,
    input logic                     q_rd_en,
    input logic [              5:0] q_rd_slot,
    // Scheduler internals
    input logic [            3:0] start_offset,
    input logic                   start_bg2,
    input logic                   start_slot,
    input logic                   offset_valid,
    input logic [            5:0] offset_row,
    input logic                   offset_slot,
    input logic [            3:0] offset_seen,
    input logic [            3:0] offset_up_seen,
    input logic [            3:0] offset_down_seen,
    input logic                   block_start,
    input logic                   block_finish,
    input logic                   read_fire,
    input logic                   read_from_ib,
    input logic                   read_slot,
    input logic [            6:0] read_col,
    input logic                   write_formed,
    input logic                   write_slot,
    input logic [            6:0] write_col,
    input logic [           63:0] qbuf_valid,
    input logic [            5:0] qbuf_alloc,
    input logic [            7:0] qbuf_pending,
    input logic [            2:0] layer_count,
    input logic                   hd_write,
    input logic                   hd_slot,
    input logic [`NRV_ITER_W-1:0] hd_iter,
    input logic [`NRV_ITER_W-1:0] decided_0,
    input logic [`NRV_ITER_W-1:0] decided_1,
    // Cover points
    input logic                   read_valid,
    input logic                   read_stall,
    input logic                   read_fwd_new,
    input logic                   read_fwd_old,
    input logic                   qbuf_bypass,
    input logic                   check_valid,
    input logic                   write_active,
    input logic [            2:0] finals_waiting,
    input logic                   write_empty,
    input logic                   early_stop
);

  localparam COLS = 68;

  // Stream handshakes
  nrv_hs_checker #(
      .WIDTH(`NRV_CBP_W + 1)
  ) u_load_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_load_valid),
      .ready(s_load_ready),
      .data ({s_load_params, s_load_last})
  );

  nrv_hs_checker #(
      .WIDTH(`NRV_HD_W + `NRV_CBR_W + 1)
  ) u_hd_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_hd_valid),
      .ready(m_hd_ready),
      .data ({m_hd_data, m_hd_result, m_hd_last})
  );

  nrv_hs_checker #(
      .WIDTH(`NRV_TAG_W)
  ) u_pool_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(pool_req_valid),
      .ready(pool_req_ready),
      .data (pool_req_tag)
  );

  // Own count of reads waiting for their write, per slot and column
  logic [1:0] outstanding[0:1][0:COLS-1];
  logic [1:0] outstanding_next[0:1][0:COLS-1];

  always_comb begin
    outstanding_next = outstanding;
    if (write_formed)
      outstanding_next[write_slot][write_col] = outstanding[write_slot][write_col] - 2'd1;
    if (read_fire)
      outstanding_next[read_slot][read_col] = outstanding_next[read_slot][read_col] + 2'd1;
    if (block_finish) begin
      for (int col = 0; col < COLS; col++) outstanding_next[read_slot][col] = 2'd0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < 2; slot++) begin
        for (int col = 0; col < COLS; col++) outstanding[slot][col] <= 2'd0;
      end
    end else begin
      outstanding <= outstanding_next;
    end
  end

  // No read of a column whose previous write is still pending in the same slot
  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_fire && !read_from_ib |-> outstanding_next[read_slot][read_col] <= 2'd1);

  // A first read from the input buffer never meets a pending write of its own block
  a_input_read_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_fire && read_from_ib |-> outstanding[read_slot][read_col] == 2'd0);

  // Q buffer never overflows
  a_qbuf_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) read_fire |-> !qbuf_valid[qbuf_alloc]);
  a_qbuf_bound :
  assert property (@(posedge clk) disable iff (!rst_n) qbuf_pending <= 8'd64);

  // Layer records stay within their four entries
  a_layer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) layer_count <= 3'd4);

  // A hard decision of iteration t + 1 leaves only after iteration t has been decided
  a_hd_after_decision :
  assert property (@(posedge clk) disable iff (!rst_n)
      hd_write |-> {1'b0, hd_iter} <= {1'b0, hd_slot ? decided_1 : decided_0} + 6'd1);

  // Exactly one result per started code block
  logic [2:0] blocks_open;
  logic [2:0] hd_pending;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blocks_open <= 3'd0;
      hd_pending  <= 3'd0;
    end else begin
      blocks_open <= blocks_open + {2'd0, block_start} - {2'd0, hd_commit_valid};
      hd_pending  <= hd_pending + {2'd0, hd_commit_valid} - {2'd0, m_hd_valid && m_hd_ready && m_hd_last};
    end
  end

  a_done_with_commit :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid == hd_commit_valid);
  a_commit_started :
  assert property (@(posedge clk) disable iff (!rst_n) hd_commit_valid |-> blocks_open != 3'd0);
  a_blocks_bound :
  assert property (@(posedge clk) disable iff (!rst_n) blocks_open <= 3'd2);
  a_stream_committed :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_hd_valid && m_hd_ready && m_hd_last |-> hd_pending != 3'd0 || hd_commit_valid);

  // Layer offset of every edge at the check node, from the block's own offset and graph
  logic [3:0] block_offset[0:1];
  logic       block_bg2   [0:1];

  always_ff @(posedge clk) begin
    if (block_start) begin
      block_offset[start_slot] <= start_offset;
      block_bg2[start_slot]    <= start_bg2;
    end
  end

  function automatic logic [3:0] layer_offset(input logic [3:0] offset, input logic bg2,
                                              input logic [5:0] row);
    logic signed [3:0] adj;
    int sum;
    adj = bg2 ? (row < `NRV_BG2_ROWS ? offset_adj_bg2[4*row+:4] : 4'd0) :
        (row < `NRV_BG1_ROWS ? offset_adj_bg1[4*row+:4] : 4'd0);
    sum = int'(offset) + int'(adj);
    return (sum < 0) ? 4'd0 : (sum > 15) ? 4'd15 : 4'(sum);
  endfunction

  a_layer_offset :
  assert property (@(posedge clk) disable iff (!rst_n)
      offset_valid |-> offset_seen ==
      layer_offset(block_offset[offset_slot], block_bg2[offset_slot], offset_row));

  // Raised and lowered min1 offsets, equal to the layer offset where the block's graph has the
  // correction off
  function automatic logic [3:0] raised(input logic [3:0] offset, input logic on);
    return (on && offset != 4'd15) ? offset + 4'd1 : offset;
  endfunction

  function automatic logic [3:0] lowered(input logic [3:0] offset, input logic on);
    return (on && offset != 4'd0) ? offset - 4'd1 : offset;
  endfunction

  wire offset_corr = block_bg2[offset_slot] ? min1_corr_en[1] : min1_corr_en[0];

  a_corr_offsets :
  assert property (@(posedge clk) disable iff (!rst_n)
      offset_valid |-> offset_up_seen == raised(offset_seen, offset_corr) &&
      offset_down_seen == lowered(offset_seen, offset_corr));

  // Tables and correction enables held from a block's first load beat to its last hard decision
  logic       loading;
  logic [2:0] blocks_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loading     <= 1'b0;
      blocks_held <= 3'd0;
    end else begin
      if (s_load_valid && s_load_ready) loading <= !s_load_last;
      blocks_held <= blocks_held + {2'd0, s_load_valid && s_load_ready && !loading}
                     - {2'd0, m_hd_valid && m_hd_ready && m_hd_last};
    end
  end

  a_controls_held :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      offset_adj_bg1
  ) || !$stable(
      offset_adj_bg2
  ) || !$stable(
      min1_corr_en
  ) |-> blocks_held == 3'd0);

  a_layer_row_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      offset_valid |-> offset_row < (block_bg2[offset_slot] ? `NRV_BG2_ROWS : `NRV_BG1_ROWS));

  // Every copy of a memory port control equals the first, and the copies of the write-back and
  // Q-buffer ports equal the registers they were split from
  a_post_rd_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      post_rd_en == {POST_COPIES{post_rd_en[0]}} &&
      (!post_rd_en[0] || post_rd_col == {POST_COPIES{post_rd_col[6:0]}}));
  a_post_wr_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      post_wr_en == {POST_COPIES{wb_valid}} && (!wb_valid || post_wr_col == {POST_COPIES{wb_col}}));
  a_qbuf_wr_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      qbuf_wr_en == {QBUF_COPIES{check_write}} &&
      (!check_write || qbuf_wr_slot == {QBUF_COPIES{check_qslot}}));
  a_qbuf_rd_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      qbuf_rd_en == {QBUF_COPIES{q_rd_en}} && (!q_rd_en || qbuf_rd_slot == {QBUF_COPIES{q_rd_slot}}));
  a_sign_rd_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      sign_rd_en == {SIGN_COPIES{sign_rd_en[0]}} &&
      (!sign_rd_en[0] || sign_rd_edge == {SIGN_COPIES{sign_rd_edge[8:0]}}));
  a_sign_wr_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      sign_wr_en == {SIGN_COPIES{wb_valid}} && (!wb_valid || sign_wr_edge == {SIGN_COPIES{wb_edge}}));
  a_min_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      min_en == {MIN_COPIES{min_en[0]}} && min_wr_en == {MIN_COPIES{min_wr_en[0]}} &&
      (!min_en[0] || min_addr == {MIN_COPIES{min_addr[5:0]}}));
  a_ib_rd_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      ib_rd_en == {IB_COPIES{ib_rd_en[0]}} &&
      (!ib_rd_en[0] || ib_rd_col == {IB_COPIES{ib_rd_col[6:0]}}));

  // One grant per pool request
  logic pool_open;

  always_ff @(posedge clk) begin
    if (!rst_n) pool_open <= 1'b0;
    else if (pool_req_valid && pool_req_ready && !pool_grant_valid) pool_open <= 1'b1;
    else if (pool_grant_valid) pool_open <= 1'b0;
  end

  a_grant_requested :
  assert property (@(posedge clk) disable iff (!rst_n)
      pool_grant_valid |-> pool_open || (pool_req_valid && pool_req_ready));
  a_request_answered :
  assert property (@(posedge clk) disable iff (!rst_n) pool_req_valid |-> !pool_open);

  // Test plan cover points of the core
  cover_scoreboard_stall :
  cover property (@(posedge clk) disable iff (!rst_n) read_valid && read_stall);
  cover_forward_new :
  cover property (@(posedge clk) disable iff (!rst_n) read_fire && read_fwd_new);
  cover_forward_old :
  cover property (@(posedge clk) disable iff (!rst_n) read_fire && read_fwd_old && !read_fwd_new);
  cover_qbuf_bypass :
  cover property (@(posedge clk) disable iff (!rst_n) qbuf_bypass);
  // One layer writes with one finalized state while the next finalized state waits and a third
  // layer reads
  cover_both_states_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_active && (finals_waiting != 3'd0) && check_valid);
  cover_block_change_draining :
  cover property (@(posedge clk) disable iff (!rst_n) block_start && !write_empty);
  cover_early_termination :
  cover property (@(posedge clk) disable iff (!rst_n) early_stop);
  cover_pool_grant :
  cover property (@(posedge clk) disable iff (!rst_n) pool_grant_valid && pool_grant);
  cover_pool_refusal :
  cover property (@(posedge clk) disable iff (!rst_n) pool_grant_valid && !pool_grant);

endmodule

bind nrv_dec_core nrv_dec_core_sva #(
    .POST_COPIES(POST_COPIES),
    .QBUF_COPIES(QBUF_COPIES),
    .MIN_COPIES (MIN_COPIES),
    .IB_COPIES  (IB_COPIES),
    .SIGN_COPIES(SIGN_COPIES)
) u_dec_core_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_load_valid    (s_load_valid),
    .s_load_ready    (s_load_ready),
    .s_load_params   (s_load_params),
    .s_load_last     (s_load_last),
    .m_hd_valid      (m_hd_valid),
    .m_hd_ready      (m_hd_ready),
    .m_hd_data       (m_hd_data),
    .m_hd_last       (m_hd_last),
    .m_hd_result     (m_hd_result),
    .pool_req_valid  (pool_req_valid),
    .pool_req_ready  (pool_req_ready),
    .pool_req_tag    (pool_req_tag),
    .pool_grant_valid(pool_grant_valid),
    .pool_grant      (pool_grant),
    .done_valid      (done_valid),
    .hd_commit_valid (hd_commit_valid),
    .offset_adj_bg1  (offset_adj_bg1),
    .offset_adj_bg2  (offset_adj_bg2),
    .min1_corr_en    (min1_corr_en),
    .post_rd_en      (p_rd_en),
    .post_rd_col     (p_rd_col),
    .post_wr_en      (post_wr_en),
    .post_wr_col     (post_wr_col),
    .qbuf_wr_en      (qbuf_wr_en),
    .qbuf_wr_slot    (qbuf_wr_slot),
    .qbuf_rd_en      (qbuf_rd_en),
    .qbuf_rd_slot    (qbuf_rd_slot),
    .min_en          (min_en),
    .min_wr_en       (min_wr_en),
    .min_addr        (min_addr),
    .ib_rd_en        (ib_rd_en),
    .ib_rd_col       (ib_rd_col),
    .sign_rd_en      (sign_rd_en),
    .sign_rd_edge    (sign_rd_edge),
    .sign_wr_en      (sign_wr_en),
    .sign_wr_edge    (sign_wr_edge),
    .wb_valid        (u_sched.wb_valid),
    .wb_col          (u_sched.wb_col),
    .wb_edge         (u_sched.wb_edge),
    .check_write     (r5_valid),
    .check_qslot     (r5_qslot),
    .q_rd_en         (q_rd_en),
    .q_rd_slot       (q_rd_slot),
    .start_offset    (ib_params[`NRV_CBP_OFFSET]),
    .start_bg2       (ib_params[`NRV_CBP_BG2]),
    .start_slot      (u_sched.u_block.start_slot),
    .offset_valid    (u_sched.r4_valid),
    .offset_row      (u_sched.u_issue.rrow_reg[4]),
    .offset_slot     (u_sched.u_issue.rslot_reg[4]),
    .offset_seen     (u_sched.r4_offset),
    .offset_up_seen  (u_sched.r4_offset_up),
    .offset_down_seen(u_sched.r4_offset_down),
    .block_start     (u_sched.block_start),
    .block_finish    (u_sched.finish),
    .read_fire       (u_sched.r0_fire),
    .read_from_ib    (u_sched.u_issue.from_ib),
    .read_slot       (u_sched.cur_slot),
    .read_col        (u_sched.u_issue.r0_col),
    .write_formed    (u_sched.w_valid),
    .write_slot      (u_sched.w_slot),
    .write_col       (u_sched.w_col),
    .qbuf_valid      (u_sched.u_issue.qvalid_reg),
    .qbuf_alloc      (u_sched.u_issue.alloc_reg),
    .qbuf_pending    (u_sched.u_issue.pend_reg),
    .layer_count     (u_sched.u_write.lf_count_reg),
    .hd_write        (u_sched.u_write.hdc_valid_reg),
    .hd_slot         (u_sched.u_write.hdc_slot_reg),
    .hd_iter         (u_sched.u_write.hdc_iter_reg),
    .decided_0       (u_sched.u_block.ctx_decided_reg[0]),
    .decided_1       (u_sched.u_block.ctx_decided_reg[1]),
    .read_valid      (u_sched.r0_valid),
    .read_stall      (u_sched.u_issue.sb_stall),
    .read_fwd_new    (u_sched.r0_fwd_new),
    .read_fwd_old    (u_sched.r0_fwd_old),
    .qbuf_bypass     (u_datapath.qbuf_bypass_next),
    .check_valid     (u_sched.r5_valid),
    .write_active    (u_sched.u_write.ws_active_reg),
    .finals_waiting  (u_sched.u_write.fin_ready_reg),
    .write_empty     (u_sched.write_empty),
    .early_stop      (u_sched.u_block.run_stop_conv)
);
