// Rate recovery into the soft buffer

`include "nrv_defs.vh"

module nrv_rate_recover #(
    parameter LANES = `NRV_LANES
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       s_cmd_valid,
    output wire                       s_cmd_ready,
    input  wire [     `NRV_TBP_W-1:0] s_cmd_tbp,
    input  wire [     `NRV_CBP_W-1:0] s_cmd_cbp,
    input  wire [       `NRV_E_W-1:0] s_cmd_e,
    input  wire                       s_cmd_last_cb,
    input  wire [`NRV_AXI_ADDR_W-1:0] s_cmd_harq_addr,
    input  wire                       s_cmd_new_data,
    input  wire                       s_cmd_harq_en,
    input  wire                       s_cmd_drop,
    input  wire                       s_cmd_aborted,
    input  wire                       s_soft_valid,
    output wire                       s_soft_ready,
    input  wire [`NRV_AXI_DATA_W-1:0] s_soft_data,
    input  wire                       abort_valid,
    input  wire [    `NRV_RING_W-1:0] abort_ring,
    output wire                       m_sbuf_valid,
    input  wire                       m_sbuf_ready,
    output wire                       m_sbuf_header,
    output wire                       m_sbuf_drop,
    output wire [  64*`NRV_SUM_W-1:0] m_sbuf_data,
    output wire                       m_sbuf_last,
    output wire [     `NRV_TBP_W-1:0] m_sbuf_tbp,
    output wire [     `NRV_CBP_W-1:0] m_sbuf_cbp,
    output wire [`NRV_AXI_ADDR_W-1:0] m_sbuf_harq_addr,
    output wire                       m_sbuf_new_data,
    output wire                       m_sbuf_harq_en
);


  localparam N_W = `NRV_N_W;
  localparam E_W = `NRV_E_W;
  localparam BEAT_W = 64 * `NRV_LLR_W;
  localparam WORD_W = 64 * `NRV_SUM_W;
  localparam ROWS = 8;
  localparam RUN_W = 7;

  // Soft buffer in two banks of 64-entry words
  localparam S_WORDS = (66 * LANES + 63) / 64;
  localparam BANK_DEPTH = (S_WORDS + 1) / 2;
  localparam BANK_AW = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1;

  // Command setup

  wire take_cmd;
  wire setup_ready;
  wire [`NRV_TBP_W-1:0] setup_tbp;
  wire [`NRV_CBP_W-1:0] setup_cbp;
  wire [E_W-1:0] setup_e;
  wire setup_last_cb;
  wire [63:0] setup_harq_addr;
  wire setup_new_data;
  wire setup_harq_en;
  wire setup_drop;
  wire [3:0] setup_qm;
  wire [E_W-1:0] setup_row_length;
  wire [N_W-1:0] setup_gap_start;
  wire [N_W-1:0] setup_fill;
  wire [ROWS*N_W-1:0] setup_pointers;
  wire [ROWS-1:0] setup_before;

  nrv_rate_recover_setup u_setup (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_cmd_valid    (s_cmd_valid),
      .s_cmd_ready    (s_cmd_ready),
      .s_cmd_tbp      (s_cmd_tbp),
      .s_cmd_cbp      (s_cmd_cbp),
      .s_cmd_e        (s_cmd_e),
      .s_cmd_last_cb  (s_cmd_last_cb),
      .s_cmd_harq_addr(s_cmd_harq_addr),
      .s_cmd_new_data (s_cmd_new_data),
      .s_cmd_harq_en  (s_cmd_harq_en),
      .s_cmd_drop     (s_cmd_drop),
      .s_cmd_aborted  (s_cmd_aborted),
      .abort_valid    (abort_valid),
      .abort_ring     (abort_ring),
      .m_valid        (setup_ready),
      .m_ready        (take_cmd),
      .m_tbp          (setup_tbp),
      .m_cbp          (setup_cbp),
      .m_e            (setup_e),
      .m_last_cb      (setup_last_cb),
      .m_harq_addr    (setup_harq_addr),
      .m_new_data     (setup_new_data),
      .m_harq_en      (setup_harq_en),
      .m_drop         (setup_drop),
      .m_qm           (setup_qm),
      .m_row_length   (setup_row_length),
      .m_gap_start    (setup_gap_start),
      .m_fill         (setup_fill),
      .m_pointers     (setup_pointers),
      .m_before       (setup_before)
  );

  // Input realignment and row gather

  wire gathering;
  wire block_drop;
  wire [3:0] block_qm;
  wire gather_idle;
  wire pending_valid;
  wire [RUN_W-1:0] pending_count;
  wire [2:0] pending_row;
  wire [BEAT_W-1:0] pending_data;
  wire pending_release;

  nrv_rate_recover_gather u_gather (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_soft_valid    (s_soft_valid),
      .s_soft_ready    (s_soft_ready),
      .s_soft_data     (s_soft_data),
      .take_cmd        (take_cmd),
      .setup_e         (setup_e),
      .setup_last_cb   (setup_last_cb),
      .setup_qm        (setup_qm),
      .setup_row_length(setup_row_length),
      .gathering       (gathering),
      .block_drop      (block_drop),
      .block_qm        (block_qm),
      .gather_idle     (gather_idle),
      .pending_valid   (pending_valid),
      .pending_count   (pending_count),
      .pending_row     (pending_row),
      .pending_data    (pending_data),
      .pending_release (pending_release)
  );

  // Run walker and soft-buffer update

  wire update_idle;
  wire draining;
  wire drain_issue;
  wire [BANK_AW:0] drain_word;
  wire drain_written;
  wire [WORD_W-1:0] bank_rd_data0;
  wire [WORD_W-1:0] bank_rd_data1;

  nrv_rate_recover_update #(
      .BANK_DEPTH(BANK_DEPTH),
      .BANK_AW   (BANK_AW)
  ) u_update (
      .clk            (clk),
      .rst_n          (rst_n),
      .take_cmd       (take_cmd),
      .setup_ncb      (setup_tbp[`NRV_TBP_NCB]),
      .setup_gap_start(setup_gap_start),
      .setup_fill     (setup_fill),
      .setup_pointers (setup_pointers),
      .setup_before   (setup_before),
      .block_qm       (block_qm),
      .update_idle    (update_idle),
      .pending_valid  (pending_valid),
      .pending_count  (pending_count),
      .pending_row    (pending_row),
      .pending_data   (pending_data),
      .pending_release(pending_release),
      .draining       (draining),
      .drain_issue    (drain_issue),
      .drain_word     (drain_word),
      .drain_written  (drain_written),
      .bank_rd_data0  (bank_rd_data0),
      .bank_rd_data1  (bank_rd_data1)
  );

  // Code-block control and drain

  nrv_rate_recover_drain #(
      .BANK_DEPTH(BANK_DEPTH),
      .BANK_AW   (BANK_AW)
  ) u_drain (
      .clk             (clk),
      .rst_n           (rst_n),
      .setup_valid     (setup_ready),
      .take_cmd        (take_cmd),
      .setup_tbp       (setup_tbp),
      .setup_cbp       (setup_cbp),
      .setup_harq_addr (setup_harq_addr),
      .setup_new_data  (setup_new_data),
      .setup_harq_en   (setup_harq_en),
      .setup_drop      (setup_drop),
      .abort_valid     (abort_valid),
      .abort_ring      (abort_ring),
      .gathering       (gathering),
      .draining        (draining),
      .block_drop      (block_drop),
      .gather_idle     (gather_idle),
      .update_idle     (update_idle),
      .drain_issue     (drain_issue),
      .drain_word      (drain_word),
      .drain_written   (drain_written),
      .bank_rd_data0   (bank_rd_data0),
      .bank_rd_data1   (bank_rd_data1),
      .m_sbuf_valid    (m_sbuf_valid),
      .m_sbuf_ready    (m_sbuf_ready),
      .m_sbuf_header   (m_sbuf_header),
      .m_sbuf_drop     (m_sbuf_drop),
      .m_sbuf_data     (m_sbuf_data),
      .m_sbuf_last     (m_sbuf_last),
      .m_sbuf_tbp      (m_sbuf_tbp),
      .m_sbuf_cbp      (m_sbuf_cbp),
      .m_sbuf_harq_addr(m_sbuf_harq_addr),
      .m_sbuf_new_data (m_sbuf_new_data),
      .m_sbuf_harq_en  (m_sbuf_harq_en)
  );

endmodule
