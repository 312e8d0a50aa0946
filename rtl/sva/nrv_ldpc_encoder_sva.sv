// LDPC encoder checker

module nrv_ldpc_encoder_sva #(
    parameter FIFO_DEPTH = 8,
    parameter FIFO_AW = 3
) (
    input logic             clk,
    input logic             rst_n,
    input logic             s_bits_valid,
    input logic             s_bits_ready,
    input logic [     63:0] s_bits_data,
    input logic             s_bits_last,
    input logic             m_cw_valid,
    input logic             m_cw_ready,
    input logic             m_cw_half,
    input logic             cw_release,
    input logic [      1:0] full_reg,
    input logic [      1:0] taken_reg,
    input logic             release_half_reg,
    input logic             in_half_reg,
    input logic             enc_half_reg,
    input logic [      1:0] in_state_reg,
    input logic [      3:0] state_reg,
    input logic             fifo_s_valid,
    input logic             fifo_s_ready,
    input logic [FIFO_AW:0] fifo_level,
    input logic [FIFO_AW:0] rows_open_reg,
    input logic [      8:0] core_shift_0,
    input logic [      8:0] core_shift_3,
    input logic [      4:0] in_col_reg,
    input logic [      4:0] sys_cols,
    input logic             in_last_reg
);

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_CORE_SUM = 4'd3;
  localparam [1:0] IN_IDLE = 2'd0;
  localparam [1:0] IN_RUN = 2'd1;

  // Handshakes
  nrv_hs_checker #(
      .WIDTH(65)
  ) u_bits_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_bits_valid),
      .ready(s_bits_ready),
      .data ({s_bits_last, s_bits_data})
  );

  nrv_hs_checker #(
      .WIDTH(1)
  ) u_cw_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_cw_valid),
      .ready(m_cw_ready),
      .data (m_cw_half)
  );

  // Buffer ownership
  a_release_taken :
  assert property (@(posedge clk) disable iff (!rst_n) cw_release |-> taken_reg[release_half_reg]);
  a_taken_full :
  assert property (@(posedge clk) disable iff (!rst_n) (taken_reg & ~full_reg) == 2'b00);
  a_encode_half_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_reg != ST_IDLE) |-> !full_reg[enc_half_reg]);
  a_input_half_free :
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_state_reg != IN_IDLE) |-> !full_reg[in_half_reg]);
  a_halves_differ :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_reg != ST_IDLE) && (in_state_reg != IN_IDLE) |-> (in_half_reg != enc_half_reg));

  // Column FIFO never refuses a push, and extension rows stay within their credit
  a_fifo_push :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_s_valid |-> fifo_s_ready);
  a_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_level + rows_open_reg <= FIFO_DEPTH);

  // Rows 0 and 3 carry equal shifts on the first parity column, so they cancel
  a_core_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state_reg == ST_CORE_SUM) |-> core_shift_0 == core_shift_3);

  // The last systematic column needs the last input word
  a_no_extra_column :
  assert property (@(posedge clk) disable iff (!rst_n)
      (in_col_reg == sys_cols) && (in_state_reg == IN_RUN) |-> in_last_reg);

  // Known control
  a_state_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {state_reg, full_reg, taken_reg}
  ));

endmodule

bind nrv_ldpc_encoder nrv_ldpc_encoder_sva #(
    .FIFO_DEPTH(FIFO_DEPTH),
    .FIFO_AW   (FIFO_AW)
) u_encoder_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .s_bits_valid    (s_bits_valid),
    .s_bits_ready    (s_bits_ready),
    .s_bits_data     (s_bits_data),
    .s_bits_last     (s_bits_last),
    .m_cw_valid      (m_cw_valid),
    .m_cw_ready      (m_cw_ready),
    .m_cw_half       (m_cw_half),
    .cw_release      (cw_release),
    .full_reg        (full_reg),
    .taken_reg       (taken_reg),
    .release_half_reg(release_half_reg),
    .in_half_reg     (in_half_reg),
    .enc_half_reg    (enc_half_reg),
    .in_state_reg    (in_state_reg),
    .state_reg       (state_reg),
    .fifo_s_valid    (fifo_s_valid),
    .fifo_s_ready    (fifo_s_ready),
    .fifo_level      (fifo_level),
    .rows_open_reg   (rows_open_reg),
    .core_shift_0    (core_shift_reg[0]),
    .core_shift_3    (core_shift_reg[3]),
    .in_col_reg      (in_col_reg),
    .sys_cols        (in_sys_cols),
    .in_last_reg     (in_last_reg)
);
