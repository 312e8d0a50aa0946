// HARQ buffer expander

`include "nrv_defs.vh"

module nrv_harq_expand (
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
    input  wire                       s_rd_valid,
    output wire                       s_rd_ready,
    input  wire [`NRV_AXI_DATA_W-1:0] s_rd_data,
    input  wire                       s_rd_last,
    input  wire [                1:0] s_rd_resp,
    output wire                       m_grp_valid,
    input  wire                       m_grp_ready,
    output wire [`NRV_AXI_DATA_W-1:0] m_grp_data,
    output wire                       m_grp_last,
    output wire [                1:0] m_grp_resp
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
  localparam XFER_W = FMT_W + GROUPS_W;

  // Signed value of every entry code of a compressed format
  function [32*LLR_W-1:0] entry_values;
    input integer bits;
    input [32*LEVEL_W-1:0] levels;
    integer entry;
    integer index;
    reg [LLR_W-1:0] magnitude;
    begin
      entry_values = {(32 * LLR_W) {1'b0}};
      for (entry = 0; entry < (1 << bits); entry = entry + 1) begin
        index = entry & ((1 << (bits - 1)) - 1);
        magnitude = {1'b0, levels[index*LEVEL_W+:LEVEL_W]};
        entry_values[entry*LLR_W+:LLR_W] = (entry >= (1 << (bits - 1))) ? -magnitude : magnitude;
      end
    end
  endfunction

  // Level tables and entry values
  localparam [16*LEVEL_W-1:0] LEVELS_5 = `NRV_HARQ_LEVELS_5;
  localparam [8*LEVEL_W-1:0] LEVELS_4 = `NRV_HARQ_LEVELS_4;
  localparam [32*LLR_W-1:0] VALUES_5 = entry_values(5, {{(16 * LEVEL_W) {1'b0}}, LEVELS_5});
  localparam [32*LLR_W-1:0] VALUES_4 = entry_values(4, {{(24 * LEVEL_W) {1'b0}}, LEVELS_4});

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

  // Index of the last group, ceil(Ncb/64) - 1
  wire [GROUPS_W-1:0] req_final = {1'b0, s_req_ncb[N_W-1:6]} - {{(GROUPS_W - 1) {1'b0}}, (s_req_ncb[5:0] == 6'd0)};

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
        xfer_head_reg <= {s_req_fmt, req_final};
      else xfer_tail_reg <= {s_req_fmt, req_final};
    end
  end

  wire [FMT_W-1:0] head_fmt = xfer_head_reg[XFER_W-1:GROUPS_W];
  wire [GROUPS_W-1:0] head_final = xfer_head_reg[GROUPS_W-1:0];
  wire head_fmt_5 = (head_fmt == `NRV_HARQ_FMT_5);
  wire head_fmt_4 = (head_fmt == `NRV_HARQ_FMT_4);
  wire [3:0] group_words = head_fmt_5 ? 4'd5 : head_fmt_4 ? 4'd4 : 4'd8;

  // Gearbox of three beats. Groups are selected from the lower two, and the
  // third takes the beat that arrives while a 5-bit group spans both, so the
  // ready can stay registered at full rate.

  reg [BEAT_W-1:0] slot_low_reg;
  reg [BEAT_W-1:0] slot_high_reg;
  reg [BEAT_W-1:0] slot_spare_reg;
  reg [1:0] held_reg;
  reg [2:0] offset_reg;
  reg [GROUPS_W-1:0] formed_reg;
  reg formed_all_reg;
  reg rd_done_reg;
  reg [1:0] rd_resp_reg;
  reg out_valid_reg;
  reg out_wait_reg;
  reg out_last_reg;
  reg [1:0] out_resp_reg;
  reg [BEAT_W-1:0] out_data_reg;

  wire grp_take = m_grp_valid && m_grp_ready;
  wire out_free = !out_valid_reg || grp_take;
  wire formed_final = (formed_reg == head_final);
  wire [3:0] need = {1'b0, offset_reg} + group_words;
  wire words_present = held_reg[1] || (held_reg == 2'd1 && (!need[3] || need[2:0] == 3'd0));

  // Beats past the last group are taken and dropped, so a stream longer than
  // Ncb says never stalls the DMA client
  assign s_rd_ready = ports_on_reg && xfer_valid && !rd_done_reg && (held_reg != 2'd3 || formed_all_reg);
  wire rd_take = s_rd_valid && s_rd_ready;
  wire rd_take_last = rd_take && s_rd_last;
  wire beat_in = rd_take && !formed_all_reg;

  // A short stream still gives every group, with zeros past its data
  wire form = xfer_valid && !formed_all_reg && out_free && (words_present || rd_done_reg);
  wire form_last = form && formed_final;
  wire retire = form && need[3];

  // The transfer ends when every group is formed and its last beat is in
  wire finish = rd_done_reg && (form_last || formed_all_reg);
  assign xfer_pop = finish;

  wire [1:0] held_after = held_reg - {1'b0, retire && held_reg != 2'd0};

  always @(posedge clk) begin
    if (!rst_n) begin
      held_reg    <= 2'd0;
      offset_reg  <= 3'd0;
      formed_reg  <= {GROUPS_W{1'b0}};
      formed_all_reg <= 1'b0;
      rd_done_reg <= 1'b0;
      rd_resp_reg <= 2'b00;
    end else if (finish) begin
      held_reg    <= 2'd0;
      offset_reg  <= 3'd0;
      formed_reg  <= {GROUPS_W{1'b0}};
      formed_all_reg <= 1'b0;
      rd_done_reg <= 1'b0;
    end else begin
      held_reg <= held_after + {1'b0, beat_in};
      if (form) begin
        offset_reg <= need[2:0];
        formed_reg <= formed_reg + 1'b1;
      end
      if (form_last) formed_all_reg <= 1'b1;
      if (rd_take_last) begin
        rd_done_reg <= 1'b1;
        rd_resp_reg <= s_rd_resp;
      end
    end
  end

  always @(posedge clk) begin
    if (beat_in && held_after == 2'd0) slot_low_reg <= s_rd_data;
    else if (retire) slot_low_reg <= slot_high_reg;
    if (beat_in && held_after == 2'd1) slot_high_reg <= s_rd_data;
    else if (retire) slot_high_reg <= slot_spare_reg;
    if (beat_in && held_after == 2'd2) slot_spare_reg <= s_rd_data;
  end

  // Select the group's words, with zeros where no beat is held

  wire [2*BEAT_W-1:0] window = {
    slot_high_reg & {BEAT_W{held_reg[1]}}, slot_low_reg & {BEAT_W{held_reg != 2'd0}}
  };
  wire [BEAT_W-1:0] group_bits;

  genvar word;
  genvar lane;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_word
      localparam [3:0] WORD_INDEX = word;
      wire [3:0] source = {1'b0, offset_reg} + WORD_INDEX;
      assign group_bits[word*WORD_W+:WORD_W] = window[source*WORD_W+:WORD_W];
    end
  endgenerate

  // Expand each entry

  wire [BEAT_W-1:0] group_values;

  generate
    for (lane = 0; lane < ENTRIES; lane = lane + 1) begin : g_lane
      wire [LLR_W-1:0] byte_8 = group_bits[lane*8+:8];
      wire [4:0] entry_5 = group_bits[lane*5+:5];
      wire [3:0] entry_4 = group_bits[lane*4+:4];
      // Read a stored -128 as -127 by setting bit 0
      wire [LLR_W-1:0] value_8 = {byte_8[7:1], byte_8[0] | (byte_8 == 8'h80)};
      wire [LLR_W-1:0] value_5 = VALUES_5[entry_5*LLR_W+:LLR_W];
      wire [LLR_W-1:0] value_4 = VALUES_4[entry_4*LLR_W+:LLR_W];
      assign group_values[lane*LLR_W+:LLR_W] = head_fmt_5 ? value_5 : head_fmt_4 ? value_4 : value_8;
    end
  endgenerate

  // Output register

  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      out_wait_reg  <= 1'b0;
      out_last_reg  <= 1'b0;
      out_resp_reg  <= 2'b00;
    end else begin
      if (form) begin
        out_valid_reg <= 1'b1;
        out_last_reg  <= formed_final;
        out_wait_reg  <= formed_final && !rd_done_reg && !rd_take_last;
        out_resp_reg  <= !formed_final ? 2'b00 : rd_done_reg ? rd_resp_reg : s_rd_resp;
      end else if (grp_take) begin
        out_valid_reg <= 1'b0;
      end
      // A stream longer than Ncb says holds its last group until the response
      if (out_wait_reg && rd_take_last) begin
        out_wait_reg <= 1'b0;
        out_resp_reg <= s_rd_resp;
      end
    end
  end

  always @(posedge clk) begin
    if (form) out_data_reg <= group_values;
  end

  assign m_grp_valid = out_valid_reg && !out_wait_reg;
  assign m_grp_data  = out_data_reg;
  assign m_grp_last  = out_last_reg;
  assign m_grp_resp  = out_resp_reg;

endmodule
