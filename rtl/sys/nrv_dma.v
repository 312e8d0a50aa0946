// DMA engine

`include "nrv_defs.vh"

module nrv_dma #(
    parameter BURST_BEATS = 16,
    parameter BURST_W = 4,
    parameter LAND_DEPTH = 64,
    parameter LAND_AW = 6,
    parameter MAX_OUT = 16,
    parameter OUT_AW = 4
) (
    input wire clk,
    input wire rst_n,

    // Read clients
    input  wire [   3:0] rd_req_valid,
    output wire [   3:0] rd_req_ready,
    input  wire [ 255:0] rd_req_addr,
    input  wire [ 127:0] rd_req_len,
    output wire [   3:0] rd_valid,
    input  wire [   3:0] rd_ready,
    output wire [2047:0] rd_data,
    output wire [   3:0] rd_last,
    output wire [   7:0] rd_resp,

    // Write clients
    input  wire [   3:0] wr_req_valid,
    output wire [   3:0] wr_req_ready,
    input  wire [ 255:0] wr_req_addr,
    input  wire [ 127:0] wr_req_len,
    input  wire [   3:0] wr_valid,
    output wire [   3:0] wr_ready,
    input  wire [2047:0] wr_data,
    input  wire [   3:0] wr_last,
    output wire [   3:0] wr_resp_valid,
    input  wire [   3:0] wr_resp_ready,
    output wire [   7:0] wr_resp_code,

    // AXI4 manager
    output wire [  `NRV_AXI_ID_W-1:0] m_axi_awid,
    output wire [`NRV_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [                7:0] m_axi_awlen,
    output wire [                2:0] m_axi_awsize,
    output wire [                1:0] m_axi_awburst,
    output wire [                3:0] m_axi_awcache,
    output wire [                2:0] m_axi_awprot,
    output wire                       m_axi_awvalid,
    input  wire                       m_axi_awready,
    output wire [`NRV_AXI_DATA_W-1:0] m_axi_wdata,
    output wire [`NRV_AXI_STRB_W-1:0] m_axi_wstrb,
    output wire                       m_axi_wlast,
    output wire                       m_axi_wvalid,
    input  wire                       m_axi_wready,
    input  wire [  `NRV_AXI_ID_W-1:0] m_axi_bid,
    input  wire [                1:0] m_axi_bresp,
    input  wire                       m_axi_bvalid,
    output wire                       m_axi_bready,
    output wire [  `NRV_AXI_ID_W-1:0] m_axi_arid,
    output wire [`NRV_AXI_ADDR_W-1:0] m_axi_araddr,
    output wire [                7:0] m_axi_arlen,
    output wire [                2:0] m_axi_arsize,
    output wire [                1:0] m_axi_arburst,
    output wire [                3:0] m_axi_arcache,
    output wire [                2:0] m_axi_arprot,
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    input  wire [  `NRV_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`NRV_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    input  wire                       m_axi_rlast,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready
);

  localparam CLIENTS = 4;
  localparam DATA_W = 512;
  localparam LEN_W = BURST_W + 1;

  wire                     run;

  // Read channels
  wire [      CLIENTS-1:0] rd_burst_valid;
  wire [   CLIENTS*64-1:0] rd_burst_addr;
  wire [CLIENTS*LEN_W-1:0] rd_burst_len;
  wire [      CLIENTS-1:0] rd_burst_grant;
  wire [      CLIENTS-1:0] land_valid;

  genvar c;
  generate
    for (c = 0; c < CLIENTS; c = c + 1) begin : g_rd
      nrv_dma_rd_chan #(
          .BURST_BEATS(BURST_BEATS),
          .BURST_W    (BURST_W),
          .LAND_DEPTH (LAND_DEPTH),
          .LAND_AW    (LAND_AW)
      ) u_chan (
          .clk        (clk),
          .rst_n      (rst_n),
          .run        (run),
          .req_valid  (rd_req_valid[c]),
          .req_ready  (rd_req_ready[c]),
          .req_addr   (rd_req_addr[c*64+:64]),
          .req_len    (rd_req_len[c*32+:32]),
          .rd_valid   (rd_valid[c]),
          .rd_ready   (rd_ready[c]),
          .rd_data    (rd_data[c*DATA_W+:DATA_W]),
          .rd_last    (rd_last[c]),
          .rd_resp    (rd_resp[c*2+:2]),
          .burst_valid(rd_burst_valid[c]),
          .burst_addr (rd_burst_addr[c*64+:64]),
          .burst_len  (rd_burst_len[c*LEN_W+:LEN_W]),
          .burst_grant(rd_burst_grant[c]),
          .land_valid (land_valid[c]),
          .land_data  (m_axi_rdata),
          .land_resp  (m_axi_rresp)
      );
    end
  endgenerate

  // Write channels
  wire [       CLIENTS-1:0] wr_burst_valid;
  wire [    CLIENTS*64-1:0] wr_burst_addr;
  wire [ CLIENTS*LEN_W-1:0] wr_burst_len;
  wire [       CLIENTS-1:0] wr_burst_grant;
  wire [       CLIENTS-1:0] beat_valid;
  wire [       CLIENTS-1:0] beat_ready;
  wire [CLIENTS*DATA_W-1:0] beat_data;
  wire [    CLIENTS*64-1:0] beat_strb;
  wire [       CLIENTS-1:0] b_valid;

  generate
    for (c = 0; c < CLIENTS; c = c + 1) begin : g_wr
      nrv_dma_wr_chan #(
          .BURST_BEATS(BURST_BEATS),
          .BURST_W    (BURST_W),
          .BUF_DEPTH  (LAND_DEPTH),
          .BUF_AW     (LAND_AW),
          .MAX_OUT    (MAX_OUT),
          .OUT_AW     (OUT_AW)
      ) u_chan (
          .clk          (clk),
          .rst_n        (rst_n),
          .run          (run),
          .req_valid    (wr_req_valid[c]),
          .req_ready    (wr_req_ready[c]),
          .req_addr     (wr_req_addr[c*64+:64]),
          .req_len      (wr_req_len[c*32+:32]),
          .wr_valid     (wr_valid[c]),
          .wr_ready     (wr_ready[c]),
          .wr_data      (wr_data[c*DATA_W+:DATA_W]),
          .wr_last      (wr_last[c]),
          .wr_resp_valid(wr_resp_valid[c]),
          .wr_resp_ready(wr_resp_ready[c]),
          .wr_resp_code (wr_resp_code[c*2+:2]),
          .burst_valid  (wr_burst_valid[c]),
          .burst_addr   (wr_burst_addr[c*64+:64]),
          .burst_len    (wr_burst_len[c*LEN_W+:LEN_W]),
          .burst_grant  (wr_burst_grant[c]),
          .beat_valid   (beat_valid[c]),
          .beat_ready   (beat_ready[c]),
          .beat_data    (beat_data[c*DATA_W+:DATA_W]),
          .beat_strb    (beat_strb[c*64+:64]),
          .b_valid      (b_valid[c]),
          .b_resp       (m_axi_bresp)
      );
    end
  endgenerate

  // Burst arbitration and the AXI channels
  nrv_dma_arbiter #(
      .BURST_W(BURST_W),
      .MAX_OUT(MAX_OUT),
      .OUT_AW (OUT_AW)
  ) u_arbiter (
      .clk           (clk),
      .rst_n         (rst_n),
      .run           (run),
      .rd_burst_valid(rd_burst_valid),
      .rd_burst_addr (rd_burst_addr),
      .rd_burst_len  (rd_burst_len),
      .rd_burst_grant(rd_burst_grant),
      .land_valid    (land_valid),
      .wr_burst_valid(wr_burst_valid),
      .wr_burst_addr (wr_burst_addr),
      .wr_burst_len  (wr_burst_len),
      .wr_burst_grant(wr_burst_grant),
      .beat_valid    (beat_valid),
      .beat_ready    (beat_ready),
      .beat_data     (beat_data),
      .beat_strb     (beat_strb),
      .b_valid       (b_valid),
      .m_axi_awid    (m_axi_awid),
      .m_axi_awaddr  (m_axi_awaddr),
      .m_axi_awlen   (m_axi_awlen),
      .m_axi_awsize  (m_axi_awsize),
      .m_axi_awburst (m_axi_awburst),
      .m_axi_awcache (m_axi_awcache),
      .m_axi_awprot  (m_axi_awprot),
      .m_axi_awvalid (m_axi_awvalid),
      .m_axi_awready (m_axi_awready),
      .m_axi_wdata   (m_axi_wdata),
      .m_axi_wstrb   (m_axi_wstrb),
      .m_axi_wlast   (m_axi_wlast),
      .m_axi_wvalid  (m_axi_wvalid),
      .m_axi_wready  (m_axi_wready),
      .m_axi_bid     (m_axi_bid),
      .m_axi_bvalid  (m_axi_bvalid),
      .m_axi_bready  (m_axi_bready),
      .m_axi_arid    (m_axi_arid),
      .m_axi_araddr  (m_axi_araddr),
      .m_axi_arlen   (m_axi_arlen),
      .m_axi_arsize  (m_axi_arsize),
      .m_axi_arburst (m_axi_arburst),
      .m_axi_arcache (m_axi_arcache),
      .m_axi_arprot  (m_axi_arprot),
      .m_axi_arvalid (m_axi_arvalid),
      .m_axi_arready (m_axi_arready),
      .m_axi_rid     (m_axi_rid),
      .m_axi_rlast   (m_axi_rlast),
      .m_axi_rvalid  (m_axi_rvalid),
      .m_axi_rready  (m_axi_rready)
  );

endmodule
