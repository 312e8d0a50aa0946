// Rate recovery into the soft buffer

`include "nrv_defs.vh"

module nrv_rate_recover #(
    parameter LANES = `NRV_LANES
) (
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
    input  wire                       s_soft_valid,
    output wire                       s_soft_ready,
    input  wire [`NRV_AXI_DATA_W-1:0] s_soft_data,
    input  wire                       abort_valid,
    input  wire [    `NRV_RING_W-1:0] abort_ring,
    output wire                       m_sbuf_valid,
    input  wire                       m_sbuf_ready,
    output wire                       m_sbuf_header,
    output wire                       m_sbuf_drop,
    output wire [  64*`NRV_SUM_W-1:0] m_sbuf_data,
    output wire                       m_sbuf_last,
    output wire [     `NRV_TBP_W-1:0] m_sbuf_tbp,
    output wire [     `NRV_CBP_W-1:0] m_sbuf_cbp,
    output wire [`NRV_AXI_ADDR_W-1:0] m_sbuf_harq_addr,
    output wire                       m_sbuf_new_data,
    output wire                       m_sbuf_harq_en
);

  localparam LLR_W = `NRV_LLR_W;
  localparam SUM_W = `NRV_SUM_W;
  localparam N_W = `NRV_N_W;
  localparam E_W = `NRV_E_W;
  localparam BEAT_W = 64 * LLR_W;
  localparam WORD_W = 64 * SUM_W;
  localparam ROWS = 8;
  localparam RUN_W = 7;

  // Soft buffer in two banks of 64-entry words
  localparam S_WORDS = (66 * LANES + 63) / 64;
  localparam BANK_DEPTH = (S_WORDS + 1) / 2;
  localparam BANK_AW = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1;
  localparam BANK_COPIES = 2;
  localparam WORD_AW = BANK_AW + 1;


  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_GATHER = 2'd1;
  localparam [1:0] ST_HEADER = 2'd2;
  localparam [1:0] ST_DRAIN = 2'd3;

  localparam DRAIN_DEPTH = 4;
  localparam DRAIN_AW = 2;

  genvar row, slot, lane;
  integer i;

  // Port enable one cycle after reset
  reg ports_on_reg;
  always @(posedge clk) begin
    if (!rst_n) ports_on_reg <= 1'b0;
    else ports_on_reg <= 1'b1;
  end

  // Command setup

  wire take_cmd;
  wire setup_ready;
  wire [`NRV_TBP_W-1:0] setup_tbp;
  wire [`NRV_CBP_W-1:0] setup_cbp;
  wire [E_W-1:0] setup_e;
  wire setup_last_cb;
  wire [63:0] setup_harq_addr;
  wire setup_new_data;
  wire setup_harq_en;
  wire setup_drop;
  wire [3:0] setup_qm;
  wire [E_W-1:0] setup_row_length;
  wire [N_W-1:0] setup_gap_start;
  wire [N_W-1:0] setup_fill;
  wire [ROWS*N_W-1:0] setup_pointers;
  wire [ROWS-1:0] setup_before;

  nrv_rate_recover_setup u_setup (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_cmd_valid    (s_cmd_valid),
      .s_cmd_ready    (s_cmd_ready),
      .s_cmd_tbp      (s_cmd_tbp),
      .s_cmd_cbp      (s_cmd_cbp),
      .s_cmd_e        (s_cmd_e),
      .s_cmd_last_cb  (s_cmd_last_cb),
      .s_cmd_harq_addr(s_cmd_harq_addr),
      .s_cmd_new_data (s_cmd_new_data),
      .s_cmd_harq_en  (s_cmd_harq_en),
      .s_cmd_drop     (s_cmd_drop),
      .abort_valid    (abort_valid),
      .abort_ring     (abort_ring),
      .m_valid        (setup_ready),
      .m_ready        (take_cmd),
      .m_tbp          (setup_tbp),
      .m_cbp          (setup_cbp),
      .m_e            (setup_e),
      .m_last_cb      (setup_last_cb),
      .m_harq_addr    (setup_harq_addr),
      .m_new_data     (setup_new_data),
      .m_harq_en      (setup_harq_en),
      .m_drop         (setup_drop),
      .m_qm           (setup_qm),
      .m_row_length   (setup_row_length),
      .m_gap_start    (setup_gap_start),
      .m_fill         (setup_fill),
      .m_pointers     (setup_pointers),
      .m_before       (setup_before)
  );

  // Active code block

  reg [1:0] state_reg;
  reg [`NRV_TBP_W-1:0] block_tbp_reg;
  reg [`NRV_CBP_W-1:0] block_cbp_reg;
  reg [63:0] block_harq_addr_reg;
  reg block_new_data_reg;
  reg block_harq_en_reg;
  reg block_drop_reg;
  reg block_last_cb_reg;
  reg [3:0] block_qm_reg;
  reg [N_W-1:0] block_ncb_reg;
  reg [N_W-1:0] block_gap_start_reg;
  reg [N_W-1:0] block_gap_end_reg;
  reg block_has_fill_reg;
  reg [WORD_AW-1:0] block_words_reg;
  reg [E_W-1:0] block_left_reg;
  reg [E_W-1:0] block_row_left_reg;

  wire gather_done;
  wire header_accept;
  wire drain_last_issue;

  wire block_abort = abort_valid && (block_cbp_reg[`NRV_CBP_TAG] >> 13) == {13'd0, abort_ring};
  wire [N_W-1:0] setup_ncb = setup_tbp[`NRV_TBP_NCB];
  wire [N_W-1:0] setup_gap_end = setup_gap_start + setup_fill;

  assign take_cmd = (state_reg == ST_IDLE) && setup_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg    <= ST_IDLE;
      block_drop_reg <= 1'b0;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (take_cmd) begin
            state_reg <= ST_GATHER;
            block_drop_reg <= setup_drop ||
                (abort_valid && (setup_cbp[`NRV_CBP_TAG] >> 13) == {13'd0, abort_ring});
          end
        end
        ST_GATHER: begin
          if (block_abort) block_drop_reg <= 1'b1;
          if (gather_done) state_reg <= ST_HEADER;
        end
        ST_HEADER: begin
          if (block_abort) block_drop_reg <= 1'b1;
          // Drop a header taken in the cycle of an abort, as the combiner does
          if (header_accept) state_reg <= (m_sbuf_drop || block_abort) ? ST_IDLE : ST_DRAIN;
        end
        default: begin
          if (drain_last_issue) state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  always @(posedge clk) begin
    if (take_cmd) begin
      block_tbp_reg       <= setup_tbp;
      block_cbp_reg       <= setup_cbp;
      block_harq_addr_reg <= setup_harq_addr;
      block_new_data_reg  <= setup_new_data;
      block_harq_en_reg   <= setup_harq_en;
      block_last_cb_reg   <= setup_last_cb;
      block_qm_reg        <= setup_qm;
      block_ncb_reg       <= setup_ncb;
      block_gap_start_reg <= setup_gap_start;
      block_gap_end_reg   <= setup_gap_end;
      block_has_fill_reg  <= (setup_fill != {N_W{1'b0}});
      block_words_reg     <= setup_ncb[N_W-1:6] + {{(N_W - 7) {1'b0}}, (setup_ncb[5:0] != 6'd0)};
    end
  end

  wire              qm1 = (block_qm_reg == 4'd1);
  wire              qm2 = (block_qm_reg == 4'd2);
  wire              qm4 = (block_qm_reg == 4'd4);
  wire              qm6 = (block_qm_reg == 4'd6);
  wire              qm8 = (block_qm_reg == 4'd8);

  // Values per row and group, and values per group
  wire [       6:0] row_width = qm1 ? 7'd64 : qm2 ? 7'd32 : qm4 ? 7'd16 : qm6 ? 7'd10 : 7'd8;
  wire [       6:0] group_len = qm6 ? 7'd60 : 7'd64;

  // Input realignment

  wire              fifo_in_ready;
  wire              fifo_out_valid;
  wire              fifo_out_ready;
  wire [BEAT_W-1:0] fifo_out_data;
  // The window and the drain credit keep these FIFOs from overflowing, so their
  // levels and the drain input ready are not used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [       1:0] fifo_level;
  /* verilator lint_on UNUSEDSIGNAL */

  assign s_soft_ready = ports_on_reg && fifo_in_ready;

  nrv_fifo #(
      .WIDTH (BEAT_W),
      .DEPTH (2),
      .ADDR_W(1)
  ) u_soft_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_soft_valid && ports_on_reg),
      .s_ready(fifo_in_ready),
      .s_data (s_soft_data),
      .m_valid(fifo_out_valid),
      .m_ready(fifo_out_ready),
      .m_data (fifo_out_data),
      .level  (fifo_level)
  );

  reg [BEAT_W-1:0] window_current_reg;
  reg [BEAT_W-1:0] window_next_reg;
  reg window_current_valid_reg;
  reg window_next_valid_reg;
  reg [5:0] window_offset_reg;

  reg [BEAT_W-1:0] group_data_reg;
  reg group_valid_reg;
  wire group_ready;

  wire [       6:0] extract_count = (block_left_reg < {{(E_W - 7) {1'b0}}, group_len}) ?
                                    block_left_reg[6:0] : group_len;
  wire [7:0] extract_end = {2'b00, window_offset_reg} + {1'b0, extract_count};
  wire [       7:0] window_bytes = (window_current_valid_reg ? 8'd64 - {2'b00, window_offset_reg} : 8'd0) +
                                (window_next_valid_reg ? 8'd64 : 8'd0);
  wire              extract = (state_reg == ST_GATHER) && (block_left_reg != {E_W{1'b0}}) &&
                              ({1'b0, extract_count} <= window_bytes) && (!group_valid_reg || group_ready);
  wire              extract_tb_end = extract && block_last_cb_reg &&
                                     (block_left_reg == {{(E_W - 7) {1'b0}}, extract_count});

  // Consume the beats a group leaves, and drop the rest of the final beat of a TB
  wire window_consume_both = extract_tb_end && (extract_end > 8'd64);
  wire window_consume = extract && !window_consume_both && (extract_end[7:6] != 2'b00 || extract_tb_end);

  wire current_after = window_consume_both ? 1'b0 : window_consume ? window_next_valid_reg : window_current_valid_reg;
  wire next_after = (window_consume || window_consume_both) ? 1'b0 : window_next_valid_reg;
  assign fifo_out_ready = !next_after;

  wire [2*BEAT_W-1:0] window_pair = {window_next_reg, window_current_reg};
  wire [  BEAT_W-1:0] window_shifted;

  generate
    for (lane = 0; lane < 64; lane = lane + 1) begin : g_window
      wire [6:0] index = {1'b0, window_offset_reg} + lane;
      assign window_shifted[lane*LLR_W+:LLR_W] = window_pair[index*LLR_W+:LLR_W];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      window_current_valid_reg <= 1'b0;
      window_next_valid_reg    <= 1'b0;
      window_offset_reg        <= 6'd0;
      group_valid_reg          <= 1'b0;
    end else begin
      // Refill the window
      if (fifo_out_valid && !current_after) begin
        window_current_valid_reg <= 1'b1;
        window_next_valid_reg <= 1'b0;
      end else begin
        window_current_valid_reg <= current_after;
        window_next_valid_reg <= next_after || fifo_out_valid;
      end

      // Advance the read offset
      if (extract) window_offset_reg <= extract_tb_end ? 6'd0 : extract_end[5:0];

      if (extract) group_valid_reg <= 1'b1;
      else if (group_ready) group_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (window_consume) window_current_reg <= window_next_reg;
    if (fifo_out_valid && !current_after) window_current_reg <= fifo_out_data;
    else if (fifo_out_valid && !next_after) window_next_reg <= fifo_out_data;

    if (extract) begin
      group_data_reg <= window_shifted;
    end
  end

  always @(posedge clk) begin
    if (take_cmd) block_left_reg <= setup_e;
    else if (extract) block_left_reg <= block_left_reg - {{(E_W - 7) {1'b0}}, extract_count};
  end

  // Gather registers, one per interleaver row

  reg [2:0] run_group_reg;
  reg [RUN_W-1:0] run_fill_reg;
  reg [BEAT_W-1:0] gather_reg[0:ROWS-1];
  reg [BEAT_W-1:0] pending_data_reg[0:ROWS-1];
  reg pending_valid_reg;
  reg [RUN_W-1:0] pending_count_reg;
  wire pending_release;

  wire [       6:0] row_take = (block_row_left_reg < {{(E_W - 7) {1'b0}}, row_width}) ?
                               block_row_left_reg[6:0] : row_width;
  wire group_last = (block_row_left_reg == {{(E_W - 7) {1'b0}}, row_take});
  wire group_flush = ({1'b0, run_group_reg} == block_qm_reg - 4'd1) || group_last;
  wire pending_free = !pending_valid_reg || pending_release;
  wire group_take = group_valid_reg && group_ready;

  assign group_ready = !group_flush || block_drop_reg || pending_free;

  wire [BEAT_W-1:0] gather_next[0:ROWS-1];

  generate
    for (row = 0; row < ROWS; row = row + 1) begin : g_row
      for (slot = 0; slot < 64; slot = slot + 1) begin : g_slot
        // Source value of this slot for each modulation order
        localparam [6:0] K1 = slot;
        localparam [6:0] K2 = slot % 32;
        localparam [6:0] K4 = slot % 16;
        localparam [6:0] K6 = slot % 10;
        localparam [6:0] K8 = slot % 8;
        localparam B2 = slot / 32;
        localparam B4 = slot / 16;
        localparam B6 = slot / 10;
        localparam B8 = slot / 8;
        localparam S1 = K1 + row;
        localparam S2 = (K2 * 2 + row) % 64;
        localparam S4 = (K4 * 4 + row) % 64;
        localparam S6 = (K6 * 6 + row) % 64;
        localparam S8 = K8 * 8 + row;

        wire en1 = qm1 && (row == 0) && (K1 < row_take);
        wire en2 = qm2 && (row < 2) && (run_group_reg == B2[2:0]) && (K2 < row_take);
        wire en4 = qm4 && (row < 4) && (run_group_reg == B4[2:0]) && (K4 < row_take);
        wire en6 = qm6 && (row < 6) && (slot < 60) && (run_group_reg == B6[2:0]) && (K6 < row_take);
        wire en8 = qm8 && (run_group_reg == B8[2:0]) && (K8 < row_take);
        wire [LLR_W-1:0] value =
            en1 ? group_data_reg[(S1%64)*LLR_W+:LLR_W] :
            en2 ? group_data_reg[S2*LLR_W+:LLR_W] :
            en4 ? group_data_reg[S4*LLR_W+:LLR_W] :
            en6 ? group_data_reg[S6*LLR_W+:LLR_W] : group_data_reg[S8*LLR_W+:LLR_W];

        assign gather_next[row][slot*LLR_W+:LLR_W] =
            (en1 || en2 || en4 || en6 || en8) ? value : gather_reg[row][slot*LLR_W+:LLR_W];
      end

      always @(posedge clk) begin
        if (group_take) gather_reg[row] <= gather_next[row];
        if (group_take && group_flush && !block_drop_reg) pending_data_reg[row] <= gather_next[row];
      end
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      run_group_reg     <= 3'd0;
      run_fill_reg      <= {RUN_W{1'b0}};
      pending_valid_reg <= 1'b0;
    end else begin
      if (take_cmd) begin
        run_group_reg <= 3'd0;
        run_fill_reg  <= {RUN_W{1'b0}};
      end else if (group_take) begin
        run_group_reg <= group_flush ? 3'd0 : run_group_reg + 3'd1;
        run_fill_reg  <= group_flush ? {RUN_W{1'b0}} : run_fill_reg + row_take;
      end

      if (group_take && group_flush && !block_drop_reg) pending_valid_reg <= 1'b1;
      else if (pending_release) pending_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (take_cmd) block_row_left_reg <= setup_row_length;
    else if (group_take) block_row_left_reg <= block_row_left_reg - {{(E_W - 7) {1'b0}}, row_take};
    if (group_take && group_flush) pending_count_reg <= run_fill_reg + row_take;
  end

  // Run walker: one soft-buffer segment a cycle

  reg [N_W-1:0] pointer_reg[0:ROWS-1];
  reg [ROWS-1:0] before_reg;
  reg [2:0] walk_row_reg;
  reg walk_first_reg;
  reg [N_W-1:0] walk_position_reg;
  reg walk_before_reg;
  reg [RUN_W-1:0] walk_left_reg;
  reg [5:0] walk_slot_reg;

  wire [N_W-1:0] segment_position = walk_first_reg ? pointer_reg[walk_row_reg] : walk_position_reg;
  wire segment_before = walk_first_reg ? before_reg[walk_row_reg] : walk_before_reg;
  wire [RUN_W-1:0] segment_left = walk_first_reg ? pending_count_reg : walk_left_reg;
  wire [5:0] segment_slot = walk_first_reg ? 6'd0 : walk_slot_reg;

  // Split a run at the filler gap and at the wrap, so that a segment touches two words at most
  wire segment_to_gap = segment_before && block_has_fill_reg;
  wire [N_W-1:0] segment_jump = segment_to_gap ? block_gap_start_reg : block_ncb_reg;
  wire [N_W-1:0] segment_distance = segment_jump - segment_position;
  wire segment_hit = (segment_distance <= {{(N_W - RUN_W) {1'b0}}, segment_left});
  wire [RUN_W-1:0] segment_length = segment_hit ? segment_distance[RUN_W-1:0] : segment_left;
  wire segment_last = segment_hit ? (segment_distance[RUN_W-1:0] == segment_left) : 1'b1;
  wire [N_W-1:0] segment_end = segment_position + {{(N_W - RUN_W) {1'b0}}, segment_left};
  wire gap_to_wrap = (block_gap_end_reg == block_ncb_reg);
  wire [N_W-1:0] segment_next_position = !segment_hit ? segment_end :
                                (segment_to_gap && !gap_to_wrap) ? block_gap_end_reg : {N_W{1'b0}};
  wire segment_next_before = !segment_hit ? segment_before : (segment_to_gap && !gap_to_wrap) ? 1'b0 : 1'b1;
  wire walk_go = pending_valid_reg;
  wire walk_row_last = ({1'b0, walk_row_reg} == block_qm_reg - 4'd1);

  assign pending_release = walk_go && segment_last && walk_row_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      walk_row_reg   <= 3'd0;
      walk_first_reg <= 1'b1;
    end else if (take_cmd) begin
      walk_row_reg   <= 3'd0;
      walk_first_reg <= 1'b1;
    end else if (walk_go) begin
      walk_first_reg <= segment_last;
      if (segment_last) walk_row_reg <= walk_row_last ? 3'd0 : walk_row_reg + 3'd1;
    end
  end

  always @(posedge clk) begin
    if (take_cmd) begin
      for (i = 0; i < ROWS; i = i + 1) pointer_reg[i] <= setup_pointers[i*N_W+:N_W];
      before_reg <= setup_before;
    end else if (walk_go && segment_last) begin
      pointer_reg[walk_row_reg] <= segment_next_position;
      before_reg[walk_row_reg]  <= segment_next_before;
    end
    if (walk_go) begin
      walk_position_reg    <= segment_next_position;
      walk_before_reg <= segment_next_before;
      walk_left_reg   <= segment_left - segment_length;
      walk_slot_reg   <= segment_slot + segment_length[5:0];
    end
  end

  // Soft-buffer read-modify-write

  // Issue
  reg              issue_valid_reg;
  reg [BEAT_W-1:0] issue_data_reg;
  reg [       5:0] issue_slot_reg;
  reg [ RUN_W-1:0] issue_length_reg;
  reg [   N_W-1:0] issue_position_reg;

  always @(posedge clk) begin
    if (!rst_n) issue_valid_reg <= 1'b0;
    else issue_valid_reg <= walk_go;
    if (walk_go) begin
      issue_data_reg <= pending_data_reg[walk_row_reg];
      issue_slot_reg <= segment_slot;
      issue_length_reg <= segment_length;
      issue_position_reg <= segment_position;
    end
  end

  // Rotate slots onto lanes and split the run over the two banks
  wire [5:0] issue_rotate = issue_position_reg[5:0] - issue_slot_reg;
  wire [BEAT_W-1:0] issue_data_rotated;
  wire [63:0] issue_lane_mask;
  wire [6:0] issue_slot_end = {1'b0, issue_slot_reg} + issue_length_reg;
  wire [63:0] issue_below_end = (issue_slot_end[6]) ? {64{1'b1}} : ((64'd1 << issue_slot_end[5:0]) - 64'd1);
  wire [63:0] issue_below_start = (64'd1 << issue_slot_reg) - 64'd1;
  wire [63:0] issue_slot_mask = issue_below_end & ~issue_below_start;

  generate
    for (lane = 0; lane < 64; lane = lane + 1) begin : g_rotate
      wire [5:0] from = lane[5:0] - issue_rotate;
      assign issue_data_rotated[lane*LLR_W+:LLR_W] = issue_data_reg[from*LLR_W+:LLR_W];
      assign issue_lane_mask[lane] = issue_slot_mask[from];
    end
  endgenerate

  wire [63:0] issue_first_word = ~((64'd1 << issue_position_reg[5:0]) - 64'd1);
  wire [N_W-7:0] issue_word = issue_position_reg[N_W-1:6];
  wire [63:0] issue_mask0 = issue_lane_mask & (issue_word[0] ? ~issue_first_word : issue_first_word);
  wire [63:0] issue_mask1 = issue_lane_mask & (issue_word[0] ? issue_first_word : ~issue_first_word);
  wire [BANK_AW-1:0] issue_addr0 = issue_word[BANK_AW:1] + {{(BANK_AW - 1) {1'b0}}, issue_word[0]};
  wire [BANK_AW-1:0] issue_addr1 = issue_word[BANK_AW:1];

  // One written flag per word, for the lazy clear
  reg [BANK_DEPTH-1:0] written0_reg;
  reg [BANK_DEPTH-1:0] written1_reg;

  // Read, add and write back
  reg access_valid0_reg;
  reg access_valid1_reg;
  reg [BANK_AW-1:0] access_addr0_reg;
  reg [BANK_AW-1:0] access_addr1_reg;
  reg [63:0] access_mask0_reg;
  reg [63:0] access_mask1_reg;
  reg [BEAT_W-1:0] access_data_reg;
  reg access_written0_reg;
  reg access_written1_reg;

  reg forward_valid0_reg;
  reg forward_valid1_reg;
  reg [BANK_AW-1:0] forward_addr0_reg;
  reg [BANK_AW-1:0] forward_addr1_reg;
  reg [WORD_W-1:0] forward_data0_reg;
  reg [WORD_W-1:0] forward_data1_reg;

  wire issue_en0 = issue_valid_reg && (issue_mask0 != 64'd0);
  wire issue_en1 = issue_valid_reg && (issue_mask1 != 64'd0);

  always @(posedge clk) begin
    if (!rst_n) begin
      access_valid0_reg <= 1'b0;
      access_valid1_reg <= 1'b0;
    end else begin
      access_valid0_reg <= issue_en0;
      access_valid1_reg <= issue_en1;
    end
    access_addr0_reg    <= issue_addr0;
    access_addr1_reg    <= issue_addr1;
    access_mask0_reg    <= issue_mask0;
    access_mask1_reg    <= issue_mask1;
    access_data_reg     <= issue_data_rotated;
    access_written0_reg <= written0_reg[issue_addr0];
    access_written1_reg <= written1_reg[issue_addr1];
  end

  // Copy the write-port controls once per half of the bank macros. The copies are kept apart
  // because each bank spreads over 24 macros, too many for one register to drive.
  reg [BANK_COPIES-1:0] bank_wr_en0_reg;
  reg [BANK_COPIES-1:0] bank_wr_en1_reg;
  reg [BANK_COPIES*BANK_AW-1:0] bank_wr_addr0_reg;
  reg [BANK_COPIES*BANK_AW-1:0] bank_wr_addr1_reg;

  (* keep *)
  always @(posedge clk) begin
    if (!rst_n) begin
      bank_wr_en0_reg <= {BANK_COPIES{1'b0}};
      bank_wr_en1_reg <= {BANK_COPIES{1'b0}};
    end else begin
      bank_wr_en0_reg <= {BANK_COPIES{issue_en0}};
      bank_wr_en1_reg <= {BANK_COPIES{issue_en1}};
    end
    bank_wr_addr0_reg <= {BANK_COPIES{issue_addr0}};
    bank_wr_addr1_reg <= {BANK_COPIES{issue_addr1}};
  end

  wire [WORD_W-1:0] ram_rd_data0;
  wire [WORD_W-1:0] ram_rd_data1;
  wire [WORD_W-1:0] sum0;
  wire [WORD_W-1:0] sum1;

  // Forward the previous write of the same word, which the RAM read missed
  wire forward_hit0 = forward_valid0_reg && (forward_addr0_reg == access_addr0_reg);
  wire forward_hit1 = forward_valid1_reg && (forward_addr1_reg == access_addr1_reg);
  wire [WORD_W-1:0] old0 = forward_hit0 ? forward_data0_reg : (access_written0_reg ? ram_rd_data0 : {WORD_W{1'b0}});
  wire [WORD_W-1:0] old1 = forward_hit1 ? forward_data1_reg : (access_written1_reg ? ram_rd_data1 : {WORD_W{1'b0}});

  generate
    for (lane = 0; lane < 64; lane = lane + 1) begin : g_lane
      wire [LLR_W-1:0] raw = access_data_reg[lane*LLR_W+:LLR_W];
      // Read -128 as -127
      wire [LLR_W-1:0] llr = (raw == {1'b1, {(LLR_W - 1) {1'b0}}}) ? {1'b1, {(LLR_W - 2) {1'b0}}, 1'b1} : raw;
      wire [SUM_W-1:0] wide = {{(SUM_W - LLR_W) {llr[LLR_W-1]}}, llr};
      assign sum0[lane*SUM_W+:SUM_W] = old0[lane*SUM_W+:SUM_W] + (access_mask0_reg[lane] ? wide : {SUM_W{1'b0}});
      assign sum1[lane*SUM_W+:SUM_W] = old1[lane*SUM_W+:SUM_W] + (access_mask1_reg[lane] ? wide : {SUM_W{1'b0}});
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      forward_valid0_reg <= 1'b0;
      forward_valid1_reg <= 1'b0;
    end else begin
      forward_valid0_reg <= access_valid0_reg;
      forward_valid1_reg <= access_valid1_reg;
    end
    forward_addr0_reg <= access_addr0_reg;
    forward_addr1_reg <= access_addr1_reg;
    forward_data0_reg <= sum0;
    forward_data1_reg <= sum1;
  end

  // Clear every written flag at the start of a code block
  always @(posedge clk) begin
    if (!rst_n || take_cmd) begin
      written0_reg <= {BANK_DEPTH{1'b0}};
      written1_reg <= {BANK_DEPTH{1'b0}};
    end else begin
      if (access_valid0_reg) written0_reg[access_addr0_reg] <= 1'b1;
      if (access_valid1_reg) written1_reg[access_addr1_reg] <= 1'b1;
    end
  end

  assign gather_done = (state_reg == ST_GATHER) && (block_left_reg == {E_W{1'b0}}) && !group_valid_reg &&
                       !pending_valid_reg && !issue_valid_reg && !access_valid0_reg && !access_valid1_reg;

  // Drain in circular-buffer order

  // One soft buffer serves both passes. The next code block is taken only after the last
  // word has been read, which the budget of (E + N)/64 cycles per code block allows.

  reg [WORD_AW-1:0] drain_word_reg;
  reg drain_inflight_reg;
  reg drain_bank_reg;
  reg drain_last_reg;
  reg drain_written_reg;

  /* verilator lint_off UNUSEDSIGNAL */

  wire drain_fifo_ready;

  /* verilator lint_on UNUSEDSIGNAL */
  wire drain_fifo_valid;
  wire [WORD_W:0] drain_fifo_data;
  wire [DRAIN_AW:0] drain_level;
  wire out_fifo_ready;

  wire               drain_issue = (state_reg == ST_DRAIN) &&
                                   ({1'b0, drain_level} + {{DRAIN_AW{1'b0}}, drain_inflight_reg} <
                                    DRAIN_DEPTH - 1);
  wire drain_is_last = (drain_word_reg == block_words_reg - {{(WORD_AW - 1) {1'b0}}, 1'b1});
  wire [BANK_AW-1:0] drain_addr = drain_word_reg[WORD_AW-1:1];

  assign drain_last_issue = drain_issue && drain_is_last;

  always @(posedge clk) begin
    if (!rst_n) drain_inflight_reg <= 1'b0;
    else drain_inflight_reg <= drain_issue;
    if (take_cmd) drain_word_reg <= {WORD_AW{1'b0}};
    else if (drain_issue) drain_word_reg <= drain_word_reg + {{(WORD_AW - 1) {1'b0}}, 1'b1};
    if (drain_issue) begin
      drain_bank_reg    <= drain_word_reg[0];
      drain_last_reg    <= drain_is_last;
      drain_written_reg <= drain_word_reg[0] ? written1_reg[drain_addr] : written0_reg[drain_addr];
    end
  end

  wire [WORD_W-1:0] drain_raw = drain_bank_reg ? ram_rd_data1 : ram_rd_data0;

  nrv_fifo #(
      .WIDTH (WORD_W + 1),
      .DEPTH (DRAIN_DEPTH),
      .ADDR_W(DRAIN_AW)
  ) u_drain_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(drain_inflight_reg),
      .s_ready(drain_fifo_ready),
      .s_data ({drain_last_reg, drain_written_reg ? drain_raw : {WORD_W{1'b0}}}),
      .m_valid(drain_fifo_valid),
      .m_ready(out_fifo_ready),
      .m_data (drain_fifo_data),
      .level  (drain_level)
  );

  // Soft-buffer banks
  nrv_ram_1r1w #(
      .WIDTH (WORD_W),
      .DEPTH (BANK_DEPTH),
      .ADDR_W(BANK_AW),
      .COPIES(BANK_COPIES)
  ) u_bank0 (
      .clk    (clk),
      .wr_en  (bank_wr_en0_reg),
      .wr_addr(bank_wr_addr0_reg),
      .wr_data(sum0),
      .rd_en  ({BANK_COPIES{issue_en0 || (drain_issue && !drain_word_reg[0])}}),
      .rd_addr({BANK_COPIES{(state_reg == ST_DRAIN) ? drain_addr : issue_addr0}}),
      .rd_data(ram_rd_data0)
  );

  nrv_ram_1r1w #(
      .WIDTH (WORD_W),
      .DEPTH (BANK_DEPTH),
      .ADDR_W(BANK_AW),
      .COPIES(BANK_COPIES)
  ) u_bank1 (
      .clk    (clk),
      .wr_en  (bank_wr_en1_reg),
      .wr_addr(bank_wr_addr1_reg),
      .wr_data(sum1),
      .rd_en  ({BANK_COPIES{issue_en1 || (drain_issue && drain_word_reg[0])}}),
      .rd_addr({BANK_COPIES{(state_reg == ST_DRAIN) ? drain_addr : issue_addr1}}),
      .rd_data(ram_rd_data1)
  );

  // Header beat, then the words of the code block

  wire header_valid = (state_reg == ST_HEADER) && !drain_fifo_valid;

  assign m_sbuf_valid = drain_fifo_valid || header_valid;
  assign m_sbuf_header = !drain_fifo_valid;
  // An abort can still set the drop flag of a waiting header, so the combiner samples it
  // only when it takes the header
  assign m_sbuf_drop = block_drop_reg;
  assign m_sbuf_data = drain_fifo_data[WORD_W-1:0];
  assign m_sbuf_last = drain_fifo_data[WORD_W] || !drain_fifo_valid;
  assign m_sbuf_tbp = block_tbp_reg;
  assign m_sbuf_cbp = block_cbp_reg;
  assign m_sbuf_harq_addr = block_harq_addr_reg;
  assign m_sbuf_new_data = block_new_data_reg;
  assign m_sbuf_harq_en = block_harq_en_reg;
  assign out_fifo_ready = m_sbuf_ready;
  assign header_accept = header_valid && m_sbuf_ready;

endmodule
