// Parameter derivation checker

`include "nrv_defs.vh"

module nrv_tb_params_sva #(
    parameter LANES = `NRV_LANES
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   s_valid,
    input logic                   s_ready,
    input logic [`NRV_DESC_W-1:0] s_desc,
    input logic                   m_valid,
    input logic                   m_ready,
    input logic [ `NRV_TBP_W-1:0] m_tbp
);

  wire                legal = m_valid && !m_tbp[`NRV_TBP_ERR];
  wire [         8:0] zc = m_tbp[`NRV_TBP_ZC];
  wire [        13:0] k = m_tbp[`NRV_TBP_K];
  wire [        14:0] n = m_tbp[`NRV_TBP_N];
  wire [        14:0] ncb = m_tbp[`NRV_TBP_NCB];
  wire [        19:0] e_lo = m_tbp[`NRV_TBP_E_LO];
  wire [        19:0] e_hi = m_tbp[`NRV_TBP_E_HI];
  wire [`NRV_C_W-1:0] c = m_tbp[`NRV_TBP_C];
  wire [`NRV_C_W-1:0] c_split = m_tbp[`NRV_TBP_C_SPLIT];
  wire [         5:0] nlqm = m_tbp[`NRV_TBP_NL] * m_tbp[`NRV_TBP_QM];
  wire [         1:0] harq_fmt = m_tbp[`NRV_TBP_HARQ_FMT];
  wire [        17:0] harq_bits = ncb * ((harq_fmt == 2'd1) ? 5 : (harq_fmt == 2'd2) ? 4 : 8);

  // Handshakes
  nrv_hs_checker #(
      .WIDTH(`NRV_DESC_W)
  ) u_desc_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_valid),
      .ready(s_ready),
      .data (s_desc)
  );

  nrv_hs_checker #(
      .WIDTH(`NRV_TBP_W)
  ) u_tbp_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_valid),
      .ready(m_ready),
      .data (m_tbp)
  );

  // Quiet from the first reset edge until the edge that releases it
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |=> !s_ready && !m_valid);

  // Consistent results
  a_zc_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) legal |-> zc >= 2 && zc <= LANES);
  a_k_from_zc :
  assert property (@(posedge clk) disable iff (!rst_n)
      legal |-> k == (m_tbp[`NRV_TBP_BG2] ? 10 : 22) * zc);
  a_n_from_zc :
  assert property (@(posedge clk) disable iff (!rst_n)
      legal |-> n == (m_tbp[`NRV_TBP_BG2] ? 50 : 66) * zc);
  a_fillers :
  assert property (@(posedge clk) disable iff (!rst_n)
      legal |-> m_tbp[`NRV_TBP_F] == k - m_tbp[`NRV_TBP_KPRIME]);
  a_ncb_bounds :
  assert property (@(posedge clk) disable iff (!rst_n) legal |-> ncb <= n && ncb + 2 * zc >= k);
  a_k0_inside :
  assert property (@(posedge clk) disable iff (!rst_n) legal |-> m_tbp[`NRV_TBP_K0] < ncb);
  a_split_bounds :
  assert property (@(posedge clk) disable iff (!rst_n)
      legal |-> c >= 1 && c <= `NRV_MAX_C && c_split >= 1 && c_split <= c);
  a_e_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      legal |-> (c_split == c) ? (e_hi == e_lo) : (e_hi == e_lo + {14'd0, nlqm}));
  a_cb_crc_flag :
  assert property (@(posedge clk) disable iff (!rst_n) legal |-> m_tbp[`NRV_TBP_LCB] == (c > 1));

  // HARQ buffer of the job's format
  a_harq_fmt_known :
  assert property (@(posedge clk) disable iff (!rst_n) legal |-> harq_fmt != 2'd3);
  a_harq_bytes :
  assert property (@(posedge clk) disable iff (!rst_n)
      legal |-> {3'd0, m_tbp[`NRV_TBP_HARQ_BYTES]} == (harq_bits + 18'd7) >> 3);
  a_harq_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      legal |-> {9'd0, m_tbp[`NRV_TBP_HARQ_BEATS]} == (harq_bits + 18'd511) >> 9);

endmodule

bind nrv_tb_params nrv_tb_params_sva #(
    .LANES(LANES)
) u_tb_params_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .s_desc (s_desc),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .m_tbp  (m_tbp)
);
