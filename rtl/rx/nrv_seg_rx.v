// Receive segmentation and CRC check

`include "nrv_defs.vh"

module nrv_seg_rx #(
    parameter BYTES_W  = `NRV_A_W - 3,
    parameter KBYTES_W = `NRV_K_W - 3
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       s_job_valid,
    output wire                       s_job_ready,
    input  wire [        BYTES_W-1:0] s_job_a_bytes,
    input  wire [       KBYTES_W-1:0] s_job_kprime_bytes,
    input  wire                       s_job_multi,
    input  wire                       s_job_crc24a,
    input  wire                       s_hd_valid,
    output wire                       s_hd_ready,
    input  wire [      `NRV_HD_W-1:0] s_hd_data,
    input  wire                       s_hd_last,
    input  wire                       fin_valid,
    output wire                       fin_ready,
    output wire                       m_out_valid,
    input  wire                       m_out_ready,
    output wire [`NRV_AXI_DATA_W-1:0] m_out_data,
    output wire                       m_out_last,
    output wire                       cb_valid,
    output wire                       cb_crc_ok,
    output wire                       tb_crc_ok,
    output wire                       busy
);

  localparam BEAT = `NRV_BEAT_BYTES;
  localparam WORD = `NRV_HD_W / 8;
  localparam BUF_BYTES = BEAT + WORD;
  localparam FILL_W = 7;
  localparam POLY_CRC24A = 2'd0;
  localparam POLY_CRC24B = 2'd1;
  localparam POLY_CRC16 = 2'd2;
  localparam CB_CRC_BYTES = 3;

  reg busy_reg;
  reg fin_reg;
  reg gap_reg;
  reg [KBYTES_W-1:0] kbytes_reg;
  reg [KBYTES_W-1:0] pbytes_reg;
  reg multi_reg;
  reg crc24a_reg;
  reg [KBYTES_W-1:0] block_left_reg;
  reg [KBYTES_W-1:0] payload_left_reg;
  reg [BYTES_W-1:0] out_room_reg;
  reg [BYTES_W-1:0] out_left_reg;
  reg [FILL_W-1:0] fill_reg;
  reg [BUF_BYTES*8-1:0] buf_reg;

  wire [23:0] cb_crc;
  wire [23:0] tb_crc;

  wire [KBYTES_W-1:0] job_pbytes = s_job_multi ? s_job_kprime_bytes - CB_CRC_BYTES[KBYTES_W-1:0] : s_job_kprime_bytes;

  // Handshakes
  wire job_take = s_job_valid && s_job_ready;
  wire hd_take = s_hd_valid && s_hd_ready;
  wire fin_take = fin_valid && fin_ready;
  wire beat_full = (fill_reg >= BEAT);
  wire out_take = m_out_valid && m_out_ready;

  assign s_job_ready = !busy_reg;
  assign s_hd_ready  = busy_reg && !fin_reg && !gap_reg && !beat_full;
  assign fin_ready   = busy_reg && !fin_reg && !gap_reg;
  assign busy        = busy_reg;

  // Count bytes down so that no subtractor sits in front of the byte placement
  wire block_word = (block_left_reg >= WORD);
  wire payload_word = (payload_left_reg >= WORD);
  wire [3:0] word_bytes = block_word ? WORD[3:0] : block_left_reg[3:0];
  wire [3:0] payload_bytes = payload_word ? WORD[3:0] : payload_left_reg[3:0];
  wire [3:0] place_bytes = (out_room_reg >= {{(BYTES_W - 4) {1'b0}}, payload_bytes}) ? payload_bytes :
                           out_room_reg[3:0];

  // Check the code-block and TB CRCs
  nrv_crc u_cb_crc (
      .clk   (clk),
      .rst_n (rst_n),
      .init  (job_take || gap_reg),
      .valid (hd_take),
      .data  (s_hd_data),
      .nbytes(word_bytes),
      .poly  (POLY_CRC24B),
      .crc   (cb_crc)
  );

  nrv_crc u_tb_crc (
      .clk   (clk),
      .rst_n (rst_n),
      .init  (job_take),
      .valid (hd_take && (payload_bytes != 4'd0)),
      .data  (s_hd_data),
      .nbytes(payload_bytes),
      .poly  (crc24a_reg ? POLY_CRC24A : POLY_CRC16),
      .crc   (tb_crc)
  );

  wire tb_zero = crc24a_reg ? (tb_crc == 24'd0) : (tb_crc[15:0] == 16'd0);

  assign cb_valid  = gap_reg;
  assign cb_crc_ok = multi_reg ? (cb_crc == 24'd0) : tb_zero;
  assign tb_crc_ok = tb_zero;

  // Emit a beat when full or when closing the job
  wire last_beat = (out_left_reg <= BEAT);

  assign m_out_valid = busy_reg && (out_left_reg != {BYTES_W{1'b0}}) && (beat_full || fin_reg);
  assign m_out_last  = last_beat;

  genvar lane;
  generate
    for (lane = 0; lane < BEAT; lane = lane + 1) begin : g_out
      assign m_out_data[lane*8+:8] = (beat_full || (lane < fill_reg)) ? buf_reg[lane*8+:8] : 8'd0;
    end
  endgenerate

  // Place payload bytes behind the fill level
  generate
    for (lane = 0; lane < BUF_BYTES; lane = lane + 1) begin : g_place
      wire [FILL_W-1:0] rel = lane[FILL_W-1:0] - fill_reg;
      wire hit = (fill_reg <= lane) && (rel < {3'd0, place_bytes});
      wire [7:0] in_byte = s_hd_data[rel[2:0]*8+:8];
      if (lane < WORD) begin : g_low
        always @(posedge clk) begin
          if (out_take) buf_reg[lane*8+:8] <= buf_reg[(lane+BEAT)*8+:8];
          else if (hd_take && hit) buf_reg[lane*8+:8] <= in_byte;
        end
      end else begin : g_high
        always @(posedge clk) begin
          if (hd_take && hit && !out_take) buf_reg[lane*8+:8] <= in_byte;
        end
      end
    end
  endgenerate

  // Track the job
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg         <= 1'b0;
      fin_reg          <= 1'b0;
      gap_reg          <= 1'b0;
      kbytes_reg       <= {KBYTES_W{1'b0}};
      pbytes_reg       <= {KBYTES_W{1'b0}};
      multi_reg        <= 1'b0;
      crc24a_reg       <= 1'b0;
      block_left_reg   <= {KBYTES_W{1'b0}};
      payload_left_reg <= {KBYTES_W{1'b0}};
      out_room_reg     <= {BYTES_W{1'b0}};
      out_left_reg     <= {BYTES_W{1'b0}};
      fill_reg         <= {FILL_W{1'b0}};
    end else begin
      gap_reg <= hd_take && s_hd_last;

      if (job_take) begin
        busy_reg         <= 1'b1;
        fin_reg          <= 1'b0;
        kbytes_reg       <= s_job_kprime_bytes;
        pbytes_reg       <= job_pbytes;
        multi_reg        <= s_job_multi;
        crc24a_reg       <= s_job_crc24a;
        block_left_reg   <= s_job_kprime_bytes;
        payload_left_reg <= job_pbytes;
        out_room_reg     <= s_job_a_bytes;
        out_left_reg     <= s_job_a_bytes;
        fill_reg         <= {FILL_W{1'b0}};
      end

      if (hd_take) begin
        block_left_reg <= s_hd_last ? kbytes_reg : block_left_reg - WORD[KBYTES_W-1:0];
        payload_left_reg <= s_hd_last ? pbytes_reg : payload_word ? payload_left_reg - WORD[KBYTES_W-1:0] :
                                                                      {KBYTES_W{1'b0}};
        out_room_reg <= out_room_reg - {{(BYTES_W - 4) {1'b0}}, place_bytes};
        fill_reg <= fill_reg + {3'd0, place_bytes};
      end

      if (out_take) begin
        out_left_reg <= last_beat ? {BYTES_W{1'b0}} : out_left_reg - BEAT[BYTES_W-1:0];
        fill_reg     <= beat_full ? fill_reg - BEAT[FILL_W-1:0] : {FILL_W{1'b0}};
      end

      if (fin_take) fin_reg <= 1'b1;

      // Close once the last beat has gone
      if ((fin_reg || fin_take) && (out_left_reg == {BYTES_W{1'b0}}) && !job_take) begin
        busy_reg <= 1'b0;
        fin_reg  <= 1'b0;
      end
    end
  end

endmodule
