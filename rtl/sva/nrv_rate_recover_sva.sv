// Rate recovery checker

`include "nrv_defs.vh"

module nrv_rate_recover_sva #(
    parameter BANK_DEPTH = 198
) (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       s_cmd_valid,
    input logic                       s_cmd_ready,
    input logic [     `NRV_TBP_W-1:0] s_cmd_tbp,
    input logic [     `NRV_CBP_W-1:0] s_cmd_cbp,
    input logic [       `NRV_E_W-1:0] s_cmd_e,
    input logic                       s_cmd_drop,
    input logic                       s_soft_valid,
    input logic                       s_soft_ready,
    input logic [`NRV_AXI_DATA_W-1:0] s_soft_data,
    input logic                       m_sbuf_valid,
    input logic                       m_sbuf_ready,
    input logic                       m_sbuf_header,
    input logic [  64*`NRV_SUM_W-1:0] m_sbuf_data,
    input logic                       m_sbuf_last,
    input logic [                1:0] state_reg,
    input logic                       take_cmd,
    input logic                       window_current_valid_reg,
    input logic                       window_next_valid_reg,
    input logic                       extract,
    input logic [                6:0] extract_count,
    input logic [       `NRV_E_W-1:0] block_left_reg,
    input logic                       pending_valid_reg,
    input logic                       walk_go,
    input logic                       walk_first_reg,
    input logic [                6:0] walk_left_reg,
    input logic [                6:0] segment_length,
    input logic [                2:0] walk_row_reg,
    input logic [                3:0] block_qm_reg,
    input logic [       `NRV_N_W-1:0] segment_position,
    input logic [       `NRV_N_W-1:0] block_ncb_reg,
    input logic [       `NRV_N_W-1:0] block_gap_start_reg,
    input logic [       `NRV_N_W-1:0] block_gap_end_reg,
    input logic                       block_has_fill_reg,
    input logic                       drain_inflight_reg,
    input logic                       drain_fifo_ready,
    input logic [     BANK_DEPTH-1:0] written0_reg,
    input logic [     BANK_DEPTH-1:0] written1_reg,
    input logic                       issue_valid_reg,
    input logic                       access_valid0_reg,
    input logic                       access_valid1_reg
);

  localparam [1:0] ST_GATHER = 2'd1;
  localparam [1:0] ST_HEADER = 2'd2;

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

  // No transfer while in reset or in the cycle it ends
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !s_cmd_ready && !s_soft_ready && !m_sbuf_valid);

  // Realignment window
  a_window_order :
  assert property (@(posedge clk) disable iff (!rst_n) window_next_valid_reg |-> window_current_valid_reg);
  a_extract_in_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      extract |-> (state_reg == ST_GATHER) && ({13'd0, extract_count} <= block_left_reg) && (extract_count != 0));

  // Runs are written only while a code block gathers
  a_pending_in_gather :
  assert property (@(posedge clk) disable iff (!rst_n) pending_valid_reg |-> state_reg == ST_GATHER);
  a_walk_row :
  assert property (@(posedge clk) disable iff (!rst_n) walk_go |-> {1'b0, walk_row_reg} < block_qm_reg);
  a_segment_length :
  assert property (@(posedge clk) disable iff (!rst_n) walk_go |-> (segment_length != 0) && (segment_length <= 7'd64));
  a_segment_left :
  assert property (@(posedge clk) disable iff (!rst_n) walk_go && !walk_first_reg |-> walk_left_reg != 0);

  // A segment starts inside the buffer and never on a filler position
  a_segment_position :
  assert property (@(posedge clk) disable iff (!rst_n)
      walk_go |-> (segment_position < block_ncb_reg) &&
                  !(block_has_fill_reg && segment_position >= block_gap_start_reg && segment_position < block_gap_end_reg));

  // The soft buffer is cleared lazily at the start of each code block
  a_lazy_clear :
  assert property (@(posedge clk) disable iff (!rst_n) take_cmd |=> written0_reg == '0 && written1_reg == '0);
  a_take_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_cmd |-> !pending_valid_reg && !issue_valid_reg && !access_valid0_reg && !access_valid1_reg);

  // Drain reads only have room in the output FIFO
  a_drain_room :
  assert property (@(posedge clk) disable iff (!rst_n) drain_inflight_reg |-> drain_fifo_ready);
  a_header_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_sbuf_valid && m_sbuf_header |-> state_reg == ST_HEADER);

endmodule

bind nrv_rate_recover nrv_rate_recover_sva #(
    .BANK_DEPTH(BANK_DEPTH)
) u_rate_recover_sva (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .s_cmd_valid             (s_cmd_valid),
    .s_cmd_ready             (s_cmd_ready),
    .s_cmd_tbp               (s_cmd_tbp),
    .s_cmd_cbp               (s_cmd_cbp),
    .s_cmd_e                 (s_cmd_e),
    .s_cmd_drop              (s_cmd_drop),
    .s_soft_valid            (s_soft_valid),
    .s_soft_ready            (s_soft_ready),
    .s_soft_data             (s_soft_data),
    .m_sbuf_valid            (m_sbuf_valid),
    .m_sbuf_ready            (m_sbuf_ready),
    .m_sbuf_header           (m_sbuf_header),
    .m_sbuf_data             (m_sbuf_data),
    .m_sbuf_last             (m_sbuf_last),
    .state_reg               (state_reg),
    .take_cmd                (take_cmd),
    .window_current_valid_reg(window_current_valid_reg),
    .window_next_valid_reg   (window_next_valid_reg),
    .extract                 (extract),
    .extract_count           (extract_count),
    .block_left_reg          (block_left_reg),
    .pending_valid_reg       (pending_valid_reg),
    .walk_go                 (walk_go),
    .walk_first_reg          (walk_first_reg),
    .walk_left_reg           (walk_left_reg),
    .segment_length          (segment_length),
    .walk_row_reg            (walk_row_reg),
    .block_qm_reg            (block_qm_reg),
    .segment_position        (segment_position),
    .block_ncb_reg           (block_ncb_reg),
    .block_gap_start_reg     (block_gap_start_reg),
    .block_gap_end_reg       (block_gap_end_reg),
    .block_has_fill_reg      (block_has_fill_reg),
    .drain_inflight_reg      (drain_inflight_reg),
    .drain_fifo_ready        (drain_fifo_ready),
    .written0_reg            (written0_reg),
    .written1_reg            (written1_reg),
    .issue_valid_reg         (issue_valid_reg),
    .access_valid0_reg       (access_valid0_reg),
    .access_valid1_reg       (access_valid1_reg)
);
