// Column scoreboard proof harness

`include "nrv_defs.vh"

module nrv_scoreboard_props (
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
    input wire                   r6_parity_any,
    input wire                   wb_changed_any,
    input wire                   watch_slot,
    input wire [            6:0] watch_col
);

  localparam COLS = 68;
  localparam [8:0] EDGES_BG1 = 9'd13;
  localparam [8:0] EDGES_BG2 = 9'd5;
  // A mark lives at most through the rest of its ten-edge layer, a stall on the layer before,
  // the finalize stages and ten writes
  localparam [5:0] PROGRESS_BOUND = 6'd32;

  `include "nrv_props_env.vh"

  // Datapath controls of the scheduler
  wire r0_from_ib;
  wire r0_fwd_new;
  wire r0_fwd_old;
  wire wb_valid;
  wire [6:0] wb_col;

  // Scheduler with the reduced schedule, datapath outputs left open
  /* verilator lint_off PINCONNECTEMPTY */
  nrv_layer_sched #(
      .EDGES_BG1(EDGES_BG1),
      .EDGES_BG2(EDGES_BG2)
  ) u_sched (
      .clk             (clk),
      .rst_n           (rst_n),
      .s_load_valid    (s_load_valid),
      .s_load_ready    (s_load_ready),
      .s_load_ring     (s_load_ring),
      .ib_valid        (ib_valid),
      .ib_params       (ib_params),
      .ib_release      (),
      .ib_rd_en        (),
      .ib_rd_col       (),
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
      .slot_free       (slot_free),
      .hd_wr_en        (),
      .hd_wr_slot      (),
      .hd_wr_col       (),
      .hd_wr_shift     (),
      .hd_commit_valid (),
      .hd_commit_slot  (),
      .hd_commit_result(),
      .hd_commit_kprime(),
      .hd_commit_zc    (),
      .p_rd_en         (),
      .p_rd_col        (),
      .sign_rd_en      (),
      .sign_rd_edge    (),
      .min_en          (),
      .min_wr_en       (),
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
      .r4_pos          (),
      .r4_offset       (),
      .r4_offset_up    (),
      .r4_offset_down  (),
      .r4_fin_sel      (),
      .r5_valid        (),
      .r5_qslot        (),
      .r6_parity_any   (r6_parity_any),
      .q_rd_en         (),
      .q_rd_slot       (),
      .wm1_pos         (),
      .wm1_fin         (),
      .wb_valid        (wb_valid),
      .wb_col          (wb_col),
      .wb_edge         (),
      .wb_changed_any  (wb_changed_any)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Scheduler internals
  wire read_fire = u_sched.r0_fire;
  wire read_from_ib = u_sched.u_issue.from_ib;
  wire read_slot = u_sched.cur_slot;
  wire [6:0] read_col = u_sched.u_issue.r0_col;
  wire read_stall = u_sched.u_issue.sb_stall;
  wire write_formed = u_sched.w_valid;
  wire write_slot = u_sched.w_slot;
  wire [6:0] write_col = u_sched.w_col;
  wire wb_slot = u_sched.wb_slot;
  wire block_start = u_sched.block_start;
  wire start_slot = u_sched.start_slot;
  wire block_finish = u_sched.finish;
  wire [COLS-1:0] pending_0 = u_sched.u_issue.pending_reg[0];
  wire [COLS-1:0] pending_1 = u_sched.u_issue.pending_reg[1];
  wire [COLS-1:0] pending_watch = watch_slot ? pending_1 : pending_0;
  wire [COLS-1:0] pending_start = start_slot ? pending_1 : pending_0;
  wire [COLS-1:0] pending_other = read_slot ? pending_0 : pending_1;
  wire [COLS-1:0] pending_older = start_slot ? pending_0 : pending_1;

  // Forwarding selects one cycle after issue, as the datapath registers them per lane group
  reg r1_from_ib_reg;
  reg r1_fwd_new_reg;
  reg r1_fwd_old_reg;

  always @(posedge clk) begin
    r1_from_ib_reg <= r0_from_ib;
    r1_fwd_new_reg <= r0_fwd_new;
    r1_fwd_old_reg <= r0_fwd_old;
  end

  // Own count of watched reads not yet written. The flush at a block finish drops them.
  wire read_hit = read_fire && (read_slot == watch_slot) && (read_col == watch_col);
  wire write_hit = write_formed && (write_slot == watch_slot) && (write_col == watch_col);
  wire flush_hit = block_finish && (read_slot == watch_slot);
  reg [1:0] outstanding_reg;
  reg [5:0] age_reg;
  wire [1:0] outstanding_next = flush_hit ? 2'd0 :
      outstanding_reg - {1'b0, write_hit} + {1'b0, read_hit};

  always @(posedge clk) begin
    if (!rst_n) begin
      outstanding_reg <= 2'd0;
      age_reg         <= 6'd0;
    end else begin
      outstanding_reg <= outstanding_next;
      if (read_hit || (outstanding_next == 2'd0)) age_reg <= 6'd0;
      else if (age_reg != 6'h3f) age_reg <= age_reg + 6'd1;
    end
  end

  // Previous cycle of the watched mark and of the write-back stage
  reg mark_past_reg;
  reg write_hit_past_reg;
  reg flush_hit_past_reg;
  reg wb_past_valid_reg;
  reg wb_past_slot_reg;
  reg [6:0] wb_past_col_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      mark_past_reg      <= 1'b0;
      write_hit_past_reg <= 1'b0;
      flush_hit_past_reg <= 1'b0;
      wb_past_valid_reg  <= 1'b0;
    end else begin
      mark_past_reg      <= pending_watch[watch_col];
      write_hit_past_reg <= write_hit;
      flush_hit_past_reg <= flush_hit;
      wb_past_valid_reg  <= wb_valid;
    end
    wb_past_slot_reg <= wb_slot;
    wb_past_col_reg  <= wb_col;
  end

  // Read one cycle after issue, when it picks its shifter input. A block finish empties the read
  // pipeline, so a read issued in that cycle goes no further.
  reg read1_valid_reg;
  reg read1_from_ib_reg;
  reg read1_slot_reg;
  reg [6:0] read1_col_reg;

  always @(posedge clk) begin
    if (!rst_n) read1_valid_reg <= 1'b0;
    else read1_valid_reg <= read_fire && !block_finish;
    read1_from_ib_reg <= read_from_ib;
    read1_slot_reg    <= read_slot;
    read1_col_reg     <= read_col;
  end

  wire wb_now_match = wb_valid && (wb_slot == read1_slot_reg) && (wb_col == read1_col_reg);
  wire wb_past_match = wb_past_valid_reg && (wb_past_slot_reg == read1_slot_reg) &&
      (wb_past_col_reg == read1_col_reg);
  wire read1_posterior = read1_valid_reg && !read1_from_ib_reg;

  always @(posedge clk) begin
    if (!init_reg && rst_n) begin
      // Read after write, per slot and column
      assert (outstanding_reg <= 2'd1);
      assert (pending_watch[watch_col] == (outstanding_reg != 2'd0));
      if (read_hit && read_from_ib) assert (outstanding_reg == 2'd0);
      if (read_hit && !read_from_ib) assert ((outstanding_reg == 2'd0) || write_hit);

      // Marks cleared by their own write only, and within a bound
      if (write_hit) assert (outstanding_reg != 2'd0);
      if (mark_past_reg && !pending_watch[watch_col])
        assert (write_hit_past_reg || flush_hit_past_reg);
      assert (age_reg < PROGRESS_BOUND);
      if (block_finish && (read_slot != watch_slot)) assert (outstanding_reg == 2'd0);

      // Slot isolation at a block boundary
      if (block_start) assert (pending_start == {COLS{1'b0}});
      if (u_sched.r0_valid && read_stall && (read_slot == watch_slot) && (read_col == watch_col)) begin
        assert (outstanding_reg == 2'd1);
      end

      // Forwarded posterior of the read's own slot and column
      if (read1_valid_reg && read1_from_ib_reg) assert (r1_from_ib_reg);
      if (read1_posterior && r1_fwd_new_reg) assert (wb_now_match);
      if (read1_posterior && r1_fwd_old_reg && !r1_fwd_new_reg) assert (wb_past_match);
      if (read1_posterior && wb_now_match) assert (r1_fwd_new_reg);
      if (read1_posterior && wb_past_match && !wb_now_match) assert (r1_fwd_old_reg);
    end
  end

  // Reachability of the boundary and forwarding cases
  always @(posedge clk) begin
    if (!init_reg && rst_n) begin
      cover (block_start && (pending_older != {COLS{1'b0}}));
      cover (read_fire && (pending_other != {COLS{1'b0}}));
      cover (read_stall && u_sched.r0_valid);
      cover (read_stall && u_sched.r0_valid && write_formed && (write_slot != read_slot) &&
          (write_col == read_col));
      cover (read1_posterior && r1_fwd_new_reg);
      cover (read1_posterior && r1_fwd_old_reg && !r1_fwd_new_reg);
    end
  end

endmodule
