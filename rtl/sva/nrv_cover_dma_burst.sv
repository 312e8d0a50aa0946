// DMA burst splitter cover points

module nrv_cover_dma_burst #(
    parameter BURST_W = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic             m_valid,
    input logic             m_grant,
    input logic             m_last,
    input logic [      5:0] page_beat,
    input logic [BURST_W:0] m_len
);

  // Split a request at a 4 KB boundary and continue it in the next page
  cover_page_split :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_valid && m_grant && !m_last && ({1'b0, page_beat} + 7'(m_len) == 7'd64));

endmodule

bind nrv_dma_burst nrv_cover_dma_burst #(
    .BURST_W(BURST_W)
) u_cover_dma_burst (
    .clk      (clk),
    .rst_n    (rst_n),
    .m_valid  (m_valid),
    .m_grant  (m_grant),
    .m_last   (m_last),
    .page_beat(m_addr[11:6]),
    .m_len    (m_len)
);
