// Register file checker

`include "nrv_defs.vh"

module nrv_regfile_sva #(
    parameter INLINE = 0
) (
    input logic                      clk,
    input logic                      rst_n,
    input logic                      do_write,
    input logic [              11:2] aw_addr,
    input logic [              31:0] w_data,
    input logic [               3:0] w_strb,
    input logic                      s_axil_bvalid,
    input logic                      s_axil_bready,
    input logic [               1:0] s_axil_bresp,
    input logic                      s_axil_arvalid,
    input logic                      s_axil_arready,
    input logic [              11:2] s_axil_araddr,
    input logic                      s_axil_rvalid,
    input logic [              31:0] s_axil_rdata,
    input logic [              15:0] ring_state,
    input logic [               7:0] ring_busy,
    input logic [               7:0] ring_type,
    input logic [               7:0] ring_enable,
    input logic [               7:0] ring_ctrl_write,
    input logic [               7:0] ring_abort,
    input logic [               4:0] cmd_count,
    input logic                      cmd_push,
    input logic                      cmd_take,
    input logic                      stat_job_valid,
    input logic                      dec_queued,
    input logic                      dec_path_idle,
    input logic [`NRV_ADJ_BG1_W-1:0] offset_adj_bg1,
    input logic [`NRV_ADJ_BG2_W-1:0] offset_adj_bg2,
    input logic [               1:0] min1_corr_en
);

  localparam WORDS = `NRV_ADJ_WORDS;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [11:0] DEC_STATUS = `NRV_REG_DEC_STATUS;
  localparam logic [11:0] DEC_CTRL = `NRV_REG_DEC_CTRL;
  localparam logic [11:0] BG1_BASE = `NRV_REG_OFFSET_BG1;
  localparam logic [11:0] BG2_BASE = `NRV_REG_OFFSET_BG2;

  // Decode path holding a job, as the specification defines it
  logic [5:0] taken_open;
  logic       holds;

  always_ff @(posedge clk) begin
    if (!rst_n) taken_open <= '0;
    else if (INLINE != 0) taken_open <= taken_open + 6'(cmd_take) - 6'(stat_job_valid);
  end

  always_comb begin
    holds = dec_queued || !dec_path_idle;
    if (INLINE == 0) begin
      for (int r = 0; r < 8; r++) begin
        if (!ring_type[r] && (ring_state[2*r+:2] == 2'd1 || ring_busy[r] ||
                              (ring_ctrl_write[r] && ring_enable[r] && !ring_abort[r])))
          holds = 1'b1;
      end
    end else begin
      if (cmd_count != '0 || cmd_push || taken_open != '0) holds = 1'b1;
    end
  end

  // Table word of an address, or none
  function automatic logic [3:0] table_of(input logic [11:2] addr);
    logic [11:0] word;
    word = {addr, 2'b00};
    if (word >= BG1_BASE && word < BG1_BASE + 12'(4 * WORDS))
      return {1'b1, 3'((word - BG1_BASE) >> 2)};
    if (word >= BG2_BASE && word < BG2_BASE + 12'(4 * WORDS))
      return {1'b1, 3'((word - BG2_BASE) >> 2)};
    return 4'd0;
  endfunction

  // Shadow tables and DEC_CTRL written under the strobes, entries past the last row left out
  logic [`NRV_ADJ_BG1_W-1:0] shadow_bg1;
  logic [`NRV_ADJ_BG2_W-1:0] shadow_bg2;
  logic [               1:0] shadow_corr;

  wire  [               3:0] wr_table = table_of(aw_addr);
  wire                       wr_bg2 = (aw_addr >= BG2_BASE[11:2]);
  wire                       table_write = do_write && wr_table[3];
  wire                       corr_write = do_write && (aw_addr == DEC_CTRL[11:2]);
  wire                       accepted = table_write && !holds;
  wire                       corr_accepted = corr_write && !holds;
  wire                       refused = (table_write || corr_write) && holds;

  always_ff @(posedge clk) begin
    if (!rst_n) shadow_corr <= 2'b11;
    else if (corr_accepted && w_strb[0]) shadow_corr <= w_data[1:0];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      shadow_bg1 <= '0;
      shadow_bg2 <= '0;
    end else if (accepted) begin
      for (int k = 0; k < 8; k++) begin
        int row;
        row = 8 * wr_table[2:0] + k;
        if (w_strb[k/2]) begin
          if (!wr_bg2 && row < `NRV_BG1_ROWS) shadow_bg1[4*row+:4] <= w_data[4*k+:4];
          if (wr_bg2 && row < `NRV_BG2_ROWS) shadow_bg2[4*row+:4] <= w_data[4*k+:4];
        end
      end
    end
  end

  function automatic logic [31:0] shadow_word(input logic bg2, input logic [2:0] word);
    logic [32*WORDS-1:0] padded;
    padded = bg2 ? (32 * WORDS)'(shadow_bg2) : (32 * WORDS)'(shadow_bg1);
    return padded[32*word+:32];
  endfunction

  // Refused writes answer SLVERR and change nothing, every other write answers OKAY
  a_refused_slverr :
  assert property (@(posedge clk) disable iff (!rst_n) refused |=> s_axil_bvalid && s_axil_bresp == SLVERR);
  a_refused_unchanged :
  assert property (@(posedge clk) disable iff (!rst_n) refused |=> $stable(
      offset_adj_bg1
  ) && $stable(
      offset_adj_bg2
  ) && $stable(
      min1_corr_en
  ));
  a_other_okay :
  assert property (@(posedge clk) disable iff (!rst_n)
      do_write && !refused |=> s_axil_bvalid && s_axil_bresp == OKAY);
  a_bresp_held :
  assert property (@(posedge clk) disable iff (!rst_n) s_axil_bvalid && !s_axil_bready |=> $stable(
      s_axil_bresp
  ));

  // Tables change only through an accepted write, to the value written
  a_change_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) !accepted |=> $stable(
      offset_adj_bg1
  ) && $stable(
      offset_adj_bg2
  ));
  a_tables_match :
  assert property (@(posedge clk) disable iff (!rst_n)
      offset_adj_bg1 == shadow_bg1 && offset_adj_bg2 == shadow_bg2);

  // DEC_CTRL changes only through an accepted write, to the value written
  a_corr_change_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) !corr_accepted |=> $stable(min1_corr_en));
  a_corr_match :
  assert property (@(posedge clk) disable iff (!rst_n) min1_corr_en == shadow_corr);

  // DEC_STATUS, DEC_CTRL and table words read back from the state of the read cycle
  logic        read_checked;
  logic [31:0] read_expect;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_checked <= 1'b0;
    end else if (s_axil_arvalid && s_axil_arready) begin
      read_checked <= 1'b0;
      if (s_axil_araddr == DEC_STATUS[11:2]) begin
        read_checked <= 1'b1;
        read_expect  <= {31'd0, !holds};
      end else if (s_axil_araddr == DEC_CTRL[11:2]) begin
        read_checked <= 1'b1;
        read_expect  <= {30'd0, shadow_corr};
      end else if (table_of(s_axil_araddr) != 4'd0) begin
        read_checked <= 1'b1;
        read_expect  <= shadow_word(s_axil_araddr >= BG2_BASE[11:2], table_of(s_axil_araddr) [2:0]);
      end
    end
  end

  a_read_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_axil_rvalid && read_checked |-> s_axil_rdata == read_expect);

  // The decision in the cycle of a write sees the write before it, which is at least two cycles back
  a_write_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) do_write |=> !do_write);

  // Occupancy counts stay in range
  a_taken_bound :
  assert property (@(posedge clk) disable iff (!rst_n) taken_open <= 6'd32);

  // Known control after reset
  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {s_axil_bvalid, s_axil_bresp, offset_adj_bg1, offset_adj_bg2, min1_corr_en}
  ));

endmodule

bind nrv_regfile nrv_regfile_sva #(
    .INLINE(INLINE)
) u_regfile_sva (
    .clk            (clk),
    .rst_n          (rst_n),
    .do_write       (do_write),
    .aw_addr        (aw_addr_reg[11:2]),
    .w_data         (w_data_reg),
    .w_strb         (w_strb_reg),
    .s_axil_bvalid  (s_axil_bvalid),
    .s_axil_bready  (s_axil_bready),
    .s_axil_bresp   (s_axil_bresp),
    .s_axil_arvalid (s_axil_arvalid),
    .s_axil_arready (s_axil_arready),
    .s_axil_araddr  (s_axil_araddr[11:2]),
    .s_axil_rvalid  (s_axil_rvalid),
    .s_axil_rdata   (s_axil_rdata),
    .ring_state     (ring_state),
    .ring_busy      (ring_busy),
    .ring_type      (ring_type),
    .ring_enable    (ring_enable),
    .ring_ctrl_write(ring_ctrl_write),
    .ring_abort     (ring_abort),
    .cmd_count      (cmd_status[4:0]),
    .cmd_push       (cmd_push),
    .cmd_take       (cmd_take),
    .stat_job_valid (stat_job_valid),
    .dec_queued     (dec_queued),
    .dec_path_idle  (dec_path_idle),
    .offset_adj_bg1 (offset_adj_bg1),
    .offset_adj_bg2 (offset_adj_bg2),
    .min1_corr_en   (min1_corr_en)
);
