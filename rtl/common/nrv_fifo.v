// Flop-based first-word-fall-through FIFO

module nrv_fifo #(
    parameter WIDTH = 32,
    parameter DEPTH = 4,
    parameter ADDR_W = 2
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data,
    output wire [ ADDR_W:0] level
);

  reg [ WIDTH-1:0] mem_reg    [0:DEPTH-1];
  reg [ADDR_W-1:0] wr_ptr_reg;
  reg [ADDR_W-1:0] rd_ptr_reg;
  reg [  ADDR_W:0] count_reg;

  wire push = s_valid && s_ready;
  wire pop = m_valid && m_ready;

  assign s_ready = (count_reg != DEPTH[ADDR_W:0]);
  assign m_valid = (count_reg != {(ADDR_W + 1) {1'b0}});
  assign m_data  = mem_reg[rd_ptr_reg];
  assign level   = count_reg;

  // Store
  always @(posedge clk) begin
    if (push) mem_reg[wr_ptr_reg] <= s_data;
  end

  // Pointers
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg <= {ADDR_W{1'b0}};
      rd_ptr_reg <= {ADDR_W{1'b0}};
      count_reg  <= {(ADDR_W + 1) {1'b0}};
    end else begin
      if (push) wr_ptr_reg <= (wr_ptr_reg == DEPTH[ADDR_W-1:0] - 1'b1) ? {ADDR_W{1'b0}} : wr_ptr_reg + 1'b1;
      if (pop) rd_ptr_reg <= (rd_ptr_reg == DEPTH[ADDR_W-1:0] - 1'b1) ? {ADDR_W{1'b0}} : rd_ptr_reg + 1'b1;
      if (push && !pop) count_reg <= count_reg + 1'b1;
      else if (pop && !push) count_reg <= count_reg - 1'b1;
    end
  end

endmodule
