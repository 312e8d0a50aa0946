// FIFO checker

module nrv_fifo_sva #(
    parameter DEPTH = 4,
    parameter ADDR_W = 2
) (
    input logic          clk,
    input logic          rst_n,
    /* verilator lint_off UNUSEDSIGNAL */
    // Bound for completeness of the port list; no property needs it
    input logic          s_valid,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic          s_ready,
    input logic          m_valid,
    input logic          m_ready,
    input logic [ADDR_W:0] level
);

  a_level_bound :
  assert property (@(posedge clk) disable iff (!rst_n) level <= DEPTH);
  a_empty_no_valid :
  assert property (@(posedge clk) disable iff (!rst_n) (level == 0) |-> !m_valid);
  a_full_no_ready :
  assert property (@(posedge clk) disable iff (!rst_n) (level == DEPTH) |-> !s_ready);
  a_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready |=> m_valid);

endmodule

bind nrv_fifo nrv_fifo_sva #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_fifo_sva (
    .clk    (clk),
    .rst_n  (rst_n),
    .s_valid(s_valid),
    .s_ready(s_ready),
    .m_valid(m_valid),
    .m_ready(m_ready),
    .level  (level)
);
