// DMA engine cover points

`include "nrv_defs.vh"

module nrv_cover_dma (
    input logic                     clk,
    input logic                     rst_n,
    input logic [`NRV_AXI_ID_W-1:0] m_axi_arid,
    input logic                     m_axi_arvalid,
    input logic                     m_axi_arready,
    input logic [`NRV_AXI_ID_W-1:0] m_axi_rid,
    input logic                     m_axi_rvalid,
    input logic                     m_axi_rready,
    input logic                     m_axi_rlast,
    input logic                     m_axi_rerr,
    input logic [`NRV_AXI_ID_W-1:0] m_axi_awid,
    input logic                     m_axi_awvalid,
    input logic                     m_axi_awready,
    input logic [`NRV_AXI_ID_W-1:0] m_axi_bid,
    input logic                     m_axi_bvalid,
    input logic                     m_axi_bready,
    input logic                     m_axi_berr
);

  localparam CLIENTS = 4;

  // Count the bursts of each client between address and last data or response
  logic [4:0] rd_count[0:CLIENTS-1];
  logic [4:0] wr_count[0:CLIENTS-1];

  always_ff @(posedge clk) begin
    for (int c = 0; c < CLIENTS; c++) begin
      if (!rst_n) begin
        rd_count[c] <= 5'd0;
        wr_count[c] <= 5'd0;
      end else begin
        rd_count[c] <= rd_count[c] + 5'(m_axi_arvalid && m_axi_arready && m_axi_arid == `NRV_AXI_ID_W'(c))
                       - 5'(m_axi_rvalid && m_axi_rready && m_axi_rlast && m_axi_rid == `NRV_AXI_ID_W'(c));
        wr_count[c] <= wr_count[c] + 5'(m_axi_awvalid && m_axi_awready && m_axi_awid == `NRV_AXI_ID_W'(c))
                       - 5'(m_axi_bvalid && m_axi_bready && m_axi_bid == `NRV_AXI_ID_W'(c));
      end
    end
  end

  // Sum the bursts in flight over the clients
  logic [6:0] rd_total;
  logic [6:0] wr_total;

  always_comb begin
    rd_total = 7'd0;
    wr_total = 7'd0;
    for (int c = 0; c < CLIENTS; c++) begin
      rd_total = rd_total + 7'(rd_count[c]);
      wr_total = wr_total + 7'(wr_count[c]);
    end
  end

  // Sixteen bursts in flight over all clients, the engine's limit
  cover_rd_16_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) rd_total == 7'd16);
  cover_wr_16_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) wr_total == 7'd16);

  // Sixteen bursts in flight for each client
  cover_rd0_16_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) rd_count[0] == 5'd16);
  cover_rd1_16_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) rd_count[1] == 5'd16);
  cover_rd2_16_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) rd_count[2] == 5'd16);
  cover_rd3_16_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) rd_count[3] == 5'd16);
  cover_wr0_16_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) wr_count[0] == 5'd16);
  cover_wr1_16_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) wr_count[1] == 5'd16);
  cover_wr2_16_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) wr_count[2] == 5'd16);
  cover_wr3_16_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) wr_count[3] == 5'd16);

  // SLVERR or DECERR on a burst of each client
  cover_rd0_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && m_axi_rready && m_axi_rid == `NRV_AXI_ID_W'(0) && m_axi_rerr);
  cover_rd1_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && m_axi_rready && m_axi_rid == `NRV_AXI_ID_W'(1) && m_axi_rerr);
  cover_rd2_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && m_axi_rready && m_axi_rid == `NRV_AXI_ID_W'(2) && m_axi_rerr);
  cover_rd3_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axi_rvalid && m_axi_rready && m_axi_rid == `NRV_AXI_ID_W'(3) && m_axi_rerr);
  cover_wr0_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && m_axi_bready && m_axi_bid == `NRV_AXI_ID_W'(0) && m_axi_berr);
  cover_wr1_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && m_axi_bready && m_axi_bid == `NRV_AXI_ID_W'(1) && m_axi_berr);
  cover_wr2_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && m_axi_bready && m_axi_bid == `NRV_AXI_ID_W'(2) && m_axi_berr);
  cover_wr3_error :
  cover property (@(posedge clk) disable iff (!rst_n)
      m_axi_bvalid && m_axi_bready && m_axi_bid == `NRV_AXI_ID_W'(3) && m_axi_berr);

endmodule

bind nrv_dma nrv_cover_dma u_cover_dma (
    .clk          (clk),
    .rst_n        (rst_n),
    .m_axi_arid   (m_axi_arid),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_rlast  (m_axi_rlast),
    .m_axi_rerr   (m_axi_rresp[1]),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_bid    (m_axi_bid),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_berr   (m_axi_bresp[1])
);
