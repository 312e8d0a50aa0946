// HARQ combining and decoder-core load stream

`include "nrv_defs.vh"

module nrv_harq_combine (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       s_sbuf_valid,
    output wire                       s_sbuf_ready,
    input  wire                       s_sbuf_header,
    input  wire                       s_sbuf_drop,
    input  wire [  64*`NRV_SUM_W-1:0] s_sbuf_data,
    // The beat count comes from Ncb, so the last flag is only checked by the bound checker,
    // and only the geometry fields of the parameter bus are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                       s_sbuf_last,
    input  wire [     `NRV_TBP_W-1:0] s_sbuf_tbp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [     `NRV_CBP_W-1:0] s_sbuf_cbp,
    input  wire [`NRV_AXI_ADDR_W-1:0] s_sbuf_harq_addr,
    input  wire                       s_sbuf_new_data,
    input  wire                       s_sbuf_harq_en,
    input  wire                       abort_valid,
    input  wire [    `NRV_RING_W-1:0] abort_ring,
    // HARQ fetch through the expander, in 64-entry groups of 8-bit values
    output wire                       m_harq_rd_req_valid,
    input  wire                       m_harq_rd_req_ready,
    output wire [`NRV_AXI_ADDR_W-1:0] m_harq_rd_req_addr,
    output wire [     `NRV_LEN_W-1:0] m_harq_rd_req_len,
    output wire [`NRV_HARQ_FMT_W-1:0] m_harq_rd_req_fmt,
    output wire [       `NRV_N_W-1:0] m_harq_rd_req_ncb,
    input  wire                       m_harq_rd_valid,
    output wire                       m_harq_rd_ready,
    input  wire [`NRV_AXI_DATA_W-1:0] m_harq_rd_data,
    input  wire                       m_harq_rd_last,
    input  wire [                1:0] m_harq_rd_resp,
    // HARQ write-back through the compressor, in the same groups
    output wire                       m_harq_wr_req_valid,
    input  wire                       m_harq_wr_req_ready,
    output wire [`NRV_AXI_ADDR_W-1:0] m_harq_wr_req_addr,
    output wire [     `NRV_LEN_W-1:0] m_harq_wr_req_len,
    output wire [`NRV_HARQ_FMT_W-1:0] m_harq_wr_req_fmt,
    output wire [       `NRV_N_W-1:0] m_harq_wr_req_ncb,
    output wire                       m_harq_wr_valid,
    input  wire                       m_harq_wr_ready,
    output wire [`NRV_AXI_DATA_W-1:0] m_harq_wr_data,
    output wire                       m_harq_wr_last,
    input  wire                       m_harq_wr_resp_valid,
    output wire                       m_harq_wr_resp_ready,
    input  wire [                1:0] m_harq_wr_resp_code,
    output wire                       m_load_valid,
    input  wire                       m_load_ready,
    output wire [     `NRV_CBP_W-1:0] m_load_params,
    output wire [`NRV_AXI_DATA_W-1:0] m_load_llr,
    output wire [               63:0] m_load_filler,
    output wire                       m_load_last,
    output wire                       m_status_valid,
    input  wire                       m_status_ready,
    output wire [     `NRV_TAG_W-1:0] m_status_tag,
    output wire [                1:0] m_status_resp,
    output wire [                3:0] m_status_phase
);

  localparam LLR_W = `NRV_LLR_W;
  localparam SUM_W = `NRV_SUM_W;
  localparam N_W = `NRV_N_W;
  localparam FMT_W = `NRV_HARQ_FMT_W;
  localparam BYTES_W = `NRV_HARQ_BYTES_W;
  localparam TAG_W = `NRV_TAG_W;
  localparam BEAT_W = 64 * LLR_W;
  localparam BEATS_W = N_W - 5;
  localparam REL_W = N_W + 2;
  localparam OUTSTANDING_W = 4;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_RUN = 2'd1;
  localparam [1:0] ST_FINISH = 2'd2;

  localparam STATUS_W = TAG_W + 3;
  localparam STATUS_DEPTH = 4;
  localparam STATUS_AW = 2;

  // Combined LLR limits
  localparam [LLR_W-1:0] LLR_MAX = 8'sd127;
  localparam [SUM_W:0] SUM_MAX = 13'sd127;
  localparam [SUM_W:0] SUM_MIN = -13'sd127;

  genvar lane;

  // Port enable one cycle after reset
  reg ports_on_reg;
  always @(posedge clk) begin
    if (!rst_n) ports_on_reg <= 1'b0;
    else ports_on_reg <= 1'b1;
  end

  reg [1:0] state_reg;
  reg [`NRV_CBP_W-1:0] cbp_reg;
  reg [63:0] harq_addr_reg;
  reg [N_W-1:0] ncb_reg;
  reg [FMT_W-1:0] fmt_reg;
  reg [BYTES_W-1:0] bytes_reg;
  reg fetch_reg;
  reg harq_en_reg;
  reg [BEATS_W-1:0] words_reg;
  reg [BEATS_W-1:0] load_beats_reg;
  reg [BEATS_W-1:0] lead_beats_reg;
  reg [6:0] lead_shift_reg;
  reg fetch_pending_reg;
  reg write_pending_reg;
  reg [1:0] fetch_resp_reg;
  reg [OUTSTANDING_W-1:0] outstanding_reg;

  wire status_push;
  wire status_fifo_ready;
  wire run_done;

  // Code-block geometry from the header
  wire header_bg2 = s_sbuf_tbp[`NRV_TBP_BG2];
  wire [8:0] header_zc = s_sbuf_tbp[`NRV_TBP_ZC];
  wire [N_W-1:0] header_ncb = s_sbuf_tbp[`NRV_TBP_NCB];
  wire [N_W-1:0] header_zc_wide = {{(N_W - 9) {1'b0}}, header_zc};
  wire [       N_W-1:0] header_positions = header_bg2 ? (header_zc_wide << 5) + (header_zc_wide << 4) + (header_zc_wide << 2) :
                                                   (header_zc_wide << 6) + (header_zc_wide << 2);
  wire [N_W-1:0] header_punctured = header_zc_wide << 1;
  wire [   BEATS_W-1:0] header_load_beats = header_positions[N_W-1:6] + {{(BEATS_W - 1) {1'b0}}, (header_positions[5:0] != 6'd0)};
  wire [   BEATS_W-1:0] header_words = header_ncb[N_W-1:6] + {{(BEATS_W - 1) {1'b0}}, (header_ncb[5:0] != 6'd0)};
  wire [N_W-1:0] header_gap_start = s_sbuf_tbp[`NRV_TBP_KPRIME] - header_punctured;
  wire [N_W-1:0] header_gap_end = s_sbuf_tbp[`NRV_TBP_K] - header_punctured;

  // A code block counts as streamed once its header is taken, and an abort after that
  // lets it complete
  wire header_abort = abort_valid && (s_sbuf_cbp[`NRV_CBP_TAG] >> 13) == {13'd0, abort_ring};
  wire header_take = (state_reg == ST_IDLE) && s_sbuf_valid && s_sbuf_header && status_fifo_ready;
  wire header_skip = header_take && (s_sbuf_drop || header_abort);
  wire header_start = header_take && !header_skip;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE: if (header_start) state_reg <= ST_RUN;
        ST_RUN:  if (run_done) state_reg <= ST_FINISH;
        default: if (status_fifo_ready) state_reg <= ST_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_reg   <= 1'b0;
      harq_en_reg <= 1'b0;
    end else if (header_start) begin
      fetch_reg   <= s_sbuf_harq_en && !s_sbuf_new_data;
      harq_en_reg <= s_sbuf_harq_en;
    end
  end

  always @(posedge clk) begin
    if (header_start) begin
      cbp_reg        <= s_sbuf_cbp;
      harq_addr_reg  <= s_sbuf_harq_addr;
      ncb_reg        <= header_ncb;
      fmt_reg        <= s_sbuf_tbp[`NRV_TBP_HARQ_FMT];
      bytes_reg      <= s_sbuf_tbp[`NRV_TBP_HARQ_BYTES];
      words_reg      <= header_words;
      load_beats_reg <= header_load_beats;
      lead_beats_reg <= {1'b0, header_punctured[N_W-1:6]};
      lead_shift_reg <= 7'd64 - {1'b0, header_punctured[5:0]};
    end
  end

  // HARQ requests

  // A fetch waits until every earlier write-back has its response. That is
  // stricter than waiting only for write-backs that overlap the buffer, and
  // needs no address compare.
  assign m_harq_rd_req_valid = fetch_pending_reg && (outstanding_reg == {OUTSTANDING_W{1'b0}});
  assign m_harq_rd_req_addr  = harq_addr_reg;
  assign m_harq_rd_req_len   = {{(`NRV_LEN_W - BYTES_W) {1'b0}}, bytes_reg};
  assign m_harq_rd_req_fmt   = fmt_reg;
  assign m_harq_rd_req_ncb   = ncb_reg;

  // Issue the write-back after the fetch so that it never counts against it
  assign m_harq_wr_req_valid = write_pending_reg && !fetch_pending_reg;
  assign m_harq_wr_req_addr  = harq_addr_reg;
  assign m_harq_wr_req_len   = {{(`NRV_LEN_W - BYTES_W) {1'b0}}, bytes_reg};
  assign m_harq_wr_req_fmt   = fmt_reg;
  assign m_harq_wr_req_ncb   = ncb_reg;

  wire wr_req_accept = m_harq_wr_req_valid && m_harq_wr_req_ready;
  wire resp_accept = m_harq_wr_resp_valid && m_harq_wr_resp_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      fetch_pending_reg <= 1'b0;
      write_pending_reg <= 1'b0;
      outstanding_reg   <= {OUTSTANDING_W{1'b0}};
    end else begin
      if (header_start) begin
        fetch_pending_reg <= s_sbuf_harq_en && !s_sbuf_new_data;
        write_pending_reg <= s_sbuf_harq_en;
      end else begin
        if (m_harq_rd_req_valid && m_harq_rd_req_ready) fetch_pending_reg <= 1'b0;
        if (wr_req_accept) write_pending_reg <= 1'b0;
      end
      if (wr_req_accept && !resp_accept) outstanding_reg <= outstanding_reg + 1'b1;
      else if (resp_accept && !wr_req_accept) outstanding_reg <= outstanding_reg - 1'b1;
    end
  end

  // Combine S with the fetched buffer

  reg [BEATS_W-1:0] joined_reg;
  reg [REL_W-1:0] relative_gap_start_reg;
  reg [REL_W-1:0] relative_gap_end_reg;
  reg [REL_W-1:0] relative_ncb_reg;
  reg combined_valid_reg;
  reg [BEAT_W-1:0] combined_llr_reg;
  reg [63:0] combined_fill_reg;
  wire combined_take;
  wire combined_ready = !combined_valid_reg || combined_take;

  wire                  data_beat = (state_reg == ST_RUN) && s_sbuf_valid && !s_sbuf_header &&
                                    (joined_reg != words_reg);
  wire held_valid = !fetch_reg || m_harq_rd_valid;
  wire join_fire = data_beat && held_valid && combined_ready;

  assign s_sbuf_ready = ports_on_reg && (header_take || (data_beat && held_valid && combined_ready));
  assign m_harq_rd_ready = ports_on_reg && (state_reg == ST_RUN) && fetch_reg && data_beat && combined_ready;

  // Lanes below a bound, from a position relative to the beat
  function [63:0] below;
    input [REL_W-1:0] rel;
    begin
      if (rel[REL_W-1]) below = 64'd0;
      else if (rel >= 64) below = {64{1'b1}};
      else below = (64'd1 << rel[5:0]) - 64'd1;
    end
  endfunction

  wire [63:0] join_fill = below(relative_gap_end_reg) & ~below(relative_gap_start_reg);
  wire [63:0] join_inside = below(relative_ncb_reg);
  wire [BEAT_W-1:0] join_llr;

  generate
    for (lane = 0; lane < 64; lane = lane + 1) begin : g_lane
      wire [LLR_W-1:0] held = fetch_reg ? m_harq_rd_data[lane*LLR_W+:LLR_W] : {LLR_W{1'b0}};
      wire [SUM_W-1:0] sum = s_sbuf_data[lane*SUM_W+:SUM_W];
      wire [SUM_W:0] total = {sum[SUM_W-1], sum} + {{(SUM_W - LLR_W + 1) {held[LLR_W-1]}}, held};
      wire over = !total[SUM_W] && ($signed(total) > $signed(SUM_MAX));
      wire under = total[SUM_W] && ($signed(total) < $signed(SUM_MIN));
      wire [LLR_W-1:0] clipped = over ? LLR_MAX : under ? -LLR_MAX : total[LLR_W-1:0];
      assign join_llr[lane*LLR_W+:LLR_W] = join_fill[lane] ? LLR_MAX :
                                           join_inside[lane] ? clipped : {LLR_W{1'b0}};
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      combined_valid_reg <= 1'b0;
      fetch_resp_reg <= 2'b00;
    end else begin
      if (join_fire) combined_valid_reg <= 1'b1;
      else if (combined_take) combined_valid_reg <= 1'b0;
      if (header_start) fetch_resp_reg <= 2'b00;
      else if (m_harq_rd_valid && m_harq_rd_ready && m_harq_rd_last)
        fetch_resp_reg <= m_harq_rd_resp;
    end
  end

  always @(posedge clk) begin
    if (header_start) begin
      joined_reg             <= {BEATS_W{1'b0}};
      relative_gap_start_reg <= {2'b00, header_gap_start};
      relative_gap_end_reg   <= {2'b00, header_gap_end};
      relative_ncb_reg       <= {2'b00, header_ncb};
    end else if (join_fire) begin
      joined_reg             <= joined_reg + 1'b1;
      relative_gap_start_reg <= relative_gap_start_reg - 64;
      relative_gap_end_reg   <= relative_gap_end_reg - 64;
      relative_ncb_reg       <= relative_ncb_reg - 64;
    end
    if (join_fire) begin
      combined_llr_reg  <= join_llr;
      combined_fill_reg <= join_fill;
    end
  end

  // Write-back data

  reg  [BEATS_W-1:0] pushed_reg;
  wire               writeback_ready;
  wire               writeback_valid;
  wire [   BEAT_W:0] writeback_data;
  // The handshakes alone control both FIFOs, so their levels are not used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [        2:0] writeback_level;
  /* verilator lint_on UNUSEDSIGNAL */

  nrv_fifo #(
      .WIDTH (BEAT_W + 1),
      .DEPTH (4),
      .ADDR_W(2)
  ) u_wb_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(combined_take && harq_en_reg),
      .s_ready(writeback_ready),
      .s_data ({(pushed_reg == words_reg - 1'b1), combined_llr_reg}),
      .m_valid(writeback_valid),
      .m_ready(m_harq_wr_ready && ports_on_reg),
      .m_data (writeback_data),
      .level  (writeback_level)
  );

  assign m_harq_wr_valid = writeback_valid && ports_on_reg;
  assign m_harq_wr_data  = writeback_data[BEAT_W-1:0];
  assign m_harq_wr_last  = writeback_data[BEAT_W];

  // Load stream in codeword order

  reg [BEATS_W-1:0] load_count_reg;
  reg [BEAT_W-1:0] prev_llr_reg;
  reg [63:0] prev_fill_reg;
  reg load_valid_reg;
  reg [BEAT_W-1:0] load_llr_reg;
  reg [63:0] load_fill_reg;
  reg [`NRV_CBP_W-1:0] load_params_reg;
  reg load_last_reg;

  wire load_slot = !load_valid_reg || m_load_ready;
  wire load_more = (state_reg == ST_RUN) && (load_count_reg != load_beats_reg);
  wire need_comb = (load_count_reg >= lead_beats_reg) && (pushed_reg != words_reg);
  wire               load_step = load_more && load_slot &&
                                 (!need_comb || (combined_valid_reg && (!harq_en_reg || writeback_ready)));

  assign combined_take = load_step && need_comb;

  wire [  BEAT_W-1:0] cur_llr = need_comb ? combined_llr_reg : {BEAT_W{1'b0}};
  wire [        63:0] cur_fill = need_comb ? combined_fill_reg : 64'd0;
  wire [2*BEAT_W-1:0] pair_llr = {cur_llr, prev_llr_reg};
  wire [       127:0] pair_fill = {cur_fill, prev_fill_reg};
  wire [  BEAT_W-1:0] shifted_llr;
  wire [        63:0] shifted_fill;

  // Delay the combined stream by the 2Zc punctured positions
  generate
    for (lane = 0; lane < 64; lane = lane + 1) begin : g_shift
      wire [6:0] from = lead_shift_reg + lane;
      assign shifted_llr[lane*LLR_W+:LLR_W] = pair_llr[from*LLR_W+:LLR_W];
      assign shifted_fill[lane] = pair_fill[from];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      load_valid_reg <= 1'b0;
    end else begin
      if (load_step) load_valid_reg <= 1'b1;
      else if (m_load_ready) load_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (header_start) begin
      load_count_reg <= {BEATS_W{1'b0}};
      pushed_reg     <= {BEATS_W{1'b0}};
      prev_llr_reg   <= {BEAT_W{1'b0}};
      prev_fill_reg  <= 64'd0;
    end else if (load_step) begin
      load_count_reg <= load_count_reg + 1'b1;
      if (combined_take) pushed_reg <= pushed_reg + 1'b1;
      prev_llr_reg  <= cur_llr;
      prev_fill_reg <= cur_fill;
    end
    if (load_step) begin
      load_llr_reg <= shifted_llr;
      load_fill_reg <= shifted_fill;
      load_params_reg <= cbp_reg;
      load_last_reg <= (load_count_reg == load_beats_reg - 1'b1);
    end
  end

  assign m_load_valid = load_valid_reg;
  assign m_load_params = load_params_reg;
  assign m_load_llr = load_llr_reg;
  assign m_load_filler = load_fill_reg;
  assign m_load_last = load_last_reg;

  assign run_done = (state_reg == ST_RUN) && !load_more && !fetch_pending_reg && !write_pending_reg;

  // Status in command order

  wire status_valid;
  wire [STATUS_W-1:0] status_head;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [STATUS_AW:0] status_level;
  /* verilator lint_on UNUSEDSIGNAL */
  reg out_valid_reg;
  reg [TAG_W-1:0] out_tag_reg;
  reg [1:0] out_resp_reg;
  reg [3:0] out_phase_reg;

  wire head_resp = status_head[TAG_W+2];
  wire [1:0] head_fetch_resp = status_head[TAG_W+:2];
  wire head_fetch_err = head_fetch_resp[1];
  wire head_write_err = head_resp && m_harq_wr_resp_code[1];
  wire out_free = !out_valid_reg || m_status_ready;
  wire status_pop = status_valid && out_free && (!head_resp || m_harq_wr_resp_valid);

  assign status_push = header_skip || ((state_reg == ST_FINISH) && status_fifo_ready);
  assign m_harq_wr_resp_ready = ports_on_reg && status_valid && head_resp && out_free;

  wire [STATUS_W-1:0] status_entry = header_skip ? {3'b000, s_sbuf_cbp[`NRV_CBP_TAG]} :
                                                {harq_en_reg, fetch_resp_reg, cbp_reg[`NRV_CBP_TAG]};

  nrv_fifo #(
      .WIDTH (STATUS_W),
      .DEPTH (STATUS_DEPTH),
      .ADDR_W(STATUS_AW)
  ) u_status_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(status_push),
      .s_ready(status_fifo_ready),
      .s_data (status_entry),
      .m_valid(status_valid),
      .m_ready(status_pop),
      .m_data (status_head),
      .level  (status_level)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
    end else begin
      if (status_pop) out_valid_reg <= 1'b1;
      else if (m_status_ready) out_valid_reg <= 1'b0;
    end
    if (status_pop) begin
      out_tag_reg <= status_head[TAG_W-1:0];
      out_resp_reg <= head_fetch_err ? head_fetch_resp : head_write_err ? m_harq_wr_resp_code : 2'b00;
      out_phase_reg <= head_fetch_err ? `NRV_PH_HARQ_RD : head_write_err ? `NRV_PH_HARQ_WR : `NRV_PH_NONE;
    end
  end

  assign m_status_valid = out_valid_reg;
  assign m_status_tag   = out_tag_reg;
  assign m_status_resp  = out_resp_reg;
  assign m_status_phase = out_phase_reg;

endmodule
