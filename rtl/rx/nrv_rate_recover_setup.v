// Rate recovery command setup

`include "nrv_defs.vh"

module nrv_rate_recover_setup (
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
    input  wire                       abort_valid,
    input  wire [    `NRV_RING_W-1:0] abort_ring,
    output wire                       m_valid,
    input  wire                       m_ready,
    output wire [     `NRV_TBP_W-1:0] m_tbp,
    output wire [     `NRV_CBP_W-1:0] m_cbp,
    output wire [       `NRV_E_W-1:0] m_e,
    output wire                       m_last_cb,
    output wire [`NRV_AXI_ADDR_W-1:0] m_harq_addr,
    output wire                       m_new_data,
    output wire                       m_harq_en,
    output wire                       m_drop,
    output wire [                3:0] m_qm,
    output wire [       `NRV_E_W-1:0] m_row_length,
    output wire [       `NRV_N_W-1:0] m_gap_start,
    output wire [       `NRV_N_W-1:0] m_fill,
    output wire [     8*`NRV_N_W-1:0] m_pointers,
    output wire [                7:0] m_before
);

  localparam N_W = `NRV_N_W;
  localparam E_W = `NRV_E_W;
  localparam ROWS = 8;

  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_DIVIDE = 2'd1;
  localparam [1:0] ST_MODULO = 2'd2;
  localparam [1:0] ST_ROWS = 2'd3;

  genvar row;

  // Port enable one cycle after reset
  reg ports_on_reg;
  always @(posedge clk) begin
    if (!rst_n) ports_on_reg <= 1'b0;
    else ports_on_reg <= 1'b1;
  end

  reg [1:0] setup_state_reg;
  reg setup_ready_reg;
  reg [`NRV_TBP_W-1:0] setup_tbp_reg;
  reg [`NRV_CBP_W-1:0] setup_cbp_reg;
  reg [E_W-1:0] setup_e_reg;
  reg setup_last_cb_reg;
  reg [63:0] setup_harq_addr_reg;
  reg setup_new_data_reg;
  reg setup_harq_en_reg;
  reg setup_drop_reg;
  reg [3:0] setup_qm_reg;
  reg [E_W-1:0] setup_quotient_reg;
  reg [3:0] setup_remainder_reg;
  reg [4:0] setup_step_reg;
  reg [E_W-1:0] setup_row_length_reg;
  reg [E_W-1:0] setup_stride_reg;
  reg [N_W-1:0] setup_index_reg;
  reg [N_W-1:0] setup_nsel_reg;
  reg [N_W-1:0] setup_gap_start_reg;
  reg [N_W-1:0] setup_fill_reg;
  reg [2:0] setup_row_reg;
  reg [N_W-1:0] setup_pointer_reg[0:ROWS-1];
  reg [ROWS-1:0] setup_before_reg;

  wire cmd_accept = s_cmd_valid && s_cmd_ready;

  wire [N_W-1:0] cmd_ncb = s_cmd_tbp[`NRV_TBP_NCB];
  wire [N_W-1:0] cmd_punctured = {{(N_W - 10) {1'b0}}, s_cmd_tbp[`NRV_TBP_ZC], 1'b0};
  wire [N_W-1:0] cmd_gap_start = s_cmd_tbp[`NRV_TBP_KPRIME] - cmd_punctured;
  wire [N_W-1:0] cmd_gap_end = s_cmd_tbp[`NRV_TBP_K] - cmd_punctured;
  wire [N_W-1:0] cmd_fill = cmd_gap_end - cmd_gap_start;
  wire [N_W-1:0] cmd_k0 = s_cmd_tbp[`NRV_TBP_K0];
  wire [N_W-1:0] cmd_nsel = cmd_ncb - cmd_fill;

  // Index of k0 among the selected positions. A k0 inside the filler range starts at the
  // next selected position, which is position 0 when the range ends at Ncb.
  wire [       N_W-1:0] cmd_index_raw = (cmd_k0 < cmd_gap_start) ? cmd_k0 :
                                        (cmd_k0 < cmd_gap_end) ? cmd_gap_start : cmd_k0 - cmd_fill;
  wire [N_W-1:0] cmd_index = (cmd_index_raw == cmd_nsel) ? {N_W{1'b0}} : cmd_index_raw;
  wire [3:0] cmd_qm = s_cmd_tbp[`NRV_TBP_QM];
  wire cmd_qm6 = (cmd_qm == 4'd6);

  // Divide E by Qm, with a shift unless Qm is 6
  wire [       E_W-1:0] cmd_row_length = (cmd_qm == 4'd8) ? {3'b000, s_cmd_e[E_W-1:3]} :
                                            (cmd_qm == 4'd4) ? {2'b00, s_cmd_e[E_W-1:2]} :
                                            (cmd_qm == 4'd2) ? {1'b0, s_cmd_e[E_W-1:1]} : s_cmd_e;
  wire [4:0] divide_partial = {setup_remainder_reg, setup_quotient_reg[E_W-1]};
  wire divide_subtract = (divide_partial >= {1'b0, setup_qm_reg});
  wire [3:0] divide_difference = divide_partial[3:0] - setup_qm_reg;

  // Reduce the row length modulo the selected-bit count
  wire [E_W-1:0] modulo_subtrahend = {{(E_W - N_W) {1'b0}}, setup_nsel_reg} << setup_step_reg[2:0];
  wire modulo_subtract = (setup_stride_reg >= modulo_subtrahend);

  // Step from one row start to the next
  wire [N_W:0] row_next_sum = {1'b0, setup_index_reg} + {1'b0, setup_stride_reg[N_W-1:0]};
  wire [N_W-1:0] row_next_wrap = row_next_sum[N_W-1:0] - setup_nsel_reg;
  wire row_next_over = (row_next_sum >= {1'b0, setup_nsel_reg});
  wire row_before = (setup_index_reg < setup_gap_start_reg);

  assign s_cmd_ready = ports_on_reg && (setup_state_reg == ST_IDLE) && !setup_ready_reg;

  // Command for the active stage
  assign m_valid = setup_ready_reg;
  assign m_tbp = setup_tbp_reg;
  assign m_cbp = setup_cbp_reg;
  assign m_e = setup_e_reg;
  assign m_last_cb = setup_last_cb_reg;
  assign m_harq_addr = setup_harq_addr_reg;
  assign m_new_data = setup_new_data_reg;
  assign m_harq_en = setup_harq_en_reg;
  assign m_drop = setup_drop_reg;
  assign m_qm = setup_qm_reg;
  assign m_row_length = setup_row_length_reg;
  assign m_gap_start = setup_gap_start_reg;
  assign m_fill = setup_fill_reg;
  assign m_before = setup_before_reg;

  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_pointer
      assign m_pointers[row*N_W+:N_W] = setup_pointer_reg[row];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      setup_state_reg <= ST_IDLE;
      setup_ready_reg <= 1'b0;
      setup_drop_reg  <= 1'b0;
      setup_step_reg  <= 5'd0;
      setup_row_reg   <= 3'd0;
    end else begin
      // Clear the slot once the command moves to the active stage
      if (m_ready) setup_ready_reg <= 1'b0;

      // Drop a waiting command of an aborted ring
      if (abort_valid && (setup_cbp_reg[`NRV_CBP_TAG] >> 13) == {13'd0, abort_ring})
        setup_drop_reg <= 1'b1;

      case (setup_state_reg)
        ST_IDLE: begin
          if (cmd_accept) begin
            setup_drop_reg <= s_cmd_drop || s_cmd_aborted ||
                (abort_valid && (s_cmd_cbp[`NRV_CBP_TAG] >> 13) == {13'd0, abort_ring});
            setup_step_reg <= cmd_qm6 ? 5'd0 : 5'd4;
            setup_row_reg <= 3'd0;
            setup_state_reg <= cmd_qm6 ? ST_DIVIDE : ST_MODULO;
          end
        end
        ST_DIVIDE: begin
          setup_step_reg <= setup_step_reg + 5'd1;
          if (setup_step_reg == E_W - 1) begin
            setup_step_reg  <= 5'd4;
            setup_state_reg <= ST_MODULO;
          end
        end
        ST_MODULO: begin
          setup_step_reg <= setup_step_reg - 5'd1;
          if (setup_step_reg == 5'd0) setup_state_reg <= ST_ROWS;
        end
        default: begin
          setup_row_reg <= setup_row_reg + 3'd1;
          if ({1'b0, setup_row_reg} == setup_qm_reg - 4'd1) begin
            setup_state_reg <= ST_IDLE;
            setup_ready_reg <= 1'b1;
          end
        end
      endcase
    end
  end

  always @(posedge clk) begin
    // Capture the command
    if (cmd_accept) begin
      setup_tbp_reg        <= s_cmd_tbp;
      setup_cbp_reg        <= s_cmd_cbp;
      setup_e_reg          <= s_cmd_e;
      setup_last_cb_reg    <= s_cmd_last_cb;
      setup_harq_addr_reg  <= s_cmd_harq_addr;
      setup_new_data_reg   <= s_cmd_new_data;
      setup_harq_en_reg    <= s_cmd_harq_en;
      setup_qm_reg         <= cmd_qm;
      setup_quotient_reg   <= s_cmd_e;
      setup_remainder_reg  <= 4'd0;
      setup_row_length_reg <= cmd_row_length;
      setup_stride_reg     <= cmd_row_length;
      setup_index_reg      <= cmd_index;
      setup_nsel_reg       <= cmd_nsel;
      setup_gap_start_reg  <= cmd_gap_start;
      setup_fill_reg       <= cmd_fill;
    end

    // Divide by restoring, one quotient bit a cycle
    if (setup_state_reg == ST_DIVIDE) begin
      setup_remainder_reg <= divide_subtract ? divide_difference : divide_partial[3:0];
      setup_quotient_reg  <= {setup_quotient_reg[E_W-2:0], divide_subtract};
      if (setup_step_reg == E_W - 1) begin
        setup_row_length_reg <= {setup_quotient_reg[E_W-2:0], divide_subtract};
        setup_stride_reg <= {setup_quotient_reg[E_W-2:0], divide_subtract};
      end
    end

    // Subtract Nsel times 16, 8, 4, 2 and 1
    if (setup_state_reg == ST_MODULO && modulo_subtract)
      setup_stride_reg <= setup_stride_reg - modulo_subtrahend;

    // Convert each row start to a position
    if (setup_state_reg == ST_ROWS) begin
      setup_pointer_reg[setup_row_reg] <= row_before ? setup_index_reg : setup_index_reg + setup_fill_reg;
      setup_before_reg[setup_row_reg] <= row_before;
      setup_index_reg <= row_next_over ? row_next_wrap : row_next_sum[N_W-1:0];
    end
  end

endmodule
