// Decoder core checker

`include "nrv_defs.vh"

module nrv_dec_core_sva #(
    parameter POST_COPIES = 1,
    parameter QBUF_COPIES = 1,
    parameter MIN_COPIES  = 1,
    parameter IB_COPIES   = 1,
    parameter SIGN_COPIES = 1
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       s_load_valid,
    input logic                       s_load_ready,
    input logic                       s_load_half,
    input logic [     `NRV_CBP_W-1:0] s_load_params,
    input logic                       s_load_last,
    input logic [                1:0] load_free,
    input logic                       m_hd_valid,
    input logic                       m_hd_ready,
    input logic [      `NRV_HD_W-1:0] m_hd_data,
    input logic                       m_hd_last,
    input logic [     `NRV_CBR_W-1:0] m_hd_result,
    input logic                       m_hd_half,
    input logic [                1:0] pool_req_valid,
    input logic [                1:0] pool_req_ready,
    input logic [   2*`NRV_TAG_W-1:0] pool_req_tag,
    input logic [                1:0] pool_grant_valid,
    input logic [                1:0] pool_grant,
    input logic [                1:0] done_valid,
    input logic [                1:0] hd_commit_valid,
    input logic [ `NRV_ADJ_BG1_W-1:0] offset_adj_bg1,
    input logic [ `NRV_ADJ_BG2_W-1:0] offset_adj_bg2,
    input logic [                1:0] min1_corr_en,
    // Memory port copies of both halves and the registers they stand beside
    input logic [  2*POST_COPIES-1:0] post_rd_en,
    input logic [2*POST_COPIES*7-1:0] post_rd_col,
    input logic [  2*POST_COPIES-1:0] post_wr_en,
    input logic [2*POST_COPIES*7-1:0] post_wr_col,
    input logic [  2*QBUF_COPIES-1:0] qbuf_wr_en,
    input logic [2*QBUF_COPIES*6-1:0] qbuf_wr_slot,
    input logic [  2*QBUF_COPIES-1:0] qbuf_rd_en,
    input logic [2*QBUF_COPIES*6-1:0] qbuf_rd_slot,
    input logic [   2*MIN_COPIES-1:0] min_en,
    input logic [   2*MIN_COPIES-1:0] min_wr_en,
    input logic [ 2*MIN_COPIES*6-1:0] min_addr,
    input logic [    2*IB_COPIES-1:0] ib_rd_en,
    input logic [  2*IB_COPIES*7-1:0] ib_rd_col,
    input logic [  2*SIGN_COPIES-1:0] sign_rd_en,
    input logic [2*SIGN_COPIES*9-1:0] sign_rd_edge,
    input logic [  2*SIGN_COPIES-1:0] sign_wr_en,
    input logic [2*SIGN_COPIES*9-1:0] sign_wr_edge,
    input logic [                1:0] hd_wr_en,
    input logic                       wb_valid,
    input logic [                6:0] wb_col,
    input logic [                8:0] wb_edge,
    input logic [                1:0] wb_half_en,
    input logic                       check_write,
    input logic [                5:0] check_qslot,
    input logic                       q_rd_en,
    input logic [                5:0] q_rd_slot,
    // Scheduler internals
    input logic [                1:0] ib_valid,
    input logic [   2*`NRV_CBP_W-1:0] ib_params,
    input logic [                1:0] block_start,
    input logic [                1:0] start_slot,
    input logic [                1:0] start_abort,
    input logic                       offset_valid,
    input logic [                5:0] offset_row,
    input logic                       read_bg2,
    input logic [                1:0] offset_en,
    input logic [                1:0] offset_slot,
    input logic [                7:0] offset_seen,
    input logic [                7:0] offset_up_seen,
    input logic [                7:0] offset_down_seen,
    input logic                       read_fire,
    input logic                       read_pass_first,
    input logic [                1:0] read_en,
    input logic [                1:0] read_join,
    input logic [               63:0] qbuf_valid,
    input logic [                5:0] qbuf_alloc,
    input logic [                7:0] qbuf_pending,
    input logic [                2:0] layer_count,
    input logic                       layer_start,
    input logic [                1:0] layer_wen,
    input logic [                1:0] layer_slot,
    input logic [                3:0] slot_run,
    input logic [                1:0] hd_slot,
    input logic [  2*`NRV_ITER_W-1:0] hd_iter,
    input logic [  4*`NRV_ITER_W-1:0] decided,
    input logic [                1:0] passes_open,
    input logic                       pf_start,
    input logic                       pf_stop,
    input logic                       stream_run,
    input logic                       stream_tag,
    input logic                       pass_active,
    input logic                       write_hold,
    input logic [                4:0] read_pos,
    input logic                       final_valid,
    input logic                       fin_r4,
    input logic                       min_start,
    input logic                       min_start_fin,
    input logic [                5:0] min_start_row,
    input logic                       min_deferred,
    input logic                       min_deferred_fin,
    input logic [                5:0] min_deferred_row,
    input logic                       min_written,
    input logic [                5:0] min_written_row,
    input logic                       write_stage,
    input logic                       write_fin,
    // Cover points
    input logic                       read_valid,
    input logic                       read_stall,
    input logic [                1:0] read_fwd_new,
    input logic [                1:0] read_fwd_old,
    input logic [                1:0] qbuf_bypass,
    input logic                       check_valid,
    input logic                       write_active,
    input logic [                2:0] finals_waiting,
    input logic                       write_empty,
    input logic [                1:0] live,
    input logic [                1:0] pending_load,
    input logic [                1:0] hd_free
);

  localparam ITER_W = `NRV_ITER_W;
  localparam CBP_W = `NRV_CBP_W;

  // Stream handshakes
  nrv_hs_checker #(
      .WIDTH(`NRV_CBP_W + 2)
  ) u_load_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_load_valid),
      .ready(s_load_ready),
      .data ({s_load_params, s_load_half, s_load_last})
  );

  nrv_hs_checker #(
      .WIDTH(`NRV_HD_W + `NRV_CBR_W + 2)
  ) u_hd_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_hd_valid),
      .ready(m_hd_ready),
      .data ({m_hd_data, m_hd_result, m_hd_half, m_hd_last})
  );

  genvar half;
  generate
    for (half = 0; half < 2; half++) begin : g_pool_hs
      nrv_hs_checker #(
          .WIDTH(`NRV_TAG_W)
      ) u_pool_hs (
          .clk  (clk),
          .rst_n(rst_n),
          .valid(pool_req_valid[half]),
          .ready(pool_req_ready[half]),
          .data (pool_req_tag[half*`NRV_TAG_W+:`NRV_TAG_W])
      );
    end
  endgenerate

  // A load goes only into a half whose input buffer is free, and the half stays for the whole load
  logic loading;
  logic loading_half;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loading <= 1'b0;
    end else if (s_load_valid && s_load_ready) begin
      loading      <= !s_load_last;
      loading_half <= s_load_half;
    end
  end

  a_load_into_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_load_valid && s_load_ready && !loading |-> load_free[s_load_half]);
  a_load_half_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_load_valid && loading |-> s_load_half == loading_half);

  // Q buffer never overflows
  a_qbuf_free_slot :
  assert property (@(posedge clk) disable iff (!rst_n) read_fire |-> !qbuf_valid[qbuf_alloc]);
  a_qbuf_bound :
  assert property (@(posedge clk) disable iff (!rst_n) qbuf_pending <= 8'd64);

  // Layer records stay within their four entries
  a_layer_bound :
  assert property (@(posedge clk) disable iff (!rst_n) layer_count <= 3'd4);

  // Stream iteration s + 2 starts only after the decision of stream iteration s
  a_pass_decided :
  assert property (@(posedge clk) disable iff (!rst_n) passes_open <= 2'd2);
  a_pass_start_decided :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_fire && read_pass_first |-> passes_open <= 2'd1);

  // A stream iteration starts only with a half that takes part, and a joining code block reads
  // in its first iteration
  a_pass_has_half :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_fire && read_pass_first |-> read_en != 2'b00);
  a_join_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) (read_join & ~read_en) == 2'b00);
  a_join_at_pass_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      (block_start & ~start_abort) != 2'b00 |-> read_fire && read_pass_first);

  // A half writes a layer only for a code block that may still write, and holds the first write
  // of a stream iteration while a decision it depends on is due
  a_write_only_running :
  assert property (@(posedge clk) disable iff (!rst_n)
      layer_start |-> ((layer_wen[0] == 1'b0) || slot_run[{1'b0, layer_slot[0]}]) &&
      ((layer_wen[1] == 1'b0) || slot_run[{1'b1, layer_slot[1]}]));

  // A layer finalizes into one of two check-node sets only when every write of the layer that
  // finalized into the set before has formed its posterior
  logic [4:0] set_writes[2];
  logic [4:0] set_writes_next[2];
  logic [4:0] final_degree[1:5];
  logic final_fin;
  logic [5:0] final_row;

  always_comb begin
    set_writes_next = set_writes;
    if (write_stage) set_writes_next[write_fin] = set_writes[write_fin] - 5'd1;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      set_writes <= '{default: '0};
    end else begin
      set_writes <= set_writes_next;
      if (final_valid) set_writes[final_fin] <= final_degree[5];
    end
    final_fin <= fin_r4;
    final_row <= offset_row;
    final_degree[1] <= read_pos + 5'd1;
    for (int stage = 2; stage <= 5; stage++) final_degree[stage] <= final_degree[stage-1];
  end

  a_final_state_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      final_valid |-> set_writes_next[final_fin] == 5'd0);

  // The minimum memory takes a layer's final state before the layer two later replaces it
  a_final_state_stored :
  assert property (@(posedge clk) disable iff (!rst_n)
      final_valid |->
      !(min_start && (min_start_fin == final_fin) && (min_start_row != final_row)) &&
      !(min_deferred && (min_deferred_fin == final_fin) && (min_deferred_row != final_row)));

  // A layer's final state is formed before the minimum memory takes it
  logic [63:0] final_formed;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      final_formed <= '0;
    end else begin
      if (min_written) final_formed[min_written_row] <= 1'b0;
      if (final_valid) final_formed[final_row] <= 1'b1;
    end
  end

  a_final_state_formed :
  assert property (@(posedge clk) disable iff (!rst_n)
      min_written |-> final_formed[min_written_row]);

  // A hard decision of iteration t + 1 leaves only after iteration t has been decided
  generate
    for (half = 0; half < 2; half++) begin : g_hd_order
      wire [ITER_W-1:0] slot_decided = decided[(2*half+hd_slot[half])*ITER_W+:ITER_W];

      a_hd_after_decision :
      assert property (@(posedge clk) disable iff (!rst_n)
          hd_wr_en[half] |-> {1'b0, hd_iter[half*ITER_W+:ITER_W]} <= {1'b0, slot_decided} + 6'd1);
    end
  endgenerate

  // Exactly one result per started code block, per half
  logic [2:0] blocks_open[2];
  logic [3:0] hd_pending;
  logic [3:0] hd_pending_next;

  always_comb begin
    hd_pending_next = hd_pending + 4'(hd_commit_valid[0]) + 4'(hd_commit_valid[1]) -
        4'(m_hd_valid && m_hd_ready && m_hd_last);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blocks_open <= '{default: '0};
      hd_pending  <= 4'd0;
    end else begin
      for (int h = 0; h < 2; h++) begin
        blocks_open[h] <= blocks_open[h] + 3'(block_start[h]) - 3'(hd_commit_valid[h]);
      end
      hd_pending <= hd_pending_next;
    end
  end

  a_done_with_commit :
  assert property (@(posedge clk) disable iff (!rst_n) done_valid == hd_commit_valid);
  generate
    for (half = 0; half < 2; half++) begin : g_results
      a_commit_started :
      assert property (@(posedge clk) disable iff (!rst_n)
          hd_commit_valid[half] |-> blocks_open[half] != 3'd0);
      a_blocks_bound :
      assert property (@(posedge clk) disable iff (!rst_n) blocks_open[half] <= 3'd2);
    end
  endgenerate
  a_stream_committed :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_hd_valid && m_hd_ready && m_hd_last |-> hd_pending != 4'd0 || hd_commit_valid != 2'b00);
  a_results_bound :
  assert property (@(posedge clk) disable iff (!rst_n) hd_pending <= 4'd4);

  // Layer offset of every edge at the check node, from each half's code-block offset and the
  // graph of the edge's stream
  logic [3:0] block_offset  [4];
  logic [4:2] read_bg2_pipe;

  always_ff @(posedge clk) begin
    read_bg2_pipe <= {read_bg2_pipe[3:2], read_bg2};
  end

  // Offset field of each half's held code block
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CBP_W-1:0] params_a = ib_params[0+:CBP_W];
  wire [CBP_W-1:0] params_b = ib_params[CBP_W+:CBP_W];
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (block_start[0]) block_offset[{1'b0, start_slot[0]}] <= params_a[`NRV_CBP_OFFSET];
    if (block_start[1]) block_offset[{1'b1, start_slot[1]}] <= params_b[`NRV_CBP_OFFSET];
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

  // Raised and lowered min1 offsets, equal to the layer offset where the edge's graph has the
  // correction off
  function automatic logic [3:0] raised(input logic [3:0] offset, input logic on);
    return (on && offset != 4'd15) ? offset + 4'd1 : offset;
  endfunction

  function automatic logic [3:0] lowered(input logic [3:0] offset, input logic on);
    return (on && offset != 4'd0) ? offset - 4'd1 : offset;
  endfunction

  wire offset_bg2 = read_bg2_pipe[4];
  wire offset_corr = offset_bg2 ? min1_corr_en[1] : min1_corr_en[0];

  generate
    for (half = 0; half < 2; half++) begin : g_offset
      wire [3:0] seen = offset_seen[4*half+:4];

      a_layer_offset :
      assert property (@(posedge clk) disable iff (!rst_n)
          offset_valid && offset_en[half] |-> seen ==
          layer_offset(
          block_offset[2*half+offset_slot[half]], offset_bg2, offset_row
      ));

      a_corr_offsets :
      assert property (@(posedge clk) disable iff (!rst_n)
          offset_valid && offset_en[half] |->
          offset_up_seen[4*half+:4] == raised(
          seen, offset_corr
      ) && offset_down_seen[4*half+:4] == lowered(
          seen, offset_corr
      ));
    end
  endgenerate

  a_layer_row_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      offset_valid |-> offset_row < (offset_bg2 ? `NRV_BG2_ROWS : `NRV_BG1_ROWS));

  // Tables and correction enables held from a code block's first load beat to its last hard
  // decision
  logic [3:0] blocks_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blocks_held <= 4'd0;
    end else begin
      blocks_held <= blocks_held + 4'(s_load_valid && s_load_ready && !loading)
                     - 4'(m_hd_valid && m_hd_ready && m_hd_last);
    end
  end

  // Look back only from an edge whose previous sample came after reset. After a reset of one edge
  // that sample still holds the state from before reset.
  logic [1:0] rst_n_seen;

  always_ff @(posedge clk) rst_n_seen <= {rst_n_seen[0], rst_n};

  wire past_valid = rst_n_seen != 2'b10;

  a_controls_held :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && (!$stable(
      offset_adj_bg1
  ) || !$stable(
      offset_adj_bg2
  ) || !$stable(
      min1_corr_en
  )) |-> blocks_held == 4'd0);

  // Every copy of a memory port control in a half equals the half's first, the read copies of
  // both halves are equal, and the write copies equal the registers they were split from, under
  // each half's own write enable
  generate
    for (half = 0; half < 2; half++) begin : g_copies
      localparam P = half * POST_COPIES;
      localparam Q = half * QBUF_COPIES;
      localparam M = half * MIN_COPIES;
      localparam I = half * IB_COPIES;
      localparam S = half * SIGN_COPIES;

      a_post_rd_copies :
      assert property (@(posedge clk) disable iff (!rst_n)
          post_rd_en[P+:POST_COPIES] == {POST_COPIES{post_rd_en[0]}} &&
          (!post_rd_en[0] || post_rd_col[P*7+:POST_COPIES*7] == {POST_COPIES{post_rd_col[6:0]}}));
      a_post_wr_copies :
      assert property (@(posedge clk) disable iff (!rst_n)
          post_wr_en[P+:POST_COPIES] == {POST_COPIES{wb_valid && wb_half_en[half]}} &&
          (!post_wr_en[P] || post_wr_col[P*7+:POST_COPIES*7] == {POST_COPIES{wb_col}}));
      a_qbuf_wr_copies :
      assert property (@(posedge clk) disable iff (!rst_n)
          qbuf_wr_en[Q+:QBUF_COPIES] == {QBUF_COPIES{check_write}} &&
          (!check_write || qbuf_wr_slot[Q*6+:QBUF_COPIES*6] == {QBUF_COPIES{check_qslot}}));
      a_qbuf_rd_copies :
      assert property (@(posedge clk) disable iff (!rst_n)
          qbuf_rd_en[Q+:QBUF_COPIES] == {QBUF_COPIES{q_rd_en}} &&
          (!q_rd_en || qbuf_rd_slot[Q*6+:QBUF_COPIES*6] == {QBUF_COPIES{q_rd_slot}}));
      a_sign_rd_copies :
      assert property (@(posedge clk) disable iff (!rst_n)
          sign_rd_en[S+:SIGN_COPIES] == {SIGN_COPIES{sign_rd_en[0]}} &&
          (!sign_rd_en[0] || sign_rd_edge[S*9+:SIGN_COPIES*9] == {SIGN_COPIES{sign_rd_edge[8:0]}}));
      a_sign_wr_copies :
      assert property (@(posedge clk) disable iff (!rst_n)
          sign_wr_en[S+:SIGN_COPIES] == {SIGN_COPIES{wb_valid && wb_half_en[half]}} &&
          (!sign_wr_en[S] || sign_wr_edge[S*9+:SIGN_COPIES*9] == {SIGN_COPIES{wb_edge}}));
      a_min_copies :
      assert property (@(posedge clk) disable iff (!rst_n)
          min_en[M+:MIN_COPIES] == {MIN_COPIES{min_en[M]}} &&
          min_wr_en[M+:MIN_COPIES] == {MIN_COPIES{min_wr_en[M]}} &&
          (!min_en[M] || min_addr[M*6+:MIN_COPIES*6] == {MIN_COPIES{min_addr[M*6+:6]}}));
      a_ib_rd_copies :
      assert property (@(posedge clk) disable iff (!rst_n)
          ib_rd_en[I+:IB_COPIES] == {IB_COPIES{ib_rd_en[I]}} &&
          (!ib_rd_en[I] || ib_rd_col[I*7+:IB_COPIES*7] == {IB_COPIES{ib_rd_col[I*7+:7]}}));
      a_ib_rd_held :
      assert property (@(posedge clk) disable iff (!rst_n) ib_rd_en[I] |-> ib_valid[half]);

      // One grant per pool request of the half
      logic pool_open;

      always_ff @(posedge clk) begin
        if (!rst_n) pool_open <= 1'b0;
        else if (pool_req_valid[half] && pool_req_ready[half] && !pool_grant_valid[half])
          pool_open <= 1'b1;
        else if (pool_grant_valid[half]) pool_open <= 1'b0;
      end

      a_grant_requested :
      assert property (@(posedge clk) disable iff (!rst_n)
          pool_grant_valid[half] |-> pool_open || (pool_req_valid[half] && pool_req_ready[half]));
      a_request_answered :
      assert property (@(posedge clk) disable iff (!rst_n) pool_req_valid[half] |-> !pool_open);

      cover_forward_new :
      cover property (@(posedge clk) disable iff (!rst_n) read_fire && read_fwd_new[half]);
      cover_forward_old :
      cover property (@(posedge clk) disable iff (!rst_n)
          read_fire && read_fwd_old[half] && !read_fwd_new[half]);
      cover_qbuf_bypass :
      cover property (@(posedge clk) disable iff (!rst_n) qbuf_bypass[half]);
      cover_pool_grant :
      cover property (@(posedge clk) disable iff (!rst_n)
          pool_grant_valid[half] && pool_grant[half]);
      cover_pool_refusal :
      cover property (@(posedge clk) disable iff (!rst_n)
          pool_grant_valid[half] && !pool_grant[half]);
      // A code block joins while the other half's code block runs a later iteration
      cover_join_beside :
      cover property (@(posedge clk) disable iff (!rst_n)
          read_fire && read_pass_first && read_join[half] && read_en[1-half] && !read_join[1-half]);
      // A half waits with both slots full while the other half runs
      cover_slots_full_beside :
      cover property (@(posedge clk) disable iff (!rst_n)
          pending_load[half] && !hd_free[half] && !live[half] && live[1-half]);
    end
  endgenerate

  a_post_rd_halves :
  assert property (@(posedge clk) disable iff (!rst_n)
      post_rd_en[POST_COPIES] == post_rd_en[0] &&
      (!post_rd_en[0] || post_rd_col[POST_COPIES*7+:7] == post_rd_col[6:0]));

  // Keep a stream iteration inside a running stream
  a_pass_in_stream :
  assert property (@(posedge clk) disable iff (!rst_n) pass_active |-> stream_run);

  // Test plan cover points of the core
  cover_scoreboard_stall :
  cover property (@(posedge clk) disable iff (!rst_n) read_valid && read_stall);
  // One layer writes with one finalized state while the next finalized state waits and a third
  // layer reads
  cover_both_states_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n)
      write_active && (finals_waiting != 3'd0) && check_valid);
  cover_stream_change_draining :
  cover property (@(posedge clk) disable iff (!rst_n) pf_start && stream_run && !write_empty);
  cover_stream_stop :
  cover property (@(posedge clk) disable iff (!rst_n) pf_stop);
  cover_pass_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) pf_start && pass_active);
  cover_write_hold :
  cover property (@(posedge clk) disable iff (!rst_n) write_hold);
  cover_both_halves_running :
  cover property (@(posedge clk) disable iff (!rst_n) read_fire && read_en == 2'b11);
  cover_both_commit :
  cover property (@(posedge clk) disable iff (!rst_n) hd_commit_valid == 2'b11);
  cover_new_tag :
  cover property (@(posedge clk) disable iff (!rst_n) pf_start && !stream_run && stream_tag);
  // A load cut short by an abort finishes at once in its half
  cover_load_cut_short :
  cover property (@(posedge clk) disable iff (!rst_n) (block_start & start_abort) != 2'b00);

endmodule

bind nrv_dec_core nrv_dec_core_sva #(
    .POST_COPIES(POST_COPIES),
    .QBUF_COPIES(QBUF_COPIES),
    .MIN_COPIES (MIN_COPIES),
    .IB_COPIES  (IB_COPIES),
    .SIGN_COPIES(SIGN_COPIES)
) u_dec_core_sva (
    .clk(clk),
    .rst_n(rst_n),
    .s_load_valid(s_load_valid),
    .s_load_ready(s_load_ready),
    .s_load_half(s_load_half),
    .s_load_params(s_load_params),
    .s_load_last(s_load_last),
    .load_free(load_free),
    .m_hd_valid(m_hd_valid),
    .m_hd_ready(m_hd_ready),
    .m_hd_data(m_hd_data),
    .m_hd_last(m_hd_last),
    .m_hd_result(m_hd_result),
    .m_hd_half(m_hd_half),
    .pool_req_valid(pool_req_valid),
    .pool_req_ready(pool_req_ready),
    .pool_req_tag(pool_req_tag),
    .pool_grant_valid(pool_grant_valid),
    .pool_grant(pool_grant),
    .done_valid(done_valid),
    .hd_commit_valid(hd_commit_valid),
    .offset_adj_bg1(offset_adj_bg1),
    .offset_adj_bg2(offset_adj_bg2),
    .min1_corr_en(min1_corr_en),
    .post_rd_en(p_rd_en),
    .post_rd_col(p_rd_col),
    .post_wr_en(post_wr_en),
    .post_wr_col(post_wr_col),
    .qbuf_wr_en(qbuf_wr_en),
    .qbuf_wr_slot(qbuf_wr_slot),
    .qbuf_rd_en(qbuf_rd_en),
    .qbuf_rd_slot(qbuf_rd_slot),
    .min_en(min_en),
    .min_wr_en(min_wr_en),
    .min_addr(min_addr),
    .ib_rd_en(ib_rd_en),
    .ib_rd_col(ib_rd_col),
    .sign_rd_en(sign_rd_en),
    .sign_rd_edge(sign_rd_edge),
    .sign_wr_en(sign_wr_en),
    .sign_wr_edge(sign_wr_edge),
    .hd_wr_en(hd_wr_en),
    .wb_valid(u_sched.wb_valid),
    .wb_col(u_sched.wb_col),
    .wb_edge(u_sched.wb_edge),
    .wb_half_en(u_sched.wb_half_en),
    .check_write(r5_valid),
    .check_qslot(r5_qslot),
    .q_rd_en(q_rd_en),
    .q_rd_slot(q_rd_slot),
    .ib_valid(ib_valid),
    .ib_params(ib_params),
    .block_start(u_sched.block_start),
    .start_slot(u_sched.start_slot),
    .start_abort({
      u_sched.u_block.g_half[1].u_half.start_abort, u_sched.u_block.g_half[0].u_half.start_abort
    }),
    .offset_valid(u_sched.r4_valid),
    .offset_row(u_sched.u_issue.rrow_reg[4]),
    .read_bg2(u_sched.u_issue.r1_bg2_reg),
    .offset_en(u_sched.u_issue.ren_reg[4]),
    .offset_slot(u_sched.u_issue.rslot_reg[4]),
    .offset_seen(u_sched.r4_offset),
    .offset_up_seen(u_sched.r4_offset_up),
    .offset_down_seen(u_sched.r4_offset_down),
    .read_fire(u_sched.u_issue.fire),
    .read_pass_first(u_sched.u_issue.r0_iter_first),
    .read_en(u_sched.u_issue.en_now),
    .read_join(u_sched.u_issue.join_now),
    .qbuf_valid(u_sched.u_issue.qvalid_reg),
    .qbuf_alloc(u_sched.u_issue.alloc_reg),
    .qbuf_pending(u_sched.u_issue.pend_reg),
    .layer_count(u_sched.u_write.lf_count_reg),
    .layer_start(u_sched.u_write.ws_start),
    .layer_wen(u_sched.u_write.head_wen),
    .layer_slot(u_sched.u_write.lf_slot_reg[u_sched.u_write.lf_head_reg]),
    .slot_run(u_sched.slot_run),
    .hd_slot(u_sched.u_write.hdc_slot_reg),
    .hd_iter(u_sched.u_write.hdc_iter_reg),
    .decided(u_sched.slot_decided),
    .passes_open(u_sched.u_issue.passes_open_reg),
    .pf_start(u_sched.pf_start),
    .pf_stop(u_sched.pf_stop),
    .stream_run(u_sched.stream_run),
    .stream_tag(u_sched.stream_tag),
    .pass_active(u_sched.pass_active),
    .write_hold      (u_sched.u_write.hold && !u_sched.u_write.ws_active_reg &&
                      u_sched.u_write.lf_count_reg != 3'd0),
    .read_pos(u_sched.u_issue.r0_pos),
    .final_valid(u_sched.u_issue.rv_reg[5] && u_sched.u_issue.rlast_reg[5]),
    .fin_r4(u_sched.u_issue.rfin_reg[4]),
    .min_start(u_sched.u_write.min_start),
    .min_start_fin(u_sched.u_write.lf_fin_reg[u_sched.u_write.lf_head_reg]),
    .min_start_row(u_sched.u_write.lf_row_reg[u_sched.u_write.lf_head_reg]),
    .min_deferred(u_sched.u_write.min_wr_req_reg ||
                  (u_sched.u_write.min_wr_pend_reg && u_sched.u_write.min_rd_reg)),
    .min_deferred_fin(u_sched.u_write.min_wr_fin_reg),
    .min_deferred_row(u_sched.u_write.min_wr_row_reg),
    .min_written(u_sched.min_written),
    .min_written_row(u_sched.min_written_row),
    .write_stage(u_sched.u_write.w_valid_reg),
    .write_fin(g_half[0].u_half.u_datapath.g_group[0].w_fin_sel_reg),
    .read_valid(u_sched.u_issue.r0_valid_reg),
    .read_stall(u_sched.u_issue.sb_stall),
    .read_fwd_new(u_sched.r0_fwd_new),
    .read_fwd_old(u_sched.r0_fwd_old),
    .qbuf_bypass({
      g_half[1].u_half.u_datapath.qbuf_bypass_next, g_half[0].u_half.u_datapath.qbuf_bypass_next
    }),
    .check_valid(u_sched.r5_valid),
    .write_active(u_sched.u_write.ws_active_reg),
    .finals_waiting(u_sched.u_write.fin_ready_reg),
    .write_empty(u_sched.write_empty),
    .live({u_sched.u_block.g_half[1].u_half.live_reg, u_sched.u_block.g_half[0].u_half.live_reg}),
    .pending_load({
      u_sched.u_block.g_half[1].u_half.pending, u_sched.u_block.g_half[0].u_half.pending
    }),
    .hd_free(hd_free)
);

// Layer skipping checker. It sits in this file with the core checker, so the file name matches
// only the first module.

/* verilator lint_off DECLFILENAME */
module nrv_dec_skip_sva #(
    parameter [8:0] EDGES_BG1 = 9'd316,
    parameter [8:0] EDGES_BG2 = 9'd197,
    parameter POST_COPIES = 1,
    parameter SIGN_COPIES = 1
) (
    input logic                        clk,
    input logic                        rst_n,
    input logic                        cur_bg2,
    // Code blocks joining the halves
    input logic [                 1:0] block_start,
    input logic [                 1:0] start_slot,
    input logic [  2*`NRV_CBP_W-1:0]   ib_params,
    // Issue stage
    input logic                        read_valid,
    input logic                        read_fire,
    input logic                        stream_run,
    input logic [                 8:0] read_index,
    input logic                        read_layer_first,
    input logic                        read_layer_last,
    input logic                        read_pass_first,
    input logic [                 5:0] read_row,
    input logic [                 1:0] read_en,
    input logic [                 1:0] read_slot,
    input logic [ 2*`NRV_ITER_W-1:0]   read_iter,
    input logic [                 1:0] read_skip,
    input logic [                 1:0] read_from_ib,
    input logic [2*`NRV_SHIFT_W-1:0]   read_shift,
    input logic [  `NRV_SHIFT_W-1:0]   read_delta,
    input logic [                 1:0] frame_bypass,
    input logic                        skip_hold,
    input logic [                 1:0] hold_count_0   [46],
    input logic [                 1:0] hold_count_1   [46],
    // Prefetch
    input logic                        pf_reset,
    input logic                        leave_out,
    input logic [                 8:0] pf_index,
    input logic [                 5:0] ly_pos,
    input logic [                 8:0] ly_start,
    input logic [                 4:0] ly_degree,
    input logic [                 5:0] ly_row,
    input logic                        produce,
    // Datapath results of a layer's last edge
    input logic [                 1:0] r6_parity_any,
    input logic [                 1:0] r6_low_any,
    // Write side
    input logic                        ws_start,
    input logic                        ws_go,
    input logic [                 1:0] head_wen,
    input logic                        wstart_valid,
    input logic [                 5:0] wstart_row,
    input logic [                 1:0] wstart_wen,
    input logic                        w_valid,
    input logic [                 1:0] w_en,
    input logic                        min_written,
    input logic [                 1:0] min_written_en,
    input logic [                 1:0] min_written_slot,
    input logic [                 5:0] min_written_row,
    input logic [ 2*POST_COPIES-1:0]   post_wr_en,
    input logic [ 2*SIGN_COPIES-1:0]   sign_wr_en,
    input logic [                 1:0] hd_wr_en,
    // Events of the block control
    input logic                        left_out,
    input logic                        pass_fire,
    input logic [                 1:0] join_deferred,
    input logic [                 1:0] window_decision
);

  localparam ITER_W = `NRV_ITER_W;
  localparam SKIP_W = `NRV_SKIP_W;
  localparam SH_W = `NRV_SHIFT_W;
  localparam CBP_W = `NRV_CBP_W;
  localparam LAYERS = 46;
  localparam RECORDS = 8;
  // A minimum-memory write follows the start of its write phase within a few cycles
  localparam MIN_WRITE_BOUND = 8;

  wire [8:0] edges = cur_bg2 ? EDGES_BG2 : EDGES_BG1;

  // Threshold of every half and slot, taken from the input buffer as the code block joins
  logic [SKIP_W-1:0] thr[2][2];

  /* verilator lint_off UNUSEDSIGNAL */
  wire [CBP_W-1:0] params_a = ib_params[0+:CBP_W];
  wire [CBP_W-1:0] params_b = ib_params[CBP_W+:CBP_W];
  /* verilator lint_on UNUSEDSIGNAL */

  always_ff @(posedge clk) begin
    if (block_start[0]) thr[0][start_slot[0]] <= params_a[`NRV_CBP_SKIP_THR];
    if (block_start[1]) thr[1][start_slot[1]] <= params_b[`NRV_CBP_SKIP_THR];
  end

  // Settled history and hold marks of every half, slot and row
  logic [LAYERS-1:0] hist_new[2][2];
  logic [LAYERS-1:0] hist_old[2][2];
  logic [1:0] marks[2][2][LAYERS];

  function automatic logic decides(input logic h, input logic slot, input logic [ITER_W-1:0] iter);
    return (thr[h][slot] != '0) && !iter[0] && (iter >= ITER_W'(4));
  endfunction

  function automatic logic rule(input logic h, input logic slot, input logic [ITER_W-1:0] iter,
                                input logic [5:0] row);
    return decides(h, slot, iter) && hist_new[h][slot][row] && hist_old[h][slot][row];
  endfunction

  // Expected skip of the layer at the issue stage, decided at its first edge
  logic [1:0] expect_now;
  logic [1:0] expect_held;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      expect_now[h] = read_en[h] &&
          rule(1'(h), read_slot[h], read_iter[h*ITER_W+:ITER_W], read_row);
    end
  end

  wire [1:0] expect_skip = read_layer_first ? expect_now : expect_held;

  always_ff @(posedge clk) begin
    if (!rst_n) expect_held <= 2'b00;
    else if (read_fire && read_layer_first) expect_held <= expect_now;
  end

  // Layer records from the last read to the minimum-memory write
  logic [5:0] rec_row[RECORDS];
  logic [1:0] rec_slot[RECORDS];
  logic [1:0] rec_en[RECORDS];
  logic [1:0] rec_skip[RECORDS];
  logic [1:0] rec_settled[RECORDS];
  logic [1:0] rec_frame_bad[RECORDS];
  logic [RECORDS-1:0] rec_captured;
  logic [2:0] rec_tail;
  logic [2:0] rec_head;
  logic [2:0] min_queue[RECORDS];
  logic [2:0] min_head;
  logic [2:0] min_tail;
  logic [3:0] min_used;
  logic [3:0] min_age;

  wire layer_push = read_fire && read_layer_last;

  // Reads of a half whose code block has skip_thr 0 that the frame table rotates otherwise than
  // the fixed order, over the layer. A read of a stream iteration that the half does not write
  // may differ, because its result is dropped.
  logic [1:0] frame_bad_now;
  logic [1:0] frame_bad_layer;

  always_comb begin
    for (int h = 0; h < 2; h++) begin
      frame_bad_now[h] = read_en[h] && !read_from_ib[h] && (thr[h][read_slot[h]] == '0) &&
          (read_shift[h*SH_W+:SH_W] != read_delta);
    end
  end

  wire [1:0] frame_bad = (read_layer_first ? 2'b00 : frame_bad_layer) | frame_bad_now;

  always_ff @(posedge clk) begin
    if (read_fire) frame_bad_layer <= frame_bad;
  end
  wire [2:0] min_rec = min_queue[min_head];
  wire [1:0] head_read = rec_en[rec_head] & ~rec_skip[rec_head];

  // Own read pipeline to the datapath's layer result, which comes six cycles after the last edge
  logic [6:1] pipe_valid;
  logic [6:1] pipe_last;
  logic [2:0] pipe_rec[1:6];

  always_ff @(posedge clk) begin
    if (!rst_n) pipe_valid <= '0;
    else pipe_valid <= {pipe_valid[5:1], read_fire};
    pipe_last  <= {pipe_last[5:1], read_layer_last};
    pipe_rec[1] <= rec_tail;
    for (int stage = 2; stage <= 6; stage++) pipe_rec[stage] <= pipe_rec[stage-1];
  end

  wire capture = pipe_valid[6] && pipe_last[6];
  wire [2:0] capture_rec = pipe_rec[6];

  // History update one cycle after the minimum-memory write, as the hold marks clear
  logic upd_valid;
  logic [1:0] upd_en;
  logic [2:0] upd_rec;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rec_tail     <= '0;
      rec_head     <= '0;
      min_head     <= '0;
      min_tail     <= '0;
      min_used     <= '0;
      min_age      <= '0;
      rec_captured <= '0;
      upd_valid    <= 1'b0;
      for (int h = 0; h < 2; h++) begin
        for (int s = 0; s < 2; s++) begin
          hist_new[h][s] <= '0;
          hist_old[h][s] <= '0;
          for (int r = 0; r < LAYERS; r++) marks[h][s][r] <= 2'd0;
        end
      end
    end else begin
      upd_valid <= min_written && (min_used != 4'd0);
      upd_en    <= min_written_en;
      upd_rec   <= min_rec;

      if (layer_push) begin
        rec_row[rec_tail]      <= read_row;
        rec_slot[rec_tail]     <= read_slot;
        rec_en[rec_tail]       <= read_en;
        rec_skip[rec_tail]     <= expect_skip;
        rec_captured[rec_tail] <= 1'b0;
        rec_frame_bad[rec_tail] <= frame_bad;
        rec_tail               <= rec_tail + 3'd1;
      end
      if (capture) begin
        rec_captured[capture_rec] <= 1'b1;
        rec_settled[capture_rec]  <= ~r6_parity_any & ~r6_low_any;
      end

      // Write start, and the minimum-memory write it owes
      if (ws_start) begin
        rec_head <= rec_head + 3'd1;
        if (wstart_wen != 2'b00) begin
          min_queue[min_tail] <= rec_head;
          min_tail <= min_tail + 3'd1;
        end
      end
      if (min_written && (min_used != 4'd0)) min_head <= min_head + 3'd1;
      min_used <= min_used + 4'(ws_start && (wstart_wen != 2'b00)) -
          4'(min_written && (min_used != 4'd0));
      min_age <= (min_used != 4'd0) && !min_written ? min_age + 4'd1 : 4'd0;

      // Hold marks: set by a read without skipping at a layer's first edge, cleared at the write
      // start with the half's write enable off or at the history update
      for (int h = 0; h < 2; h++) begin
        for (int s = 0; s < 2; s++) begin
          for (int r = 0; r < LAYERS; r++) begin
            marks[h][s][r] <= marks[h][s][r] +
                2'(read_fire && read_layer_first && read_en[h] && !expect_now[h] &&
                   (read_slot[h] == 1'(s)) && (read_row == 6'(r))) -
                2'(ws_start && head_read[h] && !wstart_wen[h] &&
                   (rec_slot[rec_head][h] == 1'(s)) && (rec_row[rec_head] == 6'(r))) -
                2'(upd_valid && upd_en[h] && (rec_slot[upd_rec][h] == 1'(s)) &&
                   (rec_row[upd_rec] == 6'(r)));
          end
        end
      end

      // Shift the settled result of the written layer into the history
      if (upd_valid) begin
        for (int h = 0; h < 2; h++) begin
          if (upd_en[h]) begin
            hist_old[h][rec_slot[upd_rec][h]][rec_row[upd_rec]] <=
                hist_new[h][rec_slot[upd_rec][h]][rec_row[upd_rec]];
            hist_new[h][rec_slot[upd_rec][h]][rec_row[upd_rec]] <= rec_settled[upd_rec][h];
          end
        end
      end

      // A joining code block starts with an empty history
      for (int h = 0; h < 2; h++) begin
        if (block_start[h]) begin
          hist_new[h][start_slot[h]] <= '0;
          hist_old[h][start_slot[h]] <= '0;
        end
      end
    end
  end

  // Skip decision at the issue stage by the rule, and never before iteration 4, in an odd
  // iteration or with skip_thr 0
  a_skip_by_rule :
  assert property (@(posedge clk) disable iff (!rst_n) read_fire |-> read_skip == expect_skip);

  genvar half;
  generate
    for (half = 0; half < 2; half++) begin : g_half
      wire [ITER_W-1:0] iter = read_iter[half*ITER_W+:ITER_W];
      wire [1:0] marked = marks[half][read_slot[half]][read_row];
      logic join_marked;

      always_comb begin
        join_marked = 1'b0;
        for (int r = 0; r < LAYERS; r++) begin
          if (marks[half][start_slot[half]][r] != 2'd0) join_marked = 1'b1;
        end
      end

      a_skip_even_late :
      assert property (@(posedge clk) disable iff (!rst_n)
          read_fire && read_skip[half] |->
          read_en[half] && !iter[0] && (iter >= ITER_W'(4)) && (thr[half][read_slot[half]] != '0));

      // The decision never reads a history that a processing of the row still owes
      a_decision_settled :
      assert property (@(posedge clk) disable iff (!rst_n)
          read_fire && read_layer_first && read_en[half] &&
          decides(1'(half), read_slot[half], iter) |-> marked == 2'd0);

      // The hold counts equal the marks of both slots, and the first edge waits while a mark of
      // a half that decides is set
      for (genvar row = 0; row < LAYERS; row++) begin : g_row
        a_hold_marks :
        assert property (@(posedge clk) disable iff (!rst_n)
            (half ? hold_count_1[row] : hold_count_0[row]) ==
            marks[half][0][row] + marks[half][1][row]);
      end
      a_hold_marked :
      assert property (@(posedge clk) disable iff (!rst_n)
          read_valid && read_layer_first && read_en[half] &&
          decides(1'(half), read_slot[half], iter) && (marked != 2'd0) |-> !read_fire);

      // No mark of a slot is left when a code block joins it
      a_marks_clear_at_join :
      assert property (@(posedge clk) disable iff (!rst_n)
          block_start[half] |-> !join_marked);

      // With skip_thr 0 the frame table rotates every read of a written layer that is not from
      // the input buffer by the difference of the fixed order
      a_frame_fixed_order :
      assert property (@(posedge clk) disable iff (!rst_n)
          ws_start && wstart_wen[half] |-> !rec_frame_bad[rec_head][half]);

      // A half writes a layer only when it read it in the stream iteration's pass and did not
      // skip it
      a_wen_in_pass :
      assert property (@(posedge clk) disable iff (!rst_n)
          ws_start |-> (!head_wen[half] || rec_en[rec_head][half]) &&
          (!wstart_wen[half] || (rec_en[rec_head][half] && !rec_skip[rec_head][half])));
      a_min_write_not_skipped :
      assert property (@(posedge clk) disable iff (!rst_n)
          min_written && min_written_en[half] |->
          rec_en[min_rec][half] && !rec_skip[min_rec][half]);
    end
  endgenerate

  // Write starts and minimum-memory writes follow the layer records, and the settled result of a
  // layer is in place before its history update
  a_wstart_row :
  assert property (@(posedge clk) disable iff (!rst_n)
      wstart_valid |-> ws_start && (wstart_row == rec_row[rec_head]));
  a_min_write_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      min_written |-> (min_used != 4'd0) && (min_written_row == rec_row[min_rec]) &&
      ((min_written_slot & min_written_en) == (rec_slot[min_rec] & min_written_en)));
  a_settled_before_update :
  assert property (@(posedge clk) disable iff (!rst_n) upd_valid |-> rec_captured[upd_rec]);
  // No hold mark outlives its write start by more than the minimum-memory write
  a_marks_after_wstart :
  assert property (@(posedge clk) disable iff (!rst_n) min_age < MIN_WRITE_BOUND);

  // Skip mask of the layer being written and of every write down the pipeline
  logic [1:0] layer_skip_mask;
  logic [1:0] layer_en_mask;
  logic [5:1] wpipe_valid;
  logic [1:0] wpipe_skip[1:5];
  logic [1:0] wpipe_en[1:5];

  always_ff @(posedge clk) begin
    if (!rst_n) wpipe_valid <= '0;
    else wpipe_valid <= {wpipe_valid[4:1], ws_go};
    if (ws_start) begin
      layer_skip_mask <= rec_skip[rec_head];
      layer_en_mask   <= rec_en[rec_head];
    end
    wpipe_skip[1] <= ws_start ? rec_skip[rec_head] : layer_skip_mask;
    wpipe_en[1]   <= ws_start ? rec_en[rec_head] : layer_en_mask;
    for (int stage = 2; stage <= 5; stage++) begin
      wpipe_skip[stage] <= wpipe_skip[stage-1];
      wpipe_en[stage]   <= wpipe_en[stage-1];
    end
  end

  // No forwarding, frame, posterior, sign or hard-decision write of a half that skips the layer
  // or was not in its stream iteration
  generate
    for (half = 0; half < 2; half++) begin : g_write
      a_forward_not_skipped :
      assert property (@(posedge clk) disable iff (!rst_n)
          w_valid && w_en[half] |-> wpipe_valid[2] && wpipe_en[2][half] && !wpipe_skip[2][half]);
      a_post_not_skipped :
      assert property (@(posedge clk) disable iff (!rst_n)
          post_wr_en[half*POST_COPIES] |->
          wpipe_valid[3] && wpipe_en[3][half] && !wpipe_skip[3][half]);
      a_sign_not_skipped :
      assert property (@(posedge clk) disable iff (!rst_n)
          sign_wr_en[half*SIGN_COPIES] |->
          wpipe_valid[3] && wpipe_en[3][half] && !wpipe_skip[3][half]);
      a_hd_not_skipped :
      assert property (@(posedge clk) disable iff (!rst_n)
          hd_wr_en[half] |-> wpipe_valid[5] && wpipe_en[5][half] && !wpipe_skip[5][half]);
    end
  endgenerate

  // Stream iteration latched at its first read
  logic [1:0] pass_en;
  logic [1:0] pass_slot;
  logic [2*ITER_W-1:0] pass_iter;

  always_ff @(posedge clk) begin
    if (read_fire && read_pass_first) begin
      pass_en   <= read_en;
      pass_slot <= read_slot;
      pass_iter <= read_iter;
    end
  end

  // Layers left out by the prefetch, by start index, with the rule as it held for the stream
  // iteration then latched
  logic [4:0] left_degree[512];
  logic [511:0] left_ok;
  logic [1:0] left_en[512];
  logic [1:0] left_slot[512];
  logic [2*ITER_W-1:0] left_iter[512];
  logic [511:0] left_set;
  logic left_last;
  logic [8:0] last_index;
  logic read_seen;

  logic left_rule;
  always_comb begin
    left_rule = 1'b1;
    for (int h = 0; h < 2; h++) begin
      if (pass_en[h] && !(rule(1'(h), pass_slot[h], pass_iter[h*ITER_W+:ITER_W], ly_row) &&
                          (marks[h][pass_slot[h]][ly_row] == 2'd0))) begin
        left_rule = 1'b0;
      end
    end
  end

  // Walk the left-out layers between the previous read and this one
  logic gap_ok;
  logic [8:0] gap_layers;
  always_comb begin
    logic [9:0] index;
    gap_ok = 1'b1;
    gap_layers = '0;
    index = {1'b0, last_index} + 10'd1;
    for (int step = 0; step < LAYERS; step++) begin
      if (index < {1'b0, read_index}) begin
        if (!left_set[index[8:0]] || !left_ok[index[8:0]] ||
            (left_en[index[8:0]] != read_en) || (left_slot[index[8:0]] != read_slot) ||
            (left_iter[index[8:0]] != read_iter)) begin
          gap_ok = 1'b0;
          index = {1'b0, read_index};
        end else begin
          gap_layers = gap_layers + 9'd1;
          index = index + 10'(left_degree[index[8:0]]);
        end
      end
    end
    if (index != {1'b0, read_index}) gap_ok = 1'b0;
  end

  wire read_jump = read_fire && !read_pass_first && read_seen && (read_index != last_index + 9'd1);

  always_ff @(posedge clk) begin
    if (!rst_n || pf_reset) begin
      left_set  <= '0;
      left_last <= 1'b0;
    end else begin
      if (leave_out) begin
        left_set[ly_start]    <= 1'b1;
        left_degree[ly_start] <= ly_degree;
        left_ok[ly_start]     <= left_rule;
        left_en[ly_start]     <= pass_en;
        left_slot[ly_start]   <= pass_slot;
        left_iter[ly_start]   <= pass_iter;
      end
      if (leave_out) left_last <= 1'b1;
      else if (produce) left_last <= 1'b0;
      if (read_jump) begin
        for (int index = 0; index < 512; index++) begin
          if ((index > int'(last_index)) && (index < int'(read_index))) left_set[index] <= 1'b0;
        end
      end
    end
    if (read_fire) last_index <= read_index;

    // Clear the seen flag even when a read fires at the reset edge
    if (!rst_n) read_seen <= 1'b0;
    else if (read_fire) read_seen <= 1'b1;
  end

  // Look back only from an edge whose previous sample came after reset. After a reset of one edge
  // that sample still holds the state from before reset.
  logic [1:0] rst_n_seen;

  always_ff @(posedge clk) rst_n_seen <= {rst_n_seen[0], rst_n};

  wire past_valid = rst_n_seen != 2'b10;

  // The first and the last layer of the order are never left out, and a layer is left out at
  // its start
  a_left_out_middle :
  assert property (@(posedge clk) disable iff (!rst_n)
      leave_out |-> (ly_pos != 6'd0) && (ly_start == pf_index) &&
      ({1'b0, ly_start} + 10'(ly_degree) < {1'b0, edges}));

  // Every jump of the read order passes exactly layers that were left out, each by the rule for
  // the halves, slots and iterations of the stream iteration that reads on after it
  a_left_out_gap :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_jump |-> read_layer_first && gap_ok);
  a_left_out_not_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_fire |-> !left_set[read_index]);
  a_left_out_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid |-> left_out == $past(leave_out));

  // With the present layer orders a row's settled history is updated before the row's next
  // first edge reaches the issue stage, so the hold never acts. An order or write order that
  // lets it act stops here, because the hold case then needs tests of its own.
  a_skip_hold_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !(read_valid && stream_run && skip_hold));

  // Cover points of layer skipping
  generate
    for (half = 0; half < 2; half++) begin : g_cover
      cover_skip_beside_partner :
      cover property (@(posedge clk) disable iff (!rst_n)
          read_fire && read_layer_first && read_skip[half] && read_en[1-half] &&
          !read_skip[1-half]);
      cover_frame_bypass :
      cover property (@(posedge clk) disable iff (!rst_n)
          read_fire && read_en[half] && !read_from_ib[half] && frame_bypass[half]);
    end
  endgenerate

  cover_layer_left_out :
  cover property (@(posedge clk) disable iff (!rst_n) leave_out);
  cover_left_out_in_row :
  cover property (@(posedge clk) disable iff (!rst_n) leave_out && left_last);
  cover_join_deferred :
  cover property (@(posedge clk) disable iff (!rst_n) pass_fire && (join_deferred != 2'b00));
  cover_converged_window :
  cover property (@(posedge clk) disable iff (!rst_n) window_decision != 2'b00);

endmodule

bind nrv_layer_sched nrv_dec_skip_sva #(
    .EDGES_BG1  (EDGES_BG1),
    .EDGES_BG2  (EDGES_BG2),
    .POST_COPIES(POST_COPIES),
    .SIGN_COPIES(SIGN_COPIES)
) u_dec_skip_sva (
    .clk(clk),
    .rst_n(rst_n),
    .cur_bg2(cur_bg2),
    .block_start(block_start),
    .start_slot(start_slot),
    .ib_params(ib_params),
    .read_valid(u_issue.r0_valid_reg),
    .read_fire(u_issue.fire),
    .stream_run(u_issue.stream_run),
    .read_index(u_issue.r0_index),
    .read_layer_first(u_issue.r0_first),
    .read_layer_last(u_issue.r0_last),
    .read_pass_first(u_issue.r0_iter_first),
    .read_row(u_issue.r0_row),
    .read_en(u_issue.en_now),
    .read_slot(u_issue.slot_now),
    .read_iter(u_issue.iter_now),
    .read_skip(u_issue.r0_skip),
    .read_from_ib(u_issue.r0_from_ib),
    .read_shift(u_issue.r0_shift),
    .read_delta(u_issue.r0_delta),
    .frame_bypass({u_issue.g_skip[1].frame_bypass, u_issue.g_skip[0].frame_bypass}),
    .skip_hold(u_issue.skip_hold),
    .hold_count_0(u_issue.g_skip[0].pending_count_reg),
    .hold_count_1(u_issue.g_skip[1].pending_count_reg),
    .pf_reset(u_issue.pf_reset),
    .leave_out(u_issue.leave_out),
    .pf_index(u_issue.pf_index_reg),
    .ly_pos(ly_pos),
    .ly_start(ly_start),
    .ly_degree(ly_degree),
    .ly_row(ly_row),
    .produce(u_issue.produce),
    .r6_parity_any(r6_parity_any),
    .r6_low_any(r6_low_any),
    .ws_start(u_write.ws_start),
    .ws_go(u_write.ws_go),
    .head_wen(u_write.head_wen),
    .wstart_valid(wstart_valid),
    .wstart_row(wstart_row),
    .wstart_wen(wstart_wen),
    .w_valid(w_valid),
    .w_en(w_en),
    .min_written(min_written),
    .min_written_en(min_written_en),
    .min_written_slot(min_written_slot),
    .min_written_row(min_written_row),
    .post_wr_en(post_wr_en),
    .sign_wr_en(sign_wr_en),
    .hd_wr_en(hd_wr_en),
    .left_out(left_out),
    .pass_fire(u_issue.pass_fire),
    .join_deferred(u_block.prop_defer_reg),
    .window_decision({
      u_block.g_half[1].u_half.dec_open && u_block.g_half[1].u_half.dec_clean &&
          (u_block.g_half[1].u_half.dec_skipped != 6'd0),
      u_block.g_half[0].u_half.dec_open && u_block.g_half[0].u_half.dec_clean &&
          (u_block.g_half[0].u_half.dec_skipped != 6'd0)
    })
);
/* verilator lint_on DECLFILENAME */
