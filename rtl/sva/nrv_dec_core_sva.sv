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

  a_controls_held :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      offset_adj_bg1
  ) || !$stable(
      offset_adj_bg2
  ) || !$stable(
      min1_corr_en
  ) |-> blocks_held == 4'd0);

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
