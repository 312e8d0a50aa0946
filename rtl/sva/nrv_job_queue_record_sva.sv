// Completion record path checker

`include "nrv_defs.vh"

module nrv_job_queue_record_sva #(
    parameter REC_DEPTH = 8,
    parameter REC_AW = 3
) (
    input logic            clk,
    input logic            rst_n,
    input logic [REC_AW:0] wr_ptr    [0:7],
    input logic [REC_AW:0] iss_ptr   [0:7],
    input logic [REC_AW:0] ack_ptr   [0:7],
    input logic            push,
    input logic [     2:0] push_ring,
    input logic [    15:0] push_index,
    input logic [    15:0] rec_next  [0:7],
    input logic [     7:0] rec_accept,
    input logic [     7:0] rec_fail
);

  // Records enter the buffer in descriptor order
  a_push_in_order :
  assert property (@(posedge clk) disable iff (!rst_n) push |-> push_index == rec_next[push_ring]);

  // At most one record taken and one write answered per cycle
  a_accept_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rec_accept));
  a_fail_one :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(rec_fail));

  genvar r;
  generate
    for (r = 0; r < 8; r = r + 1) begin : g_ring
      a_buffer_bound :
      assert property (@(posedge clk) disable iff (!rst_n)
          (REC_AW + 1)'(wr_ptr[r] - ack_ptr[r]) <= (REC_AW + 1)'(REC_DEPTH));
      a_issue_order :
      assert property (@(posedge clk) disable iff (!rst_n)
          (REC_AW + 1)'(iss_ptr[r] - ack_ptr[r]) <= (REC_AW + 1)'(wr_ptr[r] - ack_ptr[r]));
    end
  endgenerate

endmodule

bind nrv_job_queue_record nrv_job_queue_record_sva #(
    .REC_DEPTH(REC_DEPTH),
    .REC_AW   (REC_AW)
) u_job_queue_record_sva (
    .clk       (clk),
    .rst_n     (rst_n),
    .wr_ptr    (wr_ptr_reg),
    .iss_ptr   (iss_ptr_reg),
    .ack_ptr   (ack_ptr_reg),
    .push      (push),
    .push_ring (push_ring),
    .push_index(push_record[`NRV_R_DESC_INDEX]),
    .rec_next  (rec_next_reg),
    .rec_accept(rec_accept),
    .rec_fail  (rec_fail)
);
