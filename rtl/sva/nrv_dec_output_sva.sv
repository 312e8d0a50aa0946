// Decoder hard-decision output checker

`include "nrv_defs.vh"

module nrv_dec_output_sva (
    input logic                  clk,
    input logic                  rst_n,
    input logic [           1:0] hd_wr_en,
    input logic [           1:0] hd_wr_slot,
    input logic [           1:0] hd_commit_valid,
    input logic [           1:0] hd_commit_slot,
    input logic                  load_push,
    input logic                  load_half,
    input logic                  m_hd_valid,
    input logic                  m_hd_ready,
    input logic                  m_hd_last,
    input logic [ `NRV_HD_W-1:0] m_hd_data,
    input logic [`NRV_CBR_W-1:0] m_hd_result,
    input logic                  m_hd_half,
    input logic [           3:0] slot_free,
    input logic                  out_slot,
    input logic                  out_half,
    input logic [           3:0] order_count,
    input logic                  load_ready,
    input logic                  queue_push,
    input logic                  queue_ready
);

  localparam LOAD_DEPTH = 8;

  // Track committed slots independently of the design, slot s of half h at bit 2*h+s
  logic [3:0] committed;
  wire leave_last = m_hd_valid && m_hd_ready && m_hd_last;
  wire [1:0] leave_index = {out_half, out_slot};
  wire [3:0] leave_mask = leave_last ? (4'b0001 << leave_index) : 4'b0000;
  logic [3:0] commit_mask;

  always_comb begin
    commit_mask = 4'b0000;
    for (int h = 0; h < 2; h++) begin
      if (hd_commit_valid[h]) commit_mask[2*h+hd_commit_slot[h]] = 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) committed <= 4'b0000;
    else committed <= (committed | commit_mask) & ~leave_mask;
  end

  // Shadow of the load order, and code blocks loaded per half that have not left
  logic [LOAD_DEPTH-1:0] shadow_half;
  logic [2:0] shadow_head;
  logic [2:0] shadow_tail;
  logic [2:0] pending[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_head <= 3'd0;
      shadow_tail <= 3'd0;
      pending     <= '{default: '0};
    end else begin
      if (load_push) begin
        shadow_half[shadow_tail] <= load_half;
        shadow_tail <= shadow_tail + 3'd1;
      end
      if (leave_last) shadow_head <= shadow_head + 3'd1;
      for (int h = 0; h < 2; h++) begin
        pending[h] <= pending[h] + 3'(load_push && (load_half == 1'(h))) - 3'(leave_last && (out_half == 1'(h)));
      end
    end
  end

  // Output handshake
  nrv_hs_checker #(
      .WIDTH(`NRV_HD_W + 2 + `NRV_CBR_W)
  ) u_hd_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_hd_valid),
      .ready(m_hd_ready),
      .data ({m_hd_data, m_hd_last, m_hd_half, m_hd_result})
  );

  a_valid_in_reset :
  assert property (@(posedge clk) !rst_n |=> !m_hd_valid);
  a_half_on_beat :
  assert property (@(posedge clk) disable iff (!rst_n) m_hd_valid |-> m_hd_half == out_half);

  // One commit per slot use, and no write into a committed slot
  a_one_commit_a :
  assert property (@(posedge clk) disable iff (!rst_n) hd_commit_valid[0] |-> !committed[{
    1'b0, hd_commit_slot[0]
  }]);
  a_one_commit_b :
  assert property (@(posedge clk) disable iff (!rst_n) hd_commit_valid[1] |-> !committed[{
    1'b1, hd_commit_slot[1]
  }]);
  a_no_write_after_commit_a :
  assert property (@(posedge clk) disable iff (!rst_n) hd_wr_en[0] |-> !committed[{
    1'b0, hd_wr_slot[0]
  }]);
  a_no_write_after_commit_b :
  assert property (@(posedge clk) disable iff (!rst_n) hd_wr_en[1] |-> !committed[{
    1'b1, hd_wr_slot[1]
  }]);
  a_last_once :
  assert property (@(posedge clk) disable iff (!rst_n) leave_last |-> committed[leave_index]);
  a_beat_committed :
  assert property (@(posedge clk) disable iff (!rst_n) m_hd_valid |-> committed[leave_index]);

  // Slot state
  a_committed_busy :
  assert property (@(posedge clk) disable iff (!rst_n) (committed & slot_free) == 4'b0000);
  a_write_claims_a :
  assert property (@(posedge clk) disable iff (!rst_n) hd_wr_en[0] |=> !slot_free[{
    1'b0, $past(hd_wr_slot[0])
  }]);
  a_write_claims_b :
  assert property (@(posedge clk) disable iff (!rst_n) hd_wr_en[1] |=> !slot_free[{
    1'b1, $past(hd_wr_slot[1])
  }]);
  a_order_bound :
  assert property (@(posedge clk) disable iff (!rst_n) order_count[1:0] <= 2'd2 && order_count[3:2] <= 2'd2);

  // Every committed code block was loaded, and blocks leave in load order
  a_commit_loaded_a :
  assert property (@(posedge clk) disable iff (!rst_n) 3'(committed[0]) + 3'(committed[1]) <= pending[0]);
  a_commit_loaded_b :
  assert property (@(posedge clk) disable iff (!rst_n) 3'(committed[2]) + 3'(committed[3]) <= pending[1]);
  a_leave_in_load_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      leave_last |-> shadow_head != shadow_tail && out_half == shadow_half[shadow_head]);

  // A half holds its input buffer and two slots at most, which sizes the load-order queue
  a_half_blocks :
  assert property (@(posedge clk) disable iff (!rst_n) pending[0] <= 3'd3 && pending[1] <= 3'd3);
  a_load_room :
  assert property (@(posedge clk) disable iff (!rst_n) load_push |-> load_ready);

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
    .load_push      (load_push),
    .load_half      (load_half),
    .m_hd_valid     (m_hd_valid),
    .m_hd_ready     (m_hd_ready),
    .m_hd_last      (m_hd_last),
    .m_hd_data      (m_hd_data),
    .m_hd_result    (m_hd_result),
    .m_hd_half      (m_hd_half),
    .slot_free      (slot_free),
    .out_slot       (out_slot_reg),
    .out_half       (out_half_reg),
    .order_count    (order_count),
    .load_ready     (load_order_ready),
    .queue_push     (rotate_valid_reg[2]),
    .queue_ready    (queue_ready)
);
