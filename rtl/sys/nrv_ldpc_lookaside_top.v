// Narva-LDPC lookaside top

`include "nrv_defs.vh"

module nrv_ldpc_lookaside_top #(
    parameter LANES = `NRV_LANES
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       s_axil_awvalid,
    output wire                       s_axil_awready,
    input  wire [               11:0] s_axil_awaddr,
    input  wire [                2:0] s_axil_awprot,
    input  wire                       s_axil_wvalid,
    output wire                       s_axil_wready,
    input  wire [               31:0] s_axil_wdata,
    input  wire [                3:0] s_axil_wstrb,
    output wire                       s_axil_bvalid,
    input  wire                       s_axil_bready,
    output wire [                1:0] s_axil_bresp,
    input  wire                       s_axil_arvalid,
    output wire                       s_axil_arready,
    input  wire [               11:0] s_axil_araddr,
    input  wire [                2:0] s_axil_arprot,
    output wire                       s_axil_rvalid,
    input  wire                       s_axil_rready,
    output wire [               31:0] s_axil_rdata,
    output wire [                1:0] s_axil_rresp,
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
    output wire                       irq
);

  localparam RD_DESC = 0;
  localparam RD_SOFT = 1;
  localparam RD_HARQ = 2;
  localparam RD_TB = 3;
  localparam WR_HARQ = 0;
  localparam WR_DEC = 1;
  localparam WR_ENC = 2;
  localparam WR_CPL = 3;
  localparam ADDR_W = `NRV_AXI_ADDR_W;
  localparam LEN_W = `NRV_LEN_W;
  localparam DATA_W = `NRV_AXI_DATA_W;
  localparam ORDER_W = 21;
  localparam INFO_W = 216;

  // Port gating out of reset
  reg active_reg;

  always @(posedge clk) begin
    if (!rst_n) active_reg <= 1'b0;
    else active_reg <= 1'b1;
  end

  // Register file to job queue
  wire [          8*64-1:0] ring_desc_base;
  wire [           8*4-1:0] ring_size;
  wire [          8*16-1:0] ring_head;
  wire [          8*64-1:0] ring_cpl_base;
  wire [          8*16-1:0] ring_cpl_tail;
  wire [               7:0] ring_enable;
  wire [               7:0] ring_type;
  wire [           8*3-1:0] ring_prio;
  wire [               7:0] ring_ctrl_write;
  wire [               7:0] ring_abort;
  wire [               7:0] ring_flush;
  wire [          8*16-1:0] ring_tail;
  wire [          8*16-1:0] ring_cpl_head;
  wire [           8*2-1:0] ring_state;
  wire [               7:0] ring_busy;
  wire [           8*4-1:0] ring_err_cause;
  wire [          8*16-1:0] ring_err_slot;
  wire [           8*2-1:0] ring_err_info;
  wire                      irq_cpl_set;
  wire [               2:0] irq_cpl_ring;
  wire [               7:0] irq_err_set;
  wire                      stat_job_valid;
  wire                      stat_job_err;
  wire [             511:0] cmd_desc_unused;
  wire                      cmd_push_unused;

  // DMA client vectors
  wire [               3:0] rd_req_valid;
  wire [               3:0] rd_req_ready;
  wire [        4*ADDR_W-1:0] rd_req_addr;
  wire [         4*LEN_W-1:0] rd_req_len;
  wire [               3:0] rd_valid;
  wire [               3:0] rd_ready;
  wire [        4*DATA_W-1:0] rd_data;
  wire [               3:0] rd_last;
  wire [               3:0] rd_err;
  wire [               3:0] wr_req_valid;
  wire [               3:0] wr_req_ready;
  wire [        4*ADDR_W-1:0] wr_req_addr;
  wire [         4*LEN_W-1:0] wr_req_len;
  wire [               3:0] wr_valid;
  wire [               3:0] wr_ready;
  wire [        4*DATA_W-1:0] wr_data;
  wire [               3:0] wr_last;
  wire [               3:0] wr_resp_valid;
  wire [               3:0] wr_resp_ready;
  wire [               3:0] wr_resp_err;

  // Jobs, records and abort
  wire                      dec_job_valid;
  wire                      dec_job_ready;
  wire [   `NRV_DESC_W-1:0] dec_job_desc;
  wire [               2:0] dec_job_ring;
  wire [              15:0] dec_job_index;
  wire                      enc_job_valid;
  wire                      enc_job_ready;
  wire [   `NRV_DESC_W-1:0] enc_job_desc;
  wire [               2:0] enc_job_ring;
  wire [              15:0] enc_job_index;
  wire                      dec_cpl_valid;
  wire                      dec_cpl_ready;
  wire [    `NRV_CPL_W-1:0] dec_cpl_record;
  wire                      enc_cpl_valid;
  wire                      enc_cpl_ready;
  wire [    `NRV_CPL_W-1:0] enc_cpl_record;
  wire                      abort_valid;
  wire [               2:0] abort_ring;

  // Decode command path
  wire                      cmd_valid;
  wire                      cmd_ready;
  wire [    `NRV_TBP_W-1:0] cmd_tbp;
  wire [    `NRV_CBP_W-1:0] cmd_cbp;
  wire [      `NRV_E_W-1:0] cmd_e;
  wire                      cmd_last_cb;
  wire [        ADDR_W-1:0] cmd_harq_addr;
  wire                      cmd_new_data;
  wire                      cmd_harq_en;
  wire                      cmd_drop;
  wire                      status_valid;
  wire                      status_ready;
  wire [    `NRV_TAG_W-1:0] status_tag;
  wire                      status_err;
  wire [               3:0] status_phase;
  wire                      load_valid;
  wire                      load_ready;
  wire [    `NRV_CBP_W-1:0] load_params;
  wire [        DATA_W-1:0] load_llr;
  wire [              63:0] load_filler;
  wire                      load_last;
  wire                      order_valid;
  wire                      order_ready;
  wire [       ORDER_W-1:0] order_data;
  wire                      info_valid;
  wire                      info_ready;
  wire [        INFO_W-1:0] info_data;
  wire                      job_taken_valid;
  wire [               2:0] job_taken_ring;
  wire                      pool_job_valid;
  wire [               6:0] pool_job_seq;
  wire [               2:0] pool_job_ring;
  wire [   `NRV_ITER_W-1:0] pool_job_max_iter;
  wire [   `NRV_ITER_W-1:0] pool_job_iter_cap;
  wire                      pool_job_pool_en;

  // Per-core signals
  wire [               1:0] core_load_valid;
  wire [               1:0] core_load_ready;
  wire [  2*`NRV_CBP_W-1:0] core_load_params;
  wire [        2*DATA_W-1:0] core_load_llr;
  wire [             2*64-1:0] core_load_filler;
  wire [               1:0] core_load_last;
  wire [               1:0] core_load_free;
  wire [               1:0] pool_req_valid;
  wire [               1:0] pool_req_ready;
  wire [  2*`NRV_TAG_W-1:0] pool_req_tag;
  wire [ 2*`NRV_ITER_W-1:0] pool_req_iters;
  wire [               1:0] pool_grant_valid;
  wire [               1:0] pool_grant;
  wire [               1:0] done_valid;
  wire [  2*`NRV_TAG_W-1:0] done_tag;
  wire [ 2*`NRV_ITER_W-1:0] done_iters;
  wire [               1:0] done_converged;
  wire [               1:0] hd_valid;
  wire [               1:0] hd_ready;
  wire [   2*`NRV_HD_W-1:0] hd_data;
  wire [               1:0] hd_last;
  wire [  2*`NRV_CBR_W-1:0] hd_result;

  // Decode statistics from the hard-decision streams
  wire                      stat_core1;
  wire                      stat_cb_valid;
  wire                      stat_cb_good;
  wire                      stat_cb_aborted;
  wire [   `NRV_ITER_W-1:0] stat_cb_iters;

  wire [    `NRV_CBR_W-1:0] stat_result;

  assign stat_core1      = hd_valid[1] && hd_ready[1] && hd_last[1];
  assign stat_result     = stat_core1 ? hd_result[`NRV_CBR_W+:`NRV_CBR_W] : hd_result[0+:`NRV_CBR_W];
  assign stat_cb_aborted = stat_result[`NRV_CBR_ABORTED];
  assign stat_cb_good    = stat_result[`NRV_CBR_CONVERGED];
  assign stat_cb_iters   = stat_result[`NRV_CBR_ITERS];
  assign stat_cb_valid   = |(hd_valid & hd_ready & hd_last) && !stat_cb_aborted;

  // Register file
  wire s_axil_awready_int;
  wire s_axil_wready_int;
  wire s_axil_bvalid_int;
  wire s_axil_arready_int;
  wire s_axil_rvalid_int;

  nrv_regfile #(
      .LANES  (LANES),
      .ENCODER(1),
      .INLINE (0)
  ) u_regfile (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axil_awvalid (s_axil_awvalid && active_reg),
      .s_axil_awready (s_axil_awready_int),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_awprot  (s_axil_awprot),
      .s_axil_wvalid  (s_axil_wvalid && active_reg),
      .s_axil_wready  (s_axil_wready_int),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_bvalid  (s_axil_bvalid_int),
      .s_axil_bready  (s_axil_bready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_arvalid (s_axil_arvalid && active_reg),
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
      .irq_cmd_drop   (1'b0),
      .stat_job_valid (stat_job_valid),
      .stat_job_err   (stat_job_err),
      .stat_cb_valid  (stat_cb_valid),
      .stat_cb_good   (stat_cb_good),
      .stat_cb_iters  (stat_cb_iters),
      .irq            (irq),
      .cmd_desc       (cmd_desc_unused),
      .cmd_push       (cmd_push_unused),
      .cmd_status     (32'd0)
  );

  assign s_axil_awready = s_axil_awready_int && active_reg;
  assign s_axil_wready  = s_axil_wready_int && active_reg;
  assign s_axil_bvalid  = s_axil_bvalid_int && active_reg;
  assign s_axil_arready = s_axil_arready_int && active_reg;
  assign s_axil_rvalid  = s_axil_rvalid_int && active_reg;

  // Descriptor rings
  nrv_job_queue u_job_queue (
      .clk             (clk),
      .rst_n           (rst_n),
      .ring_desc_base  (ring_desc_base),
      .ring_size       (ring_size),
      .ring_head       (ring_head),
      .ring_cpl_base   (ring_cpl_base),
      .ring_cpl_tail   (ring_cpl_tail),
      .ring_enable     (ring_enable),
      .ring_type       (ring_type),
      .ring_prio       (ring_prio),
      .ring_ctrl_write (ring_ctrl_write),
      .ring_abort      (ring_abort),
      .ring_flush      (ring_flush),
      .ring_tail       (ring_tail),
      .ring_cpl_head   (ring_cpl_head),
      .ring_state      (ring_state),
      .ring_busy       (ring_busy),
      .ring_err_cause  (ring_err_cause),
      .ring_err_slot   (ring_err_slot),
      .ring_err_info   (ring_err_info),
      .irq_cpl_set     (irq_cpl_set),
      .irq_cpl_ring    (irq_cpl_ring),
      .irq_err_set     (irq_err_set),
      .stat_job_valid  (stat_job_valid),
      .stat_job_err    (stat_job_err),
      .m_desc_req_valid(rd_req_valid[RD_DESC]),
      .m_desc_req_ready(rd_req_ready[RD_DESC]),
      .m_desc_req_addr (rd_req_addr[RD_DESC*ADDR_W+:ADDR_W]),
      .m_desc_req_len  (rd_req_len[RD_DESC*LEN_W+:LEN_W]),
      .s_desc_valid    (rd_valid[RD_DESC]),
      .s_desc_ready    (rd_ready[RD_DESC]),
      .s_desc_data     (rd_data[RD_DESC*DATA_W+:DATA_W]),
      .s_desc_last     (rd_last[RD_DESC]),
      .s_desc_err      (rd_err[RD_DESC]),
      .m_rec_req_valid (wr_req_valid[WR_CPL]),
      .m_rec_req_ready (wr_req_ready[WR_CPL]),
      .m_rec_req_addr  (wr_req_addr[WR_CPL*ADDR_W+:ADDR_W]),
      .m_rec_req_len   (wr_req_len[WR_CPL*LEN_W+:LEN_W]),
      .m_rec_valid     (wr_valid[WR_CPL]),
      .m_rec_ready     (wr_ready[WR_CPL]),
      .m_rec_data      (wr_data[WR_CPL*DATA_W+:DATA_W]),
      .m_rec_last      (wr_last[WR_CPL]),
      .s_rec_resp_valid(wr_resp_valid[WR_CPL]),
      .s_rec_resp_ready(wr_resp_ready[WR_CPL]),
      .s_rec_resp_err  (wr_resp_err[WR_CPL]),
      .m_dec_job_valid (dec_job_valid),
      .m_dec_job_ready (dec_job_ready),
      .m_dec_job_desc  (dec_job_desc),
      .m_dec_job_ring  (dec_job_ring),
      .m_dec_job_index (dec_job_index),
      .s_dec_cpl_valid (dec_cpl_valid),
      .s_dec_cpl_ready (dec_cpl_ready),
      .s_dec_cpl_record(dec_cpl_record),
      .m_enc_job_valid (enc_job_valid),
      .m_enc_job_ready (enc_job_ready),
      .m_enc_job_desc  (enc_job_desc),
      .m_enc_job_ring  (enc_job_ring),
      .m_enc_job_index (enc_job_index),
      .s_enc_cpl_valid (enc_cpl_valid),
      .s_enc_cpl_ready (enc_cpl_ready),
      .s_enc_cpl_record(enc_cpl_record),
      .abort_valid     (abort_valid),
      .abort_ring      (abort_ring)
  );

  // Memory traffic
  wire m_axi_awvalid_int;
  wire m_axi_wvalid_int;
  wire m_axi_bready_int;
  wire m_axi_arvalid_int;
  wire m_axi_rready_int;

  nrv_dma u_dma (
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
      .rd_err       (rd_err),
      .wr_req_valid (wr_req_valid),
      .wr_req_ready (wr_req_ready),
      .wr_req_addr  (wr_req_addr),
      .wr_req_len   (wr_req_len),
      .wr_valid     (wr_valid),
      .wr_ready     (wr_ready),
      .wr_data      (wr_data),
      .wr_last      (wr_last),
      .wr_resp_valid(wr_resp_valid),
      .wr_resp_ready(wr_resp_ready),
      .wr_resp_err  (wr_resp_err),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awvalid(m_axi_awvalid_int),
      .m_axi_awready(m_axi_awready && active_reg),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid_int),
      .m_axi_wready (m_axi_wready && active_reg),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid && active_reg),
      .m_axi_bready (m_axi_bready_int),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arvalid(m_axi_arvalid_int),
      .m_axi_arready(m_axi_arready && active_reg),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid && active_reg),
      .m_axi_rready (m_axi_rready_int)
  );

  assign m_axi_awvalid = m_axi_awvalid_int && active_reg;
  assign m_axi_wvalid  = m_axi_wvalid_int && active_reg;
  assign m_axi_bready  = m_axi_bready_int && active_reg;
  assign m_axi_arvalid = m_axi_arvalid_int && active_reg;
  assign m_axi_rready  = m_axi_rready_int && active_reg;

  // Encode path
  nrv_enc_path u_enc_path (
      .clk                 (clk),
      .rst_n               (rst_n),
      .s_job_valid         (enc_job_valid),
      .s_job_ready         (enc_job_ready),
      .s_job_desc          (enc_job_desc),
      .s_job_ring          (enc_job_ring),
      .s_job_index         (enc_job_index),
      .abort_valid         (abort_valid),
      .abort_ring          (abort_ring),
      .m_tb_rd_req_valid   (rd_req_valid[RD_TB]),
      .m_tb_rd_req_ready   (rd_req_ready[RD_TB]),
      .m_tb_rd_req_addr    (rd_req_addr[RD_TB*ADDR_W+:ADDR_W]),
      .m_tb_rd_req_len     (rd_req_len[RD_TB*LEN_W+:LEN_W]),
      .m_tb_rd_valid       (rd_valid[RD_TB]),
      .m_tb_rd_ready       (rd_ready[RD_TB]),
      .m_tb_rd_data        (rd_data[RD_TB*DATA_W+:DATA_W]),
      .m_tb_rd_last        (rd_last[RD_TB]),
      .m_tb_rd_err         (rd_err[RD_TB]),
      .m_out_wr_req_valid  (wr_req_valid[WR_ENC]),
      .m_out_wr_req_ready  (wr_req_ready[WR_ENC]),
      .m_out_wr_req_addr   (wr_req_addr[WR_ENC*ADDR_W+:ADDR_W]),
      .m_out_wr_req_len    (wr_req_len[WR_ENC*LEN_W+:LEN_W]),
      .m_out_wr_valid      (wr_valid[WR_ENC]),
      .m_out_wr_ready      (wr_ready[WR_ENC]),
      .m_out_wr_data       (wr_data[WR_ENC*DATA_W+:DATA_W]),
      .m_out_wr_last       (wr_last[WR_ENC]),
      .m_out_wr_resp_valid (wr_resp_valid[WR_ENC]),
      .m_out_wr_resp_ready (wr_resp_ready[WR_ENC]),
      .m_out_wr_resp_err   (wr_resp_err[WR_ENC]),
      .m_cpl_valid         (enc_cpl_valid),
      .m_cpl_ready         (enc_cpl_ready),
      .m_cpl_record        (enc_cpl_record)
  );

  // Decode front end
  nrv_dispatch #(
      .ORDER_W(ORDER_W),
      .INFO_W (INFO_W)
  ) u_dispatch (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_job_valid        (dec_job_valid),
      .s_job_ready        (dec_job_ready),
      .s_job_desc         (dec_job_desc),
      .s_job_ring         (dec_job_ring),
      .s_job_index        (dec_job_index),
      .abort_valid        (abort_valid),
      .abort_ring         (abort_ring),
      .m_soft_rd_req_valid(rd_req_valid[RD_SOFT]),
      .m_soft_rd_req_ready(rd_req_ready[RD_SOFT]),
      .m_soft_rd_req_addr (rd_req_addr[RD_SOFT*ADDR_W+:ADDR_W]),
      .m_soft_rd_req_len  (rd_req_len[RD_SOFT*LEN_W+:LEN_W]),
      .soft_rd_err_valid  (rd_valid[RD_SOFT] && rd_ready[RD_SOFT] && rd_last[RD_SOFT]),
      .soft_rd_err        (rd_err[RD_SOFT]),
      .m_cmd_valid        (cmd_valid),
      .m_cmd_ready        (cmd_ready),
      .m_cmd_tbp          (cmd_tbp),
      .m_cmd_cbp          (cmd_cbp),
      .m_cmd_e            (cmd_e),
      .m_cmd_last_cb      (cmd_last_cb),
      .m_cmd_harq_addr    (cmd_harq_addr),
      .m_cmd_new_data     (cmd_new_data),
      .m_cmd_harq_en      (cmd_harq_en),
      .m_cmd_drop         (cmd_drop),
      .s_status_valid     (status_valid),
      .s_status_ready     (status_ready),
      .s_status_tag       (status_tag),
      .s_status_err       (status_err),
      .s_status_phase     (status_phase),
      .s_load_valid       (load_valid),
      .s_load_ready       (load_ready),
      .s_load_params      (load_params),
      .s_load_llr         (load_llr),
      .s_load_filler      (load_filler),
      .s_load_last        (load_last),
      .m_load0_valid      (core_load_valid[0]),
      .m_load0_ready      (core_load_ready[0]),
      .m_load0_params     (core_load_params[0+:`NRV_CBP_W]),
      .m_load0_llr        (core_load_llr[0+:DATA_W]),
      .m_load0_filler     (core_load_filler[0+:64]),
      .m_load0_last       (core_load_last[0]),
      .load0_free         (core_load_free[0]),
      .m_load1_valid      (core_load_valid[1]),
      .m_load1_ready      (core_load_ready[1]),
      .m_load1_params     (core_load_params[`NRV_CBP_W+:`NRV_CBP_W]),
      .m_load1_llr        (core_load_llr[DATA_W+:DATA_W]),
      .m_load1_filler     (core_load_filler[64+:64]),
      .m_load1_last       (core_load_last[1]),
      .load1_free         (core_load_free[1]),
      .m_order_valid      (order_valid),
      .m_order_ready      (order_ready),
      .m_order_data       (order_data),
      .m_info_valid       (info_valid),
      .m_info_ready       (info_ready),
      .m_info_data        (info_data),
      .job_taken_valid    (job_taken_valid),
      .job_taken_ring     (job_taken_ring),
      .pool_job_valid     (pool_job_valid),
      .pool_job_seq       (pool_job_seq),
      .pool_job_ring      (pool_job_ring),
      .pool_job_max_iter  (pool_job_max_iter),
      .pool_job_iter_cap  (pool_job_iter_cap),
      .pool_job_pool_en   (pool_job_pool_en)
  );

  // Rate recovery and HARQ combining
  nrv_rx_front #(
      .LANES(LANES)
  ) u_rx_front (
      .clk                  (clk),
      .rst_n                (rst_n),
      .s_cmd_valid          (cmd_valid),
      .s_cmd_ready          (cmd_ready),
      .s_cmd_tbp            (cmd_tbp),
      .s_cmd_cbp            (cmd_cbp),
      .s_cmd_e              (cmd_e),
      .s_cmd_last_cb        (cmd_last_cb),
      .s_cmd_harq_addr      (cmd_harq_addr),
      .s_cmd_new_data       (cmd_new_data),
      .s_cmd_harq_en        (cmd_harq_en),
      .s_cmd_drop           (cmd_drop),
      .s_soft_valid         (rd_valid[RD_SOFT]),
      .s_soft_ready         (rd_ready[RD_SOFT]),
      .s_soft_data          (rd_data[RD_SOFT*DATA_W+:DATA_W]),
      .abort_valid          (abort_valid),
      .abort_ring           (abort_ring),
      .m_harq_rd_req_valid  (rd_req_valid[RD_HARQ]),
      .m_harq_rd_req_ready  (rd_req_ready[RD_HARQ]),
      .m_harq_rd_req_addr   (rd_req_addr[RD_HARQ*ADDR_W+:ADDR_W]),
      .m_harq_rd_req_len    (rd_req_len[RD_HARQ*LEN_W+:LEN_W]),
      .m_harq_rd_valid      (rd_valid[RD_HARQ]),
      .m_harq_rd_ready      (rd_ready[RD_HARQ]),
      .m_harq_rd_data       (rd_data[RD_HARQ*DATA_W+:DATA_W]),
      .m_harq_rd_last       (rd_last[RD_HARQ]),
      .m_harq_rd_err        (rd_err[RD_HARQ]),
      .m_harq_wr_req_valid  (wr_req_valid[WR_HARQ]),
      .m_harq_wr_req_ready  (wr_req_ready[WR_HARQ]),
      .m_harq_wr_req_addr   (wr_req_addr[WR_HARQ*ADDR_W+:ADDR_W]),
      .m_harq_wr_req_len    (wr_req_len[WR_HARQ*LEN_W+:LEN_W]),
      .m_harq_wr_valid      (wr_valid[WR_HARQ]),
      .m_harq_wr_ready      (wr_ready[WR_HARQ]),
      .m_harq_wr_data       (wr_data[WR_HARQ*DATA_W+:DATA_W]),
      .m_harq_wr_last       (wr_last[WR_HARQ]),
      .m_harq_wr_resp_valid (wr_resp_valid[WR_HARQ]),
      .m_harq_wr_resp_ready (wr_resp_ready[WR_HARQ]),
      .m_harq_wr_resp_err   (wr_resp_err[WR_HARQ]),
      .m_load_valid         (load_valid),
      .m_load_ready         (load_ready),
      .m_load_params        (load_params),
      .m_load_llr           (load_llr),
      .m_load_filler        (load_filler),
      .m_load_last          (load_last),
      .m_status_valid       (status_valid),
      .m_status_ready       (status_ready),
      .m_status_tag         (status_tag),
      .m_status_err         (status_err),
      .m_status_phase       (status_phase)
  );

  // Decoder cores
  genvar core;
  generate
    for (core = 0; core < 2; core = core + 1) begin : g_core
      nrv_dec_core #(
          .LANES(LANES)
      ) u_core (
          .clk             (clk),
          .rst_n           (rst_n),
          .s_load_valid    (core_load_valid[core]),
          .s_load_ready    (core_load_ready[core]),
          .s_load_params   (core_load_params[core*`NRV_CBP_W+:`NRV_CBP_W]),
          .s_load_llr      (core_load_llr[core*DATA_W+:DATA_W]),
          .s_load_filler   (core_load_filler[core*64+:64]),
          .s_load_last     (core_load_last[core]),
          .load_free       (core_load_free[core]),
          .abort_valid     (abort_valid),
          .abort_ring      (abort_ring),
          .pool_req_valid  (pool_req_valid[core]),
          .pool_req_ready  (pool_req_ready[core]),
          .pool_req_tag    (pool_req_tag[core*`NRV_TAG_W+:`NRV_TAG_W]),
          .pool_req_iters  (pool_req_iters[core*`NRV_ITER_W+:`NRV_ITER_W]),
          .pool_grant_valid(pool_grant_valid[core]),
          .pool_grant      (pool_grant[core]),
          .done_valid      (done_valid[core]),
          .done_tag        (done_tag[core*`NRV_TAG_W+:`NRV_TAG_W]),
          .done_iters      (done_iters[core*`NRV_ITER_W+:`NRV_ITER_W]),
          .done_converged  (done_converged[core]),
          .m_hd_valid      (hd_valid[core]),
          .m_hd_ready      (hd_ready[core]),
          .m_hd_data       (hd_data[core*`NRV_HD_W+:`NRV_HD_W]),
          .m_hd_last       (hd_last[core]),
          .m_hd_result     (hd_result[core*`NRV_CBR_W+:`NRV_CBR_W])
      );
    end
  endgenerate

  // Iteration pool
  nrv_iter_pool u_iter_pool (
      .clk              (clk),
      .rst_n            (rst_n),
      .s_job_valid      (pool_job_valid),
      .s_job_seq        (pool_job_seq),
      .s_job_ring       (pool_job_ring),
      .s_job_max_iter   (pool_job_max_iter),
      .s_job_iter_cap   (pool_job_iter_cap),
      .s_job_pool_en    (pool_job_pool_en),
      .abort_valid      (abort_valid),
      .abort_ring       (abort_ring),
      .pool0_req_valid  (pool_req_valid[0]),
      .pool0_req_ready  (pool_req_ready[0]),
      .pool0_req_tag    (pool_req_tag[0+:`NRV_TAG_W]),
      .pool0_req_iters  (pool_req_iters[0+:`NRV_ITER_W]),
      .pool0_grant_valid(pool_grant_valid[0]),
      .pool0_grant      (pool_grant[0]),
      .done0_valid      (done_valid[0]),
      .done0_tag        (done_tag[0+:`NRV_TAG_W]),
      .done0_iters      (done_iters[0+:`NRV_ITER_W]),
      .pool1_req_valid  (pool_req_valid[1]),
      .pool1_req_ready  (pool_req_ready[1]),
      .pool1_req_tag    (pool_req_tag[`NRV_TAG_W+:`NRV_TAG_W]),
      .pool1_req_iters  (pool_req_iters[`NRV_ITER_W+:`NRV_ITER_W]),
      .pool1_grant_valid(pool_grant_valid[1]),
      .pool1_grant      (pool_grant[1]),
      .done1_valid      (done_valid[1]),
      .done1_tag        (done_tag[`NRV_TAG_W+:`NRV_TAG_W]),
      .done1_iters      (done_iters[`NRV_ITER_W+:`NRV_ITER_W])
  );

  // Reassembly and decode completions
  nrv_reassembly #(
      .ORDER_W(ORDER_W),
      .INFO_W (INFO_W)
  ) u_reassembly (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_order_valid      (order_valid),
      .s_order_ready      (order_ready),
      .s_order_data       (order_data),
      .s_info_valid       (info_valid),
      .s_info_ready       (info_ready),
      .s_info_data        (info_data),
      .job_taken_valid    (job_taken_valid),
      .job_taken_ring     (job_taken_ring),
      .abort_valid        (abort_valid),
      .abort_ring         (abort_ring),
      .s_hd0_valid        (hd_valid[0]),
      .s_hd0_ready        (hd_ready[0]),
      .s_hd0_data         (hd_data[0+:`NRV_HD_W]),
      .s_hd0_last         (hd_last[0]),
      .s_hd0_result       (hd_result[0+:`NRV_CBR_W]),
      .s_hd1_valid        (hd_valid[1]),
      .s_hd1_ready        (hd_ready[1]),
      .s_hd1_data         (hd_data[`NRV_HD_W+:`NRV_HD_W]),
      .s_hd1_last         (hd_last[1]),
      .s_hd1_result       (hd_result[`NRV_CBR_W+:`NRV_CBR_W]),
      .m_out_wr_req_valid (wr_req_valid[WR_DEC]),
      .m_out_wr_req_ready (wr_req_ready[WR_DEC]),
      .m_out_wr_req_addr  (wr_req_addr[WR_DEC*ADDR_W+:ADDR_W]),
      .m_out_wr_req_len   (wr_req_len[WR_DEC*LEN_W+:LEN_W]),
      .m_out_wr_valid     (wr_valid[WR_DEC]),
      .m_out_wr_ready     (wr_ready[WR_DEC]),
      .m_out_wr_data      (wr_data[WR_DEC*DATA_W+:DATA_W]),
      .m_out_wr_last      (wr_last[WR_DEC]),
      .s_out_wr_resp_valid(wr_resp_valid[WR_DEC]),
      .s_out_wr_resp_ready(wr_resp_ready[WR_DEC]),
      .s_out_wr_resp_err  (wr_resp_err[WR_DEC]),
      .m_cpl_valid        (dec_cpl_valid),
      .m_cpl_ready        (dec_cpl_ready),
      .m_cpl_record       (dec_cpl_record)
  );

endmodule
