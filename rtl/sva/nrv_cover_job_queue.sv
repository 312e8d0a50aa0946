// Job queue cover points

module nrv_cover_job_queue (
    input logic            clk,
    input logic            rst_n,
    input logic [ 8*4-1:0] ring_size,
    input logic [8*16-1:0] ring_head,
    input logic [8*16-1:0] ring_tail,
    input logic [8*16-1:0] ring_cpl_tail,
    input logic [     7:0] ring_enable
);

  // Find a ring with descriptors waiting behind a full completion ring
  logic [7:0] cpl_full;

  always_comb begin
    for (int r = 0; r < 8; r++) begin
      cpl_full[r] = ring_enable[r] && (ring_head[r*16+:16] != ring_tail[r*16+:16]) &&
                    ((ring_tail[r*16+:16] - ring_cpl_tail[r*16+:16]) >= (16'd1 << ring_size[r*4+:4]));
    end
  end

  cover_completion_ring_full :
  cover property (@(posedge clk) disable iff (!rst_n) |cpl_full);

endmodule

bind nrv_job_queue nrv_cover_job_queue u_cover_job_queue (
    .clk          (clk),
    .rst_n        (rst_n),
    .ring_size    (ring_size),
    .ring_head    (ring_head),
    .ring_tail    (ring_tail),
    .ring_cpl_tail(ring_cpl_tail),
    .ring_enable  (ring_enable)
);
