// Single-port RAM wrapper

`include "nrv_defs.vh"

module nrv_ram_1rw #(
    parameter WIDTH  = 64,
    parameter DEPTH  = 64,
    parameter ADDR_W = 6,
    // Copies of the enables and address, each driving an equal share of the macro columns
    parameter COPIES = 1
) (
    input  wire                     clk,
    // The simulation model reads copy 0 alone
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [       COPIES-1:0] en,
    input  wire [       COPIES-1:0] wr_en,
    input  wire [COPIES*ADDR_W-1:0] addr,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [        WIDTH-1:0] wr_data,
    output wire [        WIDTH-1:0] rd_data
);

`ifdef NRV_ASAP7_MACROS
  localparam USE_MACRO = (WIDTH * DEPTH > 4096);
`else
  localparam USE_MACRO = 0;
`endif

  generate
    if (USE_MACRO) begin : g_macro
      // Pick the shallowest single-port macro and tile it
      localparam MACRO_DEPTH = (DEPTH <= 64) ? 64 : (DEPTH <= 256) ? 256 : 2048;
      localparam MACRO_WIDTH = (MACRO_DEPTH == 2048) ? 39 : 256;
      localparam MACRO_AW = (MACRO_DEPTH == 64) ? 6 : (MACRO_DEPTH == 256) ? 8 : 11;
      localparam COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
      localparam BANKS = (DEPTH + MACRO_DEPTH - 1) / MACRO_DEPTH;
      localparam BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;

      wire [COLS*MACRO_WIDTH-1:0] wr_data_pad = {{(COLS * MACRO_WIDTH - WIDTH) {1'b0}}, wr_data};
      wire [COLS*MACRO_WIDTH-1:0] bank_rd_data[0:BANKS-1];
      reg [BANK_W-1:0] rd_bank_reg;
      wire [BANK_W-1:0] bank_sel[0:COPIES-1];

      genvar bank, col, copy;
      for (copy = 0; copy < COPIES; copy = copy + 1) begin : g_copy
        if (BANKS > 1) begin : g_bank_sel
          assign bank_sel[copy] = addr[copy*ADDR_W+MACRO_AW+:ADDR_W-MACRO_AW];
        end else begin : g_one_bank
          assign bank_sel[copy] = 1'b0;
        end
      end

      always @(posedge clk) begin
        if (en[0] && !wr_en[0]) rd_bank_reg <= bank_sel[0];
      end

      for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
        for (col = 0; col < COLS; col = col + 1) begin : g_col
          localparam COPY = col * COPIES / COLS;
          wire macro_ce = en[COPY] && (bank_sel[COPY] == bank);
          if (MACRO_DEPTH == 64) begin : g_64x256
            fakeram7_64x256 u_macro (
                .clk    (clk),
                .ce_in  (macro_ce),
                .we_in  (wr_en[COPY]),
                .addr_in(addr[COPY*ADDR_W+:MACRO_AW]),
                .wd_in  (wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (bank_rd_data[bank][col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else if (MACRO_DEPTH == 256) begin : g_256x256
            fakeram7_256x256 u_macro (
                .clk    (clk),
                .ce_in  (macro_ce),
                .we_in  (wr_en[COPY]),
                .addr_in(addr[COPY*ADDR_W+:MACRO_AW]),
                .wd_in  (wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (bank_rd_data[bank][col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end else begin : g_2048x39
            fakeram7_2048x39 u_macro (
                .clk    (clk),
                .ce_in  (macro_ce),
                .we_in  (wr_en[COPY]),
                .addr_in(addr[COPY*ADDR_W+:MACRO_AW]),
                .wd_in  (wr_data_pad[col*MACRO_WIDTH+:MACRO_WIDTH]),
                .rd_out (bank_rd_data[bank][col*MACRO_WIDTH+:MACRO_WIDTH])
            );
          end
        end
      end

      assign rd_data = bank_rd_data[rd_bank_reg][WIDTH-1:0];
    end else begin : g_model
      // Simulation model and small arrays: a write leaves the read output unchanged
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      always @(posedge clk) begin
        if (en[0] && wr_en[0]) mem[addr[ADDR_W-1:0]] <= wr_data;
      end

      always @(posedge clk) begin
        if (en[0] && !wr_en[0]) rd_data_reg <= mem[addr[ADDR_W-1:0]];
      end

      assign rd_data = rd_data_reg;
    end
  endgenerate

endmodule
