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
  localparam RD_TB = 2;
  localparam WR_DEC = 0;
  localparam WR_ENC = 1;
  localparam WR_CPL = 2;
  localparam ADDR_W = `NRV_AXI_ADDR_W;
  localparam LEN_W = `NRV_LEN_W;
  localparam DATA_W = `NRV_AXI_DATA_W;

  // Register file to job queue
  wire [       8*64-1:0] ring_desc_base;
  wire [        8*4-1:0] ring_size;
  wire [       8*16-1:0] ring_head;
  wire [       8*64-1:0] ring_cpl_base;
  wire [       8*16-1:0] ring_cpl_tail;
  wire [            7:0] ring_enable;
  wire [            7:0] ring_type;
  wire [        8*3-1:0] ring_prio;
  wire [            7:0] ring_ctrl_write;
  wire [            7:0] ring_abort;
  wire [            7:0] ring_flush;
  wire [       8*16-1:0] ring_tail;
  wire [       8*16-1:0] ring_cpl_head;
  wire [        8*2-1:0] ring_state;
  wire [            7:0] ring_busy;
  wire [        8*4-1:0] ring_err_cause;
  wire [       8*16-1:0] ring_err_slot;
  wire [        8*2-1:0] ring_err_info;
  wire                   irq_cpl_set;
  wire [            2:0] irq_cpl_ring;
  wire [            7:0] irq_err_set;
  wire                   stat_job_valid;
  wire                   stat_job_err;
  wire [`NRV_DESC_W-1:0] cmd_desc_unused;
  wire                   cmd_push_unused;
  wire                   cmd_abort_unused;
  wire                   cmd_flush_unused;
  wire                   port_enable_unused;

  // DMA client vectors
  wire [            2:0] rd_req_valid;
  wire [            2:0] rd_req_ready;
  wire [   3*ADDR_W-1:0] rd_req_addr;
  wire [    3*LEN_W-1:0] rd_req_len;
  wire [            2:0] rd_valid;
  wire [            2:0] rd_ready;
  wire [   3*DATA_W-1:0] rd_data;
  wire [            2:0] rd_last;
  wire [        3*2-1:0] rd_resp;
  wire [            2:0] wr_req_valid;
  wire [            2:0] wr_req_ready;
  wire [   3*ADDR_W-1:0] wr_req_addr;
  wire [    3*LEN_W-1:0] wr_req_len;
  wire [            2:0] wr_valid;
  wire [            2:0] wr_ready;
  wire [   3*DATA_W-1:0] wr_data;
  wire [            2:0] wr_last;
  wire [            2:0] wr_resp_valid;
  wire [            2:0] wr_resp_ready;
  wire [        3*2-1:0] wr_resp_code;

  // Jobs, records and abort
  wire                   dec_job_valid;
  wire                   dec_job_ready;
  wire [`NRV_DESC_W-1:0] dec_job_desc;
  wire [            2:0] dec_job_ring;
  wire [           15:0] dec_job_index;
  wire                   enc_job_valid;
  wire                   enc_job_ready;
  wire [`NRV_DESC_W-1:0] enc_job_desc;
  wire [            2:0] enc_job_ring;
  wire [           15:0] enc_job_index;
  wire                   dec_cpl_valid;
  wire                   dec_cpl_ready;
  wire [ `NRV_CPL_W-1:0] dec_cpl_record;
  wire                   enc_cpl_valid;
  wire                   enc_cpl_ready;
  wire [ `NRV_CPL_W-1:0] enc_cpl_record;
  wire                   abort_valid;
  wire [            2:0] abort_ring;
  wire                   soft_skip_unused;
  wire                   dec_queued;

  // Register file, DMA engine and decode path
  nrv_sys_shell #(
      .LANES  (LANES),
      .ENCODER(1),
      .INLINE (0)
  ) u_shell (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_axil_awvalid     (s_axil_awvalid),
      .s_axil_awready     (s_axil_awready),
      .s_axil_awaddr      (s_axil_awaddr),
      .s_axil_awprot      (s_axil_awprot),
      .s_axil_wvalid      (s_axil_wvalid),
      .s_axil_wready      (s_axil_wready),
      .s_axil_wdata       (s_axil_wdata),
      .s_axil_wstrb       (s_axil_wstrb),
      .s_axil_bvalid      (s_axil_bvalid),
      .s_axil_bready      (s_axil_bready),
      .s_axil_bresp       (s_axil_bresp),
      .s_axil_arvalid     (s_axil_arvalid),
      .s_axil_arready     (s_axil_arready),
      .s_axil_araddr      (s_axil_araddr),
      .s_axil_arprot      (s_axil_arprot),
      .s_axil_rvalid      (s_axil_rvalid),
      .s_axil_rready      (s_axil_rready),
      .s_axil_rdata       (s_axil_rdata),
      .s_axil_rresp       (s_axil_rresp),
      .m_axi_awid         (m_axi_awid),
      .m_axi_awaddr       (m_axi_awaddr),
      .m_axi_awlen        (m_axi_awlen),
      .m_axi_awsize       (m_axi_awsize),
      .m_axi_awburst      (m_axi_awburst),
      .m_axi_awcache      (m_axi_awcache),
      .m_axi_awprot       (m_axi_awprot),
      .m_axi_awvalid      (m_axi_awvalid),
      .m_axi_awready      (m_axi_awready),
      .m_axi_wdata        (m_axi_wdata),
      .m_axi_wstrb        (m_axi_wstrb),
      .m_axi_wlast        (m_axi_wlast),
      .m_axi_wvalid       (m_axi_wvalid),
      .m_axi_wready       (m_axi_wready),
      .m_axi_bid          (m_axi_bid),
      .m_axi_bresp        (m_axi_bresp),
      .m_axi_bvalid       (m_axi_bvalid),
      .m_axi_bready       (m_axi_bready),
      .m_axi_arid         (m_axi_arid),
      .m_axi_araddr       (m_axi_araddr),
      .m_axi_arlen        (m_axi_arlen),
      .m_axi_arsize       (m_axi_arsize),
      .m_axi_arburst      (m_axi_arburst),
      .m_axi_arcache      (m_axi_arcache),
      .m_axi_arprot       (m_axi_arprot),
      .m_axi_arvalid      (m_axi_arvalid),
      .m_axi_arready      (m_axi_arready),
      .m_axi_rid          (m_axi_rid),
      .m_axi_rdata        (m_axi_rdata),
      .m_axi_rresp        (m_axi_rresp),
      .m_axi_rlast        (m_axi_rlast),
      .m_axi_rvalid       (m_axi_rvalid),
      .m_axi_rready       (m_axi_rready),
      .irq                (irq),
      .port_enable        (port_enable_unused),
      .ring_desc_base     (ring_desc_base),
      .ring_size          (ring_size),
      .ring_head          (ring_head),
      .ring_cpl_base      (ring_cpl_base),
      .ring_cpl_tail      (ring_cpl_tail),
      .ring_enable        (ring_enable),
      .ring_type          (ring_type),
      .ring_prio          (ring_prio),
      .ring_ctrl_write    (ring_ctrl_write),
      .ring_abort         (ring_abort),
      .ring_flush         (ring_flush),
      .ring_tail          (ring_tail),
      .ring_cpl_head      (ring_cpl_head),
      .ring_state         (ring_state),
      .ring_busy          (ring_busy),
      .ring_err_cause     (ring_err_cause),
      .ring_err_slot      (ring_err_slot),
      .ring_err_info      (ring_err_info),
      .irq_cpl_set        (irq_cpl_set),
      .irq_cpl_ring       (irq_cpl_ring),
      .irq_err_set        (irq_err_set),
      .irq_cmd_drop       (1'b0),
      .stat_job_valid     (stat_job_valid),
      .stat_job_err       (stat_job_err),
      .cmd_desc           (cmd_desc_unused),
      .cmd_push           (cmd_push_unused),
      .cmd_abort          (cmd_abort_unused),
      .cmd_flush          (cmd_flush_unused),
      .cmd_status         (32'd0),
      .cmd_take           (1'b0),
      .dec_queued         (dec_queued),
      .s_rd_req_valid     (rd_req_valid),
      .s_rd_req_ready     (rd_req_ready),
      .s_rd_req_addr      (rd_req_addr),
      .s_rd_req_len       (rd_req_len),
      .m_rd_valid         (rd_valid),
      .m_rd_ready         (rd_ready),
      .m_rd_data          (rd_data),
      .m_rd_last          (rd_last),
      .m_rd_resp          (rd_resp),
      .s_wr_req_valid     (wr_req_valid),
      .s_wr_req_ready     (wr_req_ready),
      .s_wr_req_addr      (wr_req_addr),
      .s_wr_req_len       (wr_req_len),
      .s_wr_valid         (wr_valid),
      .s_wr_ready         (wr_ready),
      .s_wr_data          (wr_data),
      .s_wr_last          (wr_last),
      .m_wr_resp_valid    (wr_resp_valid),
      .m_wr_resp_ready    (wr_resp_ready),
      .m_wr_resp_code     (wr_resp_code),
      .s_job_valid        (dec_job_valid),
      .s_job_ready        (dec_job_ready),
      .s_job_desc         (dec_job_desc),
      .s_job_ring         (dec_job_ring),
      .s_job_index        (dec_job_index),
      .abort_valid        (abort_valid),
      .abort_ring         (abort_ring),
      .m_cpl_valid        (dec_cpl_valid),
      .m_cpl_ready        (dec_cpl_ready),
      .m_cpl_record       (dec_cpl_record),
      .soft_skip          (soft_skip_unused),
      .m_soft_rd_req_valid(rd_req_valid[RD_SOFT]),
      .m_soft_rd_req_ready(rd_req_ready[RD_SOFT]),
      .m_soft_rd_req_addr (rd_req_addr[RD_SOFT*ADDR_W+:ADDR_W]),
      .m_soft_rd_req_len  (rd_req_len[RD_SOFT*LEN_W+:LEN_W]),
      .s_soft_valid       (rd_valid[RD_SOFT]),
      .s_soft_ready       (rd_ready[RD_SOFT]),
      .s_soft_data        (rd_data[RD_SOFT*DATA_W+:DATA_W]),
      .s_soft_last        (rd_last[RD_SOFT]),
      .s_soft_resp        (rd_resp[RD_SOFT*2+:2]),
      .m_out_wr_req_valid (wr_req_valid[WR_DEC]),
      .m_out_wr_req_ready (wr_req_ready[WR_DEC]),
      .m_out_wr_req_addr  (wr_req_addr[WR_DEC*ADDR_W+:ADDR_W]),
      .m_out_wr_req_len   (wr_req_len[WR_DEC*LEN_W+:LEN_W]),
      .m_out_wr_valid     (wr_valid[WR_DEC]),
      .m_out_wr_ready     (wr_ready[WR_DEC]),
      .m_out_wr_data      (wr_data[WR_DEC*DATA_W+:DATA_W]),
      .m_out_wr_last      (wr_last[WR_DEC]),
      .m_out_wr_resp_valid(wr_resp_valid[WR_DEC]),
      .m_out_wr_resp_ready(wr_resp_ready[WR_DEC]),
      .m_out_wr_resp_code (wr_resp_code[WR_DEC*2+:2])
  );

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
      .s_desc_resp     (rd_resp[RD_DESC*2+:2]),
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
      .s_rec_resp_code (wr_resp_code[WR_CPL*2+:2]),
      .m_dec_job_valid (dec_job_valid),
      .m_dec_job_ready (dec_job_ready),
      .m_dec_job_desc  (dec_job_desc),
      .m_dec_job_ring  (dec_job_ring),
      .m_dec_job_index (dec_job_index),
      .s_dec_cpl_valid (dec_cpl_valid),
      .s_dec_cpl_ready (dec_cpl_ready),
      .s_dec_cpl_record(dec_cpl_record),
      .dec_queued      (dec_queued),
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

  // Encode path
  nrv_enc_path #(
      .LANES(LANES)
  ) u_enc_path (
      .clk                (clk),
      .rst_n              (rst_n),
      .s_job_valid        (enc_job_valid),
      .s_job_ready        (enc_job_ready),
      .s_job_desc         (enc_job_desc),
      .s_job_ring         (enc_job_ring),
      .s_job_index        (enc_job_index),
      .abort_valid        (abort_valid),
      .abort_ring         (abort_ring),
      .m_tb_rd_req_valid  (rd_req_valid[RD_TB]),
      .m_tb_rd_req_ready  (rd_req_ready[RD_TB]),
      .m_tb_rd_req_addr   (rd_req_addr[RD_TB*ADDR_W+:ADDR_W]),
      .m_tb_rd_req_len    (rd_req_len[RD_TB*LEN_W+:LEN_W]),
      .m_tb_rd_valid      (rd_valid[RD_TB]),
      .m_tb_rd_ready      (rd_ready[RD_TB]),
      .m_tb_rd_data       (rd_data[RD_TB*DATA_W+:DATA_W]),
      .m_tb_rd_last       (rd_last[RD_TB]),
      .m_tb_rd_resp       (rd_resp[RD_TB*2+:2]),
      .m_out_wr_req_valid (wr_req_valid[WR_ENC]),
      .m_out_wr_req_ready (wr_req_ready[WR_ENC]),
      .m_out_wr_req_addr  (wr_req_addr[WR_ENC*ADDR_W+:ADDR_W]),
      .m_out_wr_req_len   (wr_req_len[WR_ENC*LEN_W+:LEN_W]),
      .m_out_wr_valid     (wr_valid[WR_ENC]),
      .m_out_wr_ready     (wr_ready[WR_ENC]),
      .m_out_wr_data      (wr_data[WR_ENC*DATA_W+:DATA_W]),
      .m_out_wr_last      (wr_last[WR_ENC]),
      .m_out_wr_resp_valid(wr_resp_valid[WR_ENC]),
      .m_out_wr_resp_ready(wr_resp_ready[WR_ENC]),
      .m_out_wr_resp_code (wr_resp_code[WR_ENC*2+:2]),
      .m_cpl_valid        (enc_cpl_valid),
      .m_cpl_ready        (enc_cpl_ready),
      .m_cpl_record       (enc_cpl_record)
  );

endmodule
