// DMA write channel checker

module nrv_dma_wr_chan_sva (
    input logic clk,
    input logic rst_n,
    input logic wr_valid,
    input logic wr_ready,
    input logic wr_last,
    input logic last_in,
    input logic b_valid,
    input logic flag_valid,
    input logic land_ok,
    input logic resp_ok
);

  // Client framing matches the request length
  a_wr_last_match :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid && wr_ready |-> wr_last == last_in);

  // Every response belongs to an issued burst
  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) b_valid |-> flag_valid);

  a_buffer_ok :
  assert property (@(posedge clk) disable iff (!rst_n) land_ok);

  // A request response always finds room
  a_resp_room :
  assert property (@(posedge clk) disable iff (!rst_n) resp_ok);

endmodule

bind nrv_dma_wr_chan nrv_dma_wr_chan_sva u_wr_chan_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .wr_valid  (wr_valid),
    .wr_ready  (wr_ready),
    .wr_last   (wr_last),
    .last_in   (last_in),
    .b_valid   (b_valid),
    .flag_valid(flag_valid),
    .land_ok   (!produce || buf_ready),
    .resp_ok   (!resp_push || resp_space)
);
