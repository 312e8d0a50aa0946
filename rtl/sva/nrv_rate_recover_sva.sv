// Rate recovery checker

`include "nrv_defs.vh"

module nrv_rate_recover_sva (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       s_cmd_valid,
    input logic                       s_cmd_ready,
    input logic [     `NRV_TBP_W-1:0] s_cmd_tbp,
    input logic [     `NRV_CBP_W-1:0] s_cmd_cbp,
    input logic [       `NRV_E_W-1:0] s_cmd_e,
    input logic                       s_cmd_drop,
    input logic                       s_cmd_aborted,
    input logic                       abort_valid,
    input logic [    `NRV_RING_W-1:0] abort_ring,
    input logic                       setup_drop,
    input logic                       s_soft_valid,
    input logic                       s_soft_ready,
    input logic [`NRV_AXI_DATA_W-1:0] s_soft_data,
    input logic                       m_sbuf_valid,
    input logic                       m_sbuf_ready,
    input logic                       m_sbuf_header,
    input logic [  64*`NRV_SUM_W-1:0] m_sbuf_data,
    input logic                       m_sbuf_last
);

  // Port handshakes
  nrv_hs_checker #(
      .WIDTH(`NRV_TBP_W + `NRV_CBP_W + `NRV_E_W + 1)
  ) u_cmd_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_cmd_valid),
      .ready(s_cmd_ready),
      .data ({s_cmd_tbp, s_cmd_cbp, s_cmd_e, s_cmd_drop})
  );

  nrv_hs_checker #(
      .WIDTH(`NRV_AXI_DATA_W)
  ) u_soft_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_soft_valid),
      .ready(s_soft_ready),
      .data (s_soft_data)
  );

  // The drop flag of a waiting header may still rise on an abort, so it is left out
  nrv_hs_checker #(
      .WIDTH(64 * `NRV_SUM_W + 2)
  ) u_sbuf_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_sbuf_valid),
      .ready(m_sbuf_ready),
      .data ({m_sbuf_header, m_sbuf_last, m_sbuf_data})
  );

  // Drop a command taken aborted, or in the cycle of an abort of its ring
  wire cmd_ring_hit = (s_cmd_cbp[`NRV_CBP_TAG] >> (`NRV_TAG_W - `NRV_RING_W)) == `NRV_TAG_W'(abort_ring);

  a_cmd_aborted_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_cmd_valid && !s_cmd_ready && s_cmd_aborted |=> s_cmd_aborted);
  a_cmd_drop_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_cmd_valid && s_cmd_ready && (s_cmd_drop || s_cmd_aborted || (abort_valid && cmd_ring_hit)) |=> setup_drop);

  // No transfer while in reset or in the cycle it ends
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !s_cmd_ready && !s_soft_ready && !m_sbuf_valid);

endmodule

bind nrv_rate_recover nrv_rate_recover_sva u_rate_recover_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_cmd_valid  (s_cmd_valid),
    .s_cmd_ready  (s_cmd_ready),
    .s_cmd_tbp    (s_cmd_tbp),
    .s_cmd_cbp    (s_cmd_cbp),
    .s_cmd_e      (s_cmd_e),
    .s_cmd_drop   (s_cmd_drop),
    .s_cmd_aborted(s_cmd_aborted),
    .abort_valid  (abort_valid),
    .abort_ring   (abort_ring),
    .setup_drop   (setup_drop),
    .s_soft_valid (s_soft_valid),
    .s_soft_ready (s_soft_ready),
    .s_soft_data  (s_soft_data),
    .m_sbuf_valid (m_sbuf_valid),
    .m_sbuf_ready (m_sbuf_ready),
    .m_sbuf_header(m_sbuf_header),
    .m_sbuf_data  (m_sbuf_data),
    .m_sbuf_last  (m_sbuf_last)
);
