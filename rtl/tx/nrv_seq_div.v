// Sequential restoring divider

module nrv_seq_div #(
    parameter DIVIDEND_W = 34,
    parameter DIVISOR_W = 15,
    parameter COUNT_W = 6
) (
    input  wire                  clk,
    input  wire                  rst_n,
    input  wire                  start,
    input  wire [DIVIDEND_W-1:0] dividend,
    input  wire [ DIVISOR_W-1:0] divisor,
    input  wire [   COUNT_W-1:0] bits,
    output reg                   done,
    output reg  [DIVIDEND_W-1:0] quotient,
    output reg  [ DIVISOR_W-1:0] remainder
);

  reg                   busy_reg;
  reg  [   COUNT_W-1:0] index_reg;
  reg  [DIVIDEND_W-1:0] dividend_reg;
  reg  [ DIVISOR_W-1:0] divisor_reg;

  wire [   DIVISOR_W:0] partial = {remainder, dividend_reg[index_reg]};
  wire [ DIVISOR_W-1:0] difference = partial[DIVISOR_W-1:0] - divisor_reg;
  wire                  fits = (partial >= {1'b0, divisor_reg});

  // Step control
  always @(posedge clk) begin
    if (!rst_n) begin
      busy_reg  <= 1'b0;
      done      <= 1'b0;
      index_reg <= {COUNT_W{1'b0}};
    end else begin
      done <= 1'b0;
      if (start) begin
        busy_reg  <= 1'b1;
        index_reg <= bits - 1'b1;
      end else if (busy_reg) begin
        index_reg <= index_reg - 1'b1;
        if (index_reg == {COUNT_W{1'b0}}) begin
          busy_reg <= 1'b0;
          done     <= 1'b1;
        end
      end
    end
  end

  // One quotient bit a cycle, most significant first
  always @(posedge clk) begin
    if (start) begin
      dividend_reg <= dividend;
      divisor_reg  <= divisor;
      quotient     <= {DIVIDEND_W{1'b0}};
      remainder    <= {DIVISOR_W{1'b0}};
    end else if (busy_reg) begin
      quotient  <= {quotient[DIVIDEND_W-2:0], fits};
      remainder <= fits ? difference : partial[DIVISOR_W-1:0];
    end
  end

endmodule
