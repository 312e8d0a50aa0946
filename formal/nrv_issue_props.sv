// Read issue scoreboard proof harness

`include "nrv_defs.vh"

module nrv_issue_props (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     load_valid,
    input wire                     load_half,
    input wire                     load_last,
    input wire                     load_bg2,
    input wire                     load_zc_sel,
    input wire                     load_ring,
    input wire                     load_et,
    input wire                     load_pool,
    input wire                     load_skip,
    input wire [              1:0] load_max_iter,
    input wire [              1:0] load_cap,
    input wire                     abort_valid,
    input wire                     abort_ring_sel,
    input wire [              1:0] pool_req_ready,
    input wire [              1:0] pool_grant_valid,
    input wire [              1:0] pool_grant,
    input wire [              3:0] slot_free,
    input wire [              3:0] hd_busy,
    input wire [              1:0] parity_any,
    input wire [              1:0] low_any,
    input wire [              1:0] changed_valid,
    input wire [              1:0] changed_slot,
    input wire [              1:0] changed_iter,
    input wire                     dec_valid,
    input wire [              1:0] dec_en,
    input wire [              1:0] dec_slot,
    input wire [2*`NRV_ITER_W-1:0] dec_iter,
    input wire                     write_idle,
    input wire                     state_hold,
    input wire                     wm1_valid,
    input wire [              5:0] wm1_qslot,
    input wire                     w_valid,
    input wire                     w_tag,
    input wire [              6:0] w_col,
    input wire [              1:0] w_en,
    input wire [              1:0] w_slot,
    input wire                     retire_valid,
    input wire [              1:0] retire_en,
    input wire [              1:0] retire_slot,
    input wire                     watch_tag,
    input wire [              6:0] watch_col
);

  localparam COLS = 68;
  localparam ITER_W = `NRV_ITER_W;
`ifdef NRV_FREE_SKIP
  localparam [8:0] EDGES_BG1 = 9'd17;
`else
  localparam [8:0] EDGES_BG1 = 9'd13;
`endif
  localparam [8:0] EDGES_BG2 = 9'd5;

  `include "nrv_props_env.vh"

  // Stream control and code blocks
  wire stream_run;
  wire stream_tag;
  wire cur_bg2;
  wire [`NRV_ZC_W-1:0] cur_zc;
  wire [2:0] cur_ils;
  wire pf_start;
  wire pf_stop;
  wire stop_req;
  wire prop_go;
  wire [1:0] prop_en;
  wire [1:0] prop_join;
  wire [1:0] prop_slot;
  wire [2*ITER_W-1:0] prop_iter;
  wire [1:0] prop_tent;
  wire [1:0] block_start;
  wire [1:0] start_slot;
  wire pass_fire;
  wire pass_active;
  wire [1:0] pass_en;
  wire [1:0] pass_slot;
  wire mid_layer;
  wire [1:0] tag_busy;
  wire [3:0] slot_quiet;
  wire [1:0] parity_valid;
  wire [1:0] parity_slot;
  wire [1:0] parity_iter;
  wire [1:0] ib_last_read;
  wire [1:0] ib_last_slot;
  wire [19:0] slot_thr;
  wire [1:0] skip_valid;
  wire [3:0] skip_count;
  wire [1:0] skip_slot;
  wire [1:0] skip_iter;

  /* verilator lint_off PINCONNECTEMPTY */
  nrv_sched_block u_block (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_load_valid    (load_valid),
      .s_load_ready    (s_load_ready),
      .s_load_half     (load_half),
      .s_load_last     (load_last),
      .s_load_ring     (load_params[`NRV_CBP_RING]),
      .ib_valid        (ib_valid),
      .ib_params       (ib_params),
      .ib_release      (ib_release),
      .abort_valid     (abort_valid),
      .abort_ring      (abort_ring),
      .pool_req_valid  (pool_req_valid),
      .pool_req_ready  (pool_req_ready),
      .pool_req_tag    (),
      .pool_req_iters  (),
      .pool_grant_valid(pool_grant_valid),
      .pool_grant      (pool_grant),
      .done_valid      (),
      .done_tag        (),
      .done_iters      (),
      .done_converged  (),
      .done_skipped    (),
      .slot_free       (slot_free),
      .hd_busy         (hd_busy),
      .hd_free         (),
      .hd_commit_valid (),
      .hd_commit_slot  (),
      .hd_commit_result(),
      .hd_commit_kprime(),
      .hd_commit_zc    (),
      .sched_idle      (),
      .pass_fire       (pass_fire),
      .pass_active     (pass_active),
      .pass_en         (pass_en),
      .pass_slot       (pass_slot),
      .mid_layer       (mid_layer),
      .tag_busy        (tag_busy),
      .slot_quiet      (slot_quiet),
      .stream_run      (stream_run),
      .stream_tag      (stream_tag),
      .cur_bg2         (cur_bg2),
      .cur_zc          (cur_zc),
      .cur_ils         (cur_ils),
      .pf_start        (pf_start),
      .pf_stop         (pf_stop),
      .stop_req        (stop_req),
      .prop_go         (prop_go),
      .prop_en         (prop_en),
      .prop_join       (prop_join),
      .prop_slot       (prop_slot),
      .prop_iter       (prop_iter),
      .prop_tent       (prop_tent),
      .block_start     (block_start),
      .start_slot      (start_slot),
      .slot_run        (),
      .slot_offsets    (),
      .slot_thr        (slot_thr),
      .slot_decided    (),
      .parity_valid    (parity_valid),
      .parity_slot     (parity_slot),
      .parity_iter     (parity_iter),
      .parity_any      (parity_any),
      .changed_valid   (changed_valid),
      .changed_slot    (changed_slot),
      .changed_iter    (changed_iter),
      .skip_valid      (skip_valid),
      .skip_count      (skip_count),
      .skip_slot       (skip_slot),
      .skip_iter       (skip_iter),
      .dec_valid       (dec_valid),
      .dec_en          (dec_en),
      .dec_slot        (dec_slot),
      .dec_iter        (dec_iter),
      .ib_last_read    (ib_last_read),
      .ib_last_slot    (ib_last_slot),
      .write_idle      (write_idle)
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
  wire [5:0] ly_pos;
  wire [8:0] ly_start;
  wire [4:0] ly_degree;
  wire [5:0] ly_row;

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
      .wr_last      (),
      .ly_bg2       (cur_bg2),
      .ly_pos       (ly_pos),
      .ly_start     (ly_start),
      .ly_degree    (ly_degree),
      .ly_row       (ly_row)
  );

  // Write-back stage one cycle behind the formed write
  reg wb_valid_reg;
  reg [6:0] wb_col_reg;
  reg [1:0] wb_en_reg;
  reg [1:0] wb_slot_reg;

  always @(posedge clk) begin
    if (!rst_n) wb_valid_reg <= 1'b0;
    else wb_valid_reg <= w_valid;
    wb_col_reg  <= w_col;
    wb_en_reg   <= w_en;
    wb_slot_reg <= w_slot;
  end

  wire [1:0] r0_from_ib;
  wire [1:0] r0_fwd_new;
  wire [1:0] r0_fwd_old;

  nrv_sched_issue #(
      .EDGES_BG1(EDGES_BG1),
      .EDGES_BG2(EDGES_BG2)
  ) u_issue (
      .clk             (clk),
      .rst_n           (rst_n),
      .stream_run      (stream_run),
      .pf_start        (pf_start),
      .pf_stop         (pf_stop),
      .stop_req        (stop_req),
      .cur_bg2         (cur_bg2),
      .cur_zc          (cur_zc),
      .cur_ils         (cur_ils),
      .cur_tag         (stream_tag),
      .prop_go         (prop_go),
      .prop_en         (prop_en),
      .prop_join       (prop_join),
      .prop_slot       (prop_slot),
      .prop_iter       (prop_iter),
      .prop_tent       (prop_tent),
      .block_start     (block_start),
      .start_slot      (start_slot),
      .slot_thr        (slot_thr),
      .pass_fire       (pass_fire),
      .pass_active     (pass_active),
      .pass_en         (pass_en),
      .pass_slot       (pass_slot),
      .mid_layer       (mid_layer),
      .tag_busy        (tag_busy),
      .slot_quiet      (slot_quiet),
      .parity_valid    (parity_valid),
      .parity_slot     (parity_slot),
      .parity_iter     (parity_iter),
      .ib_last_read    (ib_last_read),
      .ib_last_slot    (ib_last_slot),
      .skip_valid      (skip_valid),
      .skip_count      (skip_count),
      .skip_slot       (skip_slot),
      .skip_iter       (skip_iter),
      .left_out        (),
      .ib_valid        (ib_valid),
      .ib_release      (ib_release),
      .rom_index       (rom_index),
      .rom_edge        (rom_edge),
      .rom_col         (rom_col),
      .rom_row         (rom_row),
      .rom_pos         (rom_pos),
      .rom_first       (rom_first),
      .rom_last        (rom_last),
      .rom_first_read  (rom_first_read),
      .rom_prev_edge   (rom_prev_edge),
      .ly_pos          (ly_pos),
      .ly_start        (ly_start),
      .ly_degree       (ly_degree),
      .ly_row          (ly_row),
      .wm1_valid       (wm1_valid),
      .wm1_qslot       (wm1_qslot),
      .w_valid         (w_valid),
      .w_tag           (w_tag),
      .w_col           (w_col),
      .w_en            (w_en),
      .w_vmod          ({`NRV_SHIFT_W{1'b0}}),
      .w_slot          (w_slot),
      .wb_valid_now    (wb_valid_reg),
      .wb_col_now      (wb_col_reg),
      .wb_en           (wb_en_reg),
      .wb_slot         (wb_slot_reg),
      .min_written     (1'b0),
      .min_written_en  (2'b00),
      .min_written_slot(2'b00),
      .min_written_row (6'd0),
      .wstart_valid    (1'b0),
      .wstart_row      (6'd0),
      .wstart_wen      (2'b00),
      .pass_end        (dec_valid),
      .state_hold      (state_hold),
      .retire_valid    (retire_valid),
      .retire_en       (retire_en),
      .retire_slot     (retire_slot),
      .layer_push      (),
      .layer_base      (),
      .layer_start     (),
      .layer_fin       (),
      .layer_iter_last (),
      .layer_en        (),
      .layer_skip      (),
      .layer_slot      (),
      .layer_iter      (),
      .layer_tent      (),
      .layer_row       (),
      .side_wr_en      (),
      .side_wr_slot    (),
      .side_wr_col     (),
      .side_wr_vmod    (),
      .side_wr_edge    (),
      .side_wr_sys     (),
      .layer_final     (),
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
      .r1_row          (),
      .r1_bg2          (),
      .r1_slot         (),
      .r1_en           (),
      .r4_valid        (),
      .r4_first        (),
      .r4_last         (),
      .r4_deg1         (),
      .r4_pos          (),
      .r4_fin_sel      (),
      .r5_valid        (),
      .r5_qslot        (),
      .qbuf_wr_en      (),
      .qbuf_wr_slot    (),
      .r6_parity_any   (parity_any),
      .r6_low_any      (low_any)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Issue internals
  wire read_valid = u_issue.r0_valid_reg;
  wire read_fire = u_issue.fire;
  wire [6:0] read_col = u_issue.r0_col;
  wire read_stall = u_issue.sb_stall;
  wire [1:0] read_en = u_issue.en_now;
  wire [1:0] read_slot = u_issue.slot_now;
  wire [COLS-1:0] pending_0 = u_issue.pending_reg[0];
  wire [COLS-1:0] pending_1 = u_issue.pending_reg[1];
  wire [COLS-1:0] pending_watch = watch_tag ? pending_1 : pending_0;
  wire [COLS-1:0] pending_idle = stream_tag ? pending_0 : pending_1;
  wire stream_start = u_block.start_new;

  // Own count of the watched column's reads in the watched stream that still wait for their write
  wire read_hit = read_fire && (stream_tag == watch_tag) && (read_col == watch_col);
  wire write_hit = w_valid && (w_tag == watch_tag) && (w_col == watch_col);
  reg [1:0] outstanding_reg;
  wire [1:0] outstanding_next = outstanding_reg - {1'b0, write_hit} + {1'b0, read_hit};

  always @(posedge clk) begin
    if (!rst_n) outstanding_reg <= 2'd0;
    else outstanding_reg <= outstanding_next;
  end

  // A write is formed only for a read still waiting for it, and a stream iteration is decided
  // only after its last read. The whole-scheduler proof and the simulation checker show both of
  // the write pipeline, which is cut away here.
  always @* if (!init_reg && write_hit) assume (outstanding_reg != 2'd0);
  always @* if (!init_reg && dec_valid) assume (u_issue.passes_open_reg != 2'd0);

  // Read one cycle after issue, and the write-back stage before it
  reg read1_valid_reg;
  reg [1:0] read1_en_reg;
  reg [1:0] read1_from_ib_reg;
  reg [1:0] read1_slot_reg;
  reg [6:0] read1_col_reg;
  reg [1:0] r1_from_ib_reg;
  reg [1:0] r1_fwd_new_reg;
  reg [1:0] r1_fwd_old_reg;
  reg wb_past_valid_reg;
  reg [1:0] wb_past_en_reg;
  reg [1:0] wb_past_slot_reg;
  reg [6:0] wb_past_col_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read1_valid_reg   <= 1'b0;
      wb_past_valid_reg <= 1'b0;
    end else begin
      read1_valid_reg   <= read_fire;
      wb_past_valid_reg <= wb_valid_reg;
    end
    read1_en_reg      <= read_en;
    read1_from_ib_reg <= r0_from_ib;
    read1_slot_reg    <= read_slot;
    read1_col_reg     <= read_col;
    r1_from_ib_reg    <= r0_from_ib;
    r1_fwd_new_reg    <= r0_fwd_new;
    r1_fwd_old_reg    <= r0_fwd_old;
    wb_past_en_reg    <= wb_en_reg;
    wb_past_slot_reg  <= wb_slot_reg;
    wb_past_col_reg   <= wb_col_reg;
  end

  // Strengthening invariants, each checked as an assertion below

  // Edges in flight: the issue stage, the queue and the prefetch pipeline, oldest first
  localparam PIPE_STAGES = 6;
  localparam QUEUE_DEPTH = 8;
  localparam ITEMS = 1 + QUEUE_DEPTH + PIPE_STAGES;
  localparam TABLE_LSB = 2 * `NRV_SHIFT_W;
  localparam F_FIRST_READ = 0;
  localparam F_LAST = 1;
  localparam F_FIRST = 2;
  localparam F_COL = 14;
  localparam F_INDEX = 30;

  wire [8:0] edges = cur_bg2 ? EDGES_BG2 : EDGES_BG1;
  wire [ITEMS-1:0] item_valid;
  wire [8:0] item_index[0:ITEMS-1];
  wire [6:0] item_col[0:ITEMS-1];
  wire [ITEMS-1:0] item_first_read;
  wire [1:0] item_bounds[0:ITEMS-1];
  wire [ITEMS-1:0] item_table_ok;
  wire [ITEMS-1:0] item_order_ok;
  wire [3:0] item_offset[0:ITEMS-1];

  // Next index to issue
  wire [8:0] next_raw = u_issue.pf_index_reg + {edges, 1'b0} - {5'd0, u_issue.pf_count_reg};
  wire [8:0] next_index = (next_raw >= {edges, 1'b0}) ? next_raw - {edges, 1'b0} :
      (next_raw >= edges) ? next_raw - edges : next_raw;

  assign item_valid[0] = u_issue.r0_valid_reg;
  assign item_index[0] = u_issue.r0_item_reg[TABLE_LSB+F_INDEX+:9];
  assign item_col[0] = u_issue.r0_item_reg[TABLE_LSB+F_COL+:7];
  assign item_first_read[0] = u_issue.r0_item_reg[TABLE_LSB+F_FIRST_READ];
  assign item_bounds[0] = u_issue.r0_item_reg[TABLE_LSB+F_LAST+:2];
  assign item_offset[0] = 4'd0;

  genvar item;
  generate
    for (item = 0; item < QUEUE_DEPTH; item = item + 1) begin : g_queue
      wire [2:0] entry = u_issue.queue_rd_reg + item;
      assign item_valid[1+item] = (item < u_issue.queue_used_reg);
      assign item_index[1+item] = u_issue.queue_reg[entry][TABLE_LSB+F_INDEX+:9];
      assign item_col[1+item] = u_issue.queue_reg[entry][TABLE_LSB+F_COL+:7];
      assign item_first_read[1+item] = u_issue.queue_reg[entry][TABLE_LSB+F_FIRST_READ];
      assign item_bounds[1+item] = u_issue.queue_reg[entry][TABLE_LSB+F_LAST+:2];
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
      assign item_bounds[1+QUEUE_DEPTH+item] = u_issue.pipe_item_reg[STAGE][F_LAST+:2];
      assign item_offset[1+QUEUE_DEPTH+item] = {3'd0, u_issue.r0_valid_reg} +
          u_issue.queue_used_reg + older_count;
    end

    // Every edge in flight holds its own table entry and follows the one before it
    for (item = 0; item < ITEMS; item = item + 1) begin : g_item
      wire [6:0] table_col;
      wire table_first_read;
      wire table_first;
      wire table_last;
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
          .rd_first     (table_first),
          .rd_last      (table_last),
          .rd_first_read(table_first_read),
          .rd_prev_edge (),
          .wr_bg2       (1'b0),
          .wr_index     (9'd0),
          .wr_pos       (),
          .wr_last      (),
          .ly_bg2       (1'b0),
          .ly_pos       (6'd0),
          .ly_start     (),
          .ly_degree    (),
          .ly_row       ()
      );
      /* verilator lint_on PINCONNECTEMPTY */

      assign item_table_ok[item] = (item_col[item] == table_col) &&
          (item_first_read[item] == table_first_read) &&
          (item_bounds[item] == {table_first, table_last}) && (item_index[item] < edges);
      assign item_order_ok[item] = (item_index[item] == expected);
    end
  endgenerate

  // Layer boundary at the next index to issue
  wire next_first;

  /* verilator lint_off PINCONNECTEMPTY */
  nrv_sched_rom u_next_rom (
      .rd_bg2       (cur_bg2),
      .rd_index     (next_index),
      .rd_edge      (),
      .rd_col       (),
      .rd_row       (),
      .rd_pos       (),
      .rd_first     (next_first),
      .rd_last      (),
      .rd_first_read(),
      .rd_prev_edge (),
      .wr_bg2       (1'b0),
      .wr_index     (9'd0),
      .wr_pos       (),
      .wr_last      (),
      .ly_bg2       (1'b0),
      .ly_pos       (6'd0),
      .ly_start     (),
      .ly_degree    (),
      .ly_row       ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  reg [4:0] flight_count;
  integer flight_index;
  always @* begin
    flight_count = 5'd0;
    for (flight_index = 0; flight_index < ITEMS; flight_index = flight_index + 1) begin
      flight_count = flight_count + {4'd0, item_valid[flight_index]};
    end
  end

  always @(posedge clk) begin
    if (!init_reg && rst_n) begin
      assert (flight_count == {1'b0, u_issue.pf_count_reg});
      assert (u_issue.queue_used_reg <= QUEUE_DEPTH);
      assert (u_issue.queue_wr_reg == u_issue.queue_rd_reg + u_issue.queue_used_reg[2:0]);
      assert ((item_valid & ~item_table_ok) == {ITEMS{1'b0}});
      assert ((item_valid & ~item_order_ok) == {ITEMS{1'b0}});
      if (!u_issue.pf_run_reg) assert (u_issue.pf_count_reg == 4'd0);
      if (u_issue.queue_used_reg != 4'd0) assert (u_issue.r0_valid_reg);
      assert (u_issue.pf_index_reg < edges);
      if (!stream_run) assert (!u_issue.pf_run_reg && !u_issue.r0_valid_reg);

      // A layer and a stream iteration are in progress exactly when the next edge does not open
      // one
      assert (u_issue.mid_layer_reg == !next_first);
      assert (u_issue.pass_active_reg == (next_index != 9'd0));
    end
  end

  always @(posedge clk) begin
    if (!init_reg && rst_n) begin
      // Within a stream no read passes a pending write of its column, whichever half set it,
      // unless it takes the posterior formed in that cycle
      assert (outstanding_reg <= 2'd1);
      assert (pending_watch[watch_col] == (outstanding_reg != 2'd0));
      if (read_hit) assert ((outstanding_reg == 2'd0) || write_hit);
      if (read_valid && read_stall && (stream_tag == watch_tag) && (read_col == watch_col)) begin
        assert (outstanding_reg == 2'd1);
      end

      // A new stream takes a tag whose marks have all been cleared, so its first reads pass only
      // the marks of the stream before it
      if (stream_start && (stream_tag != watch_tag)) assert (outstanding_reg == 2'd0);

      // Strengthening: the tag of the stream before holds no new marks, and its busy flag lags
      // its marks by one cycle
      if (!u_issue.tag_busy_reg[!stream_tag]) assert (pending_idle == {COLS{1'b0}});
    end
  end

  // Previous read of the stream iteration in progress
  wire read_pass_first = u_issue.r0_iter_first;
  wire [1:0] read_join = u_issue.join_now;
  wire [2*ITER_W-1:0] read_iter = u_issue.iter_now;
  reg [1:0] last_en_reg;
  reg [1:0] last_join_reg;
  reg [1:0] last_slot_reg;
  reg [2*ITER_W-1:0] last_iter_reg;

  always @(posedge clk) begin
    if (read_fire) begin
      last_en_reg   <= read_en;
      last_join_reg <= read_join;
      last_slot_reg <= read_slot;
      last_iter_reg <= read_iter;
    end
  end

  always @(posedge clk) begin
    if (!init_reg && rst_n) begin
      // Every read of a stream iteration after its first carries the halves, slots, iterations
      // and join flags of the first, so a half changes its code block only at a stream
      // iteration's first read
      if (read_fire && !read_pass_first) begin
        assert ((read_en == last_en_reg) && (read_join == last_join_reg));
        assert ((read_slot == last_slot_reg) && (read_iter == last_iter_reg));
      end

      // Joins happen only at a stream iteration's first read
      if ((block_start & ~{u_block.g_half[1].u_half.start_abort, u_block.g_half[0].u_half.start_abort}) != 2'b00) begin
        assert (read_fire && read_pass_first);
        assert ((block_start & ~{u_block.g_half[1].u_half.start_abort,
                                 u_block.g_half[0].u_half.start_abort} & ~(read_join & read_en)) == 2'b00);
      end

      // Strengthening: the latched halves of the stream iteration in progress are those of its
      // last read
      if (u_issue.pass_active_reg) begin
        assert ((u_issue.pass_en_reg == last_en_reg) && (u_issue.pass_first_reg == last_join_reg));
        assert ((u_issue.pass_slot_reg == last_slot_reg) && (u_issue.pass_iter_reg == last_iter_reg));
      end
    end
  end

  // Forwarded posterior of each half's own code block and column, and only from a write whose
  // enable was on
  genvar half;
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_forward
      wire read1_posterior = read1_valid_reg && read1_en_reg[half] && !read1_from_ib_reg[half];
      wire wb_now_match = wb_valid_reg && wb_en_reg[half] &&
          (wb_slot_reg[half] == read1_slot_reg[half]) && (wb_col_reg == read1_col_reg);
      wire wb_past_match = wb_past_valid_reg && wb_past_en_reg[half] &&
          (wb_past_slot_reg[half] == read1_slot_reg[half]) && (wb_past_col_reg == read1_col_reg);

      always @(posedge clk) begin
        if (!init_reg && rst_n) begin
          if (read1_valid_reg && read1_from_ib_reg[half]) assert (r1_from_ib_reg[half]);
          if (read1_posterior && r1_fwd_new_reg[half]) assert (wb_now_match);
          if (read1_posterior && r1_fwd_old_reg[half] && !r1_fwd_new_reg[half])
            assert (wb_past_match);
          if (read1_posterior && wb_now_match) assert (r1_fwd_new_reg[half]);
          if (read1_posterior && wb_past_match && !wb_now_match) assert (r1_fwd_old_reg[half]);
        end
      end
    end
  endgenerate

endmodule
