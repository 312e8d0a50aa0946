// Rate recovery drain checker

module nrv_rate_recover_drain_sva (
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] state_reg,
    input logic       drain_inflight_reg,
    input logic       drain_fifo_ready,
    input logic       m_sbuf_valid,
    input logic       m_sbuf_header
);

  localparam [1:0] ST_HEADER = 2'd2;

  // Drain reads only have room in the output FIFO
  a_drain_room :
  assert property (@(posedge clk) disable iff (!rst_n) drain_inflight_reg |-> drain_fifo_ready);
  a_header_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_sbuf_valid && m_sbuf_header |-> state_reg == ST_HEADER);

endmodule

bind nrv_rate_recover_drain nrv_rate_recover_drain_sva u_rate_recover_drain_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .state_reg         (state_reg),
    .drain_inflight_reg(drain_inflight_reg),
    .drain_fifo_ready  (drain_fifo_ready),
    .m_sbuf_valid      (m_sbuf_valid),
    .m_sbuf_header     (m_sbuf_header)
);
