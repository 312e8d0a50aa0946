// Decoder hard-decision output

`include "nrv_defs.vh"

module nrv_dec_output #(
    parameter LANES = `NRV_LANES,
    // Lanes served by one copy of each lane-wide control register
    parameter GROUP_LANES = 16
) (
    input  wire                    clk,
    input  wire                    rst_n,
    input  wire [             1:0] hd_wr_en,
    input  wire [             1:0] hd_wr_slot,
    input  wire [             4:0] hd_wr_col,
    input  wire [     2*LANES-1:0] hd_wr_data,
    input  wire [             8:0] hd_wr_shift,
    input  wire [             1:0] hd_commit_valid,
    input  wire [             1:0] hd_commit_slot,
    input  wire [2*`NRV_CBR_W-1:0] hd_commit_result,
    input  wire [        2*14-1:0] hd_commit_kprime,
    input  wire [         2*9-1:0] hd_commit_zc,
    input  wire                    load_push,
    input  wire                    load_half,
    output wire                    m_hd_valid,
    input  wire                    m_hd_ready,
    output wire [   `NRV_HD_W-1:0] m_hd_data,
    output wire                    m_hd_last,
    output wire [  `NRV_CBR_W-1:0] m_hd_result,
    output wire                    m_hd_half,
    output wire [             3:0] slot_free
);

  localparam HD_W = `NRV_HD_W;
  localparam ZC_W = `NRV_ZC_W;
  localparam SHIFT_W = `NRV_SHIFT_W;
  localparam K_W = `NRV_K_W;
  localparam CBR_W = `NRV_CBR_W;
  localparam COL_W = 5;
  localparam ADDR_W = COL_W + 1;
  localparam WORD_W = LANES + SHIFT_W;
  localparam ACC_W = LANES + HD_W - 1;
  localparam FILL_W = 10;
  localparam OFFSET_W = 6;
  // Eight entries cover the seven-cycle loop from a column read to its pop, which
  // keeps Zc 64 at one beat per cycle.
  localparam QUEUE_DEPTH = 8;
  localparam QUEUE_ADDR_W = 3;
  // A half holds at most three code blocks that have not left, one in its input
  // buffer and two in its slots, so eight entries cover a core.
  localparam LOAD_DEPTH = 8;
  localparam LOAD_ADDR_W = 3;
  localparam GROUPS = (LANES + GROUP_LANES - 1) / GROUP_LANES;

  localparam ST_IDLE = 2'd0;
  localparam ST_RUN = 2'd1;
  localparam ST_ABORT = 2'd2;

  reg [1:0] state_reg;
  reg cur_half_reg;
  reg cur_slot_reg;
  reg [ZC_W-1:0] cur_zc_reg;
  reg [K_W-1:0] cur_kprime_reg;
  reg [CBR_W-1:0] cur_result_reg;
  reg [COL_W-1:0] rd_col_reg;
  reg [K_W-1:0] rd_pos_reg;
  reg [QUEUE_ADDR_W:0] outstanding_reg;
  reg rd_valid_reg;
  reg prep_valid_reg;
  reg [2:0] rotate_valid_reg;
  reg [ACC_W-1:0] acc_reg;
  reg [FILL_W-1:0] fill_reg;
  reg [K_W-1:0] bits_left_reg;

  reg m_hd_valid_reg;
  reg [HD_W-1:0] m_hd_data_reg;
  reg m_hd_last_reg;
  reg [CBR_W-1:0] m_hd_result_reg;
  reg out_slot_reg;
  reg out_half_reg;

  wire out_ready = !m_hd_valid_reg || m_hd_ready;
  wire leave_last = m_hd_valid_reg && m_hd_ready && m_hd_last_reg;

  // Per-half commit heads and slot RAM read data
  wire [1:0] half_committed;
  wire [1:0] half_head_slot;
  wire [2*ZC_W-1:0] half_head_zc;
  wire [2*K_W-1:0] half_head_kprime;
  wire [2*CBR_W-1:0] half_head_result;
  wire [2*WORD_W-1:0] half_rd_data;

  // Load order, one half number per code block
  wire load_order_valid;
  wire load_order_half;
  wire block_done;

  // Queue levels and room are left to the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire [3:0] order_count;
  wire load_order_ready;
  wire [LOAD_ADDR_W:0] load_order_level;
  /* verilator lint_on UNUSEDSIGNAL */

  nrv_fifo #(
      .WIDTH (1),
      .DEPTH (LOAD_DEPTH),
      .ADDR_W(LOAD_ADDR_W)
  ) u_load_order (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(load_push),
      .s_ready(load_order_ready),
      .s_data (load_half),
      .m_valid(load_order_valid),
      .m_ready(block_done),
      .m_data (load_order_half),
      .level  (load_order_level)
  );

  // The oldest loaded code block leaves next, once its half has committed it
  wire head_half = load_order_half;
  wire head_valid = load_order_valid && half_committed[head_half];
  wire head_slot = half_head_slot[head_half];
  wire [ZC_W-1:0] head_zc = half_head_zc[head_half*ZC_W+:ZC_W];
  wire [K_W-1:0] head_kprime = half_head_kprime[head_half*K_W+:K_W];
  wire [CBR_W-1:0] head_result = half_head_result[head_half*CBR_W+:CBR_W];

  // Column read issue, limited by the space left in the column queue
  wire reads_done = (rd_pos_reg >= cur_kprime_reg);
  wire                rd_issue = (state_reg == ST_RUN) && !reads_done &&
      (outstanding_reg != QUEUE_DEPTH[QUEUE_ADDR_W:0]);

  // Slot RAM, commit order and slot state of each half
  genvar half;
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_half
      reg [1:0] order_reg;
      reg [1:0] order_count_reg;
      reg [1:0] busy_reg;
      reg [CBR_W-1:0] result_reg[0:1];
      reg [K_W-1:0] kprime_reg[0:1];
      reg [ZC_W-1:0] zc_reg[0:1];

      wire commit = hd_commit_valid[half];
      wire commit_slot = hd_commit_slot[half];
      wire pop = block_done && (cur_half_reg == half);

      nrv_ram_1r1w #(
          .WIDTH (WORD_W),
          .DEPTH (1 << ADDR_W),
          .ADDR_W(ADDR_W)
      ) u_slots (
          .clk    (clk),
          .wr_en  (hd_wr_en[half]),
          .wr_addr({hd_wr_slot[half], hd_wr_col}),
          .wr_data({hd_wr_shift, hd_wr_data[half*LANES+:LANES]}),
          .rd_en  (rd_issue && (cur_half_reg == half)),
          .rd_addr({cur_slot_reg, rd_col_reg}),
          .rd_data(half_rd_data[half*WORD_W+:WORD_W])
      );

      // Commit order queue
      always @(posedge clk) begin
        if (!rst_n) begin
          order_reg       <= 2'd0;
          order_count_reg <= 2'd0;
        end else begin
          case ({
            commit, pop
          })
            2'b10: begin
              order_reg[order_count_reg[0]] <= commit_slot;
              order_count_reg <= order_count_reg + 1'b1;
            end
            2'b01: begin
              order_reg[0] <= order_reg[1];
              order_count_reg <= order_count_reg - 1'b1;
            end
            2'b11: begin
              order_reg[0] <= (order_count_reg == 2'd1) ? commit_slot : order_reg[1];
              order_reg[1] <= commit_slot;
            end
            default: ;
          endcase
        end
      end

      always @(posedge clk) begin
        if (commit) begin
          result_reg[commit_slot] <= hd_commit_result[half*CBR_W+:CBR_W];
          kprime_reg[commit_slot] <= hd_commit_kprime[half*14+:K_W];
          zc_reg[commit_slot]     <= hd_commit_zc[half*9+:ZC_W];
        end
      end

      assign half_committed[half] = (order_count_reg != 2'd0);
      assign half_head_slot[half] = order_reg[0];
      assign half_head_zc[half*ZC_W+:ZC_W] = zc_reg[order_reg[0]];
      assign half_head_kprime[half*K_W+:K_W] = kprime_reg[order_reg[0]];
      assign half_head_result[half*CBR_W+:CBR_W] = result_reg[order_reg[0]];
      assign order_count[half*2+:2] = order_count_reg;

      // Slot occupancy
      genvar slot;
      for (slot = 0; slot < 2; slot = slot + 1) begin : g_slot
        wire claim = (hd_wr_en[half] && hd_wr_slot[half] == slot) || (commit && commit_slot == slot);
        wire leave = leave_last && (out_half_reg == half) && (out_slot_reg == slot);

        always @(posedge clk) begin
          if (!rst_n) begin
            busy_reg[slot] <= 1'b0;
          end else if (leave) begin
            busy_reg[slot] <= 1'b0;
          end else if (claim) begin
            busy_reg[slot] <= 1'b1;
          end
        end
      end

      assign slot_free[half*2+:2] = ~busy_reg;
    end
  endgenerate

  // Take the head code block when it starts
  wire block_start = (state_reg == ST_IDLE) && head_valid;

  always @(posedge clk) begin
    if (!rst_n) begin
      cur_half_reg <= 1'b0;
      cur_slot_reg <= 1'b0;
    end else if (block_start) begin
      cur_half_reg <= head_half;
      cur_slot_reg <= head_slot;
    end
  end

  always @(posedge clk) begin
    if (block_start) begin
      cur_zc_reg     <= head_zc;
      cur_kprime_reg <= head_kprime;
      cur_result_reg <= head_result;
    end
  end

  // Undo the frame shift of the column
  wire [SHIFT_W-1:0] frame_shift = cur_half_reg ? half_rd_data[WORD_W+LANES+:SHIFT_W] : half_rd_data[LANES+:SHIFT_W];
  wire [SHIFT_W-1:0] back_amount = (frame_shift == {SHIFT_W{1'b0}}) ? {SHIFT_W{1'b0}} : cur_zc_reg - frame_shift;

  // Rotator input and controls, one register copy per group of lanes
  wire [LANES-1:0] prep_data;
  wire [GROUPS*ZC_W-1:0] prep_zc;
  wire [GROUPS*SHIFT_W-1:0] prep_amount;

  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      localparam FIRST = group * GROUP_LANES;
      localparam LAST = ((group + 1) * GROUP_LANES < LANES) ? (group + 1) * GROUP_LANES : LANES;

      reg                  load_reg;
      reg                  half_copy_reg;
      reg [LAST-FIRST-1:0] data_reg;
      reg [      ZC_W-1:0] zc_copy_reg;
      reg [   SHIFT_W-1:0] amount_reg;

      // Register the load flag and the group copies
      (* keep *)
      always @(posedge clk) begin
        if (!rst_n) begin
          load_reg <= 1'b0;
        end else begin
          load_reg <= rd_issue;
        end
      end

      // The half copy settles a cycle after a block starts, before its first column arrives
      (* keep *)
      always @(posedge clk) begin
        half_copy_reg <= cur_half_reg;
        zc_copy_reg   <= cur_zc_reg;
        if (load_reg) begin
          data_reg   <= half_copy_reg ? half_rd_data[WORD_W+FIRST+:LAST-FIRST] : half_rd_data[FIRST+:LAST-FIRST];
          amount_reg <= back_amount;
        end
      end

      assign prep_data[LAST-1:FIRST] = data_reg;
      assign prep_zc[group*ZC_W+:ZC_W] = zc_copy_reg;
      assign prep_amount[group*SHIFT_W+:SHIFT_W] = amount_reg;
    end
  endgenerate

  wire [LANES-1:0] natural_col;

  nrv_cyclic_shift #(
      .LANES      (LANES),
      .LANE_W     (1),
      .GROUP_LANES(GROUP_LANES)
  ) u_rotate (
      .clk     (clk),
      .en      (1'b1),
      .in_data (prep_data),
      .zc      (prep_zc),
      .shift   (prep_amount),
      .out_data(natural_col)
  );

  // Column queue, which the read credit keeps from overflowing
  wire                  col_valid;
  wire [     LANES-1:0] col_data;
  wire                  col_pop;
  /* verilator lint_off UNUSEDSIGNAL */
  wire                  queue_ready;
  wire [QUEUE_ADDR_W:0] queue_level;
  /* verilator lint_on UNUSEDSIGNAL */

  nrv_fifo #(
      .WIDTH (LANES),
      .DEPTH (QUEUE_DEPTH),
      .ADDR_W(QUEUE_ADDR_W)
  ) u_col_queue (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(rotate_valid_reg[2]),
      .s_ready(queue_ready),
      .s_data (natural_col),
      .m_valid(col_valid),
      .m_ready(col_pop),
      .m_data (col_data),
      .level  (queue_level)
  );

  // Gearbox from Zc-bit columns to 64-bit words
  wire [FILL_W-1:0] zc_fill = {{(FILL_W - ZC_W) {1'b0}}, cur_zc_reg};
  wire [FILL_W-1:0] bits_left_fill = (bits_left_reg >= HD_W) ? HD_W[FILL_W-1:0] : bits_left_reg[FILL_W-1:0];
  wire can_append = (state_reg == ST_RUN) && col_valid && (fill_reg < HD_W);
  wire [FILL_W-1:0] appended_fill = fill_reg + (can_append ? zc_fill : {FILL_W{1'b0}});
  wire word_ready = (state_reg == ST_RUN) && (appended_fill >= bits_left_fill);
  wire last_word = (bits_left_reg <= HD_W);
  wire emit = word_ready && out_ready;
  assign col_pop = can_append && (!word_ready || out_ready);

  wire [FILL_W-1:0] fill_taken = fill_reg + (col_pop ? zc_fill : {FILL_W{1'b0}});
  wire [ACC_W-1:0] col_wide = {{(ACC_W - LANES) {1'b0}}, col_data};
  wire [ ACC_W-1:0] combined = acc_reg | (col_pop ? (col_wide << fill_reg[OFFSET_W-1:0]) : {ACC_W{1'b0}});

  // Clear stream bits past K' and put each byte most significant bit first
  wire [  HD_W-1:0] keep_mask = last_word ? ~({HD_W{1'b1}} << bits_left_reg[OFFSET_W:0]) : {HD_W{1'b1}};
  wire [HD_W-1:0] stream_word = combined[HD_W-1:0] & keep_mask;
  wire [HD_W-1:0] packed_word;

  genvar bit_index;
  generate
    for (bit_index = 0; bit_index < HD_W; bit_index = bit_index + 1) begin : g_pack
      assign packed_word[8*(bit_index/8)+7-(bit_index%8)] = stream_word[bit_index];
    end
  endgenerate

  always @(posedge clk) begin
    if (!rst_n || state_reg == ST_IDLE) begin
      acc_reg       <= {ACC_W{1'b0}};
      fill_reg      <= {FILL_W{1'b0}};
      bits_left_reg <= head_kprime;
    end else if (state_reg == ST_RUN) begin
      acc_reg  <= emit ? (combined >> HD_W) : combined;
      fill_reg <= fill_taken - (emit ? HD_W[FILL_W-1:0] : {FILL_W{1'b0}});
      if (emit) bits_left_reg <= bits_left_reg - HD_W[K_W-1:0];
    end
  end

  // Read position and pipeline valids
  always @(posedge clk) begin
    if (!rst_n || state_reg == ST_IDLE) begin
      rd_col_reg <= {COL_W{1'b0}};
      rd_pos_reg <= {K_W{1'b0}};
    end else if (rd_issue) begin
      rd_col_reg <= rd_col_reg + 1'b1;
      rd_pos_reg <= rd_pos_reg + {{(K_W - ZC_W) {1'b0}}, cur_zc_reg};
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rd_valid_reg     <= 1'b0;
      prep_valid_reg   <= 1'b0;
      rotate_valid_reg <= 3'd0;
      outstanding_reg  <= {(QUEUE_ADDR_W + 1) {1'b0}};
    end else begin
      rd_valid_reg     <= rd_issue;
      prep_valid_reg   <= rd_valid_reg;
      rotate_valid_reg <= {rotate_valid_reg[1:0], prep_valid_reg};
      if (rd_issue && !col_pop) outstanding_reg <= outstanding_reg + 1'b1;
      else if (col_pop && !rd_issue) outstanding_reg <= outstanding_reg - 1'b1;
    end
  end

  // Drain sequence
  wire abort_beat = (state_reg == ST_ABORT) && out_ready;
  assign block_done = abort_beat || (emit && last_word);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg <= ST_IDLE;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (block_start) state_reg <= head_result[`NRV_CBR_ABORTED] ? ST_ABORT : ST_RUN;
        end
        default: begin
          if (block_done) state_reg <= ST_IDLE;
        end
      endcase
    end
  end

  // Output register
  always @(posedge clk) begin
    if (!rst_n) begin
      m_hd_valid_reg <= 1'b0;
    end else if (emit || abort_beat) begin
      m_hd_valid_reg <= 1'b1;
    end else if (m_hd_ready) begin
      m_hd_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_hd_last_reg <= 1'b0;
      out_slot_reg  <= 1'b0;
      out_half_reg  <= 1'b0;
    end else if (emit || abort_beat) begin
      m_hd_last_reg <= block_done;
      out_slot_reg  <= cur_slot_reg;
      out_half_reg  <= cur_half_reg;
    end
  end

  always @(posedge clk) begin
    if (emit || abort_beat) begin
      m_hd_data_reg   <= abort_beat ? {HD_W{1'b0}} : packed_word;
      m_hd_result_reg <= cur_result_reg;
    end
  end

  assign m_hd_valid  = m_hd_valid_reg;
  assign m_hd_data   = m_hd_data_reg;
  assign m_hd_last   = m_hd_last_reg;
  assign m_hd_result = m_hd_result_reg;
  assign m_hd_half   = out_half_reg;

endmodule
