// Dispatcher checker

`include "nrv_defs.vh"

module nrv_dispatch_sva #(
    parameter ORDER_W = 23
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       m_soft_rd_req_valid,
    input logic                       m_soft_rd_req_ready,
    input logic [`NRV_AXI_ADDR_W-1:0] m_soft_rd_req_addr,
    input logic [     `NRV_LEN_W-1:0] m_soft_rd_req_len,
    input logic                       soft_rd_err_valid,
    input logic                       m_cmd_valid,
    input logic                       m_cmd_ready,
    input logic [     `NRV_CBP_W-1:0] m_cmd_cbp,
    input logic [       `NRV_E_W-1:0] m_cmd_e,
    input logic                       m_cmd_drop,
    input logic                       m_cmd_last_cb,
    input logic                       s_status_valid,
    input logic                       s_status_ready,
    input logic [                6:0] status_seq,
    input logic                       m_load0_valid,
    input logic                       m_load1_valid,
    input logic                       m_order_valid,
    input logic                       m_order_ready,
    input logic [        ORDER_W-1:0] m_order_data,
    input logic                       m_info_valid,
    input logic                       m_info_ready,
    input logic                       marker_push,
    input logic                       route_entry,
    input logic                       order_s_ready,
    input logic                       start,
    input logic                       info_s_ready,
    input logic                       tab_full,
    input logic                       tab_empty,
    input logic [                6:0] head_seq_reg,
    input logic [                6:0] tab_count,
    input logic                       read_take,
    input logic                       rdq_s_ready,
    input logic                       rdq_m_valid
);

  // Output handshakes
  nrv_hs_checker #(
      .WIDTH(`NRV_AXI_ADDR_W + `NRV_LEN_W)
  ) u_soft_rd_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_soft_rd_req_valid),
      .ready(m_soft_rd_req_ready),
      .data ({m_soft_rd_req_addr, m_soft_rd_req_len})
  );

  nrv_hs_checker #(
      .WIDTH(`NRV_CBP_W + `NRV_E_W + 2)
  ) u_cmd_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_cmd_valid),
      .ready(m_cmd_ready),
      .data ({m_cmd_cbp, m_cmd_e, m_cmd_drop, m_cmd_last_cb})
  );

  nrv_hs_checker #(
      .WIDTH(ORDER_W)
  ) u_order_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_order_valid),
      .ready(m_order_ready),
      .data (m_order_data)
  );

  // Order FIFO never overflows
  a_order_room :
  assert property (@(posedge clk) disable iff (!rst_n) (marker_push || route_entry) |-> order_s_ready);
  a_one_order_write :
  assert property (@(posedge clk) disable iff (!rst_n) !(marker_push && route_entry));

  // Job table and job information stay in step
  a_table_room :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> !tab_full && info_s_ready);
  a_table_bound :
  assert property (@(posedge clk) disable iff (!rst_n) tab_count <= 7'd4);

  // Every status belongs to a job still in the table
  wire [6:0] status_age = status_seq - head_seq_reg;
  a_status_known :
  assert property (@(posedge clk) disable iff (!rst_n) s_status_valid && s_status_ready |-> !tab_empty && (status_age < tab_count));

  // Soft reads end in request order
  a_read_room :
  assert property (@(posedge clk) disable iff (!rst_n) read_take |-> rdq_s_ready);
  a_read_end_known :
  assert property (@(posedge clk) disable iff (!rst_n) soft_rd_err_valid |-> rdq_m_valid);

  // A block goes to one core only
  a_one_core :
  assert property (@(posedge clk) disable iff (!rst_n) !(m_load0_valid && m_load1_valid));

  // Job information is taken only at job boundaries
  a_info_pop :
  assert property (@(posedge clk) disable iff (!rst_n) m_info_ready |-> m_info_valid);

endmodule

bind nrv_dispatch nrv_dispatch_sva #(
    .ORDER_W(ORDER_W)
) u_dispatch_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .m_soft_rd_req_valid(m_soft_rd_req_valid),
    .m_soft_rd_req_ready(m_soft_rd_req_ready),
    .m_soft_rd_req_addr (m_soft_rd_req_addr),
    .m_soft_rd_req_len  (m_soft_rd_req_len),
    .soft_rd_err_valid  (soft_rd_err_valid),
    .m_cmd_valid        (m_cmd_valid),
    .m_cmd_ready        (m_cmd_ready),
    .m_cmd_cbp          (m_cmd_cbp),
    .m_cmd_e            (m_cmd_e),
    .m_cmd_drop         (m_cmd_drop),
    .m_cmd_last_cb      (m_cmd_last_cb),
    .s_status_valid     (s_status_valid),
    .s_status_ready     (s_status_ready),
    .status_seq         (s_status_tag[12:6]),
    .m_load0_valid      (m_load0_valid),
    .m_load1_valid      (m_load1_valid),
    .m_order_valid      (m_order_valid),
    .m_order_ready      (m_order_ready),
    .m_order_data       (m_order_data),
    .m_info_valid       (m_info_valid),
    .m_info_ready       (m_info_ready),
    .marker_push        (marker_push),
    .route_entry        (route_entry),
    .order_s_ready      (order_s_ready),
    .start              (start),
    .info_s_ready       (info_s_ready),
    .tab_full           (tab_full),
    .tab_empty          (tab_empty),
    .head_seq_reg       (head_seq_reg),
    .tab_count          (tab_count),
    .read_take          (read_take),
    .rdq_s_ready        (rdq_s_ready),
    .rdq_m_valid        (rdq_m_valid)
);
