// Rate matcher

`include "nrv_defs.vh"

module nrv_rate_match (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       s_cmd_valid,
    output wire                       s_cmd_ready,
    input  wire [       `NRV_E_W-1:0] s_cmd_e,
    input  wire [       `NRV_N_W-1:0] s_cmd_k0,
    input  wire [       `NRV_N_W-1:0] s_cmd_ncb,
    input  wire [                3:0] s_cmd_qm,
    input  wire [       `NRV_N_W-1:0] s_cmd_filler_start,
    input  wire [       `NRV_K_W-1:0] s_cmd_filler_count,
    input  wire                       s_cmd_flush,
    input  wire                       s_cw_valid,
    output wire                       s_cw_ready,
    input  wire                       s_cw_half,
    output wire                       cw_release,
    output wire                       cw_rd_en,
    output wire [                8:0] cw_rd_addr_even,
    output wire [                8:0] cw_rd_addr_odd,
    input  wire [               63:0] cw_rd_data_even,
    input  wire [               63:0] cw_rd_data_odd,
    output wire                       m_out_valid,
    input  wire                       m_out_ready,
    output wire [`NRV_AXI_DATA_W-1:0] m_out_data,
    output wire                       busy
);

  localparam N_W = `NRV_N_W;
  localparam E_W = `NRV_E_W;
  localparam BEAT_W = `NRV_AXI_DATA_W;
  localparam ROWS = 8;
  localparam GROUP_W = 64;

  // Three gather buffers cover the landing and output latency of a group
  localparam GATHERS = 3;

  // Command states
  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_SETUP = 4'd1;
  localparam [3:0] ST_LENGTH = 4'd2;
  localparam [3:0] ST_MOD = 4'd3;
  localparam [3:0] ST_ROWS = 4'd4;
  localparam [3:0] ST_WAIT_CW = 4'd5;
  localparam [3:0] ST_STREAM = 4'd6;
  localparam [3:0] ST_FINISH = 4'd7;
  localparam [3:0] ST_FLUSH = 4'd8;

  reg [3:0] state_reg;

  // Command fields
  reg [E_W-1:0] e_reg;
  reg [N_W-1:0] k0_reg;
  reg [N_W-1:0] ncb_reg;
  reg [3:0] qm_reg;
  reg [N_W-1:0] filler_start_reg;
  reg [N_W-1:0] filler_count_reg;
  reg flush_reg;

  // Circular-buffer geometry
  reg [N_W-1:0] selectable_reg;
  reg [N_W-1:0] region_end_reg;
  reg [N_W-1:0] jump_pos_reg;
  reg [N_W-1:0] jump_dist_reg;
  reg jump_upper_reg;
  reg [E_W-1:0] row_len_reg;
  reg [E_W-1:0] step_reg;
  reg [N_W-1:0] select_reg;
  reg [2:0] mod_power_reg;
  reg [2:0] row_init_reg;
  reg cw_half_reg;

  // Row pointers
  reg [N_W-1:0] row_pos_reg[0:ROWS-1];
  reg [N_W-1:0] row_dist_reg[0:ROWS-1];
  reg row_upper_reg[0:ROWS-1];

  // Group walk
  reg [E_W-1:0] cols_left_reg;
  reg [6:0] group_w_reg;
  reg [6:0] need_reg;
  reg [2:0] row_reg;
  reg [1:0] gather_sel_reg;
  reg group_started_reg;

  // Gather buffers
  reg [GATHERS-1:0] gather_busy_reg;
  reg [GATHERS-1:0] gather_full_reg;
  reg [ROWS*GROUP_W-1:0] gather_reg[0:GATHERS-1];
  reg [9:0] gather_bits_reg[0:GATHERS-1];
  reg [3:0] gather_qm_reg[0:GATHERS-1];

  // Landing pipeline
  reg land1_valid_reg;
  reg land2_valid_reg;

  wire [2:0] last_row = qm_reg[2:0] - 3'd1;

  // Setup

  wire [N_W-1:0] filler_end = filler_start_reg + filler_count_reg;
  wire has_filler = (filler_count_reg != {N_W{1'b0}});
  wire [N_W-1:0] lower_end = has_filler ? filler_start_reg : ncb_reg;

  // Divide E by Qm. For Qm 6, E/2 times ceil(2^19/3) shifted down by 19 is exact below E = 2^20.
  // verilator lint_off UNUSEDSIGNAL
  // The low product bits are the discarded fraction
  wire [36:0] third_product = {18'd0, e_reg[E_W-1:1]} * 37'd174763;
  // verilator lint_on UNUSEDSIGNAL
  reg [E_W-1:0] row_len;
  always @(*) begin
    case (qm_reg)
      4'd2: row_len = {1'b0, e_reg[E_W-1:1]};
      4'd4: row_len = {2'b0, e_reg[E_W-1:2]};
      4'd6: row_len = {2'b0, third_product[36:19]};
      4'd8: row_len = {3'b0, e_reg[E_W-1:3]};
      default: row_len = e_reg;
    endcase
  end

  // Selected bits ahead of k0
  reg [N_W-1:0] k0_select;
  always @(*) begin
    if (!has_filler || k0_reg <= filler_start_reg) k0_select = k0_reg;
    else if (k0_reg < filler_end) k0_select = filler_start_reg;
    else k0_select = k0_reg - filler_count_reg;
    if (k0_select >= selectable_reg) k0_select = {N_W{1'b0}};
  end

  // Row length modulo the selectable count
  wire [E_W+4:0] mod_multiple = {{(E_W - N_W + 5) {1'b0}}, selectable_reg} << mod_power_reg;
  wire mod_subtract = ({5'd0, step_reg} >= mod_multiple);

  // Start position of the row being set up
  wire [N_W-1:0] init_pos = (select_reg < lower_end) ? select_reg : select_reg + filler_count_reg;
  wire init_upper = !(select_reg < lower_end);
  wire [N_W-1:0] init_dist = init_upper ? ncb_reg - init_pos : lower_end - init_pos;
  wire [E_W-1:0] select_sum = {{(E_W - N_W) {1'b0}}, select_reg} + step_reg;
  wire [N_W-1:0] select_wrap = select_sum[N_W-1:0] - selectable_reg;
  wire select_over = (select_sum >= {{(E_W - N_W) {1'b0}}, selectable_reg});

  // Segment issue

  wire [N_W-1:0] cur_pos = row_pos_reg[row_reg];
  wire [N_W-1:0] cur_dist = row_dist_reg[row_reg];
  wire cur_upper = row_upper_reg[row_reg];
  wire [6:0] seg_len = (cur_dist < {{(N_W - 7) {1'b0}}, need_reg}) ? cur_dist[6:0] : need_reg;
  wire [N_W-1:0] dist_after = cur_dist - {{(N_W - 7) {1'b0}}, seg_len};
  wire [N_W-1:0] pos_after = cur_pos + {{(N_W - 7) {1'b0}}, seg_len};
  wire region_done = (dist_after == {N_W{1'b0}});
  wire take_jump = region_done && !cur_upper && has_filler;

  wire issue = (state_reg == ST_STREAM) && (group_started_reg || !gather_busy_reg[gather_sel_reg]);
  wire row_done = (seg_len == need_reg);
  wire group_done = row_done && (row_reg == last_row);
  wire [E_W-1:0] cols_after = cols_left_reg - {{(E_W - 7) {1'b0}}, group_w_reg};
  wire [6:0] next_group_w = (cols_after >= GROUP_W) ? 7'd64 : cols_after[6:0];
  wire [6:0] seg_dst = group_w_reg - need_reg;

  reg [9:0] group_bits;
  always @(*) begin
    case (qm_reg)
      4'd2: group_bits = {2'd0, group_w_reg, 1'b0};
      4'd4: group_bits = {1'd0, group_w_reg, 2'b0};
      4'd6: group_bits = {1'd0, group_w_reg, 2'b0} + {2'd0, group_w_reg, 1'b0};
      4'd8: group_bits = {group_w_reg, 3'b0};
      default: group_bits = {3'd0, group_w_reg};
    endcase
  end

  // Word w sits in bank w[0] at row w/2, and a run reads words w and w+1
  wire [8:0] cur_word = cur_pos[N_W-1:6];
  wire [7:0] upper_row = cur_word[8:1] + 8'd1;
  assign cw_rd_en = issue;
  assign cw_rd_addr_even = {cw_half_reg, cur_word[0] ? upper_row : cur_word[8:1]};
  assign cw_rd_addr_odd = {cw_half_reg, cur_word[8:1]};

  // Command sequencer

  wire out_idle = (gather_busy_reg == {GATHERS{1'b0}}) && !land1_valid_reg && !land2_valid_reg;
  wire flush_word;
  wire flush_beat;
  wire flush_done;

  assign s_cmd_ready = (state_reg == ST_IDLE);
  assign s_cw_ready  = (state_reg == ST_WAIT_CW);
  assign cw_release  = (state_reg == ST_FINISH) && !land1_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
      flush_reg <= 1'b0;
      group_started_reg <= 1'b0;
      gather_sel_reg <= 2'd0;
      row_reg <= 3'd0;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (s_cmd_valid) begin
            e_reg <= s_cmd_e;
            k0_reg <= s_cmd_k0;
            ncb_reg <= s_cmd_ncb;
            qm_reg <= s_cmd_qm;
            filler_start_reg <= s_cmd_filler_start;
            filler_count_reg <= {{(N_W - `NRV_K_W) {1'b0}}, s_cmd_filler_count};
            flush_reg <= s_cmd_flush;
            if (s_cmd_e != {E_W{1'b0}}) state_reg <= ST_SETUP;
            else if (s_cmd_flush) state_reg <= ST_FLUSH;
          end
        end
        ST_SETUP: begin
          selectable_reg <= ncb_reg - filler_count_reg;
          region_end_reg <= lower_end;
          if (has_filler && filler_end < ncb_reg) begin
            jump_pos_reg   <= filler_end;
            jump_dist_reg  <= ncb_reg - filler_end;
            jump_upper_reg <= 1'b1;
          end else begin
            jump_pos_reg   <= {N_W{1'b0}};
            jump_dist_reg  <= lower_end;
            jump_upper_reg <= 1'b0;
          end
          state_reg <= ST_LENGTH;
        end
        ST_LENGTH: begin
          row_len_reg <= row_len;
          step_reg <= row_len;
          select_reg <= k0_select;
          mod_power_reg <= 3'd4;
          state_reg <= ST_MOD;
        end
        ST_MOD: begin
          if (mod_subtract) step_reg <= step_reg - mod_multiple[E_W-1:0];
          mod_power_reg <= mod_power_reg - 3'd1;
          if (mod_power_reg == 3'd0) begin
            row_init_reg <= 3'd0;
            state_reg <= ST_ROWS;
          end
        end
        ST_ROWS: begin
          row_pos_reg[row_init_reg] <= init_pos;
          row_dist_reg[row_init_reg] <= init_dist;
          row_upper_reg[row_init_reg] <= init_upper;
          select_reg <= select_over ? select_wrap : select_sum[N_W-1:0];
          row_init_reg <= row_init_reg + 3'd1;
          if (row_init_reg == last_row) state_reg <= ST_WAIT_CW;
        end
        ST_WAIT_CW: begin
          cols_left_reg <= row_len_reg;
          group_w_reg <= (row_len_reg >= GROUP_W) ? 7'd64 : row_len_reg[6:0];
          need_reg <= (row_len_reg >= GROUP_W) ? 7'd64 : row_len_reg[6:0];
          row_reg <= 3'd0;
          if (s_cw_valid) begin
            cw_half_reg <= s_cw_half;
            state_reg   <= ST_STREAM;
          end
        end
        ST_STREAM: begin
          if (issue) begin
            // Advance the row pointer, skipping the filler gap and wrapping at Ncb
            if (!region_done) begin
              row_pos_reg[row_reg]  <= pos_after;
              row_dist_reg[row_reg] <= dist_after;
            end else if (take_jump) begin
              row_pos_reg[row_reg]   <= jump_pos_reg;
              row_dist_reg[row_reg]  <= jump_dist_reg;
              row_upper_reg[row_reg] <= jump_upper_reg;
            end else begin
              row_pos_reg[row_reg]   <= {N_W{1'b0}};
              row_dist_reg[row_reg]  <= region_end_reg;
              row_upper_reg[row_reg] <= 1'b0;
            end

            group_started_reg <= !group_done;
            if (group_done) begin
              row_reg <= 3'd0;
              need_reg <= next_group_w;
              group_w_reg <= next_group_w;
              cols_left_reg <= cols_after;
              gather_sel_reg <= (gather_sel_reg == GATHERS - 1) ? 2'd0 : gather_sel_reg + 2'd1;
              if (cols_after == {E_W{1'b0}}) state_reg <= ST_FINISH;
            end else if (row_done) begin
              row_reg  <= row_reg + 3'd1;
              need_reg <= group_w_reg;
            end else begin
              need_reg <= need_reg - seg_len;
            end
          end
        end
        ST_FINISH: begin
          if (!land1_valid_reg) state_reg <= flush_reg ? ST_FLUSH : ST_IDLE;
        end
        ST_FLUSH: begin
          if (flush_done) state_reg <= ST_IDLE;
        end
        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  // Extract the run, then place it in its row

  reg [5:0] land1_offset_reg;
  reg [6:0] land1_len_reg;
  reg [6:0] land1_dst_reg;
  reg [2:0] land1_row_reg;
  reg [1:0] land1_buf_reg;
  reg land1_row_done_reg;
  reg land1_group_done_reg;
  reg [9:0] land1_bits_reg;
  reg land1_word_odd_reg;

  reg [63:0] land2_run_reg;
  reg [6:0] land2_dst_reg;
  reg [2:0] land2_row_reg;
  reg [1:0] land2_buf_reg;
  reg land2_row_done_reg;
  reg land2_group_done_reg;
  reg [9:0] land2_bits_reg;
  reg [63:0] row_asm_reg;

  always @(posedge clk) begin
    land1_offset_reg <= cur_pos[5:0];
    land1_len_reg <= seg_len;
    land1_dst_reg <= seg_dst;
    land1_row_reg <= row_reg;
    land1_buf_reg <= gather_sel_reg;
    land1_row_done_reg <= row_done;
    land1_group_done_reg <= group_done;
    land1_bits_reg <= group_bits;
    land1_word_odd_reg <= cur_word[0];
  end

  wire [127:0] run_pair = land1_word_odd_reg ? {cw_rd_data_even, cw_rd_data_odd} :
      {cw_rd_data_odd, cw_rd_data_even};
  // verilator lint_off UNUSEDSIGNAL
  // Only the run at the offset is kept
  wire [127:0] run_shifted = run_pair >> land1_offset_reg;
  // verilator lint_on UNUSEDSIGNAL
  wire [63:0] len_mask = ~({64{1'b1}} << land1_len_reg);
  wire [63:0] run_masked = run_shifted[63:0] & len_mask;

  always @(posedge clk) begin
    land2_run_reg <= run_masked;
    land2_dst_reg <= land1_dst_reg;
    land2_row_reg <= land1_row_reg;
    land2_buf_reg <= land1_buf_reg;
    land2_row_done_reg <= land1_row_done_reg;
    land2_group_done_reg <= land1_group_done_reg;
    land2_bits_reg <= land1_bits_reg;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      land1_valid_reg <= 1'b0;
      land2_valid_reg <= 1'b0;
    end else begin
      land1_valid_reg <= issue;
      land2_valid_reg <= land1_valid_reg;
    end
  end

  wire [63:0] row_asm_next = ((land2_dst_reg == 7'd0) ? 64'd0 : row_asm_reg) |
      (land2_run_reg << land2_dst_reg[5:0]);

  always @(posedge clk) begin
    if (land2_valid_reg) begin
      row_asm_reg <= row_asm_next;
      if (land2_row_done_reg)
        gather_reg[land2_buf_reg][land2_row_reg*GROUP_W+:GROUP_W] <= row_asm_next;
      if (land2_group_done_reg) begin
        gather_bits_reg[land2_buf_reg] <= land2_bits_reg;
        gather_qm_reg[land2_buf_reg]   <= qm_reg;
      end
    end
  end

  // Interleave and chunk output

  reg [1:0] out_sel_reg;
  reg [2:0] chunk_reg;
  wire [ROWS*GROUP_W-1:0] out_matrix = gather_reg[out_sel_reg];
  wire [3:0] out_qm = gather_qm_reg[out_sel_reg];
  wire [9:0] out_bits = gather_bits_reg[out_sel_reg];

  // Transmitted bit k of a group is row k mod Qm, column k / Qm
  reg [ROWS*GROUP_W-1:0] order_q1;
  reg [ROWS*GROUP_W-1:0] order_q2;
  reg [ROWS*GROUP_W-1:0] order_q4;
  reg [ROWS*GROUP_W-1:0] order_q6;
  reg [ROWS*GROUP_W-1:0] order_q8;
  integer k;
  always @(*) begin
    order_q1 = {ROWS * GROUP_W{1'b0}};
    order_q2 = {ROWS * GROUP_W{1'b0}};
    order_q4 = {ROWS * GROUP_W{1'b0}};
    order_q6 = {ROWS * GROUP_W{1'b0}};
    order_q8 = {ROWS * GROUP_W{1'b0}};
    for (k = 0; k < GROUP_W; k = k + 1) order_q1[k] = out_matrix[k];
    for (k = 0; k < 2 * GROUP_W; k = k + 1) order_q2[k] = out_matrix[(k%2)*GROUP_W+k/2];
    for (k = 0; k < 4 * GROUP_W; k = k + 1) order_q4[k] = out_matrix[(k%4)*GROUP_W+k/4];
    for (k = 0; k < 6 * GROUP_W; k = k + 1) order_q6[k] = out_matrix[(k%6)*GROUP_W+k/6];
    for (k = 0; k < 8 * GROUP_W; k = k + 1) order_q8[k] = out_matrix[(k%8)*GROUP_W+k/8];
  end

  reg [ROWS*GROUP_W-1:0] out_order;
  always @(*) begin
    case (out_qm)
      4'd2: out_order = order_q2;
      4'd4: out_order = order_q4;
      4'd6: out_order = order_q6;
      4'd8: out_order = order_q8;
      default: out_order = order_q1;
    endcase
  end

  wire [9:0] chunk_start = {1'b0, chunk_reg, 6'd0};
  wire [9:0] chunk_left = out_bits - chunk_start;
  wire chunk_final = (chunk_left <= 10'd64);
  wire [6:0] chunk_len = chunk_final ? chunk_left[6:0] : 7'd64;
  wire [63:0] chunk_mask = ~({64{1'b1}} << chunk_len);
  wire [63:0] chunk_data = out_order[chunk_reg*GROUP_W+:GROUP_W] & chunk_mask;
  wire chunk_valid = gather_full_reg[out_sel_reg];
  wire chunk_take;

  always @(posedge clk) begin
    if (!rst_n) begin
      out_sel_reg <= 2'd0;
      chunk_reg <= 3'd0;
      gather_busy_reg <= {GATHERS{1'b0}};
      gather_full_reg <= {GATHERS{1'b0}};
    end else begin
      if (issue && !group_started_reg) gather_busy_reg[gather_sel_reg] <= 1'b1;
      if (land2_valid_reg && land2_group_done_reg) gather_full_reg[land2_buf_reg] <= 1'b1;
      if (chunk_take) begin
        if (chunk_final) begin
          chunk_reg <= 3'd0;
          out_sel_reg <= (out_sel_reg == GATHERS - 1) ? 2'd0 : out_sel_reg + 2'd1;
          gather_busy_reg[out_sel_reg] <= 1'b0;
          gather_full_reg[out_sel_reg] <= 1'b0;
        end else begin
          chunk_reg <= chunk_reg + 3'd1;
        end
      end
    end
  end

  // Bit packing into 512-bit beats

  reg [127:0] pack_reg;
  reg [7:0] pack_count_reg;
  reg [BEAT_W-1:0] beat_reg;
  reg [3:0] beat_words_reg;
  reg out_valid_reg;
  reg [BEAT_W-1:0] out_data_reg;

  wire beat_full = (beat_words_reg == 4'd8);
  // A beat moves out only into an empty output register, which keeps m_out_ready off the
  // packer path and costs nothing because a beat takes eight words to fill
  wire beat_move = (beat_full || flush_beat) && !out_valid_reg;
  wire word_room = !beat_full || beat_move;
  wire pack_emit = ((pack_count_reg >= 8'd64) || flush_word) && word_room;
  wire [7:0] pack_after = !pack_emit ? pack_count_reg :
      (pack_count_reg >= 8'd64) ? pack_count_reg - 8'd64 : 8'd0;
  assign chunk_take = chunk_valid && (pack_after < 8'd64);

  assign flush_word = (state_reg == ST_FLUSH) && out_idle && (pack_count_reg != 8'd0) &&
      (pack_count_reg < 8'd64);
  assign flush_beat = (state_reg == ST_FLUSH) && out_idle && (pack_count_reg == 8'd0) &&
      (beat_words_reg != 4'd0) && !beat_full;
  assign flush_done = (state_reg == ST_FLUSH) && out_idle && (pack_count_reg == 8'd0) &&
      ((beat_words_reg == 4'd0) || (flush_beat && beat_move));

  wire [127:0] pack_shifted = pack_emit ? {64'd0, pack_reg[127:64]} : pack_reg;
  wire [127:0] chunk_placed = {64'd0, chunk_data} << pack_after[6:0];
  wire [  3:0] word_slot = beat_move ? 4'd0 : beat_words_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pack_reg <= 128'd0;
      pack_count_reg <= 8'd0;
      beat_words_reg <= 4'd0;
      out_valid_reg <= 1'b0;
    end else begin
      pack_reg <= pack_shifted | (chunk_take ? chunk_placed : 128'd0);
      pack_count_reg <= pack_after + (chunk_take ? {1'b0, chunk_len} : 8'd0);
      if (pack_emit) beat_words_reg <= word_slot + 4'd1;
      else if (beat_move) beat_words_reg <= 4'd0;
      if (beat_move) out_valid_reg <= 1'b1;
      else if (m_out_ready) out_valid_reg <= 1'b0;
    end
  end

  // Unfilled words of a flushed beat read as zero
  always @(posedge clk) begin
    if (beat_move) begin
      out_data_reg <= beat_reg;
      beat_reg <= {BEAT_W{1'b0}};
    end
    if (pack_emit) beat_reg[word_slot[2:0]*64+:64] <= pack_reg[63:0];
    if (!rst_n) beat_reg <= {BEAT_W{1'b0}};
  end

  // Put stream bit i at the memory position of bit i
  genvar out_bit;
  generate
    for (out_bit = 0; out_bit < BEAT_W; out_bit = out_bit + 1) begin : g_out_order
      assign m_out_data[8*(out_bit/8)+7-(out_bit%8)] = out_data_reg[out_bit];
    end
  endgenerate

  assign m_out_valid = out_valid_reg;
  assign busy = (state_reg != ST_IDLE) || out_valid_reg;

endmodule
