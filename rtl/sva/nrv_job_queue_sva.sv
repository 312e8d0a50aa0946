// Job queue checker

`include "nrv_defs.vh"

module nrv_job_queue_sva #(
    parameter REC_DEPTH = 8,
    parameter REC_AW = 3,
    parameter PREFETCH = 2
) (
    input logic            clk,
    input logic            rst_n,
    input logic [ 8*4-1:0] ring_size,
    input logic [8*16-1:0] ring_head,
    input logic [8*16-1:0] ring_cpl_tail,
    input logic [8*16-1:0] ring_tail,
    input logic [8*16-1:0] ring_cpl_head,
    input logic            m_desc_req_valid,
    input logic            m_desc_req_ready,
    input logic [    63:0] m_desc_req_addr,
    input logic            m_rec_req_valid,
    input logic            m_rec_req_ready,
    input logic [    63:0] m_rec_req_addr,
    input logic            m_rec_valid,
    input logic            m_rec_ready,
    input logic [   511:0] m_rec_data,
    input logic            m_dec_job_valid,
    input logic            m_dec_job_ready,
    input logic [   530:0] dec_job,
    input logic            m_enc_job_valid,
    input logic            m_enc_job_ready,
    input logic [   530:0] enc_job,
    input logic            abort_valid,
    input logic [     2:0] abort_ring,
    input logic [     7:0] ring_abort,
    input logic [REC_AW:0] open_count      [0:7],
    input logic [     2:0] pre_count       [0:1]
);

  // Outputs hold until accepted
  nrv_hs_checker #(
      .WIDTH(64)
  ) u_desc_req_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_desc_req_valid),
      .ready(m_desc_req_ready),
      .data (m_desc_req_addr)
  );

  nrv_hs_checker #(
      .WIDTH(64)
  ) u_rec_req_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_rec_req_valid),
      .ready(m_rec_req_ready),
      .data (m_rec_req_addr)
  );

  nrv_hs_checker #(
      .WIDTH(512)
  ) u_rec_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_rec_valid),
      .ready(m_rec_ready),
      .data (m_rec_data)
  );

  nrv_hs_checker #(
      .WIDTH(531)
  ) u_dec_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_dec_job_valid),
      .ready(m_dec_job_ready),
      .data (dec_job)
  );

  nrv_hs_checker #(
      .WIDTH(531)
  ) u_enc_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_enc_job_valid),
      .ready(m_enc_job_ready),
      .data (enc_job)
  );

  // Look back only from an edge whose previous sample came after reset. After a reset of one edge
  // that sample still holds the state from before reset.
  logic [1:0] rst_n_seen;

  always_ff @(posedge clk) rst_n_seen <= {rst_n_seen[0], rst_n};

  wire past_valid = rst_n_seen != 2'b10;

  // Abort is a single pulse per ring
  a_abort_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      abort_valid |=> !abort_valid || (abort_ring != $past(
      abort_ring
  )));
  a_abort_one_ring :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(ring_abort));

  // Records and reservations stay within bounds
  a_prefetch_bound :
  assert property (@(posedge clk) disable iff (!rst_n) pre_count[0] <= PREFETCH && pre_count[1] <= PREFETCH);

  genvar r;
  generate
    for (r = 0; r < 8; r = r + 1) begin : g_ring
      logic [15:0] taken_open;
      logic [15:0] reserved;
      logic [16:0] ring_len;

      assign taken_open = ring_tail[r*16+:16] - ring_cpl_head[r*16+:16];
      assign reserved   = ring_tail[r*16+:16] - ring_cpl_tail[r*16+:16];
      assign ring_len   = 17'd1 << ring_size[r*4+:4];

      a_open_bound :
      assert property (@(posedge clk) disable iff (!rst_n) taken_open <= 16'(REC_DEPTH));
      a_open_jobs :
      assert property (@(posedge clk) disable iff (!rst_n) open_count[r] <= (REC_AW + 1)'(REC_DEPTH));

      // A taken descriptor always has its completion slot
      a_slot_reserved :
      assert property (@(posedge clk) disable iff (!rst_n) past_valid && $changed(
          ring_tail[r*16+:16]
      ) |-> {1'b0, reserved} <= ring_len);

      // Only posted descriptors are taken
      a_tail_posted :
      assert property (@(posedge clk) disable iff (!rst_n) past_valid && $changed(
          ring_tail[r*16+:16]
      ) |-> ring_head[r*16+:16] != $past(
          ring_tail[r*16+:16]
      ));

      // The completion head only moves forward by one
      a_head_step :
      assert property (@(posedge clk) disable iff (!rst_n) past_valid && $changed(
          ring_cpl_head[r*16+:16]
      ) |-> ring_cpl_head[r*16+:16] == $past(
          ring_cpl_head[r*16+:16]
      ) + 16'd1);
    end
  endgenerate

endmodule

bind nrv_job_queue nrv_job_queue_sva #(
    .REC_DEPTH(REC_DEPTH),
    .REC_AW   (REC_AW),
    .PREFETCH (PREFETCH)
) u_job_queue_sva (
    .clk             (clk),
    .rst_n           (rst_n),
    .ring_size       (ring_size),
    .ring_head       (ring_head),
    .ring_cpl_tail   (ring_cpl_tail),
    .ring_tail       (ring_tail),
    .ring_cpl_head   (ring_cpl_head),
    .m_desc_req_valid(m_desc_req_valid),
    .m_desc_req_ready(m_desc_req_ready),
    .m_desc_req_addr (m_desc_req_addr),
    .m_rec_req_valid (m_rec_req_valid),
    .m_rec_req_ready (m_rec_req_ready),
    .m_rec_req_addr  (m_rec_req_addr),
    .m_rec_valid     (m_rec_valid),
    .m_rec_ready     (m_rec_ready),
    .m_rec_data      (m_rec_data),
    .m_dec_job_valid (m_dec_job_valid),
    .m_dec_job_ready (m_dec_job_ready),
    .dec_job         ({m_dec_job_desc, m_dec_job_ring, m_dec_job_index}),
    .m_enc_job_valid (m_enc_job_valid),
    .m_enc_job_ready (m_enc_job_ready),
    .enc_job         ({m_enc_job_desc, m_enc_job_ring, m_enc_job_index}),
    .abort_valid     (abort_valid),
    .abort_ring      (abort_ring),
    .ring_abort      (ring_abort),
    .open_count      (open_reg),
    .pre_count       (pre_cnt_reg)
);
