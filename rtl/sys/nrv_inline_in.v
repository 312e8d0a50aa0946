// Inline soft-bit stream adapter

`include "nrv_defs.vh"

module nrv_inline_in (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       s_cmd_valid,
    output wire                       s_cmd_ready,
    input  wire [    `NRV_DESC_W-1:0] s_cmd_data,
    input  wire                       s_cmd_cancel,
    input  wire                       s_cmd_cancel_abort,
    input  wire                       s_abort,
    input  wire                       s_axis_tvalid,
    output wire                       s_axis_tready,
    input  wire [`NRV_AXI_DATA_W-1:0] s_axis_tdata,
    input  wire [`NRV_AXI_STRB_W-1:0] s_axis_tkeep,
    input  wire                       s_axis_tlast,
    input  wire [     `NRV_TAG_W-1:0] s_axis_tuser,
    output wire                       m_job_valid,
    input  wire                       m_job_ready,
    output wire [    `NRV_DESC_W-1:0] m_job_desc,
    output wire [               15:0] m_job_index,
    input  wire                       soft_skip,
    input  wire                       s_rd_req_valid,
    output wire                       s_rd_req_ready,
    input  wire [     `NRV_LEN_W-1:0] s_rd_req_len,
    output wire                       m_rd_valid,
    input  wire                       m_rd_ready,
    output wire [`NRV_AXI_DATA_W-1:0] m_rd_data,
    output wire                       m_rd_last,
    output wire                       m_seq_valid,
    input  wire                       m_seq_ready,
    output wire [                1:0] m_seq_code,
    output wire                       m_seq_payload,
    output wire [     `NRV_TAG_W-1:0] m_seq_tag,
    output wire                       m_len_valid,
    input  wire                       m_len_ready,
    output wire                       m_len_err
);

  localparam TAG_W = `NRV_TAG_W;
  localparam BEATS_W = 26;

  localparam ST_HEAD = 3'd0;
  localparam ST_WAIT_REQ = 3'd1;
  localparam ST_SERVE = 3'd2;
  localparam ST_PAD = 3'd3;
  localparam ST_DROP_EXTRA = 3'd4;
  localparam ST_DROP_OLD = 3'd5;

  localparam [1:0] SEQ_RUN = 2'd0;
  localparam [1:0] SEQ_SKIPPED = 2'd1;
  localparam [1:0] SEQ_FLUSHED = 2'd2;
  localparam [1:0] SEQ_ABORTED = 2'd3;

  reg [2:0] state_reg;
  reg [BEATS_W-1:0] beats_left_reg;
  reg [TAG_W-1:0] job_tag_reg;
  reg [15:0] job_index_reg;
  reg [5:0] last_byte_reg;
  reg abort_job_reg;
  reg beat_held_reg;

  // Compare the stream tag with the oldest command
  wire [TAG_W-1:0] head_tag = s_cmd_data[`NRV_D_TAG];
  wire [TAG_W-1:0] tag_age = head_tag - s_axis_tuser;
  wire tag_match = (tag_age == {TAG_W{1'b0}});
  wire tag_older = !tag_match && !tag_age[TAG_W-1];
  wire at_head = (state_reg == ST_HEAD) && s_axis_tvalid && s_cmd_valid && !s_cmd_cancel;

  // End a command that a CMD_CTRL write covered, without looking at the stream. This also
  // goes on while the rest of a TB with an older tag is dropped, but not while the beats past a
  // command's count are dropped, which ends only at that TB's TLAST.
  wire cancel = ((state_reg == ST_HEAD) || (state_reg == ST_DROP_OLD)) && s_cmd_valid && s_cmd_cancel;

  // Hand a matching command to the dispatcher, or fail it when its TB was skipped
  wire issue = at_head && tag_match;
  wire skip = at_head && !tag_match && !tag_older;
  wire waiting = (state_reg == ST_WAIT_REQ);

  // Record each command in order once it is known whether it carries a payload.
  // A job is issued only while the order FIFO has room, and nothing else pushes,
  // so the push at the dispatcher's answer always finds room.
  assign m_job_valid = issue && m_seq_ready;
  assign m_job_desc = s_cmd_data;
  assign m_job_index = job_index_reg;
  assign m_seq_valid = skip || cancel || (waiting && (s_rd_req_valid || soft_skip));
  assign m_seq_code    = cancel ? (s_cmd_cancel_abort ? SEQ_ABORTED : SEQ_FLUSHED) : skip ? SEQ_SKIPPED : SEQ_RUN;
  assign m_seq_payload = waiting && s_rd_req_valid;
  assign m_seq_tag = waiting ? job_tag_reg : head_tag;
  assign s_cmd_ready = (issue && m_job_ready && m_seq_ready) || ((skip || cancel) && m_seq_ready);

  // Bytes past TKEEP on a TLAST beat read as zero
  wire [`NRV_AXI_DATA_W-1:0] keep_mask;

  genvar byte_index;
  generate
    for (byte_index = 0; byte_index < `NRV_AXI_STRB_W; byte_index = byte_index + 1) begin : g_keep
      assign keep_mask[8*byte_index+:8] = {8{s_axis_tkeep[byte_index]}};
    end
  endgenerate

  // Serve the dispatcher's soft-bit read from the stream, or with zeros once the job is aborted.
  // A stream beat on offer when the abort comes is served until taken, because rate recovery
  // requires valid and data to hold while ready is low.
  wire serving = (state_reg == ST_SERVE) && (!abort_job_reg || beat_held_reg);
  wire padding = (state_reg == ST_PAD) || ((state_reg == ST_SERVE) && !serving);
  wire final_beat = (beats_left_reg == {{(BEATS_W - 1) {1'b0}}, 1'b1});

  assign s_rd_req_ready = (state_reg == ST_WAIT_REQ);
  assign m_rd_valid = (serving && s_axis_tvalid) || padding;
  assign m_rd_data      = serving ? (s_axis_tlast ? s_axis_tdata & keep_mask : s_axis_tdata) :
                          {`NRV_AXI_DATA_W{1'b0}};
  assign m_rd_last = final_beat;

  // Take stream beats while serving, dropping or waiting for a command
  wire dropping = (state_reg == ST_DROP_EXTRA) || (state_reg == ST_DROP_OLD) ||
                  (at_head && tag_older);

  assign s_axis_tready = (serving && m_rd_ready) || dropping;

  wire [5:0] request_last = s_rd_req_len[5:0] - 1'b1;
  wire short_final = !s_axis_tkeep[last_byte_reg];
  wire [BEATS_W-1:0] request_beats = s_rd_req_len[BEATS_W+5:6] + {{(BEATS_W - 1) {1'b0}}, |s_rd_req_len[5:0]};

  // Give one length verdict for every command that reads soft bits, in command order. An aborted
  // command gets its verdict at the abort, because its TLAST beat must not wait for the sender.
  reg verdict_owed_reg;
  reg len_valid_reg;
  reg len_err_reg;

  wire tlast_served = serving && s_axis_tvalid && m_rd_ready && s_axis_tlast;
  wire tlast_dropped = (state_reg == ST_DROP_EXTRA) && s_axis_tvalid && s_axis_tlast;
  wire length_right = tlast_served && final_beat && !short_final;
  wire verdict = verdict_owed_reg && (abort_job_reg || tlast_served || tlast_dropped);

  assign m_len_valid = len_valid_reg;
  assign m_len_err   = len_err_reg;

  // Register the verdict. The queue behind it is as deep as the sequence stream and never refuses it.
  always @(posedge clk) begin
    if (!rst_n) begin
      verdict_owed_reg <= 1'b0;
      len_valid_reg    <= 1'b0;
      len_err_reg      <= 1'b0;
    end else begin
      if (waiting && s_rd_req_valid) verdict_owed_reg <= 1'b1;
      else if (verdict) verdict_owed_reg <= 1'b0;

      if (verdict) begin
        len_valid_reg <= 1'b1;
        len_err_reg   <= !abort_job_reg && !length_right;
      end else if (m_len_ready) begin
        len_valid_reg <= 1'b0;
      end
    end
  end

  // Note a stream beat offered and not taken
  always @(posedge clk) begin
    if (!rst_n) beat_held_reg <= 1'b0;
    else beat_held_reg <= serving && s_axis_tvalid && !m_rd_ready;
  end

  // Mark the job in flight when a CMD_CTRL abort covers it, including one issued in that cycle
  always @(posedge clk) begin
    if (!rst_n) abort_job_reg <= 1'b0;
    else if (state_reg == ST_HEAD) abort_job_reg <= s_abort && m_job_valid && m_job_ready;
    else if (s_abort) abort_job_reg <= 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      state_reg      <= ST_HEAD;
      beats_left_reg <= {BEATS_W{1'b0}};
      job_tag_reg    <= {TAG_W{1'b0}};
      job_index_reg  <= 16'd0;
      last_byte_reg  <= 6'd0;
    end else begin
      case (state_reg)
        ST_HEAD: begin
          if (m_job_valid && m_job_ready) begin
            state_reg     <= ST_WAIT_REQ;
            job_tag_reg   <= head_tag;
            job_index_reg <= job_index_reg + 16'd1;
          end else if (at_head && tag_older && s_axis_tlast) begin
            state_reg <= ST_HEAD;
          end else if (at_head && tag_older) begin
            state_reg <= ST_DROP_OLD;
          end
        end

        ST_WAIT_REQ: begin
          if (s_rd_req_valid) begin
            state_reg      <= ST_SERVE;
            beats_left_reg <= request_beats;
            last_byte_reg  <= request_last;
          end else if (soft_skip) begin
            state_reg <= ST_HEAD;
          end
        end

        ST_SERVE: begin
          if (padding) begin
            if (m_rd_ready) begin
              beats_left_reg <= beats_left_reg - 1'b1;
              if (final_beat) state_reg <= ST_DROP_OLD;
            end
          end else if (s_axis_tvalid && m_rd_ready) begin
            beats_left_reg <= beats_left_reg - 1'b1;
            if (final_beat && s_axis_tlast) state_reg <= ST_HEAD;
            else if (final_beat) state_reg <= ST_DROP_EXTRA;
            else if (s_axis_tlast) state_reg <= ST_PAD;
          end
        end

        ST_PAD: begin
          if (m_rd_ready) begin
            beats_left_reg <= beats_left_reg - 1'b1;
            if (final_beat) state_reg <= ST_HEAD;
          end
        end

        ST_DROP_EXTRA: begin
          if (s_axis_tvalid && s_axis_tlast) state_reg <= ST_HEAD;
        end

        ST_DROP_OLD: begin
          if (s_axis_tvalid && s_axis_tlast) state_reg <= ST_HEAD;
        end

        default: state_reg <= ST_HEAD;
      endcase
    end
  end

endmodule
