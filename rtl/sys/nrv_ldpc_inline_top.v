// Narva-LDPC inline top

`include "nrv_defs.vh"

module nrv_ldpc_inline_top #(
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
    input  wire                       s_axis_soft_tvalid,
    output wire                       s_axis_soft_tready,
    input  wire [`NRV_AXI_DATA_W-1:0] s_axis_soft_tdata,
    input  wire [`NRV_AXI_STRB_W-1:0] s_axis_soft_tkeep,
    input  wire                       s_axis_soft_tlast,
    input  wire [     `NRV_TAG_W-1:0] s_axis_soft_tuser,
    output wire                       m_axis_dec_tvalid,
    input  wire                       m_axis_dec_tready,
    output wire [              255:0] m_axis_dec_tdata,
    output wire [               31:0] m_axis_dec_tkeep,
    output wire                       m_axis_dec_tlast,
    output wire [               63:0] m_axis_dec_tuser,
    output wire                       irq
);

  localparam ADDR_W = `NRV_AXI_ADDR_W;
  localparam LEN_W = `NRV_LEN_W;
  localparam DATA_W = `NRV_AXI_DATA_W;
  localparam TAG_W = `NRV_TAG_W;

  // Ring registers have no job queue behind them in this variant
  wire [       8*64-1:0] ring_desc_base_unused;
  wire [        8*4-1:0] ring_size_unused;
  wire [       8*16-1:0] ring_head_unused;
  wire [       8*64-1:0] ring_cpl_base_unused;
  wire [       8*16-1:0] ring_cpl_tail_unused;
  wire [            7:0] ring_enable_unused;
  wire [            7:0] ring_type_unused;
  wire [        8*3-1:0] ring_prio_unused;
  wire [            7:0] ring_ctrl_write_unused;
  wire [            7:0] ring_abort_unused;
  wire [            7:0] ring_flush_unused;

  // Only the HARQ clients of the DMA engine are used in this variant
  wire [            2:0] rd_req_ready_unused;
  wire [            2:0] rd_valid_unused;
  wire [   3*DATA_W-1:0] rd_data_unused;
  wire [            2:0] rd_last_unused;
  wire [        3*2-1:0] rd_resp_unused;
  wire [            2:0] wr_req_ready_unused;
  wire [            2:0] wr_ready_unused;
  wire [            2:0] wr_resp_valid_unused;
  wire [        3*2-1:0] wr_resp_code_unused;

  // Commands, jobs and records
  wire                   port_enable;
  wire                   cmd_push;
  wire                   cmd_abort;
  wire                   cmd_flush;
  wire                   cmd_cancel;
  wire                   cmd_cancel_abort;
  wire [`NRV_DESC_W-1:0] cmd_desc;
  wire                   cmd_drop;
  wire [           31:0] cmd_status;
  wire                   cmd_valid;
  wire                   cmd_ready;
  wire [`NRV_DESC_W-1:0] cmd_data;
  wire                   dec_job_valid;
  wire                   dec_job_ready;
  wire [`NRV_DESC_W-1:0] dec_job_desc;
  wire [           15:0] dec_job_index;
  wire                   dec_cpl_valid;
  wire                   dec_cpl_ready;
  wire [ `NRV_CPL_W-1:0] dec_cpl_record;
  wire                   soft_skip;
  wire                   soft_req_valid;
  wire                   soft_req_ready;
  wire [     ADDR_W-1:0] soft_req_addr_unused;
  wire [      LEN_W-1:0] soft_req_len;
  wire                   soft_valid;
  wire                   soft_ready;
  wire [     DATA_W-1:0] soft_data;
  wire                   soft_last;
  wire                   seq_valid;
  wire                   seq_ready;
  wire [            1:0] seq_code;
  wire                   seq_payload;
  wire [      TAG_W-1:0] seq_tag;
  wire                   len_valid;
  wire                   len_ready;
  wire                   len_err;
  wire                   out_req_valid;
  wire                   out_req_ready;
  wire [     ADDR_W-1:0] out_req_addr_unused;
  wire [      LEN_W-1:0] out_req_len;
  wire                   out_valid;
  wire                   out_ready;
  wire [     DATA_W-1:0] out_data;
  wire                   out_last_unused;
  wire                   out_resp_valid;
  wire                   out_resp_ready;
  wire                   job_done_valid;
  wire                   job_done_err;
  wire                   axis_soft_tready_int;
  wire                   axis_dec_tvalid_int;

  // Register file, DMA engine and decode path
  nrv_sys_shell #(
      .LANES  (LANES),
      .ENCODER(0),
      .INLINE (1)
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
      .port_enable        (port_enable),
      .ring_desc_base     (ring_desc_base_unused),
      .ring_size          (ring_size_unused),
      .ring_head          (ring_head_unused),
      .ring_cpl_base      (ring_cpl_base_unused),
      .ring_cpl_tail      (ring_cpl_tail_unused),
      .ring_enable        (ring_enable_unused),
      .ring_type          (ring_type_unused),
      .ring_prio          (ring_prio_unused),
      .ring_ctrl_write    (ring_ctrl_write_unused),
      .ring_abort         (ring_abort_unused),
      .ring_flush         (ring_flush_unused),
      .ring_tail          ({(8 * 16) {1'b0}}),
      .ring_cpl_head      ({(8 * 16) {1'b0}}),
      .ring_state         ({(8 * 2) {1'b0}}),
      .ring_busy          (8'd0),
      .ring_err_cause     ({(8 * 4) {1'b0}}),
      .ring_err_slot      ({(8 * 16) {1'b0}}),
      .ring_err_info      ({(8 * 2) {1'b0}}),
      .irq_cpl_set        (1'b0),
      .irq_cpl_ring       (3'd0),
      .irq_err_set        (8'd0),
      .irq_cmd_drop       (cmd_drop),
      .stat_job_valid     (job_done_valid),
      .stat_job_err       (job_done_err),
      .cmd_desc           (cmd_desc),
      .cmd_push           (cmd_push),
      .cmd_abort          (cmd_abort),
      .cmd_flush          (cmd_flush),
      .cmd_status         (cmd_status),
      .cmd_take           (cmd_valid && cmd_ready),
      .dec_queued         (1'b0),
      .s_rd_req_valid     (3'b000),
      .s_rd_req_ready     (rd_req_ready_unused),
      .s_rd_req_addr      ({(3 * ADDR_W) {1'b0}}),
      .s_rd_req_len       ({(3 * LEN_W) {1'b0}}),
      .m_rd_valid         (rd_valid_unused),
      .m_rd_ready         (3'b111),
      .m_rd_data          (rd_data_unused),
      .m_rd_last          (rd_last_unused),
      .m_rd_resp          (rd_resp_unused),
      .s_wr_req_valid     (3'b000),
      .s_wr_req_ready     (wr_req_ready_unused),
      .s_wr_req_addr      ({(3 * ADDR_W) {1'b0}}),
      .s_wr_req_len       ({(3 * LEN_W) {1'b0}}),
      .s_wr_valid         (3'b000),
      .s_wr_ready         (wr_ready_unused),
      .s_wr_data          ({(3 * DATA_W) {1'b0}}),
      .s_wr_last          (3'b000),
      .m_wr_resp_valid    (wr_resp_valid_unused),
      .m_wr_resp_ready    (3'b111),
      .m_wr_resp_code     (wr_resp_code_unused),
      .s_job_valid        (dec_job_valid),
      .s_job_ready        (dec_job_ready),
      .s_job_desc         (dec_job_desc),
      .s_job_ring         (3'd0),
      .s_job_index        (dec_job_index),
      .abort_valid        (cmd_abort),
      .abort_ring         (3'd0),
      .m_cpl_valid        (dec_cpl_valid),
      .m_cpl_ready        (dec_cpl_ready),
      .m_cpl_record       (dec_cpl_record),
      .soft_skip          (soft_skip),
      .m_soft_rd_req_valid(soft_req_valid),
      .m_soft_rd_req_ready(soft_req_ready),
      .m_soft_rd_req_addr (soft_req_addr_unused),
      .m_soft_rd_req_len  (soft_req_len),
      .s_soft_valid       (soft_valid),
      .s_soft_ready       (soft_ready),
      .s_soft_data        (soft_data),
      .s_soft_last        (soft_last),
      .s_soft_resp        (2'b00),
      .m_out_wr_req_valid (out_req_valid),
      .m_out_wr_req_ready (out_req_ready),
      .m_out_wr_req_addr  (out_req_addr_unused),
      .m_out_wr_req_len   (out_req_len),
      .m_out_wr_valid     (out_valid),
      .m_out_wr_ready     (out_ready),
      .m_out_wr_data      (out_data),
      .m_out_wr_last      (out_last_unused),
      .m_out_wr_resp_valid(out_resp_valid),
      .m_out_wr_resp_ready(out_resp_ready),
      .m_out_wr_resp_code (2'b00)
  );

  // Command FIFO
  nrv_cmd_fifo u_cmd_fifo (
      .clk           (clk),
      .rst_n         (rst_n),
      .push          (cmd_push),
      .push_desc     (cmd_desc),
      .ctrl_abort    (cmd_abort),
      .ctrl_flush    (cmd_flush),
      .drop          (cmd_drop),
      .status        (cmd_status),
      .m_valid       (cmd_valid),
      .m_ready       (cmd_ready),
      .m_data        (cmd_data),
      .m_cancel      (cmd_cancel),
      .m_cancel_abort(cmd_cancel_abort)
  );

  // Soft-bit stream in
  nrv_inline_in u_inline_in (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_cmd_valid       (cmd_valid),
      .s_cmd_ready       (cmd_ready),
      .s_cmd_data        (cmd_data),
      .s_cmd_cancel      (cmd_cancel),
      .s_cmd_cancel_abort(cmd_cancel_abort),
      .s_abort           (cmd_abort),
      .s_axis_tvalid     (s_axis_soft_tvalid && port_enable),
      .s_axis_tready     (axis_soft_tready_int),
      .s_axis_tdata      (s_axis_soft_tdata),
      .s_axis_tkeep      (s_axis_soft_tkeep),
      .s_axis_tlast      (s_axis_soft_tlast),
      .s_axis_tuser      (s_axis_soft_tuser),
      .m_job_valid       (dec_job_valid),
      .m_job_ready       (dec_job_ready),
      .m_job_desc        (dec_job_desc),
      .m_job_index       (dec_job_index),
      .soft_skip         (soft_skip),
      .s_rd_req_valid    (soft_req_valid),
      .s_rd_req_ready    (soft_req_ready),
      .s_rd_req_len      (soft_req_len),
      .m_rd_valid        (soft_valid),
      .m_rd_ready        (soft_ready),
      .m_rd_data         (soft_data),
      .m_rd_last         (soft_last),
      .m_seq_valid       (seq_valid),
      .m_seq_ready       (seq_ready),
      .m_seq_code        (seq_code),
      .m_seq_payload     (seq_payload),
      .m_seq_tag         (seq_tag),
      .m_len_valid       (len_valid),
      .m_len_ready       (len_ready),
      .m_len_err         (len_err)
  );

  assign s_axis_soft_tready = axis_soft_tready_int && port_enable;

  // Decoded blocks out
  nrv_inline_out u_inline_out (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_seq_valid    (seq_valid),
      .s_seq_ready    (seq_ready),
      .s_seq_code     (seq_code),
      .s_seq_payload  (seq_payload),
      .s_seq_tag      (seq_tag),
      .s_len_valid    (len_valid),
      .s_len_ready    (len_ready),
      .s_len_err      (len_err),
      .ctrl_abort     (cmd_abort),
      .s_wr_req_valid (out_req_valid),
      .s_wr_req_ready (out_req_ready),
      .s_wr_req_len   (out_req_len),
      .s_wr_valid     (out_valid),
      .s_wr_ready     (out_ready),
      .s_wr_data      (out_data),
      .m_wr_resp_valid(out_resp_valid),
      .m_wr_resp_ready(out_resp_ready),
      .s_cpl_valid    (dec_cpl_valid),
      .s_cpl_ready    (dec_cpl_ready),
      .s_cpl_record   (dec_cpl_record),
      .m_axis_tvalid  (axis_dec_tvalid_int),
      .m_axis_tready  (m_axis_dec_tready && port_enable),
      .m_axis_tdata   (m_axis_dec_tdata),
      .m_axis_tkeep   (m_axis_dec_tkeep),
      .m_axis_tlast   (m_axis_dec_tlast),
      .m_axis_tuser   (m_axis_dec_tuser),
      .job_done_valid (job_done_valid),
      .job_done_err   (job_done_err)
  );

  assign m_axis_dec_tvalid = axis_dec_tvalid_int && port_enable;

endmodule
