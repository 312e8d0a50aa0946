// Iteration pool checker

`include "nrv_defs.vh"

module nrv_iter_pool_sva (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   pool0_req_valid,
    input logic                   pool0_req_ready,
    input logic [ `NRV_TAG_W-1:0] pool0_req_tag,
    input logic [`NRV_ITER_W-1:0] pool0_req_iters,
    input logic                   pool0_grant_valid,
    input logic                   pool1_req_valid,
    input logic                   pool1_req_ready,
    input logic [ `NRV_TAG_W-1:0] pool1_req_tag,
    input logic [`NRV_ITER_W-1:0] pool1_req_iters,
    input logic                   pool1_grant_valid,
    input logic                   pend_overflow
);

  // Requests are held until taken
  nrv_hs_checker #(
      .WIDTH(`NRV_TAG_W + `NRV_ITER_W)
  ) u_req0_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(pool0_req_valid),
      .ready(pool0_req_ready),
      .data ({pool0_req_tag, pool0_req_iters})
  );

  nrv_hs_checker #(
      .WIDTH(`NRV_TAG_W + `NRV_ITER_W)
  ) u_req1_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(pool1_req_valid),
      .ready(pool1_req_ready),
      .data ({pool1_req_tag, pool1_req_iters})
  );

  // Exactly one grant per request, in the next cycle
  a_grant0_follows :
  assert property (@(posedge clk) disable iff (!rst_n) pool0_req_valid && pool0_req_ready |=> pool0_grant_valid);
  a_grant0_asked :
  assert property (@(posedge clk) disable iff (!rst_n) pool0_grant_valid |-> $past(pool0_req_valid && pool0_req_ready));
  a_grant1_follows :
  assert property (@(posedge clk) disable iff (!rst_n) pool1_req_valid && pool1_req_ready |=> pool1_grant_valid);
  a_grant1_asked :
  assert property (@(posedge clk) disable iff (!rst_n) pool1_grant_valid |-> $past(pool1_req_valid && pool1_req_ready));

  // Finished blocks always find a free slot
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) !pend_overflow);

endmodule

bind nrv_iter_pool nrv_iter_pool_sva u_iter_pool_sva (
    .clk              (clk),
    .rst_n            (rst_n),
    .pool0_req_valid  (pool0_req_valid),
    .pool0_req_ready  (pool0_req_ready),
    .pool0_req_tag    (pool0_req_tag),
    .pool0_req_iters  (pool0_req_iters),
    .pool0_grant_valid(pool0_grant_valid),
    .pool1_req_valid  (pool1_req_valid),
    .pool1_req_ready  (pool1_req_ready),
    .pool1_req_tag    (pool1_req_tag),
    .pool1_req_iters  (pool1_req_iters),
    .pool1_grant_valid(pool1_grant_valid),
    .pend_overflow    (pend_overflow)
);
