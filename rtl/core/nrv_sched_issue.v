// Decoder read issue and column scoreboard

`include "nrv_defs.vh"

module nrv_sched_issue #(
    parameter [8:0] EDGES_BG1 = 9'd316,
    parameter [8:0] EDGES_BG2 = 9'd197,
    // Copies of the memory read and Q-buffer write controls per half, one per group of macros
    parameter POST_COPIES = 1,
    parameter QBUF_COPIES = 1,
    parameter IB_COPIES = 1,
    parameter SIGN_COPIES = 1
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // Stream control
    input  wire                       stream_run,
    input  wire                       pf_start,
    input  wire                       pf_stop,
    input  wire                       stop_req,
    input  wire                       cur_bg2,
    input  wire [      `NRV_ZC_W-1:0] cur_zc,
    input  wire [                2:0] cur_ils,
    input  wire                       cur_tag,
    input  wire                       prop_go,
    input  wire [                1:0] prop_en,
    input  wire [                1:0] prop_join,
    input  wire [                1:0] prop_slot,
    input  wire [  2*`NRV_ITER_W-1:0] prop_iter,
    input  wire [                1:0] prop_tent,
    input  wire [                1:0] block_start,
    input  wire [                1:0] start_slot,
    input  wire [               19:0] slot_thr,
    output wire                       pass_fire,
    output wire                       pass_active,
    output wire [                1:0] pass_en,
    output wire [                1:0] pass_slot,
    output wire                       mid_layer,
    output wire [                1:0] tag_busy,
    output wire [                3:0] slot_quiet,
    output wire [                1:0] parity_valid,
    output wire [                1:0] parity_slot,
    output wire [                1:0] parity_iter,
    output wire [                1:0] ib_last_read,
    output wire [                1:0] ib_last_slot,
    // Skipped layer processings per half, and layers left out of the stream
    output wire [                1:0] skip_valid,
    output wire [                3:0] skip_count,
    output wire [                1:0] skip_slot,
    output wire [                1:0] skip_iter,
    output wire                       left_out,
    // Input buffers
    input  wire [                1:0] ib_valid,
    input  wire [                1:0] ib_release,
    // Schedule table, read order
    output wire [                8:0] rom_index,
    input  wire [                8:0] rom_edge,
    input  wire [                6:0] rom_col,
    input  wire [                5:0] rom_row,
    input  wire [                4:0] rom_pos,
    input  wire                       rom_first,
    input  wire                       rom_last,
    input  wire                       rom_first_read,
    input  wire [                8:0] rom_prev_edge,
    // Schedule table, layer order
    output wire [                5:0] ly_pos,
    input  wire [                8:0] ly_start,
    input  wire [                4:0] ly_degree,
    input  wire [                5:0] ly_row,
    // Write side
    input  wire                       wm1_valid,
    input  wire [                5:0] wm1_qslot,
    input  wire                       w_valid,
    input  wire                       w_tag,
    input  wire [                6:0] w_col,
    input  wire [                1:0] w_en,
    input  wire [   `NRV_SHIFT_W-1:0] w_vmod,
    input  wire [                1:0] w_slot,
    input  wire                       wb_valid_now,
    input  wire [                6:0] wb_col_now,
    input  wire [                1:0] wb_en,
    input  wire [                1:0] wb_slot,
    input  wire                       min_written,
    input  wire [                1:0] min_written_en,
    input  wire [                1:0] min_written_slot,
    input  wire [                5:0] min_written_row,
    input  wire                       wstart_valid,
    input  wire [                5:0] wstart_row,
    input  wire [                1:0] wstart_wen,
    input  wire                       pass_end,
    input  wire                       state_hold,
    input  wire                       retire_valid,
    input  wire [                1:0] retire_en,
    input  wire [                1:0] retire_slot,
    output wire                       layer_push,
    output wire [                5:0] layer_base,
    output wire [                8:0] layer_start,
    output wire                       layer_fin,
    output wire                       layer_iter_last,
    output wire [                1:0] layer_en,
    output wire [                1:0] layer_skip,
    output wire [                1:0] layer_slot,
    output wire [  2*`NRV_ITER_W-1:0] layer_iter,
    output wire                       layer_tent,
    output wire [                5:0] layer_row,
    output wire                       side_wr_en,
    output wire [                5:0] side_wr_slot,
    output wire [                6:0] side_wr_col,
    output wire [   `NRV_SHIFT_W-1:0] side_wr_vmod,
    output wire [                8:0] side_wr_edge,
    output wire                       side_wr_sys,
    output wire                       layer_final,
    output wire                       min_rd_now,
    output wire [                5:0] min_rd_row,
    // Datapath read issue, the copies of half B above those of half A
    output wire [    2*IB_COPIES-1:0] ib_rd_en,
    output wire [  2*IB_COPIES*7-1:0] ib_rd_col,
    output wire [  2*POST_COPIES-1:0] p_rd_en,
    output wire [2*POST_COPIES*7-1:0] p_rd_col,
    output wire [  2*SIGN_COPIES-1:0] sign_rd_en,
    output wire [2*SIGN_COPIES*9-1:0] sign_rd_edge,
    output wire [                1:0] r0_from_ib,
    output wire [                1:0] r0_fwd_new,
    output wire [                1:0] r0_fwd_old,
    output wire [      `NRV_ZC_W-1:0] r0_zc,
    output wire [ 2*`NRV_SHIFT_W-1:0] r0_shift,
    output wire                       r0_old_load,
    output wire [                1:0] r0_old_zero,
    output wire [                4:0] r1_pos,
    output wire [                5:0] r1_row,
    output wire                       r1_bg2,
    output wire [                1:0] r1_slot,
    output wire [                1:0] r1_en,
    output wire                       r4_valid,
    output wire                       r4_first,
    output wire                       r4_last,
    output wire                       r4_deg1,
    output wire [                4:0] r4_pos,
    output wire                       r4_fin_sel,
    output wire                       r5_valid,
    output wire [                5:0] r5_qslot,
    output wire [  2*QBUF_COPIES-1:0] qbuf_wr_en,
    output wire [2*QBUF_COPIES*6-1:0] qbuf_wr_slot,
    input  wire [                1:0] r6_parity_any,
    input  wire [                1:0] r6_low_any
);

  localparam ITER_W = `NRV_ITER_W;
  localparam SH_W = `NRV_SHIFT_W;
  localparam COLS = 68;
  localparam LAYERS = 46;
  localparam SYS_BG1 = 7'd22;
  localparam SYS_BG2 = 7'd10;
  localparam QSLOTS = 64;
  localparam PIPE_STAGES = 6;
  localparam QUEUE_DEPTH = 8;
  localparam [3:0] EDGES_AHEAD = 4'd8;
  localparam signed [8:0] STATE_WRITES_LEFT = 9'sd5;
  localparam SKIP_W = `NRV_SKIP_W;
  localparam [5:0] CORE_ROWS = 6'd4;
  localparam [6:0] DEG1_OFFSET_BG1 = 7'd22;
  localparam [6:0] DEG1_OFFSET_BG2 = 7'd10;
  localparam LAYER_RECORDS = 4;

  wire [8:0] edges_per_iter = cur_bg2 ? EDGES_BG2 : EDGES_BG1;

  // Edge fields of the prefetch pipeline, the queue and the issue stage
  localparam F_DELTA = 0;
  localparam F_VMOD = F_DELTA + SH_W;
  localparam F_FIRST_READ = F_VMOD + SH_W;
  localparam F_LAST = F_FIRST_READ + 1;
  localparam F_FIRST = F_LAST + 1;
  localparam F_POS = F_FIRST + 1;
  localparam F_ROW = F_POS + 5;
  localparam F_COL = F_ROW + 6;
  localparam F_EDGE = F_COL + 7;
  localparam F_INDEX = F_EDGE + 9;
  localparam ITEM_W = F_INDEX + 9;
  localparam TABLE_W = ITEM_W - 2 * SH_W;

  // Prefetch pipeline. It runs without stalls, and an edge that reaches its end while the issue
  // stage holds waits in the queue, so the issue decision drives only the issue stage, the queue
  // pointers and the count. The count allows one edge more than the pipeline holds, so the edge
  // after a long stall arrives in time.
  reg [8:0] pf_index_reg;
  reg pf_run_reg;
  reg [3:0] pf_count_reg;
  reg [PIPE_STAGES-1:0] pipe_valid_reg;
  reg [TABLE_W-1:0] pipe_item_reg[0:PIPE_STAGES-1];
  reg [8:0] pipe_prev_reg;
  reg [ITEM_W-1:0] queue_reg[0:QUEUE_DEPTH-1];
  reg [2:0] queue_wr_reg;
  reg [2:0] queue_rd_reg;
  reg [3:0] queue_used_reg;
  reg r0_valid_reg;
  reg [ITEM_W-1:0] r0_item_reg;

  // Copies of the issue stage for the memory read ports and the side information
  reg [6:0] side_wr_col_reg;

  wire [SH_W-1:0] value_raw;
  wire [SH_W-1:0] prev_raw;
  wire [SH_W-1:0] pipe_vmod;
  wire [SH_W-1:0] pipe_delta;

  // Issue stage fields
  wire [8:0] r0_index = r0_item_reg[F_INDEX+:9];
  wire [8:0] r0_edge = r0_item_reg[F_EDGE+:9];
  wire [6:0] r0_col = r0_item_reg[F_COL+:7];
  wire [5:0] r0_row = r0_item_reg[F_ROW+:6];
  wire [4:0] r0_pos = r0_item_reg[F_POS+:5];
  wire r0_first = r0_item_reg[F_FIRST];
  wire r0_last = r0_item_reg[F_LAST];
  wire r0_first_read = r0_item_reg[F_FIRST_READ];
  wire [SH_W-1:0] r0_vmod = r0_item_reg[F_VMOD+:SH_W];
  // Shift difference in the fixed order, which the frame table must reproduce while no half
  // skips. Read only by the bound core checker.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SH_W-1:0] r0_delta = r0_item_reg[F_DELTA+:SH_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire r0_iter_first = (r0_index == 9'd0);
  wire r0_iter_last = (r0_index == edges_per_iter - 9'd1);

  // Stream iteration in progress, its halves and its code blocks
  reg pass_active_reg;
  reg mid_layer_reg;
  reg [1:0] pass_en_reg;
  reg [1:0] pass_first_reg;
  reg [1:0] pass_slot_reg;
  reg [2*ITER_W-1:0] pass_iter_reg;
  reg pass_tent_reg;
  reg [1:0] passes_open_reg;

  // Scoreboard per stream tag, layer-written flags per half and slot, and layers in flight
  reg [COLS-1:0] pending_reg[0:1];
  reg [1:0] tag_busy_reg;
  reg [LAYERS-1:0] written_reg[0:3];
  reg [3:0] flight_reg[0:3];

  // Q-buffer slots and the write backlog
  reg [QSLOTS-1:0] qvalid_reg;
  reg [5:0] alloc_reg;
  reg [7:0] pend_reg;
  reg [4:0] prev_degree_reg;
  reg fin_toggle_reg;

  // Read pipeline control, stages 1 to 6. The lane-wide controls of stages 1, 2 and 5 leave
  // here one stage early and are registered in the datapath, one copy per group of lanes.
  reg [6:1] rv_reg;
  reg [4:1] rfirst_reg;
  reg [6:1] rlast_reg;
  reg [2:1] riter_last_reg;
  reg [4:0] rpos_reg[1:4];
  reg [5:0] rqslot_reg[1:5];
  reg [4:1] rfin_reg;
  reg [5:0] rrow_reg[1:6];
  reg r1_bg2_reg;
  reg [1:0] ren_reg[1:6];
  reg [1:0] rslot_reg[1:6];
  reg [1:0] rpar_reg[1:6];
  reg [1:0] rjoin_reg[1:2];
  reg [4:1] rdeg1_reg;
  reg [1:0] rskip_reg[1:6];

  // Skip decision of the layer at the issue stage, held from its first edge
  reg [1:0] layer_skip_reg;

  // Prefetch position in the layer order, and stream iterations begun by prefetch and issue
  reg [5:0] pf_pos_reg;
  reg pf_at_first_reg;
  reg [1:0] pf_iters_reg;
  reg [1:0] issue_iters_reg;

  // Halves that read each layer record without skipping, until its write phase starts
  reg [1:0] rec_read_reg[0:LAYER_RECORDS-1];
  reg [1:0] rec_head_reg;
  reg [1:0] rec_tail_reg;

  // Minimum-memory writes, one cycle late for the history
  reg upd_valid_reg;
  reg [1:0] upd_en_reg;
  reg [1:0] upd_slot_reg;
  reg [5:0] upd_row_reg;

  // Skip events
  reg [1:0] skip_valid_reg;
  reg [3:0] skip_count_reg;
  reg [1:0] skip_slot_reg;
  reg [1:0] skip_iter_reg;
  reg left_out_reg;

  // Shift values of the edge and of the column's previous edge
  /* verilator lint_off PINCONNECTEMPTY */
  nrv_bg_rom u_value_rom (
      .bg2       (cur_bg2),
      .edge_index(pipe_item_reg[0][F_EDGE-2*SH_W+:9]),
      .ils       (cur_ils),
      .row       (),
      .col       (),
      .row_first (),
      .row_last  (),
      .shift     (value_raw)
  );

  nrv_bg_rom u_prev_rom (
      .bg2       (cur_bg2),
      .edge_index(pipe_prev_reg),
      .ils       (cur_ils),
      .row       (),
      .col       (),
      .row_first (),
      .row_last  (),
      .shift     (prev_raw)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Halves of the edge at the issue stage. The first edge of a stream iteration takes the offer
  // of the block control, every later one the state latched with the first.
  wire [1:0] en_now = r0_iter_first ? prop_en : pass_en_reg;
  wire [1:0] join_now = r0_iter_first ? prop_join : pass_first_reg;
  wire [1:0] slot_now = r0_iter_first ? prop_slot : pass_slot_reg;
  wire [2*ITER_W-1:0] iter_now = r0_iter_first ? prop_iter : pass_iter_reg;
  wire tent_now = r0_iter_first ? |(prop_en & prop_tent) : pass_tent_reg;

  // Skip decision of each half at the first edge of a layer, held for its later edges
  wire [1:0] skip_now;
  wire [1:0] skip_matters;
  wire [1:0] skip_pending;
  wire [1:0] r0_skip = r0_first ? skip_now : layer_skip_reg;
  wire r0_deg1 = (r0_row >= CORE_ROWS) &&
      (r0_col == {1'b0, r0_row} + (cur_bg2 ? DEG1_OFFSET_BG2 : DEG1_OFFSET_BG1));

  // Issue checks. Within a stream every read waits for the pending write of its column, whichever
  // half set the mark, and the marks of an older stream do not hold it.
  wire clear_hit = w_valid && (w_col == r0_col) && (w_tag == cur_tag);
  wire sb_stall = pending_reg[cur_tag][r0_col] && !clear_hit;
  wire q_stall = qvalid_reg[alloc_reg];
  wire signed [8:0] older_writes = $signed(
      {1'b0, pend_reg}
  ) - $signed(
      {4'd0, prev_degree_reg}
  ) - $signed(
      {4'd0, r0_pos}
  );
  // Hold a layer's last edge while more than five older writes remain, because its final state
  // overwrites the check-node set that those writes still use. The layer two before may also be a
  // first layer whose writes wait for a decision, and then the last edge waits until they start.
  wire state_stall = r0_last && ((older_writes > STATE_WRITES_LEFT) || state_hold);
  wire iter_stop = r0_iter_first && (!prop_go || (passes_open_reg == 2'd2));
  wire layer_stop = r0_first && stop_req;
  wire skip_hold;
  wire fire = r0_valid_reg && stream_run && !iter_stop && !layer_stop && !sb_stall && !q_stall &&
      !state_stall && !skip_hold;
  wire r0_load = !r0_valid_reg || fire;
  wire pf_reset = pf_start || pf_stop;

  assign min_rd_now = fire && r0_first;
  assign min_rd_row = r0_row;

  // Stream iteration state
  always @(posedge clk) begin
    if (!rst_n) begin
      pass_active_reg <= 1'b0;
      mid_layer_reg   <= 1'b0;
      pass_en_reg     <= 2'b00;
      pass_first_reg  <= 2'b00;
      pass_slot_reg   <= 2'b00;
      pass_iter_reg   <= {(2 * ITER_W) {1'b0}};
      pass_tent_reg   <= 1'b0;
      passes_open_reg <= 2'd0;
    end else begin
      if (pf_reset) begin
        pass_active_reg <= 1'b0;
        mid_layer_reg   <= 1'b0;
      end else if (fire) begin
        if (r0_iter_first) pass_active_reg <= 1'b1;
        if (r0_iter_last) pass_active_reg <= 1'b0;
        mid_layer_reg <= !r0_last;
      end
      if (fire && r0_iter_first) begin
        pass_en_reg    <= prop_en;
        pass_first_reg <= prop_join;
        pass_slot_reg  <= prop_slot;
        pass_iter_reg  <= prop_iter;
        pass_tent_reg  <= |(prop_en & prop_tent);
      end
      passes_open_reg <= passes_open_reg + {1'b0, fire && r0_iter_last} - {1'b0, pass_end};
    end
  end

  // Scoreboard marks per stream tag
  integer tag;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (tag = 0; tag < 2; tag = tag + 1) pending_reg[tag] <= {COLS{1'b0}};
      tag_busy_reg <= 2'b00;
    end else begin
      // Clear a mark when its write is formed, set it on the read
      if (w_valid) pending_reg[w_tag][w_col] <= 1'b0;
      if (fire) pending_reg[cur_tag][r0_col] <= 1'b1;
      for (tag = 0; tag < 2; tag = tag + 1) tag_busy_reg[tag] <= |pending_reg[tag];
    end
  end

  // Layer-written flags per half and slot, and layers in flight per half and slot. A code block
  // joins a slot only when no layer of the slot's previous code block is left in flight.
  integer index;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (index = 0; index < 4; index = index + 1) begin
        written_reg[index] <= {LAYERS{1'b0}};
        flight_reg[index]  <= 4'd0;
      end
    end else begin
      for (index = 0; index < 4; index = index + 1) begin
        if (min_written && min_written_en[index[1]] &&
            (min_written_slot[index[1]] == index[0])) begin
          written_reg[index][min_written_row] <= 1'b1;
        end
        if (block_start[index[1]] && (start_slot[index[1]] == index[0])) begin
          written_reg[index] <= {LAYERS{1'b0}};
        end
        flight_reg[index] <= flight_reg[index] +
            {3'd0, fire && r0_first && en_now[index[1]] && (slot_now[index[1]] == index[0])} -
            {3'd0, retire_valid && retire_en[index[1]] && (retire_slot[index[1]] == index[0])};
      end
    end
  end

  // Prefetch edges ahead of the issue stage
  wire leave_out;
  wire pf_wait;
  wire [8:0] ly_next = ly_start + {4'd0, ly_degree};
  wire produce = pf_run_reg && (pf_count_reg < EDGES_AHEAD) && !leave_out && !pf_wait;
  wire [ITEM_W-1:0] pipe_out = {pipe_item_reg[PIPE_STAGES-1], pipe_vmod, pipe_delta};
  wire pipe_out_valid = pipe_valid_reg[PIPE_STAGES-1];
  wire queue_empty = (queue_used_reg == 4'd0);
  wire queue_take = r0_load && !queue_empty;
  wire queue_put = pipe_out_valid && !(r0_load && queue_empty);

  always @(posedge clk) begin
    if (!rst_n) begin
      pf_index_reg   <= 9'd0;
      pf_run_reg     <= 1'b0;
      pf_count_reg   <= 4'd0;
      pipe_valid_reg <= {PIPE_STAGES{1'b0}};
      queue_wr_reg   <= 3'd0;
      queue_rd_reg   <= 3'd0;
      queue_used_reg <= 4'd0;
      r0_valid_reg   <= 1'b0;
    end else if (pf_reset) begin
      pf_index_reg   <= 9'd0;
      pf_run_reg     <= pf_start;
      pf_count_reg   <= 4'd0;
      pipe_valid_reg <= {PIPE_STAGES{1'b0}};
      queue_wr_reg   <= 3'd0;
      queue_rd_reg   <= 3'd0;
      queue_used_reg <= 4'd0;
      r0_valid_reg   <= 1'b0;
    end else begin
      if (produce) begin
        pf_index_reg <= (pf_index_reg == edges_per_iter - 9'd1) ? 9'd0 : pf_index_reg + 9'd1;
      end
      if (leave_out) pf_index_reg <= ly_next;
      pf_count_reg   <= pf_count_reg + {3'd0, produce} - {3'd0, fire};
      pipe_valid_reg <= {pipe_valid_reg[PIPE_STAGES-2:0], produce};
      if (queue_put) queue_wr_reg <= queue_wr_reg + 3'd1;
      if (queue_take) queue_rd_reg <= queue_rd_reg + 3'd1;
      queue_used_reg <= queue_used_reg + {3'd0, queue_put} - {3'd0, queue_take};
      if (r0_load) r0_valid_reg <= !queue_empty || pipe_out_valid;
    end
  end

  // Position of the prefetch in the layer order. The stream iterations that the prefetch and the
  // issue stage have begun are counted, so the prefetch knows when the issue stage has latched the
  // halves of its own stream iteration.
  wire pf_wrap = produce && (pf_index_reg == edges_per_iter - 9'd1);

  always @(posedge clk) begin
    if (!rst_n) begin
      pf_pos_reg      <= 6'd0;
      pf_at_first_reg <= 1'b1;
      pf_iters_reg    <= 2'd0;
      issue_iters_reg <= 2'd0;
    end else if (pf_reset) begin
      pf_pos_reg      <= 6'd0;
      pf_at_first_reg <= 1'b1;
      pf_iters_reg    <= 2'd0;
      issue_iters_reg <= 2'd0;
    end else begin
      if (leave_out) begin
        pf_pos_reg      <= pf_pos_reg + 6'd1;
        pf_at_first_reg <= 1'b1;
      end else if (produce) begin
        if (pf_wrap) pf_pos_reg <= 6'd0;
        else if (rom_last) pf_pos_reg <= pf_pos_reg + 6'd1;
        pf_at_first_reg <= rom_last;
      end
      pf_iters_reg    <= pf_iters_reg + {1'b0, pf_wrap};
      issue_iters_reg <= issue_iters_reg + {1'b0, fire && r0_iter_first};
    end
  end

  // Leave a layer out at its first edge when every half of the stream iteration skips it. The
  // first and the last layer are always issued, because they count the iteration and carry its
  // decision. A layer left out costs the prefetch one cycle.
  //
  // The test takes the halves latched by the first edge of the stream iteration. Before that edge
  // has issued, the prefetch waits at a layer that the offered halves would all skip, because a
  // short first layer (6 edges on BG2) is otherwise always issued before the halves are latched.
  // The offer never lets a half skip at skip_thr 0, so the wait never acts there.
  wire [1:0] out_ok;
  wire pf_pass = (issue_iters_reg - pf_iters_reg) == 2'd1;
  wire pf_ahead = issue_iters_reg == pf_iters_reg;
  wire [1:0] cand_en = pf_pass ? pass_en_reg : prop_en;
  wire ly_middle = (pf_pos_reg != 6'd0) && (ly_start == pf_index_reg) && (ly_next < edges_per_iter);
  wire leave_ok = pf_run_reg && !pf_reset && pf_at_first_reg && ly_middle && (cand_en != 2'b00) &&
      (&out_ok);

  assign leave_out = leave_ok && pf_pass;
  assign pf_wait = leave_ok && pf_ahead;

  // Table fields ride along with the shift calculation
  integer stage;
  always @(posedge clk) begin
    pipe_item_reg[0] <= {
      pf_index_reg, rom_edge, rom_col, rom_row, rom_pos, rom_first, rom_last, rom_first_read
    };
    pipe_prev_reg <= rom_prev_edge;
    for (stage = 1; stage < PIPE_STAGES; stage = stage + 1) begin
      pipe_item_reg[stage] <= pipe_item_reg[stage-1];
    end
  end

  // Queue and issue stage
  wire [ITEM_W-1:0] r0_item_next = queue_empty ? pipe_out : queue_reg[queue_rd_reg];

  always @(posedge clk) begin
    if (pipe_out_valid) queue_reg[queue_wr_reg] <= pipe_out;
  end

  // Keep the issue stage apart from its port copies, which synthesis would otherwise merge into
  // one register that drives both the issue logic and the macros
  (* keep *)
  always @(posedge clk) begin
    if (r0_load) r0_item_reg <= r0_item_next;
  end

  // Next issue stage state, for the read port copies
  wire r0_valid_next = pf_reset ? 1'b0 : r0_load ? (!queue_empty || pipe_out_valid) : r0_valid_reg;
  wire [ITEM_W-1:0] r0_hold_next = r0_load ? r0_item_next : r0_item_reg;

  // Register the read port copies. Each drives the macros of one memory only, and the keep
  // attribute stops synthesis from merging them with the issue stage.
  (* keep *)
  always @(posedge clk) begin
    if (r0_load) side_wr_col_reg <= r0_item_next[F_COL+:7];
  end

  // Register one read-port copy per group of macros in each half
  genvar copy;
  generate
    for (copy = 0; copy < 2 * SIGN_COPIES; copy = copy + 1) begin : g_sign_rd
      reg       en_reg;
      reg [8:0] edge_reg;

      (* keep *)
      always @(posedge clk) begin
        if (!rst_n) en_reg <= 1'b0;
        else en_reg <= r0_valid_next;
      end

      (* keep *)
      always @(posedge clk) begin
        if (r0_load) edge_reg <= r0_item_next[F_EDGE+:9];
      end

      assign sign_rd_en[copy] = en_reg;
      assign sign_rd_edge[copy*9+:9] = edge_reg;
    end

    for (copy = 0; copy < 2 * POST_COPIES; copy = copy + 1) begin : g_post_rd
      reg       en_reg;
      reg [6:0] col_reg;

      (* keep *)
      always @(posedge clk) begin
        if (!rst_n) en_reg <= 1'b0;
        else en_reg <= r0_valid_next;
      end

      (* keep *)
      always @(posedge clk) begin
        if (r0_load) col_reg <= r0_item_next[F_COL+:7];
      end

      assign p_rd_en[copy] = en_reg;
      assign p_rd_col[copy*7+:7] = col_reg;
    end

    // Read an input buffer on every first read while it holds a code block, which covers a code
    // block in its first iteration whatever its join
    for (copy = 0; copy < 2 * IB_COPIES; copy = copy + 1) begin : g_ib_rd
      localparam HALF = copy / IB_COPIES;

      reg       en_reg;
      reg [6:0] col_reg;

      (* keep *)
      always @(posedge clk) begin
        if (!rst_n) en_reg <= 1'b0;
        else
          en_reg <= r0_valid_next && r0_hold_next[F_FIRST_READ] && ib_valid[HALF] &&
              !ib_release[HALF];
      end

      (* keep *)
      always @(posedge clk) begin
        if (r0_load) col_reg <= r0_item_next[F_COL+:7];
      end

      assign ib_rd_en[copy] = en_reg;
      assign ib_rd_col[copy*7+:7] = col_reg;
    end
  endgenerate

  nrv_dec_shift_calc u_shift_calc (
      .clk       (clk),
      .zc        (cur_zc),
      .value     (value_raw),
      .prev_value(prev_raw),
      .value_mod (pipe_vmod),
      .delta     (pipe_delta)
  );

  // Read pipeline. It is cleared only by reset, because an edge of one half's code block that
  // has issued always runs to its write.
  integer rs;
  always @(posedge clk) begin
    if (!rst_n) begin
      rv_reg <= 6'd0;
    end else begin
      rv_reg <= {rv_reg[5:1], fire};
    end
  end

  always @(posedge clk) begin
    rfirst_reg     <= {rfirst_reg[3:1], r0_first};
    rlast_reg      <= {rlast_reg[5:1], r0_last};
    riter_last_reg <= {riter_last_reg[1], r0_iter_last};
    rfin_reg       <= {rfin_reg[3:1], fin_toggle_reg};
    rpos_reg[1]    <= r0_pos;
    rqslot_reg[1]  <= alloc_reg;
    rrow_reg[1]    <= r0_row;
    r1_bg2_reg     <= cur_bg2;
    ren_reg[1]     <= en_now;
    rslot_reg[1]   <= slot_now;
    rpar_reg[1]    <= {iter_now[ITER_W], iter_now[0]};
    rjoin_reg[1]   <= join_now;
    rjoin_reg[2]   <= rjoin_reg[1];
    rdeg1_reg      <= {rdeg1_reg[3:1], r0_deg1};
    rskip_reg[1]   <= r0_skip;
    for (rs = 2; rs <= 4; rs = rs + 1) rpos_reg[rs] <= rpos_reg[rs-1];
    for (rs = 2; rs <= 6; rs = rs + 1) rrow_reg[rs] <= rrow_reg[rs-1];
    for (rs = 2; rs <= 5; rs = rs + 1) rqslot_reg[rs] <= rqslot_reg[rs-1];
    for (rs = 2; rs <= 6; rs = rs + 1) begin
      ren_reg[rs]   <= ren_reg[rs-1];
      rslot_reg[rs] <= rslot_reg[rs-1];
      rpar_reg[rs]  <= rpar_reg[rs-1];
      rskip_reg[rs] <= rskip_reg[rs-1];
    end
  end

  // Register one Q-buffer write port copy per group of macros in each half, from the same next
  // state as r5
  generate
    for (copy = 0; copy < 2 * QBUF_COPIES; copy = copy + 1) begin : g_qbuf_wr
      reg       en_reg;
      reg [5:0] slot_reg;

      (* keep *)
      always @(posedge clk) begin
        if (!rst_n) en_reg <= 1'b0;
        else en_reg <= rv_reg[4];
      end

      (* keep *)
      always @(posedge clk) begin
        slot_reg <= rqslot_reg[4];
      end

      assign qbuf_wr_en[copy] = en_reg;
      assign qbuf_wr_slot[copy*6+:6] = slot_reg;
    end
  endgenerate

  // Q-buffer slots and the write backlog. The slot taken by a read is marked one cycle later
  // from the read pipeline, which keeps the issue decision off the 64 marks. The next read uses
  // the following slot, and a slot is never written back in the cycle after its read.
  always @(posedge clk) begin
    if (!rst_n) begin
      qvalid_reg      <= {QSLOTS{1'b0}};
      alloc_reg       <= 6'd0;
      pend_reg        <= 8'd0;
      prev_degree_reg <= 5'd0;
      fin_toggle_reg  <= 1'b0;
    end else begin
      if (wm1_valid) qvalid_reg[wm1_qslot] <= 1'b0;
      if (rv_reg[1]) qvalid_reg[rqslot_reg[1]] <= 1'b1;
      if (fire) alloc_reg <= alloc_reg + 6'd1;
      pend_reg <= pend_reg + {7'd0, fire} - {7'd0, wm1_valid};
      if (fire && r0_last) begin
        prev_degree_reg <= r0_pos + 5'd1;
        fin_toggle_reg  <= !fin_toggle_reg;
      end
    end
  end

  // Hold the first edge of a layer while a half that may skip it has the row's previous
  // processing still waiting for its history update
  assign skip_hold = r0_first && |(skip_matters & skip_pending);

  // Keep the decision of the first edge for the rest of the layer. It is loaded while the first
  // edge waits as well, off the fire path, because its last load is in the cycle the edge fires.
  always @(posedge clk) begin
    if (r0_first) layer_skip_reg <= skip_now;
  end

  // Halves that read each layer without skipping, popped as its write phase starts
  always @(posedge clk) begin
    if (!rst_n) begin
      rec_head_reg <= 2'd0;
      rec_tail_reg <= 2'd0;
    end else begin
      if (layer_push) rec_tail_reg <= rec_tail_reg + 2'd1;
      if (wstart_valid) rec_head_reg <= rec_head_reg + 2'd1;
    end
  end

  always @(posedge clk) begin
    if (layer_push) rec_read_reg[rec_tail_reg] <= en_now & ~r0_skip;
  end

  wire [1:0] rec_read = rec_read_reg[rec_head_reg];

  // Delay the history update one cycle behind the minimum-memory write. A write phase starts no
  // earlier than its layer's last edge reaches r4, so that write comes no earlier than the cycle in
  // which the settled result of the layer is captured at r6, and the delay puts the capture first.
  // The next processing of the row reads the same columns and waits for their writes, which
  // follow the minimum-memory write, so its own capture always comes after the update.
  always @(posedge clk) begin
    if (!rst_n) upd_valid_reg <= 1'b0;
    else upd_valid_reg <= min_written;
    upd_en_reg   <= min_written_en;
    upd_slot_reg <= min_written_slot;
    upd_row_reg  <= min_written_row;
  end

  // Settled history, pending rows and frame table of each half
  wire [2*SH_W-1:0] frame_delta;

  // Difference of two shifts modulo Zc
  function [SH_W-1:0] shift_mod;
    input [SH_W-1:0] shift;
    input [SH_W-1:0] frame;
    input [SH_W-1:0] zc;
    reg [SH_W:0] diff;
    begin
      diff = {1'b0, shift} - {1'b0, frame};
      shift_mod = diff[SH_W] ? diff[SH_W-1:0] + zc : diff[SH_W-1:0];
    end
  endfunction

  genvar half;
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_skip
      reg [LAYERS-1:0] hist_new_reg[0:1];
      reg [LAYERS-1:0] hist_old_reg[0:1];
      reg [LAYERS-1:0] settled_reg;
      reg [1:0] pending_count_reg[0:LAYERS-1];
      reg [SH_W-1:0] frame_reg[0:COLS-1];
      reg [SH_W-1:0] frame_r0_reg;
      reg frame_slot_reg;

      // Decision at the issue stage, from the code block of the edge
      wire [SKIP_W-1:0] thr_now = slot_now[half] ? slot_thr[(2*half+1)*SKIP_W+:SKIP_W] :
          slot_thr[2*half*SKIP_W+:SKIP_W];
      wire [ITER_W-1:0] iter_half = iter_now[half*ITER_W+:ITER_W];
      wire matters = en_now[half] && (thr_now != {SKIP_W{1'b0}}) && !iter_half[0] &&
          (iter_half >= 5'd4);

      assign skip_matters[half] = matters;
      assign skip_now[half] = matters && hist_new_reg[slot_now[half]][r0_row] &&
          hist_old_reg[slot_now[half]][r0_row];
      assign skip_pending[half] = pending_count_reg[r0_row] != 2'd0;

      // Prefetch test of the layer at the prefetch position, from the latched stream iteration
      // or, before its first edge has issued, from the offer
      wire cand_slot = pf_pass ? pass_slot_reg[half] : prop_slot[half];
      wire [ITER_W-1:0] cand_iter = pf_pass ? pass_iter_reg[half*ITER_W+:ITER_W] :
          prop_iter[half*ITER_W+:ITER_W];
      wire [SKIP_W-1:0] cand_thr = cand_slot ? slot_thr[(2*half+1)*SKIP_W+:SKIP_W] :
          slot_thr[2*half*SKIP_W+:SKIP_W];

      assign out_ok[half] = !cand_en[half] ||
          ((cand_thr != {SKIP_W{1'b0}}) && !cand_iter[0] && (cand_iter >= 5'd4) &&
          hist_new_reg[cand_slot][ly_row] && hist_old_reg[cand_slot][ly_row] &&
          (pending_count_reg[ly_row] == 2'd0));

      // Capture the settled result of a layer that the half read and did not skip
      wire capture = rv_reg[6] && rlast_reg[6] && ren_reg[6][half] && !rskip_reg[6][half];

      always @(posedge clk) begin
        if (capture) settled_reg[rrow_reg[6]] <= !r6_parity_any[half] && !r6_low_any[half];
      end

      // Shift the settled result into the history at the layer's enabled minimum-memory write
      integer slot;
      always @(posedge clk) begin
        if (!rst_n) begin
          for (slot = 0; slot < 2; slot = slot + 1) begin
            hist_new_reg[slot] <= {LAYERS{1'b0}};
            hist_old_reg[slot] <= {LAYERS{1'b0}};
          end
        end else begin
          for (slot = 0; slot < 2; slot = slot + 1) begin
            if (upd_valid_reg && upd_en_reg[half] && (upd_slot_reg[half] == slot[0])) begin
              hist_old_reg[slot][upd_row_reg] <= hist_new_reg[slot][upd_row_reg];
              hist_new_reg[slot][upd_row_reg] <= settled_reg[upd_row_reg];
            end
            if (block_start[half] && (start_slot[half] == slot[0])) begin
              hist_new_reg[slot] <= {LAYERS{1'b0}};
              hist_old_reg[slot] <= {LAYERS{1'b0}};
            end
          end
        end
      end

      // Count the processings of each row still waiting for their history update. A processing
      // whose write phase starts with the half's layer write enable off leaves the history as
      // it is and stops waiting there.
      wire pend_set = fire && r0_first && en_now[half] && !skip_now[half];
      wire pend_off = wstart_valid && rec_read[half] && !wstart_wen[half];
      wire pend_upd = upd_valid_reg && upd_en_reg[half];

      integer row;
      always @(posedge clk) begin
        if (!rst_n) begin
          for (row = 0; row < LAYERS; row = row + 1) pending_count_reg[row] <= 2'd0;
        end else begin
          for (row = 0; row < LAYERS; row = row + 1) begin
            pending_count_reg[row] <= pending_count_reg[row] +
                {1'b0, pend_set && (r0_row == row[5:0])} -
                {1'b0, pend_off && (wstart_row == row[5:0])} -
                {1'b0, pend_upd && (upd_row_reg == row[5:0])};
          end
        end
      end

      // Frame of every column, cleared as a code block joins with its first edge and written at
      // the w stage by that code block only, so the last writes of the previous code block cannot
      // land after the clear. A code block that starts as an aborted one never joins and leaves
      // the table to the code block that runs.
      wire frame_clear = fire && r0_iter_first && prop_join[half];
      wire frame_write = w_valid && w_en[half] && (w_slot[half] == frame_slot_reg);

      integer col;
      always @(posedge clk) begin
        if (!rst_n) begin
          frame_slot_reg <= 1'b0;
          for (col = 0; col < COLS; col = col + 1) frame_reg[col] <= {SH_W{1'b0}};
        end else if (frame_clear) begin
          frame_slot_reg <= prop_slot[half];
          for (col = 0; col < COLS; col = col + 1) frame_reg[col] <= {SH_W{1'b0}};
        end else if (frame_write) begin
          frame_reg[w_col] <= w_vmod;
        end
      end

      // Hold the table entry of the issue stage's column in a register that follows the table,
      // read as the stage loads and rewritten by a write to that column. This keeps the table
      // read out of the path to r0_shift, which leaves the unit.
      wire [6:0] next_col = r0_item_next[F_COL+:7];
      wire [SH_W-1:0] frame_load = (frame_write && (w_col == next_col)) ? w_vmod : frame_reg[next_col];
      wire [SH_W-1:0] frame_hold = (frame_write && (w_col == r0_col)) ? w_vmod : frame_r0_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          frame_r0_reg <= {SH_W{1'b0}};
        end else if (frame_clear) begin
          frame_r0_reg <= {SH_W{1'b0}};
        end else if (r0_load) begin
          frame_r0_reg <= frame_load;
        end else begin
          frame_r0_reg <= frame_hold;
        end
      end

      // Rotate by the own shift minus the frame, modulo Zc. A read in the cycle in which its
      // column's write is formed takes that write's frame, under the forwarding condition.
      wire frame_bypass = w_valid && (w_col == r0_col) && w_en[half] &&
          (w_slot[half] == slot_now[half]);
      wire [SH_W-1:0] held_delta = shift_mod(r0_vmod, frame_r0_reg, cur_zc[SH_W-1:0]);
      wire [SH_W-1:0] bypass_delta = shift_mod(r0_vmod, w_vmod, cur_zc[SH_W-1:0]);

      assign frame_delta[half*SH_W+:SH_W] = frame_bypass ? bypass_delta : held_delta;
    end
  endgenerate

  // Skip events, one cycle after the issue or the prefetch step
  wire [1:0] skip_issued = {2{fire && r0_first}} & skip_now;
  wire [1:0] skip_left = {2{leave_out}} & pass_en_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      skip_valid_reg <= 2'b00;
      left_out_reg   <= 1'b0;
    end else begin
      skip_valid_reg <= skip_issued | skip_left;
      left_out_reg   <= leave_out;
    end
    skip_count_reg <= {
      {1'b0, skip_issued[1]} + {1'b0, skip_left[1]}, {1'b0, skip_issued[0]} + {1'b0, skip_left[0]}
    };
    skip_slot_reg <= (skip_issued & slot_now) | (~skip_issued & pass_slot_reg);
    skip_iter_reg <= (skip_issued & {iter_now[ITER_W], iter_now[0]}) |
        (~skip_issued & {pass_iter_reg[ITER_W], pass_iter_reg[0]});
  end

  assign skip_valid = skip_valid_reg;
  assign skip_count = skip_count_reg;
  assign skip_slot = skip_slot_reg;
  assign skip_iter = skip_iter_reg;
  assign left_out = left_out_reg;
  assign ly_pos = pf_pos_reg;

  // Block control
  assign pass_fire = fire && r0_iter_first;
  assign pass_active = pass_active_reg;
  assign pass_en = pass_en_reg;
  assign pass_slot = pass_slot_reg;
  assign mid_layer = mid_layer_reg;
  assign tag_busy = tag_busy_reg;
  assign slot_quiet = {
    flight_reg[3] == 4'd0, flight_reg[2] == 4'd0, flight_reg[1] == 4'd0, flight_reg[0] == 4'd0
  };
  assign parity_valid = {2{rv_reg[6] && rlast_reg[6]}} & ren_reg[6] & ~rskip_reg[6];
  assign parity_slot = rslot_reg[6];
  assign parity_iter = rpar_reg[6];
  assign ib_last_read = {2{rv_reg[2] && riter_last_reg[2]}} & rjoin_reg[2];
  assign ib_last_slot = rslot_reg[2];

  // Write side
  assign rom_index = pf_index_reg;
  assign layer_push = fire && r0_last;
  assign layer_base = alloc_reg - {1'b0, r0_pos};
  assign layer_start = r0_index - {4'd0, r0_pos};
  assign layer_fin = fin_toggle_reg;
  assign layer_iter_last = r0_iter_last;
  assign layer_en = en_now;
  assign layer_skip = r0_skip;
  assign layer_slot = slot_now;
  assign layer_iter = iter_now;
  assign layer_tent = tent_now && (layer_start == 9'd0);
  assign layer_row = r0_row;
  // Write the side information of the free slot in every cycle, so the issue decision does not
  // drive the enables of the whole array. A slot is only read after the read that fills it.
  assign side_wr_en = !q_stall;
  assign side_wr_slot = alloc_reg;
  assign side_wr_col = side_wr_col_reg;
  assign side_wr_vmod = r0_vmod;
  assign side_wr_edge = r0_edge;
  assign side_wr_sys = (r0_col < (cur_bg2 ? SYS_BG2 : SYS_BG1));
  assign layer_final = rv_reg[4] && rlast_reg[4];

  // Lane-wide controls, one stage ahead of the lanes. A half whose code block is in its own first
  // iteration takes a first read from its input buffer with the edge's own shift, and forwards
  // only a posterior that its own code block wrote with the write enable on.
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_half
      wire from_ib = r0_first_read && join_now[half];
      wire fwd_new = w_valid && (w_col == r0_col) && w_en[half] && (w_slot[half] == slot_now[half]);
      wire fwd_old = wb_valid_now && (wb_col_now == r0_col) && wb_en[half] &&
          (wb_slot[half] == slot_now[half]);

      assign r0_from_ib[half] = from_ib;
      assign r0_fwd_new[half] = !from_ib && fwd_new;
      assign r0_fwd_old[half] = !from_ib && fwd_old;
      assign r0_shift[half*SH_W+:SH_W] = from_ib ? r0_vmod : frame_delta[half*SH_W+:SH_W];
      // The flags of a joining code block are cleared only as its first edge issues
      assign r0_old_zero[half] = !written_reg[{half[0], slot_now[half]}][r0_row] ||
          (r0_iter_first && join_now[half]);
    end
  endgenerate

  assign r0_zc = cur_zc;
  assign r0_old_load = fire && r0_first;
  assign r1_pos = rpos_reg[1];
  assign r1_row = rrow_reg[1];
  assign r1_bg2 = r1_bg2_reg;
  assign r1_slot = rslot_reg[1];
  assign r1_en = ren_reg[1];
  assign r4_valid = rv_reg[4];
  assign r4_first = rfirst_reg[4];
  assign r4_last = rlast_reg[4];
  assign r4_deg1 = rdeg1_reg[4];
  assign r4_pos = rpos_reg[4];
  assign r4_fin_sel = rfin_reg[4];
  assign r5_valid = rv_reg[5];
  assign r5_qslot = rqslot_reg[5];

endmodule
