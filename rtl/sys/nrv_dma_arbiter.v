// DMA channel arbiter

`include "nrv_defs.vh"

module nrv_dma_arbiter #(
    parameter BURST_W = 4,
    parameter MAX_OUT = 16,
    parameter OUT_AW  = 4
) (
    input wire clk,
    input wire rst_n,

    // Channel control
    output wire run,

    // Read channels
    input  wire [              3:0] rd_burst_valid,
    input  wire [            255:0] rd_burst_addr,
    input  wire [4*(BURST_W+1)-1:0] rd_burst_len,
    output wire [              3:0] rd_burst_grant,
    output wire [              3:0] land_valid,

    // Write channels
    input  wire [              3:0] wr_burst_valid,
    input  wire [            255:0] wr_burst_addr,
    input  wire [4*(BURST_W+1)-1:0] wr_burst_len,
    output wire [              3:0] wr_burst_grant,
    input  wire [              3:0] beat_valid,
    output wire [              3:0] beat_ready,
    input  wire [           2047:0] beat_data,
    input  wire [            255:0] beat_strb,
    output wire [              3:0] b_valid,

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
    input  wire                       m_axi_rlast,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready
);

  // The order FIFO level is left open
  /* verilator lint_off PINCONNECTEMPTY */

  localparam CLIENTS = 4;
  localparam DATA_W = 512;
  localparam ID_W = `NRV_AXI_ID_W;
  localparam LEN_W = BURST_W + 1;
  localparam ORDER_W = 2 + LEN_W;
  localparam [OUT_AW:0] OUT_LIMIT = MAX_OUT;

  // Round-robin pick after the last grant
  function [2:0] rr_pick;
    input [CLIENTS-1:0] request;
    input [1:0] last;
    reg [1:0] candidate;
    integer k;
    begin
      rr_pick = 3'b000;
      for (k = 1; k <= CLIENTS; k = k + 1) begin
        candidate = last + k[1:0];
        if (!rr_pick[2] && request[candidate]) rr_pick = {1'b1, candidate};
      end
    end
  endfunction

  // Hold every port closed until the first clock after reset
  reg run_reg;

  always @(posedge clk) begin
    if (!rst_n) run_reg <= 1'b0;
    else run_reg <= 1'b1;
  end

  assign run = run_reg;

  // Route read data and write responses by ID
  wire r_take = m_axi_rvalid && m_axi_rready;
  wire b_take = m_axi_bvalid && m_axi_bready;

  genvar c;
  generate
    for (c = 0; c < CLIENTS; c = c + 1) begin : g_route
      assign land_valid[c] = r_take && (m_axi_rid == c[ID_W-1:0]);
      assign b_valid[c]    = b_take && (m_axi_bid == c[ID_W-1:0]);
    end
  endgenerate

  // Read address channel
  reg             ar_valid_reg;
  reg  [ID_W-1:0] ar_id_reg;
  reg  [    63:0] ar_addr_reg;
  reg  [     7:0] ar_len_reg;
  reg  [     1:0] ar_last_reg;
  reg  [OUT_AW:0] rd_out_reg;

  wire            ar_free = !ar_valid_reg || m_axi_arready;
  wire            rd_room = (rd_out_reg < OUT_LIMIT);
  wire [     2:0] ar_pick = rr_pick(rd_burst_valid, ar_last_reg);
  wire            ar_load = run_reg && ar_free && rd_room && ar_pick[2];
  wire            r_done = r_take && m_axi_rlast;

  assign rd_burst_grant = ar_load ? (4'b0001 << ar_pick[1:0]) : 4'b0000;

  always @(posedge clk) begin
    if (!rst_n) begin
      ar_valid_reg <= 1'b0;
      ar_last_reg  <= 2'd0;
      rd_out_reg   <= {(OUT_AW + 1) {1'b0}};
    end else begin
      if (ar_load) begin
        ar_valid_reg <= 1'b1;
        ar_last_reg  <= ar_pick[1:0];
      end else if (m_axi_arready) begin
        ar_valid_reg <= 1'b0;
      end
      rd_out_reg <= rd_out_reg + {{OUT_AW{1'b0}}, ar_load} - {{OUT_AW{1'b0}}, r_done};
    end
  end

  always @(posedge clk) begin
    if (ar_load) begin
      ar_id_reg   <= {{(ID_W - 2) {1'b0}}, ar_pick[1:0]};
      ar_addr_reg <= rd_burst_addr[ar_pick[1:0]*64+:64];
      ar_len_reg  <= {{(8 - LEN_W) {1'b0}}, rd_burst_len[ar_pick[1:0]*LEN_W+:LEN_W]} - 8'd1;
    end
  end

  assign m_axi_arid    = ar_id_reg;
  assign m_axi_araddr  = ar_addr_reg;
  assign m_axi_arlen   = ar_len_reg;
  assign m_axi_arsize  = 3'd6;
  assign m_axi_arburst = 2'b01;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot  = 3'b000;
  assign m_axi_arvalid = ar_valid_reg;
  assign m_axi_rready  = run_reg;

  // Write address channel
  reg              aw_valid_reg;
  reg  [ ID_W-1:0] aw_id_reg;
  reg  [     63:0] aw_addr_reg;
  reg  [      7:0] aw_len_reg;
  reg  [      1:0] aw_last_reg;
  reg  [ OUT_AW:0] wr_out_reg;

  wire             order_ready;
  wire             aw_free = !aw_valid_reg || m_axi_awready;
  wire             wr_room = (wr_out_reg < OUT_LIMIT);
  wire [      2:0] aw_pick = rr_pick(wr_burst_valid, aw_last_reg);
  wire             aw_load = run_reg && aw_free && wr_room && order_ready && aw_pick[2];
  wire [LEN_W-1:0] aw_pick_len = wr_burst_len[aw_pick[1:0]*LEN_W+:LEN_W];

  assign wr_burst_grant = aw_load ? (4'b0001 << aw_pick[1:0]) : 4'b0000;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_valid_reg <= 1'b0;
      aw_last_reg  <= 2'd0;
      wr_out_reg   <= {(OUT_AW + 1) {1'b0}};
    end else begin
      if (aw_load) begin
        aw_valid_reg <= 1'b1;
        aw_last_reg  <= aw_pick[1:0];
      end else if (m_axi_awready) begin
        aw_valid_reg <= 1'b0;
      end
      wr_out_reg <= wr_out_reg + {{OUT_AW{1'b0}}, aw_load} - {{OUT_AW{1'b0}}, b_take};
    end
  end

  always @(posedge clk) begin
    if (aw_load) begin
      aw_id_reg   <= {{(ID_W - 2) {1'b0}}, aw_pick[1:0]};
      aw_addr_reg <= wr_burst_addr[aw_pick[1:0]*64+:64];
      aw_len_reg  <= {{(8 - LEN_W) {1'b0}}, aw_pick_len} - 8'd1;
    end
  end

  assign m_axi_awid    = aw_id_reg;
  assign m_axi_awaddr  = aw_addr_reg;
  assign m_axi_awlen   = aw_len_reg;
  assign m_axi_awsize  = 3'd6;
  assign m_axi_awburst = 2'b01;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_awvalid = aw_valid_reg;

  // Write data follows the address order
  wire             order_valid;
  wire [      1:0] order_client;
  wire [LEN_W-1:0] order_len;
  wire             order_pop;

  nrv_fifo #(
      .WIDTH (ORDER_W),
      .DEPTH (MAX_OUT),
      .ADDR_W(OUT_AW)
  ) u_order (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(aw_load),
      .s_ready(order_ready),
      .s_data ({aw_pick[1:0], aw_pick_len}),
      .m_valid(order_valid),
      .m_ready(order_pop),
      .m_data ({order_client, order_len}),
      .level  ()
  );

  reg               w_valid_reg;
  reg  [DATA_W-1:0] w_data_reg;
  reg  [      63:0] w_strb_reg;
  reg               w_last_reg;
  reg  [ LEN_W-1:0] w_cnt_reg;

  wire              w_free = !w_valid_reg || m_axi_wready;
  wire              w_load = order_valid && beat_valid[order_client] && w_free;
  wire              w_last = (w_cnt_reg == order_len - 1'b1);

  assign beat_ready = w_load ? (4'b0001 << order_client) : 4'b0000;
  assign order_pop  = w_load && w_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      w_valid_reg <= 1'b0;
      w_last_reg  <= 1'b0;
      w_cnt_reg   <= {LEN_W{1'b0}};
    end else begin
      if (w_free) begin
        w_valid_reg <= w_load;
        w_last_reg  <= w_last;
      end
      if (w_load) w_cnt_reg <= w_last ? {LEN_W{1'b0}} : w_cnt_reg + 1'b1;
    end
  end

  always @(posedge clk) begin
    if (w_load) begin
      w_data_reg <= beat_data[order_client*DATA_W+:DATA_W];
      w_strb_reg <= beat_strb[order_client*64+:64];
    end
  end

  assign m_axi_wdata  = w_data_reg;
  assign m_axi_wstrb  = w_strb_reg;
  assign m_axi_wlast  = w_last_reg;
  assign m_axi_wvalid = w_valid_reg;

  // Every response has room, because each client limits its open requests
  assign m_axi_bready = run_reg;

endmodule
