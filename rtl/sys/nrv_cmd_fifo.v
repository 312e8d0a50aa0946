// Inline command FIFO

`include "nrv_defs.vh"

module nrv_cmd_fifo (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   push,
    input  wire [`NRV_DESC_W-1:0] push_desc,
    input  wire                   ctrl_abort,
    input  wire                   ctrl_flush,
    output wire                   drop,
    output wire [           31:0] status,
    output wire                   m_valid,
    input  wire                   m_ready,
    output wire [`NRV_DESC_W-1:0] m_data,
    output wire                   m_cancel,
    output wire                   m_cancel_abort
);

  localparam DEPTH = 16;
  localparam ADDR_W = 4;

  reg  [ADDR_W:0] count_reg;

  // The count below never lets the RAM fill, so its own status is not needed
  /* verilator lint_off UNUSEDSIGNAL */
  wire            ram_ready;
  wire [ADDR_W:0] ram_level;
  /* verilator lint_on UNUSEDSIGNAL */

  // Drop a push on a full FIFO and flag it
  wire            full = (count_reg == DEPTH[ADDR_W:0]);
  wire            accept = push && !full;
  wire            pop = m_valid && m_ready;

  assign drop   = push && full;
  assign status = {23'd0, full, 3'd0, count_reg};

  nrv_fifo_ram #(
      .WIDTH (`NRV_DESC_W),
      .DEPTH (DEPTH),
      .ADDR_W(ADDR_W)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid  (accept),
      .s_ready  (ram_ready),
      .s_data   (push_desc),
      .m_valid  (m_valid),
      .m_ready  (m_ready),
      .m_data   (m_data),
      .ram_level(ram_level)
  );

  // Commands held, RAM and output buffer together
  always @(posedge clk) begin
    if (!rst_n) count_reg <= {(ADDR_W + 1) {1'b0}};
    else if (accept && !pop) count_reg <= count_reg + 1'b1;
    else if (pop && !accept) count_reg <= count_reg - 1'b1;
  end

  // Commands ended by a CMD_CTRL write are the first abort_left or flush_left ones held.
  // Both counts start at the head, and an abort wins where they overlap.
  reg [ADDR_W:0] abort_left_reg;
  reg [ADDR_W:0] flush_left_reg;

  wire [ADDR_W:0] held_now = count_reg - {{ADDR_W{1'b0}}, pop};
  wire [ADDR_W:0] abort_after = (abort_left_reg != {(ADDR_W + 1) {1'b0}}) ?
                                abort_left_reg - {{ADDR_W{1'b0}}, pop} : {(ADDR_W + 1) {1'b0}};
  wire [ADDR_W:0] flush_after = (flush_left_reg != {(ADDR_W + 1) {1'b0}}) ?
                                flush_left_reg - {{ADDR_W{1'b0}}, pop} : {(ADDR_W + 1) {1'b0}};
  wire abort_open = (abort_left_reg != {(ADDR_W + 1) {1'b0}});
  wire flush_open = (flush_left_reg != {(ADDR_W + 1) {1'b0}});

  assign m_cancel       = m_valid && (abort_open || flush_open);
  assign m_cancel_abort = abort_open;

  always @(posedge clk) begin
    if (!rst_n) begin
      abort_left_reg <= {(ADDR_W + 1) {1'b0}};
      flush_left_reg <= {(ADDR_W + 1) {1'b0}};
    end else begin
      abort_left_reg <= ctrl_abort ? held_now : abort_after;
      flush_left_reg <= ctrl_flush ? held_now : flush_after;
    end
  end

endmodule
