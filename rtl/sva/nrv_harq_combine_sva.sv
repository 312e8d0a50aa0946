// HARQ combiner checker

`include "nrv_defs.vh"

module nrv_harq_combine_sva (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       s_sbuf_valid,
    input logic                       s_sbuf_ready,
    input logic                       s_sbuf_header,
    input logic                       s_sbuf_last,
    input logic                       m_harq_rd_req_valid,
    input logic                       m_harq_rd_req_ready,
    input logic [`NRV_AXI_ADDR_W-1:0] m_harq_rd_req_addr,
    input logic [     `NRV_LEN_W-1:0] m_harq_rd_req_len,
    input logic [`NRV_HARQ_FMT_W-1:0] m_harq_rd_req_fmt,
    input logic [       `NRV_N_W-1:0] m_harq_rd_req_ncb,
    input logic                       m_harq_rd_valid,
    input logic                       m_harq_rd_ready,
    input logic [`NRV_AXI_DATA_W-1:0] m_harq_rd_data,
    input logic                       m_harq_rd_last,
    input logic                       m_harq_wr_req_valid,
    input logic                       m_harq_wr_req_ready,
    input logic [`NRV_AXI_ADDR_W-1:0] m_harq_wr_req_addr,
    input logic [     `NRV_LEN_W-1:0] m_harq_wr_req_len,
    input logic [`NRV_HARQ_FMT_W-1:0] m_harq_wr_req_fmt,
    input logic [       `NRV_N_W-1:0] m_harq_wr_req_ncb,
    input logic                       m_harq_wr_valid,
    input logic                       m_harq_wr_ready,
    input logic [`NRV_AXI_DATA_W-1:0] m_harq_wr_data,
    input logic                       m_harq_wr_last,
    input logic                       m_harq_wr_resp_valid,
    input logic                       m_harq_wr_resp_ready,
    input logic                       m_load_valid,
    input logic                       m_load_ready,
    input logic [     `NRV_CBP_W-1:0] m_load_params,
    input logic [`NRV_AXI_DATA_W-1:0] m_load_llr,
    input logic [               63:0] m_load_filler,
    input logic                       m_load_last,
    input logic                       m_status_valid,
    input logic                       m_status_ready,
    input logic [     `NRV_TAG_W-1:0] m_status_tag,
    input logic [                1:0] m_status_resp,
    input logic [                3:0] m_status_phase,
    input logic [                1:0] state_reg,
    input logic [                3:0] outstanding_reg,
    input logic                       fetch_reg,
    input logic                       harq_en_reg,
    input logic                       combined_take,
    input logic                       need_comb,
    input logic                       header_take,
    input logic [                9:0] joined_reg,
    input logic [                9:0] words_reg
);

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_RUN = 2'd1;

  // Port handshakes
  nrv_hs_checker #(
      .WIDTH(`NRV_AXI_ADDR_W + `NRV_LEN_W + `NRV_HARQ_FMT_W + `NRV_N_W)
  ) u_rd_req_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_harq_rd_req_valid),
      .ready(m_harq_rd_req_ready),
      .data ({m_harq_rd_req_addr, m_harq_rd_req_len, m_harq_rd_req_fmt, m_harq_rd_req_ncb})
  );

  nrv_hs_checker #(
      .WIDTH(`NRV_AXI_ADDR_W + `NRV_LEN_W + `NRV_HARQ_FMT_W + `NRV_N_W)
  ) u_wr_req_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_harq_wr_req_valid),
      .ready(m_harq_wr_req_ready),
      .data ({m_harq_wr_req_addr, m_harq_wr_req_len, m_harq_wr_req_fmt, m_harq_wr_req_ncb})
  );

  nrv_hs_checker #(
      .WIDTH(`NRV_AXI_DATA_W + 1)
  ) u_wr_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_harq_wr_valid),
      .ready(m_harq_wr_ready),
      .data ({m_harq_wr_last, m_harq_wr_data})
  );

  nrv_hs_checker #(
      .WIDTH(`NRV_CBP_W + `NRV_AXI_DATA_W + 65)
  ) u_load_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_load_valid),
      .ready(m_load_ready),
      .data ({m_load_params, m_load_llr, m_load_filler, m_load_last})
  );

  nrv_hs_checker #(
      .WIDTH(`NRV_TAG_W + 6)
  ) u_status_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_status_valid),
      .ready(m_status_ready),
      .data ({m_status_tag, m_status_resp, m_status_phase})
  );

  // No transfer while in reset or in the cycle it ends
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=>
      !m_harq_rd_req_valid && !m_harq_rd_ready && !m_harq_wr_req_valid && !m_harq_wr_valid &&
      !m_harq_wr_resp_ready && !m_load_valid && !m_status_valid && !s_sbuf_ready);

  // A fetch never passes a write-back still waiting for its response
  a_fetch_after_writes :
  assert property (@(posedge clk) disable iff (!rst_n) m_harq_rd_req_valid |-> outstanding_reg == 0);
  a_outstanding_bound :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding_reg < 4'd8);
  a_resp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_harq_wr_resp_valid && m_harq_wr_resp_ready |-> outstanding_reg != 0);

  // Both requests cover ceil(Ncb b / 8) bytes of a known format
  function automatic logic [`NRV_LEN_W-1:0] buffer_bytes(logic [`NRV_HARQ_FMT_W-1:0] fmt,
                                                         logic [`NRV_N_W-1:0] ncb);
    logic [`NRV_LEN_W-1:0] bits;
    bits = `NRV_LEN_W'(ncb) * ((fmt == `NRV_HARQ_FMT_5) ? 5 : (fmt == `NRV_HARQ_FMT_4) ? 4 : 8);
    return (bits + 7) >> 3;
  endfunction

  wire [`NRV_LEN_W-1:0] fetch_bytes = buffer_bytes(m_harq_rd_req_fmt, m_harq_rd_req_ncb);
  wire [`NRV_LEN_W-1:0] write_bytes = buffer_bytes(m_harq_wr_req_fmt, m_harq_wr_req_ncb);

  a_fetch_format :
  assert property (@(posedge clk) disable iff (!rst_n) m_harq_rd_req_valid |-> m_harq_rd_req_fmt != 2'd3);
  a_fetch_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_harq_rd_req_valid |-> m_harq_rd_req_len == fetch_bytes);
  a_write_format :
  assert property (@(posedge clk) disable iff (!rst_n) m_harq_wr_req_valid |-> m_harq_wr_req_fmt != 2'd3);
  a_write_len :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_harq_wr_req_valid |-> m_harq_wr_req_len == write_bytes);

  // Expanded groups end at group ceil(Ncb/64) and hold no -128, in both directions
  function automatic logic has_min(logic [`NRV_AXI_DATA_W-1:0] group);
    has_min = 1'b0;
    for (int entry = 0; entry < `NRV_AXI_DATA_W / 8; entry++) begin
      if (group[entry*8+:8] == 8'h80) has_min = 1'b1;
    end
  endfunction

  wire fetched_min = has_min(m_harq_rd_data);
  wire written_min = has_min(m_harq_wr_data);

  a_group_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_harq_rd_valid && m_harq_rd_ready |-> m_harq_rd_last == (joined_reg == words_reg - 10'd1));
  a_group_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_harq_rd_valid && m_harq_rd_ready |-> !fetched_min);
  a_writeback_range :
  assert property (@(posedge clk) disable iff (!rst_n) m_harq_wr_valid |-> !written_min);

  // HARQ traffic only for code blocks that use it
  a_fetch_needed :
  assert property (@(posedge clk) disable iff (!rst_n) m_harq_rd_req_valid |-> fetch_reg && state_reg == ST_RUN);
  a_rd_data_needed :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_harq_rd_valid && m_harq_rd_ready |-> fetch_reg && state_reg == ST_RUN);
  a_write_needed :
  assert property (@(posedge clk) disable iff (!rst_n) m_harq_wr_req_valid |-> harq_en_reg);

  // Combined beats move only into a beat of the load stream that needs them
  a_comb_use :
  assert property (@(posedge clk) disable iff (!rst_n) combined_take |-> need_comb);
  a_header_idle :
  assert property (@(posedge clk) disable iff (!rst_n) header_take |-> state_reg == ST_IDLE && s_sbuf_header);
  a_sbuf_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_sbuf_valid && s_sbuf_ready && !s_sbuf_header |-> s_sbuf_last == (joined_reg == words_reg - 10'd1));
  a_no_orphan_data :
  assert property (@(posedge clk) disable iff (!rst_n) s_sbuf_valid && !s_sbuf_header |-> state_reg != ST_IDLE);
  a_data_in_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_sbuf_valid && s_sbuf_ready && !s_sbuf_header |-> state_reg == ST_RUN);

endmodule

bind nrv_harq_combine nrv_harq_combine_sva u_harq_combine_sva (
    .clk                 (clk),
    .rst_n               (rst_n),
    .s_sbuf_valid        (s_sbuf_valid),
    .s_sbuf_ready        (s_sbuf_ready),
    .s_sbuf_header       (s_sbuf_header),
    .s_sbuf_last         (s_sbuf_last),
    .m_harq_rd_req_valid (m_harq_rd_req_valid),
    .m_harq_rd_req_ready (m_harq_rd_req_ready),
    .m_harq_rd_req_addr  (m_harq_rd_req_addr),
    .m_harq_rd_req_len   (m_harq_rd_req_len),
    .m_harq_rd_req_fmt   (m_harq_rd_req_fmt),
    .m_harq_rd_req_ncb   (m_harq_rd_req_ncb),
    .m_harq_rd_valid     (m_harq_rd_valid),
    .m_harq_rd_ready     (m_harq_rd_ready),
    .m_harq_rd_data      (m_harq_rd_data),
    .m_harq_rd_last      (m_harq_rd_last),
    .m_harq_wr_req_valid (m_harq_wr_req_valid),
    .m_harq_wr_req_ready (m_harq_wr_req_ready),
    .m_harq_wr_req_addr  (m_harq_wr_req_addr),
    .m_harq_wr_req_len   (m_harq_wr_req_len),
    .m_harq_wr_req_fmt   (m_harq_wr_req_fmt),
    .m_harq_wr_req_ncb   (m_harq_wr_req_ncb),
    .m_harq_wr_valid     (m_harq_wr_valid),
    .m_harq_wr_ready     (m_harq_wr_ready),
    .m_harq_wr_data      (m_harq_wr_data),
    .m_harq_wr_last      (m_harq_wr_last),
    .m_harq_wr_resp_valid(m_harq_wr_resp_valid),
    .m_harq_wr_resp_ready(m_harq_wr_resp_ready),
    .m_load_valid        (m_load_valid),
    .m_load_ready        (m_load_ready),
    .m_load_params       (m_load_params),
    .m_load_llr          (m_load_llr),
    .m_load_filler       (m_load_filler),
    .m_load_last         (m_load_last),
    .m_status_valid      (m_status_valid),
    .m_status_ready      (m_status_ready),
    .m_status_tag        (m_status_tag),
    .m_status_resp       (m_status_resp),
    .m_status_phase      (m_status_phase),
    .state_reg           (state_reg),
    .outstanding_reg     (outstanding_reg),
    .fetch_reg           (fetch_reg),
    .harq_en_reg         (harq_en_reg),
    .combined_take       (combined_take),
    .need_comb           (need_comb),
    .header_take         (header_take),
    .joined_reg          (joined_reg),
    .words_reg           (words_reg)
);
