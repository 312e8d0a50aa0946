// Inline decoded-block stream adapter

`include "nrv_defs.vh"

module nrv_inline_out (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       s_seq_valid,
    output wire                       s_seq_ready,
    input  wire [                1:0] s_seq_code,
    input  wire                       s_seq_payload,
    input  wire [     `NRV_TAG_W-1:0] s_seq_tag,
    input  wire                       s_len_valid,
    output wire                       s_len_ready,
    input  wire                       s_len_err,
    input  wire                       ctrl_abort,
    input  wire                       s_wr_req_valid,
    output wire                       s_wr_req_ready,
    input  wire [     `NRV_LEN_W-1:0] s_wr_req_len,
    input  wire                       s_wr_valid,
    output wire                       s_wr_ready,
    input  wire [`NRV_AXI_DATA_W-1:0] s_wr_data,
    output wire                       m_wr_resp_valid,
    input  wire                       m_wr_resp_ready,
    input  wire                       s_cpl_valid,
    output wire                       s_cpl_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    // Only the sideband fields of the record leave on the stream
    input  wire [     `NRV_CPL_W-1:0] s_cpl_record,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                       m_axis_tvalid,
    input  wire                       m_axis_tready,
    output wire [              255:0] m_axis_tdata,
    output wire [               31:0] m_axis_tkeep,
    output wire                       m_axis_tlast,
    output wire [               63:0] m_axis_tuser,
    output wire                       job_done_valid,
    output wire                       job_done_err
);

  localparam TAG_W = `NRV_TAG_W;
  localparam LEN_W = `NRV_LEN_W;
  localparam HALF_W = 256;

  localparam ST_IDLE = 3'd0;
  localparam ST_WAIT = 3'd1;
  localparam ST_LOAD = 3'd2;
  localparam ST_HALF = 3'd3;
  localparam ST_RESP = 3'd4;
  localparam ST_FINAL = 3'd5;
  localparam ST_EMPTY = 3'd6;
  localparam ST_SEQ = 3'd7;

  localparam [1:0] SEQ_RUN = 2'd0;
  localparam [1:0] SEQ_SKIPPED = 2'd1;
  localparam [1:0] SEQ_FLUSHED = 2'd2;

  // Command order and length verdicts
  wire             seq_valid;
  wire             seq_ready;
  wire [      1:0] seq_code;
  wire             seq_payload;
  wire [TAG_W-1:0] seq_tag;
  wire             len_valid;
  wire             len_ready;
  wire             len_err;
  wire [      4:0] seq_level;
  // The verdict queue level is not needed, because the queue is as deep as the sequence stream
  /* verilator lint_off UNUSEDSIGNAL */
  wire [      4:0] len_level;
  /* verilator lint_on UNUSEDSIGNAL */

  nrv_fifo #(
      .WIDTH (TAG_W + 3),
      .DEPTH (16),
      .ADDR_W(4)
  ) u_seq_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_seq_valid),
      .s_ready(s_seq_ready),
      .s_data ({s_seq_code, s_seq_payload, s_seq_tag}),
      .m_valid(seq_valid),
      .m_ready(seq_ready),
      .m_data ({seq_code, seq_payload, seq_tag}),
      .level  (seq_level)
  );

  nrv_fifo #(
      .WIDTH (1),
      .DEPTH (16),
      .ADDR_W(4)
  ) u_len_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_len_valid),
      .s_ready(s_len_ready),
      .s_data (s_len_err),
      .m_valid(len_valid),
      .m_ready(len_ready),
      .m_data (len_err),
      .level  (len_level)
  );

  reg [2:0] state_reg;
  reg [LEN_W-1:0] bytes_left_reg;
  reg [`NRV_AXI_DATA_W-1:0] beat_reg;
  reg half_reg;

  // Bytes in the half being sent
  wire last_half = (bytes_left_reg <= 32);
  wire [5:0] half_bytes = last_half ? bytes_left_reg[5:0] : 6'd32;
  wire [HALF_W-1:0] half_data = half_reg ? beat_reg[HALF_W+:HALF_W] : beat_reg[0+:HALF_W];
  wire [31:0] half_keep = ~(32'hFFFF_FFFF << half_bytes);

  // Commands that have not ended when CMD_CTRL aborts end as aborted, in order
  reg [4:0] abort_left_reg;
  reg head_keep_reg;
  reg stall_reg;
  reg stall_aborted_reg;
  wire aborting = (abort_left_reg != 5'd0);
  wire head_aborted = aborting && !head_keep_reg;
  wire [4:0] seq_held = seq_level + {4'd0, s_seq_valid && s_seq_ready} - {4'd0, seq_ready};

  // Keep a TLAST beat that waited through the write out of the abort count
  wire tlast_waiting = stall_reg && m_axis_tvalid && m_axis_tlast;
  wire head_keep_next = (head_keep_reg || tlast_waiting) && !seq_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      abort_left_reg <= 5'd0;
      head_keep_reg  <= 1'b0;
    end else if (ctrl_abort) begin
      abort_left_reg <= seq_held - {4'd0, head_keep_next};
      head_keep_reg  <= head_keep_next;
    end else begin
      if (head_aborted && seq_ready) abort_left_reg <= abort_left_reg - 5'd1;
      if (seq_ready) head_keep_reg <= 1'b0;
    end
  end

  // Hold the abort term of a stalled beat. An abort that arrives while the beat waits for TREADY
  // must not change its sideband.
  wire beat_aborted = stall_reg ? stall_aborted_reg : (head_aborted || ctrl_abort);

  always @(posedge clk) begin
    if (!rst_n) begin
      stall_reg         <= 1'b0;
      stall_aborted_reg <= 1'b0;
    end else begin
      stall_reg         <= m_axis_tvalid && !m_axis_tready;
      stall_aborted_reg <= beat_aborted;
    end
  end

  // Hold the TLAST beat of a command that read soft bits until its length verdict is in. The
  // verdict stays at the head of its queue until the beat leaves, so the status cannot change.
  wire verdict_wait = seq_payload && !len_valid;
  wire beat_len_err = seq_payload && len_err;

  // Status sideband from the record
  wire [7:0] record_status = s_cpl_record[`NRV_R_STATUS];
  wire [7:0] status = beat_aborted ? `NRV_ST_ABORTED :
                       (beat_len_err && (record_status == `NRV_ST_OK)) ? `NRV_ST_LEN_ERR : record_status;
  wire [63:0] record_user = {
    s_cpl_record[`NRV_R_ITER_MAX],
    s_cpl_record[`NRV_R_ITER_MIN],
    1'b0,
    s_cpl_record[`NRV_R_FAIL_COUNT],
    1'b0,
    s_cpl_record[`NRV_R_C],
    s_cpl_record[`NRV_R_PHASE],
    s_cpl_record[`NRV_R_RESP],
    1'b0,
    s_cpl_record[`NRV_R_TB_CRC_OK] && !beat_aborted,
    status,
    s_cpl_record[`NRV_R_TAG]
  };
  wire [7:0] seq_status = beat_aborted ? `NRV_ST_ABORTED :
                           (seq_code == SEQ_SKIPPED) ? `NRV_ST_SEQ_ERR :
                           (seq_code == SEQ_FLUSHED) ? `NRV_ST_FLUSHED : `NRV_ST_ABORTED;
  wire [63:0] seq_user = {40'd0, seq_status, seq_tag};

  // Output beat
  wire send_half = (state_reg == ST_HALF) && !last_half;
  wire send_final = (state_reg == ST_FINAL) && s_cpl_valid && !verdict_wait;
  wire send_empty = (state_reg == ST_EMPTY) && s_cpl_valid && !verdict_wait;
  wire send_seq = (state_reg == ST_SEQ);

  assign m_axis_tvalid = send_half || send_final || send_empty || send_seq;
  assign m_axis_tdata  = (send_half || send_final) ? half_data : {HALF_W{1'b0}};
  assign m_axis_tkeep  = send_half ? 32'hFFFF_FFFF : send_final ? half_keep : 32'd0;
  assign m_axis_tlast  = !send_half;
  assign m_axis_tuser  = send_seq ? seq_user : (send_final || send_empty) ? record_user : 64'd0;

  wire out_fire = m_axis_tvalid && m_axis_tready;
  wire record_done = (send_final || send_empty) && out_fire;

  assign s_wr_req_ready  = (state_reg == ST_WAIT) && !s_cpl_valid;
  assign s_wr_ready      = (state_reg == ST_LOAD);
  assign m_wr_resp_valid = (state_reg == ST_RESP);
  assign s_cpl_ready     = record_done;
  assign seq_ready       = record_done || (send_seq && out_fire);
  assign len_ready       = record_done && seq_payload;
  assign job_done_valid  = seq_ready;
  assign job_done_err    = send_seq || (status != `NRV_ST_OK);

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= ST_IDLE;
      bytes_left_reg <= {LEN_W{1'b0}};
      half_reg       <= 1'b0;
    end else begin
      case (state_reg)
        ST_IDLE: begin
          if (seq_valid && (seq_code != SEQ_RUN)) state_reg <= ST_SEQ;
          else if (seq_valid && seq_payload) state_reg <= ST_WAIT;
          else if (seq_valid) state_reg <= ST_EMPTY;
        end

        // An aborted job that dispatched no code block ends with its record alone. Check the
        // record first, because the next job's write request can arrive in the same cycle.
        ST_WAIT: begin
          if (s_cpl_valid) begin
            state_reg <= ST_EMPTY;
          end else if (s_wr_req_valid) begin
            state_reg      <= ST_LOAD;
            bytes_left_reg <= s_wr_req_len;
          end
        end

        ST_LOAD: begin
          if (s_wr_valid) begin
            state_reg <= ST_HALF;
            half_reg  <= 1'b0;
          end
        end

        ST_HALF: begin
          if (last_half) begin
            state_reg <= ST_RESP;
          end else if (m_axis_tready) begin
            bytes_left_reg <= bytes_left_reg - 32;
            half_reg       <= ~half_reg;
            if (half_reg) state_reg <= ST_LOAD;
          end
        end

        ST_RESP: begin
          if (m_wr_resp_ready) state_reg <= ST_FINAL;
        end

        ST_FINAL: begin
          if (send_final && m_axis_tready) state_reg <= ST_IDLE;
        end

        ST_EMPTY: begin
          if (send_empty && m_axis_tready) state_reg <= ST_IDLE;
        end

        ST_SEQ: begin
          if (m_axis_tready) state_reg <= ST_IDLE;
        end

        default: state_reg <= ST_IDLE;
      endcase
    end
  end

  // Hold the write beat
  always @(posedge clk) begin
    if (s_wr_valid && s_wr_ready) beat_reg <= s_wr_data;
  end

endmodule
