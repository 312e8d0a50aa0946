// Decoder code-block control of one lane half

`include "nrv_defs.vh"

module nrv_sched_half (
    input  wire                       clk,
    input  wire                       rst_n,
    // Load port of this half
    input  wire                       load_take,
    input  wire                       load_last,
    input  wire [    `NRV_RING_W-1:0] load_ring,
    // Input buffer
    input  wire                       ib_valid,
    // The input stage alone uses the LLR shift field
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [     `NRV_CBP_W-1:0] ib_params,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                       ib_release,
    // Abort and iteration pool
    input  wire                       abort_valid,
    input  wire [    `NRV_RING_W-1:0] abort_ring,
    output wire                       pool_req_valid,
    input  wire                       pool_req_ready,
    output wire [     `NRV_TAG_W-1:0] pool_req_tag,
    output wire [    `NRV_ITER_W-1:0] pool_req_iters,
    input  wire                       pool_grant_valid,
    input  wire                       pool_grant,
    output wire                       done_valid,
    output wire [     `NRV_TAG_W-1:0] done_tag,
    output wire [    `NRV_ITER_W-1:0] done_iters,
    output wire                       done_converged,
    output wire [`NRV_SKIP_CNT_W-1:0] done_skipped,
    // Output stage, this half's slots
    input  wire [                1:0] slot_free,
    input  wire [                1:0] hd_busy,
    output wire                       hd_free,
    output wire                       hd_commit_valid,
    output wire                       hd_commit_slot,
    output wire [     `NRV_CBR_W-1:0] hd_commit_result,
    output wire [               13:0] hd_commit_kprime,
    output wire [      `NRV_ZC_W-1:0] hd_commit_zc,
    // Stream control
    output wire                       pending,
    output wire                       join_ok,
    output wire                       held_bg2,
    output wire [      `NRV_ZC_W-1:0] held_zc,
    output wire [                2:0] held_ils,
    output wire [    `NRV_SKIP_W-1:0] held_thr,
    output wire [    `NRV_SKIP_W-1:0] live_thr,
    output wire                       live,
    output wire                       eligible,
    output wire                       tentative,
    output wire                       cur_slot,
    output wire                       next_slot,
    output wire [    `NRV_ITER_W-1:0] rd_iter,
    output wire                       idle,
    input  wire                       pass_fire,
    input  wire                       pass_en,
    input  wire                       pass_join,
    input  wire [                1:0] slot_quiet,
    output wire                       block_start,
    output wire                       start_slot,
    output wire [                1:0] slot_run,
    output wire [                7:0] slot_offsets,
    output wire [                9:0] slot_thr,
    output wire [  2*`NRV_ITER_W-1:0] slot_decided,
    // Convergence terms and decisions
    input  wire                       parity_valid,
    input  wire                       parity_slot,
    input  wire                       parity_iter,
    input  wire                       parity_any,
    input  wire                       changed_valid,
    input  wire                       changed_slot,
    input  wire                       changed_iter,
    input  wire                       skip_valid,
    input  wire [                1:0] skip_count,
    input  wire                       skip_slot,
    input  wire                       skip_iter,
    input  wire                       dec_valid,
    input  wire                       dec_slot,
    input  wire [    `NRV_ITER_W-1:0] dec_iter,
    input  wire                       ib_last_read,
    input  wire                       ib_last_slot,
    input  wire                       write_idle
);

  localparam ITER_W = `NRV_ITER_W;
  localparam ZC_W = `NRV_ZC_W;
  localparam TAG_W = `NRV_TAG_W;
  localparam RING_W = `NRV_RING_W;
  localparam SKIP_W = `NRV_SKIP_W;
  localparam SKIP_CNT_W = `NRV_SKIP_CNT_W;

  localparam ST_RUN = 2'd0;
  localparam ST_WAIT = 2'd1;
  localparam ST_POOL_REQ = 2'd2;
  localparam ST_POOL_WAIT = 2'd3;

  // Parameters of the code block in the input buffer
  wire ib_et = ib_params[`NRV_CBP_ET_EN];
  wire ib_pool = ib_params[`NRV_CBP_POOL_EN];
  wire [TAG_W-1:0] ib_tag = ib_params[`NRV_CBP_TAG];
  wire [ITER_W-1:0] ib_max_iter = ib_params[`NRV_CBP_MAX_ITER];

  // Run one iteration when the limit is zero, because a code block must not wait forever
  wire [ITER_W-1:0] ib_allowed = (ib_max_iter == {ITER_W{1'b0}}) ? 5'd1 : ib_max_iter;

  // Input buffer
  reg ib_block_reg;
  reg ib_loaded_reg;
  reg [RING_W-1:0] ib_ring_reg;
  reg ib_abort_reg;
  reg held_reg;
  reg ib_held_reg;
  reg ib_slot_reg;
  reg ib_release_reg;

  // Live code block
  reg live_reg;
  reg [1:0] state_reg;
  reg cur_slot_reg;
  reg next_slot_reg;
  reg [ITER_W-1:0] allowed_reg;
  reg [ITER_W-1:0] cap_reg;
  reg et_reg;
  reg pool_reg;
  reg [ITER_W-1:0] rd_iter_reg;

  // Slot contexts
  reg [1:0] ctx_active_reg;
  reg [1:0] ctx_done_reg;
  reg [1:0] ctx_abort_reg;
  reg oldest_reg;
  reg [TAG_W-1:0] ctx_tag_reg[0:1];
  reg [13:0] ctx_kprime_reg[0:1];
  reg [ZC_W-1:0] ctx_zc_reg[0:1];
  reg [3:0] ctx_offset_reg[0:1];
  reg [ITER_W-1:0] ctx_final_reg[0:1];
  reg [ITER_W-1:0] ctx_decided_reg[0:1];
  reg [ITER_W-1:0] ctx_iters_reg[0:1];
  reg [1:0] ctx_conv_reg;
  reg [1:0] ctx_aborted_reg;
  reg [1:0] parity_bad_reg[0:1];
  reg [1:0] changed_reg[0:1];
  reg [SKIP_W-1:0] ctx_thr_reg[0:1];
  reg [1:0] clean_last_reg;
  reg [5:0] skipped_reg[0:1][0:1];
  reg [SKIP_CNT_W-1:0] ctx_skipped_reg[0:1];

  // Start of a code block, into the running stream or at once as an aborted one
  wire load_first = load_take && !ib_block_reg;
  wire ib_abort_now = abort_valid && (ib_ring_reg == abort_ring);
  wire next_free = slot_free[next_slot_reg] && !ctx_active_reg[next_slot_reg];
  wire join_now = pass_fire && pass_join;
  wire start_abort = held_reg && ib_abort_reg && next_free && !join_now;
  wire start_now = join_now || start_abort;

  // Stream iteration of the code block
  wire step_now = pass_fire && pass_en && !pass_join && live_reg && (state_reg == ST_RUN);
  wire step_any = join_now || step_now;
  wire step_slot = join_now ? next_slot_reg : cur_slot_reg;
  wire [ITER_W-1:0] step_iter = join_now ? 5'd1 : rd_iter_reg + 5'd1;
  wire [ITER_W-1:0] step_allowed = join_now ? ib_allowed : allowed_reg;
  wire step_known = join_now ? (!ib_et && !ib_pool) : (!et_reg && !pool_reg);
  wire step_final = step_any && (step_iter == step_allowed);

  // A last iteration known in advance frees the half for the next stream iteration
  wire step_ending = step_final && step_known;

  // Decision of an iteration. An iteration that skipped a layer converges only when the one
  // before it was clean as well, because the skipped layers were last checked there.
  wire dec_clean = !parity_bad_reg[dec_slot][dec_iter[0]] && !changed_reg[dec_slot][dec_iter[0]];
  wire [5:0] dec_skipped = skipped_reg[dec_slot][dec_iter[0]];
  wire dec_conv = dec_clean && ((dec_skipped == 6'd0) || clean_last_reg[dec_slot]);
  wire [SKIP_CNT_W-1:0] dec_total = ctx_skipped_reg[dec_slot] +
      {{(SKIP_CNT_W - 6) {1'b0}}, dec_skipped};
  wire dec_open = dec_valid && ctx_active_reg[dec_slot] && !ctx_done_reg[dec_slot] &&
      !ctx_abort_reg[dec_slot];
  wire dec_live = dec_open && live_reg && (dec_slot == cur_slot_reg);
  wire dec_et_stop = dec_live && et_reg && dec_conv;
  wire dec_last = dec_live && (state_reg == ST_WAIT) && (dec_iter == allowed_reg);
  wire dec_pool = dec_last && !dec_et_stop && pool_reg && !dec_conv && (dec_iter < cap_reg);
  wire dec_stop = dec_et_stop || (dec_last && !dec_pool);
  wire dec_final = dec_open && !dec_live && (ctx_final_reg[dec_slot] != {ITER_W{1'b0}}) &&
      (dec_iter == ctx_final_reg[dec_slot]);

  // Pool answer
  wire pool_state = live_reg && ((state_reg == ST_POOL_REQ) || (state_reg == ST_POOL_WAIT));
  wire grant_now = live_reg &&
      (((state_reg == ST_POOL_REQ) && pool_req_ready && pool_grant_valid) ||
      ((state_reg == ST_POOL_WAIT) && pool_grant_valid));
  wire grant_more = grant_now && pool_grant && !ctx_abort_reg[cur_slot_reg];
  wire grant_stop = grant_now && !grant_more;

  // Finish per slot. An aborted code block finishes between two layers of the write side, where
  // every later layer of it is already masked, or on the answer to its pool request.
  reg [1:0] finish;
  reg [1:0] finish_conv;
  reg [1:0] finish_abort;
  reg [ITER_W-1:0] finish_iters[0:1];

  integer slot;
  integer parity;
  always @(*) begin
    for (slot = 0; slot < 2; slot = slot + 1) begin
      finish[slot] = 1'b0;
      finish_conv[slot] = 1'b0;
      finish_abort[slot] = 1'b0;
      finish_iters[slot] = ctx_decided_reg[slot];
      if (ctx_active_reg[slot] && !ctx_done_reg[slot] && ctx_abort_reg[slot] && write_idle &&
          !(pool_state && (cur_slot_reg == slot[0]))) begin
        finish[slot] = 1'b1;
        finish_abort[slot] = 1'b1;
      end
      if ((dec_stop || dec_final) && (dec_slot == slot[0])) begin
        finish[slot] = 1'b1;
        finish_conv[slot] = dec_conv;
        finish_iters[slot] = dec_iter;
      end
      if (grant_stop && (cur_slot_reg == slot[0])) begin
        finish[slot] = 1'b1;
        finish_abort[slot] = ctx_abort_reg[slot];
      end
    end
  end

  // Commit in start order once the slot's last hard decisions have left. An abort up to the cycle
  // of the commit turns the result into an aborted one.
  wire [1:0] commit_abort;
  assign commit_abort[0] = ctx_aborted_reg[0] || ctx_abort_reg[0] ||
      (abort_valid && (ctx_tag_reg[0][TAG_W-1-:RING_W] == abort_ring));
  assign commit_abort[1] = ctx_aborted_reg[1] || ctx_abort_reg[1] ||
      (abort_valid && (ctx_tag_reg[1][TAG_W-1-:RING_W] == abort_ring));

  wire commit0 = ctx_done_reg[0] && !hd_busy[0] && (!ctx_active_reg[1] || !oldest_reg);
  wire commit1 = ctx_done_reg[1] && !hd_busy[1] && (!ctx_active_reg[0] || oldest_reg) && !commit0;
  wire commit = commit0 || commit1;
  wire commit_slot = commit1;

  // Release the input buffer after the last read of the code block's first iteration, on any
  // finish of the code block that holds it, and at once for an aborted code block
  wire release_now = (ib_held_reg && !ib_release_reg &&
      ((ib_last_read && (ib_last_slot == ib_slot_reg)) || finish[ib_slot_reg])) || start_abort;

  // Input buffer and its code block
  always @(posedge clk) begin
    if (!rst_n) begin
      ib_block_reg   <= 1'b0;
      ib_loaded_reg  <= 1'b0;
      ib_ring_reg    <= {RING_W{1'b0}};
      ib_abort_reg   <= 1'b0;
      held_reg       <= 1'b0;
      ib_held_reg    <= 1'b0;
      ib_slot_reg    <= 1'b0;
      ib_release_reg <= 1'b0;
    end else begin
      ib_release_reg <= release_now && !ib_release_reg;
      if (ib_release_reg) ib_held_reg <= 1'b0;
      held_reg <= ib_valid && ib_block_reg && ib_loaded_reg && !ib_release_reg && !start_now;

      // Track the ring of a code block that is loading or waiting
      if (load_first) begin
        ib_block_reg <= 1'b1;
        ib_ring_reg  <= load_ring;
      end
      if (load_take && load_last) ib_loaded_reg <= 1'b1;
      if (abort_valid && ((ib_block_reg && (ib_ring_reg == abort_ring)) ||
                          (load_first && (load_ring == abort_ring)))) begin
        ib_abort_reg <= 1'b1;
      end

      if (start_now) begin
        ib_block_reg  <= 1'b0;
        ib_loaded_reg <= 1'b0;
        ib_abort_reg  <= 1'b0;
      end
      if (join_now) begin
        ib_held_reg <= 1'b1;
        ib_slot_reg <= next_slot_reg;
      end
    end
  end

  // Live code block
  always @(posedge clk) begin
    if (!rst_n) begin
      live_reg      <= 1'b0;
      state_reg     <= ST_RUN;
      cur_slot_reg  <= 1'b0;
      next_slot_reg <= 1'b0;
      allowed_reg   <= {ITER_W{1'b0}};
      cap_reg       <= {ITER_W{1'b0}};
      et_reg        <= 1'b0;
      pool_reg      <= 1'b0;
      rd_iter_reg   <= {ITER_W{1'b0}};
    end else begin
      if (start_now) next_slot_reg <= !next_slot_reg;
      if (join_now) begin
        live_reg     <= 1'b1;
        cur_slot_reg <= next_slot_reg;
        allowed_reg  <= ib_allowed;
        cap_reg      <= ib_params[`NRV_CBP_ITER_CAP];
        et_reg       <= ib_et;
        pool_reg     <= ib_pool;
      end

      // Count the iteration at the first read of each stream iteration the code block takes part in
      if (step_any) begin
        rd_iter_reg <= step_iter;
        state_reg   <= step_final ? ST_WAIT : ST_RUN;
      end

      if (dec_pool) state_reg <= ST_POOL_REQ;
      if (live_reg && (state_reg == ST_POOL_REQ) && pool_req_ready) state_reg <= ST_POOL_WAIT;
      if (grant_more) begin
        allowed_reg <= allowed_reg + 5'd1;
        state_reg   <= ST_RUN;
      end

      if (live_reg && finish[cur_slot_reg]) live_reg <= 1'b0;
      if (step_ending) live_reg <= 1'b0;
    end
  end

  // Slot contexts
  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_active_reg  <= 2'b00;
      ctx_done_reg    <= 2'b00;
      ctx_abort_reg   <= 2'b00;
      ctx_conv_reg    <= 2'b00;
      ctx_aborted_reg <= 2'b00;
      oldest_reg      <= 1'b0;
      clean_last_reg  <= 2'b00;
      for (slot = 0; slot < 2; slot = slot + 1) begin
        ctx_tag_reg[slot]     <= {TAG_W{1'b0}};
        ctx_kprime_reg[slot]  <= 14'd0;
        ctx_zc_reg[slot]      <= {ZC_W{1'b0}};
        ctx_offset_reg[slot]  <= 4'd0;
        ctx_final_reg[slot]   <= {ITER_W{1'b0}};
        ctx_decided_reg[slot] <= {ITER_W{1'b0}};
        ctx_iters_reg[slot]   <= {ITER_W{1'b0}};
        parity_bad_reg[slot]  <= 2'b00;
        changed_reg[slot]     <= 2'b00;
        ctx_thr_reg[slot]     <= {SKIP_W{1'b0}};
        ctx_skipped_reg[slot] <= {SKIP_CNT_W{1'b0}};
        skipped_reg[slot][0]  <= 6'd0;
        skipped_reg[slot][1]  <= 6'd0;
      end
    end else begin
      for (slot = 0; slot < 2; slot = slot + 1) begin
        // Accumulate convergence terms per slot and iteration parity
        if (parity_valid && parity_any && (parity_slot == slot[0]) && slot_run[slot]) begin
          parity_bad_reg[slot][parity_iter] <= 1'b1;
        end
        if (changed_valid && (changed_slot == slot[0])) changed_reg[slot][changed_iter] <= 1'b1;

        // Count skipped layers per slot and iteration parity, from zero at each iteration start
        for (parity = 0; parity < 2; parity = parity + 1) begin
          skipped_reg[slot][parity] <=
              ((step_any && (step_slot == slot[0]) && (step_iter[0] == parity[0])) ? 6'd0 :
              skipped_reg[slot][parity]) +
              ((skip_valid && (skip_slot == slot[0]) && (skip_iter == parity[0])) ?
              {4'd0, skip_count} : 6'd0);
        end

        // A code block that has finished but not yet committed is aborted as well
        if (abort_valid && ctx_active_reg[slot] &&
            (ctx_tag_reg[slot][TAG_W-1-:RING_W] == abort_ring)) begin
          ctx_abort_reg[slot] <= 1'b1;
        end

        if (finish[slot]) begin
          ctx_done_reg[slot]    <= 1'b1;
          ctx_conv_reg[slot]    <= finish_conv[slot];
          ctx_aborted_reg[slot] <= finish_abort[slot];
          ctx_iters_reg[slot]   <= finish_iters[slot];
        end
      end

      // Consume a decision, and add the skipped layers of an iteration decided with the half
      // enabled to the code block's total
      if (dec_valid) begin
        parity_bad_reg[dec_slot][dec_iter[0]] <= 1'b0;
        changed_reg[dec_slot][dec_iter[0]]    <= 1'b0;
        clean_last_reg[dec_slot]              <= dec_clean;
        if (ctx_active_reg[dec_slot]) begin
          ctx_decided_reg[dec_slot] <= dec_iter;
          ctx_skipped_reg[dec_slot] <= dec_total;
        end
      end

      if (start_now) begin
        ctx_active_reg[next_slot_reg] <= 1'b1;
        ctx_done_reg[next_slot_reg] <= start_abort;
        ctx_abort_reg[next_slot_reg] <= join_now && (ib_abort_reg || ib_abort_now);
        ctx_conv_reg[next_slot_reg] <= 1'b0;
        ctx_aborted_reg[next_slot_reg] <= start_abort;
        ctx_iters_reg[next_slot_reg] <= {ITER_W{1'b0}};
        ctx_tag_reg[next_slot_reg] <= ib_tag;
        ctx_kprime_reg[next_slot_reg] <= ib_params[`NRV_CBP_KPRIME];
        ctx_zc_reg[next_slot_reg] <= ib_params[`NRV_CBP_ZC];
        ctx_offset_reg[next_slot_reg] <= ib_params[`NRV_CBP_OFFSET];
        ctx_final_reg[next_slot_reg] <= {ITER_W{1'b0}};
        ctx_decided_reg[next_slot_reg] <= {ITER_W{1'b0}};
        parity_bad_reg[next_slot_reg] <= 2'b00;
        changed_reg[next_slot_reg] <= 2'b00;
        ctx_thr_reg[next_slot_reg] <= ib_params[`NRV_CBP_SKIP_THR];
        clean_last_reg[next_slot_reg] <= 1'b0;
        skipped_reg[next_slot_reg][0] <= 6'd0;
        skipped_reg[next_slot_reg][1] <= 6'd0;
        ctx_skipped_reg[next_slot_reg] <= {SKIP_CNT_W{1'b0}};
        oldest_reg <= ctx_active_reg[!next_slot_reg] ? !next_slot_reg : next_slot_reg;
      end

      // A last iteration known in advance is decided by the write side alone
      if (step_ending) ctx_final_reg[step_slot] <= step_allowed;

      if (commit) begin
        ctx_active_reg[commit_slot] <= 1'b0;
        ctx_done_reg[commit_slot]   <= 1'b0;
        ctx_abort_reg[commit_slot]  <= 1'b0;
        oldest_reg                  <= !commit_slot;
      end
    end
  end

  // Stream control
  assign pending = ib_block_reg && ib_loaded_reg;
  assign join_ok = held_reg && !ib_abort_reg && next_free && slot_quiet[next_slot_reg];
  assign held_bg2 = ib_params[`NRV_CBP_BG2];
  assign held_zc = ib_params[`NRV_CBP_ZC];
  assign held_ils = ib_params[`NRV_CBP_ILS];
  assign held_thr = ib_params[`NRV_CBP_SKIP_THR];
  assign live_thr = ctx_thr_reg[cur_slot_reg];
  assign live = live_reg;
  assign eligible = live_reg && (state_reg == ST_RUN) && !ctx_abort_reg[cur_slot_reg];
  assign tentative = et_reg && (ctx_decided_reg[cur_slot_reg] != rd_iter_reg);
  assign cur_slot = cur_slot_reg;
  assign next_slot = next_slot_reg;
  assign rd_iter = rd_iter_reg;
  assign idle = !ib_block_reg && (ctx_active_reg == 2'b00);
  assign block_start = start_now;
  assign start_slot = next_slot_reg;
  assign slot_run = ctx_active_reg & ~ctx_done_reg & ~ctx_abort_reg;
  assign slot_offsets = {ctx_offset_reg[1], ctx_offset_reg[0]};
  assign slot_thr = {ctx_thr_reg[1], ctx_thr_reg[0]};
  assign slot_decided = {ctx_decided_reg[1], ctx_decided_reg[0]};

  // Outputs
  assign ib_release = ib_release_reg;
  assign hd_free = next_free;

  assign pool_req_valid = live_reg && (state_reg == ST_POOL_REQ);
  assign pool_req_tag = ctx_tag_reg[cur_slot_reg];
  assign pool_req_iters = rd_iter_reg;

  assign done_valid = commit;
  assign done_tag = ctx_tag_reg[commit_slot];
  assign done_iters = ctx_iters_reg[commit_slot];
  assign done_converged = ctx_conv_reg[commit_slot] && !commit_abort[commit_slot];
  assign done_skipped = ctx_skipped_reg[commit_slot];

  assign hd_commit_valid = commit;
  assign hd_commit_slot = commit_slot;
  assign hd_commit_result = {
    ctx_tag_reg[commit_slot],
    commit_abort[commit_slot],
    ctx_conv_reg[commit_slot] && !commit_abort[commit_slot],
    ctx_iters_reg[commit_slot]
  };
  assign hd_commit_kprime = ctx_kprime_reg[commit_slot];
  assign hd_commit_zc = ctx_zc_reg[commit_slot];

endmodule
