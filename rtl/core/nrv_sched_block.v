// Decoder stream control and the code blocks of both halves

`include "nrv_defs.vh"

module nrv_sched_block (
    input  wire                         clk,
    input  wire                         rst_n,
    // Load port
    input  wire                         s_load_valid,
    input  wire                         s_load_ready,
    input  wire                         s_load_half,
    input  wire                         s_load_last,
    input  wire [      `NRV_RING_W-1:0] s_load_ring,
    // Input buffers
    input  wire [                  1:0] ib_valid,
    input  wire [     2*`NRV_CBP_W-1:0] ib_params,
    output wire [                  1:0] ib_release,
    // Abort and iteration pool
    input  wire                         abort_valid,
    input  wire [      `NRV_RING_W-1:0] abort_ring,
    output wire [                  1:0] pool_req_valid,
    input  wire [                  1:0] pool_req_ready,
    output wire [     2*`NRV_TAG_W-1:0] pool_req_tag,
    output wire [    2*`NRV_ITER_W-1:0] pool_req_iters,
    input  wire [                  1:0] pool_grant_valid,
    input  wire [                  1:0] pool_grant,
    output wire [                  1:0] done_valid,
    output wire [     2*`NRV_TAG_W-1:0] done_tag,
    output wire [    2*`NRV_ITER_W-1:0] done_iters,
    output wire [                  1:0] done_converged,
    output wire [2*`NRV_SKIP_CNT_W-1:0] done_skipped,
    // Output stage
    input  wire [                  3:0] slot_free,
    input  wire [                  3:0] hd_busy,
    output wire [                  1:0] hd_free,
    output wire [                  1:0] hd_commit_valid,
    output wire [                  1:0] hd_commit_slot,
    output wire [     2*`NRV_CBR_W-1:0] hd_commit_result,
    output wire [             2*14-1:0] hd_commit_kprime,
    output wire [      2*`NRV_ZC_W-1:0] hd_commit_zc,
    output wire                         sched_idle,
    // Read issue
    input  wire                         pass_fire,
    input  wire                         pass_active,
    input  wire [                  1:0] pass_en,
    input  wire [                  1:0] pass_slot,
    input  wire                         mid_layer,
    input  wire [                  1:0] tag_busy,
    input  wire [                  3:0] slot_quiet,
    output wire                         stream_run,
    output wire                         stream_tag,
    output wire                         cur_bg2,
    output wire [        `NRV_ZC_W-1:0] cur_zc,
    output wire [                  2:0] cur_ils,
    output wire                         pf_start,
    output wire                         pf_stop,
    output wire                         stop_req,
    output wire                         prop_go,
    output wire [                  1:0] prop_en,
    output wire [                  1:0] prop_join,
    output wire [                  1:0] prop_slot,
    output wire [    2*`NRV_ITER_W-1:0] prop_iter,
    output wire [                  1:0] prop_tent,
    output wire [                  1:0] block_start,
    output wire [                  1:0] start_slot,
    output wire [                  3:0] slot_run,
    output wire [                 15:0] slot_offsets,
    output wire [                 19:0] slot_thr,
    output wire [    4*`NRV_ITER_W-1:0] slot_decided,
    // Convergence terms and decisions
    input  wire [                  1:0] parity_valid,
    input  wire [                  1:0] parity_slot,
    input  wire [                  1:0] parity_iter,
    input  wire [                  1:0] parity_any,
    input  wire [                  1:0] changed_valid,
    input  wire [                  1:0] changed_slot,
    input  wire [                  1:0] changed_iter,
    input  wire [                  1:0] skip_valid,
    input  wire [                  3:0] skip_count,
    input  wire [                  1:0] skip_slot,
    input  wire [                  1:0] skip_iter,
    input  wire                         dec_valid,
    input  wire [                  1:0] dec_en,
    input  wire [                  1:0] dec_slot,
    input  wire [    2*`NRV_ITER_W-1:0] dec_iter,
    input  wire [                  1:0] ib_last_read,
    input  wire [                  1:0] ib_last_slot,
    input  wire                         write_idle
);

  localparam ITER_W = `NRV_ITER_W;
  localparam ZC_W = `NRV_ZC_W;
  localparam CBP_W = `NRV_CBP_W;
  localparam TAG_W = `NRV_TAG_W;
  localparam CBR_W = `NRV_CBR_W;
  localparam SKIP_W = `NRV_SKIP_W;
  localparam SKIP_CNT_W = `NRV_SKIP_CNT_W;

  wire [         1:0] pending;
  wire [         1:0] join_ok;
  wire [         1:0] held_bg2;
  wire [  2*ZC_W-1:0] held_zc;
  wire [         5:0] held_ils;
  wire [         1:0] live;
  wire [         1:0] eligible;
  wire [         1:0] tentative;
  wire [         1:0] cur_slot;
  wire [         1:0] next_slot;
  wire [2*ITER_W-1:0] rd_iter;
  wire [         1:0] idle;
  wire [2*SKIP_W-1:0] held_thr;
  wire [2*SKIP_W-1:0] live_thr;

  reg                 older_reg;
  reg                 stream_run_reg;
  reg                 stream_tag_reg;
  reg                 stream_bg2_reg;
  reg  [    ZC_W-1:0] stream_zc_reg;
  reg  [         2:0] stream_ils_reg;
  reg                 stop_req_reg;
  reg                 prop_go_reg;
  reg  [         1:0] prop_en_reg;
  reg  [         1:0] prop_join_reg;
  reg  [         1:0] prop_slot_reg;
  reg  [2*ITER_W-1:0] prop_iter_reg;
  reg  [         1:0] prop_tent_reg;
  reg  [         1:0] prop_defer_reg;
  reg  [         1:0] deferred_reg;

  // Code block of each half
  genvar half;
  generate
    for (half = 0; half < 2; half = half + 1) begin : g_half
      nrv_sched_half u_half (
          .clk             (clk),
          .rst_n           (rst_n),
          .load_take       (s_load_valid && s_load_ready && (s_load_half == half)),
          .load_last       (s_load_last),
          .load_ring       (s_load_ring),
          .ib_valid        (ib_valid[half]),
          .ib_params       (ib_params[half*CBP_W+:CBP_W]),
          .ib_release      (ib_release[half]),
          .abort_valid     (abort_valid),
          .abort_ring      (abort_ring),
          .pool_req_valid  (pool_req_valid[half]),
          .pool_req_ready  (pool_req_ready[half]),
          .pool_req_tag    (pool_req_tag[half*TAG_W+:TAG_W]),
          .pool_req_iters  (pool_req_iters[half*ITER_W+:ITER_W]),
          .pool_grant_valid(pool_grant_valid[half]),
          .pool_grant      (pool_grant[half]),
          .done_valid      (done_valid[half]),
          .done_tag        (done_tag[half*TAG_W+:TAG_W]),
          .done_iters      (done_iters[half*ITER_W+:ITER_W]),
          .done_converged  (done_converged[half]),
          .done_skipped    (done_skipped[half*SKIP_CNT_W+:SKIP_CNT_W]),
          .slot_free       (slot_free[2*half+:2]),
          .hd_busy         (hd_busy[2*half+:2]),
          .hd_free         (hd_free[half]),
          .hd_commit_valid (hd_commit_valid[half]),
          .hd_commit_slot  (hd_commit_slot[half]),
          .hd_commit_result(hd_commit_result[half*CBR_W+:CBR_W]),
          .hd_commit_kprime(hd_commit_kprime[half*14+:14]),
          .hd_commit_zc    (hd_commit_zc[half*ZC_W+:ZC_W]),
          .pending         (pending[half]),
          .join_ok         (join_ok[half]),
          .held_bg2        (held_bg2[half]),
          .held_zc         (held_zc[half*ZC_W+:ZC_W]),
          .held_ils        (held_ils[half*3+:3]),
          .held_thr        (held_thr[half*SKIP_W+:SKIP_W]),
          .live_thr        (live_thr[half*SKIP_W+:SKIP_W]),
          .live            (live[half]),
          .eligible        (eligible[half]),
          .tentative       (tentative[half]),
          .cur_slot        (cur_slot[half]),
          .next_slot       (next_slot[half]),
          .rd_iter         (rd_iter[half*ITER_W+:ITER_W]),
          .idle            (idle[half]),
          .pass_fire       (pass_fire),
          .pass_en         (prop_en_reg[half]),
          .pass_join       (prop_join_reg[half]),
          .slot_quiet      (slot_quiet[2*half+:2]),
          .block_start     (block_start[half]),
          .start_slot      (start_slot[half]),
          .slot_run        (slot_run[2*half+:2]),
          .slot_offsets    (slot_offsets[8*half+:8]),
          .slot_thr        (slot_thr[10*half+:10]),
          .slot_decided    (slot_decided[2*ITER_W*half+:2*ITER_W]),
          .parity_valid    (parity_valid[half]),
          .parity_slot     (parity_slot[half]),
          .parity_iter     (parity_iter[half]),
          .parity_any      (parity_any[half]),
          .changed_valid   (changed_valid[half]),
          .changed_slot    (changed_slot[half]),
          .changed_iter    (changed_iter[half]),
          .skip_valid      (skip_valid[half]),
          .skip_count      (skip_count[2*half+:2]),
          .skip_slot       (skip_slot[half]),
          .skip_iter       (skip_iter[half]),
          .dec_valid       (dec_valid && dec_en[half]),
          .dec_slot        (dec_slot[half]),
          .dec_iter        (dec_iter[half*ITER_W+:ITER_W]),
          .ib_last_read    (ib_last_read[half]),
          .ib_last_slot    (ib_last_slot[half]),
          .write_idle      (write_idle)
      );
    end
  endgenerate

  // Hold a join for one stream iteration, once per code block, while the partner runs and would
  // start an even iteration with it. The halves then reach their even iterations together, so
  // both skip in the same stream iterations. Only code blocks with skipping on wait.
  wire [1:0] skip_on = {
    (held_thr[SKIP_W+:SKIP_W] != {SKIP_W{1'b0}}) || (live_thr[0+:SKIP_W] != {SKIP_W{1'b0}}),
    (held_thr[0+:SKIP_W] != {SKIP_W{1'b0}}) || (live_thr[SKIP_W+:SKIP_W] != {SKIP_W{1'b0}})
  };
  wire [1:0] defer = ~deferred_reg & {eligible[0], eligible[1]} &
      {rd_iter[0], rd_iter[ITER_W]} & skip_on;

  // Joins into the running stream, in load order: the younger code block joins only once the
  // older one has started or starts with it
  wire older = older_reg;
  wire [1:0] match = {
    (held_bg2[1] == stream_bg2_reg) && (held_zc[ZC_W+:ZC_W] == stream_zc_reg),
    (held_bg2[0] == stream_bg2_reg) && (held_zc[0+:ZC_W] == stream_zc_reg)
  };
  wire join_older_ready = stream_run_reg && !live[older] && join_ok[older] && match[older];
  wire join_older = join_older_ready && !defer[older];
  wire join_younger_ready = stream_run_reg && !live[!older] && join_ok[!older] && match[!older] &&
      (!pending[older] || join_older);
  wire join_younger = join_younger_ready && !defer[!older];
  wire [1:0] join_ready = older ? {join_older_ready, join_younger_ready} :
      {join_younger_ready, join_older_ready};
  wire [1:0] join_half = older ? {join_older, join_younger} : {join_younger, join_older};
  wire [1:0] enable = eligible | join_half;
  wire keep = (|live) || (|join_half);

  // New stream with the oldest code block that can start
  wire new_older = join_ok[older];
  wire new_younger = join_ok[!older] && !pending[older];
  wire new_half = new_older ? older : !older;
  wire new_ready = (new_older || new_younger) && !tag_busy[!stream_tag_reg];

  // Stop the reads at a layer boundary when no half of the stream iteration in progress still
  // writes, or when the stream has no code block left
  wire [1:0] pass_live = {
    pass_en[1] && slot_run[{1'b1, pass_slot[1]}], pass_en[0] && slot_run[{1'b0, pass_slot[0]}]
  };
  wire pass_dead = pass_active && (pass_live == 2'b00);
  wire stop_take = stop_req_reg && !mid_layer && (!pass_active || pass_dead);
  wire restart = stop_take && pass_active && keep;
  wire stream_end = stop_take && !keep;
  wire start_new = (stream_end || !stream_run_reg) && new_ready;
  wire stop_next = stream_run_reg && !stop_take && (pass_dead || (!pass_active && !keep));

  // Stream state
  always @(posedge clk) begin
    if (!rst_n) begin
      older_reg      <= 1'b0;
      stream_run_reg <= 1'b0;
      stream_tag_reg <= 1'b0;
      stream_bg2_reg <= 1'b0;
      stream_zc_reg  <= {ZC_W{1'b0}};
      stream_ils_reg <= 3'd0;
      stop_req_reg   <= 1'b0;
    end else begin
      stop_req_reg <= stop_next;

      // Note which half holds the older of two loaded code blocks
      if (s_load_valid && s_load_ready && s_load_last) begin
        older_reg <= pending[!s_load_half] ? !s_load_half : s_load_half;
      end

      if (start_new) begin
        stream_run_reg <= 1'b1;
        stream_tag_reg <= !stream_tag_reg;
        stream_bg2_reg <= held_bg2[new_half];
        stream_zc_reg  <= held_zc[new_half*ZC_W+:ZC_W];
        stream_ils_reg <= held_ils[new_half*3+:3];
      end else if (stream_end) begin
        stream_run_reg <= 1'b0;
      end
    end
  end

  // Offer of the next stream iteration, registered so that the issue decision sees no join logic
  integer index;
  always @(posedge clk) begin
    if (!rst_n) begin
      prop_go_reg    <= 1'b0;
      prop_en_reg    <= 2'b00;
      prop_join_reg  <= 2'b00;
      prop_slot_reg  <= 2'b00;
      prop_iter_reg  <= {(2 * ITER_W) {1'b0}};
      prop_tent_reg  <= 2'b00;
      prop_defer_reg <= 2'b00;
      deferred_reg   <= 2'b00;
    end else begin
      prop_go_reg    <= |enable;
      prop_en_reg    <= enable;
      prop_join_reg  <= join_half;
      prop_defer_reg <= join_ready & ~join_half;

      // Note a join held at the start of a stream iteration, so that it waits no longer
      for (index = 0; index < 2; index = index + 1) begin
        if (pass_fire && prop_defer_reg[index]) deferred_reg[index] <= 1'b1;
        if (block_start[index]) deferred_reg[index] <= 1'b0;
      end
      for (index = 0; index < 2; index = index + 1) begin
        prop_slot_reg[index] <= join_half[index] ? next_slot[index] : cur_slot[index];
        prop_iter_reg[index*ITER_W+:ITER_W] <= join_half[index] ? 5'd1 :
            rd_iter[index*ITER_W+:ITER_W] + 5'd1;
        prop_tent_reg[index] <= eligible[index] && tentative[index];
      end
    end
  end

  assign stream_run = stream_run_reg;
  assign stream_tag = stream_tag_reg;
  assign cur_bg2 = stream_bg2_reg;
  assign cur_zc = stream_zc_reg;
  assign cur_ils = stream_ils_reg;
  assign pf_start = restart || start_new;
  assign pf_stop = stream_end && !start_new;
  assign stop_req = stop_req_reg;
  assign prop_go = prop_go_reg;
  assign prop_en = prop_en_reg;
  assign prop_join = prop_join_reg;
  assign prop_slot = prop_slot_reg;
  assign prop_iter = prop_iter_reg;
  assign prop_tent = prop_tent_reg;
  assign sched_idle = !stream_run_reg && (idle == 2'b11);

endmodule
