// Simulation model of the fakeram7_256x256 macro

module fakeram7_256x256 (
    input wire clk,
    input wire ce_in,
    input wire we_in,
    input wire [7:0] addr_in,
    input wire [255:0] wd_in,
    output wire [255:0] rd_out
);

  nrv_gate_ram #(
      .DEPTH (256),
      .WIDTH (256),
      .ADDR_W(8)
  ) u_model (
      .clk    (clk),
      .ce_in  (ce_in),
      .we_in  (we_in),
      .addr_in(addr_in),
      .wd_in  (wd_in),
      .rd_out (rd_out)
  );

endmodule
