// Column scoreboard checker

module nrv_dec_scoreboard_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        read_valid,
    input logic        read_fire,
    input logic        read_from_ib,
    input logic        read_slot,
    input logic [ 6:0] read_col,
    input logic        read_stall,
    input logic        write_formed,
    input logic        write_slot,
    input logic [ 6:0] write_col,
    input logic        wb_valid,
    input logic        wb_slot,
    input logic [ 6:0] wb_col,
    input logic        r1_from_ib,
    input logic        r1_fwd_new,
    input logic        r1_fwd_old,
    input logic        block_start,
    input logic        start_slot,
    input logic        block_finish,
    input logic [67:0] pending_0,
    input logic [67:0] pending_1
);

  localparam COLS = 68;
  // Loose limit on the life of a mark at full size, a few BG1 layers of 19 edges
  localparam MARK_BOUND = 128;

  // Track reads waiting for their write, per slot and column
  logic [1:0] outstanding[0:1][0:COLS-1];
  logic [1:0] outstanding_next[0:1][0:COLS-1];
  logic [7:0] age[0:1][0:COLS-1];
  logic [1:0] slot_busy;

  always_comb begin
    outstanding_next = outstanding;
    if (write_formed) begin
      outstanding_next[write_slot][write_col] = outstanding[write_slot][write_col] - 2'd1;
    end
    if (read_fire) begin
      outstanding_next[read_slot][read_col] = outstanding_next[read_slot][read_col] + 2'd1;
    end
    if (block_finish) begin
      for (int col = 0; col < COLS; col++) outstanding_next[read_slot][col] = 2'd0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int slot = 0; slot < 2; slot++) begin
        for (int col = 0; col < COLS; col++) begin
          outstanding[slot][col] <= 2'd0;
          age[slot][col]         <= 8'd0;
        end
      end
    end else begin
      outstanding <= outstanding_next;
      for (int slot = 0; slot < 2; slot++) begin
        for (int col = 0; col < COLS; col++) begin
          if ((outstanding_next[slot][col] == 2'd0) ||
              (read_fire && (read_slot == 1'(slot)) && (read_col == 7'(col)))) begin
            age[slot][col] <= 8'd0;
          end else if (age[slot][col] != 8'hff) begin
            age[slot][col] <= age[slot][col] + 8'd1;
          end
        end
      end
    end
  end

  always_comb begin
    slot_busy = 2'b00;
    for (int slot = 0; slot < 2; slot++) begin
      for (int col = 0; col < COLS; col++) begin
        if (outstanding[slot][col] != 2'd0) slot_busy[slot] = 1'b1;
      end
    end
  end

  // Keep the read and the write-back stage of the previous cycle
  logic       read1_valid;
  logic       read1_from_ib;
  logic       read1_slot;
  logic [6:0] read1_col;
  logic       wb_past_valid;
  logic       wb_past_slot;
  logic [6:0] wb_past_col;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read1_valid   <= 1'b0;
      wb_past_valid <= 1'b0;
    end else begin
      read1_valid   <= read_fire;
      wb_past_valid <= wb_valid;
    end
    read1_from_ib <= read_from_ib;
    read1_slot    <= read_slot;
    read1_col     <= read_col;
    wb_past_slot  <= wb_slot;
    wb_past_col   <= wb_col;
  end

  wire read_own_write = write_formed && (write_slot == read_slot) && (write_col == read_col);
  wire wb_now_match = wb_valid && (wb_slot == read1_slot) && (wb_col == read1_col);
  wire wb_past_match = wb_past_valid && (wb_past_slot == read1_slot) && (wb_past_col == read1_col);
  wire read1_posterior = read1_valid && !read1_from_ib;
  wire [COLS-1:0] pending_start = start_slot ? pending_1 : pending_0;

  // Read after write per slot and column
  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_fire && !read_from_ib |->
      (outstanding[read_slot][read_col] == 2'd0) ||
      ((outstanding[read_slot][read_col] == 2'd1) && read_own_write));
  a_input_read_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_fire && read_from_ib |-> outstanding[read_slot][read_col] == 2'd0);

  // Marks follow the reads and are cleared by their own write
  a_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_formed |-> outstanding[write_slot][write_col] != 2'd0);
  a_finish_other_slot_idle :
  assert property (@(posedge clk) disable iff (!rst_n) block_finish |-> !slot_busy[!read_slot]);

  genvar slot_index;
  genvar col_index;
  generate
    for (slot_index = 0; slot_index < 2; slot_index++) begin : g_slot
      for (col_index = 0; col_index < COLS; col_index++) begin : g_col
        wire mark = slot_index ? pending_1[col_index] : pending_0[col_index];

        a_mark_tracks_read :
        assert property (@(posedge clk) disable iff (!rst_n)
            mark == (outstanding[slot_index][col_index] != 2'd0));
        a_mark_progress :
        assert property (@(posedge clk) disable iff (!rst_n)
            age[slot_index][col_index] < MARK_BOUND);
      end
    end
  endgenerate

  // Slot isolation at a block boundary
  a_start_clean :
  assert property (@(posedge clk) disable iff (!rst_n) block_start |-> pending_start == '0);
  a_stall_own_slot :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid && read_stall |-> outstanding[read_slot][read_col] == 2'd1);

  // Forwarded posterior of the read's own slot and column
  a_input_not_forwarded :
  assert property (@(posedge clk) disable iff (!rst_n) read1_valid && read1_from_ib |-> r1_from_ib);
  a_forward_new_own :
  assert property (@(posedge clk) disable iff (!rst_n)
      read1_posterior && r1_fwd_new |-> wb_now_match);
  a_forward_old_own :
  assert property (@(posedge clk) disable iff (!rst_n)
      read1_posterior && r1_fwd_old && !r1_fwd_new |-> wb_past_match);
  a_forward_new_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      read1_posterior && wb_now_match |-> r1_fwd_new);
  a_forward_old_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      read1_posterior && wb_past_match && !wb_now_match |-> r1_fwd_old);

endmodule

// The forwarding selects are checked on the copy of the first lane group, because every copy
// is loaded from the same value.
bind nrv_dec_core nrv_dec_scoreboard_sva u_dec_scoreboard_sva (
    .clk         (clk),
    .rst_n       (rst_n),
    .read_valid  (u_sched.u_issue.r0_valid),
    .read_fire   (u_sched.u_issue.fire),
    .read_from_ib(u_sched.u_issue.from_ib),
    .read_slot   (u_sched.u_issue.cur_slot),
    .read_col    (u_sched.u_issue.r0_col),
    .read_stall  (u_sched.u_issue.sb_stall),
    .write_formed(u_sched.u_issue.w_valid),
    .write_slot  (u_sched.u_issue.w_slot),
    .write_col   (u_sched.u_issue.w_col),
    .wb_valid    (u_sched.u_issue.wb_valid_now),
    .wb_slot     (u_sched.u_issue.wb_slot),
    .wb_col      (u_sched.u_issue.wb_col_now),
    .r1_from_ib  (u_datapath.g_group[0].r1_from_ib_reg),
    .r1_fwd_new  (u_datapath.g_group[0].r1_fwd_new_reg),
    .r1_fwd_old  (u_datapath.g_group[0].r1_fwd_old_reg),
    .block_start (u_sched.u_issue.block_start),
    .start_slot  (u_sched.u_issue.start_slot),
    .block_finish(u_sched.u_issue.finish),
    .pending_0   (u_sched.u_issue.pending_reg[0]),
    .pending_1   (u_sched.u_issue.pending_reg[1])
);
