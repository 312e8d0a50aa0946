// Column scoreboard checker

module nrv_dec_scoreboard_sva (
    input logic        clk,
    input logic        rst_n,
    input logic        read_valid,
    input logic        read_fire,
    input logic        read_tag,
    input logic [ 6:0] read_col,
    input logic        read_stall,
    input logic [ 1:0] read_en,
    input logic [ 1:0] read_slot,
    input logic [ 1:0] read_from_ib,
    input logic        write_formed,
    input logic        write_tag,
    input logic [ 6:0] write_col,
    input logic        wb_valid,
    input logic [ 6:0] wb_col,
    input logic [ 1:0] wb_en,
    input logic [ 1:0] wb_slot,
    input logic [ 1:0] r1_from_ib,
    input logic [ 1:0] r1_fwd_new,
    input logic [ 1:0] r1_fwd_old,
    input logic        stream_start,
    input logic [67:0] pending_0,
    input logic [67:0] pending_1
);

  localparam COLS = 68;
  // Loose limit on the life of a mark at full size, a few BG1 layers of 19 edges and a held
  // first write
  localparam MARK_BOUND = 160;

  // Track reads waiting for their write, per stream tag and column
  logic [1:0] outstanding[0:1][0:COLS-1];
  logic [1:0] outstanding_next[0:1][0:COLS-1];
  logic [7:0] age[0:1][0:COLS-1];

  always_comb begin
    outstanding_next = outstanding;
    if (write_formed) begin
      outstanding_next[write_tag][write_col] = outstanding[write_tag][write_col] - 2'd1;
    end
    if (read_fire) begin
      outstanding_next[read_tag][read_col] = outstanding_next[read_tag][read_col] + 2'd1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int tag = 0; tag < 2; tag++) begin
        for (int col = 0; col < COLS; col++) begin
          outstanding[tag][col] <= 2'd0;
          age[tag][col]         <= 8'd0;
        end
      end
    end else begin
      outstanding <= outstanding_next;
      for (int tag = 0; tag < 2; tag++) begin
        for (int col = 0; col < COLS; col++) begin
          if ((outstanding_next[tag][col] == 2'd0) ||
              (read_fire && (read_tag == 1'(tag)) && (read_col == 7'(col)))) begin
            age[tag][col] <= 8'd0;
          end else if (age[tag][col] != 8'hff) begin
            age[tag][col] <= age[tag][col] + 8'd1;
          end
        end
      end
    end
  end

  // Keep the read and the write-back stage of the previous cycle
  logic       read1_valid;
  logic [1:0] read1_en;
  logic [1:0] read1_from_ib;
  logic [1:0] read1_slot;
  logic [6:0] read1_col;
  logic       wb_past_valid;
  logic [1:0] wb_past_en;
  logic [1:0] wb_past_slot;
  logic [6:0] wb_past_col;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read1_valid   <= 1'b0;
      wb_past_valid <= 1'b0;
    end else begin
      read1_valid   <= read_fire;
      wb_past_valid <= wb_valid;
    end
    read1_en      <= read_en;
    read1_from_ib <= read_from_ib;
    read1_slot    <= read_slot;
    read1_col     <= read_col;
    wb_past_en    <= wb_en;
    wb_past_slot  <= wb_slot;
    wb_past_col   <= wb_col;
  end

  wire read_own_write = write_formed && (write_tag == read_tag) && (write_col == read_col);
  wire [COLS-1:0] pending_read = read_tag ? pending_1 : pending_0;

  // Read after write per stream and column: within a stream a read never passes a pending mark,
  // whichever half set it
  a_read_after_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_fire |->
      (outstanding[read_tag][read_col] == 2'd0) ||
      ((outstanding[read_tag][read_col] == 2'd1) && read_own_write));

  // Marks follow the reads and are cleared by their own write
  a_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      write_formed |-> outstanding[write_tag][write_col] != 2'd0);
  a_stall_own_stream :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid && read_stall |->
      outstanding[read_tag][read_col] == 2'd1 && pending_read[read_col]);

  // A new stream starts only on a tag whose marks have all been cleared, so a third stream never
  // meets the marks of the first
  a_new_stream_clean :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_start |=> (read_tag ? pending_1 : pending_0) == '0);

  genvar tag_index;
  genvar col_index;
  generate
    for (tag_index = 0; tag_index < 2; tag_index++) begin : g_tag
      for (col_index = 0; col_index < COLS; col_index++) begin : g_col
        wire mark = tag_index ? pending_1[col_index] : pending_0[col_index];

        a_mark_tracks_read :
        assert property (@(posedge clk) disable iff (!rst_n)
            mark == (outstanding[tag_index][col_index] != 2'd0));
        a_mark_progress :
        assert property (@(posedge clk) disable iff (!rst_n)
            age[tag_index][col_index] < MARK_BOUND);
      end
    end
  endgenerate

  // Forwarded posterior of the read's own half, code block and column, and only from a write
  // whose enable was on
  genvar half;
  generate
    for (half = 0; half < 2; half++) begin : g_half
      wire read1_posterior = read1_valid && read1_en[half] && !read1_from_ib[half];
      wire wb_now_match = wb_valid && wb_en[half] && (wb_slot[half] == read1_slot[half]) &&
          (wb_col == read1_col);
      wire wb_past_match = wb_past_valid && wb_past_en[half] &&
          (wb_past_slot[half] == read1_slot[half]) && (wb_past_col == read1_col);

      a_input_not_forwarded :
      assert property (@(posedge clk) disable iff (!rst_n)
          read1_valid && read1_from_ib[half] |-> r1_from_ib[half]);
      a_forward_new_own :
      assert property (@(posedge clk) disable iff (!rst_n)
          read1_posterior && r1_fwd_new[half] |-> wb_now_match);
      a_forward_old_own :
      assert property (@(posedge clk) disable iff (!rst_n)
          read1_posterior && r1_fwd_old[half] && !r1_fwd_new[half] |-> wb_past_match);
      a_forward_new_taken :
      assert property (@(posedge clk) disable iff (!rst_n)
          read1_posterior && wb_now_match |-> r1_fwd_new[half]);
      a_forward_old_taken :
      assert property (@(posedge clk) disable iff (!rst_n)
          read1_posterior && wb_past_match && !wb_now_match |-> r1_fwd_old[half]);
    end
  endgenerate

  cover_stream_passes_old_marks :
  cover property (@(posedge clk) disable iff (!rst_n)
      read_fire && (outstanding[!read_tag][read_col] != 2'd0));

endmodule

// The forwarding selects are checked on the copy of the first lane group of each half, because
// every copy is loaded from the same value.
bind nrv_dec_core nrv_dec_scoreboard_sva u_dec_scoreboard_sva (
    .clk(clk),
    .rst_n(rst_n),
    .read_valid(u_sched.u_issue.r0_valid_reg),
    .read_fire(u_sched.u_issue.fire),
    .read_tag(u_sched.u_issue.cur_tag),
    .read_col(u_sched.u_issue.r0_col),
    .read_stall(u_sched.u_issue.sb_stall),
    .read_en(u_sched.u_issue.en_now),
    .read_slot(u_sched.u_issue.slot_now),
    .read_from_ib(u_sched.r0_from_ib),
    .write_formed(u_sched.u_issue.w_valid),
    .write_tag(u_sched.u_issue.w_tag),
    .write_col(u_sched.u_issue.w_col),
    .wb_valid(u_sched.u_issue.wb_valid_now),
    .wb_col(u_sched.u_issue.wb_col_now),
    .wb_en(u_sched.u_issue.wb_en),
    .wb_slot(u_sched.u_issue.wb_slot),
    .r1_from_ib({
      g_half[1].u_half.u_datapath.g_group[0].r1_from_ib_reg,
      g_half[0].u_half.u_datapath.g_group[0].r1_from_ib_reg
    }),
    .r1_fwd_new({
      g_half[1].u_half.u_datapath.g_group[0].r1_fwd_new_reg,
      g_half[0].u_half.u_datapath.g_group[0].r1_fwd_new_reg
    }),
    .r1_fwd_old({
      g_half[1].u_half.u_datapath.g_group[0].r1_fwd_old_reg,
      g_half[0].u_half.u_datapath.g_group[0].r1_fwd_old_reg
    }),
    .stream_start(u_sched.u_block.start_new),
    .pending_0(u_sched.u_issue.pending_reg[0]),
    .pending_1(u_sched.u_issue.pending_reg[1])
);

// Read issue invariants of the unbounded scoreboard proof. They sit in this file with the
// scoreboard checker they support, so the file name matches only the first module.

/* verilator lint_off DECLFILENAME */
module nrv_dec_issue_sva #(
    parameter [8:0] EDGES_BG1 = 9'd316,
    parameter [8:0] EDGES_BG2 = 9'd197
) (
    input logic        clk,
    input logic        rst_n,
    input logic        stream_run,
    input logic        cur_bg2,
    input logic        cur_tag,
    input logic        stream_start,
    input logic [ 1:0] live,
    input logic [ 3:0] state,
    input logic [ 9:0] rd_iter,
    input logic [ 9:0] allowed,
    input logic [ 9:0] cap,
    input logic        fire,
    input logic        first_read,
    input logic [ 6:0] read_col,
    input logic [ 8:0] pf_index,
    input logic        pf_run,
    input logic [ 3:0] pf_count,
    input logic        produce,
    input logic        pf_reset,
    input logic        left_out,
    input logic [ 5:0] pipe_valid,
    input logic [ 2:0] queue_wr,
    input logic [ 2:0] queue_rd,
    input logic [ 3:0] queue_used,
    input logic        r0_valid,
    input logic [ 8:0] r0_index,
    input logic [ 6:0] r0_col,
    input logic        r0_first_read,
    input logic [ 8:0] queue_index  [0:7],
    input logic [ 8:0] pipe_index   [0:5],
    input logic [67:0] pending_0,
    input logic [67:0] pending_1
);

  localparam COLS = 68;
  localparam ST_POOL_REQ = 2'd2;
  localparam ST_POOL_WAIT = 2'd3;

  wire [8:0] edges = cur_bg2 ? EDGES_BG2 : EDGES_BG1;

  // Reduce a value below twice the edge count
  function automatic logic [8:0] wrap(input logic [9:0] value, input logic [8:0] limit);
    if (value >= {limit, 1'b0}) return 9'(value - {limit, 1'b0});
    if (value >= {1'b0, limit}) return 9'(value - {1'b0, limit});
    return value[8:0];
  endfunction

  wire [5:0] layers = cur_bg2 ? 6'd42 : 6'd46;

  // Prefetch model. It follows the schedule edge by edge and moves to the next position of the
  // layer order on each left-out pulse, which comes one cycle after the prefetch index has jumped.
  localparam FLIGHT = 16;
  logic [8:0] model_next;
  logic [5:0] model_pos;
  logic [8:0] model_index[FLIGHT];
  logic [4:0] model_used;
  wire  [5:0] pos_now = model_pos + {5'd0, left_out};
  wire  [8:0] out_start;
  wire  [8:0] pos_start;
  wire        next_last;
  wire  [8:0] next_index = left_out ? pos_start : model_next;

  /* verilator lint_off PINCONNECTEMPTY */
  nrv_sched_rom u_left_table (
      .rd_bg2       (cur_bg2),
      .rd_index     (next_index),
      .rd_edge      (),
      .rd_col       (),
      .rd_row       (),
      .rd_pos       (),
      .rd_first     (),
      .rd_last      (next_last),
      .rd_first_read(),
      .rd_prev_edge (),
      .wr_bg2       (cur_bg2),
      .wr_index     (9'd0),
      .wr_pos       (),
      .wr_last      (),
      .ly_bg2       (cur_bg2),
      .ly_pos       (model_pos),
      .ly_start     (out_start),
      .ly_degree    (),
      .ly_row       ()
  );
  nrv_sched_rom u_next_table (
      .rd_bg2       (cur_bg2),
      .rd_index     (9'd0),
      .rd_edge      (),
      .rd_col       (),
      .rd_row       (),
      .rd_pos       (),
      .rd_first     (),
      .rd_last      (),
      .rd_first_read(),
      .rd_prev_edge (),
      .wr_bg2       (cur_bg2),
      .wr_index     (9'd0),
      .wr_pos       (),
      .wr_last      (),
      .ly_bg2       (cur_bg2),
      .ly_pos       (pos_now),
      .ly_start     (pos_start),
      .ly_degree    (),
      .ly_row       ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk) begin
    if (!rst_n || pf_reset) begin
      model_next <= 9'd0;
      model_pos  <= 6'd0;
      model_used <= 5'd0;
    end else begin
      logic [4:0] used;
      used = model_used;
      model_next <= next_index;
      model_pos  <= pos_now;
      if (fire) begin
        for (int item = 0; item < FLIGHT - 1; item++) model_index[item] <= model_index[item+1];
        used = used - 5'd1;
      end
      if (produce) begin
        model_index[4'(used)] <= next_index;
        used = used + 5'd1;
        model_next <= (next_index == edges - 9'd1) ? 9'd0 : next_index + 9'd1;
        if (next_index == edges - 9'd1) model_pos <= 6'd0;
        else if (next_last) model_pos <= pos_now + 6'd1;
      end
      model_used <= used;
    end
  end

  // Only a middle layer is left out, at its first edge
  a_issue_left_out_middle :
  assert property (@(posedge clk) disable iff (!rst_n)
      left_out && !pf_reset |->
      (model_pos != 6'd0) && (model_pos < layers - 6'd1) && (model_next == out_start));
  a_issue_prefetch_index :
  assert property (@(posedge clk) disable iff (!rst_n) pf_index == next_index);

  // Columns read in each stream and in the stream iteration in progress
  logic [COLS-1:0] read_in_stream[0:1];
  logic [COLS-1:0] read_in_pass;
  logic [8:0] fired_index;
  logic pass_jumped;
  wire jumped_now = (r0_index != 9'd0) && (pass_jumped || (r0_index != fired_index + 9'd1));
  always_ff @(posedge clk) begin
    if (fire) begin
      fired_index <= r0_index;
      pass_jumped <= jumped_now;
    end
    if (!rst_n) begin
      read_in_stream[0] <= '0;
      read_in_stream[1] <= '0;
      read_in_pass      <= '0;
    end else begin
      if (fire) read_in_stream[cur_tag][read_col] <= 1'b1;
      if (stream_start) read_in_stream[!cur_tag] <= '0;
      if (fire) read_in_pass <= ((r0_index == 9'd0) ? '0 : read_in_pass) | (COLS'(1) << read_col);
    end
  end

  // Edges in flight, oldest first, in the order of the prefetch model
  logic flight_ok;
  logic [4:0] flight_count;
  always_comb begin
    logic [3:0] offset;
    flight_ok = 1'b1;
    flight_count = {4'd0, r0_valid};
    offset = {3'd0, r0_valid};
    if (r0_valid && (r0_index != model_index[0])) flight_ok = 1'b0;
    for (int item = 0; item < 8; item++) begin
      if (item < queue_used) begin
        if (queue_index[3'(queue_rd+item)] != model_index[offset]) flight_ok = 1'b0;
        offset = offset + 4'd1;
        flight_count = flight_count + 5'd1;
      end
    end
    for (int stage = 5; stage >= 0; stage--) begin
      if (pipe_valid[stage]) begin
        if (pipe_index[stage] != model_index[offset]) flight_ok = 1'b0;
        offset = offset + 4'd1;
        flight_count = flight_count + 5'd1;
      end
    end
  end

  // Schedule table entry of the issue stage
  logic [6:0] table_col;
  logic table_first_read;

  /* verilator lint_off PINCONNECTEMPTY */
  nrv_sched_rom u_table (
      .rd_bg2       (cur_bg2),
      .rd_index     (r0_index),
      .rd_edge      (),
      .rd_col       (table_col),
      .rd_row       (),
      .rd_pos       (),
      .rd_first     (),
      .rd_last      (),
      .rd_first_read(table_first_read),
      .rd_prev_edge (),
      .wr_bg2       (1'b0),
      .wr_index     (9'd0),
      .wr_pos       (),
      .wr_last      (),
      .ly_bg2       (cur_bg2),
      .ly_pos       (6'd0),
      .ly_start     (),
      .ly_degree    (),
      .ly_row       ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  a_issue_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      r0_valid |->
      (r0_col == table_col) && (r0_first_read == table_first_read) && (r0_index < edges));
  a_issue_queue_pointers :
  assert property (@(posedge clk) disable iff (!rst_n)
      (queue_used <= 4'd8) && (queue_wr == 3'(queue_rd + queue_used)));
  a_issue_flight_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      (flight_count == {1'b0, pf_count}) && (model_used == flight_count));
  a_issue_flight_order :
  assert property (@(posedge clk) disable iff (!rst_n) flight_ok);
  a_issue_prefetch_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !pf_run |-> pf_count == 4'd0);
  a_issue_queue_behind_r0 :
  assert property (@(posedge clk) disable iff (!rst_n) (queue_used != 4'd0) |-> r0_valid);
  a_issue_index_range :
  assert property (@(posedge clk) disable iff (!rst_n) pf_index < edges);
  a_issue_no_stream_no_prefetch :
  assert property (@(posedge clk) disable iff (!rst_n) !stream_run |-> !pf_run && !r0_valid);

  // Iterations of each half's live code block
  genvar half;
  generate
    for (half = 0; half < 2; half++) begin : g_half
      wire [4:0] half_iter = rd_iter[5*half+:5];
      wire [4:0] half_allowed = allowed[5*half+:5];
      wire [1:0] half_state = state[2*half+:2];
      wire pool_state = (half_state == ST_POOL_REQ) || (half_state == ST_POOL_WAIT);

      a_issue_iteration_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          live[half] |-> half_iter <= half_allowed);
      a_issue_pool_room :
      assert property (@(posedge clk) disable iff (!rst_n)
          live[half] && pool_state |-> half_allowed < cap[5*half+:5]);
    end
  endgenerate

  // A column is marked only after a read in its stream, and the first-read flag of an edge is set
  // exactly when its column has not been read yet in the stream iteration. The flag is the fixed
  // order's, so the equality is checked only up to the first layer left out of the iteration.
  a_issue_mark_after_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      ((pending_0 & ~read_in_stream[0]) == '0) && ((pending_1 & ~read_in_stream[1]) == '0));
  a_issue_first_read_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      fire && !jumped_now |-> first_read == ((r0_index == 9'd0) || !read_in_pass[read_col]));

endmodule

bind nrv_layer_sched nrv_dec_issue_sva #(
    .EDGES_BG1(EDGES_BG1),
    .EDGES_BG2(EDGES_BG2)
) u_dec_issue_sva (
    .clk(clk),
    .rst_n(rst_n),
    .stream_run(u_block.stream_run_reg),
    .cur_bg2(u_block.cur_bg2),
    .cur_tag(u_block.stream_tag),
    .stream_start(u_block.start_new),
    .live({u_block.g_half[1].u_half.live_reg, u_block.g_half[0].u_half.live_reg}),
    .state({u_block.g_half[1].u_half.state_reg, u_block.g_half[0].u_half.state_reg}),
    .rd_iter({u_block.g_half[1].u_half.rd_iter_reg, u_block.g_half[0].u_half.rd_iter_reg}),
    .allowed({u_block.g_half[1].u_half.allowed_reg, u_block.g_half[0].u_half.allowed_reg}),
    .cap({u_block.g_half[1].u_half.cap_reg, u_block.g_half[0].u_half.cap_reg}),
    .fire(u_issue.fire),
    .first_read(u_issue.r0_first_read),
    .read_col(u_issue.r0_col),
    .pf_index(u_issue.pf_index_reg),
    .pf_run(u_issue.pf_run_reg),
    .pf_count(u_issue.pf_count_reg),
    .produce(u_issue.produce && !u_issue.pf_reset),
    .pf_reset(u_issue.pf_reset),
    .left_out(left_out),
    .pipe_valid(u_issue.pipe_valid_reg),
    .queue_wr(u_issue.queue_wr_reg),
    .queue_rd(u_issue.queue_rd_reg),
    .queue_used(u_issue.queue_used_reg),
    .r0_valid(u_issue.r0_valid_reg),
    .r0_index(u_issue.r0_index),
    .r0_col(u_issue.r0_col),
    .r0_first_read(u_issue.r0_first_read),
    .queue_index(
    '{
        u_issue.queue_reg[0][56:48],
        u_issue.queue_reg[1][56:48],
        u_issue.queue_reg[2][56:48],
        u_issue.queue_reg[3][56:48],
        u_issue.queue_reg[4][56:48],
        u_issue.queue_reg[5][56:48],
        u_issue.queue_reg[6][56:48],
        u_issue.queue_reg[7][56:48]
    }
    ),
    .pipe_index(
    '{
        u_issue.pipe_item_reg[0][38:30],
        u_issue.pipe_item_reg[1][38:30],
        u_issue.pipe_item_reg[2][38:30],
        u_issue.pipe_item_reg[3][38:30],
        u_issue.pipe_item_reg[4][38:30],
        u_issue.pipe_item_reg[5][38:30]
    }
    ),
    .pending_0(u_issue.pending_reg[0]),
    .pending_1(u_issue.pending_reg[1])
);
/* verilator lint_on DECLFILENAME */
