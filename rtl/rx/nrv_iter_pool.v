// Iteration pool

`include "nrv_defs.vh"

module nrv_iter_pool #(
    parameter TB_DEPTH   = 8,
    parameter TB_ADDR_W  = 3,
    // A finished code block waits here only while a lower one of its TB still decodes, so it still
    // holds one of the eight hard-decision slots of the two cores. The extra entries cover absorption,
    // which takes one entry a cycle.
    parameter PEND_DEPTH = 12
) (
    input  wire                     clk,
    input  wire                     rst_n,
    // Job start from the dispatcher
    input  wire                     s_job_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [              6:0] s_job_seq,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  `NRV_RING_W-1:0] s_job_ring,
    input  wire [  `NRV_ITER_W-1:0] s_job_max_iter,
    input  wire [  `NRV_ITER_W-1:0] s_job_iter_cap,
    input  wire                     s_job_pool_en,
    input  wire                     abort_valid,
    input  wire [  `NRV_RING_W-1:0] abort_ring,
    // Requesters at bit and field 2*core+half
    input  wire [              3:0] pool_req_valid,
    output wire [              3:0] pool_req_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 4*`NRV_TAG_W-1:0] pool_req_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [4*`NRV_ITER_W-1:0] pool_req_iters,
    output wire [              3:0] pool_grant_valid,
    output wire [              3:0] pool_grant,
    input  wire [              3:0] done_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 4*`NRV_TAG_W-1:0] done_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [4*`NRV_ITER_W-1:0] done_iters
);

  localparam ITER_W = `NRV_ITER_W;
  localparam RING_W = `NRV_RING_W;
  localparam CB_W = 6;
  localparam NEXT_W = 7;
  localparam BAL_W = 13;
  localparam SEQ_LSB = 6;
  localparam TAG_W = `NRV_TAG_W;
  localparam REQUESTERS = 4;
  // Wide enough to count every pending entry
  localparam RANK_W = 4;

  // Per TB: limits, finished prefix and balance
  reg [RING_W-1:0] tb_ring_reg[0:TB_DEPTH-1];
  reg [ITER_W-1:0] tb_max_reg[0:TB_DEPTH-1];
  reg [ITER_W-1:0] tb_cap_reg[0:TB_DEPTH-1];
  reg tb_pool_en_reg[0:TB_DEPTH-1];
  reg tb_aborted_reg[0:TB_DEPTH-1];
  reg [NEXT_W-1:0] tb_next_reg[0:TB_DEPTH-1];
  reg signed [BAL_W-1:0] tb_balance_reg[0:TB_DEPTH-1];

  // Finished code blocks not yet added to their TB
  reg pend_valid_reg[0:PEND_DEPTH-1];
  reg [TB_ADDR_W-1:0] pend_tb_reg[0:PEND_DEPTH-1];
  reg [CB_W-1:0] pend_cb_reg[0:PEND_DEPTH-1];
  reg [ITER_W-1:0] pend_iters_reg[0:PEND_DEPTH-1];

  // Answer a request; wait while a lower code block is still decoding
  function [1:0] decide;
    input [CB_W-1:0] cb;
    input [ITER_W-1:0] iters;
    input pool_en;
    input aborted;
    input [ITER_W-1:0] max_iter;
    input [ITER_W-1:0] cap;
    input [NEXT_W-1:0] next;
    input signed [BAL_W-1:0] balance;
    reg [ITER_W-1:0] extra;
    reg ready;
    reg grant;
    begin
      extra = (iters > max_iter) ? iters - max_iter : {ITER_W{1'b0}};
      if (!pool_en || aborted || (iters >= cap)) begin
        ready = 1'b1;
        grant = 1'b0;
      end else begin
        ready = (next == {1'b0, cb});
        grant = (balance > $signed({{(BAL_W - ITER_W) {1'b0}}, extra}));
      end
      decide = {ready, grant};
    end
  endfunction

  // Answer each requester one cycle after it is taken
  genvar requester;
  generate
    for (requester = 0; requester < REQUESTERS; requester = requester + 1) begin : g_req
      reg grant_valid_reg;
      reg grant_reg;

      wire [CB_W-1:0] cb = pool_req_tag[requester*TAG_W+:CB_W];
      wire [TB_ADDR_W-1:0] tb = pool_req_tag[requester*TAG_W+SEQ_LSB+:TB_ADDR_W];
      wire [1:0] answer = decide(
          cb,
          pool_req_iters[requester*ITER_W+:ITER_W],
          tb_pool_en_reg[tb],
          tb_aborted_reg[tb],
          tb_max_reg[tb],
          tb_cap_reg[tb],
          tb_next_reg[tb],
          tb_balance_reg[tb]
      );

      assign pool_req_ready[requester] = pool_req_valid[requester] && answer[1] && !grant_valid_reg;
      assign pool_grant_valid[requester] = grant_valid_reg;
      assign pool_grant[requester] = grant_reg;

      always @(posedge clk) begin
        if (!rst_n) begin
          grant_valid_reg <= 1'b0;
          grant_reg       <= 1'b0;
        end else begin
          grant_valid_reg <= pool_req_ready[requester];
          grant_reg       <= pool_req_ready[requester] && answer[0];
        end
      end
    end
  endgenerate

  // Give each finish event its own free entry, in requester order
  reg [PEND_DEPTH-1:0] free_mask;
  reg [PEND_DEPTH-1:0] ready_mask;
  reg [PEND_DEPTH-1:0] absorb_pick;
  reg [REQUESTERS*PEND_DEPTH-1:0] fill_pick;
  reg [PEND_DEPTH*RANK_W-1:0] free_rank;
  reg [REQUESTERS*RANK_W-1:0] done_rank;
  reg [RANK_W-1:0] free_count;
  reg [RANK_W-1:0] done_count;
  integer entry;
  integer event_index;
  always @* begin
    absorb_pick = {PEND_DEPTH{1'b0}};
    free_count  = {RANK_W{1'b0}};
    done_count  = {RANK_W{1'b0}};
    for (entry = 0; entry < PEND_DEPTH; entry = entry + 1) begin
      free_mask[entry] = !pend_valid_reg[entry];
      ready_mask[entry] = pend_valid_reg[entry] && (tb_next_reg[pend_tb_reg[entry]] == {1'b0, pend_cb_reg[entry]});
      free_rank[entry*RANK_W+:RANK_W] = free_count;
      free_count = free_count + {{(RANK_W - 1) {1'b0}}, free_mask[entry]};
    end
    for (event_index = 0; event_index < REQUESTERS; event_index = event_index + 1) begin
      done_rank[event_index*RANK_W+:RANK_W] = done_count;
      done_count = done_count + {{(RANK_W - 1) {1'b0}}, done_valid[event_index]};
    end
    for (event_index = 0; event_index < REQUESTERS; event_index = event_index + 1) begin
      for (entry = 0; entry < PEND_DEPTH; entry = entry + 1) begin
        fill_pick[event_index*PEND_DEPTH+entry] = done_valid[event_index] && free_mask[entry] &&
            (free_rank[entry*RANK_W+:RANK_W] == done_rank[event_index*RANK_W+:RANK_W]);
      end
    end
    for (entry = PEND_DEPTH - 1; entry >= 0; entry = entry - 1) begin
      if (ready_mask[entry]) begin
        absorb_pick = {PEND_DEPTH{1'b0}};
        absorb_pick[entry] = 1'b1;
      end
    end
  end

  // Overflow is reported by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire pend_overflow = (done_count > free_count);
  /* verilator lint_on UNUSEDSIGNAL */

  // Absorbed code block
  integer index;
  reg absorb_valid;
  reg [TB_ADDR_W-1:0] absorb_tb;
  reg [ITER_W-1:0] absorb_iters;
  always @* begin
    absorb_valid = 1'b0;
    absorb_tb    = {TB_ADDR_W{1'b0}};
    absorb_iters = {ITER_W{1'b0}};
    for (index = 0; index < PEND_DEPTH; index = index + 1) begin
      if (absorb_pick[index]) begin
        absorb_valid = 1'b1;
        absorb_tb    = pend_tb_reg[index];
        absorb_iters = pend_iters_reg[index];
      end
    end
  end

  integer slot;

  wire signed [BAL_W-1:0] absorb_gain = $signed(
      {{(BAL_W - ITER_W) {1'b0}}, tb_max_reg[absorb_tb]}
  ) - $signed(
      {{(BAL_W - ITER_W) {1'b0}}, absorb_iters}
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      for (slot = 0; slot < PEND_DEPTH; slot = slot + 1) begin
        pend_valid_reg[slot] <= 1'b0;
        pend_tb_reg[slot]    <= {TB_ADDR_W{1'b0}};
        pend_cb_reg[slot]    <= {CB_W{1'b0}};
        pend_iters_reg[slot] <= {ITER_W{1'b0}};
      end
    end else begin
      for (slot = 0; slot < PEND_DEPTH; slot = slot + 1) begin
        if (absorb_pick[slot]) pend_valid_reg[slot] <= 1'b0;
        for (event_index = 0; event_index < REQUESTERS; event_index = event_index + 1) begin
          if (fill_pick[event_index*PEND_DEPTH+slot]) begin
            pend_valid_reg[slot] <= 1'b1;
            pend_tb_reg[slot]    <= done_tag[event_index*TAG_W+SEQ_LSB+:TB_ADDR_W];
            pend_cb_reg[slot]    <= done_tag[event_index*TAG_W+:CB_W];
            pend_iters_reg[slot] <= done_iters[event_index*ITER_W+:ITER_W];
          end
        end
      end
    end
  end

  // TB table
  integer tb;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (tb = 0; tb < TB_DEPTH; tb = tb + 1) begin
        tb_ring_reg[tb]    <= {RING_W{1'b0}};
        tb_max_reg[tb]     <= {ITER_W{1'b0}};
        tb_cap_reg[tb]     <= {ITER_W{1'b0}};
        tb_pool_en_reg[tb] <= 1'b0;
        tb_aborted_reg[tb] <= 1'b0;
        tb_next_reg[tb]    <= {NEXT_W{1'b0}};
        tb_balance_reg[tb] <= {BAL_W{1'b0}};
      end
    end else begin
      if (absorb_valid) begin
        tb_next_reg[absorb_tb]    <= tb_next_reg[absorb_tb] + 1'b1;
        tb_balance_reg[absorb_tb] <= tb_balance_reg[absorb_tb] + absorb_gain;
      end
      if (abort_valid) begin
        for (tb = 0; tb < TB_DEPTH; tb = tb + 1) begin
          if (tb_ring_reg[tb] == abort_ring) tb_aborted_reg[tb] <= 1'b1;
        end
      end
      if (s_job_valid) begin
        tb_ring_reg[s_job_seq[TB_ADDR_W-1:0]]    <= s_job_ring;
        tb_max_reg[s_job_seq[TB_ADDR_W-1:0]]     <= s_job_max_iter;
        tb_cap_reg[s_job_seq[TB_ADDR_W-1:0]]     <= s_job_iter_cap;
        tb_pool_en_reg[s_job_seq[TB_ADDR_W-1:0]] <= s_job_pool_en;
        tb_aborted_reg[s_job_seq[TB_ADDR_W-1:0]] <= 1'b0;
        tb_next_reg[s_job_seq[TB_ADDR_W-1:0]]    <= {NEXT_W{1'b0}};
        tb_balance_reg[s_job_seq[TB_ADDR_W-1:0]] <= {BAL_W{1'b0}};
      end
    end
  end

endmodule
