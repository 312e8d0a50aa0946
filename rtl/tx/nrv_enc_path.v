// Encode-job controller

`include "nrv_defs.vh"

module nrv_enc_path #(
    parameter LANES = `NRV_LANES
) (
    input  wire                       clk,
    input  wire                       rst_n,
    input  wire                       s_job_valid,
    output wire                       s_job_ready,
    // verilator lint_off UNUSEDSIGNAL
    // Decode-only fields and reserved bits of the descriptor are not used here
    input  wire [    `NRV_DESC_W-1:0] s_job_desc,
    // verilator lint_on UNUSEDSIGNAL
    input  wire [    `NRV_RING_W-1:0] s_job_ring,
    input  wire [               15:0] s_job_index,
    input  wire                       abort_valid,
    input  wire [    `NRV_RING_W-1:0] abort_ring,
    output wire                       m_tb_rd_req_valid,
    input  wire                       m_tb_rd_req_ready,
    output wire [`NRV_AXI_ADDR_W-1:0] m_tb_rd_req_addr,
    output wire [     `NRV_LEN_W-1:0] m_tb_rd_req_len,
    input  wire                       m_tb_rd_valid,
    output wire                       m_tb_rd_ready,
    input  wire [`NRV_AXI_DATA_W-1:0] m_tb_rd_data,
    input  wire                       m_tb_rd_last,
    input  wire [                1:0] m_tb_rd_resp,
    output wire                       m_out_wr_req_valid,
    input  wire                       m_out_wr_req_ready,
    output wire [`NRV_AXI_ADDR_W-1:0] m_out_wr_req_addr,
    output wire [     `NRV_LEN_W-1:0] m_out_wr_req_len,
    output wire                       m_out_wr_valid,
    input  wire                       m_out_wr_ready,
    output wire [`NRV_AXI_DATA_W-1:0] m_out_wr_data,
    output wire                       m_out_wr_last,
    input  wire                       m_out_wr_resp_valid,
    output wire                       m_out_wr_resp_ready,
    input  wire [                1:0] m_out_wr_resp_code,
    output wire                       m_cpl_valid,
    input  wire                       m_cpl_ready,
    output wire [     `NRV_CPL_W-1:0] m_cpl_record
);

  localparam TBP_W = `NRV_TBP_W;
  localparam ADDR_W = `NRV_AXI_ADDR_W;
  localparam C_W = `NRV_C_W;
  localparam CB_FIFO_DEPTH = 4;
  localparam CB_FIFO_AW = 2;

  // Parameter derivation and the descriptor fields that travel with it

  reg                    pend_valid_reg;
  reg                    pend_aborted_reg;
  reg  [           15:0] pend_tag_reg;
  reg  [            3:0] pend_opcode_reg;
  reg  [`NRV_RING_W-1:0] pend_ring_reg;
  reg  [           15:0] pend_index_reg;
  reg  [           63:0] pend_cookie_reg;
  reg  [     ADDR_W-1:0] pend_in_addr_reg;
  reg  [     ADDR_W-1:0] pend_out_addr_reg;

  wire                   params_s_ready;
  wire                   params_m_valid;
  wire                   params_m_ready;
  wire [      TBP_W-1:0] params_tbp;

  // Hold every port valid and ready low while rst_n is low, because the state
  // behind them is random until the first reset edge
  assign s_job_ready = rst_n && !pend_valid_reg && params_s_ready;
  wire job_take = s_job_valid && s_job_ready;

  nrv_tb_params #(
      .LANES(LANES)
  ) u_params (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(s_job_valid && !pend_valid_reg),
      .s_ready(params_s_ready),
      .s_desc (s_job_desc),
      .m_valid(params_m_valid),
      .m_ready(params_m_ready),
      .m_tbp  (params_tbp)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      pend_valid_reg   <= 1'b0;
      pend_aborted_reg <= 1'b0;
    end else begin
      if (job_take) begin
        pend_valid_reg   <= 1'b1;
        pend_aborted_reg <= abort_valid && (abort_ring == s_job_ring);
      end else if (params_m_valid && params_m_ready) begin
        pend_valid_reg <= 1'b0;
      end
      if (abort_valid && pend_valid_reg && (abort_ring == pend_ring_reg)) pend_aborted_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (job_take) begin
      pend_tag_reg      <= s_job_desc[`NRV_D_TAG];
      pend_opcode_reg   <= s_job_desc[`NRV_D_OPCODE];
      pend_ring_reg     <= s_job_ring;
      pend_index_reg    <= s_job_index;
      pend_cookie_reg   <= s_job_desc[`NRV_D_COOKIE];
      pend_in_addr_reg  <= s_job_desc[`NRV_D_IN_ADDR];
      pend_out_addr_reg <= s_job_desc[`NRV_D_OUT_ADDR];
    end
  end

  // Job hand-off from the input side to the output side

  reg slot_valid_reg;
  reg slot_aborted_reg;
  reg slot_data_reg;
  reg [7:0] slot_status_reg;
  reg [15:0] slot_tag_reg;
  reg [3:0] slot_opcode_reg;
  reg [`NRV_RING_W-1:0] slot_ring_reg;
  reg [15:0] slot_index_reg;
  reg [63:0] slot_cookie_reg;
  reg [ADDR_W-1:0] slot_out_addr_reg;
  reg [TBP_W-1:0] slot_tbp_reg;
  wire slot_take;

  // The input side takes a job when the slot and the segmenter are free
  reg in_busy_reg;
  wire seg_job_ready;
  wire params_error = params_tbp[`NRV_TBP_ERR] || (pend_opcode_reg != `NRV_OP_ENCODE);
  wire                   params_no_data = params_error || pend_aborted_reg ||
      (abort_valid && (abort_ring == pend_ring_reg));
  assign params_m_ready = !slot_valid_reg && !in_busy_reg && pend_valid_reg;
  wire in_take = params_m_valid && params_m_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      slot_valid_reg   <= 1'b0;
      slot_aborted_reg <= 1'b0;
    end else begin
      if (in_take) begin
        slot_valid_reg   <= 1'b1;
        slot_aborted_reg <= params_no_data && !params_error;
      end else if (slot_take) begin
        slot_valid_reg <= 1'b0;
      end
      if (abort_valid && slot_valid_reg && (abort_ring == slot_ring_reg)) slot_aborted_reg <= 1'b1;
    end
  end

  always @(posedge clk) begin
    if (in_take) begin
      slot_data_reg <= !params_no_data;
      slot_status_reg   <= params_error ? `NRV_ST_PARAM_ERR :
          params_no_data ? `NRV_ST_ABORTED : `NRV_ST_OK;
      slot_tag_reg <= pend_tag_reg;
      slot_opcode_reg <= pend_opcode_reg;
      slot_ring_reg <= pend_ring_reg;
      slot_index_reg <= pend_index_reg;
      slot_cookie_reg <= pend_cookie_reg;
      slot_out_addr_reg <= pend_out_addr_reg;
      slot_tbp_reg <= params_tbp;
    end
  end

  // Input side: TB read, segmentation and encoder feed

  reg                    in_ring_aborted_reg;
  reg  [`NRV_RING_W-1:0] in_ring_reg;
  reg  [      TBP_W-1:0] in_tbp_reg;
  reg  [     ADDR_W-1:0] in_addr_reg;
  reg                    rd_req_pending_reg;
  reg                    seg_job_pending_reg;
  reg  [            1:0] rd_resp_reg;
  reg                    cb_first_reg;
  reg                    cb_forward_reg;
  reg                    cb_decided_reg;
  reg                    drop_reg;
  reg                    marker_pending_reg;

  wire                   seg_bits_valid;
  wire                   seg_bits_ready;
  wire [           63:0] seg_bits_data;
  wire                   seg_bits_last;
  wire                   seg_bits_tb_last;
  wire                   enc_bits_ready;
  wire                   cb_fifo_s_ready;
  reg                    cb_fifo_s_valid;
  reg  [            3:0] cb_fifo_s_data;

  wire [   `NRV_A_W-1:0] in_tb_bits = in_tbp_reg[`NRV_TBP_A];
  wire                   in_abort_now = abort_valid && (abort_ring == in_ring_reg);
  wire                   cb_drop = drop_reg || in_ring_aborted_reg || in_abort_now;

  // Decide at the first word of a code block whether it is encoded or dropped, and hold
  // the choice while that word waits, because the encoder already sees it
  wire                   cb_start = in_busy_reg && cb_first_reg && seg_bits_valid;
  wire                   cb_choice = cb_decided_reg ? cb_forward_reg : !cb_drop;
  wire                   cb_forward = cb_first_reg ? cb_choice : cb_forward_reg;
  wire                   cb_start_blocked = cb_first_reg && cb_choice && !cb_fifo_s_ready;

  assign seg_bits_ready = in_busy_reg && !cb_start_blocked && (cb_forward ? enc_bits_ready : 1'b1);
  wire seg_word = seg_bits_valid && seg_bits_ready;

  assign m_tb_rd_req_valid = rst_n && rd_req_pending_reg;
  assign m_tb_rd_req_addr  = in_addr_reg;
  assign m_tb_rd_req_len   = {{(`NRV_LEN_W - `NRV_A_W) {1'b0}}, in_tb_bits} >> 3;

  wire seg_tb_ready;
  assign m_tb_rd_ready = rst_n && seg_tb_ready;
  wire rd_beat = m_tb_rd_valid && m_tb_rd_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      in_busy_reg         <= 1'b0;
      in_ring_aborted_reg <= 1'b0;
      rd_req_pending_reg  <= 1'b0;
      seg_job_pending_reg <= 1'b0;
      rd_resp_reg         <= 2'b00;
      cb_first_reg        <= 1'b1;
      cb_forward_reg      <= 1'b0;
      cb_decided_reg      <= 1'b0;
      drop_reg            <= 1'b0;
      marker_pending_reg  <= 1'b0;
    end else begin
      if (in_take && !params_no_data) begin
        in_busy_reg         <= 1'b1;
        in_ring_aborted_reg <= 1'b0;
        rd_req_pending_reg  <= 1'b1;
        seg_job_pending_reg <= 1'b1;
        rd_resp_reg         <= 2'b00;
        cb_first_reg        <= 1'b1;
        cb_decided_reg      <= 1'b0;
        drop_reg            <= 1'b0;
      end
      if (in_abort_now && in_busy_reg) in_ring_aborted_reg <= 1'b1;
      if (m_tb_rd_req_valid && m_tb_rd_req_ready) rd_req_pending_reg <= 1'b0;
      if (seg_job_pending_reg && seg_job_ready) seg_job_pending_reg <= 1'b0;
      if (rd_beat && m_tb_rd_last && m_tb_rd_resp[1]) rd_resp_reg <= m_tb_rd_resp;

      // Code-block boundaries
      if (cb_start && !cb_decided_reg) begin
        cb_decided_reg <= 1'b1;
        cb_forward_reg <= cb_choice;
      end
      if (seg_word) begin
        if (cb_first_reg) begin
          cb_decided_reg <= 1'b0;
          cb_forward_reg <= cb_choice;
          if (!cb_choice) drop_reg <= 1'b1;
        end
        cb_first_reg <= seg_bits_last;
        if (seg_bits_tb_last) marker_pending_reg <= 1'b1;
      end

      // The end marker closes the job once the read stream has ended
      if (marker_pending_reg && cb_fifo_s_ready) begin
        marker_pending_reg <= 1'b0;
        in_busy_reg        <= 1'b0;
      end
    end
  end

  always @(posedge clk) begin
    if (in_take) begin
      in_ring_reg <= pend_ring_reg;
      in_tbp_reg  <= params_tbp;
      in_addr_reg <= pend_in_addr_reg;
    end
  end

  // Code-block entries: {marker, aborted, read response}
  always @(*) begin
    cb_fifo_s_valid = 1'b0;
    cb_fifo_s_data  = 4'b0000;
    if (cb_start && cb_choice && seg_bits_ready) begin
      cb_fifo_s_valid = 1'b1;
    end else if (marker_pending_reg && !cb_start) begin
      cb_fifo_s_valid = 1'b1;
      cb_fifo_s_data  = {1'b1, drop_reg || in_ring_aborted_reg, rd_resp_reg};
    end
  end

  nrv_seg_tx u_seg (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_job_valid   (seg_job_pending_reg),
      .s_job_ready   (seg_job_ready),
      .s_job_tbp     (in_tbp_reg),
      .s_tb_valid    (m_tb_rd_valid),
      .s_tb_ready    (seg_tb_ready),
      .s_tb_data     (m_tb_rd_data),
      .s_tb_last     (m_tb_rd_last),
      .m_bits_valid  (seg_bits_valid),
      .m_bits_ready  (seg_bits_ready),
      .m_bits_data   (seg_bits_data),
      .m_bits_last   (seg_bits_last),
      .m_bits_tb_last(seg_bits_tb_last)
  );

  // Encoder and rate matcher

  wire        cw_valid;
  wire        cw_ready;
  wire        cw_half;
  wire        cw_release;
  wire        cw_rd_en;
  wire [ 8:0] cw_rd_addr_even;
  wire [ 8:0] cw_rd_addr_odd;
  wire [63:0] cw_rd_data_even;
  wire [63:0] cw_rd_data_odd;
  // verilator lint_off UNUSEDSIGNAL
  // The rate matcher's release already orders the two engines
  wire        encoder_busy;
  // verilator lint_on UNUSEDSIGNAL

  nrv_ldpc_encoder #(
      .LANES(LANES)
  ) u_encoder (
      .clk            (clk),
      .rst_n          (rst_n),
      .s_bits_valid   (seg_bits_valid && in_busy_reg && cb_forward && !cb_start_blocked),
      .s_bits_ready   (enc_bits_ready),
      .s_bits_data    (seg_bits_data),
      .s_bits_last    (seg_bits_last),
      .s_bits_tbp     (in_tbp_reg),
      .m_cw_valid     (cw_valid),
      .m_cw_ready     (cw_ready),
      .m_cw_half      (cw_half),
      .cw_release     (cw_release),
      .cw_rd_en       (cw_rd_en),
      .cw_rd_addr_even(cw_rd_addr_even),
      .cw_rd_addr_odd (cw_rd_addr_odd),
      .cw_rd_data_even(cw_rd_data_even),
      .cw_rd_data_odd (cw_rd_data_odd),
      .busy           (encoder_busy)
  );

  wire                       rm_cmd_valid;
  wire                       rm_cmd_ready;
  wire [       `NRV_E_W-1:0] rm_cmd_e;
  wire                       rm_cmd_flush;
  wire                       rm_out_valid;
  wire                       rm_out_ready;
  wire [`NRV_AXI_DATA_W-1:0] rm_out_data;
  wire                       rm_busy;
  // verilator lint_off UNUSEDSIGNAL
  // The output side reads only the rate-matching and size fields
  reg  [          TBP_W-1:0] out_tbp_reg;
  // verilator lint_on UNUSEDSIGNAL
  wire [       `NRV_K_W-1:0] out_kprime = out_tbp_reg[`NRV_TBP_KPRIME];
  wire [      `NRV_ZC_W-1:0] out_zc = out_tbp_reg[`NRV_TBP_ZC];
  wire [       `NRV_N_W-1:0] filler_start = {1'b0, out_kprime} - {5'd0, out_zc, 1'b0};

  nrv_rate_match u_rate_match (
      .clk               (clk),
      .rst_n             (rst_n),
      .s_cmd_valid       (rm_cmd_valid),
      .s_cmd_ready       (rm_cmd_ready),
      .s_cmd_e           (rm_cmd_e),
      .s_cmd_k0          (out_tbp_reg[`NRV_TBP_K0]),
      .s_cmd_ncb         (out_tbp_reg[`NRV_TBP_NCB]),
      .s_cmd_qm          (out_tbp_reg[`NRV_TBP_QM]),
      .s_cmd_filler_start(filler_start),
      .s_cmd_filler_count(out_tbp_reg[`NRV_TBP_F]),
      .s_cmd_flush       (rm_cmd_flush),
      .s_cw_valid        (cw_valid),
      .s_cw_ready        (cw_ready),
      .s_cw_half         (cw_half),
      .cw_release        (cw_release),
      .cw_rd_en          (cw_rd_en),
      .cw_rd_addr_even   (cw_rd_addr_even),
      .cw_rd_addr_odd    (cw_rd_addr_odd),
      .cw_rd_data_even   (cw_rd_data_even),
      .cw_rd_data_odd    (cw_rd_data_odd),
      .m_out_valid       (rm_out_valid),
      .m_out_ready       (rm_out_ready),
      .m_out_data        (rm_out_data),
      .busy              (rm_busy)
  );

  // Output side: write request, rate-matching commands, padding, completion

  localparam [2:0] OUT_IDLE = 3'd0;
  localparam [2:0] OUT_REQUEST = 3'd1;
  localparam [2:0] OUT_BLOCKS = 3'd2;
  localparam [2:0] OUT_FLUSH = 3'd3;
  localparam [2:0] OUT_PAD = 3'd4;
  localparam [2:0] OUT_RESPONSE = 3'd5;
  localparam [2:0] OUT_RECORD = 3'd6;

  reg  [            2:0] out_state_reg;
  reg                    out_aborted_reg;
  reg  [            1:0] out_rd_resp_reg;
  reg  [            1:0] out_wr_resp_reg;
  reg  [            7:0] out_status_reg;
  reg  [           15:0] out_tag_reg;
  reg  [            3:0] out_opcode_reg;
  reg  [`NRV_RING_W-1:0] out_ring_reg;
  reg  [           15:0] out_index_reg;
  reg  [           63:0] out_cookie_reg;
  reg  [     ADDR_W-1:0] out_addr_reg;
  reg  [        C_W-1:0] out_cb_reg;
  reg  [           23:0] out_beats_reg;
  reg  [           23:0] out_beat_total_reg;

  wire                   cb_fifo_m_valid;
  wire                   cb_fifo_m_ready;
  wire [            3:0] cb_fifo_m_data;
  // verilator lint_off UNUSEDSIGNAL
  // Entries are bounded by the handshake alone
  wire [   CB_FIFO_AW:0] cb_fifo_level;
  // verilator lint_on UNUSEDSIGNAL

  nrv_fifo #(
      .WIDTH (4),
      .DEPTH (CB_FIFO_DEPTH),
      .ADDR_W(CB_FIFO_AW)
  ) u_cb_fifo (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(cb_fifo_s_valid),
      .s_ready(cb_fifo_s_ready),
      .s_data (cb_fifo_s_data),
      .m_valid(cb_fifo_m_valid),
      .m_ready(cb_fifo_m_ready),
      .m_data (cb_fifo_m_data),
      .level  (cb_fifo_level)
  );

  wire [C_W-1:0] out_c = out_tbp_reg[`NRV_TBP_C];
  wire [`NRV_E_W-1:0] out_e = (out_cb_reg < out_tbp_reg[`NRV_TBP_C_SPLIT]) ?
      out_tbp_reg[`NRV_TBP_E_LO] : out_tbp_reg[`NRV_TBP_E_HI];
  wire [31:0] out_g = out_tbp_reg[`NRV_TBP_G];
  // verilator lint_off UNUSEDSIGNAL
  // A 32-bit G gives at most 2^29 bytes
  wire [32:0] out_bytes = ({1'b0, out_g} + 33'd7) >> 3;
  // verilator lint_on UNUSEDSIGNAL
  wire entry_marker = cb_fifo_m_data[3];
  wire last_block = (out_cb_reg == out_c - 1'b1);

  assign slot_take = slot_valid_reg && (out_state_reg == OUT_IDLE);

  // verilator lint_off UNUSEDSIGNAL
  // Beats of 512 bits never exceed 2^23 for a 32-bit G
  wire [32:0] out_beats_slot = ({1'b0, slot_tbp_reg[`NRV_TBP_G]} + 33'd511) >> 9;
  // verilator lint_on UNUSEDSIGNAL

  // Commands: one per encoded code block, and a flush when the job was cut short
  assign rm_cmd_valid = ((out_state_reg == OUT_BLOCKS) && cb_fifo_m_valid && !entry_marker) ||
      (out_state_reg == OUT_FLUSH);
  assign rm_cmd_e = (out_state_reg == OUT_FLUSH) ? {`NRV_E_W{1'b0}} : out_e;
  assign rm_cmd_flush = (out_state_reg == OUT_FLUSH) || last_block;
  assign cb_fifo_m_ready = (out_state_reg == OUT_BLOCKS) && (entry_marker || rm_cmd_ready);

  // Output beats come from the rate matcher, then zero beats pad a shortened job
  wire pad_active = (out_state_reg == OUT_PAD) && !rm_busy && (out_beats_reg != out_beat_total_reg);
  wire stream_active = (out_state_reg == OUT_BLOCKS) || (out_state_reg == OUT_FLUSH) ||
      (out_state_reg == OUT_PAD);
  assign m_out_wr_valid = rst_n && stream_active && (rm_out_valid || pad_active);
  assign m_out_wr_data  = rm_out_valid ? rm_out_data : {`NRV_AXI_DATA_W{1'b0}};
  assign m_out_wr_last  = (out_beats_reg + 24'd1 == out_beat_total_reg);
  assign rm_out_ready   = stream_active && m_out_wr_ready;
  wire out_beat = m_out_wr_valid && m_out_wr_ready;

  assign m_out_wr_req_valid = rst_n && (out_state_reg == OUT_REQUEST);
  assign m_out_wr_req_addr = out_addr_reg;
  assign m_out_wr_req_len = out_bytes[`NRV_LEN_W-1:0];
  assign m_out_wr_resp_ready = rst_n && (out_state_reg == OUT_RESPONSE);

  always @(posedge clk) begin
    if (!rst_n) begin
      out_state_reg   <= OUT_IDLE;
      out_aborted_reg <= 1'b0;
      out_rd_resp_reg <= 2'b00;
      out_wr_resp_reg <= 2'b00;
      out_cb_reg      <= {C_W{1'b0}};
      out_beats_reg   <= 24'd0;
    end else begin
      if (abort_valid && (abort_ring == out_ring_reg) && (out_state_reg != OUT_IDLE) &&
          (out_state_reg != OUT_RECORD))
        out_aborted_reg <= 1'b1;
      if (out_beat) out_beats_reg <= out_beats_reg + 24'd1;
      case (out_state_reg)
        OUT_IDLE: begin
          if (slot_take) begin
            out_aborted_reg <= slot_aborted_reg || (abort_valid && (abort_ring == slot_ring_reg));
            out_rd_resp_reg <= 2'b00;
            out_wr_resp_reg <= 2'b00;
            out_cb_reg      <= {C_W{1'b0}};
            out_beats_reg   <= 24'd0;
            out_state_reg   <= slot_data_reg ? OUT_REQUEST : OUT_RECORD;
          end
        end
        OUT_REQUEST: begin
          if (m_out_wr_req_ready) out_state_reg <= OUT_BLOCKS;
        end
        OUT_BLOCKS: begin
          if (cb_fifo_m_valid && cb_fifo_m_ready) begin
            if (entry_marker) begin
              if (cb_fifo_m_data[2]) out_aborted_reg <= 1'b1;
              out_rd_resp_reg <= cb_fifo_m_data[1:0];
              out_state_reg   <= (out_cb_reg == out_c) ? OUT_PAD : OUT_FLUSH;
            end else begin
              out_cb_reg <= out_cb_reg + 1'b1;
            end
          end
        end
        OUT_FLUSH: begin
          if (rm_cmd_ready) out_state_reg <= OUT_PAD;
        end
        OUT_PAD: begin
          if (!rm_busy && !rm_out_valid && (out_beats_reg == out_beat_total_reg))
            out_state_reg <= OUT_RESPONSE;
        end
        OUT_RESPONSE: begin
          if (m_out_wr_resp_valid) begin
            out_wr_resp_reg <= m_out_wr_resp_code;
            out_state_reg   <= OUT_RECORD;
          end
        end
        OUT_RECORD: begin
          if (m_cpl_ready) out_state_reg <= OUT_IDLE;
        end
        default: out_state_reg <= OUT_IDLE;
      endcase
    end
  end

  always @(posedge clk) begin
    if (slot_take) begin
      out_status_reg     <= slot_status_reg;
      out_tag_reg        <= slot_tag_reg;
      out_opcode_reg     <= slot_opcode_reg;
      out_ring_reg       <= slot_ring_reg;
      out_index_reg      <= slot_index_reg;
      out_cookie_reg     <= slot_cookie_reg;
      out_addr_reg       <= slot_out_addr_reg;
      out_tbp_reg        <= slot_tbp_reg;
      out_beat_total_reg <= out_beats_slot[23:0];
    end
  end

  // Completion record
  reg [7:0] record_status;
  reg [3:0] record_phase;
  reg [1:0] record_resp;
  always @(*) begin
    record_status = out_status_reg;
    record_phase  = `NRV_PH_NONE;
    record_resp   = 2'b00;
    if (out_status_reg == `NRV_ST_OK) begin
      if (out_rd_resp_reg[1]) begin
        record_status = `NRV_ST_DMA_RD_ERR;
        record_phase  = `NRV_PH_TB_RD;
        record_resp   = out_rd_resp_reg;
      end else if (out_wr_resp_reg[1]) begin
        record_status = `NRV_ST_DMA_WR_ERR;
        record_phase  = `NRV_PH_OUT_WR;
        record_resp   = out_wr_resp_reg;
      end else if (out_aborted_reg) begin
        record_status = `NRV_ST_ABORTED;
      end
    end
  end

  reg [`NRV_CPL_W-1:0] record;
  always @(*) begin
    record = {`NRV_CPL_W{1'b0}};
    record[`NRV_R_TAG] = out_tag_reg;
    record[`NRV_R_OPCODE] = out_opcode_reg;
    record[`NRV_R_RING] = out_ring_reg;
    record[`NRV_R_STATUS] = record_status;
    record[`NRV_R_RESP] = record_resp;
    record[`NRV_R_PHASE] = record_phase;
    record[`NRV_R_C] = (out_status_reg == `NRV_ST_PARAM_ERR) ? {C_W{1'b0}} : out_c;
    record[`NRV_R_DESC_INDEX] = out_index_reg;
    record[`NRV_R_COOKIE] = out_cookie_reg;
  end

  assign m_cpl_valid  = rst_n && (out_state_reg == OUT_RECORD);
  assign m_cpl_record = record;

endmodule
