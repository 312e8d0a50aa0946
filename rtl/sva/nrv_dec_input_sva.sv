// Decoder input buffer checker

`include "nrv_defs.vh"

module nrv_dec_input_sva #(
    parameter LOAD_W = `NRV_CBP_W + 512 + 64 + 1
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  s_load_valid,
    input logic                  s_load_ready,
    input logic [    LOAD_W-1:0] s_load_payload,
    input logic [`NRV_CBP_W-1:0] s_load_params,
    input logic                  load_free,
    input logic                  ib_valid,
    input logic [`NRV_CBP_W-1:0] ib_params,
    input logic                  ib_rd_en,
    input logic                  ib_release,
    input logic [           1:0] state,
    input logic [           6:0] col_count,
    input logic [           6:0] col_total,
    input logic                  col_write
);

  localparam ST_IDLE = 2'd0;
  localparam ST_LOAD = 2'd1;
  localparam ST_DRAIN = 2'd2;

  // Load handshake
  nrv_hs_checker #(
      .WIDTH(LOAD_W)
  ) u_load_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_load_valid),
      .ready(s_load_ready),
      .data (s_load_payload)
  );

  a_ready_in_reset :
  assert property (@(posedge clk) !rst_n |=> !s_load_ready);
  a_params_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      (state == ST_LOAD) && s_load_valid && s_load_ready |-> (s_load_params == ib_params));

  // Slot state
  a_held_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) ib_valid |-> !s_load_ready);
  a_free_not_held :
  assert property (@(posedge clk) disable iff (!rst_n) load_free |-> !ib_valid);
  a_release_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) ib_release |-> ib_valid);
  a_read_when_held :
  assert property (@(posedge clk) disable iff (!rst_n) ib_rd_en |-> ib_valid);
  a_held_stays :
  assert property (@(posedge clk) disable iff (!rst_n) ib_valid && !ib_release |=> ib_valid);
  a_release_frees :
  assert property (@(posedge clk) disable iff (!rst_n) ib_release |=> load_free);

  // Column assembly
  a_col_bound :
  assert property (@(posedge clk) disable iff (!rst_n) (state != ST_IDLE) |-> (col_count <= col_total));
  a_all_columns :
  assert property (@(posedge clk) disable iff (!rst_n) (state == ST_DRAIN) |-> (col_count == col_total));
  a_write_while_loading :
  assert property (@(posedge clk) disable iff (!rst_n) col_write |-> (state == ST_LOAD || state == ST_DRAIN));

endmodule

bind nrv_dec_input nrv_dec_input_sva u_dec_input_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_load_valid  (s_load_valid),
    .s_load_ready  (s_load_ready),
    .s_load_payload({s_load_params, s_load_llr, s_load_filler, s_load_last}),
    .s_load_params (s_load_params),
    .load_free     (load_free),
    .ib_valid      (ib_valid),
    .ib_params     (ib_params),
    .ib_rd_en      (ib_rd_en[0]),
    .ib_release    (ib_release),
    .state         (state_reg),
    .col_count     (col_count_reg),
    .col_total     (col_total),
    .col_write     (col_write_reg)
);
