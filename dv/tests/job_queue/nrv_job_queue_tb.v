// Job queue testbench top

`include "nrv_defs.vh"

module nrv_job_queue_tb (
    input wire clk,
    input wire rst_n,

    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    input  wire [11:0] s_axil_awaddr,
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
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,
    output wire        irq,

    output wire [  `NRV_AXI_ID_W-1:0] m_axi_awid,
    output wire [`NRV_AXI_ADDR_W-1:0] m_axi_awaddr,
    output wire [                7:0] m_axi_awlen,
    output wire [                2:0] m_axi_awsize,
    output wire [                1:0] m_axi_awburst,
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
    output wire                       m_axi_arvalid,
    input  wire                       m_axi_arready,
    input  wire [  `NRV_AXI_ID_W-1:0] m_axi_rid,
    input  wire [`NRV_AXI_DATA_W-1:0] m_axi_rdata,
    input  wire [                1:0] m_axi_rresp,
    input  wire                       m_axi_rlast,
    input  wire                       m_axi_rvalid,
    output wire                       m_axi_rready,

    output wire                   m_dec_job_valid,
    input  wire                   m_dec_job_ready,
    output wire [`NRV_DESC_W-1:0] m_dec_job_desc,
    output wire [            2:0] m_dec_job_ring,
    output wire [           15:0] m_dec_job_index,
    input  wire                   s_dec_cpl_valid,
    output wire                   s_dec_cpl_ready,
    input  wire [ `NRV_CPL_W-1:0] s_dec_cpl_record,
    output wire                   m_enc_job_valid,
    input  wire                   m_enc_job_ready,
    output wire [`NRV_DESC_W-1:0] m_enc_job_desc,
    output wire [            2:0] m_enc_job_ring,
    output wire [           15:0] m_enc_job_index,
    input  wire                   s_enc_cpl_valid,
    output wire                   s_enc_cpl_ready,
    input  wire [ `NRV_CPL_W-1:0] s_enc_cpl_record,
    output wire                   abort_valid,
    output wire [            2:0] abort_ring,

    input wire                       stat_cb_valid,
    input wire                       stat_cb_good,
    input wire [    `NRV_ITER_W-1:0] stat_cb_iters,
    input wire [`NRV_SKIP_CNT_W-1:0] stat_cb_skipped,
    input wire [                1:0] stat_left_out,
    input wire                       dec_path_idle
);

  wire [8*64-1:0] ring_desc_base;
  wire [ 8*4-1:0] ring_size;
  wire [8*16-1:0] ring_head;
  wire [8*64-1:0] ring_cpl_base;
  wire [8*16-1:0] ring_cpl_tail;
  wire [     7:0] ring_enable;
  wire [     7:0] ring_type;
  wire [ 8*3-1:0] ring_prio;
  wire [     7:0] ring_ctrl_write;
  wire [     7:0] ring_abort;
  wire [     7:0] ring_flush;
  wire [8*16-1:0] ring_tail;
  wire [8*16-1:0] ring_cpl_head;
  wire [ 8*2-1:0] ring_state;
  wire [     7:0] ring_busy;
  wire [ 8*4-1:0] ring_err_cause;
  wire [8*16-1:0] ring_err_slot;
  wire [ 8*2-1:0] ring_err_info;
  wire            irq_cpl_set;
  wire [     2:0] irq_cpl_ring;
  wire [     7:0] irq_err_set;
  wire            stat_job_valid;
  wire            stat_job_err;
  wire            dec_queued;

  wire [     3:0] rd_req_valid;
  wire [     3:0] rd_req_ready;
  wire [   255:0] rd_req_addr;
  wire [   127:0] rd_req_len;
  wire [     3:0] rd_valid;
  wire [     3:0] rd_ready;
  wire [  2047:0] rd_data;
  wire [     3:0] rd_last;
  wire [     7:0] rd_resp;
  wire [     3:0] wr_req_valid;
  wire [     3:0] wr_req_ready;
  wire [   255:0] wr_req_addr;
  wire [   127:0] wr_req_len;
  wire [     3:0] wr_valid;
  wire [     3:0] wr_ready;
  wire [  2047:0] wr_data;
  wire [     3:0] wr_last;
  wire [     3:0] wr_resp_valid;
  wire [     3:0] wr_resp_ready;
  wire [     7:0] wr_resp_code;

  wire            desc_req_valid;
  wire [    63:0] desc_req_addr;
  wire [    31:0] desc_req_len;
  wire            rec_req_valid;
  wire [    63:0] rec_req_addr;
  wire [    31:0] rec_req_len;
  wire            rec_valid;
  wire [   511:0] rec_data;
  wire            rec_last;
  wire            desc_ready;
  wire            rec_resp_ready;

  nrv_regfile u_regfile (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_axil_awvalid (s_axil_awvalid),
      .s_axil_awready (s_axil_awready),
      .s_axil_awaddr  (s_axil_awaddr),
      .s_axil_awprot  (3'd0),
      .s_axil_wvalid  (s_axil_wvalid),
      .s_axil_wready  (s_axil_wready),
      .s_axil_wdata   (s_axil_wdata),
      .s_axil_wstrb   (s_axil_wstrb),
      .s_axil_bvalid  (s_axil_bvalid),
      .s_axil_bready  (s_axil_bready),
      .s_axil_bresp   (s_axil_bresp),
      .s_axil_arvalid (s_axil_arvalid),
      .s_axil_arready (s_axil_arready),
      .s_axil_araddr  (s_axil_araddr),
      .s_axil_arprot  (3'd0),
      .s_axil_rvalid  (s_axil_rvalid),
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
      .stat_cb_skipped(stat_cb_skipped),
      .stat_left_out  (stat_left_out),
      .irq            (irq),
      .cmd_desc       (),
      .cmd_push       (),
      .cmd_abort      (),
      .cmd_flush      (),
      .cmd_status     (32'd0),
      .cmd_take       (1'b0),
      .dec_queued     (dec_queued),
      .dec_path_idle  (dec_path_idle),
      .offset_adj_bg1 (),
      .offset_adj_bg2 (),
      .min1_corr_en   ()
  );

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
      .m_desc_req_valid(desc_req_valid),
      .m_desc_req_ready(rd_req_ready[0]),
      .m_desc_req_addr (desc_req_addr),
      .m_desc_req_len  (desc_req_len),
      .s_desc_valid    (rd_valid[0]),
      .s_desc_ready    (desc_ready),
      .s_desc_data     (rd_data[511:0]),
      .s_desc_last     (rd_last[0]),
      .s_desc_resp     (rd_resp[1:0]),
      .m_rec_req_valid (rec_req_valid),
      .m_rec_req_ready (wr_req_ready[3]),
      .m_rec_req_addr  (rec_req_addr),
      .m_rec_req_len   (rec_req_len),
      .m_rec_valid     (rec_valid),
      .m_rec_ready     (wr_ready[3]),
      .m_rec_data      (rec_data),
      .m_rec_last      (rec_last),
      .s_rec_resp_valid(wr_resp_valid[3]),
      .s_rec_resp_ready(rec_resp_ready),
      .s_rec_resp_code (wr_resp_code[7:6]),
      .m_dec_job_valid (m_dec_job_valid),
      .m_dec_job_ready (m_dec_job_ready),
      .m_dec_job_desc  (m_dec_job_desc),
      .m_dec_job_ring  (m_dec_job_ring),
      .m_dec_job_index (m_dec_job_index),
      .s_dec_cpl_valid (s_dec_cpl_valid),
      .s_dec_cpl_ready (s_dec_cpl_ready),
      .s_dec_cpl_record(s_dec_cpl_record),
      .dec_queued      (dec_queued),
      .m_enc_job_valid (m_enc_job_valid),
      .m_enc_job_ready (m_enc_job_ready),
      .m_enc_job_desc  (m_enc_job_desc),
      .m_enc_job_ring  (m_enc_job_ring),
      .m_enc_job_index (m_enc_job_index),
      .s_enc_cpl_valid (s_enc_cpl_valid),
      .s_enc_cpl_ready (s_enc_cpl_ready),
      .s_enc_cpl_record(s_enc_cpl_record),
      .abort_valid     (abort_valid),
      .abort_ring      (abort_ring)
  );

  // Only the descriptor reader and the record writer are used here
  assign rd_req_valid  = {3'd0, desc_req_valid};
  assign rd_req_addr   = {192'd0, desc_req_addr};
  assign rd_req_len    = {96'd0, desc_req_len};
  assign rd_ready      = {3'd0, desc_ready};
  assign wr_req_valid  = {rec_req_valid, 3'd0};
  assign wr_req_addr   = {rec_req_addr, 192'd0};
  assign wr_req_len    = {rec_req_len, 96'd0};
  assign wr_valid      = {rec_valid, 3'd0};
  assign wr_data       = {rec_data, 1536'd0};
  assign wr_last       = {rec_last, 3'd0};
  assign wr_resp_ready = {rec_resp_ready, 3'd0};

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
      .rd_resp      (rd_resp),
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
      .wr_resp_code (wr_resp_code),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awcache(),
      .m_axi_awprot (),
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
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arcache(),
      .m_axi_arprot (),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready)
  );

endmodule
