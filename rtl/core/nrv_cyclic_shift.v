// Cyclic shift network

`include "nrv_defs.vh"

module nrv_cyclic_shift #(
    parameter LANES = 384,
    parameter LANE_W = 9,
    // Output lanes per copy of the amount, so a copy of zc, shift and the staged amounts
    // drives one group only
    parameter GROUP_LANES = LANES,
    parameter GROUPS = (LANES + GROUP_LANES - 1) / GROUP_LANES
) (
    input  wire                           clk,
    input  wire                           en,
    input  wire [       LANES*LANE_W-1:0] in_data,
    input  wire [   GROUPS*`NRV_ZC_W-1:0] zc,
    input  wire [GROUPS*`NRV_SHIFT_W-1:0] shift,
    output wire [       LANES*LANE_W-1:0] out_data
);

  localparam VEC_W = LANES * LANE_W;
  localparam AMOUNT_W = `NRV_SHIFT_W;
  localparam ZC_W = `NRV_ZC_W;
  localparam LEVELS = AMOUNT_W;
  localparam STAGE_LEVELS = 3;

  // The rotation is the OR of two shifters. The down shifter moves lanes
  // shift..zc-1 to 0..zc-shift-1, and the up shifter moves lanes 0..shift-1 to
  // zc-shift..zc-1. Masking each input to its own lane range keeps the two
  // results disjoint and leaves lanes at and above zc zero without an output mask.
  wire [          VEC_W-1:0] down_masked;
  wire [          VEC_W-1:0] up_masked;
  wire [GROUPS*AMOUNT_W-1:0] wrap_amount;

  // Mask input lanes with the copy of their own group
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_mask
      localparam GROUP = lane / GROUP_LANES;
      wire [    ZC_W-1:0] lane_zc = zc[GROUP*ZC_W+:ZC_W];
      wire [AMOUNT_W-1:0] lane_shift = shift[GROUP*AMOUNT_W+:AMOUNT_W];
      wire                below_zc = (lane < lane_zc);
      wire                below_shift = (lane < lane_shift);
      assign down_masked[lane*LANE_W+:LANE_W] = below_zc ? in_data[lane*LANE_W+:LANE_W] : {LANE_W{1'b0}};
      assign up_masked[lane*LANE_W+:LANE_W] = below_shift ? in_data[lane*LANE_W+:LANE_W] : {LANE_W{1'b0}};
    end
  endgenerate

  // Pipeline registers
  reg  [          VEC_W-1:0] down_stage1_reg;
  reg  [          VEC_W-1:0] up_stage1_reg;
  wire [GROUPS*AMOUNT_W-1:0] down_amount1;
  wire [GROUPS*AMOUNT_W-1:0] up_amount1;
  reg  [          VEC_W-1:0] down_stage2_reg;
  reg  [          VEC_W-1:0] up_stage2_reg;
  wire [GROUPS*AMOUNT_W-1:0] down_amount2;
  wire [GROUPS*AMOUNT_W-1:0] up_amount2;
  reg  [          VEC_W-1:0] out_data_reg;

  // Staged amounts, one copy per group. The keep attribute on the always block stops synthesis
  // from merging the copies back into one register with the fanout of every lane.
  genvar group;
  generate
    for (group = 0; group < GROUPS; group = group + 1) begin : g_amount
      reg [AMOUNT_W-1:0] down_amount1_reg;
      reg [AMOUNT_W-1:0] up_amount1_reg;
      reg [AMOUNT_W-1:0] down_amount2_reg;
      reg [AMOUNT_W-1:0] up_amount2_reg;

      assign wrap_amount[group*AMOUNT_W+:AMOUNT_W] = zc[group*ZC_W+:ZC_W] -
          shift[group*AMOUNT_W+:AMOUNT_W];

      (* keep *)
      always @(posedge clk) begin
        if (en) begin
          down_amount1_reg <= shift[group*AMOUNT_W+:AMOUNT_W];
          up_amount1_reg   <= wrap_amount[group*AMOUNT_W+:AMOUNT_W];
          down_amount2_reg <= down_amount1_reg;
          up_amount2_reg   <= up_amount1_reg;
        end
      end

      assign down_amount1[group*AMOUNT_W+:AMOUNT_W] = down_amount1_reg;
      assign up_amount1[group*AMOUNT_W+:AMOUNT_W]   = up_amount1_reg;
      assign down_amount2[group*AMOUNT_W+:AMOUNT_W] = down_amount2_reg;
      assign up_amount2[group*AMOUNT_W+:AMOUNT_W]   = up_amount2_reg;
    end
  endgenerate

  // Level inputs and outputs, three levels per stage
  wire [          VEC_W-1:0] down_level_in [0:LEVELS-1];
  wire [          VEC_W-1:0] down_level_out[0:LEVELS-1];
  wire [          VEC_W-1:0] up_level_in   [0:LEVELS-1];
  wire [          VEC_W-1:0] up_level_out  [0:LEVELS-1];
  wire [GROUPS*AMOUNT_W-1:0] down_level_amt[0:LEVELS-1];
  wire [GROUPS*AMOUNT_W-1:0] up_level_amt  [0:LEVELS-1];

  genvar level;
  generate
    for (level = 0; level < LEVELS; level = level + 1) begin : g_level
      localparam STEP = 1 << level;

      // Select level input
      if (level == 0) begin : g_first
        assign down_level_in[level]  = down_masked;
        assign up_level_in[level]    = up_masked;
        assign down_level_amt[level] = shift;
        assign up_level_amt[level]   = wrap_amount;
      end else if (level == STAGE_LEVELS) begin : g_stage2
        assign down_level_in[level]  = down_stage1_reg;
        assign up_level_in[level]    = up_stage1_reg;
        assign down_level_amt[level] = down_amount1;
        assign up_level_amt[level]   = up_amount1;
      end else if (level == 2 * STAGE_LEVELS) begin : g_stage3
        assign down_level_in[level]  = down_stage2_reg;
        assign up_level_in[level]    = up_stage2_reg;
        assign down_level_amt[level] = down_amount2;
        assign up_level_amt[level]   = up_amount2;
      end else begin : g_chain
        assign down_level_in[level]  = down_level_out[level-1];
        assign up_level_in[level]    = up_level_out[level-1];
        assign down_level_amt[level] = down_level_amt[level-1];
        assign up_level_amt[level]   = up_level_amt[level-1];
      end

      // Shift by one power of two
      wire [VEC_W-1:0] down_moved;
      wire [VEC_W-1:0] up_moved;

      if (STEP < LANES) begin : g_shift
        assign down_moved = {{(STEP * LANE_W) {1'b0}}, down_level_in[level][VEC_W-1:STEP*LANE_W]};
        assign up_moved   = {up_level_in[level][VEC_W-STEP*LANE_W-1:0], {(STEP * LANE_W) {1'b0}}};
      end else begin : g_clear
        assign down_moved = {VEC_W{1'b0}};
        assign up_moved   = {VEC_W{1'b0}};
      end

      // Select per group of output lanes
      for (group = 0; group < GROUPS; group = group + 1) begin : g_select
        localparam LO = group * GROUP_LANES * LANE_W;
        localparam HI = ((group + 1) * GROUP_LANES < LANES) ? (group + 1) * GROUP_LANES * LANE_W : VEC_W;
        wire down_take = down_level_amt[level][group*AMOUNT_W+level];
        wire up_take = up_level_amt[level][group*AMOUNT_W+level];

        assign down_level_out[level][HI-1:LO] = down_take ? down_moved[HI-1:LO] :
            down_level_in[level][HI-1:LO];
        assign up_level_out[level][HI-1:LO] = up_take ? up_moved[HI-1:LO] : up_level_in[level][HI-1:LO];
      end
    end
  endgenerate

  // Stage 1
  always @(posedge clk) begin
    if (en) begin
      down_stage1_reg <= down_level_out[STAGE_LEVELS-1];
      up_stage1_reg   <= up_level_out[STAGE_LEVELS-1];
    end
  end

  // Stage 2
  always @(posedge clk) begin
    if (en) begin
      down_stage2_reg <= down_level_out[2*STAGE_LEVELS-1];
      up_stage2_reg   <= up_level_out[2*STAGE_LEVELS-1];
    end
  end

  // Stage 3: merge the halves
  always @(posedge clk) begin
    if (en) out_data_reg <= down_level_out[LEVELS-1] | up_level_out[LEVELS-1];
  end

  assign out_data = out_data_reg;

endmodule
