// TB and code-block CRC engine

module nrv_crc (
    input  wire        clk,
    input  wire        rst_n,
    input  wire        init,
    input  wire        valid,
    input  wire [63:0] data,
    input  wire [ 3:0] nbytes,
    input  wire [ 1:0] poly,
    output wire [23:0] crc
);

  localparam [1:0] POLY_24A = 2'd0;
  localparam [1:0] POLY_24B = 2'd1;
  localparam [1:0] POLY_16 = 2'd2;

  localparam [23:0] GEN_24A = 24'h864CFB;
  localparam [23:0] GEN_24B = 24'h800063;
  localparam [15:0] GEN_16 = 16'h1021;

  localparam WORD_BITS = 64;
  localparam BYTES = 8;

  reg [23:0] crc_reg;
  reg [23:0] crc_next;

  reg [63:0] aligned;
  wire [23:0] data_24a;
  wire [23:0] data_24b;
  wire [15:0] data_16;
  wire [23:0] advance_24a[1:BYTES];
  wire [23:0] advance_24b[1:BYTES];
  wire [15:0] advance_16[1:BYTES];

  wire [3:0] byte_count = (nbytes == 4'd0 || nbytes > 4'd8) ? 4'd8 : nbytes;

  assign crc = crc_reg;

  // Run the serial LFSR over a word in stream order, or over zero bits
  function automatic [23:0] lfsr_run;
    input [23:0] state;
    input [63:0] word;
    input integer steps;
    input integer width;
    input [23:0] gen;
    integer step;
    reg feedback;
    begin
      lfsr_run = state;
      for (step = 0; step < steps; step = step + 1) begin
        feedback = lfsr_run[width-1] ^ word[8*(step/8)+7-(step%8)];
        lfsr_run = (lfsr_run << 1) & ((24'd1 << width) - 24'd1);
        if (feedback) lfsr_run = lfsr_run ^ gen;
      end
    end
  endfunction

  // Register columns of every data bit, starting from a zero register
  function automatic [64*24-1:0] data_matrix;
    input integer width;
    input [23:0] gen;
    integer position;
    begin
      data_matrix = {64 * 24{1'b0}};
      for (position = 0; position < WORD_BITS; position = position + 1) begin
        data_matrix[24*position+:24] = lfsr_run(24'd0, 64'd1 << position, WORD_BITS, width, gen);
      end
    end
  endfunction

  // Register columns of every register bit after a number of zero bytes
  function automatic [24*24-1:0] state_matrix;
    input integer bytes;
    input integer width;
    input [23:0] gen;
    integer position;
    begin
      state_matrix = {24 * 24{1'b0}};
      for (position = 0; position < width; position = position + 1) begin
        state_matrix[24*position+:24] = lfsr_run(24'd1 << position, 64'd0, 8 * bytes, width, gen);
      end
    end
  endfunction

  // Pick the inputs that feed one parity bit
  function automatic [63:0] data_row;
    input [64*24-1:0] matrix;
    input integer bit_out;
    integer position;
    begin
      for (position = 0; position < WORD_BITS; position = position + 1) begin
        data_row[position] = matrix[24*position+bit_out];
      end
    end
  endfunction

  function automatic [23:0] state_row;
    input [24*24-1:0] matrix;
    input integer bit_out;
    integer position;
    begin
      for (position = 0; position < 24; position = position + 1) begin
        state_row[position] = matrix[24*position+bit_out];
      end
    end
  endfunction

  // Move the valid bytes to the end of the word.
  // Leading zero bytes leave a zero register at zero, so the data term of the
  // update is the same for every byte count and only the state term varies.
  always @(*) begin
    aligned = data << (8 * (BYTES - byte_count));
  end

  // Build every parity bit as an XOR tree
  localparam [64*24-1:0] DATA_24A = data_matrix(24, GEN_24A);
  localparam [64*24-1:0] DATA_24B = data_matrix(24, GEN_24B);
  localparam [64*24-1:0] DATA_16 = data_matrix(16, {8'd0, GEN_16});

  genvar bit_out;
  genvar bytes;
  generate
    for (bit_out = 0; bit_out < 24; bit_out = bit_out + 1) begin : g_data
      assign data_24a[bit_out] = ^(aligned & data_row(DATA_24A, bit_out));
      assign data_24b[bit_out] = ^(aligned & data_row(DATA_24B, bit_out));
    end

    for (bit_out = 0; bit_out < 16; bit_out = bit_out + 1) begin : g_data_16
      assign data_16[bit_out] = ^(aligned & data_row(DATA_16, bit_out));
    end

    for (bytes = 1; bytes <= BYTES; bytes = bytes + 1) begin : g_bytes
      localparam [24*24-1:0] STATE_24A = state_matrix(bytes, 24, GEN_24A);
      localparam [24*24-1:0] STATE_24B = state_matrix(bytes, 24, GEN_24B);
      localparam [24*24-1:0] STATE_16 = state_matrix(bytes, 16, {8'd0, GEN_16});

      for (bit_out = 0; bit_out < 24; bit_out = bit_out + 1) begin : g_state
        assign advance_24a[bytes][bit_out] = ^(crc_reg & state_row(STATE_24A, bit_out));
        assign advance_24b[bytes][bit_out] = ^(crc_reg & state_row(STATE_24B, bit_out));
      end

      for (bit_out = 0; bit_out < 16; bit_out = bit_out + 1) begin : g_state_16
        assign advance_16[bytes][bit_out] = ^(crc_reg & state_row(STATE_16, bit_out));
      end
    end
  endgenerate

  // Combine and select the polynomial
  always @(*) begin
    case (poly)
      POLY_24A: crc_next = advance_24a[byte_count] ^ data_24a;
      POLY_24B: crc_next = advance_24b[byte_count] ^ data_24b;
      POLY_16:  crc_next = {8'd0, advance_16[byte_count] ^ data_16};
      default:  crc_next = crc_reg;
    endcase
  end

  always @(posedge clk) begin
    if (!rst_n || init) begin
      crc_reg <= 24'd0;
    end else if (valid) begin
      crc_reg <= crc_next;
    end
  end

endmodule
