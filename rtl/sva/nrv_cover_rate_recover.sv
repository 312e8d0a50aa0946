// Rate recovery cover points

`include "nrv_defs.vh"

module nrv_cover_rate_recover (
    input logic       clk,
    input logic       rst_n,
    input logic       s_cmd_valid,
    input logic       s_cmd_ready,
    input logic       s_cmd_drop,
    input logic [3:0] qm,
    input logic [1:0] rv,
    input logic       walk_go,
    input logic       segment_to_gap,
    input logic       segment_hit,
    input logic       segment_last,
    input logic       access_valid0_reg,
    input logic       access_valid1_reg,
    input logic       forward_hit0,
    input logic       forward_hit1
);

  wire cmd_take = s_cmd_valid && s_cmd_ready && !s_cmd_drop;

  // Split a gathered run at the filler gap and at the Ncb wrap
  cover_filler_gap_flush :
  cover property (@(posedge clk) disable iff (!rst_n) walk_go && segment_hit && segment_to_gap && !segment_last);
  cover_ncb_wrap_flush :
  cover property (@(posedge clk) disable iff (!rst_n) walk_go && segment_hit && !segment_to_gap && !segment_last);

  // Forward a pending soft-buffer write into the next update of that word
  cover_rmw_forward_bank0 :
  cover property (@(posedge clk) disable iff (!rst_n) access_valid0_reg && forward_hit0);
  cover_rmw_forward_bank1 :
  cover property (@(posedge clk) disable iff (!rst_n) access_valid1_reg && forward_hit1);

  // Modulation orders
  cover_qm1 :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_take && qm == 4'd1);
  cover_qm2 :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_take && qm == 4'd2);
  cover_qm4 :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_take && qm == 4'd4);
  cover_qm6 :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_take && qm == 4'd6);
  cover_qm8 :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_take && qm == 4'd8);

  // Redundancy versions
  cover_rv0 :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_take && rv == 2'd0);
  cover_rv1 :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_take && rv == 2'd1);
  cover_rv2 :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_take && rv == 2'd2);
  cover_rv3 :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_take && rv == 2'd3);

endmodule

bind nrv_rate_recover nrv_cover_rate_recover u_cover_rate_recover (
    .clk              (clk),
    .rst_n            (rst_n),
    .s_cmd_valid      (s_cmd_valid),
    .s_cmd_ready      (s_cmd_ready),
    .s_cmd_drop       (s_cmd_drop),
    .qm               (s_cmd_tbp[`NRV_TBP_QM]),
    .rv               (s_cmd_tbp[`NRV_TBP_RV]),
    .walk_go          (u_update.walk_go),
    .segment_to_gap   (u_update.segment_to_gap),
    .segment_hit      (u_update.segment_hit),
    .segment_last     (u_update.segment_last),
    .access_valid0_reg(u_update.access_valid0_reg),
    .access_valid1_reg(u_update.access_valid1_reg),
    .forward_hit0     (u_update.forward_hit0),
    .forward_hit1     (u_update.forward_hit1)
);
