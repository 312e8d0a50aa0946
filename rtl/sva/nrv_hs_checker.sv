// Valid/ready handshake checker

module nrv_hs_checker #(
    parameter WIDTH = 1
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] data
);

  // Hold valid and payload until accepted
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> valid);
  a_data_stable :
  assert property (@(posedge clk) disable iff (!rst_n) valid && !ready |=> $stable(data));

  // Known control after reset
  a_valid_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(valid));

endmodule
