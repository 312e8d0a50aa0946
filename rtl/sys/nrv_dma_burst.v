// DMA burst splitter

module nrv_dma_burst #(
    parameter BURST_BEATS = 16,
    parameter BURST_W = 4
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             s_valid,
    output wire             s_ready,
    input  wire [     57:0] s_beat,
    input  wire [     26:0] s_count_m1,
    output wire             m_valid,
    output wire [     63:0] m_addr,
    output wire [BURST_W:0] m_len,
    output wire             m_last,
    input  wire             m_grant
);

  // The request FIFO level is left open
  /* verilator lint_off PINCONNECTEMPTY */

  localparam BEAT_W = 58;
  localparam COUNT_W = 27;
  localparam [BURST_W:0] FULL_BURST = BURST_BEATS;

  wire               pend_valid;
  wire [ BEAT_W-1:0] pend_beat;
  wire [COUNT_W-1:0] pend_count_m1;
  wire               pend_pop;

  reg                active_reg;
  reg  [ BEAT_W-1:0] beat_reg;
  reg  [COUNT_W-1:0] rem_m1_reg;
  reg  [  BURST_W:0] len_reg;
  reg                last_reg;

  // Queue requests
  nrv_fifo #(
      .WIDTH (BEAT_W + COUNT_W),
      .DEPTH (2),
      .ADDR_W(1)
  ) u_req (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_valid),
      .s_ready(s_ready),
      .s_data ({s_beat, s_count_m1}),
      .m_valid(pend_valid),
      .m_ready(pend_pop),
      .m_data ({pend_beat, pend_count_m1}),
      .level  ()
  );

  assign pend_pop = pend_valid && (!active_reg || (m_grant && last_reg));

  // First burst runs to the next burst-aligned boundary
  wire [  BURST_W:0] first_room = FULL_BURST - {1'b0, pend_beat[BURST_W-1:0]};
  wire               first_last = (pend_count_m1 < {{(COUNT_W - BURST_W - 1) {1'b0}}, first_room});
  wire [  BURST_W:0] first_len = first_last ? (pend_count_m1[BURST_W:0] + 1'b1) : first_room;

  // Later bursts are full until the last one
  wire [COUNT_W-1:0] next_rem_m1 = rem_m1_reg - {{(COUNT_W - BURST_W - 1) {1'b0}}, len_reg};
  wire               next_last = (next_rem_m1 < {{(COUNT_W - BURST_W - 1) {1'b0}}, FULL_BURST});
  wire [  BURST_W:0] next_len = next_last ? (next_rem_m1[BURST_W:0] + 1'b1) : FULL_BURST;
  wire [ BEAT_W-1:0] next_beat = {beat_reg[BEAT_W-1:BURST_W] + 1'b1, {BURST_W{1'b0}}};

  always @(posedge clk) begin
    if (!rst_n) begin
      active_reg <= 1'b0;
      beat_reg   <= {BEAT_W{1'b0}};
      rem_m1_reg <= {COUNT_W{1'b0}};
      len_reg    <= {(BURST_W + 1) {1'b0}};
      last_reg   <= 1'b0;
    end else if (pend_pop) begin
      active_reg <= 1'b1;
      beat_reg   <= pend_beat;
      rem_m1_reg <= pend_count_m1;
      len_reg    <= first_len;
      last_reg   <= first_last;
    end else if (m_grant) begin
      if (last_reg) begin
        active_reg <= 1'b0;
      end else begin
        beat_reg   <= next_beat;
        rem_m1_reg <= next_rem_m1;
        len_reg    <= next_len;
        last_reg   <= next_last;
      end
    end
  end

  assign m_valid = active_reg;
  assign m_addr  = {beat_reg, 6'd0};
  assign m_len   = len_reg;
  assign m_last  = last_reg;

endmodule
