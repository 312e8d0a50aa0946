// DMA read channel checker

module nrv_dma_rd_chan_sva (
    input logic clk,
    input logic rst_n,
    input logic land_valid,
    input logic land_ready
);

  // Landing space was reserved for every beat
  a_land_space :
  assert property (@(posedge clk) disable iff (!rst_n) land_valid |-> land_ready);

endmodule

bind nrv_dma_rd_chan nrv_dma_rd_chan_sva u_rd_chan_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .land_valid(land_valid),
    .land_ready(u_land.s_ready)
);
