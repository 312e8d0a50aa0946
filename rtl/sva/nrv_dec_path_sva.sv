// Decode path occupancy checker

`include "nrv_defs.vh"

module nrv_dec_path_sva #(
    parameter OPEN_W = 5
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      s_job_valid,
    input logic                      s_job_ready,
    input logic                      m_cpl_valid,
    input logic                      m_cpl_ready,
    input logic                      cmd_valid,
    input logic                      load_valid,
    input logic                      status_valid,
    input logic                      order_valid,
    input logic                      info_valid,
    input logic [               1:0] core_load_valid,
    input logic [               1:0] core_load_ready,
    input logic [               1:0] core_load_last,
    input logic [               1:0] hd_valid,
    input logic [               1:0] hd_ready,
    input logic [               1:0] hd_last,
    input logic [`NRV_ADJ_BG1_W-1:0] offset_adj_bg1,
    input logic [`NRV_ADJ_BG2_W-1:0] offset_adj_bg2,
    input logic [               1:0] min1_corr_en,
    input logic                      idle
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

  // The tables and the min1 correction change only while the path is idle and stays so
  a_tables_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !$stable(
      offset_adj_bg1
  ) || !$stable(
      offset_adj_bg2
  ) || !$stable(
      min1_corr_en
  ) |-> idle && $past(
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
    .hd_valid       (hd_valid),
    .hd_ready       (hd_ready),
    .hd_last        (hd_last),
    .offset_adj_bg1 (offset_adj_bg1),
    .offset_adj_bg2 (offset_adj_bg2),
    .min1_corr_en   (min1_corr_en),
    .idle           (idle)
);
