// Two-port register-file macro model

module nrv_gate_regfile #(
    parameter DEPTH  = 64,
    parameter WIDTH  = 64,
    parameter ADDR_W = 6
) (
    input  wire              rclk,
    input  wire              ren_in,
    input  wire [ADDR_W-1:0] raddr_in,
    output reg  [ WIDTH-1:0] rdata_out,
    input  wire              wclk,
    input  wire              wen_in,
    input  wire [ADDR_W-1:0] waddr_in,
    input  wire [ WIDTH-1:0] wdata_in,
    input  wire [ WIDTH-1:0] wmask_in
);

  localparam CHUNKS = (WIDTH + 31) / 32;

  integer word;
  integer chunk;
  integer seed;

  reg [WIDTH-1:0] mem[0:DEPTH-1];
  reg [CHUNKS*32-1:0] fill;

  // Fill every word with random bits, as for the single-port model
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
