// Command FIFO checker

`include "nrv_defs.vh"

module nrv_cmd_fifo_sva #(
    parameter DEPTH  = 16,
    parameter ADDR_W = 4
) (
    input logic                   clk,
    input logic                   rst_n,
    input logic                   push,
    input logic [`NRV_DESC_W-1:0] push_desc,
    input logic                   ctrl_abort,
    input logic                   ctrl_flush,
    input logic                   drop,
    input logic [           31:0] status,
    input logic                   m_valid,
    input logic                   m_ready,
    input logic [`NRV_DESC_W-1:0] m_data,
    input logic                   m_cancel,
    input logic                   m_cancel_abort,
    input logic [       ADDR_W:0] count
);

  localparam [ADDR_W:0] FULL = DEPTH[ADDR_W:0];
  localparam STALL_LIMIT = 3;

  // Shadow queue written from the specification
  logic [`NRV_DESC_W-1:0] shadow_desc              [0:DEPTH-1];
  logic                   shadow_flush             [0:DEPTH-1];
  logic                   shadow_abort             [0:DEPTH-1];
  logic [     ADDR_W-1:0] head;
  logic [     ADDR_W-1:0] tail;
  logic [       ADDR_W:0] held;
  logic [            2:0] stall;

  wire                    pop = m_valid && m_ready;
  wire                    full = (held == FULL);
  wire                    accept = push && !full;

  // Mark the commands held after this cycle's pop, then append the push
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head  <= '0;
      tail  <= '0;
      held  <= '0;
      stall <= '0;
    end else begin
      for (int k = 0; k < DEPTH; k++) begin
        logic [ADDR_W-1:0] offset;
        offset = ADDR_W'(k) - head;
        if ((ADDR_W + 1)'(offset) >= (ADDR_W + 1)'(pop) && (ADDR_W + 1)'(offset) < held) begin
          if (ctrl_abort) shadow_abort[k] <= 1'b1;
          if (ctrl_flush) shadow_flush[k] <= 1'b1;
        end
      end
      if (accept) begin
        shadow_desc[tail]  <= push_desc;
        shadow_flush[tail] <= 1'b0;
        shadow_abort[tail] <= 1'b0;
        tail               <= tail + 1'b1;
      end
      if (pop) head <= head + 1'b1;
      held  <= held + (ADDR_W + 1)'(accept) - (ADDR_W + 1)'(pop);
      stall <= (held != '0 && !m_valid) ? stall + 1'b1 : '0;
    end
  end

  // Occupancy and CMD_STATUS
  a_count_bound :
  assert property (@(posedge clk) disable iff (!rst_n) count <= FULL);
  a_count_matches :
  assert property (@(posedge clk) disable iff (!rst_n) count == held);
  a_status_count :
  assert property (@(posedge clk) disable iff (!rst_n) status[4:0] == 5'(held));
  a_status_full :
  assert property (@(posedge clk) disable iff (!rst_n) status[8] == full);
  a_status_reserved :
  assert property (@(posedge clk) disable iff (!rst_n) status[31:9] == '0 && status[7:5] == '0);

  // A push on a full FIFO is dropped and flagged
  a_drop_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) drop == (push && full));
  a_drop_not_stored :
  assert property (@(posedge clk) disable iff (!rst_n) push && full && !pop |=> count == $past(
      count
  ));

  // No pop from an empty FIFO, and a queued command is presented soon
  a_no_pop_empty :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> held != '0);
  a_presented :
  assert property (@(posedge clk) disable iff (!rst_n) stall <= STALL_LIMIT);

  // Commands leave in push order with their cancel marks
  a_order :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> m_data == shadow_desc[head]);
  a_cancel :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid |-> m_cancel == (shadow_flush[head] || shadow_abort[head]));
  a_cancel_abort :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> m_cancel_abort == shadow_abort[head]);

  // The head and its marks hold until taken, and a mark is never withdrawn
  a_head_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready |=> m_valid && $stable(
      m_data
  ));
  a_cancel_kept :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid && !m_ready && m_cancel |=> m_cancel);
  a_abort_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid && !m_ready && m_cancel_abort |=> m_cancel_abort);

  // Known control after reset
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {m_valid, m_cancel, m_cancel_abort, drop, status}
  ));

endmodule

bind nrv_cmd_fifo nrv_cmd_fifo_sva #(
    .DEPTH (DEPTH),
    .ADDR_W(ADDR_W)
) u_cmd_fifo_sva (
    .clk           (clk),
    .rst_n         (rst_n),
    .push          (push),
    .push_desc     (push_desc),
    .ctrl_abort    (ctrl_abort),
    .ctrl_flush    (ctrl_flush),
    .drop          (drop),
    .status        (status),
    .m_valid       (m_valid),
    .m_ready       (m_ready),
    .m_data        (m_data),
    .m_cancel      (m_cancel),
    .m_cancel_abort(m_cancel_abort),
    .count         (count_reg)
);
