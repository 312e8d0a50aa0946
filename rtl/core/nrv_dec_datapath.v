// Decoder lane datapath and message memories

`include "nrv_defs.vh"

module nrv_dec_datapath #(
    parameter LANES = `NRV_LANES,
    // Lanes served by one copy of each lane-wide control register
    parameter GROUP_LANES = 16,
    // Copies of the memory port controls, one per group of macros
    parameter POST_COPIES = 1,
    parameter QBUF_COPIES = 1,
    parameter MIN_COPIES = 1,
    parameter SIGN_COPIES = 1
) (
    input  wire                       clk,
    input  wire                       rst_n,
    // Read issue
    input  wire [    POST_COPIES-1:0] p_rd_en,
    input  wire [  POST_COPIES*7-1:0] p_rd_col,
    input  wire [    SIGN_COPIES-1:0] sign_rd_en,
    input  wire [  SIGN_COPIES*9-1:0] sign_rd_edge,
    input  wire [     MIN_COPIES-1:0] min_en,
    input  wire [     MIN_COPIES-1:0] min_wr_en,
    input  wire [   MIN_COPIES*6-1:0] min_addr,
    input  wire                       min_fin_next,
    // Shifter input
    input  wire [LANES*`NRV_CH_W-1:0] ib_rd_data,
    input  wire                       r0_from_ib,
    input  wire                       r0_fwd_new,
    input  wire                       r0_fwd_old,
    input  wire [      `NRV_ZC_W-1:0] r0_zc,
    input  wire [   `NRV_SHIFT_W-1:0] r0_shift,
    input  wire                       r0_old_load,
    input  wire                       r0_old_zero,
    input  wire [                4:0] r1_pos,
    // Check-node update
    input  wire                       r4_valid,
    input  wire                       r4_first,
    input  wire                       r4_last,
    input  wire [                4:0] r4_pos,
    input  wire [                3:0] r4_offset,
    input  wire [                3:0] r4_offset_up,
    input  wire [                3:0] r4_offset_down,
    input  wire                       r4_fin_sel,
    input  wire                       r4_deg1,
    input  wire [    `NRV_SKIP_W-1:0] r4_skip_thr,
    input  wire                       r5_valid,
    input  wire [                5:0] r5_qslot,
    input  wire [    QBUF_COPIES-1:0] qbuf_wr_en,
    input  wire [  QBUF_COPIES*6-1:0] qbuf_wr_slot,
    output wire                       r6_parity_any,
    output wire                       r6_low_any,
    // Write phase
    input  wire                       q_rd_en,
    input  wire [                5:0] q_rd_slot,
    input  wire [    QBUF_COPIES-1:0] qbuf_rd_en,
    input  wire [  QBUF_COPIES*6-1:0] qbuf_rd_slot,
    input  wire [                4:0] wm1_pos,
    input  wire                       wm1_fin,
    input  wire [    SIGN_COPIES-1:0] sign_wr_en,
    input  wire [  SIGN_COPIES*9-1:0] sign_wr_edge,
    input  wire [    POST_COPIES-1:0] post_wr_en,
    input  wire [  POST_COPIES*7-1:0] post_wr_col,
    output wire                       wb_changed_any,
    output wire [          LANES-1:0] hd_data
);

  localparam CH_W = `NRV_CH_W;
  localparam POST_W = `NRV_POST_W;
  localparam QBUF_W = POST_W + 1;
  localparam MIN_WORD_W = 15;
  localparam COLS = 68;
  localparam LAYERS = 46;
  localparam EDGES = 316;
  localparam QBUF_DEPTH = 64;
  localparam ZC_W = `NRV_ZC_W;
  localparam SH_W = `NRV_SHIFT_W;
  localparam SKIP_W = `NRV_SKIP_W;
  localparam GROUPS = (LANES + GROUP_LANES - 1) / GROUP_LANES;

  wire [    LANES*POST_W-1:0] post_rd_data;
  wire [           LANES-1:0] sign_rd_data;
  wire [LANES*MIN_WORD_W-1:0] min_rd_data;
  wire [LANES*MIN_WORD_W-1:0] min_wr_data;
  wire [    LANES*QBUF_W-1:0] qbuf_rd_data;
  wire [    LANES*QBUF_W-1:0] qbuf_wr_data;
  wire [    LANES*POST_W-1:0] shift_in;
  wire [    LANES*POST_W-1:0] shift_out;
  wire [    LANES*POST_W-1:0] wb_post;
  wire [           LANES-1:0] wb_rsign;
  wire [           LANES-1:0] w_changed;
  wire [           LANES-1:0] parity_next;
  wire [           LANES-1:0] low_next;
  wire [           LANES-1:0] lane_live;
  wire [          GROUPS-1:0] group_parity;
  wire [          GROUPS-1:0] group_low;
  wire [          GROUPS-1:0] group_changed;
  wire [     GROUPS*ZC_W-1:0] shift_zc;
  wire [     GROUPS*SH_W-1:0] shift_amount;

  // Posterior memory
  nrv_ram_1r1w #(
      .WIDTH (LANES * POST_W),
      .DEPTH (COLS),
      .ADDR_W(7),
      .COPIES(POST_COPIES)
  ) u_post_mem (
      .clk    (clk),
      .wr_en  (post_wr_en),
      .wr_addr(post_wr_col),
      .wr_data(wb_post),
      .rd_en  (p_rd_en),
      .rd_addr(p_rd_col),
      .rd_data(post_rd_data)
  );

  // Sign memory
  nrv_ram_1r1w #(
      .WIDTH (LANES),
      .DEPTH (EDGES),
      .ADDR_W(9),
      .COPIES(SIGN_COPIES)
  ) u_sign_mem (
      .clk    (clk),
      .wr_en  (sign_wr_en),
      .wr_addr(sign_wr_edge),
      .wr_data(wb_rsign),
      .rd_en  (sign_rd_en),
      .rd_addr(sign_rd_edge),
      .rd_data(sign_rd_data)
  );

  // Minimum memory
  nrv_ram_1rw #(
      .WIDTH (LANES * MIN_WORD_W),
      .DEPTH (LAYERS),
      .ADDR_W(6),
      .COPIES(MIN_COPIES)
  ) u_min_mem (
      .clk    (clk),
      .en     (min_en),
      .wr_en  (min_wr_en),
      .addr   (min_addr),
      .wr_data(min_wr_data),
      .rd_data(min_rd_data)
  );

  // Q buffer
  nrv_ram_1r1w #(
      .WIDTH (LANES * QBUF_W),
      .DEPTH (QBUF_DEPTH),
      .ADDR_W(6),
      .COPIES(QBUF_COPIES)
  ) u_qbuf (
      .clk    (clk),
      .wr_en  (qbuf_wr_en),
      .wr_addr(qbuf_wr_slot),
      .wr_data(qbuf_wr_data),
      .rd_en  (qbuf_rd_en),
      .rd_addr(qbuf_rd_slot),
      .rd_data(qbuf_rd_data)
  );

  // Capture every Q word written. The select below takes it for a read of the same slot in the
  // cycle of its write, which the RAM would return stale.
  reg [LANES*QBUF_W-1:0] qbuf_bypass_data_reg;

  always @(posedge clk) begin
    qbuf_bypass_data_reg <= qbuf_wr_data;
  end

  wire qbuf_bypass_next = q_rd_en && r5_valid && (q_rd_slot == r5_qslot);

  // Keep the posterior written last cycle for a read issued in the cycle of that write
  reg [LANES*POST_W-1:0] wb_post_old_reg;

  always @(posedge clk) begin
    wb_post_old_reg <= wb_post;
  end

  // Stage Zc with the edge to the check-node update. Edges of two streams with different Zc can
  // be in the pipeline together, so the lane mask of the low bits takes the Zc of its own edge.
  reg [ZC_W-1:0] r1_mask_zc_reg;
  reg [ZC_W-1:0] r2_mask_zc_reg;
  reg [ZC_W-1:0] r3_mask_zc_reg;
  reg [ZC_W-1:0] r4_mask_zc_reg;

  always @(posedge clk) begin
    r1_mask_zc_reg <= r0_zc;
    r2_mask_zc_reg <= r1_mask_zc_reg;
    r3_mask_zc_reg <= r2_mask_zc_reg;
    r4_mask_zc_reg <= r3_mask_zc_reg;
  end

  // Lane groups. Every lane-wide control is registered once per group from its value one stage
  // ahead, so each copy drives only the lanes of its group. The keep attribute sits on the
  // always block, because the slang frontend of Yosys carries it from there to the flip-flops
  // and not from the register declaration, and the copies would otherwise be merged.
  wire [LANES-1:0] hd_sign_now;

  genvar group;
  genvar lane;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_group
      localparam FIRST = group * GROUP_LANES;
      localparam LAST = ((group + 1) * GROUP_LANES < LANES) ? (group + 1) * GROUP_LANES : LANES;

      reg              r1_from_ib_reg;
      reg              r1_fwd_new_reg;
      reg              r1_fwd_old_reg;
      reg [  ZC_W-1:0] r1_zc_reg;
      reg [  SH_W-1:0] r1_shift_reg;
      reg              r1_old_load_reg;
      reg              r1_old_zero_reg;
      reg              r2_old_load_reg;
      reg              r2_old_zero_reg;
      reg [       4:0] r2_pos_reg;
      reg              r5_valid_reg;
      reg              r5_first_reg;
      reg              r5_last_reg;
      reg [       4:0] r5_pos_reg;
      reg [       3:0] r5_offset_reg;
      reg [       3:0] r5_offset_up_reg;
      reg [       3:0] r5_offset_down_reg;
      reg              r5_fin_sel_reg;
      reg              r5_deg1_reg;
      reg [SKIP_W-1:0] r5_skip_thr_reg;
      reg [  ZC_W-1:0] r5_zc_reg;
      reg              min_fin_sel_reg;
      reg              w_bypass_reg;
      reg [       4:0] w_pos_reg;
      reg              w_fin_sel_reg;
      reg              r6_parity_reg;
      reg              r6_low_reg;
      reg              wb_changed_reg;

      // Register the control copies
      (* keep *)
      always @(posedge clk) begin
        if (!rst_n) begin
          r1_from_ib_reg  <= 1'b0;
          r1_fwd_new_reg  <= 1'b0;
          r1_fwd_old_reg  <= 1'b0;
          r1_old_load_reg <= 1'b0;
          r1_old_zero_reg <= 1'b0;
          r2_old_load_reg <= 1'b0;
          r2_old_zero_reg <= 1'b0;
          r5_valid_reg    <= 1'b0;
          r5_first_reg    <= 1'b0;
          r5_last_reg     <= 1'b0;
          r5_fin_sel_reg  <= 1'b0;
          r5_deg1_reg     <= 1'b0;
          min_fin_sel_reg <= 1'b0;
          w_bypass_reg    <= 1'b0;
          w_fin_sel_reg   <= 1'b0;
        end else begin
          r1_from_ib_reg  <= r0_from_ib;
          r1_fwd_new_reg  <= r0_fwd_new;
          r1_fwd_old_reg  <= r0_fwd_old;
          r1_old_load_reg <= r0_old_load;
          r1_old_zero_reg <= r0_old_zero;
          r2_old_load_reg <= r1_old_load_reg;
          r2_old_zero_reg <= r1_old_zero_reg;
          r5_valid_reg    <= r4_valid;
          r5_first_reg    <= r4_first;
          r5_last_reg     <= r4_last;
          r5_fin_sel_reg  <= r4_fin_sel;
          r5_deg1_reg     <= r4_deg1;
          min_fin_sel_reg <= min_fin_next;
          w_bypass_reg    <= qbuf_bypass_next;
          w_fin_sel_reg   <= wm1_fin;
        end
      end

      // Register the field copies
      (* keep *)
      always @(posedge clk) begin
        r1_zc_reg          <= r0_zc;
        r1_shift_reg       <= r0_shift;
        r2_pos_reg         <= r1_pos;
        r5_pos_reg         <= r4_pos;
        r5_offset_reg      <= r4_offset;
        r5_offset_up_reg   <= r4_offset_up;
        r5_offset_down_reg <= r4_offset_down;
        r5_skip_thr_reg    <= r4_skip_thr;
        r5_zc_reg          <= r4_mask_zc_reg;
        w_pos_reg          <= wm1_pos;
      end

      // Reduce the parity, low and changed bits of the group into registers of its own. The parity
      // and low copies move only with a valid edge, as the bits of each lane do.
      (* keep *)
      always @(posedge clk) begin
        if (r5_valid_reg) r6_parity_reg <= |parity_next[LAST-1:FIRST];
        if (r5_valid_reg) r6_low_reg <= |(low_next[LAST-1:FIRST] & lane_live[LAST-1:FIRST]);
        wb_changed_reg <= |w_changed[LAST-1:FIRST];
      end

      assign group_parity[group] = r6_parity_reg;
      assign group_low[group] = r6_low_reg;
      assign group_changed[group] = wb_changed_reg;

      assign shift_zc[group*ZC_W+:ZC_W] = r1_zc_reg;
      assign shift_amount[group*SH_W+:SH_W] = r1_shift_reg;

      for (lane = FIRST; lane < LAST; lane = lane + 1) begin : g_lane
        // Select the shifter input
        wire [  CH_W-1:0] channel = ib_rd_data[lane*CH_W+:CH_W];
        wire [POST_W-1:0] channel_ext = {{(POST_W - CH_W) {channel[CH_W-1]}}, channel};

        assign shift_in[lane*POST_W+:POST_W] = r1_from_ib_reg ? channel_ext :
            r1_fwd_new_reg ? wb_post[lane*POST_W+:POST_W] :
            r1_fwd_old_reg ? wb_post_old_reg[lane*POST_W+:POST_W] :
            post_rd_data[lane*POST_W+:POST_W];

        // Check-node lane
        wire [QBUF_W-1:0] w_qword = w_bypass_reg ? qbuf_bypass_data_reg[lane*QBUF_W+:QBUF_W] :
            qbuf_rd_data[lane*QBUF_W+:QBUF_W];
        wire [MIN_WORD_W-1:0] old_word = r2_old_zero_reg ? {MIN_WORD_W{1'b0}} :
            min_rd_data[lane*MIN_WORD_W+:MIN_WORD_W];

        // Clear the old sign of a layer not yet written in this block. Its sign word was never
        // written, and an unknown bit would reach Q although the magnitude is zero.
        wire old_sign = sign_rd_data[lane] && !r1_old_zero_reg;

        nrv_dec_cnu #(
            .POS_W     (5),
            .MIN_WORD_W(MIN_WORD_W),
            .QBUF_W    (QBUF_W)
        ) u_cnu (
            .clk           (clk),
            .r2_old_load   (r2_old_load_reg),
            .r2_old_word   (old_word),
            .r2_pos        (r2_pos_reg),
            .r1_sign       (old_sign),
            .r4_post       (shift_out[lane*POST_W+:POST_W]),
            .r5_valid      (r5_valid_reg),
            .r5_first      (r5_first_reg),
            .r5_last       (r5_last_reg),
            .r5_pos        (r5_pos_reg),
            .r5_offset     (r5_offset_reg),
            .r5_offset_up  (r5_offset_up_reg),
            .r5_offset_down(r5_offset_down_reg),
            .r5_fin_sel    (r5_fin_sel_reg),
            .r5_deg1       (r5_deg1_reg),
            .r5_skip_thr   (r5_skip_thr_reg),
            .r5_qword      (qbuf_wr_data[lane*QBUF_W+:QBUF_W]),
            .r5_parity_next(parity_next[lane]),
            .r5_low_next   (low_next[lane]),
            .w_qword       (w_qword),
            .w_pos         (w_pos_reg),
            .w_fin_sel     (w_fin_sel_reg),
            .wb_post       (wb_post[lane*POST_W+:POST_W]),
            .wb_rsign      (wb_rsign[lane]),
            .w_changed     (w_changed[lane]),
            .min_fin_sel   (min_fin_sel_reg),
            .min_word      (min_wr_data[lane*MIN_WORD_W+:MIN_WORD_W])
        );

        assign hd_sign_now[lane] = wb_post[lane*POST_W+POST_W-1];

        // Leave lanes at and above Zc out of the low bits. Their Q is zero, which would read as
        // a low magnitude, whereas their parity is zero without a mask.
        assign lane_live[lane]   = lane < r5_zc_reg;
      end
    end
  endgenerate

  nrv_cyclic_shift #(
      .LANES      (LANES),
      .LANE_W     (POST_W),
      .GROUP_LANES(GROUP_LANES)
  ) u_shift (
      .clk     (clk),
      .en      (1'b1),
      .in_data (shift_in),
      .zc      (shift_zc),
      .shift   (shift_amount),
      .out_data(shift_out)
  );

  // Combine the groups. Parity and changed bits are zero in lanes at and above Zc, so only the
  // low bits need the lane mask.
  assign r6_parity_any  = |group_parity;
  assign r6_low_any     = |group_low;
  assign wb_changed_any = |group_changed;

  // Delay hard decisions until the convergence decision of their iteration is known
  reg [LANES-1:0] hd_delay_reg;
  reg [LANES-1:0] hd_out_reg;

  always @(posedge clk) begin
    hd_delay_reg <= hd_sign_now;
    hd_out_reg   <= hd_delay_reg;
  end

  assign hd_data = hd_out_reg;

endmodule
