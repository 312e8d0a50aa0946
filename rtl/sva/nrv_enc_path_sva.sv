// Encode-job controller checker

module nrv_enc_path_sva (
    input logic         clk,
    input logic         rst_n,
    input logic         s_job_valid,
    input logic         s_job_ready,
    input logic [ 15:0] s_job_index,
    input logic         m_tb_rd_req_valid,
    input logic         m_tb_rd_req_ready,
    input logic [ 95:0] m_tb_rd_req,
    input logic         m_tb_rd_valid,
    input logic         m_tb_rd_ready,
    input logic         m_tb_rd_last,
    input logic         m_out_wr_req_valid,
    input logic         m_out_wr_req_ready,
    input logic [ 95:0] m_out_wr_req,
    input logic         m_out_wr_valid,
    input logic         m_out_wr_ready,
    input logic [511:0] m_out_wr_data,
    input logic         m_out_wr_last,
    input logic         m_out_wr_resp_valid,
    input logic         m_out_wr_resp_ready,
    input logic         m_cpl_valid,
    input logic         m_cpl_ready,
    input logic [255:0] m_cpl_record,
    input logic [  2:0] out_state_reg,
    input logic [ 23:0] out_beats_reg,
    input logic [ 23:0] out_beat_total_reg,
    input logic         rm_out_valid,
    input logic         pad_active
);

  localparam [2:0] OUT_RESPONSE = 3'd5;
  localparam [2:0] OUT_RECORD = 3'd6;

  // Handshakes
  nrv_hs_checker #(
      .WIDTH(16)
  ) u_job_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(s_job_valid),
      .ready(s_job_ready),
      .data (s_job_index)
  );

  nrv_hs_checker #(
      .WIDTH(96)
  ) u_rd_req_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_tb_rd_req_valid),
      .ready(m_tb_rd_req_ready),
      .data (m_tb_rd_req)
  );

  nrv_hs_checker #(
      .WIDTH(1)
  ) u_rd_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_tb_rd_valid),
      .ready(m_tb_rd_ready),
      .data (m_tb_rd_last)
  );

  nrv_hs_checker #(
      .WIDTH(96)
  ) u_wr_req_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_out_wr_req_valid),
      .ready(m_out_wr_req_ready),
      .data (m_out_wr_req)
  );

  nrv_hs_checker #(
      .WIDTH(513)
  ) u_wr_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_out_wr_valid),
      .ready(m_out_wr_ready),
      .data ({m_out_wr_last, m_out_wr_data})
  );

  nrv_hs_checker #(
      .WIDTH(256)
  ) u_cpl_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_cpl_valid),
      .ready(m_cpl_ready),
      .data (m_cpl_record)
  );

  // Write stream length and order
  a_beats_bound :
  assert property (@(posedge clk) disable iff (!rst_n) out_beats_reg <= out_beat_total_reg);
  a_last_beat :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_out_wr_valid && m_out_wr_last |-> (out_beats_reg + 24'd1 == out_beat_total_reg));
  a_pad_after_matcher :
  assert property (@(posedge clk) disable iff (!rst_n) pad_active |-> !rm_out_valid);

  // A record follows the write response, and responses are taken only when expected
  a_record_after_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      (out_state_reg == OUT_RESPONSE) && m_out_wr_resp_valid |=> m_cpl_valid);
  a_response_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_out_wr_resp_ready |-> (out_state_reg == OUT_RESPONSE));
  a_record_state :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_cpl_valid |-> (out_state_reg == OUT_RECORD));

  // Every job taken completes exactly once, in order, and at most three are held
  logic [2:0] jobs_held;
  always_ff @(posedge clk) begin
    if (!rst_n) jobs_held <= 3'd0;
    else jobs_held <= jobs_held + 3'(s_job_valid && s_job_ready) - 3'(m_cpl_valid && m_cpl_ready);
  end
  a_record_has_job :
  assert property (@(posedge clk) disable iff (!rst_n) m_cpl_valid |-> (jobs_held != 3'd0));
  a_jobs_bound :
  assert property (@(posedge clk) disable iff (!rst_n) jobs_held <= 3'd3);

  // Known control
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {m_tb_rd_req_valid, m_out_wr_req_valid, m_out_wr_valid, m_cpl_valid, out_state_reg}
  ));

endmodule

bind nrv_enc_path nrv_enc_path_sva u_enc_path_sva (
    .clk                (clk),
    .rst_n              (rst_n),
    .s_job_valid        (s_job_valid),
    .s_job_ready        (s_job_ready),
    .s_job_index        (s_job_index),
    .m_tb_rd_req_valid  (m_tb_rd_req_valid),
    .m_tb_rd_req_ready  (m_tb_rd_req_ready),
    .m_tb_rd_req        ({m_tb_rd_req_len, m_tb_rd_req_addr}),
    .m_tb_rd_valid      (m_tb_rd_valid),
    .m_tb_rd_ready      (m_tb_rd_ready),
    .m_tb_rd_last       (m_tb_rd_last),
    .m_out_wr_req_valid (m_out_wr_req_valid),
    .m_out_wr_req_ready (m_out_wr_req_ready),
    .m_out_wr_req       ({m_out_wr_req_len, m_out_wr_req_addr}),
    .m_out_wr_valid     (m_out_wr_valid),
    .m_out_wr_ready     (m_out_wr_ready),
    .m_out_wr_data      (m_out_wr_data),
    .m_out_wr_last      (m_out_wr_last),
    .m_out_wr_resp_valid(m_out_wr_resp_valid),
    .m_out_wr_resp_ready(m_out_wr_resp_ready),
    .m_cpl_valid        (m_cpl_valid),
    .m_cpl_ready        (m_cpl_ready),
    .m_cpl_record       (m_cpl_record[255:0]),
    .out_state_reg      (out_state_reg),
    .out_beats_reg      (out_beats_reg),
    .out_beat_total_reg (out_beat_total_reg),
    .rm_out_valid       (rm_out_valid),
    .pad_active         (pad_active)
);
