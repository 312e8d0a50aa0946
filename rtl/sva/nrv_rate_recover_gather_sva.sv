// Rate recovery gather checker

`include "nrv_defs.vh"

module nrv_rate_recover_gather_sva (
    input logic                clk,
    input logic                rst_n,
    input logic                gathering,
    input logic                window_current_valid_reg,
    input logic                window_next_valid_reg,
    input logic                extract,
    input logic [         6:0] extract_count,
    input logic [`NRV_E_W-1:0] block_left_reg,
    input logic                pending_valid_reg
);

  // Realignment window
  a_window_order :
  assert property (@(posedge clk) disable iff (!rst_n) window_next_valid_reg |-> window_current_valid_reg);
  a_extract_in_block :
  assert property (@(posedge clk) disable iff (!rst_n)
      extract |-> gathering && ({13'd0, extract_count} <= block_left_reg) && (extract_count != 0));

  // Runs are written only while a code block gathers
  a_pending_in_gather :
  assert property (@(posedge clk) disable iff (!rst_n) pending_valid_reg |-> gathering);

endmodule

bind nrv_rate_recover_gather nrv_rate_recover_gather_sva u_rate_recover_gather_sva (
    .clk                     (clk),
    .rst_n                   (rst_n),
    .gathering               (gathering),
    .window_current_valid_reg(window_current_valid_reg),
    .window_next_valid_reg   (window_next_valid_reg),
    .extract                 (extract),
    .extract_count           (extract_count),
    .block_left_reg          (block_left_reg),
    .pending_valid_reg       (pending_valid_reg)
);
