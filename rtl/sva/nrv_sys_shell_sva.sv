// System shell port gating checker

module nrv_sys_shell_sva (
    input logic clk,
    input logic rst_n,
    input logic port_enable,
    input logic s_axil_awready,
    input logic s_axil_wready,
    input logic s_axil_bvalid,
    input logic s_axil_arready,
    input logic s_axil_rvalid,
    input logic m_axi_awvalid,
    input logic m_axi_wvalid,
    input logic m_axi_bready,
    input logic m_axi_arvalid,
    input logic m_axi_rready
);

  wire any_open = s_axil_awready || s_axil_wready || s_axil_bvalid || s_axil_arready ||
                  s_axil_rvalid || m_axi_awvalid || m_axi_wvalid || m_axi_bready ||
                  m_axi_arvalid || m_axi_rready;

  // Ports closed in reset and in the cycle it is released
  a_closed_at_release :
  assert property (@(posedge clk) !rst_n |=> !port_enable);
  a_no_handshake_closed :
  assert property (@(posedge clk) !port_enable |-> !any_open);

endmodule

bind nrv_sys_shell nrv_sys_shell_sva u_sys_shell_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .port_enable   (port_enable),
    .s_axil_awready(s_axil_awready),
    .s_axil_wready (s_axil_wready),
    .s_axil_bvalid (s_axil_bvalid),
    .s_axil_arready(s_axil_arready),
    .s_axil_rvalid (s_axil_rvalid),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_bready  (m_axi_bready),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_rready  (m_axi_rready)
);
