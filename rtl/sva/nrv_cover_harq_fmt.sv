// HARQ format cover points

`include "nrv_defs.vh"

module nrv_cover_harq_fmt (
    input logic                       clk,
    input logic                       rst_n,
    input logic                       abort_valid,
    input logic                       pass_done,
    input logic                       pass_fetch,
    input logic                       pass_harq_en,
    input logic [`NRV_HARQ_FMT_W-1:0] pass_fmt,
    input logic                       fetch_req_valid,
    input logic                       fetch_req_ready,
    input logic [`NRV_HARQ_FMT_W-1:0] fetch_req_fmt,
    input logic                       fetch_beat_valid,
    input logic                       fetch_beat_ready,
    input logic                       fetch_grp_valid,
    input logic                       fetch_grp_ready,
    input logic                       fetch_grp_last,
    input logic                       write_req_valid,
    input logic                       write_req_ready,
    input logic [`NRV_HARQ_FMT_W-1:0] write_req_fmt,
    input logic                       write_grp_valid,
    input logic                       write_grp_ready,
    input logic                       write_grp_last
);

  localparam FMT_W = `NRV_HARQ_FMT_W;

  // Entry bits of a format, in 64-bit units of a group
  function automatic logic [3:0] group_units(logic [FMT_W-1:0] fmt);
    case (fmt)
      `NRV_HARQ_FMT_5: group_units = 4'd5;
      `NRV_HARQ_FMT_4: group_units = 4'd4;
      default: group_units = 4'd8;
    endcase
  endfunction

  // The same modulo one 512-bit beat
  function automatic logic [2:0] beat_residue(logic [FMT_W-1:0] fmt);
    case (fmt)
      `NRV_HARQ_FMT_5: beat_residue = 3'd5;
      `NRV_HARQ_FMT_4: beat_residue = 3'd4;
      default: beat_residue = 3'd0;
    endcase
  endfunction

  // Code blocks with fetch and write-back in each format
  cover_harq_fmt8_block :
  cover property (@(posedge clk) disable iff (!rst_n)
      pass_done && pass_harq_en && pass_fetch && pass_fmt == `NRV_HARQ_FMT_8);
  cover_harq_fmt5_block :
  cover property (@(posedge clk) disable iff (!rst_n)
      pass_done && pass_harq_en && pass_fetch && pass_fmt == `NRV_HARQ_FMT_5);
  cover_harq_fmt4_block :
  cover property (@(posedge clk) disable iff (!rst_n)
      pass_done && pass_harq_en && pass_fetch && pass_fmt == `NRV_HARQ_FMT_4);

  // Track the bits that the expander holds. A fetch is requested only after the
  // previous one has given its last group, so one format register is enough.
  logic [FMT_W-1:0] expand_fmt_reg;
  logic [9:0] expand_level_reg;

  wire fetch_beat = fetch_beat_valid && fetch_beat_ready;
  wire fetch_grp = fetch_grp_valid && fetch_grp_ready;
  wire [9:0] expand_in = fetch_beat ? 10'd8 : 10'd0;
  wire [9:0] expand_out = fetch_grp ? {6'd0, group_units(expand_fmt_reg)} : 10'd0;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expand_fmt_reg   <= `NRV_HARQ_FMT_8;
      expand_level_reg <= 10'd0;
    end else begin
      if (fetch_req_valid && fetch_req_ready) expand_fmt_reg <= fetch_req_fmt;
      if (fetch_grp && fetch_grp_last) expand_level_reg <= 10'd0;
      else expand_level_reg <= expand_level_reg + expand_in - expand_out;
    end
  end

  // Track the part of a beat that the compressor holds. Groups can be offered
  // before their request, so the format comes from the pass until the request
  // is queued.
  logic [FMT_W-1:0] write_fmt_reg[0:3];
  logic [2:0] write_head_reg;
  logic [2:0] write_tail_reg;
  logic [2:0] compress_residue_reg;

  wire write_queued = (write_head_reg != write_tail_reg);
  wire [FMT_W-1:0] write_fmt = write_queued ? write_fmt_reg[write_head_reg[1:0]] : pass_fmt;
  wire write_grp = write_grp_valid && write_grp_ready;
  wire [2:0] write_units = beat_residue(write_fmt);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_head_reg       <= 3'd0;
      write_tail_reg       <= 3'd0;
      compress_residue_reg <= 3'd0;
    end else begin
      if (write_req_valid && write_req_ready) begin
        write_fmt_reg[write_tail_reg[1:0]] <= write_req_fmt;
        write_tail_reg <= write_tail_reg + 3'd1;
      end
      if (write_grp && write_grp_last) begin
        if (write_queued) write_head_reg <= write_head_reg + 3'd1;
        compress_residue_reg <= 3'd0;
      end else if (write_grp) begin
        compress_residue_reg <= compress_residue_reg + write_units;
      end
    end
  end

  // Abort while a gearbox holds part of a compressed transfer
  cover_abort_expand_partial :
  cover property (@(posedge clk) disable iff (!rst_n)
      abort_valid && expand_level_reg != 10'd0 && expand_fmt_reg != `NRV_HARQ_FMT_8);
  cover_abort_compress_partial :
  cover property (@(posedge clk) disable iff (!rst_n) abort_valid && compress_residue_reg != 3'd0);

endmodule

bind nrv_rx_front nrv_cover_harq_fmt u_cover_harq_fmt (
    .clk             (clk),
    .rst_n           (rst_n),
    .abort_valid     (abort_valid),
    .pass_done       (u_harq_combine.run_done),
    .pass_fetch      (u_harq_combine.fetch_reg),
    .pass_harq_en    (u_harq_combine.harq_en_reg),
    .pass_fmt        (u_harq_combine.fmt_reg),
    .fetch_req_valid (fetch_req_valid),
    .fetch_req_ready (fetch_req_ready),
    .fetch_req_fmt   (fetch_req_fmt),
    .fetch_beat_valid(m_harq_rd_valid),
    .fetch_beat_ready(m_harq_rd_ready),
    .fetch_grp_valid (fetch_grp_valid),
    .fetch_grp_ready (fetch_grp_ready),
    .fetch_grp_last  (fetch_grp_last),
    .write_req_valid (write_req_valid),
    .write_req_ready (write_req_ready),
    .write_req_fmt   (write_req_fmt),
    .write_grp_valid (write_grp_valid),
    .write_grp_ready (write_grp_ready),
    .write_grp_last  (write_grp_last)
);
