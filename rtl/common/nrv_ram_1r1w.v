// Two-port RAM wrapper, one read and one write port

`include "nrv_defs.vh"

module nrv_ram_1r1w #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 64,
    parameter ADDR_W = 6,
    // Copies of the enables and addresses, each driving an equal share of the macro columns
    parameter COPIES = 1
) (
    input  wire                     clk,
    // The simulation model reads copy 0 alone
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [       COPIES-1:0] wr_en,
    input  wire [COPIES*ADDR_W-1:0] wr_addr,
    input  wire [        WIDTH-1:0] wr_data,
    input  wire [       COPIES-1:0] rd_en,
    input  wire [COPIES*ADDR_W-1:0] rd_addr,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire [        WIDTH-1:0] rd_data
);

`ifdef NRV_ASAP7_MACROS
  localparam USE_MACRO = (WIDTH * DEPTH > 4096);
`else
  localparam USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO) begin : g_macro
      // Pick the shallowest register-file macro and tile it
      localparam MACRO_DEPTH = (DEPTH <= 32) ? 32 : (DEPTH <= 64) ? 64 : 128;
      localparam MACRO_WIDTH = (MACRO_DEPTH == 32) ? 46 : 64;
      localparam MACRO_AW = (MACRO_DEPTH == 32) ? 5 : (MACRO_DEPTH == 64) ? 6 : 7;
      localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;

      wire [COLS*MACRO_WIDTH-1:0] wr_data_pad = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, wr_data};
      wire [COLS*MACRO_WIDTH-1:0] bank_rd_data[0:BANKS-1];
      reg [BANK_W-1:0] rd_bank_reg;
      wire [BANK_W-1:0] wr_bank[0:COPIES-1];
      wire [BANK_W-1:0] rd_bank[0:COPIES-1];

      genvar bank, col, copy;
      for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
        if (BANKS > 1) begin : g_bank_sel
          assign wr_bank[copy] = wr_addr[copy*ADDR_W+MACRO_AW+:ADDR_W-MACRO_AW];
          assign rd_bank[copy] = rd_addr[copy*ADDR_W+MACRO_AW+:ADDR_W-MACRO_AW];
        end else begin : g_one_bank
          assign wr_bank[copy] = 1'b0;
          assign rd_bank[copy] = 1'b0;
        end
      end

      always @(posedge clk) begin
        if (rd_en[0]) rd_bank_reg <= rd_bank[0];
      end

      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          localparam COPY = col * COPIES / COLS;
          wire [MACRO_AW-1:0] macro_waddr = wr_addr[COPY*ADDR_W+:MACRO_AW];
          wire [MACRO_AW-1:0] macro_raddr = rd_addr[COPY*ADDR_W+:MACRO_AW];
          wire macro_wen = wr_en[COPY] && (wr_bank[COPY] == bank);
          wire macro_ren = rd_en[COPY] && (rd_bank[COPY] == bank);
          if (MACRO_DEPTH == 32) begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .ren_in   (macro_ren),
                .raddr_in (macro_raddr),
                .rdata_out(bank_rd_data[bank][col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk     (clk),
                .wen_in   (macro_wen),
                .waddr_in (macro_waddr),
                .wdata_in (wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end else if (MACRO_DEPTH == 64) begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (macro_ren),
                .raddr_in (macro_raddr),
                .rdata_out(bank_rd_data[bank][col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk     (clk),
                .wen_in   (macro_wen),
                .waddr_in (macro_waddr),
                .wdata_in (wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end else begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .ren_in   (macro_ren),
                .raddr_in (macro_raddr),
                .rdata_out(bank_rd_data[bank][col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wclk     (clk),
                .wen_in   (macro_wen),
                .waddr_in (macro_waddr),
                .wdata_in (wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .wmask_in ({MACRO_WIDTH{1'b1}})
            );
          end
        end
      end

      assign rd_data = bank_rd_data[rd_bank_reg][WIDTH-1:0];
    end else begin : g_model
      // Simulation model and small arrays: read returns the old word on a same-address write
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (wr_en[0]) mem[wr_addr[ADDR_W-1:0]] <= wr_data;
      end

      always @(posedge clk) begin
        if (rd_en[0]) rd_data_reg <= mem[rd_addr[ADDR_W-1:0]];
      end

      assign rd_data = rd_data_reg;
    end
  endgenerate

endmodule
