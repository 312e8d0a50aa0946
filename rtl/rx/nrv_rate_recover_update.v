// Rate recovery run walker and soft-buffer update

`include "nrv_defs.vh"

module nrv_rate_recover_update #(
    // Defaults size the soft buffer when the unit is built alone
    parameter BANK_DEPTH = ((66 * `NRV_LANES + 63) / 64 + 1) / 2,
    parameter BANK_AW = (BANK_DEPTH > 1) ? $clog2(BANK_DEPTH) : 1
) (
    input  wire                     clk,
    input  wire                     rst_n,
    // Active code block
    input  wire                     take_cmd,
    input  wire [     `NRV_N_W-1:0] setup_ncb,
    input  wire [     `NRV_N_W-1:0] setup_gap_start,
    input  wire [     `NRV_N_W-1:0] setup_fill,
    input  wire [   8*`NRV_N_W-1:0] setup_pointers,
    input  wire [              7:0] setup_before,
    input  wire [              3:0] block_qm,
    output wire                     update_idle,
    // Runs from the gather
    input  wire                     pending_valid,
    input  wire [              6:0] pending_count,
    output wire [              2:0] pending_row,
    input  wire [64*`NRV_LLR_W-1:0] pending_data,
    output wire                     pending_release,
    // Soft-buffer reads of the drain
    input  wire                     draining,
    input  wire                     drain_issue,
    input  wire [        BANK_AW:0] drain_word,
    output wire                     drain_written,
    output wire [64*`NRV_SUM_W-1:0] bank_rd_data0,
    output wire [64*`NRV_SUM_W-1:0] bank_rd_data1
);

  localparam LLR_W = `NRV_LLR_W;
  localparam SUM_W = `NRV_SUM_W;
  localparam N_W = `NRV_N_W;
  localparam BEAT_W = 64 * LLR_W;
  localparam WORD_W = 64 * SUM_W;
  localparam ROWS = 8;
  localparam RUN_W = 7;
  localparam BANK_COPIES = 2;

  genvar lane;
  integer i;

  // Code-block fields of the walker

  reg [N_W-1:0] block_ncb_reg;
  reg [N_W-1:0] block_gap_start_reg;
  reg [N_W-1:0] block_gap_end_reg;
  reg block_has_fill_reg;

  always @(posedge clk) begin
    if (take_cmd) begin
      block_ncb_reg       <= setup_ncb;
      block_gap_start_reg <= setup_gap_start;
      block_gap_end_reg   <= setup_gap_start + setup_fill;
      block_has_fill_reg  <= (setup_fill != {N_W{1'b0}});
    end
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
  wire [RUN_W-1:0] segment_left = walk_first_reg ? pending_count : walk_left_reg;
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
  wire walk_go = pending_valid;
  wire walk_row_last = ({1'b0, walk_row_reg} == block_qm - 4'd1);

  assign pending_row = walk_row_reg;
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
      issue_data_reg <= pending_data;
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

  wire [WORD_W-1:0] sum0;
  wire [WORD_W-1:0] sum1;

  // Forward the previous write of the same word, which the RAM read missed
  wire forward_hit0 = forward_valid0_reg && (forward_addr0_reg == access_addr0_reg);
  wire forward_hit1 = forward_valid1_reg && (forward_addr1_reg == access_addr1_reg);
  wire [WORD_W-1:0] old0 = forward_hit0 ? forward_data0_reg : (access_written0_reg ? bank_rd_data0 : {WORD_W{1'b0}});
  wire [WORD_W-1:0] old1 = forward_hit1 ? forward_data1_reg : (access_written1_reg ? bank_rd_data1 : {WORD_W{1'b0}});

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

  assign update_idle = !issue_valid_reg && !access_valid0_reg && !access_valid1_reg;

  // Drain reads
  wire [BANK_AW-1:0] drain_addr = drain_word[BANK_AW:1];

  assign drain_written = drain_word[0] ? written1_reg[drain_addr] : written0_reg[drain_addr];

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
      .rd_en  ({BANK_COPIES{issue_en0 || (drain_issue && !drain_word[0])}}),
      .rd_addr({BANK_COPIES{draining ? drain_addr : issue_addr0}}),
      .rd_data(bank_rd_data0)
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
      .rd_en  ({BANK_COPIES{issue_en1 || (drain_issue && drain_word[0])}}),
      .rd_addr({BANK_COPIES{draining ? drain_addr : issue_addr1}}),
      .rd_data(bank_rd_data1)
  );

endmodule
