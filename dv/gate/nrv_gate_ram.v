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
    rd_out = {WIDTH{1'bx}};
  end

  // Decode the access. An access that may happen with an unknown address could touch any word.
  wire ce_known = (ce_in !== 1'bx) && (ce_in !== 1'bz);
  wire we_known = (we_in !== 1'bx) && (we_in !== 1'bz);
  wire addr_known = (^addr_in !== 1'bx);
  wire may_write = (ce_in !== 1'b0) && (we_in !== 1'b0);
  wire may_read = (ce_in !== 1'b0) && (we_in !== 1'b1);

  // Write the whole word or read it. A write leaves rd_out unchanged, as nrv_ram_1rw expects of
  // the macro. Any doubt about the enables or the address makes the words it could reach unknown.
  always @(posedge clk) begin
    if (may_write) begin
      if (!addr_known) forget;
      else if (ce_known && we_known) mem[addr_in] <= wd_in;
      else mem[addr_in] <= {WIDTH{1'bx}};
    end
    if (may_read) begin
      if (ce_known && we_known && addr_known) rd_out <= mem[addr_in];
      else rd_out <= {WIDTH{1'bx}};
    end
  end

endmodule
