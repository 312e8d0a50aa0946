// DMA write client channel

module nrv_dma_wr_chan #(
    parameter BURST_BEATS = 16,
    parameter BURST_W = 4,
    parameter BUF_DEPTH = 64,
    parameter BUF_AW = 6,
    parameter MAX_OUT = 16,
    parameter OUT_AW = 4
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             run,
    input  wire             req_valid,
    output wire             req_ready,
    input  wire [     63:0] req_addr,
    input  wire [     31:0] req_len,
    input  wire             wr_valid,
    output wire             wr_ready,
    input  wire [    511:0] wr_data,
    // Framing comes from the request length, wr_last is only checked by the bound checker
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire             wr_last,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire             wr_resp_valid,
    input  wire             wr_resp_ready,
    output wire [      1:0] wr_resp_code,
    output wire             burst_valid,
    output wire [     63:0] burst_addr,
    output wire [BURST_W:0] burst_len,
    input  wire             burst_grant,
    output wire             beat_valid,
    input  wire             beat_ready,
    output wire [    511:0] beat_data,
    output wire [     63:0] beat_strb,
    input  wire             b_valid,
    input  wire [      1:0] b_resp
);

  localparam RESP_DEPTH = 8;
  localparam RESP_AW = 3;
  localparam [RESP_AW:0] RESP_LIMIT = RESP_DEPTH;

  // Unused FIFO levels and flags are left open
  /* verilator lint_off PINCONNECTEMPTY */

  localparam DATA_W = 512;
  localparam STRB_W = 64;
  localparam CMD_W = 6 + 6 + 27 + 26;
  localparam AVAIL_W = BUF_AW + 2;

  // Split the request into aligned beats and stream beats
  // Only the beat-count bits of the byte spans are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [     32:0] span = {1'b0, req_len} + {27'd0, req_addr[5:0]} - 33'd1;
  wire [     31:0] len_m1 = req_len - 32'd1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [     26:0] aligned_m1 = span[32:6];
  wire [     25:0] in_m1 = len_m1[31:6];

  wire             gen_ready;
  wire             cmd_ready;
  wire             gen_valid;
  wire             gen_last;
  wire             push = req_valid && req_ready;

  // Limit open requests to the response FIFO depth, so a burst response is never refused
  reg  [RESP_AW:0] open_reg;

  assign req_ready = run && gen_ready && cmd_ready && (open_reg < RESP_LIMIT);

  always @(posedge clk) begin
    if (!rst_n) open_reg <= {(RESP_AW + 1) {1'b0}};
    else
      open_reg <= open_reg + {{RESP_AW{1'b0}}, push} - {{RESP_AW{1'b0}}, wr_resp_valid && wr_resp_ready};
  end

  nrv_dma_burst #(
      .BURST_BEATS(BURST_BEATS),
      .BURST_W    (BURST_W)
  ) u_burst (
      .clk       (clk),
      .rst_n     (rst_n),
      .s_valid   (push),
      .s_ready   (gen_ready),
      .s_beat    (req_addr[63:6]),
      .s_count_m1(aligned_m1),
      .m_valid   (gen_valid),
      .m_addr    (burst_addr),
      .m_len     (burst_len),
      .m_last    (gen_last),
      .m_grant   (burst_grant)
  );

  // Request commands for the realigner
  wire        cmd_valid;
  wire [ 5:0] cmd_offset;
  wire [ 5:0] cmd_end;
  wire [26:0] cmd_aligned_m1;
  wire [25:0] cmd_in_m1;
  wire        cmd_pop;

  nrv_fifo #(
      .WIDTH (CMD_W),
      .DEPTH (4),
      .ADDR_W(2)
  ) u_cmd (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(push),
      .s_ready(cmd_ready),
      .s_data ({req_addr[5:0], span[5:0], aligned_m1, in_m1}),
      .m_valid(cmd_valid),
      .m_ready(cmd_pop),
      .m_data ({cmd_offset, cmd_end, cmd_aligned_m1, cmd_in_m1}),
      .level  ()
  );

  // Shift the stream up by the start offset and add byte strobes
  reg [26:0] aligned_cnt_reg;
  reg in_done_reg;
  reg [DATA_W-1:0] carry_reg;

  wire buf_ready;
  wire take = wr_valid && wr_ready;
  wire produce = take || (cmd_valid && in_done_reg && buf_ready);
  wire first_beat = (aligned_cnt_reg == 27'd0);
  wire last_beat = (aligned_cnt_reg == cmd_aligned_m1);
  wire last_in = (aligned_cnt_reg[25:0] == cmd_in_m1);
  wire [DATA_W-1:0] next_data = in_done_reg ? {DATA_W{1'b0}} : wr_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*DATA_W-1:0] joined = {next_data, carry_reg} << {cmd_offset, 3'b000};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [STRB_W-1:0] first_strb = first_beat ? ({STRB_W{1'b1}} << cmd_offset) : {STRB_W{1'b1}};
  wire [STRB_W-1:0] last_strb = last_beat ? ({STRB_W{1'b1}} >> (6'd63 - cmd_end)) : {STRB_W{1'b1}};

  assign wr_ready = run && cmd_valid && !in_done_reg && buf_ready;
  assign cmd_pop  = produce && last_beat;

  always @(posedge clk) begin
    if (!rst_n) begin
      aligned_cnt_reg <= 27'd0;
      in_done_reg     <= 1'b0;
    end else if (cmd_pop) begin
      aligned_cnt_reg <= 27'd0;
      in_done_reg     <= 1'b0;
    end else if (produce) begin
      aligned_cnt_reg <= aligned_cnt_reg + 27'd1;
      if (take && last_in) in_done_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (take) carry_reg <= wr_data;
  end

  // Hold whole bursts before their address is issued
  reg  [AVAIL_W-1:0] avail_reg;
  wire [AVAIL_W-1:0] len_ext = {{(AVAIL_W - BURST_W - 1) {1'b0}}, burst_len};

  assign burst_valid = gen_valid && (avail_reg >= len_ext);

  always @(posedge clk) begin
    if (!rst_n) avail_reg <= {AVAIL_W{1'b0}};
    else
      avail_reg <= avail_reg + {{(AVAIL_W - 1) {1'b0}}, produce} - (burst_grant ? len_ext : {AVAIL_W{1'b0}});
  end

  nrv_fifo_ram #(
      .WIDTH (DATA_W + STRB_W),
      .DEPTH (BUF_DEPTH),
      .ADDR_W(BUF_AW)
  ) u_buf (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid  (produce),
      .s_ready  (buf_ready),
      .s_data   ({first_strb & last_strb, joined[2*DATA_W-1:DATA_W]}),
      .m_valid  (beat_valid),
      .m_ready  (beat_ready),
      .m_data   ({beat_strb, beat_data}),
      .ram_level()
  );

  // Mark the last burst of every request for the response
  wire flag_valid;
  wire flag_last;

  nrv_fifo #(
      .WIDTH (1),
      .DEPTH (MAX_OUT),
      .ADDR_W(OUT_AW)
  ) u_flag (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(burst_grant),
      .s_ready(),
      .s_data (gen_last),
      .m_valid(flag_valid),
      .m_ready(b_valid),
      .m_data (flag_last),
      .level  ()
  );

  // Collect burst responses into one per request, keeping the first error
  reg [1:0] error_acc_reg;
  wire [1:0] resp_code = error_acc_reg[1] ? error_acc_reg : b_resp[1] ? b_resp : 2'b00;
  wire resp_push = b_valid && flag_valid && flag_last;
  // Room is guaranteed by the open request limit and checked by the bound checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire resp_space;
  /* verilator lint_on UNUSEDSIGNAL */
  wire resp_valid;

  always @(posedge clk) begin
    if (!rst_n) error_acc_reg <= 2'b00;
    else if (b_valid) error_acc_reg <= flag_last ? 2'b00 : resp_code;
  end

  nrv_fifo #(
      .WIDTH (2),
      .DEPTH (RESP_DEPTH),
      .ADDR_W(RESP_AW)
  ) u_resp (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(resp_push),
      .s_ready(resp_space),
      .s_data (resp_code),
      .m_valid(resp_valid),
      .m_ready(wr_resp_ready && run),
      .m_data (wr_resp_code),
      .level  ()
  );

  assign wr_resp_valid = resp_valid && run;

endmodule
