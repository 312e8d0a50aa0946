// Decoder block and iteration control

`include "nrv_defs.vh"

module nrv_sched_block (
    input  wire                   clk,
    input  wire                   rst_n,
    // Load side, for abort of a block not yet started
    input  wire                   s_load_valid,
    input  wire                   s_load_ready,
    input  wire [`NRV_RING_W-1:0] s_load_ring,
    // Input buffer
    input  wire                   ib_valid,
    // The input stage alone uses the LLR shift field
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ `NRV_CBP_W-1:0] ib_params,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                   ib_release,
    // Abort and iteration pool
    input  wire                   abort_valid,
    input  wire [`NRV_RING_W-1:0] abort_ring,
    output wire                   pool_req_valid,
    input  wire                   pool_req_ready,
    output wire [ `NRV_TAG_W-1:0] pool_req_tag,
    input  wire                   pool_grant_valid,
    input  wire                   pool_grant,
    output wire                   done_valid,
    output wire [ `NRV_TAG_W-1:0] done_tag,
    output wire [`NRV_ITER_W-1:0] done_iters,
    output wire                   done_converged,
    // Output stage
    input  wire [            1:0] slot_free,
    input  wire [            1:0] hd_busy,
    output wire                   hd_commit_valid,
    output wire                   hd_commit_slot,
    output wire [ `NRV_CBR_W-1:0] hd_commit_result,
    output wire [           13:0] hd_commit_kprime,
    output wire [  `NRV_ZC_W-1:0] hd_commit_zc,
    // Read issue
    input  wire                   r0_valid,
    input  wire                   r0_fire,
    input  wire                   r0_first,
    input  wire                   r0_iter_first,
    input  wire                   r0_iter_last,
    input  wire [`NRV_ITER_W-1:0] eff_iter,
    input  wire [`NRV_ITER_W-1:0] rd_iter,
    input  wire                   ib_last_read,
    input  wire                   read_empty,
    output wire                   run,
    output wire                   pf_start,
    output wire                   pf_stop,
    output wire                   block_start,
    output wire                   start_slot,
    output wire                   finish,
    output wire                   cur_slot,
    output wire                   cur_bg2,
    output wire [  `NRV_ZC_W-1:0] cur_zc,
    output wire [            2:0] cur_ils,
    output wire                   cur_abort,
    output wire [`NRV_ITER_W-1:0] allowed,
    output wire [`NRV_ITER_W-1:0] decided,
    output wire [            7:0] slot_offsets,
    output wire [            1:0] slot_bg2,
    // Convergence terms
    input  wire                   parity_valid,
    input  wire                   parity_slot,
    input  wire                   parity_iter,
    input  wire                   parity_any,
    input  wire                   changed_valid,
    input  wire                   changed_slot,
    input  wire                   changed_iter,
    input  wire                   dec_valid,
    input  wire                   dec_slot,
    input  wire [`NRV_ITER_W-1:0] dec_iter,
    input  wire                   write_empty
);

  localparam ITER_W = `NRV_ITER_W;
  localparam ZC_W = `NRV_ZC_W;
  localparam TAG_W = `NRV_TAG_W;

  localparam ST_IDLE = 3'd0;
  localparam ST_RUN = 3'd1;
  localparam ST_WAIT = 3'd2;
  localparam ST_POOL_REQ = 3'd3;
  localparam ST_POOL_WAIT = 3'd4;
  localparam ST_DRAIN = 3'd5;

  // Block parameters of the input buffer
  wire ib_bg2 = ib_params[`NRV_CBP_BG2];
  wire [ZC_W-1:0] ib_zc = ib_params[`NRV_CBP_ZC];
  wire [TAG_W-1:0] ib_tag = ib_params[`NRV_CBP_TAG];
  wire [ITER_W-1:0] ib_max_iter = ib_params[`NRV_CBP_MAX_ITER];

  // Read-side block state
  reg [2:0] state_reg;
  reg cur_slot_reg;
  reg next_slot_reg;
  reg cur_bg2_reg;
  reg [ZC_W-1:0] cur_zc_reg;
  reg [2:0] cur_ils_reg;
  reg [ITER_W-1:0] cur_cap_reg;
  reg cur_et_reg;
  reg cur_pool_reg;
  reg [TAG_W-1:0] cur_tag_reg;
  reg cur_abort_reg;
  reg [ITER_W-1:0] allowed_reg;
  reg ib_held_reg;
  reg ib_release_reg;
  reg ib_block_reg;
  reg [`NRV_RING_W-1:0] ib_ring_reg;
  reg ib_abort_reg;

  // Slot contexts
  reg [1:0] ctx_active_reg;
  reg [1:0] ctx_commit_reg;
  reg oldest_reg;
  reg [TAG_W-1:0] ctx_tag_reg[0:1];
  reg [13:0] ctx_kprime_reg[0:1];
  reg [ZC_W-1:0] ctx_zc_reg[0:1];
  reg [3:0] ctx_offset_reg[0:1];
  reg [1:0] ctx_bg2_reg;
  reg [ITER_W-1:0] ctx_final_reg[0:1];
  reg [ITER_W-1:0] ctx_decided_reg[0:1];
  reg [ITER_W-1:0] ctx_iters_reg[0:1];
  reg [1:0] ctx_conv_reg;
  reg [1:0] ctx_aborted_reg;
  reg [1:0] parity_bad_reg[0:1];
  reg [1:0] changed_reg[0:1];

  wire abort_stop = cur_abort_reg && r0_first;
  wire overlap_end = r0_fire && r0_iter_last && (eff_iter == allowed_reg) && !cur_et_reg &&
      !cur_pool_reg;

  // Convergence decision of one iteration
  wire dec_conv = !parity_bad_reg[dec_slot][dec_iter[0]] && !changed_reg[dec_slot][dec_iter[0]];
  wire dec_cur = dec_valid && (dec_slot == cur_slot_reg) && (state_reg != ST_IDLE);
  wire dec_final = dec_valid && (ctx_final_reg[dec_slot] != 5'd0) &&
      (dec_iter == ctx_final_reg[dec_slot]);

  // Finish of the current block
  wire run_stop_conv = dec_cur && (state_reg == ST_RUN) && cur_et_reg && dec_conv && !cur_abort_reg;
  wire wait_decide = dec_cur && (state_reg == ST_WAIT) && (dec_iter == allowed_reg);
  wire wait_pool = wait_decide && !cur_abort_reg && !dec_conv && cur_pool_reg &&
      (dec_iter < cur_cap_reg);
  wire wait_finish = wait_decide && !wait_pool;
  wire grant_now = ((state_reg == ST_POOL_REQ) && pool_req_ready && pool_grant_valid) ||
      ((state_reg == ST_POOL_WAIT) && pool_grant_valid);
  wire grant_more = grant_now && pool_grant && !cur_abort_reg;
  wire grant_finish = grant_now && !grant_more;
  wire pipe_empty = read_empty && write_empty;
  wire drain_finish = (state_reg == ST_DRAIN) && pipe_empty;
  wire block_finish = run_stop_conv || wait_finish || grant_finish || drain_finish;
  wire finish_conv = (run_stop_conv || wait_finish) && dec_conv && !cur_abort_reg;
  wire finish_abort = cur_abort_reg;
  wire [ITER_W-1:0] finish_iters = (run_stop_conv || wait_finish) ? dec_iter :
      ctx_decided_reg[cur_slot_reg];

  // Start of the next block
  wire start_ok = (state_reg == ST_IDLE) && ib_valid && !ib_held_reg && !ib_release_reg &&
      slot_free[next_slot_reg] && !ctx_active_reg[next_slot_reg];
  wire start_abort = ib_abort_reg || (abort_valid && (ib_tag[15:13] == abort_ring));

  // Commit in start order once the slot's last hard decisions have left
  wire commit0 = ctx_commit_reg[0] && !hd_busy[0] && (!ctx_active_reg[1] || !oldest_reg);
  wire commit1 = ctx_commit_reg[1] && !hd_busy[1] && (!ctx_active_reg[0] || oldest_reg) && !commit0;
  wire commit = commit0 || commit1;
  wire commit_slot = commit1;

  // Release the input buffer after the last read of iteration 1
  wire release_now = (ib_last_read && ib_held_reg) || (block_finish && ib_held_reg && !ib_release_reg);

  // Block control
  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= ST_IDLE;
      cur_slot_reg   <= 1'b0;
      next_slot_reg  <= 1'b0;
      cur_bg2_reg    <= 1'b0;
      cur_zc_reg     <= {ZC_W{1'b0}};
      cur_ils_reg    <= 3'd0;
      cur_cap_reg    <= {ITER_W{1'b0}};
      cur_et_reg     <= 1'b0;
      cur_pool_reg   <= 1'b0;
      cur_tag_reg    <= {TAG_W{1'b0}};
      cur_abort_reg  <= 1'b0;
      allowed_reg    <= {ITER_W{1'b0}};
      ib_held_reg    <= 1'b0;
      ib_release_reg <= 1'b0;
      ib_block_reg   <= 1'b0;
      ib_ring_reg    <= {`NRV_RING_W{1'b0}};
      ib_abort_reg   <= 1'b0;
    end else begin
      ib_release_reg <= release_now && !ib_release_reg;
      if (ib_release_reg) ib_held_reg <= 1'b0;

      // Track the ring of a block that is loading or waiting
      if (s_load_valid && s_load_ready && !ib_block_reg) begin
        ib_block_reg <= 1'b1;
        ib_ring_reg  <= s_load_ring;
      end
      if (abort_valid && ib_block_reg && (ib_ring_reg == abort_ring)) ib_abort_reg <= 1'b1;
      if (abort_valid && s_load_valid && s_load_ready && !ib_block_reg && (s_load_ring == abort_ring)) begin
        ib_abort_reg <= 1'b1;
      end
      if (abort_valid && (state_reg != ST_IDLE) && (cur_tag_reg[15:13] == abort_ring)) begin
        cur_abort_reg <= 1'b1;
      end

      case (state_reg)
        ST_IDLE: begin
          if (start_ok) begin
            cur_slot_reg  <= next_slot_reg;
            next_slot_reg <= !next_slot_reg;
            cur_bg2_reg   <= ib_bg2;
            cur_zc_reg    <= ib_zc;
            cur_ils_reg   <= ib_params[`NRV_CBP_ILS];
            cur_cap_reg   <= ib_params[`NRV_CBP_ITER_CAP];
            cur_et_reg    <= ib_params[`NRV_CBP_ET_EN];
            cur_pool_reg  <= ib_params[`NRV_CBP_POOL_EN];
            cur_tag_reg   <= ib_tag;
            cur_abort_reg <= start_abort;
            // Run one iteration when the limit is zero, because a block must not wait forever
            allowed_reg   <= (ib_max_iter == {ITER_W{1'b0}}) ? 5'd1 : ib_max_iter;
            ib_held_reg   <= 1'b1;
            ib_block_reg  <= 1'b0;
            ib_abort_reg  <= 1'b0;
            state_reg     <= start_abort ? ST_DRAIN : ST_RUN;
          end
        end
        ST_RUN: begin
          if (overlap_end) begin
            state_reg <= ST_IDLE;
          end else if (r0_valid && abort_stop) begin
            state_reg <= ST_DRAIN;
          end else if (r0_valid && r0_iter_first && (rd_iter == allowed_reg)) begin
            state_reg <= ST_WAIT;
          end
        end
        ST_WAIT: begin
          if (wait_pool) state_reg <= ST_POOL_REQ;
          else if (cur_abort_reg && !dec_cur) state_reg <= ST_DRAIN;
        end
        ST_POOL_REQ: begin
          if (pool_req_ready) state_reg <= ST_POOL_WAIT;
        end
        ST_POOL_WAIT: ;
        default: ;
      endcase

      if (grant_more) begin
        allowed_reg <= allowed_reg + 5'd1;
        state_reg   <= ST_RUN;
      end

      if (block_finish) state_reg <= ST_IDLE;
    end
  end

  // Slot contexts
  integer slot;
  always @(posedge clk) begin
    if (!rst_n) begin
      ctx_active_reg  <= 2'b00;
      ctx_commit_reg  <= 2'b00;
      ctx_conv_reg    <= 2'b00;
      ctx_aborted_reg <= 2'b00;
      ctx_bg2_reg     <= 2'b00;
      oldest_reg      <= 1'b0;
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
      end
    end else begin
      // Accumulate convergence terms per slot and iteration parity
      if (parity_valid && parity_any) parity_bad_reg[parity_slot][parity_iter] <= 1'b1;
      if (changed_valid) changed_reg[changed_slot][changed_iter] <= 1'b1;

      // Consume a decision
      if (dec_valid) begin
        ctx_decided_reg[dec_slot] <= dec_iter;
        parity_bad_reg[dec_slot][dec_iter[0]] <= 1'b0;
        changed_reg[dec_slot][dec_iter[0]] <= 1'b0;
      end
      if (dec_final) begin
        ctx_commit_reg[dec_slot]  <= 1'b1;
        ctx_conv_reg[dec_slot]    <= dec_conv;
        ctx_aborted_reg[dec_slot] <= 1'b0;
        ctx_iters_reg[dec_slot]   <= dec_iter;
        ctx_final_reg[dec_slot]   <= {ITER_W{1'b0}};
      end

      if (overlap_end) ctx_final_reg[cur_slot_reg] <= allowed_reg;

      if (block_finish) begin
        ctx_commit_reg[cur_slot_reg]  <= 1'b1;
        ctx_conv_reg[cur_slot_reg]    <= finish_conv;
        ctx_aborted_reg[cur_slot_reg] <= finish_abort;
        ctx_iters_reg[cur_slot_reg]   <= finish_iters;
      end

      if (start_ok) begin
        ctx_active_reg[next_slot_reg] <= 1'b1;
        ctx_tag_reg[next_slot_reg] <= ib_tag;
        ctx_kprime_reg[next_slot_reg] <= ib_params[`NRV_CBP_KPRIME];
        ctx_zc_reg[next_slot_reg] <= ib_zc;
        ctx_offset_reg[next_slot_reg] <= ib_params[`NRV_CBP_OFFSET];
        ctx_bg2_reg[next_slot_reg] <= ib_bg2;
        ctx_final_reg[next_slot_reg] <= {ITER_W{1'b0}};
        ctx_decided_reg[next_slot_reg] <= {ITER_W{1'b0}};
        parity_bad_reg[next_slot_reg] <= 2'b00;
        changed_reg[next_slot_reg] <= 2'b00;
        oldest_reg <= ctx_active_reg[!next_slot_reg] ? !next_slot_reg : next_slot_reg;
      end

      if (commit) begin
        ctx_active_reg[commit_slot] <= 1'b0;
        ctx_commit_reg[commit_slot] <= 1'b0;
        oldest_reg                  <= !commit_slot;
      end
    end
  end

  // Read issue
  assign run = (state_reg == ST_RUN);
  assign pf_start = start_ok && !start_abort;
  assign pf_stop = block_finish || overlap_end || (state_reg == ST_IDLE);
  assign block_start = start_ok;
  assign start_slot = next_slot_reg;
  assign finish = block_finish;
  assign cur_slot = cur_slot_reg;
  assign cur_bg2 = cur_bg2_reg;
  assign cur_zc = cur_zc_reg;
  assign cur_ils = cur_ils_reg;
  assign cur_abort = cur_abort_reg;
  assign allowed = allowed_reg;
  assign decided = ctx_decided_reg[cur_slot_reg];
  assign slot_offsets = {ctx_offset_reg[1], ctx_offset_reg[0]};
  assign slot_bg2 = ctx_bg2_reg;

  // Outputs
  assign ib_release = ib_release_reg;

  assign pool_req_valid = (state_reg == ST_POOL_REQ);
  assign pool_req_tag = cur_tag_reg;

  assign done_valid = commit;
  assign done_tag = ctx_tag_reg[commit_slot];
  assign done_iters = ctx_iters_reg[commit_slot];
  assign done_converged = ctx_conv_reg[commit_slot];

  assign hd_commit_valid = commit;
  assign hd_commit_slot = commit_slot;
  assign hd_commit_result = {
    ctx_tag_reg[commit_slot],
    ctx_aborted_reg[commit_slot],
    ctx_conv_reg[commit_slot],
    ctx_iters_reg[commit_slot]
  };
  assign hd_commit_kprime = ctx_kprime_reg[commit_slot];
  assign hd_commit_zc = ctx_zc_reg[commit_slot];

endmodule
