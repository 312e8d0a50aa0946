// DMA engine checker

`include "nrv_defs.vh"

module nrv_dma_sva #(
    parameter MAX_OUT = 16,
    parameter ID_W = 4
) (
    input logic             clk,
    input logic             rst_n,
    input logic [      3:0] rd_req_valid,
    input logic [      3:0] rd_req_ready,
    input logic [ 4*64-1:0] rd_req_addr,
    input logic [ 4*32-1:0] rd_req_len,
    input logic [      3:0] rd_valid,
    input logic [      3:0] rd_ready,
    input logic [4*512-1:0] rd_data,
    input logic [      3:0] rd_last,
    input logic [      7:0] rd_resp,
    input logic [      3:0] wr_req_valid,
    input logic [      3:0] wr_req_ready,
    input logic [      3:0] wr_resp_valid,
    input logic [      3:0] wr_resp_ready,
    input logic [      7:0] wr_resp_code,
    input logic [ ID_W-1:0] m_axi_awid,
    input logic [     63:0] m_axi_awaddr,
    input logic [      7:0] m_axi_awlen,
    input logic             m_axi_awvalid,
    input logic             m_axi_awready,
    input logic [    511:0] m_axi_wdata,
    input logic [     63:0] m_axi_wstrb,
    input logic             m_axi_wlast,
    input logic             m_axi_wvalid,
    input logic             m_axi_wready,
    input logic [ ID_W-1:0] m_axi_bid,
    input logic [      1:0] m_axi_bresp,
    input logic             m_axi_bvalid,
    input logic             m_axi_bready,
    input logic [ ID_W-1:0] m_axi_arid,
    input logic [     63:0] m_axi_araddr,
    input logic [      7:0] m_axi_arlen,
    input logic             m_axi_arvalid,
    input logic             m_axi_arready,
    input logic [ ID_W-1:0] m_axi_rid,
    input logic [    511:0] m_axi_rdata,
    input logic [      1:0] m_axi_rresp,
    input logic             m_axi_rvalid,
    input logic             m_axi_rready,
    input logic             m_axi_rlast
);

  // AXI channels hold their payload
  nrv_hs_checker #(
      .WIDTH(ID_W + 64 + 8)
  ) u_ar_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axi_arvalid),
      .ready(m_axi_arready),
      .data ({m_axi_arid, m_axi_araddr, m_axi_arlen})
  );

  nrv_hs_checker #(
      .WIDTH(ID_W + 64 + 8)
  ) u_aw_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axi_awvalid),
      .ready(m_axi_awready),
      .data ({m_axi_awid, m_axi_awaddr, m_axi_awlen})
  );

  nrv_hs_checker #(
      .WIDTH(512 + 64 + 1)
  ) u_w_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axi_wvalid),
      .ready(m_axi_wready),
      .data ({m_axi_wdata, m_axi_wstrb, m_axi_wlast})
  );

  // Subordinate channels are checked as a protocol monitor
  nrv_hs_checker #(
      .WIDTH(ID_W + 512 + 2 + 1)
  ) u_r_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axi_rvalid),
      .ready(m_axi_rready),
      .data ({m_axi_rid, m_axi_rdata, m_axi_rresp, m_axi_rlast})
  );

  nrv_hs_checker #(
      .WIDTH(ID_W + 2)
  ) u_b_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axi_bvalid),
      .ready(m_axi_bready),
      .data ({m_axi_bid, m_axi_bresp})
  );

  // Client outputs hold their payload
  genvar c;
  generate
    for (c = 0; c < 4; c = c + 1) begin : g_client
      nrv_hs_checker #(
          .WIDTH(512 + 3)
      ) u_rd_hs (
          .clk  (clk),
          .rst_n(rst_n),
          .valid(rd_valid[c]),
          .ready(rd_ready[c]),
          .data ({rd_data[c*512+:512], rd_last[c], rd_resp[c*2+:2]})
      );

      nrv_hs_checker #(
          .WIDTH(2)
      ) u_resp_hs (
          .clk  (clk),
          .rst_n(rst_n),
          .valid(wr_resp_valid[c]),
          .ready(wr_resp_ready[c]),
          .data (wr_resp_code[c*2+:2])
      );

      // Errors only on the last beat, and only SLVERR or DECERR
      a_err_on_last :
      assert property (@(posedge clk) disable iff (!rst_n) rd_valid[c] && (rd_resp[c*2+:2] != 2'b00) |-> rd_last[c]);

      a_rd_resp_code :
      assert property (@(posedge clk) disable iff (!rst_n) rd_valid[c] |-> rd_resp[c*2+:2] != 2'b01);

      a_wr_resp_code :
      assert property (@(posedge clk) disable iff (!rst_n) wr_resp_valid[c] |-> wr_resp_code[c*2+:2] != 2'b01);

      // One write response per request
      logic [7:0] pending_reg;

      always_ff @(posedge clk) begin
        if (!rst_n) pending_reg <= '0;
        else
          pending_reg <= pending_reg + 8'(wr_req_valid[c] && wr_req_ready[c])
                         - 8'(wr_resp_valid[c] && wr_resp_ready[c]);
      end

      a_resp_has_request :
      assert property (@(posedge clk) disable iff (!rst_n) wr_resp_valid[c] |-> pending_reg != 8'd0);
    end
  endgenerate

  // No burst crosses a 4 KB boundary
  a_ar_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_arvalid |-> ({1'b0, m_axi_araddr[11:6]} + {1'b0, m_axi_arlen[5:0]} < 7'd64) && m_axi_arlen[7:6] == 2'b00);
  a_aw_4k :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axi_awvalid |-> ({1'b0, m_axi_awaddr[11:6]} + {1'b0, m_axi_awlen[5:0]} < 7'd64) && m_axi_awlen[7:6] == 2'b00);
  a_ar_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid |-> m_axi_araddr[5:0] == 6'd0);
  a_aw_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid |-> m_axi_awaddr[5:0] == 6'd0);

  // Outstanding bursts stay within the limit
  logic [7:0] rd_out_reg;
  logic [7:0] wr_out_reg;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rd_out_reg <= '0;
      wr_out_reg <= '0;
    end else begin
      rd_out_reg <= rd_out_reg + 8'(m_axi_arvalid && m_axi_arready)
                    - 8'(m_axi_rvalid && m_axi_rready && m_axi_rlast);
      wr_out_reg <= wr_out_reg + 8'(m_axi_awvalid && m_axi_awready) - 8'(m_axi_bvalid && m_axi_bready);
    end
  end

  a_rd_out_limit :
  assert property (@(posedge clk) disable iff (!rst_n) rd_out_reg <= 8'(MAX_OUT));
  a_wr_out_limit :
  assert property (@(posedge clk) disable iff (!rst_n) wr_out_reg <= 8'(MAX_OUT));

  // Read data is always accepted
  a_rready_high :
  assert property (@(posedge clk) disable iff (!rst_n) $past(rst_n) |-> m_axi_rready);

  // Nothing is offered or accepted in reset
  // Start at zero so that the cycles before the first reset are not checked
  /* verilator lint_off PROCASSINIT */
  logic in_reset_reg = 1'b0;
  /* verilator lint_on PROCASSINIT */

  always_ff @(posedge clk) in_reset_reg <= !rst_n;

  a_quiet_in_reset :
  assert property (@(posedge clk) in_reset_reg |-> (rd_req_ready == 4'd0) && (wr_req_ready == 4'd0) && !m_axi_rready
                   && !m_axi_bready && !m_axi_arvalid && !m_axi_awvalid && !m_axi_wvalid && (rd_valid == 4'd0)
                   && (wr_resp_valid == 4'd0));

  // Requests hold until accepted
  generate
    for (c = 0; c < 4; c = c + 1) begin : g_req
      nrv_hs_checker #(
          .WIDTH(96)
      ) u_rd_req_hs (
          .clk  (clk),
          .rst_n(rst_n),
          .valid(rd_req_valid[c]),
          .ready(rd_req_ready[c]),
          .data ({rd_req_addr[c*64+:64], rd_req_len[c*32+:32]})
      );
    end
  endgenerate

endmodule

bind nrv_dma nrv_dma_sva #(
    .MAX_OUT(MAX_OUT),
    .ID_W   (`NRV_AXI_ID_W)
) u_dma_sva (
    .clk          (clk),
    .rst_n        (rst_n),
    .rd_req_valid (rd_req_valid),
    .rd_req_ready (rd_req_ready),
    .rd_req_addr  (rd_req_addr),
    .rd_req_len   (rd_req_len),
    .rd_valid     (rd_valid),
    .rd_ready     (rd_ready),
    .rd_data      (rd_data),
    .rd_last      (rd_last),
    .rd_resp      (rd_resp),
    .wr_req_valid (wr_req_valid),
    .wr_req_ready (wr_req_ready),
    .wr_resp_valid(wr_resp_valid),
    .wr_resp_ready(wr_resp_ready),
    .wr_resp_code (wr_resp_code),
    .m_axi_awid   (m_axi_awid),
    .m_axi_awaddr (m_axi_awaddr),
    .m_axi_awlen  (m_axi_awlen),
    .m_axi_awvalid(m_axi_awvalid),
    .m_axi_awready(m_axi_awready),
    .m_axi_wdata  (m_axi_wdata),
    .m_axi_wstrb  (m_axi_wstrb),
    .m_axi_wlast  (m_axi_wlast),
    .m_axi_wvalid (m_axi_wvalid),
    .m_axi_wready (m_axi_wready),
    .m_axi_bid    (m_axi_bid),
    .m_axi_bresp  (m_axi_bresp),
    .m_axi_bvalid (m_axi_bvalid),
    .m_axi_bready (m_axi_bready),
    .m_axi_arid   (m_axi_arid),
    .m_axi_araddr (m_axi_araddr),
    .m_axi_arlen  (m_axi_arlen),
    .m_axi_arvalid(m_axi_arvalid),
    .m_axi_arready(m_axi_arready),
    .m_axi_rid    (m_axi_rid),
    .m_axi_rdata  (m_axi_rdata),
    .m_axi_rresp  (m_axi_rresp),
    .m_axi_rvalid (m_axi_rvalid),
    .m_axi_rready (m_axi_rready),
    .m_axi_rlast  (m_axi_rlast)
);

