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
    input logic route_to_sink,
    input logic [1:0] route_pick,
    input logic [3:0] half_free,
    input logic [3:0] half_match,
    input logic [3:0] best_match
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

  // Send code blocks to every half of both cores
  wire route_block = route_decide && !route_to_sink;

  cover_core0_half_a :
  cover property (@(posedge clk) disable iff (!rst_n) route_block && route_pick == 2'd0);
  cover_core0_half_b :
  cover property (@(posedge clk) disable iff (!rst_n) route_block && route_pick == 2'd1);
  cover_core1_half_a :
  cover property (@(posedge clk) disable iff (!rst_n) route_block && route_pick == 2'd2);
  cover_core1_half_b :
  cover property (@(posedge clk) disable iff (!rst_n) route_block && route_pick == 2'd3);

  // Decide by each step of the rule
  cover_stream_change :
  cover property (@(posedge clk) disable iff (!rst_n) route_block && half_match == 4'd0);
  cover_match_over_order :
  cover property (@(posedge clk) disable iff (!rst_n)
      route_block && half_match != half_free && half_match != 4'd0 && !half_match[0]);
  cover_slot_over_order :
  cover property (@(posedge clk) disable iff (!rst_n)
      route_block && best_match != 4'd0 && best_match != half_match);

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
    .route_to_sink(head_aborted),
    .route_pick   (route_pick),
    .half_free    (half_free),
    .half_match   (half_match),
    .best_match   (best_match)
);
