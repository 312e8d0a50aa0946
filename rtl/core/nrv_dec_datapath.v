// Decoder lane datapath and message memories

`include "nrv_defs.vh"

module nrv_dec_datapath #(
    parameter LANES = `NRV_LANES
) (
    input  wire                       clk,
    // Read issue
    input  wire                       p_rd_en,
    input  wire [                6:0] p_rd_col,
    input  wire                       sign_rd_en,
    input  wire [                8:0] sign_rd_edge,
    input  wire                       min_en,
    input  wire                       min_wr_en,
    input  wire [                5:0] min_addr,
    input  wire                       min_fin_sel,
    // Shifter input
    input  wire [LANES*`NRV_CH_W-1:0] ib_rd_data,
    input  wire                       r1_from_ib,
    input  wire                       r1_fwd_new,
    input  wire                       r1_fwd_old,
    input  wire [      `NRV_ZC_W-1:0] r1_zc,
    input  wire [   `NRV_SHIFT_W-1:0] r1_shift,
    input  wire                       r1_old_load,
    input  wire                       r1_old_zero,
    input  wire [                4:0] r2_pos,
    // Check-node update
    input  wire                       r5_valid,
    input  wire                       r5_first,
    input  wire                       r5_last,
    input  wire [                4:0] r5_pos,
    input  wire [                3:0] r5_offset,
    input  wire                       r5_fin_sel,
    input  wire [                5:0] r5_qslot,
    output wire                       r6_parity_any,
    // Write phase
    input  wire                       q_rd_en,
    input  wire [                5:0] q_rd_slot,
    input  wire [                4:0] w_pos,
    input  wire                       w_fin_sel,
    input  wire                       wb_valid,
    input  wire [                6:0] wb_col,
    input  wire [                8:0] wb_edge,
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
  wire [           LANES-1:0] wb_changed;
  wire [           LANES-1:0] parity;

  // Posterior memory
  nrv_ram_1r1w #(
      .WIDTH (LANES * POST_W),
      .DEPTH (COLS),
      .ADDR_W(7)
  ) u_post_mem (
      .clk    (clk),
      .wr_en  (wb_valid),
      .wr_addr(wb_col),
      .wr_data(wb_post),
      .rd_en  (p_rd_en),
      .rd_addr(p_rd_col),
      .rd_data(post_rd_data)
  );

  // Sign memory
  nrv_ram_1r1w #(
      .WIDTH (LANES),
      .DEPTH (EDGES),
      .ADDR_W(9)
  ) u_sign_mem (
      .clk    (clk),
      .wr_en  (wb_valid),
      .wr_addr(wb_edge),
      .wr_data(wb_rsign),
      .rd_en  (sign_rd_en),
      .rd_addr(sign_rd_edge),
      .rd_data(sign_rd_data)
  );

  // Minimum memory
  nrv_ram_1rw #(
      .WIDTH (LANES * MIN_WORD_W),
      .DEPTH (LAYERS),
      .ADDR_W(6)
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
      .ADDR_W(6)
  ) u_qbuf (
      .clk    (clk),
      .wr_en  (r5_valid),
      .wr_addr(r5_qslot),
      .wr_data(qbuf_wr_data),
      .rd_en  (q_rd_en),
      .rd_addr(q_rd_slot),
      .rd_data(qbuf_rd_data)
  );

  // Bypass a Q word read in the cycle it is written
  reg                    qbuf_bypass_reg;
  reg [LANES*QBUF_W-1:0] qbuf_bypass_data_reg;

  always @(posedge clk) begin
    qbuf_bypass_reg <= q_rd_en && r5_valid && (q_rd_slot == r5_qslot);
    if (q_rd_en && r5_valid && (q_rd_slot == r5_qslot)) qbuf_bypass_data_reg <= qbuf_wr_data;
  end

  wire [LANES*QBUF_W-1:0] w_qword = qbuf_bypass_reg ? qbuf_bypass_data_reg : qbuf_rd_data;

  // Keep the posterior written last cycle for a read issued in the cycle of that write
  reg  [LANES*POST_W-1:0] wb_post_old_reg;

  always @(posedge clk) begin
    wb_post_old_reg <= wb_post;
  end

  // Select the shifter input
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_in
      wire [  CH_W-1:0] channel = ib_rd_data[lane*CH_W+:CH_W];
      wire [POST_W-1:0] channel_ext = {{(POST_W - CH_W) {channel[CH_W-1]}}, channel};
      assign shift_in[lane*POST_W+:POST_W] = r1_from_ib ? channel_ext :
          r1_fwd_new ? wb_post[lane*POST_W+:POST_W] :
          r1_fwd_old ? wb_post_old_reg[lane*POST_W+:POST_W] : post_rd_data[lane*POST_W+:POST_W];
    end
  endgenerate

  nrv_cyclic_shift #(
      .LANES (LANES),
      .LANE_W(POST_W)
  ) u_shift (
      .clk     (clk),
      .en      (1'b1),
      .in_data (shift_in),
      .zc      (r1_zc),
      .shift   (r1_shift),
      .out_data(shift_out)
  );

  // Check-node lanes
  wire [LANES-1:0] hd_sign_now;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      wire [MIN_WORD_W-1:0] old_word = r1_old_zero ? {MIN_WORD_W{1'b0}} :
          min_rd_data[lane*MIN_WORD_W+:MIN_WORD_W];

      nrv_dec_cnu #(
          .POS_W     (5),
          .MIN_WORD_W(MIN_WORD_W),
          .QBUF_W    (QBUF_W)
      ) u_cnu (
          .clk        (clk),
          .old_load   (r1_old_load),
          .old_word   (old_word),
          .r2_pos     (r2_pos),
          .r1_sign    (sign_rd_data[lane]),
          .r4_post    (shift_out[lane*POST_W+:POST_W]),
          .r5_valid   (r5_valid),
          .r5_first   (r5_first),
          .r5_last    (r5_last),
          .r5_pos     (r5_pos),
          .r5_offset  (r5_offset),
          .r5_fin_sel (r5_fin_sel),
          .r5_qword   (qbuf_wr_data[lane*QBUF_W+:QBUF_W]),
          .r6_parity  (parity[lane]),
          .w_qword    (w_qword[lane*QBUF_W+:QBUF_W]),
          .w_pos      (w_pos),
          .w_fin_sel  (w_fin_sel),
          .wb_post    (wb_post[lane*POST_W+:POST_W]),
          .wb_rsign   (wb_rsign[lane]),
          .wb_changed (wb_changed[lane]),
          .min_fin_sel(min_fin_sel),
          .min_word   (min_wr_data[lane*MIN_WORD_W+:MIN_WORD_W])
      );

      assign hd_sign_now[lane] = wb_post[lane*POST_W+POST_W-1];
    end
  endgenerate

  // Lanes at and above Zc hold zero, so the reductions need no lane mask
  assign r6_parity_any  = |parity;
  assign wb_changed_any = |wb_changed;

  // Delay hard decisions until the convergence decision of their iteration is known
  reg [LANES-1:0] hd_delay_reg;
  reg [LANES-1:0] hd_out_reg;

  always @(posedge clk) begin
    hd_delay_reg <= hd_sign_now;
    hd_out_reg   <= hd_delay_reg;
  end

  assign hd_data = hd_out_reg;

endmodule
