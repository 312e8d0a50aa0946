// Codeword column packer

`include "nrv_defs.vh"

module nrv_enc_packer #(
    parameter LANES = `NRV_LANES
) (
    input  wire                 clk,
    input  wire                 rst_n,
    input  wire [`NRV_ZC_W-1:0] zc,
    input  wire                 clear,
    input  wire                 load_valid,
    input  wire [         63:0] load_bits,
    input  wire [          6:0] load_count,
    input  wire [          8:0] load_word,
    input  wire                 s_valid,
    output wire                 s_ready,
    input  wire [    LANES-1:0] s_data,
    input  wire                 flush,
    output wire [          9:0] count,
    output wire [          8:0] word,
    output wire [         63:0] tail,
    output wire                 even_wr_en,
    output wire [          7:0] even_wr_row,
    output wire [         63:0] even_wr_data,
    output wire                 odd_wr_en,
    output wire [          7:0] odd_wr_row,
    output wire [         63:0] odd_wr_data
);

  localparam BUF_W = LANES + 128;
  localparam COUNT_W = 10;

  reg [BUF_W-1:0] buf_reg;
  reg [COUNT_W-1:0] count_reg;
  reg [8:0] word_reg;

  // Write two words while 128 bits are held, and a partial word on flush
  wire write_two = (count_reg >= 10'd128);
  wire write_one = !write_two && (count_reg >= 10'd64);
  wire write_tail = flush && (count_reg != {COUNT_W{1'b0}}) && (count_reg < 10'd64);
  wire [1:0] words = write_two ? 2'd2 : (write_one || write_tail) ? 2'd1 : 2'd0;
  wire [COUNT_W-1:0] count_after = write_two ? count_reg - 10'd128 :
      write_one ? count_reg - 10'd64 : write_tail ? {COUNT_W{1'b0}} : count_reg;

  assign s_ready = !clear && !load_valid && (count_after < 10'd128);
  wire take = s_valid && s_ready;

  wire [BUF_W-1:0] buf_shifted = write_two ? (buf_reg >> 128) :
      (write_one || write_tail) ? (buf_reg >> 64) : buf_reg;
  wire [BUF_W-1:0] column_placed = {{(BUF_W - LANES) {1'b0}}, s_data} << count_after;

  always @(posedge clk) begin
    if (!rst_n || clear) begin
      buf_reg   <= {BUF_W{1'b0}};
      count_reg <= {COUNT_W{1'b0}};
      word_reg  <= 9'd0;
    end else if (load_valid) begin
      buf_reg   <= {{(BUF_W - 64) {1'b0}}, load_bits};
      count_reg <= {3'd0, load_count};
      word_reg  <= load_word;
    end else begin
      buf_reg   <= buf_shifted | (take ? column_placed : {BUF_W{1'b0}});
      count_reg <= count_after + (take ? {1'b0, zc} : {COUNT_W{1'b0}});
      word_reg  <= word_reg + {7'd0, words};
    end
  end

  assign count = count_reg;
  assign word  = word_reg;
  assign tail  = buf_reg[63:0];

  // Word w goes to bank w[0] at row w[8:1]
  wire       first_odd = word_reg[0];
  wire [7:0] next_row = word_reg[8:1] + 8'd1;

  assign even_wr_en   = (words == 2'd2) || ((words == 2'd1) && !first_odd);
  assign odd_wr_en    = (words == 2'd2) || ((words == 2'd1) && first_odd);
  assign even_wr_row  = first_odd ? next_row : word_reg[8:1];
  assign odd_wr_row   = word_reg[8:1];
  assign even_wr_data = first_odd ? buf_reg[127:64] : buf_reg[63:0];
  assign odd_wr_data  = first_odd ? buf_reg[63:0] : buf_reg[127:64];

endmodule
