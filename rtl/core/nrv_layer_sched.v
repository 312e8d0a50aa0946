// Decoder layer scheduler

`include "nrv_defs.vh"

module nrv_layer_sched #(
    // Edges per iteration, smaller only in the formal build
    parameter [8:0] EDGES_BG1 = 9'd316,
    parameter [8:0] EDGES_BG2 = 9'd197
) (
    input  wire                    clk,
    input  wire                    rst_n,
    // Load side, for abort of a block not yet started
    input  wire                    s_load_valid,
    input  wire                    s_load_ready,
    input  wire [ `NRV_RING_W-1:0] s_load_ring,
    // Input buffer
    input  wire                    ib_valid,
    // The input stage alone uses the LLR shift field
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  `NRV_CBP_W-1:0] ib_params,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                    ib_release,
    output wire                    ib_rd_en,
    output wire [             6:0] ib_rd_col,
    // Abort and iteration pool
    input  wire                    abort_valid,
    input  wire [ `NRV_RING_W-1:0] abort_ring,
    output wire                    pool_req_valid,
    input  wire                    pool_req_ready,
    output wire [  `NRV_TAG_W-1:0] pool_req_tag,
    output wire [ `NRV_ITER_W-1:0] pool_req_iters,
    input  wire                    pool_grant_valid,
    input  wire                    pool_grant,
    output wire                    done_valid,
    output wire [  `NRV_TAG_W-1:0] done_tag,
    output wire [ `NRV_ITER_W-1:0] done_iters,
    output wire                    done_converged,
    // Output stage
    input  wire [             1:0] slot_free,
    output wire                    hd_wr_en,
    output wire                    hd_wr_slot,
    output wire [             4:0] hd_wr_col,
    output wire [`NRV_SHIFT_W-1:0] hd_wr_shift,
    output wire                    hd_commit_valid,
    output wire                    hd_commit_slot,
    output wire [  `NRV_CBR_W-1:0] hd_commit_result,
    output wire [            13:0] hd_commit_kprime,
    output wire [   `NRV_ZC_W-1:0] hd_commit_zc,
    // Datapath read issue
    output wire                    p_rd_en,
    output wire [             6:0] p_rd_col,
    output wire                    sign_rd_en,
    output wire [             8:0] sign_rd_edge,
    output wire                    min_en,
    output wire                    min_wr_en,
    output wire [             5:0] min_addr,
    output wire                    min_fin_sel,
    output wire                    r1_from_ib,
    output wire                    r1_fwd_new,
    output wire                    r1_fwd_old,
    output wire [   `NRV_ZC_W-1:0] r1_zc,
    output wire [`NRV_SHIFT_W-1:0] r1_shift,
    output wire                    r1_old_load,
    output wire                    r1_old_zero,
    output wire [             4:0] r2_pos,
    output wire                    r5_valid,
    output wire                    r5_first,
    output wire                    r5_last,
    output wire [             4:0] r5_pos,
    output wire [             3:0] r5_offset,
    output wire                    r5_fin_sel,
    output wire [             5:0] r5_qslot,
    input  wire                    r6_parity_any,
    // Datapath write phase
    output wire                    q_rd_en,
    output wire [             5:0] q_rd_slot,
    output wire [             4:0] w_pos,
    output wire                    w_fin_sel,
    output wire                    wb_valid,
    output wire [             6:0] wb_col,
    output wire [             8:0] wb_edge,
    input  wire                    wb_changed_any
);

  localparam ITER_W = `NRV_ITER_W;
  localparam ZC_W = `NRV_ZC_W;
  localparam SH_W = `NRV_SHIFT_W;
  localparam TAG_W = `NRV_TAG_W;
  localparam COLS = 68;
  localparam SYS_BG1 = 7'd22;
  localparam SYS_BG2 = 7'd10;
  localparam QSLOTS = 64;
  localparam PF_STAGES = 7;
  localparam R0 = PF_STAGES - 1;
  localparam LAYER_FIFO_DEPTH = 4;
  localparam signed [8:0] STATE_WRITES_LEFT = 9'sd5;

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
  reg [ITER_W-1:0] rd_iter_reg;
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
  reg [ITER_W-1:0] ctx_final_reg[0:1];
  reg [ITER_W-1:0] ctx_decided_reg[0:1];
  reg [ITER_W-1:0] ctx_iters_reg[0:1];
  reg [1:0] ctx_conv_reg;
  reg [1:0] ctx_aborted_reg;
  reg [1:0] parity_bad_reg[0:1];
  reg [1:0] changed_reg[0:1];
  reg [45:0] written_reg[0:1];
  reg [COLS-1:0] pending_reg[0:1];

  // Prefetch pipeline
  reg [8:0] pf_index_reg;
  reg pf_run_reg;
  reg [PF_STAGES-1:0] pf_valid_reg;
  wire [8:0] rom_edge;
  wire [6:0] rom_col;
  wire [5:0] rom_row;
  wire [4:0] rom_pos;
  wire rom_first;
  wire rom_last;
  wire rom_first_read;
  wire [8:0] rom_prev_edge;
  wire [4:0] rom_wr_pos;
  wire rom_wr_last;
  wire [8:0] edges_per_iter = cur_bg2_reg ? EDGES_BG2 : EDGES_BG1;

  // Prefetch fields, indexed by stage
  reg [8:0] pf_index_s[0:PF_STAGES-1];
  reg [8:0] pf_edge_s[0:PF_STAGES-1];
  reg [8:0] pf_prev_s[0:PF_STAGES-1];
  reg [6:0] pf_col_s[0:PF_STAGES-1];
  reg [5:0] pf_row_s[0:PF_STAGES-1];
  reg [4:0] pf_pos_s[0:PF_STAGES-1];
  reg [PF_STAGES-1:0] pf_first_s;
  reg [PF_STAGES-1:0] pf_last_s;
  reg [PF_STAGES-1:0] pf_first_read_s;

  wire [SH_W-1:0] value_raw;
  wire [SH_W-1:0] prev_raw;
  wire [SH_W-1:0] r0_vmod;
  wire [SH_W-1:0] r0_delta;

  // Issue stage fields
  wire r0_valid = pf_valid_reg[R0];
  wire [8:0] r0_index = pf_index_s[R0];
  wire [8:0] r0_edge = pf_edge_s[R0];
  wire [6:0] r0_col = pf_col_s[R0];
  wire [5:0] r0_row = pf_row_s[R0];
  wire [4:0] r0_pos = pf_pos_s[R0];
  wire r0_first = pf_first_s[R0];
  wire r0_last = pf_last_s[R0];
  wire r0_first_read = pf_first_read_s[R0];
  wire r0_iter_first = (r0_index == 9'd0);
  wire r0_iter_last = (r0_index == edges_per_iter - 9'd1);

  // Shared pipeline bookkeeping
  reg [QSLOTS-1:0] qvalid_reg;
  reg [5:0] alloc_reg;
  reg [7:0] pend_reg;
  reg [4:0] prev_degree_reg;
  reg fin_toggle_reg;
  reg [6:0] side_col_reg[0:QSLOTS-1];
  reg [SH_W-1:0] side_vmod_reg[0:QSLOTS-1];
  reg [8:0] side_edge_reg[0:QSLOTS-1];
  reg [QSLOTS-1:0] side_sys_reg;

  // Read pipeline control, stages 1 to 6
  reg [6:1] rv_reg;
  reg [5:1] rfirst_reg;
  reg [6:1] rlast_reg;
  reg [6:1] rslot_reg;
  reg [2:1] riter_last_reg;
  reg [ITER_W-1:0] riter_reg[1:6];
  reg [4:0] rpos_reg[1:6];
  reg [5:0] rqslot_reg[1:6];
  reg [5:1] rfin_reg;
  reg r1_from_ib_reg;
  reg r1_fwd_new_reg;
  reg r1_fwd_old_reg;
  reg [ZC_W-1:0] r1_zc_reg;
  reg [SH_W-1:0] r1_shift_reg;
  reg r1_old_zero_reg;

  // Layer records between read and write phases
  reg [5:0] lf_base_reg[0:LAYER_FIFO_DEPTH-1];
  reg [8:0] lf_start_reg[0:LAYER_FIFO_DEPTH-1];
  reg [ITER_W-1:0] lf_iter_reg[0:LAYER_FIFO_DEPTH-1];
  reg [LAYER_FIFO_DEPTH-1:0] lf_slot_reg;
  reg [LAYER_FIFO_DEPTH-1:0] lf_bg2_reg;
  reg [LAYER_FIFO_DEPTH-1:0] lf_iter_last_reg;
  reg [LAYER_FIFO_DEPTH-1:0] lf_fin_reg;
  reg [1:0] lf_head_reg;
  reg [1:0] lf_tail_reg;
  reg [2:0] lf_count_reg;
  reg [2:0] fin_ready_reg;

  // Write sequencer and write pipeline
  reg ws_active_reg;
  reg [8:0] ws_index_reg;
  reg [5:0] ws_base_reg;
  reg [ITER_W-1:0] ws_iter_reg;
  reg ws_slot_reg;
  reg ws_bg2_reg;
  reg ws_iter_last_reg;
  reg ws_fin_reg;
  reg wm1_valid_reg;
  reg [5:0] wm1_qslot_reg;
  reg [4:0] wm1_pos_reg;
  reg wm1_slot_reg;
  reg wm1_fin_reg;
  reg [ITER_W-1:0] wm1_iter_reg;
  reg wm1_dec_reg;
  reg w_valid_reg;
  reg [4:0] w_pos_reg;
  reg w_slot_reg;
  reg w_fin_reg;
  reg [6:0] w_col_reg;
  reg [8:0] w_edge_reg;
  reg [SH_W-1:0] w_vmod_reg;
  reg w_sys_reg;
  reg [ITER_W-1:0] w_iter_reg;
  reg w_dec_reg;
  reg wb_valid_reg;
  reg wb_slot_reg;
  reg [6:0] wb_col_reg;
  reg [8:0] wb_edge_reg;
  reg [SH_W-1:0] wb_vmod_reg;
  reg wb_sys_reg;
  reg [ITER_W-1:0] wb_iter_reg;
  reg wb_dec_reg;
  reg wc_valid_reg;
  reg wc_slot_reg;
  reg [ITER_W-1:0] wc_iter_reg;
  reg wc_dec_reg;
  reg wc_changed_reg;
  reg hdb_valid_reg;
  reg hdb_slot_reg;
  reg [4:0] hdb_col_reg;
  reg [SH_W-1:0] hdb_vmod_reg;
  reg [ITER_W-1:0] hdb_iter_reg;
  reg hdc_valid_reg;
  reg hdc_slot_reg;
  reg [4:0] hdc_col_reg;
  reg [SH_W-1:0] hdc_vmod_reg;
  // Read only by the bound core checker
  /* verilator lint_off UNUSEDSIGNAL */
  reg [ITER_W-1:0] hdc_iter_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg dec_valid_reg;
  reg dec_slot_reg;
  reg [ITER_W-1:0] dec_iter_reg;
  reg min_wr_pend_reg;
  reg [5:0] min_wr_row_reg;
  reg min_wr_slot_reg;
  reg min_wr_fin_reg;

  reg [5:0] rrow_reg[1:5];

  // Head of the layer records, or the layer being written
  wire [8:0] ws_index_now = ws_active_reg ? ws_index_reg : lf_start_reg[lf_head_reg];
  wire [5:0] ws_base_now = ws_active_reg ? ws_base_reg : lf_base_reg[lf_head_reg];
  wire ws_slot_now = ws_active_reg ? ws_slot_reg : lf_slot_reg[lf_head_reg];
  wire ws_bg2_now = ws_active_reg ? ws_bg2_reg : lf_bg2_reg[lf_head_reg];
  wire [ITER_W-1:0] ws_iter_now = ws_active_reg ? ws_iter_reg : lf_iter_reg[lf_head_reg];
  wire ws_iter_last_now = ws_active_reg ? ws_iter_last_reg : lf_iter_last_reg[lf_head_reg];
  wire ws_fin_now = ws_active_reg ? ws_fin_reg : lf_fin_reg[lf_head_reg];

  // Schedule and base-graph tables
  nrv_sched_rom u_sched_rom (
      .rd_bg2       (cur_bg2_reg),
      .rd_index     (pf_index_reg),
      .rd_edge      (rom_edge),
      .rd_col       (rom_col),
      .rd_row       (rom_row),
      .rd_pos       (rom_pos),
      .rd_first     (rom_first),
      .rd_last      (rom_last),
      .rd_first_read(rom_first_read),
      .rd_prev_edge (rom_prev_edge),
      .wr_bg2       (ws_bg2_now),
      .wr_index     (ws_index_now),
      .wr_pos       (rom_wr_pos),
      .wr_last      (rom_wr_last)
  );

  /* verilator lint_off PINCONNECTEMPTY */
  nrv_bg_rom u_value_rom (
      .bg2       (cur_bg2_reg),
      .edge_index(pf_edge_s[0]),
      .ils       (cur_ils_reg),
      .row       (),
      .col       (),
      .row_first (),
      .row_last  (),
      .shift     (value_raw)
  );

  nrv_bg_rom u_prev_rom (
      .bg2       (cur_bg2_reg),
      .edge_index(pf_prev_s[0]),
      .ils       (cur_ils_reg),
      .row       (),
      .col       (),
      .row_first (),
      .row_last  (),
      .shift     (prev_raw)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Issue checks
  wire min_rd_now;
  wire [ITER_W-1:0] eff_iter = r0_iter_first ? rd_iter_reg + 5'd1 : rd_iter_reg;
  wire from_ib = r0_first_read && (eff_iter == 5'd1);
  wire clear_hit = w_valid_reg && (w_col_reg == r0_col) && (w_slot_reg == cur_slot_reg);
  wire sb_stall = !from_ib && pending_reg[cur_slot_reg][r0_col] && !clear_hit;
  wire q_stall = qvalid_reg[alloc_reg];
  wire signed [8:0] older_writes = $signed(
      {1'b0, pend_reg}
  ) - $signed(
      {4'd0, prev_degree_reg}
  ) - $signed(
      {4'd0, r0_pos}
  );
  // Hold a layer's last edge while more than five older writes remain, because its final state
  // overwrites the check-node set that those writes still use.
  wire state_stall = r0_last && (older_writes > STATE_WRITES_LEFT);
  wire iter_stop = r0_iter_first && ((rd_iter_reg == allowed_reg) ||
      (rd_iter_reg > ctx_decided_reg[cur_slot_reg] + 5'd1));
  wire abort_stop = cur_abort_reg && r0_first;
  wire r0_fire = r0_valid && (state_reg == ST_RUN) && !iter_stop && !abort_stop && !sb_stall &&
      !q_stall && !state_stall;
  wire advance = !r0_valid || r0_fire;
  assign min_rd_now = r0_fire && r0_first;
  wire overlap_end = r0_fire && r0_iter_last && (eff_iter == allowed_reg) && !cur_et_reg &&
      !cur_pool_reg;

  // Write sequencer start and progress
  wire lf_empty = (lf_count_reg == 3'd0);
  wire layer_final = (fin_ready_reg != 3'd0) || (rv_reg[4] && rlast_reg[4]);
  wire ws_go = ws_active_reg || (!lf_empty && layer_final);
  wire ws_start = !ws_active_reg && ws_go;
  wire ws_layer_done = ws_go && rom_wr_last;
  wire wm1_fire = wm1_valid_reg;

  // Convergence decision of one iteration
  wire dec_conv = !parity_bad_reg[dec_slot_reg][dec_iter_reg[0]] &&
      !changed_reg[dec_slot_reg][dec_iter_reg[0]];
  wire dec_cur = dec_valid_reg && (dec_slot_reg == cur_slot_reg) && (state_reg != ST_IDLE);
  wire dec_final = dec_valid_reg && (ctx_final_reg[dec_slot_reg] != 5'd0) &&
      (dec_iter_reg == ctx_final_reg[dec_slot_reg]);

  // Finish of the current block
  wire run_stop_conv = dec_cur && (state_reg == ST_RUN) && cur_et_reg && dec_conv && !cur_abort_reg;
  wire wait_decide = dec_cur && (state_reg == ST_WAIT) && (dec_iter_reg == allowed_reg);
  wire wait_pool = wait_decide && !cur_abort_reg && !dec_conv && cur_pool_reg &&
      (dec_iter_reg < cur_cap_reg);
  wire wait_finish = wait_decide && !wait_pool;
  wire grant_now = ((state_reg == ST_POOL_REQ) && pool_req_ready && pool_grant_valid) ||
      ((state_reg == ST_POOL_WAIT) && pool_grant_valid);
  wire grant_more = grant_now && pool_grant && !cur_abort_reg;
  wire grant_finish = grant_now && !grant_more;
  wire pipe_empty = (rv_reg == 6'd0) && (pend_reg == 8'd0) && lf_empty && !ws_active_reg &&
      !wm1_valid_reg && !w_valid_reg && !wb_valid_reg && !wc_valid_reg && !hdb_valid_reg &&
      !hdc_valid_reg && !dec_valid_reg && !min_wr_pend_reg;
  wire drain_finish = (state_reg == ST_DRAIN) && pipe_empty;
  wire finish = run_stop_conv || wait_finish || grant_finish || drain_finish;
  wire finish_conv = (run_stop_conv || wait_finish) && dec_conv && !cur_abort_reg;
  wire finish_abort = cur_abort_reg;
  wire [ITER_W-1:0] finish_iters = (run_stop_conv || wait_finish) ? dec_iter_reg :
      ctx_decided_reg[cur_slot_reg];

  // Start of the next block
  wire start_ok = (state_reg == ST_IDLE) && ib_valid && !ib_held_reg && !ib_release_reg &&
      slot_free[next_slot_reg] && !ctx_active_reg[next_slot_reg];
  wire start_abort = ib_abort_reg || (abort_valid && (ib_tag[15:13] == abort_ring));

  // Commit in start order once the slot's last hard decisions have left
  wire [1:0] hd_busy;
  assign hd_busy[0] = (wb_valid_reg && wb_sys_reg && !wb_slot_reg) || (hdb_valid_reg && !hdb_slot_reg) ||
      (hdc_valid_reg && !hdc_slot_reg);
  assign hd_busy[1] = (wb_valid_reg && wb_sys_reg && wb_slot_reg) || (hdb_valid_reg && hdb_slot_reg) ||
      (hdc_valid_reg && hdc_slot_reg);
  wire commit0 = ctx_commit_reg[0] && !hd_busy[0] && (!ctx_active_reg[1] || !oldest_reg);
  wire commit1 = ctx_commit_reg[1] && !hd_busy[1] && (!ctx_active_reg[0] || oldest_reg) && !commit0;
  wire commit = commit0 || commit1;
  wire commit_slot = commit1;

  // Release the input buffer after the last read of iteration 1
  wire release_now = (rv_reg[2] && riter_last_reg[2] && (riter_reg[2] == 5'd1) && ib_held_reg) ||
      (finish && ib_held_reg && !ib_release_reg);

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
      rd_iter_reg    <= {ITER_W{1'b0}};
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

      if (r0_fire && r0_iter_first) rd_iter_reg <= rd_iter_reg + 5'd1;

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
            rd_iter_reg   <= {ITER_W{1'b0}};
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
          end else if (r0_valid && r0_iter_first && (rd_iter_reg == allowed_reg)) begin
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

      if (finish) state_reg <= ST_IDLE;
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
        written_reg[slot]     <= 46'd0;
        pending_reg[slot]     <= {COLS{1'b0}};
      end
    end else begin
      // Accumulate convergence terms per slot and iteration parity
      if (rv_reg[6] && rlast_reg[6] && r6_parity_any) begin
        parity_bad_reg[rslot_reg[6]][riter_reg[6][0]] <= 1'b1;
      end
      if (wc_valid_reg && wc_changed_reg) changed_reg[wc_slot_reg][wc_iter_reg[0]] <= 1'b1;

      // Consume a decision
      if (dec_valid_reg) begin
        ctx_decided_reg[dec_slot_reg] <= dec_iter_reg;
        parity_bad_reg[dec_slot_reg][dec_iter_reg[0]] <= 1'b0;
        changed_reg[dec_slot_reg][dec_iter_reg[0]] <= 1'b0;
      end
      if (dec_final) begin
        ctx_commit_reg[dec_slot_reg]  <= 1'b1;
        ctx_conv_reg[dec_slot_reg]    <= dec_conv;
        ctx_aborted_reg[dec_slot_reg] <= 1'b0;
        ctx_iters_reg[dec_slot_reg]   <= dec_iter_reg;
        ctx_final_reg[dec_slot_reg]   <= {ITER_W{1'b0}};
      end

      if (min_wr_pend_reg && !min_rd_now) written_reg[min_wr_slot_reg][min_wr_row_reg] <= 1'b1;

      // Clear a scoreboard mark when its write is formed, set it on the read
      if (w_valid_reg) pending_reg[w_slot_reg][w_col_reg] <= 1'b0;
      if (r0_fire) pending_reg[cur_slot_reg][r0_col] <= 1'b1;

      if (overlap_end) ctx_final_reg[cur_slot_reg] <= allowed_reg;

      if (finish) begin
        ctx_commit_reg[cur_slot_reg]  <= 1'b1;
        ctx_conv_reg[cur_slot_reg]    <= finish_conv;
        ctx_aborted_reg[cur_slot_reg] <= finish_abort;
        ctx_iters_reg[cur_slot_reg]   <= finish_iters;
        pending_reg[cur_slot_reg]     <= {COLS{1'b0}};
      end

      if (start_ok) begin
        ctx_active_reg[next_slot_reg] <= 1'b1;
        ctx_tag_reg[next_slot_reg] <= ib_tag;
        ctx_kprime_reg[next_slot_reg] <= ib_params[`NRV_CBP_KPRIME];
        ctx_zc_reg[next_slot_reg] <= ib_zc;
        ctx_offset_reg[next_slot_reg] <= ib_params[`NRV_CBP_OFFSET];
        ctx_final_reg[next_slot_reg] <= {ITER_W{1'b0}};
        ctx_decided_reg[next_slot_reg] <= {ITER_W{1'b0}};
        parity_bad_reg[next_slot_reg] <= 2'b00;
        changed_reg[next_slot_reg] <= 2'b00;
        written_reg[next_slot_reg] <= 46'd0;
        pending_reg[next_slot_reg] <= {COLS{1'b0}};
        oldest_reg <= ctx_active_reg[!next_slot_reg] ? !next_slot_reg : next_slot_reg;
      end

      if (commit) begin
        ctx_active_reg[commit_slot] <= 1'b0;
        ctx_commit_reg[commit_slot] <= 1'b0;
        oldest_reg                  <= !commit_slot;
      end
    end
  end

  // Prefetch edges ahead of the issue stage. Every stage advances with the issue stage, so bubbles
  // appear only after a block starts.
  integer stage;
  always @(posedge clk) begin
    if (!rst_n) begin
      pf_index_reg <= 9'd0;
      pf_run_reg   <= 1'b0;
      pf_valid_reg <= {PF_STAGES{1'b0}};
    end else if ((state_reg == ST_IDLE) && start_ok && !start_abort) begin
      pf_index_reg <= 9'd0;
      pf_run_reg   <= 1'b1;
      pf_valid_reg <= {PF_STAGES{1'b0}};
    end else if (finish || overlap_end || (state_reg == ST_IDLE)) begin
      pf_index_reg <= 9'd0;
      pf_run_reg   <= 1'b0;
      pf_valid_reg <= {PF_STAGES{1'b0}};
    end else if (advance) begin
      pf_index_reg <= (pf_index_reg == edges_per_iter - 9'd1) ? 9'd0 : pf_index_reg + 9'd1;
      pf_valid_reg <= {pf_valid_reg[PF_STAGES-2:0], pf_run_reg};
    end
  end

  always @(posedge clk) begin
    if (advance) begin
      pf_index_s[0]      <= pf_index_reg;
      pf_edge_s[0]       <= rom_edge;
      pf_prev_s[0]       <= rom_prev_edge;
      pf_col_s[0]        <= rom_col;
      pf_row_s[0]        <= rom_row;
      pf_pos_s[0]        <= rom_pos;
      pf_first_s[0]      <= rom_first;
      pf_last_s[0]       <= rom_last;
      pf_first_read_s[0] <= rom_first_read;
      for (stage = 1; stage < PF_STAGES; stage = stage + 1) begin
        pf_index_s[stage]      <= pf_index_s[stage-1];
        pf_edge_s[stage]       <= pf_edge_s[stage-1];
        pf_prev_s[stage]       <= pf_prev_s[stage-1];
        pf_col_s[stage]        <= pf_col_s[stage-1];
        pf_row_s[stage]        <= pf_row_s[stage-1];
        pf_pos_s[stage]        <= pf_pos_s[stage-1];
        pf_first_s[stage]      <= pf_first_s[stage-1];
        pf_last_s[stage]       <= pf_last_s[stage-1];
        pf_first_read_s[stage] <= pf_first_read_s[stage-1];
      end
    end
  end

  nrv_dec_shift_calc u_shift_calc (
      .clk       (clk),
      .en        (advance),
      .zc        (cur_zc_reg),
      .value     (value_raw),
      .prev_value(prev_raw),
      .value_mod (r0_vmod),
      .delta     (r0_delta)
  );

  // Read pipeline
  integer rs;
  always @(posedge clk) begin
    if (!rst_n) begin
      rv_reg <= 6'd0;
    end else if (finish) begin
      rv_reg <= 6'd0;
    end else begin
      rv_reg <= {rv_reg[5:1], r0_fire};
    end
  end

  always @(posedge clk) begin
    rfirst_reg     <= {rfirst_reg[4:1], r0_first};
    rlast_reg      <= {rlast_reg[5:1], r0_last};
    rslot_reg      <= {rslot_reg[5:1], cur_slot_reg};
    riter_last_reg <= {riter_last_reg[1], r0_iter_last};
    rfin_reg       <= {rfin_reg[4:1], fin_toggle_reg};
    riter_reg[1]   <= eff_iter;
    rpos_reg[1]    <= r0_pos;
    rqslot_reg[1]  <= alloc_reg;
    for (rs = 2; rs <= 6; rs = rs + 1) begin
      riter_reg[rs]  <= riter_reg[rs-1];
      rpos_reg[rs]   <= rpos_reg[rs-1];
      rqslot_reg[rs] <= rqslot_reg[rs-1];
    end
    r1_from_ib_reg <= from_ib;
    r1_fwd_new_reg <= !from_ib && clear_hit;
    r1_fwd_old_reg  <= !from_ib && wb_valid_reg && (wb_col_reg == r0_col) && (wb_slot_reg == cur_slot_reg);
    r1_zc_reg <= cur_zc_reg;
    r1_shift_reg <= from_ib ? r0_vmod : r0_delta;
    r1_old_zero_reg <= !written_reg[cur_slot_reg][r0_row];
  end

  // Q-buffer slots, side information and the write backlog
  always @(posedge clk) begin
    if (!rst_n) begin
      qvalid_reg      <= {QSLOTS{1'b0}};
      alloc_reg       <= 6'd0;
      pend_reg        <= 8'd0;
      prev_degree_reg <= 5'd0;
      fin_toggle_reg  <= 1'b0;
    end else begin
      if (wm1_fire) qvalid_reg[wm1_qslot_reg] <= 1'b0;
      if (r0_fire) begin
        qvalid_reg[alloc_reg] <= 1'b1;
        alloc_reg             <= alloc_reg + 6'd1;
      end
      pend_reg <= pend_reg + {7'd0, r0_fire} - {7'd0, wm1_fire};
      if (r0_fire && r0_last) begin
        prev_degree_reg <= r0_pos + 5'd1;
        fin_toggle_reg  <= !fin_toggle_reg;
      end
      if (finish) begin
        qvalid_reg <= {QSLOTS{1'b0}};
        pend_reg   <= 8'd0;
      end
    end
  end

  always @(posedge clk) begin
    if (r0_fire) begin
      side_col_reg[alloc_reg]  <= r0_col;
      side_vmod_reg[alloc_reg] <= r0_vmod;
      side_edge_reg[alloc_reg] <= r0_edge;
      side_sys_reg[alloc_reg]  <= (r0_col < (cur_bg2_reg ? SYS_BG2 : SYS_BG1));
    end
  end

  // Layer records
  wire lf_push = r0_fire && r0_last;
  wire lf_pop = ws_layer_done;
  always @(posedge clk) begin
    if (!rst_n) begin
      lf_head_reg   <= 2'd0;
      lf_tail_reg   <= 2'd0;
      lf_count_reg  <= 3'd0;
      fin_ready_reg <= 3'd0;
    end else if (finish) begin
      lf_head_reg   <= 2'd0;
      lf_tail_reg   <= 2'd0;
      lf_count_reg  <= 3'd0;
      fin_ready_reg <= 3'd0;
    end else begin
      if (lf_push) lf_tail_reg <= lf_tail_reg + 2'd1;
      if (lf_pop) lf_head_reg <= lf_head_reg + 2'd1;
      lf_count_reg  <= lf_count_reg + {2'd0, lf_push} - {2'd0, lf_pop};
      fin_ready_reg <= fin_ready_reg + {2'd0, rv_reg[4] && rlast_reg[4]} - {2'd0, ws_start};
    end
  end

  always @(posedge clk) begin
    if (lf_push) begin
      lf_base_reg[lf_tail_reg]      <= alloc_reg - {1'b0, r0_pos};
      lf_start_reg[lf_tail_reg]     <= r0_index - {4'd0, r0_pos};
      lf_iter_reg[lf_tail_reg]      <= eff_iter;
      lf_slot_reg[lf_tail_reg]      <= cur_slot_reg;
      lf_bg2_reg[lf_tail_reg]       <= cur_bg2_reg;
      lf_iter_last_reg[lf_tail_reg] <= r0_iter_last;
      lf_fin_reg[lf_tail_reg]       <= fin_toggle_reg;
    end
  end

  // Write sequencer

  always @(posedge clk) begin
    if (!rst_n) begin
      ws_active_reg <= 1'b0;
      wm1_valid_reg <= 1'b0;
      w_valid_reg   <= 1'b0;
      wb_valid_reg  <= 1'b0;
      wc_valid_reg  <= 1'b0;
      hdb_valid_reg <= 1'b0;
      hdc_valid_reg <= 1'b0;
      dec_valid_reg <= 1'b0;
    end else begin
      if (ws_start) ws_active_reg <= 1'b1;
      if (ws_layer_done) ws_active_reg <= 1'b0;
      wm1_valid_reg <= ws_go;
      w_valid_reg   <= wm1_valid_reg;
      wb_valid_reg  <= w_valid_reg;
      wc_valid_reg  <= wb_valid_reg;
      hdb_valid_reg <= wb_valid_reg && wb_sys_reg;
      hdc_valid_reg <= hdb_valid_reg;
      dec_valid_reg <= wc_valid_reg && wc_dec_reg;
      if (finish) begin
        ws_active_reg <= 1'b0;
        wm1_valid_reg <= 1'b0;
        w_valid_reg   <= 1'b0;
        wb_valid_reg  <= 1'b0;
        wc_valid_reg  <= 1'b0;
        hdb_valid_reg <= 1'b0;
        hdc_valid_reg <= 1'b0;
        dec_valid_reg <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (ws_go) begin
      ws_index_reg     <= ws_index_now + 9'd1;
      ws_base_reg      <= ws_base_now;
      ws_iter_reg      <= ws_iter_now;
      ws_slot_reg      <= ws_slot_now;
      ws_bg2_reg       <= ws_bg2_now;
      ws_iter_last_reg <= ws_iter_last_now;
      ws_fin_reg       <= ws_fin_now;
    end
    wm1_qslot_reg  <= ws_base_now + {1'b0, rom_wr_pos};
    wm1_pos_reg    <= rom_wr_pos;
    wm1_slot_reg   <= ws_slot_now;
    wm1_fin_reg    <= ws_fin_now;
    wm1_iter_reg   <= ws_iter_now;
    wm1_dec_reg    <= ws_iter_last_now && rom_wr_last;
    w_pos_reg      <= wm1_pos_reg;
    w_slot_reg     <= wm1_slot_reg;
    w_fin_reg      <= wm1_fin_reg;
    w_col_reg      <= side_col_reg[wm1_qslot_reg];
    w_edge_reg     <= side_edge_reg[wm1_qslot_reg];
    w_vmod_reg     <= side_vmod_reg[wm1_qslot_reg];
    w_sys_reg      <= side_sys_reg[wm1_qslot_reg];
    w_iter_reg     <= wm1_iter_reg;
    w_dec_reg      <= wm1_dec_reg;
    wb_slot_reg    <= w_slot_reg;
    wb_col_reg     <= w_col_reg;
    wb_edge_reg    <= w_edge_reg;
    wb_vmod_reg    <= w_vmod_reg;
    wb_sys_reg     <= w_sys_reg;
    wb_iter_reg    <= w_iter_reg;
    wb_dec_reg     <= w_dec_reg;
    wc_slot_reg    <= wb_slot_reg;
    wc_iter_reg    <= wb_iter_reg;
    wc_dec_reg     <= wb_dec_reg;
    wc_changed_reg <= wb_changed_any;
    hdb_slot_reg   <= wb_slot_reg;
    hdb_col_reg    <= wb_col_reg[4:0];
    hdb_vmod_reg   <= wb_vmod_reg;
    hdb_iter_reg   <= wb_iter_reg;
    hdc_slot_reg   <= hdb_slot_reg;
    hdc_col_reg    <= hdb_col_reg;
    hdc_vmod_reg   <= hdb_vmod_reg;
    hdc_iter_reg   <= hdb_iter_reg;
    dec_slot_reg   <= wc_slot_reg;
    dec_iter_reg   <= wc_iter_reg;
  end

  // Give the minimum memory port to the layer read and write a finalized layer in the next free
  // cycle. Layer reads are at least three cycles apart, so a write waits one cycle at most.

  always @(posedge clk) begin
    if (!rst_n) begin
      min_wr_pend_reg <= 1'b0;
    end else begin
      if (min_wr_pend_reg && !min_rd_now) min_wr_pend_reg <= 1'b0;
      if (rv_reg[5] && rlast_reg[5]) min_wr_pend_reg <= 1'b1;
      if (finish) min_wr_pend_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (rv_reg[5] && rlast_reg[5]) begin
      min_wr_row_reg  <= rrow_reg[5];
      min_wr_slot_reg <= rslot_reg[5];
      min_wr_fin_reg  <= rfin_reg[5];
    end
  end

  // Row of the layer finalizing at stage 5
  integer rr;
  always @(posedge clk) begin
    rrow_reg[1] <= r0_row;
    for (rr = 2; rr <= 5; rr = rr + 1) rrow_reg[rr] <= rrow_reg[rr-1];
  end

  // Outputs
  assign ib_release = ib_release_reg;
  assign ib_rd_en = r0_fire && from_ib;
  assign ib_rd_col = r0_col;

  assign pool_req_valid = (state_reg == ST_POOL_REQ);
  assign pool_req_tag = cur_tag_reg;
  assign pool_req_iters = rd_iter_reg;

  assign done_valid = commit;
  assign done_tag = ctx_tag_reg[commit_slot];
  assign done_iters = ctx_iters_reg[commit_slot];
  assign done_converged = ctx_conv_reg[commit_slot];

  assign hd_wr_en = hdc_valid_reg;
  assign hd_wr_slot = hdc_slot_reg;
  assign hd_wr_col = hdc_col_reg;
  assign hd_wr_shift = hdc_vmod_reg;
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

  assign p_rd_en = r0_fire && !from_ib;
  assign p_rd_col = r0_col;
  assign sign_rd_en = r0_fire;
  assign sign_rd_edge = r0_edge;
  assign min_en = min_rd_now || min_wr_pend_reg;
  assign min_wr_en = !min_rd_now && min_wr_pend_reg;
  assign min_addr = min_rd_now ? r0_row : min_wr_row_reg;
  assign min_fin_sel = min_wr_fin_reg;
  assign r1_from_ib = r1_from_ib_reg;
  assign r1_fwd_new = r1_fwd_new_reg;
  assign r1_fwd_old = r1_fwd_old_reg;
  assign r1_zc = r1_zc_reg;
  assign r1_shift = r1_shift_reg;
  assign r1_old_load = rv_reg[1] && rfirst_reg[1];
  assign r1_old_zero = r1_old_zero_reg;
  assign r2_pos = rpos_reg[2];
  assign r5_valid = rv_reg[5];
  assign r5_first = rfirst_reg[5];
  assign r5_last = rlast_reg[5];
  assign r5_pos = rpos_reg[5];
  assign r5_offset = ctx_offset_reg[rslot_reg[5]];
  assign r5_fin_sel = rfin_reg[5];
  assign r5_qslot = rqslot_reg[5];
  assign q_rd_en = wm1_valid_reg;
  assign q_rd_slot = wm1_qslot_reg;
  assign w_pos = w_pos_reg;
  assign w_fin_sel = w_fin_reg;
  assign wb_valid = wb_valid_reg;
  assign wb_col = wb_col_reg;
  assign wb_edge = wb_edge_reg;

endmodule
