// HARQ buffer compressor

`include "nrv_defs.vh"

module nrv_harq_compress (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       s_req_valid,
    output wire                       s_req_ready,
    input  wire [`NRV_AXI_ADDR_W-1:0] s_req_addr,
    input  wire [     `NRV_LEN_W-1:0] s_req_len,
    input  wire [`NRV_HARQ_FMT_W-1:0] s_req_fmt,
    input  wire [       `NRV_N_W-1:0] s_req_ncb,
    output wire                       m_req_valid,
    input  wire                       m_req_ready,
    output wire [`NRV_AXI_ADDR_W-1:0] m_req_addr,
    output wire [     `NRV_LEN_W-1:0] m_req_len,
    input  wire                       s_grp_valid,
    output wire                       s_grp_ready,
    input  wire [`NRV_AXI_DATA_W-1:0] s_grp_data,
    // The group count comes from Ncb, so the last flag is only checked by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire                       s_grp_last,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                       m_wr_valid,
    input  wire                       m_wr_ready,
    output wire [`NRV_AXI_DATA_W-1:0] m_wr_data,
    output wire                       m_wr_last
);

  localparam N_W = `NRV_N_W;
  localparam FMT_W = `NRV_HARQ_FMT_W;
  localparam LEVEL_W = `NRV_HARQ_LEVEL_W;
  localparam LLR_W = `NRV_LLR_W;
  localparam BEAT_W = `NRV_AXI_DATA_W;
  localparam ENTRIES = `NRV_LLR_PER_BEAT;
  localparam WORD_W = 64;
  localparam WORDS = BEAT_W / WORD_W;
  localparam GROUPS_W = N_W - 5;
  localparam TAIL_W = 6;
  localparam COUNT_W = 4;
  localparam XFER_W = FMT_W + GROUPS_W + COUNT_W + TAIL_W;

  // Decision bounds between adjacent levels, bound k in bits 8k+7:8k. A
  // magnitude above bound k takes an index above k, so a tie goes to the lower
  // level.
  function [15*LLR_W-1:0] level_bounds;
    input integer count;
    input [16*LEVEL_W-1:0] levels;
    integer index;
    begin
      level_bounds = {(15 * LLR_W) {1'b1}};
      for (index = 0; index < count - 1; index = index + 1) begin
        level_bounds[index*LLR_W+:LLR_W] = ({1'b0, levels[index*LEVEL_W+:LEVEL_W]} +
                                            {1'b0, levels[(index+1)*LEVEL_W+:LEVEL_W]}) >> 1;
      end
    end
  endfunction

  // Level index from the comparisons with the bounds
  function [3:0] thermometer_index;
    input [14:0] above;
    integer bit_index;
    integer run;
    begin
      thermometer_index = 4'd0;
      for (bit_index = 0; bit_index < 4; bit_index = bit_index + 1) begin
        for (run = 1; (run << bit_index) <= 15; run = run + 2) begin
          if (((run + 1) << bit_index) > 15)
            thermometer_index[bit_index] = thermometer_index[bit_index] | above[(run<<bit_index)-1];
          else
            thermometer_index[bit_index] = thermometer_index[bit_index] |
                (above[(run<<bit_index)-1] & !above[((run+1)<<bit_index)-1]);
        end
      end
    end
  endfunction

  localparam [16*LEVEL_W-1:0] LEVELS_5 = `NRV_HARQ_LEVELS_5;
  localparam [8*LEVEL_W-1:0] LEVELS_4 = `NRV_HARQ_LEVELS_4;
  localparam [15*LLR_W-1:0] BOUNDS_5 = level_bounds(16, LEVELS_5);
  localparam [15*LLR_W-1:0] BOUNDS_4 = level_bounds(8, {{(8 * LEVEL_W) {1'b0}}, LEVELS_4});

  // Port enable one cycle after reset
  reg ports_on_reg;
  always @(posedge clk) begin
    if (!rst_n) ports_on_reg <= 1'b0;
    else ports_on_reg <= 1'b1;
  end

  // Transfer FIFO

  reg [1:0] xfer_count_reg;
  reg [XFER_W-1:0] xfer_head_reg;
  reg [XFER_W-1:0] xfer_tail_reg;
  wire xfer_room = (xfer_count_reg != 2'd2);
  wire xfer_valid = (xfer_count_reg != 2'd0);
  wire xfer_push = m_req_valid && m_req_ready;
  wire xfer_pop;

  // Last group index, and the entries and 64-bit words of the last group
  wire req_fmt_5 = (s_req_fmt == `NRV_HARQ_FMT_5);
  wire req_fmt_4 = (s_req_fmt == `NRV_HARQ_FMT_4);
  wire req_full = (s_req_ncb[5:0] == 6'd0);
  wire [GROUPS_W-1:0] req_final = {1'b0, s_req_ncb[N_W-1:6]} - {{(GROUPS_W - 1) {1'b0}}, req_full};
  wire [6:0] req_tail = {req_full, s_req_ncb[5:0]};
  wire [8:0] req_tail_bits_5 = {req_tail, 2'b00} + {2'b00, req_tail};
  wire [3:0] req_words_5 = {1'b0, req_tail_bits_5[8:6]} + {3'b000, (req_tail_bits_5[5:0] != 6'd0)};
  wire [3:0] req_words_4 = {1'b0, req_tail[6:4]} + {3'b000, (req_tail[3:0] != 4'd0)};
  wire [3:0] req_words_8 = req_tail[6:3] + {3'b000, (req_tail[2:0] != 3'd0)};
  wire [3:0] req_words = req_fmt_5 ? req_words_5 : req_fmt_4 ? req_words_4 : req_words_8;
  wire [XFER_W-1:0] req_record = {s_req_fmt, req_final, req_words, s_req_ncb[5:0]};

  assign m_req_valid = ports_on_reg && s_req_valid && xfer_room;
  assign s_req_ready = ports_on_reg && m_req_ready && xfer_room;
  assign m_req_addr  = s_req_addr;
  assign m_req_len   = s_req_len;

  always @(posedge clk) begin
    if (!rst_n) begin
      xfer_count_reg <= 2'd0;
    end else if (xfer_push && !xfer_pop) begin
      xfer_count_reg <= xfer_count_reg + 2'd1;
    end else if (xfer_pop && !xfer_push) begin
      xfer_count_reg <= xfer_count_reg - 2'd1;
    end
  end

  always @(posedge clk) begin
    if (xfer_pop) xfer_head_reg <= xfer_tail_reg;
    if (xfer_push) begin
      if (xfer_count_reg == 2'd0 || (xfer_count_reg == 2'd1 && xfer_pop))
        xfer_head_reg <= req_record;
      else xfer_tail_reg <= req_record;
    end
  end

  wire [FMT_W-1:0] head_fmt = xfer_head_reg[XFER_W-1:XFER_W-FMT_W];
  wire [GROUPS_W-1:0] head_final = xfer_head_reg[TAIL_W+COUNT_W+:GROUPS_W];
  wire [COUNT_W-1:0] tail_words = xfer_head_reg[TAIL_W+:COUNT_W];
  wire [TAIL_W-1:0] tail_entries = xfer_head_reg[TAIL_W-1:0];
  wire head_fmt_5 = (head_fmt == `NRV_HARQ_FMT_5);
  wire head_fmt_4 = (head_fmt == `NRV_HARQ_FMT_4);
  wire [3:0] group_words = head_fmt_5 ? 4'd5 : head_fmt_4 ? 4'd4 : 4'd8;

  // Entries of the last group to keep
  wire [63:0] tail_mask = (tail_entries == 6'd0) ? {64{1'b1}} : ((64'd1 << tail_entries) - 64'd1);

  // Group count of the transfer

  reg [GROUPS_W-1:0] taken_reg;
  reg q_valid_reg;
  reg q_last_reg;
  reg [3:0] q_words_reg;
  reg [BEAT_W-1:0] q_data_reg;
  wire q_take;
  wire q_free = !q_valid_reg || q_take;

  assign s_grp_ready = ports_on_reg && xfer_valid && q_free;
  wire grp_take = s_grp_valid && s_grp_ready;
  wire grp_final = (taken_reg == head_final);
  assign xfer_pop = grp_take && grp_final;

  always @(posedge clk) begin
    if (!rst_n) taken_reg <= {GROUPS_W{1'b0}};
    else if (xfer_pop) taken_reg <= {GROUPS_W{1'b0}};
    else if (grp_take) taken_reg <= taken_reg + 1'b1;
  end

  // Quantize each entry and pack the group

  wire [  64*5-1:0] packed_5;
  wire [  64*4-1:0] packed_4;
  wire [BEAT_W-1:0] packed_8;

  genvar lane;
  generate
    for (lane = 0; lane < ENTRIES; lane = lane + 1) begin : g_lane
      wire [LLR_W-1:0] value = s_grp_data[lane*LLR_W+:LLR_W];
      wire keep = !grp_final || tail_mask[lane];
      wire [14:0] above_5;
      wire [14:0] above_4;
      genvar bound;
      for (bound = 0; bound < 15; bound = bound + 1) begin : g_bound
        localparam [LLR_W-1:0] LIMIT_5 = BOUNDS_5[bound*LLR_W+:LLR_W];
        localparam [LLR_W-1:0] LIMIT_4 = BOUNDS_4[bound*LLR_W+:LLR_W];
        localparam [LLR_W-1:0] NEG_LIMIT_5 = {LLR_W{1'b0}} - LIMIT_5;
        localparam [LLR_W-1:0] NEG_LIMIT_4 = {LLR_W{1'b0}} - LIMIT_4;
        // Compare against the bound of the value's own sign to avoid a negation. A bound of
        // zero (levels 0 and 1) has no negative twin, and every nonzero value lies above it.
        if (LIMIT_5 == {LLR_W{1'b0}}) begin : g_zero_5
          assign above_5[bound] = (value != {LLR_W{1'b0}});
        end else begin : g_bound_5
          assign above_5[bound] = value[LLR_W-1] ? (value < NEG_LIMIT_5) : (value > LIMIT_5);
        end
        if (bound >= 7) begin : g_pad_4
          assign above_4[bound] = 1'b0;
        end else if (LIMIT_4 == {LLR_W{1'b0}}) begin : g_zero_4
          assign above_4[bound] = (value != {LLR_W{1'b0}});
        end else begin : g_bound_4
          assign above_4[bound] = value[LLR_W-1] ? (value < NEG_LIMIT_4) : (value > LIMIT_4);
        end
      end
      wire [3:0] index_5 = thermometer_index(above_5);
      // Eight levels leave the top index bit at zero
      /* verilator lint_off UNUSEDSIGNAL */
      wire [3:0] index_4 = thermometer_index(above_4);
      /* verilator lint_on UNUSEDSIGNAL */
      assign packed_5[lane*5+:5] = keep ? {value[LLR_W-1] && above_5[0], index_5} : 5'd0;
      assign packed_4[lane*4+:4] = keep ? {value[LLR_W-1] && above_4[0], index_4[2:0]} : 4'd0;
      assign packed_8[lane*LLR_W+:LLR_W] = keep ? value : {LLR_W{1'b0}};
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      q_valid_reg <= 1'b0;
      q_last_reg  <= 1'b0;
      q_words_reg <= 4'd0;
    end else if (grp_take) begin
      q_valid_reg <= 1'b1;
      q_last_reg  <= grp_final;
      q_words_reg <= grp_final ? tail_words : group_words;
    end else if (q_take) begin
      q_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (grp_take) begin
      q_data_reg <= head_fmt_5 ? {{(BEAT_W - 64 * 5) {1'b0}}, packed_5} :
                    head_fmt_4 ? {{(BEAT_W - 64 * 4) {1'b0}}, packed_4} : packed_8;
    end
  end

  // Word gearbox

  reg [BEAT_W-1:0] part_reg;
  reg [2:0] fill_reg;
  reg flush_reg;
  reg out_valid_reg;
  reg out_last_reg;
  reg [BEAT_W-1:0] out_data_reg;

  wire out_free = !out_valid_reg || m_wr_ready;
  assign q_take = q_valid_reg && !flush_reg && out_free;
  wire flush_take = flush_reg && out_free;
  wire [3:0] total = {1'b0, fill_reg} + q_words_reg;
  wire emit = total[3] || q_last_reg;

  // The words already held keep their place, the group follows them, and the
  // words past the beat carry over
  wire [2*BEAT_W-1:0] q_window_high = {q_data_reg, {BEAT_W{1'b0}}};
  wire [2*BEAT_W-1:0] q_window_low = {{BEAT_W{1'b0}}, q_data_reg};
  wire [BEAT_W-1:0] joined;
  wire [BEAT_W-1:0] carried;

  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_word
      localparam [3:0] WORD_INDEX = word;
      wire held = (WORD_INDEX < {1'b0, fill_reg});
      wire [3:0] source = WORD_INDEX + 4'd8 - {1'b0, fill_reg};
      assign joined[word*WORD_W+:WORD_W] = held ? part_reg[word*WORD_W+:WORD_W] : q_window_high[source*WORD_W+:WORD_W];
      assign carried[word*WORD_W+:WORD_W] = q_window_low[source*WORD_W+:WORD_W];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n) begin
      fill_reg      <= 3'd0;
      flush_reg     <= 1'b0;
      out_valid_reg <= 1'b0;
      out_last_reg  <= 1'b0;
    end else if (flush_take) begin
      fill_reg      <= 3'd0;
      flush_reg     <= 1'b0;
      out_valid_reg <= 1'b1;
      out_last_reg  <= 1'b1;
    end else if (q_take) begin
      fill_reg      <= (emit && !total[3]) ? 3'd0 : total[2:0];
      flush_reg     <= q_last_reg && total > 4'd8;
      out_valid_reg <= emit || (out_valid_reg && !m_wr_ready);
      if (emit) out_last_reg <= q_last_reg && total <= 4'd8;
    end else if (m_wr_ready) begin
      out_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (flush_take) begin
      out_data_reg <= part_reg;
    end else if (q_take) begin
      if (emit) out_data_reg <= joined;
      part_reg <= emit ? carried : joined;
    end
  end

  assign m_wr_valid = out_valid_reg;
  assign m_wr_data  = out_data_reg;
  assign m_wr_last  = out_last_reg;

endmodule
