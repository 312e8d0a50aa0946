// Transmit segmentation checker

`include "nrv_defs.vh"

module nrv_seg_tx_sva (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s_job_valid,
    input logic                  s_job_ready,
    input logic [`NRV_TBP_W-1:0] s_job_tbp,
    input logic                  s_tb_valid,
    input logic                  s_tb_ready,
    input logic [         511:0] s_tb_data,
    input logic                  s_tb_last,
    input logic                  m_bits_valid,
    input logic                  m_bits_ready,
    input logic [          63:0] m_bits_data,
    input logic                  m_bits_last,
    input logic                  m_bits_tb_last
);

  logic                job_open;
  logic [         7:0] words;
  logic [`NRV_C_W-1:0] blocks;
  logic [        10:0] beats;
  logic [         7:0] word_seen;
  logic [`NRV_C_W-1:0] block_seen;
  logic [        10:0] beat_seen;

  wire                 job_fire = s_job_valid && s_job_ready;
  wire                 beat_fire = s_tb_valid && s_tb_ready;
  wire                 word_fire = m_bits_valid && m_bits_ready;
  wire  [`NRV_K_W-1:0] job_k = s_job_tbp[`NRV_TBP_K];
  wire  [`NRV_A_W-1:0] job_a = s_job_tbp[`NRV_TBP_A];

  // Track the open job
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_open   <= 1'b0;
      word_seen  <= '0;
      block_seen <= '0;
      beat_seen  <= '0;
    end else begin
      if (job_fire) begin
        job_open   <= 1'b1;
        words      <= 8'((job_k + 14'd63) >> 6);
        blocks     <= s_job_tbp[`NRV_TBP_C];
        beats      <= 11'((job_a + 20'd511) >> 9);
        word_seen  <= '0;
        block_seen <= '0;
        beat_seen  <= '0;
      end else begin
        if (word_fire) begin
          word_seen <= m_bits_last ? 8'd0 : word_seen + 8'd1;
          if (m_bits_last) block_seen <= block_seen + 1'b1;
          if (m_bits_tb_last) job_open <= 1'b0;
        end
        if (beat_fire) beat_seen <= beat_seen + 11'd1;
      end
    end
  end

  // Handshakes
  nrv_hs_checker #(
      .WIDTH(`NRV_TBP_W)
  ) u_job_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_job_valid),
      .ready(s_job_ready),
      .data (s_job_tbp)
  );

  nrv_hs_checker #(
      .WIDTH(513)
  ) u_tb_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_tb_valid),
      .ready(s_tb_ready),
      .data ({s_tb_last, s_tb_data})
  );

  nrv_hs_checker #(
      .WIDTH(66)
  ) u_bits_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_bits_valid),
      .ready(m_bits_ready),
      .data ({m_bits_tb_last, m_bits_last, m_bits_data})
  );

  // Quiet from the first reset edge until the edge that releases it
  a_quiet_in_reset :
  assert property (@(posedge clk) !rst_n |=> !s_job_ready && !s_tb_ready && !m_bits_valid);

  // One job at a time, data only inside it
  a_job_single :
  assert property (@(posedge clk) disable iff (!rst_n) job_open |-> !s_job_ready);
  a_beats_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) s_tb_ready |-> job_open);
  a_words_in_job :
  assert property (@(posedge clk) disable iff (!rst_n) m_bits_valid |-> job_open);

  // The TB stream ends where its byte count says
  a_tb_last_placed :
  assert property (@(posedge clk) disable iff (!rst_n)
      beat_fire |-> s_tb_last == (beat_seen == beats - 11'd1));
  a_no_beat_after_last :
  assert property (@(posedge clk) disable iff (!rst_n) s_tb_ready |-> beat_seen < beats);

  // Exactly ceil(K/64) words per code block and C code blocks per TB
  a_cb_word_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_bits_valid |-> m_bits_last == (word_seen == words - 8'd1));
  a_tb_last_on_cb_end :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_bits_valid && m_bits_tb_last |-> m_bits_last);
  a_cb_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_bits_valid && m_bits_last |-> m_bits_tb_last == (block_seen == blocks - 1'b1));

endmodule

bind nrv_seg_tx nrv_seg_tx_sva u_seg_tx_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_job_valid   (s_job_valid),
    .s_job_ready   (s_job_ready),
    .s_job_tbp     (s_job_tbp),
    .s_tb_valid    (s_tb_valid),
    .s_tb_ready    (s_tb_ready),
    .s_tb_data     (s_tb_data),
    .s_tb_last     (s_tb_last),
    .m_bits_valid  (m_bits_valid),
    .m_bits_ready  (m_bits_ready),
    .m_bits_data   (m_bits_data),
    .m_bits_last   (m_bits_last),
    .m_bits_tb_last(m_bits_tb_last)
);
