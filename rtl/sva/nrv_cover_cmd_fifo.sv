// Command FIFO cover points

module nrv_cover_cmd_fifo (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic drop
);

  // Push into a full command FIFO
  cover_cmd_fifo_full :
  cover property (@(posedge clk) disable iff (!rst_n) push && drop);

endmodule

bind nrv_cmd_fifo nrv_cover_cmd_fifo u_cover_cmd_fifo (
    .clk  (clk),
    .rst_n(rst_n),
    .push (push),
    .drop (drop)
);
