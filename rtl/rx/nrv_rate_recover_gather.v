// Rate recovery input realignment and row gather

`include "nrv_defs.vh"

module nrv_rate_recover_gather (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       s_soft_valid,
    output wire                       s_soft_ready,
    input  wire [`NRV_AXI_DATA_W-1:0] s_soft_data,
    // Active code block
    input  wire                       take_cmd,
    input  wire [       `NRV_E_W-1:0] setup_e,
    input  wire                       setup_last_cb,
    input  wire [                3:0] setup_qm,
    input  wire [       `NRV_E_W-1:0] setup_row_length,
    input  wire                       gathering,
    input  wire                       block_drop,
    output wire [                3:0] block_qm,
    output wire                       gather_idle,
    // Runs waiting for the walker
    output wire                       pending_valid,
    output wire [                6:0] pending_count,
    input  wire [                2:0] pending_row,
    output wire [  64*`NRV_LLR_W-1:0] pending_data,
    input  wire                       pending_release
);

  localparam LLR_W = `NRV_LLR_W;
  localparam E_W = `NRV_E_W;
  localparam BEAT_W = 64 * LLR_W;
  localparam ROWS = 8;
  localparam RUN_W = 7;

  genvar row, slot, lane;

  // Port enable one cycle after reset
  reg ports_on_reg;
  always @(posedge clk) begin
    if (!rst_n) ports_on_reg <= 1'b0;
    else ports_on_reg <= 1'b1;
  end

  // Code-block fields of the gather

  reg [3:0] block_qm_reg;
  reg block_last_cb_reg;
  reg [E_W-1:0] block_left_reg;
  reg [E_W-1:0] block_row_left_reg;

  always @(posedge clk) begin
    if (take_cmd) begin
      block_qm_reg      <= setup_qm;
      block_last_cb_reg <= setup_last_cb;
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
  // The window keeps this FIFO from overflowing, so its level is not used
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
  wire              extract = gathering && (block_left_reg != {E_W{1'b0}}) &&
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

  wire [       6:0] row_take = (block_row_left_reg < {{(E_W - 7) {1'b0}}, row_width}) ?
                               block_row_left_reg[6:0] : row_width;
  wire group_last = (block_row_left_reg == {{(E_W - 7) {1'b0}}, row_take});
  wire group_flush = ({1'b0, run_group_reg} == block_qm_reg - 4'd1) || group_last;
  wire pending_free = !pending_valid_reg || pending_release;
  wire group_take = group_valid_reg && group_ready;

  assign group_ready = !group_flush || block_drop || pending_free;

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
        if (group_take && group_flush && !block_drop) pending_data_reg[row] <= gather_next[row];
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

      if (group_take && group_flush && !block_drop) pending_valid_reg <= 1'b1;
      else if (pending_release) pending_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (take_cmd) block_row_left_reg <= setup_row_length;
    else if (group_take) block_row_left_reg <= block_row_left_reg - {{(E_W - 7) {1'b0}}, row_take};
    if (group_take && group_flush) pending_count_reg <= run_fill_reg + row_take;
  end

  // Hand the selected run to the walker
  assign block_qm = block_qm_reg;
  assign gather_idle = (block_left_reg == {E_W{1'b0}}) && !group_valid_reg && !pending_valid_reg;
  assign pending_valid = pending_valid_reg;
  assign pending_count = pending_count_reg;
  assign pending_data = pending_data_reg[pending_row];

endmodule
