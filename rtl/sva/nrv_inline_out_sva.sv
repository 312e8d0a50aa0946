// Inline output stream checker

module nrv_inline_out_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         m_axis_tvalid,
    input logic         m_axis_tready,
    input logic [255:0] m_axis_tdata,
    input logic [ 31:0] m_axis_tkeep,
    input logic         m_axis_tlast,
    input logic [ 63:0] m_axis_tuser,
    input logic         s_cpl_valid,
    input logic         s_cpl_ready,
    input logic         job_done_valid
);

  // Output stream handshake
  nrv_hs_checker #(
      .WIDTH(256 + 32 + 1 + 64)
  ) u_axis_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axis_tvalid),
      .ready(m_axis_tready),
      .data ({m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tuser})
  );

  a_valid_in_reset :
  assert property (@(posedge clk) !rst_n |=> !m_axis_tvalid);

  // One job end for every TLAST beat
  a_done_on_tlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_done_valid |-> m_axis_tvalid && m_axis_tready && m_axis_tlast);
  a_tlast_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tready && m_axis_tlast |-> job_done_valid);

  // A record is taken only with its TLAST beat
  a_record_on_tlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_cpl_valid && s_cpl_ready |-> m_axis_tvalid && m_axis_tready && m_axis_tlast);

endmodule

bind nrv_inline_out nrv_inline_out_sva u_inline_out_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .m_axis_tvalid (m_axis_tvalid),
    .m_axis_tready (m_axis_tready),
    .m_axis_tdata  (m_axis_tdata),
    .m_axis_tkeep  (m_axis_tkeep),
    .m_axis_tlast  (m_axis_tlast),
    .m_axis_tuser  (m_axis_tuser),
    .s_cpl_valid   (s_cpl_valid),
    .s_cpl_ready   (s_cpl_ready),
    .job_done_valid(job_done_valid)
);
