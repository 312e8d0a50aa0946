// Rate matcher checker

module nrv_rate_match_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         s_cmd_valid,
    input logic         s_cmd_ready,
    input logic [ 19:0] s_cmd_e,
    input logic         s_cmd_flush,
    input logic         s_cw_valid,
    input logic         s_cw_ready,
    input logic         s_cw_half,
    input logic         m_out_valid,
    input logic         m_out_ready,
    input logic [511:0] m_out_data,
    input logic         issue,
    input logic [  1:0] gather_sel_reg,
    input logic         group_started_reg,
    input logic [  2:0] gather_busy_reg,
    input logic [  2:0] gather_full_reg,
    input logic [  7:0] pack_count_reg,
    input logic [  3:0] beat_words_reg,
    input logic [  6:0] need_reg,
    input logic [  6:0] seg_len,
    input logic [ 14:0] cur_dist
);

  // Handshakes
  nrv_hs_checker #(
      .WIDTH(21)
  ) u_cmd_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_cmd_valid),
      .ready(s_cmd_ready),
      .data ({s_cmd_flush, s_cmd_e})
  );

  nrv_hs_checker #(
      .WIDTH(1)
  ) u_cw_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_cw_valid),
      .ready(s_cw_ready),
      .data (s_cw_half)
  );

  nrv_hs_checker #(
      .WIDTH(512)
  ) u_out_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_out_valid),
      .ready(m_out_ready),
      .data (m_out_data)
  );

  // Gather buffers are written only while owned by the walk
  a_issue_owned :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue && !group_started_reg |-> !gather_busy_reg[gather_sel_reg]);
  a_full_busy :
  assert property (@(posedge clk) disable iff (!rst_n)
      (gather_full_reg & ~gather_busy_reg) == 3'b000);

  // Segments are never empty and stay inside their region
  a_segment_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      issue |-> (seg_len != 7'd0) && (seg_len <= need_reg));
  a_segment_region :
  assert property (@(posedge clk) disable iff (!rst_n) issue |-> ({8'd0, seg_len} <= cur_dist));

  // Packer bounds
  a_pack_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pack_count_reg < 8'd128);
  a_beat_bound :
  assert property (@(posedge clk) disable iff (!rst_n) beat_words_reg <= 4'd8);

endmodule

bind nrv_rate_match nrv_rate_match_sva u_rate_match_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_cmd_valid      (s_cmd_valid),
    .s_cmd_ready      (s_cmd_ready),
    .s_cmd_e          (s_cmd_e),
    .s_cmd_flush      (s_cmd_flush),
    .s_cw_valid       (s_cw_valid),
    .s_cw_ready       (s_cw_ready),
    .s_cw_half        (s_cw_half),
    .m_out_valid      (m_out_valid),
    .m_out_ready      (m_out_ready),
    .m_out_data       (m_out_data),
    .issue            (issue),
    .gather_sel_reg   (gather_sel_reg),
    .group_started_reg(group_started_reg),
    .gather_busy_reg  (gather_busy_reg),
    .gather_full_reg  (gather_full_reg),
    .pack_count_reg   (pack_count_reg),
    .beat_words_reg   (beat_words_reg),
    .need_reg         (need_reg),
    .seg_len          (seg_len),
    .cur_dist         (cur_dist)
);
