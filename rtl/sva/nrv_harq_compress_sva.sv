// HARQ compressor checker

`include "nrv_defs.vh"

module nrv_harq_compress_sva (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       s_req_valid,
    input logic                       s_req_ready,
    input logic [`NRV_AXI_ADDR_W-1:0] s_req_addr,
    input logic [     `NRV_LEN_W-1:0] s_req_len,
    input logic [`NRV_HARQ_FMT_W-1:0] s_req_fmt,
    input logic [       `NRV_N_W-1:0] s_req_ncb,
    input logic                       m_req_valid,
    input logic                       m_req_ready,
    input logic [`NRV_AXI_ADDR_W-1:0] m_req_addr,
    input logic [     `NRV_LEN_W-1:0] m_req_len,
    input logic                       s_grp_valid,
    input logic                       s_grp_ready,
    input logic [`NRV_AXI_DATA_W-1:0] s_grp_data,
    input logic                       s_grp_last,
    input logic                       m_wr_valid,
    input logic                       m_wr_ready,
    input logic [`NRV_AXI_DATA_W-1:0] m_wr_data,
    input logic                       m_wr_last,
    input logic [                1:0] xfer_count_reg,
    input logic                       q_take,
    input logic                       q_last_reg,
    input logic [                2:0] fill_reg,
    input logic                       flush_reg
);

  localparam N_W = `NRV_N_W;
  localparam DEPTH = 4;

  // Port handshakes
  nrv_hs_checker #(
      .WIDTH(`NRV_AXI_ADDR_W + `NRV_LEN_W + `NRV_HARQ_FMT_W + N_W)
  ) u_s_req_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_req_valid),
      .ready(s_req_ready),
      .data ({s_req_addr, s_req_len, s_req_fmt, s_req_ncb})
  );

  nrv_hs_checker #(
      .WIDTH(`NRV_AXI_ADDR_W + `NRV_LEN_W)
  ) u_m_req_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_req_valid),
      .ready(m_req_ready),
      .data ({m_req_addr, m_req_len})
  );

  nrv_hs_checker #(
      .WIDTH(`NRV_AXI_DATA_W + 1)
  ) u_grp_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_grp_valid),
      .ready(s_grp_ready),
      .data ({s_grp_data, s_grp_last})
  );

  nrv_hs_checker #(
      .WIDTH(`NRV_AXI_DATA_W + 1)
  ) u_wr_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_wr_valid),
      .ready(m_wr_ready),
      .data ({m_wr_data, m_wr_last})
  );

  // No transfer while in reset or in the cycle it ends
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !s_req_ready && !m_req_valid && !s_grp_ready && !m_wr_valid);

  // Transfers as the checker sees them, with the group side and the beat
  // side each at their own entry
  function automatic logic [9:0] group_count(input logic [N_W-1:0] ncb);
    return 10'(ncb[N_W-1:6]) + 10'(ncb[5:0] != 6'd0);
  endfunction

  function automatic logic [17:0] buffer_bits(input logic [1:0] fmt, input logic [N_W-1:0] ncb);
    case (fmt)
      `NRV_HARQ_FMT_5: return 18'(ncb) * 18'd5;
      `NRV_HARQ_FMT_4: return 18'(ncb) * 18'd4;
      default: return 18'(ncb) * 18'd8;
    endcase
  endfunction

  logic [`NRV_HARQ_FMT_W-1:0] fmt_q[DEPTH];
  logic [N_W-1:0] ncb_q[DEPTH];
  logic [`NRV_LEN_W-1:0] len_q[DEPTH];
  logic [2:0] write_ptr_reg;
  logic [2:0] group_ptr_reg;
  logic [2:0] beat_ptr_reg;
  logic [9:0] groups_reg;
  logic [9:0] beats_reg;
  logic q_first_reg;

  wire req_take = m_req_valid && m_req_ready;
  wire grp_take = s_grp_valid && s_grp_ready;
  wire wr_take = m_wr_valid && m_wr_ready;
  wire [1:0] group_slot = group_ptr_reg[1:0];
  wire [1:0] beat_slot = beat_ptr_reg[1:0];
  wire [9:0] groups_expected = group_count(ncb_q[group_slot]);
  wire [17:0] beat_bits = buffer_bits(fmt_q[beat_slot], ncb_q[beat_slot]);
  wire [9:0] beats_expected = 10'(beat_bits[17:9]) + 10'(beat_bits[8:0] != 9'd0);
  wire [9:0] beats_of_len = 10'(len_q[beat_slot][`NRV_LEN_W-1:6]) + 10'(len_q[beat_slot][5:0] != 6'd0);
  wire [17:0] request_bits = buffer_bits(s_req_fmt, s_req_ncb);
  wire [17:0] request_bytes = 18'(request_bits[17:3]) + 18'(request_bits[2:0] != 3'd0);

  // Bits of the last beat after the last entry
  wire [8:0] tail_bits = beat_bits[8:0];
  wire [`NRV_AXI_DATA_W-1:0] tail_mask = (tail_bits == 9'd0) ? '0 : ~((`NRV_AXI_DATA_W'(1) << tail_bits) - 1'b1);

  always_ff @(posedge clk) begin
    if (req_take) begin
      fmt_q[write_ptr_reg[1:0]] <= s_req_fmt;
      ncb_q[write_ptr_reg[1:0]] <= s_req_ncb;
      len_q[write_ptr_reg[1:0]] <= m_req_len;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg <= '0;
      group_ptr_reg <= '0;
      beat_ptr_reg  <= '0;
      groups_reg    <= '0;
      beats_reg     <= '0;
      q_first_reg   <= 1'b1;
    end else begin
      if (req_take) write_ptr_reg <= write_ptr_reg + 3'd1;
      if (grp_take && groups_reg + 10'd1 == groups_expected) begin
        group_ptr_reg <= group_ptr_reg + 3'd1;
        groups_reg    <= '0;
      end else if (grp_take) begin
        groups_reg <= groups_reg + 10'd1;
      end
      if (wr_take && m_wr_last) begin
        beat_ptr_reg <= beat_ptr_reg + 3'd1;
        beats_reg    <= '0;
      end else if (wr_take) begin
        beats_reg <= beats_reg + 10'd1;
      end
      if (q_take) q_first_reg <= q_last_reg;
    end
  end

  // The transfer FIFO takes a request only with room
  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) xfer_count_reg <= 2'd2);
  a_req_room :
  assert property (@(posedge clk) disable iff (!rst_n) m_req_valid |-> xfer_count_reg != 2'd2);
  a_req_pass :
  assert property (@(posedge clk) disable iff (!rst_n) s_req_valid && s_req_ready |-> m_req_valid && m_req_ready);

  // The request covers ceil(Ncb b / 8) bytes
  a_req_len :
  assert property (@(posedge clk) disable iff (!rst_n) req_take |-> 18'(m_req_len) == request_bytes);

  // No data without a recorded transfer
  a_grp_ready_recorded :
  assert property (@(posedge clk) disable iff (!rst_n) s_grp_ready |-> xfer_count_reg != 2'd0);
  a_grp_recorded :
  assert property (@(posedge clk) disable iff (!rst_n) grp_take |-> group_ptr_reg != write_ptr_reg);
  a_wr_recorded :
  assert property (@(posedge clk) disable iff (!rst_n) m_wr_valid |-> beat_ptr_reg != write_ptr_reg);

  // The combiner's last flag agrees with the count from Ncb
  a_grp_last :
  assert property (@(posedge clk) disable iff (!rst_n)
      grp_take |-> s_grp_last == (groups_reg + 10'd1 == groups_expected));

  // Beats of a transfer, against the request and against Ncb
  a_beats_len :
  assert property (@(posedge clk) disable iff (!rst_n) wr_take |-> m_wr_last == (beats_reg + 10'd1 == beats_of_len));
  a_beats_ncb :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_take |-> m_wr_last == (beats_reg + 10'd1 == beats_expected));

  // Zero bits after the last entry
  a_tail_zero :
  assert property (@(posedge clk) disable iff (!rst_n) m_wr_valid && m_wr_last |-> (m_wr_data & tail_mask) == '0);

  // The gearbox is empty at the first group of every transfer
  a_first_group_empty :
  assert property (@(posedge clk) disable iff (!rst_n) q_take && q_first_reg |-> fill_reg == 3'd0 && !flush_reg);

  // Transfers of each format
  wire end_take = wr_take && m_wr_last;
  wire [`NRV_HARQ_FMT_W-1:0] end_fmt = fmt_q[beat_slot];
  wire [8:0] end_entry_beat = 9'((beat_bits - 18'd5) >> 9);

  cover_compress_fmt_8 :
  cover property (@(posedge clk) disable iff (!rst_n) end_take && end_fmt == `NRV_HARQ_FMT_8);
  cover_compress_fmt_5 :
  cover property (@(posedge clk) disable iff (!rst_n) end_take && end_fmt == `NRV_HARQ_FMT_5);
  cover_compress_fmt_4 :
  cover property (@(posedge clk) disable iff (!rst_n) end_take && end_fmt == `NRV_HARQ_FMT_4);

  // A 5-bit last entry across two beats, and a last entry that ends inside a byte
  cover_compress_straddle :
  cover property (@(posedge clk) disable iff (!rst_n)
      end_take && end_fmt == `NRV_HARQ_FMT_5 && end_entry_beat != beat_bits[17:9] && beat_bits[8:0] != 9'd0);
  cover_compress_partial_byte :
  cover property (@(posedge clk) disable iff (!rst_n) end_take && beat_bits[2:0] != 3'd0);

  // A last group that fills one beat and starts another
  cover_compress_flush :
  cover property (@(posedge clk) disable iff (!rst_n) flush_reg && m_wr_ready);

endmodule

bind nrv_harq_compress nrv_harq_compress_sva u_harq_compress_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_req_valid   (s_req_valid),
    .s_req_ready   (s_req_ready),
    .s_req_addr    (s_req_addr),
    .s_req_len     (s_req_len),
    .s_req_fmt     (s_req_fmt),
    .s_req_ncb     (s_req_ncb),
    .m_req_valid   (m_req_valid),
    .m_req_ready   (m_req_ready),
    .m_req_addr    (m_req_addr),
    .m_req_len     (m_req_len),
    .s_grp_valid   (s_grp_valid),
    .s_grp_ready   (s_grp_ready),
    .s_grp_data    (s_grp_data),
    .s_grp_last    (s_grp_last),
    .m_wr_valid    (m_wr_valid),
    .m_wr_ready    (m_wr_ready),
    .m_wr_data     (m_wr_data),
    .m_wr_last     (m_wr_last),
    .xfer_count_reg(xfer_count_reg),
    .q_take        (q_take),
    .q_last_reg    (q_last_reg),
    .fill_reg      (fill_reg),
    .flush_reg     (flush_reg)
);
