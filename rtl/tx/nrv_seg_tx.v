// Transmit segmentation and CRC attachment

`include "nrv_defs.vh"

module nrv_seg_tx (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  s_job_valid,
    output wire                  s_job_ready,
    // Only the segmentation fields of the parameter bus are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`NRV_TBP_W-1:0] s_job_tbp,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                  s_tb_valid,
    output wire                  s_tb_ready,
    input  wire [         511:0] s_tb_data,
    // The TB end is counted from A, the bound checker verifies s_tb_last
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                  s_tb_last,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                  m_bits_valid,
    input  wire                  m_bits_ready,
    output reg  [          63:0] m_bits_data,
    output wire                  m_bits_last,
    output wire                  m_bits_tb_last
);

  localparam WORD_BYTES = 8;
  localparam [2:0] LAST_BEAT_WORD = 3'd7;
  localparam RING_BYTES = 32;
  localparam [5:0] RING_FILL_MAX = 6'd24;
  localparam CB_CRC_BYTES = 3;

  localparam [1:0] POLY_24A = 2'd0;
  localparam [1:0] POLY_24B = 2'd1;
  localparam [1:0] POLY_16 = 2'd2;

  // Source of the byte stream
  localparam [1:0] SRC_IDLE = 2'd0;
  localparam [1:0] SRC_TB = 2'd1;
  localparam [1:0] SRC_CRC = 2'd2;

  // Output phase within a code block
  localparam [1:0] OUT_PAYLOAD = 2'd0;
  localparam [1:0] OUT_SPILL = 2'd1;
  localparam [1:0] OUT_ZERO = 2'd2;
  localparam [1:0] OUT_GAP = 2'd3;

  // Job
  reg                     live_reg;
  reg                     active_reg;
  reg  [    `NRV_C_W-1:0] last_cb_reg;
  reg                     multi_reg;
  reg                     crc24a_reg;
  reg  [            10:0] payload_bytes_reg;
  reg  [             7:0] last_word_reg;

  // Byte source
  reg  [             1:0] src_state_reg;
  reg                     beat_valid_reg;
  reg  [           511:0] beat_data_reg;
  reg  [             2:0] word_index_reg;
  reg  [            16:0] tb_left_reg;

  // Byte ring
  reg  [RING_BYTES*8-1:0] ring_reg;
  reg  [             4:0] write_ptr_reg;
  reg  [             4:0] read_ptr_reg;
  reg  [             5:0] fill_reg;
  reg  [            63:0] ring_word;
  reg  [             4:0] read_slot;
  reg  [  RING_BYTES-1:0] ring_write;
  reg  [RING_BYTES*8-1:0] ring_bytes;
  reg  [             4:0] write_offset;
  reg  [            10:0] cb_left_reg;
  reg  [             3:0] emit_bytes_reg;
  reg                     emit_last_reg;
  reg  [             3:0] first_bytes_reg;
  reg                     first_last_reg;

  // Output stage
  reg  [             1:0] out_phase_reg;
  reg                     hold_valid_reg;
  reg  [            63:0] hold_data_reg;
  reg  [             3:0] hold_count_reg;
  reg                     hold_last_reg;
  reg                     hold_new_reg;
  reg  [             7:0] word_count_reg;
  reg  [    `NRV_C_W-1:0] cb_index_reg;

  wire [            23:0] tb_crc;
  wire [            23:0] cb_crc;

  wire                    job_fire = s_job_valid && s_job_ready;
  wire [    `NRV_K_W-1:0] job_kprime = s_job_tbp[`NRV_TBP_KPRIME];
  wire [    `NRV_K_W-1:0] job_k = s_job_tbp[`NRV_TBP_K];
  wire [    `NRV_C_W-1:0] job_c = s_job_tbp[`NRV_TBP_C];
  wire                    job_multi = (job_c != 7'd1);

  // Sizes are taken in whole bytes and words, so the low bits are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    `NRV_A_W-1:0] job_a = s_job_tbp[`NRV_TBP_A];
  wire [    `NRV_K_W-1:0] job_payload_bits = job_kprime - (job_multi ? 14'd24 : 14'd0);
  wire [    `NRV_K_W-1:0] job_words = job_k + 14'd63;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [            10:0] job_payload_bytes = job_payload_bits[13:3];
  wire                    job_first_last = (job_payload_bytes <= 11'd8);
  wire [             3:0] job_first_bytes = job_first_last ? job_payload_bytes[3:0] : 4'd8;

  assign s_job_ready = live_reg && !active_reg;

  // Source word into the ring
  wire last_tb_word = (tb_left_reg <= 17'd8);
  wire [3:0] tb_word_bytes = last_tb_word ? tb_left_reg[3:0] : 4'd8;
  wire src_valid = (src_state_reg == SRC_TB && beat_valid_reg) || (src_state_reg == SRC_CRC);
  wire ring_in_ready = (fill_reg <= RING_FILL_MAX);
  wire src_fire = src_valid && ring_in_ready;
  wire tb_word_fire = src_fire && (src_state_reg == SRC_TB);
  wire [63:0] tb_word = beat_data_reg[word_index_reg*64+:64];
  wire [63:0] tb_crc_long = {40'd0, tb_crc[7:0], tb_crc[15:8], tb_crc[23:16]};
  wire [63:0] tb_crc_short = {48'd0, tb_crc[7:0], tb_crc[15:8]};
  wire [63:0] tb_crc_word = crc24a_reg ? tb_crc_long : tb_crc_short;
  wire [63:0] src_data = (src_state_reg == SRC_CRC) ? tb_crc_word : tb_word;
  wire [3:0] src_bytes = (src_state_reg == SRC_CRC) ? (crc24a_reg ? 4'd3 : 4'd2) : tb_word_bytes;
  wire beat_done = tb_word_fire && (word_index_reg == LAST_BEAT_WORD || last_tb_word);

  // Take the next beat in the cycle the current one empties, never past the TB end
  assign s_tb_ready = live_reg && (src_state_reg == SRC_TB) &&
                      (!beat_valid_reg || (beat_done && !last_tb_word));

  // Ring output, one code-block payload word
  wire ring_out_valid = active_reg && (emit_bytes_reg != 4'd0) &&
                        (fill_reg >= {2'b0, emit_bytes_reg});
  wire m_fire = m_bits_valid && m_bits_ready;
  wire                    hold_ready = (out_phase_reg == OUT_PAYLOAD) &&
                                       (!hold_valid_reg || (m_fire && !hold_last_reg));
  wire ring_out_fire = ring_out_valid && hold_ready;

  // Output word
  wire cb_end = m_fire && m_bits_last;
  wire [23:0] cb_crc_bytes = multi_reg ? {cb_crc[7:0], cb_crc[15:8], cb_crc[23:16]} : 24'd0;
  reg [63:0] payload_masked;
  wire [127:0] tail = {64'd0, payload_masked} | ({104'd0, cb_crc_bytes} << (8 * hold_count_reg));
  wire spill = multi_reg && (hold_count_reg > WORD_BYTES - CB_CRC_BYTES);

  // The last payload word waits one cycle for its own CRC fold
  wire crc_pending = multi_reg && hold_last_reg && hold_new_reg;

  wire payload_ready = (out_phase_reg == OUT_PAYLOAD) && hold_valid_reg && !crc_pending;

  assign m_bits_valid = active_reg &&
      (payload_ready || (out_phase_reg == OUT_SPILL) || (out_phase_reg == OUT_ZERO));
  assign m_bits_last = (word_count_reg == last_word_reg);
  assign m_bits_tb_last = m_bits_last && (cb_index_reg == last_cb_reg);

  integer mask_index;
  integer ring_index;
  integer write_index;
  integer store_index;

  // Clear the bytes past the payload
  always @(*) begin
    for (mask_index = 0; mask_index < WORD_BYTES; mask_index = mask_index + 1) begin
      payload_masked[8*mask_index+:8] = (mask_index < hold_count_reg) ?
          hold_data_reg[8*mask_index+:8] : 8'd0;
    end
  end

  always @(*) begin
    case (out_phase_reg)
      OUT_PAYLOAD: m_bits_data = hold_last_reg ? tail[63:0] : hold_data_reg;
      OUT_SPILL:   m_bits_data = tail[127:64];
      default:     m_bits_data = 64'd0;
    endcase
  end

  nrv_crc u_tb_crc (
      .clk   (clk),
      .rst_n (rst_n),
      .init  (job_fire),
      .valid (tb_word_fire),
      .data  (tb_word),
      .nbytes(tb_word_bytes),
      .poly  (crc24a_reg ? POLY_24A : POLY_16),
      .crc   (tb_crc)
  );

  // Fold each payload word from the hold register in the cycle after it is loaded.
  // The register is cleared in the gap cycle after every code block.
  nrv_crc u_cb_crc (
      .clk   (clk),
      .rst_n (rst_n),
      .init  (job_fire || (out_phase_reg == OUT_GAP)),
      .valid (hold_new_reg),
      .data  (hold_data_reg),
      .nbytes(hold_count_reg),
      .poly  (POLY_24B),
      .crc   (cb_crc)
  );

  // Job registers
  always @(posedge clk) begin
    if (!rst_n) begin
      last_cb_reg       <= 7'd0;
      multi_reg         <= 1'b0;
      crc24a_reg        <= 1'b0;
      payload_bytes_reg <= 11'd0;
      first_bytes_reg   <= 4'd0;
      first_last_reg    <= 1'b0;
      last_word_reg     <= 8'd0;
    end else if (job_fire) begin
      last_cb_reg       <= job_c - 7'd1;
      multi_reg         <= job_multi;
      crc24a_reg        <= s_job_tbp[`NRV_TBP_CRC24A];
      payload_bytes_reg <= job_payload_bytes;
      first_bytes_reg   <= job_first_bytes;
      first_last_reg    <= job_first_last;
      last_word_reg     <= job_words[13:6] - 8'd1;
    end
  end

  // Job and source control
  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg       <= 1'b0;
      active_reg     <= 1'b0;
      src_state_reg  <= SRC_IDLE;
      beat_valid_reg <= 1'b0;
      word_index_reg <= 3'd0;
      tb_left_reg    <= 17'd0;
    end else begin
      live_reg <= 1'b1;

      if (job_fire) begin
        active_reg     <= 1'b1;
        src_state_reg  <= SRC_TB;
        word_index_reg <= 3'd0;
        tb_left_reg    <= job_a[`NRV_A_W-1:3];
      end else if (cb_end && m_bits_tb_last) begin
        active_reg <= 1'b0;
      end

      // Walk the words of the beat
      if (tb_word_fire) begin
        tb_left_reg    <= tb_left_reg - {13'd0, tb_word_bytes};
        word_index_reg <= last_tb_word ? 3'd0 : word_index_reg + 3'd1;
        if (last_tb_word) src_state_reg <= SRC_CRC;
      end else if (src_fire) begin
        src_state_reg <= SRC_IDLE;
      end

      if (s_tb_valid && s_tb_ready) begin
        beat_valid_reg <= 1'b1;
      end else if (beat_done) begin
        beat_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (s_tb_valid && s_tb_ready) beat_data_reg <= s_tb_data;
  end

  // Byte ring
  always @(posedge clk) begin
    if (!rst_n) begin
      fill_reg       <= 6'd0;
      write_ptr_reg  <= 5'd0;
      read_ptr_reg   <= 5'd0;
      cb_left_reg    <= 11'd0;
      emit_bytes_reg <= 4'd0;
      emit_last_reg  <= 1'b0;
    end else begin
      fill_reg <= fill_reg + (src_fire ? {2'b0, src_bytes} : 6'd0) -
          (ring_out_fire ? {2'b0, emit_bytes_reg} : 6'd0);
      if (src_fire) write_ptr_reg <= write_ptr_reg + {1'b0, src_bytes};
      if (ring_out_fire) read_ptr_reg <= read_ptr_reg + {1'b0, emit_bytes_reg};

      // Size the next payload word a cycle early to keep the compare out of the handshake path
      if (job_fire) begin
        cb_left_reg    <= job_payload_bytes;
        emit_bytes_reg <= job_first_bytes;
        emit_last_reg  <= job_first_last;
      end else if (ring_out_fire && emit_last_reg) begin
        cb_left_reg    <= payload_bytes_reg;
        emit_bytes_reg <= first_bytes_reg;
        emit_last_reg  <= first_last_reg;
      end else if (ring_out_fire) begin
        cb_left_reg    <= cb_left_reg - 11'd8;
        emit_bytes_reg <= (cb_left_reg < 11'd16) ? cb_left_reg[3:0] - 4'd8 : 4'd8;
        emit_last_reg  <= (cb_left_reg <= 11'd16);
      end
    end
  end

  // Read the ring at the registered pointer so the output handshake only enables loads
  always @(*) begin
    for (ring_index = 0; ring_index < WORD_BYTES; ring_index = ring_index + 1) begin
      read_slot = read_ptr_reg + ring_index[4:0];
      ring_word[8*ring_index+:8] = ring_reg[8*read_slot+:8];
    end
  end

  // Write a whole word at the write pointer, bytes past the source count land in free slots
  always @(*) begin
    for (write_index = 0; write_index < RING_BYTES; write_index = write_index + 1) begin
      write_offset = write_index[4:0] - write_ptr_reg;
      ring_write[write_index] = src_fire && (write_offset < WORD_BYTES);
      ring_bytes[8*write_index+:8] = src_data[8*write_offset[2:0]+:8];
    end
  end

  always @(posedge clk) begin
    for (store_index = 0; store_index < RING_BYTES; store_index = store_index + 1) begin
      if (ring_write[store_index]) ring_reg[8*store_index+:8] <= ring_bytes[8*store_index+:8];
    end
  end

  // Output stage
  always @(posedge clk) begin
    if (!rst_n) begin
      out_phase_reg  <= OUT_PAYLOAD;
      hold_valid_reg <= 1'b0;
      hold_new_reg   <= 1'b0;
      word_count_reg <= 8'd0;
      cb_index_reg   <= 7'd0;
    end else if (job_fire) begin
      out_phase_reg  <= OUT_PAYLOAD;
      hold_valid_reg <= 1'b0;
      hold_new_reg   <= 1'b0;
      word_count_reg <= 8'd0;
      cb_index_reg   <= 7'd0;
    end else begin
      hold_new_reg <= ring_out_fire;
      if (m_fire) word_count_reg <= m_bits_last ? 8'd0 : word_count_reg + 8'd1;

      if (ring_out_fire) begin
        hold_valid_reg <= 1'b1;
      end else if (cb_end || (m_fire && !hold_last_reg && out_phase_reg == OUT_PAYLOAD)) begin
        hold_valid_reg <= 1'b0;
      end

      case (out_phase_reg)
        OUT_PAYLOAD: begin
          if (m_fire && hold_last_reg) begin
            if (spill) out_phase_reg <= OUT_SPILL;
            else if (m_bits_last) out_phase_reg <= OUT_GAP;
            else out_phase_reg <= OUT_ZERO;
          end
        end
        OUT_SPILL: if (m_fire) out_phase_reg <= m_bits_last ? OUT_GAP : OUT_ZERO;
        OUT_ZERO:  if (m_fire && m_bits_last) out_phase_reg <= OUT_GAP;
        default:   out_phase_reg <= OUT_PAYLOAD;
      endcase

      if (cb_end) cb_index_reg <= cb_index_reg + 7'd1;
    end
  end

  always @(posedge clk) begin
    if (ring_out_fire) begin
      hold_data_reg  <= ring_word;
      hold_count_reg <= emit_bytes_reg;
      hold_last_reg  <= emit_last_reg;
    end
  end

endmodule
