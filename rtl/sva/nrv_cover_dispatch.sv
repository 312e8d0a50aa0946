// Dispatcher cover points

module nrv_cover_dispatch (
    input logic clk,
    input logic rst_n,
    input logic abort_valid,
    input logic start,
    input logic start_abort,
    input logic cmd_load,
    input logic iss_aborted,
    input logic tab_empty,
    input logic route_decide,
    input logic route_to_sink
);

  // Abort a job in parameter derivation, in rate recovery and after it
  cover_abort_in_params :
  cover property (@(posedge clk) disable iff (!rst_n) start && start_abort);
  cover_abort_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n) abort_valid && !tab_empty);
  cover_abort_in_rate_recovery :
  cover property (@(posedge clk) disable iff (!rst_n) cmd_load && iss_aborted);
  cover_abort_after_rate_recovery :
  cover property (@(posedge clk) disable iff (!rst_n) route_decide && route_to_sink);

endmodule

bind nrv_dispatch nrv_cover_dispatch u_cover_dispatch (
    .clk          (clk),
    .rst_n        (rst_n),
    .abort_valid  (abort_valid),
    .start        (start),
    .start_abort  (start_abort),
    .cmd_load     (cmd_load),
    .iss_aborted  (tab_aborted_reg[iss_idx_reg]),
    .tab_empty    (tab_empty),
    .route_decide (route_decide),
    .route_to_sink(route_pick == ROUTE_SINK)
);
