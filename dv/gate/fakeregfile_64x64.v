// Simulation model of the fakeregfile_64x64 macro

module fakeregfile_64x64 (
    input  wire        rclk,
    input  wire        ren_in,
    input  wire [ 5:0] raddr_in,
    output reg  [63:0] rdata_out,
    input  wire        wclk,
    input  wire        wen_in,
    input  wire [ 5:0] waddr_in,
    input  wire [63:0] wdata_in,
    input  wire [63:0] wmask_in
);

  localparam DEPTH = 64;

  integer word;
  integer chunk;
  integer seed;

  reg [63:0] mem[0:DEPTH-1];
  reg [63:0] fill;

  // Fill every word with random bits, as an SRAM powers up. The core reads message signs of
  // layers not yet written in this block, and only their zero magnitude decides the result, so
  // unknown contents would spread as X where silicon holds a definite value.
  task scramble;
    begin
      for (word = 0; word < DEPTH; word = word + 1) begin
        for (chunk = 0; chunk < 2; chunk = chunk + 1) fill[chunk*32+:32] = $random(seed);
        mem[word] = fill[63:0];
      end
    end
  endtask

  initial begin
    seed = 1;
    scramble;
  end

  // Write the masked bits, and scramble every word on an unknown enable or address
  always @(posedge wclk) begin
    if (wen_in === 1'bx || (wen_in && ^waddr_in === 1'bx)) begin
      scramble;
    end else if (wen_in) begin
      mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
    end
  end

  // Read the old word on a same-address write, as nrv_ram_1r1w expects of the macro
  always @(posedge rclk) begin
    if (ren_in === 1'bx) rdata_out <= mem[0];
    else if (ren_in) rdata_out <= mem[raddr_in];
  end

endmodule
