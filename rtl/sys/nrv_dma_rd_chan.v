// DMA read client channel

module nrv_dma_rd_chan #(
    parameter BURST_BEATS = 16,
    parameter BURST_W = 4,
    parameter LAND_DEPTH = 64,
    parameter LAND_AW = 6
) (
    input  wire             clk,
    input  wire             rst_n,
    input  wire             run,
    input  wire             req_valid,
    output wire             req_ready,
    input  wire [     63:0] req_addr,
    input  wire [     31:0] req_len,
    output wire             rd_valid,
    input  wire             rd_ready,
    output wire [    511:0] rd_data,
    output wire             rd_last,
    output wire [      1:0] rd_resp,
    output wire             burst_valid,
    output wire [     63:0] burst_addr,
    output wire [BURST_W:0] burst_len,
    input  wire             burst_grant,
    input  wire             land_valid,
    input  wire [    511:0] land_data,
    input  wire [      1:0] land_resp
);

  // Unused FIFO levels and flags are left open
  /* verilator lint_off PINCONNECTEMPTY */

  localparam DATA_W = 512;
  localparam CMD_W = 6 + 27 + 26;
  localparam CREDIT_W = LAND_AW + 2;
  localparam [CREDIT_W-1:0] CREDIT_MAX = LAND_DEPTH;

  // Split the request into aligned beats and output beats
  // Only the beat-count bits of the byte spans are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [32:0] span = {1'b0, req_len} + {27'd0, req_addr[5:0]} - 33'd1;
  wire [31:0] len_m1 = req_len - 32'd1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [26:0] aligned_m1 = span[32:6];
  wire [25:0] out_m1 = len_m1[31:6];

  wire        gen_ready;
  wire        cmd_ready;
  wire        gen_valid;
  wire        push = req_valid && req_ready;

  assign req_ready = run && gen_ready && cmd_ready;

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
      .m_last    (),
      .m_grant   (burst_grant)
  );

  // Reserve landing space before a burst is issued
  reg [CREDIT_W-1:0] reserved_reg;
  wire land_pop;
  wire [CREDIT_W-1:0] reserved_after = reserved_reg + {{(CREDIT_W - BURST_W - 1) {1'b0}}, burst_len};

  assign burst_valid = gen_valid && (reserved_after <= CREDIT_MAX);

  always @(posedge clk) begin
    if (!rst_n) begin
      reserved_reg <= {CREDIT_W{1'b0}};
    end else begin
      reserved_reg <= reserved_reg + (burst_grant ? {{(CREDIT_W - BURST_W - 1) {1'b0}}, burst_len} : {CREDIT_W{1'b0}})
                      - {{(CREDIT_W - 1) {1'b0}}, land_pop};
    end
  end

  // Landing buffer
  wire              head_valid;
  wire [DATA_W-1:0] head_data;
  wire [       1:0] head_resp;

  nrv_fifo_ram #(
      .WIDTH (DATA_W + 2),
      .DEPTH (LAND_DEPTH),
      .ADDR_W(LAND_AW)
  ) u_land (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_valid  (land_valid),
      .s_ready  (),
      .s_data   ({land_resp, land_data}),
      .m_valid  (head_valid),
      .m_ready  (land_pop),
      .m_data   ({head_resp, head_data}),
      .ram_level()
  );

  // Request commands for the realigner
  wire        cmd_valid;
  wire [ 5:0] cmd_offset;
  wire [26:0] cmd_aligned_m1;
  wire [25:0] cmd_out_m1;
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
      .s_data ({req_addr[5:0], aligned_m1, out_m1}),
      .m_valid(cmd_valid),
      .m_ready(cmd_pop),
      .m_data ({cmd_offset, cmd_aligned_m1, cmd_out_m1}),
      .level  ()
  );

  // Realign beats so the first requested byte lands in byte 0
  reg  [        26:0] aligned_cnt_reg;
  reg  [        25:0] out_cnt_reg;
  reg                 aligned_done_reg;
  reg  [  DATA_W-1:0] prev_reg;
  reg                 err_reg;
  reg                 decerr_reg;
  reg                 out_valid_reg;
  reg  [  DATA_W-1:0] out_data_reg;
  reg                 out_last_reg;
  reg  [         1:0] out_resp_reg;

  wire                out_free = !out_valid_reg || rd_ready;
  wire                prime = cmd_valid && (cmd_offset != 6'd0) && (aligned_cnt_reg == 27'd0);
  wire                take = cmd_valid && head_valid && !aligned_done_reg && (prime || out_free);
  wire                flush = cmd_valid && aligned_done_reg && out_free;
  wire                produce = (take && !prime) || flush;
  wire                out_last = (out_cnt_reg == cmd_out_m1);
  wire [  DATA_W-1:0] next_data = flush ? {DATA_W{1'b0}} : head_data;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*DATA_W-1:0] joined = {next_data, prev_reg} >> {cmd_offset, 3'b000};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [  DATA_W-1:0] out_data = (cmd_offset == 6'd0) ? head_data : joined[DATA_W-1:0];

  // Keep SLVERR and DECERR, and report OKAY and EXOKAY as zero
  wire [         1:0] head_error = head_resp[1] ? head_resp : 2'b00;
  wire [         1:0] first_error = err_reg ? {1'b1, decerr_reg} : take ? head_error : 2'b00;

  assign land_pop = take;
  assign cmd_pop  = produce && out_last;

  always @(posedge clk) begin
    if (!rst_n) begin
      aligned_cnt_reg  <= 27'd0;
      out_cnt_reg      <= 26'd0;
      aligned_done_reg <= 1'b0;
      err_reg          <= 1'b0;
      decerr_reg       <= 1'b0;
    end else if (cmd_pop) begin
      aligned_cnt_reg  <= 27'd0;
      out_cnt_reg      <= 26'd0;
      aligned_done_reg <= 1'b0;
      err_reg          <= 1'b0;
      decerr_reg       <= 1'b0;
    end else begin
      if (take) begin
        aligned_cnt_reg <= aligned_cnt_reg + 27'd1;
        if (!err_reg) begin
          err_reg    <= head_error[1];
          decerr_reg <= head_error[0];
        end
        if (aligned_cnt_reg == cmd_aligned_m1) aligned_done_reg <= 1'b1;
      end
      if (produce) out_cnt_reg <= out_cnt_reg + 26'd1;
    end
  end

  always @(posedge clk) begin
    if (take) prev_reg <= head_data;
  end

  // Output register
  always @(posedge clk) begin
    if (!rst_n) begin
      out_valid_reg <= 1'b0;
      out_last_reg  <= 1'b0;
      out_resp_reg  <= 2'b00;
    end else if (out_free) begin
      out_valid_reg <= produce;
      out_last_reg  <= out_last;
      out_resp_reg  <= out_last ? first_error : 2'b00;
    end
  end

  always @(posedge clk) begin
    if (out_free && produce) out_data_reg <= out_data;
  end

  assign rd_valid = out_valid_reg;
  assign rd_data  = out_data_reg;
  assign rd_last  = out_last_reg;
  assign rd_resp  = out_resp_reg;

endmodule
