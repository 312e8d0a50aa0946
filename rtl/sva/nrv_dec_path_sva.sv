// Decode path occupancy checker

`include "nrv_defs.vh"

module nrv_dec_path_sva #(
    parameter OPEN_W = 5
) (
    input logic                         clk,
    input logic                         rst_n,
    input logic                         s_job_valid,
    input logic                         s_job_ready,
    input logic                         m_cpl_valid,
    input logic                         m_cpl_ready,
    input logic                         cmd_valid,
    input logic                         load_valid,
    input logic                         status_valid,
    input logic                         order_valid,
    input logic                         info_valid,
    input logic [                  1:0] core_load_valid,
    input logic [                  1:0] core_load_ready,
    input logic [                  1:0] core_load_last,
    input logic [                  1:0] core_load_half,
    input logic [                  1:0] hd_valid,
    input logic [                  1:0] hd_ready,
    input logic [                  1:0] hd_last,
    input logic [                  1:0] hd_half,
    input logic [                  3:0] done_valid,
    input logic [     4*`NRV_TAG_W-1:0] done_tag,
    input logic [     2*`NRV_CBR_W-1:0] hd_result,
    input logic [4*`NRV_SKIP_CNT_W-1:0] done_skipped,
    input logic                         stat_cb_valid,
    input logic [  `NRV_SKIP_CNT_W-1:0] stat_cb_skipped,
    input logic [   `NRV_ADJ_BG1_W-1:0] offset_adj_bg1,
    input logic [   `NRV_ADJ_BG2_W-1:0] offset_adj_bg2,
    input logic [                  1:0] min1_corr_en,
    input logic                         idle
);

  // Jobs between the job port and their completion
  logic [7:0] jobs;

  always_ff @(posedge clk) begin
    if (!rst_n) jobs <= '0;
    else jobs <= jobs + 8'(s_job_valid && s_job_ready) - 8'(m_cpl_valid && m_cpl_ready);
  end

  // Code blocks in each core, from the first load beat to the last hard-decision beat
  logic [1:0] loading;
  logic [3:0] blocks  [2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      loading <= '0;
      blocks  <= '{default: '0};
    end else begin
      for (int c = 0; c < 2; c++) begin
        logic beat;
        beat = core_load_valid[c] && core_load_ready[c];
        if (beat) loading[c] <= !core_load_last[c];
        blocks[c] <= blocks[c] + 4'(beat && !loading[c]) - 4'(hd_valid[c] && hd_ready[c] && hd_last[c]);
      end
    end
  end

  // Halves of the code blocks loaded into each core, in load order, and code blocks per half not yet finished
  logic [7:0] load_half_fifo[2];
  logic [2:0] load_head[2];
  logic [2:0] load_tail[2];
  logic [2:0] unfinished[4];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      load_head  <= '{default: '0};
      load_tail  <= '{default: '0};
      unfinished <= '{default: '0};
    end else begin
      for (int c = 0; c < 2; c++) begin
        logic first_beat;
        first_beat = core_load_valid[c] && core_load_ready[c] && !loading[c];
        if (first_beat) begin
          load_half_fifo[c][load_tail[c]] <= core_load_half[c];
          load_tail[c] <= load_tail[c] + 3'd1;
        end
        if (hd_valid[c] && hd_ready[c] && hd_last[c]) load_head[c] <= load_head[c] + 3'd1;
        for (int h = 0; h < 2; h++) begin
          unfinished[2*c+h] <= unfinished[2*c+h] + 3'(first_beat && (core_load_half[c] == 1'(h))) -
                               3'(done_valid[2*c+h]);
        end
      end
    end
  end

  // Every code block leaves its core once, from the half it was loaded into, and finishes once
  for (genvar c = 0; c < 2; c++) begin : g_core
    a_block_held :
    assert property (@(posedge clk) disable iff (!rst_n) hd_valid[c] |-> blocks[c] != '0);
    a_block_half :
    assert property (@(posedge clk) disable iff (!rst_n)
        hd_valid[c] |-> load_head[c] != load_tail[c] && hd_half[c] == load_half_fifo[c][load_head[c]]);
    a_done_loaded_a :
    assert property (@(posedge clk) disable iff (!rst_n) done_valid[2*c] |-> unfinished[2*c] != '0);
    a_done_loaded_b :
    assert property (@(posedge clk) disable iff (!rst_n) done_valid[2*c+1] |-> unfinished[2*c+1] != '0);
  end

  // Every skip count leaves with its own code block. The tags and skip counts of the code blocks that
  // each half finished are kept in the same order, and the head must name the code block that leaves.
  localparam CNT_W = `NRV_SKIP_CNT_W;
  localparam ENTRY_W = `NRV_TAG_W + CNT_W;

  logic [ENTRY_W-1:0] finished      [4] [2];
  logic [        1:0] finished_count[4];
  logic [        3:0] leave;

  always_comb begin
    for (int q = 0; q < 4; q++) begin
      leave[q] = hd_valid[q/2] && hd_ready[q/2] && hd_last[q/2] && (hd_half[q/2] == 1'(q % 2));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      finished_count <= '{default: '0};
    end else begin
      for (int q = 0; q < 4; q++) begin
        logic [ENTRY_W-1:0] entry;
        logic [1:0] kept;
        entry = {done_tag[q*`NRV_TAG_W+:`NRV_TAG_W], done_skipped[q*CNT_W+:CNT_W]};
        kept  = finished_count[q] - 2'(leave[q]);
        finished_count[q] <= kept + 2'(done_valid[q]);
        if (leave[q]) finished[q][0] <= finished[q][1];
        if (done_valid[q] && kept == 2'd0) finished[q][0] <= entry;
        if (done_valid[q] && kept == 2'd1) finished[q][1] <= entry;
      end
    end
  end

  for (genvar q = 0; q < 4; q++) begin : g_finished
    // Only the tag of the result is compared here
    /* verilator lint_off UNUSEDSIGNAL */
    wire [`NRV_CBR_W-1:0] result = hd_result[(q/2)*`NRV_CBR_W+:`NRV_CBR_W];
    /* verilator lint_on UNUSEDSIGNAL */
    wire [`NRV_TAG_W-1:0] head_tag = finished[q][0][CNT_W+:`NRV_TAG_W];
    wire [CNT_W-1:0] head_skipped = finished[q][0][0+:CNT_W];

    a_finished_room :
    assert property (@(posedge clk) disable iff (!rst_n)
        done_valid[q] && !leave[q] |-> finished_count[q] < 2'd2);
    a_finished_held :
    assert property (@(posedge clk) disable iff (!rst_n) leave[q] |-> finished_count[q] != 2'd0);
    a_finished_owner :
    assert property (@(posedge clk) disable iff (!rst_n) leave[q] |-> head_tag == result[`NRV_CBR_TAG]);
    a_stat_skipped :
    assert property (@(posedge clk) disable iff (!rst_n)
        leave[q] && stat_cb_valid |-> stat_cb_skipped == head_skipped);
  end

  // Idle is exactly no job open, and the count never wraps
  a_idle_exact :
  assert property (@(posedge clk) disable iff (!rst_n) idle == (jobs == '0));
  a_jobs_bound :
  assert property (@(posedge clk) disable iff (!rst_n) jobs < 8'((1 << OPEN_W) - 1));

  // An idle path holds no code block in any unit
  a_idle_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      idle |-> !cmd_valid && !load_valid && !status_valid && !order_valid && !info_valid &&
               core_load_valid == '0 && hd_valid == '0 && blocks[0] == '0 && blocks[1] == '0);

  // Look back only from an edge whose previous sample came after reset. After a reset of one edge
  // that sample still holds the state from before reset.
  logic [1:0] rst_n_seen;

  always_ff @(posedge clk) rst_n_seen <= {rst_n_seen[0], rst_n};

  wire past_valid = rst_n_seen != 2'b10;

  // The tables and the min1 correction change only while the path is idle and stays so
  a_tables_idle :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && (!$stable(
      offset_adj_bg1
  ) || !$stable(
      offset_adj_bg2
  ) || !$stable(
      min1_corr_en
  )) |-> idle && $past(
      idle
  ));

endmodule

bind nrv_dec_path nrv_dec_path_sva #(
    .OPEN_W(OPEN_W)
) u_dec_path_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .s_job_valid    (s_job_valid),
    .s_job_ready    (s_job_ready),
    .m_cpl_valid    (m_cpl_valid),
    .m_cpl_ready    (m_cpl_ready),
    .cmd_valid      (cmd_valid),
    .load_valid     (load_valid),
    .status_valid   (status_valid),
    .order_valid    (order_valid),
    .info_valid     (info_valid),
    .core_load_valid(core_load_valid),
    .core_load_ready(core_load_ready),
    .core_load_last (core_load_last),
    .core_load_half (core_load_half),
    .hd_valid       (hd_valid),
    .hd_ready       (hd_ready),
    .hd_last        (hd_last),
    .hd_half        (hd_half),
    .done_valid     (done_valid),
    .done_tag       (done_tag),
    .hd_result      (hd_result),
    .done_skipped   (done_skipped),
    .stat_cb_valid  (stat_cb_valid),
    .stat_cb_skipped(stat_cb_skipped),
    .offset_adj_bg1 (offset_adj_bg1),
    .offset_adj_bg2 (offset_adj_bg2),
    .min1_corr_en   (min1_corr_en),
    .idle           (idle)
);
