// Reassembly checker

`include "nrv_defs.vh"

module nrv_reassembly_sva #(
    parameter ORDER_W = 23
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       s_order_valid,
    input logic                       s_order_ready,
    input logic [        ORDER_W-1:0] s_order_data,
    input logic [                9:0] info_ring_seq,
    input logic                       s_hd0_ready,
    input logic                       s_hd1_ready,
    input logic                       order_core,
    input logic                       hd_half_ok,
    input logic [     `NRV_TAG_W-1:0] hd_tag,
    input logic                       block_end,
    input logic                       marker_take,
    input logic                       empty_marker_take,
    input logic                       handover,
    input logic                       close_ready,
    input logic                       hd_valid,
    input logic                       s_out_wr_resp_valid,
    input logic [       `NRV_C_W-1:0] rt_cb_reg,
    input logic                       cs_wait_resp_reg,
    input logic                       cs_busy_reg,
    input logic                       cs_raised_reg,
    input logic                       rt_write_reg,
    input logic                       m_out_wr_req_valid,
    input logic                       m_out_wr_req_ready,
    input logic [`NRV_AXI_ADDR_W-1:0] m_out_wr_req_addr,
    input logic [     `NRV_LEN_W-1:0] m_out_wr_req_len,
    input logic                       m_out_wr_valid,
    input logic                       m_out_wr_ready,
    input logic [`NRV_AXI_DATA_W-1:0] m_out_wr_data,
    input logic                       m_out_wr_last,
    input logic                       m_cpl_valid,
    input logic                       m_cpl_ready,
    input logic [     `NRV_CPL_W-1:0] m_cpl_record
);

  localparam O_MARKER = 0;
  localparam O_COUNT_LSB = 14;
  localparam BOUND = 24;

  // Job information bits 29:20 hold the sequence number above the ring
  wire [ 2:0] info_ring = info_ring_seq[2:0];
  wire [ 6:0] info_seq = info_ring_seq[9:3];
  wire [15:0] expected_tag = {info_ring, info_seq, rt_cb_reg[5:0]};

  // Handshakes
  nrv_hs_checker #(
      .WIDTH(`NRV_CPL_W)
  ) u_cpl_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_cpl_valid),
      .ready(m_cpl_ready),
      .data (m_cpl_record)
  );

  nrv_hs_checker #(
      .WIDTH(`NRV_AXI_ADDR_W + `NRV_LEN_W)
  ) u_req_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_out_wr_req_valid),
      .ready(m_out_wr_req_ready),
      .data ({m_out_wr_req_addr, m_out_wr_req_len})
  );

  nrv_hs_checker #(
      .WIDTH(`NRV_AXI_DATA_W + 1)
  ) u_data_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_out_wr_valid),
      .ready(m_out_wr_ready),
      .data ({m_out_wr_data, m_out_wr_last})
  );

  // Hard decisions are taken from the named core only
  a_hd_core :
  assert property (@(posedge clk) disable iff (!rst_n) !(s_hd0_ready && order_core) && !(s_hd1_ready && !order_core));

  // Every beat taken comes from the half that the order entry names
  a_hd_half :
  assert property (@(posedge clk) disable iff (!rst_n) hd_valid && (s_hd0_ready || s_hd1_ready) |-> hd_half_ok);

  // Code blocks retire in dispatch order, each exactly once
  wire block_pop = s_order_valid && s_order_ready && !s_order_data[O_MARKER];
  wire marker_pop = s_order_valid && s_order_ready && s_order_data[O_MARKER];

  a_entry_one_block :
  assert property (@(posedge clk) disable iff (!rst_n) block_pop == block_end);
  a_block_order :
  assert property (@(posedge clk) disable iff (!rst_n) block_end |-> hd_tag == expected_tag);
  a_block_count :
  assert property (@(posedge clk) disable iff (!rst_n)
    marker_take |-> rt_cb_reg == s_order_data[O_COUNT_LSB+:`NRV_C_W]);
  a_empty_count :
  assert property (@(posedge clk) disable iff (!rst_n) empty_marker_take |-> s_order_data[O_COUNT_LSB+:`NRV_C_W] == 0);

  // Jobs complete in the order they were taken
  logic       seen_reg;
  logic [6:0] last_seq_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      seen_reg     <= 1'b0;
      last_seq_reg <= 7'd0;
    end else if (handover) begin
      seen_reg     <= 1'b1;
      last_seq_reg <= info_seq;
    end
  end

  a_job_order :
  assert property (@(posedge clk) disable iff (!rst_n) handover && seen_reg |-> info_seq == last_seq_reg + 7'd1);

  // A job is handed to the completion stage only at or after its marker
  a_record_after_marker :
  assert property (@(posedge clk) disable iff (!rst_n) handover |-> close_ready || marker_pop);

  // Something moves within the bound while every peer is ready; a long block or
  // a padded output counts as movement beat by beat
  wire moved = (s_order_valid && s_order_ready) || (hd_valid && (s_hd0_ready || s_hd1_ready)) ||
               (m_out_wr_valid && m_out_wr_ready);
  wire peers_ready = (s_order_data[O_MARKER] || hd_valid) && m_out_wr_req_ready && m_out_wr_ready && m_cpl_ready &&
                     (!cs_wait_resp_reg || s_out_wr_resp_valid);
  logic [7:0] stall_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) stall_reg <= 8'd0;
    else stall_reg <= (s_order_valid && !moved && peers_ready) ? stall_reg + 8'd1 : 8'd0;
  end

  a_progress :
  assert property (@(posedge clk) disable iff (!rst_n) stall_reg < BOUND);

  // One record per job, raised after the write response
  a_one_record :
  assert property (@(posedge clk) disable iff (!rst_n) m_cpl_valid && m_cpl_ready |=> !m_cpl_valid);
  a_record_after_write :
  assert property (@(posedge clk) disable iff (!rst_n) m_cpl_valid |-> !cs_wait_resp_reg);

  // The record of a job that wrote nothing is raised no later than the next job's write request,
  // because the inline output pairs each request with the oldest command still open
  logic cs_silent_reg;
  always_ff @(posedge clk) begin
    if (!rst_n) cs_silent_reg <= 1'b0;
    else if (handover) cs_silent_reg <= !(close_ready && rt_write_reg);
  end

  a_silent_record_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_out_wr_req_valid |-> !(cs_busy_reg && !cs_raised_reg && cs_silent_reg));

endmodule

bind nrv_reassembly nrv_reassembly_sva #(
    .ORDER_W(ORDER_W)
) u_reassembly_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_order_valid      (s_order_valid),
    .s_order_ready      (s_order_ready),
    .s_order_data       (s_order_data),
    .info_ring_seq      (s_info_data[29:20]),
    .s_hd0_ready        (s_hd0_ready),
    .s_hd1_ready        (s_hd1_ready),
    .order_core         (order_core),
    .hd_half_ok         (hd_half_ok),
    .hd_tag             (hd_result[`NRV_CBR_TAG]),
    .block_end          (block_end),
    .marker_take        (marker_take),
    .empty_marker_take  (empty_marker_take),
    .handover           (handover),
    .close_ready        (close_ready),
    .hd_valid           (hd_valid),
    .s_out_wr_resp_valid(s_out_wr_resp_valid),
    .rt_cb_reg          (rt_cb_reg),
    .cs_wait_resp_reg   (cs_wait_resp_reg),
    .cs_busy_reg        (cs_busy_reg),
    .cs_raised_reg      (cs_raised_reg),
    .rt_write_reg       (rt_write_reg),
    .m_out_wr_req_valid (m_out_wr_req_valid),
    .m_out_wr_req_ready (m_out_wr_req_ready),
    .m_out_wr_req_addr  (m_out_wr_req_addr),
    .m_out_wr_req_len   (m_out_wr_req_len),
    .m_out_wr_valid     (m_out_wr_valid),
    .m_out_wr_ready     (m_out_wr_ready),
    .m_out_wr_data      (m_out_wr_data),
    .m_out_wr_last      (m_out_wr_last),
    .m_cpl_valid        (m_cpl_valid),
    .m_cpl_ready        (m_cpl_ready),
    .m_cpl_record       (m_cpl_record)
);
