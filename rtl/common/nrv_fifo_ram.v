// RAM-backed FIFO with a small output buffer

module nrv_fifo_ram #(
    parameter WIDTH = 512,
    parameter DEPTH = 64,
    parameter ADDR_W = 6
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [WIDTH-1:0] s_data,
    output wire             m_valid,
    input  wire             m_ready,
    output wire [WIDTH-1:0] m_data,
    output wire [ ADDR_W:0] ram_level
);

  localparam OUT_DEPTH = 4;

  reg  [ADDR_W-1:0] wr_ptr_reg;
  reg  [ADDR_W-1:0] rd_ptr_reg;
  reg  [  ADDR_W:0] count_reg;
  reg               inflight_reg;

  wire [ WIDTH-1:0] ram_rd_data;
  wire [       2:0] out_level;
  // The read credit check keeps the output buffer from overflowing, so its ready is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire              out_ready;
  /* verilator lint_on UNUSEDSIGNAL */

  wire              push = s_valid && s_ready;
  wire              ram_rd = (count_reg != {(ADDR_W + 1) {1'b0}}) &&
                             ({1'b0, out_level} + {3'b000, inflight_reg} < OUT_DEPTH - 1);

  assign s_ready   = (count_reg != DEPTH[ADDR_W:0]);
  assign ram_level = count_reg;

  nrv_ram_1r1w #(
      .WIDTH (WIDTH),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_ram (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr(wr_ptr_reg),
      .wr_data(s_data),
      .rd_en  (ram_rd),
      .rd_addr(rd_ptr_reg),
      .rd_data(ram_rd_data)
  );

  // Pointers and read tracking
  always @(posedge clk) begin
    if (!rst_n) begin
      wr_ptr_reg   <= {ADDR_W{1'b0}};
      rd_ptr_reg   <= {ADDR_W{1'b0}};
      count_reg    <= {(ADDR_W + 1) {1'b0}};
      inflight_reg <= 1'b0;
    end else begin
      if (push) wr_ptr_reg <= (wr_ptr_reg == DEPTH[ADDR_W-1:0] - 1'b1) ? {ADDR_W{1'b0}} : wr_ptr_reg + 1'b1;
      if (ram_rd) rd_ptr_reg <= (rd_ptr_reg == DEPTH[ADDR_W-1:0] - 1'b1) ? {ADDR_W{1'b0}} : rd_ptr_reg + 1'b1;
      if (push && !ram_rd) count_reg <= count_reg + 1'b1;
      else if (ram_rd && !push) count_reg <= count_reg - 1'b1;
      inflight_reg <= ram_rd;
    end
  end

  // Output buffer
  nrv_fifo #(
      .WIDTH (WIDTH),
      .DEPTH (OUT_DEPTH),
      .ADDR_W(2)
  ) u_out (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(inflight_reg),
      .s_ready(out_ready),
      .s_data (ram_rd_data),
      .m_valid(m_valid),
      .m_ready(m_ready),
      .m_data (m_data),
      .level  (out_level)
  );

endmodule
