// Transport-block parameter derivation

`include "nrv_defs.vh"

module nrv_tb_params #(
    parameter LANES = `NRV_LANES
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   s_valid,
    output wire                   s_ready,
    // Only the fields used by the derivation are read
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [`NRV_DESC_W-1:0] s_desc,
    /* verilator lint_on UNUSEDSIGNAL */
    output reg                    m_valid,
    input  wire                   m_ready,
    output reg  [ `NRV_TBP_W-1:0] m_tbp
);

  // Derivation steps
  localparam [4:0] ST_IDLE = 5'd0;
  localparam [4:0] ST_BASE = 5'd1;
  localparam [4:0] ST_C_START = 5'd2;
  localparam [4:0] ST_C_WAIT = 5'd3;
  localparam [4:0] ST_KP_START = 5'd4;
  localparam [4:0] ST_KP_WAIT = 5'd5;
  localparam [4:0] ST_ZC_COMPARE = 5'd6;
  localparam [4:0] ST_ZC_PICK = 5'd7;
  localparam [4:0] ST_SIZES = 5'd8;
  localparam [4:0] ST_NCB_START = 5'd9;
  localparam [4:0] ST_NCB_WAIT = 5'd10;
  localparam [4:0] ST_K0_SCALE = 5'd11;
  localparam [4:0] ST_K0_START = 5'd12;
  localparam [4:0] ST_K0_WAIT = 5'd13;
  localparam [4:0] ST_Q_START = 5'd14;
  localparam [4:0] ST_Q_WAIT = 5'd15;
  localparam [4:0] ST_E_START = 5'd16;
  localparam [4:0] ST_E_WAIT = 5'd17;
  localparam [4:0] ST_E_SCALE = 5'd18;
  localparam [4:0] ST_E_HIGH = 5'd19;
  localparam [4:0] ST_E_CHECK = 5'd20;
  localparam [4:0] ST_DONE = 5'd21;

  // Code-block size limits and CRC lengths
  localparam [20:0] KCB_BG1 = 21'd8448;
  localparam [20:0] KCB_BG2 = 21'd3840;
  localparam [19:0] A_CRC16_MAX = 20'd3824;
  localparam [4:0] CRC_TB_SHORT = 5'd16;
  localparam [4:0] CRC_TB_LONG = 5'd24;
  localparam [4:0] CRC_CB = 5'd24;
  localparam [19:0] A_MIN = 20'd24;
  localparam MAX_C = `NRV_MAX_C;

  // Divider operand widths
  localparam DIVIDEND_W = 34;
  localparam DIVISOR_W = 15;
  localparam COUNT_W = 6;
  localparam [COUNT_W-1:0] BITS_21 = 6'd21;
  localparam [COUNT_W-1:0] BITS_32 = 6'd32;
  localparam [COUNT_W-1:0] BITS_34 = 6'd34;

  localparam LIFT_SIZES = 51;
  localparam ZC_W = `NRV_ZC_W;
  localparam K_W = `NRV_K_W;
  localparam N_W = `NRV_N_W;
  localparam E_W = `NRV_E_W;

  // Lifting size table of TS 38.212 Table 5.3.2-1, ascending.
  // Both helpers run at elaboration only, so their integers are sliced and the
  // unused upper bits are waived.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic [K_W:0] lift_size;
    input integer index;
    integer size;
    begin
      if (index < 15) size = index + 2;
      else if (index < 23) size = 18 + 2 * (index - 15);
      else if (index < 31) size = 36 + 4 * (index - 23);
      else if (index < 39) size = 72 + 8 * (index - 31);
      else if (index < 47) size = 144 + 16 * (index - 39);
      else size = 288 + 32 * (index - 47);
      lift_size = size[K_W:0];
    end
  endfunction

  // Set index of a lifting size from its odd factor
  function automatic [`NRV_ILS_W-1:0] lift_set;
    input integer size;
    integer odd;
    integer set;
    begin
      odd = size;
      while (odd % 2 == 0) odd = odd / 2;
      set = (odd == 1) ? 0 : (odd - 1) / 2;
      lift_set = set[`NRV_ILS_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  reg                   live_reg;
  reg  [           4:0] state_reg;
  reg                   err_reg;

  // Descriptor fields
  reg                   bg2_reg;
  reg  [           3:0] opcode_reg;
  reg  [           1:0] rv_reg;
  reg                   lbrm_reg;
  reg  [    `NRV_A_W:0] a_reg;
  reg  [          31:0] g_reg;
  reg  [           3:0] qm_reg;
  reg  [           2:0] nl_reg;
  reg  [          31:0] tbs_lbrm_reg;
  reg                   decode_err_reg;

  // Derived values
  reg  [          20:0] b_reg;
  reg                   crc24a_reg;
  reg  [           5:0] nlqm_reg;
  reg  [           8:0] c_reg;
  reg  [         K_W:0] kprime_reg;
  reg  [           4:0] kb_reg;
  reg  [LIFT_SIZES-1:0] fits_reg;
  reg  [      ZC_W-1:0] zc_reg;
  reg  [`NRV_ILS_W-1:0] ils_reg;
  reg  [       K_W-1:0] k_reg;
  reg  [       N_W-1:0] n_reg;
  reg  [         K_W:0] f_reg;
  reg  [       N_W-1:0] ncb_reg;
  reg  [          20:0] scaled_reg;
  reg  [       N_W-1:0] k0_reg;
  reg  [          31:0] q_reg;
  reg  [          31:0] e_base_reg;
  reg  [           8:0] e_rem_reg;
  reg  [          37:0] e_lo_reg;
  reg  [          37:0] e_hi_reg;
  reg  [  `NRV_C_W-1:0] c_split_reg;

  // Divider
  reg                   div_start;
  reg  [DIVIDEND_W-1:0] div_dividend;
  reg  [ DIVISOR_W-1:0] div_divisor;
  reg  [   COUNT_W-1:0] div_bits;
  wire                  div_done;
  wire [DIVIDEND_W-1:0] div_quotient;
  wire [ DIVISOR_W-1:0] div_remainder;

  /* verilator lint_off UNUSEDSIGNAL */
  wire [          63:0] harq_addr = s_desc[`NRV_D_HARQ_ADDR];
  /* verilator lint_on UNUSEDSIGNAL */
  wire                  take = s_valid && s_ready;
  wire                  publish = (state_reg == ST_DONE) && (!m_valid || m_ready);

  wire [          20:0] kcb = bg2_reg ? KCB_BG2 : KCB_BG1;
  wire [           5:0] rv_x;
  wire [       N_W-1:0] k_minus_parity = {1'b0, k_reg} - {5'd0, zc_reg, 1'b0};
  wire [          20:0] e_limit = {2'd0, ncb_reg - f_reg[N_W-1:0], 4'd0};

  assign s_ready = live_reg && (state_reg == ST_IDLE);

  // Circular-buffer start fraction x of k0 = floor(x Ncb / N) Zc
  assign rv_x = bg2_reg ? ((rv_reg == 2'd0) ? 6'd0 : (rv_reg == 2'd1) ? 6'd13 :
                           (rv_reg == 2'd2) ? 6'd25 : 6'd43) :
                          ((rv_reg == 2'd0) ? 6'd0 : (rv_reg == 2'd1) ? 6'd17 :
                           (rv_reg == 2'd2) ? 6'd33 : 6'd56);

  nrv_seq_div #(
      .DIVIDEND_W(DIVIDEND_W),
      .DIVISOR_W (DIVISOR_W),
      .COUNT_W   (COUNT_W)
  ) u_div (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (div_start),
      .dividend (div_dividend),
      .divisor  (div_divisor),
      .bits     (div_bits),
      .done     (div_done),
      .quotient (div_quotient),
      .remainder(div_remainder)
  );

  // Compare K' against Kb times every lifting size in parallel
  wire [LIFT_SIZES*ZC_W-1:0] zc_terms;
  wire [LIFT_SIZES*`NRV_ILS_W-1:0] ils_terms;

  genvar size_index;
  generate
    for (size_index = 0; size_index < LIFT_SIZES; size_index = size_index + 1) begin : g_fit
      localparam [K_W:0] SIZE = lift_size(size_index);
      localparam [`NRV_ILS_W-1:0] SET = lift_set({17'd0, SIZE});
      reg [K_W:0] threshold;
      wire first;

      always @(*) begin
        case (kb_reg)
          5'd22:   threshold = 22 * SIZE;
          5'd10:   threshold = 10 * SIZE;
          5'd9:    threshold = 9 * SIZE;
          5'd8:    threshold = 8 * SIZE;
          default: threshold = 6 * SIZE;
        endcase
      end

      always @(posedge clk) begin
        if (state_reg == ST_ZC_COMPARE) fits_reg[size_index] <= (threshold >= kprime_reg);
      end

      // Mark the smallest fitting size, the fit vector is a thermometer code
      if (size_index == 0) begin : g_lowest
        assign first = fits_reg[size_index];
      end else begin : g_above
        assign first = fits_reg[size_index] && !fits_reg[size_index-1];
      end

      assign zc_terms[size_index*ZC_W+:ZC_W] = first ? SIZE[ZC_W-1:0] : {ZC_W{1'b0}};
      assign ils_terms[size_index*`NRV_ILS_W+:`NRV_ILS_W] = first ? SET : {`NRV_ILS_W{1'b0}};
    end
  endgenerate

  // Merge the one-hot pick
  reg [ZC_W-1:0] zc_pick;
  reg [`NRV_ILS_W-1:0] ils_pick;
  integer pick_index;
  always @(*) begin
    zc_pick  = {ZC_W{1'b0}};
    ils_pick = {`NRV_ILS_W{1'b0}};
    for (pick_index = 0; pick_index < LIFT_SIZES; pick_index = pick_index + 1) begin
      zc_pick  = zc_pick | zc_terms[pick_index*ZC_W+:ZC_W];
      ils_pick = ils_pick | ils_terms[pick_index*`NRV_ILS_W+:`NRV_ILS_W];
    end
  end

  // Divider operands per step
  always @(*) begin
    div_start    = 1'b0;
    div_dividend = {DIVIDEND_W{1'b0}};
    div_divisor  = {DIVISOR_W{1'b0}};
    div_bits     = BITS_21;
    case (state_reg)
      ST_C_START: begin
        div_start    = (b_reg > kcb);
        div_dividend = {13'd0, b_reg + kcb - {16'd0, CRC_CB} - 21'd1};
        div_divisor  = kcb[DIVISOR_W-1:0] - {10'd0, CRC_CB};
      end
      ST_KP_START: begin
        div_start    = (c_reg != 9'd1);
        div_dividend = {13'd0, b_reg};
        div_divisor  = {6'd0, c_reg};
      end
      ST_NCB_START: begin
        div_start    = lbrm_reg;
        div_dividend = {1'b0, tbs_lbrm_reg, 1'b0} + {2'b0, tbs_lbrm_reg};
        div_divisor  = {5'd0, c_reg, 1'b0};
        div_bits     = BITS_34;
      end
      ST_K0_START: begin
        div_start    = (ncb_reg != n_reg);
        div_dividend = {13'd0, scaled_reg};
        div_divisor  = n_reg;
      end
      ST_Q_START: begin
        div_start    = 1'b1;
        div_dividend = {2'd0, g_reg};
        div_divisor  = {9'd0, nlqm_reg};
        div_bits     = BITS_32;
      end
      ST_E_START: begin
        div_start    = (c_reg != 9'd1);
        div_dividend = {2'd0, q_reg};
        div_divisor  = {6'd0, c_reg};
        div_bits     = BITS_32;
      end
      default: ;
    endcase
  end

  // Step sequence
  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg  <= 1'b0;
      state_reg <= ST_IDLE;
    end else begin
      live_reg <= 1'b1;
      case (state_reg)
        ST_IDLE: if (take) state_reg <= ST_BASE;
        ST_BASE: state_reg <= ST_C_START;
        ST_C_START: state_reg <= (b_reg > kcb) ? ST_C_WAIT : ST_KP_START;
        ST_C_WAIT: if (div_done) state_reg <= ST_KP_START;
        ST_KP_START: state_reg <= (c_reg != 9'd1) ? ST_KP_WAIT : ST_ZC_COMPARE;
        ST_KP_WAIT: if (div_done) state_reg <= ST_ZC_COMPARE;
        ST_ZC_COMPARE: state_reg <= ST_ZC_PICK;
        ST_ZC_PICK: state_reg <= ST_SIZES;
        ST_SIZES: state_reg <= ST_NCB_START;
        ST_NCB_START: state_reg <= lbrm_reg ? ST_NCB_WAIT : ST_K0_SCALE;
        ST_NCB_WAIT: if (div_done) state_reg <= ST_K0_SCALE;
        ST_K0_SCALE: state_reg <= ST_K0_START;
        ST_K0_START: state_reg <= (ncb_reg != n_reg) ? ST_K0_WAIT : ST_Q_START;
        ST_K0_WAIT: if (div_done) state_reg <= ST_Q_START;
        ST_Q_START: state_reg <= ST_Q_WAIT;
        ST_Q_WAIT: if (div_done) state_reg <= ST_E_START;
        ST_E_START: state_reg <= (c_reg != 9'd1) ? ST_E_WAIT : ST_E_SCALE;
        ST_E_WAIT: if (div_done) state_reg <= ST_E_SCALE;
        ST_E_SCALE: state_reg <= ST_E_HIGH;
        ST_E_HIGH: state_reg <= ST_E_CHECK;
        ST_E_CHECK: state_reg <= ST_DONE;
        ST_DONE: if (publish) state_reg <= ST_IDLE;
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  // HARQ buffer format and size
  localparam HARQ_FMT_W = `NRV_HARQ_FMT_W;
  localparam BYTES_W = `NRV_HARQ_BYTES_W;
  localparam BEATS_W = `NRV_HARQ_BEATS_W;
  localparam BITS_W = `NRV_N_W + 3;
  localparam [HARQ_FMT_W-1:0] HARQ_FMT_NONE = 2'd3;
  localparam [BITS_W:0] BYTE_ROUND = 7;
  localparam [BITS_W:0] BEAT_ROUND = 511;

  reg [HARQ_FMT_W-1:0] harq_fmt_reg;
  reg [BITS_W-1:0] harq_bits_reg;
  reg [BYTES_W-1:0] harq_bytes_reg;
  reg [BEATS_W-1:0] harq_beats_reg;

  wire decode = (s_desc[`NRV_D_OPCODE] == `NRV_OP_DECODE);

  // Round the buffer bits up to bytes and to beats, only the quotient bits are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [BITS_W:0] harq_bytes_up = {1'b0, harq_bits_reg} + BYTE_ROUND;
  wire [BITS_W:0] harq_beats_up = {1'b0, harq_bits_reg} + BEAT_ROUND;
  /* verilator lint_on UNUSEDSIGNAL */

  // Capture the descriptor fields
  always @(posedge clk) begin
    if (take) begin
      bg2_reg <= s_desc[`NRV_D_BG2];
      opcode_reg <= s_desc[`NRV_D_OPCODE];
      rv_reg <= s_desc[`NRV_D_RV];
      lbrm_reg <= s_desc[`NRV_D_LBRM_EN];
      a_reg <= {1'b0, s_desc[`NRV_D_A]};
      g_reg <= s_desc[`NRV_D_G];
      qm_reg <= s_desc[`NRV_D_QM];
      nl_reg <= s_desc[`NRV_D_NL];
      tbs_lbrm_reg <= s_desc[`NRV_D_TBS_LBRM];
      harq_fmt_reg <= (decode && s_desc[`NRV_D_HARQ_EN]) ? s_desc[`NRV_D_HARQ_FMT] : `NRV_HARQ_FMT_8;

      // Check the decode-only fields now, they are not kept
      decode_err_reg <= (s_desc[`NRV_D_OPCODE] == `NRV_OP_DECODE) &&
          ((s_desc[`NRV_D_MAX_ITER] == 5'd0) ||
           (s_desc[`NRV_D_POOL_EN] && (s_desc[`NRV_D_ITER_CAP] < s_desc[`NRV_D_MAX_ITER])) ||
           (s_desc[`NRV_D_HARQ_EN] && (harq_addr[5:0] != 6'd0)) ||
           (s_desc[`NRV_D_HARQ_EN] && (s_desc[`NRV_D_HARQ_FMT] == HARQ_FMT_NONE)));
    end
  end

  // Derive the parameters step by step
  always @(posedge clk) begin
    case (state_reg)
      ST_BASE: begin
        crc24a_reg <= (a_reg[19:0] > A_CRC16_MAX);
        b_reg      <= a_reg + ((a_reg[19:0] > A_CRC16_MAX) ? {16'd0, CRC_TB_LONG} :
                                                             {16'd0, CRC_TB_SHORT});
        nlqm_reg <= {3'd0, nl_reg} * {2'd0, qm_reg};
        c_reg <= 9'd1;
      end
      ST_C_START: begin
        if (bg2_reg) begin
          if (b_reg > 21'd640) kb_reg <= 5'd10;
          else if (b_reg > 21'd560) kb_reg <= 5'd9;
          else if (b_reg > 21'd192) kb_reg <= 5'd8;
          else kb_reg <= 5'd6;
        end else begin
          kb_reg <= 5'd22;
        end
      end
      ST_C_WAIT: begin
        if (div_done) c_reg <= (div_quotient > 34'd511) ? 9'd511 : div_quotient[8:0];
      end
      ST_KP_START: begin
        kprime_reg <= b_reg[K_W:0];
      end
      ST_KP_WAIT: begin
        if (div_done) kprime_reg <= div_quotient[K_W:0] + {10'd0, CRC_CB};
      end
      ST_ZC_PICK: begin
        zc_reg  <= zc_pick;
        ils_reg <= ils_pick;
      end
      ST_SIZES: begin
        k_reg <= bg2_reg ? 10 * zc_reg : 22 * zc_reg;
        n_reg <= bg2_reg ? 50 * zc_reg : 66 * zc_reg;
        f_reg <= (bg2_reg ? 10 * zc_reg : 22 * zc_reg) - kprime_reg;
      end
      ST_NCB_START: begin
        ncb_reg <= n_reg;
      end
      ST_NCB_WAIT: begin
        if (div_done && (div_quotient < {19'd0, n_reg})) ncb_reg <= div_quotient[N_W-1:0];
      end
      ST_K0_SCALE: begin
        scaled_reg <= rv_x * ncb_reg;
        k0_reg     <= rv_x * zc_reg;

        // Count the bits of one HARQ buffer
        case (harq_fmt_reg)
          `NRV_HARQ_FMT_5: harq_bits_reg <= {1'b0, ncb_reg, 2'd0} + {3'd0, ncb_reg};
          `NRV_HARQ_FMT_4: harq_bits_reg <= {1'b0, ncb_reg, 2'd0};
          default: harq_bits_reg <= {ncb_reg, 3'd0};
        endcase
      end
      ST_K0_START: begin
        harq_bytes_reg <= harq_bytes_up[BYTES_W+2:3];
        harq_beats_reg <= harq_beats_up[BEATS_W+8:9];
      end
      ST_K0_WAIT: begin
        if (div_done) k0_reg <= div_quotient[5:0] * zc_reg;
      end
      ST_Q_WAIT: begin
        if (div_done) q_reg <= div_quotient[31:0];
      end
      ST_E_START: begin
        e_base_reg <= q_reg;
        e_rem_reg  <= 9'd0;
      end
      ST_E_WAIT: begin
        if (div_done) begin
          e_base_reg <= div_quotient[31:0];
          e_rem_reg  <= div_remainder[8:0];
        end
      end
      ST_E_SCALE: begin
        e_lo_reg    <= nlqm_reg * e_base_reg;
        c_split_reg <= c_reg[`NRV_C_W-1:0] - e_rem_reg[`NRV_C_W-1:0];
      end
      ST_E_HIGH: begin
        e_hi_reg <= e_lo_reg + ((e_rem_reg != 9'd0) ? {32'd0, nlqm_reg} : 38'd0);
      end
      default: ;
    endcase
  end

  // Collect the limit checks
  always @(posedge clk) begin
    if (!rst_n) begin
      err_reg <= 1'b0;
    end else begin
      case (state_reg)
        ST_IDLE: err_reg <= 1'b0;
        ST_BASE: begin
          if ((opcode_reg != `NRV_OP_DECODE) && (opcode_reg != `NRV_OP_ENCODE)) err_reg <= 1'b1;
          if ((qm_reg != 4'd1) && (qm_reg != 4'd2) && (qm_reg != 4'd4) && (qm_reg != 4'd6) &&
              (qm_reg != 4'd8))
            err_reg <= 1'b1;
          if ((nl_reg == 3'd0) || (nl_reg > 3'd4)) err_reg <= 1'b1;
          if ((a_reg < {1'b0, A_MIN}) || (a_reg[2:0] != 3'd0)) err_reg <= 1'b1;
          if (decode_err_reg) err_reg <= 1'b1;
        end
        ST_C_WAIT: begin
          if (div_done && (div_quotient > MAX_C)) err_reg <= 1'b1;
        end
        ST_KP_WAIT: begin
          if (div_done && ((div_remainder != 0) || (div_quotient[2:0] != 3'd0))) err_reg <= 1'b1;
        end
        ST_ZC_PICK: begin
          if (!fits_reg[LIFT_SIZES-1] || (zc_pick > LANES)) err_reg <= 1'b1;
        end
        ST_K0_SCALE: begin
          if (ncb_reg < k_minus_parity) err_reg <= 1'b1;
        end
        ST_Q_WAIT: begin
          if (div_done && ((g_reg == 32'd0) || (div_remainder != 0))) err_reg <= 1'b1;
        end
        ST_E_START: begin
          if (q_reg < {23'd0, c_reg}) err_reg <= 1'b1;
        end
        ST_E_CHECK: begin
          if (e_hi_reg > {17'd0, e_limit}) err_reg <= 1'b1;
        end
        default: ;
      endcase
    end
  end

  // Output register
  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid <= 1'b0;
    end else if (publish) begin
      m_valid <= 1'b1;
    end else if (m_ready) begin
      m_valid <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (publish) begin
      m_tbp                      <= {`NRV_TBP_W{1'b0}};
      m_tbp[`NRV_TBP_BG2]        <= bg2_reg;
      m_tbp[`NRV_TBP_ZC]         <= zc_reg;
      m_tbp[`NRV_TBP_ILS]        <= ils_reg;
      m_tbp[`NRV_TBP_KB]         <= kb_reg;
      m_tbp[`NRV_TBP_C]          <= c_reg[`NRV_C_W-1:0];
      m_tbp[`NRV_TBP_KPRIME]     <= kprime_reg[K_W-1:0];
      m_tbp[`NRV_TBP_K]          <= k_reg;
      m_tbp[`NRV_TBP_F]          <= f_reg[K_W-1:0];
      m_tbp[`NRV_TBP_N]          <= n_reg;
      m_tbp[`NRV_TBP_NCB]        <= ncb_reg;
      m_tbp[`NRV_TBP_E_LO]       <= e_lo_reg[E_W-1:0];
      m_tbp[`NRV_TBP_E_HI]       <= e_hi_reg[E_W-1:0];
      m_tbp[`NRV_TBP_C_SPLIT]    <= c_split_reg;
      m_tbp[`NRV_TBP_K0]         <= k0_reg;
      m_tbp[`NRV_TBP_CRC24A]     <= crc24a_reg;
      m_tbp[`NRV_TBP_LCB]        <= (c_reg != 9'd1);
      m_tbp[`NRV_TBP_A]          <= a_reg[`NRV_A_W-1:0];
      m_tbp[`NRV_TBP_G]          <= g_reg;
      m_tbp[`NRV_TBP_QM]         <= qm_reg;
      m_tbp[`NRV_TBP_NL]         <= nl_reg;
      m_tbp[`NRV_TBP_RV]         <= rv_reg;
      m_tbp[`NRV_TBP_ERR]        <= err_reg;

      // Size the HARQ buffers
      m_tbp[`NRV_TBP_HARQ_FMT]   <= harq_fmt_reg;
      m_tbp[`NRV_TBP_HARQ_BYTES] <= harq_bytes_reg;
      m_tbp[`NRV_TBP_HARQ_BEATS] <= harq_beats_reg;
    end
  end

endmodule
