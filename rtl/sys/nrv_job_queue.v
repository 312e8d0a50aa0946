// Descriptor rings and completion records

`include "nrv_defs.vh"

module nrv_job_queue #(
    parameter REC_DEPTH = 8,
    parameter REC_AW = 3,
    parameter PREFETCH = 2
) (
    input wire clk,
    input wire rst_n,

    // Ring configuration
    input wire [8*64-1:0] ring_desc_base,
    input wire [ 8*4-1:0] ring_size,
    input wire [8*16-1:0] ring_head,
    input wire [8*64-1:0] ring_cpl_base,
    input wire [8*16-1:0] ring_cpl_tail,
    input wire [     7:0] ring_enable,
    input wire [     7:0] ring_type,
    input wire [ 8*3-1:0] ring_prio,
    input wire [     7:0] ring_ctrl_write,
    input wire [     7:0] ring_abort,
    input wire [     7:0] ring_flush,

    // Ring state
    output wire [8*16-1:0] ring_tail,
    output wire [8*16-1:0] ring_cpl_head,
    output wire [ 8*2-1:0] ring_state,
    output wire [     7:0] ring_busy,
    output wire [ 8*4-1:0] ring_err_cause,
    output wire [8*16-1:0] ring_err_slot,
    output wire [ 8*2-1:0] ring_err_info,
    output wire            irq_cpl_set,
    output wire [     2:0] irq_cpl_ring,
    output reg  [     7:0] irq_err_set,
    output wire            stat_job_valid,
    output wire            stat_job_err,

    // Descriptor fetch, DMA read client 0
    output wire         m_desc_req_valid,
    input  wire         m_desc_req_ready,
    output wire [ 63:0] m_desc_req_addr,
    output wire [ 31:0] m_desc_req_len,
    input  wire         s_desc_valid,
    output wire         s_desc_ready,
    input  wire [511:0] s_desc_data,
    // A descriptor is exactly one aligned beat
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire         s_desc_last,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  1:0] s_desc_resp,

    // Completion record write, DMA write client 3
    output wire         m_rec_req_valid,
    input  wire         m_rec_req_ready,
    output wire [ 63:0] m_rec_req_addr,
    output wire [ 31:0] m_rec_req_len,
    output wire         m_rec_valid,
    input  wire         m_rec_ready,
    output wire [511:0] m_rec_data,
    output wire         m_rec_last,
    input  wire         s_rec_resp_valid,
    output wire         s_rec_resp_ready,
    input  wire [  1:0] s_rec_resp_code,

    // Decode path
    output wire                   m_dec_job_valid,
    input  wire                   m_dec_job_ready,
    output wire [`NRV_DESC_W-1:0] m_dec_job_desc,
    output wire [            2:0] m_dec_job_ring,
    output wire [           15:0] m_dec_job_index,
    input  wire                   s_dec_cpl_valid,
    output wire                   s_dec_cpl_ready,
    input  wire [ `NRV_CPL_W-1:0] s_dec_cpl_record,
    output wire                   dec_queued,

    // Encode path
    output wire                   m_enc_job_valid,
    input  wire                   m_enc_job_ready,
    output wire [`NRV_DESC_W-1:0] m_enc_job_desc,
    output wire [            2:0] m_enc_job_ring,
    output wire [           15:0] m_enc_job_index,
    input  wire                   s_enc_cpl_valid,
    output wire                   s_enc_cpl_ready,
    input  wire [ `NRV_CPL_W-1:0] s_enc_cpl_record,

    output reg       abort_valid,
    output reg [2:0] abort_ring
);

  // Unused FIFO levels are left open
  /* verilator lint_off PINCONNECTEMPTY */

  localparam RINGS = 8;
  localparam [1:0] ST_IDLE = 2'd0;
  localparam [1:0] ST_RUNNING = 2'd1;
  localparam [1:0] ST_STOPPED = 2'd2;
  localparam [1:0] ST_ERROR = 2'd3;
  localparam [3:0] CAUSE_NONE = 4'd0;
  localparam [3:0] CAUSE_FETCH = 4'd1;
  localparam [3:0] CAUSE_CPL = 4'd2;
  localparam KIND_JOB = 1'b0;
  localparam KIND_FLUSH = 1'b1;
  localparam JOB_W = `NRV_DESC_W + 3 + 16;
  localparam SELF_W = 8 + 3 + 16 + 16 + 4 + 64;
  localparam INFO_W = 3 + 1 + 1;
  localparam PTR_W = REC_AW + 1;
  localparam [15:0] REC_LIMIT = REC_DEPTH;
  localparam PRE_W = 3;
  localparam [PRE_W-1:0] PRE_LIMIT = PREFETCH;

  // Keep the requesters of the highest priority present
  function [7:0] top_level;
    input [7:0] request;
    input [23:0] prio;
    integer a;
    integer b;
    begin
      for (a = 0; a < 8; a = a + 1) begin
        top_level[a] = request[a];
        for (b = 0; b < 8; b = b + 1)
        if (request[b] && (prio[3*b+:3] > prio[3*a+:3])) top_level[a] = 1'b0;
      end
    end
  endfunction

  function [2:0] lowest_index;
    input [7:0] bits;
    begin
      casez (bits)
        8'b???????1: lowest_index = 3'd0;
        8'b??????10: lowest_index = 3'd1;
        8'b?????100: lowest_index = 3'd2;
        8'b????1000: lowest_index = 3'd3;
        8'b???10000: lowest_index = 3'd4;
        8'b??100000: lowest_index = 3'd5;
        8'b?1000000: lowest_index = 3'd6;
        default:     lowest_index = 3'd7;
      endcase
    end
  endfunction

  // Take the first requester after the last one, wrapping
  function [3:0] rr_pick;
    input [7:0] request;
    input [2:0] last;
    reg [7:0] after;
    begin
      after   = request & ~((8'd2 << last) - 8'd1);
      rr_pick = {|request, (|after) ? lowest_index(after) : lowest_index(request)};
    end
  endfunction

  // Keep ports closed until the first clock after reset
  reg run_reg;

  always @(posedge clk) begin
    if (!rst_n) run_reg <= 1'b0;
    else run_reg <= 1'b1;
  end

  // Per-ring state
  reg     [     15:0] tail_reg                                                          [0:RINGS-1];
  reg     [      1:0] state_reg                                                         [0:RINGS-1];
  reg     [      3:0] cause_reg                                                         [0:RINGS-1];
  reg     [     15:0] err_slot_reg                                                      [0:RINGS-1];
  reg     [      1:0] err_info_reg                                                      [0:RINGS-1];
  reg                 busy_reg                                                          [0:RINGS-1];
  reg                 aborting_reg                                                      [0:RINGS-1];
  reg                 flushing_reg                                                      [0:RINGS-1];
  reg     [ REC_AW:0] open_reg                                                          [0:RINGS-1];

  // Fetch eligibility
  //
  // The ring checks are registered from the next ring state, so the pick
  // sees exactly the current ring state. Only HEAD, CPL_TAIL and SIZE are
  // sampled one cycle earlier, which is safe because HEAD and CPL_TAIL only
  // move forward and SIZE only changes while the ring is not running.
  reg     [PRE_W-1:0] pre_cnt_reg                                                       [      0:1];
  reg     [      7:0] job_base_reg;
  reg     [      7:0] flush_base_reg;
  reg     [      7:0] job_ok;
  reg     [      7:0] flush_ok;
  integer             r;

  wire    [      1:0] pre_ok = {pre_cnt_reg[1] < PRE_LIMIT, pre_cnt_reg[0] < PRE_LIMIT};

  always @(*) begin
    for (r = 0; r < RINGS; r = r + 1) begin
      job_ok[r]   = job_base_reg[r] && !busy_reg[r] && pre_ok[ring_type[r]];
      flush_ok[r] = flush_base_reg[r] && !busy_reg[r];
    end
  end

  // Pick a ring per path, then alternate between the paths
  reg pick_valid_reg;
  reg [2:0] pick_ring_reg;
  reg pick_kind_reg;
  reg pick_path_reg;
  reg [14:0] pick_slot_reg;
  reg [2:0] pick_last_reg[0:1];
  reg path_last_reg;

  reg req_valid_reg;
  reg [63:0] req_addr_reg;

  wire info_ready;
  wire [7:0] request = job_ok | flush_ok;
  wire [3:0] dec_pick = rr_pick(top_level(request & ~ring_type, ring_prio), pick_last_reg[0]);
  wire [3:0] enc_pick = rr_pick(top_level(request & ring_type, ring_prio), pick_last_reg[1]);
  wire pick_enc = enc_pick[3] && (!dec_pick[3] || !path_last_reg);
  wire [3:0] pick = pick_enc ? enc_pick : dec_pick;
  wire stage_b_free = !req_valid_reg || m_desc_req_ready;
  wire pick_free = !pick_valid_reg || (stage_b_free && info_ready);
  wire pick_load = run_reg && pick_free && pick[3];
  wire pick_flush = flush_base_reg[pick[2:0]];
  wire [14:0] pick_mask = (15'd1 << ring_size[pick[2:0]*4+:4]) - 15'd1;
  wire req_load = pick_valid_reg && stage_b_free && info_ready;

  always @(posedge clk) begin
    if (!rst_n) begin
      pick_valid_reg   <= 1'b0;
      pick_last_reg[0] <= 3'd0;
      pick_last_reg[1] <= 3'd0;
      path_last_reg    <= 1'b0;
      req_valid_reg    <= 1'b0;
    end else begin
      if (pick_load) begin
        pick_valid_reg <= 1'b1;
        pick_last_reg[pick_enc] <= pick[2:0];
        path_last_reg <= pick_enc;
      end else if (req_load) begin
        pick_valid_reg <= 1'b0;
      end
      if (req_load) req_valid_reg <= 1'b1;
      else if (m_desc_req_ready) req_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (pick_load) begin
      pick_ring_reg <= pick[2:0];
      pick_kind_reg <= pick_flush ? KIND_FLUSH : KIND_JOB;
      pick_path_reg <= pick_enc;
      pick_slot_reg <= tail_reg[pick[2:0]][14:0] & pick_mask;
    end
    if (req_load)
      req_addr_reg <= ring_desc_base[pick_ring_reg*64+:64] + {43'd0, pick_slot_reg, 6'd0};
  end

  assign m_desc_req_valid = req_valid_reg;
  assign m_desc_req_addr  = req_addr_reg;
  assign m_desc_req_len   = 32'd64;

  // Fetches in flight, in request order
  wire       info_valid;
  wire [2:0] info_ring;
  wire       info_kind;
  wire       info_path;

  nrv_fifo #(
      .WIDTH (INFO_W),
      .DEPTH (8),
      .ADDR_W(3)
  ) u_info (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(req_load),
      .s_ready(info_ready),
      .s_data ({pick_ring_reg, pick_kind_reg, pick_path_reg}),
      .m_valid(info_valid),
      .m_ready(s_desc_valid && s_desc_ready),
      .m_data ({info_ring, info_kind, info_path}),
      .level  ()
  );

  // Sort returned descriptors
  wire path_ready[0:1];
  wire self_ready;
  wire ret = s_desc_valid && s_desc_ready;
  wire        ret_live = (info_kind == KIND_JOB) ?
                         (state_reg[info_ring] == ST_RUNNING) && !aborting_reg[info_ring] :
                         flushing_reg[info_ring] && (state_reg[info_ring] != ST_RUNNING);
  wire ret_take = ret && !s_desc_resp[1] && ret_live;
  wire ret_error = ret && s_desc_resp[1];
  wire ret_job = ret_take && (info_kind == KIND_JOB);
  wire ret_flush = ret_take && (info_kind == KIND_FLUSH);
  wire [15:0] ret_index = tail_reg[info_ring];

  assign s_desc_ready = run_reg && info_valid && ((info_kind == KIND_JOB) ? path_ready[info_path] : self_ready);

  // Jobs waiting for each path
  wire                   job_valid  [0:1];
  wire [`NRV_DESC_W-1:0] job_desc   [0:1];
  wire [            2:0] job_ring   [0:1];
  wire [           15:0] job_index  [0:1];
  wire                   job_taken  [0:1];
  wire                   job_convert[0:1];
  wire                   job_to_self[0:1];

  reg                    offer_reg  [0:1];

  genvar g;
  generate
    for (g = 0; g < 2; g = g + 1) begin : g_path
      nrv_fifo #(
          .WIDTH (JOB_W),
          .DEPTH (PREFETCH),
          .ADDR_W(1)
      ) u_jobs (
          .clk    (clk),
          .rst_n  (rst_n),
          .s_valid(ret_job && (info_path == g)),
          .s_ready(path_ready[g]),
          .s_data ({s_desc_data, info_ring, ret_index}),
          .m_valid(job_valid[g]),
          .m_ready(job_taken[g] || job_to_self[g]),
          .m_data ({job_desc[g], job_ring[g], job_index[g]}),
          .level  ()
      );

      // Aborted and mistyped jobs complete here instead of in the path, unless already offered
      assign job_convert[g] = !offer_reg[g] && (aborting_reg[job_ring[g]] ||
                              (job_desc[g][`NRV_D_OPCODE] != ((g == 0) ? `NRV_OP_DECODE : `NRV_OP_ENCODE)));
    end
  endgenerate

  // Remember a job offered to a path, which must stay offered until taken
  always @(posedge clk) begin
    if (!rst_n) begin
      offer_reg[0] <= 1'b0;
      offer_reg[1] <= 1'b0;
    end else begin
      offer_reg[0] <= m_dec_job_valid && !m_dec_job_ready;
      offer_reg[1] <= m_enc_job_valid && !m_enc_job_ready;
    end
  end

  // Hold the abort pulse while a job of that ring is still being offered, so the path sees the job first
  reg [7:0] abort_pending_reg;
  wire [7:0] offered = ((m_dec_job_valid && !m_dec_job_ready) ? (8'd1 << m_dec_job_ring) : 8'd0) |
                       ((m_enc_job_valid && !m_enc_job_ready) ? (8'd1 << m_enc_job_ring) : 8'd0);
  wire [7:0] abort_ready = abort_pending_reg & ~offered;
  wire [7:0] abort_send = abort_ready & (~abort_ready + 8'd1);

  assign m_dec_job_valid = run_reg && job_valid[0] && !job_convert[0];
  assign m_dec_job_desc  = job_desc[0];
  assign m_dec_job_ring  = job_ring[0];
  assign m_dec_job_index = job_index[0];
  assign m_enc_job_valid = run_reg && job_valid[1] && !job_convert[1];
  assign m_enc_job_desc  = job_desc[1];
  assign m_enc_job_ring  = job_ring[1];
  assign m_enc_job_index = job_index[1];
  assign job_taken[0]    = m_dec_job_valid && m_dec_job_ready;
  assign job_taken[1]    = m_enc_job_valid && m_enc_job_ready;

  // Records made by the queue itself
  wire self_push_ready;
  wire conv_want0 = job_valid[0] && job_convert[0];
  wire conv_want1 = job_valid[1] && job_convert[1];
  wire flush_want = s_desc_valid && info_valid && (info_kind == KIND_FLUSH);

  assign self_ready     = self_push_ready;
  assign job_to_self[0] = conv_want0 && self_push_ready && !flush_want;
  assign job_to_self[1] = conv_want1 && self_push_ready && !flush_want && !conv_want0;

  reg [SELF_W-1:0] self_entry;

  always @(*) begin
    if (flush_want) begin
      self_entry = {
        `NRV_ST_FLUSHED,
        info_ring,
        ret_index,
        s_desc_data[`NRV_D_TAG],
        s_desc_data[`NRV_D_OPCODE],
        s_desc_data[`NRV_D_COOKIE]
      };
    end else if (conv_want0) begin
      self_entry = {
        aborting_reg[job_ring[0]] ? `NRV_ST_ABORTED : `NRV_ST_PARAM_ERR,
        job_ring[0],
        job_index[0],
        job_desc[0][`NRV_D_TAG],
        job_desc[0][`NRV_D_OPCODE],
        job_desc[0][`NRV_D_COOKIE]
      };
    end else begin
      self_entry = {
        aborting_reg[job_ring[1]] ? `NRV_ST_ABORTED : `NRV_ST_PARAM_ERR,
        job_ring[1],
        job_index[1],
        job_desc[1][`NRV_D_TAG],
        job_desc[1][`NRV_D_OPCODE],
        job_desc[1][`NRV_D_COOKIE]
      };
    end
  end

  wire        self_valid;
  wire [ 7:0] self_status;
  wire [ 2:0] self_ring;
  wire [15:0] self_index;
  wire [15:0] self_tag;
  wire [ 3:0] self_opcode;
  wire [63:0] self_cookie;
  wire        self_pop;

  nrv_fifo #(
      .WIDTH (SELF_W),
      .DEPTH (4),
      .ADDR_W(2)
  ) u_self (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(ret_flush || job_to_self[0] || job_to_self[1]),
      .s_ready(self_push_ready),
      .s_data (self_entry),
      .m_valid(self_valid),
      .m_ready(self_pop),
      .m_data ({self_status, self_ring, self_index, self_tag, self_opcode, self_cookie}),
      .level  ()
  );

  reg [`NRV_CPL_W-1:0] self_record;

  always @(*) begin
    self_record                    = {`NRV_CPL_W{1'b0}};
    self_record[`NRV_R_TAG]        = self_tag;
    self_record[`NRV_R_OPCODE]     = self_opcode;
    self_record[`NRV_R_RING]       = self_ring;
    self_record[`NRV_R_STATUS]     = self_status;
    self_record[`NRV_R_DESC_INDEX] = self_index;
    self_record[`NRV_R_COOKIE]     = self_cookie;
  end

  // Completion records
  wire [7:0] ring_resume = ring_ctrl_write & ~ring_abort & ring_enable;
  wire [7:0] rec_accept;
  wire [7:0] rec_fail;
  wire [RINGS*16-1:0] cpl_head_next;

  nrv_job_queue_record #(
      .REC_DEPTH(REC_DEPTH),
      .REC_AW   (REC_AW)
  ) u_record (
      .clk             (clk),
      .rst_n           (rst_n),
      .run             (run_reg),
      .ring_cpl_base   (ring_cpl_base),
      .ring_size       (ring_size),
      .ring_resume     (ring_resume),
      .s_self_valid    (self_valid),
      .s_self_ready    (self_pop),
      .s_self_record   (self_record),
      .s_dec_cpl_valid (s_dec_cpl_valid),
      .s_dec_cpl_ready (s_dec_cpl_ready),
      .s_dec_cpl_record(s_dec_cpl_record),
      .s_enc_cpl_valid (s_enc_cpl_valid),
      .s_enc_cpl_ready (s_enc_cpl_ready),
      .s_enc_cpl_record(s_enc_cpl_record),
      .m_rec_req_valid (m_rec_req_valid),
      .m_rec_req_ready (m_rec_req_ready),
      .m_rec_req_addr  (m_rec_req_addr),
      .m_rec_req_len   (m_rec_req_len),
      .m_rec_valid     (m_rec_valid),
      .m_rec_ready     (m_rec_ready),
      .m_rec_data      (m_rec_data),
      .m_rec_last      (m_rec_last),
      .s_rec_resp_valid(s_rec_resp_valid),
      .s_rec_resp_ready(s_rec_resp_ready),
      .s_rec_resp_code (s_rec_resp_code),
      .rec_accept      (rec_accept),
      .rec_fail        (rec_fail),
      .ring_cpl_head   (ring_cpl_head),
      .cpl_head_next   (cpl_head_next),
      .irq_cpl_set     (irq_cpl_set),
      .irq_cpl_ring    (irq_cpl_ring),
      .stat_job_valid  (stat_job_valid),
      .stat_job_err    (stat_job_err)
  );

  // Next ring state
  reg [   RINGS*16-1:0] tail_next;
  reg [    RINGS*2-1:0] state_next;
  reg [      RINGS-1:0] aborting_next;
  reg [      RINGS-1:0] flushing_next;
  reg [RINGS*PTR_W-1:0] open_next;
  reg [   RINGS*16-1:0] flush_end_next;
  reg [   RINGS*16-1:0] flush_end_reg;

  always @(*) begin
    for (r = 0; r < RINGS; r = r + 1) begin
      tail_next[r*16+:16] = tail_reg[r] + {15'd0, ret_take && (info_ring == r[2:0])};
      open_next[r*PTR_W+:PTR_W] = open_reg[r] + {{REC_AW{1'b0}}, ret_take && (info_ring == r[2:0])}
                                  - {{REC_AW{1'b0}}, rec_accept[r]};
      state_next[r*2+:2] = state_reg[r];
      aborting_next[r] = aborting_reg[r];
      flushing_next[r] = flushing_reg[r];
      flush_end_next[r*16+:16] = flush_end_reg[r*16+:16];

      // Apply software control
      if (ring_ctrl_write[r]) begin
        if (ring_abort[r]) begin
          state_next[r*2+:2] = ST_STOPPED;
          aborting_next[r]   = 1'b1;
          flushing_next[r]   = 1'b0;
        end else if (ring_enable[r]) begin
          state_next[r*2+:2] = ST_RUNNING;
          flushing_next[r]   = 1'b0;
        end else begin
          if (state_reg[r] == ST_RUNNING) state_next[r*2+:2] = ST_STOPPED;
          // A flush covers the descriptors posted before its write
          if (ring_flush[r]) begin
            flushing_next[r] = 1'b1;
            flush_end_next[r*16+:16] = ring_head[r*16+:16];
          end
        end
      end

      if (aborting_reg[r] && !busy_reg[r] && (open_reg[r] == {(REC_AW + 1) {1'b0}}))
        aborting_next[r] = 1'b0;
      if (flushing_reg[r] && !busy_reg[r] && (flush_end_reg[r*16+:16] == tail_reg[r]))
        flushing_next[r] = 1'b0;

      // Stop on a fetch or record write error
      if ((ret_error && (info_ring == r[2:0])) || rec_fail[r]) begin
        state_next[r*2+:2] = ST_ERROR;
        flushing_next[r]   = 1'b0;
      end
    end
  end

  // Check each ring against its next state
  reg [7:0] job_base_next;
  reg [7:0] flush_base_next;

  always @(*) begin
    for (r = 0; r < RINGS; r = r + 1) begin : eligibility
      reg [15:0] ring_len;
      reg [15:0] tail;
      reg        pending;
      reg        flush_pending;
      reg        room;
      ring_len = 16'd1 << ring_size[r*4+:4];
      tail = tail_next[r*16+:16];
      pending = (ring_head[r*16+:16] != tail);
      flush_pending = (flush_end_next[r*16+:16] != tail);
      room = ((tail - ring_cpl_tail[r*16+:16]) < ring_len) && ((tail - cpl_head_next[r*16+:16]) < REC_LIMIT);
      job_base_next[r] = (state_next[r*2+:2] == ST_RUNNING) && !aborting_next[r] && pending && room;
      flush_base_next[r] = flushing_next[r] && (state_next[r*2+:2] != ST_RUNNING) && !aborting_next[r] &&
                           (open_next[r*PTR_W+:PTR_W] == {PTR_W{1'b0}}) && flush_pending && room;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      job_base_reg   <= 8'd0;
      flush_base_reg <= 8'd0;
      flush_end_reg  <= {(RINGS * 16) {1'b0}};
    end else begin
      job_base_reg   <= job_base_next;
      flush_base_reg <= flush_base_next;
      flush_end_reg  <= flush_end_next;
    end
  end

  // Ring state updates
  always @(posedge clk) begin
    if (!rst_n) begin
      for (r = 0; r < RINGS; r = r + 1) begin
        tail_reg[r]     <= 16'd0;
        state_reg[r]    <= ST_IDLE;
        cause_reg[r]    <= CAUSE_NONE;
        err_slot_reg[r] <= 16'd0;
        err_info_reg[r] <= 2'd0;
        busy_reg[r]     <= 1'b0;
        aborting_reg[r] <= 1'b0;
        flushing_reg[r] <= 1'b0;
        open_reg[r]     <= {(REC_AW + 1) {1'b0}};
      end
      irq_err_set       <= 8'd0;
      abort_valid       <= 1'b0;
      abort_ring        <= 3'd0;
      abort_pending_reg <= 8'd0;
    end else begin
      irq_err_set       <= 8'd0;
      abort_valid       <= |abort_send;
      abort_pending_reg <= (abort_pending_reg & ~abort_send) | ring_abort;
      for (r = 0; r < RINGS; r = r + 1) begin
        if (abort_send[r]) abort_ring <= r[2:0];

        // Software control
        state_reg[r]    <= state_next[r*2+:2];
        aborting_reg[r] <= aborting_next[r];
        flushing_reg[r] <= flushing_next[r];
        tail_reg[r]     <= tail_next[r*16+:16];
        open_reg[r]     <= open_next[r*PTR_W+:PTR_W];
        if (ring_resume[r]) cause_reg[r] <= CAUSE_NONE;

        // Fetch issue and return
        if (pick_load && (pick[2:0] == r[2:0])) busy_reg[r] <= 1'b1;
        if (ret && (info_ring == r[2:0])) busy_reg[r] <= 1'b0;
        if (ret_error && (info_ring == r[2:0])) begin
          cause_reg[r]    <= CAUSE_FETCH;
          err_slot_reg[r] <= tail_reg[r];
          err_info_reg[r] <= s_desc_resp;
          irq_err_set[r]  <= 1'b1;
        end

        // Hold the ring on a failed record write
        if (rec_fail[r]) begin
          cause_reg[r]    <= CAUSE_CPL;
          err_slot_reg[r] <= ring_cpl_head[r*16+:16];
          err_info_reg[r] <= s_rec_resp_code;
          irq_err_set[r]  <= 1'b1;
        end
      end
    end
  end

  // Prefetched jobs per path
  always @(posedge clk) begin
    if (!rst_n) begin
      pre_cnt_reg[0] <= {PRE_W{1'b0}};
      pre_cnt_reg[1] <= {PRE_W{1'b0}};
    end else begin
      for (r = 0; r < 2; r = r + 1) begin
        pre_cnt_reg[r] <= pre_cnt_reg[r]
                          + {{(PRE_W - 1) {1'b0}}, pick_load && !pick_flush && (pick_enc == r[0])}
                          - {{(PRE_W - 1) {1'b0}}, ret && (info_kind == KIND_JOB) && (info_path == r[0]) && !ret_job}
                          - {{(PRE_W - 1) {1'b0}}, job_taken[r] || job_to_self[r]};
      end
    end
  end

  // Decode jobs fetched and not yet taken by the path, whatever the ring type is by now
  assign dec_queued = (pre_cnt_reg[0] != {PRE_W{1'b0}});

  // Outputs to the register file
  generate
    for (g = 0; g < RINGS; g = g + 1) begin : g_out
      assign ring_tail[g*16+:16]     = tail_reg[g];
      assign ring_state[g*2+:2]      = state_reg[g];
      assign ring_busy[g]            = busy_reg[g] || (tail_reg[g] != ring_cpl_head[g*16+:16]);
      assign ring_err_cause[g*4+:4]  = cause_reg[g];
      assign ring_err_slot[g*16+:16] = err_slot_reg[g];
      assign ring_err_info[g*2+:2]   = err_info_reg[g];
    end
  endgenerate

endmodule
