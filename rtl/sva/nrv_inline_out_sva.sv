// Inline output stream checker

`include "nrv_defs.vh"

module nrv_inline_out_sva (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  m_axis_tvalid,
    input logic                  m_axis_tready,
    input logic [         255:0] m_axis_tdata,
    input logic [          31:0] m_axis_tkeep,
    input logic                  m_axis_tlast,
    input logic [          63:0] m_axis_tuser,
    input logic                  s_cpl_valid,
    input logic                  s_cpl_ready,
    input logic [           2:0] state_reg,
    input logic                  job_done_valid,
    input logic                  send_final,
    input logic                  send_empty,
    input logic                  verdict_wait,
    input logic                  s_len_valid,
    input logic                  s_len_ready,
    input logic                  harq_wr_req_valid,
    input logic                  harq_wr_req_ready,
    // Only the job sequence bits of the tag are used
    /* verilator lint_off UNUSEDSIGNAL */
    input logic [`NRV_TAG_W-1:0] harq_wr_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic                  harq_wr_resp_valid,
    input logic                  harq_wr_resp_ready
);

  localparam JOBS = 128;
  localparam OPEN_DEPTH = 16;
  localparam RECORD_BOUND = 64;

  // Adapter states that move a payload
  localparam ST_LOAD = 3'd2;
  localparam ST_HALF = 3'd3;
  localparam ST_RESP = 3'd4;

  // Output stream handshake
  nrv_hs_checker #(
      .WIDTH(256 + 32 + 1 + 64)
  ) u_axis_hs (
      .clk  (clk),
      .rst_n(rst_n),
      .valid(m_axis_tvalid),
      .ready(m_axis_tready),
      .data ({m_axis_tdata, m_axis_tkeep, m_axis_tlast, m_axis_tuser})
  );

  a_valid_in_reset :
  assert property (@(posedge clk) !rst_n |=> !m_axis_tvalid);

  // One job end for every TLAST beat
  a_done_on_tlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_done_valid |-> m_axis_tvalid && m_axis_tready && m_axis_tlast);
  a_tlast_done :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tready && m_axis_tlast |-> job_done_valid);

  // A record is taken only with its TLAST beat
  a_record_on_tlast :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_cpl_valid && s_cpl_ready |-> m_axis_tvalid && m_axis_tready && m_axis_tlast);

  // A record follows the write response of its own payload, and every earlier record has left, so
  // no record is offered while a payload moves
  wire payload_moving = (state_reg == ST_LOAD) || (state_reg == ST_HALF) || (state_reg == ST_RESP);
  a_no_record_during_payload :
  assert property (@(posedge clk) disable iff (!rst_n) payload_moving |-> !s_cpl_valid);

  // Take an offered record within a bound of ready cycles. Only the beats of commands
  // that ended without a job can stand in front of it. Cycles spent waiting for the length
  // verdict wait on the sender's TLAST, so they are not counted.
  logic [6:0] record_wait;
  always_ff @(posedge clk) begin
    if (!rst_n || !s_cpl_valid || s_cpl_ready) record_wait <= 7'd0;
    else if (m_axis_tready && !verdict_wait) record_wait <= record_wait + 7'd1;
  end

  a_record_progress :
  assert property (@(posedge clk) disable iff (!rst_n) record_wait < RECORD_BOUND);

  // The verdict queue is as deep as the command order, so a verdict never waits for room
  a_verdict_room :
  assert property (@(posedge clk) disable iff (!rst_n) s_len_valid |-> s_len_ready);

  // Count HARQ write-backs open per job. Jobs are numbered by the dispatcher's 7-bit sequence, which
  // the write-back carries in its tag, and records leave in that order. Write responses come back in
  // request order, so a FIFO of job numbers tells which job each response closes.
  logic [           3:0]      open_head;
  logic [           3:0]      open_tail;
  logic [           4:0]      open_level;
  logic [           6:0]      records_taken;
  logic [      JOBS-1:0][3:0] open_count;
  logic [OPEN_DEPTH-1:0][6:0] open_job;

  // Requests, responses and the job of the next record
  wire                        request_fire = harq_wr_req_valid && harq_wr_req_ready;
  wire                        response_fire = harq_wr_resp_valid && harq_wr_resp_ready;
  wire  [           6:0]      request_job = harq_wr_tag[12:6];
  wire  [           6:0]      response_job = open_job[open_head];
  wire  [           6:0]      request_ahead = request_job - records_taken;
  wire                        record_beat = send_final || send_empty;
  wire  [           3:0]      head_open = open_count[records_taken];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_head     <= 4'd0;
      open_tail     <= 4'd0;
      open_level    <= 5'd0;
      records_taken <= 7'd0;
      for (int job = 0; job < JOBS; job++) open_count[job] <= 4'd0;
    end else begin
      if (request_fire) begin
        open_job[open_tail] <= request_job;
        open_tail <= open_tail + 4'd1;
      end
      if (response_fire) open_head <= open_head + 4'd1;
      open_level <= open_level + {4'd0, request_fire} - {4'd0, response_fire};
      for (int job = 0; job < JOBS; job++) begin
        open_count[job] <= open_count[job] + {3'd0, request_fire && (request_job == 7'(job))} -
                           {3'd0, response_fire && (response_job == 7'(job))};
      end
      if (s_cpl_valid && s_cpl_ready) records_taken <= records_taken + 7'd1;
    end
  end

  a_response_has_request :
  assert property (@(posedge clk) disable iff (!rst_n) response_fire |-> open_level != 5'd0);
  a_open_fits :
  assert property (@(posedge clk) disable iff (!rst_n) request_fire |-> open_level < OPEN_DEPTH);

  // A TLAST beat with a record is presented only with no HARQ write of its job open
  a_tlast_after_harq_writes :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_axis_tvalid && m_axis_tlast && record_beat |-> head_open == 4'd0);

  // No HARQ write starts for a job whose record has left
  a_harq_write_before_record :
  assert property (@(posedge clk) disable iff (!rst_n) request_fire |-> request_ahead < 7'd64);

endmodule

bind nrv_ldpc_inline_top nrv_inline_out_sva u_inline_out_sva (
    .clk               (clk),
    .rst_n             (rst_n),
    .m_axis_tvalid     (u_inline_out.m_axis_tvalid),
    .m_axis_tready     (u_inline_out.m_axis_tready),
    .m_axis_tdata      (u_inline_out.m_axis_tdata),
    .m_axis_tkeep      (u_inline_out.m_axis_tkeep),
    .m_axis_tlast      (u_inline_out.m_axis_tlast),
    .m_axis_tuser      (u_inline_out.m_axis_tuser),
    .s_cpl_valid       (u_inline_out.s_cpl_valid),
    .s_cpl_ready       (u_inline_out.s_cpl_ready),
    .state_reg         (u_inline_out.state_reg),
    .job_done_valid    (u_inline_out.job_done_valid),
    .send_final        (u_inline_out.send_final),
    .send_empty        (u_inline_out.send_empty),
    .verdict_wait      (u_inline_out.verdict_wait),
    .s_len_valid       (u_inline_out.s_len_valid),
    .s_len_ready       (u_inline_out.s_len_ready),
    .harq_wr_req_valid (u_shell.harq_wr_req_valid),
    .harq_wr_req_ready (u_shell.dma_wr_req_ready[0]),
    .harq_wr_tag       (u_shell.u_dec_path.u_rx_front.u_harq_combine.cbp_reg[`NRV_CBP_TAG]),
    .harq_wr_resp_valid(u_shell.dma_wr_resp_valid[0]),
    .harq_wr_resp_ready(u_shell.harq_wr_resp_ready)
);
