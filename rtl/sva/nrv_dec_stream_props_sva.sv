// Decoder stream and write-mask checker

`include "nrv_defs.vh"

module nrv_dec_stream_props_sva #(
    parameter [8:0] EDGES_BG1 = 9'd316,
    parameter [8:0] EDGES_BG2 = 9'd197,
    parameter POST_COPIES = 1,
    parameter MIN_COPIES = 1,
    parameter SIGN_COPIES = 1
) (
    input logic                     clk,
    input logic                     rst_n,
    // Load port and input buffers
    input logic                     load_take,
    input logic                     load_half,
    input logic                     load_last,
    input logic [              1:0] ib_valid,
    input logic [ 2*`NRV_CBP_W-1:0] ib_params,
    // Read issue
    input logic                     read_fire,
    input logic                     read_tag,
    input logic [              8:0] read_index,
    input logic                     read_pass_first,
    input logic                     read_pass_last,
    input logic                     read_layer_first,
    input logic                     read_layer_last,
    input logic [              1:0] read_en,
    input logic [              1:0] read_join,
    input logic [              1:0] read_slot,
    input logic [2*`NRV_ITER_W-1:0] read_iter,
    input logic [              1:0] read_skip,
    // Prefetch
    input logic                     produce,
    input logic                     pf_reset,
    input logic                     left_out,
    // Stream and code blocks
    input logic                     stream_start,
    input logic                     stream_restart,
    input logic                     stream_run,
    input logic                     pf_start,
    input logic                     cur_bg2,
    input logic [    `NRV_ZC_W-1:0] cur_zc,
    input logic [              1:0] block_start,
    input logic [              1:0] start_slot,
    input logic [              1:0] start_abort,
    input logic [              3:0] slot_active,
    input logic [              3:0] slot_done,
    input logic [              3:0] slot_abort,
    input logic [              1:0] hd_commit_valid,
    input logic [              1:0] hd_commit_slot,
    input logic [             67:0] pending_0,
    input logic [             67:0] pending_1,
    // Write side
    input logic                     layer_start,
    input logic [              1:0] layer_wen,
    input logic [2*`NRV_ITER_W-1:0] layer_iter,
    input logic                     write_go,
    input logic                     write_hold,
    input logic                     dec_valid,
    input logic [              1:0] dec_en,
    input logic [              1:0] dec_slot,
    input logic [2*`NRV_ITER_W-1:0] dec_iter,
    input logic [2*POST_COPIES-1:0] post_wr_en,
    input logic [2*SIGN_COPIES-1:0] sign_wr_en,
    input logic [ 2*MIN_COPIES-1:0] min_wr_en,
    input logic [              1:0] hd_wr_en
);

  localparam ITER_W = `NRV_ITER_W;
  localparam ZC_W = `NRV_ZC_W;
  localparam CBP_W = `NRV_CBP_W;

  wire  [         8:0] edges = cur_bg2 ? EDGES_BG2 : EDGES_BG1;
  wire  [         5:0] layers = cur_bg2 ? 6'd42 : 6'd46;
  wire  [         3:0] slot_ended = ~slot_active | slot_done | slot_abort;

  // Layers left out ahead of each prefetched edge, in issue order
  localparam FLIGHT = 16;
  logic [5:0] out_count;
  logic [5:0] out_queue[FLIGHT];
  logic [4:0] out_used;
  wire  [5:0] out_now = out_count + {5'd0, left_out};
  wire  [5:0] read_out = out_queue[0];

  always_ff @(posedge clk) begin
    if (!rst_n || pf_reset) begin
      out_count <= 6'd0;
      out_used  <= 5'd0;
    end else begin
      logic [4:0] used;
      used = out_used;
      if (read_fire) begin
        for (int item = 0; item < FLIGHT - 1; item++) out_queue[item] <= out_queue[item+1];
        used = used - 5'd1;
      end
      if (produce) begin
        out_queue[4'(used)] <= out_now;
        used = used + 5'd1;
      end
      out_used  <= used;
      out_count <= produce ? 6'd0 : out_now;
    end
  end

  // Previous read of the stream iteration in progress, and its position in the layer order
  logic                read_seen;
  logic [         8:0] last_index;
  logic                last_layer_last;
  logic [         5:0] last_pos;
  logic [         1:0] last_en;
  logic [         1:0] last_join;
  logic [         1:0] last_slot;
  logic [2*ITER_W-1:0] last_iter;

  wire  [         5:0] next_pos = last_pos + 6'd1 + read_out;
  wire  [         8:0] next_start;

  /* verilator lint_off PINCONNECTEMPTY */
  nrv_sched_rom u_order (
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
      .ly_pos       (next_pos),
      .ly_start     (next_start),
      .ly_degree    (),
      .ly_row       ()
  );
  /* verilator lint_on PINCONNECTEMPTY */

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_seen <= 1'b0;
    end else begin
      if (read_fire) read_seen <= 1'b1;
      if (pf_start) read_seen <= 1'b0;
    end
    if (read_fire) begin
      last_index      <= read_index;
      last_layer_last <= read_layer_last;
      last_en         <= read_en;
      last_join       <= read_join;
      last_slot       <= read_slot;
      last_iter       <= read_iter;
      if (read_pass_first) last_pos <= 6'd0;
      else if (read_layer_first) last_pos <= next_pos;
    end
  end

  // Reads of a stream iteration follow the schedule within a layer. After a layer's last edge the
  // next read is the first edge of a later position, and every position passed over is a middle
  // one that the prefetch reported left out.
  a_pass_reads_in_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_fire && !read_pass_first |->
      read_seen && (last_layer_last ?
        (read_layer_first && (next_pos < layers) && (read_index == next_start)) :
        ((read_out == 6'd0) && (read_index == last_index + 9'd1))));
  a_pass_first_issued :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_fire && read_pass_first |-> read_out == 6'd0);
  a_left_out_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_used <= 5'(FLIGHT));

  // Every read of a stream iteration after its first carries the halves, slots, iterations and
  // join flags of the first, so a half changes its code block only at a stream iteration's first
  // read
  a_pass_halves_fixed :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_fire && !read_pass_first |->
      (read_en == last_en) && (read_join == last_join) && (read_slot == last_slot) &&
      (read_iter == last_iter));
  a_pass_complete :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_fire && read_pass_first && read_seen |-> last_index == edges - 9'd1);

  // Load order of the code blocks waiting in the input buffers, and whether a code block of
  // another graph or Zc has waited while the stream issued reads
  logic [1:0] ib_waiting;
  logic older;
  logic other_waited;

  // Graph, Zc and iteration fields of each half's held code block
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CBP_W-1:0] params_a = ib_params[0+:CBP_W];
  wire [CBP_W-1:0] params_b = ib_params[CBP_W+:CBP_W];
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] ib_other = {
    ib_waiting[1] && ((params_b[`NRV_CBP_BG2] != cur_bg2) || (params_b[`NRV_CBP_ZC] != cur_zc)),
    ib_waiting[0] && ((params_a[`NRV_CBP_BG2] != cur_bg2) || (params_a[`NRV_CBP_ZC] != cur_zc))
  };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ib_waiting   <= 2'b00;
      older        <= 1'b0;
      other_waited <= 1'b0;
    end else begin
      if (load_take && load_last) begin
        ib_waiting[load_half] <= 1'b1;
        older <= ib_waiting[!load_half] ? !load_half : load_half;
      end
      if (block_start[0]) ib_waiting[0] <= 1'b0;
      if (block_start[1]) ib_waiting[1] <= 1'b0;
      if (read_fire && (ib_other != 2'b00)) other_waited <= 1'b1;
      if (stream_start) other_waited <= 1'b0;
    end
  end

  // Code blocks of each half and slot as they joined, whether the reads of a known last iteration
  // have issued, and the last decision of each
  logic [3:0] cb_open;
  logic [3:0] cb_read_done;
  logic [3:0] cb_et;
  logic [ITER_W-1:0] cb_decided[4];

  genvar half;
  generate
    for (half = 0; half < 2; half++) begin : g_half
      /* verilator lint_off UNUSEDSIGNAL */
      wire [CBP_W-1:0] params = ib_params[half*CBP_W+:CBP_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [ITER_W-1:0] max_iter = params[`NRV_CBP_MAX_ITER];
      wire [ITER_W-1:0] allowed = (max_iter == '0) ? ITER_W'(1) : max_iter;
      wire read_cb = read_slot[half];
      wire joining = read_pass_first && read_join[half];
      wire [ITER_W-1:0] iter = read_iter[half*ITER_W+:ITER_W];

      logic [1:0] joined;
      logic [1:0] open;
      logic [1:0] tag;
      logic [1:0] bg2;
      logic [ZC_W-1:0] zc[2];
      logic [1:0] et;
      logic [1:0] known;
      logic [ITER_W-1:0] allowed_iter[2];
      logic [1:0] read_done;
      logic [ITER_W-1:0] decided[2];

      wire rec_joined = joining || joined[read_cb];
      wire rec_tag = joining ? read_tag : tag[read_cb];
      wire rec_bg2 = joining ? params[`NRV_CBP_BG2] : bg2[read_cb];
      wire [ZC_W-1:0] rec_zc = joining ? params[`NRV_CBP_ZC] : zc[read_cb];
      wire last_read = read_fire && read_en[half] && read_pass_last && known[read_cb] &&
          (iter == allowed_iter[read_cb]);

      // An aborted code block that finishes at once takes a slot without reads, possibly while
      // the reads of the slot's previous code block still drain
      always_ff @(posedge clk) begin
        if (!rst_n) begin
          joined    <= 2'b00;
          open      <= 2'b00;
          read_done <= 2'b00;
          decided   <= '{default: '0};
        end else begin
          if (last_read) read_done[read_cb] <= 1'b1;
          if (dec_valid && dec_en[half]) decided[dec_slot[half]] <= dec_iter[half*ITER_W+:ITER_W];
          if (hd_commit_valid[half]) open[hd_commit_slot[half]] <= 1'b0;
          if (block_start[half] && !start_abort[half]) begin
            joined[start_slot[half]]       <= 1'b1;
            open[start_slot[half]]         <= 1'b1;
            tag[start_slot[half]]          <= read_tag;
            bg2[start_slot[half]]          <= params[`NRV_CBP_BG2];
            zc[start_slot[half]]           <= params[`NRV_CBP_ZC];
            et[start_slot[half]]           <= params[`NRV_CBP_ET_EN];
            known[start_slot[half]]        <= !params[`NRV_CBP_ET_EN] && !params[`NRV_CBP_POOL_EN];
            allowed_iter[start_slot[half]] <= allowed;
            read_done[start_slot[half]]    <= 1'b0;
            decided[start_slot[half]]      <= '0;
          end
        end
      end

      assign cb_open[2*half+:2] = open;
      assign cb_read_done[2*half+:2] = read_done;
      assign cb_et[2*half+:2] = et;
      assign cb_decided[2*half] = decided[0];
      assign cb_decided[2*half+1] = decided[1];

      // Every read of a half belongs to the code block that joined its slot last, in this stream,
      // with the stream's graph and Zc
      a_read_own_stream :
      assert property (@(posedge clk) disable iff (!rst_n)
          read_fire && read_en[half] |->
          rec_joined && (rec_tag == read_tag) && (rec_bg2 == cur_bg2) && (rec_zc == cur_zc));

      // Joins happen only at a stream iteration's first read, with a code block held in the half's
      // input buffer that counts from its first iteration, and never ahead of an older code block
      a_join_first_read :
      assert property (@(posedge clk) disable iff (!rst_n)
          block_start[half] && !start_abort[half] |->
          read_fire && read_pass_first && read_join[half] && read_en[half]);
      a_join_from_buffer :
      assert property (@(posedge clk) disable iff (!rst_n)
          read_fire && read_pass_first && read_join[half] |->
          block_start[half] && !start_abort[half] && (start_slot[half] == read_slot[half]) &&
          ib_valid[half] && (iter == ITER_W'(1)));
      a_join_in_load_order :
      assert property (@(posedge clk) disable iff (!rst_n)
          block_start[half] && !start_abort[half] |->
          !ib_waiting[1-half] || (older == 1'(half)) || block_start[1-half]);
    end
  endgenerate

  // A stream starts only when every code block of the stream before it has finished: it has issued
  // the reads of its known last iteration, or its finish or abort has been decided
  a_stream_after_finish :
  assert property (@(posedge clk) disable iff (!rst_n)
      stream_start |-> (cb_open & ~cb_read_done & ~slot_ended) == 4'b0000);

  // Layer records between read and write, with the halves that read each layer, their slots and
  // whether the layer opens a stream iteration
  logic [1:0] layer_ren                                                               [4];
  logic [1:0] layer_slot                                                              [4];
  logic [1:0] layer_skip                                                              [4];
  logic [3:0] layer_open;
  logic [1:0] layer_head;
  logic [1:0] layer_tail;
  logic       layer_first_index;

  wire        layer_open_now = read_layer_first ? read_pass_first : layer_first_index;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      layer_head <= 2'd0;
      layer_tail <= 2'd0;
    end else begin
      if (read_fire && read_layer_last) layer_tail <= layer_tail + 2'd1;
      if (layer_start) layer_head <= layer_head + 2'd1;
    end
    if (read_fire && read_layer_first) layer_first_index <= read_pass_first;
    if (read_fire && read_layer_last) begin
      layer_ren[layer_tail]  <= read_en;
      layer_slot[layer_tail] <= read_slot;
      layer_skip[layer_tail] <= read_skip & read_en;
      layer_open[layer_tail] <= layer_open_now;
    end
  end

  // Mask of the stream iteration being written, taken at its first write, and the mask of each
  // write down the pipeline
  wire [1:0] head_ren = layer_ren[layer_head];
  wire [1:0] head_slot = layer_slot[layer_head];
  wire head_open = layer_open[layer_head];
  wire [1:0] head_skip = layer_skip[layer_head];
  wire [1:0] head_running = {
    head_ren[1] && !slot_ended[{1'b1, head_slot[1]}],
    head_ren[0] && !slot_ended[{1'b0, head_slot[0]}]
  };
  logic [1:0] iter_mask;
  logic [1:0] layer_mask;
  wire [1:0] expected_mask = head_open ? head_running : (iter_mask & head_running);
  wire [1:0] expected_write = expected_mask & ~head_skip;
  logic [5:1] wpipe_valid;
  logic [1:0] wpipe_mask[1:5];

  always_ff @(posedge clk) begin
    if (!rst_n) wpipe_valid <= '0;
    else wpipe_valid <= {wpipe_valid[4:1], write_go};
    if (layer_start) begin
      layer_mask <= expected_write;
      iter_mask  <= expected_mask;
    end
    wpipe_mask[1] <= layer_start ? expected_write : layer_mask;
    for (int stage = 2; stage <= 5; stage++) wpipe_mask[stage] <= wpipe_mask[stage-1];
  end

  generate
    for (half = 0; half < 2; half++) begin : g_mask
      wire [1:0] head_index = {1'(half), head_slot[half]};
      wire [ITER_W-1:0] head_iter = layer_iter[half*ITER_W+:ITER_W];

      // Minimum-memory write owed by a started layer that the half writes
      logic min_due;
      logic [1:0] min_age;

      always_ff @(posedge clk) begin
        if (!rst_n) begin
          min_due <= 1'b0;
          min_age <= 2'd0;
        end else begin
          if (min_wr_en[half*MIN_COPIES]) min_due <= 1'b0;
          if (layer_start && expected_write[half]) min_due <= 1'b1;
          min_age <= (min_due && !min_wr_en[half*MIN_COPIES]) ? min_age + 2'd1 : 2'd0;
        end
      end

      // A half's mask is taken at the first write of a stream iteration and lasts for the whole
      // iteration, except that an abort masks the half from the next layer on
      a_mask_whole_pass :
      assert property (@(posedge clk) disable iff (!rst_n)
          layer_start |-> layer_wen[half] == expected_mask[half]);

      // A code block with early termination writes an iteration only after the decision of its
      // previous iteration
      a_write_after_decision :
      assert property (@(posedge clk) disable iff (!rst_n)
          layer_start && head_open && head_running[half] && cb_et[head_index] &&
          (head_iter != ITER_W'(1)) |-> cb_decided[head_index] == head_iter - ITER_W'(1));

      // No posterior, sign, minimum or hard-decision write enable of a masked half, or of a half
      // that skips the layer
      a_post_write_mask :
      assert property (@(posedge clk) disable iff (!rst_n)
          post_wr_en[half*POST_COPIES] == (wpipe_valid[3] && wpipe_mask[3][half]));
      a_sign_write_mask :
      assert property (@(posedge clk) disable iff (!rst_n)
          sign_wr_en[half*SIGN_COPIES] == (wpipe_valid[3] && wpipe_mask[3][half]));
      a_hd_write_mask :
      assert property (@(posedge clk) disable iff (!rst_n)
          hd_wr_en[half] |-> wpipe_valid[5] && wpipe_mask[5][half]);
      a_min_write_mask :
      assert property (@(posedge clk) disable iff (!rst_n) min_wr_en[half*MIN_COPIES] |-> min_due);
      a_min_write_bound :
      assert property (@(posedge clk) disable iff (!rst_n) min_age != 2'd3);
    end
  endgenerate

  // Reachability of the stream cases
  logic [2:0] pass_count;

  always_ff @(posedge clk) begin
    if (!rst_n) pass_count <= 3'd0;
    else if (stream_start) pass_count <= 3'd0;
    else if (read_fire && read_pass_first && (pass_count != 3'd7)) pass_count <= pass_count + 3'd1;
  end

  cover_stream_change_waiting :
  cover property (@(posedge clk) disable iff (!rst_n)
      stream_start && stream_run && other_waited && ((pending_0 | pending_1) != '0));
  cover_join_second_pass :
  cover property (@(posedge clk) disable iff (!rst_n)
      read_fire && read_pass_first && (pass_count == 3'd1) && (read_en == 2'b11) &&
      ((read_join == 2'b01) || (read_join == 2'b10)));
  cover_layer_drained_masked :
  cover property (@(posedge clk) disable iff (!rst_n)
      layer_start && ((head_ren & ~expected_mask) != 2'b00));
  cover_stream_restart :
  cover property (@(posedge clk) disable iff (!rst_n) stream_restart);
  cover_write_hold :
  cover property (@(posedge clk) disable iff (!rst_n) write_hold);

endmodule

bind nrv_layer_sched nrv_dec_stream_props_sva #(
    .EDGES_BG1  (EDGES_BG1),
    .EDGES_BG2  (EDGES_BG2),
    .POST_COPIES(POST_COPIES),
    .MIN_COPIES (MIN_COPIES),
    .SIGN_COPIES(SIGN_COPIES)
) u_dec_stream_props_sva (
    .clk(clk),
    .rst_n(rst_n),
    .load_take(s_load_valid && s_load_ready),
    .load_half(s_load_half),
    .load_last(s_load_last),
    .ib_valid(ib_valid),
    .ib_params(ib_params),
    .read_fire(u_issue.fire),
    .read_tag(u_issue.cur_tag),
    .read_index(u_issue.r0_index),
    .read_pass_first(u_issue.r0_iter_first),
    .read_pass_last(u_issue.r0_iter_last),
    .read_layer_first(u_issue.r0_first),
    .read_layer_last(u_issue.r0_last),
    .read_en(u_issue.en_now),
    .read_join(u_issue.join_now),
    .read_slot(u_issue.slot_now),
    .read_iter(u_issue.iter_now),
    .read_skip(u_issue.layer_skip),
    .produce(u_issue.produce && !u_issue.pf_reset),
    .pf_reset(u_issue.pf_reset),
    .left_out(left_out),
    .stream_start(u_block.start_new),
    .stream_restart(u_block.restart),
    .stream_run(u_block.stream_run_reg),
    .pf_start(pf_start),
    .cur_bg2(cur_bg2),
    .cur_zc(cur_zc),
    .block_start(block_start),
    .start_slot(start_slot),
    .start_abort({u_block.g_half[1].u_half.start_abort, u_block.g_half[0].u_half.start_abort}),
    .slot_active({
      u_block.g_half[1].u_half.ctx_active_reg, u_block.g_half[0].u_half.ctx_active_reg
    }),
    .slot_done({u_block.g_half[1].u_half.ctx_done_reg, u_block.g_half[0].u_half.ctx_done_reg}),
    .slot_abort({u_block.g_half[1].u_half.ctx_abort_reg, u_block.g_half[0].u_half.ctx_abort_reg}),
    .hd_commit_valid(hd_commit_valid),
    .hd_commit_slot(hd_commit_slot),
    .pending_0(u_issue.pending_reg[0]),
    .pending_1(u_issue.pending_reg[1]),
    .layer_start(u_write.ws_start),
    .layer_wen(u_write.ws_wen_now),
    .layer_iter(u_write.ws_iter_now),
    .write_go(u_write.ws_go),
    .write_hold(u_write.hold && !u_write.ws_active_reg && (u_write.lf_count_reg != 3'd0)),
    .dec_valid(dec_valid),
    .dec_en(dec_en),
    .dec_slot(dec_slot),
    .dec_iter(dec_iter),
    .post_wr_en(post_wr_en),
    .sign_wr_en(sign_wr_en),
    .min_wr_en(min_wr_en),
    .hd_wr_en(hd_wr_en)
);
