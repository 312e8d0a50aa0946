// Shared system shell

`include "nrv_defs.vh"

module nrv_sys_shell #(
    parameter LANES   = `NRV_LANES,
    parameter ENCODER = 1,
    parameter INLINE  = 0
) (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite subordinate
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [11:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    output wire [ 1:0] s_axil_bresp,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    input  wire [11:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,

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
    output wire                       m_axi_rready,

    output wire irq,
    output wire port_enable,

    // Ring configuration
    output wire [8*64-1:0] ring_desc_base,
    output wire [ 8*4-1:0] ring_size,
    output wire [8*16-1:0] ring_head,
    output wire [8*64-1:0] ring_cpl_base,
    output wire [8*16-1:0] ring_cpl_tail,
    output wire [     7:0] ring_enable,
    output wire [     7:0] ring_type,
    output wire [ 8*3-1:0] ring_prio,
    output wire [     7:0] ring_ctrl_write,
    output wire [     7:0] ring_abort,
    output wire [     7:0] ring_flush,

    // Ring state
    input wire [8*16-1:0] ring_tail,
    input wire [8*16-1:0] ring_cpl_head,
    input wire [ 8*2-1:0] ring_state,
    input wire [     7:0] ring_busy,
    input wire [ 8*4-1:0] ring_err_cause,
    input wire [8*16-1:0] ring_err_slot,
    input wire [ 8*2-1:0] ring_err_info,

    // Interrupt sources and job statistics
    input wire       irq_cpl_set,
    input wire [2:0] irq_cpl_ring,
    input wire [7:0] irq_err_set,
    input wire       irq_cmd_drop,
    input wire       stat_job_valid,
    input wire       stat_job_err,

    // Inline command registers
    output wire [`NRV_DESC_W-1:0] cmd_desc,
    output wire                   cmd_push,
    output wire                   cmd_abort,
    output wire                   cmd_flush,
    input  wire [           31:0] cmd_status,
    input  wire                   cmd_take,

    // Decode jobs fetched and not yet taken by the decode path
    input wire dec_queued,

    // DMA read clients of the top (descriptors, soft bits, TB)
    input  wire [                  2:0] s_rd_req_valid,
    output wire [                  2:0] s_rd_req_ready,
    input  wire [3*`NRV_AXI_ADDR_W-1:0] s_rd_req_addr,
    input  wire [     3*`NRV_LEN_W-1:0] s_rd_req_len,
    output wire [                  2:0] m_rd_valid,
    input  wire [                  2:0] m_rd_ready,
    output wire [3*`NRV_AXI_DATA_W-1:0] m_rd_data,
    output wire [                  2:0] m_rd_last,
    output wire [              3*2-1:0] m_rd_resp,

    // DMA write clients of the top (decoded TBs, coded bits, records)
    input  wire [                  2:0] s_wr_req_valid,
    output wire [                  2:0] s_wr_req_ready,
    input  wire [3*`NRV_AXI_ADDR_W-1:0] s_wr_req_addr,
    input  wire [     3*`NRV_LEN_W-1:0] s_wr_req_len,
    input  wire [                  2:0] s_wr_valid,
    output wire [                  2:0] s_wr_ready,
    input  wire [3*`NRV_AXI_DATA_W-1:0] s_wr_data,
    input  wire [                  2:0] s_wr_last,
    output wire [                  2:0] m_wr_resp_valid,
    input  wire [                  2:0] m_wr_resp_ready,
    output wire [              3*2-1:0] m_wr_resp_code,

    // Decode jobs and completions
    input  wire                   s_job_valid,
    output wire                   s_job_ready,
    input  wire [`NRV_DESC_W-1:0] s_job_desc,
    input  wire [`NRV_RING_W-1:0] s_job_ring,
    input  wire [           15:0] s_job_index,
    input  wire                   abort_valid,
    input  wire [`NRV_RING_W-1:0] abort_ring,
    output wire                   m_cpl_valid,
    input  wire                   m_cpl_ready,
    output wire [ `NRV_CPL_W-1:0] m_cpl_record,

    // Soft bits into the decode path
    output wire                       soft_skip,
    output wire                       m_soft_rd_req_valid,
    input  wire                       m_soft_rd_req_ready,
    output wire [`NRV_AXI_ADDR_W-1:0] m_soft_rd_req_addr,
    output wire [     `NRV_LEN_W-1:0] m_soft_rd_req_len,
    input  wire                       s_soft_valid,
    output wire                       s_soft_ready,
    input  wire [`NRV_AXI_DATA_W-1:0] s_soft_data,
    input  wire                       s_soft_last,
    input  wire [                1:0] s_soft_resp,

    // Decoded TBs out of the decode path
    output wire                       m_out_wr_req_valid,
    input  wire                       m_out_wr_req_ready,
    output wire [`NRV_AXI_ADDR_W-1:0] m_out_wr_req_addr,
    output wire [     `NRV_LEN_W-1:0] m_out_wr_req_len,
    output wire                       m_out_wr_valid,
    input  wire                       m_out_wr_ready,
    output wire [`NRV_AXI_DATA_W-1:0] m_out_wr_data,
    output wire                       m_out_wr_last,
    input  wire                       m_out_wr_resp_valid,
    output wire                       m_out_wr_resp_ready,
    input  wire [                1:0] m_out_wr_resp_code
);

  localparam ADDR_W = `NRV_AXI_ADDR_W;
  localparam LEN_W = `NRV_LEN_W;
  localparam DATA_W = `NRV_AXI_DATA_W;
  localparam RD_HARQ = 2;
  localparam WR_HARQ = 0;

  // Port gating in and out of reset
  reg active_reg;

  always @(posedge clk) begin
    if (!rst_n) active_reg <= 1'b0;
    else active_reg <= 1'b1;
  end

  assign port_enable = active_reg && rst_n;

  // DMA client vectors
  wire [                3:0] dma_rd_req_valid;
  wire [                3:0] dma_rd_req_ready;
  wire [       4*ADDR_W-1:0] dma_rd_req_addr;
  wire [        4*LEN_W-1:0] dma_rd_req_len;
  wire [                3:0] dma_rd_valid;
  wire [                3:0] dma_rd_ready;
  wire [       4*DATA_W-1:0] dma_rd_data;
  wire [                3:0] dma_rd_last;
  wire [            4*2-1:0] dma_rd_resp;
  wire [                3:0] dma_wr_req_valid;
  wire [                3:0] dma_wr_req_ready;
  wire [       4*ADDR_W-1:0] dma_wr_req_addr;
  wire [        4*LEN_W-1:0] dma_wr_req_len;
  wire [                3:0] dma_wr_valid;
  wire [                3:0] dma_wr_ready;
  wire [       4*DATA_W-1:0] dma_wr_data;
  wire [                3:0] dma_wr_last;
  wire [                3:0] dma_wr_resp_valid;
  wire [                3:0] dma_wr_resp_ready;
  wire [            4*2-1:0] dma_wr_resp_code;

  // HARQ clients of the decode path
  wire                       harq_rd_req_valid;
  wire [         ADDR_W-1:0] harq_rd_req_addr;
  wire [          LEN_W-1:0] harq_rd_req_len;
  wire                       harq_rd_ready;
  wire                       harq_wr_req_valid;
  wire [         ADDR_W-1:0] harq_wr_req_addr;
  wire [          LEN_W-1:0] harq_wr_req_len;
  wire                       harq_wr_valid;
  wire [         DATA_W-1:0] harq_wr_data;
  wire                       harq_wr_last;
  wire                       harq_wr_resp_ready;

  // Offset tables, min1 correction and decode path occupancy
  wire [ `NRV_ADJ_BG1_W-1:0] offset_adj_bg1;
  wire [ `NRV_ADJ_BG2_W-1:0] offset_adj_bg2;
  wire [                1:0] min1_corr_en;
  wire                       dec_path_idle;

  // Decode statistics
  wire                       stat_cb_valid;
  wire                       stat_cb_good;
  wire [    `NRV_ITER_W-1:0] stat_cb_iters;
  wire [`NRV_SKIP_CNT_W-1:0] stat_cb_skipped;
  wire [                1:0] stat_left_out;

  // Place the top's read clients around the HARQ reader. The DMA client numbers are kept as they are,
  // because a client's number is the AXI ID of its bursts.
  assign dma_rd_req_valid = {s_rd_req_valid[2], harq_rd_req_valid, s_rd_req_valid[1:0]};
  assign dma_rd_req_addr = {
    s_rd_req_addr[2*ADDR_W+:ADDR_W], harq_rd_req_addr, s_rd_req_addr[0+:2*ADDR_W]
  };
  assign dma_rd_req_len = {s_rd_req_len[2*LEN_W+:LEN_W], harq_rd_req_len, s_rd_req_len[0+:2*LEN_W]};
  assign dma_rd_ready = {m_rd_ready[2], harq_rd_ready, m_rd_ready[1:0]};
  assign s_rd_req_ready = {dma_rd_req_ready[3], dma_rd_req_ready[1:0]};
  assign m_rd_valid = {dma_rd_valid[3], dma_rd_valid[1:0]};
  assign m_rd_data = {dma_rd_data[3*DATA_W+:DATA_W], dma_rd_data[0+:2*DATA_W]};
  assign m_rd_last = {dma_rd_last[3], dma_rd_last[1:0]};
  assign m_rd_resp = {dma_rd_resp[6+:2], dma_rd_resp[0+:4]};

  // Place the top's write clients above the HARQ writer
  assign dma_wr_req_valid = {s_wr_req_valid, harq_wr_req_valid};
  assign dma_wr_req_addr = {s_wr_req_addr, harq_wr_req_addr};
  assign dma_wr_req_len = {s_wr_req_len, harq_wr_req_len};
  assign dma_wr_valid = {s_wr_valid, harq_wr_valid};
  assign dma_wr_data = {s_wr_data, harq_wr_data};
  assign dma_wr_last = {s_wr_last, harq_wr_last};
  assign dma_wr_resp_ready = {m_wr_resp_ready, harq_wr_resp_ready};
  assign s_wr_req_ready = dma_wr_req_ready[3:1];
  assign s_wr_ready = dma_wr_ready[3:1];
  assign m_wr_resp_valid = dma_wr_resp_valid[3:1];
  assign m_wr_resp_code = dma_wr_resp_code[7:2];

  // Register file
  wire s_axil_awready_int;
  wire s_axil_wready_int;
  wire s_axil_bvalid_int;
  wire s_axil_arready_int;
  wire s_axil_rvalid_int;

  nrv_regfile #(
      .LANES  (LANES),
      .ENCODER(ENCODER),
      .INLINE (INLINE)
  ) u_regfile (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axil_awvalid (s_axil_awvalid && port_enable),
      .s_axil_awready (s_axil_awready_int),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_awprot  (s_axil_awprot),
      .s_axil_wvalid  (s_axil_wvalid && port_enable),
      .s_axil_wready  (s_axil_wready_int),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_bvalid  (s_axil_bvalid_int),
      .s_axil_bready  (s_axil_bready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_arvalid (s_axil_arvalid && port_enable),
      .s_axil_arready (s_axil_arready_int),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_arprot  (s_axil_arprot),
      .s_axil_rvalid  (s_axil_rvalid_int),
      .s_axil_rready  (s_axil_rready),
      .s_axil_rdata   (s_axil_rdata),
      .s_axil_rresp   (s_axil_rresp),
      .ring_desc_base (ring_desc_base),
      .ring_size      (ring_size),
      .ring_head      (ring_head),
      .ring_cpl_base  (ring_cpl_base),
      .ring_cpl_tail  (ring_cpl_tail),
      .ring_enable    (ring_enable),
      .ring_type      (ring_type),
      .ring_prio      (ring_prio),
      .ring_ctrl_write(ring_ctrl_write),
      .ring_abort     (ring_abort),
      .ring_flush     (ring_flush),
      .ring_tail      (ring_tail),
      .ring_cpl_head  (ring_cpl_head),
      .ring_state     (ring_state),
      .ring_busy      (ring_busy),
      .ring_err_cause (ring_err_cause),
      .ring_err_slot  (ring_err_slot),
      .ring_err_info  (ring_err_info),
      .irq_cpl_set    (irq_cpl_set),
      .irq_cpl_ring   (irq_cpl_ring),
      .irq_err_set    (irq_err_set),
      .irq_cmd_drop   (irq_cmd_drop),
      .stat_job_valid (stat_job_valid),
      .stat_job_err   (stat_job_err),
      .stat_cb_valid  (stat_cb_valid),
      .stat_cb_good   (stat_cb_good),
      .stat_cb_iters  (stat_cb_iters),
      .stat_cb_skipped(stat_cb_skipped),
      .stat_left_out  (stat_left_out),
      .irq            (irq),
      .cmd_desc       (cmd_desc),
      .cmd_push       (cmd_push),
      .cmd_abort      (cmd_abort),
      .cmd_flush      (cmd_flush),
      .cmd_status     (cmd_status),
      .cmd_take       (cmd_take),
      .dec_queued     (dec_queued),
      .dec_path_idle  (dec_path_idle),
      .offset_adj_bg1 (offset_adj_bg1),
      .offset_adj_bg2 (offset_adj_bg2),
      .min1_corr_en   (min1_corr_en)
  );

  assign s_axil_awready = s_axil_awready_int && port_enable;
  assign s_axil_wready  = s_axil_wready_int && port_enable;
  assign s_axil_bvalid  = s_axil_bvalid_int && port_enable;
  assign s_axil_arready = s_axil_arready_int && port_enable;
  assign s_axil_rvalid  = s_axil_rvalid_int && port_enable;

  // Memory traffic
  wire m_axi_awvalid_int;
  wire m_axi_wvalid_int;
  wire m_axi_bready_int;
  wire m_axi_arvalid_int;
  wire m_axi_rready_int;

  nrv_dma u_dma (
      .clk          (clk),
      .rst_n        (rst_n),
      .rd_req_valid (dma_rd_req_valid),
      .rd_req_ready (dma_rd_req_ready),
      .rd_req_addr  (dma_rd_req_addr),
      .rd_req_len   (dma_rd_req_len),
      .rd_valid     (dma_rd_valid),
      .rd_ready     (dma_rd_ready),
      .rd_data      (dma_rd_data),
      .rd_last      (dma_rd_last),
      .rd_resp      (dma_rd_resp),
      .wr_req_valid (dma_wr_req_valid),
      .wr_req_ready (dma_wr_req_ready),
      .wr_req_addr  (dma_wr_req_addr),
      .wr_req_len   (dma_wr_req_len),
      .wr_valid     (dma_wr_valid),
      .wr_ready     (dma_wr_ready),
      .wr_data      (dma_wr_data),
      .wr_last      (dma_wr_last),
      .wr_resp_valid(dma_wr_resp_valid),
      .wr_resp_ready(dma_wr_resp_ready),
      .wr_resp_code (dma_wr_resp_code),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid_int),
      .m_axi_awready(m_axi_awready && port_enable),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid_int),
      .m_axi_wready (m_axi_wready && port_enable),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid && port_enable),
      .m_axi_bready (m_axi_bready_int),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid_int),
      .m_axi_arready(m_axi_arready && port_enable),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid && port_enable),
      .m_axi_rready (m_axi_rready_int)
  );

  assign m_axi_awvalid = m_axi_awvalid_int && port_enable;
  assign m_axi_wvalid  = m_axi_wvalid_int && port_enable;
  assign m_axi_bready  = m_axi_bready_int && port_enable;
  assign m_axi_arvalid = m_axi_arvalid_int && port_enable;
  assign m_axi_rready  = m_axi_rready_int && port_enable;

  // Decode path
  nrv_dec_path #(
      .LANES(LANES)
  ) u_dec_path (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_job_valid         (s_job_valid),
      .s_job_ready         (s_job_ready),
      .s_job_desc          (s_job_desc),
      .s_job_ring          (s_job_ring),
      .s_job_index         (s_job_index),
      .abort_valid         (abort_valid),
      .abort_ring          (abort_ring),
      .soft_skip           (soft_skip),
      .m_soft_rd_req_valid (m_soft_rd_req_valid),
      .m_soft_rd_req_ready (m_soft_rd_req_ready),
      .m_soft_rd_req_addr  (m_soft_rd_req_addr),
      .m_soft_rd_req_len   (m_soft_rd_req_len),
      .s_soft_valid        (s_soft_valid),
      .s_soft_ready        (s_soft_ready),
      .s_soft_data         (s_soft_data),
      .s_soft_last         (s_soft_last),
      .s_soft_resp         (s_soft_resp),
      .m_harq_rd_req_valid (harq_rd_req_valid),
      .m_harq_rd_req_ready (dma_rd_req_ready[RD_HARQ]),
      .m_harq_rd_req_addr  (harq_rd_req_addr),
      .m_harq_rd_req_len   (harq_rd_req_len),
      .m_harq_rd_valid     (dma_rd_valid[RD_HARQ]),
      .m_harq_rd_ready     (harq_rd_ready),
      .m_harq_rd_data      (dma_rd_data[RD_HARQ*DATA_W+:DATA_W]),
      .m_harq_rd_last      (dma_rd_last[RD_HARQ]),
      .m_harq_rd_resp      (dma_rd_resp[RD_HARQ*2+:2]),
      .m_harq_wr_req_valid (harq_wr_req_valid),
      .m_harq_wr_req_ready (dma_wr_req_ready[WR_HARQ]),
      .m_harq_wr_req_addr  (harq_wr_req_addr),
      .m_harq_wr_req_len   (harq_wr_req_len),
      .m_harq_wr_valid     (harq_wr_valid),
      .m_harq_wr_ready     (dma_wr_ready[WR_HARQ]),
      .m_harq_wr_data      (harq_wr_data),
      .m_harq_wr_last      (harq_wr_last),
      .m_harq_wr_resp_valid(dma_wr_resp_valid[WR_HARQ]),
      .m_harq_wr_resp_ready(harq_wr_resp_ready),
      .m_harq_wr_resp_code (dma_wr_resp_code[WR_HARQ*2+:2]),
      .m_out_wr_req_valid  (m_out_wr_req_valid),
      .m_out_wr_req_ready  (m_out_wr_req_ready),
      .m_out_wr_req_addr   (m_out_wr_req_addr),
      .m_out_wr_req_len    (m_out_wr_req_len),
      .m_out_wr_valid      (m_out_wr_valid),
      .m_out_wr_ready      (m_out_wr_ready),
      .m_out_wr_data       (m_out_wr_data),
      .m_out_wr_last       (m_out_wr_last),
      .m_out_wr_resp_valid (m_out_wr_resp_valid),
      .m_out_wr_resp_ready (m_out_wr_resp_ready),
      .m_out_wr_resp_code  (m_out_wr_resp_code),
      .m_cpl_valid         (m_cpl_valid),
      .m_cpl_ready         (m_cpl_ready),
      .m_cpl_record        (m_cpl_record),
      .stat_cb_valid       (stat_cb_valid),
      .stat_cb_good        (stat_cb_good),
      .stat_cb_iters       (stat_cb_iters),
      .stat_cb_skipped     (stat_cb_skipped),
      .stat_left_out       (stat_left_out),
      .offset_adj_bg1      (offset_adj_bg1),
      .offset_adj_bg2      (offset_adj_bg2),
      .min1_corr_en        (min1_corr_en),
      .idle                (dec_path_idle)
  );

endmodule
