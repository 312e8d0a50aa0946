// Command FIFO cover points

module nrv_cover_cmd_fifo (
    input logic       clk,
    input logic       rst_n,
    input logic       push,
    input logic       drop,
    input logic       ctrl_abort,
    input logic       ctrl_flush,
    input logic       m_valid,
    input logic       m_ready,
    input logic [4:0] count,
    input logic       flush_open
);

  // Push into a full command FIFO
  cover_cmd_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) push && drop);

  // CMD_CTRL written in the cycle the head leaves, with more commands behind it
  cover_cmd_fifo_ctrl_pop :
  cover property (@(posedge clk) disable iff (!rst_n)
      (ctrl_abort || ctrl_flush) && m_valid && m_ready && count > 5'd1);

  // Abort written while commands of an earlier flush are still held
  cover_cmd_fifo_abort_after_flush :
  cover property (@(posedge clk) disable iff (!rst_n) ctrl_abort && flush_open);

endmodule

bind nrv_cmd_fifo nrv_cover_cmd_fifo u_cover_cmd_fifo (
    .clk       (clk),
    .rst_n     (rst_n),
    .push      (push),
    .drop      (drop),
    .ctrl_abort(ctrl_abort),
    .ctrl_flush(ctrl_flush),
    .m_valid   (m_valid),
    .m_ready   (m_ready),
    .count     (count_reg),
    .flush_open(flush_open)
);
