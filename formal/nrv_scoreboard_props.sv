// Column scoreboard and stream proof harness

`include "nrv_defs.vh"

module nrv_scoreboard_props (
    input wire       clk,
    input wire       rst_n,
    input wire       load_valid,
    input wire       load_half,
    input wire       load_last,
    input wire       load_bg2,
    input wire       load_zc_sel,
    input wire       load_ring,
    input wire       load_et,
    input wire       load_pool,
    input wire       load_skip,
    input wire [1:0] load_max_iter,
    input wire [1:0] load_cap,
    input wire       abort_valid,
    input wire       abort_ring_sel,
    input wire [1:0] pool_req_ready,
    input wire [1:0] pool_grant_valid,
    input wire [1:0] pool_grant,
    input wire [3:0] slot_free,
    input wire [1:0] r6_parity_any,
    input wire [1:0] r6_low_any,
    input wire [1:0] wb_changed_any,
    input wire       watch_tag,
    input wire [6:0] watch_col
);

  localparam COLS = 68;
  localparam ITER_W = `NRV_ITER_W;
  localparam ZC_W = `NRV_ZC_W;
`ifdef NRV_FREE_SKIP
  localparam [8:0] EDGES_BG1 = 9'd17;
`else
  localparam [8:0] EDGES_BG1 = 9'd13;
`endif
  localparam [8:0] EDGES_BG2 = 9'd5;
  // A mark lives through the rest of its layer, the finalize stages, the writes of older layers
  // and a first write held for a decision
  localparam [6:0] PROGRESS_BOUND = 7'd24;

  `include "nrv_props_env.vh"

  // Scheduler outputs that the properties read
  wire [1:0] r0_from_ib;
  wire [1:0] r0_fwd_new;
  wire [1:0] r0_fwd_old;
  wire [1:0] post_wr_en;
  wire [1:0] sign_wr_en;
  wire [1:0] min_en;
  wire [1:0] min_wr_en;
  wire [1:0] hd_wr_en;
  wire [1:0] hd_wr_slot;
  wire [1:0] hd_commit_valid;
  wire [1:0] hd_commit_slot;

  // Scheduler with the reduced schedule, datapath outputs left open
  /* verilator lint_off PINCONNECTEMPTY */
  nrv_layer_sched #(
      .EDGES_BG1(EDGES_BG1),
      .EDGES_BG2(EDGES_BG2)
  ) u_sched (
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
      .ib_rd_en        (),
      .ib_rd_col       (),
      .offset_adj_bg1  ({`NRV_ADJ_BG1_W{1'b0}}),
      .offset_adj_bg2  ({`NRV_ADJ_BG2_W{1'b0}}),
      .min1_corr_en    (2'b00),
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
      .left_out        (),
      .sched_idle      (),
      .hd_free         (),
      .slot_free       (slot_free),
      .hd_wr_en        (hd_wr_en),
      .hd_wr_slot      (hd_wr_slot),
      .hd_wr_col       (),
      .hd_wr_shift     (),
      .hd_commit_valid (hd_commit_valid),
      .hd_commit_slot  (hd_commit_slot),
      .hd_commit_result(),
      .hd_commit_kprime(),
      .hd_commit_zc    (),
      .p_rd_en         (),
      .p_rd_col        (),
      .sign_rd_en      (),
      .sign_rd_edge    (),
      .min_en          (min_en),
      .min_wr_en       (min_wr_en),
      .min_addr        (),
      .min_fin_next    (),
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
      .r4_deg1         (),
      .r4_pos          (),
      .r4_offset       (),
      .r4_offset_up    (),
      .r4_offset_down  (),
      .r4_skip_thr     (),
      .r4_fin_sel      (),
      .r5_valid        (),
      .r5_qslot        (),
      .qbuf_wr_en      (),
      .qbuf_wr_slot    (),
      .r6_parity_any   (r6_parity_any),
      .r6_low_any      (r6_low_any),
      .q_rd_en         (),
      .q_rd_slot       (),
      .wm1_pos         (),
      .wm1_fin         (),
      .qbuf_rd_en      (),
      .qbuf_rd_slot    (),
      .post_wr_en      (post_wr_en),
      .post_wr_col     (),
      .sign_wr_en      (sign_wr_en),
      .sign_wr_edge    (),
      .wb_changed_any  (wb_changed_any)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Read issue internals
  wire read_valid = u_sched.u_issue.r0_valid_reg;
  wire read_fire = u_sched.u_issue.fire;
  wire read_tag = u_sched.u_issue.cur_tag;
  wire [6:0] read_col = u_sched.u_issue.r0_col;
  wire [8:0] read_index = u_sched.u_issue.r0_index;
  wire read_pass_first = u_sched.u_issue.r0_iter_first;
  wire read_pass_last = u_sched.u_issue.r0_iter_last;
  wire read_layer_first = u_sched.u_issue.r0_first;
  wire read_layer_last = u_sched.u_issue.r0_last;
  wire read_stall = u_sched.u_issue.sb_stall;
  wire [1:0] read_en = u_sched.u_issue.en_now;
  wire [1:0] read_join = u_sched.u_issue.join_now;
  wire [1:0] read_slot = u_sched.u_issue.slot_now;
  wire [2*ITER_W-1:0] read_iter = u_sched.u_issue.iter_now;
  wire [COLS-1:0] pending_0 = u_sched.u_issue.pending_reg[0];
  wire [COLS-1:0] pending_1 = u_sched.u_issue.pending_reg[1];
  wire [COLS-1:0] pending_watch = watch_tag ? pending_1 : pending_0;
  wire [COLS-1:0] pending_other = read_tag ? pending_0 : pending_1;
  // Write side internals
  wire write_formed = u_sched.w_valid;
  wire write_tag = u_sched.w_tag;
  wire [6:0] write_col = u_sched.w_col;
  wire wb_valid = u_sched.wb_valid;
  wire [6:0] wb_col = u_sched.wb_col;
  wire [1:0] wb_en = u_sched.wb_en;
  wire [1:0] wb_slot = u_sched.wb_slot;
  wire layer_start = u_sched.u_write.ws_start;
  wire [1:0] layer_wen = u_sched.u_write.ws_wen_now;
  wire [2*ITER_W-1:0] layer_iter = u_sched.u_write.ws_iter_now;
  wire write_go = u_sched.u_write.ws_go;
  wire dec_valid = u_sched.dec_valid;
  wire [1:0] dec_en = u_sched.dec_en;
  wire [1:0] dec_slot = u_sched.dec_slot;
  wire [2*ITER_W-1:0] dec_iter = u_sched.dec_iter;

  // Stream control internals
  wire stream_start = u_sched.u_block.start_new;
  wire stream_run = u_sched.u_block.stream_run_reg;
  wire stream_restart = u_sched.u_block.restart;
  wire cur_bg2 = u_sched.cur_bg2;
  wire [ZC_W-1:0] cur_zc = u_sched.cur_zc;
  wire [1:0] block_start = u_sched.block_start;
  wire [1:0] start_slot = u_sched.start_slot;
  wire [1:0] start_abort = {
    u_sched.u_block.g_half[1].u_half.start_abort, u_sched.u_block.g_half[0].u_half.start_abort
  };
  // A slot's code block has ended once the scheduler has decided its finish or its abort, or has
  // committed it
  wire [3:0] slot_ended = ~{
    u_sched.u_block.g_half[1].u_half.ctx_active_reg, u_sched.u_block.g_half[0].u_half.ctx_active_reg
  } | {
    u_sched.u_block.g_half[1].u_half.ctx_done_reg | u_sched.u_block.g_half[1].u_half.ctx_abort_reg,
    u_sched.u_block.g_half[0].u_half.ctx_done_reg | u_sched.u_block.g_half[0].u_half.ctx_abort_reg
  };

  wire [1:0] read_skip = u_sched.u_issue.r0_skip;
  wire leave_out = u_sched.u_issue.leave_out;
  wire [8:0] edges = cur_bg2 ? EDGES_BG2 : EDGES_BG1;

`ifdef NRV_FREE_SKIP
  // The proof script cuts the skip decisions and the left-out test from their rule, so both are
  // free. A half skips only a layer that it reads.
  always @* assume ((u_sched.u_issue.skip_now & ~u_sched.u_issue.en_now) == 2'b00);
`endif

`ifdef NRV_SKIP_OFF
  // Every code block has skip_thr 0, so no half skips or holds a first edge and the prefetch
  // leaves nothing out. The proof script cuts these three signals, and the skipping logic behind
  // them drops out of the model.
  always @* begin
    assume (u_sched.u_issue.skip_now == 2'b00);
    assume (!u_sched.u_issue.skip_hold);
    assume (!u_sched.u_issue.leave_ok);
  end
`endif

  // The first and the last layer of the order are never left out, and a layer is left out at its
  // first edge
  always @(posedge clk) begin
    if (!init_reg && rst_n && leave_out) begin
      assert (u_sched.u_issue.pf_pos_reg != 6'd0);
      assert (u_sched.ly_start == u_sched.u_issue.pf_index_reg);
      assert ({1'b0, u_sched.ly_start} + {5'd0, u_sched.ly_degree} < {1'b0, edges});
    end
  end

  // Read after write: own count of the watched column's reads in the watched stream that still
  // wait for their write
  wire read_hit = read_fire && (read_tag == watch_tag) && (read_col == watch_col);
  wire write_hit = write_formed && (write_tag == watch_tag) && (write_col == watch_col);
  reg [1:0] outstanding_reg;
  reg [6:0] age_reg;
  reg [1:0] outstanding_en_reg;
  wire [1:0] outstanding_next = outstanding_reg - {1'b0, write_hit} + {1'b0, read_hit};

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= 2'd0;
      age_reg         <= 7'd0;
    end else begin
      outstanding_reg <= outstanding_next;
      if (read_hit || (outstanding_next == 2'd0)) age_reg <= 7'd0;
      else if (age_reg != 7'h7f) age_reg <= age_reg + 7'd1;
    end
    if (read_hit) outstanding_en_reg <= read_en;
  end

  // Previous cycle of the watched mark
  reg mark_past_reg;
  reg write_hit_past_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mark_past_reg      <= 1'b0;
      write_hit_past_reg <= 1'b0;
    end else begin
      mark_past_reg      <= pending_watch[watch_col];
      write_hit_past_reg <= write_hit;
    end
  end

  // Read one cycle after issue, when it picks its shifter input, and the write-back stage before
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
      wb_past_valid_reg <= wb_valid;
    end
    read1_en_reg      <= read_en;
    read1_from_ib_reg <= r0_from_ib;
    read1_slot_reg    <= read_slot;
    read1_col_reg     <= read_col;
    r1_from_ib_reg    <= r0_from_ib;
    r1_fwd_new_reg    <= r0_fwd_new;
    r1_fwd_old_reg    <= r0_fwd_old;
    wb_past_en_reg    <= wb_en;
    wb_past_slot_reg  <= wb_slot;
    wb_past_col_reg   <= wb_col;
  end

  genvar half;

`ifndef NRV_STREAM
  always @(posedge clk) begin
    if (!init_reg && rst_n) begin
      // Within a stream no read passes a pending write of its column, whichever half set it,
      // unless it takes the posterior formed in that cycle
      assert (outstanding_reg <= 2'd1);
      assert (pending_watch[watch_col] == (outstanding_reg != 2'd0));
      if (read_hit) assert ((outstanding_reg == 2'd0) || write_hit);
      if (read_valid && read_stall && (read_tag == watch_tag) && (read_col == watch_col)) begin
        assert (outstanding_reg == 2'd1);
      end

      // Every write answers a read, and a mark is cleared by its own write within a bound
      if (write_hit) assert (outstanding_reg != 2'd0);
      if (mark_past_reg && !pending_watch[watch_col]) assert (write_hit_past_reg);
      assert (age_reg < PROGRESS_BOUND);

      // A new stream takes a tag whose marks have all been cleared, so its first reads pass only
      // the marks of the stream before it
      if (stream_start && (u_sched.stream_tag != watch_tag)) assert (outstanding_reg == 2'd0);

      // A stream iteration is decided only after its last read, as the read-issue proof assumes
      if (dec_valid) assert (u_sched.u_issue.passes_open_reg != 2'd0);
    end
  end

  // Forwarded posterior of each half's own code block and column, and only from a write whose
  // enable was on
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_forward
      wire read1_posterior = read1_valid_reg && read1_en_reg[half] && !read1_from_ib_reg[half];
      wire wb_now_match = wb_valid && wb_en[half] && (wb_slot[half] == read1_slot_reg[half]) &&
          (wb_col == read1_col_reg);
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
`endif

`ifdef NRV_STREAM
  // Code blocks of each half and slot, as they joined: stream tag, graph, lifting size,
  // early-termination enable and iteration limit, and whether the reads of the last iteration of
  // a block with a known last iteration have issued
  wire [3:0] cb_open;
  wire [3:0] cb_read_done;
  wire [3:0] cb_et;
  wire [4*ITER_W-1:0] cb_decided;

  // Previous read of the stream iteration in progress, and the stream iteration count
  reg read_seen_reg;
  reg [8:0] last_index_reg;
  reg [1:0] last_en_reg;
  reg [1:0] last_join_reg;
  reg [1:0] last_slot_reg;
  reg [2*ITER_W-1:0] last_iter_reg;
  reg [2:0] pass_count_reg;

  // Load order of the code blocks waiting in the input buffers, and whether a code block of
  // another graph or lifting size has waited while the stream issued reads
  reg [1:0] ib_waiting_reg;
  reg older_reg;
  reg other_waited_reg;
  reg abort_seen_reg;

  wire [1:0] ib_other = {
    ib_waiting_reg[1] && ((ib_params_reg[1][`NRV_CBP_BG2] != cur_bg2) ||
                          (ib_params_reg[1][`NRV_CBP_ZC] != cur_zc)),
    ib_waiting_reg[0] && ((ib_params_reg[0][`NRV_CBP_BG2] != cur_bg2) ||
                          (ib_params_reg[0][`NRV_CBP_ZC] != cur_zc))
  };

  wire [2:0] pass_count_now = stream_start ? 3'd0 :
      (read_fire && read_pass_first && (pass_count_reg != 3'd7)) ? pass_count_reg + 3'd1 : pass_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      read_seen_reg    <= 1'b0;
      pass_count_reg   <= 3'd0;
      ib_waiting_reg   <= 2'b00;
      older_reg        <= 1'b0;
      other_waited_reg <= 1'b0;
      abort_seen_reg   <= 1'b0;
    end else begin
      if (abort_valid) abort_seen_reg <= 1'b1;
      if (read_fire && (ib_other != 2'b00)) other_waited_reg <= 1'b1;
      if (stream_start) other_waited_reg <= 1'b0;
      pass_count_reg <= pass_count_now;
      if (read_fire) read_seen_reg <= 1'b1;
      if (u_sched.pf_start) read_seen_reg <= 1'b0;
      if (load_take && load_last) begin
        ib_waiting_reg[load_half] <= 1'b1;
        older_reg <= ib_waiting_reg[!load_half] ? !load_half : load_half;
      end
      if (block_start[0]) ib_waiting_reg[0] <= 1'b0;
      if (block_start[1]) ib_waiting_reg[1] <= 1'b0;
    end
    if (read_fire) begin
      last_index_reg <= read_index;
      last_en_reg    <= read_en;
      last_join_reg  <= read_join;
      last_slot_reg  <= read_slot;
      last_iter_reg  <= read_iter;
    end
  end

  generate
    for (half = 0; half < 2; half = half + 1) begin : g_stream
      wire [`NRV_CBP_W-1:0] params = ib_params_reg[half];
      wire [ITER_W-1:0] max_iter = params[`NRV_CBP_MAX_ITER];
      wire [ITER_W-1:0] allowed = (max_iter == {ITER_W{1'b0}}) ? 5'd1 : max_iter;
      wire slot_index = read_slot[half];
      wire joining = read_pass_first && read_join[half];
      wire [ITER_W-1:0] iter = read_iter[half*ITER_W+:ITER_W];

      reg [1:0] joined_reg;
      reg [1:0] open_reg;
      reg [1:0] tag_reg;
      reg [1:0] bg2_reg;
      reg [ZC_W-1:0] zc_reg[0:1];
      reg [1:0] et_reg;
      reg [1:0] known_reg;
      reg [ITER_W-1:0] allowed_reg[0:1];
      reg [1:0] read_done_reg;
      reg [ITER_W-1:0] decided_reg[0:1];

      wire rec_joined = joining || joined_reg[slot_index];
      wire rec_tag = joining ? read_tag : tag_reg[slot_index];
      wire rec_bg2 = joining ? params[`NRV_CBP_BG2] : bg2_reg[slot_index];
      wire [ZC_W-1:0] rec_zc = joining ? params[`NRV_CBP_ZC] : zc_reg[slot_index];
      wire last_read = read_fire && read_en[half] && read_pass_last && known_reg[slot_index] &&
          (iter == allowed_reg[slot_index]);

      integer slot;
      always @(posedge clk) begin
        if (!rst_n) begin
          joined_reg    <= 2'b00;
          open_reg      <= 2'b00;
          read_done_reg <= 2'b00;
          for (slot = 0; slot < 2; slot = slot + 1) decided_reg[slot] <= {ITER_W{1'b0}};
        end else begin
          if (last_read) read_done_reg[slot_index] <= 1'b1;
          if (dec_valid && dec_en[half])
            decided_reg[dec_slot[half]] <= dec_iter[half*ITER_W+:ITER_W];
          if (hd_commit_valid[half]) open_reg[hd_commit_slot[half]] <= 1'b0;
          // An aborted code block that finishes at once takes a slot without reads, possibly while
          // the reads of the slot's previous code block still drain
          if (block_start[half] && !start_abort[half]) begin
            joined_reg[start_slot[half]]    <= 1'b1;
            open_reg[start_slot[half]]      <= 1'b1;
            tag_reg[start_slot[half]]       <= read_tag;
            bg2_reg[start_slot[half]]       <= params[`NRV_CBP_BG2];
            zc_reg[start_slot[half]]        <= params[`NRV_CBP_ZC];
            et_reg[start_slot[half]]        <= params[`NRV_CBP_ET_EN];
            known_reg[start_slot[half]]     <= !params[`NRV_CBP_ET_EN] && !params[`NRV_CBP_POOL_EN];
            allowed_reg[start_slot[half]]   <= allowed;
            read_done_reg[start_slot[half]] <= 1'b0;
            decided_reg[start_slot[half]]   <= {ITER_W{1'b0}};
          end
        end
      end

      assign cb_open[2*half+:2] = open_reg;
      assign cb_read_done[2*half+:2] = read_done_reg;
      assign cb_et[2*half+:2] = et_reg;
      assign cb_decided[2*ITER_W*half+:2*ITER_W] = {decided_reg[1], decided_reg[0]};

      always @(posedge clk) begin
        if (!init_reg && rst_n) begin
          // Every read of a half belongs to the code block that joined its slot last, in this
          // stream, with the stream's graph and lifting size
          if (read_fire && read_en[half]) begin
            assert (rec_joined);
            assert (rec_tag == read_tag);
            assert ((rec_bg2 == cur_bg2) && (rec_zc == cur_zc));
          end

          // Joins happen only at a stream iteration's first read, with a code block held in the
          // half's input buffer that counts from its first iteration
          if (block_start[half] && !start_abort[half]) begin
            assert (read_fire && read_pass_first && read_join[half] && read_en[half]);
          end
          if (read_fire && read_pass_first && read_join[half]) begin
            assert (block_start[half] && !start_abort[half] && (start_slot[half] == read_slot[half]));
            assert (ib_valid[half] && (iter == 5'd1));
          end

          // No code block joins ahead of an older one waiting in the other half
          if (block_start[half] && !start_abort[half]) begin
            assert (!ib_waiting_reg[!half] || (older_reg == half) || block_start[!half]);
          end
        end
      end
    end
  endgenerate

  // Edges of the layers that the prefetch left out of the stream iteration in progress
  reg [31:0] left_mask_reg;
  wire [31:0] left_between = ((32'd1 << read_index) - 32'd1) & ~((32'd2 << last_index_reg) - 32'd1);

  always @(posedge clk) begin
    if (!rst_n || u_sched.pf_start || u_sched.pf_stop) begin
      left_mask_reg <= 32'd0;
    end else begin
      if (read_fire) left_mask_reg <= left_mask_reg & ~left_between;
      if (leave_out) begin
        left_mask_reg <= (read_fire ? left_mask_reg & ~left_between : left_mask_reg) |
            (((32'd1 << u_sched.ly_degree) - 32'd1) << u_sched.ly_start);
      end
    end
  end

  // Every read of a stream iteration after its first carries the halves, slots, iterations and
  // join flags of the first, so the halves change only at a stream iteration's first read. The
  // reads follow the schedule, except that they pass over whole layers that were left out.
  always @(posedge clk) begin
    if (!init_reg && rst_n) begin
      if (read_fire) assert (!left_mask_reg[read_index]);
      if (read_fire && !read_pass_first) begin
        assert (read_seen_reg && (read_index > last_index_reg));
        assert ((left_between & ~left_mask_reg) == 32'd0);
        if (read_index != last_index_reg + 9'd1) assert (read_layer_first);
        assert ((read_en == last_en_reg) && (read_join == last_join_reg));
        assert ((read_slot == last_slot_reg) && (read_iter == last_iter_reg));
      end
      if (read_fire && read_pass_first && read_seen_reg && !u_sched.pf_start) begin
        assert (last_index_reg == edges - 9'd1);
      end
    end
  end

  // A stream starts only when every code block of the stream before it has finished: it has
  // issued the reads of its known last iteration, or its finish or abort has been decided
  integer cb;
  always @(posedge clk) begin
    if (!init_reg && rst_n && stream_start) begin
      for (cb = 0; cb < 4; cb = cb + 1) begin
        if (cb_open[cb]) assert (cb_read_done[cb] || slot_ended[cb]);
      end
    end
  end

  // Write masks. The harness keeps its own records of the layers between read and write, with
  // the halves that read them, their slots and whether the layer opens a stream iteration.
  reg [1:0] layer_ren_reg[0:3];
  reg [1:0] layer_skip_reg[0:3];
  reg [1:0] layer_slot_reg[0:3];
  reg [3:0] layer_open_reg;
  reg [1:0] layer_head_reg;
  reg [1:0] layer_tail_reg;
  reg layer_first_idx_reg;

  wire layer_open_now = read_layer_first ? read_pass_first : layer_first_idx_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      layer_head_reg <= 2'd0;
      layer_tail_reg <= 2'd0;
    end else begin
      if (read_fire && read_layer_last) layer_tail_reg <= layer_tail_reg + 2'd1;
      if (layer_start) layer_head_reg <= layer_head_reg + 2'd1;
    end
    if (read_fire && read_layer_first) layer_first_idx_reg <= read_pass_first;
    if (read_fire && read_layer_last) begin
      layer_ren_reg[layer_tail_reg]  <= read_en;
      layer_skip_reg[layer_tail_reg] <= read_skip;
      layer_slot_reg[layer_tail_reg] <= read_slot;
      layer_open_reg[layer_tail_reg] <= layer_open_now;
    end
  end

  // Write side: the mask of the stream iteration being written, taken at its first write, and the
  // mask of each write as it moves down the pipeline
  wire [1:0] head_ren = layer_ren_reg[layer_head_reg];
  wire [1:0] head_skip = layer_skip_reg[layer_head_reg];
  wire [1:0] head_slot = layer_slot_reg[layer_head_reg];
  wire head_open = layer_open_reg[layer_head_reg];
  wire [1:0] head_running = {
    head_ren[1] && !slot_ended[{1'b1, head_slot[1]}],
    head_ren[0] && !slot_ended[{1'b0, head_slot[0]}]
  };
  reg [1:0] iter_mask_reg;
  reg [1:0] layer_mask_reg;
  reg [1:0] layer_skip_mask_reg;
  reg [5:1] wpipe_valid_reg;
  reg [1:0] wpipe_mask_reg[1:5];
  reg [1:0] wpipe_skip_reg[1:5];

  wire [1:0] expected_mask = head_open ? head_running : (iter_mask_reg & head_running);
  wire [1:0] go_mask = layer_start ? expected_mask : layer_mask_reg;

  integer stage;
  always @(posedge clk) begin
    if (!rst_n) begin
      wpipe_valid_reg <= 5'd0;
    end else begin
      wpipe_valid_reg <= {wpipe_valid_reg[4:1], write_go};
    end
    if (layer_start) begin
      layer_mask_reg      <= expected_mask;
      iter_mask_reg       <= expected_mask;
      layer_skip_mask_reg <= head_skip;
    end
    wpipe_mask_reg[1] <= go_mask;
    wpipe_skip_reg[1] <= layer_start ? head_skip : layer_skip_mask_reg;
    for (stage = 2; stage <= 5; stage = stage + 1) begin
      wpipe_mask_reg[stage] <= wpipe_mask_reg[stage-1];
      wpipe_skip_reg[stage] <= wpipe_skip_reg[stage-1];
    end
  end

  generate
    for (half = 0; half < 2; half = half + 1) begin : g_mask
      wire [1:0] head_index = {half[0], head_slot[half]};
      wire [ITER_W-1:0] head_decided = cb_decided[head_index*ITER_W+:ITER_W];

      // Minimum-memory write owed by a started layer that the half writes
      reg min_due_reg;
      reg [1:0] min_age_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          min_due_reg <= 1'b0;
          min_age_reg <= 2'd0;
        end else begin
          if (min_wr_en[half]) min_due_reg <= 1'b0;
          if (layer_start && expected_mask[half] && !head_skip[half]) min_due_reg <= 1'b1;
          min_age_reg <= (min_due_reg && !min_wr_en[half]) ? min_age_reg + 2'd1 : 2'd0;
        end
      end

      always @(posedge clk) begin
        if (!init_reg && rst_n) begin
          // A half's mask is taken at the first write of a stream iteration and lasts for the
          // whole iteration, except that an abort masks the half from the next layer on
          if (layer_start) assert (layer_wen[half] == expected_mask[half]);

          // A code block with early termination writes an iteration only after the decision of
          // its previous iteration
          if (layer_start && head_open && head_running[half] && cb_et[head_index] &&
              (layer_iter[half*ITER_W+:ITER_W] != 5'd1)) begin
            assert (head_decided == layer_iter[half*ITER_W+:ITER_W] - 5'd1);
          end

          // No posterior, sign, minimum or hard-decision write enable of a masked half or of a
          // half that skips the layer
          assert (post_wr_en[half] ==
              (wpipe_valid_reg[3] && wpipe_mask_reg[3][half] && !wpipe_skip_reg[3][half]));
          assert (sign_wr_en[half] ==
              (wpipe_valid_reg[3] && wpipe_mask_reg[3][half] && !wpipe_skip_reg[3][half]));
          if (hd_wr_en[half]) begin
            assert (wpipe_valid_reg[5] && wpipe_mask_reg[5][half] && !wpipe_skip_reg[5][half]);
          end
          if (min_wr_en[half]) assert (min_due_reg);
          assert (min_age_reg != 2'd3);
        end
      end
    end
  endgenerate
`endif

  // Reachability
  always @(posedge clk) begin
    if (!init_reg && rst_n) begin
      cover (read_valid && read_stall);
      cover (read_valid && read_stall && (read_tag == watch_tag) && (read_col == watch_col) &&
          (read_en == 2'b10) && (outstanding_en_reg == 2'b01));
      cover (read_fire && (pending_other[read_col]));
      cover (read1_valid_reg && read1_en_reg[0] && !read1_from_ib_reg[0] && r1_fwd_new_reg[0]);
      cover (read1_valid_reg && read1_en_reg[1] && !read1_from_ib_reg[1] && r1_fwd_old_reg[1] &&
          !r1_fwd_new_reg[1]);
`ifdef NRV_STREAM
      cover (stream_start && stream_run && other_waited_reg && !abort_seen_reg &&
          ((pending_0 | pending_1) != {COLS{1'b0}}));
      cover (read_fire && read_pass_first && (pass_count_now == 3'd2) &&
          (((read_join == 2'b01) && (read_en == 2'b11)) || ((read_join == 2'b10) && (read_en == 2'b11))));
      cover (layer_start && ((head_ren & ~expected_mask) != 2'b00));
      cover (stream_restart);
      cover (u_sched.u_write.hold && !u_sched.u_write.ws_active_reg &&
          (u_sched.u_write.lf_count_reg != 3'd0));
`endif
`ifdef NRV_FREE_SKIP
      cover (leave_out);
      cover (read_fire && read_layer_first && (read_en == 2'b11) && (read_skip == 2'b01));
`endif
      cover (age_reg == 7'd16);
    end
  end

endmodule
