// Simulation model of the DFFHQx4_ASAP7_75t_R flip-flop

module DFFHQx4_ASAP7_75t_R (
    output reg Q,
    input  wire D,
    input  wire CLK
);

  // Update with a nonblocking assignment, so every flip-flop samples its input before any of them
  // changes. The clock tree of a routed netlist puts a different number of zero-delay buffers in
  // front of each flip-flop, and the library's own model would race through them.
  always @(posedge CLK) Q <= D;

endmodule
