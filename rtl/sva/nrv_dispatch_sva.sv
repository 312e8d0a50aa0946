// Dispatcher checker

`include "nrv_defs.vh"

module nrv_dispatch_sva #(
    parameter ORDER_W = 23,
    parameter BEATS_W = `NRV_HARQ_BEATS_W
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
    input logic                       m_cmd_aborted,
    input logic                       abort_valid,
    input logic [    `NRV_RING_W-1:0] abort_ring,
    input logic                       m_cmd_last_cb,
    input logic [        BEATS_W-1:0] m_cmd_harq_beats,
    input logic [`NRV_AXI_ADDR_W-1:0] m_cmd_harq_addr,
    input logic                       m_cmd_harq_en,
    input logic                       s_status_valid,
    input logic                       s_status_ready,
    input logic [                6:0] status_seq,
    input logic                       m_load0_valid,
    input logic                       m_load0_ready,
    input logic                       m_load0_half,
    input logic [     `NRV_CBP_W-1:0] m_load0_params,
    input logic                       m_load0_last,
    input logic [                1:0] load0_free,
    input logic [                1:0] hd0_free,
    input logic                       core0_idle,
    input logic                       stream0_bg2,
    input logic [      `NRV_ZC_W-1:0] stream0_zc,
    input logic                       m_load1_valid,
    input logic                       m_load1_ready,
    input logic                       m_load1_half,
    input logic [     `NRV_CBP_W-1:0] m_load1_params,
    input logic                       m_load1_last,
    input logic [                1:0] load1_free,
    input logic [                1:0] hd1_free,
    input logic                       core1_idle,
    input logic                       stream1_bg2,
    input logic [      `NRV_ZC_W-1:0] stream1_zc,
    input logic                       load_bg2,
    input logic [      `NRV_ZC_W-1:0] load_zc,
    input logic                       route_decide,
    input logic                       route_active,
    input logic                       route_half,
    input logic                       head_aborted,
    input logic [        ORDER_W-1:0] block_entry,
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

  localparam O_MARKER = 0;
  localparam O_CORE = 1;
  localparam O_HALF = 2;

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

  // Core load handshakes, with the half held for the whole block
  nrv_hs_checker #(
      .WIDTH(`NRV_CBP_W + 2)
  ) u_load0_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_load0_valid),
      .ready(m_load0_ready),
      .data ({m_load0_params, m_load0_last, m_load0_half})
  );

  nrv_hs_checker #(
      .WIDTH(`NRV_CBP_W + 2)
  ) u_load1_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_load1_valid),
      .ready(m_load1_ready),
      .data ({m_load1_params, m_load1_last, m_load1_half})
  );

  logic active_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) active_reg <= 1'b0;
    else active_reg <= route_active;
  end

  a_half_held :
  assert property (@(posedge clk) disable iff (!rst_n) route_active && active_reg |-> $stable(
      route_half
  ));
  a_half_port :
  assert property (@(posedge clk) disable iff (!rst_n) m_load0_half == route_half && m_load1_half == route_half);

  // The dispatch rule: a free half, then a matching stream, then a free slot, then core 0 and half A
  logic [1:0] rule_pick;
  logic rule_found;

  always_comb begin
    logic [1:0] best_rank;
    rule_pick  = 2'd0;
    rule_found = 1'b0;
    best_rank  = 2'd0;
    for (int index = 0; index < 4; index++) begin
      logic core_match;
      logic free;
      logic slot;
      logic [1:0] rank;
      core_match = (index < 2) ? core0_idle || (stream0_bg2 == load_bg2 && stream0_zc == load_zc) :
                                 core1_idle || (stream1_bg2 == load_bg2 && stream1_zc == load_zc);
      free = (index < 2) ? load0_free[index%2] : load1_free[index%2];
      slot = (index < 2) ? hd0_free[index%2] : hd1_free[index%2];
      rank = {core_match, slot};
      if (free && (!rule_found || rank > best_rank)) begin
        rule_found = 1'b1;
        best_rank  = rank;
        rule_pick  = 2'(index);
      end
    end
  end

  a_route_free :
  assert property (@(posedge clk) disable iff (!rst_n) route_decide && !head_aborted |-> rule_found);
  a_route_rule :
  assert property (@(posedge clk) disable iff (!rst_n)
      route_decide && !head_aborted |-> {block_entry[O_CORE], block_entry[O_HALF]} == rule_pick);

  // Every load beat goes to the core and half that the block's order record names
  logic entry_core_reg;
  logic entry_half_reg;

  always_ff @(posedge clk) begin
    if (route_decide && !head_aborted) begin
      entry_core_reg <= block_entry[O_CORE];
      entry_half_reg <= block_entry[O_HALF];
    end
  end

  a_record_names_load0 :
  assert property (@(posedge clk) disable iff (!rst_n) m_load0_valid |-> !entry_core_reg && m_load0_half == entry_half_reg);
  a_record_names_load1 :
  assert property (@(posedge clk) disable iff (!rst_n) m_load1_valid |-> entry_core_reg && m_load1_half == entry_half_reg);
  a_block_entry_kind :
  assert property (@(posedge clk) disable iff (!rst_n) !block_entry[O_MARKER]);

  // HARQ buffers of a job lie one stride of its format apart
  wire [5:0] cmd_cb = 6'(m_cmd_cbp[`NRV_CBP_TAG]);
  wire [`NRV_AXI_ADDR_W-1:0] cmd_stride = {
    {(`NRV_AXI_ADDR_W - BEATS_W - 6) {1'b0}}, m_cmd_harq_beats, 6'd0
  };
  logic [`NRV_AXI_ADDR_W-1:0] next_harq_addr_reg;

  always_ff @(posedge clk) begin
    if (m_cmd_valid && m_cmd_ready) next_harq_addr_reg <= m_cmd_harq_addr + cmd_stride;
  end

  a_harq_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) m_cmd_valid && m_cmd_harq_en |-> m_cmd_harq_addr[5:0] == 6'd0);
  a_harq_stride :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cmd_valid && m_cmd_harq_en && cmd_cb != 6'd0 |-> m_cmd_harq_addr == next_harq_addr_reg);

  // A waiting command follows every abort of its ring until it is taken
  wire cmd_wait = m_cmd_valid && !m_cmd_ready;
  wire cmd_ring_hit = (m_cmd_cbp[`NRV_CBP_TAG] >> (`NRV_TAG_W - `NRV_RING_W)) == `NRV_TAG_W'(abort_ring);

  a_cmd_aborted_held :
  assert property (@(posedge clk) disable iff (!rst_n) cmd_wait && m_cmd_aborted |=> m_cmd_aborted);
  a_cmd_aborted_set :
  assert property (@(posedge clk) disable iff (!rst_n)
      cmd_wait && abort_valid && cmd_ring_hit |=> m_cmd_aborted);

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
    .m_cmd_aborted      (m_cmd_aborted),
    .abort_valid        (abort_valid),
    .abort_ring         (abort_ring),
    .m_cmd_last_cb      (m_cmd_last_cb),
    .m_cmd_harq_beats   (m_cmd_tbp[`NRV_TBP_HARQ_BEATS]),
    .m_cmd_harq_addr    (m_cmd_harq_addr),
    .m_cmd_harq_en      (m_cmd_harq_en),
    .s_status_valid     (s_status_valid),
    .s_status_ready     (s_status_ready),
    .status_seq         (s_status_tag[12:6]),
    .m_load0_valid      (m_load0_valid),
    .m_load0_ready      (m_load0_ready),
    .m_load0_half       (m_load0_half),
    .m_load0_params     (m_load0_params),
    .m_load0_last       (m_load0_last),
    .load0_free         (load0_free),
    .hd0_free           (hd0_free),
    .core0_idle         (core0_idle),
    .stream0_bg2        (stream0_bg2),
    .stream0_zc         (stream0_zc),
    .m_load1_valid      (m_load1_valid),
    .m_load1_ready      (m_load1_ready),
    .m_load1_half       (m_load1_half),
    .m_load1_params     (m_load1_params),
    .m_load1_last       (m_load1_last),
    .load1_free         (load1_free),
    .hd1_free           (hd1_free),
    .core1_idle         (core1_idle),
    .stream1_bg2        (stream1_bg2),
    .stream1_zc         (stream1_zc),
    .load_bg2           (s_load_params[`NRV_CBP_BG2]),
    .load_zc            (s_load_params[`NRV_CBP_ZC]),
    .route_decide       (route_decide),
    .route_active       (route_active_reg),
    .route_half         (route_half_reg),
    .head_aborted       (head_aborted),
    .block_entry        (block_entry),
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
