// Receive front end: rate recovery, HARQ combining and HARQ formats

`include "nrv_defs.vh"

module nrv_rx_front #(
    parameter LANES = `NRV_LANES
) (
    input wire clk,
    input wire rst_n,
    input wire s_cmd_valid,
    output wire s_cmd_ready,
    input wire [`NRV_TBP_W-1:0] s_cmd_tbp,
    input wire [`NRV_CBP_W-1:0] s_cmd_cbp,
    input wire [`NRV_E_W-1:0] s_cmd_e,
    input wire s_cmd_last_cb,
    input wire [`NRV_AXI_ADDR_W-1:0] s_cmd_harq_addr,
    input wire s_cmd_new_data,
    input wire s_cmd_harq_en,
    input wire s_cmd_drop,
    input wire s_cmd_aborted,
    input wire s_soft_valid,
    output wire s_soft_ready,
    input wire [`NRV_AXI_DATA_W-1:0] s_soft_data,
    input wire abort_valid,
    input wire [`NRV_RING_W-1:0] abort_ring,
    output wire m_harq_rd_req_valid,
    input wire m_harq_rd_req_ready,
    output wire [`NRV_AXI_ADDR_W-1:0] m_harq_rd_req_addr,
    output wire [`NRV_LEN_W-1:0] m_harq_rd_req_len,
    input wire m_harq_rd_valid,
    output wire m_harq_rd_ready,
    input wire [`NRV_AXI_DATA_W-1:0] m_harq_rd_data,
    input wire m_harq_rd_last,
    input wire [1:0] m_harq_rd_resp,
    output wire m_harq_wr_req_valid,
    input wire m_harq_wr_req_ready,
    output wire [`NRV_AXI_ADDR_W-1:0] m_harq_wr_req_addr,
    output wire [`NRV_LEN_W-1:0] m_harq_wr_req_len,
    output wire m_harq_wr_valid,
    input wire m_harq_wr_ready,
    output wire [`NRV_AXI_DATA_W-1:0] m_harq_wr_data,
    output wire m_harq_wr_last,
    input wire m_harq_wr_resp_valid,
    output wire m_harq_wr_resp_ready,
    input wire [1:0] m_harq_wr_resp_code,
    output wire m_load_valid,
    input wire m_load_ready,
    output wire [`NRV_CBP_W-1:0] m_load_params,
    output wire [`NRV_AXI_DATA_W-1:0] m_load_llr,
    output wire [63:0] m_load_filler,
    output wire m_load_last,
    output wire m_status_valid,
    input wire m_status_ready,
    output wire [`NRV_TAG_W-1:0] m_status_tag,
    output wire [1:0] m_status_resp,
    output wire [3:0] m_status_phase
);

  // Soft-buffer stream between the two passes
  wire sbuf_valid;
  wire sbuf_ready;
  wire sbuf_header;
  wire sbuf_drop;
  wire [64*`NRV_SUM_W-1:0] sbuf_data;
  wire sbuf_last;
  wire [`NRV_TBP_W-1:0] sbuf_tbp;
  wire [`NRV_CBP_W-1:0] sbuf_cbp;
  wire [`NRV_AXI_ADDR_W-1:0] sbuf_harq_addr;
  wire sbuf_new_data;
  wire sbuf_harq_en;

  // HARQ fetch between the combiner and the expander
  wire fetch_req_valid;
  wire fetch_req_ready;
  wire [`NRV_AXI_ADDR_W-1:0] fetch_req_addr;
  wire [`NRV_LEN_W-1:0] fetch_req_len;
  wire [`NRV_HARQ_FMT_W-1:0] fetch_req_fmt;
  wire [`NRV_N_W-1:0] fetch_req_ncb;
  wire fetch_grp_valid;
  wire fetch_grp_ready;
  wire [`NRV_AXI_DATA_W-1:0] fetch_grp_data;
  wire fetch_grp_last;
  wire [1:0] fetch_grp_resp;

  // HARQ write-back between the combiner and the compressor
  wire write_req_valid;
  wire write_req_ready;
  wire [`NRV_AXI_ADDR_W-1:0] write_req_addr;
  wire [`NRV_LEN_W-1:0] write_req_len;
  wire [`NRV_HARQ_FMT_W-1:0] write_req_fmt;
  wire [`NRV_N_W-1:0] write_req_ncb;
  wire write_grp_valid;
  wire write_grp_ready;
  wire [`NRV_AXI_DATA_W-1:0] write_grp_data;
  wire write_grp_last;

  nrv_rate_recover #(
      .LANES(LANES)
  ) u_rate_recover (
      .clk(clk),
      .rst_n(rst_n),
      .s_cmd_valid(s_cmd_valid),
      .s_cmd_ready(s_cmd_ready),
      .s_cmd_tbp(s_cmd_tbp),
      .s_cmd_cbp(s_cmd_cbp),
      .s_cmd_e(s_cmd_e),
      .s_cmd_last_cb(s_cmd_last_cb),
      .s_cmd_harq_addr(s_cmd_harq_addr),
      .s_cmd_new_data(s_cmd_new_data),
      .s_cmd_harq_en(s_cmd_harq_en),
      .s_cmd_drop(s_cmd_drop),
      .s_cmd_aborted(s_cmd_aborted),
      .s_soft_valid(s_soft_valid),
      .s_soft_ready(s_soft_ready),
      .s_soft_data(s_soft_data),
      .abort_valid(abort_valid),
      .abort_ring(abort_ring),
      .m_sbuf_valid(sbuf_valid),
      .m_sbuf_ready(sbuf_ready),
      .m_sbuf_header(sbuf_header),
      .m_sbuf_drop(sbuf_drop),
      .m_sbuf_data(sbuf_data),
      .m_sbuf_last(sbuf_last),
      .m_sbuf_tbp(sbuf_tbp),
      .m_sbuf_cbp(sbuf_cbp),
      .m_sbuf_harq_addr(sbuf_harq_addr),
      .m_sbuf_new_data(sbuf_new_data),
      .m_sbuf_harq_en(sbuf_harq_en)
  );

  nrv_harq_combine u_harq_combine (
      .clk(clk),
      .rst_n(rst_n),
      .s_sbuf_valid(sbuf_valid),
      .s_sbuf_ready(sbuf_ready),
      .s_sbuf_header(sbuf_header),
      .s_sbuf_drop(sbuf_drop),
      .s_sbuf_data(sbuf_data),
      .s_sbuf_last(sbuf_last),
      .s_sbuf_tbp(sbuf_tbp),
      .s_sbuf_cbp(sbuf_cbp),
      .s_sbuf_harq_addr(sbuf_harq_addr),
      .s_sbuf_new_data(sbuf_new_data),
      .s_sbuf_harq_en(sbuf_harq_en),
      .abort_valid(abort_valid),
      .abort_ring(abort_ring),
      .m_harq_rd_req_valid(fetch_req_valid),
      .m_harq_rd_req_ready(fetch_req_ready),
      .m_harq_rd_req_addr(fetch_req_addr),
      .m_harq_rd_req_len(fetch_req_len),
      .m_harq_rd_req_fmt(fetch_req_fmt),
      .m_harq_rd_req_ncb(fetch_req_ncb),
      .m_harq_rd_valid(fetch_grp_valid),
      .m_harq_rd_ready(fetch_grp_ready),
      .m_harq_rd_data(fetch_grp_data),
      .m_harq_rd_last(fetch_grp_last),
      .m_harq_rd_resp(fetch_grp_resp),
      .m_harq_wr_req_valid(write_req_valid),
      .m_harq_wr_req_ready(write_req_ready),
      .m_harq_wr_req_addr(write_req_addr),
      .m_harq_wr_req_len(write_req_len),
      .m_harq_wr_req_fmt(write_req_fmt),
      .m_harq_wr_req_ncb(write_req_ncb),
      .m_harq_wr_valid(write_grp_valid),
      .m_harq_wr_ready(write_grp_ready),
      .m_harq_wr_data(write_grp_data),
      .m_harq_wr_last(write_grp_last),
      .m_harq_wr_resp_valid(m_harq_wr_resp_valid),
      .m_harq_wr_resp_ready(m_harq_wr_resp_ready),
      .m_harq_wr_resp_code(m_harq_wr_resp_code),
      .m_load_valid(m_load_valid),
      .m_load_ready(m_load_ready),
      .m_load_params(m_load_params),
      .m_load_llr(m_load_llr),
      .m_load_filler(m_load_filler),
      .m_load_last(m_load_last),
      .m_status_valid(m_status_valid),
      .m_status_ready(m_status_ready),
      .m_status_tag(m_status_tag),
      .m_status_resp(m_status_resp),
      .m_status_phase(m_status_phase)
  );

  nrv_harq_expand u_harq_expand (
      .clk(clk),
      .rst_n(rst_n),
      .s_req_valid(fetch_req_valid),
      .s_req_ready(fetch_req_ready),
      .s_req_addr(fetch_req_addr),
      .s_req_len(fetch_req_len),
      .s_req_fmt(fetch_req_fmt),
      .s_req_ncb(fetch_req_ncb),
      .m_req_valid(m_harq_rd_req_valid),
      .m_req_ready(m_harq_rd_req_ready),
      .m_req_addr(m_harq_rd_req_addr),
      .m_req_len(m_harq_rd_req_len),
      .s_rd_valid(m_harq_rd_valid),
      .s_rd_ready(m_harq_rd_ready),
      .s_rd_data(m_harq_rd_data),
      .s_rd_last(m_harq_rd_last),
      .s_rd_resp(m_harq_rd_resp),
      .m_grp_valid(fetch_grp_valid),
      .m_grp_ready(fetch_grp_ready),
      .m_grp_data(fetch_grp_data),
      .m_grp_last(fetch_grp_last),
      .m_grp_resp(fetch_grp_resp)
  );

  nrv_harq_compress u_harq_compress (
      .clk(clk),
      .rst_n(rst_n),
      .s_req_valid(write_req_valid),
      .s_req_ready(write_req_ready),
      .s_req_addr(write_req_addr),
      .s_req_len(write_req_len),
      .s_req_fmt(write_req_fmt),
      .s_req_ncb(write_req_ncb),
      .m_req_valid(m_harq_wr_req_valid),
      .m_req_ready(m_harq_wr_req_ready),
      .m_req_addr(m_harq_wr_req_addr),
      .m_req_len(m_harq_wr_req_len),
      .s_grp_valid(write_grp_valid),
      .s_grp_ready(write_grp_ready),
      .s_grp_data(write_grp_data),
      .s_grp_last(write_grp_last),
      .m_wr_valid(m_harq_wr_valid),
      .m_wr_ready(m_harq_wr_ready),
      .m_wr_data(m_harq_wr_data),
      .m_wr_last(m_harq_wr_last)
  );

endmodule
