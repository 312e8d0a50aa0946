// Iteration pool

`include "nrv_defs.vh"

module nrv_iter_pool #(
    parameter TB_DEPTH   = 8,
    parameter TB_ADDR_W  = 3,
    parameter PEND_DEPTH = 4
) (
    input  wire                   clk,
    input  wire                   rst_n,
    // Job start from the dispatcher
    input  wire                   s_job_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [            6:0] s_job_seq,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`NRV_RING_W-1:0] s_job_ring,
    input  wire [`NRV_ITER_W-1:0] s_job_max_iter,
    input  wire [`NRV_ITER_W-1:0] s_job_iter_cap,
    input  wire                   s_job_pool_en,
    input  wire                   abort_valid,
    input  wire [`NRV_RING_W-1:0] abort_ring,
    // Core 0
    input  wire                   pool0_req_valid,
    output wire                   pool0_req_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ `NRV_TAG_W-1:0] pool0_req_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`NRV_ITER_W-1:0] pool0_req_iters,
    output wire                   pool0_grant_valid,
    output wire                   pool0_grant,
    input  wire                   done0_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ `NRV_TAG_W-1:0] done0_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`NRV_ITER_W-1:0] done0_iters,
    // Core 1
    input  wire                   pool1_req_valid,
    output wire                   pool1_req_ready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ `NRV_TAG_W-1:0] pool1_req_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`NRV_ITER_W-1:0] pool1_req_iters,
    output wire                   pool1_grant_valid,
    output wire                   pool1_grant,
    input  wire                   done1_valid,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ `NRV_TAG_W-1:0] done1_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`NRV_ITER_W-1:0] done1_iters
);

  localparam ITER_W = `NRV_ITER_W;
  localparam RING_W = `NRV_RING_W;
  localparam CB_W = 6;
  localparam NEXT_W = 7;
  localparam BAL_W = 13;
  localparam SEQ_LSB = 6;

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

  reg grant0_valid_reg;
  reg grant0_reg;
  reg grant1_valid_reg;
  reg grant1_reg;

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

  wire [TB_ADDR_W-1:0] req0_tb = pool0_req_tag[SEQ_LSB+:TB_ADDR_W];
  wire [TB_ADDR_W-1:0] req1_tb = pool1_req_tag[SEQ_LSB+:TB_ADDR_W];
  wire [1:0] answer0 = decide(
      pool0_req_tag[CB_W-1:0],
      pool0_req_iters,
      tb_pool_en_reg[req0_tb],
      tb_aborted_reg[req0_tb],
      tb_max_reg[req0_tb],
      tb_cap_reg[req0_tb],
      tb_next_reg[req0_tb],
      tb_balance_reg[req0_tb]
  );
  wire [1:0] answer1 = decide(
      pool1_req_tag[CB_W-1:0],
      pool1_req_iters,
      tb_pool_en_reg[req1_tb],
      tb_aborted_reg[req1_tb],
      tb_max_reg[req1_tb],
      tb_cap_reg[req1_tb],
      tb_next_reg[req1_tb],
      tb_balance_reg[req1_tb]
  );

  assign pool0_req_ready = pool0_req_valid && answer0[1] && !grant0_valid_reg;
  assign pool1_req_ready = pool1_req_valid && answer1[1] && !grant1_valid_reg;
  assign pool0_grant_valid = grant0_valid_reg;
  assign pool0_grant = grant0_reg;
  assign pool1_grant_valid = grant1_valid_reg;
  assign pool1_grant = grant1_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      grant0_valid_reg <= 1'b0;
      grant0_reg       <= 1'b0;
      grant1_valid_reg <= 1'b0;
      grant1_reg       <= 1'b0;
    end else begin
      grant0_valid_reg <= pool0_req_ready;
      grant0_reg       <= pool0_req_ready && answer0[0];
      grant1_valid_reg <= pool1_req_ready;
      grant1_reg       <= pool1_req_ready && answer1[0];
    end
  end

  // Pick free slots for the finish events
  reg [PEND_DEPTH-1:0] free_mask;
  reg [PEND_DEPTH-1:0] first_free;
  reg [PEND_DEPTH-1:0] second_free;
  reg [PEND_DEPTH-1:0] ready_mask;
  reg [PEND_DEPTH-1:0] absorb_pick;
  integer entry;
  always @* begin
    first_free  = {PEND_DEPTH{1'b0}};
    second_free = {PEND_DEPTH{1'b0}};
    absorb_pick = {PEND_DEPTH{1'b0}};
    for (entry = 0; entry < PEND_DEPTH; entry = entry + 1) begin
      free_mask[entry]  = !pend_valid_reg[entry];
      ready_mask[entry] = pend_valid_reg[entry] && (tb_next_reg[pend_tb_reg[entry]] == {1'b0, pend_cb_reg[entry]});
    end
    for (entry = PEND_DEPTH - 1; entry >= 0; entry = entry - 1) begin
      if (free_mask[entry]) begin
        second_free = first_free;
        first_free = {PEND_DEPTH{1'b0}};
        first_free[entry] = 1'b1;
      end
      if (ready_mask[entry]) begin
        absorb_pick = {PEND_DEPTH{1'b0}};
        absorb_pick[entry] = 1'b1;
      end
    end
  end

  // Slots for core 0 and core 1 this cycle
  wire [PEND_DEPTH-1:0] slot0 = done0_valid ? first_free : {PEND_DEPTH{1'b0}};
  wire [PEND_DEPTH-1:0] slot1 = done1_valid ? (done0_valid ? second_free : first_free) : {PEND_DEPTH{1'b0}};
  wire free_count_ok = done1_valid && done0_valid ? (second_free != {PEND_DEPTH{1'b0}}) :
                       (done0_valid || done1_valid) ? (first_free != {PEND_DEPTH{1'b0}}) : 1'b1;

  // Overflow is reported by the checker
  /* verilator lint_off UNUSEDSIGNAL */
  wire pend_overflow = !free_count_ok;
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
        if (slot0[slot]) begin
          pend_valid_reg[slot] <= 1'b1;
          pend_tb_reg[slot]    <= done0_tag[SEQ_LSB+:TB_ADDR_W];
          pend_cb_reg[slot]    <= done0_tag[CB_W-1:0];
          pend_iters_reg[slot] <= done0_iters;
        end
        if (slot1[slot]) begin
          pend_valid_reg[slot] <= 1'b1;
          pend_tb_reg[slot]    <= done1_tag[SEQ_LSB+:TB_ADDR_W];
          pend_cb_reg[slot]    <= done1_tag[CB_W-1:0];
          pend_iters_reg[slot] <= done1_iters;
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
