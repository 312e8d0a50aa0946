// Single-port macro model

module nrv_gate_ram #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 256,
    parameter ADDR_W = 6
) (
    input  wire              clk,
    input  wire              ce_in,
    input  wire              we_in,
    input  wire [ADDR_W-1:0] addr_in,
    input  wire [ WIDTH-1:0] wd_in,
    output reg  [ WIDTH-1:0] rd_out
);

  localparam CHUNKS = (WIDTH + 31) / 32;

  integer word;
  integer chunk;
  integer seed;

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [CHUNKS*32-1:0] fill;

  // Fill every word with random bits, as an SRAM powers up. The core reads message signs of
  // layers not yet written in this block, and only their zero magnitude decides the result, so
  // unknown contents would spread as X where silicon holds a definite value.
  task scramble;
    begin
      for (word = 0; word < DEPTH; word = word + 1) begin
        for (chunk = 0; chunk < CHUNKS; chunk = chunk + 1) fill[chunk*32+:32] = $random(seed);
        mem[word] = fill[WIDTH-1:0];
      end
    end
  endtask

  initial begin
    seed = 1;
    scramble;
  end

  // Write the whole word or read it, and scramble every word on an unknown enable or address.
  // A write leaves rd_out unchanged, as nrv_ram_1rw expects of the macro.
  always @(posedge clk) begin
    if (ce_in === 1'bx || (ce_in && ^{we_in, addr_in} === 1'bx)) begin
      scramble;
      rd_out <= mem[0];
    end else if (ce_in) begin
      if (we_in) mem[addr_in] <= wd_in;
      else rd_out <= mem[addr_in];
    end
  end

endmodule
