// Read issue scoreboard proof harness

`include "nrv_defs.vh"

module nrv_issue_props (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   s_load_valid,
    input wire                   s_load_ready,
    input wire [`NRV_RING_W-1:0] s_load_ring,
    input wire                   ib_valid,
    input wire [ `NRV_CBP_W-1:0] ib_params,
    input wire                   abort_valid,
    input wire [`NRV_RING_W-1:0] abort_ring,
    input wire                   pool_req_ready,
    input wire                   pool_grant_valid,
    input wire                   pool_grant,
    input wire [            1:0] slot_free,
    input wire [            1:0] hd_busy,
    input wire                   parity_any,
    input wire                   changed_valid,
    input wire                   changed_slot,
    input wire                   changed_iter,
    input wire                   dec_valid,
    input wire                   dec_slot,
    input wire [`NRV_ITER_W-1:0] dec_iter,
    input wire                   write_empty,
    input wire                   wm1_valid,
    input wire [            5:0] wm1_qslot,
    input wire                   w_valid,
    input wire                   w_slot,
    input wire [            6:0] w_col,
    input wire                   min_written,
    input wire                   min_written_slot,
    input wire [            5:0] min_written_row,
    input wire                   watch_slot,
    input wire [            6:0] watch_col
);

  localparam COLS = 68;
  localparam [8:0] EDGES_BG1 = 9'd13;
  localparam [8:0] EDGES_BG2 = 9'd5;

  `include "nrv_props_env.vh"

  // Block control
  wire run;
  wire pf_start;
  wire pf_stop;
  wire block_start;
  wire start_slot;
  wire finish;
  wire cur_slot;
  wire cur_bg2;
  wire [`NRV_ZC_W-1:0] cur_zc;
  wire [2:0] cur_ils;
  wire cur_abort;
  wire [`NRV_ITER_W-1:0] allowed;
  wire [`NRV_ITER_W-1:0] decided;
  wire r0_valid;
  wire r0_fire;
  wire r0_first;
  wire r0_iter_first;
  wire r0_iter_last;
  wire [`NRV_ITER_W-1:0] eff_iter;
  wire [`NRV_ITER_W-1:0] rd_iter;
  wire ib_last_read;
  wire read_empty;
  wire parity_valid;
  wire parity_slot;
  wire parity_iter;

  /* verilator lint_off PINCONNECTEMPTY */
  nrv_sched_block u_block (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_load_valid    (s_load_valid),
      .s_load_ready    (s_load_ready),
      .s_load_ring     (s_load_ring),
      .ib_valid        (ib_valid),
      .ib_params       (ib_params),
      .ib_release      (),
      .abort_valid     (abort_valid),
      .abort_ring      (abort_ring),
      .pool_req_valid  (pool_req_valid),
      .pool_req_ready  (pool_req_ready),
      .pool_req_tag    (),
      .pool_grant_valid(pool_grant_valid),
      .pool_grant      (pool_grant),
      .done_valid      (),
      .done_tag        (),
      .done_iters      (),
      .done_converged  (),
      .slot_free       (slot_free),
      .hd_busy         (hd_busy),
      .hd_commit_valid (),
      .hd_commit_slot  (),
      .hd_commit_result(),
      .hd_commit_kprime(),
      .hd_commit_zc    (),
      .r0_valid        (r0_valid),
      .r0_fire         (r0_fire),
      .r0_first        (r0_first),
      .r0_iter_first   (r0_iter_first),
      .r0_iter_last    (r0_iter_last),
      .eff_iter        (eff_iter),
      .rd_iter         (rd_iter),
      .ib_last_read    (ib_last_read),
      .read_empty      (read_empty),
      .run             (run),
      .pf_start        (pf_start),
      .pf_stop         (pf_stop),
      .block_start     (block_start),
      .start_slot      (start_slot),
      .finish          (finish),
      .cur_slot        (cur_slot),
      .cur_bg2         (cur_bg2),
      .cur_zc          (cur_zc),
      .cur_ils         (cur_ils),
      .cur_abort       (cur_abort),
      .allowed         (allowed),
      .decided         (decided),
      .slot_offsets    (),
      .parity_valid    (parity_valid),
      .parity_slot     (parity_slot),
      .parity_iter     (parity_iter),
      .parity_any      (parity_any),
      .changed_valid   (changed_valid),
      .changed_slot    (changed_slot),
      .changed_iter    (changed_iter),
      .dec_valid       (dec_valid),
      .dec_slot        (dec_slot),
      .dec_iter        (dec_iter),
      .write_empty     (write_empty)
  );

  // Reduced read schedule
  wire [8:0] rom_index;
  wire [8:0] rom_edge;
  wire [6:0] rom_col;
  wire [5:0] rom_row;
  wire [4:0] rom_pos;
  wire rom_first;
  wire rom_last;
  wire rom_first_read;
  wire [8:0] rom_prev_edge;

  nrv_sched_rom u_rom (
      .rd_bg2       (cur_bg2),
      .rd_index     (rom_index),
      .rd_edge      (rom_edge),
      .rd_col       (rom_col),
      .rd_row       (rom_row),
      .rd_pos       (rom_pos),
      .rd_first     (rom_first),
      .rd_last      (rom_last),
      .rd_first_read(rom_first_read),
      .rd_prev_edge (rom_prev_edge),
      .wr_bg2       (1'b0),
      .wr_index     (9'd0),
      .wr_pos       (),
      .wr_last      ()
  );

  // Write-back stage one cycle behind the formed write, emptied at a block finish
  reg wb_valid_reg;
  reg wb_slot_reg;
  reg [6:0] wb_col_reg;

  always @(posedge clk) begin
    if (!rst_n) wb_valid_reg <= 1'b0;
    else wb_valid_reg <= w_valid && !finish;
    wb_slot_reg <= w_slot;
    wb_col_reg  <= w_col;
  end

  wire r0_from_ib;
  wire r0_fwd_new;
  wire r0_fwd_old;

  nrv_sched_issue #(
      .EDGES_BG1(EDGES_BG1),
      .EDGES_BG2(EDGES_BG2)
  ) u_issue (
      .clk             (clk),
      .rst_n           (rst_n),
      .run             (run),
      .pf_start        (pf_start),
      .pf_stop         (pf_stop),
      .block_start     (block_start),
      .start_slot      (start_slot),
      .finish          (finish),
      .cur_slot        (cur_slot),
      .cur_bg2         (cur_bg2),
      .cur_zc          (cur_zc),
      .cur_ils         (cur_ils),
      .cur_abort       (cur_abort),
      .allowed         (allowed),
      .decided         (decided),
      .r0_valid        (r0_valid),
      .r0_fire         (r0_fire),
      .r0_first        (r0_first),
      .r0_iter_first   (r0_iter_first),
      .r0_iter_last    (r0_iter_last),
      .eff_iter        (eff_iter),
      .rd_iter         (rd_iter),
      .ib_last_read    (ib_last_read),
      .read_empty      (read_empty),
      .parity_valid    (parity_valid),
      .parity_slot     (parity_slot),
      .parity_iter     (parity_iter),
      .rom_index       (rom_index),
      .rom_edge        (rom_edge),
      .rom_col         (rom_col),
      .rom_row         (rom_row),
      .rom_pos         (rom_pos),
      .rom_first       (rom_first),
      .rom_last        (rom_last),
      .rom_first_read  (rom_first_read),
      .rom_prev_edge   (rom_prev_edge),
      .wm1_valid       (wm1_valid),
      .wm1_qslot       (wm1_qslot),
      .w_valid         (w_valid),
      .w_slot          (w_slot),
      .w_col           (w_col),
      .wb_valid_now    (wb_valid_reg),
      .wb_slot         (wb_slot_reg),
      .wb_col_now      (wb_col_reg),
      .min_written     (min_written),
      .min_written_slot(min_written_slot),
      .min_written_row (min_written_row),
      .layer_push      (),
      .layer_base      (),
      .layer_start     (),
      .layer_fin       (),
      .side_wr_en      (),
      .side_wr_slot    (),
      .side_wr_col     (),
      .side_wr_vmod    (),
      .side_wr_edge    (),
      .side_wr_sys     (),
      .layer_final     (),
      .min_capture     (),
      .min_capture_row (),
      .min_capture_slot(),
      .min_capture_fin (),
      .min_rd_now      (),
      .min_rd_row      (),
      .ib_rd_en        (),
      .ib_rd_col       (),
      .p_rd_en         (),
      .p_rd_col        (),
      .sign_rd_en      (),
      .sign_rd_edge    (),
      .r0_from_ib      (r0_from_ib),
      .r0_fwd_new      (r0_fwd_new),
      .r0_fwd_old      (r0_fwd_old),
      .r0_zc           (),
      .r0_shift        (),
      .r0_old_load     (),
      .r0_old_zero     (),
      .r1_pos          (),
      .r4_valid        (),
      .r4_first        (),
      .r4_last         (),
      .r4_slot         (),
      .r4_pos          (),
      .r4_fin_sel      (),
      .r5_valid        (),
      .r5_qslot        ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Issue internals
  wire [6:0] read_col = u_issue.r0_col;
  wire read_stall = u_issue.sb_stall;
  wire [COLS-1:0] pending_0 = u_issue.pending_reg[0];
  wire [COLS-1:0] pending_1 = u_issue.pending_reg[1];
  wire [COLS-1:0] pending_watch = watch_slot ? pending_1 : pending_0;

  // Own count of watched reads not yet written, emptied where the scheduler empties the slot
  wire read_hit = r0_fire && (cur_slot == watch_slot) && (read_col == watch_col);
  wire write_hit = w_valid && (w_slot == watch_slot) && (w_col == watch_col);
  wire flush_hit = (finish && (cur_slot == watch_slot)) || (block_start && (start_slot == watch_slot));
  reg [1:0] outstanding_reg;
  wire [1:0] outstanding_next = flush_hit ? 2'd0 :
      outstanding_reg - {1'b0, write_hit} + {1'b0, read_hit};

  always @(posedge clk) begin
    if (!rst_n) outstanding_reg <= 2'd0;
    else outstanding_reg <= outstanding_next;
  end

  // A write is formed only for a read still waiting for it. The whole-scheduler proof and the
  // simulation checker show this of the write pipeline, which is cut away here.
  always @* if (!init_reg && write_hit) assume (outstanding_reg != 2'd0);


  // Strengthening invariants, each checked as an assertion below

  // Edges in flight: the pipeline, the queue and the issue stage, oldest first
  localparam PIPE_STAGES = 6;
  localparam QUEUE_DEPTH = 8;
  localparam ITEMS = 1 + QUEUE_DEPTH + PIPE_STAGES;
  localparam MAX_EDGES = 13;
  localparam TABLE_LSB = 2 * `NRV_SHIFT_W;
  localparam F_FIRST_READ = 0;
  localparam F_COL = 14;
  localparam F_INDEX = 30;

  wire [8:0] edges = cur_bg2 ? EDGES_BG2 : EDGES_BG1;
  wire [ITEMS-1:0] item_valid;
  wire [8:0] item_index[0:ITEMS-1];
  wire [6:0] item_col[0:ITEMS-1];
  wire [ITEMS-1:0] item_first_read;
  wire [ITEMS-1:0] item_table_ok;
  wire [ITEMS-1:0] item_order_ok;
  wire [3:0] item_offset[0:ITEMS-1];
  wire [MAX_EDGES-1:0] index_has_watch;

  // Next index to issue
  wire [8:0] next_raw = u_issue.pf_index_reg + {edges, 1'b0} - {5'd0, u_issue.pf_count_reg};
  wire [8:0] next_index = (next_raw >= {edges, 1'b0}) ? next_raw - {edges, 1'b0} :
      (next_raw >= edges) ? next_raw - edges : next_raw;

  // Issue stage
  assign item_valid[0] = u_issue.r0_valid_reg;
  assign item_index[0] = u_issue.r0_item_reg[TABLE_LSB+F_INDEX+:9];
  assign item_col[0] = u_issue.r0_item_reg[TABLE_LSB+F_COL+:7];
  assign item_first_read[0] = u_issue.r0_item_reg[TABLE_LSB+F_FIRST_READ];
  assign item_offset[0] = 4'd0;

  genvar item;
  generate
    for (item = 0; item < QUEUE_DEPTH; item = item + 1) begin : g_queue
      wire [2:0] entry = u_issue.queue_rd_reg + item;
      assign item_valid[1+item] = (item < u_issue.queue_used_reg);
      assign item_index[1+item] = u_issue.queue_reg[entry][TABLE_LSB+F_INDEX+:9];
      assign item_col[1+item] = u_issue.queue_reg[entry][TABLE_LSB+F_COL+:7];
      assign item_first_read[1+item] = u_issue.queue_reg[entry][TABLE_LSB+F_FIRST_READ];
      assign item_offset[1+item] = {3'd0, u_issue.r0_valid_reg} + item;
    end

    for (item = 0; item < PIPE_STAGES; item = item + 1) begin : g_pipe
      localparam STAGE = PIPE_STAGES - 1 - item;
      wire [PIPE_STAGES-1:0] older = u_issue.pipe_valid_reg >> (STAGE + 1);
      reg [3:0] older_count;
      integer bit_index;
      always @* begin
        older_count = 4'd0;
        for (bit_index = 0; bit_index < PIPE_STAGES; bit_index = bit_index + 1) begin
          older_count = older_count + {3'd0, older[bit_index]};
        end
      end
      assign item_valid[1+QUEUE_DEPTH+item] = u_issue.pipe_valid_reg[STAGE];
      assign item_index[1+QUEUE_DEPTH+item] = u_issue.pipe_item_reg[STAGE][F_INDEX+:9];
      assign item_col[1+QUEUE_DEPTH+item] = u_issue.pipe_item_reg[STAGE][F_COL+:7];
      assign item_first_read[1+QUEUE_DEPTH+item] = u_issue.pipe_item_reg[STAGE][F_FIRST_READ];
      assign item_offset[1+QUEUE_DEPTH+item] = {3'd0, u_issue.r0_valid_reg} + u_issue.queue_used_reg +
          older_count;
    end

    // Every edge in flight holds its own table entry and follows the one before it
    for (item = 0; item < ITEMS; item = item + 1) begin : g_item
      wire [6:0] table_col;
      wire table_first_read;
      wire [8:0] expected_raw = next_index + {5'd0, item_offset[item]};
      wire [8:0] expected = (expected_raw >= {edges, 1'b0}) ? expected_raw - {edges, 1'b0} :
          (expected_raw >= edges) ? expected_raw - edges : expected_raw;

      /* verilator lint_off PINCONNECTEMPTY */
      nrv_sched_rom u_item_rom (
          .rd_bg2       (cur_bg2),
          .rd_index     (item_index[item]),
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
          .wr_last      ()
      );
      /* verilator lint_on PINCONNECTEMPTY */

      assign item_table_ok[item] = (item_col[item] == table_col) &&
          (item_first_read[item] == table_first_read) && (item_index[item] < edges);
      assign item_order_ok[item] = (item_index[item] == expected);
    end

    for (item = 0; item < MAX_EDGES; item = item + 1) begin : g_index
      wire [6:0] table_col;

      /* verilator lint_off PINCONNECTEMPTY */
      nrv_sched_rom u_index_rom (
          .rd_bg2       (cur_bg2),
          .rd_index     (item[8:0]),
          .rd_edge      (),
          .rd_col       (table_col),
          .rd_row       (),
          .rd_pos       (),
          .rd_first     (),
          .rd_last      (),
          .rd_first_read(),
          .rd_prev_edge (),
          .wr_bg2       (1'b0),
          .wr_index     (9'd0),
          .wr_pos       (),
          .wr_last      ()
      );
      /* verilator lint_on PINCONNECTEMPTY */

      assign index_has_watch[item] = (item < edges) && (table_col == watch_col);
    end
  endgenerate

  // Edges in flight, and the next index to issue
  reg [4:0] flight_count;
  integer flight_index;
  always @* begin
    flight_count = 5'd0;
    for (flight_index = 0; flight_index < ITEMS; flight_index = flight_index + 1) begin
      flight_count = flight_count + {4'd0, item_valid[flight_index]};
    end
  end

  wire first_iteration = (u_issue.rd_iter_reg == 5'd0) || ((u_issue.rd_iter_reg == 5'd1) && (next_index != 9'd0));
  wire [MAX_EDGES-1:0] index_issued;

  generate
    for (item = 0; item < MAX_EDGES; item = item + 1) begin : g_issued
      assign index_issued[item] = (item < next_index);
    end
  endgenerate

  wire watch_read_yet = |(index_has_watch & index_issued);
  wire reading = (u_block.state_reg != 3'd0) && (u_block.state_reg != 3'd5);

  // Read one cycle after issue, and the write-back stage before it. A block finish empties the
  // read pipeline, so a read issued in that cycle goes no further.
  reg read1_valid_reg;
  reg read1_from_ib_reg;
  reg read1_slot_reg;
  reg [6:0] read1_col_reg;
  reg r1_from_ib_reg;
  reg r1_fwd_new_reg;
  reg r1_fwd_old_reg;
  reg wb_past_valid_reg;
  reg wb_past_slot_reg;
  reg [6:0] wb_past_col_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read1_valid_reg   <= 1'b0;
      wb_past_valid_reg <= 1'b0;
    end else begin
      read1_valid_reg   <= r0_fire && !finish;
      wb_past_valid_reg <= wb_valid_reg;
    end
    read1_from_ib_reg <= r0_from_ib;
    read1_slot_reg    <= cur_slot;
    read1_col_reg     <= read_col;
    r1_from_ib_reg    <= r0_from_ib;
    r1_fwd_new_reg    <= r0_fwd_new;
    r1_fwd_old_reg    <= r0_fwd_old;
    wb_past_slot_reg  <= wb_slot_reg;
    wb_past_col_reg   <= wb_col_reg;
  end

  wire wb_now_match = wb_valid_reg && (wb_slot_reg == read1_slot_reg) && (wb_col_reg == read1_col_reg);
  wire wb_past_match = wb_past_valid_reg && (wb_past_slot_reg == read1_slot_reg) &&
      (wb_past_col_reg == read1_col_reg);
  wire read1_posterior = read1_valid_reg && !read1_from_ib_reg;

  always @(posedge clk) begin
    if (!init_reg && rst_n) begin
      // Read after write, per slot and column
      assert (outstanding_reg <= 2'd1);
      assert (pending_watch[watch_col] == (outstanding_reg != 2'd0));
      if (read_hit && r0_from_ib) assert (outstanding_reg == 2'd0);
      if (read_hit && !r0_from_ib) assert ((outstanding_reg == 2'd0) || write_hit);
      if (r0_valid && read_stall && (cur_slot == watch_slot) && (read_col == watch_col)) begin
        assert (outstanding_reg == 2'd1);
      end


      // Edges in flight hold consecutive schedule entries
      assert (flight_count == {1'b0, u_issue.pf_count_reg});
      assert (u_issue.queue_used_reg <= QUEUE_DEPTH);
      assert (u_issue.queue_wr_reg == u_issue.queue_rd_reg + u_issue.queue_used_reg[2:0]);
      assert ((item_valid & ~item_table_ok) == {ITEMS{1'b0}});
      assert ((item_valid & ~item_order_ok) == {ITEMS{1'b0}});
      if (!u_issue.pf_run_reg) assert (u_issue.pf_count_reg == 4'd0);
      if (u_issue.queue_used_reg != 4'd0) assert (u_issue.r0_valid_reg);
      assert (u_issue.pf_index_reg < edges);
      assert (u_issue.rd_iter_reg <= allowed);
      if ((u_block.state_reg == 3'd3) || (u_block.state_reg == 3'd4)) begin
        assert (u_block.allowed_reg < u_block.cur_cap_reg);
      end

      // Nothing has issued before the first read of a block
      if (reading && (u_issue.rd_iter_reg == 5'd0)) assert (next_index == 9'd0);

      // A column not yet read in iteration 1 of the running block has no mark
      if (reading && first_iteration && (cur_slot == watch_slot) && !watch_read_yet) begin
        assert (outstanding_reg == 2'd0);
      end

      // Forwarded posterior of the read's own slot and column
      if (read1_valid_reg && read1_from_ib_reg) assert (r1_from_ib_reg);
      if (read1_posterior && r1_fwd_new_reg) assert (wb_now_match);
      if (read1_posterior && r1_fwd_old_reg && !r1_fwd_new_reg) assert (wb_past_match);
      if (read1_posterior && wb_now_match) assert (r1_fwd_new_reg);
      if (read1_posterior && wb_past_match && !wb_now_match) assert (r1_fwd_old_reg);
    end
  end

endmodule
