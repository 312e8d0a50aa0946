// Two-flop synchronizer wrapper

module nrv_sync #(
    parameter WIDTH = 1,
    parameter RESET_VALUE = 0
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire [WIDTH-1:0] in_async,
    output wire [WIDTH-1:0] out_sync
);

  reg [WIDTH-1:0] stage1_reg;
  reg [WIDTH-1:0] stage2_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage1_reg <= RESET_VALUE[WIDTH-1:0];
      stage2_reg <= RESET_VALUE[WIDTH-1:0];
    end else begin
      stage1_reg <= in_async;
      stage2_reg <= stage1_reg;
    end
  end

  assign out_sync = stage2_reg;

endmodule
