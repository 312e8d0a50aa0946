// Completion record path

`include "nrv_defs.vh"

module nrv_job_queue_record #(
    parameter REC_DEPTH = 8,
    parameter REC_AW = 3
) (
    input wire clk,
    input wire rst_n,
    input wire run,

    // Ring configuration
    input wire [8*64-1:0] ring_cpl_base,
    input wire [ 8*4-1:0] ring_size,
    input wire [     7:0] ring_resume,

    // Record sources
    input  wire                  s_self_valid,
    output wire                  s_self_ready,
    input  wire [`NRV_CPL_W-1:0] s_self_record,
    input  wire                  s_dec_cpl_valid,
    output wire                  s_dec_cpl_ready,
    input  wire [`NRV_CPL_W-1:0] s_dec_cpl_record,
    input  wire                  s_enc_cpl_valid,
    output wire                  s_enc_cpl_ready,
    input  wire [`NRV_CPL_W-1:0] s_enc_cpl_record,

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
    // The ring keeps the response code, and only its error bit is used here
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  1:0] s_rec_resp_code,
    /* verilator lint_on UNUSEDSIGNAL */

    // Ring state
    output wire [     7:0] rec_accept,
    output wire [     7:0] rec_fail,
    output wire [8*16-1:0] ring_cpl_head,
    output reg  [8*16-1:0] cpl_head_next,
    output reg             irq_cpl_set,
    output reg  [     2:0] irq_cpl_ring,
    output reg             stat_job_valid,
    output reg             stat_job_err
);

  // Unused FIFO levels are left open
  /* verilator lint_off PINCONNECTEMPTY */

  localparam RINGS = 8;
  localparam PTR_W = REC_AW + 1;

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

  // Per-ring state
  reg [15:0] cpl_head_reg[0:RINGS-1];
  reg [15:0] rec_next_reg[0:RINGS-1];
  reg [15:0] iss_index_reg[0:RINGS-1];
  reg cpl_hold_reg[0:RINGS-1];
  reg [4:0] stale_reg[0:RINGS-1];
  reg [PTR_W-1:0] wr_ptr_reg[0:RINGS-1];
  reg [PTR_W-1:0] iss_ptr_reg[0:RINGS-1];
  reg [PTR_W-1:0] ack_ptr_reg[0:RINGS-1];
  integer r;

  // Take records in descriptor order per ring
  //
  // Whether a waiting record is next in its ring is registered, so a record
  // is taken at the earliest in the cycle after it is offered. The compare
  // uses the next ring index, and a record offered in the cycle another one
  // was taken is compared again, because both stay stable until taken.
  wire [2:0] self_ring = s_self_record[`NRV_R_RING];
  wire [15:0] self_index = s_self_record[`NRV_R_DESC_INDEX];
  wire [2:0] dec_rec_ring = s_dec_cpl_record[`NRV_R_RING];
  wire [2:0] enc_rec_ring = s_enc_cpl_record[`NRV_R_RING];
  reg self_turn_reg;
  reg dec_turn_reg;
  reg enc_turn_reg;
  reg enc_first_reg;

  wire self_turn = s_self_valid && self_turn_reg;
  wire dec_turn = s_dec_cpl_valid && dec_turn_reg;
  wire enc_turn = s_enc_cpl_valid && enc_turn_reg;
  wire push_self = run && self_turn;
  wire push_dec = run && !self_turn && dec_turn && !(enc_turn && enc_first_reg);
  wire push_enc = run && !self_turn && enc_turn && !push_dec;
  wire push = push_self || push_dec || push_enc;
  wire [`NRV_CPL_W-1:0] push_record = push_self ? s_self_record : push_dec ? s_dec_cpl_record : s_enc_cpl_record;
  wire [2:0] push_ring = push_self ? self_ring : push_dec ? dec_rec_ring : enc_rec_ring;
  wire push_err = (push_record[`NRV_R_STATUS] != `NRV_ST_OK);

  assign s_self_ready    = push_self;
  assign s_dec_cpl_ready = push_dec;
  assign s_enc_cpl_ready = push_enc;
  assign rec_accept      = push ? (8'd1 << push_ring) : 8'd0;

  reg [RINGS*16-1:0] rec_next_next;
  reg [RINGS*16-1:0] rec_next_plus;

  always @(*) begin
    for (r = 0; r < RINGS; r = r + 1) begin
      rec_next_plus[r*16+:16] = rec_next_reg[r] + 16'd1;
      rec_next_next[r*16+:16] = (push && (push_ring == r[2:0])) ? rec_next_plus[r*16+:16] : rec_next_reg[r];
    end
  end

  // Compare with both candidates of the next index, then pick one by the push
  function next_turn;
    input [15:0] index;
    input [2:0] ring;
    begin
      next_turn = (push && (push_ring == ring)) ? (index == rec_next_plus[ring*16+:16]) :
                                                 (index == rec_next_reg[ring]);
    end
  endfunction

  always @(posedge clk) begin
    if (!rst_n) begin
      self_turn_reg <= 1'b0;
      dec_turn_reg  <= 1'b0;
      enc_turn_reg  <= 1'b0;
      enc_first_reg <= 1'b0;
    end else begin
      self_turn_reg <= s_self_valid && !push_self && next_turn(self_index, self_ring);
      dec_turn_reg <= s_dec_cpl_valid && !push_dec && next_turn(
          s_dec_cpl_record[`NRV_R_DESC_INDEX], dec_rec_ring
      );
      enc_turn_reg <= s_enc_cpl_valid && !push_enc && next_turn(
          s_enc_cpl_record[`NRV_R_DESC_INDEX], enc_rec_ring
      );
      if (push_dec) enc_first_reg <= 1'b1;
      else if (push_enc) enc_first_reg <= 1'b0;
    end
  end

  // Records stay in this buffer until their write is acknowledged
  reg [REC_AW-1:0] push_slot;
  reg              rec_err_reg[0:RINGS*REC_DEPTH-1];

  always @(*) push_slot = wr_ptr_reg[push_ring][REC_AW-1:0];

  // Issue record writes
  reg  [ 7:0] can_issue;
  wire [ 2:0] req_level;
  wire [ 2:0] data_level;
  wire        resp_room;
  reg         iss_valid_reg;
  reg  [ 2:0] iss_ring_reg;
  reg  [14:0] iss_slot_reg;
  reg  [ 2:0] iss_last_reg;

  always @(*) begin
    for (r = 0; r < RINGS; r = r + 1)
    can_issue[r] = (iss_ptr_reg[r] != wr_ptr_reg[r]) && !cpl_hold_reg[r] && (stale_reg[r] == 5'd0);
  end

  wire [3:0] iss_pick = rr_pick(can_issue, iss_last_reg);
  wire        iss_space = ({1'b0, req_level} + {3'd0, iss_valid_reg} < 4'd4) &&
                          ({1'b0, data_level} + {3'd0, iss_valid_reg} < 4'd4);
  wire issue = run && iss_pick[3] && iss_space && resp_room;
  wire [2:0] issue_ring = iss_pick[2:0];
  wire [14:0] issue_mask = (15'd1 << ring_size[issue_ring*4+:4]) - 15'd1;
  wire [`NRV_CPL_W-1:0] rec_rd_data;

  nrv_ram_1r1w #(
      .WIDTH (`NRV_CPL_W),
      .DEPTH (RINGS * REC_DEPTH),
      .ADDR_W(3 + REC_AW)
  ) u_records (
      .clk    (clk),
      .wr_en  (push),
      .wr_addr({push_ring, push_slot}),
      .wr_data(push_record),
      .rd_en  (issue),
      .rd_addr({issue_ring, iss_ptr_reg[issue_ring][REC_AW-1:0]}),
      .rd_data(rec_rd_data)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      iss_valid_reg <= 1'b0;
      iss_last_reg  <= 3'd0;
    end else begin
      iss_valid_reg <= issue;
      if (issue) iss_last_reg <= issue_ring;
    end
  end

  always @(posedge clk) begin
    if (issue) begin
      iss_ring_reg <= issue_ring;
      iss_slot_reg <= iss_index_reg[issue_ring][14:0] & issue_mask;
    end
  end

  wire [63:0] iss_addr = ring_cpl_base[iss_ring_reg*64+:64] + {43'd0, iss_slot_reg, 6'd0};

  nrv_fifo #(
      .WIDTH (64),
      .DEPTH (4),
      .ADDR_W(2)
  ) u_rec_req (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(iss_valid_reg),
      .s_ready(),
      .s_data (iss_addr),
      .m_valid(m_rec_req_valid),
      .m_ready(m_rec_req_ready),
      .m_data (m_rec_req_addr),
      .level  (req_level)
  );

  nrv_fifo #(
      .WIDTH (`NRV_CPL_W),
      .DEPTH (4),
      .ADDR_W(2)
  ) u_rec_data (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(iss_valid_reg),
      .s_ready(),
      .s_data (rec_rd_data),
      .m_valid(m_rec_valid),
      .m_ready(m_rec_ready),
      .m_data (m_rec_data),
      .level  (data_level)
  );

  assign m_rec_req_len = 32'd64;
  assign m_rec_last    = 1'b1;

  // Record writes in flight, in issue order
  wire       resp_valid;
  wire [2:0] resp_ring;
  wire       resp_take = s_rec_resp_valid && s_rec_resp_ready;

  nrv_fifo #(
      .WIDTH (3),
      .DEPTH (16),
      .ADDR_W(4)
  ) u_resp (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(issue),
      .s_ready(resp_room),
      .s_data (issue_ring),
      .m_valid(resp_valid),
      .m_ready(resp_take),
      .m_data (resp_ring),
      .level  ()
  );

  assign s_rec_resp_ready = run && resp_valid;

  wire              resp_stale = (stale_reg[resp_ring] != 5'd0);
  wire              resp_ack = resp_take && !resp_stale && !s_rec_resp_code[1];
  wire              resp_fail = resp_take && !resp_stale && s_rec_resp_code[1];
  wire [REC_AW-1:0] resp_ack_slot = ack_ptr_reg[resp_ring][REC_AW-1:0];

  assign rec_fail = resp_fail ? (8'd1 << resp_ring) : 8'd0;

  always @(*) begin
    for (r = 0; r < RINGS; r = r + 1)
    cpl_head_next[r*16+:16] = cpl_head_reg[r] + {15'd0, resp_ack && (resp_ring == r[2:0])};
  end

  // Update the ring pointers
  always @(posedge clk) begin
    if (!rst_n) begin
      for (r = 0; r < RINGS; r = r + 1) begin
        cpl_head_reg[r]  <= 16'd0;
        rec_next_reg[r]  <= 16'd0;
        iss_index_reg[r] <= 16'd0;
        cpl_hold_reg[r]  <= 1'b0;
        stale_reg[r]     <= 5'd0;
        wr_ptr_reg[r]    <= {PTR_W{1'b0}};
        iss_ptr_reg[r]   <= {PTR_W{1'b0}};
        ack_ptr_reg[r]   <= {PTR_W{1'b0}};
      end
      irq_cpl_set    <= 1'b0;
      irq_cpl_ring   <= 3'd0;
      stat_job_valid <= 1'b0;
      stat_job_err   <= 1'b0;
    end else begin
      irq_cpl_set    <= resp_ack;
      irq_cpl_ring   <= resp_ring;
      stat_job_valid <= resp_ack;
      stat_job_err   <= rec_err_reg[{resp_ring, resp_ack_slot}];
      for (r = 0; r < RINGS; r = r + 1) begin
        cpl_head_reg[r] <= cpl_head_next[r*16+:16];
        if (ring_resume[r]) cpl_hold_reg[r] <= 1'b0;

        // Records entering the buffer
        if (push && (push_ring == r[2:0])) begin
          wr_ptr_reg[r]   <= wr_ptr_reg[r] + 1'b1;
          rec_next_reg[r] <= rec_next_next[r*16+:16];
        end

        // Record writes
        if (issue && (issue_ring == r[2:0])) begin
          iss_ptr_reg[r]   <= iss_ptr_reg[r] + 1'b1;
          iss_index_reg[r] <= iss_index_reg[r] + 16'd1;
        end
        if (resp_take && (resp_ring == r[2:0]) && resp_stale) stale_reg[r] <= stale_reg[r] - 5'd1;
        if (resp_ack && (resp_ring == r[2:0])) begin
          ack_ptr_reg[r] <= ack_ptr_reg[r] + 1'b1;
        end

        // A failed record and every later one of its ring are written again after re-enable
        if (resp_fail && (resp_ring == r[2:0])) begin
          cpl_hold_reg[r] <= 1'b1;
          stale_reg[r] <= {
            {(5 - PTR_W) {1'b0}},
            iss_ptr_reg[r] + {{REC_AW{1'b0}}, issue && (issue_ring == r[2:0])}
                               - ack_ptr_reg[r] - 1'b1
          };
          iss_ptr_reg[r] <= ack_ptr_reg[r];
          iss_index_reg[r] <= cpl_head_reg[r];
        end
      end
    end
  end

  always @(posedge clk) begin
    if (push) rec_err_reg[{push_ring, push_slot}] <= push_err;
  end

  genvar g;
  generate
    for (g = 0; g < RINGS; g = g + 1) begin : g_out
      assign ring_cpl_head[g*16+:16] = cpl_head_reg[g];
    end
  endgenerate

endmodule
