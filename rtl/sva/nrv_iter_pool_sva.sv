// Iteration pool checker

`include "nrv_defs.vh"

module nrv_iter_pool_sva (
    input logic                     clk,
    input logic                     rst_n,
    input logic [              3:0] pool_req_valid,
    input logic [              3:0] pool_req_ready,
    input logic [ 4*`NRV_TAG_W-1:0] pool_req_tag,
    input logic [4*`NRV_ITER_W-1:0] pool_req_iters,
    input logic [              3:0] pool_grant_valid,
    input logic                     pend_overflow
);

  localparam TAG_W = `NRV_TAG_W;
  localparam ITER_W = `NRV_ITER_W;

  // Look back only from an edge whose previous sample came after reset. After a reset of one edge
  // that sample still holds the state from before reset.
  logic [1:0] rst_n_seen;

  always_ff @(posedge clk) rst_n_seen <= {rst_n_seen[0], rst_n};

  wire past_valid = rst_n_seen != 2'b10;

  // Requests are held until taken, and each taken request gets exactly one answer, in the next cycle
  for (genvar requester = 0; requester < 4; requester++) begin : g_req
    nrv_hs_checker #(
        .WIDTH(TAG_W + ITER_W)
    ) u_req_hs (
        .clk  (clk),
        .rst_n(rst_n),
        .valid(pool_req_valid[requester]),
        .ready(pool_req_ready[requester]),
        .data ({pool_req_tag[requester*TAG_W+:TAG_W], pool_req_iters[requester*ITER_W+:ITER_W]})
    );

    a_grant_follows :
    assert property (@(posedge clk) disable iff (!rst_n)
        pool_req_valid[requester] && pool_req_ready[requester] |=> pool_grant_valid[requester]);
    a_grant_asked :
    assert property (@(posedge clk) disable iff (!rst_n) past_valid && pool_grant_valid[requester] |-> $past(
        pool_req_valid[requester] && pool_req_ready[requester]
    ));
    a_ready_asked :
    assert property (@(posedge clk) disable iff (!rst_n) pool_req_ready[requester] |-> pool_req_valid[requester]);
  end

  // Finished blocks always find a free slot
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !pend_overflow);

endmodule

bind nrv_iter_pool nrv_iter_pool_sva u_iter_pool_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .pool_req_valid  (pool_req_valid),
    .pool_req_ready  (pool_req_ready),
    .pool_req_tag    (pool_req_tag),
    .pool_req_iters  (pool_req_iters),
    .pool_grant_valid(pool_grant_valid),
    .pend_overflow   (pend_overflow)
);
