// Edge shift and delta shift calculation

`include "nrv_defs.vh"

module nrv_dec_shift_calc (
    input  wire                    clk,
    input  wire [   `NRV_ZC_W-1:0] zc,
    input  wire [`NRV_SHIFT_W-1:0] value,
    input  wire [`NRV_SHIFT_W-1:0] prev_value,
    output wire [`NRV_SHIFT_W-1:0] value_mod,
    output wire [`NRV_SHIFT_W-1:0] delta
);

  localparam W = `NRV_SHIFT_W;
  localparam WIDE_W = 2 * W;

  // One restoring step of V mod Zc against Zc << k
  function [W-1:0] reduce;
    input [W-1:0] x;
    input [`NRV_ZC_W-1:0] divisor;
    input integer k;
    reg [WIDE_W-1:0] scaled;
    begin
      scaled = {{(WIDE_W - `NRV_ZC_W) {1'b0}}, divisor} << k;
      reduce = ({{W{1'b0}}, x} >= scaled) ? x - scaled[W-1:0] : x;
    end
  endfunction

  // Register the table outputs, then take three reduction steps per stage
  reg [W-1:0] value0_reg;
  reg [W-1:0] prev0_reg;
  reg [W-1:0] value1_reg;
  reg [W-1:0] prev1_reg;
  reg [W-1:0] value2_reg;
  reg [W-1:0] prev2_reg;
  reg [W-1:0] value3_reg;
  reg [W-1:0] prev3_reg;

  always @(posedge clk) begin
    value0_reg <= value;
    prev0_reg  <= prev_value;
    value1_reg <= reduce(reduce(reduce(value0_reg, zc, 8), zc, 7), zc, 6);
    prev1_reg  <= reduce(reduce(reduce(prev0_reg, zc, 8), zc, 7), zc, 6);
    value2_reg <= reduce(reduce(reduce(value1_reg, zc, 5), zc, 4), zc, 3);
    prev2_reg  <= reduce(reduce(reduce(prev1_reg, zc, 5), zc, 4), zc, 3);
    value3_reg <= reduce(reduce(reduce(value2_reg, zc, 2), zc, 1), zc, 0);
    prev3_reg  <= reduce(reduce(reduce(prev2_reg, zc, 2), zc, 1), zc, 0);
  end

  // Difference against the frame of the previous edge on the column. The caller registers the
  // wrapped difference.
  reg [  W:0] diff_reg;
  reg [W-1:0] value4_reg;

  always @(posedge clk) begin
    diff_reg   <= {1'b0, value3_reg} - {1'b0, prev3_reg};
    value4_reg <= value3_reg;
  end

  assign value_mod = value4_reg;
  assign delta = diff_reg[W] ? diff_reg[W-1:0] + zc : diff_reg[W-1:0];

endmodule
