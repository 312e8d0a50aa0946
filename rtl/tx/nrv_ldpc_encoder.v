// LDPC encoder

`include "nrv_defs.vh"

module nrv_ldpc_encoder #(
    parameter LANES = `NRV_LANES
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  s_bits_valid,
    output wire                  s_bits_ready,
    input  wire [          63:0] s_bits_data,
    input  wire                  s_bits_last,
    // verilator lint_off UNUSEDSIGNAL
    // Only the graph, Zc and set index fields are used here
    input  wire [`NRV_TBP_W-1:0] s_bits_tbp,
    // verilator lint_on UNUSEDSIGNAL
    output wire                  m_cw_valid,
    input  wire                  m_cw_ready,
    output wire                  m_cw_half,
    input  wire                  cw_release,
    input  wire                  cw_rd_en,
    input  wire [           8:0] cw_rd_addr_even,
    input  wire [           8:0] cw_rd_addr_odd,
    output wire [          63:0] cw_rd_data_even,
    output wire [          63:0] cw_rd_data_odd,
    output wire                  busy
);

  localparam IN_W = LANES + 64;
  localparam COUNT_W = 10;
  localparam FIFO_DEPTH = 8;
  localparam FIFO_AW = 3;

  // Encode states
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_ROWS = 4'd2;
  localparam [3:0] ST_CORE_SUM = 4'd3;
  localparam [3:0] ST_CORE_ROT = 4'd4;
  localparam [3:0] ST_CORE_PAR = 4'd5;
  localparam [3:0] ST_CORE_PUSH = 4'd6;
  localparam [3:0] ST_EXT = 4'd7;
  localparam [3:0] ST_DRAIN = 4'd8;

  // Input states
  localparam [1:0] IN_IDLE = 2'd0;
  localparam [1:0] IN_RUN = 2'd1;
  localparam [1:0] IN_HOLD = 2'd2;

  // Operand sources and accumulator targets
  localparam [1:0] SRC_RAM = 2'd0;
  localparam [1:0] SRC_CORE = 2'd1;
  localparam [1:0] SRC_SUM = 2'd2;
  localparam [1:0] SRC_P0 = 2'd3;
  localparam [1:0] DST_LAMBDA = 2'd0;
  localparam [1:0] DST_P0 = 2'd1;
  localparam [1:0] DST_EXT = 2'd2;

  reg [3:0] state_reg;
  reg [3:0] state_next;
  reg [1:0] full_reg;
  reg [1:0] taken_reg;
  reg hand_half_reg;
  reg release_half_reg;
  wire fifo_m_valid;
  wire handoff;
  wire [9:0] par_pack_count;

  // Parameters of the code block being encoded
  reg bg2_reg;
  reg [`NRV_ZC_W-1:0] zc_reg;
  reg [`NRV_ILS_W-1:0] ils_reg;
  reg enc_half_reg;
  wire [4:0] sys_cols = bg2_reg ? 5'd10 : 5'd22;
  wire [5:0] last_row = bg2_reg ? 6'd41 : 6'd45;
  wire [1:0] odd_row = bg2_reg ? 2'd2 : 2'd1;

  // Parameters of the code block being taken in
  reg [1:0] in_state_reg;
  reg in_bg2_reg;
  reg [`NRV_ZC_W-1:0] in_zc_reg;
  reg [`NRV_ILS_W-1:0] in_ils_reg;
  reg [LANES-1:0] zc_mask_reg;
  reg in_half_reg;
  wire [4:0] in_sys_cols = in_bg2_reg ? 5'd10 : 5'd22;

  // Take in the next code block while the current one is encoded, once its buffer half is free
  wire [`NRV_ZC_W-1:0] tbp_zc = s_bits_tbp[`NRV_TBP_ZC];
  wire start = (in_state_reg == IN_IDLE) && s_bits_valid && !full_reg[in_half_reg];

  // Zc lane mask
  reg [LANES-1:0] tbp_zc_mask;
  integer lane_index;
  always @(*) begin
    for (lane_index = 0; lane_index < LANES; lane_index = lane_index + 1) begin
      tbp_zc_mask[lane_index] = (lane_index < tbp_zc);
    end
  end

  always @(posedge clk) begin
    if (start) begin
      in_bg2_reg  <= s_bits_tbp[`NRV_TBP_BG2];
      in_zc_reg   <= tbp_zc;
      in_ils_reg  <= s_bits_tbp[`NRV_TBP_ILS];
      zc_mask_reg <= tbp_zc_mask;
    end
    if (handoff) begin
      bg2_reg      <= in_bg2_reg;
      zc_reg       <= in_zc_reg;
      ils_reg      <= in_ils_reg;
      enc_half_reg <= in_half_reg;
    end
  end

  // Column assembly

  reg [IN_W-1:0] in_buf_reg;
  reg [COUNT_W-1:0] in_count_reg;
  reg [4:0] in_col_reg;
  reg in_last_reg;
  wire fifo_s_ready;
  wire [FIFO_AW:0] fifo_level;
  wire sys_pack_ready;
  wire [9:0] sys_pack_count;
  wire [8:0] sys_pack_word;
  wire [63:0] sys_pack_tail;

  wire in_col_punctured = (in_col_reg < 5'd2);
  wire [COUNT_W-1:0] in_zc_count = {1'b0, in_zc_reg};
  wire in_emit = (in_state_reg == IN_RUN) && (in_count_reg >= in_zc_count) &&
      (in_col_reg != in_sys_cols) && (in_col_punctured || sys_pack_ready);
  wire [COUNT_W-1:0] in_count_after = in_count_reg - (in_emit ? in_zc_count : {COUNT_W{1'b0}});
  wire [LANES-1:0] in_column = in_buf_reg[LANES-1:0] & zc_mask_reg;
  wire in_complete = (in_col_reg == in_sys_cols) && in_last_reg;

  // Hand the code block over once its systematic words are written
  assign handoff = (in_state_reg == IN_HOLD) && (state_reg == ST_IDLE) && (sys_pack_count < 10'd64);

  assign s_bits_ready = (in_state_reg == IN_RUN) && !in_last_reg && ({22'd0, in_count_reg} <= LANES);
  wire in_accept = s_bits_valid && s_bits_ready;

  // Reorder each byte so that stream bit i sits at index i
  reg [63:0] in_word;
  integer bit_index;
  always @(*) begin
    for (bit_index = 0; bit_index < 64; bit_index = bit_index + 1) begin
      in_word[bit_index] = s_bits_data[8*(bit_index/8)+7-(bit_index%8)];
    end
  end

  wire [IN_W-1:0] in_buf_shifted = in_emit ? (in_buf_reg >> in_zc_reg) : in_buf_reg;
  wire [IN_W-1:0] in_word_placed = {{(IN_W - 64) {1'b0}}, in_word} << in_count_after;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_buf_reg   <= {IN_W{1'b0}};
      in_count_reg <= {COUNT_W{1'b0}};
      in_col_reg   <= 5'd0;
      in_last_reg  <= 1'b0;
    end else if (start) begin
      in_buf_reg   <= {IN_W{1'b0}};
      in_count_reg <= {COUNT_W{1'b0}};
      in_col_reg   <= 5'd0;
      in_last_reg  <= 1'b0;
    end else begin
      in_buf_reg   <= in_buf_shifted | (in_accept ? in_word_placed : {IN_W{1'b0}});
      in_count_reg <= in_count_after + (in_accept ? 10'd64 : 10'd0);
      if (in_emit) in_col_reg <= in_col_reg + 5'd1;
      if (in_accept && s_bits_last) in_last_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      in_state_reg <= IN_IDLE;
      in_half_reg  <= 1'b0;
    end else begin
      case (in_state_reg)
        IN_IDLE: if (start) in_state_reg <= IN_RUN;
        IN_RUN:  if (in_complete) in_state_reg <= IN_HOLD;
        IN_HOLD: begin
          if (handoff) begin
            in_state_reg <= IN_IDLE;
            in_half_reg  <= !in_half_reg;
          end
        end
        default: in_state_reg <= IN_IDLE;
      endcase
    end
  end

  // Edge issue

  reg  [             8:0] edge_reg;
  reg  [             8:0] edge_next;
  wire [             5:0] rom_row;
  wire [             6:0] rom_col;
  wire                    rom_first;
  wire                    rom_last;
  wire [`NRV_SHIFT_W-1:0] rom_shift;
  wire                    rom_next_last;
  // verilator lint_off UNUSEDSIGNAL
  // The look-ahead copy only tells whether the next edge closes its row
  wire [             5:0] rom_next_row;
  wire [             6:0] rom_next_col;
  wire                    rom_next_first;
  wire [`NRV_SHIFT_W-1:0] rom_next_shift;
  // verilator lint_on UNUSEDSIGNAL
  wire [             8:0] edge_plus_one = edge_reg + 9'd1;

  nrv_bg_rom u_rom (
      .bg2       (bg2_reg),
      .edge_index(edge_reg),
      .ils       (ils_reg),
      .row       (rom_row),
      .col       (rom_col),
      .row_first (rom_first),
      .row_last  (rom_last),
      .shift     (rom_shift)
  );

  nrv_bg_rom u_rom_next (
      .bg2       (bg2_reg),
      .edge_index(edge_plus_one),
      .ils       (ils_reg),
      .row       (rom_next_row),
      .col       (rom_next_col),
      .row_first (rom_next_first),
      .row_last  (rom_next_last),
      .shift     (rom_next_shift)
  );

  wire rom_sys = (rom_col < {2'b00, sys_cols});
  wire rom_core_col = (rom_col == {2'b00, sys_cols});
  wire [1:0] rom_core_index = rom_col[1:0] - sys_cols[1:0];

  reg [`NRV_SHIFT_W-1:0] core_shift_reg[0:3];
  reg [1:0] core_step_reg;
  reg [2:0] push_index_reg;

  // Extension rows hold a FIFO slot from their first edge on
  reg [FIFO_AW:0] rows_open_reg;
  wire ext_room = ({1'b0, fifo_level} + {1'b0, rows_open_reg}) < FIFO_DEPTH;
  wire ext_stall = rom_first && !ext_room;
  wire ext_issue = (state_reg == ST_EXT) && !ext_stall;

  // Pipeline occupancy
  reg [6:0] valid_pipe_reg;
  wire pipe_busy = |valid_pipe_reg;

  // Operation to issue this cycle
  reg op_valid;
  reg [1:0] op_src;
  reg [4:0] op_col;
  reg [1:0] op_core;
  reg [`NRV_SHIFT_W-1:0] op_shift;
  reg op_negate;
  reg [1:0] op_dst;
  reg [1:0] op_row;
  reg op_first;
  reg op_last;

  always @(*) begin
    op_valid  = 1'b0;
    op_src    = SRC_RAM;
    op_col    = rom_col[4:0];
    op_core   = rom_core_index;
    op_shift  = rom_shift;
    op_negate = 1'b0;
    op_dst    = DST_LAMBDA;
    op_row    = rom_row[1:0];
    op_first  = rom_first;
    op_last   = 1'b0;
    case (state_reg)
      ST_ROWS: begin
        op_valid = rom_sys;
      end
      // Rows 0 and 3 carry equal shifts on the first parity column and cancel, so p0 is
      // the sum of rows 0 to 3 rotated back by the one unpaired shift (row 1 on BG1, row 2
      // on BG2). This also covers BG1 set 6 (105 in row 1) and BG2 sets 3 and 7.
      ST_CORE_SUM: begin
        op_valid  = !pipe_busy;
        op_src    = SRC_SUM;
        op_shift  = core_shift_reg[odd_row];
        op_negate = 1'b1;
        op_dst    = DST_P0;
      end
      ST_CORE_ROT: begin
        op_valid = (core_step_reg != 2'd0) || !pipe_busy;
        op_src   = SRC_P0;
        op_shift = (core_step_reg == 2'd0) ? core_shift_reg[0] : core_shift_reg[odd_row];
        op_row   = (core_step_reg == 2'd0) ? 2'd0 : odd_row;
        op_first = 1'b0;
      end
      ST_EXT: begin
        op_valid = ext_issue;
        op_src   = rom_sys ? SRC_RAM : SRC_CORE;
        op_dst   = DST_EXT;
        op_last  = rom_next_last;
      end
      default: ;
    endcase
  end

  // Sequencer
  always @(*) begin
    state_next = state_reg;
    edge_next  = edge_reg;
    case (state_reg)
      ST_IDLE: begin
        edge_next = 9'd0;
        if (handoff) state_next = ST_ROWS;
      end
      ST_ROWS: begin
        edge_next = edge_plus_one;
        if (rom_row == 6'd3 && rom_last) state_next = ST_CORE_SUM;
      end
      ST_CORE_SUM: begin
        if (!pipe_busy) state_next = ST_CORE_ROT;
      end
      ST_CORE_ROT: begin
        if (op_valid && core_step_reg == 2'd1) state_next = ST_CORE_PAR;
      end
      ST_CORE_PAR: begin
        if (!pipe_busy) state_next = ST_CORE_PUSH;
      end
      ST_CORE_PUSH: begin
        if (fifo_s_ready && push_index_reg == 3'd3) state_next = ST_EXT;
      end
      ST_EXT: begin
        if (ext_issue) begin
          edge_next = rom_next_last ? edge_reg + 9'd2 : edge_plus_one;
          if (rom_next_last && rom_row == last_row) state_next = ST_DRAIN;
        end
      end
      ST_DRAIN: begin
        if (!pipe_busy && !fifo_m_valid && (par_pack_count == 10'd0)) state_next = ST_IDLE;
      end
      default: state_next = ST_IDLE;
    endcase
  end

  wire encode_done = (state_reg == ST_DRAIN) && (state_next == ST_IDLE);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= ST_IDLE;
      edge_reg       <= 9'd0;
      core_step_reg  <= 2'd0;
      push_index_reg <= 3'd0;
    end else begin
      state_reg <= state_next;
      edge_reg  <= edge_next;
      if (state_reg == ST_CORE_ROT) begin
        if (op_valid) core_step_reg <= core_step_reg + 2'd1;
      end else begin
        core_step_reg <= 2'd0;
      end
      if (state_reg == ST_CORE_PUSH) begin
        if (fifo_s_ready) push_index_reg <= push_index_reg + 3'd1;
      end else begin
        push_index_reg <= 3'd0;
      end
    end
  end

  // Capture the first parity column shifts of rows 0 to 3
  always @(posedge clk) begin
    if (state_reg == ST_ROWS && rom_core_col) core_shift_reg[rom_row[1:0]] <= rom_shift;
  end

  // Circulant pipeline

  // Stage registers: 1 after issue, 2 and 3 reduce the shift, 4 feeds the shifter
  reg  [             1:0] s1_src_reg;
  reg  [             4:0] s1_col_reg;
  reg  [             1:0] s1_core_reg;
  reg  [`NRV_SHIFT_W-1:0] s1_shift_reg;
  reg                     s1_negate_reg;
  reg  [             5:0] s1_ctl_reg;
  reg  [             1:0] s2_src_reg;
  reg  [             4:0] s2_col_reg;
  reg  [             1:0] s2_core_reg;
  reg  [`NRV_SHIFT_W-1:0] s2_shift_reg;
  reg                     s2_negate_reg;
  reg  [             5:0] s2_ctl_reg;
  reg  [             1:0] s3_src_reg;
  reg  [             1:0] s3_core_reg;
  reg  [`NRV_SHIFT_W-1:0] s3_shift_reg;
  reg                     s3_negate_reg;
  reg  [             5:0] s3_ctl_reg;
  reg  [       LANES-1:0] s4_data_reg;
  reg  [`NRV_SHIFT_W-1:0] s4_shift_reg;
  reg  [             5:0] s4_ctl_reg;
  reg  [             5:0] s5_ctl_reg;
  reg  [             5:0] s6_ctl_reg;
  reg  [             5:0] s7_ctl_reg;

  // Control bundle: {last, first, row[1:0], dst[1:0]}
  wire [             5:0] op_ctl = {op_last, op_first, op_row, op_dst};

  // Reduce V modulo Zc by conditional subtraction of Zc times a power of two
  function automatic [`NRV_SHIFT_W-1:0] reduce_step;
    input [`NRV_SHIFT_W-1:0] value;
    input [`NRV_ZC_W-1:0] zc;
    input integer power;
    reg [`NRV_SHIFT_W+7:0] multiple;
    begin
      multiple = {8'd0, zc} << power;
      if ({8'd0, value} >= multiple) reduce_step = value - multiple[`NRV_SHIFT_W-1:0];
      else reduce_step = value;
    end
  endfunction

  wire [`NRV_SHIFT_W-1:0] s1_reduced = reduce_step(
      reduce_step(reduce_step(s1_shift_reg, zc_reg, 7), zc_reg, 6), zc_reg, 5
  );
  wire [`NRV_SHIFT_W-1:0] s2_reduced = reduce_step(
      reduce_step(reduce_step(s2_shift_reg, zc_reg, 4), zc_reg, 3), zc_reg, 2
  );
  wire [`NRV_SHIFT_W-1:0] s3_reduced = reduce_step(reduce_step(s3_shift_reg, zc_reg, 1), zc_reg, 0);
  wire [`NRV_SHIFT_W-1:0] s3_shift_final = (s3_negate_reg && s3_reduced != {`NRV_SHIFT_W{1'b0}}) ?
      zc_reg - s3_reduced : s3_reduced;

  // Column store, read in stage 2
  wire [LANES-1:0] col_rd_data;

  nrv_ram_1r1w #(
      .WIDTH (LANES),
      .DEPTH (64),
      .ADDR_W(6)
  ) u_col_ram (
      .clk    (clk),
      .wr_en  (in_emit),
      .wr_addr({in_half_reg, in_col_reg}),
      .wr_data(in_column),
      .rd_en  (valid_pipe_reg[1]),
      .rd_addr({enc_half_reg, s2_col_reg}),
      .rd_data(col_rd_data)
  );

  // Operand select in stage 3
  reg [LANES-1:0] lambda_reg [0:3];
  reg [LANES-1:0] p0_reg;
  reg [LANES-1:0] s3_operand;

  always @(*) begin
    case (s3_src_reg)
      SRC_RAM:  s3_operand = col_rd_data;
      SRC_CORE: s3_operand = lambda_reg[s3_core_reg];
      SRC_SUM:  s3_operand = lambda_reg[0] ^ lambda_reg[1] ^ lambda_reg[2] ^ lambda_reg[3];
      default:  s3_operand = p0_reg;
    endcase
  end

  always @(posedge clk) begin
    s1_src_reg    <= op_src;
    s1_col_reg    <= op_col;
    s1_core_reg   <= op_core;
    s1_shift_reg  <= op_shift;
    s1_negate_reg <= op_negate;
    s1_ctl_reg    <= op_ctl;
    s2_src_reg    <= s1_src_reg;
    s2_col_reg    <= s1_col_reg;
    s2_core_reg   <= s1_core_reg;
    s2_shift_reg  <= s1_reduced;
    s2_negate_reg <= s1_negate_reg;
    s2_ctl_reg    <= s1_ctl_reg;
    s3_src_reg    <= s2_src_reg;
    s3_core_reg   <= s2_core_reg;
    s3_shift_reg  <= s2_reduced;
    s3_negate_reg <= s2_negate_reg;
    s3_ctl_reg    <= s2_ctl_reg;
    s4_data_reg   <= s3_operand;
    s4_shift_reg  <= s3_shift_final;
    s4_ctl_reg    <= s3_ctl_reg;
    s5_ctl_reg    <= s4_ctl_reg;
    s6_ctl_reg    <= s5_ctl_reg;
    s7_ctl_reg    <= s6_ctl_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) valid_pipe_reg <= 7'd0;
    else valid_pipe_reg <= {valid_pipe_reg[5:0], op_valid};
  end

  wire [LANES-1:0] rotated;

  nrv_cyclic_shift #(
      .LANES (LANES),
      .LANE_W(1)
  ) u_shift (
      .clk     (clk),
      .en      (1'b1),
      .in_data (s4_data_reg),
      .zc      (zc_reg),
      .shift   (s4_shift_reg),
      .out_data(rotated)
  );

  // Accumulators

  wire             s7_valid = valid_pipe_reg[6];
  wire [      1:0] s7_dst = s7_ctl_reg[1:0];
  wire [      1:0] s7_row = s7_ctl_reg[3:2];
  wire             s7_first = s7_ctl_reg[4];
  wire             s7_last = s7_ctl_reg[5];
  reg  [LANES-1:0] ext_acc_reg;
  wire [LANES-1:0] ext_acc_next = (s7_first ? {LANES{1'b0}} : ext_acc_reg) ^ rotated;
  wire [LANES-1:0] lambda_next = (s7_first ? {LANES{1'b0}} : lambda_reg[s7_row]) ^ rotated;
  wire             ext_push = s7_valid && (s7_dst == DST_EXT) && s7_last;

  always @(posedge clk) begin
    if (s7_valid) begin
      case (s7_dst)
        DST_LAMBDA: lambda_reg[s7_row] <= lambda_next;
        DST_P0:     p0_reg <= rotated;
        default:    ext_acc_reg <= ext_acc_next;
      endcase
    end

    // Solve the double diagonal once p0 has been folded into rows 0 to 3
    if (state_reg == ST_CORE_PAR && !pipe_busy) begin
      lambda_reg[0] <= p0_reg;
      lambda_reg[1] <= lambda_reg[0];
      lambda_reg[2] <= lambda_reg[0] ^ lambda_reg[1];
      lambda_reg[3] <= lambda_reg[0] ^ lambda_reg[1] ^ lambda_reg[2];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rows_open_reg <= {(FIFO_AW + 1) {1'b0}};
    end else begin
      case ({
        ext_issue && rom_first, ext_push
      })
        2'b10:   rows_open_reg <= rows_open_reg + 1'b1;
        2'b01:   rows_open_reg <= rows_open_reg - 1'b1;
        default: ;
      endcase
    end
  end

  // Parity column FIFO

  reg              fifo_s_valid;
  reg  [LANES-1:0] fifo_s_data;
  wire             fifo_m_ready;
  wire [LANES-1:0] fifo_m_data;

  always @(*) begin
    fifo_s_valid = 1'b0;
    fifo_s_data  = ext_acc_next;
    if (ext_push) begin
      fifo_s_valid = 1'b1;
    end else if (state_reg == ST_CORE_PUSH) begin
      fifo_s_valid = 1'b1;
      fifo_s_data  = lambda_reg[push_index_reg[1:0]];
    end
  end

  nrv_fifo #(
      .WIDTH (LANES),
      .DEPTH (FIFO_DEPTH),
      .ADDR_W(FIFO_AW)
  ) u_col_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(fifo_s_valid),
      .s_ready(fifo_s_ready),
      .s_data (fifo_s_data),
      .m_valid(fifo_m_valid),
      .m_ready(fifo_m_ready),
      .m_data (fifo_m_data),
      .level  (fifo_level)
  );

  // Systematic words of the incoming code block
  wire        sys_even_en;
  wire [ 7:0] sys_even_row;
  wire [63:0] sys_even_data;
  wire        sys_odd_en;
  wire [ 7:0] sys_odd_row;
  wire [63:0] sys_odd_data;

  nrv_enc_packer #(
      .LANES(LANES)
  ) u_sys_pack (
      .clk         (clk),
      .rst_n       (rst_n),
      .zc          (in_zc_reg),
      .clear       (start),
      .load_valid  (1'b0),
      .load_bits   (64'd0),
      .load_count  (7'd0),
      .load_word   (9'd0),
      .s_valid     (in_emit && !in_col_punctured),
      .s_ready     (sys_pack_ready),
      .s_data      (in_column),
      .flush       (1'b0),
      .count       (sys_pack_count),
      .word        (sys_pack_word),
      .tail        (sys_pack_tail),
      .even_wr_en  (sys_even_en),
      .even_wr_row (sys_even_row),
      .even_wr_data(sys_even_data),
      .odd_wr_en   (sys_odd_en),
      .odd_wr_row  (sys_odd_row),
      .odd_wr_data (sys_odd_data)
  );

  // Parity words continue the systematic stream from its last partial word
  wire        par_even_en;
  wire [ 7:0] par_even_row;
  wire [63:0] par_even_data;
  wire        par_odd_en;
  wire [ 7:0] par_odd_row;
  wire [63:0] par_odd_data;
  // verilator lint_off UNUSEDSIGNAL
  // The parity stream is the last of its code block, so nothing continues from it
  wire [ 8:0] par_pack_word;
  wire [63:0] par_pack_tail;
  // verilator lint_on UNUSEDSIGNAL

  nrv_enc_packer #(
      .LANES(LANES)
  ) u_par_pack (
      .clk         (clk),
      .rst_n       (rst_n),
      .zc          (zc_reg),
      .clear       (1'b0),
      .load_valid  (handoff),
      .load_bits   (sys_pack_tail),
      .load_count  (sys_pack_count[6:0]),
      .load_word   (sys_pack_word),
      .s_valid     (fifo_m_valid),
      .s_ready     (fifo_m_ready),
      .s_data      (fifo_m_data),
      .flush       ((state_reg == ST_DRAIN) && !pipe_busy && !fifo_m_valid),
      .count       (par_pack_count),
      .word        (par_pack_word),
      .tail        (par_pack_tail),
      .even_wr_en  (par_even_en),
      .even_wr_row (par_even_row),
      .even_wr_data(par_even_data),
      .odd_wr_en   (par_odd_en),
      .odd_wr_row  (par_odd_row),
      .odd_wr_data (par_odd_data)
  );

  // Each buffer half has its own RAMs, so both packers can write in the same cycle
  reg  [ 1:0] rd_half_reg;
  wire [63:0] half_even_data[0:1];
  wire [63:0] half_odd_data [0:1];

  always @(posedge clk) begin
    if (cw_rd_en) rd_half_reg <= {cw_rd_addr_odd[8], cw_rd_addr_even[8]};
  end

  genvar half;
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_half
      localparam [0:0] HALF = half;
      wire sys_owner = (in_half_reg == HALF);
      wire even_en = sys_owner ? sys_even_en : par_even_en;
      wire odd_en = sys_owner ? sys_odd_en : par_odd_en;

      nrv_ram_1r1w #(
          .WIDTH (64),
          .DEPTH (256),
          .ADDR_W(8)
      ) u_cw_even (
          .clk    (clk),
          .wr_en  (even_en),
          .wr_addr(sys_owner ? sys_even_row : par_even_row),
          .wr_data(sys_owner ? sys_even_data : par_even_data),
          .rd_en  (cw_rd_en && (cw_rd_addr_even[8] == HALF)),
          .rd_addr(cw_rd_addr_even[7:0]),
          .rd_data(half_even_data[half])
      );

      nrv_ram_1r1w #(
          .WIDTH (64),
          .DEPTH (256),
          .ADDR_W(8)
      ) u_cw_odd (
          .clk    (clk),
          .wr_en  (odd_en),
          .wr_addr(sys_owner ? sys_odd_row : par_odd_row),
          .wr_data(sys_owner ? sys_odd_data : par_odd_data),
          .rd_en  (cw_rd_en && (cw_rd_addr_odd[8] == HALF)),
          .rd_addr(cw_rd_addr_odd[7:0]),
          .rd_data(half_odd_data[half])
      );
    end
  endgenerate

  assign cw_rd_data_even = half_even_data[rd_half_reg[0]];
  assign cw_rd_data_odd  = half_odd_data[rd_half_reg[1]];

  // Codeword buffer halves

  assign m_cw_valid      = full_reg[hand_half_reg] && !taken_reg[hand_half_reg];
  assign m_cw_half       = hand_half_reg;
  assign busy            = (state_reg != ST_IDLE) || (in_state_reg != IN_IDLE);

  always @(posedge clk) begin
    if (!rst_n) begin
      full_reg         <= 2'b00;
      taken_reg        <= 2'b00;
      hand_half_reg    <= 1'b0;
      release_half_reg <= 1'b0;
    end else begin
      if (encode_done) full_reg[enc_half_reg] <= 1'b1;
      if (m_cw_valid && m_cw_ready) begin
        taken_reg[hand_half_reg] <= 1'b1;
        hand_half_reg            <= !hand_half_reg;
      end
      if (cw_release) begin
        full_reg[release_half_reg]  <= 1'b0;
        taken_reg[release_half_reg] <= 1'b0;
        release_half_reg            <= !release_half_reg;
      end
    end
  end

endmodule
