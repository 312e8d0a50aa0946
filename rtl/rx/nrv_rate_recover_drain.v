// Rate recovery code-block control and drain

`include "nrv_defs.vh"

module nrv_rate_recover_drain #(
    // Defaults size the soft buffer when the unit is built alone
    parameter BANK_DEPTH = ((66 * `NRV_LANES + 63) / 64 + 1) / 2,
    parameter BANK_AW = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // Command from the setup
    input  wire                       setup_valid,
    output wire                       take_cmd,
    input  wire [     `NRV_TBP_W-1:0] setup_tbp,
    input  wire [     `NRV_CBP_W-1:0] setup_cbp,
    input  wire [`NRV_AXI_ADDR_W-1:0] setup_harq_addr,
    input  wire                       setup_new_data,
    input  wire                       setup_harq_en,
    input  wire                       setup_drop,
    input  wire                       abort_valid,
    input  wire [    `NRV_RING_W-1:0] abort_ring,
    // Phase of the active code block
    output wire                       gathering,
    output wire                       draining,
    output wire                       block_drop,
    input  wire                       gather_idle,
    input  wire                       update_idle,
    // Soft-buffer reads
    output wire                       drain_issue,
    output wire [          BANK_AW:0] drain_word,
    input  wire                       drain_written,
    input  wire [  64*`NRV_SUM_W-1:0] bank_rd_data0,
    input  wire [  64*`NRV_SUM_W-1:0] bank_rd_data1,
    // Soft-buffer stream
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
  localparam WORD_W = 64 * `NRV_SUM_W;
  localparam WORD_AW = BANK_AW + 1;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_GATHER = 2'd1;
  localparam [1:0] ST_HEADER = 2'd2;
  localparam [1:0] ST_DRAIN = 2'd3;

  localparam DRAIN_DEPTH = 4;
  localparam DRAIN_AW = 2;

  // Active code block

  reg [1:0] state_reg;
  reg [`NRV_TBP_W-1:0] block_tbp_reg;
  reg [`NRV_CBP_W-1:0] block_cbp_reg;
  reg [63:0] block_harq_addr_reg;
  reg block_new_data_reg;
  reg block_harq_en_reg;
  reg block_drop_reg;
  reg [WORD_AW-1:0] block_words_reg;

  wire gather_done;
  wire header_accept;
  wire drain_last_issue;

  wire block_abort = abort_valid && (block_cbp_reg[`NRV_CBP_TAG] >> 13) == {13'd0, abort_ring};
  wire [N_W-1:0] setup_ncb = setup_tbp[`NRV_TBP_NCB];

  assign take_cmd = (state_reg == ST_IDLE) && setup_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg    <= ST_IDLE;
      block_drop_reg <= 1'b0;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (take_cmd) begin
            state_reg <= ST_GATHER;
            block_drop_reg <= setup_drop ||
                (abort_valid && (setup_cbp[`NRV_CBP_TAG] >> 13) == {13'd0, abort_ring});
          end
        end
        ST_GATHER: begin
          if (block_abort) block_drop_reg <= 1'b1;
          if (gather_done) state_reg <= ST_HEADER;
        end
        ST_HEADER: begin
          if (block_abort) block_drop_reg <= 1'b1;
          // Drop a header taken in the cycle of an abort, as the combiner does
          if (header_accept) state_reg <= (m_sbuf_drop || block_abort) ? ST_IDLE : ST_DRAIN;
        end
        default: begin
          if (drain_last_issue) state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (take_cmd) begin
      block_tbp_reg       <= setup_tbp;
      block_cbp_reg       <= setup_cbp;
      block_harq_addr_reg <= setup_harq_addr;
      block_new_data_reg  <= setup_new_data;
      block_harq_en_reg   <= setup_harq_en;
      block_words_reg     <= setup_ncb[N_W-1:6] + {{(N_W - 7) {1'b0}}, (setup_ncb[5:0] != 6'd0)};
    end
  end

  assign gathering = (state_reg == ST_GATHER);
  assign draining = (state_reg == ST_DRAIN);
  assign block_drop = block_drop_reg;
  assign gather_done = gathering && gather_idle && update_idle;

  // Drain in circular-buffer order

  // One soft buffer serves both passes. The next code block is taken only after the last
  // word has been read, which the budget of (E + N)/64 cycles per code block allows.

  reg [WORD_AW-1:0] drain_word_reg;
  reg drain_inflight_reg;
  reg drain_bank_reg;
  reg drain_last_reg;
  reg drain_written_reg;

  // The drain credit keeps this FIFO from overflowing, so its input ready is not used
  /* verilator lint_off UNUSEDSIGNAL */
  wire drain_fifo_ready;
  /* verilator lint_on UNUSEDSIGNAL */
  wire drain_fifo_valid;
  wire [WORD_W:0] drain_fifo_data;
  wire [DRAIN_AW:0] drain_level;
  wire out_fifo_ready;

  assign drain_issue = (state_reg == ST_DRAIN) &&
                                   ({1'b0, drain_level} + {{DRAIN_AW{1'b0}}, drain_inflight_reg} <
                                    DRAIN_DEPTH - 1);
  wire drain_is_last = (drain_word_reg == block_words_reg - {{(WORD_AW - 1) {1'b0}}, 1'b1});

  assign drain_last_issue = drain_issue && drain_is_last;
  assign drain_word = drain_word_reg;

  always @(posedge clk) begin
    if (!rst_n) drain_inflight_reg <= 1'b0;
    else drain_inflight_reg <= drain_issue;
    if (take_cmd) drain_word_reg <= {WORD_AW{1'b0}};
    else if (drain_issue) drain_word_reg <= drain_word_reg + {{(WORD_AW - 1) {1'b0}}, 1'b1};
    if (drain_issue) begin
      drain_bank_reg    <= drain_word_reg[0];
      drain_last_reg    <= drain_is_last;
      drain_written_reg <= drain_written;
    end
  end

  wire [WORD_W-1:0] drain_raw = drain_bank_reg ? bank_rd_data1 : bank_rd_data0;

  nrv_fifo #(
      .WIDTH (WORD_W + 1),
      .DEPTH (DRAIN_DEPTH),
      .ADDR_W(DRAIN_AW)
  ) u_drain_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(drain_inflight_reg),
      .s_ready(drain_fifo_ready),
      .s_data ({drain_last_reg, drain_written_reg ? drain_raw : {WORD_W{1'b0}}}),
      .m_valid(drain_fifo_valid),
      .m_ready(out_fifo_ready),
      .m_data (drain_fifo_data),
      .level  (drain_level)
  );

  // Header beat, then the words of the code block

  wire header_valid = (state_reg == ST_HEADER) && !drain_fifo_valid;

  assign m_sbuf_valid = drain_fifo_valid || header_valid;
  assign m_sbuf_header = !drain_fifo_valid;
  // An abort can still set the drop flag of a waiting header, so the combiner samples it
  // only when it takes the header
  assign m_sbuf_drop = block_drop_reg;
  assign m_sbuf_data = drain_fifo_data[WORD_W-1:0];
  assign m_sbuf_last = drain_fifo_data[WORD_W] || !drain_fifo_valid;
  assign m_sbuf_tbp = block_tbp_reg;
  assign m_sbuf_cbp = block_cbp_reg;
  assign m_sbuf_harq_addr = block_harq_addr_reg;
  assign m_sbuf_new_data = block_new_data_reg;
  assign m_sbuf_harq_en = block_harq_en_reg;
  assign out_fifo_ready = m_sbuf_ready;
  assign header_accept = header_valid && m_sbuf_ready;

endmodule
