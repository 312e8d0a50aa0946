// HARQ expander checker

`include "nrv_defs.vh"

module nrv_harq_expand_sva (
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
    input logic                       s_rd_valid,
    input logic                       s_rd_ready,
    input logic [`NRV_AXI_DATA_W-1:0] s_rd_data,
    input logic                       s_rd_last,
    input logic [                1:0] s_rd_resp,
    input logic                       m_grp_valid,
    input logic                       m_grp_ready,
    input logic [`NRV_AXI_DATA_W-1:0] m_grp_data,
    input logic                       m_grp_last,
    input logic [                1:0] m_grp_resp,
    input logic [                1:0] xfer_count_reg,
    input logic [                1:0] held_reg,
    input logic [                2:0] offset_reg,
    input logic [                9:0] formed_reg,
    input logic                       rd_done_reg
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
      .WIDTH(`NRV_AXI_DATA_W + 3)
  ) u_rd_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_rd_valid),
      .ready(s_rd_ready),
      .data ({s_rd_data, s_rd_last, s_rd_resp})
  );

  nrv_hs_checker #(
      .WIDTH(`NRV_AXI_DATA_W + 3)
  ) u_grp_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_grp_valid),
      .ready(m_grp_ready),
      .data ({m_grp_data, m_grp_last, m_grp_resp})
  );

  // No transfer while in reset or in the cycle it ends
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !s_req_ready && !m_req_valid && !s_rd_ready && !m_grp_valid);

  // Transfers as the checker sees them, with the beat side and the group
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
  logic [1:0] resp_q[DEPTH];
  logic [2:0] write_ptr_reg;
  logic [2:0] beat_ptr_reg;
  logic [2:0] group_ptr_reg;
  logic [9:0] beats_reg;
  logic [9:0] groups_reg;

  wire req_take = m_req_valid && m_req_ready;
  wire rd_take = s_rd_valid && s_rd_ready;
  wire grp_take = m_grp_valid && m_grp_ready;
  wire [1:0] beat_slot = beat_ptr_reg[1:0];
  wire [1:0] group_slot = group_ptr_reg[1:0];
  wire [17:0] beat_bits = buffer_bits(fmt_q[beat_slot], ncb_q[beat_slot]);
  wire [9:0] beats_expected = 10'(beat_bits[17:9]) + 10'(beat_bits[8:0] != 9'd0);
  wire [9:0] beats_of_len = 10'(len_q[beat_slot][`NRV_LEN_W-1:6]) + 10'(len_q[beat_slot][5:0] != 6'd0);
  wire [9:0] groups_expected = group_count(ncb_q[group_slot]);

  always_ff @(posedge clk) begin
    if (req_take) begin
      fmt_q[write_ptr_reg[1:0]] <= s_req_fmt;
      ncb_q[write_ptr_reg[1:0]] <= s_req_ncb;
      len_q[write_ptr_reg[1:0]] <= m_req_len;
    end
    if (rd_take && s_rd_last) resp_q[beat_slot] <= s_rd_resp;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr_reg <= '0;
      beat_ptr_reg  <= '0;
      group_ptr_reg <= '0;
      beats_reg     <= '0;
      groups_reg    <= '0;
    end else begin
      if (req_take) write_ptr_reg <= write_ptr_reg + 3'd1;
      if (rd_take && s_rd_last) begin
        beat_ptr_reg <= beat_ptr_reg + 3'd1;
        beats_reg    <= '0;
      end else if (rd_take) begin
        beats_reg <= beats_reg + 10'd1;
      end
      if (grp_take && m_grp_last) begin
        group_ptr_reg <= group_ptr_reg + 3'd1;
        groups_reg    <= '0;
      end else if (grp_take) begin
        groups_reg <= groups_reg + 10'd1;
      end
    end
  end

  // The transfer FIFO takes a request only with room
  a_fifo_bound :
  assert property (@(posedge clk) disable iff (!rst_n) xfer_count_reg <= 2'd2);
  a_req_room :
  assert property (@(posedge clk) disable iff (!rst_n) m_req_valid |-> xfer_count_reg != 2'd2);
  a_req_pass :
  assert property (@(posedge clk) disable iff (!rst_n) s_req_valid && s_req_ready |-> m_req_valid && m_req_ready);

  // No data without a recorded transfer
  a_rd_recorded :
  assert property (@(posedge clk) disable iff (!rst_n) rd_take |-> beat_ptr_reg != write_ptr_reg);
  a_grp_recorded :
  assert property (@(posedge clk) disable iff (!rst_n) grp_take |-> group_ptr_reg != write_ptr_reg);
  a_rd_ready_recorded :
  assert property (@(posedge clk) disable iff (!rst_n) s_rd_ready |-> xfer_count_reg != 2'd0);

  // Beats of a transfer, against the request and against Ncb
  a_beats_len :
  assert property (@(posedge clk) disable iff (!rst_n) rd_take |-> s_rd_last == (beats_reg + 10'd1 == beats_of_len));
  a_beats_ncb :
  assert property (@(posedge clk) disable iff (!rst_n) rd_take |-> s_rd_last == (beats_reg + 10'd1 == beats_expected));

  // Groups of a transfer from Ncb, whatever the data
  a_group_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      grp_take |-> m_grp_last == (groups_reg + 10'd1 == groups_expected));

  // The response of the last beat rides on the last group only
  a_grp_resp :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_grp_valid |-> m_grp_resp == (m_grp_last ? resp_q[group_slot] : 2'b00));
  a_grp_after_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_grp_valid && m_grp_last |-> beat_ptr_reg != group_ptr_reg);

  // The gearbox is empty at the first beat of every transfer
  a_first_beat_empty :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_take && beats_reg == 10'd0 |-> held_reg == 2'd0 && offset_reg == 3'd0 && formed_reg == 10'd0 &&
      !rd_done_reg);

  // The DMA client is never held off while the gearbox has room
  a_rd_ready_room :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && xfer_count_reg != 2'd0 && !rd_done_reg && held_reg != 2'd3 |-> s_rd_ready);

  // Transfers of each format
  wire end_take = grp_take && m_grp_last;
  wire [`NRV_HARQ_FMT_W-1:0] end_fmt = fmt_q[group_slot];
  wire [N_W-1:0] end_ncb = ncb_q[group_slot];
  wire [17:0] end_bits = buffer_bits(end_fmt, end_ncb);
  wire [8:0] end_entry_beat = 9'((end_bits - 18'd5) >> 9);

  cover_expand_fmt_8 :
  cover property (@(posedge clk) disable iff (!rst_n) end_take && end_fmt == `NRV_HARQ_FMT_8);
  cover_expand_fmt_5 :
  cover property (@(posedge clk) disable iff (!rst_n) end_take && end_fmt == `NRV_HARQ_FMT_5);
  cover_expand_fmt_4 :
  cover property (@(posedge clk) disable iff (!rst_n) end_take && end_fmt == `NRV_HARQ_FMT_4);

  // A 5-bit last entry across two beats, and a last entry that ends inside a byte
  cover_expand_straddle :
  cover property (@(posedge clk) disable iff (!rst_n)
      end_take && end_fmt == `NRV_HARQ_FMT_5 && end_entry_beat != end_bits[17:9] && end_bits[8:0] != 9'd0);
  cover_expand_partial_byte :
  cover property (@(posedge clk) disable iff (!rst_n) end_take && end_bits[2:0] != 3'd0);

  // A fetch that ends with an error
  cover_expand_error :
  cover property (@(posedge clk) disable iff (!rst_n) end_take && m_grp_resp != 2'b00);

  // A request taken while the previous transfer is still under way
  cover_expand_second_request :
  cover property (@(posedge clk) disable iff (!rst_n) req_take && xfer_count_reg == 2'd1);

endmodule

bind nrv_harq_expand nrv_harq_expand_sva u_harq_expand_sva (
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
    .s_rd_valid    (s_rd_valid),
    .s_rd_ready    (s_rd_ready),
    .s_rd_data     (s_rd_data),
    .s_rd_last     (s_rd_last),
    .s_rd_resp     (s_rd_resp),
    .m_grp_valid   (m_grp_valid),
    .m_grp_ready   (m_grp_ready),
    .m_grp_data    (m_grp_data),
    .m_grp_last    (m_grp_last),
    .m_grp_resp    (m_grp_resp),
    .xfer_count_reg(xfer_count_reg),
    .held_reg      (held_reg),
    .offset_reg    (offset_reg),
    .formed_reg    (formed_reg),
    .rd_done_reg   (rd_done_reg)
);
