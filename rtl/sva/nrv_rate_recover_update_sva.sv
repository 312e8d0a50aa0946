// Rate recovery update checker

`include "nrv_defs.vh"

module nrv_rate_recover_update_sva #(
    parameter BANK_DEPTH = 198
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  take_cmd,
    input logic                  pending_valid,
    input logic                  walk_go,
    input logic                  walk_first_reg,
    input logic [           6:0] walk_left_reg,
    input logic [           6:0] segment_length,
    input logic [           2:0] walk_row_reg,
    input logic [           3:0] block_qm,
    input logic [  `NRV_N_W-1:0] segment_position,
    input logic [  `NRV_N_W-1:0] block_ncb_reg,
    input logic [  `NRV_N_W-1:0] block_gap_start_reg,
    input logic [  `NRV_N_W-1:0] block_gap_end_reg,
    input logic                  block_has_fill_reg,
    input logic [BANK_DEPTH-1:0] written0_reg,
    input logic [BANK_DEPTH-1:0] written1_reg,
    input logic                  issue_valid_reg,
    input logic                  access_valid0_reg,
    input logic                  access_valid1_reg
);

  // Walker segments
  a_walk_row :
  assert property (@(posedge clk) disable iff (!rst_n) walk_go |-> {1'b0, walk_row_reg} < block_qm);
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
      take_cmd |-> !pending_valid && !issue_valid_reg && !access_valid0_reg && !access_valid1_reg);

endmodule

bind nrv_rate_recover_update nrv_rate_recover_update_sva #(
    .BANK_DEPTH(BANK_DEPTH)
) u_rate_recover_update_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .take_cmd           (take_cmd),
    .pending_valid      (pending_valid),
    .walk_go            (walk_go),
    .walk_first_reg     (walk_first_reg),
    .walk_left_reg      (walk_left_reg),
    .segment_length     (segment_length),
    .walk_row_reg       (walk_row_reg),
    .block_qm           (block_qm),
    .segment_position   (segment_position),
    .block_ncb_reg      (block_ncb_reg),
    .block_gap_start_reg(block_gap_start_reg),
    .block_gap_end_reg  (block_gap_end_reg),
    .block_has_fill_reg (block_has_fill_reg),
    .written0_reg       (written0_reg),
    .written1_reg       (written1_reg),
    .issue_valid_reg    (issue_valid_reg),
    .access_valid0_reg  (access_valid0_reg),
    .access_valid1_reg  (access_valid1_reg)
);
