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

  integer word;

  reg [WIDTH-1:0] mem[0:DEPTH-1];

  // Mark every word unknown
  task forget;
    begin
      for (word = 0; word < DEPTH; word = word + 1) mem[word] = {WIDTH{1'bx}};
    end
  endtask

  // Start with every word and the output unknown, as an SRAM powers up
  initial begin
    forget;
    rdata_out = {WIDTH{1'bx}};
  end

  // Write the masked bits. An unknown enable makes the addressed word unknown, and an unknown
  // address with a write that may happen makes every word unknown.
  wire wen_known = (wen_in !== 1'bx) && (wen_in !== 1'bz);

  always @(posedge wclk) begin
    if (wen_in !== 1'b0) begin
      if (^waddr_in === 1'bx) forget;
      else if (wen_known) mem[waddr_in] <= (mem[waddr_in] & ~wmask_in) | (wdata_in & wmask_in);
      else mem[waddr_in] <= {WIDTH{1'bx}};
    end
  end

  // Read the old word on a same-address write, as nrv_ram_1r1w expects of the macro. A read that
  // may happen with an unknown enable or address returns an unknown word.
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && ^raddr_in !== 1'bx) rdata_out <= mem[raddr_in];
    else if (ren_in !== 1'b0) rdata_out <= {WIDTH{1'bx}};
  end

endmodule
