// Cyclic shift network

`include "nrv_defs.vh"

module nrv_cyclic_shift #(
    parameter LANES  = 384,
    parameter LANE_W = 9
) (
    input  wire                    clk,
    input  wire                    en,
    input  wire [LANES*LANE_W-1:0] in_data,
    input  wire [   `NRV_ZC_W-1:0] zc,
    input  wire [`NRV_SHIFT_W-1:0] shift,
    output wire [LANES*LANE_W-1:0] out_data
);

  localparam VEC_W = LANES * LANE_W;
  localparam AMOUNT_W = `NRV_SHIFT_W;
  localparam LEVELS = AMOUNT_W;
  localparam STAGE_LEVELS = 3;

  // The rotation is the OR of two shifters. The down shifter moves lanes
  // shift..zc-1 to 0..zc-shift-1, and the up shifter moves lanes 0..shift-1 to
  // zc-shift..zc-1. Masking each input to its own lane range keeps the two
  // results disjoint and leaves lanes at and above zc zero without an output mask.
  wire [   VEC_W-1:0] down_masked;
  wire [   VEC_W-1:0] up_masked;
  wire [AMOUNT_W-1:0] wrap_amount = zc - shift;

  // Mask input lanes
  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_mask
      wire below_zc = (lane < zc);
      wire below_shift = (lane < shift);
      assign down_masked[lane*LANE_W+:LANE_W] = below_zc ? in_data[lane*LANE_W+:LANE_W] : {LANE_W{1'b0}};
      assign up_masked[lane*LANE_W+:LANE_W] = below_shift ? in_data[lane*LANE_W+:LANE_W] : {LANE_W{1'b0}};
    end
  endgenerate

  // Pipeline registers
  reg  [   VEC_W-1:0] down_stage1_reg;
  reg  [   VEC_W-1:0] up_stage1_reg;
  reg  [AMOUNT_W-1:0] down_amount1_reg;
  reg  [AMOUNT_W-1:0] up_amount1_reg;
  reg  [   VEC_W-1:0] down_stage2_reg;
  reg  [   VEC_W-1:0] up_stage2_reg;
  reg  [AMOUNT_W-1:0] down_amount2_reg;
  reg  [AMOUNT_W-1:0] up_amount2_reg;
  reg  [   VEC_W-1:0] out_data_reg;

  // Level inputs and outputs, three levels per stage
  wire [   VEC_W-1:0] down_level_in    [0:LEVELS-1];
  wire [   VEC_W-1:0] down_level_out   [0:LEVELS-1];
  wire [   VEC_W-1:0] up_level_in      [0:LEVELS-1];
  wire [   VEC_W-1:0] up_level_out     [0:LEVELS-1];
  wire [AMOUNT_W-1:0] down_level_amt   [0:LEVELS-1];
  wire [AMOUNT_W-1:0] up_level_amt     [0:LEVELS-1];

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
        assign down_level_amt[level] = down_amount1_reg;
        assign up_level_amt[level]   = up_amount1_reg;
      end else if (level == 2 * STAGE_LEVELS) begin : g_stage3
        assign down_level_in[level]  = down_stage2_reg;
        assign up_level_in[level]    = up_stage2_reg;
        assign down_level_amt[level] = down_amount2_reg;
        assign up_level_amt[level]   = up_amount2_reg;
      end else begin : g_chain
        assign down_level_in[level]  = down_level_out[level-1];
        assign up_level_in[level]    = up_level_out[level-1];
        assign down_level_amt[level] = down_level_amt[level-1];
        assign up_level_amt[level]   = up_level_amt[level-1];
      end

      // Shift by one power of two
      if (STEP < LANES) begin : g_shift
        assign down_level_out[level] = down_level_amt[level][level] ?
            {{(STEP * LANE_W) {1'b0}}, down_level_in[level][VEC_W-1:STEP*LANE_W]} :
            down_level_in[level];
        assign up_level_out[level] = up_level_amt[level][level] ?
            {up_level_in[level][VEC_W-STEP*LANE_W-1:0], {(STEP * LANE_W) {1'b0}}} :
            up_level_in[level];
      end else begin : g_clear
        assign down_level_out[level] = down_level_amt[level][level] ? {VEC_W{1'b0}} : down_level_in[level];
        assign up_level_out[level]   = up_level_amt[level][level] ? {VEC_W{1'b0}} : up_level_in[level];
      end
    end
  endgenerate

  // Stage 1
  always @(posedge clk) begin
    if (en) begin
      down_stage1_reg  <= down_level_out[STAGE_LEVELS-1];
      up_stage1_reg    <= up_level_out[STAGE_LEVELS-1];
      down_amount1_reg <= shift;
      up_amount1_reg   <= wrap_amount;
    end
  end

  // Stage 2
  always @(posedge clk) begin
    if (en) begin
      down_stage2_reg  <= down_level_out[2*STAGE_LEVELS-1];
      up_stage2_reg    <= up_level_out[2*STAGE_LEVELS-1];
      down_amount2_reg <= down_amount1_reg;
      up_amount2_reg   <= up_amount1_reg;
    end
  end

  // Stage 3: merge the halves
  always @(posedge clk) begin
    if (en) out_data_reg <= down_level_out[LEVELS-1] | up_level_out[LEVELS-1];
  end

  assign out_data = out_data_reg;

endmodule
