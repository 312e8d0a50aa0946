// Decoder hard-decision output checker

`include "nrv_defs.vh"

module nrv_dec_output_sva (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  hd_wr_en,
    input logic                  hd_wr_slot,
    input logic                  hd_commit_valid,
    input logic                  hd_commit_slot,
    input logic                  m_hd_valid,
    input logic                  m_hd_ready,
    input logic                  m_hd_last,
    input logic [ `NRV_HD_W-1:0] m_hd_data,
    input logic [`NRV_CBR_W-1:0] m_hd_result,
    input logic [           1:0] slot_free,
    input logic                  out_slot,
    input logic [           1:0] order_count,
    input logic                  queue_push,
    input logic                  queue_ready
);

  // Track committed slots independently of the design
  logic [1:0] committed;
  wire leave_last = m_hd_valid && m_hd_ready && m_hd_last;
  wire [1:0] leave_mask = {leave_last && out_slot, leave_last && !out_slot};
  wire [1:0] commit_mask = {hd_commit_valid && hd_commit_slot, hd_commit_valid && !hd_commit_slot};

  always_ff @(posedge clk) begin
    if (!rst_n) committed <= 2'b00;
    else committed <= (committed | commit_mask) & ~leave_mask;
  end

  // Output handshake
  nrv_hs_checker #(
      .WIDTH(`NRV_HD_W + 1 + `NRV_CBR_W)
  ) u_hd_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_hd_valid),
      .ready(m_hd_ready),
      .data ({m_hd_data, m_hd_last, m_hd_result})
  );

  a_valid_in_reset :
  assert property (@(posedge clk) !rst_n |=> !m_hd_valid);

  // One commit per slot use, and no write into a committed slot
  a_one_commit :
  assert property (@(posedge clk) disable iff (!rst_n) hd_commit_valid |-> !committed[hd_commit_slot]);
  a_no_write_after_commit :
  assert property (@(posedge clk) disable iff (!rst_n) hd_wr_en |-> !committed[hd_wr_slot]);
  a_last_once :
  assert property (@(posedge clk) disable iff (!rst_n) leave_last |-> committed[out_slot]);
  a_beat_committed :
  assert property (@(posedge clk) disable iff (!rst_n) m_hd_valid |-> committed[out_slot]);

  // Slot state
  a_committed_busy :
  assert property (@(posedge clk) disable iff (!rst_n) committed[0] |-> !slot_free[0]);
  a_committed_busy1 :
  assert property (@(posedge clk) disable iff (!rst_n) committed[1] |-> !slot_free[1]);
  a_write_claims :
  assert property (@(posedge clk) disable iff (!rst_n) hd_wr_en |=> !slot_free[$past(hd_wr_slot)]);
  a_order_bound :
  assert property (@(posedge clk) disable iff (!rst_n) order_count <= 2'd2);

  // Column queue
  a_queue_space :
  assert property (@(posedge clk) disable iff (!rst_n) queue_push |-> queue_ready);

endmodule

bind nrv_dec_output nrv_dec_output_sva u_dec_output_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .hd_wr_en       (hd_wr_en),
    .hd_wr_slot     (hd_wr_slot),
    .hd_commit_valid(hd_commit_valid),
    .hd_commit_slot (hd_commit_slot),
    .m_hd_valid     (m_hd_valid),
    .m_hd_ready     (m_hd_ready),
    .m_hd_last      (m_hd_last),
    .m_hd_data      (m_hd_data),
    .m_hd_result    (m_hd_result),
    .slot_free      (slot_free),
    .out_slot       (out_slot_reg),
    .order_count    (order_count_reg),
    .queue_push     (rotate_valid_reg[2]),
    .queue_ready    (queue_ready)
);
