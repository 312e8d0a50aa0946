// Register file

`include "nrv_defs.vh"

module nrv_regfile #(
    parameter LANES   = `NRV_LANES,
    parameter ENCODER = 1,
    parameter INLINE  = 0
) (
    input wire clk,
    input wire rst_n,

    // AXI4-Lite subordinate
    input  wire        s_axil_awvalid,
    output wire        s_axil_awready,
    // Address bits 1:0 and the protection fields are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [11:0] s_axil_awaddr,
    input  wire [ 2:0] s_axil_awprot,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire        s_axil_wvalid,
    output wire        s_axil_wready,
    input  wire [31:0] s_axil_wdata,
    input  wire [ 3:0] s_axil_wstrb,
    output wire        s_axil_bvalid,
    input  wire        s_axil_bready,
    output wire [ 1:0] s_axil_bresp,
    input  wire        s_axil_arvalid,
    output wire        s_axil_arready,
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [11:0] s_axil_araddr,
    input  wire [ 2:0] s_axil_arprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire        s_axil_rvalid,
    input  wire        s_axil_rready,
    output wire [31:0] s_axil_rdata,
    output wire [ 1:0] s_axil_rresp,

    // Ring configuration
    output wire [8*64-1:0] ring_desc_base,
    output wire [ 8*4-1:0] ring_size,
    output wire [8*16-1:0] ring_head,
    output wire [8*64-1:0] ring_cpl_base,
    output wire [8*16-1:0] ring_cpl_tail,
    output wire [     7:0] ring_enable,
    output wire [     7:0] ring_type,
    output wire [ 8*3-1:0] ring_prio,
    output reg  [     7:0] ring_ctrl_write,
    output reg  [     7:0] ring_abort,
    output reg  [     7:0] ring_flush,

    // Ring state
    input wire [8*16-1:0] ring_tail,
    input wire [8*16-1:0] ring_cpl_head,
    input wire [ 8*2-1:0] ring_state,
    input wire [     7:0] ring_busy,
    input wire [ 8*4-1:0] ring_err_cause,
    input wire [8*16-1:0] ring_err_slot,
    input wire [ 8*2-1:0] ring_err_info,

    // Interrupt sources and statistics
    input  wire                       irq_cpl_set,
    input  wire [                2:0] irq_cpl_ring,
    input  wire [                7:0] irq_err_set,
    input  wire                       irq_cmd_drop,
    input  wire                       stat_job_valid,
    input  wire                       stat_job_err,
    input  wire                       stat_cb_valid,
    input  wire                       stat_cb_good,
    input  wire [    `NRV_ITER_W-1:0] stat_cb_iters,
    input  wire [`NRV_SKIP_CNT_W-1:0] stat_cb_skipped,
    input  wire [                1:0] stat_left_out,
    output wire                       irq,

    // Inline command registers
    output wire [511:0] cmd_desc,
    output reg          cmd_push,
    output reg          cmd_abort,
    output reg          cmd_flush,
    input  wire [ 31:0] cmd_status,
    input  wire         cmd_take,

    // Decode path occupancy, the offset tables and the min1 correction
    input  wire                      dec_queued,
    input  wire                      dec_path_idle,
    output wire [`NRV_ADJ_BG1_W-1:0] offset_adj_bg1,
    output wire [`NRV_ADJ_BG2_W-1:0] offset_adj_bg2,
    output wire [               1:0] min1_corr_en
);

  localparam RINGS = 8;
  localparam [3:0] CAPS_RINGS = (INLINE != 0) ? 4'd0 : 4'd8;
  localparam [31:0] CAPS_VALUE = {4'd0, CAPS_RINGS, 6'd0, INLINE[0], ENCODER[0], 7'd0, LANES[8:0]};
  localparam IRQ_W = 17;
  localparam [11:0] RING_END = `NRV_REG_RING_BASE + 8 * `NRV_REG_RING_STRIDE;
  localparam [11:0] CMD_END = `NRV_REG_CMD_BASE + 12'h040;
  localparam ADJ_W = `NRV_ADJ_W;
  localparam ADJ_WORDS = `NRV_ADJ_WORDS;
  localparam BG1_ROWS = `NRV_BG1_ROWS;
  localparam BG2_ROWS = `NRV_BG2_ROWS;
  localparam OPEN_W = 6;
  localparam [1:0] RESP_OKAY = 2'b00;
  localparam [1:0] RESP_SLVERR = 2'b10;
  localparam [1:0] RING_RUNNING = 2'd1;
  localparam [2:0] ADJ_LAST_WORD = ADJ_WORDS - 1;
  localparam [11:0] ADJ_BG1_BASE = `NRV_REG_OFFSET_BG1;
  localparam [11:0] ADJ_BG2_BASE = `NRV_REG_OFFSET_BG2;
  localparam [1:0] CORR_RESET = 2'b11;

  // Merge a write under its byte strobes
  function [31:0] merge;
    input [31:0] old;
    input [31:0] data;
    input [3:0] strb;
    integer b;
    begin
      for (b = 0; b < 4; b = b + 1) merge[8*b+:8] = strb[b] ? data[8*b+:8] : old[8*b+:8];
    end
  endfunction

  // Keep ports closed until the first clock after reset
  reg run_reg;

  always @(posedge clk) begin
    if (!rst_n) run_reg <= 1'b0;
    else run_reg <= 1'b1;
  end

  // Write address and data are taken independently
  reg         aw_held_reg;
  reg  [11:0] aw_addr_reg;
  reg         w_held_reg;
  reg  [31:0] w_data_reg;
  reg  [ 3:0] w_strb_reg;
  reg         b_valid_reg;
  reg  [ 1:0] b_resp_reg;

  wire        do_write = aw_held_reg && w_held_reg && (!b_valid_reg || s_axil_bready);

  assign s_axil_awready = run_reg && !aw_held_reg;
  assign s_axil_wready  = run_reg && !w_held_reg;
  assign s_axil_bvalid  = b_valid_reg;
  assign s_axil_bresp   = b_resp_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      aw_held_reg <= 1'b0;
      w_held_reg  <= 1'b0;
      b_valid_reg <= 1'b0;
    end else begin
      if (s_axil_awvalid && s_axil_awready) aw_held_reg <= 1'b1;
      else if (do_write) aw_held_reg <= 1'b0;
      if (s_axil_wvalid && s_axil_wready) w_held_reg <= 1'b1;
      else if (do_write) w_held_reg <= 1'b0;
      if (do_write) b_valid_reg <= 1'b1;
      else if (s_axil_bready) b_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (s_axil_awvalid && s_axil_awready) aw_addr_reg <= {s_axil_awaddr[11:2], 2'b00};
    if (s_axil_wvalid && s_axil_wready) begin
      w_data_reg <= s_axil_wdata;
      w_strb_reg <= s_axil_wstrb;
    end
  end

  // Decode the write
  wire wr_ring_hit = (aw_addr_reg >= `NRV_REG_RING_BASE) && (aw_addr_reg < RING_END);
  // Ring n sits at 0x100 + 0x40 n, so bits 8:6 carry n + 4
  wire [2:0] wr_ring = aw_addr_reg[8:6] - 3'd4;
  wire [5:0] wr_ring_offset = aw_addr_reg[5:0];
  wire wr_cmd_hit = (INLINE != 0) && (aw_addr_reg >= `NRV_REG_CMD_BASE) && (aw_addr_reg < CMD_END);

  // Global registers
  reg [IRQ_W-1:0] irq_status_reg;
  reg [IRQ_W-1:0] irq_enable_reg;
  reg [31:0] stat_jobs_reg;
  reg [31:0] stat_cbs_reg;
  reg [31:0] stat_cb_fail_reg;
  reg [31:0] stat_iters_reg;
  reg [31:0] stat_errors_reg;
  reg [31:0] stat_skipped_reg;
  reg [31:0] stat_left_out_reg;

  wire [1:0] left_out_count = {1'b0, stat_left_out[0]} + {1'b0, stat_left_out[1]};

  wire [IRQ_W-1:0] irq_set = {
    irq_cmd_drop, irq_err_set, irq_cpl_set ? (8'd1 << irq_cpl_ring) : 8'd0
  };
  // Only the implemented interrupt bits are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] irq_clear = do_write && (aw_addr_reg == `NRV_REG_IRQ_STATUS) ? merge(
      32'd0, w_data_reg, w_strb_reg
  ) : 32'd0;
  wire [31:0] irq_enable_value = merge({15'd0, irq_enable_reg}, w_data_reg, w_strb_reg);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) begin
      irq_status_reg    <= {IRQ_W{1'b0}};
      irq_enable_reg    <= {IRQ_W{1'b0}};
      stat_jobs_reg     <= 32'd0;
      stat_cbs_reg      <= 32'd0;
      stat_cb_fail_reg  <= 32'd0;
      stat_iters_reg    <= 32'd0;
      stat_errors_reg   <= 32'd0;
      stat_skipped_reg  <= 32'd0;
      stat_left_out_reg <= 32'd0;
    end else begin
      // A new event wins over a clear in the same cycle
      irq_status_reg <= (irq_status_reg & ~irq_clear[IRQ_W-1:0]) | irq_set;
      if (do_write && (aw_addr_reg == `NRV_REG_IRQ_ENABLE))
        irq_enable_reg <= irq_enable_value[IRQ_W-1:0];
      if (stat_job_valid) stat_jobs_reg <= stat_jobs_reg + 32'd1;
      if (stat_job_valid && stat_job_err) stat_errors_reg <= stat_errors_reg + 32'd1;
      if (stat_cb_valid) begin
        stat_cbs_reg   <= stat_cbs_reg + 32'd1;
        stat_iters_reg <= stat_iters_reg + {{(32 - `NRV_ITER_W) {1'b0}}, stat_cb_iters};
        if (!stat_cb_good) stat_cb_fail_reg <= stat_cb_fail_reg + 32'd1;
        stat_skipped_reg <= stat_skipped_reg + {{(32 - `NRV_SKIP_CNT_W) {1'b0}}, stat_cb_skipped};
      end
      stat_left_out_reg <= stat_left_out_reg + {30'd0, left_out_count};
    end
  end

  assign irq = |(irq_status_reg & irq_enable_reg);

  // Ring registers
  reg     [25:0] desc_lo_reg                                          [0:RINGS-1];
  reg     [31:0] desc_hi_reg                                          [0:RINGS-1];
  reg     [ 3:0] size_reg                                             [0:RINGS-1];
  reg     [15:0] head_reg                                             [0:RINGS-1];
  reg     [25:0] cpl_lo_reg                                           [0:RINGS-1];
  reg     [31:0] cpl_hi_reg                                           [0:RINGS-1];
  reg     [15:0] cpl_tail_reg                                         [0:RINGS-1];
  reg            enable_reg                                           [0:RINGS-1];
  reg            type_reg                                             [0:RINGS-1];
  reg     [ 2:0] prio_reg                                             [0:RINGS-1];

  wire    [31:0] ring_old = ring_word(wr_ring, wr_ring_offset);
  wire    [31:0] ring_value = merge(ring_old, w_data_reg, w_strb_reg);

  integer        r;
  always @(posedge clk) begin
    if (!rst_n) begin
      for (r = 0; r < RINGS; r = r + 1) begin
        desc_lo_reg[r]  <= 26'd0;
        desc_hi_reg[r]  <= 32'd0;
        size_reg[r]     <= 4'd0;
        head_reg[r]     <= 16'd0;
        cpl_lo_reg[r]   <= 26'd0;
        cpl_hi_reg[r]   <= 32'd0;
        cpl_tail_reg[r] <= 16'd0;
        enable_reg[r]   <= 1'b0;
        type_reg[r]     <= 1'b0;
        prio_reg[r]     <= 3'd0;
      end
      ring_ctrl_write <= 8'd0;
      ring_abort      <= 8'd0;
      ring_flush      <= 8'd0;
    end else begin
      ring_ctrl_write <= 8'd0;
      ring_abort      <= 8'd0;
      ring_flush      <= 8'd0;
      if (do_write && wr_ring_hit) begin
        case (wr_ring_offset)
          `NRV_RING_DESC_LO:  desc_lo_reg[wr_ring] <= ring_value[31:6];
          `NRV_RING_DESC_HI:  desc_hi_reg[wr_ring] <= ring_value;
          `NRV_RING_SIZE:     size_reg[wr_ring] <= ring_value[3:0];
          `NRV_RING_HEAD:     head_reg[wr_ring] <= ring_value[15:0];
          `NRV_RING_CPL_LO:   cpl_lo_reg[wr_ring] <= ring_value[31:6];
          `NRV_RING_CPL_HI:   cpl_hi_reg[wr_ring] <= ring_value;
          `NRV_RING_CPL_TAIL: cpl_tail_reg[wr_ring] <= ring_value[15:0];
          `NRV_RING_CTRL: begin
            enable_reg[wr_ring]      <= ring_value[0];
            type_reg[wr_ring]        <= ring_value[1];
            prio_reg[wr_ring]        <= ring_value[6:4];
            ring_ctrl_write[wr_ring] <= 1'b1;
            ring_abort[wr_ring]      <= ring_value[8];
            ring_flush[wr_ring]      <= ring_value[9];
          end
          default:            ;
        endcase
      end
    end
  end

  genvar g;
  generate
    for (g = 0; g < RINGS; g = g + 1) begin : g_ring
      assign ring_desc_base[g*64+:64] = {desc_hi_reg[g], desc_lo_reg[g], 6'd0};
      assign ring_size[g*4+:4]        = size_reg[g];
      assign ring_head[g*16+:16]      = head_reg[g];
      assign ring_cpl_base[g*64+:64]  = {cpl_hi_reg[g], cpl_lo_reg[g], 6'd0};
      assign ring_cpl_tail[g*16+:16]  = cpl_tail_reg[g];
      assign ring_enable[g]           = enable_reg[g];
      assign ring_type[g]             = type_reg[g];
      assign ring_prio[g*3+:3]        = prio_reg[g];
    end
  endgenerate

  // Read back one ring register
  function [31:0] ring_word;
    input [2:0] ring;
    input [5:0] offset;
    begin
      case (offset)
        `NRV_RING_DESC_LO: ring_word = {desc_lo_reg[ring], 6'd0};
        `NRV_RING_DESC_HI: ring_word = desc_hi_reg[ring];
        `NRV_RING_SIZE: ring_word = {28'd0, size_reg[ring]};
        `NRV_RING_HEAD: ring_word = {16'd0, head_reg[ring]};
        `NRV_RING_TAIL: ring_word = {16'd0, ring_tail[ring*16+:16]};
        `NRV_RING_CPL_LO: ring_word = {cpl_lo_reg[ring], 6'd0};
        `NRV_RING_CPL_HI: ring_word = cpl_hi_reg[ring];
        `NRV_RING_CPL_HEAD: ring_word = {16'd0, ring_cpl_head[ring*16+:16]};
        `NRV_RING_CPL_TAIL: ring_word = {16'd0, cpl_tail_reg[ring]};
        `NRV_RING_CTRL: ring_word = {25'd0, prio_reg[ring], 2'd0, type_reg[ring], enable_reg[ring]};
        `NRV_RING_STATUS:
        ring_word = {
          20'd0, ring_err_cause[ring*4+:4], 3'd0, ring_busy[ring], 2'd0, ring_state[ring*2+:2]
        };
        `NRV_RING_ERR_SLOT: ring_word = {16'd0, ring_err_slot[ring*16+:16]};
        `NRV_RING_ERR_INFO: ring_word = {30'd0, ring_err_info[ring*2+:2]};
        default: ring_word = 32'd0;
      endcase
    end
  endfunction

  // Inline command words
  reg [31:0] cmd_word_reg[0:15];

  wire ctrl_write = do_write && (INLINE != 0) && (aw_addr_reg == `NRV_REG_CMD_CTRL) && w_strb_reg[0];

  // Catch a CMD_CTRL abort in the cycle its write is accepted, ahead of the register update. The
  // output stream must show it on every TLAST beat first presented after that cycle.
  wire aw_take = s_axil_awvalid && s_axil_awready;
  wire w_take = s_axil_wvalid && s_axil_wready;
  wire write_accept = (aw_take || w_take) && (aw_take || aw_held_reg) && (w_take || w_held_reg);
  wire [11:0] accept_addr = aw_held_reg ? aw_addr_reg : {s_axil_awaddr[11:2], 2'b00};
  wire accept_abort = w_held_reg ? (w_strb_reg[0] && w_data_reg[0]) : (s_axil_wstrb[0] && s_axil_wdata[0]);
  wire abort_write = (INLINE != 0) && write_accept && (accept_addr == `NRV_REG_CMD_CTRL) && accept_abort;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (r = 0; r < 16; r = r + 1) cmd_word_reg[r] <= 32'd0;
      cmd_push  <= 1'b0;
      cmd_abort <= 1'b0;
      cmd_flush <= 1'b0;
    end else begin
      cmd_push  <= do_write && (INLINE != 0) && (aw_addr_reg == `NRV_REG_CMD_PUSH);
      // Abort wins when both bits are written
      cmd_abort <= abort_write;
      cmd_flush <= ctrl_write && !w_data_reg[0] && w_data_reg[1];
      if (do_write && wr_cmd_hit)
        cmd_word_reg[aw_addr_reg[5:2]] <= merge(
            cmd_word_reg[aw_addr_reg[5:2]], w_data_reg, w_strb_reg
        );
    end
  end

  generate
    for (g = 0; g < 16; g = g + 1) begin : g_cmd
      assign cmd_desc[g*32+:32] = cmd_word_reg[g];
    end
  endgenerate

  // Commands taken by the decode path whose TLAST beat has not been sent
  reg [OPEN_W-1:0] cmd_open_reg;

  always @(posedge clk) begin
    if (!rst_n) cmd_open_reg <= {OPEN_W{1'b0}};
    else if (INLINE != 0)
      cmd_open_reg <= cmd_open_reg + {{(OPEN_W - 1) {1'b0}}, cmd_take}
                      - {{(OPEN_W - 1) {1'b0}}, stat_job_valid};
  end

  // Decode path holding a job
  //
  // Every term is taken from registers that an accepted write updates in the
  // cycle after it, and the CTRL and CMD_PUSH pulses stand in for the queue
  // state until that state has followed them, so a table write sees every
  // write accepted before it.
  wire [RINGS-1:0] ring_running;
  wire [RINGS-1:0] ring_starting = ring_ctrl_write & ring_enable & ~ring_abort;

  generate
    for (g = 0; g < RINGS; g = g + 1) begin : g_running
      assign ring_running[g] = (ring_state[g*2+:2] == RING_RUNNING);
    end
  endgenerate

  wire ring_hold = (INLINE == 0) && |(~ring_type & (ring_running | ring_busy | ring_starting));
  wire cmd_hold = (INLINE != 0) && (cmd_push || (cmd_status[4:0] != 5'd0) ||
                                    (cmd_open_reg != {OPEN_W{1'b0}}));
  wire dec_hold = ring_hold || cmd_hold || dec_queued || !dec_path_idle;

  // Offset tables
  reg [`NRV_ADJ_BG1_W-1:0] adj_bg1_reg;
  reg [`NRV_ADJ_BG2_W-1:0] adj_bg2_reg;
  wire [31:0] bg1_word[0:ADJ_WORDS-1];
  wire [31:0] bg2_word[0:ADJ_WORDS-1];

  // Entries past the last row read as zero
  wire [32*ADJ_WORDS-1:0] bg1_padded = {{(32 * ADJ_WORDS - `NRV_ADJ_BG1_W) {1'b0}}, adj_bg1_reg};
  wire [32*ADJ_WORDS-1:0] bg2_padded = {{(32 * ADJ_WORDS - `NRV_ADJ_BG2_W) {1'b0}}, adj_bg2_reg};

  generate
    for (g = 0; g < ADJ_WORDS; g = g + 1) begin : g_adj_word
      assign bg1_word[g] = bg1_padded[g*32+:32];
      assign bg2_word[g] = bg2_padded[g*32+:32];
    end
  endgenerate

  wire wr_adj_bg1 = (aw_addr_reg[11:5] == ADJ_BG1_BASE[11:5]);
  wire wr_adj_bg2 = (aw_addr_reg[11:5] == ADJ_BG2_BASE[11:5]);
  wire [2:0] wr_adj_word = aw_addr_reg[4:2];
  wire wr_adj_hit = (wr_adj_bg1 || wr_adj_bg2) && (wr_adj_word <= ADJ_LAST_WORD);
  wire adj_write = do_write && wr_adj_hit && !dec_hold;
  wire [31:0] adj_old = wr_adj_bg2 ? bg2_word[wr_adj_word] : bg1_word[wr_adj_word];
  wire [31:0] adj_value = merge(adj_old, w_data_reg, w_strb_reg);

  integer e;
  always @(posedge clk) begin
    if (!rst_n) begin
      adj_bg1_reg <= {`NRV_ADJ_BG1_W{1'b0}};
      adj_bg2_reg <= {`NRV_ADJ_BG2_W{1'b0}};
    end else if (adj_write) begin
      for (e = 0; e < BG1_ROWS; e = e + 1)
      if (wr_adj_bg1 && (wr_adj_word == e[5:3]))
        adj_bg1_reg[e*ADJ_W+:ADJ_W] <= adj_value[e[2:0]*ADJ_W+:ADJ_W];
      for (e = 0; e < BG2_ROWS; e = e + 1)
      if (wr_adj_bg2 && (wr_adj_word == e[5:3]))
        adj_bg2_reg[e*ADJ_W+:ADJ_W] <= adj_value[e[2:0]*ADJ_W+:ADJ_W];
    end
  end

  assign offset_adj_bg1 = adj_bg1_reg;
  assign offset_adj_bg2 = adj_bg2_reg;

  // Min1 correction enables, written under the tables' rule
  reg  [ 1:0] corr_en_reg;

  wire        wr_dec_ctrl = (aw_addr_reg == `NRV_REG_DEC_CTRL);
  wire        dec_ctrl_write = do_write && wr_dec_ctrl && !dec_hold;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] dec_ctrl_value = merge({30'd0, corr_en_reg}, w_data_reg, w_strb_reg);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (!rst_n) corr_en_reg <= CORR_RESET;
    else if (dec_ctrl_write) corr_en_reg <= dec_ctrl_value[1:0];
  end

  assign min1_corr_en = corr_en_reg;

  // Refuse a table or DEC_CTRL write while the decode path holds a job
  wire wr_held = wr_adj_hit || wr_dec_ctrl;

  always @(posedge clk) begin
    if (!rst_n) b_resp_reg <= RESP_OKAY;
    else if (do_write) b_resp_reg <= (wr_held && dec_hold) ? RESP_SLVERR : RESP_OKAY;
  end

  // Read data is taken from the registers in the cycle the address is accepted
  reg         r_valid_reg;
  reg  [31:0] r_data_reg;

  wire [11:0] rd_addr = {s_axil_araddr[11:2], 2'b00};
  wire        rd_ring_hit = (rd_addr >= `NRV_REG_RING_BASE) && (rd_addr < RING_END);
  wire        rd_cmd_hit = (INLINE != 0) && (rd_addr >= `NRV_REG_CMD_BASE) && (rd_addr < CMD_END);
  wire        rd_adj_bg1 = (rd_addr[11:5] == ADJ_BG1_BASE[11:5]) && (rd_addr[4:2] <= ADJ_LAST_WORD);
  wire        rd_adj_bg2 = (rd_addr[11:5] == ADJ_BG2_BASE[11:5]) && (rd_addr[4:2] <= ADJ_LAST_WORD);
  reg  [31:0] rd_value;

  always @(*) begin
    rd_value = 32'd0;
    if (rd_ring_hit) begin
      rd_value = ring_word(rd_addr[8:6] - 3'd4, rd_addr[5:0]);
    end else if (rd_cmd_hit) begin
      rd_value = cmd_word_reg[rd_addr[5:2]];
    end else if (rd_adj_bg1) begin
      rd_value = bg1_word[rd_addr[4:2]];
    end else if (rd_adj_bg2) begin
      rd_value = bg2_word[rd_addr[4:2]];
    end else begin
      case (rd_addr)
        `NRV_REG_ID:            rd_value = `NRV_ID_VALUE;
        `NRV_REG_VERSION:       rd_value = `NRV_VERSION_VALUE;
        `NRV_REG_CAPS:          rd_value = CAPS_VALUE;
        `NRV_REG_IRQ_STATUS:    rd_value = {15'd0, irq_status_reg};
        `NRV_REG_IRQ_ENABLE:    rd_value = {15'd0, irq_enable_reg};
        `NRV_REG_DEC_STATUS:    rd_value = {31'd0, !dec_hold};
        `NRV_REG_DEC_CTRL:      rd_value = {30'd0, corr_en_reg};
        `NRV_REG_STAT_JOBS:     rd_value = stat_jobs_reg;
        `NRV_REG_STAT_CBS:      rd_value = stat_cbs_reg;
        `NRV_REG_STAT_CB_FAIL:  rd_value = stat_cb_fail_reg;
        `NRV_REG_STAT_ITERS:    rd_value = stat_iters_reg;
        `NRV_REG_STAT_ERRORS:   rd_value = stat_errors_reg;
        `NRV_REG_STAT_SKIPPED:  rd_value = stat_skipped_reg;
        `NRV_REG_STAT_LEFT_OUT: rd_value = stat_left_out_reg;
        `NRV_REG_CMD_STATUS:    rd_value = (INLINE != 0) ? cmd_status : 32'd0;
        default:                rd_value = 32'd0;
      endcase
    end
  end

  assign s_axil_arready = run_reg && !r_valid_reg;
  assign s_axil_rvalid  = r_valid_reg;
  assign s_axil_rdata   = r_data_reg;
  assign s_axil_rresp   = 2'b00;

  always @(posedge clk) begin
    if (!rst_n) begin
      r_valid_reg <= 1'b0;
    end else if (s_axil_arvalid && s_axil_arready) begin
      r_valid_reg <= 1'b1;
    end else if (s_axil_rready) begin
      r_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (s_axil_arvalid && s_axil_arready) r_data_reg <= rd_value;
  end

endmodule
